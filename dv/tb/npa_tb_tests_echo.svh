    // ECHO PROCESSING AND GATE TESTS
    task run_echo_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "t_gates_edges": t_gates_edges();
        "t_decim_len": t_decim_len();
        "t_fir_bandpass": t_fir_bandpass();
        "t_fir_chirp": t_fir_chirp();
        "t_tcg_steep": t_tcg_steep();
        "t_weak_echo": t_weak_echo();
        "t_hilbert": t_hilbert();
        "t_gate_latency": t_gate_latency();
        default: found = 1'b0;
      endcase
    endtask

    // ECHO SCENES
    localparam real EchoPi = 3.141592653589793;
    localparam real SampleMhz = 96.0;  // frequencies below are given at 96 MSPS
    localparam int GateLatencyMax = 256;

    typedef enum int {
      EchoBurst,
      EchoChirp,
      EchoTriangle,
      EchoTrapezoid
    } echo_kind_e;

    typedef struct {
      int         law;
      echo_kind_e kind;
      real        centre;     // record samples; first sample of a chirp
      real        amplitude;  // ADC LSB on every channel
      real        width;      // sigma, half-width, chirp length or plateau half-width
      real        ramp;       // trapezoid edge length
      real        freq;       // cycles per sample, start of a chirp
      real        freq_end;   // cycles per sample, end of a chirp
      real        phase;
    } echo_t;

    echo_t echoes[$];
    real echo_dither;  // uniform dither before rounding, ADC LSB
    bit echo_primary_only;  // echoes only on beam 0 of each shot

    // CAPTURED RESULTS
    typedef struct {
      int sweep;
      int beam;
      int law;
      int entry;
      longint first_cycle;  // first cycle with beat 0 valid
      logic [GateBeats-1:0][63:0] beats;
    } gate_capture_t;

    typedef struct {
      int sweep;
      int beam;
      int law;
      int entry;
      int first;  // index of sample 0 in rec_samples
      int count;
      int beats;
      logic [63:0] closing;
    } rec_capture_t;

    gate_capture_t gate_captures[$];
    rec_capture_t rec_captures[$];
    int rec_samples[$];
    int rec_partial[MaxNbeam][$];
    int capture_sweep;
    int expectations;  // stimulus expectations checked on captured results
    longint strobe_cycles[$];
    bit log_strobes;

    // FILTER SETTINGS
    int fir_a[FirHalf];
    int fir_b[FirHalf];
    int hilbert[HilbertWordsMax];  // q_1, q_3 .., the first N_H are used

    // PROCESSES
    task echo_start();
      echoes.delete();
      echo_dither = 0.0;
      echo_primary_only = 1'b0;
      capture_sweep = 0;
      expectations = 0;
      log_strobes = 1'b0;
      adc_noise = 0;
      fork
        echo_scene_loop();
        echo_gate_loop();
        echo_rec_loop();
        echo_strobe_loop();
      join_none
    endtask

    task echo_scene_loop();
      int seen;
      seen = 0;
      forever begin
        @(posedge vif.clk);
        if (fires_seen < seen) seen = 0;
        if (fires_seen > seen) begin
          seen = fires_seen;
          if (fire_entries.size() != 0 && fire_entries[$] >= 0) place_echoes(fire_entries[$]);
        end
      end
    endtask

    task echo_gate_loop();
      logic [MaxNbeam-1:0][GateBeats-1:0][63:0] partial;
      int count[MaxNbeam];
      longint first_cycle[MaxNbeam];
      bit waiting;
      longint valid_since;
      int beam;
      gate_capture_t capture;
      foreach (count[b]) count[b] = 0;
      waiting = 1'b0;
      valid_since = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n || dut_in_reset) begin
          foreach (count[b]) count[b] = 0;
          waiting = 1'b0;
        end else begin
          if (vif.gate_tvalid === 1'b1 && !waiting) begin
            waiting = 1'b1;
            valid_since = edge_cycle();
          end
          if (vif.gate_tvalid === 1'b1 && vif.gate_tready === 1'b1) begin
            beam = int'(vif.gate_tuser[12:10]);
            if (count[beam] == 0) first_cycle[beam] = valid_since;
            if (count[beam] < GateBeats) partial[beam][count[beam]] = vif.gate_tdata;
            count[beam]++;
            if (vif.gate_tlast) begin
              if (count[beam] == GateBeats) begin
                capture.sweep = capture_sweep;
                capture.beam = beam;
                capture.beats = partial[beam];
                capture.law = int'(partial[beam][0][7:0]);
                capture.entry = int'(partial[beam][0][31:16]);
                capture.first_cycle = first_cycle[beam];
                gate_captures.push_back(capture);
              end
              count[beam] = 0;
            end
            waiting = 1'b0;
          end
        end
      end
    endtask

    task echo_rec_loop();
      int beam;
      int count;
      rec_capture_t capture;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n || dut_in_reset) begin
          foreach (rec_partial[b]) rec_partial[b].delete();
        end else if (vif.rec_tvalid === 1'b1 && vif.rec_tready === 1'b1) begin
          beam = int'(vif.rec_tuser[12:10]);
          if (!vif.rec_tlast) begin
            for (int lane = 0; lane < 4; lane++) begin
              rec_partial[beam].push_back(int'(vif.rec_tdata[16*lane+:16]));
            end
          end else begin
            count = int'(vif.rec_tdata[15:0]);
            capture.sweep = capture_sweep;
            capture.beam = beam;
            capture.law = int'(vif.rec_tuser[7:0]);
            capture.entry = int'(vif.rec_tdata[63:48]);
            capture.first = rec_samples.size();
            capture.count = count;
            capture.beats = rec_partial[beam].size() / 4;
            capture.closing = vif.rec_tdata;
            for (int i = 0; i < rec_partial[beam].size(); i++) begin
              rec_samples.push_back(rec_partial[beam][i]);
            end
            rec_captures.push_back(capture);
            rec_partial[beam].delete();
          end
        end
      end
    endtask

    task echo_strobe_loop();
      forever begin
        @(posedge vif.clk);
        if (log_strobes && vif.rst_n && !dut_in_reset && vif.adc_strobe === 1'b1) begin
          strobe_cycles.push_back(edge_cycle());
        end
      end
    endtask

    // ECHO SHAPES
    function real echo_value(echo_t echo, real t);
      real x;
      real ax;
      real value;
      x = t - echo.centre;
      ax = (x < 0.0) ? -x : x;
      value = 0.0;
      case (echo.kind)
        EchoBurst: begin
          if (ax <= 6.0 * echo.width) begin
            value = $exp(-0.5 * x * x / (echo.width * echo.width)) *
                $cos(2.0 * EchoPi * echo.freq * x + echo.phase);
          end
        end
        EchoChirp: begin
          if (x >= 0.0 && x < echo.width) begin
            value = $cos(2.0 * EchoPi * (echo.freq * x +
                                         (echo.freq_end - echo.freq) * x * x / (2.0 * echo.width)) +
                         echo.phase);
          end
        end
        EchoTriangle: begin
          if (ax < echo.width) value = 1.0 - ax / echo.width;
        end
        default: begin
          if (ax <= echo.width) value = 1.0;
          else if (ax < echo.width + echo.ramp) value = 1.0 - (ax - echo.width) / echo.ramp;
        end
      endcase
      return echo.amplitude * value;
    endfunction

    function void echo_span(echo_t echo, output int low, output int high);
      real reach;
      case (echo.kind)
        EchoBurst: reach = 6.0 * echo.width;
        EchoChirp: reach = 0.0;
        EchoTriangle: reach = echo.width;
        default: reach = echo.width + echo.ramp;
      endcase
      if (echo.kind == EchoChirp) begin
        low  = int'(echo.centre) - 1;
        high = int'(echo.centre + echo.width) + 1;
      end else begin
        low  = int'(echo.centre - reach) - 1;
        high = int'(echo.centre + reach) + 1;
      end
    endfunction

    function real dither();
      if (echo_dither == 0.0) return 0.0;
      return (real'($urandom_range(0, 1000000)) / 500000.0 - 1.0) * echo_dither;
    endfunction

    // Each echo is placed on every channel at its law's own delay, so that it
    // adds up in that law's beam.
    function void place_echoes(int entry);
      int  word;
      int  first;
      int  law;
      int  position;
      int  key;
      int  value;
      int  low;
      int  high;
      real sample;
      if (!seq_word.exists(active_table * 1024 + entry)) return;
      word  = seq_word[active_table*1024+entry];
      first = (word >> 8) & 8'hFF;
      for (int b = 0; b < nbeam; b++) begin
        law = rx_law(first, b);
        if (!laws.exists(law) || (echo_primary_only && b != 0)) continue;
        foreach (echoes[k]) begin
          if (echoes[k].law != law) continue;
          echo_span(echoes[k], low, high);
          for (int n = low; n <= high; n++) begin
            sample = echo_value(echoes[k], real'(n));
            if (sample == 0.0) continue;
            for (int ch = 0; ch < nch; ch++) begin
              position = set_start + n - laws[law].delay[ch];
              if (position < 4) continue;
              value = int'(sample + dither());
              if (value == 0) continue;
              key = ch * (1 << 20) + position;
              if (!echo_map.exists(key)) echo_map[key] = 0;
              echo_map[key] += value;
            end
          end
        end
      end
    endfunction

    function void add_echo(int law, echo_kind_e kind, real centre, real amplitude, real width,
                           real ramp = 0.0, real freq = 0.0, real freq_end = 0.0, real phase = 0.0);
      echo_t echo;
      echo.law = law;
      echo.kind = kind;
      echo.centre = centre;
      echo.amplitude = amplitude;
      echo.width = width;
      echo.ramp = ramp;
      echo.freq = freq;
      echo.freq_end = freq_end;
      echo.phase = phase;
      echoes.push_back(echo);
    endfunction

    function void add_burst(int law, real centre, real level, real sigma, real mhz);
      add_echo(law, EchoBurst, centre, level / beam_scale(law), sigma, 0.0, mhz / SampleMhz, 0.0,
               random_phase());
    endfunction

    function real random_phase();
      return 2.0 * EchoPi * real'($urandom_range(0, 9999)) / 10000.0;
    endfunction

    function real random_fraction();
      return real'($urandom_range(0, 999)) / 1000.0;
    endfunction

    // 16-bit output units of the beam per ADC LSB on every channel, at phase 0.
    function real beam_scale(int law);
      real sum;
      sum = 0.0;
      for (int ch = 0; ch < nch; ch++) sum += real'(laws[law].apod[ch]);
      return real'(1 << (16 - adc_w)) * 4.0 * sum / real'(longint'(1) << (12 + set_norm));
    endfunction

    // LAWS AND SWEEPS
    // Receive laws 0 .. count - 1 of bank A with steered integer delays and
    // no gates, and the transmit law of the echo tests at the top of the bank.
    function void echo_laws(int count, int max_delay);
      npa_law law;
      int base;
      int steer;
      int value;
      if (count >= bank_laws) begin
        $fatal(1, "[tb] %0d receive laws and a transmit law do not fit a bank of %0d", count,
               bank_laws);
      end
      for (int index = 0; index < count; index++) begin
        law   = new();
        base  = $urandom_range(0, max_delay / 2);
        steer = $urandom_range(0, 24) - 12;
        for (int ch = 0; ch < nch; ch++) begin
          value = base + (steer * (2 * ch - nch)) / 32;
          if (value < 0) value = 0;
          if (value > max_delay) value = max_delay;
          law.delay[ch] = value;
          law.apod[ch]  = $urandom_range(512, 1023);
        end
        laws[index] = law;
      end
      laws[bank_laws-1] = make_tx_law(200);
    endfunction

    function void set_gate(int law, int g, int start, int length, int threshold, bit enable,
                           bit follow = 1'b0);
      laws[law].gate_start[g] = start;
      laws[law].gate_len[g] = length;
      laws[law].gate_thr[g] = (threshold > 65535) ? 65535 : ((threshold < 0) ? 0 : threshold);
      laws[law].gate_en[g] = enable;
      laws[law].gate_follow[g] = follow;
    endfunction

    // Entry e fires the transmit law and receives on laws e * stride onwards.
    task echo_program(int count, int entries, int stride);
      for (int index = 0; index < count; index++) program_law(index);
      program_law(bank_laws - 1);
      for (int e = 0; e < entries; e++) program_entry(0, e, bank_laws - 1, e * stride);
    endtask

    // Cases of a stride-1 sweep, one per entry, cut to what the bank holds
    // beside the transmit law at its top.
    function int echo_cases(int wanted);
      return (wanted + nbeam < bank_laws) ? wanted : bank_laws - nbeam;
    endfunction

    task echo_settings(int start, int len, int decim, int envelope);
      write_settings(start, len, decim, envelope, 0, norm_default, 8);
    endtask

    task write_fir();
      for (int j = 0; j < FirHalf; j++) begin
        wr(RegFirA + 4 * j, fir_a[j] & 16'hFFFF, 4'hF, 0);
        wr(RegFirB + 4 * j, fir_b[j] & 16'hFFFF, 4'hF, 0);
      end
    endtask

    function void fir_reset_values();
      foreach (fir_a[j]) begin
        fir_a[j] = 0;
        fir_b[j] = 0;
      end
      fir_a[FirHalf-1] = 16384;
      fir_b[FirHalf-1] = 16384;
    endfunction

    task write_hilbert();
      for (int k = 0; k < hilbert_count; k++) begin
        wr(RegHilbert + 4 * k, hilbert[k] & 16'hFFFF, 4'hF, 0);
      end
    endtask

    function void hilbert_reset_values();
      foreach (hilbert[k]) hilbert[k] = spec_hilbert_default(hilbert_count, k);
    endfunction

    task write_tcg_point(int j, int position, int gain, int slope);
      wr(RegTcg + 8 * j, (position & 16'hFFFF) | ((gain & 16'hFFFF) << 16), 4'hF, 0);
      wr(RegTcg + 8 * j + 4, slope, 4'hF, 0);
    endtask

    task write_tcg_reset();
      write_tcg_point(0, 0, 256, 0);
      for (int j = 1; j < TcgPoints; j++) write_tcg_point(j, 16'hFFFF, 256, 0);
    endtask

    // One single sweep with the settings already committed, drained before
    // the next sweep begins.
    task echo_sweep(int entries, int start, int len, int margin = 40);
      int prf;
      prf = t_prf_min(start, len) + margin;
      set_sweep(0, 1'b1, 1'b0, entries);
      run_single_sweep(prf, (entries + 2) * prf + 2000);
      drain();
      capture_sweep++;
    endtask

    // RESULT FIELDS
    function int gate_amp(gate_capture_t r, int g);
      return int'(r.beats[1+g][15:0]);
    endfunction

    function int gate_pos(gate_capture_t r, int g);
      return int'(r.beats[1+g][35:16]);
    endfunction

    function int gate_cross(gate_capture_t r, int g);
      return int'(r.beats[1+g][55:36]);
    endfunction

    function bit gate_open(gate_capture_t r, int g);
      return r.beats[1+g][56];
    endfunction

    function bit gate_crossed(gate_capture_t r, int g);
      return r.beats[1+g][57];
    endfunction

    function bit gate_fit(gate_capture_t r, int g);
      return r.beats[1+g][58];
    endfunction

    function int gate_peak(gate_capture_t r, int g);
      return int'(r.beats[5][16*g+:16]);
    endfunction

    function int gate_maxima(gate_capture_t r);
      return int'(r.beats[0][38:36]);
    endfunction

    function int max_amp(gate_capture_t r, int k);
      return int'(r.beats[6+k/2][32*(k%2)+:16]);
    endfunction

    function int max_index(gate_capture_t r, int k);
      return int'(r.beats[6+k/2][32*(k%2)+16+:16]);
    endfunction

    function bit find_gate(int sweep, int entry, int beam, output gate_capture_t r);
      foreach (gate_captures[i]) begin
        if (gate_captures[i].sweep == sweep && gate_captures[i].entry == entry &&
            gate_captures[i].beam == beam) begin
          r = gate_captures[i];
          return 1'b1;
        end
      end
      npa_log::error($sformatf(
                     "sweep %0d entry %0d beam %0d: no gate result was captured", sweep, entry, beam
                     ));
      return 1'b0;
    endfunction

    function bit find_record(int sweep, int entry, int beam, output rec_capture_t r);
      foreach (rec_captures[i]) begin
        if (rec_captures[i].sweep == sweep && rec_captures[i].entry == entry &&
            rec_captures[i].beam == beam) begin
          r = rec_captures[i];
          return 1'b1;
        end
      end
      npa_log::error($sformatf(
                     "sweep %0d entry %0d beam %0d: no record was captured", sweep, entry, beam));
      return 1'b0;
    endfunction

    function int rf_sample(rec_capture_t r, int n);
      int value;
      value = rec_samples[r.first+n] & 16'hFFFF;
      return (value >= 32768) ? value - 65536 : value;
    endfunction

    function int env_sample(rec_capture_t r, int n);
      return rec_samples[r.first+n];
    endfunction

    // Expect a condition that follows from the stimulus.
    function void expect_that(bit condition, string what, gate_capture_t r);
      expectations++;
      if (!condition) begin
        npa_log::error($sformatf(
                       "sweep %0d entry %0d beam %0d LAW %0d: %s (beats %h %h %h %h %h %h %h %h)",
                       r.sweep,
                       r.entry,
                       r.beam,
                       r.law,
                       what,
                       r.beats[0],
                       r.beats[1],
                       r.beats[2],
                       r.beats[3],
                       r.beats[4],
                       r.beats[5],
                       r.beats[6],
                       r.beats[7]
                       ));
      end
    endfunction

    // Every case must have been looked at before the end-of-test checks.
    task echo_end(int shots, int least_expectations);
      npa_log::info($sformatf("%0d expectations on captured results", expectations));
      if (expectations < least_expectations) begin
        npa_log::error(
            $sformatf(
            "only %0d expectations checked, at least %0d were due", expectations, least_expectations
            ));
      end
      check_end(0, shots);
    endtask

    function real abs_real(real value);
      return (value < 0.0) ? -value : value;
    endfunction

    // Samples at or above half the largest sample in first .. last,
    // contiguous around it.
    function int half_width(rec_capture_t r, int first, int last);
      int peak;
      int low;
      int high;
      peak = first;
      for (int n = first; n <= last; n++) if (env_sample(r, n) > env_sample(r, peak)) peak = n;
      low  = peak;
      high = peak;
      while (low > 0 && 2 * env_sample(r, low - 1) >= env_sample(r, peak)) low--;
      while (high < r.count - 1 && 2 * env_sample(r, high + 1) >= env_sample(r, peak)) high++;
      return high - low + 1;
    endfunction

    // GATES AT THE RECORD EDGES
    // With the Hilbert coefficients at zero the envelope is |I|, so triangles
    // and trapezoids give exact ties and flat tops. A later sweep replaces
    // them with bursts under the reset Hilbert filter. The cases run in as
    // many groups as the bank needs, each group on bank A from law 0.
    task t_gates_edges();
      int start;
      int len;
      int cases;
      int group;
      int count;
      int laws_used;
      int first_sweep;
      bit has_doublets;
      real level;
      gate_capture_t r;
      rec_capture_t rec;
      echo_t shapes[$];
      budget = 1500000;
      start_block();
      clear_counters();
      echo_start();
      echo_primary_only = 1'b1;
      start = 120;
      len = 128;
      cases = 12;
      group = echo_cases(cases);

      for (int first_case = 0; first_case < cases; first_case += group) begin
        count = (cases - first_case < group) ? cases - first_case : group;
        laws_used = count + nbeam - 1;

        // LAWS AND SHAPES
        // A swap to an empty sweep frees bank A and table 0 for the next group.
        if (first_case != 0) set_sweep(0, 1'b0, 1'b0, 0);
        echoes.delete();
        echo_dither = 0.0;
        set_norm = norm_default;
        echo_laws(laws_used, 40);
        for (int law = count; law < laws_used; law++) set_gate(law, 0, 0, 65535, 2000, 1'b1);
        for (int e = 0; e < count; e++) edges_case(first_case + e, e, len);

        // SETTINGS
        // The fit positions expected below are those of a span of 1.
        echo_program(laws_used, count, 1);
        echo_settings(start, len, 1, 1);
        foreach (hilbert[k]) hilbert[k] = 0;
        write_hilbert();
        wr(RegFitSpan, 0, 4'hF, 0);
        commit_settings();
        wr(RegIrqEnable, IrqAll, 4'hF, 0);

        // EXACT SHAPES
        first_sweep = capture_sweep;
        rec_duty = 80;
        gate_duty = 70;
        echo_sweep(count, start, len);
        for (int e = 0; e < count; e++) begin
          if (find_gate(first_sweep, e, 0, r)) edges_check(first_case + e, r, len);
        end

        // RF TIES UNDER DECIMATION BY 2
        echo_settings(start, len, 2, 0);
        commit_settings();
        echo_sweep(count, start, len);
        has_doublets = first_case <= 11 && 11 < first_case + count;
        if (has_doublets && find_record(first_sweep + 1, 11 - first_case, 0, rec)) begin
          int first_tie;
          int second_tie;
          first_tie  = rf_sample(rec, 20);
          second_tie = rf_sample(rec, 30);
          if ((nch & (nch - 1)) == 0 && !(first_tie > 0 && second_tie == -first_tie)) begin
            npa_log::error($sformatf(
                           "RF doublets of equal magnitude: output samples %0d and %0d, expected the earlier sample of each, +x and -x",
                           first_tie,
                           second_tie
                           ));
          end
          expectations++;
        end

        // BURSTS UNDER THE RESET HILBERT FILTER
        shapes = echoes;
        echoes.delete();
        foreach (shapes[k]) begin
          level = shapes[k].amplitude * beam_scale(shapes[k].law);
          add_burst(shapes[k].law, shapes[k].centre, level, 3.0, 12.0);
        end
        echo_dither = 0.5;
        echo_settings(start, len, 1, 1);
        hilbert_reset_values();
        write_hilbert();
        wr(RegFitSpan, 2, 4'hF, 0);
        commit_settings();
        rec_duty  = 60;
        gate_duty = 50;
        echo_sweep(count, start, len);
      end
      echo_end(3 * cases, 46);
    endtask

    // Shapes and gates of one edge case on one law.
    function void edges_case(int index, int law, int len);
      case (index)
        // CASE 0: WINDOW FROM SAMPLE 0 ON A PLATEAU THAT BEGINS BEFORE THE RECORD
        0: begin
          add_echo(law, EchoTrapezoid, -1.0, 6000.0 / beam_scale(law), 4.0, 5.0);
          set_gate(law, 0, 0, 24, 3000, 1'b1);
          set_gate(law, 1, 0, 0, 100, 1'b1);
          set_gate(law, 2, 0, 65535, 1000, 1'b1);
          set_gate(law, 3, 5, 10, 100, 1'b0);
        end

        // CASE 1: WINDOW ENDING AT L-1 ON A RISING EDGE
        1: begin
          add_echo(law, EchoTriangle, real'(len + 3), 8000.0 / beam_scale(law), 20.0);
          set_gate(law, 0, len - 16, 16, 3000, 1'b1);
          set_gate(law, 1, 0, 100, 3000, 1'b1, 1'b1);
          set_gate(law, 2, 20, 10, 3000, 1'b1, 1'b1);
          set_gate(law, 3, len - 1, 1, 3000, 1'b1);
        end

        // CASE 2: WINDOWS LONGER THAN THE RECORD AND BEYOND IT
        2: begin
          add_echo(law, EchoTriangle, 100.0, 7000.0 / beam_scale(law), 6.0);
          set_gate(law, 0, len - 40, 1000, 2000, 1'b1);
          set_gate(law, 1, len + 5, 10, 100, 1'b1);
          set_gate(law, 2, 0, 65535, 2000, 1'b1, 1'b1);
          set_gate(law, 3, 3, 20, 60000, 1'b1, 1'b1);
        end

        // CASE 3: GATE A NEVER CROSSES, FOLLOWERS DO NOT OPEN
        3: begin
          add_echo(law, EchoTriangle, 60.0, 5000.0 / beam_scale(law), 8.0);
          set_gate(law, 0, 40, 40, 10000, 1'b1);
          set_gate(law, 1, 0, 20, 100, 1'b1, 1'b1);
          set_gate(law, 2, 5, 20, 100, 1'b1, 1'b1);
          set_gate(law, 3, 0, 65535, 100, 1'b1, 1'b1);
        end

        // CASE 4: GATE A DISABLED
        4: begin
          add_echo(law, EchoTriangle, 50.0, 6000.0 / beam_scale(law), 8.0);
          set_gate(law, 0, 30, 40, 1000, 1'b0);
          set_gate(law, 1, 0, 30, 1000, 1'b1, 1'b1);
          set_gate(law, 2, 30, 40, 1000, 1'b1);
          set_gate(law, 3, 2, 30, 1000, 1'b1, 1'b1);
        end

        // CASE 5: SEVEN MAXIMA WITH TIES
        5: begin
          real heights[7];
          heights = '{8000.0, 6000.0, 6000.0, 4000.0, 8000.0, 3000.0, 6000.0};
          for (int k = 0; k < 7; k++) begin
            add_echo(law, EchoTriangle, real'(20 + 12 * k), heights[k] / beam_scale(law), 4.0);
          end
          set_gate(law, 0, 10, 100, 2500, 1'b1);
          set_gate(law, 1, 60, 20, 2500, 1'b1);
          set_gate(law, 2, 0, 16, 2500, 1'b1, 1'b1);
          set_gate(law, 3, 0, 0, 0, 1'b0);
        end

        // CASE 6: FLAT TOPS
        6: begin
          add_echo(law, EchoTrapezoid, 41.5, 7000.0 / beam_scale(law), 1.5, 4.0);
          add_echo(law, EchoTrapezoid, 52.5, 5000.0 / beam_scale(law), 0.5, 3.0);
          set_gate(law, 0, 30, 30, 2000, 1'b1);
          set_gate(law, 1, 43, 10, 2000, 1'b1);
          set_gate(law, 2, 52, 2, 2000, 1'b1);
          set_gate(law, 3, 0, 0, 0, 1'b0);
        end

        // CASE 7: FOLLOWING GATES WITH START OFFSETS 0 AND ABOVE
        7: begin
          add_echo(law, EchoTriangle, 30.0, 8000.0 / beam_scale(law), 10.0);
          add_echo(law, EchoTriangle, 70.0, 5000.0 / beam_scale(law), 6.0);
          add_echo(law, EchoTriangle, 100.0, 6000.0 / beam_scale(law), 6.0);
          set_gate(law, 0, 10, 40, 4200, 1'b1);
          set_gate(law, 1, 0, 10, 1000, 1'b1, 1'b1);
          set_gate(law, 2, 40, 40, 1000, 1'b1, 1'b1);
          set_gate(law, 3, 60, 65535, 1000, 1'b1, 1'b1);
        end

        // CASE 8: WINDOWS ON FALLING EDGES
        8: begin
          add_echo(law, EchoTriangle, -2.0, 8000.0 / beam_scale(law), 14.0);
          add_echo(law, EchoTriangle, 60.0, 6000.0 / beam_scale(law), 6.0);
          set_gate(law, 0, 3, 6, 1000, 1'b1);
          set_gate(law, 1, 63, 10, 1000, 1'b1);
          set_gate(law, 2, 0, 0, 0, 1'b0);
          set_gate(law, 3, 0, 0, 1000, 1'b1);
        end

        // CASE 9: MAXIMA ON THE WINDOW EDGES DO NOT COUNT
        9: begin
          add_echo(law, EchoTriangle, 30.0, 8000.0 / beam_scale(law), 5.0);
          add_echo(law, EchoTriangle, 45.0, 4000.0 / beam_scale(law), 5.0);
          add_echo(law, EchoTriangle, 60.0, 6000.0 / beam_scale(law), 5.0);
          set_gate(law, 0, 30, 31, 2000, 1'b1);
          set_gate(law, 1, 0, 65535, 2000, 1'b1);
        end

        // CASE 10: WINDOW ENDS PAST 16 BITS
        10: begin
          add_echo(law, EchoTriangle, 40.0, 6000.0 / beam_scale(law), 6.0);
          set_gate(law, 0, 20, 40, 3000, 1'b1);
          set_gate(law, 1, 65535, 10, 100, 1'b1, 1'b1);
          set_gate(law, 2, 65530, 100, 100, 1'b1);
          set_gate(law, 3, 65000, 65535, 100, 1'b1, 1'b1);
        end

        // CASE 11: DOUBLETS FOR RF TIES UNDER DECIMATION
        // Equal weights of 512 make the beam sum an exact multiple of the
        // normalize step, so the two samples of a doublet have equal magnitude.
        default: begin
          for (int ch = 0; ch < nch; ch++) laws[law].apod[ch] = 512;
          add_echo(law, EchoTriangle, 40.0, 6000.0 / beam_scale(law), 1.0);
          add_echo(law, EchoTriangle, 41.0, -6000.0 / beam_scale(law), 1.0);
          add_echo(law, EchoTriangle, 60.0, -6000.0 / beam_scale(law), 1.0);
          add_echo(law, EchoTriangle, 61.0, 6000.0 / beam_scale(law), 1.0);
          set_gate(law, 0, 30, 40, 3000, 1'b1);
        end
      endcase
    endfunction

    // Expectations of one edge case on its exact shapes.
    function void edges_check(int index, gate_capture_t r, int len);
      case (index)
        0: begin
          expect_that(gate_crossed(r, 0) && gate_cross(r, 0) == 0, "A crosses on sample 0", r);
          expect_that(gate_peak(r, 0) == 0, "A peak on sample 0", r);
          expect_that(gate_fit(r, 0) && gate_pos(r, 0) == 16 * 3 - 8,
                      "A fit on the plateau end (q = 8)", r);
          expect_that(gate_maxima(r) == 1 && max_index(r, 0) == 3, "one maximum at 3", r);
          expect_that(!gate_open(r, 1), "empty B does not open", r);
          expect_that(gate_open(r, 2) && gate_peak(r, 2) == 0, "C clipped to the record", r);
          expect_that(r.beats[4] == 0, "disabled D is zero", r);
        end
        1: begin
          expect_that(gate_peak(r, 0) == len - 1, "A peak at L-1", r);
          expect_that(!gate_fit(r, 0) && gate_pos(r, 0) == 16 * (len - 1), "A without a fit at L-1",
                      r);
          expect_that(gate_crossed(r, 0) && gate_maxima(r) == 0, "A crosses, no maxima", r);
          expect_that(gate_open(r, 1) && gate_peak(r, 1) == len - 1, "B follows to L-1", r);
          expect_that(!gate_open(r, 2) && r.beats[3] == 0, "C past the record does not open", r);
          expect_that(gate_crossed(r, 3) && gate_cross(r, 3) == 16 * (len - 1),
                      "one-sample D crosses on its first sample", r);
        end
        2: begin
          expect_that(gate_open(r, 0) && gate_peak(r, 0) == 100 && gate_pos(r, 0) == 1600,
                      "A clipped, peak and fit at 100", r);
          expect_that(!gate_open(r, 1) && r.beats[2] == 0, "B beyond the record is zero", r);
          expect_that(gate_open(r, 2), "C follows to the end", r);
          expect_that(gate_open(r, 3) && !gate_crossed(r, 3) && gate_cross(r, 3) == 0,
                      "D open without a crossing", r);
        end
        3: begin
          expect_that(gate_open(r, 0) && !gate_crossed(r, 0) && gate_cross(r, 0) == 0,
                      "A open without a crossing", r);
          expect_that(gate_peak(r, 0) == 60 && gate_fit(r, 0), "A peak and fit at 60", r);
          expect_that(r.beats[2] == 0 && r.beats[3] == 0 && r.beats[4] == 0,
                      "followers of an uncrossed A are zero", r);
        end
        4: begin
          expect_that(r.beats[1] == 0 && r.beats[2] == 0 && r.beats[4] == 0,
                      "disabled A and its followers are zero", r);
          expect_that(gate_open(r, 2) && gate_crossed(r, 2), "C still works", r);
        end
        5: begin
          expect_that(gate_peak(r, 0) == 20, "A peak on the first of two equal maxima", r);
          expect_that(gate_maxima(r) == 4, "four of seven maxima kept", r);
          expect_that(max_amp(r, 0) == max_amp(r, 1), "equal largest maxima", r);
          expect_that(max_index(r, 0) == 20 && max_index(r, 1) == 68,
                      "equal largest maxima in index order", r);
          expect_that(max_amp(r, 1) > max_amp(r, 2), "maxima descending", r);
          expect_that(max_amp(r, 2) == max_amp(r, 3), "equal second maxima", r);
          expect_that(max_index(r, 2) == 32 && max_index(r, 3) == 44,
                      "equal second maxima in index order", r);
        end
        6: begin
          expect_that(gate_peak(r, 0) == 40, "A peak on the first plateau sample", r);
          expect_that(gate_fit(r, 0) && gate_pos(r, 0) == 16 * 43 - 8,
                      "A fit on the last plateau sample", r);
          expect_that(gate_maxima(r) == 2 && max_index(r, 0) == 43 && max_index(r, 1) == 53,
                      "flat-top maxima on their last samples", r);
          expect_that(r.beats[7] == 0, "maxima 2 and 3 are zero", r);
          expect_that(gate_peak(r, 2) == 52 && gate_pos(r, 2) == 16 * 53 - 8,
                      "C on a two-sample plateau", r);
        end
        7: begin
          expect_that(gate_open(r, 1) && gate_peak(r, 1) == 30, "B follows with offset 0", r);
          expect_that(gate_open(r, 2) && gate_peak(r, 2) == 100, "C follows with offset 40", r);
          expect_that(gate_open(r, 3) && gate_peak(r, 3) == 100, "D follows to the end", r);
        end
        8: begin
          expect_that(gate_peak(r, 0) == 3 && !gate_fit(r, 0) && gate_pos(r, 0) == 48,
                      "A falling from the record start has no fit", r);
          expect_that(gate_peak(r, 1) == 63 && gate_fit(r, 1) && gate_pos(r, 1) == 960,
                      "B fits the maximum before its window", r);
          expect_that(!gate_open(r, 3), "empty D does not open", r);
        end
        9: begin
          expect_that(gate_maxima(r) == 1 && max_index(r, 0) == 45,
                      "maxima on the window edges do not count", r);
          expect_that(gate_peak(r, 0) == 30 && gate_pos(r, 0) == 480, "A peak on its first sample",
                      r);
        end
        10: begin
          expect_that(gate_crossed(r, 0), "A crosses", r);
          expect_that(r.beats[2] == 0 && r.beats[3] == 0 && r.beats[4] == 0,
                      "windows that wrap 16 bits do not open", r);
        end
        default: begin
          expect_that(gate_open(r, 0), "A opens on the doublets", r);
        end
      endcase
    endfunction

    // DECIMATION AND RECORD LENGTH
    task t_decim_len();
      int start;
      int entries;
      int stride;
      int laws_used;
      int decims[3];
      int lengths[2];
      int count;
      int sweep;
      int shots;
      int expected;
      rec_capture_t r;
      budget = 2500000;
      start_block();
      clear_counters();
      echo_start();
      echo_dither = 0.5;
      adc_noise = 2;
      start = filter_roll + 33;
      entries = 2;
      decims = '{1, 7, 16};
      lengths = '{64, 16384};
      set_norm = norm_default;
      stride = corner_entry_stride(entries);
      laws_used = (entries - 1) * stride + nbeam;
      echo_laws(laws_used, 30);
      for (int law = 0; law < laws_used; law++) begin
        set_gate(law, 0, 0, 65535, 1500, 1'b1);
        set_gate(law, 1, 1, 40, 1000, 1'b1, 1'b1);
        set_gate(law, 2, 16000, 1000, 1000, 1'b1);
        set_gate(law, 3, 40, 65535, 1000, 1'b1);
      end
      echo_program(laws_used, entries, stride);
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      sweep = 0;
      shots = 0;

      for (int size = 0; size < 2; size++) begin
        int len;
        len = lengths[size];

        // ECHOES ACROSS THE RECORD, ONE AT EACH END
        echoes.delete();
        for (int law = 0; law < laws_used; law++) begin
          add_burst(law, 1.5, 5000.0, 2.0, 12.0);
          add_burst(law, real'(len) - 2.5, 6000.0, 2.0, 12.0);
          for (int k = 0; k < (size == 0 ? 1 : 6); k++) begin
            add_burst(law, real'($urandom_range(8, len - 8)) + random_fraction(),
                      real'($urandom_range(2000, 12000)), 3.0, real'($urandom_range(6, 14)));
          end
        end

        for (int run = 0; run < 6; run++) begin
          int decim;
          int envelope;
          int run_entries;
          decim = decims[run/2];
          envelope = run % 2;

          // The long record runs once per decimation, in alternating modes.
          if (size == 1 && run % 2 != (run / 2) % 2) continue;
          run_entries = (size == 0) ? entries : 1;
          echo_settings(start, len, decim, envelope);
          commit_settings();
          rec_duty  = (size == 0) ? 70 : 100;
          gate_duty = 80;
          echo_sweep(run_entries, start, len);
          shots += run_entries;

          // RECORD FRAMING FROM THE SPECIFICATION
          expected = (len + decim - 1) / decim;
          count = 0;
          foreach (rec_captures[i]) begin
            if (rec_captures[i].sweep != sweep) continue;
            r = rec_captures[i];
            count++;
            if (r.count != expected || r.beats != (expected + 3) / 4) begin
              npa_log::error($sformatf(
                             "L %0d D %0d: COUNT %0d in %0d data beats, expected %0d in %0d",
                             len,
                             decim,
                             r.count,
                             r.beats,
                             expected,
                             (expected + 3) / 4
                             ));
            end
            for (int n = r.count; n < 4 * r.beats; n++) begin
              if (rec_samples[r.first+n] != 0) begin
                npa_log::error(
                    $sformatf(
                    "L %0d D %0d: padding sample %0d is %0h", len, decim, n, rec_samples[r.first+n]
                    ));
              end
            end
          end
          if (count != run_entries * nbeam) begin
            npa_log::error($sformatf(
                           "L %0d D %0d: %0d records captured, expected %0d",
                           len,
                           decim,
                           count,
                           run_entries * nbeam
                           ));
          end
          npa_log::info($sformatf(
                        "L %0d, decimation %0d, %s: %0d records of %0d samples",
                        len,
                        decim,
                        envelope ? "envelope" : "RF",
                        count,
                        expected
                        ));
          sweep++;
        end
      end
      check_end(0, shots);
    endtask

    // SYMMETRIC BAND-PASS FIR
    // A 6 to 14 MHz windowed-sinc band-pass has a group delay of 31.5 samples,
    // so the gate A fit lands half a sample after the echo centre.
    task t_fir_bandpass();
      int start;
      int len;
      int cases;
      int entries;
      int laws_used;
      real centre_a[int];
      real centre_b[int];
      real low_units;
      real worst;
      real error;
      gate_capture_t r;
      budget = 1500000;
      start_block();
      clear_counters();
      echo_start();
      echo_primary_only = 1'b1;
      echo_dither = 0.5;
      start = 100;
      len = 256;
      cases = echo_cases(2 * nbeam > 4 ? 2 * nbeam : 4);
      entries = cases;
      laws_used = cases + nbeam - 1;
      set_norm = norm_default;
      low_units = 6000.0;
      echo_laws(laws_used, 30);

      // COEFFICIENTS
      begin
        real taps[FirTaps];
        real gain_re;
        real gain_im;
        real gain;
        real x;
        real f_low;
        real f_high;
        f_low   = 6.0 / SampleMhz;
        f_high  = 14.0 / SampleMhz;
        gain_re = 0.0;
        gain_im = 0.0;
        for (int j = 0; j < FirTaps; j++) begin
          x = real'(j) - 31.5;
          taps[j] = ($sin(2.0 * EchoPi * f_high * x) - $sin(2.0 * EchoPi * f_low * x)) /
              (EchoPi * x) * (0.54 - 0.46 * $cos(2.0 * EchoPi * real'(j) / 63.0));
          gain_re += taps[j] * $cos(2.0 * EchoPi * 10.0 / SampleMhz * real'(j));
          gain_im += taps[j] * $sin(2.0 * EchoPi * 10.0 / SampleMhz * real'(j));
        end
        gain = $sqrt(gain_re * gain_re + gain_im * gain_im);
        for (int j = 0; j < FirHalf; j++) begin
          fir_a[j] = int'(taps[j] / gain * 32768.0);
          fir_b[j] = 0;
        end
      end

      // ECHOES AND GATES
      for (int e = 0; e < laws_used; e++) begin
        set_gate(e, 3, 0, 65535, 1000, 1'b1, 1'b1);
        if (e >= cases) continue;
        centre_a[e] = 60.0 + real'($urandom_range(0, 10)) + random_fraction();
        centre_b[e] = 160.0 + real'($urandom_range(0, 10)) + random_fraction();
        add_burst(e, centre_a[e], 6000.0, 6.0, 10.0);
        add_burst(e, centre_b[e], 3000.0, 6.0, 10.0);
        add_burst(e, 115.0, low_units, 12.0, 1.5);
        set_gate(e, 0, int'(centre_a[e]) - 20, 40, 1200, 1'b1);
        set_gate(e, 1, int'(centre_b[e]) - 20, 40, 600, 1'b1);
        set_gate(e, 2, 105, 20, 60000, 1'b1);
      end
      echo_program(laws_used, entries, 1);
      echo_settings(start, len, 1, 0);
      write_fir();
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);

      // RF, THEN ENVELOPE
      rec_duty  = 80;
      gate_duty = 80;
      echo_sweep(entries, start, len);
      echo_settings(start, len, 1, 1);
      commit_settings();
      echo_sweep(entries, start, len);

      worst = 0.0;
      for (int sweep = 0; sweep < 2; sweep++) begin
        for (int e = 0; e < cases; e++) begin
          if (!find_gate(sweep, e, 0, r)) continue;
          error = real'(gate_pos(r, 0)) / 16.0 - (centre_a[e] + 0.5);
          if (abs_real(error) > worst) worst = abs_real(error);
          expect_that(gate_fit(r, 0) && abs_real(error) <= 0.125, $sformatf(
                      "A fit %0.3f samples from the echo centre plus 0.5", error), r);
          error = real'(gate_pos(r, 1)) / 16.0 - (centre_b[e] + 0.5);
          if (abs_real(error) > worst) worst = abs_real(error);
          expect_that(gate_fit(r, 1) && abs_real(error) <= 0.125, $sformatf(
                      "B fit %0.3f samples from the echo centre plus 0.5", error), r);
          expect_that(real'(gate_amp(r, 2)) < 0.02 * low_units, $sformatf(
                      "1.5 MHz burst of %0.0f passed with %0d", low_units, gate_amp(r, 2)), r);
        end
      end
      npa_log::info($sformatf(
                    "band-pass: worst fit error %0.3f samples against the centre + 0.5", worst));
      echo_end(2 * entries, 6 * cases);
    endtask

    // CHIRP MATCHED FILTER
    // The FIR holds the time-reversed 2 to 8 MHz chirp of 64 samples. A chirp
    // that starts at record sample s compresses to a peak at s + 32.
    task t_fir_chirp();
      int start;
      int len;
      int cases;
      int entries;
      int laws_used;
      int pair[int];
      int lone[int];
      int width_raw;
      int width_compressed;
      int worst_compressed;
      int best_raw;
      real level;
      real f_start;
      real f_stop;
      rec_capture_t rec;
      gate_capture_t r;
      budget = 1500000;
      start_block();
      clear_counters();
      echo_start();
      echo_primary_only = 1'b1;
      echo_dither = 0.5;
      start = 100;
      len = 256;
      cases = nbeam > 2 ? nbeam : 2;
      entries = cases;
      laws_used = cases + nbeam - 1;
      set_norm = norm_default;
      level = 3000.0;
      f_start = 2.0 / SampleMhz;
      f_stop = 8.0 / SampleMhz;
      echo_laws(laws_used, 30);

      // MATCHED FILTER, 4096 AT FULL CHIRP AMPLITUDE
      begin
        real taps[FirTaps];
        real m;
        for (int j = 0; j < FirTaps; j++) begin
          m = real'(FirTaps - 1 - j);
          taps[j] = 4096.0 *
              $cos(2.0 * EchoPi * (f_start * m + (f_stop - f_start) * m * m / (2.0 * FirTaps)));
        end
        for (int j = 0; j < FirHalf; j++) begin
          fir_a[j] = int'((taps[j] + taps[FirTaps-1-j]) / 2.0);
          fir_b[j] = int'((taps[j] - taps[FirTaps-1-j]) / 2.0);
        end
      end

      // A PAIR OF OVERLAPPING CHIRPS AND A LONE ONE
      for (int e = 0; e < laws_used; e++) begin
        if (e >= cases) continue;
        pair[e] = 20 + $urandom_range(0, 10);
        lone[e] = 150 + $urandom_range(0, 10);
        add_echo(e, EchoChirp, real'(pair[e]), level / beam_scale(e), 64.0, 0.0, f_start, f_stop,
                 0.0);
        add_echo(e, EchoChirp, real'(pair[e] + 24), 0.6 * level / beam_scale(e), 64.0, 0.0, f_start,
                 f_stop, 0.0);
        add_echo(e, EchoChirp, real'(lone[e]), level / beam_scale(e), 64.0, 0.0, f_start, f_stop,
                 0.0);
        set_gate(e, 0, pair[e] + 10, 70, 3000, 1'b1);
        set_gate(e, 1, lone[e] + 12, 40, 3000, 1'b1);
        set_gate(e, 2, 0, 65535, 60000, 1'b1);
        set_gate(e, 3, 4, 30, 2000, 1'b1, 1'b1);
      end
      echo_program(laws_used, entries, 1);
      wr(RegIrqEnable, IrqAll, 4'hF, 0);

      // RAW CHIRPS, THEN COMPRESSED RF AND ENVELOPE
      echo_settings(start, len, 1, 1);
      commit_settings();
      rec_duty  = 80;
      gate_duty = 80;
      echo_sweep(entries, start, len);
      echo_settings(start, len, 1, 0);
      write_fir();
      commit_settings();
      echo_sweep(entries, start, len);
      echo_settings(start, len, 1, 1);
      commit_settings();
      echo_sweep(entries, start, len);

      best_raw = len;
      worst_compressed = 0;
      for (int e = 0; e < cases; e++) begin
        if (!find_record(0, e, 0, rec)) continue;
        width_raw = half_width(rec, lone[e] - 8, lone[e] + 72);
        if (!find_record(2, e, 0, rec)) continue;
        width_compressed = half_width(rec, lone[e] + 12, lone[e] + 52);
        if (width_raw < best_raw) best_raw = width_raw;
        if (width_compressed > worst_compressed) worst_compressed = width_compressed;
        if (width_compressed > 25 || width_raw < 48 || 2 * width_raw < 5 * width_compressed) begin
          npa_log::error($sformatf(
                         "entry %0d: -6 dB width %0d samples raw and %0d compressed, expected at least 48, at most 25 and a ratio of 2.5",
                         e,
                         width_raw,
                         width_compressed
                         ));
        end
        for (int sweep = 1; sweep < 3; sweep++) begin
          int near;
          int far;
          if (!find_gate(sweep, e, 0, r)) continue;
          near = 0;
          far  = 0;
          for (int k = 0; k < gate_maxima(r) && k < 2; k++) begin
            if (max_index(r, k) >= pair[e] + 31 && max_index(r, k) <= pair[e] + 33) near++;
            if (max_index(r, k) >= pair[e] + 55 && max_index(r, k) <= pair[e] + 57) far++;
          end
          expect_that(
              near == 1 && far == 1, $sformatf(
              "two chirps 24 samples apart resolved at %0d and %0d", pair[e] + 32, pair[e] + 56),
              r);
        end
      end
      npa_log::info($sformatf(
                    "chirp: -6 dB width at least %0d samples raw, at most %0d compressed",
                    best_raw,
                    worst_compressed
                    ));
      echo_end(3 * entries, 2 * cases);
    endtask

    // STEEP TCG
    // Each case sits in a 48-sample region whose gain ramps by 3.5 % per
    // sample (0.3 dB per sample, 29 dB/us at 96 MSPS) up or down through
    // unity at the echo centre. The gained peak moves about two samples, and
    // the fit on the ungained envelope must still find the centre.
    task t_tcg_steep();
      int start;
      int len;
      int cases;
      int entries;
      int laws_used;
      int region;
      int moved;
      real centre[int];
      real worst;
      real error;
      real slope;
      gate_capture_t r;
      budget = 1500000;
      start_block();
      clear_counters();
      echo_start();
      echo_primary_only = 1'b1;
      echo_dither = 0.5;
      start = 100;
      cases = 8;
      region = 48;
      len = 16 + cases * region + 16;
      entries = cases;
      laws_used = cases + nbeam - 1;
      set_norm = norm_default;
      slope = 0.035;
      echo_laws(laws_used, 30);

      for (int e = 0; e < laws_used; e++) begin
        set_gate(e, 3, 0, 65535, 60000, 1'b1);
        if (e >= cases) continue;
        centre[e] = real'(16 + region * e + region / 2) + random_fraction() - 0.5;
        add_burst(e, centre[e], 6000.0, 8.0, 10.0);
        set_gate(e, 0, 16 + region * e, region, 600, 1'b1);
        set_gate(e, 1, 0, 12, 3000, 1'b1, 1'b1);
        set_gate(e, 2, 16 + region * e + 10, 28, 2000, 1'b1);
      end
      echo_program(laws_used, entries, 1);

      // GAIN RAMPS THROUGH UNITY AT EACH REGION CENTRE
      echo_settings(start, len, 1, 1);
      write_tcg_reset();
      for (int e = 0; e < cases; e++) begin
        int gain;
        int step;
        step = int'(slope * real'(1 << 24));
        if (e % 2 == 0) gain = int'(256.0 * (1.0 - slope * real'(region / 2)));
        else gain = int'(256.0 * (1.0 + slope * real'(region / 2)));
        write_tcg_point(e + 1, 16 + region * e, gain, (e % 2 == 0) ? step : -step);
      end
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 80;
      gate_duty = 80;
      echo_sweep(entries, start, len);
      echo_settings(start, len, 1, 0);
      commit_settings();
      echo_sweep(entries, start, len);

      worst = 0.0;
      moved = 0;
      for (int sweep = 0; sweep < 2; sweep++) begin
        for (int e = 0; e < cases; e++) begin
          if (!find_gate(sweep, e, 0, r)) continue;
          error = real'(gate_pos(r, 0)) / 16.0 - centre[e];
          if (abs_real(error) > worst) worst = abs_real(error);
          expect_that(gate_fit(r, 0) && abs_real(error) <= 0.125, $sformatf(
                      "A fit %0.3f samples from the echo centre %0.3f", error, centre[e]), r);
          if (e % 2 == 0) begin
            expect_that(real'(gate_peak(r, 0)) > centre[e] + 0.5,
                        "gained peak after the centre on a rising ramp", r);
          end else begin
            expect_that(real'(gate_peak(r, 0)) < centre[e] - 0.5,
                        "gained peak before the centre on a falling ramp", r);
          end
          if (abs_real(real'(gate_peak(r, 0)) - centre[e]) >= 1.5) moved++;
        end
      end
      if (moved < cases) begin
        npa_log::error($sformatf(
                       "the ramp moved the gained peak 1.5 samples or more in only %0d of %0d results",
                       moved,
                       2 * cases
                       ));
      end
      npa_log::info($sformatf(
                    "steep TCG: worst fit error %0.3f samples, gained peak moved 1.5 samples or more in %0d of %0d results",
                    worst,
                    moved,
                    2 * cases
                    ));
      echo_end(2 * entries, 4 * cases);
    endtask

    // WEAK ECHO
    // An echo 40 dB below full scale on every channel, behind a strong one.
    // On fewer or narrower channels it is raised until the beam holds it as
    // far above the summed quantization noise as 64 channels at 12 bits do
    // (20.5 LSB times the square root of 64 / NCH), so that the fit rather
    // than the ADC decides the error.
    function real weak_echo_level();
      real level;
      real least;
      level = real'(adc_max) / 100.0;
      least = 2047.0 / 100.0 * $sqrt(64.0 / real'(nch));
      return (level < least) ? least : level;
    endfunction

    task t_weak_echo();
      int start;
      int len;
      int cases;
      int entries;
      int laws_used;
      real centre[int];
      real weak_amp;
      real worst;
      real worst_record;
      real error;
      rec_capture_t rec;
      gate_capture_t r;
      budget = 1500000;
      start_block();
      clear_counters();
      echo_start();
      echo_primary_only = 1'b1;
      echo_dither = 0.5;
      start = 100;
      len = 256;
      cases = 8;
      entries = cases;
      laws_used = cases + nbeam - 1;
      set_norm = norm_default;
      echo_laws(laws_used, 30);

      for (int e = 0; e < laws_used; e++) begin
        set_gate(e, 3, 0, 65535, 60000, 1'b1);
        if (e >= cases) continue;
        weak_amp  = weak_echo_level();
        centre[e] = 150.0 + real'($urandom_range(0, 20)) + random_fraction();
        add_echo(e, EchoBurst, centre[e], weak_amp, 4.0, 0.0, 16.0 / SampleMhz, 0.0,
                 random_phase());
        add_echo(e, EchoBurst, 50.0 + random_fraction(), real'(adc_max) / 2.0, 6.0, 0.0,
                 10.0 / SampleMhz, 0.0, random_phase());
        set_gate(e, 0, int'(centre[e]) - 15, 30, int'(0.3 * weak_amp * beam_scale(e)), 1'b1);
        set_gate(e, 1, 30, 40, int'(0.25 * real'(adc_max) * beam_scale(e)), 1'b1);
        set_gate(e, 2, 0, 0, 0, 1'b0);
      end
      echo_program(laws_used, entries, 1);
      echo_settings(start, len, 1, 1);
      // A fit span of 2 on the sigma-4 envelope, because the reset span of 4 is biased by
      // up to 0.11 sample there before any noise.
      wr(RegFitSpan, 1, 4'hF, 0);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 80;
      gate_duty = 80;
      echo_sweep(entries, start, len);

      worst = 0.0;
      worst_record = 0.0;
      for (int e = 0; e < cases; e++) begin
        if (!find_gate(0, e, 0, r)) continue;
        error = real'(gate_pos(r, 0)) / 16.0 - centre[e];
        if (abs_real(error) > worst) worst = abs_real(error);
        npa_log::info($sformatf("weak echo %0d: centre %0.3f, fit error %0.3f samples", e,
                                centre[e], error));
        expect_that(gate_fit(r, 0) && abs_real(error) <= 0.125, $sformatf(
                    "A fit %0.3f samples from the echo centre %0.3f", error, centre[e]), r);
        expect_that(gate_crossed(r, 0) && gate_crossed(r, 1), "A and B cross", r);

        // The same fit on the 16-bit record only shows what the fraction bits buy.
        if (find_record(0, e, 0, rec)) begin
          int  p;
          real a;
          real b;
          real c;
          p = gate_peak(r, 0);
          a = real'(env_sample(rec, p - 1));
          b = real'(env_sample(rec, p));
          c = real'(env_sample(rec, p + 1));
          if (2.0 * b - a - c > 0.0) begin
            error = real'(p) + (c - a) / (2.0 * (2.0 * b - a - c)) - centre[e];
            if (abs_real(error) > worst_record) worst_record = abs_real(error);
          end
        end
      end
      npa_log::info($sformatf(
                    "weak echo: worst gate fit error %0.3f samples (%0.3f from the 16-bit record samples)",
                    worst,
                    worst_record
                    ));
      echo_end(entries, 2 * cases);
    endtask

    // HILBERT COEFFICIENTS
    // Zero coefficients make the envelope |I|, which the RF record of the
    // same stimulus must match within one LSB. A Blackman-tapered set and a
    // set of extreme values that saturates Q follow.
    task t_hilbert();
      int start;
      int len;
      int entries;
      int stride;
      int laws_used;
      int count;
      int high;
      int diff;
      rec_capture_t rf;
      rec_capture_t env;
      budget = 1500000;
      start_block();
      clear_counters();
      echo_start();
      start = 100;
      len = 160;
      entries = 2;
      set_norm = norm_default;
      stride = corner_entry_stride(entries);
      laws_used = (entries - 1) * stride + nbeam;
      echo_laws(laws_used, 30);
      for (int law = 0; law < laws_used; law++) begin
        add_burst(law, 40.0 + random_fraction(), 20000.0, 4.0, 8.0);
        add_burst(law, 100.0 + random_fraction(), 6000.0, 6.0, 5.0);
        set_gate(law, 0, 20, 40, 4000, 1'b1);
        set_gate(law, 1, 80, 40, 1500, 1'b1);
        set_gate(law, 2, 0, 10, 1000, 1'b1, 1'b1);
        set_gate(law, 3, 0, 65535, 50000, 1'b1);
      end
      echo_program(laws_used, entries, stride);
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 90;
      gate_duty = 90;

      // ZERO COEFFICIENTS, RF AND ENVELOPE OF ONE STIMULUS
      foreach (hilbert[k]) hilbert[k] = 0;
      echo_settings(start, len, 1, 0);
      write_hilbert();
      commit_settings();
      echo_sweep(entries, start, len);
      echo_settings(start, len, 1, 1);
      commit_settings();
      echo_sweep(entries, start, len);
      count = 0;
      for (int e = 0; e < entries; e++) begin
        for (int b = 0; b < nbeam; b++) begin
          if (!find_record(0, e, b, rf) || !find_record(1, e, b, env)) continue;
          for (int n = 0; n < len; n++) begin
            diff = env_sample(env, n) -
                ((rf_sample(rf, n) < 0) ? -rf_sample(rf, n) : rf_sample(rf, n));
            if (diff > 1 || diff < -1) begin
              count++;
              if (count <= 4) begin
                npa_log::error($sformatf(
                               "zero Hilbert: entry %0d beam %0d sample %0d envelope %0d but RF %0d",
                               e,
                               b,
                               n,
                               env_sample(
                                   env, n
                               ),
                               rf_sample(
                                   rf, n
                               )
                               ));
              end
            end
          end
        end
      end

      // BLACKMAN TAPER
      for (int k = 0; k < hilbert_count; k++) begin
        real m;
        real taper;
        real span;
        m = real'(2 * k + 1);
        span = real'(2 * hilbert_count);
        taper = 0.42 + 0.5 * $cos(EchoPi * m / span) + 0.08 * $cos(2.0 * EchoPi * m / span);
        hilbert[k] = int'(2.0 / (EchoPi * m) * taper * 32768.0);
      end
      write_hilbert();
      commit_settings();
      echo_sweep(entries, start, len);

      // EXTREME VALUES
      // Signs follow sin(m w) at 8 MHz, so the quadrature gain there is about
      // 11 with 8 coefficients and more with longer tables, and Q of the first
      // burst saturates.
      for (int k = 0; k < hilbert_count; k++) begin
        hilbert[k] = ($sin(2.0 * EchoPi * real'(2 * k + 1) * 8.0 / SampleMhz) < 0.0) ? -32768 :
            32767;
      end
      write_hilbert();
      commit_settings();
      echo_sweep(entries, start, len);
      high = 0;
      foreach (rec_captures[i]) begin
        if (rec_captures[i].sweep != 3) continue;
        for (int n = 0; n < rec_captures[i].count; n++) begin
          if (env_sample(rec_captures[i], n) > high) high = env_sample(rec_captures[i], n);
        end
      end
      if (high <= 32768) begin
        npa_log::error($sformatf(
                       "extreme Hilbert coefficients: largest envelope sample %0d, so Q never reached saturation",
                       high
                       ));
      end
      npa_log::info($sformatf("Hilbert: largest envelope sample %0d with extreme coefficients", high
                    ));
      check_end(0, 4 * entries);
    endtask

    // GATE RESULT LATENCY
    // The last record sample reaches the gates after the strobe of its chain
    // input n = L + R - 2 and the pipeline behind it. The latency is measured
    // from the strobe of n = L + R - 1, one strobe later, to the first cycle
    // with beat 0 of the result valid. That strobe comes before the sample
    // reaches the gates, so the figure is an upper bound on the latency the
    // specification limits. The fit span is 8 throughout.
    task t_gate_latency();
      int start;
      int lens[3];
      int decims[3];
      int entry_counts[3];
      int first_fire;
      int seen[MaxNbeam];
      int results;
      int worst;
      int worst_len;
      longint reference;
      int strobe_index;
      int latency;
      budget = 1500000;
      start_block();
      clear_counters();
      echo_start();
      echo_dither = 0.5;
      adc_noise = 1;
      start = filter_roll;
      lens = '{64, 200, 64};
      decims = '{1, 3, 1};
      entry_counts = '{8, 4, 8};
      set_norm = norm_default;
      echo_laws(8 + nbeam - 1, 30);
      worst = 0;
      worst_len = 0;
      results = 0;

      for (int run = 0; run < 3; run++) begin
        int len;
        len = lens[run];

        // ECHOES AND GATES THAT CLOSE ON THE LAST SAMPLE
        echoes.delete();
        for (int law = 0; law < 8 + nbeam - 1; law++) begin
          add_burst(law, real'(len) / 3.0 + random_fraction(), 6000.0, 3.0, 10.0);
          add_burst(law, real'(len) - 3.0 + random_fraction(), 8000.0, 3.0, 10.0);
          set_gate(law, 0, len / 2, 65535, 2000, 1'b1);
          set_gate(law, 1, 0, 65535, 1000, 1'b1, 1'b1);
          set_gate(law, 2, 1, 65535, 3000, 1'b1, 1'b1);
          set_gate(law, 3, 0, 65535, 1500, 1'b1);
        end
        if (run == 0) begin
          echo_program(8 + nbeam - 1, 8, 1);
        end else begin
          set_sweep(0, 1'b0, 1'b0, 0);
          for (int law = 0; law < 8 + nbeam - 1; law++) begin
            for (int w = 8; w < 16; w++) begin
              wr(law_addr(law, 32'h2200 + 4 * w), laws[law].header_word(w), 4'hF, 0);
            end
          end
        end

        // The widest fit span keeps the most samples behind the last one.
        echo_settings(start, len, decims[run], run == 0);
        wr(RegFitSpan, 3, 4'hF, 0);
        commit_settings();
        rec_duty  = 100;
        gate_duty = 100;

        // The last run stalls the record stream through the sweep, which must
        // not hold back the gate results.
        if (run == 2) rec_stall_until = cycle + (entry_counts[run] + 2) * t_prf_min(start, len);
        strobe_cycles.delete();
        log_strobes = 1'b1;
        first_fire  = fires_seen;
        set_sweep(0, 1'b1, 1'b0, entry_counts[run]);
        run_single_sweep(t_prf_min(start, len), (entry_counts[run] + 2) * t_prf_min(start, len));
        drain();
        log_strobes = 1'b0;

        // LATENCY OF EVERY RESULT
        foreach (seen[b]) seen[b] = 0;
        foreach (gate_captures[i]) begin
          int beam;
          int shot;
          if (gate_captures[i].sweep != capture_sweep) continue;
          beam = gate_captures[i].beam;
          shot = first_fire + seen[beam];
          seen[beam]++;
          results++;
          if (shot >= fire_cycles.size()) begin
            npa_log::error($sformatf("beam %0d: more gate results than shots", beam));
            continue;
          end
          if (gate_captures[i].entry != fire_entries[shot]) begin
            npa_log::error($sformatf(
                           "beam %0d: gate result of entry %0d where shot %0d fired entry %0d",
                           beam,
                           gate_captures[i].entry,
                           shot,
                           fire_entries[shot]
                           ));
          end
          strobe_index = -1;
          foreach (strobe_cycles[k]) begin
            if (strobe_cycles[k] == fire_cycles[shot]) begin
              strobe_index = k;
              break;
            end
          end
          strobe_index += start + len + filter_roll - 1 + int'(DMin);
          if (strobe_index < 0 || strobe_index >= strobe_cycles.size()) begin
            npa_log::error($sformatf("shot %0d: the strobes of its record were not logged", shot));
            continue;
          end
          reference = strobe_cycles[strobe_index];
          latency   = int'(gate_captures[i].first_cycle - reference);
          if (latency > worst) begin
            worst = latency;
            worst_len = len;
          end
          if (latency > GateLatencyMax) begin
            npa_log::error($sformatf(
                           "L %0d entry %0d beam %0d: beat 0 valid %0d cycles after the strobe of n = L+R-1, limit %0d",
                           len,
                           gate_captures[i].entry,
                           beam,
                           latency,
                           GateLatencyMax
                           ));
          end
        end
        for (int b = 0; b < nbeam; b++) begin
          if (seen[b] != entry_counts[run]) begin
            npa_log::error(
                $sformatf(
                "L %0d beam %0d: %0d gate results for %0d shots", len, b, seen[b], entry_counts[run]
                ));
          end
        end
        capture_sweep++;
      end
      npa_log::info($sformatf(
                    "gate latency: worst %0d cycles from the strobe of n = L+R-1 (L = %0d) over %0d results",
                    worst,
                    worst_len,
                    results
                    ));
      check_end(0, entry_counts[0] + entry_counts[1] + entry_counts[2]);
    endtask

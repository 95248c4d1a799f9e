    // APERTURE GAIN, GROWTH START AND FIT SPAN TESTS
    task run_tof_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "t_aperture_gain": t_aperture_gain();
        "t_growth_start": t_growth_start();
        "t_fit_span": t_fit_span();
        default: found = 1'b0;
      endcase
    endtask

    // APERTURE FROM THE SPECIFICATION
    function int tof_half_width(npa_law law, int n);
      longint depth;
      longint half;
      depth = longint'(n) - longint'(law.growth_start);
      if (depth < 0) depth = 0;
      half = longint'(law.aperture_half) + ((depth * longint'(law.aperture_growth)) >>> 16);
      if (half > law.aperture_max) half = law.aperture_max;
      return int'(half);
    endfunction

    function int tof_weight(npa_law law, int ch, int n);
      int half;
      int distance;
      int shift;
      longint cut;
      int taper;
      if (!law.aperture_en) return law.apod[ch];
      half = tof_half_width(law, n);
      distance = 16 * ch - law.aperture_center;
      if (distance < 0) distance = -distance;
      shift = (law.aperture_taper > 6) ? 0 : 6 - law.aperture_taper;
      if (distance <= half) begin
        taper = 1024;
      end else begin
        cut = longint'(distance - half) << shift;
        taper = (cut >= 1024) ? 0 : 1024 - int'(cut);
      end
      return (law.apod[ch] * taper + 512) >> 10;
    endfunction

    function int tof_weight_sum(npa_law law, int n);
      int sum;
      sum = 0;
      for (int ch = 0; ch < nch; ch++) sum += tof_weight(law, ch, n);
      return sum;
    endfunction

    function longint tof_sat(longint value, int bits);
      longint high;
      high = (longint'(1) << (bits - 1)) - 1;
      if (value > high) return high;
      if (value < -high - 1) return -high - 1;
      return value;
    endfunction

    // RECIPROCAL AND APERTURE GAIN
    function longint tof_recip_entry(int j);
      longint divisor;
      divisor = 65536 + 512 * longint'(j);
      return ((longint'(1) << 33) + divisor) / (2 * divisor);
    endfunction

    function longint tof_aperture_gain(longint beam, int wsum, int norm_shift);
      int exponent;
      longint mantissa;
      int index;
      longint step;
      longint recip;
      longint product;
      int shift;
      if (wsum == 0) return 0;
      exponent = 0;
      while ((wsum >> (exponent + 1)) != 0) exponent++;
      mantissa = longint'(wsum) << (16 - exponent);
      index = int'((mantissa - 65536) >> 9);
      step = (mantissa - 65536) & 511;
      recip = tof_recip_entry(index) -
          (((tof_recip_entry(index) - tof_recip_entry(index + 1)) * step + 256) >> 9);
      product = beam * recip;
      shift = 6 + exponent - norm_shift;
      if (shift <= 0) return tof_sat(product <<< (-shift), 22);
      return tof_sat((product + (longint'(1) << (shift - 1))) >>> shift, 22);
    endfunction

    // RF RECORDS FROM THE SPECIFICATION
    // With integer delays, the same sample on every channel at the law's
    // delays, the reset FIR and TCG, RF mode and no decimation, output sample
    // n follows from the channel sample z(n) alone.
    function int tof_channel_sample(int law, int n);
      int value;
      value = 0;
      foreach (echoes[k]) begin
        if (echoes[k].law == law) value += int'(echo_value(echoes[k], real'(n)));
      end
      if (value > adc_max) value = adc_max;
      if (value < -adc_max - 1) value = -adc_max - 1;
      return value * (1 << (16 - adc_w));
    endfunction

    function int tof_expected_rf(int law, int n, int norm_shift);
      longint sample;
      longint wsum;
      longint beam;
      longint chain;
      sample = tof_channel_sample(law, n);
      wsum = tof_weight_sum(laws[law], n);
      beam = tof_sat((4 * sample * wsum + (longint'(1) << (5 + norm_shift))) >>> (6 + norm_shift),
                     22);
      chain = laws[law].normalize ? tof_aperture_gain(beam, int'(wsum), norm_shift) : beam;
      return int'(tof_sat((chain + 32) >>> 6, 16));
    endfunction

    // Compare the beam 0 RF record of every entry of one sweep with the
    // samples worked out above.
    function void tof_check_rf(int sweep, int entries, int stride, int len, int norm_shift);
      rec_capture_t rec;
      int law;
      int expected;
      int bad;
      for (int e = 0; e < entries; e++) begin
        if (!find_record(sweep, e, 0, rec)) continue;
        law = e * stride;
        bad = 0;
        expectations++;
        if (rec.count != len) begin
          npa_log::error($sformatf(
                         "sweep %0d entry %0d: RF record of %0d samples, expected %0d",
                         sweep,
                         e,
                         rec.count,
                         len
                         ));
          continue;
        end
        for (int n = 0; n < len; n++) begin
          expected = tof_expected_rf(law, n, norm_shift);
          if (rf_sample(rec, n) != expected) begin
            bad++;
            if (bad <= 4) begin
              npa_log::error($sformatf(
                             "sweep %0d entry %0d law %0d (NORM %0d, N %0d) sample %0d: W %0d, z %0d, expected %0d, seen %0d",
                             sweep,
                             e,
                             law,
                             laws[law].normalize,
                             norm_shift,
                             n,
                             tof_weight_sum(
                                 laws[law], n
                             ),
                             tof_channel_sample(
                                 law, n
                             ),
                             expected,
                             rf_sample(
                                 rec, n
                             )
                             ));
            end
          end
        end
        if (bad != 0) begin
          npa_log::info($sformatf(
                        "sweep %0d entry %0d: %0d of %0d RF samples differ from the specification",
                        sweep,
                        e,
                        bad,
                        len
                        ));
        end
      end
    endfunction

    function void tof_aperture(int law, bit enable, int centre, int half, int growth, int half_max,
                               int taper, int growth_start, bit normalize);
      laws[law].aperture_en = enable;
      laws[law].aperture_center = centre;
      laws[law].aperture_half = half;
      laws[law].aperture_growth = growth;
      laws[law].aperture_max = half_max;
      laws[law].aperture_taper = taper;
      laws[law].growth_start = growth_start;
      laws[law].normalize = normalize;
    endfunction

    // Gate threshold for an echo of the given ADC LSB. The output scale does
    // not depend on ADC_W, so the thresholds are set as at 12 bits.
    function int tof_level(real amplitude);
      return int'(amplitude * real'(1 << (16 - adc_w)) / 16.0);
    endfunction

    // Bursts of the same size on every channel, in ADC LSB.
    function void tof_bursts(int law, int len, int count, real amplitude, real sigma);
      real centre;
      for (int k = 0; k < count; k++) begin
        centre = real'(len) * (real'(k) + 0.5) / real'(count) + random_fraction() - 0.5;
        add_echo(law, EchoBurst, centre, amplitude, sigma, 0.0, 9.0 / SampleMhz, 0.0,
                 random_phase());
      end
    endfunction

    // APERTURE GAIN
    // The normalized beam of one sample on every active channel is that
    // sample, whatever the weights, so each RF record is checked sample by
    // sample against the specification as well as against the model. The
    // sweeps run at NORM_SHIFT 0, the default and 7, then in envelope mode.
    task t_aperture_gain();
      int start;
      int len;
      int cases;
      int entries;
      int laws_used;
      int quarter;
      int shifts[3];
      real amplitude;
      gate_capture_t r;
      budget = 2500000;
      start_block();
      clear_counters();
      echo_start();
      echo_primary_only = 1'b1;
      start = 100;
      len = 192;
      cases = 8;
      entries = cases;
      laws_used = cases + nbeam - 1;
      quarter = 16 * nch / 4;
      amplitude = real'(adc_max) / 8.0;
      set_norm = norm_default;
      echo_laws(laws_used, 30);

      // ONE ELEMENT, FULL AND TINY WEIGHT
      begin
        int element;
        element = $urandom_range(1, nch - 2);
        laws[0].apod[element] = $urandom_range(300, 1023);
        tof_aperture(0, 1'b1, 16 * element, 0, 0, 0, 0, 0, 1'b1);
        laws[1].apod[nch-1] = 1;
        tof_aperture(1, 1'b1, 16 * (nch - 1), 0, 0, 0, 0, 0, 1'b1);
      end

      // EVERY WEIGHT ZERO
      for (int ch = 0; ch < nch; ch++) laws[2].apod[ch] = 0;
      tof_aperture(2, 1'b0, 0, 0, 0, 0, 0, 0, 1'b1);

      // APERTURE GROWING ONTO THE ARRAY FROM BEYOND ITS LAST ELEMENT
      // The edge reaches the last element after about a sixth of the record,
      // so the weight sum is zero before that.
      tof_aperture(3, 1'b1, 16 * (nch - 1 + 8), 0, (192 * 65536) / (len / 2), 16 * (8 + nch / 4), 2,
                   0, 1'b1);

      // TAPERED EDGE CROSSING LANES, WITH AND WITHOUT NORM
      tof_aperture(4, 1'b1, 16 * (nch / 2) + 5, 24, ((quarter - 24) * 65536) / len, quarter, 2, 0,
                   1'b1);
      tof_aperture(5, 1'b1, 16 * (nch / 2) + 5, 24, ((quarter - 24) * 65536) / len, quarter, 2, 0,
                   1'b0);

      // WHOLE ARRAY, AND A 64-ELEMENT TAPER FROM ONE SIDE
      tof_aperture(6, 1'b0, 0, 0, 0, 0, 0, 0, 1'b1);
      tof_aperture(7, 1'b1, 16 * 3 + 8, 16, ((quarter - 16) * 65536) / len, quarter, 7, 0, 1'b1);

      // Laws of the other beams grow from their own centres.
      for (int law = cases; law < laws_used; law++) begin
        tof_aperture(law, 1'b1, 16 * $urandom_range(0, nch - 1), 16, (quarter * 65536) / len,
                     quarter, $urandom_range(0, 4), 0, law % 2 == 0);
      end

      // ECHOES AND GATES
      for (int law = 0; law < laws_used; law++) begin
        tof_bursts(law, len, 4, amplitude, 3.0);
        set_gate(law, 0, len / 4, len / 2, tof_level(amplitude) * 4, 1'b1);
        set_gate(law, 1, 0, 65535, tof_level(amplitude) * 2, 1'b1);
        set_gate(law, 2, 3 * len / 4, len, tof_level(amplitude), 1'b1);
        set_gate(law, 3, 0, 10, 100, 1'b1, 1'b1);
      end
      echo_program(laws_used, entries, 1);
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 85;
      gate_duty = 85;

      // RF AT THREE NORMALIZE SHIFTS
      shifts = '{norm_default, 0, 7};
      for (int run = 0; run < 3; run++) begin
        write_settings(start, len, 1, 0, 0, shifts[run], 8);
        commit_settings();
        echo_sweep(entries, start, len);
        tof_check_rf(run, entries, 1, len, shifts[run]);
      end

      // ENVELOPE AND GATES
      write_settings(start, len, 1, 1, 0, norm_default, 8);
      commit_settings();
      echo_sweep(entries, start, len);
      if (find_gate(3, 2, 0, r)) begin
        expect_that(!gate_crossed(r, 0) && !gate_crossed(r, 1) && gate_amp(r, 1) == 0,
                    "zero weight sum gives a silent record", r);
      end
      if (find_gate(3, 0, 0, r)) begin
        expect_that(gate_crossed(r, 1), "one normalized element crosses like a full beam", r);
      end
      echo_end(4 * entries, 3 * entries + 2);
    endtask

    // GROWTH START
    // Depth zero lies before the record, at its first sample, inside it and
    // after it, at both ends of the signed field. Half the laws normalize.
    task t_growth_start();
      int start;
      int len;
      int cases;
      int entries;
      int laws_used;
      int quarter;
      int starts[8];
      real amplitude;
      budget = 2000000;
      start_block();
      clear_counters();
      echo_start();
      echo_primary_only = 1'b1;
      start = 100;
      len = 200;
      cases = 8;
      entries = cases;
      laws_used = cases + nbeam - 1;
      quarter = 16 * nch / 4;
      amplitude = real'(adc_max) / 8.0;
      set_norm = norm_default;
      echo_laws(laws_used, 30);
      starts = '{-start, -65536, 0, len / 3, len / 3, 2 * len / 3, len + 40, 65535};

      // APERTURES
      for (int law = 0; law < laws_used; law++) begin
        int growth_start;
        bit normalize;
        growth_start = (law < cases) ? starts[law] : $urandom_range(0, len) - len / 2;
        normalize = (law < cases) ? (law != 1 && law != 4 && law != 7) : 1'b1;
        tof_aperture(law, 1'b1, 16 * (nch / 2) + 8 * (law % 3), 16, ((quarter - 16) * 65536) / len,
                     quarter, 2, growth_start, normalize);
        tof_bursts(law, len, 5, amplitude, 3.0);
        set_gate(law, 0, len / 3, len / 3, tof_level(amplitude) * 3, 1'b1);
        set_gate(law, 1, 0, 65535, tof_level(amplitude) * 2, 1'b1);
        set_gate(law, 2, 2 * len / 3, len, tof_level(amplitude) * 2, 1'b1);
        set_gate(law, 3, 4, 20, tof_level(amplitude), 1'b1, 1'b1);
      end
      echo_program(laws_used, entries, 1);
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 80;
      gate_duty = 80;

      // RF, THEN ENVELOPE
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      echo_sweep(entries, start, len);
      tof_check_rf(0, entries, 1, len, norm_default);
      write_settings(start, len, 1, 1, 0, norm_default, 8);
      commit_settings();
      echo_sweep(entries, start, len);

      // The aperture must really differ between the growth starts.
      expectations++;
      if (tof_weight_sum(laws[2], len - 1) == tof_weight_sum(laws[6], len - 1) ||
          tof_weight_sum(laws[6], 0) != tof_weight_sum(laws[6], len - 1)) begin
        npa_log::error("testbench: the growth starts give no different apertures");
      end
      echo_end(2 * entries, entries + 1);
    endtask

    // FIT SPAN
    // Every span on the same echoes. Gate A holds a wide echo in mid-record,
    // gates B and C narrow echoes six samples from either record edge, where
    // a span of 8 does not fit, and gate D a weak echo whose neighbour eight
    // samples later is stronger. The window of gate D is kept narrow because
    // the envelope of so short a burst has wide skirts. The wide echo lies more
    // than the longest Hilbert filter away from the short ones, whose
    // quadrature tails would otherwise tilt it.
    task t_fit_span();
      int start;
      int len;
      int cases;
      int entries;
      int laws_used;
      int span;
      int centre_c;
      int weak_centre[int];
      real mid[int];
      real near_start[int];
      real near_end[int];
      real error;
      real worst[4];
      gate_capture_t r;
      budget = 2000000;
      start_block();
      clear_counters();
      echo_start();
      echo_primary_only = 1'b1;
      echo_dither = 0.5;
      start = 100;
      len = 288;
      cases = echo_cases((2 * nbeam > 4) ? 2 * nbeam : 4);
      entries = cases;
      laws_used = cases + nbeam - 1;
      set_norm = norm_default;
      echo_laws(laws_used, 30);

      for (int law = 0; law < laws_used; law++) begin
        mid[law] = 150.0 + real'($urandom_range(0, 10)) + random_fraction();
        near_start[law] = 5.7 + 0.3 * random_fraction();
        near_end[law] = real'(len) - 6.3 + 0.3 * random_fraction();
        weak_centre[law] = 30 + $urandom_range(0, 6);
        add_burst(law, mid[law], 8000.0, 12.0, 8.0);
        add_burst(law, near_start[law], 6000.0, 3.0, 10.0);
        add_burst(law, near_end[law], 6000.0, 3.0, 10.0);
        add_burst(law, real'(weak_centre[law]), 2000.0, 2.0, 12.0);
        add_burst(law, real'(weak_centre[law] + 8), 8000.0, 2.0, 12.0);
        set_gate(law, 0, int'(mid[law]) - 20, 40, 2000, 1'b1);
        set_gate(law, 1, 0, 14, 1500, 1'b1);
        set_gate(law, 2, len - 14, 14, 1500, 1'b1);
        set_gate(law, 3, weak_centre[law] - 2, 5, 600, 1'b1);
      end
      echo_program(laws_used, entries, 1);
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 80;
      gate_duty = 80;

      for (int run = 0; run < 4; run++) begin
        span = 1 << run;
        echo_settings(start, len, 1, run % 2);
        wr(RegFitSpan, run, 4'hF, 0);
        commit_settings();
        echo_sweep(entries, start, len);
        worst[run] = 0.0;
        for (int e = 0; e < cases; e++) begin
          if (!find_gate(run, e, 0, r)) continue;

          // WIDE ECHO
          // A span of 1 sees too little curvature on an echo this wide to
          // promise 1/8 sample, so only its fit bit is checked.
          error = real'(gate_pos(r, 0)) / 16.0 - mid[e];
          if (abs_real(error) > worst[run]) worst[run] = abs_real(error);
          expect_that(gate_fit(r, 0) && (span == 1 || abs_real(error) <= 0.125), $sformatf(
                      "span %0d: A fit %0.3f samples from the echo centre %0.3f", span, error,
                      mid[e]), r);

          // NEAR THE EDGES
          // A span of 4 still has both outer samples inside the record.
          error = real'(gate_pos(r, 1)) / 16.0 - near_start[e];
          if (span <= 4) begin
            expect_that(gate_fit(r, 1) && abs_real(error) <= 0.5, $sformatf(
                        "span %0d: B fit %0.3f samples from the echo centre %0.3f", span, error,
                        near_start[e]), r);
          end else begin
            expect_that(!gate_fit(r, 1) && gate_pos(r, 1) % 16 == 0 && abs_real(error) <= 1.5,
                        $sformatf("span %0d: B past the record start has no fit", span), r);
          end
          error = real'(gate_pos(r, 2)) / 16.0 - near_end[e];
          if (span <= 4) begin
            expect_that(gate_fit(r, 2) && abs_real(error) <= 0.5, $sformatf(
                        "span %0d: C fit %0.3f samples from the echo centre %0.3f", span, error,
                        near_end[e]), r);
          end else begin
            expect_that(!gate_fit(r, 2) && gate_pos(r, 2) % 16 == 0 && abs_real(error) <= 1.5,
                        $sformatf("span %0d: C past the record end has no fit", span), r);
          end

          // WEAK ECHO BESIDE A STRONG ONE
          // The skirt of the strong echo can move the weak envelope peak by
          // two samples, which still leaves the strong one under c + 8.
          if (span == 1) begin
            expect_that(gate_fit(r, 3) && gate_pos(r, 3) >= 16 * weak_centre[e] - 40 &&
                            gate_pos(r, 3) <= 16 * weak_centre[e] + 40,
                        "span 1: D fits the weak echo", r);
          end else if (span == 8) begin
            centre_c = gate_pos(r, 3) / 16;
            expect_that(!gate_fit(r, 3) && gate_pos(r, 3) % 16 == 0 &&
                            centre_c >= weak_centre[e] - 3 && centre_c <= weak_centre[e] + 3,
                        "span 8: D reaches the stronger neighbour and has no fit", r);
          end
        end
        npa_log::info($sformatf(
                      "fit span %0d: worst gate A error %0.3f samples", span, worst[run]));
      end
      echo_end(4 * entries, 4 * 4 * cases - 2 * cases);
    endtask

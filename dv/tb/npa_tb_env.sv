// Testbench environment: drivers, monitor, register access and sweep helpers.
package npa_tb_env_pkg;
  timeunit 1ns; timeprecision 1ps;

  import npa_pkg::*;
  import npa_model_dpi_pkg::*;
  import npa_tb_pkg::*;

  // REGISTER FIELDS
  localparam int unsigned CmdArm = 32'h1;
  localparam int unsigned CmdDisarm = 32'h2;
  localparam int unsigned CmdAbort = 32'h4;
  localparam int unsigned CmdSwap = 32'h8;
  localparam int unsigned CmdCommit = 32'h10;
  localparam int unsigned CtrlTrigExt = 32'h1;
  localparam int unsigned CtrlSingle = 32'h2;
  localparam int unsigned CtrlTrigOutEn = 32'h4;
  localparam int unsigned StatusArmed = 32'h1;
  localparam int unsigned StatusState = 32'hE;
  localparam int unsigned StatusSwapPending = 32'h10;
  localparam int unsigned StatusCommitPending = 32'h20;
  localparam int unsigned StatusPipeIdle = 32'h40;
  localparam int unsigned ErrModelBits = 32'h1BE;  // bits that follow from writes, strobes and shots
  localparam int unsigned IrqAll = 32'hFF;
  localparam int unsigned IrqCounterBits = (1 << IrqOverrun) | (1 << IrqTrunc) | (1 << IrqGateDrop);
  localparam int TDrain = 512;
  localparam int EchoShape[7] = '{-1, 3, -6, 8, -6, 3, -1};  // eighths of the amplitude

  class npa_env;
    virtual npa_tb_if vif;
    string test_name;
    int seed;

    // BUILD
    int nch;
    int cps;
    int nbeam;
    int adc_w;
    int dly_depth;
    int nlaw;
    int dly_max;
    int bank_laws;
    int adc_max;
    int norm_default;
    int hilbert_count;  // N_H
    int filter_roll;  // R, also START_MIN

    // MODEL AND SCOREBOARDS
    chandle model;
    npa_rec_sb rec_sb;
    npa_gate_sb gate_sb;

    // TIME AND RESET
    longint cycle;  // index of the cycle that ends at the next rising edge
    longint budget;
    bit dut_in_reset;
    int reset_edges;

    // ADC DRIVER
    bit adc_run;
    bit adc_manual;
    int adc_wait;
    int adc_extra;
    int adc_noise;
    bit adc_clip_ovr;
    int adc_dc[MaxNch];
    bit ovr_next[MaxNch];
    int echo_map[int];  // channel * 2^20 + position

    // SHOTS SEEN ON TRIG_O
    longint last_strobe_cycle;
    int wall_next;
    bit shot_valid;
    int shot_f;
    int fires_seen;
    longint fire_cycles[$];
    int fire_entries[$];
    bit trig_prev;
    int trig_len;
    longint fire_from[MaxNch][$];  // pulse windows of every shot still open, per channel
    longint fire_to[MaxNch][$];
    longint fire_shot[MaxNch][$];  // fire cycle of the shot each pulse belongs to
    longint shot_windows[$];  // fire cycles of the shots whose window is open
    int shot_windows_max;  // most shot windows open at once
    int fire_errors;
    int fire_pulses;
    logic [MaxNch-1:0] fire_prev;

    // STREAM SINKS
    int rec_duty;
    int gate_duty;
    longint rec_stall_until;
    longint gate_stall_until;
    longint last_valid_cycle;
    bit rec_hold;
    bit gate_hold;
    logic [AxisDw+TuserW+1:0] rec_held;
    logic [AxisDw+TuserW+1:0] gate_held;

    // END CHECK MASKS
    // ERR and IRQ_STATUS bits compared with the model at the end, and ERR bits
    // that the test itself caused.
    int unsigned err_model_mask;
    int unsigned irq_model_mask;
    int unsigned err_allowed;

    // EXTERNAL TRIGGER
    longint trig_rise_cycle;

    // AXI MASTER
    int axi_jitter;  // percent of transfers with gaps and late ready
    longint last_aw_cycle;
    longint last_w_cycle;
    longint last_ar_cycle;
    longint last_b_cycle;
    longint last_read_start;  // AR handshake, or the cycle after the B handshake of a write served first
    longint last_write_h;  // cycle of the later AW or W handshake of the last write
    event write_served;
    bit commit_when_idle;  // a COMMIT write applies in cycle h + 2
    bit commit_watch;  // commit cycle taken from the first irq_o after a COMMIT write
    longint commit_cycle;
    bit written[int];  // law and sequence words written since time zero

    // PROGRAMMED LAWS, TABLES AND SETTINGS
    npa_law laws[int];
    int seq_word[int];  // table * 1024 + entry
    int active_table;
    int shadow_start;
    int shadow_norm;
    int shadow_width;
    int set_start;
    int set_norm;
    int set_width;

    function new(virtual npa_tb_if vif, string test_name, int seed, int nch, int cps, int nbeam,
                 int adc_w, int dly_depth, int nlaw);
      this.vif = vif;
      this.test_name = test_name;
      this.seed = seed;
      this.nch = nch;
      this.cps = cps;
      this.nbeam = nbeam;
      this.adc_w = adc_w;
      this.dly_depth = dly_depth;
      this.nlaw = nlaw;
      dly_max = dly_depth - int'(DlyGuard);
      bank_laws = nlaw / 2;
      adc_max = (1 << (adc_w - 1)) - 1;
      norm_default = $clog2(nch);
      hilbert_count = spec_hilbert_count(cps);
      filter_roll = spec_roll(cps);
      model = npa_model_new(nch, cps, nbeam, adc_w, dly_depth, nlaw);
      rec_sb = new(model, nbeam);
      gate_sb = new(model, nbeam);
      cycle = 0;
      budget = 200000;
      dut_in_reset = 1'b1;
      reset_edges = 0;
      adc_run = 1'b0;
      adc_manual = 1'b0;
      adc_wait = 0;
      adc_extra = 0;
      adc_noise = 8;
      adc_clip_ovr = 1'b1;
      foreach (adc_dc[ch]) begin
        adc_dc[ch]   = 0;
        ovr_next[ch] = 1'b0;
      end
      fires_seen = 0;
      shot_windows_max = 0;
      fire_errors = 0;
      fire_pulses = 0;
      rec_duty = 100;
      gate_duty = 100;
      rec_stall_until = 0;
      gate_stall_until = 0;
      last_valid_cycle = 0;
      axi_jitter = 30;
      err_model_mask = ErrModelBits;
      irq_model_mask = IrqAll & ~IrqCounterBits;
      err_allowed = 0;
      trig_rise_cycle = 0;
      last_aw_cycle = 0;
      last_w_cycle = 0;
      last_ar_cycle = 0;
      last_b_cycle = -1;
      last_read_start = 0;
      last_write_h = 0;
      commit_when_idle = 1'b0;
      commit_watch = 1'b0;
      commit_cycle = -1;
      clear_shot_state();
      npa_log::info($sformatf(
                    "%s seed %0d NCH %0d CPS %0d NBEAM %0d ADC_W %0d DLY_DEPTH %0d NLAW %0d (N_H %0d, R %0d)",
                    test_name,
                    seed,
                    nch,
                    cps,
                    nbeam,
                    adc_w,
                    dly_depth,
                    nlaw,
                    hilbert_count,
                    filter_roll
                    ));
    endfunction

    // Index of the cycle that ends at the rising edge the caller has just waited for.
    function longint edge_cycle();
      return (longint'($time) - 1) / 2;
    endfunction

    function void clear_shot_state();
      wall_next = 0;
      shot_valid = 1'b0;
      shot_f = 0;
      last_strobe_cycle = -1000;
      trig_prev = 1'b0;
      trig_len = 0;
      rec_hold = 1'b0;
      gate_hold = 1'b0;
      fire_prev = '0;
      for (int ch = 0; ch < MaxNch; ch++) begin
        fire_from[ch].delete();
        fire_to[ch].delete();
        fire_shot[ch].delete();
      end
      shot_windows.delete();
      active_table = 0;
      shadow_start = filter_roll;
      shadow_norm = norm_default;
      shadow_width = 8;
      set_start = filter_roll;
      set_norm = norm_default;
      set_width = 8;
    endfunction

    task start();
      npa_model_reset(model);
      fork
        monitor_loop();
        reset_loop();
        adc_loop();
        sink_loop();
      join_none
    endtask

    // RESET TRACKING
    // The internal reset ends on the second rising edge after rst_n rises.
    task reset_loop();
      forever begin
        @(negedge vif.rst_n);
        dut_in_reset = 1'b1;
        reset_edges  = 0;
        npa_model_reset(model);
        rec_sb.dut_reset();
        gate_sb.dut_reset();
        clear_shot_state();
      end
    endtask

    // MONITOR
    // One process samples every output in a fixed order: the fire first, then
    // the strobe of the same cycle, so that the model sees them as the block does.
    task monitor_loop();
      forever begin
        @(posedge vif.clk);
        // A random start can leave the internal reset low from time zero, so
        // no edge resets the flops before the first clock edge. The flops are
        // level-sensitive in silicon, so the first edge is not checked.
        if (cycle == 0);
        else if (!vif.rst_n || dut_in_reset) check_quiet_in_reset();
        else monitor_cycle();
        if (vif.rst_n && dut_in_reset) begin
          reset_edges++;
          if (reset_edges == 2) dut_in_reset = 1'b0;
        end
        cycle++;
        if (cycle > budget) begin
          $fatal(1, "[tb] %s: cycle budget of %0d exceeded", test_name, budget);
        end
      end
    endtask

    function void check_quiet_in_reset();
      if (vif.awready !== 1'b0 || vif.wready !== 1'b0 || vif.arready !== 1'b0 ||
          vif.rec_tvalid !== 1'b0 || vif.gate_tvalid !== 1'b0 || vif.fire !== '0 ||
          vif.trig_out !== 1'b0 || vif.irq !== 1'b0) begin
        npa_log::error($sformatf(
                       "cycle %0d in reset: awready %b wready %b arready %b rec_tvalid %b gate_tvalid %b trig_o %b irq_o %b fire_o %h",
                       cycle,
                       vif.awready,
                       vif.wready,
                       vif.arready,
                       vif.rec_tvalid,
                       vif.gate_tvalid,
                       vif.trig_out,
                       vif.irq,
                       vif.fire
                       ));
      end
    endfunction

    function int adc_value(logic [15:0] word);
      int value;
      value = int'(word) & ((1 << adc_w) - 1);
      if (value >= (1 << (adc_w - 1))) value -= (1 << adc_w);
      return value;
    endfunction

    function void monitor_cycle();
      int adc_values  [128];
      int ovr_values  [128];

      if ($isunknown(
              {
                vif.rec_tvalid,
                vif.gate_tvalid,
                vif.trig_out,
                vif.irq,
                vif.bvalid,
                vif.rvalid,
                vif.awready,
                vif.wready,
                vif.arready
              }
          )) begin
        npa_log::error($sformatf("cycle %0d: unknown value on a control output", cycle));
      end

      // TRIGGER OUT AND FIRE
      if (vif.trig_out && !trig_prev) on_trig_out();
      if (vif.trig_out) begin
        trig_len++;
        if (trig_len == TrigOutLen + 1) begin
          npa_log::error($sformatf(
                         "cycle %0d: trig_o high for more than %0d cycles", cycle, TrigOutLen));
        end
      end else if (trig_prev) begin
        if (trig_len != TrigOutLen) begin
          npa_log::error(
              $sformatf(
              "cycle %0d: trig_o was high for %0d cycles, expected %0d", cycle, trig_len, TrigOutLen
              ));
        end
        trig_len = 0;
      end
      trig_prev = vif.trig_out;

      check_fire();
      fire_pulses += $countones(vif.fire & ~fire_prev);
      fire_prev = vif.fire;

      // COMMIT SEEN ON IRQ_O
      // With IRQ_ENABLE at COMMIT alone, irq_o first reads 1 in cycle c + 1. The
      // model gets c before the strobe of this cycle, which already uses the new values.
      if (commit_watch && vif.irq === 1'b1) begin
        commit_watch = 1'b0;
        commit_cycle = cycle - 1;
        npa_model_commit_at(model, commit_cycle);
      end

      // ADC STROBE
      if (vif.adc_strobe) begin
        for (int ch = 0; ch < 128; ch++) begin
          adc_values[ch] = 0;
          ovr_values[ch] = 0;
        end
        for (int ch = 0; ch < nch; ch++) begin
          adc_values[ch] = adc_value(vif.adc_data[ch]);
          ovr_values[ch] = int'(vif.adc_ovr[ch]);
        end
        npa_model_strobe_at(model, cycle, adc_values, ovr_values);
        last_strobe_cycle = cycle;
        wall_next++;
      end

      // STREAMS
      if (rec_hold && {vif.rec_tvalid, vif.rec_tlast, vif.rec_tuser, vif.rec_tdata} !== rec_held) begin
        npa_log::error($sformatf("cycle %0d: record beat changed or withdrawn before tready", cycle
                       ));
      end
      if (gate_hold && {vif.gate_tvalid, vif.gate_tlast, vif.gate_tuser, vif.gate_tdata} !== gate_held) begin
        npa_log::error($sformatf("cycle %0d: gate beat changed or withdrawn before tready", cycle));
      end
      if (vif.rec_tvalid && vif.rec_tready) begin
        rec_sb.beat(vif.rec_tdata, vif.rec_tuser, vif.rec_tlast, cycle);
      end
      if (vif.gate_tvalid && vif.gate_tready) begin
        gate_sb.beat(vif.gate_tdata, vif.gate_tuser, vif.gate_tlast, cycle);
      end
      if (vif.rec_tvalid || vif.gate_tvalid) last_valid_cycle = cycle;
      rec_hold  = vif.rec_tvalid && !vif.rec_tready;
      rec_held  = {vif.rec_tvalid, vif.rec_tlast, vif.rec_tuser, vif.rec_tdata};
      gate_hold = vif.gate_tvalid && !vif.gate_tready;
      gate_held = {vif.gate_tvalid, vif.gate_tlast, vif.gate_tuser, vif.gate_tdata};
    endfunction

    function void on_trig_out();
      longint fire_cycle;
      int entry;
      int start[MaxNch];
      int width[MaxNch];
      bit pulse[MaxNch];
      fire_cycle = cycle - TxLat;
      if (last_strobe_cycle != fire_cycle) begin
        npa_log::error($sformatf(
                       "cycle %0d: trig_o rose but the last strobe was in cycle %0d, not T_TX = %0d cycles earlier",
                       cycle,
                       last_strobe_cycle,
                       TxLat
                       ));
      end
      shot_valid = 1'b1;
      shot_f = wall_next - 1;
      entry = npa_model_fire(model);
      fires_seen++;
      fire_cycles.push_back(fire_cycle);
      fire_entries.push_back(entry);
      if (entry < 0) begin
        npa_log::error($sformatf(
                       "cycle %0d: the block fired a shot that the model does not expect", cycle));
      end else begin
        build_scene(entry);
      end

      // PULSES OF THIS SHOT
      shot_windows.push_back(fire_cycle);
      if (shot_windows.size() > shot_windows_max) shot_windows_max = shot_windows.size();
      for (int ch = 0; ch < nch; ch++) begin
        pulse[ch] = (npa_model_fire_times(model, ch, start[ch], width[ch]) != 0);
        if (pulse[ch] && width[ch] > 0) begin
          fire_from[ch].push_back(fire_cycle + start[ch]);
          fire_to[ch].push_back(fire_cycle + start[ch] + width[ch] - 1);
          fire_shot[ch].push_back(fire_cycle);
        end
      end
      if (entry >= 0) check_fire_times(entry, pulse, start, width);
    endfunction

    // FIRE CHECK
    // Pulses of up to TX_WINDOW / T_PRF_MIN + 1 shots are pending at once, so
    // fire_o is compared with the union of the pulses of every open shot.
    function void check_fire();
      bit expect_fire;
      bit in_window;
      string pending;
      while (shot_windows.size() != 0 && cycle >= shot_windows[0] + TxLat + TxWindow) begin
        void'(shot_windows.pop_front());
      end
      in_window = 1'b0;
      foreach (shot_windows[i]) begin
        if (cycle >= shot_windows[i] + TxLat && cycle < shot_windows[i] + TxLat + TxWindow) begin
          in_window = 1'b1;
        end
      end

      for (int ch = 0; ch < nch; ch++) begin
        expect_fire = 1'b0;
        for (int i = fire_to[ch].size() - 1; i >= 0; i--) begin
          if (cycle >= fire_from[ch][i] && cycle <= fire_to[ch][i]) expect_fire = 1'b1;
        end
        if (vif.fire[ch] !== expect_fire) begin
          fire_errors++;
          if (fire_errors <= 8) begin
            pending = "";
            for (int i = 0; i < fire_to[ch].size(); i++) begin
              if (i != 0) pending = {pending, ","};
              pending = {
                pending,
                $sformatf(
                    " %0d..%0d after the shot of cycle %0d",
                    fire_from[ch][i] - fire_shot[ch][i],
                    fire_to[ch][i] - fire_shot[ch][i],
                    fire_shot[ch][i]
                )
              };
            end
            if (pending == "") pending = " none";
            npa_log::error($sformatf(
                           "cycle %0d: fire_o[%0d] is %b, expected %b (pending pulses:%s)",
                           cycle,
                           ch,
                           vif.fire[ch],
                           expect_fire,
                           pending
                           ));
          end
        end
        if (vif.fire[ch] === 1'b1 && shot_valid && !in_window) begin
          npa_log::error($sformatf(
                         "cycle %0d: fire_o[%0d] outside the window of every shot", cycle, ch));
        end
        for (int i = fire_to[ch].size() - 1; i >= 0; i--) begin
          if (fire_to[ch][i] <= cycle) begin
            fire_from[ch].delete(i);
            fire_to[ch].delete(i);
            fire_shot[ch].delete(i);
          end
        end
      end
    endfunction

    // The pulses the model predicts must also follow from the transmit law
    // that the testbench wrote.
    function void check_fire_times(int entry, bit pulse[MaxNch], int start[MaxNch],
                                   int width[MaxNch]);
      int tx;
      int law_start;
      int law_width;
      if (!seq_word.exists(active_table * 1024 + entry)) return;
      tx = seq_word[active_table*1024+entry] & 8'hFF;
      if (!laws.exists(tx)) return;
      for (int ch = 0; ch < nch; ch++) begin
        law_start = int'(TxLat) + laws[tx].tx_delay[ch];
        law_width = int'(TxWindow) - laws[tx].tx_delay[ch];
        if (law_width > set_width) law_width = set_width;
        if (!laws[tx].tx_en[ch]) begin
          if (pulse[ch]) begin
            npa_log::error(
                $sformatf(
                "entry %0d channel %0d: the model fires a channel whose TX_EN is clear", entry, ch
                ));
          end
        end else if (!pulse[ch] || start[ch] != law_start || width[ch] != law_width) begin
          npa_log::error($sformatf(
                         "entry %0d channel %0d: the model's pulse %0d+%0d differs from the law's %0d+%0d",
                         entry,
                         ch,
                         pulse[ch] ? start[ch] : -1,
                         pulse[ch] ? width[ch] : 0,
                         law_start,
                         law_width
                         ));
        end
      end
    endfunction

    // SCENE
    // Each receive law carries one echo, placed on every channel at the law's
    // own integer delay so that it adds up coherently in that law's beam.
    function int rx_law(int first, int beam);
      return (first & bank_laws) | ((first + beam) % bank_laws);
    endfunction

    function void build_scene(int entry);
      int word;
      int first;
      int law;
      int position;
      int key;
      echo_map.delete();
      if (!seq_word.exists(active_table * 1024 + entry)) return;
      word  = seq_word[active_table*1024+entry];
      first = (word >> 8) & 8'hFF;
      for (int b = 0; b < nbeam; b++) begin
        law = rx_law(first, b);
        if (laws.exists(law) && laws[law].echo_n >= 0) begin
          for (int ch = 0; ch < nch; ch++) begin
            for (int k = 0; k < 7; k++) begin
              position = set_start + laws[law].echo_n - laws[law].delay[ch] + k - 3;
              if (position >= 4) begin
                key = ch * (1 << 20) + position;
                if (!echo_map.exists(key)) echo_map[key] = 0;
                echo_map[key] += (laws[law].echo_amp * EchoShape[k]) / 8;
              end
            end
          end
        end
      end
    endfunction

    // ADC DRIVER
    // A strobe is driven at least two cycles after the previous one was
    // sampled, so wall_next is settled when the position is worked out.
    task adc_loop();
      forever begin
        @(posedge vif.clk);
        if (!adc_manual) begin
          if (adc_run && adc_wait <= 0) begin
            drive_strobe();
            adc_wait  = cps - 1 + adc_extra;
            adc_extra = 0;
          end else begin
            vif.adc_strobe <= 1'b0;
            vif.adc_ovr <= '0;
            if (adc_run) adc_wait--;
            else adc_wait = adc_extra;
          end
        end
      end
    endtask

    task drive_strobe();
      int position;
      int value;
      logic [MaxNch-1:0][15:0] data;
      logic [MaxNch-1:0] over;
      position = wall_next - shot_f;
      data = '0;
      over = '0;
      for (int ch = 0; ch < nch; ch++) begin
        value = adc_dc[ch];
        if (adc_noise > 0) value += $urandom_range(0, 2 * adc_noise) - adc_noise;
        if (shot_valid && position >= 0 && echo_map.exists(ch * (1 << 20) + position)) begin
          value += echo_map[ch*(1<<20)+position];
        end
        over[ch] = ovr_next[ch];
        ovr_next[ch] = 1'b0;
        if (value > adc_max) begin
          value = adc_max;
          over[ch] = over[ch] | adc_clip_ovr;
        end
        if (value < -adc_max - 1) begin
          value = -adc_max - 1;
          over[ch] = over[ch] | adc_clip_ovr;
        end
        data[ch] = value[15:0];
      end
      vif.adc_data <= data;
      vif.adc_ovr <= over;
      vif.adc_strobe <= 1'b1;
    endtask

    // STREAM SINKS
    task sink_loop();
      forever begin
        @(posedge vif.clk);
        vif.rec_tready  <= (cycle < rec_stall_until) ? 1'b0 : ($urandom_range(0, 99) < rec_duty);
        vif.gate_tready <= (cycle < gate_stall_until) ? 1'b0 : ($urandom_range(0, 99) < gate_duty);
      end
    endtask

    // AXI4-LITE MASTER
    // The raw tasks return a response of -1 when a reset cuts the transfer off.
    // A write given to the model with to_model has its BRESP checked here. Tests
    // that decide themselves when the model sees a write leave it clear.
    task axi_write_raw(input int unsigned addr, input int unsigned data, input bit [3:0] strb,
                       output int resp, input bit to_model = 1'b0);
      int aw_delay;
      int w_delay;
      int b_delay;
      int b_wait;
      int n;
      bit aw_done;
      bit w_done;
      int model_resp;
      aw_delay = 0;
      w_delay  = 0;
      b_delay  = 0;
      if ($urandom_range(0, 99) < axi_jitter) begin
        case ($urandom_range(
            0, 2
        ))
          0: w_delay = $urandom_range(1, 4);
          1: aw_delay = $urandom_range(1, 4);
          default: ;
        endcase
        b_delay = $urandom_range(1, 4);
      end
      aw_done = 1'b0;
      w_done = 1'b0;
      b_wait = 0;
      n = 0;
      resp = -1;
      vif.bready <= (b_delay == 0);
      forever begin
        if (!aw_done && n >= aw_delay) begin
          vif.awvalid <= 1'b1;
          vif.awaddr  <= addr[AxiAw-1:0];
        end
        if (!w_done && n >= w_delay) begin
          vif.wvalid <= 1'b1;
          vif.wdata  <= data;
          vif.wstrb  <= strb;
        end
        @(posedge vif.clk);
        if (!vif.rst_n || dut_in_reset) begin
          vif.awvalid <= 1'b0;
          vif.wvalid  <= 1'b0;
          vif.bready  <= 1'b0;
          return;
        end
        if (vif.bvalid && !(aw_done && w_done)) begin
          npa_log::error(
              $sformatf(
              "cycle %0d: BVALID before the address and data of the write were taken", edge_cycle()
              ));
        end
        if (vif.bvalid && vif.bready) begin
          resp = int'(vif.bresp);
          last_b_cycle = edge_cycle();
          vif.bready <= 1'b0;
          if (to_model && resp != model_resp) begin
            npa_log::error($sformatf(
                           "write %06h data %08h strb %h served in cycle %0d: BRESP %0d, the model gives %0d",
                           addr,
                           data,
                           strb,
                           last_write_h,
                           resp,
                           model_resp
                           ));
          end
          return;
        end
        if (vif.awvalid && vif.awready) begin
          aw_done = 1'b1;
          last_aw_cycle = edge_cycle();
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1'b1;
          last_w_cycle = edge_cycle();
          vif.wvalid <= 1'b0;
        end

        // The model takes the write in the cycle the later handshake completes.
        if (aw_done && w_done && (last_aw_cycle == edge_cycle() || last_w_cycle == edge_cycle())) begin
          last_write_h = edge_cycle();
          if (to_model) begin
            model_resp =
                npa_model_axi_write_at(model, last_write_h, int'(addr), int'(data), int'(strb));
          end
          if (to_model && commit_when_idle && addr == RegCmd && (data & CmdCommit) != 0 && strb[0]) begin
            npa_model_commit_at(model, last_write_h + 2);
          end
          ->write_served;
        end
        if (vif.bvalid && !vif.bready) begin
          if (b_wait >= b_delay) vif.bready <= 1'b1;
          b_wait++;
        end
        n++;
      end
    endtask

    // A read with jitter clear draws no random numbers, so the environment's own
    // reads leave the stimulus of a test unchanged.
    task axi_read_raw(input int unsigned addr, output int unsigned data, output int resp,
                      input bit jitter = 1'b1);
      int ar_delay;
      int r_delay;
      int r_wait;
      int n;
      bit ar_done;
      ar_delay = 0;
      r_delay  = 0;
      if (jitter && $urandom_range(0, 99) < axi_jitter) begin
        ar_delay = $urandom_range(0, 3);
        r_delay  = $urandom_range(1, 4);
      end
      ar_done = 1'b0;
      r_wait = 0;
      n = 0;
      resp = -1;
      data = 0;
      vif.rready <= (r_delay == 0);
      forever begin
        if (!ar_done && n >= ar_delay) begin
          vif.arvalid <= 1'b1;
          vif.araddr  <= addr[AxiAw-1:0];
        end
        @(posedge vif.clk);
        if (!vif.rst_n || dut_in_reset) begin
          vif.arvalid <= 1'b0;
          vif.rready  <= 1'b0;
          return;
        end
        if (vif.rvalid && !ar_done) begin
          npa_log::error($sformatf(
                         "cycle %0d: RVALID before the read address was taken", edge_cycle()));
        end
        if (vif.rvalid && vif.rready) begin
          resp = int'(vif.rresp);
          data = vif.rdata;
          last_read_start = (last_b_cycle >= last_ar_cycle) ? last_b_cycle + 1 : last_ar_cycle;
          vif.rready <= 1'b0;
          return;
        end
        if (vif.arvalid && vif.arready) begin
          ar_done = 1'b1;
          last_ar_cycle = edge_cycle();
          vif.arvalid <= 1'b0;
        end
        if (vif.rvalid && !vif.rready) begin
          if (r_wait >= r_delay) vif.rready <= 1'b1;
          r_wait++;
        end
        n++;
      end
    endtask

    // Registers whose value depends on timing that the model does not see.
    function bit reg_predicted(int unsigned addr);
      if (addr == RegStatus || addr == RegErr || addr == RegIrqStatus) return 1'b0;
      if (addr >= RegOvrCh0 && addr < RegOvrCh0 + 16) return 1'b0;
      if (addr >= RegCntOverrun && addr <= RegCntSkipped) return 1'b0;
      if (is_memory(addr)) return written.exists(addr >> 2);
      return 1'b1;
    endfunction

    function bit is_memory(int unsigned addr);
      return (addr >= RegSeqTable0 && addr < RegSeqTable1 + 1024) || addr >= RegLawBase;
    endfunction

    task wr(input int unsigned addr, input int unsigned data, input bit [3:0] strb = 4'hF,
            input int expect_resp = -1);
      int resp;
      axi_write_raw(addr, data, strb, resp, 1'b1);
      if (resp < 0) return;
      if (expect_resp >= 0 && resp != expect_resp) begin
        npa_log::error($sformatf(
                       "write %06h data %08h strb %h: BRESP %0d, expected %0d",
                       addr,
                       data,
                       strb,
                       resp,
                       expect_resp
                       ));
      end
      if (resp == 0 && is_memory(addr) && strb == 4'hF) written[addr>>2] = 1'b1;
    endtask

    task rd(input int unsigned addr, output int unsigned data, input int expect_resp = -1,
            input bit compare = 1'b1);
      int resp;
      int model_resp;
      int model_data;
      axi_read_raw(addr, data, resp);
      if (resp < 0) return;
      model_resp = npa_model_axi_read_at(model, last_read_start, int'(addr), model_data);
      if (resp != model_resp) begin
        npa_log::error($sformatf("read %06h: RRESP %0d, the model gives %0d", addr, resp, model_resp
                       ));
      end
      if (expect_resp >= 0 && resp != expect_resp) begin
        npa_log::error($sformatf("read %06h: RRESP %0d, expected %0d", addr, resp, expect_resp));
      end
      if (compare && resp == 0 && reg_predicted(addr) && data != model_data) begin
        npa_log::error($sformatf(
                       "read %06h: data %08h, the model gives %08h", addr, data, model_data));
      end
      if (resp == 2 && !is_memory(addr) && data != 0) begin
        npa_log::error($sformatf("read %06h: SLVERR with data %08h, expected 0", addr, data));
      end
    endtask

    // Read and compare with a value taken from the specification.
    task rd_expect(input int unsigned addr, input int unsigned expected,
                   input int unsigned mask = 32'hFFFF_FFFF, input string what = "");
      int unsigned data;
      rd(addr, data, 0);
      if ((data & mask) != (expected & mask)) begin
        npa_log::error(
            $sformatf(
            "read %06h %s: %08h, expected %08h (mask %08h)", addr, what, data, expected, mask));
      end
    endtask

    // Read a register that the model cannot always predict and compare under a mask.
    task rd_model(input int unsigned addr, input int unsigned mask, output int unsigned data);
      int model_data;
      int resp;
      axi_read_raw(addr, data, resp);
      if (resp < 0) return;
      void'(npa_model_axi_read_at(model, last_read_start, int'(addr), model_data));
      if (resp != 0) npa_log::error($sformatf("read %06h: RRESP %0d", addr, resp));
      if ((data & mask) != (model_data & mask)) begin
        npa_log::error(
            $sformatf(
            "read %06h: %08h, the model gives %08h (mask %08h)", addr, data, model_data, mask));
      end
    endtask

    task poll(input int unsigned addr, input int unsigned mask, input int unsigned value,
              input int max_cycles, input string what);
      int unsigned data;
      int resp;
      longint stop;
      stop = cycle + max_cycles;
      forever begin
        axi_read_raw(addr, data, resp);
        if (resp < 0) return;
        if ((data & mask) == value) return;
        if (cycle > stop) begin
          npa_log::error(
              $sformatf(
              "%s: register %06h still %08h after %0d cycles", what, addr, data, max_cycles));
          return;
        end
        repeat (8) @(posedge vif.clk);
      end
    endtask

    task wait_cycles(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    // EXTERNAL TRIGGER
    // The pin rises between clock edges and stays high for a few cycles.
    task ext_trigger();
      @(negedge vif.clk);
      vif.trig_in = 1'b1;
      trig_rise_cycle = edge_cycle() + 1;
      repeat (4) @(negedge vif.clk);
      vif.trig_in = 1'b0;
    endtask

    // RESET
    task release_reset();
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      @(posedge vif.clk);
      @(posedge vif.clk);
    endtask

    task start_block();
      repeat (3) @(posedge vif.clk);
      release_reset();
      adc_run = 1'b1;
    endtask

    // Assert reset between clock edges and check that the outputs fall at once.
    task reset_in_traffic(int hold_cycles);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      #0.2;
      check_quiet_in_reset();
      repeat (hold_cycles) @(posedge vif.clk);
    endtask

    // LAWS AND SEQUENCES
    function int t_prf_min(int start, int len);
      return int'(TSetup) + nbeam + (start + len + filter_roll + int'(DMin)) * cps;
    endfunction

    function int unsigned seq_addr(int table_sel, int entry);
      return RegSeqTable0 + 32'h400 * table_sel + 4 * entry;
    endfunction

    function int unsigned law_addr(int law, int offset);
      return RegLawBase + 32'h4000 * law + offset;
    endfunction

    function longint beam_peak_estimate(npa_law law, int amp, int norm);
      longint sum_w;
      sum_w = 0;
      for (int ch = 0; ch < nch; ch++) sum_w += law.apod[ch];
      return (longint'(4 * amp) * longint'(1 << (16 - adc_w)) * sum_w) >>> (6 + norm);
    endfunction

    function npa_law make_rx_law(int max_delay, int echo_min, int amp, int len, int norm);
      npa_law_gen gen;
      npa_law law;
      longint peak;
      int threshold;
      gen = new(nch, max_delay, len, echo_min);
      if (!gen.randomize()) npa_log::error("law generator: randomize failed");
      law = gen.law;
      law.echo_amp = amp;
      peak = beam_peak_estimate(law, amp, norm);
      threshold = int'(peak / 128);
      if (threshold < 1) threshold = 1;
      if (threshold > 65535) threshold = 65535;

      // GATES
      law.gate_start[0] = (law.echo_n > 12) ? law.echo_n - 12 : 0;
      law.gate_len[0] = 40;
      law.gate_thr[0] = threshold;
      law.gate_en[0] = 1'b1;
      law.gate_start[1] = 2;
      law.gate_len[1] = 24;
      law.gate_thr[1] = (threshold / 2 > 0) ? threshold / 2 : 1;
      law.gate_en[1] = 1'b1;
      law.gate_follow[1] = 1'b1;
      law.gate_start[2] = 0;
      law.gate_len[2] = len;
      law.gate_thr[2] = (threshold * 3 > 65535) ? 65535 : threshold * 3;
      law.gate_en[2] = 1'b1;
      law.gate_start[3] = len / 2;
      law.gate_len[3] = len;
      law.gate_thr[3] = threshold;
      law.gate_en[3] = $urandom_range(0, 1);
      law.gate_follow[3] = $urandom_range(0, 1);
      return law;
    endfunction

    function npa_law make_tx_law(int max_tx);
      npa_law law;
      law = new();
      for (int ch = 0; ch < nch; ch++) begin
        law.tx_delay[ch] = $urandom_range(0, max_tx);
        law.tx_en[ch] = ($urandom_range(0, 7) != 0);
        law.apod[ch] = $urandom_range(0, 1023);
        law.delay[ch] = 0;
      end
      return law;
    endfunction

    task program_law(int law_index);
      npa_law law;
      bit [63:0] word;
      law = laws[law_index];
      for (int ch = 0; ch < nch; ch++) begin
        word = law.knot_word(0, ch);
        wr(law_addr(law_index, 8 * ch), word[31:0], 4'hF, 0);
        wr(law_addr(law_index, 8 * ch + 4), word[63:32], 4'hF, 0);
      end
      if (law.junk_knots) begin
        for (int k = 1; k < KnotN; k++) begin
          for (int ch = 0; ch < nch; ch += 7) begin
            word = law.knot_word(k, ch);
            wr(law_addr(law_index, 8 * (128 * k + ch)), word[31:0], 4'hF, 0);
            wr(law_addr(law_index, 8 * (128 * k + ch) + 4), word[63:32], 4'hF, 0);
          end
        end
      end
      for (int ch = 0; ch < nch; ch++) begin
        wr(law_addr(law_index, 32'h2000 + 4 * ch), law.txap_word(ch), 4'hF, 0);
      end
      for (int w = 0; w < 16; w++)
        wr(law_addr(law_index, 32'h2200 + 4 * w), law.header_word(w), 4'hF, 0);
    endtask

    task program_entry(int table_sel, int entry, int tx, int first);
      int unsigned word;
      word = (tx & 8'hFF) | ((first & 8'hFF) << 8);
      wr(seq_addr(table_sel, entry), word, 4'hF, 0);
      seq_word[table_sel*1024+entry] = word;
    endtask

    // Receive laws first..first+count-1 of one bank and one transmit law.
    task make_laws(int bank, int first, int count, int tx, int max_delay, int echo_min, int amp,
                   int len, int norm);
      int law;
      for (int i = 0; i < count; i++) begin
        law = bank * bank_laws + (first + i) % bank_laws;
        laws[law] = make_rx_law(max_delay, echo_min, amp, len, norm);
        laws[law].junk_knots = (i % 5 == 2);
        program_law(law);
      end
      laws[bank*bank_laws+tx] = make_tx_law(200);
      program_law(bank * bank_laws + tx);
    endtask

    // Entries whose receive windows overlap, reusing at most 12 windows, and
    // entry 1 wrapping at the end of the bank.
    task setup_bank_sweep(int bank, int table_sel, int entries, int start, int len, int norm,
                          int max_delay, int amp);
      int tx;
      int echo_min;
      int windows;
      tx = bank_laws - 8;
      echo_min = max_delay - start + 8;
      if (echo_min < 8) echo_min = 8;
      windows = (entries < 12) ? entries : 12;
      make_laws(bank, 0, windows + nbeam - 1, tx, max_delay, echo_min, amp, len, norm);
      make_laws(bank, bank_laws - 2, nbeam > 1 ? 2 : 1, tx + 1, max_delay, echo_min, amp, len,
                norm);
      for (int e = 0; e < entries; e++) begin
        if (e == 1)
          program_entry(table_sel, e, bank * bank_laws + tx + 1, bank * bank_laws + bank_laws - 2);
        else program_entry(table_sel, e, bank * bank_laws + tx, bank * bank_laws + e % windows);
      end
    endtask

    // SWEEP CONFIGURATION AND SETTINGS
    task set_sweep(int table_sel, bit bank_a, bit bank_b, int len, bit wait_apply = 1'b1);
      wr(RegSweepNext, (table_sel & 1) | (bank_a << 1) | (bank_b << 2) | ((len & 9'h1FF) << 16),
         4'hF, 0);
      wr(RegCmd, CmdSwap, 4'hF, 0);
      if (wait_apply) begin
        poll(RegStatus, StatusSwapPending, 0, 400000, "swap");
        npa_model_sync(model);
        active_table = table_sel;
      end
    endtask

    task write_settings(int start, int len, int decim, int envelope, int dc_shift, int norm,
                        int pulse_width);
      wr(RegStartDelay, start, 4'hF, 0);
      wr(RegRecLen, len, 4'hF, 0);
      wr(RegDecim, decim, 4'hF, 0);
      wr(RegMode, envelope, 4'hF, 0);
      wr(RegDcShift, dc_shift, 4'hF, 0);
      wr(RegNormShift, norm, 4'hF, 0);
      wr(RegPulseWidth, pulse_width, 4'hF, 0);
      shadow_start = (start < filter_roll) ? filter_roll : start;
      shadow_norm  = norm;
      shadow_width = (pulse_width == 0) ? 1 : pulse_width;
    endtask

    // Strobes pause around a commit so that the DC filter and gain trims
    // change on a strobe that the model can name.
    // On an idle block with an idle pipeline the commit applies in cycle h + 2, and
    // the model is given that cycle. Otherwise it applies at the next boundary, with
    // strobes still paused, and the model places it there itself.
    // The STATUS read runs inside the pause that lets the strobes stop, so the
    // COMMIT write keeps the cycle it had without the read.
    task commit_settings();
      int unsigned status;
      int resp;
      bit idle;
      longint pause_end;
      adc_run   = 1'b0;
      pause_end = edge_cycle() + cps + 2;
      axi_read_raw(RegStatus, status, resp, 1'b0);
      while (edge_cycle() < pause_end) @(posedge vif.clk);
      commit_when_idle = (resp == 0) && ((status & (StatusArmed | StatusState)) == 0) &&
          ((status & StatusPipeIdle) != 0);
      idle = commit_when_idle;
      wr(RegCmd, CmdCommit, 4'hF, 0);
      commit_when_idle = 1'b0;
      poll(RegStatus, StatusCommitPending, 0, 4 * TDrain, "commit");
      if (!idle) npa_model_sync(model);
      set_start = shadow_start;
      set_norm  = shadow_norm;
      set_width = shadow_width;
      adc_run   = 1'b1;
    endtask

    task clear_counters();
      for (int unsigned addr = RegCntOverrun; addr <= RegCntSkipped; addr += 4)
        wr(addr, 0, 4'hF, 0);
      wr(RegErr, 32'hFFFF_FFFF, 4'hF, 0);
      wr(RegIrqStatus, 32'hFFFF_FFFF, 4'hF, 0);
      rec_sb.clear_counts();
      gate_sb.clear_counts();
      fires_seen  = 0;
      fire_pulses = 0;
      fire_cycles.delete();
      fire_entries.delete();
    endtask

    task wait_fires(int count, int timeout);
      longint stop;
      stop = cycle + timeout;
      while (fires_seen < count && cycle < stop) @(posedge vif.clk);
      if (fires_seen < count) begin
        npa_log::error(
            $sformatf("only %0d of %0d shots fired within %0d cycles", fires_seen, count, timeout));
      end
    endtask

    // Run one sweep with CTRL.SINGLE and wait until the block is idle again.
    // After a shot that an abort or the watchdog ended, the arm waits for that
    // shot's window.
    task run_single_sweep(int prf, int timeout);
      int fires_before;
      fires_before = fires_seen;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(fires_before + 1, 3 * prf + int'(TxWindow) + 400);
      poll(RegStatus, StatusArmed | StatusState, 0, timeout, "single sweep");
    endtask

    // An arm after a shot that CMD.ABORT or the watchdog ended takes effect when
    // that shot's window closes, so triggers wait for STATUS.ARMED.
    task arm_when_ready();
      wr(RegCmd, CmdArm, 4'hF, 0);
      poll(RegStatus, StatusArmed, StatusArmed, int'(TxWindow) + 400, "arm");
    endtask

    // Both sinks take every beat until the streams have been quiet for a while.
    task drain(int quiet = 400, int timeout = 100000);
      longint stop;
      rec_duty = 100;
      gate_duty = 100;
      rec_stall_until = 0;
      gate_stall_until = 0;
      stop = cycle + timeout;
      last_valid_cycle = cycle;
      while (cycle - last_valid_cycle < quiet && cycle < stop) @(posedge vif.clk);
      if (cycle >= stop) npa_log::error("the streams did not go quiet");
    endtask

    // END OF TEST
    // Counters are compared with what the scoreboards saw since the last clear.
    task check_end(int expected_overrun, int expected_shots, int expected_skipped = -1,
                   int expected_sweeps = -1);
      int rec_left;
      int gate_left;
      int unsigned data;
      int unsigned irq_status;
      int unsigned irq_enable;
      int unsigned err;

      drain();
      rec_left  = rec_sb.leftover();
      gate_left = gate_sb.leftover();
      void'(cross_check_trunc(rec_sb, gate_sb));

      if (expected_shots >= 0 && fires_seen != expected_shots) begin
        npa_log::error($sformatf("%0d shots fired, expected %0d", fires_seen, expected_shots));
      end
      if (rec_sb.records + rec_sb.lost_reported + rec_left != fires_seen * nbeam) begin
        npa_log::error($sformatf(
                       "%0d shots should give %0d records: %0d delivered, %0d reported lost, %0d never seen",
                       fires_seen,
                       fires_seen * nbeam,
                       rec_sb.records,
                       rec_sb.lost_reported,
                       rec_left
                       ));
      end
      if (gate_sb.results + gate_sb.skipped + gate_left != fires_seen * nbeam) begin
        npa_log::error($sformatf(
                       "%0d shots should give %0d gate results: %0d delivered, %0d skipped, %0d never seen",
                       fires_seen,
                       fires_seen * nbeam,
                       gate_sb.results,
                       gate_sb.skipped,
                       gate_left
                       ));
      end

      if (fire_errors > 8) begin
        npa_log::error($sformatf("%0d fire_o bit mismatches in all, the first 8 shown",
                                 fire_errors));
      end

      // COUNTERS
      rd_expect(RegCntTrunc, rec_sb.trunc_flags, 32'hFFFF_FFFF, "CNT_TRUNC");
      rd_expect(RegCntLost, rec_sb.lost_reported + rec_left, 32'hFFFF_FFFF, "CNT_LOST");
      rd_expect(RegCntGateDrop, gate_sb.skipped + gate_left, 32'hFFFF_FFFF, "CNT_GATE_DROP");
      if (expected_overrun >= 0) begin
        rd_expect(RegCntOverrun, expected_overrun, 32'hFFFF_FFFF, "CNT_OVERRUN");
      end
      rd_expect(RegCntShots, fires_seen, 32'hFFFF_FFFF, "CNT_SHOTS");
      rd_model(RegCntShots, 32'hFFFF_FFFF, data);
      if (expected_sweeps >= 0)
        rd_expect(RegCntSweeps, expected_sweeps, 32'hFFFF_FFFF, "CNT_SWEEPS");
      else rd_model(RegCntSweeps, 32'hFFFF_FFFF, data);
      if (expected_skipped >= 0)
        rd_expect(RegCntSkipped, expected_skipped, 32'hFFFF_FFFF, "CNT_SKIPPED");
      else rd_model(RegCntSkipped, 32'hFFFF_FFFF, data);

      // ERRORS AND INTERRUPTS
      rd_model(RegErr, err_model_mask, err);
      if ((err & ~err_allowed & ((1 << ErrStrobe) | (1 << ErrWdog))) != 0) begin
        npa_log::error($sformatf(
                       "ERR %08h: STROBE or WDOG set, and the testbench caused neither", err));
      end
      rd_model(RegIrqStatus, irq_model_mask, irq_status);
      if (irq_status[IrqTrunc] && rec_sb.truncated + rec_sb.aborted_trunc == 0) begin
        npa_log::error("IRQ.TRUNC set with no truncated record");
      end
      if (irq_status[IrqGateDrop] && gate_sb.skipped + gate_left == 0) begin
        npa_log::error("IRQ.GATE_DROP set with no dropped gate result");
      end
      if (irq_status[IrqOverrun] && expected_overrun == 0) begin
        npa_log::error("IRQ.OVERRUN set with no overrun");
      end
      rd(RegIrqEnable, irq_enable);
      @(posedge vif.clk);
      if (vif.irq !== |(irq_status & irq_enable & IrqAll)) begin
        npa_log::error(
            $sformatf(
            "irq_o %b but IRQ_STATUS %08h and IRQ_ENABLE %08h", vif.irq, irq_status, irq_enable));
      end

      npa_log::info($sformatf(
                    "%0d shots: %0d records (%0d whole, %0d truncated, %0d aborted, %0d lost), %0d gate results (%0d dropped)",
                    fires_seen,
                    rec_sb.records + rec_sb.lost_reported + rec_left,
                    rec_sb.whole,
                    rec_sb.truncated,
                    rec_sb.aborted,
                    rec_sb.lost_reported + rec_left,
                    gate_sb.results,
                    gate_sb.skipped + gate_left
                    ));
      npa_log::info($sformatf(
                    "%0d of %0d data beats not zero, gate A crossed in %0d results, %0d fire pulses",
                    rec_sb.nonzero_beats,
                    rec_sb.data_beats,
                    gate_sb.crossed,
                    fire_pulses
                    ));
      if (fires_seen > 0 && (rec_sb.nonzero_beats == 0 || gate_sb.crossed == 0 || fire_pulses == 0)) begin
        npa_log::error(
            "the shots gave only zero samples, no gate A crossing or no fire pulse, so the test shows little");
      end
    endtask

    task finish_test();
      repeat (4) @(posedge vif.clk);
      if (npa_log::errors != 0) begin
        $fatal(1, "[tb] FAIL %s: %0d errors", test_name, npa_log::errors);
      end
      $display("[tb] PASS %s seed %0d: %0d cycles", test_name, seed, cycle);
      npa_model_free(model);
      $finish;
    endtask
  endclass

endpackage

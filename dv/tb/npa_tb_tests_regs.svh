    // REGISTER TIMING TESTS
    task run_regs_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "t_reg_timing": t_reg_timing();
        "t_reg_races": t_reg_races();
        default: found = 1'b0;
      endcase
    endtask

    // PER-CYCLE TRACE
    bit irq_trace[longint];
    bit strobe_trace[longint];

    task trace_loop();
      forever begin
        @(posedge vif.clk);
        irq_trace[edge_cycle()] = (vif.irq === 1'b1);
        strobe_trace[edge_cycle()] = (vif.adc_strobe === 1'b1);
      end
    endtask

    task wait_edge(longint target);
      while (edge_cycle() < target) @(posedge vif.clk);
    endtask

    // Strobe driven at this edge, so it lies in the next cycle.
    task manual_strobe(bit over, output longint strobe_cycle);
      logic [MaxNch-1:0][15:0] data;
      logic [MaxNch-1:0] ovr;
      data = '0;
      ovr  = '0;
      for (int ch = 0; ch < nch; ch++) data[ch] = adc_dc[ch][15:0];
      ovr[0] = over;
      strobe_cycle = edge_cycle() + 1;
      vif.adc_data <= data;
      vif.adc_ovr <= ovr;
      vif.adc_strobe <= 1'b1;
      @(posedge vif.clk);
      vif.adc_strobe <= 1'b0;
      vif.adc_ovr <= '0;
    endtask

    // trig_i rises between the edges of cycle rise and stays high four cycles.
    task trig_pulse(output longint rise);
      @(negedge vif.clk);
      vif.trig_in = 1'b1;
      rise = edge_cycle() + 1;
      repeat (4) @(negedge vif.clk);
      vif.trig_in = 1'b0;
    endtask

    function void check_irq_at(longint at, bit expected, string what);
      if (!irq_trace.exists(at)) begin
        npa_log::error($sformatf("%s: irq_o of cycle %0d was not traced", what, at));
      end else if (irq_trace[at] != expected) begin
        npa_log::error($sformatf("%s: irq_o %b in cycle %0d, expected %b", what, irq_trace[at], at,
                                 expected));
      end
    endfunction

    // COMMIT WHILE STROBES RUN
    // The commit write is moved by one cycle against the strobe phase on each
    // pass, so that a strobe falls on c and, on another pass, on c + 1.
    task reg_commit_phases(int start, int len, int prf);
      int passes;
      int dc_shift;
      longint h;
      longint c;
      longint strobe_before;
      longint strobe_after;
      bit phase_seen[int];
      passes = cps + 1;
      wr(RegIrqEnable, 1 << IrqCommit, 4'hF, 0);
      axi_jitter = 0;
      for (int pass = 0; pass < passes; pass++) begin
        poll(RegStatus, StatusPipeIdle, StatusPipeIdle, 4 * TDrain, "pipeline idle before a commit");
        dc_shift = 2 + pass % 5;
        wr(RegDcShift, dc_shift, 4'hF, 0);
        for (int ch = 0; ch < nch; ch++)
          wr(RegGainTrim + 4 * ch, $urandom_range(32'h2000, 32'h7FFF), 4'hF, 0);
        wr(RegIrqStatus, 1 << IrqCommit, 4'hF, 0);
        wait_cycles(4);

        while (last_strobe_cycle != edge_cycle()) @(posedge vif.clk);
        wait_cycles(pass);
        commit_when_idle = 1'b1;
        wr(RegCmd, CmdCommit, 4'hF, 0);
        commit_when_idle = 1'b0;
        h = last_write_h;
        c = h + 2;
        wait_cycles(2 * cps + 2);

        // IRQ_STATUS.COMMIT reads 1 from c + 1 and irq_o follows
        check_irq_at(c, 1'b0, "commit on an idle block");
        check_irq_at(c + 1, 1'b1, "commit on an idle block");
        strobe_before = c;
        while (strobe_before > c - 2 * cps && !strobe_trace[strobe_before]) strobe_before--;
        strobe_after = c + 1;
        while (strobe_after < c + 1 + 2 * cps && !strobe_trace[strobe_after]) strobe_after++;
        phase_seen[int'(strobe_after-c-1)] = 1'b1;
        npa_log::info($sformatf(
                      "commit pass %0d: write in cycle %0d, c = %0d, strobes in cycles %0d and %0d",
                      pass,
                      h,
                      c,
                      strobe_before,
                      strobe_after
                      ));
        rd_expect(RegStatus, 0, StatusCommitPending, "STATUS.COMMIT_PENDING after the commit");
        rd_expect(RegDcShift, dc_shift, 32'hF, "DC_SHIFT after the commit");

        // A shot soon after the commit reads samples stored on both sides of c + 1.
        run_single_sweep(prf, 8 * prf);
        drain(200);
      end
      if (!phase_seen.exists(0) || !phase_seen.exists(cps - 1)) begin
        npa_log::error(
            "testbench: no pass put a strobe in cycle c + 1 or in cycle c, so the commit edge was not checked");
      end
      wr(RegIrqEnable, 0, 4'hF, 0);
    endtask

    // W1C CLEAR RACING AN EVENT
    // An overrange strobe in cycle t is an event of cycle t + 1, and a clearing
    // write served in cycle h leaves the bit set exactly when t + 1 >= h + 1.
    task reg_w1c_race();
      longint strobe_cycle;
      longint event_cycle;
      longint h;
      longint d;
      int unsigned addr;
      int unsigned bit_mask;
      int unsigned data;
      bit offset_seen[longint];
      adc_run = 1'b0;
      wait_cycles(cps + 2);
      adc_manual = 1'b1;
      axi_jitter = 0;
      for (int target = 0; target < 2; target++) begin
        addr = (target == 0) ? RegOvrCh0 : RegErr;
        bit_mask = (target == 0) ? 32'h1 : (1 << ErrOverrange);
        for (int k = 0; k < 8; k++) begin
          manual_strobe(1'b1, strobe_cycle);
          wait_cycles(cps + 4);
          rd_expect(addr, bit_mask, bit_mask, "bit set by an overrange strobe");
          fork
            begin
              wait_cycles(1);
              wr(addr, bit_mask, 4'hF, 0);
            end
            begin
              wait_cycles(k);
              manual_strobe(1'b1, strobe_cycle);
            end
          join
          h = last_write_h;
          event_cycle = strobe_cycle + 1;
          d = event_cycle - h;
          offset_seen[d] = 1'b1;
          wait_cycles(cps + 2);
          rd_model(addr, bit_mask, data);
          if (((data & bit_mask) != 0) != (d >= 1)) begin
            npa_log::error($sformatf(
                           "W1C %06h served in cycle %0d, overrange strobe in cycle %0d (event h %0s%0d): bit reads %0d, expected %0d",
                           addr,
                           h,
                           strobe_cycle,
                           d < 0 ? "-" : "+",
                           d < 0 ? -d : d,
                           (data & bit_mask) != 0,
                           d >= 1
                           ));
          end
          wr(RegOvrCh0, 32'hFFFF_FFFF, 4'hF, 0);
          wr(RegErr, 1 << ErrOverrange, 4'hF, 0);
          wait_cycles(cps + 2);
        end
      end
      if (!offset_seen.exists(0) || !offset_seen.exists(1)) begin
        npa_log::error("testbench: no overrange event fell in cycle h or h + 1 of a W1C write");
      end
      wr(RegIrqStatus, 1 << IrqError, 4'hF, 0);
      adc_manual = 1'b0;
      adc_run = 1'b1;
    endtask

    // RC COUNTER RACING AN INCREMENT
    // Triggers during a long record are overruns. A trigger lost in cycle rise + 3
    // of trig_i is an event of cycle rise + 4. A clearing write in cycle h keeps the
    // events of h + 1 and later, and a read whose AR completes in cycle a counts the
    // events up to cycle a.
    task reg_counter_race(int start, int prf, output int overruns);
      longint rise;
      longint event_cycle;
      longint h;
      longint a;
      longint d;
      int unsigned data;
      int resp;
      int expected;
      bit clear_seen[longint];
      bit read_seen[longint];
      bit irq_seen[longint];
      axi_jitter = 0;
      overruns = 0;
      wr(RegPrfPeriod, 0, 4'hF, 0);
      wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_cycles(8);
      trig_pulse(rise);
      wait_fires(fires_seen + 1, int'(TSetup) + 4 * cps + 40);
      wait_cycles(16);
      rd_expect(RegStatus, 3 << 1, StatusState, "STATUS.SEQ_STATE acquiring");

      // CLEARING WRITE
      for (int k = 0; k < 8; k++) begin
        trig_pulse(rise);
        overruns++;
        wait_cycles(12);
        fork
          begin
            repeat (6) @(posedge vif.clk);
            wr(RegCntOverrun, 0, 4'hF, 0);
          end
          begin
            repeat (k) @(posedge vif.clk);
            trig_pulse(rise);
          end
        join
        event_cycle = rise + 4;
        wait_edge(event_cycle + 8);
        h = last_write_h;
        d = event_cycle - h;
        clear_seen[d] = 1'b1;
        overruns = (d >= 1) ? 1 : 0;
        rd_expect(RegCntOverrun, overruns, 32'hFFFF_FFFF, $sformatf(
                  "CNT_OVERRUN cleared in cycle %0d with an overrun event in cycle %0d", h, event_cycle));
        wait_cycles(8);
      end

      // W1C OF IRQ_STATUS.OVERRUN
      for (int k = 0; k < 8; k++) begin
        trig_pulse(rise);
        overruns++;
        wait_cycles(12);
        rd_expect(RegIrqStatus, 1 << IrqOverrun, 1 << IrqOverrun, "IRQ_STATUS.OVERRUN set");
        fork
          begin
            repeat (6) @(posedge vif.clk);
            wr(RegIrqStatus, 1 << IrqOverrun, 4'hF, 0);
          end
          begin
            repeat (k) @(posedge vif.clk);
            trig_pulse(rise);
          end
        join
        overruns++;
        event_cycle = rise + 4;
        wait_edge(event_cycle + 8);
        h = last_write_h;
        d = event_cycle - h;
        irq_seen[d] = 1'b1;
        rd_expect(RegIrqStatus, (d >= 1) ? (1 << IrqOverrun) : 0, 1 << IrqOverrun, $sformatf(
                  "IRQ_STATUS.OVERRUN cleared in cycle %0d with an overrun event in cycle %0d", h,
                  event_cycle));
        wait_cycles(8);
      end
      rd_expect(RegCntOverrun, overruns, 32'hFFFF_FFFF, "CNT_OVERRUN after the W1C races");

      // READ
      for (int k = 0; k < 8; k++) begin
        axi_read_raw(RegCntOverrun, data, resp);
        expected = int'(data);
        fork
          begin
            repeat (6) @(posedge vif.clk);
            axi_read_raw(RegCntOverrun, data, resp);
          end
          begin
            repeat (k) @(posedge vif.clk);
            trig_pulse(rise);
          end
        join
        event_cycle = rise + 4;
        a = last_ar_cycle;
        d = event_cycle - a;
        read_seen[d] = 1'b1;
        if (resp != 0 || int'(data) != expected + ((d <= 0) ? 1 : 0)) begin
          npa_log::error($sformatf(
                         "CNT_OVERRUN read with AR in cycle %0d and an overrun event in cycle %0d: %0d (RRESP %0d), expected %0d",
                         a,
                         event_cycle,
                         data,
                         resp,
                         expected + ((d <= 0) ? 1 : 0)
                         ));
        end
        wait_edge(event_cycle + 8);
        overruns = expected + 1;
        rd_expect(RegCntOverrun, overruns, 32'hFFFF_FFFF, "CNT_OVERRUN after the lost trigger");
      end
      rd_expect(RegStatus, 3 << 1, StatusState, "STATUS.SEQ_STATE still acquiring");

      if (!clear_seen.exists(0) || !clear_seen.exists(1)) begin
        npa_log::error("testbench: no overrun event fell in cycle h or h + 1 of a clearing write");
      end
      if (!irq_seen.exists(0) || !irq_seen.exists(1)) begin
        npa_log::error("testbench: no overrun event fell in cycle h or h + 1 of a W1C write");
      end
      if (!read_seen.exists(0) || !read_seen.exists(1)) begin
        npa_log::error("testbench: no overrun event fell in cycle a or a + 1 of a counter read");
      end
      wr(RegCmd, CmdDisarm, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, 16 * prf, "record with lost triggers");
      wr(RegIrqStatus, 1 << IrqOverrun, 4'hF, 0);
    endtask

    // IRQ_ENABLE, IRQ_STATUS AND CTRL FROM H + 2
    task reg_enable_timing(output int shots);
      longint h;
      longint rise;
      longint trigger_cycle;
      longint start_edge;
      int latency;
      int fires_before;
      bit offset_seen[longint];
      axi_jitter = 0;
      shots = 0;

      // irq_o follows IRQ_ENABLE and the W1C clear of IRQ_STATUS from h + 2
      commit_when_idle = 1'b1;
      wr(RegCmd, CmdCommit, 4'hF, 0);
      commit_when_idle = 1'b0;
      wait_cycles(8);
      rd_expect(RegIrqStatus, 1 << IrqCommit, 1 << IrqCommit, "IRQ_STATUS.COMMIT");
      wr(RegIrqEnable, 1 << IrqCommit, 4'hF, 0);
      h = last_write_h;
      wait_cycles(2);
      check_irq_at(h + 1, 1'b0, "IRQ_ENABLE set");
      check_irq_at(h + 2, 1'b1, "IRQ_ENABLE set");
      wr(RegIrqEnable, 0, 4'hF, 0);
      h = last_write_h;
      wait_cycles(2);
      check_irq_at(h + 1, 1'b1, "IRQ_ENABLE cleared");
      check_irq_at(h + 2, 1'b0, "IRQ_ENABLE cleared");
      wr(RegIrqEnable, 1 << IrqCommit, 4'hF, 0);
      wait_cycles(2);
      wr(RegIrqStatus, 1 << IrqCommit, 4'hF, 0);
      h = last_write_h;
      wait_cycles(2);
      check_irq_at(h + 1, 1'b1, "IRQ_STATUS.COMMIT cleared");
      check_irq_at(h + 2, 1'b0, "IRQ_STATUS.COMMIT cleared");
      wr(RegIrqEnable, 0, 4'hF, 0);

      // Latency from the call of a write to its cycle h, with an idle slave.
      start_edge = edge_cycle();
      wr(RegWdog, 4096, 4'hF, 0);
      latency = int'(last_write_h - start_edge);

      // A trigger in cycle h + 2 of the write that sets CTRL.TRIG_EXT is taken,
      // one in cycle h + 1 is not.
      wr(RegPrfPeriod, 0, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_cycles(8);
      for (int offset = 0; offset < 4; offset++) begin
        fires_before = fires_seen;
        start_edge = edge_cycle();
        fork
          begin
            repeat (4) @(posedge vif.clk);
            trig_pulse(rise);
          end
          begin
            wait_edge(start_edge + 8 - offset - latency);
            wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
          end
        join
        h = last_write_h;
        trigger_cycle = rise + 3;
        offset_seen[trigger_cycle-h] = 1'b1;
        if (trigger_cycle != start_edge + 8) begin
          npa_log::error($sformatf("testbench: trig_i rose in cycle %0d, planned %0d", rise,
                                   start_edge + 5));
        end
        wait_cycles(int'(TSetup) + 2 * cps + int'(TxLat) + 8);
        if ((fires_seen != fires_before) != (trigger_cycle >= h + 2)) begin
          npa_log::error($sformatf(
                         "CTRL.TRIG_EXT written in cycle %0d, trigger in cycle %0d: %0d shots, expected %0d",
                         h,
                         trigger_cycle,
                         fires_seen - fires_before,
                         trigger_cycle >= h + 2
                         ));
        end
        shots += fires_seen - fires_before;
        poll(RegStatus, StatusState, 0, 100000, "shot of the CTRL timing check");
        wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
        wait_cycles(8);
      end
      wr(RegCmd, CmdDisarm, 4'hF, 0);
      if (!offset_seen.exists(1) || !offset_seen.exists(2)) begin
        npa_log::error("testbench: no trigger fell in cycle h + 1 or h + 2 of the CTRL write");
      end
    endtask

    // A WRITE ADDRESS WITHOUT DATA WHILE A READ WAITS
    // The read is served after the write, and returns the written value.
    task reg_write_then_read();
      int unsigned value;
      int unsigned data;
      int model_resp;
      int model_data;
      int resp;
      longint h;
      value = 32'h0000_1234 + $urandom_range(0, 255);
      vif.bready <= 1'b1;
      vif.awvalid <= 1'b1;
      vif.awaddr <= RegWdog;
      @(posedge vif.clk);
      while (!vif.awready) @(posedge vif.clk);
      vif.awvalid <= 1'b0;
      fork
        axi_read_raw(RegWdog, data, resp);
        begin
          repeat (4) @(posedge vif.clk);
          vif.wvalid <= 1'b1;
          vif.wdata  <= value;
          vif.wstrb  <= 4'hF;
          @(posedge vif.clk);
          while (!vif.wready) @(posedge vif.clk);
          h = edge_cycle();
          vif.wvalid <= 1'b0;
          model_resp = npa_model_axi_write_at(model, h, int'(RegWdog), int'(value), 32'hF);
          while (!vif.bvalid) @(posedge vif.clk);
          if (int'(vif.bresp) != model_resp) begin
            npa_log::error($sformatf("write after a waiting read: BRESP %0d, the model gives %0d",
                                     vif.bresp, model_resp));
          end
          @(posedge vif.clk);
          vif.bready <= 1'b0;
        end
      join
      model_resp = npa_model_axi_read_at(model, last_ar_cycle, int'(RegWdog), model_data);
      if (last_ar_cycle < h) begin
        npa_log::error($sformatf(
                       "read presented while a write waited for its data was taken in cycle %0d, before the data (%0d)",
                       last_ar_cycle,
                       h
                       ));
      end
      if (resp != 0 || data != value || data != model_data) begin
        npa_log::error($sformatf(
                       "read of WDOG behind a write of %08h: %08h (RRESP %0d), the model gives %08h",
                       value,
                       data,
                       resp,
                       model_data
                       ));
      end
      wr(RegWdog, 4096, 4'hF, 0);
    endtask

    // Receive delays reach 300 samples where the buffer allows. A delay past
    // DLY_MAX is clamped, and the channel then reads its echo early and outside
    // gate A.
    function int reg_max_delay();
      return (dly_max < 300) ? dly_max : 300;
    endfunction

    task t_reg_timing();
      int start;
      int len;
      int prf;
      int timing_shots;
      int commit_shots;
      budget = 3000000;
      fork
        trace_loop();
      join_none
      start_block();
      clear_counters();
      start = filter_roll + 40;
      len = 256;
      prf = t_prf_min(start, len) + 40;
      for (int ch = 0; ch < nch; ch++) adc_dc[ch] = $urandom_range(0, adc_max / 8) - adc_max / 16;
      adc_noise = adc_max / 32;
      write_settings(start, len, 1, 0, 2, norm_default, 8);
      commit_settings();
      setup_bank_sweep(0, 0, 1, start, len, norm_default, reg_max_delay(), adc_max / 6);
      set_sweep(0, 1'b1, 1'b0, 1);

      reg_commit_phases(start, len, prf);
      commit_shots = cps + 1;
      reg_write_then_read();
      reg_enable_timing(timing_shots);
      check_end(0, commit_shots + timing_shots);
      rd_expect(RegErr, 0, 1 << ErrClamp, "ERR.CLAMP with every delay in range");
    endtask

    // W1C and RC clears and a counter read racing the events they act on.
    task t_reg_races();
      int start;
      int len;
      int overruns;
      budget = 1000000;
      start_block();
      clear_counters();
      start = filter_roll + 40;
      len = 4096;
      for (int ch = 0; ch < nch; ch++) adc_dc[ch] = $urandom_range(0, adc_max / 8) - adc_max / 16;
      adc_noise = adc_max / 32;
      reg_w1c_race();
      write_settings(start, len, 1, 0, 2, norm_default, 8);
      commit_settings();
      setup_bank_sweep(0, 0, 1, start, len, norm_default, reg_max_delay(), adc_max / 6);
      set_sweep(0, 1'b1, 1'b0, 1);
      reg_counter_race(start, t_prf_min(start, len), overruns);
      check_end(overruns, 1);
      rd_expect(RegErr, 0, 1 << ErrClamp, "ERR.CLAMP with every delay in range");
    endtask

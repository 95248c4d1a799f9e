    // STATUS EVENT TIMING TESTS
    task run_events_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "t_event_timing": t_event_timing();
        default: found = 1'b0;
      endcase
    endtask

    // PORT TRACE
    longint ev_strobe_of_wall[int];
    int ev_wall_at[longint];
    int ev_walls;
    longint ev_fires[$];  // t_F of every shot
    bit ev_irq[longint];
    longint ev_closing_cycle[$];
    bit [63:0] ev_closing_data[$];
    bit [15:0] ev_closing_user[$];
    longint ev_gate_cycle[$];  // first cycle in which beat 7 of a gate result is valid
    bit ev_gate_through[$];  // its eight beats came in consecutive cycles with tready high

    // ACCESS PLACEMENT
    longint ev_sweep_delay = -1;  // last sweep end seen, from the fire strobe
    int ev_write_lat;
    int ev_read_lat;
    bit ev_seen[string];  // row and variant placed exactly

    localparam int EvWriteBefore = 0;  // clearing write with h = e - 1
    localparam int EvWriteAt = 1;  // h = e
    localparam int EvReadBefore = 2;  // AR in e - 1
    localparam int EvReadAt = 3;  // AR in e

    task ev_trace_loop();
      int gate_beat;
      bit gate_wait;
      bit trig_was;
      longint beat0;
      bit through;
      gate_beat = 0;
      gate_wait = 1'b0;
      trig_was = 1'b0;
      beat0 = 0;
      through = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n || dut_in_reset) continue;
        ev_irq[edge_cycle()] = (vif.irq === 1'b1);
        if (vif.trig_out === 1'b1 && !trig_was) ev_fires.push_back(edge_cycle() - longint'(TxLat));
        trig_was = (vif.trig_out === 1'b1);
        if (vif.adc_strobe === 1'b1) begin
          ev_strobe_of_wall[ev_walls] = edge_cycle();
          ev_wall_at[edge_cycle()] = ev_walls;
          ev_walls++;
        end
        if (vif.rec_tvalid && vif.rec_tready && vif.rec_tlast) begin
          ev_closing_cycle.push_back(edge_cycle());
          ev_closing_data.push_back(vif.rec_tdata);
          ev_closing_user.push_back(vif.rec_tuser);
        end
        if (vif.gate_tvalid === 1'b1 && !gate_wait) begin
          if (gate_beat == 0) begin
            beat0 = edge_cycle();
            through = 1'b1;
          end
          if (edge_cycle() != beat0 + gate_beat) through = 1'b0;
          if (gate_beat == 7) begin
            ev_gate_cycle.push_back(edge_cycle());
            ev_gate_through.push_back(through);
          end
        end
        gate_wait = vif.gate_tvalid && !vif.gate_tready;
        if (vif.gate_tvalid && !vif.gate_tready) through = 1'b0;
        if (vif.gate_tvalid && vif.gate_tready) gate_beat = (gate_beat + 1) % 8;
      end
    endtask

    // Cycles from the call of an access on an idle slave to its handshake.
    task ev_measure_latency();
      longint from;
      int unsigned data;
      int resp;
      axi_jitter = 0;
      wait_cycles(2);
      from = edge_cycle();
      wr(RegWdog, 4096, 4'hF, 0);
      ev_write_lat = int'(last_write_h - from);
      wait_cycles(2);
      from = edge_cycle();
      axi_read_raw(RegId, data, resp, 1'b0);
      ev_read_lat = int'(last_ar_cycle - from);
      npa_log::info($sformatf("write handshake %0d cycles and read handshake %0d cycles after the call",
                              ev_write_lat, ev_read_lat));
    endtask

    function int unsigned ev_clear_value(int unsigned addr, int unsigned mask);
      return (addr >= RegCntOverrun && addr <= RegCntSkipped) ? 0 : mask;
    endfunction

    // Place one access of the variant around the event cycle e. The cycle
    // reached is -1 when the start of the access has already passed.
    task ev_access(int variant, int unsigned addr, int unsigned mask, longint e,
                   output longint reached, output int unsigned data);
      longint target;
      longint start;
      int resp;
      target = (variant == EvWriteBefore || variant == EvReadBefore) ? e - 1 : e;
      start = target - ((variant <= EvWriteAt) ? ev_write_lat : ev_read_lat);
      reached = -1;
      data = 0;
      if (edge_cycle() > start) return;
      while (edge_cycle() < start) @(posedge vif.clk);
      if (variant <= EvWriteAt) begin
        wr(addr, ev_clear_value(addr, mask), 4'hF, 0);
        reached = last_write_h;
      end else begin
        axi_read_raw(addr, data, resp, 1'b0);
        reached = last_ar_cycle;
        if (resp != 0) npa_log::error($sformatf("read %06h: RRESP %0d", addr, resp));
      end
    endtask

    // The outcome of an access against every event of the row. After a clear
    // in h the events of h + 1 and later remain, and a read with AR in a
    // returns the events up to a. The register was cleared before the events.
    task ev_judge(string row, int variant, int unsigned addr, int unsigned mask, longint reached,
                  int unsigned data, longint events[$], bit use_model);
      int unsigned expected;
      int unsigned seen;
      int model_data;
      int resp;
      int count;
      longint read_cycle;
      string name;
      if (reached < 0) begin
        npa_log::info($sformatf("%s variant %0d: the access could not be placed", row, variant));
        return;
      end
      count = 0;
      foreach (events[i]) begin
        if (variant <= EvWriteAt && events[i] >= reached + 1) count++;
        if (variant > EvWriteAt && events[i] <= reached) count++;
      end
      if (addr >= RegCntOverrun && addr <= RegCntSkipped) expected = count;
      else expected = (count > 0) ? mask : 0;
      if (variant <= EvWriteAt) begin
        wait_cycles(4);
        axi_read_raw(addr, seen, resp, 1'b0);
        read_cycle = last_ar_cycle;
      end else begin
        seen = data;
        read_cycle = reached;
      end
      if (!(addr >= RegCntOverrun && addr <= RegCntSkipped)) seen &= mask;
      name = (variant <= EvWriteAt) ? "clearing write with h" : "read with AR in";
      if (events.size() == 0) begin
        npa_log::error($sformatf("%s: no event was seen", row));
      end else if (seen != expected) begin
        npa_log::error($sformatf(
                       "%s: %s cycle %0d, event in cycle %0d (%0d events): %06h reads %0h, expected %0h",
                       row,
                       name,
                       reached,
                       events[0],
                       events.size(),
                       addr,
                       seen,
                       expected
                       ));
      end
      if (use_model) begin
        void'(npa_model_axi_read_at(model, read_cycle, int'(addr), model_data));
        if (!(addr >= RegCntOverrun && addr <= RegCntSkipped)) model_data &= int'(mask);
        if (int'(seen) != model_data) begin
          npa_log::error($sformatf("%s: %s cycle %0d: %06h reads %0h, the model gives %0h", row,
                                   name, reached, addr, seen, model_data));
        end
      end
      if (events.size() > 0 && reached - events[0] == ((variant % 2 == 0) ? -1 : 0)) begin
        ev_seen[$sformatf("%s/%0d", row, variant)] = 1'b1;
      end
    endtask

    function void ev_require(string row, int variants);
      for (int v = 0; v < variants; v++) begin
        if (!ev_seen.exists($sformatf("%s/%0d", row, v))) begin
          npa_log::error($sformatf("testbench: %s variant %0d was never placed at its cycle", row, v));
        end
      end
    endfunction

    // STATUS is state: a read with AR in a returns the state of cycle a + 1.
    task ev_status_read(string what, longint change, int unsigned mask, int unsigned old_value,
                        int unsigned new_value, int offset);
      longint reached;
      int unsigned data;
      int unsigned expected;
      ev_access(EvReadBefore, RegStatus, mask, change - 1 + offset, reached, data);
      if (reached < 0) begin
        npa_log::info($sformatf("STATUS %s: the read could not be placed", what));
        return;
      end
      expected = (reached + 1 >= change) ? new_value : old_value;
      if ((data & mask) != (expected & mask)) begin
        npa_log::error($sformatf(
                       "STATUS %s from cycle %0d: read with AR in cycle %0d gives %08h, expected %08h (mask %08h)",
                       what,
                       change,
                       reached,
                       data & mask,
                       expected & mask,
                       mask
                       ));
      end
      if (reached == change - 2 + offset) ev_seen[$sformatf("STATUS %s/%0d", what, offset)] = 1'b1;
    endtask

    function void ev_check_irq(string what, longint quiet, longint high);
      if (!ev_irq.exists(quiet) || !ev_irq.exists(high)) begin
        npa_log::error($sformatf("%s: irq_o of cycles %0d and %0d was not traced", what, quiet, high));
      end else if (ev_irq[quiet] || !ev_irq[high]) begin
        npa_log::error($sformatf("%s: irq_o %b in cycle %0d and %b in cycle %0d, expected 0 and 1",
                                 what, ev_irq[quiet], quiet, ev_irq[high], high));
      end
    endfunction

    // Strobes run every CPS cycles, so the strobe of a later wall index follows from the last one.
    function longint ev_strobe_cycle(int wall);
      if (ev_strobe_of_wall.exists(wall)) return ev_strobe_of_wall[wall];
      return ev_strobe_of_wall[ev_walls-1] + longint'(wall - (ev_walls - 1)) * cps;
    endfunction

    function int ev_wall_of(longint strobe_cycle);
      if (ev_wall_at.exists(strobe_cycle)) return ev_wall_at[strobe_cycle];
      npa_log::error($sformatf("testbench: no strobe traced in cycle %0d", strobe_cycle));
      return 0;
    endfunction

    // The trigger of trig_i rising in cycle rise is in cycle rise + 3.
    task ev_trigger_in(longint rise);
      while (edge_cycle() < rise - 1) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.trig_in = 1'b1;
      repeat (4) @(negedge vif.clk);
      vif.trig_in = 1'b0;
    endtask

    function int ev_t_out();
      return 72 + $clog2(nch) + $clog2(hilbert_count);
    endfunction

    // EARLY STROBE
    task ev_strobe_rows();
      longint first;
      longint e;
      longint reached;
      int unsigned data;
      int unsigned mask;
      int unsigned addr;
      longint events[$];
      adc_run = 1'b0;
      wait_cycles(cps + 4);
      adc_manual = 1'b1;
      for (int k = 0; k < 8; k++) begin
        addr = (k < 4) ? RegErr : RegIrqStatus;
        mask = (k < 4) ? (1 << ErrStrobe) : (1 << IrqError);
        wr(RegErr, 32'h1FF, 4'hF, 0);
        wr(RegIrqStatus, IrqAll, 4'hF, 0);
        wait_cycles(cps + 2);
        first = edge_cycle() + ev_read_lat + 6;
        e = first + 2;
        fork
          begin
            while (edge_cycle() < first - 1) @(posedge vif.clk);
            vif.adc_strobe <= 1'b1;
            @(posedge vif.clk);
            @(posedge vif.clk);
            vif.adc_strobe <= 1'b0;
          end
          ev_access(k % 4, addr, mask, e, reached, data);
        join
        wait_cycles(cps + 4);
        events = {};
        if (ev_strobe_of_wall[ev_walls-1] == first + 1 && ev_strobe_of_wall[ev_walls-2] == first) begin
          events.push_back(first + 2);
        end
        ev_judge(addr == RegErr ? "ERR.STROBE" : "IRQ.ERROR of ERR.STROBE", k % 4, addr, mask,
                 reached, data, events, 1'b1);
      end
      wr(RegErr, 32'h1FF, 4'hF, 0);
      wr(RegIrqStatus, IrqAll, 4'hF, 0);
      adc_manual = 1'b0;
      adc_run = 1'b1;
      wait_cycles(4 * cps);
    endtask

    // SKIPPED ENTRY AND ONE SHOT
    // Entry 0 names laws in bank B, which the sweep does not allow, and entry 1
    // fires. Each pass places one access around each event of the pair.
    task ev_pass(int k, int start, int len, int clamp_n, int clamp_beam);
      longint rise;
      longint t;
      longint e;
      longint reached;
      longint t_f;
      longint t_last;
      longint predicted_fire;
      longint sweep_e;
      int unsigned data;
      int unsigned addr;
      int unsigned mask;
      int variant;
      int fires_before;
      int gates_before;
      int fire_wall;
      int early;
      int finish;
      string row;
      string status_what;
      longint status_change;
      int unsigned status_mask;
      int unsigned status_before;
      int unsigned status_after;
      longint events[$];

      // SKIP
      addr = (k % 8 < 4) ? RegCntSkipped : RegErr;
      mask = (k % 8 < 4) ? 32'hFFFF_FFFF : (1 << ErrSkipBank);
      row = (k % 8 < 4) ? "CNT_SKIPPED" : "ERR.SKIP_BANK";
      variant = k % 4;
      wr(RegErr, 32'h1FF, 4'hF, 0);
      wr(RegCntSkipped, 0, 4'hF, 0);
      wr(RegCntShots, 0, 4'hF, 0);
      wr(RegCntSweeps, 0, 4'hF, 0);
      wr(RegIrqStatus, IrqAll, 4'hF, 0);
      rise = edge_cycle() + ev_write_lat + 8;
      t = rise + 3;
      e = t + 4;
      void'(npa_model_trigger_at(model, t));
      fork
        ev_trigger_in(rise);
        ev_access(variant, addr, mask, e, reached, data);
      join
      wait_cycles(8);
      events = {e};
      ev_judge(row, variant, addr, mask, reached, data, events, 1'b1);
      wait_cycles(16);
      rd_expect(RegStatus, 1 << 16, 32'hFFFF_000E, "STATUS after the skipped entry");

      // SHOT OF ENTRY 1
      // The trigger is placed so that its fire strobe is known before it comes.
      early = k % 16;
      fires_before = fires_seen;
      gates_before = ev_gate_cycle.size();
      rise = edge_cycle() + 2 * ev_read_lat + 12;
      t = rise + 3;
      predicted_fire = ev_strobe_of_wall[ev_walls-1];
      while (predicted_fire < t + longint'(TSetup) + 1) predicted_fire += cps;
      t_last = predicted_fire + longint'(start + len + filter_roll - 1 + int'(DMin)) * cps;
      void'(npa_model_trigger_at(model, t));
      if (early < 4) begin
        addr = RegCntShots;
        mask = 32'hFFFF_FFFF;
        row = "CNT_SHOTS";
        e = predicted_fire + 1;
      end else if (early < 8) begin
        addr = RegErr;
        mask = 1 << ErrTxCut;
        row = "ERR.TX_CUT";
        e = predicted_fire + 2;
      end else begin
        status_mask = StatusState;
        case ((early - 8) / 2)
          0: begin
            status_what = "SEQ_STATE setup";
            status_change = t + 1;
            status_before = 0;
            status_after = 1 << 1;
          end
          1: begin
            status_what = "POSITION";
            status_change = t + 4;
            status_mask = 32'hFFFF_0000;
            status_before = 1 << 16;
            status_after = 0;
          end
          2: begin
            status_what = "SEQ_STATE waiting";
            status_change = t + longint'(TSetup) + 1;
            status_before = 1 << 1;
            status_after = 2 << 1;
          end
          default: begin
            status_what = "SEQ_STATE acquiring";
            status_change = predicted_fire + 1;
            status_before = 2 << 1;
            status_after = 3 << 1;
          end
        endcase
      end
      fork
        ev_trigger_in(rise);
        begin
          if (early < 8) ev_access(k % 4, addr, mask, e, reached, data);
          else ev_status_read(status_what, status_change, status_mask, status_before, status_after,
                              early % 2);
        end
      join
      while (edge_cycle() < predicted_fire + longint'(TxLat) + 4) @(posedge vif.clk);
      if (fires_seen != fires_before + 1) begin
        npa_log::error($sformatf("pass %0d: %0d shots fired, expected 1", k, fires_seen - fires_before));
        return;
      end
      t_f = ev_fires[$];
      if (t_f != predicted_fire) begin
        npa_log::error($sformatf(
                       "pass %0d: trigger in cycle %0d fired in cycle %0d, expected the first strobe from cycle %0d, %0d",
                       k,
                       t,
                       t_f,
                       t + longint'(TSetup) + 1,
                       predicted_fire
                       ));
      end
      if (early < 8) begin
        events = {e};
        if (t_f != predicted_fire) events = {(early < 4) ? t_f + 1 : t_f + 2};
        ev_judge(row, k % 4, addr, mask, reached, data, events, 1'b1);
      end

      // CLAMP
      // One sample of beam clamp_beam reads channel 0 past DLY_MAX.
      fire_wall = ev_wall_of(t_f);
      e = ev_strobe_cycle(fire_wall + start + clamp_n + int'(DMin)) + clamp_beam + 6;
      ev_access(k % 4, RegErr, 1 << ErrClamp, e, reached, data);
      wait_cycles(12);
      events = {ev_strobe_cycle(fire_wall + start + clamp_n + int'(DMin)) + clamp_beam + 6};
      ev_judge("ERR.CLAMP", k % 4, RegErr, 1 << ErrClamp, reached, data, events, 1'b1);

      // END OF THE SHOT AND OF THE SWEEP
      finish = k % 10;
      if (finish < 2 || ev_sweep_delay < 0) begin
        ev_status_read("SEQ_STATE idle", t_last + nbeam, StatusState, 3 << 1, 0, finish % 2);
      end else begin
        addr = (finish < 6) ? RegCntSweeps : RegIrqStatus;
        mask = (finish < 6) ? 32'hFFFF_FFFF : (1 << IrqSweepEnd);
        row  = (finish < 6) ? "CNT_SWEEPS" : "IRQ.SWEEP_END";
        sweep_e = t_f + ev_sweep_delay;
        ev_access((finish - 2) % 4, addr, mask, sweep_e, reached, data);
      end
      while (ev_gate_cycle.size() < gates_before + nbeam && edge_cycle() < t_last + 2000) begin
        @(posedge vif.clk);
      end
      if (ev_gate_cycle.size() < gates_before + nbeam) begin
        npa_log::error($sformatf("pass %0d: %0d gate results, expected %0d", k,
                                 ev_gate_cycle.size() - gates_before, nbeam));
        return;
      end
      // Beat 7 of the last result passed an empty FIFO, so it was written in
      // the cycle before it was first valid, and the sweep end counts two cycles later.
      events = {};
      if (ev_gate_through[$]) events = {ev_gate_cycle[$] + 1};
      else npa_log::error($sformatf("pass %0d: the last gate result did not pass the FIFO at once", k));
      if (finish >= 2 && ev_sweep_delay >= 0) begin
        ev_judge(row, (finish - 2) % 4, addr, mask, reached, data, events, 1'b0);
      end
      if (events.size() > 0) ev_sweep_delay = events[0] - t_f;
      wait_cycles(16);
      rd_expect(RegStatus, 0, StatusState, "STATUS.SEQ_STATE after the shot");
    endtask

    // WATCHDOG
    task ev_watchdog_rows(int wdog);
      longint t_l;
      longint e;
      longint reached;
      int unsigned data;
      int unsigned addr;
      int unsigned mask;
      longint events[$];
      string row;
      wr(RegWdog, wdog, 4'hF, 0);
      wr(RegIrqEnable, 1 << IrqAbortEnd, 4'hF, 0);
      err_allowed |= 1 << ErrWdog;
      for (int k = 0; k < 8; k++) begin
        addr = (k < 4) ? RegErr : RegIrqStatus;
        mask = (k < 4) ? (1 << ErrWdog) : (1 << IrqAbortEnd);
        row = (k < 4) ? "ERR.WDOG" : "IRQ.ABORT_END of the watchdog";
        wr(RegErr, 32'h1FF, 4'hF, 0);
        wr(RegIrqStatus, IrqAll, 4'hF, 0);
        arm_when_ready();
        ev_trigger_in(edge_cycle() + 4);
        wait_fires(fires_seen + 1, int'(TSetup) + 4 * cps + 40);
        wait_cycles(40 * cps);
        adc_run = 1'b0;
        wait_cycles(cps + 2);
        npa_model_abort(model);
        t_l = ev_strobe_of_wall[ev_walls-1];
        e = t_l + wdog + 2;
        ev_access(k % 4, addr, mask, e, reached, data);
        while (edge_cycle() < e + 4) @(posedge vif.clk);
        events = {e};
        ev_judge(row, k % 4, addr, mask, reached, data, events, 1'b1);
        if (k % 4 >= EvReadBefore) ev_check_irq(row, e, e + 1);
        adc_run = 1'b1;
        poll(RegStatus, StatusArmed | StatusState, 0, 2000, "watchdog abort");
        drain(200);
      end
      wr(RegWdog, 4096, 4'hF, 0);
      wr(RegIrqEnable, 0, 4'hF, 0);
    endtask

    // EVENTS OF A WRITE
    // The next access is served after the response of the write, so these rows
    // are checked on irq_o and with the earliest read.
    task ev_write_rows(int start);
      longint h;
      int unsigned data;
      wr(RegErr, 32'h1FF, 4'hF, 0);
      wr(RegIrqStatus, IrqAll, 4'hF, 0);

      // START_CLAMP in h + 1
      wr(RegIrqEnable, 1 << IrqError, 4'hF, 0);
      wait_cycles(4);
      wr(RegStartDelay, filter_roll - 1, 4'hF, 0);
      h = last_write_h;
      rd_model(RegErr, 1 << ErrStartClamp, data);
      wait_cycles(4);
      ev_check_irq("ERR.START_CLAMP", h + 1, h + 2);
      if ((data & (1 << ErrStartClamp)) == 0) npa_log::error("ERR.START_CLAMP not set");
      wr(RegStartDelay, start, 4'hF, 0);
      wr(RegErr, 32'h1FF, 4'hF, 0);
      wr(RegIrqStatus, IrqAll, 4'hF, 0);

      // ABORT_END in h + 3, with no shot in progress
      wr(RegIrqEnable, 1 << IrqAbortEnd, 4'hF, 0);
      wait_cycles(4);
      wr(RegCmd, CmdAbort, 4'hF, 0);
      h = last_write_h;
      rd_model(RegIrqStatus, 1 << IrqAbortEnd, data);
      wait_cycles(4);
      ev_check_irq("IRQ.ABORT_END of CMD.ABORT", h + 3, h + 4);
      if ((data & (1 << IrqAbortEnd)) == 0) npa_log::error("IRQ.ABORT_END not set by CMD.ABORT");
      wr(RegIrqStatus, IrqAll, 4'hF, 0);

      // ARM_REFUSED in x + 1 = h + 3
      set_sweep(0, 1'b1, 1'b0, 0);
      wr(RegIrqEnable, 1 << IrqError, 4'hF, 0);
      wait_cycles(4);
      wr(RegCmd, CmdArm, 4'hF, 0);
      h = last_write_h;
      rd_model(RegErr, 1 << ErrArmRefused, data);
      wait_cycles(4);
      ev_check_irq("ERR.ARM_REFUSED", h + 3, h + 4);
      if ((data & (1 << ErrArmRefused)) == 0) npa_log::error("ERR.ARM_REFUSED not set");
      wr(RegIrqEnable, 0, 4'hF, 0);
      wr(RegErr, 32'h1FF, 4'hF, 0);
      wr(RegIrqStatus, IrqAll, 4'hF, 0);
    endtask

    // TRUNCATED AND LOST RECORDS
    // With the record stream stalled from an empty FIFO, a long shot truncates
    // every record, and the next shot starts while the closing beats still
    // wait, so its records are lost whole.
    task ev_stall_rows(int start, int len);
      longint t_f;
      longint e;
      longint reached_trunc;
      longint reached_lost;
      longint aim;
      longint lost_events[$];
      longint trunc_events[$];
      int unsigned data_trunc;
      int unsigned data_lost;
      int unsigned trunc_addr;
      int unsigned trunc_mask;
      int trunc_variant;
      int fire_wall;
      int closings_before;
      int beam;
      int count;
      int r;
      string trunc_row;
      aim = -1;
      for (int k = -1; k < 8; k++) begin
        trunc_addr = (k < 4) ? RegCntTrunc : RegIrqStatus;
        trunc_mask = (k < 4) ? 32'hFFFF_FFFF : (1 << IrqTrunc);
        trunc_row = (k < 4) ? "CNT_TRUNC" : "IRQ.TRUNC";
        trunc_variant = (k < 0) ? EvReadAt : k % 4;
        drain(200);
        wr(RegCntTrunc, 0, 4'hF, 0);
        wr(RegCntLost, 0, 4'hF, 0);
        wr(RegIrqStatus, IrqAll, 4'hF, 0);
        closings_before = ev_closing_cycle.size();
        rec_stall_until = cycle + 1000000;
        reached_trunc = -1;

        // FIRST SHOT
        ev_trigger_in(edge_cycle() + 4);
        wait_fires(fires_seen + 1, int'(TSetup) + 4 * cps + 40);
        t_f = ev_fires[$];
        if (aim >= 0) ev_access(trunc_variant, trunc_addr, trunc_mask, t_f + aim, reached_trunc, data_trunc);
        poll(RegStatus, StatusState, 0, (start + len + 2 * filter_roll + 64) * cps + 1000, "truncated shot");

        // SECOND SHOT
        ev_trigger_in(edge_cycle() + 4);
        wait_fires(fires_seen + 1, int'(TSetup) + 4 * cps + 40);
        fire_wall = ev_wall_of(ev_fires[$]);
        lost_events = {};
        for (int b = 0; b < nbeam; b++) begin
          lost_events.push_back(ev_strobe_cycle(fire_wall + start - filter_roll + int'(DMin)) + b + 2 +
                                ev_t_out());
        end
        ev_access(k < 0 ? EvReadAt : k % 4, RegCntLost, 32'hFFFF_FFFF, lost_events[0], reached_lost,
                  data_lost);
        poll(RegStatus, StatusState, 0, (start + len + 2 * filter_roll + 64) * cps + 1000, "lost shot");
        wait_cycles(64);
        rec_stall_until = 0;
        drain(400);

        // FIRST DROPPED BEAT OF EACH RECORD OF THE FIRST SHOT
        fire_wall = ev_wall_of(t_f);
        trunc_events = {};
        for (int i = closings_before; i < ev_closing_cycle.size(); i++) begin
          if (ev_closing_data[i][32] && ev_closing_data[i][63:48] == 0) begin
            beam = int'(ev_closing_user[i][12:10]);
            count = int'(ev_closing_data[i][15:0]);
            r = ((count / 4 + 1) * 4 < len) ? (count / 4 + 1) * 4 - 1 : len - 1;
            e = ev_strobe_cycle(fire_wall + start + r + filter_roll - 1 + int'(DMin)) + beam + 2 +
                ev_t_out();
            trunc_events.push_back(e);
            if (trunc_events.size() > 1 && e < trunc_events[0]) begin
              trunc_events[$] = trunc_events[0];
              trunc_events[0] = e;
            end
          end
        end
        if (trunc_events.size() != nbeam) begin
          npa_log::error($sformatf("stall pass %0d: %0d truncated records, expected %0d", k,
                                   trunc_events.size(), nbeam));
        end
        if (trunc_events.size() > 0) aim = trunc_events[0] - t_f;
        if (k >= 0) begin
          ev_judge(trunc_row, trunc_variant, trunc_addr, trunc_mask, reached_trunc, data_trunc,
                   trunc_events, 1'b0);
        end
        ev_judge("CNT_LOST", k < 0 ? EvReadAt : k % 4, RegCntLost, 32'hFFFF_FFFF, reached_lost,
                 data_lost, lost_events, 1'b0);
      end
    endtask

    // Status events around their predicted cycles: a clearing write in the cycle
    // before and in the cycle of the event, and a read with AR in the same two cycles.
    task t_event_timing();
      int start;
      int len;
      int long_len;
      int clamp_n;
      int clamp_beam;
      int tx;
      int clamp_law;
      bit [63:0] word;
      budget = 6000000;
      fork
        ev_trace_loop();
      join_none
      start_block();
      clear_counters();
      ev_measure_latency();
      for (int ch = 0; ch < nch; ch++) adc_dc[ch] = $urandom_range(0, adc_max / 8) - adc_max / 16;
      adc_noise = adc_max / 32;

      ev_strobe_rows();

      // LAWS
      // Entry 0 of table 0 is skipped, entry 1 fires, and entry 0 of table 1 is the long shot.
      start = filter_roll;
      len = 64;
      clamp_n = 20;
      clamp_beam = nbeam - 1;
      tx = bank_laws - 8;
      write_settings(start, len, 1, 0, 2, norm_default, 8);
      commit_settings();
      make_laws(0, 0, nbeam, tx, start - 16, 8, adc_max / 6, len, norm_default);
      laws[tx].tx_en[0] = 1'b1;
      laws[tx].tx_delay[0] = int'(TxWindow) - 6;
      program_law(tx);
      clamp_law = clamp_beam;
      laws[clamp_law].junk_knots = 1'b0;
      laws[clamp_law].knot_pos[1] = clamp_n;
      laws[clamp_law].knot_pos[2] = clamp_n + 1;
      program_law(clamp_law);
      for (int k = 1; k <= 2; k++) begin
        for (int ch = 0; ch < nch; ch++) begin
          word = laws[clamp_law].knot_word(k, ch);
          if (k == 1 && ch == 0) word = 64'((dly_max + 8) * KnotDelayOne);
          wr(law_addr(clamp_law, 8 * (128 * k + ch)), word[31:0], 4'hF, 0);
          wr(law_addr(clamp_law, 8 * (128 * k + ch) + 4), word[63:32], 4'hF, 0);
        end
      end
      program_entry(0, 0, bank_laws + 1, bank_laws);
      program_entry(0, 1, tx, 0);
      program_entry(1, 0, tx + 1, 0);
      laws[tx+1] = make_tx_law(200);
      program_law(tx + 1);
      set_sweep(0, 1'b1, 1'b0, 2);
      err_allowed = (1 << ErrClamp) | (1 << ErrTxCut) | (1 << ErrSkipBank);

      // SWEEP WITH A SKIPPED ENTRY
      wr(RegPrfPeriod, 0, 4'hF, 0);
      wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_cycles(8);
      for (int k = 0; k < 16; k++) ev_pass(k, start, len, clamp_n, clamp_beam);
      wr(RegCmd, CmdDisarm, 4'hF, 0);
      drain(200);

      // ONE-ENTRY SWEEP FOR THE WATCHDOG AND THE STALL
      set_sweep(1, 1'b1, 1'b0, 1);
      ev_watchdog_rows(150 + 8 * cps);
      long_len = ((12288 / nbeam + 63) / 64) * 64;
      if (long_len > 16384) long_len = 16384;
      write_settings(start, long_len, 1, 0, 2, norm_default, 8);
      commit_settings();
      arm_when_ready();
      ev_stall_rows(start, long_len);
      wr(RegCmd, CmdDisarm, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, 4000, "disarm after the stall");
      drain(400);
      ev_write_rows(start);

      // COVERAGE OF THE PLACEMENTS
      foreach (ev_seen[key]) npa_log::info($sformatf("placed %s", key));
      ev_require("ERR.STROBE", 4);
      ev_require("IRQ.ERROR of ERR.STROBE", 4);
      ev_require("CNT_SKIPPED", 4);
      ev_require("ERR.SKIP_BANK", 4);
      ev_require("CNT_SHOTS", 4);
      ev_require("ERR.TX_CUT", 4);
      ev_require("ERR.CLAMP", 4);
      ev_require("CNT_SWEEPS", 4);
      ev_require("IRQ.SWEEP_END", 4);
      ev_require("ERR.WDOG", 4);
      ev_require("IRQ.ABORT_END of the watchdog", 4);
      ev_require("CNT_TRUNC", 4);
      ev_require("IRQ.TRUNC", 4);
      ev_require("CNT_LOST", 4);
      ev_require("STATUS SEQ_STATE setup", 2);
      ev_require("STATUS POSITION", 2);
      ev_require("STATUS SEQ_STATE waiting", 2);
      ev_require("STATUS SEQ_STATE acquiring", 2);
      ev_require("STATUS SEQ_STATE idle", 2);
      if (rec_sb.leftover() != 0 || gate_sb.leftover() != 0) begin
        npa_log::info($sformatf("%0d records and %0d gate results of the model not seen",
                                rec_sb.leftover(), gate_sb.leftover()));
      end
    endtask

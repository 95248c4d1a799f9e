    // SWEEP, SWAP, COMMIT AND ERROR TESTS
    task run_sweep_test(string name, output bit found);
      found = 1'b1;
      case (name)
        "t_throughput": t_throughput();
        "t_swap_stall": t_swap_stall();
        "t_swap_disarm": t_swap_disarm();
        "t_swap_trigger": t_swap_trigger();
        "t_commit_boundary": t_commit_boundary();
        "t_sector": t_sector();
        "t_abort_setup": t_abort_setup();
        "t_strobe_stop": t_strobe_stop();
        "t_split_bank": t_split_bank();
        "t_skip_last": t_skip_last();
        "t_gate_stall_end": t_gate_stall_end();
        "t_errors": t_errors();
        "t_reset_ports": t_reset_ports();
        default: found = 1'b0;
      endcase
    endtask

    // CLOSING BEATS SEEN
    // Kept per beam in stream order, so the k-th closing beat of every beam
    // belongs to shot k. A LOST count skips the indices of the lost records.
    int closing_count[MaxNbeam];
    int closing_law[int];  // beam * 2^20 + shot
    bit [63:0] closing_beat[int];

    task closing_watch();
      int beam;
      int key;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.rec_tvalid === 1'b1 && vif.rec_tready === 1'b1 &&
            vif.rec_tlast === 1'b1) begin
          beam = int'(vif.rec_tuser[12:10]);
          if (beam < nbeam) begin
            closing_count[beam] += int'(vif.rec_tdata[31:16]);
            key = beam * (1 << 20) + closing_count[beam];
            closing_law[key] = int'(vif.rec_tuser[7:0]);
            closing_beat[key] = vif.rec_tdata;
            closing_count[beam]++;
          end
        end
      end
    endtask

    function int law_bank(int law);
      return (law >= bank_laws) ? 1 : 0;
    endfunction

    // Every record of a shot carries laws of one bank, and that bank and the
    // ENTRY are the ones the test expects.
    function void check_shot_records(int shots, int bank[$], int entry[$]);
      int key;
      int first_bank;
      int seen_bank;
      int seen_entry;
      int bad;
      bad = 0;
      for (int b = 0; b < nbeam; b++) begin
        if (closing_count[b] != shots) begin
          npa_log::error($sformatf(
                         "beam %0d: %0d closing beats and lost records for %0d shots",
                         b,
                         closing_count[b],
                         shots
                         ));
        end
      end
      for (int k = 0; k < shots; k++) begin
        first_bank = -1;
        for (int b = 0; b < nbeam; b++) begin
          key = b * (1 << 20) + k;
          if (!closing_law.exists(key)) continue;
          seen_bank  = law_bank(closing_law[key]);
          seen_entry = int'(closing_beat[key][63:48]);
          if (first_bank < 0) first_bank = seen_bank;
          if (bad < 8 && seen_bank != first_bank) begin
            npa_log::error($sformatf(
                           "shot %0d: beam %0d has law %0d, so the shot's records use two banks",
                           k,
                           b,
                           closing_law[key]
                           ));
            bad++;
          end
          if (bad < 8 && k < bank.size() && seen_bank != bank[k]) begin
            npa_log::error($sformatf(
                           "shot %0d beam %0d: law %0d is in bank %0d, expected bank %0d",
                           k,
                           b,
                           closing_law[key],
                           seen_bank,
                           bank[k]
                           ));
            bad++;
          end
          if (bad < 8 && k < entry.size() && seen_entry != entry[k]) begin
            npa_log::error($sformatf(
                           "shot %0d beam %0d: ENTRY %0d, expected %0d", k, b, seen_entry, entry[k]
                           ));
            bad++;
          end
        end
      end
    endfunction

    // STROBE AND TRIGGER TIMING
    localparam int TrigSync = 3;  // trig_i first high in cycle c is a trigger in cycle c + 3

    function int round_up(int value, int step);
      return ((value + step - 1) / step) * step;
    endfunction

    // Strobes run every CPS cycles, in the phase of the last one seen, while
    // the driver is left alone.
    function longint strobe_at_or_after(longint at);
      longint ahead;
      ahead = (last_strobe_cycle - at) % cps;
      if (ahead < 0) ahead += cps;
      return at + ahead;
    endfunction

    // A trigger in the returned cycle fires exactly T_SETUP + CPS cycles
    // later, which is the worst strobe phase.
    function longint worst_trigger_at_or_after(longint at);
      return strobe_at_or_after(at + int'(TSetup) + cps) - int'(TSetup) - cps;
    endfunction

    task pin_trigger(longint trigger_cycle);
      longint rise;
      rise = trigger_cycle - TrigSync;
      @(negedge vif.clk);
      while (edge_cycle() + 1 < rise) @(negedge vif.clk);
      if (edge_cycle() + 1 != rise) begin
        npa_log::error($sformatf(
                       "testbench: trigger for cycle %0d scheduled too late (now %0d)",
                       trigger_cycle,
                       edge_cycle() + 1
                       ));
      end
      vif.trig_in = 1'b1;
      trig_rise_cycle = rise;
      repeat (4) @(negedge vif.clk);
      vif.trig_in = 1'b0;
    endtask

    task trigger_train(longint first, int period, int count);
      for (int i = 0; i < count; i++) pin_trigger(first + longint'(i) * period);
    endtask

    // Write whose AW and W are presented in the given cycle, with no gaps.
    task write_in_cycle(int unsigned addr, int unsigned data, longint at, int expect_resp = 0);
      int saved;
      @(negedge vif.clk);
      while (edge_cycle() + 1 < at) @(negedge vif.clk);
      saved = axi_jitter;
      axi_jitter = 0;
      wr(addr, data, 4'hF, expect_resp);
      axi_jitter = saved;
    endtask

    // The overrange bit rides on the strobe sampled at the end of the given cycle.
    task ovr_on_strobe(longint strobe_cycle, int ch);
      @(negedge vif.clk);
      while (edge_cycle() + 1 < strobe_cycle - 1) @(negedge vif.clk);
      ovr_next[ch] = 1'b1;
      while (edge_cycle() < strobe_cycle) @(posedge vif.clk);
      #0.1;
      if (last_strobe_cycle != strobe_cycle) begin
        npa_log::error($sformatf(
                       "testbench: no strobe in cycle %0d for an overrange bit (last strobe %0d)",
                       strobe_cycle,
                       last_strobe_cycle
                       ));
      end
    endtask

    task table_after_fires(int count, int table_sel);
      while (fires_seen < count) @(posedge vif.clk);
      active_table = table_sel;
    endtask

    // Trigger index of every shot since `first`, for an internal timer of period
    // prf. Shot `held` is the first after a boundary, where a trigger may wait
    // for a commit, and comes `held_step` triggers after the shot before it.
    // Returns the triggers that gave no shot.
    function int timer_lost(int first, int prf, int held, int held_step, output int hold);
      longint base;
      longint offset;
      int index;
      int previous;
      int lost;
      int slack;
      slack = (prf % cps == 0) ? 0 : cps - 1;
      base = fire_cycles[first];
      previous = 0;
      lost = 0;
      hold = 0;
      for (int i = first + 1; i < fires_seen; i++) begin
        if (i == held) begin
          index  = previous + held_step;
          offset = fire_cycles[i] - base - longint'(index) * prf;
          hold   = int'(offset);
          if (offset < -slack || offset > TDrain + cps - 1) begin
            npa_log::error($sformatf(
                           "shot %0d, the first after the boundary, fired %0d cycles after the timer's phase, more than T_DRAIN + CPS - 1 = %0d",
                           i,
                           offset,
                           TDrain + cps - 1
                           ));
          end
        end else begin
          index  = int'((fire_cycles[i] - base + cps) / prf);
          offset = fire_cycles[i] - base - longint'(index) * prf;
          if (offset < -slack || offset > slack) begin
            npa_log::error(
                $sformatf(
                "shot %0d fired %0d cycles off the timer's phase (period %0d)", i, offset, prf));
          end
        end
        lost += index - previous - 1;
        previous = index;
      end
      return lost;
    endfunction

    // LAW HELPERS
    function bit [63:0] knot_fields(longint delay64, longint slope19, longint inc31);
      bit [63:0] word;
      word = '0;
      word[17:0] = delay64[17:0];
      word[38:18] = slope19[20:0];
      word[63:39] = inc31[24:0];
      return word;
    endfunction

    task write_knot(int law, int knot, int ch, bit [63:0] word);
      wr(law_addr(law, 8 * (128 * knot + ch)), word[31:0], 4'hF, 0);
      wr(law_addr(law, 8 * (128 * knot + ch) + 4), word[63:32], 4'hF, 0);
    endtask

    // Knots 1 to count at first_pos, first_pos + spacing and so on, each
    // moving every channel's integer delay by `step` samples more.
    task add_knots(int law, int count, int first_pos, int spacing, int step);
      for (int k = 1; k <= count; k++) laws[law].knot_pos[k] = first_pos + (k - 1) * spacing;
      for (int w = 0; w < 4; w++)
        wr(law_addr(law, 32'h2200 + 4 * w), laws[law].header_word(w), 4'hF, 0);
      for (int k = 1; k <= count; k++) begin
        for (int ch = 0; ch < nch; ch++) begin
          write_knot(law, k, ch, knot_fields(64 * (laws[law].delay[ch] + k * step), 0, 0));
        end
      end
    endtask

    // A receive law that also transmits.
    function npa_law make_txrx_law(int max_delay, int echo_min, int amp, int len);
      npa_law law;
      law = make_rx_law(max_delay, echo_min, amp, len, norm_default);
      for (int ch = 0; ch < nch; ch++) begin
        law.tx_delay[ch] = $urandom_range(0, 200);
        law.tx_en[ch] = ($urandom_range(0, 7) != 0);
      end
      return law;
    endfunction

    function int unsigned sweep_word(int table_sel, bit bank_a, bit bank_b, int len);
      return (table_sel & 1) | (bank_a << 1) | (bank_b << 2) | ((len & 9'h1FF) << 16);
    endfunction

    // Shadow values take effect at a commit that the test requests itself.
    function void settings_applied();
      set_start = shadow_start;
      set_norm  = shadow_norm;
      set_width = shadow_width;
    endfunction

    // 256-entry sweeps over every law of both banks, twice, with external
    // triggers exactly T_PRF_MIN apart at the worst strobe phase. Then a
    // trigger one cycle before the last shot is done is an overrun, and the
    // entry it would have used fires on the next trigger.
    task t_throughput();
      int start;
      int len;
      int prf;
      int entries;
      int sweeps;
      int shots;
      int late;
      longint first_trigger;
      longint last_busy;
      longint extra_trigger;
      longint gap;
      longint gap_min;
      longint gap_max;
      int bank[$];
      int entry[$];
      start = filter_roll;
      len = int'(RecLenMin);
      entries = nlaw;
      sweeps = 2;
      shots = entries * sweeps;
      prf = t_prf_min(start, len);
      budget = 8 * longint'(nlaw) * (3 * nch + 16) + longint'(shots + 12) * prf + 100000;
      start_block();
      clear_counters();

      // EVERY LAW TRANSMITS AND RECEIVES
      axi_jitter = 0;
      for (int law = 0; law < nlaw; law++) begin
        laws[law] = make_txrx_law(20, 8, adc_max / 5, len);
        program_law(law);
      end
      for (int e = 0; e < entries; e++) program_entry(0, e, e, e);
      set_sweep(0, 1'b1, 1'b1, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      axi_jitter = 30;

      // TWO SWEEPS
      fork
        closing_watch();
      join_none
      rec_duty  = 80;
      gate_duty = 80;
      wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      first_trigger = worst_trigger_at_or_after(edge_cycle() + 16);
      fork
        trigger_train(first_trigger, prf, shots);
      join_none
      wait_fires(entries + 2, (entries + 4) * prf);
      wait_fires(shots, (entries + 4) * prf);
      rd_expect(RegCntOverrun, 0, 32'hFFFF_FFFF, "CNT_OVERRUN after two sweeps at T_PRF_MIN");

      // ONE CYCLE EARLY
      // The last shot is busy through the cycle NBEAM - 1 after the strobe of
      // its last formed sample, whatever the strobe phase.
      last_busy = fire_cycles[shots-1] + longint'(start + len + filter_roll + int'(DMin) - 1) * cps +
          nbeam - 1;
      pin_trigger(last_busy);
      wait_cycles(int'(TSetup) + 2 * cps + 8);
      if (fires_seen != shots) begin
        npa_log::error($sformatf(
                       "a trigger in the last busy cycle (%0d) of a shot fired a shot", last_busy));
      end
      rd_expect(RegCntOverrun, 1, 32'hFFFF_FFFF, "CNT_OVERRUN after a trigger one cycle early");
      rd_expect(RegIrqStatus, 1 << IrqOverrun, 1 << IrqOverrun, "IRQ.OVERRUN");
      extra_trigger = worst_trigger_at_or_after(edge_cycle() + 16);
      pin_trigger(extra_trigger);
      wait_fires(shots + 1, 200);
      wr(RegCmd, CmdDisarm, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, 2 * prf, "end after the third sweep's first shot");

      // SHOT TIMES
      // With T_PRF_MIN a multiple of CPS every trigger has the worst phase,
      // otherwise the phase moves and each shot takes the first strobe allowed.
      late = 0;
      gap_min = 1 << 30;
      gap_max = 0;
      for (int i = 0; i < fires_seen; i++) begin
        longint trigger;
        trigger = (i < shots) ? first_trigger + longint'(i) * prf : extra_trigger;
        if (fire_cycles[i] != strobe_at_or_after(trigger + int'(TSetup) + 1)) begin
          late++;
          if (late <= 4) begin
            npa_log::error($sformatf(
                           "shot %0d fired in cycle %0d, its trigger was in cycle %0d, expected the first strobe from T_SETUP + 1 = %0d cycles later",
                           i,
                           fire_cycles[i],
                           trigger,
                           int'(TSetup) + 1
                           ));
          end
        end
        if (fire_entries[i] != i % entries) begin
          npa_log::error($sformatf(
                         "shot %0d used entry %0d, expected %0d", i, fire_entries[i], i % entries));
        end
        if (i > 0 && i < shots) begin
          gap = fire_cycles[i] - fire_cycles[i-1];
          if (gap < gap_min) gap_min = gap;
          if (gap > gap_max) gap_max = gap;
        end
        bank.push_back(law_bank(i % entries));
        entry.push_back(i % entries);
      end
      if (fires_seen >= shots) begin
        npa_log::info($sformatf(
                      "%0d shots in %0d sweeps, measured PRF period %0.2f cycles (min %0d, max %0d), T_PRF_MIN %0d",
                      shots,
                      sweeps,
                      real'(fire_cycles[shots-1] - fire_cycles[0]) / (shots - 1),
                      gap_min,
                      gap_max,
                      prf
                      ));
      end

      check_end(1, shots + 1, 0, sweeps);
      check_shot_records(shots + 1, bank, entry);
      if (rec_sb.truncated != 0 || rec_sb.lost_reported != 0 || rec_sb.aborted != 0) begin
        npa_log::error($sformatf(
                       "throughput run: %0d truncated, %0d lost and %0d aborted records, expected none",
                       rec_sb.truncated,
                       rec_sb.lost_reported,
                       rec_sb.aborted
                       ));
      end
    endtask

    // A swap requested in mid-sweep while the record stream is stalled applies
    // at the sweep boundary only, and the first trigger after it is not lost.
    // Then a 40,000-cycle stall over many shots with a swap in it: every
    // record is whole, truncated or counted as lost, in intact framing.
    task t_swap_stall();
      int start;
      int len;
      int entries_a;
      int entries_b;
      int prf;
      int hold;
      int lost;
      int unsigned data;
      int bank[$];
      int entry[$];
      int first_b;
      int shots;
      int long_stall;
      budget = 1500000;
      start_block();
      clear_counters();
      start = filter_roll + 13;
      len = 64;
      entries_a = 6;
      entries_b = 4;
      prf = round_up(t_prf_min(start, len) + 8, cps);
      long_stall = (int'(OutFifoDepth) / (nbeam * (len / 4 + 1)) + 12) * prf;
      if (long_stall < 40000) long_stall = 40000;
      setup_bank_sweep(0, 0, entries_a, start, len, norm_default, 30, adc_max / 5);
      setup_bank_sweep(1, 1, entries_b, start, len, norm_default, 30, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries_a);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      fork
        closing_watch();
      join_none

      // BANK A SWEEP, RECORD STREAM STALLED
      rec_duty  = 100;
      gate_duty = 70;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(1, 4 * prf);
      rec_stall_until = cycle + (entries_a + 1) * prf;
      wait_fires(3, 3 * prf);
      wait_cycles(prf / 2);

      // SWAP REQUEST DURING THE STALL
      if (vif.rec_tready !== 1'b0 || vif.rec_tvalid !== 1'b1) begin
        npa_log::error("the swap was requested with no record beat waiting on a stalled stream");
      end
      set_sweep(1, 1'b0, 1'b1, entries_b, 1'b0);
      fork
        table_after_fires(entries_a, 1);
      join_none
      rd_expect(RegStatus, StatusSwapPending, StatusSwapPending,
                "STATUS.SWAP_PENDING in mid-sweep");
      rd_expect(RegSweepActive, sweep_word(0, 1'b1, 1'b0, entries_a), 32'hFFFF_FFFF,
                "SWEEP_ACTIVE in mid-sweep");
      wr(law_addr(1, 32'h221C), 32'h1234_5678, 4'hF, 2);
      wr(seq_addr(0, 2), seq_word[2], 4'hF, 2);
      wr(law_addr(bank_laws + 1, 32'h221C), 32'h1234_5678, 4'hF, 0);
      wr(seq_addr(1, 0), seq_word[1024], 4'hF, 0);

      // BOUNDARY
      // No register access near the boundary, so nothing can delay the swap.
      wait_fires(entries_a, (entries_a + 2) * prf);
      rd_expect(RegStatus, StatusSwapPending, StatusSwapPending,
                "STATUS.SWAP_PENDING during the last shot of the sweep");
      wait_fires(entries_a + 1, 3 * prf);
      rd_expect(RegStatus, 0, StatusSwapPending, "STATUS.SWAP_PENDING after the boundary");
      rd_expect(RegSweepActive, sweep_word(1, 1'b0, 1'b1, entries_b), 32'hFFFF_FFFF,
                "SWEEP_ACTIVE after the boundary");
      if (cycle > rec_stall_until) begin
        npa_log::error("testbench: the record stall ended before the boundary");
      end
      npa_model_sync(model);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, (entries_b + 2) * prf, "bank B sweep");
      rd_expect(RegIrqStatus, 1 << IrqSwap, 1 << IrqSwap, "IRQ.SWAP");

      // EVERY TRIGGER FIRED, ONE BANK PER SHOT
      lost = timer_lost(0, prf, -1, 1, hold);
      if (lost != 0) npa_log::error($sformatf("%0d triggers lost around the swap", lost));
      for (int i = 0; i < entries_a + entries_b; i++) begin
        bank.push_back(i < entries_a ? 0 : 1);
        entry.push_back(i < entries_a ? i : i - entries_a);
      end
      drain();
      if (rec_sb.truncated != 0 || rec_sb.lost_reported != 0) begin
        npa_log::error("records truncated or lost in a stall shorter than the output FIFO");
      end

      // LONG STALL WITH A SWAP IN IT
      shots = fires_seen;
      set_sweep(0, 1'b1, 1'b0, entries_a);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(shots + 1, 4 * prf);
      rec_stall_until = cycle + long_stall;
      wait_fires(shots + 3 * entries_a + 2, (3 * entries_a + 3) * prf);
      first_b = fires_seen + entries_a - 1 - fire_entries[fires_seen-1];
      set_sweep(1, 1'b0, 1'b1, entries_b, 1'b0);
      fork
        table_after_fires(first_b, 1);
      join_none
      while (cycle < rec_stall_until + prf) @(posedge vif.clk);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, (entries_b + 2) * prf,
           "sweeps after the long stall");
      npa_model_sync(model);
      for (int i = shots; i < fires_seen; i++) begin
        bank.push_back(i < first_b ? 0 : 1);
        entry.push_back(fire_entries[i]);
        if (fire_entries[i] != (i < first_b ? (i - shots) % entries_a : (i - first_b) % entries_b)) begin
          npa_log::error($sformatf("shot %0d used entry %0d", i, fire_entries[i]));
        end
      end
      lost = timer_lost(shots, prf, -1, 1, hold);
      if (lost != 0) npa_log::error($sformatf("%0d triggers lost in the long stall", lost));
      npa_log::info($sformatf(
                    "%0d shots, %0d of them during a %0d-cycle stall, swap after shot %0d",
                    fires_seen - shots,
                    long_stall / prf,
                    long_stall,
                    first_b - 1
                    ));
      check_end(0, fires_seen, 0, -1);
      check_shot_records(fires_seen, bank, entry);
      if (rec_sb.truncated == 0 || rec_sb.lost_reported == 0) begin
        npa_log::error($sformatf(
                       "the long stall gave %0d truncated and %0d lost records, expected some of each",
                       rec_sb.truncated,
                       rec_sb.lost_reported
                       ));
      end
    endtask

    // Disarm in mid-record of a long shot, then a swap and a commit: the shot
    // ends on its own bank, which stays locked to AXI until the swap applies.
    // Then an ARM while a disarmed shot finishes.
    task t_swap_disarm();
      int start;
      int len;
      int len_new;
      int entries;
      int prf;
      int window;
      int rx_laws[$];
      longint fire_cycle;
      longint shot_end;
      int unsigned data;
      int bank[$];
      int entry[$];
      start = filter_roll;
      len = int'(RecLenMax);
      len_new = 256;
      entries = 3;
      window = (start + len + filter_roll + int'(DMin)) * cps;
      budget = longint'(window) + 1000000;
      start_block();
      clear_counters();

      // LAWS WITH KNOTS LATE IN THE RECORD
      // Bank B holds other delays under the same law numbers, so a knot read
      // from the wrong bank changes the record.
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 40, adc_max / 5);
      setup_bank_sweep(1, 1, entries, start, len_new, norm_default, 40, adc_max / 5);
      for (int i = 0; i < entries + nbeam - 1; i++) rx_laws.push_back(i);
      rx_laws.push_back(bank_laws - 2);
      if (nbeam > 1) rx_laws.push_back(bank_laws - 1);
      axi_jitter = 0;
      foreach (rx_laws[i]) begin
        add_knots(rx_laws[i], 3, 3 * len / 8, len / 4, 1);
        add_knots(bank_laws + rx_laws[i], 3, 3 * len / 8, len / 4, 2);
      end
      axi_jitter = 30;
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      fork
        closing_watch();
      join_none

      // ONE LONG SHOT
      wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      ext_trigger();
      wait_fires(1, 200);
      fire_cycle = fire_cycles[0];
      shot_end   = fire_cycle + longint'(window) - cps;
      npa_log::info($sformatf(
                    "record of %0d samples, shot fired in cycle %0d, last strobe in %0d",
                    len,
                    fire_cycle,
                    shot_end
                    ));

      // DISARM, SWAP AND COMMIT IN MID-RECORD
      wait_cycles((start + len / 4) * cps);
      wr(RegCmd, CmdDisarm, 4'hF, 0);
      rd_expect(RegStatus, 3 << 1, StatusArmed | StatusState,
                "STATUS after a disarm in mid-record");
      write_settings(start, len_new, 4, 1, 0, norm_default, 8);
      wr(RegTcg, 32'h0180_0000, 4'hF, 0);
      wr(RegCmd, CmdCommit, 4'hF, 0);
      set_sweep(1, 1'b0, 1'b1, entries, 1'b0);
      rd_expect(RegStatus, StatusSwapPending | StatusCommitPending | (3 << 1),
                StatusArmed | StatusState | StatusSwapPending | StatusCommitPending,
                "STATUS with a swap and a commit pending in mid-record");
      rd_expect(RegSweepActive, sweep_word(0, 1'b1, 1'b0, entries), 32'hFFFF_FFFF,
                "SWEEP_ACTIVE in mid-record");

      // THE SHOT'S BANK STAYS LOCKED
      while (cycle < shot_end - 3000) begin
        rd_expect(RegStatus, StatusSwapPending, StatusSwapPending,
                  "STATUS.SWAP_PENDING while the disarmed shot runs");
        wr(law_addr(2, 32'h221C), $urandom(), 4'hF, 2);
        wr(law_addr(0, 8 * 3), 32'h0000_0040, 4'hF, 2);
        rd(law_addr(1, 32'h2200), data, 2);
        wr(seq_addr(0, 1), 32'h0000_0101, 4'hF, 2);
        wr(law_addr(bank_laws + 2, 32'h221C), $urandom(), 4'hF, 0);
        wait_cycles(window / 10);
      end
      poll(RegStatus, StatusSwapPending, 0, 6000, "swap after the disarmed shot");
      if (cycle < shot_end) begin
        npa_log::error($sformatf(
                       "the swap applied by cycle %0d, before the disarmed shot's last strobe in cycle %0d",
                       cycle,
                       shot_end
                       ));
      end
      poll(RegStatus, StatusCommitPending | StatusState, 0, 4 * TDrain,
           "commit after the disarmed shot");
      npa_model_sync(model);
      active_table = 1;
      settings_applied();
      rd_expect(RegSweepActive, sweep_word(1, 1'b0, 1'b1, entries), 32'hFFFF_FFFF,
                "SWEEP_ACTIVE after the swap");
      rd_expect(RegIrqStatus, (1 << IrqSwap) | (1 << IrqCommit), (1 << IrqSwap) | (1 << IrqCommit),
                "IRQ.SWAP and IRQ.COMMIT");
      wr(law_addr(2, 32'h221C), 32'h0BAD_0001, 4'hF, 0);
      rd_expect(law_addr(2, 32'h221C), 32'h0BAD_0001, 32'hFFFF_FFFF, "bank A after the swap");
      wr(law_addr(bank_laws + 2, 32'h221C), 32'h0BAD_0002, 4'hF, 2);
      drain();

      // ARM WHILE A DISARMED SHOT FINISHES
      prf = t_prf_min(start, len_new) + 64;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(3, 4 * prf);
      wait_cycles((start + len_new / 3) * cps);
      wr(RegCmd, CmdDisarm, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      rd_expect(RegStatus, 3 << 1, StatusArmed | StatusState,
                "STATUS after ARM while a disarmed shot finishes");
      poll(RegStatus, StatusArmed, StatusArmed, 2 * prf, "deferred ARM");
      wait_fires(4, 3 * prf);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, (entries + 2) * prf,
           "sweep after the deferred ARM");

      // RECORDS
      entry = '{0, 0, 1, 0, 1, 2};
      bank  = '{0, 1, 1, 1, 1, 1};
      foreach (entry[i]) begin
        if (i < fires_seen && fire_entries[i] != entry[i]) begin
          npa_log::error($sformatf(
                         "shot %0d used entry %0d, expected %0d", i, fire_entries[i], entry[i]));
        end
      end
      check_end(0, entry.size(), 0, -1);
      check_shot_records(entry.size(), bank, entry);
      if (rec_sb.aborted != 0 || rec_sb.truncated != 0) begin
        npa_log::error("a disarmed shot was cut short");
      end
    endtask

    // CMD.SWAP and an external trigger at offsets from -7 to +8 cycles of the
    // write's handshake. A trigger that comes first shoots the old
    // configuration, one that meets the swap or follows it shoots the new one,
    // and never a mix. STATUS tells the model which came first. Then a swap
    // left pending by a shot meets a trigger in the shot's first idle cycle.
    task t_swap_trigger();
      int start;
      int len;
      int prf;
      int runs;
      int a_tx;
      int b_tx;
      int a_rx;
      int b_rx;
      int current;
      int offset[$];
      bit newer[$];
      int bank[$];
      int entry[$];
      int last_old;
      int first_new;
      int b_latency;
      int shots;
      longint t;
      longint latency;
      budget = 1000000;
      start_block();
      clear_counters();
      start = filter_roll;
      len   = int'(RecLenMin);
      prf   = t_prf_min(start, len);
      runs  = 16;
      a_tx  = 10;
      a_rx  = 0;
      b_tx  = bank_laws + 30 % bank_laws;
      b_rx  = bank_laws + 20 % bank_laws;
      make_laws(0, a_rx, nbeam, a_tx, 20, 8, adc_max / 5, len, norm_default);
      make_laws(1, b_rx - bank_laws, nbeam, b_tx - bank_laws, 30, 8, adc_max / 5, len,
                norm_default);
      program_entry(0, 0, a_tx, a_rx);
      program_entry(1, 0, b_tx, b_rx);
      set_sweep(0, 1'b1, 1'b0, 1);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      fork
        closing_watch();
      join_none
      wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      current   = 0;
      b_latency = 0;

      for (int run = 0; run < runs; run++) begin
        int target;
        int fires_before;
        int resp;
        int state;
        int unsigned status;
        bit trigger_first;
        longint base;
        longint taken;
        longint b_cycle;
        target = 1 - current;
        wr(RegSweepNext, sweep_word(target, target == 0, target == 1, 1), 4'hF, 0);
        fires_before = fires_seen;
        axi_jitter   = 0;
        @(negedge vif.clk);
        base = edge_cycle() + 1 + 16;
        fork
          begin
            while (edge_cycle() + 1 < base) @(negedge vif.clk);
            axi_write_raw(RegCmd, CmdSwap, 4'hF, resp);
            b_cycle = edge_cycle();
          end
          pin_trigger(base + run - 7);
        join
        taken = (last_aw_cycle > last_w_cycle) ? last_aw_cycle : last_w_cycle;
        if (b_cycle - taken > b_latency) b_latency = int'(b_cycle - taken);
        axi_read_raw(RegStatus, status, resp);
        state = int'((status >> 1) & 7);
        trigger_first = (status & StatusSwapPending) != 0 && state >= 1 && state <= 3;
        if (!trigger_first) begin
          void'(npa_model_axi_write(model, int'(RegCmd), int'(CmdSwap), 32'hF));
          active_table = target;
        end
        wait_fires(fires_before + 1, 400);
        if (trigger_first) begin
          void'(npa_model_axi_write(model, int'(RegCmd), int'(CmdSwap), 32'hF));
          active_table = target;
        end
        axi_jitter = 30;
        poll(RegStatus, StatusSwapPending | StatusState, 0, 2 * prf, "swap after the shot");
        rd_expect(RegSweepActive, sweep_word(target, target == 0, target == 1, 1), 32'hFFFF_FFFF,
                  "SWEEP_ACTIVE after the swap");
        offset.push_back(int'(base + run - 7 - taken));
        newer.push_back(!trigger_first);
        bank.push_back(trigger_first ? current : target);
        entry.push_back(0);
        if (fires_seen > fires_before) begin
          npa_log::info($sformatf(
                        "trigger %0d cycles after the swap handshake: %s configuration, fired %0d cycles after the trigger",
                        offset[run],
                        trigger_first ? "old" : "new",
                        fire_cycles[fires_before] - (base + run - 7)
                        ));
        end
        current = target;
        wait_cycles(prf / 2);
      end

      // ORDER
      last_old  = -1000;
      first_new = 1000;
      foreach (offset[i]) begin
        if (newer[i] && offset[i] < first_new) first_new = offset[i];
        if (!newer[i] && offset[i] > last_old) last_old = offset[i];
      end
      if (last_old >= first_new) begin
        npa_log::error($sformatf(
                       "a trigger %0d cycles after the swap handshake went ahead of the swap, but one at %0d cycles did not",
                       last_old,
                       first_new
                       ));
      end
      if (last_old == -1000 || first_new == 1000) begin
        npa_log::error(
            "the trigger offsets did not straddle the cycle in which the swap takes effect");
      end
      if (first_new > b_latency) begin
        npa_log::error($sformatf(
                       "a trigger %0d cycles after the swap handshake still shot the old configuration, though BVALID came %0d cycles after it",
                       first_new - 1,
                       b_latency
                       ));
      end
      npa_log::info($sformatf(
                    "a trigger %0d or more cycles after the CMD.SWAP handshake shoots the new configuration",
                    first_new
                    ));

      // SWAP PENDING AT THE END OF A SHOT
      // At the worst phase the shot is busy through cycle t + T_PRF_MIN - 1,
      // so the swap applies in cycle t + T_PRF_MIN, and a trigger then meets it.
      shots = runs;
      for (int run = 0; run < 6; run++) begin
        int target;
        target = 1 - current;
        wr(RegSweepNext, sweep_word(target, target == 0, target == 1, 1), 4'hF, 0);
        t = worst_trigger_at_or_after(edge_cycle() + 16);
        pin_trigger(t);
        wait_fires(shots + 1, 200);
        wr(RegCmd, CmdSwap, 4'hF, 0);
        rd_expect(RegStatus, StatusSwapPending, StatusSwapPending,
                  "STATUS.SWAP_PENDING during the shot");
        active_table = target;
        pin_trigger(t + prf + run % 3);
        wait_fires(shots + 2, TDrain + 200);
        if (fires_seen == shots + 2) begin
          latency = fire_cycles[shots+1] - (t + prf + run % 3);
          npa_log::info($sformatf(
                        "trigger %0d cycles after the shot's last busy cycle fired %0d cycles later",
                        run % 3 + 1,
                        latency
                        ));
          if (latency < int'(TSetup) + 1) begin
            npa_log::error($sformatf("shot fired %0d cycles after its trigger", latency));
          end
        end
        bank.push_back(current);
        bank.push_back(target);
        entry.push_back(0);
        entry.push_back(0);
        current = target;
        shots += 2;
        poll(RegStatus, StatusSwapPending | StatusState, 0, 2 * prf, "swap and shot");
        rd_expect(RegSweepActive, sweep_word(target, target == 0, target == 1, 1), 32'hFFFF_FFFF,
                  "SWEEP_ACTIVE after the swap at the end of a shot");
      end
      check_end(0, shots, 0, -1);
      check_shot_records(shots, bank, entry);
    endtask

    // A commit requested in mid-sweep at the shortest period applies at the
    // boundary after the drain, and the held trigger fires within T_DRAIN.
    // Then two triggers meet one drain: the first is held, the second lost.
    task t_commit_boundary();
      int start;
      int len;
      int entries;
      int prf;
      int hold;
      int lost;
      int shots_before;
      longint t1;
      longint t2;
      longint latency;
      budget = 1500000;
      start_block();
      clear_counters();
      start = filter_roll;
      len = int'(RecLenMin);
      entries = 6;
      prf = t_prf_min(start, len);
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 20, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);

      // NEW SETTINGS IN THE SHADOW
      write_settings(start, len, 3, 1, 0, norm_default, 8);
      for (int j = 24; j < 32; j++) begin
        wr(RegFirA + 4 * j, (j == 31) ? 9000 : 1500 * (j - 23) - 4000, 4'hF, 0);
        wr(RegFirB + 4 * j, (j == 31) ? 6000 : 700 * (27 - j), 4'hF, 0);
      end
      wr(RegTcg, 32'h0100_0000, 4'hF, 0);
      wr(RegTcg + 4, 32'd30000, 4'hF, 0);
      wr(RegTcg + 8, 32'h0180_0028, 4'hF, 0);
      wr(RegTcg + 12, -32'sd12000, 4'hF, 0);
      rd_expect(RegDecim, 3, 32'hFFFF_FFFF, "DECIM shadow read back");
      rd_expect(RegMode, 1, 32'hFFFF_FFFF, "MODE shadow read back");

      // COMMIT IN MID-SWEEP AT T_PRF_MIN
      rec_duty  = 90;
      gate_duty = 90;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(2, 4 * prf);
      wr(RegCmd, CmdCommit, 4'hF, 0);
      rd_expect(RegStatus, StatusCommitPending, StatusCommitPending,
                "STATUS.COMMIT_PENDING in mid-sweep");
      wait_fires(entries, (entries + 2) * prf);
      poll(RegStatus, StatusCommitPending, 0, 2 * prf + TDrain, "commit at the boundary");
      wait_fires(entries + 1, 2 * prf + TDrain);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, (2 * entries + 4) * prf, "second sweep");
      settings_applied();
      rd_expect(RegIrqStatus, 1 << IrqCommit, 1 << IrqCommit, "IRQ.COMMIT");
      lost = timer_lost(0, prf, entries, 1, hold);
      npa_log::info($sformatf(
                    "first trigger after the commit fired %0d cycles late (T_DRAIN %0d), %0d triggers lost",
                    hold,
                    TDrain,
                    lost
                    ));
      if (hold < cps) begin
        npa_log::error(
            "the first trigger after the boundary was not held, so the drain was not exercised");
      end
      for (int i = 0; i < fires_seen; i++) begin
        if (fire_entries[i] != i % entries) begin
          npa_log::error($sformatf(
                         "shot %0d used entry %0d, expected %0d", i, fire_entries[i], i % entries));
        end
      end
      drain();

      // TWO TRIGGERS DURING ONE DRAIN
      set_sweep(0, 1'b1, 1'b0, 1);
      write_settings(start, len, 2, 0, 0, norm_default, 8);
      wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      shots_before = fires_seen;
      t1 = worst_trigger_at_or_after(edge_cycle() + 16);
      pin_trigger(t1);
      wait_fires(shots_before + 1, 200);
      wr(RegCmd, CmdCommit, 4'hF, 0);
      t2 = t1 + prf;
      pin_trigger(t2);
      pin_trigger(t2 + 8);
      wait_fires(shots_before + 2, TDrain + 200);
      wait_cycles(prf + TDrain);
      if (fires_seen != shots_before + 2) begin
        npa_log::error(
            $sformatf(
            "two triggers during a drain gave %0d shots, expected 1", fires_seen - shots_before - 1
            ));
      end
      if (fires_seen > shots_before + 1) begin
        latency = fire_cycles[shots_before+1] - t2;
        npa_log::info($sformatf("trigger held during the drain fired %0d cycles after it", latency
                      ));
        if (latency > TDrain + int'(TSetup) + cps) begin
          npa_log::error($sformatf(
                         "held trigger fired %0d cycles after it arrived, more than T_DRAIN + T_SETUP + CPS",
                         latency
                         ));
        end
        if (latency <= int'(TSetup) + cps) begin
          npa_log::error(
              "the trigger at the end of the shot was not held, so the drain was not exercised");
        end
      end
      rd_expect(RegStatus, 0, StatusCommitPending, "STATUS.COMMIT_PENDING after the drain");
      settings_applied();
      wr(RegCmd, CmdDisarm, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, 2 * prf, "disarm");
      check_end(lost + 1, fires_seen, 0, -1);
    endtask

    // A 141-law sector over both banks as one sweep, no law written while armed.
    task t_sector();
      int start;
      int len;
      int entries;
      int prf;
      int last_law;
      int bank[$];
      int entry[$];
      entries = (nlaw < 141) ? nlaw : 141;
      start = filter_roll + 13;
      len = 80;
      prf = t_prf_min(start, len);
      budget = 8 * longint'(entries + nbeam) * (3 * nch + 16) + longint'(entries + 8) * prf + 100000;
      start_block();
      clear_counters();

      // LAWS
      axi_jitter = 0;
      for (int b = 0; b < nbeam; b++) begin
        for (int e = 0; e < entries; e++) begin
          last_law = law_bank(e) * bank_laws + (e + b) % bank_laws;
          if (!laws.exists(last_law)) begin
            laws[last_law] = make_txrx_law(30, 8, adc_max / 5, len);
            program_law(last_law);
          end
        end
      end
      for (int e = 0; e < entries; e++) program_entry(1, e, e, e);
      axi_jitter = 30;
      set_sweep(1, 1'b1, 1'b1, entries);
      write_settings(start, len, 2, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      fork
        closing_watch();
      join_none

      // SWEEP
      rec_duty  = 85;
      gate_duty = 85;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(3, 4 * prf);
      wr(law_addr(3, 32'h221C), 32'h5555_0000, 4'hF, 2);
      wr(law_addr(nlaw - 1, 32'h221C), 32'h5555_0001, 4'hF, 2);
      wr(seq_addr(1, entries - 1), 32'h0, 4'hF, 2);
      wr(seq_addr(0, 0), 32'h0, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, (entries + 4) * prf, "sector sweep");

      for (int e = 0; e < entries; e++) begin
        bank.push_back(law_bank(e));
        entry.push_back(e);
        if (e < fires_seen && fire_entries[e] != e) begin
          npa_log::error($sformatf("shot %0d used entry %0d", e, fire_entries[e]));
        end
      end
      check_end(0, entries, 0, 1);
      check_shot_records(entries, bank, entry);
    endtask

    // CMD.ABORT in setup, once with the previous record still in the pipeline
    // and once just before the fire; then a sweep whose records all carry
    // their own laws.
    task t_abort_setup();
      int start;
      int len;
      int entries;
      int prf;
      longint t;
      int bank[$];
      int entry[$];
      budget = 800000;
      start_block();
      clear_counters();
      start = filter_roll + 13;
      len = 64;
      entries = 4;
      prf = t_prf_min(start, len);
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 30, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      fork
        closing_watch();
      join_none
      rec_duty  = 90;
      gate_duty = 90;

      // ABORT IN SETUP BEHIND A RECORD TAIL
      wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      t = worst_trigger_at_or_after(edge_cycle() + 16);
      pin_trigger(t);
      wait_fires(1, 200);
      t = t + prf;
      fork
        pin_trigger(t);
      join_none
      write_in_cycle(RegCmd, CmdAbort, t + 20);
      if (last_w_cycle <= t || last_w_cycle > t + int'(TSetup) - 8) begin
        npa_log::error($sformatf(
                       "testbench: abort taken in cycle %0d, not in the setup after the trigger in cycle %0d",
                       last_w_cycle,
                       t
                       ));
      end
      wait_cycles(2 * prf);
      if (fires_seen != 1) npa_log::error("a shot aborted in setup fired");
      rd_expect(RegStatus, 0, StatusArmed | StatusState, "STATUS after an abort in setup");
      rd_expect(RegIrqStatus, 1 << IrqAbortEnd, 1 << IrqAbortEnd,
                "IRQ.ABORT_END after an abort in setup");
      wr(RegIrqStatus, 1 << IrqAbortEnd, 4'hF, 0);

      // ABORT JUST BEFORE THE FIRE
      wr(RegCmd, CmdArm, 4'hF, 0);
      t = worst_trigger_at_or_after(edge_cycle() + 16);
      pin_trigger(t);
      wait_fires(2, 200);
      t = worst_trigger_at_or_after(t + prf + 300);
      pin_trigger(t);
      wait_fires(3, 200);
      t = worst_trigger_at_or_after(t + prf + 300);
      fork
        pin_trigger(t);
      join_none
      write_in_cycle(RegCmd, CmdAbort, t + int'(TSetup) - 10);
      wait_cycles(2 * prf);
      if (fires_seen != 3) npa_log::error("a shot aborted just before its fire strobe fired");
      rd_expect(RegStatus, 0, StatusArmed | StatusState, "STATUS after an abort late in setup");
      rd_expect(RegIrqStatus, 1 << IrqAbortEnd, 1 << IrqAbortEnd,
                "IRQ.ABORT_END after an abort late in setup");

      // SWEEP AFTER THE ABORTS
      run_single_sweep(prf, (entries + 2) * prf);
      entry = '{0, 0, 1, 0, 1, 2, 3};
      foreach (entry[i]) begin
        bank.push_back(0);
        if (i < fires_seen && fire_entries[i] != entry[i]) begin
          npa_log::error($sformatf(
                         "shot %0d used entry %0d, expected %0d", i, fire_entries[i], entry[i]));
        end
      end
      check_end(0, entry.size(), 0, -1);
      check_shot_records(entry.size(), bank, entry);
      if (rec_sb.aborted != 0) npa_log::error("records closed with ABORT after an abort in setup");
    endtask

    // The model ends the shot as soon as it has seen the last strobe, because
    // the block's aborted results can leave before the test sees the watchdog.
    task stop_strobes();
      adc_run = 1'b0;
      wait_cycles(cps + 2);
      npa_model_abort(model);
    endtask

    // Strobes that stop: a gap of exactly WDOG cycles is no stop, a stop
    // before the first formed sample leaves nothing, a stop in mid-record with
    // a disarm pending and the record stream stalled, a stop in the last shot
    // of a sweep still ends the sweep, and the sweep after it is correct.
    task t_strobe_stop();
      int start;
      int len;
      int entries;
      int prf;
      int wdog;
      int shots;
      int aborted;
      int bank[$];
      int entry[$];
      budget = 1500000;
      start_block();
      clear_counters();
      start = 150;
      len = 256;
      entries = 3;
      wdog = 200;
      prf = t_prf_min(start, len) + wdog + 200;
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 40, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegWdog, wdog, 4'hF, 0);
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      wr(RegPrfPeriod, prf, 4'hF, 0);
      err_allowed = 1 << ErrWdog;

      // STOP BEFORE THE FIRST FORMED SAMPLE
      // We read "records that have started" as records whose first roll
      // sample (n = -R) has been formed, so this shot gives no beat at all.
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(1, 3 * prf);
      stop_strobes();
      wait_cycles(wdog + 8 * cps);
      poll(RegStatus, StatusArmed | StatusState, 0, 1000, "watchdog before the first sample");
      rd_expect(RegErr, 1 << ErrWdog, 1 << ErrWdog, "ERR.WDOG before the first sample");
      rd_expect(RegIrqStatus, 1 << IrqAbortEnd, 1 << IrqAbortEnd,
                "IRQ.ABORT_END before the first sample");
      adc_run = 1'b1;
      drain();
      if (rec_sb.records != 0 || gate_sb.results != 0) begin
        npa_log::error($sformatf(
                       "a shot stopped before its first formed sample gave %0d records and %0d gate results",
                       rec_sb.records,
                       gate_sb.results
                       ));
      end
      clear_counters();

      // A GAP OF EXACTLY WDOG CYCLES
      fork
        closing_watch();
      join_none
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(1, 3 * prf + int'(TxWindow));
      wait_cycles((start + len / 2) * cps);
      adc_extra = wdog - cps;
      wait_cycles(wdog + 2 * cps);
      if (adc_extra != 0) npa_log::error("testbench: the long strobe gap was not driven");
      poll(RegStatus, StatusArmed | StatusState, 0, (entries + 2) * prf, "sweep with a WDOG gap");
      rd_expect(RegErr, 0, 1 << ErrWdog, "ERR.WDOG after a gap of exactly WDOG cycles");
      drain();
      if (rec_sb.aborted != 0) npa_log::error("a strobe gap of exactly WDOG cycles aborted a shot");
      shots = entries;

      // STOP IN MID-RECORD, DISARM PENDING, RECORD STREAM STALLED
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(shots + 1, 3 * prf);
      wait_cycles((start + len / 2) * cps);
      wr(RegCmd, CmdDisarm, 4'hF, 0);
      rec_stall_until = cycle + 3000;
      stop_strobes();
      rd_expect(RegStatus, 3 << 1, StatusArmed | StatusState,
                "STATUS while the strobes are stopped");
      wait_cycles(wdog + 8 * cps);
      poll(RegStatus, StatusArmed | StatusState, 0, 1000, "watchdog with a disarm pending");
      rd_expect(RegErr, 1 << ErrWdog, 1 << ErrWdog, "ERR.WDOG");
      poll(RegIrqStatus, 1 << IrqAbortEnd, 1 << IrqAbortEnd, 1000, "IRQ.ABORT_END");
      rd_expect(RegCntOverrun, 0, 32'hFFFF_FFFF, "CNT_OVERRUN while the strobes were stopped");
      adc_run = 1'b1;
      drain();
      shots++;
      aborted = nbeam;
      if (rec_sb.aborted != aborted) begin
        npa_log::error(
            $sformatf(
            "stop in mid-record: %0d aborted records, expected %0d", rec_sb.aborted, aborted));
      end
      wr(RegErr, 32'hFFFF_FFFF, 4'hF, 0);
      wr(RegIrqStatus, 32'hFFFF_FFFF, 4'hF, 0);

      // STOP IN THE LAST SHOT OF A SWEEP
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(shots + entries, (entries + 2) * prf + int'(TxWindow));
      wait_cycles((start + len / 3) * cps);
      stop_strobes();
      wait_cycles(wdog + 8 * cps);
      poll(RegStatus, StatusArmed | StatusState, 0, 1000, "watchdog in the last shot");
      poll(RegIrqStatus, 1 << IrqSweepEnd, 1 << IrqSweepEnd, 1000,
           "IRQ.SWEEP_END after the last shot was aborted");
      adc_run = 1'b1;
      drain();
      shots += entries;
      aborted += nbeam;
      if (rec_sb.aborted != aborted) begin
        npa_log::error($sformatf(
                       "stop in the last shot: %0d aborted records in all, expected %0d",
                       rec_sb.aborted,
                       aborted
                       ));
      end

      // CLEAN SWEEP
      wr(RegWdog, 4096, 4'hF, 0);
      run_single_sweep(prf, (entries + 2) * prf);
      shots += entries;
      check_end(0, shots, 0, 3);
      entry = '{0, 1, 2, 0, 0, 1, 2, 0, 1, 2};
      check_shot_records(shots, bank, entry);
    endtask

    // Entries whose transmit and first receive laws lie in different banks,
    // in both directions and at the sweep start, are skipped at the shortest
    // period. Each takes one trigger, and the shots around them keep time.
    task t_split_bank();
      int start;
      int len;
      int prf;
      int a_tx;
      int b_tx;
      int hold;
      int lost;
      int expected_trigger[$];
      int bank[$];
      int entry[$];
      budget = 800000;
      start_block();
      clear_counters();
      start = filter_roll + 13;
      len   = 64;
      prf   = round_up(t_prf_min(start, len), cps);
      a_tx  = 10;
      b_tx  = bank_laws + 10;
      make_laws(0, 0, nbeam, 10, 30, 8, adc_max / 5, len, norm_default);
      make_laws(0, bank_laws - 2, nbeam, 11, 30, 8, adc_max / 5, len, norm_default);
      make_laws(1, 0, nbeam, 10, 30, 8, adc_max / 5, len, norm_default);

      // TABLE 1, BOTH BANKS
      program_entry(1, 0, b_tx, 0);
      program_entry(1, 1, a_tx, 0);
      program_entry(1, 2, a_tx, bank_laws);
      program_entry(1, 3, b_tx, bank_laws);
      program_entry(1, 4, 11, bank_laws - 2);
      program_entry(1, 5, a_tx, bank_laws + 10);
      set_sweep(1, 1'b1, 1'b1, 6);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      fork
        closing_watch();
      join_none

      // The model learns of a skipped entry at the next shot, and the last
      // entry has none, so the skip flags and sweep ends are checked here.
      err_model_mask = ErrModelBits & ~((1 << ErrSkipBank) | (1 << ErrSkipSplit));
      irq_model_mask = irq_model_mask & ~((1 << IrqSweepEnd) | (1 << IrqError));

      // TWO SWEEPS
      rec_duty = 90;
      gate_duty = 90;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(4, 12 * prf);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, 10 * prf, "two sweeps with split entries");
      poll(RegCntSweeps, 32'hFFFF_FFFF, 2, 1000, "sweep end after a split last entry");
      rd_expect(RegIrqStatus, 1 << IrqSweepEnd, 1 << IrqSweepEnd, "IRQ.SWEEP_END");
      rd_expect(RegCntSkipped, 6, 32'hFFFF_FFFF, "CNT_SKIPPED");
      rd_expect(RegErr, 1 << ErrSkipSplit, (1 << ErrSkipSplit) | (1 << ErrSkipBank),
                "ERR.SKIP_SPLIT only");

      // ONE TRIGGER PER SKIPPED ENTRY
      // Triggers 1, 3, 4, 7, 9 and 10 of the timer fire, counted from the
      // shot of trigger 1.
      expected_trigger = '{1, 3, 4, 7, 9, 10};
      entry = '{1, 3, 4, 1, 3, 4};
      bank = '{0, 1, 0, 0, 1, 0};
      if (fires_seen == expected_trigger.size()) begin
        foreach (expected_trigger[i]) begin
          if (fire_cycles[i] - fire_cycles[0] != longint'(expected_trigger[i] - 1) * prf) begin
            npa_log::error($sformatf(
                           "shot %0d fired %0d cycles after the first, expected %0d periods of %0d",
                           i,
                           fire_cycles[i] - fire_cycles[0],
                           expected_trigger[i] - 1,
                           prf
                           ));
          end
          if (fire_entries[i] != entry[i]) begin
            npa_log::error($sformatf(
                           "shot %0d used entry %0d, expected %0d", i, fire_entries[i], entry[i]));
          end
        end
      end
      lost = timer_lost(0, prf, -1, 1, hold);
      if (lost != 4)
        npa_log::error($sformatf(
                       "%0d triggers gave no shot, expected the 4 of the split entries", lost));
      check_end(0, entry.size(), 6, 2);
      check_shot_records(entry.size(), bank, entry);
    endtask

    // The sweep's last entry lies in a bank the sweep does not allow. The
    // sweep still ends, and a commit requested in mid-sweep then applies.
    task t_skip_last();
      int start;
      int len;
      int prf;
      int entries;
      int hold;
      int lost;
      int expected_trigger[$];
      int bank[$];
      int entry[$];
      budget = 800000;
      start_block();
      clear_counters();
      start = filter_roll;
      len = int'(RecLenMin);
      prf = round_up(t_prf_min(start, len), cps);
      entries = 4;
      make_laws(0, 0, 3 + nbeam - 1, 10, 20, 8, adc_max / 5, len, norm_default);
      make_laws(1, 0, nbeam, 10, 20, 8, adc_max / 5, len, norm_default);
      program_entry(0, 0, 10, 0);
      program_entry(0, 1, 10, 1);
      program_entry(0, 2, 10, 2);
      program_entry(0, 3, bank_laws + 10, bank_laws);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      fork
        closing_watch();
      join_none
      err_model_mask = ErrModelBits & ~((1 << ErrSkipBank) | (1 << ErrSkipSplit));
      irq_model_mask = irq_model_mask & ~((1 << IrqSweepEnd) | (1 << IrqError));

      // NEW SETTINGS, COMMITTED IN MID-SWEEP
      write_settings(start, len, 2, 1, 0, norm_default, 8);
      wr(RegTcg, 32'h0200_0000, 4'hF, 0);
      rec_duty  = 90;
      gate_duty = 90;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(1, 4 * prf);
      wr(RegCmd, CmdCommit, 4'hF, 0);
      wait_fires(3, 3 * prf);
      rd_expect(RegStatus, StatusCommitPending, StatusCommitPending,
                "STATUS.COMMIT_PENDING before the skipped last entry");

      // BOUNDARY AFTER THE SKIPPED ENTRY
      poll(RegStatus, StatusCommitPending, 0, 2 * prf + TDrain,
           "commit after a skipped last entry");
      rd_expect(RegIrqStatus, (1 << IrqSweepEnd) | (1 << IrqCommit),
                (1 << IrqSweepEnd) | (1 << IrqCommit),
                "IRQ.SWEEP_END and IRQ.COMMIT after the skipped entry");
      rd_expect(RegCntSweeps, 1, 32'hFFFF_FFFF, "CNT_SWEEPS after the first sweep");
      if (fires_seen != 3) begin
        npa_log::error($sformatf("%0d shots fired before the commit applied, expected 3", fires_seen
                       ));
      end
      wait_fires(4, 3 * prf + TDrain);
      settings_applied();
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      poll(RegStatus, StatusArmed | StatusState, 0, 6 * prf, "second sweep");
      poll(RegCntSweeps, 32'hFFFF_FFFF, 2, 1000, "second sweep end");

      // SHOT TIMES
      // Triggers 0, 1, 2, 4, 5 and 6 fire. The trigger after the boundary may
      // wait for the commit.
      expected_trigger = '{0, 1, 2, 4, 5, 6};
      entry = '{0, 1, 2, 0, 1, 2};
      bank = '{0, 0, 0, 0, 0, 0};
      foreach (entry[i]) begin
        if (i < fires_seen && fire_entries[i] != entry[i]) begin
          npa_log::error($sformatf(
                         "shot %0d used entry %0d, expected %0d", i, fire_entries[i], entry[i]));
        end
      end
      lost = timer_lost(0, prf, 3, 2, hold);
      if (lost != 1) begin
        npa_log::error(
            $sformatf(
            "%0d triggers without a shot, expected exactly the one of the skipped entry", lost));
      end
      rd_expect(RegErr, 1 << ErrSkipBank, (1 << ErrSkipBank) | (1 << ErrSkipSplit),
                "ERR.SKIP_BANK only");
      check_end(0, entry.size(), 2, 2);
      check_shot_records(entry.size(), bank, entry);
    endtask

    // The gate stream is stalled from before the first shot to after the
    // sweep end. Exactly 256 / 8 results fit, every later one is dropped,
    // and the sweep end still comes on time.
    task t_gate_stall_end();
      int start;
      int len;
      int prf;
      int entries;
      int fit;
      longint last_sample;
      int unsigned data;
      budget = 1000000;
      start_block();
      clear_counters();
      start = filter_roll;
      len = int'(RecLenMin);
      prf = t_prf_min(start, len);
      fit = int'(GateFifoDepth) / int'(GateBeats);
      entries = fit / nbeam + 3;
      if (entries > nlaw) entries = nlaw;
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 20, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, 1 << IrqSweepEnd, 4'hF, 0);

      // SWEEP WITH THE GATE STREAM STALLED
      rec_duty = 100;
      gate_stall_until = cycle + 100000000;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(entries, (entries + 3) * prf);
      last_sample = fire_cycles[entries-1] + (start + len - 1 + int'(DMin)) * cps;
      poll(RegIrqStatus, 1 << IrqSweepEnd, 1 << IrqSweepEnd, 2 * prf,
           "sweep end with the gate stream stalled");
      npa_log::info(
          $sformatf(
          "IRQ.SWEEP_END seen %0d cycles after the last record sample's strobe", cycle - last_sample
          ));
      // The gates see sample L-1 once the filters have taken R more samples.
      // The 200 cycles for the pipeline ahead of the gates are our allowance,
      // because the specification gives no figure for it.
      if (cycle - last_sample > (filter_roll + 1) * cps + 200 + 256) begin
        npa_log::error($sformatf(
                       "IRQ.SWEEP_END came %0d cycles after the last record sample, later than its dropped gate result could have been posted",
                       cycle - last_sample
                       ));
      end
      if (vif.irq !== 1'b1) npa_log::error("irq_o low with IRQ.SWEEP_END set and enabled");
      rd_expect(RegCntGateDrop, entries * nbeam - fit, 32'hFFFF_FFFF, "CNT_GATE_DROP");
      rd_expect(RegIrqStatus, 1 << IrqGateDrop, 1 << IrqGateDrop, "IRQ.GATE_DROP");
      rd_expect(RegCntSweeps, 1, 32'hFFFF_FFFF, "CNT_SWEEPS");
      if (gate_sb.results != 0) npa_log::error("gate beats passed a stalled stream");

      // RELEASE
      gate_stall_until = 0;
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      check_end(0, entries, 0, 1);
      if (gate_sb.results != fit) begin
        npa_log::error(
            $sformatf(
            "%0d gate results delivered after the stall, the FIFO holds %0d", gate_sb.results, fit
            ));
      end
    endtask

    // Error table rows that no other test covers: the delay clamp (and a
    // delay at the buffer limit with phase 15/16 that is not clamped), a
    // strobe too soon during a shot, and the window of the record OVR flag.
    task t_errors();
      int start;
      int len;
      int prf;
      int entries;
      int law;
      int rx_first;
      int stride;
      int receive_laws;
      int tx;
      int saved_noise;
      int saved_echo[int];
      longint t;
      longint fire;
      longint last;
      int shots;
      int ovr_expected[$];
      int no_banks[$];
      int no_entries[$];
      budget = 1500000;
      start_block();
      clear_counters();
      entries = 3;
      len = 64;

      // LAWS
      // Receive laws from 40 and transmit law 10 where the bank holds them. A
      // small bank starts the receive laws at 0, and the transmit law moves
      // past them where they would reach it.
      stride = corner_entry_stride(entries);
      receive_laws = (entries - 1) * stride + nbeam;
      rx_first = (40 + receive_laws <= bank_laws) ? 40 : 0;
      tx = (rx_first > 10 || rx_first + receive_laws <= 10) ? 10 : rx_first + receive_laws;

      // DELAY CLAMP
      // Channel 5 of the first entry's beam 0 is clamped at the top, channel 9
      // of the second entry's beam 0 at zero, and channel 7 of the third
      // entry's beam 0 lies just inside the top. Where entries overlap, a law
      // brings its clamp to every beam that uses it.
      start = dly_max + 20;
      prf = t_prf_min(start, len) + 20;
      make_laws(0, rx_first, receive_laws, tx, 20, 8, adc_max / 5, len, norm_default);
      for (int e = 0; e < entries; e++) program_entry(0, e, tx, rx_first + e * stride);
      axi_jitter = 0;
      law = rx_first;
      laws[law].delay[5] = dly_max;
      write_knot(law, 0, 5, knot_fields(64 * dly_max + 62, 0, 0));
      law = rx_first + stride;
      laws[law].delay[9] = 2;
      write_knot(law, 0, 9, knot_fields(2 * 64, -(1 << 17), 0));
      law = rx_first + 2 * stride;
      laws[law].delay[7] = dly_max;
      write_knot(law, 0, 7, knot_fields(64 * dly_max + 60, 0, 0));
      axi_jitter = 30;
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      fork
        closing_watch();
      join_none
      run_single_sweep(prf, (entries + 2) * prf);
      rd_expect(RegErr, 1 << ErrClamp, 1 << ErrClamp, "ERR.CLAMP");
      drain();
      for (int e = 0; e < entries; e++) begin
        for (int b = 0; b < nbeam; b++) begin
          int key;
          bit clamp_expected;
          key = b * (1 << 20) + e;
          clamp_expected = (e * stride + b == 0) || (e * stride + b == stride);
          if (!closing_beat.exists(key)) begin
            npa_log::error($sformatf("clamp sweep: no closing beat for shot %0d beam %0d", e, b));
          end else if (closing_law[key] != rx_first + e * stride + b) begin
            npa_log::error($sformatf("clamp sweep shot %0d beam %0d: law %0d, expected %0d", e, b,
                                     closing_law[key], rx_first + e * stride + b));
          end else if (closing_beat[key][35] != clamp_expected) begin
            npa_log::error($sformatf(
                           "clamp sweep shot %0d beam %0d (law %0d): CLAMP %0d, expected %0d",
                           e,
                           b,
                           closing_law[key],
                           closing_beat[key][35],
                           clamp_expected
                           ));
          end
        end
      end
      shots = entries;

      // STROBE TOO SOON DURING A SHOT
      // The shot sees only zero samples, so its records are zero whatever the
      // block makes of the extra strobe, and only length and framing matter.
      start = filter_roll + 13;
      prf   = t_prf_min(start, len) + 40;
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      saved_noise = adc_noise;
      for (int b = 0; b < nbeam; b++) begin
        saved_echo[rx_first+b]  = laws[rx_first+b].echo_n;
        laws[rx_first+b].echo_n = -1;
      end
      adc_noise = 0;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(shots + 1, 3 * prf);
      wait_cycles((start + len / 2) * cps);
      adc_run = 1'b0;
      wait_cycles(2 * cps);
      adc_manual = 1'b1;
      vif.adc_strobe <= 1'b1;
      @(posedge vif.clk);
      @(posedge vif.clk);
      vif.adc_strobe <= 1'b0;
      @(posedge vif.clk);
      adc_wait = cps;
      adc_manual = 1'b0;
      adc_run = 1'b1;
      fire = fire_cycles[shots];
      while (cycle < fire + (start + len + filter_roll + int'(DMin) + 8) * cps) @(posedge vif.clk);
      adc_noise = saved_noise;
      foreach (saved_echo[key]) laws[key].echo_n = saved_echo[key];
      poll(RegStatus, StatusArmed | StatusState, 0, (entries + 2) * prf,
           "sweep with an early strobe");
      rd_expect(RegErr, 1 << ErrStrobe, 1 << ErrStrobe,
                "ERR.STROBE after a strobe too soon in a shot");
      err_allowed |= 1 << ErrStrobe;
      shots += entries;

      // RECORD OVR WINDOW
      // Overrange on the strobe before F and after the last formed sample
      // leaves OVR clear; on F or on the last formed sample it sets OVR.
      adc_clip_ovr = 1'b0;
      write_settings(start, len, 1, 0, 0, norm_default, 8);
      commit_settings();
      wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      for (int e = 0; e < entries; e++) begin
        t = worst_trigger_at_or_after(edge_cycle() + 40);
        fire = t + int'(TSetup) + cps;
        last = fire + (start + len + filter_roll - 1 + int'(DMin)) * cps;
        fork
          begin
            case (e)
              0: begin
                ovr_on_strobe(fire - cps, 3);
                ovr_on_strobe(last + cps, 3);
              end
              1: ovr_on_strobe(fire, 3);
              default: ovr_on_strobe(last, 3);
            endcase
          end
          pin_trigger(t);
        join
        ovr_expected.push_back(e != 0);
        while (cycle < last + 4 * cps) @(posedge vif.clk);
        if (fires_seen != shots + e + 1 || fire_cycles[shots+e] != fire) begin
          npa_log::error($sformatf("OVR window shot %0d: fire expected in cycle %0d", e, fire));
        end
        wait_cycles(300);
      end
      poll(RegStatus, StatusArmed | StatusState, 0, 2 * prf, "OVR window sweep");
      rd_expect(RegOvrCh0, 1 << 3, 1 << 3, "OVR_CH0 bit 3");
      rd_expect(RegErr, 1 << ErrOverrange, 1 << ErrOverrange, "ERR.OVERRANGE");
      drain();
      for (int e = 0; e < entries; e++) begin
        for (int b = 0; b < nbeam; b++) begin
          int key;
          key = b * (1 << 20) + shots + e;
          if (closing_beat.exists(key) && closing_beat[key][34] != ovr_expected[e]) begin
            npa_log::error($sformatf(
                           "OVR window shot %0d beam %0d: OVR %0d, expected %0d",
                           e,
                           b,
                           closing_beat[key][34],
                           ovr_expected[e]
                           ));
          end
        end
      end
      shots += entries;
      check_end(0, shots, 0, 3);
      check_shot_records(shots, no_banks, no_entries);
    endtask

    // RESET IN MID-TRAFFIC ON EVERY PORT
    // Raw AXI transfers that stay open until a reset ends them.
    task axi_write_hold(int unsigned addr, int unsigned data, bit withhold_data);
      vif.awaddr  <= addr[AxiAw-1:0];
      vif.awvalid <= 1'b1;
      vif.wdata   <= data;
      vif.wstrb   <= 4'hF;
      vif.wvalid  <= !withhold_data;
      vif.bready  <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          vif.awvalid <= 1'b0;
          vif.wvalid  <= 1'b0;
          return;
        end
        if (vif.awvalid && vif.awready) vif.awvalid <= 1'b0;
        if (vif.wvalid && vif.wready) vif.wvalid <= 1'b0;
      end
    endtask

    task axi_read_hold(int unsigned addr);
      vif.araddr  <= addr[AxiAw-1:0];
      vif.arvalid <= 1'b1;
      vif.rready  <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          vif.arvalid <= 1'b0;
          return;
        end
        if (vif.arvalid && vif.arready) vif.arvalid <= 1'b0;
      end
    endtask

    // AXI slaves drive BVALID and RVALID low in reset, and no response may
    // outlive the reset.
    task check_axi_quiet(string when);
      if (vif.bvalid !== 1'b0 || vif.rvalid !== 1'b0) begin
        npa_log::error($sformatf("%s: BVALID %b RVALID %b in reset", when, vif.bvalid, vif.rvalid));
      end
    endtask

    task reset_ports(int hold_cycles, string when);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      #0.2;
      check_quiet_in_reset();
      check_axi_quiet(when);
      repeat (hold_cycles) begin
        @(posedge vif.clk);
        #0.1;
        check_axi_quiet(when);
      end
    endtask

    // Release at a negedge; returns in the first cycle after the internal reset.
    task release_to_first_cycle(output longint first_cycle);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      @(posedge vif.clk);
      @(posedge vif.clk);
      first_cycle = edge_cycle() + 1;
    endtask

    task check_after_reset(string when);
      rd_expect(RegStatus, 0, 32'h0000_003F, {"STATUS after ", when});
      rd_expect(RegSweepActive, 0, 32'hFFFF_FFFF, {"SWEEP_ACTIVE after ", when});
      rd_expect(RegPrfPeriod, 0, 32'hFFFF_FFFF, {"PRF_PERIOD after ", when});
      rd_expect(RegStartDelay, filter_roll, 32'hFFFF_FFFF, {"START_DELAY after ", when});
      rd_expect(RegCntShots, 0, 32'hFFFF_FFFF, {"CNT_SHOTS after ", when});
      rd_expect(RegCntOverrun, 0, 32'hFFFF_FFFF, {"CNT_OVERRUN after ", when});
    endtask

    task t_reset_ports();
      int start;
      int len;
      int entries;
      int prf;
      int resp;
      int unsigned data;
      int fires_before;
      longint latency;
      longint first_cycle;
      budget = 1200000;
      start_block();
      clear_counters();
      start = filter_roll + 13;
      len = 256;
      entries = 3;
      prf = t_prf_min(start, len) + 40;
      setup_bank_sweep(0, 0, entries, start, len, norm_default, 40, adc_max / 5);
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 255);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);

      // RESET 1: WRITE AND READ IN FLIGHT, STREAMS HELD, PULSERS FIRING
      rec_stall_until  = cycle + 1000000;
      gate_stall_until = cycle + 1000000;
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(2, 4 * prf);
      wait_cycles(12);
      fork
        axi_write_hold(RegPrfPeriod, 1234, 1'b0);
      join_none
      repeat (20) begin
        @(posedge vif.clk);
        if (vif.bvalid === 1'b1) break;
      end
      fork
        axi_read_hold(RegId);
      join_none
      wait_cycles(3);
      if (vif.fire === '0 || vif.bvalid !== 1'b1 || vif.rec_tvalid !== 1'b1 || vif.gate_tvalid !== 1'b1 ||
          (vif.arvalid !== 1'b1 && vif.rvalid !== 1'b1)) begin
        npa_log::error($sformatf(
                       "testbench: reset 1 missed its traffic (fire %h bvalid %b arvalid %b rvalid %b rec_tvalid %b gate_tvalid %b)",
                       vif.fire,
                       vif.bvalid,
                       vif.arvalid,
                       vif.rvalid,
                       vif.rec_tvalid,
                       vif.gate_tvalid
                       ));
      end
      ovr_next[6] = 1'b1;
      reset_ports(6, "reset 1");

      // FIRST CYCLE: AXI WRITE, STROBE AND TRIGGER EDGE
      rec_stall_until = 0;
      gate_stall_until = 0;
      adc_manual = 1'b1;
      vif.adc_strobe <= 1'b0;
      release_to_first_cycle(first_cycle);
      vif.adc_strobe <= 1'b1;
      vif.adc_ovr <= '0;
      vif.adc_ovr[5] <= 1'b1;
      vif.trig_in <= 1'b1;
      axi_jitter = 0;
      fork
        wr(RegCtrl, CtrlTrigExt | CtrlTrigOutEn, 4'hF, 0);
        begin
          @(posedge vif.clk);
          vif.adc_strobe <= 1'b0;
          vif.adc_ovr <= '0;
        end
      join
      if (last_aw_cycle != first_cycle || last_w_cycle != first_cycle) begin
        npa_log::error($sformatf(
                       "write in the first cycle after reset 1 (%0d) was taken in cycles %0d and %0d",
                       first_cycle,
                       last_aw_cycle,
                       last_w_cycle
                       ));
      end
      adc_wait   = cps;
      adc_manual = 1'b0;
      axi_jitter = 30;
      rd_expect(RegOvrCh0, 1 << 5, 32'hFFFF_FFFF, "OVR_CH0 after reset 1");
      rd_expect(RegIrqStatus, 1 << IrqError, 32'hFFFF_FFFF, "IRQ_STATUS after reset 1");
      check_after_reset("reset 1");

      // The pin rose while the block was disarmed, so no shot until it rises again.
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 255);
      commit_settings();
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      fires_before = fires_seen;
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_cycles(3 * prf);
      if (fires_seen != fires_before) begin
        npa_log::error("a trigger edge while disarmed fired a shot after the arm");
      end
      @(negedge vif.clk);
      vif.trig_in = 1'b0;
      wait_cycles(4);
      ext_trigger();
      wait_fires(fires_before + 1, 200);
      if (fires_seen > fires_before) begin
        latency = fire_cycles[fires_before] - trig_rise_cycle - TrigSync;
        if (latency < int'(TSetup) + 1 || latency > int'(TSetup) + cps) begin
          npa_log::error(
              $sformatf("trigger after reset 1 fired %0d cycles after the trigger cycle", latency));
        end
      end

      // RESET 2: READ RESPONSE HELD, STREAMS MID-RECORD, SWAP AND COMMIT PENDING
      wait_cycles((start + len / 2) * cps);
      set_sweep(1, 1'b0, 1'b1, 2, 1'b0);
      wr(RegCmd, CmdCommit, 4'hF, 0);
      rd_expect(RegStatus, StatusSwapPending | StatusCommitPending,
                StatusSwapPending | StatusCommitPending, "pending before reset 2");
      fork
        axi_read_hold(RegStatus);
      join_none
      repeat (20) begin
        @(posedge vif.clk);
        if (vif.rvalid === 1'b1) break;
      end
      if (vif.rvalid !== 1'b1) npa_log::error("testbench: reset 2 has no read response waiting");
      @(negedge vif.clk);
      vif.trig_in = 1'b1;
      reset_ports(4, "reset 2");
      @(negedge vif.clk);
      vif.trig_in = 1'b0;
      wait_cycles(2);

      // FIRST CYCLE: AXI READ AND STROBE
      adc_manual = 1'b1;
      vif.adc_strobe <= 1'b0;
      release_to_first_cycle(first_cycle);
      vif.adc_strobe <= 1'b1;
      vif.adc_ovr <= '0;
      vif.adc_ovr[4] <= 1'b1;
      axi_jitter = 0;
      fork
        rd_expect(RegId, IdValue, 32'hFFFF_FFFF, "ID in the first cycle after reset 2");
        begin
          @(posedge vif.clk);
          vif.adc_strobe <= 1'b0;
          vif.adc_ovr <= '0;
        end
      join
      if (last_ar_cycle != first_cycle) begin
        npa_log::error($sformatf(
                       "read in the first cycle after reset 2 (%0d) was taken in cycle %0d",
                       first_cycle,
                       last_ar_cycle
                       ));
      end
      adc_wait   = cps;
      adc_manual = 1'b0;
      axi_jitter = 30;
      rd_expect(RegOvrCh0, 1 << 4, 32'hFFFF_FFFF, "OVR_CH0 after reset 2");
      check_after_reset("reset 2");

      // RESET 3: LAW WRITE WITH ITS DATA NOT YET SENT, DURING A FIRE
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 1, 0, 0, norm_default, 255);
      commit_settings();
      wr(RegPrfPeriod, prf, 4'hF, 0);
      wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
      wr(RegCmd, CmdArm, 4'hF, 0);
      wait_fires(fires_seen + 1, 4 * prf);
      fork
        axi_write_hold(law_addr(bank_laws + 3, 32'h2200), 32'hFFFF_FFFF, 1'b1);
      join_none
      repeat (300) begin
        @(posedge vif.clk);
        if (vif.fire !== '0) break;
      end
      if (vif.fire === '0) npa_log::error("testbench: no fire pulse for reset 3 to cut");
      reset_ports(3, "reset 3");
      release_reset();
      check_after_reset("reset 3");

      // SWEEP FROM THE KEPT LAWS
      clear_counters();
      set_sweep(0, 1'b1, 1'b0, entries);
      write_settings(start, len, 2, 1, 0, norm_default, 8);
      commit_settings();
      wr(law_addr(bank_laws + 3, 32'h2200), 32'h0000_0000, 4'hF, 0);
      rd_expect(law_addr(bank_laws + 3, 32'h2200), 0, 32'hFFFF_FFFF,
                "law word written after reset 3");
      wr(RegIrqEnable, IrqAll, 4'hF, 0);
      rec_duty  = 70;
      gate_duty = 70;
      run_single_sweep(prf, (entries + 2) * prf);
      check_end(0, entries);
    endtask

// OVERLAPPING SHOT TESTS
task run_shots_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "t_tx_overlap": t_tx_overlap();
    "t_abort_trunc_gate": t_abort_trunc_gate();
    "t_tx_abort_overlap": t_tx_abort_overlap();
    "t_tx_arm_wait": t_tx_arm_wait();
    default: found = 1'b0;
  endcase
endtask

// A transmit law cuts a pulse when an enabled channel reaches past the shot window.
function bit shots_law_cuts(int law);
  for (int ch = 0; ch < nch; ch++) begin
    if (laws[law].tx_en[ch] && laws[law].tx_delay[ch] + set_width > int'(TxWindow)) return 1'b1;
  end
  return 1'b0;
endfunction

// Transmit delays up to the end of the shot window at T_PRF_MIN, so that the
// pulses of several shots are pending at once. Two transmit laws alternate.
// Law A fires channel 0 at 1,500 and channel 1 at 4,000 cycles, law B fires
// them at 10 and 2,000, so the next shot's pulse comes before the earlier
// shot's, and law B cuts channel 2 at the window end. Channel 3 of both laws
// lands about one period apart, so pulses of two shots meet there.
task t_tx_overlap();
  int start;
  int len;
  int prf;
  int shots;
  int width;
  int tx_a;
  int tx_b;
  int open_min;
  int unsigned err;
  bit cut;
  budget = 400000;
  start_block();
  clear_counters();
  start = filter_roll;
  len = int'(RecLenMin);
  width = 8;
  prf = t_prf_min(start, len);
  shots = (int'(TxWindow) - 1) / prf + 2;
  tx_a = bank_laws - 2;
  tx_b = bank_laws - 1;
  write_settings(start, len, 1, 0, 0, norm_default, width);
  commit_settings();

  // RECEIVE LAWS
  for (int law = 0; law <= nbeam; law++) begin
    laws[law] = make_rx_law(20, 8, adc_max / 5, len, norm_default);
    program_law(law);
  end

  // TRANSMIT LAWS
  laws[tx_a] = new();
  laws[tx_b] = new();
  for (int ch = 0; ch < nch; ch++) begin
    laws[tx_a].tx_en[ch] = 1'b1;
    laws[tx_a].tx_delay[ch] = ch;
    laws[tx_b].tx_en[ch] = (ch % 5 != 4);
    laws[tx_b].tx_delay[ch] = $urandom_range(0, int'(TxWindow) - 1 - width);
  end
  laws[tx_a].tx_delay[0] = 1500;
  laws[tx_a].tx_delay[1] = 4000;
  laws[tx_a].tx_delay[3] = prf + 3;
  laws[tx_b].tx_delay[0] = 10;
  laws[tx_b].tx_delay[1] = 2000;
  laws[tx_b].tx_delay[2] = int'(TxWindow) - 3;
  laws[tx_b].tx_delay[3] = 0;
  program_law(tx_a);
  program_law(tx_b);
  for (int e = 0; e < shots; e++) program_entry(0, e, (e % 2 == 0) ? tx_a : tx_b, e % 2);
  set_sweep(0, 1'b1, 1'b0, shots);
  if (shots_law_cuts(tx_a) || !shots_law_cuts(tx_b)) begin
    npa_log::error("transmit laws: law A must cut no pulse and law B must cut one");
  end

  // ONE SWEEP AT T_PRF_MIN
  // ERR.TX_CUT counts in t_F + 2, the cycle trig_o rises, and is cleared well
  // before the next shot, so each shot's bit is read on its own.
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  wr(RegPrfPeriod, prf, 4'hF, 0);
  wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
  wr(RegCmd, CmdArm, 4'hF, 0);
  for (int shot = 0; shot < shots; shot++) begin
    wait_fires(shot + 1, 2 * prf + 400);
    if (fires_seen < shot + 1) break;
    cut = shots_law_cuts((shot % 2 == 0) ? tx_a : tx_b);
    rd_model(RegErr, 1 << ErrTxCut, err);
    if (err[ErrTxCut] != cut) begin
      npa_log::error($sformatf(
                     "shot %0d of transmit law %s: ERR.TX_CUT %0d, expected %0d",
                     shot,
                     (shot % 2 == 0) ? "A" : "B",
                     err[ErrTxCut],
                     cut
                     ));
    end
    if (err[ErrTxCut]) wr(RegErr, 1 << ErrTxCut, 4'hF, 0);
  end
  poll(RegStatus, StatusArmed | StatusState, 0, 4 * prf, "sweep of overlapping shots");

  // The last shot's pulses run on after the block is idle.
  while (shot_windows.size() != 0) @(posedge vif.clk);
  wait_cycles(2);
  open_min = (int'(TxWindow) - 1 - cps) / prf + 1;
  if (open_min > shots) open_min = shots;
  npa_log::info($sformatf(
                "%0d shots %0d cycles apart, up to %0d shot windows open at once",
                fires_seen,
                prf,
                shot_windows_max
                ));
  if (shot_windows_max < open_min) begin
    npa_log::error($sformatf(
                   "at most %0d shot windows were open at once, expected %0d",
                   shot_windows_max,
                   open_min
                   ));
  end
  check_end(0, shots, 0, 1);
endtask

// Aborted records of the current run whose closing beat has TRUNC set, and
// how many of them have a gate result to compare with.
function void shots_count_abort_trunc(output int records, output int with_gate);
  records   = 0;
  with_gate = 0;
  foreach (rec_sb.outcome[key]) begin
    if (rec_sb.outcome[key] == RecAbort && rec_sb.closing_trunc.exists(key) &&
        rec_sb.closing_trunc[key]) begin
      records++;
      if (gate_sb.trunc_seen.exists(key)) with_gate++;
    end
  end
endfunction

// CMD.ABORT, then the strobe watchdog, while the records of a shot are
// dropping beats at a full output FIFO. m_rec_tready is low from the arm, so
// about 3.4 shots of records fill the FIFO and the next shot fills it in
// mid-record. The abort lands halfway between the first dropped beat and the
// record's last beat, and every gate result must carry its record's TRUNC.
task t_abort_trunc_gate();
  int start;
  int len;
  int beats;
  int entries;
  int prf;
  int shot_beats;
  int full_shots;
  int fill_beat;
  int abort_beat;
  int fires_before;
  int expected_shots;
  int records;
  int with_gate;
  int records_before;
  longint abort_cycle;
  budget = 1500000;
  start_block();
  clear_counters();
  start = filter_roll;
  beats = (int'(OutFifoDepth) * 10) / (nbeam * 34);
  len = 4 * beats;
  entries = 3;
  prf = t_prf_min(start, len);
  shot_beats = nbeam * (beats + 1);
  full_shots = int'(OutFifoDepth) / shot_beats;
  fill_beat = (int'(OutFifoDepth) - full_shots * shot_beats) / nbeam;
  abort_beat = (fill_beat + beats) / 2;
  npa_log::info($sformatf(
                "L %0d: %0d shots fit the output FIFO, the next fills it at data beat %0d of %0d, abort at beat %0d",
                len,
                full_shots,
                fill_beat,
                beats,
                abort_beat
                ));
  setup_bank_sweep(0, 0, entries, start, len, norm_default, 20, adc_max / 5);
  set_sweep(0, 1'b1, 1'b0, entries);
  write_settings(start, len, 1, 0, 0, norm_default, 8);
  commit_settings();
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  wr(RegPrfPeriod, prf, 4'hF, 0);
  wr(RegCtrl, CtrlTrigOutEn, 4'hF, 0);
  rec_duty = 100;
  gate_duty = 100;
  expected_shots = 0;
  records_before = 0;

  for (int variant = 0; variant < 2; variant++) begin
    // FILL THE OUTPUT FIFO
    if (variant == 1) wr(RegWdog, 300, 4'hF, 0);
    fires_before = fires_seen;
    rec_stall_until = cycle + longint'(full_shots + 4) * prf + 10000;
    wr(RegCmd, CmdArm, 4'hF, 0);
    wait_fires(fires_before + full_shots + 1, (full_shots + 2) * prf + 400);
    expected_shots += full_shots + 1;
    abort_cycle = fire_cycles[$] +
        longint'(start + 4 * (abort_beat + 1) - 1 + filter_roll - 1 + int'(DMin)) * cps;

    // END THE SHOT
    if (variant == 0) begin
      axi_jitter = 0;
      while (edge_cycle() < abort_cycle - 4) @(posedge vif.clk);
      wr(RegCmd, CmdAbort, 4'hF, 0);
      axi_jitter = 30;
      npa_log::info($sformatf(
                    "CMD.ABORT acted on %0d cycles after the fire strobe",
                    last_write_h + 2 - fire_cycles[$]
                    ));
      rec_stall_until = cycle;
      poll(RegStatus, StatusArmed | StatusState, 0, 4000, "abort");
    end else begin
      while (edge_cycle() < abort_cycle) @(posedge vif.clk);
      adc_run = 1'b0;
      wait_cycles(300 + 8 * cps);
      npa_model_abort(model);
      rec_stall_until = cycle;
      poll(RegStatus, StatusArmed | StatusState, 0, 4000, "watchdog");
      adc_run = 1'b1;
    end
    poll(RegIrqStatus, 1 << IrqAbortEnd, 1 << IrqAbortEnd, 2000, "IRQ.ABORT_END");
    wr(RegIrqStatus, 1 << IrqAbortEnd, 4'hF, 0);
    drain();

    // EVERY RECORD OF THE SHOT ABORTED AND TRUNCATED
    shots_count_abort_trunc(records, with_gate);
    if (records - records_before != nbeam) begin
      npa_log::error($sformatf(
                     "%s while beats were dropped: %0d records closed with ABORT and TRUNC, expected %0d",
                     (variant == 0) ? "CMD.ABORT" : "watchdog",
                     records - records_before,
                     nbeam
                     ));
    end
    records_before = records;
  end
  wr(RegWdog, 4096, 4'hF, 0);
  err_allowed = 1 << ErrWdog;
  check_end(0, expected_shots);

  // Gate results of aborted and truncated records reached the comparison of
  // check_end, which compares beat 0 TRUNC with every record's closing beat.
  shots_count_abort_trunc(records, with_gate);
  npa_log::info($sformatf(
                "%0d aborted and truncated records, %0d with a gate result compared",
                records,
                with_gate
                ));
  if (with_gate != 2 * nbeam) begin
    npa_log::error($sformatf(
                   "%0d gate results of aborted and truncated records compared, expected %0d",
                   with_gate,
                   2 * nbeam
                   ));
  end
endtask

// A complete shot with pulses 3,000 and 4,000 cycles after its fire, then
// shots armed at once after each CMD.ABORT, which lands 16 samples into the
// record. The first of them fires inside the complete shot's window, whose
// pulses must still fire. Every later arm waits for the window of the shot
// that the abort ended, so no shot fires while an aborted shot's pulses are due.
task t_tx_abort_overlap();
  int start;
  int len;
  int prf;
  int tx_long;
  int tx_short;
  int fires_before;
  longint first_fire;
  longint earliest;
  budget = 400000;
  start_block();
  clear_counters();
  start = filter_roll;
  len = int'(RecLenMin);
  prf = t_prf_min(start, len);
  tx_long = bank_laws - 2;
  tx_short = bank_laws - 1;
  write_settings(start, len, 1, 0, 0, norm_default, 8);
  commit_settings();
  for (int law = 0; law < nbeam; law++) begin
    laws[law] = make_rx_law(20, 8, adc_max / 5, len, norm_default);
    program_law(law);
  end
  laws[tx_long] = new();
  laws[tx_short] = new();
  for (int ch = 0; ch < nch; ch++) begin
    laws[tx_long].tx_en[ch] = 1'b1;
    laws[tx_long].tx_delay[ch] = ch;
    laws[tx_short].tx_en[ch] = 1'b1;
    laws[tx_short].tx_delay[ch] = 0;
  end
  laws[tx_long].tx_delay[0] = 4000;
  laws[tx_long].tx_delay[1] = 3000;
  program_law(tx_long);
  program_law(tx_short);
  program_entry(0, 0, tx_long, 0);
  program_entry(1, 0, tx_short, 0);
  set_sweep(0, 1'b1, 1'b0, 1);
  wr(RegIrqEnable, IrqAll, 4'hF, 0);

  // ONE COMPLETE SHOT
  wr(RegPrfPeriod, prf, 4'hF, 0);
  wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
  wr(RegCmd, CmdArm, 4'hF, 0);
  wait_fires(1, 2 * prf + 400);
  first_fire = fire_cycles[0];
  poll(RegStatus, StatusArmed | StatusState, 0, 2 * prf, "first shot");
  set_sweep(1, 1'b1, 1'b0, 1);

  // ABORTED SHOTS
  wr(RegPrfPeriod, 16, 4'hF, 0);
  for (int shot = 1; shot <= 3; shot++) begin
    fires_before = fires_seen;
    wr(RegCmd, CmdArm, 4'hF, 0);
    wait_fires(fires_before + 1, int'(TxWindow) + 400);
    if (fires_seen == fires_before) break;
    earliest = fire_cycles[fires_before-1] + TxWindow + TSetup + 2;
    if (shot > 1 && fire_cycles[fires_before] < earliest) begin
      npa_log::error($sformatf(
                     "shot %0d fired in cycle %0d, before cycle %0d that the window of the aborted shot of cycle %0d allows",
                     shot,
                     fire_cycles[fires_before],
                     earliest,
                     fire_cycles[fires_before-1]
                     ));
    end
    wait_cycles((start + 16) * cps);
    wr(RegCmd, CmdAbort, 4'hF, 0);
    poll(RegStatus, StatusArmed | StatusState, 0, 2000, "abort");
  end
  npa_log::info($sformatf("%0d shots, up to %0d shot windows open at once", fires_seen,
                          shot_windows_max));
  if (fire_cycles.size() > 1 && fire_cycles[1] >= first_fire + TxWindow) begin
    npa_log::error("the first aborted shot fired after the window of the complete shot");
  end
  if (shot_windows_max != 2) begin
    npa_log::error($sformatf("at most %0d shot windows were open at once, expected 2",
                             shot_windows_max));
  end
  while (shot_windows.size() != 0) @(posedge vif.clk);
  wait_cycles(2);
  check_end(-1, 4);
endtask

// A read whose AR handshake completes in the given cycle, compared with the
// model under a mask.
task shots_read_in_cycle(int unsigned addr, int unsigned mask, longint at,
                         output int unsigned data);
  int saved;
  @(negedge vif.clk);
  while (edge_cycle() + 1 < at) @(negedge vif.clk);
  saved = axi_jitter;
  axi_jitter = 0;
  rd_model(addr, mask, data);
  axi_jitter = saved;
  if (last_read_start != at) begin
    npa_log::error($sformatf("testbench: read of %06h started in cycle %0d, not %0d", addr,
                             last_read_start, at));
  end
endtask

// Timer period that puts a strobe in cycle effect + period + T_SETUP, the
// cycle before the first that the shot of an arm in effect from that cycle can
// fire in, so an arm one cycle early fires one strobe early.
function int shots_period(longint effect);
  longint phase;
  phase = (last_strobe_cycle - (effect + 40 + TSetup)) % cps;
  return 40 + int'((phase + cps) % cps);
endfunction

// CMD.ARM with h in the given cycle, expected to take effect in cycle effect,
// with the period of shots_period already written. A read in the cycle of the
// effect must see ARMED and a read before it must not, and the first timer
// trigger must fire on the strobe after cycle effect + period + T_SETUP.
task shots_arm(string what, longint h, longint effect, int period);
  int unsigned status;
  int fires_before;
  longint fire_expected;
  fires_before = fires_seen;
  write_in_cycle(RegCmd, CmdArm, h);
  if (last_write_h != h) begin
    npa_log::error($sformatf("testbench: %s: ARM served in cycle %0d, not %0d", what,
                             last_write_h, h));
  end

  // STATUS.ARMED
  // The slave is busy with the ARM until h + 3, so an arm that takes effect
  // sooner is read once, as soon as it can be.
  if (effect >= last_write_h + 8) begin
    rd_model(RegStatus, StatusArmed, status);
    if (status & StatusArmed) begin
      npa_log::error($sformatf("%s: STATUS.ARMED read 1 in cycle %0d, the arm takes effect in %0d",
                               what, last_read_start + 1, effect));
    end
    shots_read_in_cycle(RegStatus, StatusArmed, effect, status);
  end else begin
    rd_model(RegStatus, StatusArmed, status);
  end
  if (((status & StatusArmed) != 0) != (last_read_start >= effect)) begin
    npa_log::error($sformatf("%s: STATUS.ARMED read %0d in cycle %0d, the arm takes effect in %0d",
                             what, status & StatusArmed, last_read_start + 1, effect));
  end

  // FIRST TIMER TRIGGER
  fire_expected = effect + period + TSetup + cps;
  wait_fires(fires_before + 1, int'(effect - edge_cycle()) + period + int'(TSetup) + 2 * cps + 8);
  if (fires_seen > fires_before && fire_cycles[$] != fire_expected) begin
    npa_log::error($sformatf(
                   "%s: the first timer trigger fired in cycle %0d, expected %0d (arm in %0d, period %0d)",
                   what,
                   fire_cycles[$],
                   fire_expected,
                   effect,
                   period
                   ));
  end
  npa_log::info($sformatf("%s: ARM acted on in cycle %0d, in effect from cycle %0d", what, h + 2,
                          effect));
endtask

// CMD.ABORT acted on 16 samples into the record of the last shot.
task shots_abort_record();
  write_in_cycle(RegCmd, CmdAbort, fire_cycles[$] + (set_start + 16 + int'(DMin)) * cps - 2);
endtask

// Arms after shots that fired and were ended by CMD.ABORT or the watchdog wait
// for t_F + TX_WINDOW, an arm after an abort in setup or after t_last does not.
// Each arm is checked through STATUS.ARMED and the first timer trigger. Channel
// 0 fires in the last cycles of every window and channel 1 at 3,000 cycles.
task t_tx_arm_wait();
  int len;
  int tx;
  int wdog;
  int period;
  longint t_f;
  longint t_last;
  longint h;
  longint x;
  longint effect;
  budget = 400000;
  start_block();
  clear_counters();
  len = int'(RecLenMin);
  tx = bank_laws - 1;
  wdog = 200;
  write_settings(filter_roll, len, 1, 0, 0, norm_default, 8);
  commit_settings();
  for (int law = 0; law < nbeam; law++) begin
    laws[law] = make_rx_law(20, 8, adc_max / 5, len, norm_default);
    program_law(law);
  end
  laws[tx] = new();
  for (int ch = 0; ch < nch; ch++) begin
    laws[tx].tx_en[ch] = 1'b1;
    laws[tx].tx_delay[ch] = 3 * ch;
  end
  laws[tx].tx_delay[0] = int'(TxWindow) - set_width;
  laws[tx].tx_delay[1] = 3000;
  program_law(tx);
  program_entry(0, 0, tx, 0);
  set_sweep(0, 1'b1, 1'b0, 1);
  wr(RegIrqEnable, IrqAll, 4'hF, 0);
  wr(RegCtrl, CtrlTrigOutEn | CtrlSingle, 4'hF, 0);
  err_allowed = 1 << ErrWdog;

  // FIRST SHOT
  h = edge_cycle() + 20;
  period = shots_period(h + 2);
  wr(RegPrfPeriod, period, 4'hF, 0);
  shots_arm("first arm", h, h + 2, period);

  // ARM WHILE BUSY
  // An ARM in t_last + 1 waits for the sequencer to be idle in t_last + NBEAM.
  t_last = fire_cycles[$] + longint'(set_start + len + filter_roll - 1 + int'(DMin)) * cps;
  effect = t_last + nbeam;
  period = shots_period(effect);
  wr(RegPrfPeriod, period, 4'hF, 0);
  shots_arm("ARM while busy", t_last - 1, effect, period);

  // ABORT AFTER T_LAST
  // Acted on in t_last + 1, it ends nothing but leaves the sequencer idle from
  // t_last + 2, so the ARM, which comes as soon as the slave is free, takes
  // effect at once even while the shot's last slots are still being issued.
  t_last = fire_cycles[$] + longint'(set_start + len + filter_roll - 1 + int'(DMin)) * cps;
  x = t_last + 5;
  effect = x;
  period = shots_period(effect);
  wr(RegPrfPeriod, period, 4'hF, 0);
  write_in_cycle(RegCmd, CmdAbort, t_last - 1);
  shots_arm("abort after t_last, then an arm", x - 2, effect, period);

  // CMD.ABORT, THEN AN ARM AT ONCE
  t_f = fire_cycles[$];
  period = shots_period(t_f + TxWindow);
  wr(RegPrfPeriod, period, 4'hF, 0);
  shots_abort_record();
  shots_arm("CMD.ABORT, then an arm", last_write_h + 6, t_f + TxWindow, period);

  // WATCHDOG, THEN AN ARM
  t_f = fire_cycles[$];
  wr(RegWdog, wdog, 4'hF, 0);
  while (edge_cycle() < t_f + 20 * cps) @(posedge vif.clk);
  adc_run = 1'b0;
  wait_cycles(wdog + 4 * cps);
  npa_model_abort(model);
  adc_run = 1'b1;
  wr(RegWdog, 4096, 4'hF, 0);
  period = shots_period(t_f + TxWindow);
  wr(RegPrfPeriod, period, 4'hF, 0);
  shots_arm("watchdog, then an arm", edge_cycle() + 2, t_f + TxWindow, period);

  // ARM IN T_F + TX_WINDOW - 1 AND IN T_F + TX_WINDOW
  t_f = fire_cycles[$];
  period = shots_period(t_f + TxWindow);
  wr(RegPrfPeriod, period, 4'hF, 0);
  shots_abort_record();
  shots_arm("ARM in t_F + TX_WINDOW - 1", t_f + TxWindow - 3, t_f + TxWindow, period);
  t_f = fire_cycles[$];
  period = shots_period(t_f + TxWindow);
  wr(RegPrfPeriod, period, 4'hF, 0);
  shots_abort_record();
  shots_arm("ARM in t_F + TX_WINDOW", t_f + TxWindow - 2, t_f + TxWindow, period);

  // ABORT IN SETUP
  // That shot completes. The trigger of the next arm is aborted in setup, and
  // the arm after it does not wait, so its shot fires inside the window of the
  // complete shot. The ARM in x lets the timer trigger in x + 40, the abort is
  // acted on 20 cycles later, and the next ARM 8 cycles after that.
  poll(RegStatus, StatusState, 0, 4000, "complete shot");
  period = 40;
  wr(RegPrfPeriod, period, 4'hF, 0);
  x = edge_cycle() + 20;
  x += ((last_strobe_cycle - (x + 2 * period + 28 + TSetup)) % cps + cps) % cps;
  write_in_cycle(RegCmd, CmdArm, x - 2);
  write_in_cycle(RegCmd, CmdAbort, x + period + 18);
  shots_arm("abort in setup, then an arm", x + period + 26, x + period + 28, period);
  if (fires_seen != 8) begin
    npa_log::error($sformatf("%0d shots fired, expected 8 with none from the trigger aborted in setup",
                             fires_seen));
  end

  while (shot_windows.size() != 0) @(posedge vif.clk);
  wait_cycles(2);
  check_end(0, 8);
endtask

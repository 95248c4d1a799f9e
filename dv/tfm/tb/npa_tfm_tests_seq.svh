// SEQUENCER TESTS
// Every read goes to the model in the monitor, so these tests read at random
// times and leave the expected values to it.

// A write served in cycle served: its handshakes complete in served - 1.
task write_at(longint served, int unsigned addr, int unsigned data);
  int resp;
  if (cycle >= served - 2) begin
    fail($sformatf("cycle %0d is too late for a write served in %0d", cycle, served));
    return;
  end
  while (cycle < served - 2) @(negedge vif.clk);
  axi_write_raw(addr, data, 4'hF, resp, 1'b1);
  if (resp != RespOkay) fail($sformatf("write %h answered %0d", addr, resp));
endtask

// Until the rising edge that ends the given cycle has been monitored
task wait_until(longint target);
  while (cycle < target) @(posedge vif.clk);
  #0.1;
endtask

// RANDOM READER
task reader_loop();
  int unsigned addrs[$];
  addrs = '{RegStatus, RegErr, RegIrqStatus, RegCntFrames, RegCntShots, RegCntOverrun,
            RegCntDropped, RegOvrCh};
  reader_busy = 1'b1;
  while (reader_run) begin
    int unsigned data;
    int resp;
    repeat ($urandom_range(reader_gap)) @(posedge vif.clk);
    if (!reader_run) break;
    axi_read_raw(addrs[$urandom_range(addrs.size() - 1)], data, resp);
  end
  reader_busy = 1'b0;
endtask

task start_reader(int gap = 40);
  reader_gap = gap;
  reader_run = 1'b1;
  fork
    reader_loop();
  join_none
endtask

task stop_reader();
  reader_run = 1'b0;
  while (reader_busy) @(posedge vif.clk);
endtask

// A small grid of a few transmits with a short capture
function grid_t quick_grid(int transmits);
  grid_t g;
  g = small_grid(transmits);
  g.nx = 16;
  g.nz = 2 + $urandom_range(2);
  g.length = 64;
  g.start = $urandom_range(8);
  g.x_off = ((nch - 1) / 2 - 8) * 1024;
  return g;
endfunction

task random_table_entries(int count);
  for (int n = 0; n < count; n++) begin
    case ($urandom_range(3))
      0: wr(RegRxWeight + 4 * $urandom_range(nch - 1), $urandom_range(1023));
      1: wr(RegTxWeight + 4 * $urandom_range(nch - 1), $urandom_range(1023));
      2: wr(RegGainTrim + 4 * $urandom_range(nch - 1), 'h2000 + $urandom_range('h4000));
      default: wr(RegHilbert + 4 * $urandom_range(15), $urandom_range(65535));
    endcase
  end
endtask

// Settings, trims, weights and Hilbert coefficients written and committed at a
// random cycle of a frame, frames back to back. The model applies each commit
// where the specification does, at the first cycle with no frame in progress.
task t_tfm_commit_frames();
  grid_t g;
  bring_up();
  for (int c = 0; c < nch; c++) wr(RegGainTrim + 4 * c, 'h3000 + $urandom_range('h2000));
  g = quick_grid(2);
  g.shot_period = relaxed_period(g);
  configure(g);
  set_ctrl(CtrlContinuous | ($urandom_range(1) ? CtrlTrigOutEn : 0));
  start_reader();
  arm();
  for (int frame = 0; frame < 5; frame++) begin
    wait_fires(1);
    wait_cycles($urandom_range(600));
    g = quick_grid(1 + $urandom_range(2));
    g.dc_shift = $urandom_range(8);
    g.out_shift = 1 + $urandom_range(3);
    g.fire_width = 1 + $urandom_range(16);
    g.t0 = $urandom_range(4096) - 2048;
    g.aperture = 512 + $urandom_range(3583);
    g.shot_period = $urandom_range(1) == 0 ? 1 : relaxed_period(g) - $urandom_range(1500);
    random_table_entries(4 + $urandom_range(8));
    write_grid(g);
    wr(RegCmd, CmdCommit);
    active = g;
  end
  wait_frames(1);
  wr(RegCmd, CmdDisarm);
  stop_reader();
  drain();
  check_quiet_state();
endtask

// Disarms acted on from a few cycles before an accepted trigger to beyond the
// fire strobe of its shot, alone and between the frames of a continuous run.
task t_tfm_disarm_fire();
  grid_t g;
  longint armed_at;
  int period;
  bring_up();
  g = quick_grid(1);
  period = 24;
  g.shot_period = period;
  configure(g);
  for (int trial = 0; trial < 12; trial++) begin
    int offset;
    bit continuous;
    continuous = trial >= 8;
    offset = trial < 4 ? trial - 2 : $urandom_range(SetupCycles + cps + 3) - 3;
    if (trial == 4) offset = SetupCycles + 1;
    if (trial == 5) offset = SetupCycles + cps;
    set_ctrl(continuous ? CtrlContinuous : 0);
    armed_at = cycle + 8;
    command_at(armed_at, CmdArm);
    if (continuous) begin
      // Around the trigger and fire of the second frame, which follows the first
      // shot's end within one period.
      longint first_fire;
      wait_fires(1);
      first_fire = fire_cycle_log[fire_cycle_log.size() - 1] - FireToStrobe;
      command_at(first_fire + shot_min(g) - SetupCycles - cps - 2 * cps - 20 +
                 $urandom_range(2 * (SetupCycles + cps) + 40), CmdDisarm);
    end else begin
      command_at(armed_at + period + offset, CmdDisarm);
    end
    wait_cycles(64);
    drain();
    check_quiet_state();
  end
endtask

// Triggers from the timer and from the pin at random periods around the shortest
// shot period, so some are lost as overruns.
task t_tfm_trigger_period();
  grid_t g;
  longint shortest;
  bring_up();
  g = quick_grid(2);
  g.start = 0;
  shortest = shot_min(g);
  start_reader(60);

  // Timer
  for (int run = 0; run < 3; run++) begin
    g.shot_period = int'(shortest) - 40 + $urandom_range(60);
    stop_reader();
    configure(g);
    start_reader(60);
    set_ctrl(CtrlContinuous | CtrlTrigOutEn);
    arm();
    wait_frames(2);
    wr(RegCmd, CmdDisarm);
    stop_reader();
    drain();
    start_reader(60);
  end

  // Pin
  stop_reader();
  g.shot_period = 0;
  configure(g);
  set_ctrl(CtrlTrigExt | CtrlContinuous);
  start_reader(60);
  arm();
  for (int shot = 0; shot < 10; shot++) begin
    int width;
    width = 1 + $urandom_range(5);
    @(negedge vif.clk);
    vif.trig_in = 1'b1;
    repeat (width) @(negedge vif.clk);
    vif.trig_in = 1'b0;
    repeat (int'(shortest) - 50 + $urandom_range(80) - width) @(negedge vif.clk);
  end
  wr(RegCmd, CmdDisarm);
  repeat (3) begin
    @(negedge vif.clk);
    vif.trig_in = 1'b1;
    repeat (2) @(negedge vif.clk);
    vif.trig_in = 1'b0;
    repeat (int'(shortest)) @(negedge vif.clk);
  end
  stop_reader();
  drain();
  check_quiet_state();
endtask

// Reads of status, errors and counters at random cycles, with clearing writes,
// overruns on every cycle of a shot, an abort and a commit in between.
task t_tfm_status_reads();
  grid_t g;
  bring_up();
  g = quick_grid(3);
  g.shot_period = 1;
  configure(g);
  wr(RegIrqEnable, $urandom_range(63));
  set_ctrl(CtrlContinuous);
  start_reader(12);
  arm();
  for (int step = 0; step < 24; step++) begin
    wait_cycles($urandom_range(300));
    case ($urandom_range(7))
      0: wr(RegCntOverrun, 0);
      1: wr(RegCntShots, $urandom(), 4'($urandom_range(15)));
      2: wr(RegIrqStatus, $urandom_range(63), 4'($urandom_range(15)));
      3: wr(RegCntFrames, 0);
      4: wr(RegErr, 'h1F);
      5: wr(RegIrqEnable, $urandom_range(63));
      6: wr(RegCmd, CmdCommit);
      default: if (step == 12) wr(RegCmd, CmdAbort);
    endcase
    if (step == 14) begin
      // An arm while armed restarts the timer, and the trigger of its own cycle
      // is ignored, not counted as an overrun.
      arm();
      stop_reader();
      rd_model(RegCntOverrun);
      start_reader(12);
    end
  end
  wr(RegCmd, CmdDisarm);
  stop_reader();
  drain();
  check_quiet_state();
endtask

// A clearing write to ERR served in the cycle of an error event of the same bit,
// and in the cycles around it: an overrange strobe and a strobe one cycle early.
task t_tfm_clear_on_event();
  bring_up();
  adc_run = 1'b0;
  wait_cycles(16);
  for (int trial = 0; trial < 10; trial++) begin
    longint event_at;
    int offset;
    bit early;
    early = trial >= 5;
    offset = (trial % 5) - 2;
    event_at = cycle + 16;
    if (!early) begin
      ovr_channel = $urandom_range(nch - 1);
      ovr_at_wall = wall;
    end
    fork
      write_at(event_at + offset, RegErr, early ? ErrStrobe : ErrOverrange);
      begin
        // Two strobes one cycle apart make the second one early.
        wait_until(event_at - 4);
        forced_strobe_at = early ? event_at - 1 : event_at;
        if (early) begin
          wait_until(event_at - 1);
          forced_strobe_at = event_at;
        end
      end
    join
    wait_cycles(4);
    if (offset == 0) begin
      // The event wins over the clear.
      rd_expect(RegErr, early ? ErrStrobe : ErrOverrange, early ? ErrStrobe : ErrOverrange);
    end
    rd_model(RegErr);
    rd_model(RegIrqStatus);
    wr(RegErr, 'h1F);
    wr(RegIrqStatus, 'h3F);
    ovr_at_wall = -1;
    wait_cycles(8);
  end
  adc_run = 1'b1;

  // The DC estimates are open after an early strobe until a reset.
  reset_block();
  wait_cycles(8);
  configure(quick_grid(1));
  run_frames(1);
endtask

// EXTREME DELAY SETTINGS
// The longest start, the most negative T0 and a grid of up to 512 rows at the
// largest Z0 and DZ, with a reflector placed where the window sees it when any
// row does.
task t_tfm_delay_extremes();
  grid_t g;
  bring_up();
  cycle_limit = 6_000_000;
  reflector.amplitude = (1 << (adc_w - 1)) / 3;
  for (int run = 0; run < 2; run++) begin
    int window_row;
    g = default_grid();
    g.tx_count = 1;
    g.tx_first = nch / 2;
    g.tx_stride = 1;
    g.nx = 16;
    g.nz = npix_max / 16 < 512 ? npix_max / 16 : 512;
    g.length = 256;
    g.x_off = (nch / 2 - 8) * 1024;
    g.aperture = 4095;
    g.out_shift = 6;
    g.shot_period = 1;
    g.t0 = -(1 << 23);
    if (run == 0) begin
      g.start = 65535;
      g.z0 = (1 << 23) - 1;
      g.dz = 65535;
    end else begin
      // Rows from about 4,200 samples, where the most negative T0 brings the echo
      // into a window that starts at the fire.
      g.start = 0;
      g.z0 = (8192 + 128) / 2 * 1024 - g.nz / 2 * 256;
      g.dz = 256;
    end

    // The row whose round trip lands in the middle of the window, if any
    window_row = -1;
    for (int y = 0; y < g.nz && window_row < 0; y++) begin
      real depth;
      real trip;
      depth = (real'(g.z0) + real'(y) * real'(g.dz)) / 1024.0;
      trip = 2.0 * depth + real'(g.t0) / 1024.0 - real'(g.start);
      if (trip >= real'(g.length) / 2.0) window_row = y;
    end
    reflector.on = 1'b1;
    reflector.column = 8;
    reflector.row = window_row >= 0 ? window_row : g.nz - 1;
    $display("%s: run %0d, S %0d, T0 %0d, Z0 %0d, DZ %0d, NZ %0d, reflector in row %0d%s", test_name,
             run, g.start, g.t0, g.z0, g.dz, g.nz, reflector.row,
             window_row >= 0 ? "" : " (no row reaches the window)");
    configure(g);
    run_frames(1);
    if (window_row >= 0 && beats_lit == 0) fail("no pixel of the frame is lit");
  end
endtask

// Gain trims and DC_SHIFT committed with an arm, the commit applying at each
// phase of the strobes, and the timer at one cycle, so the first shot's Hilbert
// windows hold samples from either side of the commit.
task t_tfm_commit_trims();
  grid_t g;
  bring_up();
  for (int c = 0; c < nch; c++) dc_offset[c] = 300 + $urandom_range(200);
  g = quick_grid(1);
  g.start = 0;
  g.out_shift = 0;
  g.shot_period = 1;
  configure(g);
  set_ctrl(0);
  for (int trial = 0; trial < 2 * cps; trial++) begin
    longint served;
    int unsigned trim;
    trim = trial % 2 == 0 ? 'h6000 : 'h2000;
    for (int c = 0; c < nch; c++) wr(RegGainTrim + 4 * c, trim + $urandom_range('h400));
    g.dc_shift = trial % 2 == 0 ? 0 : 4;
    wr(RegDcShift, g.dc_shift);

    // The commit applies in served + 1, trial / 2 cycles after a strobe.
    served = cycle + 8;
    while ((served + 1 - last_strobe_cycle) % cps != (trial / 2) % cps) served++;
    write_at(served, RegCmd, CmdCommit | CmdArm);
    active = g;
    wait_frames(1);
    drain();
  end
  check_quiet_state();
endtask

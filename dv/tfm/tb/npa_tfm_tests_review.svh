// DESIGN REVIEW FINDINGS
// TF1: abort with the stream stalled and the FIFO full, count_before and after the
// first beat leaves. The closing beat must follow exactly the beats the FIFO held.
task t_tfm_abort_full();
  grid_t g;
  bring_up();
  g = small_grid(1);
  g.nx = 256;
  g.nz = npix_max / 256 < 16 ? npix_max / 256 : 16;
  g.length = 64;
  g.start = 0;
  configure(g);
  set_ctrl(0);

  for (int leave = 0; leave < 2; leave++) begin
    longint count_before;
    longint closing_before;
    ready_force = 0;
    arm();
    wait_fires(1);
    wait_cycles((g.length + HilbertDelay) * cps + 8 * g.nx * 2 + 2000);
    if (leave == 1) begin
      count_before = beats_seen;
      ready_force = 1;
      while (beats_seen == count_before) @(posedge vif.clk);
      ready_force = 0;
      wait_cycles(200);
    end
    if (vif.img_tvalid !== 1'b1) fail("no beat offered while the stream is stalled");
    count_before = beats_seen;
    closing_before = closing_seen;
    wr(RegCmd, CmdAbort);
    wait_cycles(50);
    ready_force = -1;
    wait_frames(1, 20_000);
    drain();
    if (closing_seen != closing_before + 1) fail("no closing beat after the abort");
    if (beats_seen - count_before != FifoBeats + 1) begin
      fail($sformatf("%0d beats followed the abort, expected the %0d the FIFO held and a closing beat",
                     beats_seen - count_before, FifoBeats));
    end
    rd_expect(RegIrqStatus, IrqAbortEnd | IrqFrameEnd, IrqAbortEnd | IrqFrameEnd | IrqDrop);
    rd_expect(RegCntDropped, 0);
    expect_status(StatusArmed | StatusPhase | StatusInFrame, 0, "after the abort");
    check_quiet_state();
    wr(RegIrqStatus, 'h3F);
  end

  // Abort while the gate sits at its limit with groups in flight: TREADY rises
  // only in cycles with 512 beats committed.
  begin
    longint closing_before;
    longint deadline;
    ready_credit = FifoBeats;
    arm();
    wait_fires(1);
    deadline = cycle + 200_000;
    while (npa_tfm_model_committed_beats(model) < FifoBeats && cycle < deadline) @(posedge vif.clk);
    if (cycle >= deadline) fail("the credit count never reached the FIFO's 512 beats");
    wait_cycles(20 + $urandom_range(400));
    closing_before = closing_seen;
    wr(RegCmd, CmdAbort);
    ready_credit = -1;
    wait_frames(1, 20_000);
    drain();
    if (closing_seen != closing_before + 1) fail("no closing beat after the abort at the credit limit");
    rd_expect(RegCntDropped, 0);
    check_quiet_state();
  end
endtask

// TF1: abort count_before any beat is written: in setup, in capture, and in a later shot.
task t_tfm_abort_drop();
  grid_t g;
  bring_up();
  g = small_grid(3);
  configure(g);

  // In setup of the first shot
  set_ctrl(CtrlTrigExt);
  arm();
  ext_trigger();
  wr(RegCmd, CmdAbort);
  expect_no_fire(300);

  // In capture of the first shot, and in capture of the second
  set_ctrl(0);
  for (int shot = 1; shot <= 2; shot++) begin
    arm();
    wait_fires(shot);
    wait_cycles(30);
    wr(RegCmd, CmdAbort);
    expect_no_fire(300);
  end
  drain();
  if (frames_seen != 0) fail("a dropped frame reached the stream");
  rd_expect(RegCntDropped, 3);
  rd_expect(RegIrqStatus, IrqDrop | IrqAbortEnd, IrqDrop | IrqAbortEnd | IrqFrameEnd);
  check_quiet_state();

  // A whole frame after the drops
  run_frames(1);
endtask

// Aborts while pixels issue: in the processing of a shot that is not the last,
// and of the last with the stream ready. Each is followed by a whole frame on
// the same settings, which must hold no pixel of the aborted one.
task t_tfm_abort_process();
  grid_t g;
  int unsigned status;
  bring_up();
  g = small_grid(3);
  g.nx = 64;
  g.nz = npix_max / 64 < 40 ? npix_max / 64 : 40;
  configure(g);
  set_ctrl(0);
  for (int trial = 0; trial < 4; trial++) begin
    longint frames_before;
    arm();
    wait_fires(trial < 2 ? 1 : 3);
    do rd(RegStatus, status); while ((status & StatusPhase) != 'h6);
    wait_cycles($urandom_range(g.nz * g.nx / 2));
    wr(RegCmd, CmdAbort);
    wait_cycles(200);
    expect_status(StatusArmed | StatusPhase | StatusInFrame, 0, "after an abort in processing");
    drain();
    frames_before = frames_seen;
    run_frames(1);
    if (frames_seen != frames_before + 1) fail("no whole frame after the abort");
  end
  if (fires != 4 * 3 + 2 * 1 + 2 * 3) fail($sformatf("%0d fires, expected 20", fires));
endtask

// A command write acted on in cycle x: its handshakes complete in x - 2.
task command_at(longint x, int unsigned command);
  int resp;
  if (cycle >= x - 3) begin
    fail($sformatf("cycle %0d is too late for a command acted on in %0d", cycle, x));
    return;
  end
  while (cycle < x - 3) @(negedge vif.clk);
  axi_write_raw(RegCmd, command, 4'hF, resp, 1'b1);
  if (resp != RespOkay) fail($sformatf("command write answered %0d", resp));
endtask

// An abort acted on in the cycle before the last beat of a frame is written
// into the FIFO, in that cycle, and in the last shot's end cycle after it. The
// write cycle comes from the specification's processing schedule.
task t_tfm_abort_last_beat();
  grid_t g;
  longint row;
  bring_up();
  g = small_grid(2);
  g.nx = 16;
  g.nz = 2;
  g.length = 64;
  g.start = 0;
  configure(g);
  set_ctrl(0);
  row = g.nx > g.pitch_m * (nch - 1) + 1 ? g.nx : g.pitch_m * (nch - 1) + 1;

  for (int offset = -1; offset <= 1; offset++) begin
    longint closing_before;
    longint frames_before;
    longint fire_strobe;
    longint start;
    longint first_pixel;
    longint last_write;
    wr(RegIrqStatus, 'h3F);
    wr(RegCntFrames, 0);
    wr(RegCntDropped, 0);
    closing_before = closing_seen;
    frames_before = frames_seen;
    fire_cycle_log.delete();
    arm();
    wait_fires(2);
    fire_strobe = fire_cycle_log[1] - FireToStrobe;
    start = fire_strobe + longint'(g.start + g.length - 1 + HilbertDelay) * cps + t_cap(cps);
    first_pixel = fire_strobe + d_setup(nch) + g.pitch_m * (nch - 1) + 1;
    if (start > first_pixel) first_pixel = start;
    last_write = first_pixel + longint'(g.nz - 1) * row + g.nx - 1 + t_proc_last(nch) - 1;
    command_at(last_write + offset, CmdAbort);
    wait_cycles(300);
    drain();
    if (frames_seen != frames_before + 1) fail($sformatf("abort at %0d of the last beat's write: no frame end on the stream", offset));
    if (offset < 0 && closing_seen != closing_before + 1) fail("abort before the last beat's write: no closing beat");
    if (offset >= 0 && closing_seen != closing_before) begin
      fail($sformatf("abort %0d cycles after the last beat's write: closing beat after a whole frame", offset));
    end
    rd_expect(RegCntFrames, 1);
    rd_expect(RegCntDropped, 0);
    rd_expect(RegIrqStatus, IrqAbortEnd | IrqFrameEnd, IrqAbortEnd | IrqFrameEnd | IrqDrop);
    expect_status(StatusArmed | StatusPhase | StatusInFrame, 0, "after the abort");
  end
  check_quiet_state();
endtask

// TF2: the shortest shot period, on a grid narrower than M(NCH-1)+1 or on 256 x 256.
task t_tfm_period(bit wide);
  grid_t g;
  longint period;
  longint longest;
  int unsigned overruns;
  int unsigned shots;
  bring_up();
  g = small_grid(3);
  g.pitch_m = 2;
  g.length = 64;
  g.start = 0;
  if (wide) begin
    g.tx_count = 2;
    g.tx_stride = nch - 1;
    g.tx_first = 0;
    g.nx = 256;
    g.nz = npix_max / 256 < 256 ? npix_max / 256 : 256;
  end else begin
    g.nx = 16;
    g.nz = 4;
  end
  g.x_off = 0;
  configure(g);

  // Trigger in every cycle: each shot starts right after the last one ends.
  set_ctrl(CtrlContinuous);
  fire_cycle_log.delete();
  arm();
  wait_fires(g.tx_count + 1);
  wr(RegCmd, CmdDisarm);
  drain();
  longest = 0;
  for (int n = 1; n < fire_cycle_log.size(); n++) begin
    if (fire_cycle_log[n] - fire_cycle_log[n-1] > longest) longest = fire_cycle_log[n] - fire_cycle_log[n-1];
  end
  period = shot_min(g);
  $display("figure %s: longest fire-to-fire interval %0d cycles, T_SHOT_MIN %0d", test_name, longest, period);
  if (longest > period) fail($sformatf("a shot took %0d cycles, more than T_SHOT_MIN %0d", longest, period));

  // At exactly T_SHOT_MIN no trigger is lost.
  g.shot_period = int'(period);
  configure(g);
  wr(RegCntOverrun, 0);
  wr(RegCntShots, 0);
  npa_tfm_model_settle(model);
  set_ctrl(CtrlContinuous);
  arm();
  wait_frames(2);
  wr(RegCmd, CmdDisarm);
  drain();
  rd(RegCntOverrun, overruns);
  rd(RegCntShots, shots);
  if (overruns != 0) fail($sformatf("%0d triggers lost at the shortest shot period", overruns));
  if (shots < 2 * g.tx_count) fail($sformatf("%0d shots in two frames of %0d transmits", shots, g.tx_count));
endtask

// TF3: every grid-check failure is refused and leaves the previous settings active.
task t_tfm_commit_check();
  grid_t good;
  grid_t bad;
  bring_up();
  good = small_grid(2);
  configure(good);
  for (int rule = 0; rule < 13; rule++) begin
    bad = good;
    case (rule)
      0: bad.length = 66;
      1: bad.length = 65;
      2: bad.length = 60;
      3: bad.length = ascan_depth + 4;
      4: bad.nx = 18;
      5: bad.nx = 12;
      6: bad.nx = 260;
      7: bad.nz = 0;
      8: begin
        bad.nx = 256;
        bad.nz = npix_max / 256 + 1;
      end
      9: bad.pitch_m = 3;
      10: bad.pitch_m = 0;
      11: begin
        bad.tx_count = nch + 1;
        bad.tx_stride = 0;
      end
      default: begin
        bad.tx_first = nch - 2;
        bad.tx_count = 2;
        bad.tx_stride = 2;
      end
    endcase
    write_grid(bad);
    commit(1'b1);
    expect_status(StatusCommitPending, 0, "after a refused commit");
  end
  rd_expect(RegIrqStatus, IrqError, IrqError);

  // Armed without a new commit, the frame runs on the settings count_before the refusals.
  run_frames(1);
endtask

// TF4: a coherent full-scale frame with every weight at its largest.
task t_tfm_full_scale();
  grid_t g;
  bring_up();
  adc_constant = 1'b1;
  g = default_grid();
  g.tx_count = nch;
  g.nx = 16;
  g.nz = 2;
  g.length = 128;
  g.z0 = 16 * 1024;
  g.t0 = -32 * 1024;
  g.aperture = 4095;
  g.out_shift = 13;
  g.shot_period = 1;
  for (int c = 0; c < nch; c++) wr(RegGainTrim + 4 * c, 'hFFFF);
  configure(g);
  constant_value = (1 << (adc_w - 1)) - 1;
  wait_cycles(100 * cps);
  run_frames(1);
  if (npa_tfm_model_last_pixel(model, 0) < (nch * nch * 32000) >> 13) fail("the full-scale frame is not coherent at pixel 0");

  g.out_shift = 0;
  configure(g);
  constant_value = -(1 << (adc_w - 1));
  wait_cycles(100 * cps);
  run_frames(1);
  if (npa_tfm_model_last_pixel(model, 0) != 65535) fail("the full-scale frame does not saturate at shift 0");
endtask

// TF5: strobes stop in setup, in the wait for the fire strobe, and in capture.
task t_tfm_wdog();
  grid_t g;
  int unsigned dropped;
  bring_up();
  g = small_grid(2);
  configure(g);
  set_ctrl(CtrlTrigExt);

  for (int phase = 0; phase < 3; phase++) begin
    wr(RegWdog, phase == 0 ? 40 : 150);
    wr(RegErr, ErrWdog);
    arm();
    if (phase < 2) begin
      adc_run = 1'b0;
      ext_trigger();
    end else begin
      ext_trigger();
      wait_fires(1);
      wait_cycles(20);
      adc_run = 1'b0;
    end
    wait_cycles(400);
    rd_expect(RegErr, ErrWdog, ErrWdog);
    expect_status(StatusArmed | StatusPhase | StatusInFrame, 0, "after the watchdog");
    adc_run = 1'b1;
    wait_cycles(100 * cps);
  end
  drain();
  rd(RegCntDropped, dropped);
  if (dropped != 3) fail($sformatf("CNT_DROPPED %0d after three watchdog ends, expected 3", dropped));
  if (frames_seen != 0) fail("a frame ended by the watchdog reached the stream");
  check_quiet_state();

  wr(RegWdog, 4096);
  run_frames(1);
endtask

// THROUGHPUT
// Full-size shots at the shortest period: frames of one and of three transmits.
task t_tfm_throughput();
  grid_t g;
  longint frame_time[2];
  longint shot_time;
  longint target;
  bring_up();
  g = small_grid(1);
  g.nx = 256;
  g.nz = npix_max / 256 < 256 ? npix_max / 256 : 256;
  g.pitch_m = 2;
  g.length = ascan_depth < 2048 ? ascan_depth : 2048;
  g.start = 0;
  g.x_off = 0;
  g.z0 = 40 * 1024;
  g.shot_period = 1;
  cycle_limit = 20_000_000;

  for (int run = 0; run < 2; run++) begin
    g.tx_count = run == 0 ? 1 : 3;
    g.tx_stride = (nch - 1) / 2;
    g.tx_first = 0;
    configure(g);
    set_ctrl(0);
    fire_cycle_log.delete();
    frame_end_cycle.delete();
    arm();
    wait_frames(1, 2_000_000);
    drain(2_000_000);
    frame_time[run] = frame_end_cycle[0] - fire_cycle_log[0];
  end
  shot_time = fire_cycle_log[2] - fire_cycle_log[0];
  shot_time = (shot_time + 1) / 2;
  target = 64 * (8192 + 65536 + 1024);
  $display("figure %s: frame of 1 transmit %0d cycles, of 3 transmits %0d cycles, shot %0d cycles, 64 transmits %0d cycles, target %0d",
           test_name, frame_time[0], frame_time[1], shot_time, 64 * shot_time, target);
  if (frame_time[1] - frame_time[0] < 2 * shot_time - 2 * cps ||
      frame_time[1] - frame_time[0] > 2 * shot_time + 2 * cps) begin
    fail($sformatf("frame time not linear in the transmit count: %0d and %0d cycles, shot %0d",
                   frame_time[0], frame_time[1], shot_time));
  end
  if (shot_time > shot_min(g)) begin
    fail($sformatf("shot time %0d cycles, more than T_SHOT_MIN %0d", shot_time, shot_min(g)));
  end
  if (nch == 64 && cps == 4 && ascan_depth == 2048 && npix_max == 65536 && 64 * shot_time > target) begin
    fail($sformatf("a frame of 64 transmits takes %0d cycles, target %0d", 64 * shot_time, target));
  end
endtask

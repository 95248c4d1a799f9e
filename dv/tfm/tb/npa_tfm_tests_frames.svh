// REGISTER TESTS
task t_tfm_regs();
  int unsigned control[$];
  int unsigned unmapped[$];
  int unsigned data;
  bit [3:0] strb;
  bring_up();

  // Reset values from the specification, then every register against the model
  rd_expect(RegId, 32'h4E50_5401);
  rd_expect(RegParam0, nch | cps << 8 | adc_w << 12);
  rd_expect(RegParam1, $clog2(ascan_depth) | $clog2(npix_max) << 8);
  rd_expect(RegParam2, HilbertDelay | SetupCycles << 8);
  rd_expect(RegCtrl, 0);
  rd_expect(RegWdog, 4096);
  rd_expect(RegTxList, nch << 8 | 1 << 16);
  rd_expect(RegLength, ascan_depth);
  rd_expect(RegGridNx, 16);
  rd_expect(RegGridNz, 16);
  rd_expect(RegAperture, 4095);
  rd_expect(RegFireWidth, 8);
  rd_expect(RegHilbert, 20805);
  rd_expect(RegHilbert + 60, 25);
  control = '{RegId, RegParam0, RegParam1, RegParam2, RegCtrl, RegCmd, RegStatus, RegErr,
              RegIrqStatus, RegIrqEnable, RegOvrCh, RegOvrCh + 4, RegOvrCh + 8, RegOvrCh + 12,
              RegCntFrames, RegCntShots, RegCntOverrun, RegCntDropped, RegWdog};
  foreach (control[n]) rd_model(control[n]);
  for (int unsigned addr = RegTxList; addr <= RegDcShift; addr += 4) rd_model(addr);
  for (int c = 0; c < nch; c++) begin
    rd_model(RegRxWeight + 4 * c);
    rd_model(RegTxWeight + 4 * c);
    rd_model(RegGainTrim + 4 * c);
  end
  for (int k = 0; k < 16; k++) rd_model(RegHilbert + 4 * k);

  // Field masks and byte strobes on registers
  for (int unsigned addr = RegTxList; addr <= RegDcShift; addr += 4) begin
    axi_skew = $urandom_range(4) - 2;
    wr(addr, $urandom());
    rd_model(addr);
    strb = 4'($urandom_range(15));
    wr(addr, $urandom(), strb);
    rd_model(addr);
  end
  axi_skew = 0;
  wr(RegFireWidth, 0);
  rd_expect(RegFireWidth, 1);
  wr(RegCtrl, 32'hFFFF_FFFF);
  rd_expect(RegCtrl, 7);
  wr(RegCtrl, 0);
  wr(RegWdog, 32'h1234_5678, 4'b0101);
  rd_model(RegWdog);

  // Tables take whole words only.
  for (int c = 0; c < nch; c++) begin
    wr(RegRxWeight + 4 * c, $urandom());
    wr(RegTxWeight + 4 * c, $urandom());
    wr(RegGainTrim + 4 * c, $urandom());
  end
  wr(RegHilbert + 8, $urandom());
  wr(RegRxWeight + 4, 32'h155, 4'b0001, RespSlverr);
  wr(RegGainTrim + 8, 32'h1234, 4'b0011, RespSlverr);
  wr(RegHilbert + 12, 32'h1234, 4'b1110, RespSlverr);
  wr(RegTxWeight, 32'h1, 4'b0000, RespSlverr);
  for (int c = 0; c < nch; c++) begin
    rd_model(RegRxWeight + 4 * c);
    rd_model(RegTxWeight + 4 * c);
    rd_model(RegGainTrim + 4 * c);
  end
  rd_model(RegHilbert + 8);
  rd_model(RegHilbert + 12);

  // Unmapped addresses answer SLVERR with data 0 and change nothing.
  unmapped = '{'h028, 'h02C, 'h050, 'h05C, 'h060, 'h068, 'h0FC, 'h140, 'h3FC, 'hA40, 'hFFC};
  if (nch < 128) begin
    unmapped.push_back(RegRxWeight + 4 * nch);
    unmapped.push_back(RegTxWeight + 4 * nch);
    unmapped.push_back(RegGainTrim + 4 * nch);
  end
  foreach (unmapped[n]) begin
    wr(unmapped[n], 32'hFFFF_FFFF, 4'hF, RespSlverr);
    rd(unmapped[n], data, RespSlverr);
    if (data != 0) fail($sformatf("unmapped read %h returned %h", unmapped[n], data));
  end

  // Read-only registers take a write with OKAY and keep their value.
  wr(RegId, 0);
  wr(RegStatus, 32'hFFFF_FFFF);
  rd_expect(RegId, 32'h4E50_5401);
  rd_expect(RegCmd, 0);

  // Error bits, W1C per byte, and the interrupt output
  begin
    grid_t g;
    g = default_grid();
    g.tx_count = 0;
    write_grid(g);
    commit();
  end
  arm();
  rd_expect(RegErr, ErrArmRefused, ErrArmRefused);
  expect_status(StatusArmed, 0, "arm with TX_COUNT 0");
  wr(RegErr, ErrArmRefused, 4'b0010);
  rd_expect(RegErr, ErrArmRefused, ErrArmRefused);
  wr(RegIrqEnable, 32'hFFFF_FFFF);
  rd_expect(RegIrqEnable, 'h3F);
  wait_cycles(2);
  if (vif.irq !== 1'b1) fail("irq_o low with IRQ.ERROR enabled and set");
  wr(RegErr, ErrArmRefused, 4'b0001);
  rd_expect(RegErr, 0, ErrArmRefused);
  wr(RegIrqStatus, 32'hFFFF_FFFF);
  wait_cycles(2);
  if (vif.irq !== 1'b0) fail("irq_o high with IRQ_STATUS clear");
  rd_model(RegIrqStatus);

  // A write and a read that wait together: the write is served first.
  fork
    wr(RegStart, 16'h5A5A);
    begin
      int unsigned value;
      int resp;
      axi_read_raw(RegStart, value, resp);
      if (value != 16'h5A5A) fail($sformatf("read waiting with a write returned %h, expected the new value 5a5a", value));
    end
  join

  // Counters clear on any write.
  wr(RegCntShots, 0, 4'b0000);
  rd_expect(RegCntShots, 0);
  check_quiet_state();
endtask

// FRAME TESTS
task t_tfm_random();
  bring_up();
  for (int frame = 0; frame < 4; frame++) begin
    grid_t g;
    g = default_grid();
    g.pitch_m = 1 << $urandom_range(2);
    g.nx = 16 + 4 * $urandom_range(8);
    g.nz = 2 + $urandom_range(5);
    g.length = 64 + 4 * $urandom_range(32);
    g.start = $urandom_range(12);
    g.t0 = $urandom_range(8192) - 4096;
    g.dx = (600 + $urandom_range(900)) / g.pitch_m;
    g.dz = 600 + $urandom_range(1400);
    g.z0 = 8 * 1024 + $urandom_range(24 * 1024);
    g.x_off = (nch / 2) * g.pitch_m * g.dx - (g.nx / 2) * g.dx + $urandom_range(8192) - 4096;
    g.aperture = 256 + $urandom_range(3839);
    g.out_shift = $urandom_range(5);
    g.dc_shift = $urandom_range(6);
    g.fire_width = $urandom_range(20);
    g.tx_count = 1 + $urandom_range(2);
    g.tx_stride = 1 + $urandom_range((nch - 1) / 4);
    g.tx_first = $urandom_range(nch - 1 - (g.tx_count - 1) * g.tx_stride);
    g.shot_period = 1;
    reflector.column = $urandom_range(g.nx - 1);
    reflector.row = $urandom_range(g.nz - 1);
    random_tables();
    wr(RegHilbert + 4 * $urandom_range(15), $urandom_range(4000));
    write_grid(g);
    commit();
    if (g.fire_width == 0) active.fire_width = 1;
    ready_percent = 50 + $urandom_range(50);
    run_frames(1);
  end
endtask

task t_tfm_backpressure();
  bring_up();
  random_tables();
  configure(small_grid(3));
  ready_percent = 30;
  stall_from = cycle + 1500;
  stall_until = cycle + 6000;
  run_frames(2, 1'b1);
endtask

task t_tfm_one_tx();
  grid_t g;
  bring_up();
  g = small_grid(1);
  g.tx_first = nch / 3;
  configure(g);
  run_frames(1);
  ready_percent = 60;
  run_frames(1);
endtask

// The stream stalls through the last transmit, far longer than the FIFO holds.
// Later frames hold the gate at its limit: TREADY rises only in cycles with 512
// beats committed, then at random with 511 or more.
task t_tfm_stall_last();
  grid_t g;
  int unsigned overruns;
  longint frames_before;
  bring_up();
  g = small_grid(3);
  g.nx = 64;
  g.nz = 40;
  configure(g);
  wr(RegIrqEnable, 'h3F);
  set_ctrl(0);
  start_reader(12);
  arm();
  wait_fires(3);
  stall_from = cycle;
  stall_until = cycle + 30_000;
  wait_frames(1, 200_000);
  if (last_beat_cycle < stall_until) fail("the frame ended inside the stall");
  stop_reader();
  drain();
  check_quiet_state();
  rd(RegCntOverrun, overruns);
  if (overruns == 0) fail("no trigger counted as overrun while the last shot was held by the stall");

  for (int pattern = 0; pattern < 2; pattern++) begin
    ready_credit = FifoBeats - pattern;
    ready_percent = pattern == 0 ? 100 : 40;
    wr(RegIrqStatus, 'h3F);
    start_reader(12);
    arm();
    wait_frames(1, 200_000);
    stop_reader();
    drain();
    check_quiet_state();
  end
  ready_percent = 100;

  // The stream stops once the last group of a frame has issued at the limit,
  // so the next frame's first group waits for beats of the frame before.
  ready_credit = FifoBeats;
  stall_from = cycle;
  stall_until = cycle + 1_000_000;
  wr(RegIrqStatus, 'h3F);
  set_ctrl(CtrlContinuous);
  frames_before = frames_seen;
  arm();
  wait_groups(1'b1);
  wait_groups(1'b0);
  ready_credit = -1;
  wait_groups(1'b1);
  wr(RegCmd, CmdDisarm);
  wait_cycles(300);
  if (npa_tfm_model_committed_beats(model) != FifoBeats ||
      npa_tfm_model_groups_left(model) != g.nx * g.nz / 4) begin
    fail($sformatf("the next frame's first group was not held: %0d beats committed, %0d groups left",
                   npa_tfm_model_committed_beats(model), npa_tfm_model_groups_left(model)));
  end
  ready_credit = FifoBeats;
  wait_groups(1'b0);
  stall_until = cycle;
  wait_frames_total(frames_before + 2, 200_000);
  ready_credit = -1;
  drain();
  check_quiet_state();
endtask

longint gate_held;         // cycles in which a group waits at the limit
longint first_group_held;  // of those, cycles before a frame's first group

// Continuous frames on a slow stream. TREADY runs at a duty near the pixel
// issue rate of one beat in four cycles, so the FIFO stays near full across
// frame boundaries and DISARM meets a frame held at the gate.
task t_tfm_slow_stream();
  grid_t g;
  int percent[5] = '{10, 22, 25, 26, 50};
  bring_up();
  fork
    watch_gate();
  join_none
  g = small_grid(1);
  g.nx = 256;
  g.nz = 16;
  configure(g);
  for (int pass = 0; pass < 5; pass++) begin
    slow_frames(percent[pass], percent[pass] > 20 && percent[pass] < 30 ? 2 : 1, pass % 2 == 0);
  end

  g = small_grid(2);
  g.nx = 128;
  g.nz = 20;
  configure(g);
  slow_frames(20, 3, 1'b1);
  if (first_group_held == 0) fail("no frame's first group waited at the gate behind the frame before");

  abort_closing_rearm();
endtask

task watch_gate();
  forever begin
    int left;
    @(posedge vif.clk);
    left = npa_tfm_model_groups_left(model);
    if (left > 0 && npa_tfm_model_committed_beats(model) >= FifoBeats) begin
      gate_held++;
      if (left == active.nx * active.nz / 4) first_group_held++;
    end
  end
endtask

// A continuous run at the given duty, disarmed after count frames have left.
// A stall early in the first frame's last transmit fills the FIFO. With
// boundary set, beats leave only at the limit while that transmit's last eight
// groups issue, and then none until the next frame's last transmit has begun.
task slow_frames(int percent, int count, bit boundary);
  longint frames_before;
  longint held_before;
  longint first_before;
  frames_before = frames_seen;
  held_before = gate_held;
  first_before = first_group_held;
  ready_percent = percent;
  set_ctrl(CtrlContinuous | ($urandom_range(1) ? CtrlTrigOutEn : 0));
  start_reader(12);
  arm();

  wait_groups(1'b1);
  stall_from = cycle + 100 + $urandom_range(400);
  stall_until = stall_from + 2600;
  if (boundary) begin
    while (npa_tfm_model_groups_left(model) > 8) @(posedge vif.clk);
    ready_credit = FifoBeats;
    stall_from = cycle;
    stall_until = cycle + 1_000_000;
    wait_groups(1'b0);
    ready_credit = -1;
    wait_groups(1'b1);
    wait_cycles(100 + $urandom_range(300));
    stall_until = cycle;
  end

  wait_frames_total(frames_before + count, 400_000);
  wr(RegCmd, CmdDisarm);
  stop_reader();
  drain();
  check_quiet_state();
  $display("%s: duty %0d%%: %0d cycles held at the gate, %0d of them before a first group", test_name,
           percent, gate_held - held_before, first_group_held - first_before);
  if (gate_held == held_before) fail($sformatf("the gate never reached its limit at a duty of %0d%%", percent));
endtask

// Abort with the stream stalled and the FIFO full, then a frame armed while the
// closing beat still waits in its slot. Its first group is held with 513 beats
// committed, and again with 512 after one beat has left. irq_o shows the frame
// end, so the cycle of its last beat's write is compared.
task abort_closing_rearm();
  grid_t g;
  longint frames_before;
  longint closing_before;
  g = small_grid(1);
  g.nx = 256;
  g.nz = 16;
  g.length = 64;
  g.start = 0;
  configure(g);
  set_ctrl(0);
  frames_before = frames_seen;
  closing_before = closing_seen;
  ready_force = 0;
  start_reader(12);
  arm();
  wait_fires(1);
  wait_cycles(6000);
  wr(RegCmd, CmdAbort);
  wait_cycles(50);
  wr(RegIrqStatus, 'h3F);
  wr(RegIrqEnable, IrqFrameEnd);
  arm();
  wait_fires(1);
  wait_cycles(3000);
  if (npa_tfm_model_committed_beats(model) != FifoBeats + 1 ||
      npa_tfm_model_groups_left(model) != g.nx * g.nz / 4) begin
    fail($sformatf("case not reached: %0d beats committed and %0d groups left, expected 513 and all",
                   npa_tfm_model_committed_beats(model), npa_tfm_model_groups_left(model)));
  end
  ready_force = 1;
  wait_cycles(1);
  ready_force = 0;
  wait_cycles(300);
  if (npa_tfm_model_groups_left(model) != g.nx * g.nz / 4) begin
    fail("case not reached: a group issued before the closing beat left");
  end
  ready_force = -1;
  ready_percent = 15;
  wait_cycles(3000);
  ready_percent = 100;
  wait_frames_total(frames_before + 2, 40_000);
  stop_reader();
  drain();
  if (closing_seen != closing_before + 1) fail("no closing beat ahead of the re-armed frame");
  rd_expect(RegCntDropped, 0);
  check_quiet_state();
  wr(RegIrqEnable, 0);
endtask

// Until the model has groups of a last transmit left to issue, or none
task wait_groups(bit left);
  longint deadline;
  deadline = cycle + 200_000;
  while ((npa_tfm_model_groups_left(model) > 0) != left) begin
    @(posedge vif.clk);
    if (cycle > deadline) begin
      fail($sformatf("no last transmit %s within 200,000 cycles", left ? "began" : "finished"));
      return;
    end
  end
endtask

// A commit written in mid-frame waits for the frame boundary.
task t_tfm_commit_in_frame();
  grid_t first;
  grid_t second;
  bring_up();
  first = small_grid(4);
  configure(first);
  set_ctrl(0);
  arm();
  wait_fires(2);
  second = first;
  second.nx = 16;
  second.nz = 4;
  second.out_shift = 2;
  second.tx_count = 2;
  write_grid(second);
  wr(RegCmd, CmdCommit);
  expect_status(StatusCommitPending | StatusInFrame, StatusCommitPending | StatusInFrame,
                "commit written in mid-frame");
  wait_frames(1);
  drain();
  expect_status(StatusCommitPending, 0, "after the frame");
  active = second;
  check_quiet_state();
  run_frames(1);
endtask

// Triggers while a shot is in progress are lost and keep the transmit position.
task t_tfm_overrun();
  longint frames_before;
  bring_up();
  configure(small_grid(3));
  set_ctrl(CtrlTrigExt);
  wr(RegCntOverrun, 0);
  frames_before = frames_seen;
  arm();
  for (int shot = 0; shot < 3; shot++) begin
    ext_trigger();
    wait_fires(1);
    wait_cycles(40);
    if (shot == 1) begin
      ext_trigger();
    end
    wait_idle_phase();
    wait_cycles(8);
  end
  wait_frames_total(frames_before + 1);
  drain();
  rd_expect(RegCntOverrun, 1);
  rd_expect(RegIrqStatus, IrqOverrun, IrqOverrun);
  check_quiet_state();

  // Disarmed, a trigger is ignored and counts nothing.
  ext_trigger();
  expect_no_fire(400);
  rd_expect(RegCntOverrun, 1);
endtask

// Early strobe, refused arm, SLVERR cases and an overrange, then a clean frame.
task t_tfm_errors();
  grid_t g;
  bring_up();
  wr(RegErr, 32'hFF);
  wr(RegIrqStatus, 32'hFF);

  early_strobe_at = cycle + 20;
  wait_cycles(40);
  rd_expect(RegErr, ErrStrobe, ErrStrobe);
  rd_expect(RegIrqStatus, IrqError, IrqError);
  wr(RegErr, ErrStrobe);
  rd_expect(RegErr, 0, ErrStrobe);

  // The DC estimates are open after an early strobe until a reset.
  reset_block();

  g = small_grid(2);
  g.tx_count = 0;
  configure(g);
  arm();
  rd_expect(RegErr, ErrArmRefused, ErrArmRefused);
  expect_status(StatusArmed, 0, "arm with TX_COUNT 0");
  expect_no_fire(200);

  wr('h02C, 1, 4'hF, RespSlverr);
  wr(RegGainTrim + 4, 'h4000, 4'b0111, RespSlverr);
  rd_expect(RegGainTrim + 4, 'h4000);

  // Clipped echoes raise the overrange bits and the frame's OVERRANGE flag.
  reflector.amplitude = 3 << (adc_w - 1);
  wait_cycles(100 * cps);
  g.tx_count = 2;
  configure(g);
  run_frames(1);
  rd_expect(RegErr, ErrOverrange, ErrOverrange);
endtask

// RESET TESTS
// Every register against the model after a reset, and the block idle
task check_reset_values();
  int unsigned regs[$];
  regs = '{RegId, RegParam0, RegParam1, RegParam2, RegCtrl, RegStatus, RegErr, RegIrqStatus,
           RegIrqEnable, RegCntShots, RegCntOverrun, RegCntSweeps, RegCntSkipped, RegCntClipped,
           RegSweepNext, RegSweepActive, RegPrfPeriod, RegAlign, RegEnLead, RegEnTail, RegWdog,
           RegLawAddr, RegSeqAddr, RegWaveAddr};
  foreach (regs[n]) rd_check(regs[n]);
  for (int w = 0; w < nwave; w++) rd_check(RegDesc + 4 * w);
  rd_expect(RegStatus, 0);
  rd_expect(RegSweepActive, sweep_word(0, 3, 1));
  rd_expect(RegWdog, 4096);
endtask

// Settings away from their reset values, and some error and interrupt bits
task disturb_registers();
  wr(RegCtrl, CtrlContinuous | CtrlTrigExt);
  wr(RegIrqEnable, 'h3F);
  set_sweep(1, BankB, 7);
  command(CmdSwap);
  wr(RegPrfPeriod, 1234);
  wr(RegAlign, 0);
  wr(RegEnLead, 9);
  wr(RegEnTail, 11);
  wr(RegWdog, 77);
  set_desc(0, 1, 3);
  command(CmdCommit);
  wr(RegLawAddr, 3 << 8 | 5);
  wr(RegSeqAddr, 1 << 16 | 9);
  wr(RegWaveAddr, 7);
  wr('h028, 1, RespSlverr);

  // The sweep that the arm starts reads only what was written.
  load_waveforms(16, full_scale() / 2, 0);
  random_law(16 * 8);
  write_law(nlaw / 2);
  for (int n = 0; n < 7; n++) write_seq(1, n, nlaw / 2, n);
  command(CmdCommit);
  command(CmdArm);
  command(CmdArm);
endtask

task t_txc_reset_alone();
  bring_up();
  disturb_registers();
  check_registers();
  reset_block();
  check_reset_values();
  prepare_sweep(1, 1, 16 * 8, 16);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  ext_shots(1);
  wait_idle();
  check_registers();
endtask

// Resets during a fetch, in play, with a write in flight, and on the register port
task t_txc_reset_traffic();
  bring_up();
  prepare_sweep(2, 3, 16 * 40, 48);
  wr(RegCtrl, CtrlTrigExt | CtrlContinuous);
  command(CmdArm);
  wait_cycles(5);
  reset_block();
  check_reset_values();

  // In play, with every enable of the shot on
  prepare_sweep(2, 3, 16 * 40, 48);
  wr(RegCtrl, CtrlTrigExt | CtrlContinuous);
  command(CmdArm);
  ext_shots(2);
  wait_cycles(30);
  reset_block();
  check_reset_values();
  expect_no_shot(200);

  // A write cut by the reset at a random point of its handshake
  for (int trial = 0; trial < 4; trial++) begin
    axi_delay_percent = 30;
    fork
      begin
        int resp;
        axi_write_raw(RegEnLead, 'h15, 4'hF, resp);
      end
      begin
        wait_cycles($urandom_range(5));
        reset_block();
      end
    join
    axi_delay_percent = 0;
    wait_cycles(2);
    rd_check(RegEnLead);
  end

  // The block runs again after the resets.
  prepare_sweep(1, 2, 16 * 8, 16);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  ext_shots(2);
  wait_idle();
  check_registers();
endtask

// A write, a strobe and a trigger edge in the first cycle after the reset ends,
// then a read in the first cycle after another reset
task t_txc_reset_first();
  int unsigned data;
  longint first;
  bring_up();
  strobe_run = 1'b0;
  assert_reset();
  repeat (3) @(negedge vif.clk);
  vif.rst_n = 1'b1;
  first = cycle + 3;
  @(negedge vif.clk);
  vif.awaddr = 12'(RegEnLead);
  vif.wdata = 5;
  vif.wstrb = 4'hF;
  vif.awvalid = 1'b1;
  vif.wvalid = 1'b1;
  vif.bready = 1'b1;
  @(negedge vif.clk);
  vif.trig_in = 1'b1;
  vif.strobe = 1'b1;
  @(posedge vif.clk);
  if (cycle != first) fail($sformatf("first accepted cycle is %0d, expected %0d", cycle, first));
  if (vif.awready !== 1'b1 || vif.wready !== 1'b1) fail("write not taken in the first cycle after reset");
  @(negedge vif.clk);
  vif.awvalid = 1'b0;
  vif.wvalid = 1'b0;
  vif.strobe = 1'b0;
  while (vif.bvalid !== 1'b1) @(posedge vif.clk);
  @(negedge vif.clk);
  vif.bready = 1'b0;
  vif.trig_in = 1'b0;
  strobe_run = 1'b1;
  rd_expect(RegEnLead, 5);
  check_registers();

  // A read in the first cycle
  assert_reset();
  repeat (3) @(negedge vif.clk);
  vif.rst_n = 1'b1;
  first = cycle + 3;
  @(negedge vif.clk);
  vif.araddr = 12'(RegId);
  vif.arvalid = 1'b1;
  vif.rready = 1'b1;
  @(posedge vif.clk);
  @(posedge vif.clk);
  if (cycle != first) fail($sformatf("read sampled in cycle %0d, expected %0d", cycle, first));
  if (vif.arready !== 1'b1) fail("read not taken in the first cycle after reset");
  @(negedge vif.clk);
  vif.arvalid = 1'b0;
  while (vif.rvalid !== 1'b1) @(posedge vif.clk);
  data = vif.rdata;
  @(negedge vif.clk);
  vif.rready = 1'b0;
  if (data != 32'h4E50_5458) fail($sformatf("first-cycle read of ID returned %h", data));

  // The reset disarmed the block, so it runs again only after a new arm.
  prepare_sweep(1, 1, 16 * 4, 8);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  ext_shots(1);
  wait_idle();
  check_registers();
endtask

// Started from random flop values, the block leaves reset in its reset state.
task t_txc_random_init();
  bring_up();
  check_reset_values();
  prepare_sweep(2, 2, 16 * 10, 24);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  ext_shots(2);
  wait_idle();
  check_registers();
endtask

// An abort or a reset in setup (0), in the strobe wait (1) and in play (2)
task t_txc_stop_in(int phase, bit by_reset);
  longint shots_before;
  bring_up();
  prepare_sweep(1, 2, 16 * 30, 64);
  set_shot(1'b1, 5, 5);
  command(CmdCommit);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  wait_cycles(t_fetch() + 2);
  if (phase == 1) strobe_run = 1'b0;
  shots_before = npa_txc_model_shots(model);
  fork
    ext_trigger(2);
  join_none
  while (npa_txc_model_phase(model) != phase + 1) @(posedge vif.clk);
  if (phase == 2) wait_cycles(npa_txc_model_constant(model, "T_TX") + 8);
  if (by_reset) begin
    reset_block();
    expect_cover($sformatf("reset_in_phase_%0d", phase + 1));
    check_reset_values();
  end else begin
    command(CmdAbort);
    if (phase_at_action != phase + 1) begin
      fail($sformatf("the abort acted in phase %0d, expected %0d", phase_at_action, phase + 1));
    end
    wait_cycles(4);
    check_registers();
  end
  strobe_run = 1'b1;
  if (phase < 2 && npa_txc_model_shots(model) != shots_before) fail("a shot stopped before its fire still fired");
  if (phase == 2 && npa_txc_model_shots(model) != shots_before + 1) fail("the shot in play did not fire");
  expect_no_shot(100);

  // The block runs again.
  prepare_sweep(1, 1, 16 * 4, 8);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  ext_shots(1);
  wait_idle();
  check_registers();
endtask

// After an abort in play every enable is low and every word zero from x + 1.
task t_txc_abort_quiet();
  longint action;
  int enables_off;
  bring_up();
  load_waveforms(wave_depth / nwave, full_scale() / 2);
  for (int e = 0; e < nch; e++) begin
    law_delay[e] = 16 * (e % 8);
    law_weight[e] = 900;
    law_wave[e] = 0;
  end
  write_law(0);
  write_seq(0, 0, 0, 0);
  set_sweep(0, BankA, 1);
  set_shot(1'b0, 3, 3);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  ext_shots(1);
  wait_cycles(npa_txc_model_constant(model, "T_TX") + 40);
  for (int e = 0; e < nch; e++) if (vif.tx_en[e] !== 1'b1) enables_off++;
  if (enables_off != 0) fail($sformatf("%0d enables off before the abort", enables_off));
  cmd_served_at = -1;
  command(CmdAbort);
  action = cmd_served_at + 1;
  if (cmd_served_at < 0) fail("the abort write was not seen");
  wait_cycles(4);

  // Every enable low and every word zero from x + 1
  if (last_active_cycle > action) begin
    fail($sformatf("an enable or word still active %0d cycles after the abort's action",
                   last_active_cycle - action));
  end
  wait_cycles(50);
  check_registers();
endtask

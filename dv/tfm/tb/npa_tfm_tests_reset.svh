// RESET TESTS
// Every register and table entry against the model, which holds reset values.
task check_reset_values();
  int unsigned control[$];
  control = '{RegCtrl, RegCmd, RegStatus, RegErr, RegIrqStatus, RegIrqEnable, RegOvrCh,
              RegOvrCh + 4, RegCntFrames, RegCntShots, RegCntOverrun, RegCntDropped, RegWdog};
  foreach (control[n]) rd_model(control[n]);
  rd_expect(RegWdog, 4096);
  rd_expect(RegTxList, nch << 8 | 1 << 16);
  rd_expect(RegStatus, StatusOutEmpty, 32'hFF_003F);
  for (int unsigned addr = RegTxList; addr <= RegDcShift; addr += 4) rd_model(addr);
  for (int c = 0; c < nch; c += 5) begin
    rd_expect(RegRxWeight + 4 * c, 1023);
    rd_expect(RegGainTrim + 4 * c, 'h4000);
  end
  rd_model(RegHilbert + 4 * $urandom_range(15));
endtask

// Settings away from their reset values, and some error and interrupt bits
task disturb_registers();
  grid_t g;
  g = small_grid(2);
  g.nx = 48;
  g.dc_shift = 3;
  write_grid(g);
  wr(RegCtrl, CtrlTrigOutEn | CtrlContinuous);
  wr(RegWdog, 777);
  wr(RegIrqEnable, 'h3F);
  wr(RegRxWeight, 5);
  wr(RegGainTrim + 4 * (nch - 1), 'h7777);
  wr(RegHilbert, 1234);
  wr('h050, 1, 4'hF, RespSlverr);
endtask

task t_tfm_reset_alone();
  bring_up();
  disturb_registers();
  commit();
  early_strobe_at = cycle;
  wait_cycles(20);
  reset_block();
  check_reset_values();

  // The settings are back at reset, so a frame needs them again.
  configure(small_grid(2));
  run_frames(1);
endtask

// Resets in capture, with beats on the stream, and with a register write in flight.
task t_tfm_reset_traffic();
  grid_t g;
  bring_up();
  g = small_grid(3);
  configure(g);
  set_ctrl(CtrlContinuous);
  arm();
  wait_fires(2);
  wait_cycles(30);
  reset_block();
  check_reset_values();
  expect_no_fire(300);

  // Stream held, then a reset while a beat is offered
  configure(g);
  ready_force = 0;
  set_ctrl(CtrlContinuous);
  arm();
  while (vif.img_tvalid !== 1'b1) @(posedge vif.clk);
  wait_cycles(50);
  reset_block();
  ready_force = -1;
  check_reset_values();

  // A write cut by the reset at a random point of its handshake
  for (int trial = 0; trial < 4; trial++) begin
    fork
      begin
        int resp;
        axi_write_raw(RegStart, 'h55, 4'hF, resp);
      end
      begin
        wait_cycles($urandom_range(4));
        reset_block();
      end
    join
    wait_cycles(4);
    rd_expect(RegStart, 0);
  end

  configure(g);
  run_frames(2, 1'b1);
endtask

// Transfers in the first cycle after the synchronized reset ends, on every port
task t_tfm_reset_first();
  int unsigned data;
  longint first;
  bring_up();
  adc_run = 1'b0;
  reflector.on = 1'b0;
  first_strobe_boost = (1 << (adc_w - 1)) / 2;
  wait_cycles(8);

  // Write address and data, a strobe and a trigger edge all in the first cycle
  assert_reset();
  repeat (3) @(negedge vif.clk);
  vif.rst_n = 1'b1;
  first = cycle + 3;
  forced_strobe_at = first;
  @(negedge vif.clk);
  vif.awaddr = 12'(RegTxList);
  vif.wdata = 1 << 8 | 1 << 16;
  vif.wstrb = 4'hF;
  vif.awvalid = 1'b1;
  vif.wvalid = 1'b1;
  vif.bready = 1'b1;
  @(negedge vif.clk);
  vif.trig_in = 1'b1;
  @(posedge vif.clk);
  if (cycle != first) fail($sformatf("first accepted cycle is %0d, expected %0d", cycle, first));
  if (vif.awready !== 1'b1 || vif.wready !== 1'b1) fail("write not taken in the first cycle after reset");
  if (vif.adc_strobe !== 1'b1) fail("the first-cycle strobe was not driven");
  @(negedge vif.clk);
  vif.awvalid = 1'b0;
  vif.wvalid = 1'b0;
  while (vif.bvalid !== 1'b1) @(posedge vif.clk);
  @(negedge vif.clk);
  vif.bready = 1'b0;
  vif.trig_in = 1'b0;
  if (wall != 1) fail($sformatf("%0d strobes accepted after reset, expected 1", wall));

  // A frame that reads the first sample, under the Hilbert window
  adc_run = 1'b1;
  wr(RegLength, 64);
  wr(RegShotPeriod, 1);
  wr(RegCmd, CmdCommit | CmdArm);
  active.tx_count = 1;
  active.length = 64;
  active.shot_period = 1;
  wait_frames(1);
  drain();
  if (npa_tfm_model_frames_closed(model) != 1) fail("no frame after the first-cycle write");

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
  if (data != 32'h4E50_5401) fail($sformatf("first-cycle read of ID returned %h", data));
  check_quiet_state();
endtask

// Started from random flop values, the block leaves reset in its reset state.
task t_tfm_random_init();
  bring_up();
  check_reset_values();
  check_quiet_state();
  configure(small_grid(2));
  run_frames(1);
endtask

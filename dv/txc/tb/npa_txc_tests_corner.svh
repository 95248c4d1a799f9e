// CORNER CASES
// One law on entry 0 of table_sel 0, fired from the external trigger
task one_law_sweep(int law = 0, int select = 0);
  write_law(law);
  write_seq(0, 0, law, select);
  set_sweep(0, law >= nlaw / 2 ? BankB : BankA, 1);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, CtrlTrigExt);
endtask

task fire_once();
  command(CmdArm);
  ext_shots(1);
  wait_idle();
  check_registers();
endtask

function void flat_law(int delay16, int weight, int wave);
  for (int e = 0; e < nch; e++) begin
    law_delay[e] = delay16;
    law_weight[e] = weight;
    law_wave[e] = wave;
  end
endfunction

// The largest delay with a waveform of WAVE_DEPTH samples and the largest lead and tail
task t_txc_max_delay();
  int samples[$];
  bring_up();
  random_samples(wave_depth, full_scale() / 2, samples);
  write_wave(-1, 0, samples);
  set_desc(0, 0, wave_depth);
  for (int w = 1; w < nwave; w++) set_desc(w, 0, wave_depth);
  random_law(16 * 64);
  law_delay[nch - 1] = 16 * 4095 + 15;
  law_weight[nch - 1] = 1023;
  law_delay[0] = 0;
  law_weight[0] = -1023;
  set_shot(1'b1, 63, 63);
  one_law_sweep();
  fire_once();
endtask

// Zero delay with phase 15/16 and a full-scale first sample: word -1 is not zero.
task t_txc_phase15();
  int samples[$];
  bring_up();
  samples = '{full_scale(), full_scale() / 2, -full_scale() / 3, 100, 0, -50, 20, 0};
  write_wave(-1, 0, samples);
  set_desc(0, 0, 8);
  flat_law(15, 1023, 0);
  law_weight[1] = -1023;
  law_delay[2] = 8;
  set_shot(1'b1, 0, 0);
  one_law_sweep();
  if (npa_txc_model_predict(model, 0, 0, 0, -1) == 0) fail("the model sends a zero word -1 at phase 15/16");
  if (npa_txc_model_predict(model, 0, 0, 0, 9) != 0) fail("the model sends a nonzero word L + 1 past a zero sample");
  fire_once();
  if (words_lit == 0) fail("no nonzero word was seen");
endtask

// A waveform of one sample at several phases sends all three of its words.
task t_txc_one_sample();
  int samples[$];
  bring_up();
  samples = '{full_scale() * 3 / 4, 0, 0, 0};
  write_wave(-1, 0, samples);
  set_desc(0, 0, 1);
  for (int e = 0; e < nch; e++) begin
    law_delay[e] = 16 * (e % 3) + e % 16;
    law_weight[e] = 1023 - 60 * (e % 16);
    law_wave[e] = 0;
  end
  set_shot(1'b0, 1, 1);
  one_law_sweep();
  fire_once();
  set_shot(1'b1, 0, 0);
  command(CmdCommit);
  fire_once();
endtask

// Weights of zero, -1023 and -1024 with full-scale samples
task t_txc_weights();
  int samples[$];
  bring_up();
  samples = '{full_scale(), -full_scale(), full_scale(), -full_scale(), full_scale(), full_scale(),
              -full_scale(), 0};
  write_wave(-1, 0, samples);
  set_desc(0, 0, 7);
  for (int e = 0; e < nch; e++) begin
    law_delay[e] = 16 * (e % 4) + (e % 2) * 8;
    law_weight[e] = e % 3 == 0 ? 0 : (e % 3 == 1 ? -1023 : 1023);
    law_wave[e] = 0;
  end
  law_weight[nch - 1] = -1024;
  set_shot(1'b1, 2, 2);
  one_law_sweep();
  fire_once();
endtask

// Full-scale samples whose interpolation overshoots: clipped words, ERR.CLIP and the count
task t_txc_overshoot();
  int samples[$];
  bring_up();
  samples = '{-full_scale(), full_scale(), full_scale(), full_scale(), -full_scale(), -full_scale(),
              full_scale(), -full_scale()};
  write_wave(-1, 0, samples);
  set_desc(0, 0, 8);
  flat_law(8, 1023, 0);
  law_weight[3] = -1023;
  law_delay[5] = 16 * 3 + 5;
  wr(RegIrqEnable, IrqError);
  set_shot(1'b1, 0, 0);
  one_law_sweep();
  fire_once();
  fire_once();

  // No clip at phase 0
  flat_law(16, 1023, 0);
  one_law_sweep();
  wr(RegErr, ErrClip);
  wr(RegCntClipped, 0);
  fire_once();
endtask

// Shots shorter than the fetch of the next law, from a timer that triggers every cycle
task t_txc_short_shot();
  int samples[$];
  bring_up();
  samples = '{full_scale() / 2, 0, 0, 0};
  write_wave(-1, 0, samples);
  set_desc(0, 0, 1);
  for (int n = 0; n < 3; n++) begin
    flat_law(0, n == 1 ? 0 : 500, 0);
    write_law(n);
    write_seq(0, n, n, 0);
  end
  set_sweep(0, BankA, 3);
  set_shot(1'b0, 0, 0, 1);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, CtrlContinuous);
  command(CmdArm);
  wait_shots(7);
  command(CmdDisarm);
  wait_idle();
  check_registers();
  expect_cover("trigger_overrun");
  expect_cover("trigger_held");
endtask

// A trigger in the cycle in which a shot ends, with the next entry ready (a long
// shot) and not ready (a one-sample shot shorter than the fetch)
task t_txc_trig_at_end();
  bring_up();
  load_waveforms(64, full_scale() / 2);
  set_desc(1, 0, 1);
  flat_law(16 * 40, 700, 0);
  write_law(0);
  flat_law(0, 700, 1);
  write_law(1);
  for (int n = 0; n < 4; n++) write_seq(0, n, n < 2 ? 0 : 1, 0);
  set_sweep(0, BankA, 4);
  set_shot(1'b0, 0, 0);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  ext_shots(1);
  for (int n = 0; n < 3; n++) begin
    longint end_cycle;
    longint accepted_before;
    while (npa_txc_model_last_fire(model) < 0 || npa_txc_model_cycle(model) <= npa_txc_model_last_fire(model)) begin
      @(posedge vif.clk);
    end
    end_cycle = npa_txc_model_last_end(model);
    accepted_before = npa_txc_model_accepted(model);
    trig_at_model = end_cycle;
    while (npa_txc_model_cycle(model) <= end_cycle) @(posedge vif.clk);
    if (npa_txc_model_overruns(model) != 0) fail("a trigger in the end cycle counted as an overrun");
    if (npa_txc_model_accepted(model) == accepted_before && npa_txc_model_held(model) == 0) begin
      fail($sformatf("the trigger in end cycle %0d was neither accepted nor held", end_cycle));
    end
    while (npa_txc_model_accepted(model) == accepted_before) @(posedge vif.clk);
    wait_cycles(8);
  end
  wait_idle();
  check_registers();
endtask

task wait_idle_shot();
  while (npa_txc_model_busy(model) != 0) @(posedge vif.clk);
endtask

// A trigger in each cycle after an arm, up to the end of the first fetch and one past it
task t_txc_trig_after_arm();
  bring_up();
  load_waveforms(8, full_scale() / 2, 0);
  random_law(16 * 4);
  write_law(0);
  write_seq(0, 0, 0, 0);
  set_sweep(0, BankA, 1);
  set_shot(1'b0, 0, 0);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, CtrlTrigExt);
  for (int offset = 0; offset <= t_fetch() + 1; offset++) begin
    longint accepted_before;
    longint x;
    accepted_before = npa_txc_model_accepted(model);
    arm_with_trigger(offset, x);
    wait_cycles(t_fetch() + 20);
    if (offset == 0) begin
      if (npa_txc_model_accepted(model) != accepted_before) fail("a trigger in the arm's cycle was accepted");
      command(CmdAbort);
    end else begin
      longint expected;
      wait_idle();
      expected = offset > t_fetch() ? x + offset : x + t_fetch();
      if (npa_txc_model_accepted(model) != accepted_before + 1) begin
        fail($sformatf("trigger %0d cycles after the arm: no shot", offset));
      end else if (npa_txc_model_last_accept(model) != expected) begin
        fail($sformatf("trigger %0d cycles after the arm accepted in %0d, expected %0d", offset,
                       npa_txc_model_last_accept(model), expected));
      end
    end
    wait_idle();
  end
  check_registers();
endtask

// CMD.ARM written so that it acts in cycle x, with the trigger in x + offset.
// The write is offered at a falling edge with the slave idle, so it is taken
// in that cycle h and acts in x = h + 2.
task arm_with_trigger(int offset, output longint x);
  longint planned;
  @(negedge vif.clk);
  if (offset < 1) begin
    // The trigger's rise comes a cycle before the write.
    vif.trig_in = 1'b1;
    trig_pulse_left = 3;
    @(negedge vif.clk);
  end
  planned = npa_txc_model_cycle(model) + 2;
  if (offset == 1) begin
    vif.trig_in = 1'b1;
    trig_pulse_left = 3;
  end else if (offset > 1) begin
    trig_at_model = planned + offset;
  end
  vif.awaddr = 12'(RegCmd);
  vif.wdata = CmdArm;
  vif.wstrb = 4'hF;
  vif.awvalid = 1'b1;
  vif.wvalid = 1'b1;
  vif.bready = 1'b1;
  @(negedge vif.clk);
  vif.awvalid = 1'b0;
  vif.wvalid = 1'b0;
  while (vif.bvalid !== 1'b1) @(posedge vif.clk);
  @(negedge vif.clk);
  vif.bready = 1'b0;
  x = cmd_served_model + 1;
  if (x != planned) fail($sformatf("the arm acted in model cycle %0d, planned %0d", x, planned));
endtask

// A swap and a commit requested in mid-sweep at the shortest shot period
task t_txc_swap_mid();
  int samples[$];
  int extent;
  int unsigned period;
  bring_up();
  load_waveforms(48, full_scale() / 2);
  for (int n = 0; n < 3; n++) begin
    random_law(16 * 60);
    for (int e = 0; e < nch; e++) law_wave[e] = 0;
    law_delay[0] = 16 * 60;
    write_law(n);
  end
  for (int n = 0; n < 3; n++) write_seq(0, n, n, 0);
  set_sweep(0, BankA, 3);
  extent = 60 + 48;
  period = int'(npa_txc_model_shot_min(model, extent, 2, 2));
  set_shot(1'b0, 2, 2, period);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, CtrlContinuous);
  command(CmdArm);
  wait_shots(2);

  // Bank B and table_sel 1 while bank A plays, and new descriptors and lead
  for (int n = 0; n < 2; n++) begin
    random_law(16 * 60);
    for (int e = 0; e < nch; e++) law_wave[e] = 1;
    law_delay[1] = 16 * 60;
    write_law(nlaw / 2 + n);
  end
  write_seq(1, 0, nlaw / 2, 1);
  write_seq(1, 1, nlaw / 2 + 1, 0);
  set_sweep(1, BankB, 2);
  set_desc(0, desc_row[1], 40);
  set_desc(1, desc_row[0], 48);
  wr(RegEnLead, 1);
  command(CmdSwap | CmdCommit);
  wait_shots(6);
  command(CmdDisarm);
  wait_idle();
  check_registers();
  if (npa_txc_model_overruns(model) != 0) fail("a trigger at the shortest period was skipped");
endtask

// EN_LEAD and EN_TAIL at 0 and 63 with a zero-delay element and the external trigger
task t_txc_en_edges();
  bring_up();
  load_waveforms(16, full_scale() / 2);
  random_law(16 * 10);
  law_delay[0] = 0;
  law_weight[0] = 800;
  one_law_sweep();
  for (int n = 0; n < 4; n++) begin
    set_shot(n == 3 ? 1'b0 : 1'b1, n % 2 == 1 ? 63 : 0, n >= 2 ? 63 : 0);
    command(CmdCommit);
    fire_once();
  end
  expect_cover("en_lead_0");
  expect_cover("en_lead_63");
  expect_cover("en_tail_0");
  expect_cover("en_tail_63");
endtask

// THROUGHPUT
// 282 entries over 141 laws in both banks, a Golay pair per law, 1,024-sample
// waveforms and delays up to 2,048 cycles, at the shortest shot period. At a
// smaller build the sweep keeps its shape within NLAW and WAVE_DEPTH.
task t_txc_throughput();
  int laws;
  int length;
  int max_delay;
  int unsigned period;
  int samples[$];
  longint gaps_wrong;
  longint first_trig;
  bring_up();
  laws = nlaw >= 256 ? 141 : nlaw / 2 + nlaw / 8;
  length = wave_depth >= 1024 ? 1024 : wave_depth / 2;
  max_delay = nlaw >= 256 ? 2048 : 256;

  // Golay pair A and B in the two halves of the memory. Where one waveform
  // fills the memory, both descriptors cover it, so the selects still pick
  // two descriptors but the two waveforms are the same.
  for (int w = 0; w < 2; w++) begin
    int row;
    row = 2 * length <= wave_depth ? w * length / 4 : 0;
    if (w == 0 || row != 0) begin
      random_samples(length, full_scale() * 3 / 4, samples);
      write_wave(-1, row, samples);
    end
    set_desc(w, row, length);
  end
  for (int w = 2; w < nwave; w++) set_desc(w, 0, length);
  for (int n = 0; n < laws; n++) begin
    int law;
    law = n % 2 == 0 ? n / 2 : nlaw / 2 + n / 2;
    steered_law(((n * 37) % 29) - 14, 16 * max_delay / 2);
    law_delay[n % nch] = 16 * max_delay;
    write_law(law);
    write_seq(0, 2 * n, law, 0);
    write_seq(0, 2 * n + 1, law, 1);
  end
  set_sweep(0, BankA | BankB, 2 * laws);
  period = int'(npa_txc_model_shot_min(model, max_delay + length, 0, 0));
  set_shot(1'b0, 0, 0, period);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, 0);
  rd_expect(RegErr, 0);
  trig_log.delete();
  command(CmdArm);
  wait_idle(longint'(2 * laws + 2) * period + 10_000);
  check_registers();

  gaps_wrong = 0;
  for (int n = 1; n < trig_log.size(); n++) if (trig_log[n] - trig_log[n-1] != period) gaps_wrong++;
  $display("figure throughput: %0d shots of %0d entries, period %0d cycles, %0d gaps not at the period",
           trig_log.size(), 2 * laws, period, gaps_wrong);
  if (trig_log.size() != 2 * laws) fail($sformatf("%0d shots fired, expected %0d", trig_log.size(), 2 * laws));
  if (gaps_wrong != 0) fail($sformatf("%0d shots late", gaps_wrong));
  if (npa_txc_model_overruns(model) != 0) fail("triggers skipped at the shortest period");
endtask

// REQUESTS THAT MEET
// A write offered at the falling edge of model cycle target - 1, so that it is
// served in target; the slave must be idle.
task write_served_in(longint target, int unsigned addr, int unsigned data);
  @(negedge vif.clk);
  while (npa_txc_model_cycle(model) < target - 1) @(negedge vif.clk);
  if (npa_txc_model_cycle(model) != target - 1) begin
    fail($sformatf("write to %h planned for model cycle %0d, too late", addr, target));
  end
  vif.awaddr = 12'(addr);
  vif.wdata = data;
  vif.wstrb = 4'hF;
  vif.awvalid = 1'b1;
  vif.wvalid = 1'b1;
  vif.bready = 1'b1;
  @(negedge vif.clk);
  vif.awvalid = 1'b0;
  vif.wvalid = 1'b0;
  while (vif.bvalid !== 1'b1) @(posedge vif.clk);
  @(negedge vif.clk);
  vif.bready = 1'b0;
  if (cmd_served_model != target && (addr & 'hFFC) == RegCmd) begin
    fail($sformatf("CMD served in model cycle %0d, planned %0d", cmd_served_model, target));
  end
endtask

task wait_model_cycle(longint target);
  while (npa_txc_model_cycle(model) < target) @(posedge vif.clk);
endtask

task t_txc_meet();
  longint shots;
  longint fire;
  longint target;
  int unsigned data;
  bring_up();
  load_waveforms(32, full_scale() / 2);
  random_law(16 * 20);
  write_law(0);
  write_seq(0, 0, 0, 0);
  set_sweep(0, BankA, 1);
  set_shot(1'b0, 0, 0);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, CtrlTrigExt | CtrlContinuous);
  command(CmdArm);

  // A clear of CNT_SHOTS served in the fire cycle: the count restarts at 1.
  wait_cycles(t_fetch() + 2);
  trig_at_model = npa_txc_model_cycle(model) + 6;
  fire = trig_at_model + npa_txc_model_constant(model, "T_SETUP") + 1;
  write_served_in(fire, RegCntShots, 0);
  rd_expect(RegCntShots, 1);
  wait_idle_shot();

  // A SWAP served in the boundary cycle misses it; one served a cycle earlier applies there.
  set_sweep(0, BankA | BankB, 1);
  trig_at_model = npa_txc_model_cycle(model) + 6;
  fire = trig_at_model + npa_txc_model_constant(model, "T_SETUP") + 1;
  write_served_in(fire, RegCmd, CmdSwap);
  expect_bits(RegStatus, 'h20, 'h20, "swap pending after a request in the boundary cycle");
  expect_bits(RegSweepActive, 'h6, 'h2, "the configuration before the missed boundary");
  wait_idle_shot();
  wait_cycles(4);
  trig_at_model = npa_txc_model_cycle(model) + 6;
  fire = trig_at_model + npa_txc_model_constant(model, "T_SETUP") + 1;
  wait_model_cycle(fire + 1);
  expect_bits(RegSweepActive, 'h6, 'h6, "the configuration after the next boundary");
  wait_idle_shot();
  wait_cycles(4);
  set_sweep(0, BankA, 1);
  trig_at_model = npa_txc_model_cycle(model) + 6;
  fire = trig_at_model + npa_txc_model_constant(model, "T_SETUP") + 1;
  write_served_in(fire - 1, RegCmd, CmdSwap);
  expect_bits(RegSweepActive, 'h6, 'h2, "a swap pending at the boundary applies there");
  wait_idle_shot();

  // ABORT acted on in the fire cycle: the shot fires and counts, the outputs stay zero.
  wait_cycles(4);
  trig_at_model = npa_txc_model_cycle(model) + 6;
  fire = trig_at_model + npa_txc_model_constant(model, "T_SETUP") + 1;
  write_served_in(fire - 1, RegCmd, CmdAbort);
  if (npa_txc_model_last_fire(model) != fire) fail("the shot aborted in its fire cycle did not fire");
  wait_cycles(40);
  if (last_active_cycle >= cycle - 40) fail("outputs after an abort in the fire cycle");
  check_registers();

  // A trigger in the cycle in which DISARM acts is ignored.
  command(CmdArm);
  wait_cycles(t_fetch() + 2);
  target = npa_txc_model_cycle(model) + 8;
  trig_at_model = target;
  shots = trig_seen;
  write_served_in(target - 1, RegCmd, CmdDisarm);
  wait_cycles(40);
  if (trig_seen != shots) fail("a trigger in the cycle of a disarm fired a shot");
  check_registers();

  // A clear of ERR served in the cycle of an early strobe: the bit stays set.
  strobe_run = 1'b0;
  wait_cycles(10);
  target = npa_txc_model_cycle(model) + 6;
  strobe_at_model = '{target - 1, target};
  write_served_in(target, RegErr, ErrStrobe);
  rd_expect(RegErr, ErrStrobe, ErrStrobe);
  strobe_at_model.delete();
  strobe_run = 1'b1;

  // A write and a read whose handshakes meet: the write is served first.
  @(negedge vif.clk);
  vif.awaddr = 12'(RegEnTail);
  vif.wdata = 7;
  vif.wstrb = 4'hF;
  vif.araddr = 12'(RegEnTail);
  vif.awvalid = 1'b1;
  vif.wvalid = 1'b1;
  vif.arvalid = 1'b1;
  vif.bready = 1'b1;
  vif.rready = 1'b1;
  @(posedge vif.clk);
  if (!(vif.awready === 1'b1 && vif.wready === 1'b1 && vif.arready === 1'b1)) begin
    fail("AW, W and AR were not all taken in one cycle by an idle slave");
  end
  @(negedge vif.clk);
  vif.awvalid = 1'b0;
  vif.wvalid = 1'b0;
  vif.arvalid = 1'b0;
  while (vif.rvalid !== 1'b1) @(posedge vif.clk);
  data = vif.rdata;
  @(negedge vif.clk);
  vif.bready = 1'b0;
  vif.rready = 1'b0;
  if (data != 7) fail($sformatf("the read that met a write returned %0d, expected the written 7", data));
  check_registers();
endtask

// A disarm while a shot waits for its strobe, an abort in the cycle of the fire
// strobe, and a trigger in the cycle in which a single sweep ends by a skipped entry
task t_txc_stop_edges();
  int samples[$];
  longint shots;
  longint t;
  longint strobe_cycle;
  bring_up();
  samples = '{full_scale() / 2, 0, 0, 0};
  write_wave(-1, 0, samples);
  set_desc(0, 0, 1);
  flat_law(0, 600, 0);
  write_law(0);
  write_law(nlaw / 2);
  write_seq(0, 0, 0, 0);
  write_seq(0, 1, 0, 0);
  set_sweep(0, BankA, 2);
  set_shot(1'b1, 0, 0);
  wr(RegWdog, 0);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, CtrlTrigExt);

  // Disarm in the strobe wait: the shot fires on the next strobe, and no fetch
  // or sweep end follows it.
  command(CmdArm);
  wait_cycles(t_fetch() + 2);
  strobe_run = 1'b0;
  ext_trigger(2);
  wait_cycles(npa_txc_model_constant(model, "T_SETUP") + 6);
  command(CmdDisarm);
  if (phase_at_action != 2) fail($sformatf("the disarm acted in phase %0d, expected the wait", phase_at_action));
  shots = trig_seen;
  wait_cycles(10);
  strobe_run = 1'b1;
  wait_cycles(60);
  if (trig_seen != shots + 1) fail("the shot that waited through a disarm did not fire once");
  wait_idle();
  check_registers();

  // Abort acted on in the cycle of the fire strobe: the shot never fires.
  command(CmdArm);
  wait_cycles(t_fetch() + 2);
  strobe_run = 1'b0;
  wait_cycles(4);
  t = npa_txc_model_cycle(model) + 6;
  strobe_cycle = t + npa_txc_model_constant(model, "T_SETUP") + 3;
  trig_at_model = t;
  strobe_at_model = '{strobe_cycle};
  shots = trig_seen;
  write_served_in(strobe_cycle - 1, RegCmd, CmdAbort);
  wait_cycles(40);
  strobe_at_model.delete();
  strobe_run = 1'b1;
  if (phase_at_action != 2) fail($sformatf("the abort acted in phase %0d, expected the wait", phase_at_action));
  if (trig_seen != shots) fail("a shot aborted in the cycle of its fire strobe fired");
  wait_idle();
  check_registers();

  // The second entry lies in bank B, which the sweep does not allow: the single
  // sweep ends at its skip, and a trigger in that cycle is ignored.
  write_seq(0, 1, nlaw / 2, 0);
  set_shot(1'b0, 0, 0);
  command(CmdCommit);
  command(CmdArm);
  ext_shots(1);
  while (npa_txc_model_last_fire(model) < 0 || npa_txc_model_cycle(model) <= npa_txc_model_last_fire(model)) begin
    @(posedge vif.clk);
  end
  trig_at_model = npa_txc_model_last_fire(model) + t_fetch();
  shots = trig_seen;
  wait_cycles(t_fetch() + 40);
  if (trig_seen != shots) fail("a trigger in the cycle of the sweep's end fired a shot");
  wait_idle();
  check_registers();
endtask

// ERROR TESTS
// Refused commits, swaps and arms, early strobes, clipped words, refused table_sel access
task t_txc_errors();
  bring_up();
  prepare_sweep(2, 3, 16 * 10, 16);
  wr(RegIrqEnable, 'h3F);

  // Descriptors outside the waveform memory
  set_desc(0, wave_depth / 4 - 1, 5);
  command(CmdCommit);
  check_registers();
  set_desc(0, 0, 0);
  command(CmdCommit);
  set_desc(0, 0, wave_depth + 1);
  command(CmdCommit);
  set_desc(0, 0, 16);
  command(CmdCommit);
  wr(RegErr, 'hFF);
  wr(RegIrqStatus, 'h3F);

  // SEQ_LEN out of range and no bank
  set_sweep(0, BankA, 0);
  command(CmdSwap);
  set_sweep(0, BankA, 2 * nlaw + 1);
  command(CmdSwap);
  set_sweep(0, 0, 3);
  command(CmdSwap);
  check_registers();
  set_sweep(0, BankA, 3);
  command(CmdSwap);

  // Arm while armed, and an early strobe while armed
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  command(CmdArm);
  early_strobe_at = cycle + 2;
  wait_cycles(3 * cps);
  check_registers();

  // Sequence and law access to the table_sel and bank in use, then to the free ones
  wr(RegSeqAddr, 0);
  wr(RegSeqData, 1, RespSlverr);
  rd(RegSeqData, scratch, RespSlverr);
  wr(RegSeqAddr, 1 << 16);
  wr(RegSeqData, 1);
  wr(RegLawAddr, 0);
  wr(RegLawData, 1, RespSlverr);
  wr(RegLawAddr, (nlaw / 2) << 8);
  wr(RegLawData, 1);

  // Mixed commands: ABORT wins over DISARM and ARM, DISARM over ARM
  command(CmdAbort | CmdDisarm | CmdArm);
  check_registers();
  command(CmdArm);
  command(CmdDisarm | CmdArm);
  wait_idle();
  check_registers();

  // A partial strobe on CMD without byte 0 does nothing.
  wr(RegCmd, CmdArm, RespOkay, 4'hE);
  wait_cycles(4);
  check_registers();
  if (npa_txc_model_armed(model) != 0) fail("an arm without wstrb[0] acted");
endtask

// Triggers while a shot plays are counted and skipped, the position kept.
task t_txc_overrun();
  bring_up();
  prepare_sweep(2, 4, 16 * 30, 64);
  set_shot(1'b0, 2, 2);
  command(CmdCommit);
  wr(RegCtrl, CtrlTrigExt);
  wr(RegIrqEnable, IrqOverrun);
  command(CmdArm);
  for (int n = 0; n < 4; n++) begin
    ext_shots(1);
    wait_cycles(20);
    ext_trigger(2);
    wait_cycles(10 + $urandom_range(20));
    ext_trigger(1);
    check_registers();
  end
  wait_idle();
  check_registers();
  if (npa_txc_model_overruns(model) < 4) fail("fewer than four overruns");
  wr(RegCntOverrun, 0);
  check_registers();
endtask

// No strobe while a shot waits to fire: the shot is abandoned and the position advances.
task t_txc_watchdog();
  bring_up();
  prepare_sweep(2, 3, 16 * 8, 8);
  set_shot(1'b1, 0, 0);
  wr(RegWdog, 20);
  command(CmdCommit);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  wait_cycles(t_fetch() + 2);
  strobe_run = 1'b0;
  ext_trigger(2);
  wait_cycles(40);
  check_registers();
  strobe_run = 1'b1;
  ext_shots(2);
  wait_idle();
  check_registers();

  // A watchdog of zero waits for ever.
  wr(RegWdog, 0);
  command(CmdCommit);
  command(CmdArm);
  wait_cycles(t_fetch() + 2);
  strobe_run = 1'b0;
  ext_trigger(2);
  wait_cycles(300);
  check_registers();
  strobe_run = 1'b1;
  wait_cycles(40);
  command(CmdAbort);
  wait_idle();
  check_registers();
endtask

// Entries whose law lies in a bank the configuration does not allow are skipped.
task t_txc_bank_skip();
  bring_up();
  load_waveforms(16, full_scale() / 2);
  random_law(16 * 12);
  write_law(1);
  random_law(16 * 12);
  write_law(nlaw / 2 + 1);
  write_seq(0, 0, 1, 0);
  write_seq(0, 1, nlaw / 2 + 1, 0);
  write_seq(0, 2, 1, 1);
  write_seq(0, 3, nlaw / 2 + 1, 1);
  set_sweep(0, BankA, 4);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  ext_shots(3);
  wait_idle();
  check_registers();

  // Bank B alone, in continuous sweeps
  set_sweep(0, BankB, 4);
  command(CmdSwap);
  wr(RegCtrl, CtrlTrigExt | CtrlContinuous);
  command(CmdArm);
  ext_shots(3);
  command(CmdDisarm);
  wait_idle();
  check_registers();
endtask

// A law write to a bank in use is refused, also after a disarm while a shot plays.
task t_txc_law_in_use();
  bring_up();
  prepare_sweep(2, 2, 16 * 50, 64);
  set_shot(1'b0, 0, 0);
  command(CmdCommit);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  for (int n = 0; n < 2; n++) begin
    wr(RegLawAddr, n << 8);
    repeat (4) wr(RegLawData, law_word(16, 100, 0), RespSlverr);
    rd_check(RegLawAddr);
  end
  wr(RegLawAddr, (nlaw / 2) << 8);
  repeat (4) wr(RegLawData, law_word(16, 100, 0));
  ext_shots(1);
  wait_cycles(12);
  command(CmdDisarm);
  wr(RegLawAddr, 0);
  wr(RegLawData, law_word(16, 100, 0), RespSlverr);
  wait_idle();
  repeat (4) wr(RegLawData, law_word(32, -100, 1));
  wr(RegLawAddr, 0);
  repeat (4) rd_check(RegLawData);
  check_registers();
endtask

// A waveform access while armed or busy is refused and flagged.
task t_txc_wave_armed();
  int samples[$];
  bring_up();
  prepare_sweep(1, 1, 16 * 20, 32);
  set_shot(1'b0, 0, 0);
  command(CmdCommit);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  wr(RegWaveAddr, 0);
  wr(RegWaveData, 32'h0100_0100, RespSlverr);
  rd(RegWaveData, scratch, RespSlverr);
  rd_check(RegWaveAddr);
  check_registers();
  wr(RegErr, ErrWave);

  // Flagged whatever the element and the strobes
  wr(RegWaveAddr, 127 << 16);
  wr(RegWaveData, 32'h0100_0100, RespSlverr, 4'h3);
  expect_bits(RegErr, ErrWave, ErrWave, "a partial waveform write while armed");
  wr(RegErr, ErrWave);
  wr(RegWaveAddr, 0);
  ext_shots(1);
  wait_cycles(8);
  wr(RegWaveAddr, WaveBroadcast);
  wr(RegWaveData, 32'h0100_0100, RespSlverr);
  wait_idle();
  check_registers();

  // The memory kept its contents.
  wr(RegWaveAddr, 0);
  repeat (4) rd_check(RegWaveData);
  random_samples(8, full_scale(), samples);
  write_wave(-1, 0, samples);
  command(CmdArm);
  ext_shots(1);
  wait_idle();
  check_registers();
endtask

// Timer trigger in the cycle of a watchdog abandon, while the next entry is fetched
task t_txc_wdog_trigger();
  int unsigned fetch_cycles;
  bring_up();
  fetch_cycles = t_fetch();
  prepare_sweep(2, 3, 16 * 8, 8);
  set_shot(1'b1, 0, 0, fetch_cycles - 5);
  wr(RegWdog, 2 * (fetch_cycles - 5) - fetch_cycles - 4);
  command(CmdCommit);
  wr(RegCtrl, 0);
  strobe_run = 1'b0;
  wait_cycles(20);
  command(CmdArm);
  wait_cycles(3 * fetch_cycles);
  check_registers();
  strobe_run = 1'b1;
  wait_cycles(200);
  check_registers();
  command(CmdAbort);
  wait_idle();
  check_registers();
endtask

// Refused arm while a trigger is held
task t_txc_held_arm();
  bring_up();
  prepare_sweep(2, 3, 16 * 8, 8);
  set_shot(1'b0, 0, 0);
  command(CmdCommit);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  ext_trigger(1);
  command(CmdArm);
  wait_cycles(200);
  check_registers();
endtask

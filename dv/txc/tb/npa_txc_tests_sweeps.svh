// REGISTER TESTS
// Every mapped register at reset, then written with random values and partial strobes
task t_txc_regs();
  int unsigned rw[$];
  int unsigned all[$];
  int unsigned ro[$];
  int unsigned gap[$];
  bring_up();
  rw = '{RegCtrl, RegIrqEnable, RegSweepNext, RegPrfPeriod, RegAlign, RegEnLead, RegEnTail, RegWdog,
         RegLawAddr, RegSeqAddr, RegWaveAddr};
  all = '{RegId, RegParam0, RegParam1, RegParam2, RegCtrl, RegCmd, RegStatus, RegErr, RegIrqStatus,
          RegIrqEnable, RegCntShots, RegCntOverrun, RegCntSweeps, RegCntSkipped, RegCntClipped,
          RegSweepNext, RegSweepActive, RegPrfPeriod, RegAlign, RegEnLead, RegEnTail, RegWdog,
          RegLawAddr, RegSeqAddr, RegWaveAddr};
  foreach (all[n]) rd_check(all[n]);
  for (int w = 0; w < nwave; w++) rd_check(RegDesc + 4 * w);
  rd_expect(RegId, 32'h4E50_5458);

  // Random values, whole and by byte
  for (int round = 0; round < 3; round++) begin
    foreach (rw[n]) begin
      wr(rw[n], $urandom(), RespOkay, round == 0 ? 4'hF : 4'($urandom_range(15)));
      rd_check(rw[n]);
    end
    for (int w = 0; w < nwave; w++) begin
      wr(RegDesc + 4 * w, $urandom(), RespOkay, round == 0 ? 4'hF : 4'($urandom_range(15)));
      rd_check(RegDesc + 4 * w);
    end
  end

  // Read-only registers take a write and keep their value.
  ro = '{RegId, RegParam0, RegStatus, RegSweepActive};
  foreach (ro[n]) begin
    wr(ro[n], 32'hFFFF_FFFF);
    rd_check(ro[n]);
  end
  rd_check(RegCmd);

  // Unmapped addresses
  gap = '{'h028, 'h03C, 'h054, 'h088, 'h114, 'h13C, 'h218, 'hFFC};
  foreach (gap[n]) begin
    wr(gap[n], 32'h1234_5678, RespSlverr);
    rd_check(gap[n]);
  end
  if (nwave < 16) begin
    wr(RegDesc + 4 * nwave, 1, RespSlverr);
    rd_check(RegDesc + 4 * nwave);
  end

  // Address bits 1:0 are ignored.
  wr(RegEnTail + 2, 5);
  rd_check(RegEnTail + 1);
  check_registers();
endtask

// Data ports: addresses advance, rows assemble from staged words, reads return the memory.
task t_txc_data_ports();
  int samples[$];
  bring_up();

  // Two laws of each bank, read back in one stream
  for (int n = 0; n < 4; n++) begin
    random_law(16 * 4095 + 15, 20);
    write_law(n < 2 ? n : nlaw / 2 + n);
  end
  wr(RegLawAddr, 0);
  repeat (2 * nch) rd_check(RegLawData);
  rd_check(RegLawAddr);
  wr(RegLawAddr, (nlaw / 2 + 2) << 8 | (nch - 2));
  repeat (4) rd_check(RegLawData);
  rd_check(RegLawAddr);

  // Law wrap from the last element of the last law
  wr(RegLawAddr, (nlaw - 1) << 8 | (nch - 4));
  repeat (4) wr(RegLawData, law_word($urandom_range(65535), 5, 3));
  rd_check(RegLawAddr);
  wr(RegLawAddr, (nlaw - 1) << 8 | (nch - 4));
  repeat (4) rd_check(RegLawData);

  // Both sequence tables, with the entry wrapping
  for (int table_sel = 0; table_sel < 2; table_sel++) begin
    wr(RegSeqAddr, table_sel << 16 | (2 * nlaw - 2));
    repeat (4) wr(RegSeqData, $urandom_range('hFFF));
    rd_check(RegSeqAddr);
    wr(RegSeqAddr, table_sel << 16 | (2 * nlaw - 2));
    repeat (4) rd_check(RegSeqData);
  end

  // Waveform rows of one element, by broadcast, and the last row
  random_samples(16, full_scale(), samples);
  write_wave(1, 2, samples);
  random_samples(8, full_scale(), samples);
  write_wave(-1, 4, samples);
  wr(RegWaveAddr, 1 << 16 | 4);
  repeat (8) rd_check(RegWaveData);
  wr(RegWaveAddr, (nch - 1) << 16 | 8);
  repeat (4) rd_check(RegWaveData);
  random_samples(4, full_scale(), samples);
  write_wave(nch - 1, wave_depth / 4 - 1, samples);
  rd_check(RegWaveAddr);
  wr(RegWaveAddr, (nch - 1) << 16 | (wave_depth / 2 - 2));
  repeat (2) rd_check(RegWaveData);

  // Bits above DAC_W are ignored on a write.
  wr(RegWaveAddr, 2 << 16);
  wr(RegWaveData, 32'h7FFF_8001);
  wr(RegWaveData, 32'h5555_AAAA);
  wr(RegWaveAddr, 2 << 16);
  repeat (2) rd_check(RegWaveData);

  // Refused accesses: element past NCH, partial strobes, a broadcast read
  if (nch < 128) begin
    wr(RegLawAddr, nch);
    wr(RegLawData, 1, RespSlverr);
    rd_check(RegLawData);
    rd_check(RegLawAddr);
    wr(RegWaveAddr, nch << 16);
    wr(RegWaveData, 1, RespSlverr);
    rd_check(RegWaveAddr);
  end
  wr(RegLawAddr, 0);
  wr(RegLawData, 1, RespSlverr, 4'h7);
  wr(RegSeqData, 1, RespSlverr, 4'h1);
  wr(RegWaveAddr, 0);
  wr(RegWaveData, 1, RespSlverr, 4'hE);
  wr(RegWaveAddr, WaveBroadcast);
  rd_check(RegWaveData);
  rd_check(RegWaveAddr);
  check_registers();
endtask

// SWEEP TESTS
// A single sweep from external triggers, with the strobe alignment on
task t_txc_single();
  bring_up();
  prepare_sweep(3, 5, 16 * 40 + 15, 48);
  set_shot(1'b1, 3, 2);
  command(CmdCommit);
  wr(RegCtrl, CtrlTrigExt);
  wr(RegIrqEnable, 'h3F);
  command(CmdArm);
  ext_shots(5);
  wait_idle();
  check_registers();
  if (npa_txc_model_shots(model) != 5) fail($sformatf("%0d shots fired, expected 5", npa_txc_model_shots(model)));

  // The same sweep again, with the alignment off
  set_shot(1'b0, 0, 0);
  command(CmdCommit);
  command(CmdArm);
  ext_shots(5);
  wait_idle();
  check_registers();
  expect_cover("fire_aligned");
  expect_cover("fire_unaligned");
endtask

// Continuous sweeps from the timer, over both banks, then a swap to the other table_sel
task t_txc_continuous();
  longint extent;
  int unsigned period;
  bring_up();
  prepare_sweep(4, 6, 16 * 30, 40, 1'b1, 0);
  extent = 30 + 40;
  period = int'(npa_txc_model_shot_min(model, int'(extent), 4, 4)) + 3;
  set_shot(1'b1, 4, 4, period);
  command(CmdCommit);
  wr(RegCtrl, CtrlContinuous);
  wr(RegIrqEnable, IrqSweepEnd);
  command(CmdArm);
  wait_shots(14);
  check_registers();

  // The other table_sel, written while the first runs, swapped in at the boundary
  for (int n = 0; n < 3; n++) write_seq(1, n, n % 2 == 1 ? nlaw / 2 : n, n);
  set_sweep(1, BankA | BankB, 3);
  command(CmdSwap);
  wait_shots(8);
  command(CmdDisarm);
  wait_idle();
  check_registers();
  if (npa_txc_model_sweeps(model) < 4) fail("fewer than four sweeps ended");
  expect_cover("law_bank_b");
endtask

// Golay pairs: one law fired by two entries whose selects differ in the low bit
task t_txc_golay();
  int a_code[$];
  int b_code[$];
  int length;
  bring_up();
  length = 8;
  a_code = '{1, 1, 1, -1, 1, 1, -1, 1};
  b_code = '{1, 1, 1, -1, -1, -1, 1, -1};
  for (int n = 0; n < length; n++) begin
    a_code[n] *= full_scale() / 2;
    b_code[n] *= full_scale() / 2;
  end
  write_wave(-1, 0, a_code);
  write_wave(-1, 4, b_code);
  set_desc(0, 0, length);
  set_desc(1, 4, length);
  for (int n = 0; n < 3; n++) begin
    steered_law(n * 7, 8);
    write_law(n);
  end
  for (int n = 0; n < 6; n++) write_seq(0, n, n / 2, n % 2);
  set_sweep(0, BankA, 6);
  set_shot(1'b1, 1, 1);
  command(CmdCommit | CmdSwap);
  wr(RegCtrl, CtrlTrigExt);
  command(CmdArm);
  ext_shots(6);
  wait_idle();
  check_registers();
  expect_cover("select_odd");
endtask

// Random sweeps: tables, banks, lead and tail, alignment, timer or trigger
task t_txc_random();
  bring_up();
  for (int round = 0; round < 4; round++) begin
    int laws;
    int entries;
    bit both;
    int table_sel;
    int lead;
    int tail;
    int max_delay;
    bit external;
    laws = 1 + $urandom_range(3);
    entries = 1 + $urandom_range(5);
    both = $urandom_range(1);
    table_sel = $urandom_range(1);
    lead = $urandom_range(1) ? $urandom_range(63) : $urandom_range(3);
    tail = $urandom_range(1) ? $urandom_range(63) : $urandom_range(3);
    max_delay = 16 * $urandom_range(60) + 15;
    prepare_sweep(laws, entries, max_delay, 4 + $urandom_range(60), both, table_sel);
    set_shot($urandom_range(1), lead, tail,
             $urandom_range(1) ? 0 : int'(npa_txc_model_shot_min(model, max_delay / 16 + 64, lead, tail)) +
                                     $urandom_range(40));
    command(CmdCommit);
    external = $urandom_range(1);
    wr(RegCtrl, external ? CtrlTrigExt : 0);
    command(CmdArm);
    if (external) ext_shots(entries + 1);
    else wait_cycles(2000);
    command(CmdDisarm);
    wait_idle();
    check_registers();
  end
endtask

// Register traffic with random valid and ready delays while a sweep runs
task t_txc_backpressure();
  bring_up();
  axi_delay_percent = 40;
  axi_skew = 0;
  prepare_sweep(2, 4, 16 * 20, 32, 1'b1);
  set_shot(1'b1, 2, 2, int'(npa_txc_model_shot_min(model, 20 + 32, 2, 2)) + 7);
  command(CmdCommit);
  wr(RegCtrl, CtrlContinuous);
  command(CmdArm);
  for (int n = 0; n < 60; n++) begin
    axi_skew = int'($urandom_range(4)) - 2;
    case ($urandom_range(3))
      0: rd_check(RegStatus);
      1: rd_check(RegCntShots);
      2: wr(RegIrqEnable, $urandom_range('h3F));
      default: wr(RegSeqAddr, 1 << 16 | $urandom_range(15));
    endcase
  end
  axi_skew = 0;
  command(CmdDisarm);
  wait_idle();
  axi_delay_percent = 0;
  check_registers();
  if (trig_seen < 4) fail($sformatf("%0d shots under register traffic", trig_seen));
endtask

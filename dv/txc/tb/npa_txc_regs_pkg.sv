// Register map of the coded transmit beamformer as the testbench writes it.
`timescale 1ns / 1ps
package npa_txc_regs_pkg;

  localparam int RespOkay = 0;
  localparam int RespSlverr = 2;

  // CONTROL AND STATUS
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegParam0 = 'h004;
  localparam int unsigned RegParam1 = 'h008;
  localparam int unsigned RegParam2 = 'h00C;
  localparam int unsigned RegCtrl = 'h010;
  localparam int unsigned RegCmd = 'h014;
  localparam int unsigned RegStatus = 'h018;
  localparam int unsigned RegErr = 'h01C;
  localparam int unsigned RegIrqStatus = 'h020;
  localparam int unsigned RegIrqEnable = 'h024;
  localparam int unsigned RegCntShots = 'h040;
  localparam int unsigned RegCntOverrun = 'h044;
  localparam int unsigned RegCntSweeps = 'h048;
  localparam int unsigned RegCntSkipped = 'h04C;
  localparam int unsigned RegCntClipped = 'h050;
  localparam int unsigned RegSweepNext = 'h080;
  localparam int unsigned RegSweepActive = 'h084;

  // SHADOWED SETTINGS
  localparam int unsigned RegPrfPeriod = 'h100;
  localparam int unsigned RegAlign = 'h104;
  localparam int unsigned RegEnLead = 'h108;
  localparam int unsigned RegEnTail = 'h10C;
  localparam int unsigned RegWdog = 'h110;
  localparam int unsigned RegDesc = 'h140;

  // MEMORY PORTS
  localparam int unsigned RegLawAddr = 'h200;
  localparam int unsigned RegLawData = 'h204;
  localparam int unsigned RegSeqAddr = 'h208;
  localparam int unsigned RegSeqData = 'h20C;
  localparam int unsigned RegWaveAddr = 'h210;
  localparam int unsigned RegWaveData = 'h214;

  localparam int unsigned CtrlTrigExt = 'h1;
  localparam int unsigned CtrlContinuous = 'h2;
  localparam int unsigned CmdArm = 'h1;
  localparam int unsigned CmdDisarm = 'h2;
  localparam int unsigned CmdAbort = 'h4;
  localparam int unsigned CmdCommit = 'h8;
  localparam int unsigned CmdSwap = 'h10;
  localparam int unsigned StatusArmed = 'h1;
  localparam int unsigned StatusBusy = 'h2;
  localparam int unsigned StatusNextReady = 'h4;
  localparam int unsigned StatusHeld = 'h8;
  localparam int unsigned StatusPhase = 'h300;
  localparam int unsigned ErrStrobe = 'h1;
  localparam int unsigned ErrWdog = 'h2;
  localparam int unsigned ErrWave = 'h4;
  localparam int unsigned ErrCommitRefused = 'h8;
  localparam int unsigned ErrSwapRefused = 'h10;
  localparam int unsigned ErrBank = 'h20;
  localparam int unsigned ErrClip = 'h40;
  localparam int unsigned ErrArmRefused = 'h80;
  localparam int unsigned IrqSweepEnd = 'h1;
  localparam int unsigned IrqError = 'h2;
  localparam int unsigned IrqOverrun = 'h4;
  localparam int unsigned IrqCommit = 'h8;
  localparam int unsigned IrqSwap = 'h10;
  localparam int unsigned IrqAbortEnd = 'h20;
  localparam int unsigned BankA = 1;
  localparam int unsigned BankB = 2;
  localparam int unsigned WaveBroadcast = 32'h8000_0000;

  function automatic int unsigned sweep_word(int table_sel, int banks, int seq_len);
    return (table_sel & 1) | (banks & 3) << 1 | (seq_len & 'h3FF) << 16;
  endfunction

  function automatic int unsigned law_word(int delay16, int weight, int wave);
    return (delay16 & 'hFFFF) | (weight & 'h7FF) << 16 | (wave & 'hF) << 27;
  endfunction

endpackage

// Register selects shared by the register file and its blocks.
package npa_regs_pkg;

  localparam int unsigned RegIdxW = 7;  // word index within a register array
  localparam int unsigned ErrBits = 9;
  localparam int unsigned IrqBits = 8;
  localparam int unsigned NumCnt = 7;

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelParam0,
    SelParam1,
    SelParam2,
    SelCtrl,
    SelCmd,
    SelStatus,
    SelErr,
    SelIrqStatus,
    SelIrqEnable,
    SelOvrCh,
    SelCnt,
    SelPrf,
    SelWdog,
    SelSweepNext,
    SelSweepActive,
    SelStartDelay,
    SelRecLen,
    SelDecim,
    SelMode,
    SelDcShift,
    SelNormShift,
    SelPulseWidth,
    SelFitSpan,
    SelFirA,
    SelFirB,
    SelHilbert,
    SelTcgPos,
    SelTcgSlope,
    SelGainTrim,
    SelMem
  } reg_sel_e;

  // Counter order in the map, 0x040 upwards
  typedef enum logic [2:0] {
    CntOverrun  = 3'd0,
    CntTrunc    = 3'd1,
    CntLost     = 3'd2,
    CntGateDrop = 3'd3,
    CntShots    = 3'd4,
    CntSweeps   = 3'd5,
    CntSkipped  = 3'd6
  } cnt_e;

  function automatic logic is_setting(input reg_sel_e sel);
    return sel inside {SelStartDelay, SelRecLen, SelDecim, SelMode, SelDcShift, SelNormShift,
                       SelPulseWidth, SelFitSpan, SelFirA, SelFirB, SelHilbert, SelTcgPos,
                       SelTcgSlope, SelGainTrim};
  endfunction

endpackage

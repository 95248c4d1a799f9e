// Shared constants, types and register map of the TFM engine.
package npa_tfm_pkg;

  // BUILD LIMITS
  localparam int unsigned MaxNch = 128;
  localparam int unsigned ElemW = 7;  // element index
  localparam int unsigned CountW = 8;  // transmit count, 0 to 128

  // ANALYTIC SAMPLES
  localparam int unsigned SampleW = 16;  // processed channel sample, I and Q
  localparam int unsigned HilCoefs = 16;  // q_1, q_3 .. q_31
  localparam int unsigned HilCoefW = 16;  // LSB 2^-15
  localparam int unsigned HilDelay = 31;  // H, samples
  localparam int unsigned RowSamples = 4;
  localparam int unsigned IqW = 2 * SampleW;
  localparam int unsigned RowW = RowSamples * IqW;  // one A-scan RAM row

  // GRID AND DELAYS
  // Coordinates are one-way samples with ten fraction bits.
  localparam int unsigned CoordFracW = 10;
  localparam int unsigned XOffW = 24;  // signed
  localparam int unsigned Z0W = 23;
  localparam int unsigned StepW = 16;  // DX and DZ
  localparam int unsigned ApertureW = 12;
  localparam int unsigned T0W = 24;  // signed
  localparam int unsigned StartW = 16;
  localparam int unsigned LengthW = 13;
  localparam int unsigned NxW = 9;
  localparam int unsigned NzW = 13;
  localparam int unsigned LatticeW = 27;  // signed X of any lattice entry
  localparam int unsigned DepthW = 29;  // Z of any row
  localparam int unsigned RadicandW = 60;  // X^2 + Z^2 with 20 fraction bits
  localparam int unsigned DelayW = RadicandW / 2;  // T, one way, 10 fraction bits
  localparam int unsigned PosW = 32;  // signed read position p, 10 fraction bits
  localparam int unsigned PhaseW = 4;  // 1/16 sample
  localparam int unsigned SampleIdxW = PosW - CoordFracW;  // k, signed

  // SUM AND IMAGE
  localparam int unsigned WeightW = 10;
  localparam int unsigned GainW = 16;  // gain trim, 14 fraction bits
  localparam int unsigned InterpW = 21;  // (16 - f) a_k + f a_k+1
  localparam int unsigned LaneW = 17;  // weighted lane term
  localparam int unsigned OutShiftW = 5;
  localparam int unsigned PixelW = 16;
  localparam int unsigned BeatPixels = 4;
  localparam int unsigned OutFifoDepth = 512;

  // TIMING NUMBERS
  localparam int unsigned TSetup = 64;
  localparam int unsigned TxLat = 2;  // fire strobe cycle to the first fire cycle
  localparam int unsigned TrigOutCycles = 16;
  localparam int unsigned CapRdLat = 2;  // window read request to window data
  localparam int unsigned WdogReset = 4096;

  // STREAMS AND BUS
  localparam int unsigned AxiAw = 12;
  localparam int unsigned AxiDw = 32;
  localparam int unsigned AxisDw = 64;
  localparam int unsigned TuserW = 4;

  typedef struct packed {
    logic truncated;
    logic overrange;
    logic row_start;
    logic frame_start;
  } tuser_t;

  function automatic int unsigned acc_width(input int unsigned nch);
    return SampleW + 2 * $clog2(nch);
  endfunction

  function automatic int unsigned tree_width(input int unsigned nch);
    return LaneW + $clog2(nch);
  endfunction

  // REGISTER MAP
  localparam logic [31:0] IdWord = 32'h4E50_5401;

  typedef enum logic [AxiAw-1:0] {
    RegId         = 12'h000,
    RegParam0     = 12'h004,
    RegParam1     = 12'h008,
    RegParam2     = 12'h00C,
    RegCtrl       = 12'h010,
    RegCmd        = 12'h014,
    RegStatus     = 12'h018,
    RegErr        = 12'h01C,
    RegIrqStatus  = 12'h020,
    RegIrqEnable  = 12'h024,
    RegOvrCh0     = 12'h030,
    RegOvrCh1     = 12'h034,
    RegOvrCh2     = 12'h038,
    RegOvrCh3     = 12'h03C,
    RegCntFrames  = 12'h040,
    RegCntShots   = 12'h044,
    RegCntOverrun = 12'h048,
    RegCntDropped = 12'h04C,
    RegWdog       = 12'h064,
    RegTxList     = 12'h100,
    RegStart      = 12'h104,
    RegLength     = 12'h108,
    RegT0         = 12'h10C,
    RegGridNx     = 12'h110,
    RegGridNz     = 12'h114,
    RegPitchM     = 12'h118,
    RegXOff       = 12'h11C,
    RegZ0         = 12'h120,
    RegDx         = 12'h124,
    RegDz         = 12'h128,
    RegAperture   = 12'h12C,
    RegOutShift   = 12'h130,
    RegFireWidth  = 12'h134,
    RegShotPeriod = 12'h138,
    RegDcShift    = 12'h13C
  } reg_addr_e;

  // Tables, one word per entry
  localparam logic [AxiAw-1:0] TabRxWeight = 12'h400;
  localparam logic [AxiAw-1:0] TabTxWeight = 12'h600;
  localparam logic [AxiAw-1:0] TabGainTrim = 12'h800;
  localparam logic [AxiAw-1:0] TabHilbert = 12'hA00;

  // Bits of CTRL, CMD, ERR and IRQ_STATUS
  localparam int unsigned CtrlTrigExt = 0;
  localparam int unsigned CtrlContinuous = 1;
  localparam int unsigned CtrlTrigOutEn = 2;

  localparam int unsigned CmdArm = 0;
  localparam int unsigned CmdDisarm = 1;
  localparam int unsigned CmdAbort = 2;
  localparam int unsigned CmdCommit = 3;

  localparam int unsigned ErrBits = 5;
  localparam int unsigned ErrStrobe = 0;
  localparam int unsigned ErrOverrange = 1;
  localparam int unsigned ErrWdog = 2;
  localparam int unsigned ErrCommitRefused = 3;
  localparam int unsigned ErrArmRefused = 4;

  localparam int unsigned IrqBits = 6;
  localparam int unsigned IrqFrameEnd = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqOverrun = 2;
  localparam int unsigned IrqDrop = 3;
  localparam int unsigned IrqCommit = 4;
  localparam int unsigned IrqAbortEnd = 5;

  typedef enum logic [1:0] {
    PhaseIdle    = 2'd0,
    PhaseSetup   = 2'd1,  // setup and the wait for the fire strobe
    PhaseCapture = 2'd2,
    PhaseProcess = 2'd3
  } phase_e;

  // ACTIVE FRAME SETTINGS
  // Tables travel beside this struct as arrays of their own.
  typedef struct packed {
    logic [ElemW-1:0]            tx_first;
    logic [CountW-1:0]           tx_count;
    logic [CountW-1:0]           tx_stride;
    logic [StartW-1:0]           start;
    logic [LengthW-1:0]          length;
    logic signed [T0W-1:0]       t0;
    logic [NxW-1:0]              nx;
    logic [NzW-1:0]              nz;
    logic [2:0]                  pitch_m;
    logic signed [XOffW-1:0]     x_off;
    logic [Z0W-1:0]              z0;
    logic [StepW-1:0]            dx;
    logic [StepW-1:0]            dz;
    logic [ApertureW-1:0]        aperture;
    logic [OutShiftW-1:0]        out_shift;
    logic [7:0]                  fire_width;
    logic [31:0]                 shot_period;
    logic [3:0]                  dc_shift;
  } cfg_t;

  // SHOT DESCRIPTOR
  // Set by the sequencer at the start of processing and held until the shot ends.
  typedef struct packed {
    logic [ElemW-1:0] element;  // transmit element
    logic             first;  // first transmit of the frame, writes the image
    logic             last;  // last transmit, hands pixels to the output
  } shot_t;

  // PIXEL TAG
  // Travels with every pixel from issue to the output stage.
  typedef struct packed {
    logic first;  // first transmit
    logic last;  // last transmit
    logic row_start;  // column 0
    logic grid_start;  // row 0, column 0
    logic grid_end;  // last pixel of the grid
  } pixel_tag_t;

endpackage

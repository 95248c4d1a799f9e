// Shared constants, types and register map of the coded transmit beamformer.
package npa_txc_pkg;

  // LAW ENTRY AND WAVEFORM FIELDS
  localparam int unsigned TxcDelayW = 16;  // 12 integer . 4 fraction bits, in clock cycles
  localparam int unsigned TxcDelayFracW = 4;
  localparam int unsigned TxcWeightW = 11;  // signed, -1023..+1023
  localparam int unsigned TxcWaveIdxW = 4;
  localparam int unsigned TxcRowW = 10;  // waveform row address, up to 4096/4 rows
  localparam int unsigned TxcLenW = 13;  // waveform length 1..4096
  localparam int unsigned TxcEnW = 6;  // EN_LEAD and EN_TAIL, 0..63
  localparam int unsigned TxcRowSamples = 4;

  // TIMING NUMBERS
  localparam int unsigned TxcTTx = 12;  // fire cycle F to word 0 of a zero-delay element
  localparam int unsigned TxcTSetup = 4;  // accepted trigger to the first possible fire
  localparam int unsigned TxcFetchExtra = 11;  // T_FETCH = NCH/4 + 11, issue to next-shot ready
  localparam int unsigned TxcTEnd = 1;  // last enable cycle to the end of a shot
  localparam int unsigned TxcWdogReset = 4096;

  // ROUNDING
  // Coefficients carry 14 and weights 10 fraction bits.
  localparam int unsigned TxcCoefFracW = 14;
  localparam int unsigned TxcWeightFracW = 10;
  localparam int unsigned TxcProductShift = TxcCoefFracW + TxcWeightFracW;

  typedef struct packed {
    logic [TxcWaveIdxW-1:0]       wave;
    logic signed [TxcWeightW-1:0] weight;
    logic [TxcDelayW-1:0]         delay;
  } txc_law_entry_t;  // also one 32-bit word of LAW_DATA, bit 31 zero

  typedef struct packed {
    logic [TxcRowW-1:0] start_row;
    logic [TxcLenW-1:0] length;
  } txc_desc_t;

  typedef struct packed {
    logic [TxcDelayW-1:0]         delay;
    logic signed [TxcWeightW-1:0] weight;
    txc_desc_t                    desc;
  } txc_load_t;  // one element's resolved next-shot entry

  // BUS
  localparam int unsigned AxiAw = 12;
  localparam int unsigned AxiDw = 32;

  // REGISTER MAP
  localparam logic [31:0] TxcIdWord = 32'h4E50_5458;

  typedef enum logic [AxiAw-1:0] {
    TxcRegId          = 12'h000,
    TxcRegParam0      = 12'h004,
    TxcRegParam1      = 12'h008,
    TxcRegParam2      = 12'h00C,
    TxcRegCtrl        = 12'h010,
    TxcRegCmd         = 12'h014,
    TxcRegStatus      = 12'h018,
    TxcRegErr         = 12'h01C,
    TxcRegIrqStatus   = 12'h020,
    TxcRegIrqEnable   = 12'h024,
    TxcRegCntShots    = 12'h040,
    TxcRegCntOverrun  = 12'h044,
    TxcRegCntSweeps   = 12'h048,
    TxcRegCntSkipped  = 12'h04C,
    TxcRegCntClipped  = 12'h050,
    TxcRegSweepNext   = 12'h080,
    TxcRegSweepActive = 12'h084,
    TxcRegPrfPeriod   = 12'h100,
    TxcRegAlign       = 12'h104,
    TxcRegEnLead      = 12'h108,
    TxcRegEnTail      = 12'h10C,
    TxcRegWdog        = 12'h110,
    TxcRegLawAddr     = 12'h200,
    TxcRegLawData     = 12'h204,
    TxcRegSeqAddr     = 12'h208,
    TxcRegSeqData     = 12'h20C,
    TxcRegWaveAddr    = 12'h210,
    TxcRegWaveData    = 12'h214
  } txc_reg_addr_e;

  // Descriptors, one word each
  localparam logic [AxiAw-1:0] TxcTabDesc = 12'h140;
  localparam int unsigned TxcMaxWave = 16;

  // Bits of CTRL and CMD
  localparam int unsigned TxcCtrlTrigExt = 0;
  localparam int unsigned TxcCtrlContinuous = 1;

  localparam int unsigned TxcCmdArm = 0;
  localparam int unsigned TxcCmdDisarm = 1;
  localparam int unsigned TxcCmdAbort = 2;
  localparam int unsigned TxcCmdCommit = 3;
  localparam int unsigned TxcCmdSwap = 4;

  // Bits of STATUS
  localparam int unsigned TxcStArmed = 0;
  localparam int unsigned TxcStBusy = 1;
  localparam int unsigned TxcStNextReady = 2;
  localparam int unsigned TxcStHeld = 3;
  localparam int unsigned TxcStCommitPending = 4;
  localparam int unsigned TxcStSwapPending = 5;
  localparam int unsigned TxcStPhaseLsb = 8;  // two bits
  localparam int unsigned TxcStPosLsb = 16;  // nine bits

  // Bits of ERR
  localparam int unsigned TxcErrBits = 8;
  localparam int unsigned TxcErrStrobe = 0;
  localparam int unsigned TxcErrWdog = 1;
  localparam int unsigned TxcErrWave = 2;
  localparam int unsigned TxcErrCommitRefused = 3;
  localparam int unsigned TxcErrSwapRefused = 4;
  localparam int unsigned TxcErrBank = 5;
  localparam int unsigned TxcErrClip = 6;
  localparam int unsigned TxcErrArmRefused = 7;

  // Bits of IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned TxcIrqBits = 6;
  localparam int unsigned TxcIrqSweepEnd = 0;
  localparam int unsigned TxcIrqError = 1;
  localparam int unsigned TxcIrqOverrun = 2;
  localparam int unsigned TxcIrqCommit = 3;
  localparam int unsigned TxcIrqSwap = 4;
  localparam int unsigned TxcIrqAbortEnd = 5;

  // Fields of SWEEP_NEXT and SWEEP_ACTIVE
  localparam int unsigned TxcSeqLenW = 10;  // 1..2 NLAW
  localparam int unsigned TxcSeqPosW = 9;

  typedef struct packed {
    logic [TxcSeqLenW-1:0] seq_len;    // bits 25:16
    logic [1:0]            banks;      // bits 2:1, bank A bit 0, bank B bit 1
    logic                  table_sel;  // bit 0
  } txc_sweep_t;

  localparam int unsigned TxcSweepTableBit = 0;
  localparam int unsigned TxcSweepBanksLsb = 1;
  localparam int unsigned TxcSweepLenLsb = 16;

  // Fields of LAW_ADDR, SEQ_ADDR, SEQ_DATA, WAVE_ADDR and DESC
  localparam int unsigned TxcLawAddrElemLsb = 0;  // seven bits
  localparam int unsigned TxcLawAddrLawLsb = 8;  // eight bits
  localparam int unsigned TxcSeqAddrTableBit = 16;
  localparam int unsigned TxcSeqDataSelLsb = 8;
  localparam int unsigned TxcWaveAddrElemLsb = 16;  // seven bits
  localparam int unsigned TxcWaveAddrBcastBit = 31;
  localparam int unsigned TxcWaveWordW = 11;
  localparam int unsigned TxcDescRowLsb = 16;

  typedef enum logic [1:0] {
    TxcPhaseIdle  = 2'd0,
    TxcPhaseSetup = 2'd1,
    TxcPhaseWait  = 2'd2,  // waiting for the fire strobe
    TxcPhasePlay  = 2'd3
  } txc_phase_e;

  // ACTIVE SHOT SETTINGS
  typedef struct packed {
    logic [31:0]       prf_period;
    logic              align;
    logic [TxcEnW-1:0] en_lead;
    logic [TxcEnW-1:0] en_tail;
    logic [31:0]       wdog;
  } txc_cfg_t;

endpackage

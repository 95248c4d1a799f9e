// Shared constants, types and register map of the beamformer.
package npa_pkg;

  // BUILD LIMITS
  localparam int unsigned MaxNch = 128;
  localparam int unsigned MaxNbeam = 8;
  localparam int unsigned LawW = 8;  // global law number, bank is the top used bit
  localparam int unsigned BeamW = 3;
  localparam int unsigned KnotN = 8;
  localparam int unsigned KnotIdxW = 3;

  // DATAPATH WIDTHS
  localparam int unsigned SampleW = 16;  // processed channel sample
  localparam int unsigned PhaseW = 4;  // 1/16 sample
  localparam int unsigned ApodW = 10;
  localparam int unsigned TaperW = 11;  // 0..1024
  localparam int unsigned WeightW = 10;
  localparam int unsigned InterpW = 19;  // lane interpolator output, 2 fraction bits
  localparam int unsigned ProdW = 29;  // lane product, 12 fraction bits
  localparam int unsigned TreeW = 36;  // adder tree sum
  localparam int unsigned BeamFracW = 6;
  localparam int unsigned BeamSampleW = 22;  // 16 integer and 6 fraction bits
  localparam int unsigned EnvW = 22;
  localparam int unsigned GainW = 20;  // applied TCG gain, 12 fraction bits
  localparam int unsigned NIdxW = 16;  // signed record sample index
  localparam int unsigned Pos16W = 20;  // position in 1/16 sample
  localparam int unsigned WallW = 16;  // wall sample counter, modulo 2^16

  // TIMING NUMBERS
  localparam int unsigned DMin = 8;  // D_MIN
  localparam int unsigned DlyGuard = 32;  // G
  localparam int unsigned TSetup = 64;
  localparam int unsigned TxWindow = 4096;
  localparam int unsigned TrigOutCycles = 16;
  localparam int unsigned LawRdLat = 2;  // law memory and sequence table read latency in cycles
  localparam int unsigned TxLat = 2;  // fire strobe cycle to the first cycle of a zero-delay pulse
  localparam int unsigned ChanRdLat = 2;  // delay RAM window latency in cycles
  localparam int unsigned RecLenMin = 64;
  localparam int unsigned RecLenMax = 16384;

  // ECHO PROCESSING
  localparam int unsigned FirTaps = 64;
  localparam int unsigned FirHalf = 32;
  localparam int unsigned CoefW = 16;
  localparam int unsigned WsumW = ApodW + 7;  // weight sum of up to 128 lanes
  localparam int unsigned TcgPoints = 16;
  localparam int unsigned Ngate = 4;
  localparam int unsigned Nmax = 4;
  localparam int unsigned OutFifoDepth = 2048;
  localparam int unsigned GateFifoDepth = 256;
  localparam int unsigned GateBeats = 8;

  // HILBERT LENGTH AND ROLL
  // The Hilbert FIR keeps a constant length in time, so its coefficient count,
  // the roll R and START_MIN follow CLK_PER_SAMPLE.
  function automatic int unsigned hil_coefs(input int unsigned cps);
    int unsigned count = 1;
    while (count * cps < 64) count = count * 2;
    return count;
  endfunction

  function automatic int unsigned hil_delay(input int unsigned cps);
    return 2 * hil_coefs(cps) - 1;
  endfunction

  function automatic int unsigned roll(input int unsigned cps);
    return FirHalf + hil_delay(cps);
  endfunction

  // TRANSMIT SHOT ROWS
  // Shortest fire to fire spacing in cycles with strobes at least cps apart: the last strobe
  // of a shot with S = R and L = 64 comes (2R + 64 + D_MIN - 1) cps after its fire, the next
  // trigger nbeam cycles later, and its fire T_SETUP + 1 after that. An arm after an aborted
  // shot waits for the shot's window to close, so an abort does not bring fires closer.
  function automatic int unsigned fire_gap_min(input int unsigned cps, input int unsigned nbeam);
    return TSetup + 1 + nbeam + (2 * roll(cps) + RecLenMin + DMin - 1) * cps;
  endfunction

  // A shot row is busy for TX_WINDOW - 1 cycles after the fire strobe, because the pulse
  // of index 0 comes straight from the next-shot row. Both shots see the same T_TX.
  function automatic int unsigned tx_rows(input int unsigned cps, input int unsigned nbeam);
    int unsigned gap = fire_gap_min(cps, nbeam);
    return (TxWindow - 1 + gap - 1) / gap;
  endfunction

  // STREAMS AND BUS
  localparam int unsigned AxiAw = 23;
  localparam int unsigned AxiDw = 32;
  localparam int unsigned AxisDw = 64;
  localparam int unsigned TuserW = 16;

  // LAW MEMORY FORMATS
  typedef struct packed {
    logic signed [24:0] slope_inc;  // LSB 2^-31 sample per sample^2
    logic signed [20:0] slope;      // LSB 2^-19 sample per sample
    logic [17:0]        delay;      // LSB 2^-6 sample
  } knot_t;

  typedef struct packed {
    logic [5:0]  rsvd_hi;
    logic [9:0]  apod;
    logic [2:0]  rsvd_lo;
    logic        tx_en;
    logic [11:0] tx_delay;  // cycles from the fire strobe
  } txap_t;

  typedef struct packed {
    logic        follow;
    logic        enable;
    logic [15:0] threshold;
    logic [15:0] length;
    logic [15:0] start;
  } gate_cfg_t;

  typedef struct packed {
    logic               normalize;     // aperture gain at the head of the echo processing
    logic signed [16:0] growth_start;  // n_g, record samples
    logic               enable;
    logic [2:0]         taper_log2;    // taper width 2^t elements
    logic [11:0]        half_max;      // 1/16 element
    logic [19:0]        growth;        // 2^-16 of 1/16 element per sample
    logic [11:0]        half_start;    // 1/16 element
    logic [11:0]        center;        // 1/16 element
  } aperture_t;

  typedef struct packed {
    gate_cfg_t [Ngate-1:0]  gate;
    aperture_t              aperture;
    logic [KnotN-1:0][15:0] knot_pos;
  } law_header_t;

  localparam int unsigned HeaderWords = 16;
  localparam int unsigned HeaderW = HeaderWords * 32;

  function automatic law_header_t decode_header(input logic [HeaderW-1:0] raw);
    law_header_t h;
    for (int k = 0; k < KnotN; k++) begin
      h.knot_pos[k] = raw[16*k+:16];
    end
    h.aperture.center       = raw[4*32+0+:12];
    h.aperture.half_start   = raw[4*32+16+:12];
    h.aperture.taper_log2   = raw[4*32+28+:3];
    h.aperture.enable       = raw[4*32+31];
    h.aperture.growth       = raw[5*32+0+:20];
    h.aperture.half_max     = raw[6*32+0+:12];
    h.aperture.growth_start = raw[7*32+0+:17];
    h.aperture.normalize    = raw[7*32+31];
    for (int g = 0; g < Ngate; g++) begin
      h.gate[g].start     = raw[(8+2*g)*32+0+:16];
      h.gate[g].length    = raw[(8+2*g)*32+16+:16];
      h.gate[g].threshold = raw[(9+2*g)*32+0+:16];
      h.gate[g].enable    = raw[(9+2*g)*32+16];
      h.gate[g].follow    = (g != 0) && raw[(9+2*g)*32+17];
    end
    return h;
  endfunction

  // SETTINGS AND SWEEP CONFIGURATION
  typedef struct packed {
    logic [15:0] start_delay;
    logic [14:0] rec_len;
    logic [4:0]  decim;
    logic        env_mode;
    logic [3:0]  dc_shift;
    logic [2:0]  norm_shift;
    logic [7:0]  pulse_width;
    logic [1:0]  fit_span_log2;  // peak fit through c-k, c, c+k with k = 2^fit_span_log2
  } settings_t;

  typedef struct packed {
    logic [15:0] pos;
    logic [15:0] gain;  // LSB 2^-8
    logic signed [31:0] slope;  // LSB 2^-24 per sample
  } tcg_point_t;

  typedef struct packed {
    logic [8:0] seq_len;
    logic [1:0] banks;      // bit 0 bank A, bit 1 bank B
    logic       table_sel;
  } sweep_cfg_t;

  typedef struct packed {
    logic [LawW-1:0] rx_law;
    logic [LawW-1:0] tx_law;
  } seq_entry_t;

  // PIPELINE TAG
  typedef enum logic [1:0] {
    SlotData     = 2'd0,
    SlotAbort    = 2'd1,
    SlotSweepEnd = 2'd2
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e              kind;
    logic [BeamW-1:0]        beam;
    logic signed [NIdxW-1:0] n;      // record sample index, -R .. L+R-1
    logic                    first;  // n == -R
    logic                    last;   // n == L+R-1
    logic                    ovr;    // overrange in the shot, on the last slot only
    logic                    clamp;  // delay clamped in this record, on the last slot only
    logic                    norm;   // aperture gain of this beam's law, set by dgen
  } slot_tag_t;

  // RECORD DESCRIPTOR
  typedef struct packed {
    logic [MaxNbeam-1:0][LawW-1:0]       law;
    gate_cfg_t [MaxNbeam-1:0][Ngate-1:0] gate;
    logic [15:0]                         entry;       // sweep position of the shot
    logic                                sweep_last;  // last entry of the sweep
  } rec_desc_t;

  // SEQUENCER STATES
  typedef enum logic [2:0] {
    SeqIdle    = 3'd0,
    SeqSetup   = 3'd1,
    SeqWait    = 3'd2,
    SeqAcquire = 3'd3,
    SeqHold    = 3'd4
  } seq_state_e;

  // STREAM USER FIELD
  typedef struct packed {
    logic [2:0]       rsvd;
    logic [BeamW-1:0] beam;
    logic             trunc;
    logic             start;
    logic [LawW-1:0]  law;
  } tuser_t;

  // REGISTER MAP (byte offsets)
  localparam logic [AxiAw-1:0] RegId = 23'h00_0000;
  localparam logic [AxiAw-1:0] RegParam0 = 23'h00_0004;
  localparam logic [AxiAw-1:0] RegParam1 = 23'h00_0008;
  localparam logic [AxiAw-1:0] RegParam2 = 23'h00_000C;
  localparam logic [AxiAw-1:0] RegCtrl = 23'h00_0010;
  localparam logic [AxiAw-1:0] RegCmd = 23'h00_0014;
  localparam logic [AxiAw-1:0] RegStatus = 23'h00_0018;
  localparam logic [AxiAw-1:0] RegErr = 23'h00_001C;
  localparam logic [AxiAw-1:0] RegIrqStatus = 23'h00_0020;
  localparam logic [AxiAw-1:0] RegIrqEnable = 23'h00_0024;
  localparam logic [AxiAw-1:0] RegOvrCh0 = 23'h00_0030;  // four words, 32 channels each
  localparam logic [AxiAw-1:0] RegCntOverrun = 23'h00_0040;
  localparam logic [AxiAw-1:0] RegCntTrunc = 23'h00_0044;
  localparam logic [AxiAw-1:0] RegCntLost = 23'h00_0048;
  localparam logic [AxiAw-1:0] RegCntGateDrop = 23'h00_004C;
  localparam logic [AxiAw-1:0] RegCntShots = 23'h00_0050;
  localparam logic [AxiAw-1:0] RegCntSweeps = 23'h00_0054;
  localparam logic [AxiAw-1:0] RegCntSkipped = 23'h00_0058;
  localparam logic [AxiAw-1:0] RegPrfPeriod = 23'h00_0060;
  localparam logic [AxiAw-1:0] RegWdog = 23'h00_0064;
  localparam logic [AxiAw-1:0] RegSweepNext = 23'h00_0080;
  localparam logic [AxiAw-1:0] RegSweepActive = 23'h00_0084;
  localparam logic [AxiAw-1:0] RegStartDelay = 23'h00_0100;
  localparam logic [AxiAw-1:0] RegRecLen = 23'h00_0104;
  localparam logic [AxiAw-1:0] RegDecim = 23'h00_0108;
  localparam logic [AxiAw-1:0] RegMode = 23'h00_010C;
  localparam logic [AxiAw-1:0] RegDcShift = 23'h00_0110;
  localparam logic [AxiAw-1:0] RegNormShift = 23'h00_0114;
  localparam logic [AxiAw-1:0] RegPulseWidth = 23'h00_0118;
  localparam logic [AxiAw-1:0] RegFitSpan = 23'h00_011C;
  localparam logic [AxiAw-1:0] RegFirA = 23'h00_1000;  // 32 words
  localparam logic [AxiAw-1:0] RegFirB = 23'h00_1080;  // 32 words
  localparam logic [AxiAw-1:0] RegHilbert = 23'h00_1100;  // hil_coefs(CLK_PER_SAMPLE) words, at most 32
  localparam logic [AxiAw-1:0] RegTcg = 23'h00_1200;  // 16 points of two words
  localparam logic [AxiAw-1:0] RegGainTrim = 23'h00_1400;  // one word per channel
  localparam logic [AxiAw-1:0] RegSeqTable0 = 23'h00_2000;  // 256 words
  localparam logic [AxiAw-1:0] RegSeqTable1 = 23'h00_2400;  // 256 words
  localparam logic [AxiAw-1:0] RegLawBase = 23'h40_0000;  // law << 14
  localparam int unsigned LawWindowShift = 14;
  localparam logic [13:0] LawKnotOffset = 14'h0000;  // (knot * 128 + lane) * 8
  localparam logic [13:0] LawTxapOffset = 14'h2000;  // lane * 4
  localparam logic [13:0] LawHdrOffset = 14'h2200;  // 16 words

  localparam logic [31:0] IdValue = 32'h4E50_4101;

  // ERR bits
  localparam int unsigned ErrStrobe = 0;
  localparam int unsigned ErrClamp = 1;
  localparam int unsigned ErrTxCut = 2;
  localparam int unsigned ErrSkipBank = 3;
  localparam int unsigned ErrSkipSplit = 4;
  localparam int unsigned ErrArmRefused = 5;
  localparam int unsigned ErrWdog = 6;
  localparam int unsigned ErrStartClamp = 7;
  localparam int unsigned ErrOverrange = 8;

  // IRQ bits
  localparam int unsigned IrqSweepEnd = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqOverrun = 2;
  localparam int unsigned IrqTrunc = 3;
  localparam int unsigned IrqGateDrop = 4;
  localparam int unsigned IrqSwap = 5;
  localparam int unsigned IrqCommit = 6;
  localparam int unsigned IrqAbortEnd = 7;

endpackage

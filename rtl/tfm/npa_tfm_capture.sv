// Capture lanes with their shared sample, Hilbert and row-write control.
`include "npa_assert.svh"

module npa_tfm_capture
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH            = 64,
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter int unsigned ADC_W          = 12,
    parameter int unsigned ASCAN_DEPTH    = 2048,

    localparam int unsigned IndexW = $clog2(ASCAN_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // ADC AND SETTINGS
    input logic                                 adc_strobe_i,
    input logic [     NCH-1:0][      ADC_W-1:0] adc_data_i,
    input logic [     NCH-1:0]                  adc_ovr_i,
    input logic [         3:0]                  dc_shift_i,
    input logic [     NCH-1:0][      GainW-1:0] gain_i,
    input logic [HilCoefs-1:0][   HilCoefW-1:0] hilbert_i,
    input logic [  StartW-1:0]                  start_i,
    input logic [ LengthW-1:0]                  length_i,

    // SHOT CONTROL
    input  logic cap_start_i,
    input  logic cap_first_i,
    input  logic cap_abort_i,
    output logic cap_done_o,
    output logic frame_ovr_o,

    // WINDOW READ
    input  logic                          rd_valid_i,
    input  logic [NCH-1:0][   IndexW-1:0] rd_index_i,
    input  logic [NCH-1:0][          1:0] rd_zero_i,
    output logic [NCH-1:0][  2*IqW-1:0]   win_o
);

  localparam int unsigned Mults = (HilCoefs + CLK_PER_SAMPLE - 1) / CLK_PER_SAMPLE;
  localparam int unsigned HilPhaseW = (CLK_PER_SAMPLE > 1) ? $clog2(CLK_PER_SAMPLE) : 1;
  localparam int unsigned Levels = (Mults > 1) ? $clog2(Mults) : 0;
  localparam int unsigned LineLen = 2 * HilDelay + 1;
  localparam int unsigned RelW = StartW + 2;  // strobes from the fire strobe to the last capture

  // Cycles from the processed sample entering the delay line to its analytic sample in the
  // output register of every lane.
  localparam int unsigned HilLat = CLK_PER_SAMPLE + 4 + Levels;

  // The capture decision of a strobe is known one cycle after it, and its analytic sample is
  // in the output register HilLat + 4 cycles after it.
  localparam int unsigned MarkLat = HilLat + 3;

  localparam logic [HilPhaseW-1:0] LastPhase = HilPhaseW'(CLK_PER_SAMPLE - 1);

  // SAMPLE PIPELINE CONTROL
  logic       dc_valid_q;
  logic       mul_valid_q;
  logic       round_valid_q;
  logic       pack_valid_q;
  logic [3:0] dc_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_valid_q    <= 1'b0;
      mul_valid_q   <= 1'b0;
      round_valid_q <= 1'b0;
      pack_valid_q  <= 1'b0;
      dc_shift_q    <= '0;
    end else begin
      dc_valid_q    <= adc_strobe_i;
      mul_valid_q   <= dc_valid_q;
      round_valid_q <= mul_valid_q;
      pack_valid_q  <= round_valid_q;
      if (adc_strobe_i) begin
        dc_shift_q <= dc_shift_i;
      end
    end
  end

  // LINE FILL
  // Bit j is set once tap j of the delay line holds a sample taken since reset.
  logic [LineLen-1:0] fill_q;
  logic [LineLen-1:0] fill_d;

  assign fill_d = pack_valid_q ? {fill_q[LineLen-2:0], 1'b1} : fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_d;
    end
  end

  // HILBERT PHASES
  // Each new sample gets CLK_PER_SAMPLE pre-add phases. A strobe that comes early restarts them,
  // which leaves that sample's Q unspecified but keeps one analytic sample per strobe.
  logic                      pre_run_d;
  logic [     HilPhaseW-1:0] pre_phase_d;
  logic                      pre_run_q;
  logic [     HilPhaseW-1:0] pre_phase_q;
  logic [CLK_PER_SAMPLE-1:0] phase_one_hot_d;
  logic [         Mults-1:0] old_ok_d;

  always_comb begin
    pre_run_d   = pre_run_q;
    pre_phase_d = pre_phase_q;
    if (pack_valid_q) begin
      pre_run_d   = 1'b1;
      pre_phase_d = '0;
    end else if (pre_run_q) begin
      if (pre_phase_q == LastPhase) begin
        pre_run_d = 1'b0;
      end else begin
        pre_phase_d = pre_phase_q + 1'b1;
      end
    end
  end

  // Lanes register the next phase and fill flags as their own copies.
  always_comb begin
    for (int phase = 0; phase < CLK_PER_SAMPLE; phase++) begin
      phase_one_hot_d[phase] = 32'(pre_phase_d) == phase;
    end
    for (int m = 0; m < Mults; m++) begin
      old_ok_d[m] = 1'b0;
      for (int phase = 0; phase < CLK_PER_SAMPLE; phase++) begin
        if (32'(pre_phase_d) == phase && phase * Mults + m < HilCoefs) begin
          old_ok_d[m] = fill_d[HilDelay+1+2*(phase*Mults+m)];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_run_q   <= 1'b0;
      pre_phase_q <= '0;
    end else begin
      pre_run_q   <= pre_run_d;
      pre_phase_q <= pre_phase_d;
    end
  end

  // COEFFICIENT SELECT
  logic [Mults-1:0][HilCoefW-1:0] coef_sel;

  always_comb begin
    for (int m = 0; m < Mults; m++) begin
      coef_sel[m] = '0;
      for (int phase = 0; phase < CLK_PER_SAMPLE; phase++) begin
        if (32'(pre_phase_q) == phase && phase * Mults + m < HilCoefs) begin
          coef_sel[m] = hilbert_i[phase*Mults+m];
        end
      end
    end
  end

  // SAMPLE PIPE
  logic [HilLat-1:0] sample_pipe_q;  // bit i: sample entered the line i + 1 cycles ago

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_pipe_q <= '0;
    end else begin
      sample_pipe_q <= {sample_pipe_q[HilLat-2:0], pack_valid_q};
    end
  end

  logic hil_out_valid;
  logic sample_valid;

  assign hil_out_valid = sample_pipe_q[HilLat-2];
  assign sample_valid  = sample_pipe_q[HilLat-1];

  // CAPTURE BOUNDS
  // START and LENGTH stay fixed from a commit to the end of the frame, so the bounds are
  // registered ahead of the fire strobe.
  logic [RelW-1:0] ovr_last_q;
  logic [RelW-1:0] cap_first_q;
  logic [RelW-1:0] cap_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_last_q  <= '0;
      cap_first_q <= '0;
      cap_last_q  <= '0;
    end else begin
      ovr_last_q  <= RelW'(start_i) + RelW'(length_i) - 1'b1;
      cap_first_q <= RelW'(start_i) + RelW'(HilDelay);
      cap_last_q  <= ovr_last_q + RelW'(HilDelay);
    end
  end

  // STROBE COUNT
  // Strobe W = F + rel, counted from the fire strobe, which comes with cap_start_i.
  logic            count_q;
  logic [RelW-1:0] rel_q;
  logic            rel_valid_q;
  logic            rel_first_q;
  logic            rel_ovr_q;
  logic            rel_in_ovr;
  logic            rel_in_cap;
  logic            rel_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q       <= '0;
      rel_valid_q <= 1'b0;
      rel_first_q <= 1'b0;
      rel_ovr_q   <= 1'b0;
    end else begin
      rel_valid_q <= adc_strobe_i && (cap_start_i || count_q) && !cap_abort_i;
      if (adc_strobe_i) begin
        rel_q       <= cap_start_i ? '0 : rel_q + 1'b1;
        rel_first_q <= cap_start_i && cap_first_i;
        rel_ovr_q   <= |adc_ovr_i;
      end
    end
  end

  assign rel_in_ovr = rel_q >= RelW'(start_i) && rel_q <= ovr_last_q;
  assign rel_in_cap = rel_q >= cap_first_q && rel_q <= cap_last_q;
  assign rel_last   = rel_q == cap_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= 1'b0;
    end else if (cap_start_i && !cap_abort_i) begin
      count_q <= 1'b1;
    end else if (cap_abort_i || (rel_valid_q && rel_last)) begin
      count_q <= 1'b0;
    end
  end

  // FRAME OVERRANGE
  logic frame_ovr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_ovr_q <= 1'b0;
    end else if (rel_valid_q) begin
      frame_ovr_q <= (frame_ovr_q && !rel_first_q) || (rel_ovr_q && rel_in_ovr);
    end
  end

  assign frame_ovr_o = frame_ovr_q;

  // CAPTURE MARKS
  // A mark travels beside the samples and meets its own analytic sample in the output register.
  logic [MarkLat-1:0] mark_q;
  logic [MarkLat-1:0] mark_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q      <= '0;
      mark_last_q <= '0;
    end else if (cap_abort_i) begin
      mark_q      <= '0;
      mark_last_q <= '0;
    end else begin
      mark_q      <= {mark_q[MarkLat-2:0], rel_valid_q && rel_in_cap};
      mark_last_q <= {mark_last_q[MarkLat-2:0], rel_valid_q && rel_last};
    end
  end

  // ROW WRITE
  logic              wr_valid;
  logic              wr_last;
  logic [IndexW-1:0] wr_index_q;
  logic              done_q;

  assign wr_valid = mark_q[MarkLat-1];
  assign wr_last  = mark_last_q[MarkLat-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_index_q <= '0;
      done_q     <= 1'b0;
    end else begin
      done_q <= wr_valid && wr_last && !cap_abort_i;
      if (cap_start_i) begin
        wr_index_q <= '0;
      end else if (wr_valid) begin
        wr_index_q <= wr_index_q + 1'b1;
      end
    end
  end

  assign cap_done_o = done_q;

  // LANES
  for (genvar lane = 0; lane < NCH; lane++) begin : g_lane
    npa_tfm_capture_lane #(
        .CLK_PER_SAMPLE(CLK_PER_SAMPLE),
        .ADC_W         (ADC_W),
        .ASCAN_DEPTH   (ASCAN_DEPTH)
    ) u_lane (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .strobe_i           (adc_strobe_i),
        .adc_i              (adc_data_i[lane]),
        .gain_i             (gain_i[lane]),
        .trim_dc_valid_i    (dc_valid_q),
        .trim_dc_shift_i    (dc_shift_q),
        .trim_mul_valid_i   (mul_valid_q),
        .trim_round_valid_i (round_valid_q),
        .hil_shift_i        (pack_valid_q),
        .hil_next_valid_i   (pre_run_d),
        .hil_next_phase_i   (phase_one_hot_d),
        .hil_next_old_ok_i  (old_ok_d),
        .hil_coef_i         (coef_sel),
        .hil_out_valid_i    (hil_out_valid),
        .wr_valid_i         (wr_valid),
        .wr_slot_i          (wr_index_q[1:0]),
        .wr_bank_i          (wr_index_q[2]),
        .wr_addr_i          (wr_index_q[IndexW-1:3]),
        .rd_valid_i         (rd_valid_i),
        .rd_index_i         (rd_index_i[lane]),
        .rd_zero_i          (rd_zero_i[lane]),
        .win_o              (win_o[lane])
    );
  end

  // WINDOW VALID
  logic [CapRdLat-1:0] win_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= '0;
    end else begin
      win_valid_q <= {win_valid_q[CapRdLat-2:0], rd_valid_i};
    end
  end

  // ASSERTIONS
  logic capturing;

  assign capturing = count_q || rel_valid_q || |mark_q;

  `NPA_ASSERT_INIT(nch_a, NCH >= 1 && NCH <= MaxNch)
  `NPA_ASSERT_INIT(cps_a, CLK_PER_SAMPLE >= 2 && CLK_PER_SAMPLE <= 8)
  `NPA_ASSERT_INIT(adc_w_a, ADC_W >= 10 && ADC_W <= SampleW)
  `NPA_ASSERT_INIT(depth_a,
                   ASCAN_DEPTH >= 512 && ASCAN_DEPTH <= 4096
                   && (ASCAN_DEPTH & (ASCAN_DEPTH - 1)) == 0)
  `NPA_ASSERT_INIT(read_latency_a, CapRdLat == 2)
  `NPA_ASSERT(start_on_strobe_a, cap_start_i |-> adc_strobe_i)
  `NPA_ASSERT(no_read_in_capture_a, !(rd_valid_i && capturing))
  `NPA_ASSERT(bounds_stable_a, count_q |-> $stable(start_i) && $stable(length_i))
  `NPA_ASSERT(mark_has_sample_a, wr_valid |-> sample_valid)
  `NPA_ASSERT(phase_follows_sample_a, pre_run_q && pre_phase_q == '0 |-> $past(pack_valid_q))
  `NPA_ASSERT(length_written_a, done_q |-> 32'(wr_index_q) == 32'(length_i) % ASCAN_DEPTH)
  `NPA_ASSERT(done_on_row_a, wr_valid && wr_last |-> wr_index_q[1:0] == 2'd3)
  `NPA_ASSERT(window_known_a, win_valid_q[CapRdLat-1] |-> !$isunknown(win_o))
  `NPA_ASSERT_KNOWN(done_known_a, cap_done_o)
  `NPA_ASSERT_KNOWN(frame_ovr_known_a, frame_ovr_o)
  `NPA_COVER(capture_done_c, cap_done_o)
  `NPA_COVER(abort_in_capture_c, cap_abort_i && count_q)
  `NPA_COVER(frame_ovr_c, frame_ovr_o)

endmodule

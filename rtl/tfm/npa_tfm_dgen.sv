// Delay generator of the TFM engine: pixel scan, lattice delays and per-lane read positions.
`include "npa_assert.svh"

module npa_tfm_dgen
  import npa_tfm_pkg::*;
  import npa_tfm_dgen_pkg::*;
#(
    parameter  int unsigned NCH         = 64,
    parameter  int unsigned ASCAN_DEPTH = 2048,
    localparam int unsigned IndexW      = $clog2(ASCAN_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // CONTROL
    input cfg_t  cfg_i,
    input logic  cap_start_i,
    input logic  proc_start_i,
    input logic  proc_abort_i,
    input shot_t shot_i,
    input logic  issue_ok_i,
    output logic issue_beat_o,

    // WINDOW READ
    output logic                          rd_valid_o,
    output logic [NCH-1:0][   IndexW-1:0] rd_index_o,
    output logic [NCH-1:0][          1:0] rd_zero_o,

    // TO THE SUM
    output logic                          sum_valid_o,
    output logic [NCH-1:0][   PhaseW-1:0] phase_o,
    output logic [NCH-1:0]                active_o,
    output pixel_tag_t                    tag_o
);

  localparam int unsigned SpanW = $clog2(NCH);  // NCH - 1
  localparam int unsigned SpanProductW = StepW + SpanW;
  localparam int unsigned SetupCycles = setup_cycles(NCH);
  localparam int unsigned SetupCountW = $clog2(SetupCycles + 1);
  localparam int unsigned XminAt = SpanW + 1;
  localparam int unsigned LeadAt = SpanW + 2;
  localparam int unsigned Round2At = SpanW + 3;
  localparam int unsigned StepperAt = SetupCycles - 1;
  localparam int unsigned PrefillW = $clog2(4 * (NCH - 1) + 1);
  localparam int unsigned ElementSelW = $clog2(NCH);
  localparam int unsigned ZLeadW = Z0W + 2;

  // SETTINGS
  logic [1:0] pitch_shift;
  logic [1:0] pitch_shift_q;  // for the bank taps
  logic [PrefillW-1:0] prefill_top;  // M (NCH - 1) - 1
  logic signed [OffsetW-1:0] offset_q;  // T0 - 1024 S + 32

  always_comb begin
    case (cfg_i.pitch_m)
      3'd2:    pitch_shift = 2'd1;
      3'd4:    pitch_shift = 2'd2;
      default: pitch_shift = 2'd0;
    endcase
  end

  assign prefill_top = (PrefillW'(NCH - 1) << pitch_shift) - PrefillW'(1);

  // The +32 rounds P to 1/16 sample with the same adds that form it.
  always_ff @(posedge clk_i) begin
    pitch_shift_q <= pitch_shift;
    offset_q <= OffsetW'(cfg_i.t0) - OffsetW'({cfg_i.start, CoordFracW'(0)}) + OffsetW'(32);
  end

  // SETUP COUNTER
  // Count n is seen in cycle n after cap_start_i. Row 0 loads at count SetupCycles.
  logic                   setup_busy_q;
  logic [SetupCountW-1:0] setup_count_q;
  logic                   load_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_busy_q  <= 1'b0;
      setup_count_q <= '0;
    end else if (cap_start_i) begin
      setup_busy_q  <= 1'b1;
      setup_count_q <= SetupCountW'(1);
    end else if (proc_abort_i || load_first) begin
      setup_busy_q <= 1'b0;
    end else if (setup_busy_q) begin
      setup_count_q <= setup_count_q + SetupCountW'(1);
    end
  end

  assign load_first = setup_busy_q && setup_count_q == SetupCountW'(SetupCycles);

  // START VALUES, FIRST ROUND
  logic [SpanProductW-1:0] span_product;
  logic [     2*StepW-1:0] dx_sq;
  logic [     2*StepW-1:0] dz_sq;
  logic [       2*Z0W-1:0] z0_sq;
  logic [  ZLeadW+StepW-1:0] z_diff_start;
  logic [   Z0W+ApertureW-1:0] gz_start;
  logic [           GdzW-1:0] gz_step;
  logic [          ZLeadW-1:0] z_lead;

  assign z_lead = ZLeadW'({cfg_i.z0, 1'b0}) + ZLeadW'(cfg_i.dz);

  npa_tfm_dgen_mul #(
      .A_W(StepW),
      .B_W(SpanW)
  ) u_mul_span (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cap_start_i),
      .multiplicand_i(cfg_i.dx),
      .multiplier_i  (SpanW'(NCH - 1)),
      .product_o     (span_product)
  );

  npa_tfm_dgen_mul #(
      .A_W(StepW),
      .B_W(StepW)
  ) u_mul_dx_sq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cap_start_i),
      .multiplicand_i(cfg_i.dx),
      .multiplier_i  (cfg_i.dx),
      .product_o     (dx_sq)
  );

  npa_tfm_dgen_mul #(
      .A_W(StepW),
      .B_W(StepW)
  ) u_mul_dz_sq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cap_start_i),
      .multiplicand_i(cfg_i.dz),
      .multiplier_i  (cfg_i.dz),
      .product_o     (dz_sq)
  );

  npa_tfm_dgen_mul #(
      .A_W(Z0W),
      .B_W(Z0W)
  ) u_mul_z0_sq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cap_start_i),
      .multiplicand_i(cfg_i.z0),
      .multiplier_i  (cfg_i.z0),
      .product_o     (z0_sq)
  );

  npa_tfm_dgen_mul #(
      .A_W(ZLeadW),
      .B_W(StepW)
  ) u_mul_z_diff (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cap_start_i),
      .multiplicand_i(z_lead),
      .multiplier_i  (cfg_i.dz),
      .product_o     (z_diff_start)
  );

  npa_tfm_dgen_mul #(
      .A_W(Z0W),
      .B_W(ApertureW)
  ) u_mul_gz (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cap_start_i),
      .multiplicand_i(cfg_i.z0),
      .multiplier_i  (cfg_i.aperture),
      .product_o     (gz_start)
  );

  npa_tfm_dgen_mul #(
      .A_W(StepW),
      .B_W(ApertureW)
  ) u_mul_gz_step (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cap_start_i),
      .multiplicand_i(cfg_i.dz),
      .multiplier_i  (cfg_i.aperture),
      .product_o     (gz_step)
  );

  // FIRST LATTICE ENTRY
  // X of lattice index -M (NCH - 1), then its magnitude and 2 X + DX.
  logic signed [LatticeW-1:0] x_first_q;
  logic        [   XMagW-1:0] x_mag_q;
  logic signed [   LeadW-1:0] x_lead_q;

  always_ff @(posedge clk_i) begin
    if (setup_busy_q && setup_count_q == SetupCountW'(XminAt)) begin
      x_first_q <= LatticeW'(cfg_i.x_off) - (LatticeW'(span_product) << pitch_shift);
    end
    if (setup_busy_q && setup_count_q == SetupCountW'(LeadAt)) begin
      x_mag_q  <= x_first_q[LatticeW-1] ? XMagW'(-x_first_q) : XMagW'(x_first_q);
      x_lead_q <= LeadW'($signed({x_first_q, 1'b0})) + LeadW'(cfg_i.dx);
    end
  end

  // START VALUES, SECOND ROUND
  logic              round2_start;
  logic [  XSqW-1:0] x_sq_start;
  logic [XDiffW-1:0] x_diff_start;

  assign round2_start = setup_busy_q && setup_count_q == SetupCountW'(Round2At);

  npa_tfm_dgen_mul #(
      .A_W(XMagW),
      .B_W(XMagW)
  ) u_mul_x_sq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (round2_start),
      .multiplicand_i(x_mag_q),
      .multiplier_i  (x_mag_q),
      .product_o     (x_sq_start)
  );

  npa_tfm_dgen_mul #(
      .A_W     (LeadW),
      .B_W     (StepW),
      .SIGNED_A(1'b1),
      .P_W     (XDiffW)
  ) u_mul_x_diff (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (round2_start),
      .multiplicand_i(x_lead_q),
      .multiplier_i  (cfg_i.dx),
      .product_o     (x_diff_start)
  );

  // ROW STEPPER
  // Holds Z^2, its difference and G Z of the next row to load.
  logic              load_next;
  logic              load_any;
  logic [   NzW-1:0] next_row_q;
  logic [  ZSqW-1:0] z_sq_next_q;
  logic [ZDiffW-1:0] z_diff_q;
  logic [   GzW-1:0] gz_next_q;

  assign load_any = load_first || load_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_row_q <= '0;
    end else if (setup_busy_q && setup_count_q == SetupCountW'(StepperAt)) begin
      next_row_q <= '0;
    end else if (load_any) begin
      next_row_q <= next_row_q + NzW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_busy_q && setup_count_q == SetupCountW'(StepperAt)) begin
      z_sq_next_q <= ZSqW'(z0_sq);
      z_diff_q    <= ZDiffW'(z_diff_start);
      gz_next_q   <= GzW'(gz_start);
    end else if (load_any) begin
      z_sq_next_q <= z_sq_next_q + ZSqW'(z_diff_q);
      z_diff_q    <= z_diff_q + ZDiffW'({dz_sq, 1'b0});
      gz_next_q   <= gz_next_q + GzW'(gz_step);
    end
  end

  // PIXEL SCAN
  // Two pipes take rows in turn. A pipe loads its row in the cycle the other pipe issues
  // column 0, prefills the M (NCH - 1) entries left of column 0 and then waits for its turn.
  typedef enum logic [1:0] {
    PipeIdle,
    PipePrefill,
    PipeReady,
    PipeBody
  } pipe_state_e;

  pipe_state_e                state_q  [2];
  logic        [PrefillW-1:0] prefill_q[2];
  logic        [     NxW-1:0] column_q [2];
  logic        [     NzW-1:0] row_q    [2];
  logic                       current_q;
  logic                       proc_go_q;
  logic                       flush;
  pipe_state_e                current_state;
  logic        [     NxW-1:0] current_column;
  logic        [     NzW-1:0] current_row;
  logic                       body_ready;
  logic                       body_open;
  logic                       group_first;
  logic                       issue_gate;
  logic                       emit;
  logic                       row_first;
  logic                       row_last;
  logic                       grid_last;
  logic        [         1:0] load;
  logic        [         1:0] step;

  assign flush          = proc_abort_i || cap_start_i;
  assign current_state  = state_q[current_q];
  assign current_column = column_q[current_q];
  assign current_row    = row_q[current_q];

  assign body_ready = (current_state == PipeReady || current_state == PipeBody)
      && (proc_go_q || proc_start_i);
  assign body_open = body_ready && !flush;
  assign group_first = current_column[1:0] == 2'd0;
  assign issue_gate = !shot_i.last || !group_first || issue_ok_i;
  assign emit = body_open && issue_gate;
  assign row_first = emit && current_column == '0;
  assign row_last = emit && current_column == cfg_i.nx - NxW'(1);
  assign grid_last = row_last && current_row == cfg_i.nz - NzW'(1);
  assign load_next = row_first && next_row_q < cfg_i.nz;

  // A pipe may step in the cycle of a flush, which keeps the abort input off the enables of
  // the recurrence registers. The stray entry reaches only the bank, and the next prefill
  // overwrites it before any pixel reads it.
  always_comb begin
    for (int pipe = 0; pipe < 2; pipe++) begin
      load[pipe] = !flush && ((pipe == 0 && load_first)
          || (load_next && current_q != 1'(pipe)));
      step[pipe] = state_q[pipe] == PipePrefill
          || (body_ready && issue_gate && current_q == 1'(pipe));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= '{default: PipeIdle};
      prefill_q <= '{default: '0};
      column_q  <= '{default: '0};
      row_q     <= '{default: '0};
      current_q <= 1'b0;
      proc_go_q <= 1'b0;
    end else if (flush) begin
      state_q   <= '{default: PipeIdle};
      current_q <= 1'b0;
      proc_go_q <= 1'b0;
    end else begin
      if (proc_start_i) begin
        proc_go_q <= 1'b1;
      end
      if (grid_last) begin
        proc_go_q <= 1'b0;
      end
      if (row_last) begin
        current_q <= !current_q;
      end
      for (int pipe = 0; pipe < 2; pipe++) begin
        if (load[pipe]) begin
          state_q[pipe]   <= PipePrefill;
          prefill_q[pipe] <= prefill_top;
          row_q[pipe]     <= next_row_q;
        end else if (state_q[pipe] == PipePrefill) begin
          if (prefill_q[pipe] == '0) begin
            state_q[pipe]  <= PipeReady;
            column_q[pipe] <= '0;
          end else begin
            prefill_q[pipe] <= prefill_q[pipe] - PrefillW'(1);
          end
        end else if (emit && current_q == 1'(pipe)) begin
          state_q[pipe]  <= (current_column == cfg_i.nx - NxW'(1)) ? PipeIdle : PipeBody;
          column_q[pipe] <= column_q[pipe] + NxW'(1);
        end
      end
    end
  end

  // ISSUE ANNOUNCEMENT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_beat_o <= 1'b0;
    end else begin
      issue_beat_o <= emit && shot_i.last && group_first;
    end
  end

  // ENTRY PIPES
  logic [1:0]                    pipe_shift;
  logic [1:0][NCH-1:0][DelayW-1:0] pipe_delay;
  logic [1:0][NCH-1:0]             pipe_aperture;

  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_pipe
    npa_tfm_dgen_pipe #(
        .NCH(NCH)
    ) u_pipe (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .load_i        (load[pipe]),
        .x_start_i     (x_first_q),
        .x_sq_start_i  (x_sq_start),
        .x_diff_start_i(x_diff_start),
        .z_sq_i        (z_sq_next_q),
        .gz_i          (gz_next_q),
        .step_i        (step[pipe]),
        .dx_i          (cfg_i.dx),
        .x_diff2_i     ({dx_sq, 1'b0}),
        .pitch_shift_i (pitch_shift_q),
        .shift_o       (pipe_shift[pipe]),
        .tap_delay_o   (pipe_delay[pipe]),
        .tap_aperture_o(pipe_aperture[pipe])
    );
  end

  // PIXEL CONTROL LINE
  // Follows each pixel from its emission to the cycle in which its bank holds the newest entry.
  typedef struct packed {
    logic       pipe;
    pixel_tag_t tag;
  } pixel_ctrl_t;

  pixel_ctrl_t                emit_ctrl;
  logic        [BankLat-1:0]  line_valid_q;
  pixel_ctrl_t                line_q      [BankLat];

  assign emit_ctrl.pipe           = current_q;
  assign emit_ctrl.tag.first      = shot_i.first;
  assign emit_ctrl.tag.last       = shot_i.last;
  assign emit_ctrl.tag.row_start  = current_column == '0;
  assign emit_ctrl.tag.grid_start = current_column == '0 && current_row == '0;
  assign emit_ctrl.tag.grid_end   = grid_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
    end else if (proc_abort_i) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= {line_valid_q[BankLat-2:0], emit};
    end
  end

  always_ff @(posedge clk_i) begin
    line_q[0] <= emit_ctrl;
    for (int stage = 1; stage < BankLat; stage++) begin
      line_q[stage] <= line_q[stage-1];
    end
  end

  // LANE AND TRANSMIT TAPS
  logic                                bank_valid;
  pixel_ctrl_t                         bank_ctrl;
  logic        [NCH-1:0][DelayW-1:0]   bank_delay;
  logic        [NCH-1:0]               bank_aperture;
  logic        [ElementSelW-1:0]       element;
  logic        [DelayW-1:0]            tx_delay;
  logic                                tx_aperture;
  logic                                tap_valid_q;
  pixel_tag_t                          tap_tag_q;
  logic        [NCH-1:0][DelayW-1:0]   lane_delay_q;
  logic        [NCH-1:0]               lane_aperture_q;
  logic signed [PosW-1:0]              tx_base_q;
  logic                                tx_aperture_q;

  assign bank_valid    = line_valid_q[BankLat-1];
  assign bank_ctrl     = line_q[BankLat-1];
  assign bank_delay    = pipe_delay[bank_ctrl.pipe];
  assign bank_aperture = pipe_aperture[bank_ctrl.pipe];
  assign element       = ElementSelW'(shot_i.element);

  // Transmit tap, picked by compare so that no index passes lane NCH - 1
  always_comb begin
    tx_delay    = '0;
    tx_aperture = 1'b0;
    for (int lane = 0; lane < NCH; lane++) begin
      if (element == ElementSelW'(lane)) begin
        tx_delay    = bank_delay[lane];
        tx_aperture = bank_aperture[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q <= 1'b0;
    end else begin
      tap_valid_q <= bank_valid && !proc_abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bank_valid) begin
      tap_tag_q       <= bank_ctrl.tag;
      lane_delay_q    <= bank_delay;
      lane_aperture_q <= bank_aperture;
      tx_base_q       <= PosW'(tx_delay) + PosW'(offset_q);
      tx_aperture_q   <= tx_aperture;
    end
  end

  // READ POSITIONS
  logic                             pos_valid_q;
  pixel_tag_t                       pos_tag_q;
  logic        [NCH-1:0][PosW-1:0]  pos_q;
  logic        [NCH-1:0]            pos_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_valid_q <= 1'b0;
    end else begin
      pos_valid_q <= tap_valid_q && !proc_abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_valid_q) begin
      pos_tag_q <= tap_tag_q;
      for (int lane = 0; lane < NCH; lane++) begin
        pos_q[lane]        <= tx_base_q + PosW'(lane_delay_q[lane]);
        pos_active_q[lane] <= tx_aperture_q && lane_aperture_q[lane];
      end
    end
  end

  // WINDOW INDEX, PHASE AND ZERO FLAGS
  localparam int unsigned RoundShift = CoordFracW - PhaseW;

  logic signed [SampleIdxW-1:0] length_wide;
  logic                         read_valid_q;
  pixel_tag_t                   read_tag_q;
  logic [NCH-1:0][PhaseW-1:0]   read_phase_q;
  logic [NCH-1:0]               read_active_q;

  assign length_wide = SampleIdxW'(cfg_i.length);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pos_valid_q && !proc_abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pos_valid_q) begin
      read_tag_q    <= pos_tag_q;
      read_active_q <= pos_active_q;
      for (int lane = 0; lane < NCH; lane++) begin
        logic signed [SampleIdxW-1:0] sample;
        sample = SampleIdxW'($signed(pos_q[lane]) >>> CoordFracW);
        rd_index_o[lane]   <= sample[IndexW-1:0];
        rd_zero_o[lane][0] <= sample < 0 || sample >= length_wide;
        rd_zero_o[lane][1] <= sample < -1 || sample >= length_wide - 1;
        read_phase_q[lane] <= pos_q[lane][RoundShift+:PhaseW];
      end
    end
  end

  assign rd_valid_o = read_valid_q;

  // ALIGNMENT WITH THE WINDOW DATA
  logic       [CapRdLat-1:0]               sum_valid_q;
  pixel_tag_t                              sum_tag_q    [CapRdLat];
  logic       [CapRdLat-1:0][NCH-1:0][PhaseW-1:0] sum_phase_q;
  logic       [CapRdLat-1:0][NCH-1:0]      sum_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= '0;
    end else if (proc_abort_i) begin
      sum_valid_q <= '0;
    end else begin
      sum_valid_q <= {sum_valid_q[CapRdLat-2:0], read_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    sum_tag_q[0]    <= read_tag_q;
    sum_phase_q[0]  <= read_phase_q;
    sum_active_q[0] <= read_active_q;
    for (int stage = 1; stage < CapRdLat; stage++) begin
      sum_tag_q[stage]    <= sum_tag_q[stage-1];
      sum_phase_q[stage]  <= sum_phase_q[stage-1];
      sum_active_q[stage] <= sum_active_q[stage-1];
    end
  end

  assign sum_valid_o = sum_valid_q[CapRdLat-1];
  assign tag_o       = sum_tag_q[CapRdLat-1];
  assign phase_o     = sum_phase_q[CapRdLat-1];
  assign active_o    = sum_active_q[CapRdLat-1];

  // Settings of other units
  logic unused_settings;

  assign unused_settings = ^{cfg_i.tx_first, cfg_i.tx_count, cfg_i.tx_stride, cfg_i.out_shift,
                             cfg_i.fire_width, cfg_i.shot_period, cfg_i.dc_shift};

  // ASSERTIONS
  logic [1:0] pipe_shift_q;

  always_ff @(posedge clk_i) begin
    pipe_shift_q <= pipe_shift;
  end

  `NPA_ASSERT_INIT(dgen_nch_a, NCH >= 16 && NCH <= MaxNch)
  `NPA_ASSERT_INIT(dgen_depth_a, ASCAN_DEPTH >= 512 && 2 ** IndexW == ASCAN_DEPTH)
  `NPA_ASSERT_INIT(dgen_latency_a, CapRdLat >= 2)
  `NPA_ASSERT(dgen_bank_fresh_a, bank_valid |-> pipe_shift_q[bank_ctrl.pipe])
  `NPA_ASSERT(dgen_element_a, bank_valid |-> 32'(shot_i.element) < NCH)
  `NPA_ASSERT(dgen_one_body_a, !(state_q[0] == PipeBody && state_q[1] == PipeBody))
  `NPA_ASSERT(dgen_beat_last_a, issue_beat_o |-> shot_i.last)
  `NPA_ASSERT(dgen_beat_gate_a, issue_beat_o |-> $past(issue_ok_i))
  `NPA_ASSERT(dgen_abort_quiet_a, proc_abort_i |=> !rd_valid_o && !sum_valid_o && !issue_beat_o)
  `NPA_ASSERT_KNOWN(dgen_rd_valid_known_a, rd_valid_o)
  `NPA_ASSERT_KNOWN(dgen_sum_valid_known_a, sum_valid_o)
  `NPA_ASSERT_KNOWN(dgen_issue_beat_known_a, issue_beat_o)
  `NPA_COVER(dgen_pause_c, body_open && !issue_gate)
  `NPA_COVER(dgen_prefill_wait_c, current_state == PipePrefill && proc_go_q)

endmodule

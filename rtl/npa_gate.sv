// Gates of every beam, with the descriptor queue and the order of results on the gate stream.
`include "npa_assert.svh"

module npa_gate
  import npa_pkg::*;
  import npa_gate_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // SETTINGS AND DESCRIPTORS
    input logic      [$clog2(RecLenMax+1)-1:0] rec_len_i,
    input logic      [                    1:0] fit_span_log2_i,
    input logic                                desc_valid_i,
    input rec_desc_t                           desc_i,

    // ENVELOPE ITEMS
    input logic                 env_valid_i,
    input slot_tag_t            env_tag_i,
    input logic      [EnvW-1:0] env_gained_i,
    input logic      [EnvW-1:0] env_ungained_i,
    input logic                 env_trunc_i,

    // GATE STREAM
    output logic [AxisDw-1:0] m_gate_tdata_o,
    output logic [TuserW-1:0] m_gate_tuser_o,
    output logic              m_gate_tlast_o,
    output logic              m_gate_tvalid_o,
    input  logic              m_gate_tready_i,

    // STATUS AND EVENTS
    output logic idle_o,
    output logic ev_gate_drop_o,
    output logic ev_sweep_end_o
);

  localparam int unsigned DescW = $bits(rec_desc_t);
  localparam int unsigned OrderDepth = 2 * NBEAM + 2;
  localparam int unsigned OrderW = NBEAM + 1;
  localparam int unsigned PostLimit = 254;  // posting bound less the gate FIFO latency

  // INPUT REGISTER
  logic                     in_valid_q;
  slot_tag_t                in_tag_q;
  logic      [    EnvW-1:0] in_gained_q;
  logic      [    EnvW-1:0] in_ungained_q;
  logic                     in_trunc_q;
  logic                     in_data;
  logic                     is_start;
  logic                     is_sample;
  logic                     is_end;
  logic                     is_abort;
  logic                     is_sweep_end;
  logic      [   BeamW-1:0] in_beam;
  logic      [GateIdxW-1:0] in_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= env_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (env_valid_i) begin
      in_tag_q      <= env_tag_i;
      in_gained_q   <= env_gained_i;
      in_ungained_q <= env_ungained_i;
      in_trunc_q    <= env_trunc_i;
    end
  end

  assign in_data      = in_valid_q && in_tag_q.kind == SlotData;
  assign is_start     = in_data && in_tag_q.first;
  assign is_end       = in_data && in_tag_q.last && !in_tag_q.first;
  assign is_sample    = in_data && !in_tag_q.first && !in_tag_q.last;
  assign is_abort     = in_valid_q && in_tag_q.kind == SlotAbort;
  assign is_sweep_end = in_valid_q && in_tag_q.kind == SlotSweepEnd;
  assign in_beam      = in_tag_q.beam;
  assign in_idx       = in_tag_q.n[GateIdxW-1:0];

  // The aperture-gain bit has acted before the gates.
  logic unused_norm;
  assign unused_norm = in_tag_q.norm;

  // DESCRIPTOR QUEUE
  logic                  desc_ready;
  logic                  desc_held;
  logic                  desc_pop;
  logic      [DescW-1:0] desc_head_raw;
  rec_desc_t             desc_head;
  logic      [      1:0] desc_count;
  logic      [NBEAM-1:0] unit_open;
  logic      [NBEAM-1:0] unit_complete;
  logic                  last_beam_end;

  assign last_beam_end = is_end && in_beam == BeamW'(NBEAM - 1) && unit_complete[NBEAM-1];
  assign desc_pop      = desc_held && (last_beam_end || is_abort);
  assign desc_head     = rec_desc_t'(desc_head_raw);

  npa_fifo #(
      .WIDTH(DescW),
      .DEPTH(2)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (desc_valid_i),
      .in_ready_o (desc_ready),
      .in_data_i  (desc_i),
      .out_valid_o(desc_held),
      .out_ready_i(desc_pop),
      .out_data_o (desc_head_raw),
      .count_o    (desc_count)
  );

  // BEAM ENGINES
  logic         [NBEAM-1:0] unit_last_sample;
  logic         [NBEAM-1:0] unit_take;
  logic         [NBEAM-1:0] res_valid;
  gate_result_t [NBEAM-1:0] res;

  for (genvar b = 0; b < NBEAM; b++) begin : g_beam
    logic beam_match;

    assign beam_match = in_beam == BeamW'(b);

    npa_gate_unit u_unit (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (is_start && beam_match),
        .sample_i       (is_sample && beam_match),
        .end_i          (is_end && beam_match),
        .abort_i        (is_abort),
        .idx_i          (in_idx),
        .gained_i       (in_gained_q),
        .ungained_i     (in_ungained_q),
        .trunc_i        (in_trunc_q),
        .ovr_i          (in_tag_q.ovr),
        .clamp_i        (in_tag_q.clamp),
        .cfg_i          (desc_head.gate[b]),
        .law_i          (desc_head.law[b]),
        .entry_i        (desc_head.entry),
        .rec_len_i      (rec_len_i),
        .fit_span_log2_i(fit_span_log2_i),
        .open_o         (unit_open[b]),
        .complete_o     (unit_complete[b]),
        .last_sample_o  (unit_last_sample[b]),
        .res_valid_o    (res_valid[b]),
        .res_take_i     (unit_take[b]),
        .res_o          (res[b])
    );
  end

  // RESULT ORDER
  // Each entry names the beams whose results are due, in beam order, and whether a sweep ends
  // after them, so sweep-end events keep their place behind earlier results.
  logic                            order_push;
  logic [              OrderW-1:0] order_in;
  logic                            order_ready;
  logic                            order_valid;
  logic                            order_pop;
  logic [              OrderW-1:0] order_head;
  logic [               NBEAM-1:0] end_mask;
  logic [$clog2(OrderDepth+1)-1:0] order_count;
  logic                            end_sweep;

  assign end_mask  = NBEAM'(1) << in_beam;
  assign end_sweep = last_beam_end && desc_held && desc_head.sweep_last;

  always_comb begin
    order_push = 1'b0;
    order_in   = '0;
    if (is_end && |(end_mask & unit_open)) begin
      order_push = 1'b1;
      order_in   = {end_sweep, end_mask};
    end else if (is_abort && |unit_open) begin
      order_push = 1'b1;
      order_in   = {desc_held && desc_head.sweep_last, unit_open};
    end else if (is_sweep_end) begin
      order_push = 1'b1;
      order_in   = {1'b1, NBEAM'(0)};
    end
  end

  npa_fifo #(
      .WIDTH(OrderW),
      .DEPTH(OrderDepth)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (order_push),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // FORMATTER AND GATE STREAM
  logic             format_idle;
  logic [NBEAM-1:0] posted;

  npa_gate_format #(
      .NBEAM(NBEAM)
  ) u_format (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .order_valid_i  (order_valid),
      .order_mask_i   (order_head[NBEAM-1:0]),
      .order_sweep_i  (order_head[NBEAM]),
      .order_pop_o    (order_pop),
      .res_valid_i    (res_valid),
      .res_i          (res),
      .res_take_o     (unit_take),
      .m_gate_tdata_o (m_gate_tdata_o),
      .m_gate_tuser_o (m_gate_tuser_o),
      .m_gate_tlast_o (m_gate_tlast_o),
      .m_gate_tvalid_o(m_gate_tvalid_o),
      .m_gate_tready_i(m_gate_tready_i),
      .idle_o         (format_idle),
      .posted_o       (posted),
      .ev_gate_drop_o (ev_gate_drop_o),
      .ev_sweep_end_o (ev_sweep_end_o)
  );

  // STATUS
  assign idle_o = !desc_held && !in_valid_q && !order_valid && format_idle &&
                  unit_open == '0 && res_valid == '0;

  // ASSERTIONS
  // Every record of a descriptor starts once, in beam order, and the descriptor leaves the
  // queue exactly once, on its last record's end item or on the shot's abort marker.
  logic [NBEAM-1:0] started_q;
  logic [NBEAM-1:0] below_beam;

  assign below_beam = (NBEAM'(1) << in_beam) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else if (desc_pop) begin
      started_q <= '0;
    end else if (is_start) begin
      started_q <= started_q | end_mask;
    end
  end

  `NPA_ASSERT_INIT(a_nbeam_param, NBEAM >= 1 && NBEAM <= MaxNbeam)
  `NPA_ASSERT(a_desc_room, desc_valid_i |-> desc_ready)
  `NPA_ASSERT(a_desc_bound, desc_count <= 2'd2)
  `NPA_ASSERT(a_desc_for_start, is_start |-> desc_held)
  `NPA_ASSERT(a_desc_for_abort, is_abort |-> desc_held)
  `NPA_ASSERT(a_start_once, is_start |-> (started_q & end_mask) == '0)
  `NPA_ASSERT(a_start_order, is_start |-> (started_q & below_beam) == below_beam)
  `NPA_ASSERT(a_pop_all_started, desc_pop && !is_abort |-> started_q == '1)
  `NPA_ASSERT(a_end_marker_after, is_sweep_end |-> unit_open == '0)
  `NPA_ASSERT(a_item_kind, in_valid_q |-> in_tag_q.kind inside {SlotData, SlotAbort, SlotSweepEnd})
  `NPA_ASSERT(a_beam_range, in_data |-> 32'(in_beam) < NBEAM)
  `NPA_ASSERT(a_order_room, order_push |-> order_ready)
  `NPA_ASSERT(a_order_bound, order_count <= ($clog2(OrderDepth + 1))'(NBEAM + 1))
  `NPA_ASSERT_KNOWN(a_idle_known, idle_o)

`ifndef SYNTHESIS
  // POSTING BOUND
  // Every beam times its record from the n = L-1 item to the first beat written or dropped.
  for (genvar b = 0; b < NBEAM; b++) begin : g_post_timer
    logic [8:0] wait_q;
    logic       run_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q  <= 1'b0;
        wait_q <= '0;
      end else if (unit_last_sample[b]) begin
        run_q  <= 1'b1;
        wait_q <= '0;
      end else if (posted[b]) begin
        run_q <= 1'b0;
      end else if (run_q) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    `NPA_ASSERT(a_post_bound, run_q |-> wait_q < 9'(PostLimit))
  end
`endif

endmodule

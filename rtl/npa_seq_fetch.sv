// Setup fetch of the transmit row, the receive headers and the apodization rows of a shot.
`include "npa_assert.svh"

module npa_seq_fetch
  import npa_pkg::*;
#(
    parameter int unsigned NCH   = 64,
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // SHOT
    input logic                          start_i,   // setup starts next cycle
    input logic                          abort_i,
    input logic [    LawW-1:0]           tx_law_i,
    input logic [MaxNbeam-1:0][LawW-1:0] rx_law_i,

    // LAW MEMORY READS
    output logic                     hdr_rd_valid_o,
    output logic [   LawW-1:0]       hdr_rd_law_o,
    input  logic [HeaderW-1:0]       hdr_rd_data_i,
    output logic                     txap_rd_valid_o,
    output logic [   LawW-1:0]       txap_rd_law_o,
    input  logic [    NCH-1:0][31:0] txap_rd_data_i,

    // SETUP BROADCAST
    output logic                          setup_hdr_valid_o,
    output logic        [BeamW-1:0]       setup_hdr_beam_o,
    output law_header_t                   setup_hdr_o,
    output logic                          setup_txap_valid_o,
    output logic                          setup_txap_tx_o,
    output logic        [BeamW-1:0]       setup_txap_beam_o,
    output logic        [  NCH-1:0][31:0] setup_txap_o
);

  localparam int unsigned StepW = 4;
  localparam logic [StepW-1:0] LastStep = StepW'(NBEAM);

  logic                           fetch_q;
  logic                           fetch_d;
  logic [   StepW-1:0]            step_q;
  logic [   StepW-1:0]            step_d;
  logic [LawRdLat-1:0]            hdr_pipe_q;
  logic [LawRdLat-1:0]            hdr_pipe_d;
  logic [LawRdLat-1:0][BeamW-1:0] hdr_beam_pipe_q;
  logic [LawRdLat-1:0]            txap_pipe_q;
  logic [LawRdLat-1:0]            txap_pipe_d;
  logic [LawRdLat-1:0]            txap_tx_pipe_q;
  logic [LawRdLat-1:0][BeamW-1:0] txap_beam_pipe_q;

  // READ SEQUENCE
  // Step s reads the header of beam s and the transmit row (s = 0) or the apodization row of
  // beam s - 1, so NBEAM + 1 steps cover every row.
  assign hdr_rd_valid_o  = fetch_q && step_q < LastStep;
  assign hdr_rd_law_o    = rx_law_i[step_q[BeamW-1:0]];
  assign txap_rd_valid_o = fetch_q;
  assign txap_rd_law_o   = step_q == '0 ? tx_law_i : rx_law_i[BeamW'(step_q - 1'b1)];

  always_comb begin
    fetch_d     = fetch_q;
    step_d      = step_q;
    hdr_pipe_d  = {hdr_pipe_q[LawRdLat-2:0], hdr_rd_valid_o};
    txap_pipe_d = {txap_pipe_q[LawRdLat-2:0], txap_rd_valid_o};
    if (start_i) begin
      fetch_d = 1'b1;
      step_d  = '0;
    end else if (fetch_q) begin
      step_d  = step_q + 1'b1;
      fetch_d = step_q != LastStep;
    end
    if (abort_i) begin
      fetch_d     = 1'b0;
      hdr_pipe_d  = '0;
      txap_pipe_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q          <= 1'b0;
      step_q           <= '0;
      hdr_pipe_q       <= '0;
      hdr_beam_pipe_q  <= '0;
      txap_pipe_q      <= '0;
      txap_tx_pipe_q   <= '0;
      txap_beam_pipe_q <= '0;
    end else begin
      fetch_q          <= fetch_d;
      step_q           <= step_d;
      hdr_pipe_q       <= hdr_pipe_d;
      hdr_beam_pipe_q  <= {hdr_beam_pipe_q[LawRdLat-2:0], step_q[BeamW-1:0]};
      txap_pipe_q      <= txap_pipe_d;
      txap_tx_pipe_q   <= {txap_tx_pipe_q[LawRdLat-2:0], step_q == '0};
      txap_beam_pipe_q <= {txap_beam_pipe_q[LawRdLat-2:0], BeamW'(step_q - 1'b1)};
    end
  end

  // SETUP BROADCAST
  assign setup_hdr_valid_o  = hdr_pipe_q[LawRdLat-1];
  assign setup_hdr_beam_o   = hdr_beam_pipe_q[LawRdLat-1];
  assign setup_hdr_o        = decode_header(hdr_rd_data_i);
  assign setup_txap_valid_o = txap_pipe_q[LawRdLat-1];
  assign setup_txap_tx_o    = txap_tx_pipe_q[LawRdLat-1];
  assign setup_txap_beam_o  = txap_beam_pipe_q[LawRdLat-1];
  assign setup_txap_o       = txap_rd_data_i;

  // ASSERTIONS
  `NPA_ASSERT_INIT(lat_param_a, LawRdLat >= 2)
  `NPA_ASSERT_INIT(step_width_a, NBEAM < (1 << StepW))
  `NPA_ASSERT(hdr_beam_a, setup_hdr_valid_o |-> 32'(setup_hdr_beam_o) < NBEAM)
  `NPA_ASSERT_KNOWN(fetch_known_a, {hdr_rd_valid_o, txap_rd_valid_o})

endmodule

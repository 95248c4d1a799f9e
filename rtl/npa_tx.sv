// Pulser fire strobes with a per-channel delay and a programmable width.
`include "npa_assert.svh"

module npa_tx
  import npa_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 setup_txap_valid_i,
    input  logic                 setup_txap_tx_i,
    input  logic [NCH-1:0][31:0] setup_txap_i,
    input  logic [    7:0]       pulse_width_i,
    input  logic                 fire_i,
    output logic [NCH-1:0]       fire_o,
    output logic                 ev_tx_cut_o
);

  localparam int unsigned DelayW = 12;
  localparam int unsigned IndexW = $clog2(TxWindow) + 1;
  localparam logic [IndexW-1:0] WindowEnd = IndexW'(TxWindow);

  // The row of the next shot is held apart from the running one, because the next setup
  // can come while pulses of the last shot are still due.
  logic [   NCH-1:0][DelayW-1:0] next_delay_q;
  logic [   NCH-1:0]             next_en_q;
  logic [   NCH-1:0][DelayW-1:0] delay_q;
  logic [   NCH-1:0][IndexW-1:0] end_q;
  logic [   NCH-1:0]             en_q;
  logic [   NCH-1:0][IndexW-1:0] next_end;
  logic [   NCH-1:0]             next_cut;
  logic                          run_q;
  logic [IndexW-1:0]             index_q;  // pulse cycle index of the next cycle, 0 at t_F + 2
  logic [   NCH-1:0]             fire_q;
  logic [   NCH-1:0]             fire_d;
  logic                          cut_q;

  // TRANSMIT ROW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_delay_q <= '0;
      next_en_q    <= '0;
    end else if (setup_txap_valid_i && setup_txap_tx_i) begin
      for (int ch = 0; ch < NCH; ch++) begin
        next_delay_q[ch] <= setup_txap_i[ch][DelayW-1:0];
        next_en_q[ch]    <= setup_txap_i[ch][DelayW];
      end
    end
  end

  // PULSE ENDS
  for (genvar ch = 0; ch < NCH; ch++) begin : g_end
    assign next_end[ch] = IndexW'(next_delay_q[ch]) + IndexW'(pulse_width_i);
    assign next_cut[ch] = next_en_q[ch] && next_end[ch] > WindowEnd;
  end

  // PULSE TIMING
  // Channel ch is high for indices delay .. end - 1 below the window end. The output is
  // registered, so the compare looks at the index of the next cycle.
  always_comb begin
    for (int ch = 0; ch < NCH; ch++) begin
      if (fire_i) begin
        fire_d[ch] = next_en_q[ch] && next_delay_q[ch] == '0 && pulse_width_i != '0;
      end else begin
        fire_d[ch] = run_q && en_q[ch] && index_q >= IndexW'(delay_q[ch]) && index_q < end_q[ch];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
      end_q   <= '0;
      en_q    <= '0;
      run_q   <= 1'b0;
      index_q <= '0;
      fire_q  <= '0;
      cut_q   <= 1'b0;
    end else begin
      fire_q <= fire_d;
      cut_q  <= fire_i && |next_cut;
      if (fire_i) begin
        delay_q <= next_delay_q;
        end_q   <= next_end;
        en_q    <= next_en_q;
        run_q   <= 1'b1;
        index_q <= IndexW'(1);
      end else if (run_q) begin
        run_q   <= index_q < WindowEnd - 1'b1;
        index_q <= index_q + 1'b1;
      end
    end
  end

  assign fire_o      = fire_q;
  assign ev_tx_cut_o = cut_q;

  // ASSERTIONS
  `NPA_ASSERT_INIT(nch_param_a, NCH >= 1 && NCH <= MaxNch)
  `NPA_ASSERT(window_a, run_q |-> index_q < WindowEnd)
  `NPA_ASSERT(quiet_after_window_a, !run_q && !$past(run_q) && !$past(fire_i) |-> fire_o == '0)
  `NPA_ASSERT_KNOWN(fire_known_a, fire_o)
  `NPA_ASSERT_KNOWN(cut_known_a, ev_tx_cut_o)
  `NPA_COVER(cut_c, ev_tx_cut_o)
  `NPA_COVER(long_delay_c, |fire_o && index_q > IndexW'(TxWindow - 8))

endmodule

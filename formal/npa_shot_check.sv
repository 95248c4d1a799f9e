// Checker of the first external-trigger shot after an arm, seen at the top-level ports.
`include "npa_assert.svh"

module npa_shot_check
  import npa_pkg::*;
#(
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter bit MUST_FIRE = 1'b0  // the entry is known to be valid, so the shot must fire
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               adc_strobe_i,
    input logic               trig_i,
    input logic               trig_o,
    input logic [  AxiAw-1:0] s_axil_awaddr_i,
    input logic               s_axil_awvalid_i,
    input logic               s_axil_awready_o,
    input logic [  AxiDw-1:0] s_axil_wdata_i,
    input logic [AxiDw/8-1:0] s_axil_wstrb_i,
    input logic               s_axil_wvalid_i,
    input logic               s_axil_wready_o,
    input logic [        1:0] s_axil_bresp_o,
    input logic               s_axil_bvalid_o,
    input logic               s_axil_bready_i,
    input logic [  AxiAw-1:0] s_axil_araddr_i,
    input logic               s_axil_arvalid_i,
    input logic               s_axil_arready_o,
    input logic [  AxiDw-1:0] s_axil_rdata_o,
    input logic               s_axil_rvalid_o,
    input logic               s_axil_rready_i
);

  localparam int unsigned TrigLat = 3;  // trig_i first high in cycle c triggers in cycle c + 3
  localparam int unsigned FireMin = TrigLat + TSetup + 1;  // trigger edge to the earliest fire strobe
  localparam int unsigned CountW = 8;

  typedef enum logic [2:0] {
    PhaseReset,  // no arm since reset
    PhaseArmed,  // armed for an external trigger, waiting for its edge
    PhaseSetup,  // edge seen, waiting for the fire strobe
    PhaseFire,   // fire strobe seen, trig_o due TxLat cycles after it
    PhasePulse,  // trig_o high
    PhaseFall,   // first cycle after the pulse
    PhaseLate,   // no fire where due, so none may follow without a new edge
    PhaseDone
  } phase_e;

  // REGISTER WRITES
  logic             aw_held_q;
  logic             w_held_q;
  logic [AxiAw-1:0] waddr_q;
  logic [AxiDw-1:0] wdata_q;
  logic             byte0_q;
  logic             write_done;
  logic             ctrl_write;
  logic             cmd_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      waddr_q   <= '0;
      wdata_q   <= '0;
      byte0_q   <= 1'b0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
        waddr_q   <= s_axil_awaddr_i;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
        wdata_q  <= s_axil_wdata_i;
        byte0_q  <= s_axil_wstrb_i[0];
      end
      if (s_axil_bvalid_o && s_axil_bready_i) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
      end
    end
  end

  assign write_done = s_axil_bvalid_o && s_axil_bready_i && aw_held_q && w_held_q
      && s_axil_bresp_o == 2'b00 && byte0_q;
  assign ctrl_write = write_done && waddr_q[AxiAw-1:2] == RegCtrl[AxiAw-1:2];
  assign cmd_write = write_done && waddr_q[AxiAw-1:2] == RegCmd[AxiAw-1:2];

  // STATUS READS
  logic             ar_held_q;
  logic [AxiAw-1:0] raddr_q;
  logic             status_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      raddr_q   <= '0;
    end else if (s_axil_arvalid_i && s_axil_arready_o) begin
      ar_held_q <= 1'b1;
      raddr_q   <= s_axil_araddr_i;
    end else if (s_axil_rvalid_o && s_axil_rready_i) begin
      ar_held_q <= 1'b0;
    end
  end

  assign status_read = s_axil_rvalid_o && s_axil_rready_i && ar_held_q
      && raddr_q[AxiAw-1:2] == RegStatus[AxiAw-1:2];

  // CONTROL STATE
  // A swap or commit counts as pending until a status read shows both pending bits clear.
  logic trig_ext_q;
  logic trig_out_q;
  logic pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_ext_q <= 1'b0;
      trig_out_q <= 1'b0;
      pending_q  <= 1'b0;
    end else begin
      if (ctrl_write) begin
        trig_ext_q <= wdata_q[0];
        trig_out_q <= wdata_q[2];
      end
      if (cmd_write && (wdata_q[3] || wdata_q[4])) begin
        pending_q <= 1'b1;
      end else if (status_read && !s_axil_rdata_o[4] && !s_axil_rdata_o[5]) begin
        pending_q <= 1'b0;
      end
    end
  end

  // TRIGGER EDGES AND STROBE SPACING
  logic              trig_prev_q;
  logic              trig_edge;
  logic [CountW-1:0] edge_age_q;  // cycles since the last trigger edge
  logic [CountW-1:0] write_age_q;  // cycles since the write in progress was first taken
  logic [CountW-1:0] gap_q;
  logic              early_strobe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_prev_q <= 1'b1;
      edge_age_q  <= '1;
      write_age_q <= '0;
      gap_q       <= '1;
    end else begin
      trig_prev_q <= trig_i;
      edge_age_q <= trig_edge ? CountW'(1) : (edge_age_q != '1) ? edge_age_q + 1'b1 : edge_age_q;
      write_age_q <= !(aw_held_q || w_held_q) ? '0 : (write_age_q != '1) ? write_age_q + 1'b1 : write_age_q;
      gap_q <= adc_strobe_i ? CountW'(1) : (gap_q != '1) ? gap_q + 1'b1 : gap_q;
    end
  end

  assign trig_edge    = trig_i && !trig_prev_q;
  assign early_strobe = adc_strobe_i && gap_q < CountW'(CLK_PER_SAMPLE);

  // SHOT PHASE
  // Only the first arm after reset is followed, because the sequencer is then known to be idle.
  // The arm takes effect while its write is served, so a trigger that may fall between the
  // first handshake of that write and its response leaves the shot unchecked.
  phase_e              phase_q;
  logic   [CountW-1:0] count_q;
  logic                arm_cmd;
  logic                arm_clean;
  logic                abandon;

  assign arm_cmd = cmd_write && wdata_q[4:0] == 5'b00001;
  assign arm_clean = trig_ext_q && trig_out_q && !pending_q && !trig_edge
      && 32'(edge_age_q) > 32'(write_age_q) + TrigLat + 1;
  assign abandon = ctrl_write || cmd_write || early_strobe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseReset;
      count_q <= '0;
    end else begin
      count_q <= (count_q != '1) ? count_q + 1'b1 : count_q;
      unique case (phase_q)
        PhaseReset: begin
          if (arm_cmd) begin
            phase_q <= arm_clean ? PhaseArmed : PhaseDone;
            count_q <= CountW'(1);
          end
        end
        PhaseArmed: begin
          if (abandon) begin
            phase_q <= PhaseDone;
          end else if (trig_edge) begin
            phase_q <= PhaseSetup;
            count_q <= CountW'(1);
          end
        end
        PhaseSetup: begin
          // A skipped entry does not fire, and the shot of a later edge may then fire at
          // any time, so an edge in setup ends the check unless the entry is known valid.
          if (abandon || (trig_edge && !MUST_FIRE)) begin
            phase_q <= PhaseDone;
          end else if (adc_strobe_i && count_q >= CountW'(FireMin)) begin
            phase_q <= PhaseFire;
            count_q <= CountW'(1);
          end
        end
        PhaseFire: begin
          if (abandon) begin
            phase_q <= PhaseDone;
          end else if (count_q == CountW'(TxLat - 1)) begin
            phase_q <= PhasePulse;
            count_q <= '0;
          end
        end
        PhasePulse: begin
          if (abandon) begin
            phase_q <= PhaseDone;
          end else if (!trig_o) begin
            phase_q <= PhaseLate;
          end else if (count_q == CountW'(TrigOutCycles - 1)) begin
            phase_q <= PhaseFall;
          end
        end
        PhaseLate: begin
          if (abandon || trig_edge) phase_q <= PhaseDone;
        end
        default: phase_q <= PhaseDone;
      endcase
    end
  end

  // PROPERTIES
  logic quiet_phase;
  logic pulse_start;
  logic pulse_on;

  assign quiet_phase = phase_q inside {PhaseReset, PhaseArmed, PhaseSetup, PhaseFire, PhaseFall,
                                       PhaseLate};
  assign pulse_start = phase_q == PhasePulse && count_q == '0;
  assign pulse_on = phase_q == PhasePulse && count_q != '0;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      shot_on_time : assert (!quiet_phase || !trig_o);
      shot_width : assert (!pulse_on || trig_o);
      shot_fires : assert (!MUST_FIRE || !pulse_start || trig_o);
`ifdef NPA_FORMAL_REACH
      shot_reach : assert (!(pulse_start && trig_o));
`endif
    end
  end
`else
  `NPA_ASSERT(shot_on_time, quiet_phase |-> !trig_o)
  `NPA_ASSERT(shot_width, pulse_on |-> trig_o)
  if (MUST_FIRE) begin : g_must_fire
    `NPA_ASSERT(shot_fires, pulse_start |-> trig_o)
  end
`endif

endmodule

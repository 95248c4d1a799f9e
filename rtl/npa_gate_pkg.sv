// Types and helpers shared by the gate engines and the gate result formatter.
package npa_gate_pkg;

  import npa_pkg::*;

  // WIDTHS
  localparam int unsigned GateIdxW = $clog2(RecLenMax);  // record sample index
  localparam int unsigned GateLenW = $clog2(RecLenMax + 1);
  localparam int unsigned MaxCountW = $clog2(Nmax + 1);
  localparam int unsigned SpanLog2W = 2;
  localparam int unsigned SpanMax = 1 << ((1 << SpanLog2W) - 1);  // widest fit span k

  // PEAK FIT CANDIDATE
  // A centre c with U[c-k] and U[c]; U[c+k] arrives k samples after c.
  typedef struct packed {
    logic                found;    // a centre exists
    logic                wait_e;   // U[c+k] still to come
    logic                span_ok;  // c - k >= 0 and the outer samples seen so far are <= U[c]
    logic [GateIdxW-1:0] idx;      // c
    logic [EnvW-1:0]     a;        // U[c-k]
    logic [EnvW-1:0]     b;        // U[c]
    logic [EnvW-1:0]     e;        // U[c+k]
  } fit_cand_t;

  // GATE MEASUREMENTS OF ONE RECORD
  typedef struct packed {
    logic                open;
    logic                crossed;
    logic                cross_first;  // crossing on the first window sample
    logic [GateIdxW-1:0] cross_idx;
    logic [EnvW:0]       cross_num;    // 64 T - E[n-1]
    logic [EnvW-1:0]     cross_den;    // E[n] - E[n-1]
    logic [EnvW-1:0]     peak_e;
    logic [GateIdxW-1:0] peak_idx;
    logic                fit_found;
    logic                fit_valid;
    logic [GateIdxW-1:0] fit_idx;
    logic [EnvW-1:0]     fit_a;
    logic [EnvW-1:0]     fit_b;
    logic [EnvW-1:0]     fit_e;
  } gate_meas_t;

  typedef struct packed {
    logic                          aborted;
    logic                          trunc;
    logic                          ovr;
    logic                          clamp;
    logic [LawW-1:0]               law;
    logic [15:0]                   entry;
    logic [GateLenW-1:0]           len;
    logic [SpanLog2W-1:0]          span_log2;
    logic [MaxCountW-1:0]          max_count;
    logic [Nmax-1:0][EnvW-1:0]     max_e;
    logic [Nmax-1:0][GateIdxW-1:0] max_idx;
    gate_meas_t [Ngate-1:0]        gate;
  } gate_result_t;

  // HELPERS
  function automatic logic [15:0] amp16(input logic [EnvW-1:0] value);
    logic [EnvW:0] rounded;
    rounded = {1'b0, value} + (EnvW + 1)'(32);
    return rounded[EnvW] ? '1 : rounded[BeamFracW+:16];
  endfunction

  // Takes U[c+k] when it arrives and checks it against U[c].
  function automatic fit_cand_t fit_advance(input fit_cand_t cand, input logic due,
                                            input logic [EnvW-1:0] value);
    fit_cand_t next;
    next = cand;
    if (cand.wait_e && due) begin
      next.wait_e  = 1'b0;
      next.e       = value;
      next.span_ok = cand.span_ok && value <= cand.b;
    end
    return next;
  endfunction

endpackage

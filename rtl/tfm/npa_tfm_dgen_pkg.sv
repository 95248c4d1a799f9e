// Widths and timing of the delay generator.
package npa_tfm_dgen_pkg;

  import npa_tfm_pkg::*;

  // RECURRENCE WIDTHS
  localparam int unsigned XMagW = LatticeW - 1;  // abs(X)
  localparam int unsigned XSqW = 2 * XMagW;
  localparam int unsigned XDiffW = 46;  // signed 2 X DX + DX^2
  localparam int unsigned Diff2W = 2 * StepW + 1;  // 2 DX^2 and 2 DZ^2
  localparam int unsigned ZSqW = 2 * DepthW;
  localparam int unsigned ZDiffW = 47;  // 2 Z DZ + DZ^2
  localparam int unsigned GzW = ApertureW + DepthW;  // G Z
  localparam int unsigned GdzW = ApertureW + StepW;
  localparam int unsigned LeadW = LatticeW + 2;  // signed 2 X + DX
  localparam int unsigned OffsetW = T0W + 4;  // signed T0 - 1024 S + 32
  localparam int unsigned EntryW = DelayW + 1;  // delay and aperture bit

  // PIPELINE LATENCIES
  // Cycles from the emission of an entry to the cycle in which the bank holds it.
  localparam int unsigned BankLat = 3 + DelayW;

  // Cycles from cap_start_i to the load of row 0, which depend on the width of NCH - 1.
  function automatic int unsigned setup_cycles(input int unsigned nch);
    return $clog2(nch) + 4 + XMagW;
  endfunction

endpackage

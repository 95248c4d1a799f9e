// Reset TCG tables of npa_regs_shadow and of its mutant m01, shared by the two halves of the m01 proof.
package npa_m01_pkg;
  import npa_pkg::*;

  function automatic tcg_point_t [TcgPoints-1:0] reset_table(input logic first_at_zero);
    for (int p = 0; p < TcgPoints; p++) begin
      reset_table[p] = '{
          pos: ((p == 0) == first_at_zero) ? 16'h0000 : 16'hFFFF,
          gain: 16'd256,
          slope: '0
      };
    end
  endfunction

  localparam tcg_point_t [TcgPoints-1:0] OriginalResetTable = reset_table(1'b1);
  localparam tcg_point_t [TcgPoints-1:0] MutantResetTable = reset_table(1'b0);
endpackage

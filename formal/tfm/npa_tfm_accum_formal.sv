// Formal harness of the image memory with a free pixel issue, free aborts and free data.
module npa_tfm_accum_formal
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH      = 16,
    parameter int unsigned NPIX_MAX = 16
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           start_req_i,
    input logic                           abort_req_i,
    input logic                           issue_i,
    input logic                           tail_valid_i,
    input logic [$clog2(NPIX_MAX/4)-1:0]  groups_i,     // groups of the grid, less one
    input logic                           first_i,
    input logic                           last_i,
    input logic                           row_start_i,
    input logic [ tree_width(NCH)-1:0]    in_i_i,
    input logic [ tree_width(NCH)-1:0]    in_q_i,
    input pixel_tag_t                     tail_tag_i
);

  localparam int unsigned TreeW = tree_width(NCH);
  localparam int unsigned AccW = acc_width(NCH);
  localparam int unsigned GroupW = $clog2(NPIX_MAX / BeatPixels);
  localparam int unsigned PixelW = $clog2(NPIX_MAX);
  localparam int unsigned Tail = 7;  // cycles of stray pixels after an abort
  localparam int unsigned Settle = 12;  // idle cycles before the next start

  // PIXEL ISSUE
  typedef enum logic [1:0] {
    GenIdle,
    GenIssue,
    GenWait,
    GenTail
  } gen_state_e;

  gen_state_e         gen_q;
  logic [ PixelW-1:0] pixel_q;
  logic [ GroupW-1:0] groups_q;
  logic               first_q;
  logic               last_q;
  logic [        3:0] quiet_q;  // cycles since the shot ended, saturating
  logic               proc_start;
  logic               proc_abort;
  logic               in_valid;
  pixel_tag_t         tag;
  logic               issue;
  logic               grid_end;
  logic               done;
  logic               out_valid;
  logic [   AccW-1:0] out_i;
  logic [   AccW-1:0] out_q;
  pixel_tag_t         out_tag;

  assign proc_start = start_req_i && gen_q == GenIdle && quiet_q >= 4'(Settle);
  assign proc_abort = abort_req_i && !proc_start;
  assign issue      = gen_q == GenIssue && !proc_abort && (pixel_q[1:0] != '0 || issue_i);
  assign grid_end   = pixel_q == {groups_q, 2'b11};
  assign in_valid   = issue || (gen_q == GenTail && tail_valid_i);

  always_comb begin
    tag            = gen_q == GenTail ? tail_tag_i : '0;
    if (gen_q != GenTail) begin
      tag.first      = first_q;
      tag.last       = last_q;
      tag.row_start  = row_start_i;
      tag.grid_start = pixel_q == '0;
      tag.grid_end   = grid_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q    <= GenIdle;
      pixel_q  <= '0;
      groups_q <= '0;
      first_q  <= 1'b0;
      last_q   <= 1'b0;
      quiet_q  <= '0;
    end else if (proc_start) begin
      gen_q    <= GenIssue;
      pixel_q  <= '0;
      groups_q <= groups_i;
      first_q  <= first_i;
      last_q   <= last_i;
      quiet_q  <= '0;
    end else if (proc_abort && gen_q != GenIdle) begin
      gen_q   <= GenTail;
      quiet_q <= '0;
    end else begin
      case (gen_q)
        GenIssue: begin
          if (issue) begin
            pixel_q <= pixel_q + 1'b1;
            if (grid_end) gen_q <= GenWait;
          end
        end
        GenWait: begin
          if (done) gen_q <= GenIdle;
        end
        GenTail: begin
          quiet_q <= quiet_q + 1'b1;
          if (quiet_q == 4'(Tail - 1)) gen_q <= GenIdle;
        end
        default: begin
          if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
        end
      endcase
    end
  end

  // UNIT AND CHECKER
  npa_tfm_accum #(
      .NCH     (NCH),
      .NPIX_MAX(NPIX_MAX)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .proc_start_i(proc_start),
      .proc_abort_i(proc_abort),
      .in_valid_i  (in_valid),
      .in_i_i      (in_i_i),
      .in_q_i      (in_q_i),
      .tag_i       (tag),
      .out_valid_o (out_valid),
      .out_i_o     (out_i),
      .out_q_o     (out_q),
      .tag_o       (out_tag),
      .done_o      (done)
  );

  npa_tfm_accum_check #(
      .NPIX_MAX(NPIX_MAX)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .proc_start_i(proc_start),
      .proc_abort_i(proc_abort),
      .in_valid_i  (in_valid),
      .tag_i       (tag),
      .out_valid_o (out_valid),
      .tag_o       (out_tag),
      .done_o      (done),
      .read_req    (u_dut.read_req),
      .write_req   (u_dut.write_req),
      .group_row_q (u_dut.group_row_q)
  );

  // RESET AT START
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

endmodule

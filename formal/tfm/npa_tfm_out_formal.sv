// Formal harness of the output unit with free frames, free aborts and a free stream sink.
module npa_tfm_out_formal
  import npa_tfm_pkg::*;
#(
    parameter int unsigned NCH         = 16,
    parameter int unsigned FRAME_BEATS = 3
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       start_req_i,
    input logic                       abort_req_i,
    input logic                       issue_req_i,
    input logic                       group_req_i,
    input logic                       row_req_i,
    input logic                       ovr_i,
    input logic [OutShiftW-1:0]       out_shift_i,
    input logic [acc_width(NCH)-1:0]  in_i_i,
    input logic [acc_width(NCH)-1:0]  in_q_i,
    input logic                       tready_i
);

  localparam int unsigned AccW = acc_width(NCH);
  localparam int unsigned Quiet = acc_width(NCH) + 4;  // idle cycles after an abort
  localparam int unsigned CountW = 4;

  // FRAME SOURCE
  // Beats are issued against the credit, and the four pixels of each issued beat arrive
  // later in four consecutive cycles, as the image memory hands them off.
  typedef enum logic [1:0] {
    SrcIdle,
    SrcRun,
    SrcWait,
    SrcQuiet
  } src_state_e;

  src_state_e        src_q;
  logic [CountW-1:0] issued_q;
  logic [CountW-1:0] sent_q;
  logic [       1:0] pixel_q;
  logic              group_q;
  logic              row_q;
  logic [       5:0] quiet_q;
  logic              abort;
  logic              issue;
  logic              in_valid;
  pixel_tag_t        tag;
  logic              issue_ok;
  logic              done;

  assign abort    = abort_req_i && (src_q == SrcRun || src_q == SrcWait);
  assign issue    = src_q == SrcRun && !abort && issue_req_i && issue_ok
      && 32'(issued_q) < FRAME_BEATS;
  assign in_valid = src_q == SrcRun && !abort && (group_q || (group_req_i && sent_q < issued_q));

  always_comb begin
    tag            = '0;
    tag.last       = 1'b1;
    tag.row_start  = pixel_q == '0 && (sent_q == '0 || row_req_i);
    tag.grid_start = pixel_q == '0 && sent_q == '0;
    tag.grid_end   = pixel_q == '1 && 32'(sent_q) == FRAME_BEATS - 1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_q    <= SrcIdle;
      issued_q <= '0;
      sent_q   <= '0;
      pixel_q  <= '0;
      group_q  <= 1'b0;
      quiet_q  <= '0;
    end else begin
      case (src_q)
        SrcIdle: begin
          if (start_req_i) begin
            src_q    <= SrcRun;
            issued_q <= '0;
            sent_q   <= '0;
            pixel_q  <= '0;
            group_q  <= 1'b0;
          end
        end
        SrcRun: begin
          if (abort) begin
            src_q   <= SrcQuiet;
            quiet_q <= '0;
          end else begin
            if (issue) issued_q <= issued_q + 1'b1;
            if (in_valid) begin
              pixel_q <= pixel_q + 1'b1;
              group_q <= pixel_q != '1;
              if (pixel_q == '1) begin
                sent_q <= sent_q + 1'b1;
                if (tag.grid_end) src_q <= SrcWait;
              end
            end
          end
        end
        SrcWait: begin
          if (abort) begin
            src_q   <= SrcQuiet;
            quiet_q <= '0;
          end else if (done) begin
            src_q <= SrcIdle;
          end
        end
        default: begin
          quiet_q <= quiet_q + 1'b1;
          if (quiet_q == 6'(Quiet)) src_q <= SrcIdle;
        end
      endcase
    end
  end

  // UNIT AND CHECKER
  logic [AxisDw-1:0] tdata;
  tuser_t            tuser;
  logic              tlast;
  logic              tvalid;
  logic              frame_end;
  logic              drop;
  logic              empty;

  npa_tfm_out #(
      .NCH(NCH)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .out_shift_i   (out_shift_i),
      .frame_ovr_i   (ovr_i),
      .proc_abort_i  (abort),
      .frame_abort_i (abort),
      .in_valid_i    (in_valid),
      .in_i_i        (in_i_i),
      .in_q_i        (in_q_i),
      .tag_i         (tag),
      .issue_beat_i  (issue),
      .issue_ok_o    (issue_ok),
      .m_img_tdata_o (tdata),
      .m_img_tuser_o (tuser),
      .m_img_tlast_o (tlast),
      .m_img_tvalid_o(tvalid),
      .m_img_tready_i(tready_i),
      .done_o        (done),
      .ev_frame_end_o(frame_end),
      .ev_drop_o     (drop),
      .empty_o       (empty)
  );

  npa_tfm_img_check #(
      .FRAME_BEATS(FRAME_BEATS)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .m_img_tdata_o (tdata),
      .m_img_tuser_o (tuser),
      .m_img_tlast_o (tlast),
      .m_img_tvalid_o(tvalid),
      .m_img_tready_i(tready_i),
      .frame_abort_i (abort),
      .ev_frame_end_o(frame_end),
      .ev_drop_o     (drop),
      .empty_o       (empty),
      .beat_push     (u_dut.beat_push),
      .pixel_tag_q   (u_dut.pixel_tag_q)
  );

  // FIFO ROOM
  always_comb begin
    if (rst_ni) begin
      out_credit : assert (!u_dut.fifo_push || u_dut.fifo_ready);
    end
  end

  // RESET AT START
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

endmodule

// Miter of npa_post_out against its mutant m25, with the output FIFO's RAM cut.
module npa_post_out_m25_miter
  import npa_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [4:0] decim_i,
    input logic desc_valid_i,
    input rec_desc_t desc_i,
    input logic valid_i,
    input slot_tag_t tag_i,
    input logic [NIdxW-1:0] index_i,
    input logic item_i,
    input logic final_i,
    input logic [EnvW-1:0] gained_i,
    input logic [EnvW-1:0] ungained_i,
    input logic [SampleW-1:0] sample_i,
    input logic [SampleW:0] key_i,
    input logic m_rec_tready_i
);

  // OUTPUTS OF BOTH COPIES
  logic original_env_valid;
  logic mutant_env_valid;
  slot_tag_t original_env_tag;
  slot_tag_t mutant_env_tag;
  logic [EnvW-1:0] original_env_gained;
  logic [EnvW-1:0] mutant_env_gained;
  logic [EnvW-1:0] original_env_ungained;
  logic [EnvW-1:0] mutant_env_ungained;
  logic original_env_trunc;
  logic mutant_env_trunc;
  logic [AxisDw-1:0] original_m_rec_tdata;
  logic [AxisDw-1:0] mutant_m_rec_tdata;
  logic [TuserW-1:0] original_m_rec_tuser;
  logic [TuserW-1:0] mutant_m_rec_tuser;
  logic original_m_rec_tlast;
  logic mutant_m_rec_tlast;
  logic original_m_rec_tvalid;
  logic mutant_m_rec_tvalid;
  logic original_desc_held;
  logic mutant_desc_held;
  logic original_retire;
  logic mutant_retire;
  logic original_ev_trunc;
  logic mutant_ev_trunc;
  logic original_ev_lost;
  logic mutant_ev_lost;

  npa_post_out #(
      .NBEAM(NBEAM)
  ) u_original (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .decim_i(decim_i),
      .desc_valid_i(desc_valid_i),
      .desc_i(desc_i),
      .valid_i(valid_i),
      .tag_i(tag_i),
      .index_i(index_i),
      .item_i(item_i),
      .final_i(final_i),
      .gained_i(gained_i),
      .ungained_i(ungained_i),
      .sample_i(sample_i),
      .key_i(key_i),
      .m_rec_tready_i(m_rec_tready_i),
      .env_valid_o(original_env_valid),
      .env_tag_o(original_env_tag),
      .env_gained_o(original_env_gained),
      .env_ungained_o(original_env_ungained),
      .env_trunc_o(original_env_trunc),
      .m_rec_tdata_o(original_m_rec_tdata),
      .m_rec_tuser_o(original_m_rec_tuser),
      .m_rec_tlast_o(original_m_rec_tlast),
      .m_rec_tvalid_o(original_m_rec_tvalid),
      .desc_held_o(original_desc_held),
      .retire_o(original_retire),
      .ev_trunc_o(original_ev_trunc),
      .ev_lost_o(original_ev_lost)
  );

  npa_post_out_m25 #(
      .NBEAM(NBEAM)
  ) u_mutant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .decim_i(decim_i),
      .desc_valid_i(desc_valid_i),
      .desc_i(desc_i),
      .valid_i(valid_i),
      .tag_i(tag_i),
      .index_i(index_i),
      .item_i(item_i),
      .final_i(final_i),
      .gained_i(gained_i),
      .ungained_i(ungained_i),
      .sample_i(sample_i),
      .key_i(key_i),
      .m_rec_tready_i(m_rec_tready_i),
      .env_valid_o(mutant_env_valid),
      .env_tag_o(mutant_env_tag),
      .env_gained_o(mutant_env_gained),
      .env_ungained_o(mutant_env_ungained),
      .env_trunc_o(mutant_env_trunc),
      .m_rec_tdata_o(mutant_m_rec_tdata),
      .m_rec_tuser_o(mutant_m_rec_tuser),
      .m_rec_tlast_o(mutant_m_rec_tlast),
      .m_rec_tvalid_o(mutant_m_rec_tvalid),
      .desc_held_o(mutant_desc_held),
      .retire_o(mutant_retire),
      .ev_trunc_o(mutant_ev_trunc),
      .ev_lost_o(mutant_ev_lost)
  );

  // FIFO RAM CUT
  // The proof script removes the RAM wrapper and drives the read data of both copies from one
  // free input, which stands for any memory contents. Their requests must match in every
  // cycle, so the two memories would hold the same contents. A request field is compared
  // only when the RAM uses it.
  logic same_ram;

  assign same_ram =
      u_original.u_fifo.g_ram.ram_write == u_mutant.u_fifo.g_ram.ram_write &&
      u_original.u_fifo.g_ram.ram_read == u_mutant.u_fifo.g_ram.ram_read &&
      (!u_original.u_fifo.g_ram.ram_write ||
       (u_original.u_fifo.g_ram.wptr_q == u_mutant.u_fifo.g_ram.wptr_q &&
        u_original.u_fifo.in_data_i == u_mutant.u_fifo.in_data_i)) &&
      (!u_original.u_fifo.g_ram.ram_read ||
       u_original.u_fifo.g_ram.rptr_q == u_mutant.u_fifo.g_ram.rptr_q);

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // EQUAL OUTPUTS
  logic [12:0] same;

  assign same[0]  = original_env_valid == mutant_env_valid;
  assign same[1]  = original_env_tag == mutant_env_tag;
  assign same[2]  = original_env_gained == mutant_env_gained;
  assign same[3]  = original_env_ungained == mutant_env_ungained;
  assign same[4]  = original_env_trunc == mutant_env_trunc;
  assign same[5]  = original_m_rec_tdata == mutant_m_rec_tdata;
  assign same[6]  = original_m_rec_tuser == mutant_m_rec_tuser;
  assign same[7]  = original_m_rec_tlast == mutant_m_rec_tlast;
  assign same[8]  = original_m_rec_tvalid == mutant_m_rec_tvalid;
  assign same[9]  = original_desc_held == mutant_desc_held;
  assign same[10] = original_retire == mutant_retire;
  assign same[11] = original_ev_trunc == mutant_ev_trunc;
  assign same[12] = original_ev_lost == mutant_ev_lost;

  always_comb begin
    assert (&same && same_ram);
  end

endmodule

// Two TCG stages, one fed the reset table of npa_regs_shadow and one that of its mutant m01.

// The miter checks replace the second stage by a faulty copy named in NPA_MUTANT. The proofs leave
// it unset, so both stages are the original.
`ifndef NPA_MUTANT
`define NPA_MUTANT npa_post_tcg
`endif

module npa_post_tcg_m01_miter
  import npa_pkg::*;
  import npa_m01_pkg::*;
#(
    parameter int unsigned CLK_PER_SAMPLE = 4,
    parameter bit          GAIN_PATH      = 1'b0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          commit_i,
    input tcg_point_t  [  TcgPoints-1:0] table_i,      // active table once committed
    input logic        [           14:0] rec_len_i,
    input logic                          env_mode_i,
    input logic                          valid_i,
    input slot_tag_t                     tag_i,
    input logic        [       EnvW-1:0] magnitude_i,
    input logic signed [BeamSampleW-1:0] inphase_i
);

  // RESET AT START
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // ACTIVE TABLES
  // The shadow register half (npa_regs_shadow_m01_miter) proves that each copy holds its own
  // reset table until the first commit after a reset, and that both hold the same table from
  // then on, and that the record length and output mode are equal. The shared table_i stands
  // for any common table, so it may change in every cycle.
  logic                       committed_q = 1'b0;
  logic                       committed;
  tcg_point_t [TcgPoints-1:0] original_table;
  tcg_point_t [TcgPoints-1:0] mutant_table;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
    end else if (commit_i) begin
      committed_q <= 1'b1;
    end
  end

  assign committed      = committed_q && rst_ni;
  assign original_table = committed ? table_i : OriginalResetTable;
  assign mutant_table   = committed ? table_i : MutantResetTable;

  // RECORD FRAMING
  // Every record opens with its first slot, and a settings commit waits until the last
  // record has left the post-processing chain, so after a reset or a commit the next sample
  // slot is a first slot.
  logic data_slot;
  logic need_start_q = 1'b1;

  assign data_slot = valid_i && tag_i.kind == SlotData;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      need_start_q <= 1'b1;
    end else if (data_slot && tag_i.first) begin
      need_start_q <= 1'b0;
    end else if (commit_i) begin
      need_start_q <= 1'b1;
    end
  end

  always_comb begin
    if ((need_start_q || commit_i) && data_slot) begin
      assume (tag_i.first);
    end
  end

  // TCG STAGES
  logic                      original_valid;
  logic                      mutant_valid;
  slot_tag_t                 original_tag;
  slot_tag_t                 mutant_tag;
  logic signed [  NIdxW-1:0] original_index;
  logic signed [  NIdxW-1:0] mutant_index;
  logic                      original_item;
  logic                      mutant_item;
  logic                      original_final;
  logic                      mutant_final;
  logic        [   EnvW-1:0] original_gained;
  logic        [   EnvW-1:0] mutant_gained;
  logic        [   EnvW-1:0] original_ungained;
  logic        [   EnvW-1:0] mutant_ungained;
  logic        [SampleW-1:0] original_sample;
  logic        [SampleW-1:0] mutant_sample;
  logic        [  SampleW:0] original_key;
  logic        [  SampleW:0] mutant_key;

  npa_post_tcg #(
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_original (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tcg_i      (original_table),
      .rec_len_i  (rec_len_i),
      .env_mode_i (env_mode_i),
      .valid_i    (valid_i),
      .tag_i      (tag_i),
      .magnitude_i(magnitude_i),
      .inphase_i  (inphase_i),
      .valid_o    (original_valid),
      .tag_o      (original_tag),
      .index_o    (original_index),
      .item_o     (original_item),
      .final_o    (original_final),
      .gained_o   (original_gained),
      .ungained_o (original_ungained),
      .sample_o   (original_sample),
      .key_o      (original_key)
  );

  `NPA_MUTANT #(
      .CLK_PER_SAMPLE(CLK_PER_SAMPLE)
  ) u_mutant (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tcg_i      (mutant_table),
      .rec_len_i  (rec_len_i),
      .env_mode_i (env_mode_i),
      .valid_i    (valid_i),
      .tag_i      (tag_i),
      .magnitude_i(magnitude_i),
      .inphase_i  (inphase_i),
      .valid_o    (mutant_valid),
      .tag_o      (mutant_tag),
      .index_o    (mutant_index),
      .item_o     (mutant_item),
      .final_o    (mutant_final),
      .gained_o   (mutant_gained),
      .ungained_o (mutant_ungained),
      .sample_o   (mutant_sample),
      .key_o      (mutant_key)
  );

  // INDUCTION INVARIANT
  // The point state of the gain accumulator (next point, loaded flag, slope point) differs
  // between the copies until the first record start after the first commit. Until the first
  // commit both reset tables have unity gain and zero slope at every point, so the gain stays
  // at unity from the first record start on. After a commit no sample reaches the accumulator
  // before the next record start, which aligns the point state. Every other register is equal.
  localparam logic [31:0] UnityGain = {16'd256, 16'h0000};

  logic aligned_q = 1'b0;
  logic record_start;
  logic slot_a_data;
  logic point_state_same;
  logic control_same;
  logic invariant;

  assign record_start = u_original.record_start;
  assign slot_a_data  = u_original.valid_a_q && u_original.tag_a_q.kind == SlotData;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aligned_q <= 1'b0;
    end else if (committed && record_start) begin
      aligned_q <= 1'b1;
    end
  end

  assign point_state_same = u_original.next_point_q == u_mutant.next_point_q
      && u_original.loaded_q == u_mutant.loaded_q
      && (!u_original.loaded_q || u_original.slope_point_q == u_mutant.slope_point_q);

  assign control_same = u_original.valid_a_q == u_mutant.valid_a_q
      && u_original.tag_a_q == u_mutant.tag_a_q && u_original.index_a_q == u_mutant.index_a_q
      && u_original.item_a_q == u_mutant.item_a_q && u_original.final_a_q == u_mutant.final_a_q
      && u_original.magnitude_a_q == u_mutant.magnitude_a_q
      && u_original.inphase_a_q == u_mutant.inphase_a_q && u_original.gain_q == u_mutant.gain_q
      && u_original.gain_index_q == u_mutant.gain_index_q
      && u_original.valid_b_q == u_mutant.valid_b_q && u_original.tag_b_q == u_mutant.tag_b_q
      && u_original.index_b_q == u_mutant.index_b_q && u_original.item_b_q == u_mutant.item_b_q
      && u_original.final_b_q == u_mutant.final_b_q
      && u_original.magnitude_b_q == u_mutant.magnitude_b_q
      && u_original.inphase_b_q == u_mutant.inphase_b_q
      && u_original.valid_side_q == u_mutant.valid_side_q
      && u_original.item_side_q == u_mutant.item_side_q
      && u_original.final_side_q == u_mutant.final_side_q
      && u_original.tag_side_q == u_mutant.tag_side_q
      && u_original.index_side_q == u_mutant.index_side_q
      && u_original.ungained_side_q == u_mutant.ungained_side_q;

  assign invariant = (!aligned_q || committed_q)
      && (committed_q || u_original.gain_q == UnityGain || need_start_q || record_start)
      && (!committed_q || aligned_q || need_start_q || record_start)
      && (!aligned_q || point_state_same) && (!need_start_q || !slot_a_data);

  // EQUAL OUTPUTS
  // The control half (GAIN_PATH = 0) proves the invariant by induction and compares the
  // outputs that bypass the gain multiply. Its register check holds in reset too, where the
  // flags of the miter are still stale. The gain path half (GAIN_PATH = 1) takes the proved
  // register check as given and compares every output, so the two copies of the multiply
  // pipeline are matched register by register.
  logic control_outputs_same;
  logic gain_outputs_same;

  assign control_outputs_same = original_valid == mutant_valid && original_tag == mutant_tag
      && original_index == mutant_index && original_item == mutant_item
      && original_final == mutant_final && original_ungained == mutant_ungained;
  assign gain_outputs_same = original_gained == mutant_gained && original_sample == mutant_sample
      && original_key == mutant_key;

  if (GAIN_PATH) begin : g_gain_path
    always_comb begin
      assume (control_same);
      assert (control_outputs_same && gain_outputs_same);
    end
  end else begin : g_control
    always_comb begin
      assert (control_same && control_outputs_same);
      if (rst_ni) begin
        assert (invariant);
      end
    end
  end

endmodule

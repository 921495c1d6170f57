// Key of the current command and where it lives. The key is the route
// itself, or a shorter length of it while we look for the covering route,
// and its hash gives the two candidate buckets, the filter word and bit
// positions, and the two counter beats. Both buckets are compared with the
// key, and the decision cycle picks the way that the command will write.
module jl_upd_loc #(
    parameter BF_WORD_AW   = 12,
    parameter HT_BUCKET_AW = 14
) (
    input wire clk,

    // configuration
    input wire [  31:0] csr_fcnt_base,
    input wire [  31:0] csr_lcnt_base,
    input wire [6263:0] csr_seed,

    // sequencer
    input wire [4:0] upd_state_q,
    input wire       upd_hash_done,
    input wire       upd_cover_q,
    input wire [6:0] upd_cover_len_q,

    // command
    input wire                    upd_family_q,
    input wire [             6:0] upd_len_q,
    input wire [            63:0] upd_prefix_q,
    input wire [             5:0] upd_lidx_q,
    input wire [             2:0] upd_loc_bank_q,
    input wire [HT_BUCKET_AW-1:0] upd_loc_bucket,
    input wire [             1:0] upd_loc_way_q,

    // filter word of a parity rewrite
    input wire                  upd_parity_start,
    input wire [           4:0] bf_upd_perr_bank,
    input wire [BF_WORD_AW-1:0] bf_upd_perr_word,

    // bucket reads
    input wire         prb_upd_done,
    input wire [351:0] prb_upd_rdata,
    input wire [  3:0] prb_upd_rerr,

    // relocation
    input wire                    upd_reloc_exec_done,
    input wire [             2:0] upd_reloc_final_bank,
    input wire [HT_BUCKET_AW-1:0] upd_reloc_final_bucket,
    input wire [             1:0] upd_reloc_final_way,

    // candidate buckets
    output wire [             3:0] upd_match_a_q,
    output wire [             3:0] upd_match_b_q,
    output wire [             3:0] upd_free_a_q,
    output wire [             3:0] upd_free_b_q,
    output wire                    upd_any_err_q,
    output reg  [             2:0] upd_bank_a_q,
    output reg  [HT_BUCKET_AW-1:0] upd_bucket_a_q,
    output reg  [             2:0] upd_bank_b_q,
    output reg  [HT_BUCKET_AW-1:0] upd_bucket_b_q,

    // way to write and covering route
    output reg [             2:0] upd_target_bank_q,
    output reg [HT_BUCKET_AW-1:0] upd_target_bucket_q,
    output reg [             1:0] upd_target_way_q,
    output reg [            64:0] upd_marker_q,
    output reg [             4:0] upd_cover_found_len_q,
    output reg [            19:0] upd_cover_nh_q,

    // filter word and counter beats
    output reg  [           4:0] upd_bf_bank_q,
    output reg  [BF_WORD_AW-1:0] upd_bf_word_q,
    output reg  [          35:0] upd_positions_q,
    output wire [          31:8] upd_lcnt_base,
    output reg  [          31:0] upd_faddr_q,
    output reg  [          31:0] upd_laddr_q
);

  // verilator lint_off UNUSEDPARAM
  // the shared includes carry every unit's constants and every state
  `include "jl_defs.vh"
  `include "jl_upd_states.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BEAT_LSB = 5;

  reg  [    JL_LEN_W-1:0] upd_key_len;
  wire [JL_HE_MARK_W-1:0] upd_key_marker_s2;
  // verilator lint_off UNUSEDSIGNAL
  // bucket and word fields are wider than a reduced table uses
  wire [   JL_HASH_W-1:0] upd_key_hash_s3;
  // verilator lint_on UNUSEDSIGNAL
  reg  [JL_HT_BANK_W-1:0] upd_offset;
  reg  [JL_HE_MARK_W-1:0] upd_cmp_marker_q;
  reg  [   JL_AXI_AW-1:0] upd_fcnt_base_q;
  reg  [   JL_AXI_AW-1:0] upd_lcnt_base_q;
  wire [ JL_HT_WAY_W-1:0] upd_match_way;
  wire [ JL_HT_WAY_W-1:0] upd_free_way;
  wire [     JL_NH_W-1:0] upd_match_nh;

  // key source: the route itself, or a shorter length while looking for the cover
  always @(*) begin
    upd_key_len = upd_cover_q ? upd_cover_len_q : upd_len_q;
  end

  jl_upd_key u_key (
      .clk          (clk),
      .key_len      (upd_key_len),
      .key_family   (upd_family_q),
      .key_prefix   (upd_prefix_q),
      .key_seed     (csr_seed),
      .key_marker_s2(upd_key_marker_s2),
      .key_hash_s3  (upd_key_hash_s3)
  );

  always @(*) begin
    upd_offset = upd_key_hash_s3[JL_H_HT_OFFSET_LSB+:JL_HT_BANK_W];
    if (upd_offset == {JL_HT_BANK_W{1'b0}}) begin
      upd_offset = {{(JL_HT_BANK_W - 1) {1'b0}}, 1'b1};
    end
  end

  // candidate buckets
  jl_upd_match u_match (
      .clk            (clk),
      .match_load_a   (prb_upd_done && upd_state_q == ST_READ_A),
      .match_load_b   (prb_upd_done && upd_state_q == ST_READ_B),
      .match_compare  (upd_state_q == ST_MATCH),
      .prb_upd_rdata  (prb_upd_rdata),
      .prb_upd_rerr   (prb_upd_rerr),
      .match_family   (upd_family_q),
      .match_marker   (upd_cmp_marker_q),
      .match_hit_a_q  (upd_match_a_q),
      .match_hit_b_q  (upd_match_b_q),
      .match_free_a_q (upd_free_a_q),
      .match_free_b_q (upd_free_b_q),
      .match_any_err_q(upd_any_err_q),
      .match_hit_way  (upd_match_way),
      .match_free_way (upd_free_way),
      .match_hit_nh   (upd_match_nh)
  );

  // the bases change only while the engine is idle, so a register in front
  // of the address adders costs nothing
  always @(posedge clk) begin
    upd_fcnt_base_q <= csr_fcnt_base;
    upd_lcnt_base_q <= csr_lcnt_base;
  end

  assign upd_lcnt_base = upd_lcnt_base_q[JL_AXI_AW-1:8];

  // hash fields and counter addresses
  always @(posedge clk) begin
    if (upd_hash_done) begin
      upd_bank_a_q     <= upd_key_hash_s3[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W];
      upd_bucket_a_q   <= upd_key_hash_s3[JL_H_HT_BUCKET_A_LSB+:HT_BUCKET_AW];
      upd_bank_b_q     <= upd_key_hash_s3[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W] ^ upd_offset;
      upd_bucket_b_q   <= upd_key_hash_s3[JL_H_HT_BUCKET_B_LSB+:HT_BUCKET_AW];
      upd_cmp_marker_q <= upd_key_marker_s2;
      if (!upd_cover_q) begin
        upd_marker_q <= upd_key_marker_s2;
        upd_bf_bank_q <= upd_key_hash_s3[JL_H_BF_BANK_LSB+:JL_BF_BANK_W];
        upd_bf_word_q <= upd_key_hash_s3[JL_H_BF_WORD_LSB+:BF_WORD_AW];
        upd_positions_q <= upd_key_hash_s3[JL_H_BF_BIT_LSB+:JL_BF_K*JL_BF_BIT_W];
        upd_faddr_q     <= upd_fcnt_base_q + {
          {(JL_AXI_AW - JL_BF_BANK_W - BF_WORD_AW - BEAT_LSB) {1'b0}},
          upd_key_hash_s3[JL_H_BF_BANK_LSB+:JL_BF_BANK_W],
          upd_key_hash_s3[JL_H_BF_WORD_LSB+:BF_WORD_AW],
          {BEAT_LSB{1'b0}}
        };
        upd_laddr_q     <= upd_lcnt_base_q + {
          {(JL_AXI_AW - 1 - JL_TOP_W - JL_LIDX_W - 2) {1'b0}},
          upd_family_q,
          upd_prefix_q[JL_PFX_W-1-:JL_TOP_W],
          upd_lidx_q,
          2'b00
        };
      end
    end else if (upd_state_q == ST_REPAIR) begin
      upd_faddr_q <= upd_fcnt_base_q + {
        {(JL_AXI_AW - JL_BF_BANK_W - BF_WORD_AW - BEAT_LSB) {1'b0}},
        upd_bf_bank_q,
        upd_bf_word_q,
        {BEAT_LSB{1'b0}}
      };
    end else if (upd_parity_start) begin
      upd_bf_bank_q <= bf_upd_perr_bank;
      upd_bf_word_q <= bf_upd_perr_word;
    end
  end

  // target way and cover route
  always @(posedge clk) begin
    if (upd_state_q == ST_DECIDE && upd_cover_q) begin
      // the route's own way stays put while we look for its cover
      upd_cover_nh_q        <= upd_match_nh;
      upd_cover_found_len_q <= upd_cover_len_q[JL_SLEN_W-1:0];
    end else if (upd_state_q == ST_DECIDE) begin
      if (upd_match_a_q != 4'd0 || upd_match_b_q == 4'd0 && upd_free_a_q != 4'd0) begin
        upd_target_bank_q   <= upd_bank_a_q;
        upd_target_bucket_q <= upd_bucket_a_q;
      end else begin
        upd_target_bank_q   <= upd_bank_b_q;
        upd_target_bucket_q <= upd_bucket_b_q;
      end
      upd_target_way_q <= (upd_match_a_q != 4'd0 || upd_match_b_q != 4'd0) ? upd_match_way : upd_free_way;
    end else if (upd_state_q == ST_CLEAR_READ) begin
      upd_target_bank_q   <= upd_loc_bank_q;
      upd_target_bucket_q <= upd_loc_bucket;
      upd_target_way_q    <= upd_loc_way_q;
    end else if (upd_state_q == ST_RELOC_EXEC && upd_reloc_exec_done) begin
      upd_target_bank_q   <= upd_reloc_final_bank;
      upd_target_bucket_q <= upd_reloc_final_bucket;
      upd_target_way_q    <= upd_reloc_final_way;
    end
  end

endmodule

// Query expander. The two oldest lookups sit in a window (w0 older, w1
// younger). Each cycle every bank takes up to two queries, w0 first, and a
// query issues when its rank among its lookup's still-pending queries in
// that bank is below the bank's grant. Ranks come precomputed from the input
// stages, so the grant per query is a small compare, and the selected
// queries are registered in a staging slot per bank and port before they
// are written into the bank queues. Bank queue room is tracked here as a
// credit count per bank.
module jl_bf_issue #(
    parameter BF_WORD_AW = 12,
    parameter RA_AW = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire               in_valid,
    input  wire [       47:0] in_mask,
    input  wire [(48*53)-1:0] in_hash,
    input  wire [ (48*6)-1:0] in_rank,
    input  wire [ (32*6)-1:0] in_count,
    input  wire               ra_ready,
    input  wire [  RA_AW-1:0] ra_id,
    output wire               in_take,

    input wire [(32*4)-1:0] bank_freed,

    output reg  [               63:0] stg_valid_q,
    output reg  [(64*BF_WORD_AW)-1:0] stg_word_q,
    output reg  [        (64*36)-1:0] stg_bits_q,
    output reg  [     (64*RA_AW)-1:0] stg_id_q,
    output reg  [         (64*6)-1:0] stg_len_q,
    output wire [         (32*4)-1:0] space
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RANK_W = 6;
  localparam SPACE_W = 4;
  localparam [SPACE_W-1:0] QUEUE_DEPTH = 4'd8;
  localparam BITS_W = JL_BF_K * JL_BF_BIT_W;
  localparam NPORT = 2 * JL_BF_BANKS;
  localparam HASH_W = JL_NLONG * JL_H_BF_W;

  integer                           b;
  integer                           i;
  integer                           p;

  // window state
  reg                               is_w0_valid_q;
  reg                               is_w1_valid_q;
  reg     [              RA_AW-1:0] is_w0_id_q;
  reg     [              RA_AW-1:0] is_w1_id_q;
  reg     [           JL_NLONG-1:0] is_w0_pend_q;
  reg     [           JL_NLONG-1:0] is_w1_pend_q;
  reg     [    JL_NLONG*RANK_W-1:0] is_w0_rr_q;
  reg     [    JL_NLONG*RANK_W-1:0] is_w1_rr_q;
  reg     [ JL_BF_BANKS*RANK_W-1:0] is_w0_rem_q;
  reg     [ JL_BF_BANKS*RANK_W-1:0] is_w1_rem_q;
  reg     [             HASH_W-1:0] is_w0_hash_q;
  reg     [             HASH_W-1:0] is_w1_hash_q;
  reg     [JL_BF_BANKS*SPACE_W-1:0] is_space_q;

  // grants per bank
  reg     [        JL_BF_BANKS-1:0] is_k0_ge1;
  reg     [        JL_BF_BANKS-1:0] is_k0_eq2;
  reg     [        JL_BF_BANKS-1:0] is_k1_ge1;
  reg     [        JL_BF_BANKS-1:0] is_k1_eq2;
  reg     [ JL_BF_BANKS*RANK_W-1:0] is_w0_rem_next;
  reg     [ JL_BF_BANKS*RANK_W-1:0] is_w1_rem_next;
  reg     [JL_BF_BANKS*SPACE_W-1:0] is_space_next;
  reg                               is_w0_done;

  // per-query issue
  reg     [           JL_NLONG-1:0] is_w0_pend_next;
  reg     [           JL_NLONG-1:0] is_w1_pend_next;
  reg     [    JL_NLONG*RANK_W-1:0] is_w0_rr_next;
  reg     [    JL_NLONG*RANK_W-1:0] is_w1_rr_next;

  // candidate data per bank and rank
  reg     [   NPORT*BF_WORD_AW-1:0] is_w0_cand_word;
  reg     [       NPORT*BITS_W-1:0] is_w0_cand_bits;
  reg     [       NPORT*RANK_W-1:0] is_w0_cand_len;
  reg     [   NPORT*BF_WORD_AW-1:0] is_w1_cand_word;
  reg     [       NPORT*BITS_W-1:0] is_w1_cand_bits;
  reg     [       NPORT*RANK_W-1:0] is_w1_cand_len;

  reg     [              NPORT-1:0] is_stg_valid;
  reg     [   NPORT*BF_WORD_AW-1:0] is_stg_word;
  reg     [       NPORT*BITS_W-1:0] is_stg_bits;
  reg     [        NPORT*RA_AW-1:0] is_stg_id;
  reg     [       NPORT*RANK_W-1:0] is_stg_len;

  reg     [       JL_BF_BANK_W-1:0] is_bank;
  reg     [             RANK_W-1:0] is_rr;
  reg     [             RANK_W-1:0] is_rem;
  reg     [            SPACE_W-1:0] is_sp;
  reg                               is_sp_ge1;
  reg                               is_sp_ge2;
  reg                               is_left_ge1;
  reg                               is_left_ge2;
  reg                               is_g1;
  reg                               is_g2;
  reg     [                    1:0] is_k;
  reg                               is_sel;

  wire                              is_w1_free;
  wire                              is_load;

  assign is_w1_free = is_w0_done || !is_w1_valid_q;
  assign is_load = in_valid && ra_ready && is_w1_free;
  assign in_take = is_load;
  assign space = is_space_q;

  // bank grants, w0 first
  always @* begin
    is_w0_done = 1'b1;
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      is_sp = is_space_q[b*SPACE_W+:SPACE_W];
      is_sp_ge1 = (is_sp != {SPACE_W{1'b0}});
      is_sp_ge2 = (is_sp[SPACE_W-1:1] != {(SPACE_W - 1) {1'b0}});
      is_rem = is_w0_rem_q[b*RANK_W+:RANK_W];
      is_k0_ge1[b] = is_w0_valid_q && (is_rem != {RANK_W{1'b0}}) && is_sp_ge1;
      is_k0_eq2[b] = is_w0_valid_q && (is_rem[RANK_W-1:1] != {(RANK_W - 1) {1'b0}}) && is_sp_ge2;
      is_left_ge1 = (is_sp_ge2 && !is_k0_eq2[b]) || (is_sp_ge1 && !is_k0_ge1[b]);
      is_left_ge2 = is_sp_ge2 && !is_k0_ge1[b];
      is_k = {is_k0_eq2[b], is_k0_ge1[b] && !is_k0_eq2[b]};
      is_w0_rem_next[b*RANK_W+:RANK_W] = is_rem - {{(RANK_W - 2) {1'b0}}, is_k};
      if (is_w0_rem_next[b*RANK_W+:RANK_W] != {RANK_W{1'b0}}) begin
        is_w0_done = 1'b0;
      end
      is_rem = is_w1_rem_q[b*RANK_W+:RANK_W];
      is_k1_ge1[b] = is_w1_valid_q && (is_rem != {RANK_W{1'b0}}) && is_left_ge1;
      is_k1_eq2[b] = is_w1_valid_q && (is_rem[RANK_W-1:1] != {(RANK_W - 1) {1'b0}}) && is_left_ge2;
      is_k = {is_k1_eq2[b], is_k1_ge1[b] && !is_k1_eq2[b]};
      is_w1_rem_next[b*RANK_W+:RANK_W] = is_rem - {{(RANK_W - 2) {1'b0}}, is_k};
      is_space_next[b*SPACE_W+:SPACE_W] = is_sp
          - {{(SPACE_W - 1) {1'b0}}, is_k0_ge1[b]} - {{(SPACE_W - 1) {1'b0}}, is_k0_eq2[b]}
          - {{(SPACE_W - 1) {1'b0}}, is_k1_ge1[b]} - {{(SPACE_W - 1) {1'b0}}, is_k1_eq2[b]}
          + bank_freed[b*SPACE_W+:SPACE_W];
    end
    if (!is_w0_valid_q) begin
      is_w0_done = 1'b1;
    end
  end

  // per-query issue and rank update
  always @* begin
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      is_bank = is_w0_hash_q[i*JL_H_BF_W+JL_H_BF_BANK_LSB+:JL_BF_BANK_W];
      is_rr = is_w0_rr_q[i*RANK_W+:RANK_W];
      is_g1 = is_k0_ge1[is_bank];
      is_g2 = is_k0_eq2[is_bank];
      is_w0_pend_next[i] = is_w0_pend_q[i] &&
          !((is_rr == 6'd0 && is_g1) || (is_rr == 6'd1 && is_g2));
      is_w0_rr_next[i*RANK_W+:RANK_W] = is_rr - {{(RANK_W - 2) {1'b0}}, is_g2, is_g1 && !is_g2};

      is_bank = is_w1_hash_q[i*JL_H_BF_W+JL_H_BF_BANK_LSB+:JL_BF_BANK_W];
      is_rr = is_w1_rr_q[i*RANK_W+:RANK_W];
      is_g1 = is_k1_ge1[is_bank];
      is_g2 = is_k1_eq2[is_bank];
      is_w1_pend_next[i] = is_w1_pend_q[i] &&
          !((is_rr == 6'd0 && is_g1) || (is_rr == 6'd1 && is_g2));
      is_w1_rr_next[i*RANK_W+:RANK_W] = is_rr - {{(RANK_W - 2) {1'b0}}, is_g2, is_g1 && !is_g2};
    end
  end

  // candidates: the pending query of rank 0 and rank 1 in each bank
  always @* begin
    is_w0_cand_word = {(NPORT * BF_WORD_AW) {1'b0}};
    is_w0_cand_bits = {(NPORT * BITS_W) {1'b0}};
    is_w0_cand_len  = {(NPORT * RANK_W) {1'b0}};
    is_w1_cand_word = {(NPORT * BF_WORD_AW) {1'b0}};
    is_w1_cand_bits = {(NPORT * BITS_W) {1'b0}};
    is_w1_cand_len  = {(NPORT * RANK_W) {1'b0}};
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      for (p = 0; p < 2; p = p + 1) begin
        for (i = 0; i < JL_NLONG; i = i + 1) begin
          is_sel = is_w0_pend_q[i] &&
              is_w0_hash_q[i*JL_H_BF_W+JL_H_BF_BANK_LSB+:JL_BF_BANK_W] == b[JL_BF_BANK_W-1:0] &&
              is_w0_rr_q[i*RANK_W+:RANK_W] == p[RANK_W-1:0];
          is_w0_cand_word[(b*2+p)*BF_WORD_AW+:BF_WORD_AW] =
              is_w0_cand_word[(b*2+p)*BF_WORD_AW+:BF_WORD_AW] |
              ({BF_WORD_AW{is_sel}} & is_w0_hash_q[i*JL_H_BF_W+JL_H_BF_WORD_LSB+:BF_WORD_AW]);
          is_w0_cand_bits[(b*2+p)*BITS_W+:BITS_W] = is_w0_cand_bits[(b*2+p)*BITS_W+:BITS_W] |
              ({BITS_W{is_sel}} & is_w0_hash_q[i*JL_H_BF_W+JL_H_BF_BIT_LSB+:BITS_W]);
          is_w0_cand_len[(b*2+p)*RANK_W+:RANK_W] = is_w0_cand_len[(b*2+p)*RANK_W+:RANK_W] |
              ({RANK_W{is_sel}} & i[RANK_W-1:0]);
          is_sel = is_w1_pend_q[i] &&
              is_w1_hash_q[i*JL_H_BF_W+JL_H_BF_BANK_LSB+:JL_BF_BANK_W] == b[JL_BF_BANK_W-1:0] &&
              is_w1_rr_q[i*RANK_W+:RANK_W] == p[RANK_W-1:0];
          is_w1_cand_word[(b*2+p)*BF_WORD_AW+:BF_WORD_AW] =
              is_w1_cand_word[(b*2+p)*BF_WORD_AW+:BF_WORD_AW] |
              ({BF_WORD_AW{is_sel}} & is_w1_hash_q[i*JL_H_BF_W+JL_H_BF_WORD_LSB+:BF_WORD_AW]);
          is_w1_cand_bits[(b*2+p)*BITS_W+:BITS_W] = is_w1_cand_bits[(b*2+p)*BITS_W+:BITS_W] |
              ({BITS_W{is_sel}} & is_w1_hash_q[i*JL_H_BF_W+JL_H_BF_BIT_LSB+:BITS_W]);
          is_w1_cand_len[(b*2+p)*RANK_W+:RANK_W] = is_w1_cand_len[(b*2+p)*RANK_W+:RANK_W] |
              ({RANK_W{is_sel}} & i[RANK_W-1:0]);
        end
      end
    end
  end

  // port assignment: port 0 takes the first granted query, port 1 the second
  always @* begin
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      is_stg_valid[b*2]   = is_k0_ge1[b] || is_k1_ge1[b];
      is_stg_valid[b*2+1] = is_k0_eq2[b] || is_k1_eq2[b] || (is_k0_ge1[b] && is_k1_ge1[b]);
      if (is_k0_ge1[b]) begin
        is_stg_word[(b*2)*BF_WORD_AW+:BF_WORD_AW] = is_w0_cand_word[(b*2)*BF_WORD_AW+:BF_WORD_AW];
        is_stg_bits[(b*2)*BITS_W+:BITS_W] = is_w0_cand_bits[(b*2)*BITS_W+:BITS_W];
        is_stg_len[(b*2)*RANK_W+:RANK_W] = is_w0_cand_len[(b*2)*RANK_W+:RANK_W];
        is_stg_id[(b*2)*RA_AW+:RA_AW] = is_w0_id_q;
      end else begin
        is_stg_word[(b*2)*BF_WORD_AW+:BF_WORD_AW] = is_w1_cand_word[(b*2)*BF_WORD_AW+:BF_WORD_AW];
        is_stg_bits[(b*2)*BITS_W+:BITS_W] = is_w1_cand_bits[(b*2)*BITS_W+:BITS_W];
        is_stg_len[(b*2)*RANK_W+:RANK_W] = is_w1_cand_len[(b*2)*RANK_W+:RANK_W];
        is_stg_id[(b*2)*RA_AW+:RA_AW] = is_w1_id_q;
      end
      if (is_k0_eq2[b]) begin
        is_stg_word[(b*2+1)*BF_WORD_AW+:BF_WORD_AW] =
            is_w0_cand_word[(b*2+1)*BF_WORD_AW+:BF_WORD_AW];
        is_stg_bits[(b*2+1)*BITS_W+:BITS_W] = is_w0_cand_bits[(b*2+1)*BITS_W+:BITS_W];
        is_stg_len[(b*2+1)*RANK_W+:RANK_W] = is_w0_cand_len[(b*2+1)*RANK_W+:RANK_W];
        is_stg_id[(b*2+1)*RA_AW+:RA_AW] = is_w0_id_q;
      end else if (is_k0_ge1[b]) begin
        is_stg_word[(b*2+1)*BF_WORD_AW+:BF_WORD_AW] = is_w1_cand_word[(b*2)*BF_WORD_AW+:BF_WORD_AW];
        is_stg_bits[(b*2+1)*BITS_W+:BITS_W] = is_w1_cand_bits[(b*2)*BITS_W+:BITS_W];
        is_stg_len[(b*2+1)*RANK_W+:RANK_W] = is_w1_cand_len[(b*2)*RANK_W+:RANK_W];
        is_stg_id[(b*2+1)*RA_AW+:RA_AW] = is_w1_id_q;
      end else begin
        is_stg_word[(b*2+1)*BF_WORD_AW+:BF_WORD_AW] =
            is_w1_cand_word[(b*2+1)*BF_WORD_AW+:BF_WORD_AW];
        is_stg_bits[(b*2+1)*BITS_W+:BITS_W] = is_w1_cand_bits[(b*2+1)*BITS_W+:BITS_W];
        is_stg_len[(b*2+1)*RANK_W+:RANK_W] = is_w1_cand_len[(b*2+1)*RANK_W+:RANK_W];
        is_stg_id[(b*2+1)*RA_AW+:RA_AW] = is_w1_id_q;
      end
    end
  end

  // window control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_w0_valid_q <= 1'b0;
      is_w1_valid_q <= 1'b0;
      is_w0_pend_q  <= {JL_NLONG{1'b0}};
      is_w1_pend_q  <= {JL_NLONG{1'b0}};
      is_w0_rem_q   <= {(JL_BF_BANKS * RANK_W) {1'b0}};
      is_w1_rem_q   <= {(JL_BF_BANKS * RANK_W) {1'b0}};
      is_space_q    <= {JL_BF_BANKS{QUEUE_DEPTH}};
      stg_valid_q   <= {NPORT{1'b0}};
    end else begin
      is_space_q  <= is_space_next;
      stg_valid_q <= is_stg_valid;
      if (is_w0_done) begin
        is_w0_valid_q <= is_w1_valid_q;
        is_w0_pend_q  <= is_w1_pend_next;
        is_w0_rem_q   <= is_w1_rem_next;
      end else begin
        is_w0_pend_q <= is_w0_pend_next;
        is_w0_rem_q  <= is_w0_rem_next;
      end
      if (is_w1_free) begin
        is_w1_valid_q <= is_load;
        is_w1_pend_q  <= is_load ? in_mask : {JL_NLONG{1'b0}};
        is_w1_rem_q   <= is_load ? in_count : {(JL_BF_BANKS * RANK_W) {1'b0}};
      end else begin
        is_w1_pend_q <= is_w1_pend_next;
        is_w1_rem_q  <= is_w1_rem_next;
      end
    end
  end

  // window data
  always @(posedge clk) begin
    if (is_w0_done) begin
      is_w0_id_q   <= is_w1_id_q;
      is_w0_rr_q   <= is_w1_rr_next;
      is_w0_hash_q <= is_w1_hash_q;
    end else begin
      is_w0_rr_q <= is_w0_rr_next;
    end
    if (is_load) begin
      is_w1_id_q   <= ra_id;
      is_w1_rr_q   <= in_rank;
      is_w1_hash_q <= in_hash;
    end else if (!is_w1_free) begin
      is_w1_rr_q <= is_w1_rr_next;
    end
    stg_word_q <= is_stg_word;
    stg_bits_q <= is_stg_bits;
    stg_id_q   <= is_stg_id;
    stg_len_q  <= is_stg_len;
  end

endmodule

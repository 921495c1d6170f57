// Filter query packing. Each queried length of an arriving lookup gets its
// rank, longest length first, and rank r becomes the query of lane
// (w + r) mod 32, the lane's first query for r < 32 and its second for
// r >= 32, where w is the stream position after the lookup before. The pack
// register holds the 64 queries with their reassembly tags and the record
// that reassembly allocates. A lookup that repeats the one before it is a
// follower and issues no query.
module jl_bf_pack #(
    parameter RA_AW = 6,
    parameter POS_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire               in_valid,
    input wire [        6:0] in_slot,
    input wire               in_family,
    input wire [       63:0] in_prefix,
    input wire [(48*53)-1:0] in_hash,
    input wire [       47:0] in_same,
    input wire [       47:0] in_mask,
    input wire               in_uncorrectable,
    input wire               in_short_valid,
    input wire [        4:0] in_short_len,
    input wire [       19:0] in_short_nh,

    output reg               pk_valid_q,
    output reg [       63:0] pk_query_valid_q,
    output reg [(64*62)-1:0] pk_query_q,
    output reg [  POS_W-1:0] pk_wpos_q,
    output reg [  RA_AW-1:0] pk_entry_q,
    output reg [        2:0] pk_span_q,
    output reg [        5:0] pk_total_q,
    output reg               pk_follow_q,
    output reg [       47:0] pk_queried_q,
    output reg [       98:0] pk_ctx_q,
    output reg [        6:0] pk_pcredit_q,
    output reg [        5:0] pk_qcredit_q,
    output reg [        2:0] pk_ecredit_q
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 32;
  localparam LANE_W = 5;
  localparam NQUERY = 2 * LANES;
  localparam RANK_W = 6;
  localparam HW = JL_H_BF_W;
  localparam TAG_W = 9;
  localparam SLOT_W = 3;
  localparam ENTRY_W = TAG_W - SLOT_W;
  localparam QUERY_W = TAG_W + HW;
  localparam [JL_NLONG-1:0] V4_LENGTHS = {{(JL_NLONG - JL_NLONG_V4) {1'b0}}, {JL_NLONG_V4{1'b1}}};
  localparam [5:0] V4_QUERIES = JL_NLONG_V4;
  localparam [5:0] V6_QUERIES = JL_NLONG;
  localparam [2:0] V4_ENTRIES = 3'd2;
  localparam [2:0] V6_ENTRIES = 3'd6;
  localparam MAX_SPAN = 6;

  integer                       i;
  integer                       j;

  reg     [       JL_NLONG-1:0] pk_prev_q;
  reg     [          RA_AW-1:0] pk_next_entry_q;

  reg     [       JL_NLONG-1:0] pk_lengths;
  reg     [       JL_NLONG-1:0] pk_queried;
  wire    [JL_NLONG*RANK_W-1:0] pk_rank_v6;
  // only the ranks of the IPv4 lengths are taken from the IPv4 count
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [JL_NLONG*RANK_W-1:0] pk_rank_v4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [         RANK_W-1:0] pk_count_v6;
  wire    [         RANK_W-1:0] pk_count_v4;
  reg     [JL_NLONG*RANK_W-1:0] pk_rank;
  reg     [         RANK_W-1:0] pk_count;
  reg     [         RANK_W-1:0] pk_total;
  reg     [          RA_AW-1:0] pk_entry_next;
  reg                           pk_follow;
  reg     [                2:0] pk_span;
  reg     [         RANK_W-1:0] pk_issued;
  reg     [         RANK_W-1:0] pk_reserve;

  reg     [   LANES*LANE_W-1:0] pk_target;
  reg     [          RA_AW-1:0] pk_entry_at;
  reg     [        ENTRY_W-1:0] pk_tag_entry;
  reg                           pk_hit;
  reg     [         NQUERY-1:0] pk_sel_valid;
  reg     [      NQUERY*HW-1:0] pk_sel_hash;
  reg     [   NQUERY*TAG_W-1:0] pk_sel_tag;
  reg     [ NQUERY*QUERY_W-1:0] pk_query;

  // queried lengths: the family's mask bits, none for an uncorrectable entry
  always @* begin
    pk_lengths = in_mask & (in_family ? {JL_NLONG{1'b1}} : V4_LENGTHS);
    pk_queried = pk_lengths & {JL_NLONG{!in_uncorrectable}};
  end

  // The ranks are taken on the mask as it arrives, once over all 48 lengths
  // and once over the IPv4 lengths alone, and the family picks one at the
  // end. The family and uncorrectable flags fan out to every length, so they
  // are kept off the rank path and act only at this select, the valid bits
  // and the totals.
  jl_bf_rank u_rank (
      .queried(in_mask),
      .rank   (pk_rank_v6),
      .total  (pk_count_v6)
  );

  jl_bf_rank u_rank_v4 (
      .queried(in_mask & V4_LENGTHS),
      .rank   (pk_rank_v4),
      .total  (pk_count_v4)
  );

  always @* begin
    pk_rank = pk_rank_v6;
    pk_rank[0+:JL_NLONG_V4*RANK_W] = in_family ? pk_rank_v6[0+:JL_NLONG_V4*RANK_W] :
        pk_rank_v4[0+:JL_NLONG_V4*RANK_W];
    pk_count = in_family ? pk_count_v6 : pk_count_v4;
  end

  // follower: same non-empty lengths as the lookup before, same prefix at each of them
  always @* begin
    pk_follow = in_valid && !in_uncorrectable && (pk_lengths != {JL_NLONG{1'b0}}) &&
        (pk_lengths == pk_prev_q) && ((pk_lengths & ~in_same) == {JL_NLONG{1'b0}});
    pk_total = in_uncorrectable ? {RANK_W{1'b0}} : pk_count;
    pk_span = (pk_follow || pk_total == {RANK_W{1'b0}}) ? 3'd1 : pk_total[5:3] +
        {2'b00, pk_total[2:0] != 3'd0};
    pk_issued = pk_follow ? {RANK_W{1'b0}} : pk_total;
    pk_reserve = in_family ? V6_QUERIES : V4_QUERIES;
  end

  // next entry pointer for each span, ahead of the span itself
  always @* begin
    pk_entry_next = pk_next_entry_q;
    for (j = 1; j <= MAX_SPAN; j = j + 1) begin
      if (pk_span == j[2:0]) begin
        pk_entry_next = pk_next_entry_q + j[RA_AW-1:0];
      end
    end
  end

  // Rank of each lane's query, (lane - w) mod 32, from the w register. The
  // lane compare then needs no adder behind the rank logic.
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      pk_target[j*LANE_W+:LANE_W] = j[LANE_W-1:0] - pk_wpos_q[LANE_W-1:0];
    end
  end

  // lane select: first query among all 48 lengths, second among lengths 17 to 32
  always @* begin
    pk_sel_valid = {NQUERY{1'b0}};
    pk_sel_hash  = {(NQUERY * HW) {1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      for (i = 0; i < JL_NLONG; i = i + 1) begin
        pk_hit = pk_lengths[i] && !pk_rank[i*RANK_W+LANE_W] &&
            (pk_rank[i*RANK_W+:LANE_W] == pk_target[j*LANE_W+:LANE_W]);
        pk_sel_valid[j] = pk_sel_valid[j] || pk_hit;
        pk_sel_hash[j*HW+:HW] = pk_sel_hash[j*HW+:HW] | ({HW{pk_hit}} & in_hash[i*HW+:HW]);
      end
      for (i = 0; i < JL_NLONG_V4; i = i + 1) begin
        pk_hit = pk_lengths[i] && pk_rank[i*RANK_W+LANE_W] &&
            (pk_rank[i*RANK_W+:LANE_W] == pk_target[j*LANE_W+:LANE_W]);
        pk_sel_valid[LANES+j] = pk_sel_valid[LANES+j] || pk_hit;
        pk_sel_hash[(LANES+j)*HW+:HW] = pk_sel_hash[(LANES+j)*HW+:HW] |
            ({HW{pk_hit}} & in_hash[i*HW+:HW]);
      end
    end
    pk_sel_valid = pk_sel_valid & {NQUERY{in_valid && !in_uncorrectable && !pk_follow}};
  end

  // tags: rank r goes to slot r mod 8 of entry e + r / 8
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      pk_entry_at = pk_next_entry_q + {{(RA_AW - 2) {1'b0}}, pk_target[j*LANE_W+SLOT_W+:2]};
      pk_tag_entry = {ENTRY_W{1'b0}};
      pk_tag_entry[RA_AW-1:0] = pk_entry_at;
      pk_sel_tag[j*TAG_W+:TAG_W] = {pk_tag_entry, pk_target[j*LANE_W+:SLOT_W]};
      pk_entry_at = pk_entry_at + {{(RA_AW - 3) {1'b0}}, 3'd4};
      pk_tag_entry[RA_AW-1:0] = pk_entry_at;
      pk_sel_tag[(LANES+j)*TAG_W+:TAG_W] = {pk_tag_entry, pk_target[j*LANE_W+:SLOT_W]};
    end
    for (j = 0; j < NQUERY; j = j + 1) begin
      pk_query[j*QUERY_W+:QUERY_W] = {pk_sel_tag[j*TAG_W+:TAG_W], pk_sel_hash[j*HW+:HW]};
    end
  end

  // pack register control, stream position, entry pointer and credit surpluses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_q       <= 1'b0;
      pk_query_valid_q <= {NQUERY{1'b0}};
      pk_wpos_q        <= {POS_W{1'b0}};
      pk_next_entry_q  <= {RA_AW{1'b0}};
      pk_prev_q        <= {JL_NLONG{1'b0}};
      pk_pcredit_q     <= 7'd0;
      pk_qcredit_q     <= 6'd0;
      pk_ecredit_q     <= 3'd0;
    end else begin
      pk_valid_q       <= in_valid;
      pk_query_valid_q <= pk_sel_valid;
      if (in_valid) begin
        pk_wpos_q       <= pk_wpos_q + {{(POS_W - RANK_W) {1'b0}}, pk_issued};
        pk_next_entry_q <= pk_entry_next;
        pk_prev_q       <= pk_queried;
        pk_pcredit_q    <= {1'b0, pk_reserve - pk_total};
        pk_qcredit_q    <= pk_reserve - pk_issued;
        pk_ecredit_q    <= (in_family ? V6_ENTRIES : V4_ENTRIES) - pk_span;
      end else begin
        pk_pcredit_q <= 7'd0;
        pk_qcredit_q <= 6'd0;
        pk_ecredit_q <= 3'd0;
      end
    end
  end

  // pack register data, loaded every cycle and read only with pk_valid_q
  always @(posedge clk) begin
    pk_query_q <= pk_query;
    pk_entry_q <= pk_next_entry_q;
    pk_span_q <= pk_span;
    pk_total_q <= pk_total;
    pk_follow_q <= pk_follow;
    pk_queried_q <= pk_queried;
    pk_ctx_q <= {
      in_uncorrectable, in_short_nh, in_short_len, in_short_valid, in_prefix, in_family, in_slot
    };
  end

endmodule

// Filter input packing. The hashes of a lookup's queried lengths go into
// slots by rank, longest first: ranks 0 to 15 on arrival, and ranks 8p to
// 8p+7 when the request unit replays the lookup's hashes for pass p (2 to 5).
// A lookup that repeats the one before it, as told by the request unit's
// same-prefix bits, is marked a follower and gets no slot.
module jl_bf_pack (
    input wire clk,
    input wire rst_n,

    input wire               in_valid,
    input wire               in_family,
    input wire [       47:0] in_mask,
    input wire               in_uncorrectable,
    input wire [(48*53)-1:0] in_hash,
    input wire [       47:0] in_same,
    input wire               in_replay,
    input wire [       47:0] in_replay_queried,
    input wire [        2:0] in_replay_pass,

    output reg  [       47:0] pk_queried,
    output wire [        5:0] pk_total,
    output reg  [        2:0] pk_span,
    output reg  [(16*53)-1:0] pk_slot_hash,
    output reg  [       15:0] pk_slot_valid,
    output reg                pk_follow,
    output reg  [        6:0] pk_credit_q
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSLOT = 16;
  localparam NPASS = 8;
  localparam RANK_W = 6;
  localparam [JL_NLONG-1:0] V4_LENGTHS = {{(JL_NLONG - JL_NLONG_V4) {1'b0}}, {JL_NLONG_V4{1'b1}}};

  integer                       i;
  integer                       j;

  reg     [       JL_NLONG-1:0] pk_prev_q;
  reg     [       JL_NLONG-1:0] pk_lengths;
  reg     [ NSLOT*JL_NLONG-1:0] pk_pick;
  reg     [         RANK_W-1:0] pk_base;
  reg     [         RANK_W-1:0] pk_want;
  wire    [JL_NLONG*RANK_W-1:0] pk_rank;

  // queried lengths of an arrival, or the lengths of the replayed lookup
  always @* begin
    pk_queried = in_mask & (in_family ? {JL_NLONG{1'b1}} : V4_LENGTHS) &
        {JL_NLONG{!in_uncorrectable}};
    pk_lengths = in_replay ? in_replay_queried : pk_queried;
    pk_base = in_replay ? {in_replay_pass, 3'b000} : {RANK_W{1'b0}};
  end

  jl_bf_rank u_rank (
      .queried(pk_lengths),
      .rank   (pk_rank),
      .total  (pk_total)
  );

  // follower: same non-empty lengths as the lookup before, same prefix at each of them
  always @* begin
    pk_follow = in_valid && (pk_queried != {JL_NLONG{1'b0}}) && (pk_queried == pk_prev_q) &&
        ((pk_queried & ~in_same) == {JL_NLONG{1'b0}});
    pk_span = (pk_follow || pk_total == {RANK_W{1'b0}}) ? 3'd1 : pk_total[5:3] +
        {2'b00, pk_total[2:0] != 3'd0};
  end

  // slot select
  always @* begin
    pk_slot_hash = {(NSLOT * JL_H_BF_W) {1'b0}};
    for (j = 0; j < NSLOT; j = j + 1) begin
      pk_want = pk_base | j[RANK_W-1:0];
      for (i = 0; i < JL_NLONG; i = i + 1) begin
        pk_pick[j*JL_NLONG+i] = pk_lengths[i] && (pk_rank[i*RANK_W+:RANK_W] == pk_want);
        pk_slot_hash[j*JL_H_BF_W+:JL_H_BF_W] = pk_slot_hash[j*JL_H_BF_W+:JL_H_BF_W] |
            ({JL_H_BF_W{pk_pick[j*JL_NLONG+i]}} & in_hash[i*JL_H_BF_W+:JL_H_BF_W]);
      end
      pk_slot_valid[j] = !pk_follow && (pk_total > pk_want) && (!in_replay || j < NPASS);
    end
  end

  // previous lookup's queried lengths
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_prev_q <= {JL_NLONG{1'b0}};
    end else if (in_valid) begin
      pk_prev_q <= pk_queried;
    end
  end

  // probe-work credits of the lengths not queried
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_credit_q <= 7'd0;
    end else if (in_valid) begin
      pk_credit_q <= (in_family ? JL_NLONG[6:0] : JL_NLONG_V4[6:0]) - {1'b0, pk_total};
    end else begin
      pk_credit_q <= 7'd0;
    end
  end

endmodule

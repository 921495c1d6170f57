// Filter input packing. The hashes of a lookup's eight longest queried
// lengths go into slots 0 to 7, longest first, and queried lengths past the
// eighth get no query. A lookup that repeats the one before it, as told by
// the request unit's same-prefix bits, is marked a follower and gets no slot.
module jl_bf_pack (
    input wire clk,
    input wire rst_n,

    input wire               in_valid,
    input wire               in_family,
    input wire [       47:0] in_mask,
    input wire               in_uncorrectable,
    input wire [(48*53)-1:0] in_hash,
    input wire [       47:0] in_same,

    output reg  [       47:0] pk_queried,
    output reg  [ (8*53)-1:0] pk_slot_hash,
    output reg  [        7:0] pk_slot_valid,
    output reg                pk_follow,
    output reg  [        6:0] pk_credit_q
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSLOT = 8;
  localparam CNT_W = 4;
  localparam [JL_NLONG-1:0] V4_LENGTHS = {{(JL_NLONG - JL_NLONG_V4) {1'b0}}, {JL_NLONG_V4{1'b1}}};

  integer                      i;
  integer                      j;

  reg     [      JL_NLONG-1:0] pk_prev_q;
  reg     [NSLOT*JL_NLONG-1:0] pk_pick;
  wire    [JL_NLONG*CNT_W-1:0] pk_above;
  wire    [               5:0] pk_total;

  // queried lengths
  always @* begin
    pk_queried = in_mask & (in_family ? {JL_NLONG{1'b1}} : V4_LENGTHS) &
        {JL_NLONG{!in_uncorrectable}};
  end

  jl_bf_rank u_rank (
      .queried(pk_queried),
      .above  (pk_above),
      .total  (pk_total)
  );

  // follower: same non-empty lengths as the lookup before, same prefix at each of them
  always @* begin
    pk_follow = in_valid && (pk_queried != {JL_NLONG{1'b0}}) && (pk_queried == pk_prev_q) &&
        ((pk_queried & ~in_same) == {JL_NLONG{1'b0}});
  end

  // slot select
  always @* begin
    pk_slot_hash = {(NSLOT * JL_H_BF_W) {1'b0}};
    for (j = 0; j < NSLOT; j = j + 1) begin
      for (i = 0; i < JL_NLONG; i = i + 1) begin
        pk_pick[j*JL_NLONG+i] = pk_queried[i] && (pk_above[i*CNT_W+:CNT_W] == j[CNT_W-1:0]);
        pk_slot_hash[j*JL_H_BF_W+:JL_H_BF_W] = pk_slot_hash[j*JL_H_BF_W+:JL_H_BF_W] |
            ({JL_H_BF_W{pk_pick[j*JL_NLONG+i]}} & in_hash[i*JL_H_BF_W+:JL_H_BF_W]);
      end
      pk_slot_valid[j] = !pk_follow && (pk_total > j[5:0]);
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

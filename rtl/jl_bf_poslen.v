// Positive lengths of a released lookup, from its positive slots in rank
// order. The rank of a queried length is the count of queried lengths in the
// groups of eight above its own plus those above it in its group, and the
// group counts are taken again here from the queried mask.
module jl_bf_poslen (
    input  wire [47:0] queried,
    input  wire [47:0] by_rank,
    output reg  [47:0] pos
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GROUP = 8;
  localparam NGROUP = JL_NLONG / GROUP;
  localparam RANK_W = 6;
  localparam LOCAL_W = 3;
  localparam SEG_W = JL_NLONG + GROUP;

  integer                     g;
  integer                     j;
  integer                     k;

  // queried lengths in each group, and in the groups above each group
  reg     [     NGROUP*4-1:0] pl_group_count;
  reg     [NGROUP*RANK_W-1:0] pl_above;
  reg     [       RANK_W-1:0] pl_pair_45;
  reg     [       RANK_W-1:0] pl_pair_23;

  always @* begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      pl_group_count[g*4+:4] = 4'd0;
      for (j = 0; j < GROUP; j = j + 1) begin
        pl_group_count[g*4+:4] = pl_group_count[g*4+:4] + {3'd0, queried[g*GROUP+j]};
      end
    end
    // sums of the groups above, no more than three adders deep
    pl_pair_45 = {2'b00, pl_group_count[4*4+:4]} + {2'b00, pl_group_count[5*4+:4]};
    pl_pair_23 = {2'b00, pl_group_count[2*4+:4]} + {2'b00, pl_group_count[3*4+:4]};
    pl_above[5*RANK_W+:RANK_W] = {RANK_W{1'b0}};
    pl_above[4*RANK_W+:RANK_W] = {2'b00, pl_group_count[5*4+:4]};
    pl_above[3*RANK_W+:RANK_W] = pl_pair_45;
    pl_above[2*RANK_W+:RANK_W] = pl_pair_45 + {2'b00, pl_group_count[3*4+:4]};
    pl_above[1*RANK_W+:RANK_W] = pl_pair_45 + pl_pair_23;
    pl_above[0*RANK_W+:RANK_W] = (pl_pair_45 + {2'b00, pl_group_count[1*4+:4]}) + pl_pair_23;
  end

  // the shifted slots, of which the low eight are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [  SEG_W-1:0] pl_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [  GROUP-1:0] pl_seg;
  reg [LOCAL_W-1:0] pl_local;

  // Ranks past the lookup's last slot never occur, so the zeros shifted in
  // are never selected.
  always @* begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      pl_shifted = {{GROUP{1'b0}}, by_rank} >> pl_above[g*RANK_W+:RANK_W];
      pl_seg = pl_shifted[GROUP-1:0];
      for (j = 0; j < GROUP; j = j + 1) begin
        pl_local = {LOCAL_W{1'b0}};
        for (k = j + 1; k < GROUP; k = k + 1) begin
          pl_local = pl_local + {{(LOCAL_W - 1) {1'b0}}, queried[g*GROUP+k]};
        end
        pos[g*GROUP+j] = queried[g*GROUP+j] && pl_seg[pl_local];
      end
    end
  end

endmodule

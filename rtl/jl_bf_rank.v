// Rank of each queried length: how many queried lengths lie above it,
// counted within groups of eight and across the groups above. Also the
// number of queried lengths and, for each group, the count of the groups
// above it.
module jl_bf_rank (
    input  wire [      47:0] queried,
    output reg  [(48*6)-1:0] rank,
    output reg  [       5:0] total,
    output reg  [ (6*6)-1:0] above
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GROUP = 8;
  localparam NGROUP = JL_NLONG / GROUP;
  localparam GC_W = 4;
  localparam RANK_W = 6;

  integer                   i;
  integer                   g;
  integer                   j;

  reg     [NGROUP*GC_W-1:0] rk_group_count;
  reg     [       GC_W-1:0] rk_acc;
  reg     [     RANK_W-1:0] rk_pair_01;
  reg     [     RANK_W-1:0] rk_pair_23;
  reg     [     RANK_W-1:0] rk_pair_45;
  reg     [     RANK_W-1:0] rk_upper;

  // Group counts, then sums of pairs, so that no count waits for more than
  // three adders in a row.
  always @* begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      rk_group_count[g*GC_W+:GC_W] =
          ({3'b000, queried[g*GROUP]} + {3'b000, queried[g*GROUP+1]} +
           {3'b000, queried[g*GROUP+2]} + {3'b000, queried[g*GROUP+3]}) +
          ({3'b000, queried[g*GROUP+4]} + {3'b000, queried[g*GROUP+5]} +
           {3'b000, queried[g*GROUP+6]} + {3'b000, queried[g*GROUP+7]});
    end
    rk_pair_01 = {2'b00, rk_group_count[0+:GC_W]} + {2'b00, rk_group_count[GC_W+:GC_W]};
    rk_pair_23 = {2'b00, rk_group_count[2*GC_W+:GC_W]} + {2'b00, rk_group_count[3*GC_W+:GC_W]};
    rk_pair_45 = {2'b00, rk_group_count[4*GC_W+:GC_W]} + {2'b00, rk_group_count[5*GC_W+:GC_W]};
    rk_upper = rk_pair_23 + rk_pair_45;
    total = rk_pair_01 + rk_upper;
    above[5*RANK_W+:RANK_W] = {RANK_W{1'b0}};
    above[4*RANK_W+:RANK_W] = {2'b00, rk_group_count[5*GC_W+:GC_W]};
    above[3*RANK_W+:RANK_W] = rk_pair_45;
    above[2*RANK_W+:RANK_W] = {2'b00, rk_group_count[3*GC_W+:GC_W]} + rk_pair_45;
    above[1*RANK_W+:RANK_W] = rk_upper;
    above[0*RANK_W+:RANK_W] = {2'b00, rk_group_count[GC_W+:GC_W]} + rk_upper;
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      rk_acc = {GC_W{1'b0}};
      for (j = i + 1; j < (i / GROUP + 1) * GROUP; j = j + 1) begin
        rk_acc = rk_acc + {{(GC_W - 1) {1'b0}}, queried[j]};
      end
      rank[i*RANK_W+:RANK_W] = above[(i/GROUP)*RANK_W+:RANK_W] + {{(RANK_W - GC_W) {1'b0}}, rk_acc};
    end
  end

endmodule

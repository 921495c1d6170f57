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
  reg     [     RANK_W-1:0] rk_sum;

  always @* begin
    total = {RANK_W{1'b0}};
    for (g = 0; g < NGROUP; g = g + 1) begin
      rk_acc = {GC_W{1'b0}};
      for (j = 0; j < GROUP; j = j + 1) begin
        rk_acc = rk_acc + {{(GC_W - 1) {1'b0}}, queried[g*GROUP+j]};
      end
      rk_group_count[g*GC_W+:GC_W] = rk_acc;
      total = total + {{(RANK_W - GC_W) {1'b0}}, rk_acc};
    end
    for (g = 0; g < NGROUP; g = g + 1) begin
      rk_sum = {RANK_W{1'b0}};
      for (j = g + 1; j < NGROUP; j = j + 1) begin
        rk_sum = rk_sum + {{(RANK_W - GC_W) {1'b0}}, rk_group_count[j*GC_W+:GC_W]};
      end
      above[g*RANK_W+:RANK_W] = rk_sum;
    end
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      rk_acc = {GC_W{1'b0}};
      for (j = i + 1; j < (i / GROUP + 1) * GROUP; j = j + 1) begin
        rk_acc = rk_acc + {{(GC_W - 1) {1'b0}}, queried[j]};
      end
      rank[i*RANK_W+:RANK_W] = above[(i/GROUP)*RANK_W+:RANK_W] + {{(RANK_W - GC_W) {1'b0}}, rk_acc};
    end
  end

endmodule

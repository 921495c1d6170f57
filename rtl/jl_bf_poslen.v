// Positive lengths of a released lookup, from its positive slots in rank
// order. The rank of a queried length is the count of queried lengths in the
// groups of eight above its own (group_above) plus those above it in its
// group.
module jl_bf_poslen (
    input  wire [47:0] queried,
    input  wire [47:0] by_rank,
    input  wire [35:0] group_above,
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

  integer               g;
  integer               j;
  integer               k;

  // the shifted slots, of which the low eight are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [  SEG_W-1:0] pl_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [  GROUP-1:0] pl_seg;
  reg     [LOCAL_W-1:0] pl_local;

  // Ranks past the lookup's last slot never occur, so the zeros shifted in
  // are never selected.
  always @* begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      pl_shifted = {{GROUP{1'b0}}, by_rank} >> group_above[g*RANK_W+:RANK_W];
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

// Slot rank of each queried length: how many queried lengths lie above it,
// saturated at 8, counted within groups of eight and across the groups
// above. Also the number of queried lengths.
module jl_bf_rank (
    input  wire [      47:0] queried,
    output reg  [(48*4)-1:0] above,
    output reg  [       5:0] total
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSLOT = 8;
  localparam GROUP = 8;
  localparam NGROUP = JL_NLONG / GROUP;
  localparam CNT_W = 4;
  localparam TOTAL_W = 6;
  localparam [CNT_W-1:0] SAT = NSLOT;

  integer                    i;
  integer                    g;
  integer                    j;

  reg     [NGROUP*CNT_W-1:0] rk_group_count;
  reg     [NGROUP*CNT_W-1:0] rk_group_above;
  reg     [       CNT_W-1:0] rk_acc;

  function [CNT_W-1:0] sat_add;
    input [CNT_W-1:0] a;
    input [CNT_W-1:0] b;
    reg [CNT_W:0] s;
    begin
      s = {1'b0, a} + {1'b0, b};
      sat_add = (s > {1'b0, SAT}) ? SAT : s[CNT_W-1:0];
    end
  endfunction

  always @* begin
    total = {TOTAL_W{1'b0}};
    for (g = 0; g < NGROUP; g = g + 1) begin
      rk_acc = {CNT_W{1'b0}};
      for (j = 0; j < GROUP; j = j + 1) begin
        rk_acc = rk_acc + {{(CNT_W - 1) {1'b0}}, queried[g*GROUP+j]};
      end
      rk_group_count[g*CNT_W+:CNT_W] = rk_acc;
      total = total + {{(TOTAL_W - CNT_W) {1'b0}}, rk_acc};
    end
    for (g = 0; g < NGROUP; g = g + 1) begin
      rk_acc = {CNT_W{1'b0}};
      for (j = g + 1; j < NGROUP; j = j + 1) begin
        rk_acc = sat_add(rk_acc, rk_group_count[j*CNT_W+:CNT_W]);
      end
      rk_group_above[g*CNT_W+:CNT_W] = rk_acc;
    end
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      rk_acc = {CNT_W{1'b0}};
      for (j = i + 1; j < (i / GROUP + 1) * GROUP; j = j + 1) begin
        rk_acc = rk_acc + {{(CNT_W - 1) {1'b0}}, queried[j]};
      end
      above[i*CNT_W+:CNT_W] = sat_add(rk_acc, rk_group_above[(i/GROUP)*CNT_W+:CNT_W]);
    end
  end

endmodule

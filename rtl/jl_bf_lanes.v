// Filter lane queues. Lane l holds the queries of stream positions l mod 32
// in order, takes up to two of them a cycle from the pack register and
// offers its oldest as head, or the pack register query directly when it is
// empty. The oldest unissued position of the stream is found from the number
// of queries each lane holds, and its advance is returned as query credits
// in the same cycle.
module jl_bf_lanes #(
    parameter ROWS  = 16,
    parameter POS_W = 10
) (
    input wire clk,
    input wire rst_n,

    // The pack register clears its query valid bits without a lookup, so
    // the load flag is left off the lane write and head paths.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire               in_load,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [       63:0] in_valid,
    input wire [(64*63)-1:0] in_query,
    input wire [  POS_W-1:0] in_wpos,

    output wire [       31:0] head_valid,
    output wire [(32*63)-1:0] head_query,
    input  wire [       31:0] head_pop,

    output reg  [       4:0] oldest_lane_q,
    output reg  [       8:0] qcredit_ret,
    output wire [(32*5)-1:0] lane_count
);

  localparam LANES = 32;
  localparam LANE_W = 5;
  localparam QUERY_W = 63;
  localparam CNT_W = 5;
  localparam HIGH_W = POS_W - LANE_W;

  integer                   l;
  integer                   n;
  integer                   m;

  // per-lane state, read by the oldest-position logic
  wire    [LANES*CNT_W-1:0] ln_count;
  wire    [      LANES-1:0] ln_first;
  wire    [      LANES-1:0] ln_second;

  // oldest position
  reg     [     HIGH_W-1:0] ln_oldest_high_q;
  reg     [LANES*CNT_W-1:0] ln_held;
  reg     [ LANES*ROWS-1:0] ln_at_least;
  reg     [       ROWS-1:0] ln_most;
  reg     [       ROWS-1:0] ln_most_edge;
  reg     [      CNT_W-1:0] ln_most_count;
  reg     [      LANES-1:0] ln_top;
  reg     [      LANES-1:0] ln_from_w;
  reg     [      LANES-1:0] ln_top_high;
  reg     [      LANES-1:0] ln_top_low;
  reg     [     LANE_W-1:0] ln_win_high;
  reg     [     LANE_W-1:0] ln_win_low;
  reg                       ln_wrap;
  reg     [      POS_W-1:0] ln_oldest;
  // the advance never exceeds 32
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [      POS_W-1:0] ln_advance;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ln_first   = in_valid[0+:LANES];
  assign ln_second  = in_valid[LANES+:LANES];
  assign lane_count = ln_count;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      reg  [ROWS*QUERY_W-1:0] ln_row_q;
      reg  [        ROWS-1:0] ln_wr_q;
      reg  [        ROWS-1:0] ln_rd_q;
      reg  [       CNT_W-1:0] ln_count_q;
      reg                     ln_empty_q;
      reg  [       CNT_W-1:0] ln_count_in;
      reg  [     QUERY_W-1:0] ln_head;
      reg  [        ROWS-1:0] ln_wr_first;
      reg  [        ROWS-1:0] ln_wr_second;
      wire [     QUERY_W-1:0] ln_query_first;
      wire [     QUERY_W-1:0] ln_query_second;

      assign ln_query_first  = in_query[gl*QUERY_W+:QUERY_W];
      assign ln_query_second = in_query[(LANES+gl)*QUERY_W+:QUERY_W];

      // Head: the row at the read pointer, or the pack register query of an
      // empty lane, as one AND-OR over seventeen sources.
      always @* begin
        ln_head = {QUERY_W{ln_empty_q}} & ln_query_first;
        for (m = 0; m < ROWS; m = m + 1) begin
          ln_head = ln_head | ({QUERY_W{ln_rd_q[m] && !ln_empty_q}} & ln_row_q[m*QUERY_W+:QUERY_W]);
        end
      end

      assign head_valid[gl] = !ln_empty_q || ln_first[gl];
      assign head_query[gl*QUERY_W+:QUERY_W] = ln_head;
      assign ln_count[gl*CNT_W+:CNT_W] = ln_count_q;

      // Every query is written, also one that an empty lane issues in the
      // cycle it arrives, whose row the read pointer then skips. The row
      // enables then do not wait for the late pop from the issue stage.
      always @* begin
        ln_wr_first  = ln_wr_q & {ROWS{ln_first[gl]}};
        ln_wr_second = {ln_wr_q[ROWS-2:0], ln_wr_q[ROWS-1]} & {ROWS{ln_second[gl]}};
      end

      // Pointers, count and empty flag. The count with this cycle's writes is
      // formed ahead of the late pop, which then only picks the outcome.
      always @* begin
        ln_count_in = ln_count_q + {{(CNT_W - 1) {1'b0}}, ln_first[gl]} +
            {{(CNT_W - 1) {1'b0}}, ln_second[gl]};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ln_wr_q    <= {{(ROWS - 1) {1'b0}}, 1'b1};
          ln_rd_q    <= {{(ROWS - 1) {1'b0}}, 1'b1};
          ln_count_q <= {CNT_W{1'b0}};
          ln_empty_q <= 1'b1;
        end else begin
          if (ln_second[gl]) begin
            ln_wr_q <= {ln_wr_q[ROWS-3:0], ln_wr_q[ROWS-1:ROWS-2]};
          end else if (ln_first[gl]) begin
            ln_wr_q <= {ln_wr_q[ROWS-2:0], ln_wr_q[ROWS-1]};
          end
          if (head_pop[gl]) begin
            ln_rd_q    <= {ln_rd_q[ROWS-2:0], ln_rd_q[ROWS-1]};
            ln_count_q <= ln_count_in - {{(CNT_W - 1) {1'b0}}, 1'b1};
            ln_empty_q <= (ln_count_in == {{(CNT_W - 1) {1'b0}}, 1'b1});
          end else begin
            ln_count_q <= ln_count_in;
            ln_empty_q <= (ln_count_in == {CNT_W{1'b0}});
          end
        end
      end

      // rows
      always @(posedge clk) begin
        for (m = 0; m < ROWS; m = m + 1) begin
          if (ln_wr_first[m]) begin
            ln_row_q[m*QUERY_W+:QUERY_W] <= ln_query_first;
          end else if (ln_wr_second[m]) begin
            ln_row_q[m*QUERY_W+:QUERY_W] <= ln_query_second;
          end
        end
      end
    end
  endgenerate

  // Oldest position. Lane l holds n queries, counting the pack register, at
  // positions N - 32n to N - 32, where N is the first position at or after
  // the write position w that falls in lane l. The oldest query is therefore
  // in a lane that holds the most, and among those in the first lane from
  // lane w mod 32 upward. The most held is found as a thermometer code, the
  // OR over the lanes of each lane's "holds at least n".
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      ln_held[l*CNT_W+:CNT_W] = ln_count[l*CNT_W+:CNT_W] +
          {{(CNT_W - 1) {1'b0}}, ln_first[l]} + {{(CNT_W - 1) {1'b0}}, ln_second[l]};
      for (n = 0; n < ROWS; n = n + 1) begin
        ln_at_least[l*ROWS+n] = (ln_held[l*CNT_W+:CNT_W] > n[CNT_W-1:0]);
      end
      ln_from_w[l] = (l[LANE_W-1:0] >= in_wpos[LANE_W-1:0]);
    end
    ln_most = {ROWS{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      ln_most = ln_most | ln_at_least[l*ROWS+:ROWS];
    end
    ln_most_edge  = ln_most & ~{1'b0, ln_most[ROWS-1:1]};
    ln_most_count = {CNT_W{1'b0}};
    for (n = 0; n < ROWS; n = n + 1) begin
      if (ln_most_edge[n]) begin
        ln_most_count = ln_most_count | (n[CNT_W-1:0] + 1'b1);
      end
    end
    for (l = 0; l < LANES; l = l + 1) begin
      ln_top[l] = (ln_most & ~ln_at_least[l*ROWS+:ROWS]) == {ROWS{1'b0}};
    end
  end

  // first lane of the most from lane w mod 32 upward, wrapping at 31
  always @* begin
    ln_top_high = ln_top & ln_from_w;
    ln_top_low  = ln_top & ~ln_from_w;
    ln_win_high = {LANE_W{1'b0}};
    ln_win_low  = {LANE_W{1'b0}};
    for (l = LANES - 1; l >= 0; l = l - 1) begin
      if (ln_top_high[l]) begin
        ln_win_high = l[LANE_W-1:0];
      end
      if (ln_top_low[l]) begin
        ln_win_low = l[LANE_W-1:0];
      end
    end
    ln_wrap = (ln_top_high == {LANES{1'b0}});
    ln_oldest[LANE_W-1:0] = ln_wrap ? ln_win_low : ln_win_high;
    ln_oldest[POS_W-1:LANE_W] = in_wpos[POS_W-1:LANE_W] + {{(HIGH_W - 1) {1'b0}}, ln_wrap} -
        ln_most_count[HIGH_W-1:0];
  end

  // The oldest position moves at most 32 a cycle, one pop a lane, and the
  // credit return is its advance.
  always @* begin
    ln_advance  = ln_oldest - {ln_oldest_high_q, oldest_lane_q};
    qcredit_ret = ln_advance[8:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_oldest_high_q <= {HIGH_W{1'b0}};
      oldest_lane_q    <= {LANE_W{1'b0}};
    end else begin
      ln_oldest_high_q <= ln_oldest[POS_W-1:LANE_W];
      oldest_lane_q    <= ln_oldest[LANE_W-1:0];
    end
  end

endmodule

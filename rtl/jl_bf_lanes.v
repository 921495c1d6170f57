// Filter lane queues. Lane l holds the queries of stream positions l mod 32
// in order, takes up to two of them a cycle from the pack register and
// offers its oldest as head, or the pack register query directly when it is
// empty. A query's row is its stream position over 32, so the two queries
// of a cycle go to an even and an odd row, and each half of the rows is
// written from one source. The oldest unissued position of the stream is
// found from the number of queries each lane holds, and its advance is
// returned as query credits in the same cycle.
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
    output wire [ (32*5)-1:0] head_bank,
    input  wire [       31:0] head_pop,

    output reg  [       4:0] oldest_lane_q,
    output reg  [       8:0] qcredit_ret,
    input  wire [       5:0] in_credit,
    output reg  [       8:0] credit_sum,
    output wire [(32*5)-1:0] lane_count
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 32;
  localparam LANE_W = 5;
  localparam QUERY_W = 63;
  localparam CNT_W = 5;
  localparam HIGH_W = POS_W - LANE_W;
  localparam HALF = ROWS / 2;
  localparam BANK_W = JL_BF_BANK_W;
  localparam BANK_LSB = JL_H_BF_BANK_LSB;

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
      reg  [HALF*QUERY_W-1:0] ln_even_n_q;
      reg  [HALF*QUERY_W-1:0] ln_odd_n_q;
      wire [HALF*QUERY_W-1:0] ln_even;
      wire [HALF*QUERY_W-1:0] ln_odd;
      reg  [        ROWS-1:0] ln_wr_q;
      reg  [        ROWS-1:0] ln_rd_q;
      reg  [       CNT_W-1:0] ln_count_q;
      reg                     ln_empty_q;
      reg  [      BANK_W-1:0] ln_bank_q;
      reg  [       CNT_W-1:0] ln_count_in;
      reg                     ln_wr_odd;
      reg  [     QUERY_W-1:0] ln_to_even;
      reg  [     QUERY_W-1:0] ln_to_odd;
      reg  [        ROWS-1:0] ln_wr;
      reg  [     QUERY_W-1:0] ln_row_head;
      reg  [      BANK_W-1:0] ln_row_next_bank;
      reg  [      BANK_W-1:0] ln_bank_pop;
      reg  [      BANK_W-1:0] ln_bank_stay;
      wire [     QUERY_W-1:0] ln_query_first;
      wire [     QUERY_W-1:0] ln_query_second;
      wire [      BANK_W-1:0] ln_bank_first;
      wire [      BANK_W-1:0] ln_bank_second;

      assign ln_even = ~ln_even_n_q;
      assign ln_odd = ~ln_odd_n_q;

      assign ln_query_first = in_query[gl*QUERY_W+:QUERY_W];
      assign ln_query_second = in_query[(LANES+gl)*QUERY_W+:QUERY_W];
      assign ln_bank_first = ln_query_first[BANK_LSB+:BANK_W];
      assign ln_bank_second = ln_query_second[BANK_LSB+:BANK_W];

      // Row m is at m / 2 of the even or the odd half. The write row's parity
      // decides which of the pair goes to which half.
      always @* begin
        ln_wr_odd = 1'b0;
        for (m = 1; m < ROWS; m = m + 2) begin
          ln_wr_odd = ln_wr_odd | ln_wr_q[m];
        end
        ln_to_even = ln_wr_odd ? ln_query_second : ln_query_first;
        ln_to_odd  = ln_wr_odd ? ln_query_first : ln_query_second;
      end

      // Every query is written, also one that an empty lane issues in the
      // cycle it arrives, whose row the read pointer then skips. The row
      // enables then do not wait for the late pop from the issue stage.
      always @* begin
        ln_wr = (ln_wr_q & {ROWS{ln_first[gl]}}) |
            ({ln_wr_q[ROWS-2:0], ln_wr_q[ROWS-1]} & {ROWS{ln_second[gl]}});
      end

      // head row by the read pointer, and the bank of the row after it
      always @* begin
        ln_row_head = {QUERY_W{1'b0}};
        ln_row_next_bank = {BANK_W{1'b0}};
        for (m = 0; m < HALF; m = m + 1) begin
          ln_row_head = ln_row_head | ({QUERY_W{ln_rd_q[2*m]}} & ln_even[m*QUERY_W+:QUERY_W]) |
              ({QUERY_W{ln_rd_q[2*m+1]}} & ln_odd[m*QUERY_W+:QUERY_W]);
          ln_row_next_bank = ln_row_next_bank |
              ({BANK_W{ln_rd_q[(2*m+ROWS-1)%ROWS]}} & ln_even[m*QUERY_W+BANK_LSB+:BANK_W]) |
              ({BANK_W{ln_rd_q[2*m]}} & ln_odd[m*QUERY_W+BANK_LSB+:BANK_W]);
        end
      end

      assign head_valid[gl] = !ln_empty_q || ln_first[gl];
      assign head_query[gl*QUERY_W+:QUERY_W] = ln_empty_q ? ln_query_first : ln_row_head;
      assign head_bank[gl*BANK_W+:BANK_W] = ln_empty_q ? ln_bank_first : ln_bank_q;
      assign ln_count[gl*CNT_W+:CNT_W] = ln_count_q;

      // Bank of the next head row. Without a pop the head row stays, or it
      // is the first query written to an empty lane. With a pop it is the row
      // after the head, which this cycle's first or second query writes when
      // the lane holds fewer than two.
      always @* begin
        ln_bank_stay = ln_empty_q ? ln_bank_first : ln_bank_q;
        if (ln_count_q >= 5'd2) begin
          ln_bank_pop = ln_row_next_bank;
        end else if (ln_count_q == 5'd1) begin
          ln_bank_pop = ln_bank_first;
        end else begin
          ln_bank_pop = ln_bank_second;
        end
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

      // Head bank and rows, read only while the lane holds a query. The rows
      // are kept inverted and every row is loaded each cycle with the
      // inverse of its new or its held value, so that each bit is one
      // inverting select on the flop's inverted output.
      always @(posedge clk) begin
        ln_bank_q <= head_pop[gl] ? ln_bank_pop : ln_bank_stay;
        for (m = 0; m < HALF; m = m + 1) begin
          ln_even_n_q[m*QUERY_W+:QUERY_W] <= ~(({QUERY_W{ln_wr[2*m]}} & ln_to_even) |
              ({QUERY_W{!ln_wr[2*m]}} & ln_even[m*QUERY_W+:QUERY_W]));
          ln_odd_n_q[m*QUERY_W+:QUERY_W] <= ~(({QUERY_W{ln_wr[2*m+1]}} & ln_to_odd) |
              ({QUERY_W{!ln_wr[2*m+1]}} & ln_odd[m*QUERY_W+:QUERY_W]));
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
  // The sum with the pack's surplus takes the late oldest position last.
  reg [8:0] ln_credit_base;

  always @* begin
    ln_advance     = ln_oldest - {ln_oldest_high_q, oldest_lane_q};
    qcredit_ret    = ln_advance[8:0];
    ln_credit_base = {3'b000, in_credit} - {ln_oldest_high_q[8-LANE_W:0], oldest_lane_q};
    credit_sum     = ln_oldest[8:0] + ln_credit_base;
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

// Counter arithmetic for one command: the filter beat's touched counters, the
// new filter word, saturations, and the length count. Results are valid three
// cycles after the inputs settle and stay while the inputs are held.
module jl_upd_cnt (
    input  wire         clk,
    input  wire         cnt_touch,
    input  wire         cnt_increment,
    input  wire [ 35:0] cnt_positions,
    input  wire [255:0] cnt_filter_beat,
    input  wire [255:0] cnt_length_beat,
    input  wire [  2:0] cnt_length_sel,
    output reg  [255:0] cnt_filter_new_s3,
    output reg  [ 63:0] cnt_word_s3,
    output reg  [  2:0] cnt_sat_s3,
    output reg  [255:0] cnt_length_new_s3,
    output reg          cnt_length_zero_s3
);

  // verilator lint_off UNUSEDPARAM
  // the shared include carries every unit's constants
  `include "jl_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam LCNT_PER_BEAT = JL_AXI_DW / JL_LCNT_W;
  localparam [JL_CNT_W-1:0] CNT_MAX = JL_CNT_MAX;
  localparam LCNT_LOW_W = JL_LCNT_W / 2;
  localparam LCNT_HIGH_W = JL_LCNT_W - LCNT_LOW_W;

  reg     [       JL_BF_WORD_W-1:0] cnt_sel_s1;
  reg     [            JL_BF_K-1:0] cnt_first_s1;
  reg     [          JL_AXI_DW-1:0] cnt_beat_s1;
  reg     [          JL_LCNT_W-1:0] cnt_count;
  reg     [          JL_LCNT_W-1:0] cnt_count_s1;
  reg                               cnt_count_max_s1;
  reg                               cnt_count_zero_s1;
  reg                               cnt_low_max_s1;
  reg                               cnt_low_zero_s1;
  reg                               cnt_increment_s1;
  reg     [JL_BF_K*JL_BF_BIT_W-1:0] cnt_positions_s1;

  reg     [          JL_AXI_DW-1:0] cnt_beat_s2;
  reg     [            JL_BF_K-1:0] cnt_sat_s2;
  reg     [          JL_LCNT_W-1:0] cnt_count_s2;

  reg     [       JL_BF_WORD_W-1:0] cnt_sel;
  reg     [            JL_BF_K-1:0] cnt_first;
  reg     [          JL_AXI_DW-1:0] cnt_beat_next;
  reg     [            JL_BF_K-1:0] cnt_sat_next;
  reg     [           JL_CNT_W-1:0] cnt_value;
  reg     [       JL_BF_WORD_W-1:0] cnt_word_next;
  reg     [                    2:0] cnt_sat_count;
  integer                           pos;
  integer                           prior;
  integer                           counter;

  // touched counters, each distinct position once
  always @(*) begin
    cnt_sel   = {JL_BF_WORD_W{1'b0}};
    cnt_first = {JL_BF_K{1'b0}};
    for (pos = 0; pos < JL_BF_K; pos = pos + 1) begin
      cnt_sel[cnt_positions[pos*JL_BF_BIT_W+:JL_BF_BIT_W]] = cnt_touch;
      cnt_first[pos] = cnt_touch;
      for (prior = 0; prior < pos; prior = prior + 1) begin
        if (cnt_positions[prior*JL_BF_BIT_W+:JL_BF_BIT_W] == cnt_positions[pos*JL_BF_BIT_W+:JL_BF_BIT_W]) begin
          cnt_first[pos] = 1'b0;
        end
      end
    end
  end

  // The length count's limits, and the carry and borrow of its low half, are
  // found a stage early, so that its two halves count apart in the next.
  always @(*) begin
    cnt_count = cnt_length_beat[cnt_length_sel*JL_LCNT_W+:JL_LCNT_W];
  end

  always @(posedge clk) begin
    cnt_sel_s1        <= cnt_sel;
    cnt_first_s1      <= cnt_first;
    cnt_beat_s1       <= cnt_filter_beat;
    cnt_count_s1      <= cnt_count;
    cnt_count_max_s1  <= &cnt_count;
    cnt_count_zero_s1 <= ~|cnt_count;
    cnt_low_max_s1    <= &cnt_count[LCNT_LOW_W-1:0];
    cnt_low_zero_s1   <= ~|cnt_count[LCNT_LOW_W-1:0];
    cnt_increment_s1  <= cnt_increment;
    cnt_positions_s1  <= cnt_positions;
  end

  // counter update, saturating at 15 both ways
  always @(*) begin
    cnt_beat_next = cnt_beat_s1;
    for (counter = 0; counter < JL_BF_WORD_W; counter = counter + 1) begin
      cnt_value = cnt_beat_s1[counter*JL_CNT_W+:JL_CNT_W];
      if (cnt_sel_s1[counter] && cnt_value != CNT_MAX) begin
        if (cnt_increment_s1) begin
          cnt_beat_next[counter*JL_CNT_W+:JL_CNT_W] = cnt_value + 1'b1;
        end else if (cnt_value != {JL_CNT_W{1'b0}}) begin
          cnt_beat_next[counter*JL_CNT_W+:JL_CNT_W] = cnt_value - 1'b1;
        end
      end
    end
    for (pos = 0; pos < JL_BF_K; pos = pos + 1) begin
      cnt_sat_next[pos] = cnt_first_s1[pos] && cnt_increment_s1 &&
          (cnt_beat_s1[cnt_positions_s1[pos*JL_BF_BIT_W+:JL_BF_BIT_W]*JL_CNT_W+:JL_CNT_W] == CNT_MAX);
    end
  end

  always @(posedge clk) begin
    cnt_beat_s2 <= cnt_beat_next;
    cnt_sat_s2  <= cnt_sat_next;
    if (cnt_increment_s1) begin
      if (!cnt_count_max_s1) begin
        cnt_count_s2[JL_LCNT_W-1:LCNT_LOW_W] <= cnt_count_s1[JL_LCNT_W-1:LCNT_LOW_W] +
            {{(LCNT_HIGH_W - 1) {1'b0}}, cnt_low_max_s1};
        cnt_count_s2[LCNT_LOW_W-1:0] <= cnt_count_s1[LCNT_LOW_W-1:0] + 1'b1;
      end else begin
        cnt_count_s2 <= cnt_count_s1;
      end
    end else begin
      if (!cnt_count_zero_s1) begin
        cnt_count_s2[JL_LCNT_W-1:LCNT_LOW_W] <= cnt_count_s1[JL_LCNT_W-1:LCNT_LOW_W] -
            {{(LCNT_HIGH_W - 1) {1'b0}}, cnt_low_zero_s1};
        cnt_count_s2[LCNT_LOW_W-1:0] <= cnt_count_s1[LCNT_LOW_W-1:0] - 1'b1;
      end else begin
        cnt_count_s2 <= cnt_count_s1;
      end
    end
  end

  // filter word and saturation count
  always @(*) begin
    for (counter = 0; counter < JL_BF_WORD_W; counter = counter + 1) begin
      cnt_word_next[counter] = |cnt_beat_s2[counter*JL_CNT_W+:JL_CNT_W];
    end
    cnt_sat_count = 3'd0;
    for (pos = 0; pos < JL_BF_K; pos = pos + 1) begin
      cnt_sat_count = cnt_sat_count + {2'b00, cnt_sat_s2[pos]};
    end
  end

  // the count goes into every lane, the byte strobes pick one
  always @(posedge clk) begin
    cnt_filter_new_s3  <= cnt_beat_s2;
    cnt_word_s3        <= cnt_word_next;
    cnt_sat_s3         <= cnt_sat_count;
    cnt_length_new_s3  <= {LCNT_PER_BEAT{cnt_count_s2}};
    cnt_length_zero_s3 <= (cnt_count_s2 == {JL_LCNT_W{1'b0}});
  end

endmodule

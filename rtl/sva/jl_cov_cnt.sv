// Cover point of the counter arithmetic: a saturated counter decremented
module jl_cov_cnt (
    input wire         clk,
    input wire         cnt_touch,
    input wire         cnt_increment,
    input wire [ 35:0] cnt_positions,
    input wire [255:0] cnt_filter_beat
);

  localparam K = 6;
  localparam BIT_W = 6;
  localparam CNT_W = 4;
  localparam [CNT_W-1:0] CNT_MAX = 15;

  reg     saturated;
  integer k;
  always @* begin
    saturated = 1'b0;
    for (k = 0; k < K; k = k + 1) begin
      if (cnt_filter_beat[cnt_positions[k*BIT_W+:BIT_W]*CNT_W+:CNT_W] == CNT_MAX) saturated = 1'b1;
    end
  end

  c_saturated_decrement : cover property (@(posedge clk) cnt_touch && !cnt_increment && saturated);

endmodule

bind jl_upd_cnt jl_cov_cnt u_cov_cnt (
    .clk            (clk),
    .cnt_touch      (cnt_touch),
    .cnt_increment  (cnt_increment),
    .cnt_positions  (cnt_positions),
    .cnt_filter_beat(cnt_filter_beat)
);

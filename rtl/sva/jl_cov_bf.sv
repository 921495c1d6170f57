// Cover points of the filter stage
module jl_cov_bf #(
    parameter BANKS = 32,
    parameter QUEUE_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [BANKS*QUEUE_DEPTH-1:0] space,
    input wire [BANKS*QUEUE_DEPTH-1:0] occupied,
    input wire [BANKS*QUEUE_DEPTH-1:0] read_state,
    input wire [            BANKS-1:0] ans_valid,
    input wire                         ra_ready,
    input wire                         head_valid,
    input wire                         take,
    input wire                         follow,
    input wire                         replay,
    input wire                         pair
);

  // Bank queues full, as the issue side sees them. The room count also holds
  // the staged queries and the entry freed a cycle earlier, so the queue
  // itself never holds more than three (a_queue_three in the checker).
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      c_queue_full :
      cover property (@(posedge clk) disable iff (!rst_n) space[bank*QUEUE_DEPTH+:QUEUE_DEPTH] == 0);
    end
  endgenerate

  // one word read for two or more queries, in any bank
  reg group_read;
  integer b;
  always @* begin
    group_read = 1'b0;
    for (b = 0; b < BANKS; b = b + 1) begin
      if ($countones(read_state[b*QUEUE_DEPTH+:QUEUE_DEPTH]) >= 2) group_read = 1'b1;
    end
  end

  c_group_read : cover property (@(posedge clk) disable iff (!rst_n) group_read);

  // reassembly window
  c_answers_at_full_window :
  cover property (@(posedge clk) disable iff (!rst_n) !ra_ready && |ans_valid);
  c_head_held_by_window : cover property (@(posedge clk) disable iff (!rst_n) head_valid && !ra_ready);
  c_pair_release : cover property (@(posedge clk) disable iff (!rst_n) pair);

  // followers and further passes
  c_follower : cover property (@(posedge clk) disable iff (!rst_n) take && follow);
  c_replay_pass : cover property (@(posedge clk) disable iff (!rst_n) replay);

endmodule

// Cover points of the issue window
module jl_cov_bf_issue (
    input wire clk,
    input wire rst_n,
    input wire spill,
    input wire cont_take
);

  c_spill : cover property (@(posedge clk) disable iff (!rst_n) spill);
  c_continuation_taken : cover property (@(posedge clk) disable iff (!rst_n) cont_take);

endmodule

bind jl_bf jl_cov_bf u_cov_bf (
    .clk       (clk),
    .rst_n     (rst_n),
    .space     (bf_space),
    .occupied  (bf_occupied),
    .read_state(bf_read_state),
    .ans_valid (bf_ans_valid),
    .ra_ready  (bf_ra_ready),
    .head_valid(bf_head_valid),
    .take      (bf_take),
    .follow    (bf_head[REC_FOLLOW]),
    .replay    (req_bf_replay),
    .pair      (bf_ra_pair)
);

bind jl_bf_issue jl_cov_bf_issue u_cov_bf_issue (
    .clk      (clk),
    .rst_n    (rst_n),
    .spill    (is_spill),
    .cont_take(cont_take)
);

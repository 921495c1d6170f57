// Walk invariants for the jl_idx miters, bound into the golden copy

// Every read the lane has issued is in the pipeline, in the write queue, or
// has retired, and at most four are outstanding.
module jl_idx_lane_hold (
    input logic       lane_valid_p1,
    input logic       lane_valid_p2,
    input logic       lane_valid_p3,
    input logic [2:0] lane_inflight_q,
    input logic [2:0] lane_queue_count_q
);

  wire [3:0] lane_in_pipe = 4'(lane_valid_p1) + 4'(lane_valid_p2) + 4'(lane_valid_p3);

  always @(*) begin
    h_inflight : assert ({1'b0, lane_inflight_q} == lane_in_pipe + 4'(lane_queue_count_q));
    h_inflight_max : assert (lane_inflight_q <= 3'd4);
  end

endmodule

// The lanes work only in ST_WALK, so the walk family holds still while a
// lane has a read outstanding.
module jl_idx_walk_hold (
    input logic [2:0] idx_state_q,
    input logic       idx_start_q,
    input logic       lane0_busy,
    input logic       lane1_busy
);

  localparam [2:0] ST_WALK = 3'd2;

  always @(*) begin
    h_lanes_in_walk : assert (!(lane0_busy || lane1_busy || idx_start_q) || idx_state_q == ST_WALK);
  end

endmodule

bind jl_idx_lane jl_idx_lane_hold u_lane_hold (.*);
bind jl_idx jl_idx_walk_hold u_walk_hold (.*);

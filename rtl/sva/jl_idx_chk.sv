// Assertions for jl_idx
// the reset is sampled here by disable iff as well as by the flops
/* verilator lint_off SYNCASYNCNET */
module jl_idx_chk (
    input logic clk,
    input logic rst_n,

    input logic       req_idx_rd_valid,
    input logic       idx_req_hold_req,
    input logic       idx_bf_valid,
    input logic       upd_idx_op_req,
    input logic       idx_upd_op_done,
    input logic       idx_err_valid,
    input logic       idx_err_drop,
    input logic [2:0] idx_state_q,

    input logic hit_v4_0,
    input logic hit_v4_1,
    input logic hit_v6_0,
    input logic hit_v6_1,
    input logic we_v4_0,
    input logic we_v4_1,
    input logic we_v6_0,
    input logic we_v6_1,
    input logic en_v4_0,
    input logic en_v4_1,
    input logic en_v6_0,
    input logic en_v6_1,

    input logic       lane0_busy,
    input logic       lane1_busy,
    input logic [2:0] lane0_queue_count,
    input logic [2:0] lane1_queue_count,
    input logic [2:0] lane0_inflight,
    input logic [2:0] lane1_inflight,
    input logic       lane0_push,
    input logic       lane1_push,
    input logic       lane0_write,
    input logic       lane1_write,

    input logic        idx_upd_bad_valid,
    input logic        upd_idx_bad_ready,
    input logic        idx_upd_bad_family,
    input logic [15:0] idx_upd_bad_top16,
    input logic        bad_flush
);

  localparam int RD_LAT = 3;
  localparam logic [2:0] LANE_DEPTH = 3'd4;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_INIT = 3'd1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // engine handshake
  a_done_while_req :
  assert property (idx_upd_op_done |-> upd_idx_op_req);
  a_done_one_cycle :
  assert property (idx_upd_op_done |=> !idx_upd_op_done);
  a_hold_while_op :
  assert property (idx_req_hold_req |-> upd_idx_op_req);
  a_busy_while_op :
  assert property ((lane0_busy || lane1_busy) |-> idx_state_q != ST_IDLE);
  // the RAM port registers take the init address for the whole of ST_INIT
  a_idle_lanes_in_init :
  assert property (idx_state_q == ST_INIT |-> !lane0_busy && !lane1_busy);

  // fixed read latency
  a_latency :
  assert property (req_idx_rd_valid |-> ##RD_LAT idx_bf_valid);
  a_no_extra_result :
  assert property (idx_bf_valid |-> $past(req_idx_rd_valid, RD_LAT));

  // a lookup owns its RAM
  a_v4_0_owned :
  assert property (hit_v4_0 |-> en_v4_0 && !we_v4_0);
  a_v4_1_owned :
  assert property (hit_v4_1 |-> en_v4_1 && !we_v4_1);
  a_v6_0_owned :
  assert property (hit_v6_0 |-> en_v6_0 && !we_v6_0);
  a_v6_1_owned :
  assert property (hit_v6_1 |-> en_v6_1 && !we_v6_1);

  // lane queues and in-flight counts
  a_lane0_queue :
  assert property (lane0_queue_count <= lane0_inflight);
  a_lane1_queue :
  assert property (lane1_queue_count <= lane1_inflight);
  a_lane0_inflight :
  assert property (lane0_inflight <= LANE_DEPTH);
  a_lane1_inflight :
  assert property (lane1_inflight <= LANE_DEPTH);
  a_lane0_push :
  assert property (lane0_push |-> lane0_queue_count < LANE_DEPTH || lane0_write);
  a_lane1_push :
  assert property (lane1_push |-> lane1_queue_count < LANE_DEPTH || lane1_write);

  // control state stays known, whatever the RAMs and op fields hold
  a_known :
  assert property (!$isunknown(
      {
        idx_state_q,
        lane0_inflight,
        lane1_inflight,
        lane0_queue_count,
        lane1_queue_count,
        idx_req_hold_req,
        idx_upd_op_done,
        idx_bf_valid,
        idx_err_valid
      }
  ));

  // reports for repair wait for the engine, unless INIT empties the queue
  a_bad_held :
  assert property (idx_upd_bad_valid && !upd_idx_bad_ready && !bad_flush |=>
      idx_upd_bad_valid && $stable({idx_upd_bad_family, idx_upd_bad_top16}));
  a_bad_flushed :
  assert property (bad_flush |=> !idx_upd_bad_valid);
  c_bad_report :
  cover property (idx_upd_bad_valid && upd_idx_bad_ready);

  // error records
  a_drop_with_record :
  assert property (idx_err_drop |-> idx_err_valid);

  // coverage of the interesting meetings
  c_hold :
  cover property (idx_req_hold_req ##[1:3] !idx_req_hold_req);
  c_both_lanes_write :
  cover property (lane0_write && lane1_write);
  c_drop :
  cover property (idx_err_drop);

endmodule

bind jl_idx jl_idx_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .req_idx_rd_valid (req_idx_rd_valid),
    .idx_req_hold_req (idx_req_hold_req),
    .idx_bf_valid     (idx_bf_valid),
    .upd_idx_op_req   (upd_idx_op_req),
    .idx_upd_op_done  (idx_upd_op_done),
    .idx_err_valid    (idx_err_valid),
    .idx_err_drop     (idx_err_drop),
    .idx_state_q      (idx_state_q),
    .hit_v4_0         (idx_hit_v4_0),
    .hit_v4_1         (idx_hit_v4_1),
    .hit_v6_0         (idx_hit_v6_0),
    .hit_v6_1         (idx_hit_v6_1),
    .we_v4_0          (idx_v4_0_we),
    .we_v4_1          (idx_v4_1_we),
    .we_v6_0          (idx_v6_0_we),
    .we_v6_1          (idx_v6_1_we),
    .en_v4_0          (idx_v4_0_en),
    .en_v4_1          (idx_v4_1_en),
    .en_v6_0          (idx_v6_0_en),
    .en_v6_1          (idx_v6_1_en),
    .lane0_busy       (lane0_busy),
    .lane1_busy       (lane1_busy),
    .lane0_queue_count(u_lane0.lane_queue_count_q),
    .lane1_queue_count(u_lane1.lane_queue_count_q),
    .lane0_inflight   (u_lane0.lane_inflight_q),
    .lane1_inflight   (u_lane1.lane_inflight_q),
    .lane0_push       (u_lane0.lane_push),
    .lane1_push       (u_lane1.lane_push),
    .lane0_write      (u_lane0.lane_write),
    .lane1_write      (u_lane1.lane_write),
    .idx_upd_bad_valid (idx_upd_bad_valid),
    .upd_idx_bad_ready (upd_idx_bad_ready),
    .idx_upd_bad_family(idx_upd_bad_family),
    .idx_upd_bad_top16 (idx_upd_bad_top16),
    .bad_flush         (idx_init_begin)
);

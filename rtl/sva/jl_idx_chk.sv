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
    input logic [1:0] idx_err_drop_corr,
    input logic [1:0] idx_err_drop_uncorr,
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

    input logic        rd_family,
    input logic [15:0] rd_top16,
    input logic        walk_family,
    input logic        init_write,
    input logic [14:0] addr_v4_0,
    input logic [14:0] addr_v4_1,
    input logic [14:0] addr_v6_0,
    input logic [14:0] addr_v6_1,
    input logic [14:0] lane0_head_addr,
    input logic [14:0] lane1_head_addr,
    input logic [81:0] lane0_head_word,
    input logic [81:0] lane1_head_word,
    input logic [81:0] lk_raw_2,
    input logic [81:0] rdata_v4_0,
    input logic [81:0] rdata_v4_1,
    input logic [81:0] rdata_v6_0,
    input logic [81:0] rdata_v6_1,
    input logic [81:0] wdata_lane0,
    input logic [81:0] wdata_lane1,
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
  // The lookup and the two walk lanes give at most three errors a cycle, and
  // one of them is always logged.
  wire [2:0] chk_unlogged = 3'(idx_err_drop_corr) + 3'(idx_err_drop_uncorr);
  a_drop_with_record :
  assert property (chk_unlogged != 3'd0 |-> idx_err_valid);
  a_drop_at_most_two :
  assert property (chk_unlogged <= 3'd2);

  // A lookup takes the whole word its RAM read in the lookup's own cycle.
  // Together with the write checks below, the word is the entry as the walk
  // last retired it, before or after a write but never a mix.
  localparam int V4_WORD_W = 49;
  localparam int AW = 15;
  wire  [ 3:0] chk_ram_we = {we_v6_1, we_v6_0, we_v4_1, we_v4_0};
  wire  [ 3:0] chk_ram_en = {en_v6_1, en_v6_0, en_v4_1, en_v4_0};
  wire  [ 3:0] chk_lane_write = {
    walk_family && lane1_write, walk_family && lane0_write, !walk_family && lane1_write, !walk_family && lane0_write
  };
  // The wrapper performs the read a cycle after the request, so the word
  // arrives two cycles after it.
  logic chk_rd_family_1;
  logic chk_rd_odd_1;
  logic chk_rd_family_2;
  logic chk_rd_odd_2;

  always_ff @(posedge clk) begin
    chk_rd_family_1 <= rd_family;
    chk_rd_odd_1    <= rd_top16[0];
    chk_rd_family_2 <= chk_rd_family_1;
    chk_rd_odd_2    <= chk_rd_odd_1;
  end

  wire [81:0] chk_rd_word = chk_rd_family_2 ? (chk_rd_odd_2 ? rdata_v6_1 : rdata_v6_0) :
      {33'd0, chk_rd_odd_2 ? rdata_v4_1[V4_WORD_W-1:0] : rdata_v4_0[V4_WORD_W-1:0]};

  a_lookup_whole_entry :
  assert property (req_idx_rd_valid |-> ##2 lk_raw_2 == chk_rd_word);
  a_retired_data :
  assert property ((!lane0_write || wdata_lane0 == lane0_head_word) && (!lane1_write || wdata_lane1 == lane1_head_word));

  // Every RAM write is one the walk retires, or init, and never in a lookup's
  // cycle. The RAM wrappers register enable, write enable and address, so
  // the write a lane retires in a cycle was requested in the cycle before.
  a_write_retired :
  assert property ($past(rst_n) |-> ($past(chk_ram_en & chk_ram_we) & ~chk_lane_write & {4{!init_write}}) == 4'h0);
  a_retired_written :
  assert property ($past(rst_n) |-> (chk_lane_write & ~$past(chk_ram_en & chk_ram_we)) == 4'h0);
  a_walk_not_in_lookup :
  assert property ($past(rst_n) |-> (chk_lane_write & $past({hit_v6_1, hit_v6_0, hit_v4_1, hit_v4_0})) == 4'h0);
  a_retired_address :
  assert property ($past(rst_n) |-> (!chk_lane_write[0] || $past(addr_v4_0) == lane0_head_addr) &&
                   (!chk_lane_write[1] || $past(addr_v4_1) == lane1_head_addr) &&
                   (!chk_lane_write[2] || $past(addr_v6_0) == lane0_head_addr) &&
                   (!chk_lane_write[3] || $past(addr_v6_1) == lane1_head_addr));
  a_lookup_address :
  assert property ((!hit_v4_0 || addr_v4_0 == rd_top16[AW:1]) && (!hit_v4_1 || addr_v4_1 == rd_top16[AW:1]) &&
                   (!hit_v6_0 || addr_v6_0 == rd_top16[AW:1]) && (!hit_v6_1 || addr_v6_1 == rd_top16[AW:1]));

  // coverage of the interesting meetings
  c_hold :
  cover property (idx_req_hold_req ##[1:3] !idx_req_hold_req);
  c_both_lanes_write :
  cover property (lane0_write && lane1_write);
  c_drop :
  cover property (chk_unlogged != 3'd0);
  c_drop_two :
  cover property (chk_unlogged == 3'd2);
  c_drop_uncorr :
  cover property (idx_err_drop_uncorr != 2'd0);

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
    .idx_err_drop_corr  (idx_err_drop_corr),
    .idx_err_drop_uncorr(idx_err_drop_uncorr),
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
    .rd_family        (req_idx_rd_family),
    .rd_top16         (req_idx_rd_top16),
    .walk_family      (idx_walk_family_q),
    .init_write       (idx_init_write),
    .addr_v4_0        (idx_v4_0_addr),
    .addr_v4_1        (idx_v4_1_addr),
    .addr_v6_0        (idx_v6_0_addr),
    .addr_v6_1        (idx_v6_1_addr),
    .lane0_head_addr  (u_lane0.lane_queue_addr_q[u_lane0.lane_queue_head_q]),
    .lane1_head_addr  (u_lane1.lane_queue_addr_q[u_lane1.lane_queue_head_q]),
    .lane0_head_word  (u_lane0.lane_queue_word_q[u_lane0.lane_queue_head_q]),
    .lane1_head_word  (u_lane1.lane_queue_word_q[u_lane1.lane_queue_head_q]),
    .lk_raw_2         (idx_lk_raw_2),
    .rdata_v4_0       (idx_v4_0_rdata),
    .rdata_v4_1       (idx_v4_1_rdata),
    .rdata_v6_0       (idx_v6_0_rdata),
    .rdata_v6_1       (idx_v6_1_rdata),
    .wdata_lane0      (idx_lane0_port_wdata),
    .wdata_lane1      (idx_lane1_port_wdata),
    .idx_upd_bad_valid (idx_upd_bad_valid),
    .upd_idx_bad_ready (upd_idx_bad_ready),
    .idx_upd_bad_family(idx_upd_bad_family),
    .idx_upd_bad_top16 (idx_upd_bad_top16),
    .bad_flush         (idx_init_begin)
);

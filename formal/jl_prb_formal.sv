// Formal harness for jl_prb at a small bucket count
module jl_prb_formal #(
    parameter HT_BUCKET_AW = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [ 6:0] head,
    input logic        lkp_valid,
    input logic [ 6:0] lkp_slot,
    input logic        lkp_family,
    input logic [63:0] lkp_prefix,
    input logic [47:0] lkp_pos,
    input logic        lkp_short_valid,
    input logic [ 4:0] lkp_short_len,
    input logic [19:0] lkp_short_nh,
    input logic        lkp1_valid,
    input logic [ 6:0] lkp1_slot,
    input logic        lkp1_family,
    input logic [63:0] lkp1_prefix,
    input logic [47:0] lkp1_pos,
    input logic        lkp1_short_valid,
    input logic [ 4:0] lkp1_short_len,
    input logic [19:0] lkp1_short_nh,

    input logic                    eng_init_req,
    input logic                    eng_req,
    input logic                    eng_write,
    input logic [             2:0] eng_bank,
    input logic [HT_BUCKET_AW-1:0] eng_bucket,
    input logic [             1:0] eng_way,
    input logic [            87:0] eng_wdata
);

  `include "jl_defs.vh"
  `include "jl_seed_default.vh"

  localparam int AW = HT_BUCKET_AW;
  localparam int SLOTS = 128;

  logic         res0_valid;
  logic [  6:0] res0_slot;
  logic         res1_valid;
  logic [  6:0] res1_slot;
  logic         init_done;
  logic         eng_done;

  // The reorder head moves as release moves it (see the input contract),
  // and a lookup may take any free slot. The seed is the reset value, because a
  // symbolic seed makes every hash bit a product of two unknowns.
  jl_prb #(
      .HT_BUCKET_AW(AW)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_seed           (JL_SEED_DEFAULT),
      .bf_prb0_valid      (lkp_valid),
      .bf_prb0_slot       (lkp_slot),
      .bf_prb0_family     (lkp_family),
      .bf_prb0_prefix     (lkp_prefix),
      .bf_prb0_pos        (lkp_pos),
      .bf_prb0_short_valid(lkp_short_valid),
      .bf_prb0_short_len  (lkp_short_len),
      .bf_prb0_short_nh   (lkp_short_nh),
      .bf_prb1_valid      (lkp1_valid),
      .bf_prb1_slot       (lkp1_slot),
      .bf_prb1_family     (lkp1_family),
      .bf_prb1_prefix     (lkp1_prefix),
      .bf_prb1_pos        (lkp1_pos),
      .bf_prb1_short_valid(lkp1_short_valid),
      .bf_prb1_short_len  (lkp1_short_len),
      .bf_prb1_short_nh   (lkp1_short_nh),
      .rob_prb_head       (head),
      .prb_rob0_valid     (res0_valid),
      .prb_rob0_slot      (res0_slot),
      .prb_rob0_kind      (),
      .prb_rob0_nh        (),
      .prb_rob0_len       (),
      .prb_rob1_valid     (res1_valid),
      .prb_rob1_slot      (res1_slot),
      .prb_rob1_kind      (),
      .prb_rob1_nh        (),
      .prb_rob1_len       (),
      .prb_req_pcredit_ret(),
      .upd_prb_init_req   (eng_init_req),
      .prb_upd_init_done  (init_done),
      .upd_prb_req        (eng_req),
      .upd_prb_write      (eng_write),
      .upd_prb_bank       (eng_bank),
      .upd_prb_bucket     (eng_bucket),
      .upd_prb_way        (eng_way),
      .upd_prb_wdata      (eng_wdata),
      .prb_upd_done       (eng_done),
      .prb_upd_rdata      (),
      .prb_upd_rerr       (),
      .prb_err_valid      (),
      .prb_err_rec        (),
      .prb_err_drop_corr  (),
      .prb_err_drop_uncorr(),
      .prb_stat_probes    (),
      .prb_stat_misses    ()
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // slots holding a lookup
  logic [SLOTS-1:0] busy_q;
  logic             eng_req_q;
  logic             eng_init_q;
  logic [     95:0] eng_fields_q;

  wire  [     95:0] eng_fields = {eng_write, eng_bank, eng_bucket, eng_way, eng_wdata};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= '0;
      eng_req_q  <= 1'b0;
      eng_init_q <= 1'b0;
    end else begin
      if (lkp_valid) busy_q[lkp_slot] <= 1'b1;
      if (lkp1_valid) busy_q[lkp1_slot] <= 1'b1;
      if (res0_valid) busy_q[res0_slot] <= 1'b0;
      if (res1_valid) busy_q[res1_slot] <= 1'b0;
      eng_req_q  <= eng_req && !eng_done;
      eng_init_q <= eng_init_req && !init_done;
    end
  end

  always @(posedge clk) begin
    eng_fields_q <= eng_fields;
  end

  // Input contract. A lookup takes a free slot of its port's parity with at
  // least one positive length, and engine requests hold their fields until
  // done. The engine never asks for a bucket access during initialisation.
  always @(*) begin
    if (!rst_n) assume (!lkp_valid && !lkp1_valid && !eng_req && !eng_init_req);
    if (lkp_valid) begin
      assume (!busy_q[lkp_slot] && !lkp_slot[0] && lkp_pos != '0);
      assume (lkp_family || lkp_pos[47:16] == '0);
    end
    if (lkp1_valid) begin
      assume (!busy_q[lkp1_slot] && lkp1_slot[0] && lkp1_pos != '0);
      assume (lkp1_family || lkp1_pos[47:16] == '0);
    end
    // The head stays or steps past one slot that holds no lookup, as release
    // does. Age order among the slots in use then never changes.
    assume (head == dut.prb_head_q || (head == dut.prb_head_q + 7'd1 && !busy_q[dut.prb_head_q] &&
        !(lkp_valid && lkp_slot == dut.prb_head_q) && !(lkp1_valid && lkp1_slot == dut.prb_head_q)));
    if (eng_req_q) assume (eng_req && eng_fields == eng_fields_q);
    if (eng_init_q) assume (eng_init_req);
    assume (!(eng_req && eng_init_req));
  end

  // a probe reads all four ways of both of its buckets
  function automatic bit reads_buckets(logic [31:0] en, logic [31:0] we, logic [32*AW-1:0] addr,
                                       logic [7:0] banks, logic [7:0] banks_a,
                                       logic [AW-1:0] bucket_a, logic [AW-1:0] bucket_b);
    bit ok = 1'b1;
    for (int b = 0; b < 8; b++) begin
      for (int w = 0; w < 4; w++) begin
        if (banks[b]) begin
          ok &= en[b*4+w] && !we[b*4+w] && (addr[(b*4+w)*AW+:AW] == (banks_a[b] ? bucket_a : bucket_b));
        end
      end
    end
    return ok;
  endfunction

  function automatic bit two_banks(logic [7:0] banks, logic [7:0] banks_a);
    return $countones(banks) == 2 && $countones(banks_a) == 1 && (banks_a & ~banks) == '0;
  endfunction

  wire       issue0 = dut.prb_l0_req && dut.prb_l0_gnt;
  wire       issue1 = dut.prb_l1_req && dut.prb_l1_gnt;
  wire [7:0] bank_l0 = dut.prb_bank_l0;
  wire [7:0] bank_l1 = dut.prb_bank_l1;
  wire [7:0] bank_eng = dut.prb_bank_eng;
  wire       init_busy = dut.prb_init_busy;

  // Helper invariants for the induction, tied to lane registers through
  // hierarchical references. They are proved with the rest. Each stage of a
  // lane that holds a lookup holds a busy slot of the lane's parity, no two
  // stages hold the same slot, a slot in a stage is active and in flight
  // (except in the hold register, whose slot has already ended), and the
  // registered group winners of the pick are ready unless picked last cycle.
  localparam int T_BANKS = 82 + 2 * AW;
  localparam int T_SELA = 74 + 2 * AW;
  localparam int T_SLOT = 169 + 2 * AW;
  localparam int STAGES = 8;

  logic [      63:0] lane_act      [2];
  logic [      63:0] lane_infl     [2];
  logic [      63:0] lane_s1       [2];
  logic [      63:0] lane_last     [2];
  logic [STAGES-1:0] lane_v        [2];
  logic [       6:0] lane_slot     [2] [STAGES];
  logic              lane_fb_v     [2];
  logic              lane_fb_ret   [2];
  logic              lane_spare_v  [2];
  logic [       7:0] lane_spare_bk [2];
  logic [       7:0] lane_spare_ba [2];
  logic              lane_dec_v    [2];
  logic [       7:0] lane_next_bk  [2];
  logic [       7:0] lane_next_ba  [2];

`define JL_LANE_TAP(L, U) \
  assign lane_act[L] = dut.U.prb_active_q; \
  assign lane_infl[L] = dut.U.prb_inflight_q; \
  assign lane_s1[L] = dut.U.u_pick.prb_hi_s1 | dut.U.u_pick.prb_lo_s1; \
  assign lane_last[L] = dut.U.u_pick.prb_last_q; \
  assign lane_v[L] = {dut.U.prb_hold_v_q, dut.U.prb_fb_v_q || dut.U.prb_fb_ret_q, \
      dut.U.prb_dec_v_q, dut.U.prb_rd_v_q, dut.U.prb_req_v_q, dut.U.prb_spare_v_q, \
      dut.U.prb_key_v_s3, dut.U.prb_pick_v_s2}; \
  assign lane_slot[L][0] = {dut.U.prb_pick_idx_s2, 1'(L)}; \
  assign lane_slot[L][1] = dut.U.prb_key_slot_s3; \
  assign lane_slot[L][2] = dut.U.prb_spare_q[T_SLOT+:7]; \
  assign lane_slot[L][3] = dut.U.prb_req_q[T_SLOT+:7]; \
  assign lane_slot[L][4] = dut.U.prb_rd_q[T_SLOT+:7]; \
  assign lane_slot[L][5] = dut.U.prb_dec_q[T_SLOT+:7]; \
  assign lane_slot[L][6] = dut.U.prb_fb_slot_q; \
  assign lane_slot[L][7] = dut.U.prb_hold_slot_q; \
  assign lane_fb_v[L] = dut.U.prb_fb_v_q; \
  assign lane_fb_ret[L] = dut.U.prb_fb_ret_q; \
  assign lane_spare_v[L] = dut.U.prb_spare_v_q; \
  assign lane_spare_bk[L] = dut.U.prb_spare_q[T_BANKS+:8]; \
  assign lane_spare_ba[L] = dut.U.prb_spare_q[T_SELA+:8]; \
  assign lane_dec_v[L] = dut.U.prb_dec_v_q; \
  assign lane_next_bk[L] = dut.U.prb_dec_next_q[T_BANKS+:8]; \
  assign lane_next_ba[L] = dut.U.prb_dec_next_q[T_SELA+:8];

  `JL_LANE_TAP(0, u_lane0)
  `JL_LANE_TAP(1, u_lane1)

  always @(*) begin
    if (rst_n && started_q) begin
      h_record_fields : assert (dut.prb_l0_slot == dut.u_lane0.prb_req_q[T_SLOT+:7] &&
          dut.prb_l0_banks == dut.u_lane0.prb_req_q[T_BANKS+:8] &&
          dut.prb_l0_banks_a == dut.u_lane0.prb_req_q[T_SELA+:8]);
      for (int l = 0; l < 2; l++) begin
        assert (!(lane_fb_v[l] && lane_fb_ret[l]));
        assert (!(lane_v[l][7] && lane_v[l][6]));
        assert (!lane_spare_v[l] || two_banks(lane_spare_bk[l], lane_spare_ba[l]));
        assert (!lane_dec_v[l] || two_banks(lane_next_bk[l], lane_next_ba[l]));
        assert ((lane_s1[l] & ~(lane_act[l] & ~lane_infl[l]) & ~lane_last[l]) == '0);
        assert ((lane_last[l] & ~lane_infl[l]) == '0);
        assert ((lane_infl[l] & ~lane_act[l]) == '0);
        for (int i = 0; i < 64; i++) begin
          assert (!lane_act[l][i] || busy_q[{i[5:0], 1'(l)}]);
          assert (!busy_q[{i[5:0], 1'(l)}] || lane_act[l][i] ||
              (lane_v[l][7] && lane_slot[l][7] == {i[5:0], 1'(l)}));
        end
        for (int i = 0; i < STAGES; i++) begin
          if (lane_v[l][i]) begin
            assert (lane_slot[l][i][0] == 1'(l));
            assert (busy_q[lane_slot[l][i]]);
            if (i < 7) begin
              assert (lane_act[l][lane_slot[l][i][6:1]] &&
                  lane_infl[l][lane_slot[l][i][6:1]]);
            end else begin
              assert (!lane_act[l][lane_slot[l][i][6:1]]);
            end
            for (int j = i + 1; j < STAGES; j++) begin
              assert (!lane_v[l][j] || lane_slot[l][j] != lane_slot[l][i]);
            end
          end
        end
      end
    end
  end


  // the pick takes only ready slots, and a stage register that holds a
  // lookup which does not leave keeps it
  logic [63:0] lane_pick  [2];
  logic        lane_bypass[2];
  logic [ 3:0] lane_stay  [2];
  logic [ 3:0] lane_stay_q[2];
  logic [ 6:0] lane_keep_q[2] [4];

`define JL_LANE_FLOW(L, U) \
  assign lane_pick[L] = dut.U.prb_pick_onehot; \
  assign lane_bypass[L] = dut.U.prb_bypass; \
  assign lane_stay[L] = {dut.U.prb_req_v_q && !dut.U.gnt && !dut.U.prb_req_load, \
      dut.U.prb_spare_v_q && !dut.U.prb_load_spare && !dut.U.prb_req_oust, \
      dut.U.prb_key_v_s3 && !dut.U.prb_key_move && !dut.U.prb_key_ret, \
      dut.U.prb_pick_v_s2 && !dut.U.prb_pick_accept};

  `JL_LANE_FLOW(0, u_lane0)
  `JL_LANE_FLOW(1, u_lane1)

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_stay_q[0] <= '0;
      lane_stay_q[1] <= '0;
    end else begin
      lane_stay_q[0] <= lane_stay[0];
      lane_stay_q[1] <= lane_stay[1];
    end
  end

  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      lane_keep_q[l][0] <= lane_slot[l][0];
      lane_keep_q[l][1] <= lane_slot[l][1];
      lane_keep_q[l][2] <= lane_slot[l][2];
      lane_keep_q[l][3] <= lane_slot[l][3];
    end
  end

  always @(*) begin
    if (rst_n && started_q) begin
      a_pick_ready0 : assert ((lane_pick[0] & ~(lane_act[0] & ~lane_infl[0])) == '0);
      a_pick_ready1 : assert ((lane_pick[1] & ~(lane_act[1] & ~lane_infl[1])) == '0);
      a_bypass_alone0 : assert (!lane_bypass[0] || (!lane_v[0][0] && lane_pick[0] == '0 &&
          (!lane_v[0][1] || dut.u_lane0.prb_key_move)));
      a_bypass_alone1 : assert (!lane_bypass[1] || (!lane_v[1][0] && lane_pick[1] == '0 &&
          (!lane_v[1][1] || dut.u_lane1.prb_key_move)));
      for (int l = 0; l < 2; l++) begin
        for (int i = 0; i < 4; i++) begin
          // stage i of lane l kept its lookup (P2, K, spare, request)
          assert (!lane_stay_q[l][i] || (lane_v[l][i] && lane_slot[l][i] == lane_keep_q[l][i]));
        end
      end
    end
  end

  // Request order. The request register loads the oldest candidate, a retry
  // only when no older slot of its lane was ready or in P2 a cycle before,
  // a displaced request is in the spare in the next cycle, and a losing
  // retry or a lookup that gives way is ready then.
  function automatic bit older(logic [6:0] a, logic [6:0] b, logic [6:0] from);
    return ((a >= from) == (b >= from)) ? (a < b) : (a >= from);
  endfunction

  function automatic bit elder_waiting(logic [63:0] waiting, logic [6:0] slot, logic [6:0] from);
    bit found = 1'b0;
    for (int i = 0; i < 64; i++) begin
      if (waiting[i] && older({i[5:0], slot[0]}, slot, from)) found = 1'b1;
    end
    return found;
  endfunction

  logic [63:0] lane_waiting    [2];
  logic [63:0] lane_waiting_q  [2];
  logic [ 6:0] head_q;
  logic        lane_take       [2];
  logic [ 6:0] lane_next       [2];
  logic        lane_gnt        [2];
  logic        lane_retry_want [2];
  logic        lane_retry_load [2];
  logic        lane_key_move   [2];
  logic        lane_oust       [2];
  logic        lane_retry_cand [2];
  logic        lane_oust_q     [2];
  logic [ 6:0] lane_oust_slot_q[2];
  logic        lane_lost_q     [2];
  logic [ 6:0] lane_lost_slot_q[2];
  logic [ 2:0] lane_ret_q      [2];
  logic [ 6:0] lane_ret_slot_q [2] [3];
  logic        lane_key_gw_q   [2];
  logic        lane_p2_gw_q    [2];
  logic [ 6:0] lane_win_q      [2];

`define JL_LANE_ORDER(L, U) \
  assign lane_waiting[L] = (lane_act[L] & ~lane_infl[L]) | \
      (dut.U.prb_pick_v_s2 ? 64'(1) << dut.U.prb_pick_idx_s2 : 64'(0)); \
  assign lane_take[L] = dut.U.prb_req_load; \
  assign lane_next[L] = dut.U.next_slot; \
  assign lane_gnt[L] = dut.U.gnt; \
  assign lane_retry_want[L] = dut.U.prb_retry_want; \
  assign lane_retry_load[L] = dut.U.prb_retry_load; \
  assign lane_key_move[L] = dut.U.prb_key_move; \
  assign lane_oust[L] = dut.U.prb_req_oust;

  `JL_LANE_ORDER(0, u_lane0)
  `JL_LANE_ORDER(1, u_lane1)

  always @(*) begin
    for (int l = 0; l < 2; l++) begin
      lane_retry_cand[l] = lane_retry_want[l] &&
          !elder_waiting(lane_waiting_q[l], lane_slot[l][5], head_q);
    end
  end

  // lookups sent back by the spare, the key register and P2
  logic [2:0] lane_ret[2];
  logic       lane_found[2];
  logic [6:0] lane_win[2];

  assign lane_ret[0] = {dut.u_lane0.prb_p2_ret, dut.u_lane0.prb_key_ret, dut.u_lane0.prb_spare_ret};
  assign lane_ret[1] = {dut.u_lane1.prb_p2_ret, dut.u_lane1.prb_key_ret, dut.u_lane1.prb_spare_ret};
  assign lane_found[0] = |dut.u_lane0.u_pick.prb_grp_pick;
  assign lane_found[1] = |dut.u_lane1.u_pick.prb_grp_pick;
  assign lane_win[0] = {dut.u_lane0.prb_pick_idx, 1'b0};
  assign lane_win[1] = {dut.u_lane1.prb_pick_idx, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      for (int l = 0; l < 2; l++) begin
        lane_waiting_q[l] <= '0;
        lane_oust_q[l] <= 1'b0;
        lane_lost_q[l] <= 1'b0;
        lane_ret_q[l] <= '0;
        lane_key_gw_q[l] <= 1'b0;
        lane_p2_gw_q[l] <= 1'b0;
      end
    end else begin
      head_q <= dut.prb_head_q;
      for (int l = 0; l < 2; l++) begin
        lane_waiting_q[l] <= lane_waiting[l];
        lane_oust_q[l] <= lane_v[l][3] && !lane_gnt[l] && lane_take[l];
        lane_lost_q[l] <= lane_retry_want[l] && !lane_retry_load[l];
        lane_ret_q[l] <= lane_ret[l];
        lane_key_gw_q[l] <= lane_v[l][1] && lane_v[l][0] &&
            older(lane_slot[l][0], lane_slot[l][1], dut.prb_head_q);
        lane_p2_gw_q[l] <= lane_v[l][0] && lane_found[l] &&
            older(lane_win[l], lane_slot[l][0], dut.prb_head_q);
      end
    end
  end

  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      lane_ret_slot_q[l][0] <= lane_slot[l][2];
      lane_ret_slot_q[l][1] <= lane_slot[l][1];
      lane_ret_slot_q[l][2] <= lane_slot[l][0];
      lane_win_q[l] <= lane_win[l];
    end
  end

  // slots of a lane in a stage up to the fall-back register, one-hot
  function automatic logic [63:0] lane_places(logic [STAGES-1:0] v, logic [6:0] slot[STAGES]);
    logic [63:0] places = '0;
    for (int i = 0; i < STAGES - 1; i++) begin
      if (v[i]) places[slot[i][6:1]] = 1'b1;
    end
    return places;
  endfunction

  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      lane_oust_slot_q[l] <= lane_slot[l][3];
      lane_lost_slot_q[l] <= lane_slot[l][5];
    end
  end

  always @(*) begin
    if (rst_n && started_q) begin
      for (int l = 0; l < 2; l++) begin
        // the oldest candidate goes first
        assert (!lane_retry_load[l] ||
            (lane_retry_cand[l] && lane_next[l] == lane_slot[l][5]));
        assert (!(lane_take[l] && lane_v[l][2]) ||
            lane_next[l] == lane_slot[l][2] || older(lane_next[l], lane_slot[l][2], dut.prb_head_q));
        assert (!(lane_take[l] && lane_v[l][1]) ||
            lane_next[l] == lane_slot[l][1] || older(lane_next[l], lane_slot[l][1], dut.prb_head_q));
        assert (!(lane_take[l] && lane_retry_cand[l]) ||
            lane_next[l] == lane_slot[l][5] || older(lane_next[l], lane_slot[l][5], dut.prb_head_q));
        assert (!((!lane_v[l][3] || lane_gnt[l]) &&
            (lane_retry_cand[l] || lane_v[l][2] || lane_v[l][1])) || lane_take[l]);
        assert (!lane_take[l] ||
            lane_retry_cand[l] || lane_v[l][2] || lane_v[l][1]);

        // an ungranted request gives way only to an older candidate
        assert (!(lane_v[l][3] && !lane_gnt[l] && lane_take[l]) ||
            older(lane_next[l], lane_slot[l][3], dut.prb_head_q));
        assert (!(lane_v[l][3] && !lane_gnt[l] && (
            (lane_retry_cand[l] && older(lane_slot[l][5], lane_slot[l][3], dut.prb_head_q)) ||
            (lane_v[l][2] && older(lane_slot[l][2], lane_slot[l][3], dut.prb_head_q)) ||
            (lane_v[l][1] && older(lane_slot[l][1], lane_slot[l][3], dut.prb_head_q)))) ||
            lane_take[l]);

        // a displaced request waits in the spare, a losing retry is ready
        assert (!lane_oust_q[l] ||
            (lane_v[l][2] && lane_slot[l][2] == lane_oust_slot_q[l]));
        assert (!lane_lost_q[l] ||
            (lane_act[l][lane_lost_slot_q[l][6:1]] && !lane_infl[l][lane_lost_slot_q[l][6:1]]));

        // the spare is never older than the request it waits behind
        assert (!lane_v[l][2] ||
            (lane_v[l][3] && older(lane_slot[l][3], lane_slot[l][2], dut.prb_head_q)));

        // the key register moves on when the spare is empty and not taking a
        // displaced request, or when it wins
        assert (!(lane_v[l][1] && ((!lane_v[l][2] && !lane_oust[l]) ||
            (lane_take[l] && lane_next[l] == lane_slot[l][1]))) || lane_key_move[l]);

        // P2 and the key register give way to an older lookup behind them
        assert (!lane_key_gw_q[l] ||
            !(lane_v[l][1] && lane_slot[l][1] == lane_ret_slot_q[l][1]));
        assert (!lane_p2_gw_q[l] ||
            (lane_v[l][0] && lane_slot[l][0] == lane_win_q[l]));
        for (int r = 0; r < 3; r++) begin
          assert (!lane_ret_q[l][r] ||
              (lane_act[l][lane_ret_slot_q[l][r][6:1]] && !lane_infl[l][lane_ret_slot_q[l][r][6:1]]));
        end

        // every active slot is ready or in exactly one stage
        assert ((lane_places(lane_v[l], lane_slot[l]) |
            (lane_act[l] & ~lane_infl[l])) == lane_act[l]);
      end
    end
  end

  // engine port loaded or in flight: one access at a time, its request held
  wire eng_flight_v1 = dut.u_eng.prb_v_s1;
  wire eng_flight_v2 = dut.u_eng.prb_v_s2;
  wire eng_flight_done = dut.u_eng.prb_done_q;
  wire eng_pend = dut.u_eng.prb_pend_q;
  wire eng_after = dut.u_eng.prb_after_q;

  always @(*) begin
    if (rst_n && started_q) begin
      h_eng_one : assert (!(eng_flight_v1 && eng_flight_v2) && !(eng_flight_v1 && eng_flight_done)
          && !(eng_flight_v2 && eng_flight_done));
      h_eng_busy : assert (dut.u_eng.prb_busy_q == (eng_flight_v1 || eng_flight_v2 || eng_flight_done));
      h_eng_held : assert (!(eng_flight_v1 || eng_flight_v2 || eng_flight_done) || eng_req_q);
      h_eng_pend : assert (!eng_pend || (eng_req_q && !dut.u_eng.prb_busy_q && !eng_after));
      h_eng_after : assert (!eng_after || !dut.u_eng.prb_busy_q);
      h_init_held : assert (!(dut.u_eng.prb_init_q || dut.u_eng.prb_init_done_q) || eng_init_q);
      h_init_once : assert (!(dut.u_eng.prb_init_q && dut.u_eng.prb_init_done_q));
    end
  end

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      a_result0_once : assert (!res0_valid || (busy_q[res0_slot] && !res0_slot[0]));
      a_result1_once : assert (!res1_valid || (busy_q[res1_slot] && res1_slot[0]));
      a_issue0_busy : assert (!issue0 || (busy_q[dut.prb_l0_slot] && !dut.prb_l0_slot[0]));
      a_issue1_busy : assert (!issue1 || (busy_q[dut.prb_l1_slot] && dut.prb_l1_slot[0]));
      a_lane0_banks : assert (bank_l0 == (issue0 ? dut.prb_l0_banks : 8'd0)
          && (!dut.prb_l0_req || two_banks(dut.prb_l0_banks, dut.prb_l0_banks_a)));
      a_lane1_banks : assert (bank_l1 == (issue1 ? dut.prb_l1_banks : 8'd0)
          && (!dut.prb_l1_req || two_banks(dut.prb_l1_banks, dut.prb_l1_banks_a)));
      a_lane0_read : assert (!issue0 || reads_buckets(dut.prb_ram_en, dut.prb_ram_we, dut.prb_ram_addr,
          dut.prb_l0_banks, dut.prb_l0_banks_a, dut.prb_l0_bucket_a, dut.prb_l0_bucket_b));
      a_lane1_read : assert (!issue1 || reads_buckets(dut.prb_ram_en, dut.prb_ram_we, dut.prb_ram_addr,
          dut.prb_l1_banks, dut.prb_l1_banks_a, dut.prb_l1_bucket_a, dut.prb_l1_bucket_b));
      a_bank_once : assert ((bank_l0 & bank_l1) == '0 && (bank_l0 & bank_eng) == '0
          && (bank_l1 & bank_eng) == '0);
      a_init_alone : assert (!init_busy || (!issue0 && !issue1 && !dut.prb_eng_gnt));
      a_done_req : assert (!eng_done || eng_req);
      a_arb_order : assert (!(dut.prb_l0_req && dut.prb_l1_req) ||
          dut.u_arb.prb_l0_older_q == older(dut.prb_l0_slot, dut.prb_l1_slot, dut.prb_head_q));
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_result0 : cover (res0_valid);
      c_result1 : cover (res1_valid);
      c_both_issue : cover (issue0 && issue1);
      c_result_while_busy : cover (res0_valid && $countones(busy_q) == 2);
      c_engine_read : cover (eng_done && !eng_write && busy_q != '0);
      c_retry : cover (dut.u_lane0.prb_retry_load);
      c_return : cover (dut.u_lane0.prb_fast_ret);
      c_fallback : cover (dut.u_lane1.prb_fb_v_q);
      c_hold : cover (dut.u_lane0.prb_hold_v_q);
      c_spare_full : cover (dut.u_lane0.prb_spare_v_q && dut.u_lane0.prb_key_v_s3);
      c_displace : cover (dut.u_lane0.prb_req_oust);
      c_retry_held_off : cover (dut.u_lane0.prb_retry_want && dut.u_lane0.prb_dec_behind_q);
      c_key_over_spare : cover (dut.u_lane0.prb_load_key && dut.u_lane0.prb_spare_v_q);
      c_spare_ret : cover (dut.u_lane0.prb_spare_ret);
      c_key_ret : cover (dut.u_lane0.prb_key_ret);
      c_key_gives_way_moves : cover (dut.u_lane0.prb_key_yield && dut.u_lane0.prb_key_move);
      c_p2_ret : cover (dut.u_lane1.prb_p2_ret);
    end
  end

endmodule

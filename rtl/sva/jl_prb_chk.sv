// Checker of jl_prb, bound into every instance
module jl_prb_chk #(
    parameter int HT_BUCKET_AW = 14
) (
    input logic clk,
    input logic rst_n,

    input logic        bf_prb0_valid,
    input logic [ 6:0] bf_prb0_slot,
    input logic [47:0] bf_prb0_pos,
    input logic        bf_prb1_valid,
    input logic [ 6:0] bf_prb1_slot,
    input logic [47:0] bf_prb1_pos,
    input logic        prb_rob0_valid,
    input logic [ 6:0] prb_rob0_slot,
    input logic        prb_rob1_valid,
    input logic [ 6:0] prb_rob1_slot,

    input logic                    l0_req,
    input logic                    l0_gnt,
    input logic [             6:0] l0_slot,
    input logic [             7:0] l0_banks,
    input logic [             7:0] l0_banks_a,
    input logic [HT_BUCKET_AW-1:0] l0_bucket_a,
    input logic [HT_BUCKET_AW-1:0] l0_bucket_b,
    input logic                    l1_req,
    input logic                    l1_gnt,
    input logic [             6:0] l1_slot,
    input logic [             7:0] l1_banks,
    input logic [             7:0] l1_banks_a,
    input logic [HT_BUCKET_AW-1:0] l1_bucket_a,
    input logic [HT_BUCKET_AW-1:0] l1_bucket_b,
    input logic [             6:0] head,
    input logic                    l0_older,
    input logic [             7:0] prb_req_pcredit_ret,
    input logic [             1:0] prb_stat_probes,
    input logic [            47:0] end_rem0,
    input logic [            47:0] end_rem1,

    input logic [                7:0] bank_l0,
    input logic [                7:0] bank_l1,
    input logic [                7:0] bank_eng,
    input logic                       init_busy,
    input logic [               31:0] ram_en,
    input logic [               31:0] ram_we,
    input logic [32*HT_BUCKET_AW-1:0] ram_addr,

    input logic                    upd_prb_req,
    input logic                    upd_prb_write,
    input logic [             2:0] upd_prb_bank,
    input logic [HT_BUCKET_AW-1:0] upd_prb_bucket,
    input logic [             1:0] upd_prb_way,
    input logic [            87:0] upd_prb_wdata,
    input logic                    upd_prb_init_req,
    input logic                    prb_upd_done,
    input logic                    prb_upd_init_done,
    input logic                    eng_req,
    input logic                    eng_gnt
);

  localparam int AW = HT_BUCKET_AW;
  localparam int SLOTS = 128;
  localparam int NLONG = 48;
  localparam int HOLD_WAIT = 16;
  localparam int SLOT_AGE_MAX = 4096;

  // slot occupancy and credits per lookup
  logic [SLOTS-1:0] busy_q;
  int               owed_q                    [SLOTS];
  int               paid_q                    [SLOTS];
  int               wait_q;
  int               age_q                     [SLOTS];

  wire              issue0 = l0_req && l0_gnt;
  wire              issue1 = l1_req && l1_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      wait_q <= 0;
      for (int i = 0; i < SLOTS; i++) begin
        owed_q[i] <= 0;
        paid_q[i] <= 0;
        age_q[i]  <= 0;
      end
    end else begin
      if (bf_prb0_valid) begin
        busy_q[bf_prb0_slot] <= 1'b1;
        owed_q[bf_prb0_slot] <= $countones(bf_prb0_pos);
        paid_q[bf_prb0_slot] <= 0;
      end
      if (bf_prb1_valid) begin
        busy_q[bf_prb1_slot] <= 1'b1;
        owed_q[bf_prb1_slot] <= $countones(bf_prb1_pos);
        paid_q[bf_prb1_slot] <= 0;
      end
      if (issue0) paid_q[l0_slot] <= paid_q[l0_slot] + 1;
      if (issue1) paid_q[l1_slot] <= paid_q[l1_slot] + 1;
      if (prb_rob0_valid) busy_q[prb_rob0_slot] <= 1'b0;
      if (prb_rob1_valid) busy_q[prb_rob1_slot] <= 1'b0;
      wait_q <= (eng_req && !eng_gnt) ? wait_q + 1 : 0;
      for (int i = 0; i < SLOTS; i++) age_q[i] <= busy_q[i] ? age_q[i] + 1 : 0;
    end
  end

  // a lane's grant reads all four ways of both of its buckets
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

  // the two banks of a request, bank A among them
  function automatic bit two_banks(logic [7:0] banks, logic [7:0] banks_a);
    return $countones(banks) == 2 && $countones(banks_a) == 1 && (banks_a & ~banks) == '0;
  endfunction

  // slots
  a_accept_free0 :
  assert property (@(posedge clk) disable iff (!rst_n) bf_prb0_valid |-> !busy_q[bf_prb0_slot])
  else $error("slot %0d accepted while in use", bf_prb0_slot);

  a_accept_free1 :
  assert property (@(posedge clk) disable iff (!rst_n) bf_prb1_valid |-> !busy_q[bf_prb1_slot])
  else $error("slot %0d accepted while in use", bf_prb1_slot);

  a_accept_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bf_prb0_valid |-> !bf_prb0_slot[0]) and (bf_prb1_valid |-> bf_prb1_slot[0]))
  else $error("lookup on the port of the other slot parity");

  a_accept_pos :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bf_prb0_valid |-> (bf_prb0_pos != '0)) and (bf_prb1_valid |-> (bf_prb1_pos != '0)))
  else $error("lookup without positive length");

  a_result0_once :
  assert property (@(posedge clk) disable iff (!rst_n) prb_rob0_valid |-> busy_q[prb_rob0_slot] && !prb_rob0_slot[0])
  else $error("lane 0 result for slot %0d, not in use or odd", prb_rob0_slot);

  a_result1_once :
  assert property (@(posedge clk) disable iff (!rst_n) prb_rob1_valid |-> busy_q[prb_rob1_slot] && prb_rob1_slot[0])
  else $error("lane 1 result for slot %0d, not in use or even", prb_rob1_slot);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_slot_ends :
    assert property (@(posedge clk) disable iff (!rst_n) age_q[s] < SLOT_AGE_MAX)
    else $error("slot %0d without a result for %0d cycles", s, SLOT_AGE_MAX);
  end

  // probes
  a_issue0_busy :
  assert property (@(posedge clk) disable iff (!rst_n) issue0 |-> busy_q[l0_slot] && !l0_slot[0])
  else $error("lane 0 probe for slot %0d", l0_slot);

  a_issue1_busy :
  assert property (@(posedge clk) disable iff (!rst_n) issue1 |-> busy_q[l1_slot] && l1_slot[0])
  else $error("lane 1 probe for slot %0d", l1_slot);

  a_lane0_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (bank_l0 == (issue0 ? l0_banks : 8'd0)) && (!l0_req || two_banks(
      l0_banks, l0_banks_a
  )))
  else $error("lane 0 holds banks %b for one probe", bank_l0);

  a_lane1_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (bank_l1 == (issue1 ? l1_banks : 8'd0)) && (!l1_req || two_banks(
      l1_banks, l1_banks_a
  )))
  else $error("lane 1 holds banks %b for one probe", bank_l1);

  // the registered age order of the two requests matches the head
  function automatic bit older(logic [6:0] a, logic [6:0] b, logic [6:0] from);
    return ((a >= from) == (b >= from)) ? (a < b) : (a >= from);
  endfunction

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) l0_req && l1_req |-> l0_older == older(
      l0_slot, l1_slot, head
  ))
  else $error("lane order %0b for slots %0d and %0d at head %0d", l0_older, l0_slot, l1_slot, head);

  a_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) (l0_gnt |-> l0_req) and (l1_gnt |-> l1_req) and (eng_gnt |-> eng_req))
  else $error("grant without request");

  a_lane0_read :
  assert property (@(posedge clk) disable iff (!rst_n) issue0 |-> reads_buckets(
      ram_en, ram_we, ram_addr, l0_banks, l0_banks_a, l0_bucket_a, l0_bucket_b
  ))
  else $error("lane 0 probe does not read both buckets in one cycle");

  a_lane1_read :
  assert property (@(posedge clk) disable iff (!rst_n) issue1 |-> reads_buckets(
      ram_en, ram_we, ram_addr, l1_banks, l1_banks_a, l1_bucket_a, l1_bucket_b
  ))
  else $error("lane 1 probe does not read both buckets in one cycle");

  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !issue0 && !issue1 && !eng_gnt)
  else $error("access granted during initialisation");

  for (genvar b = 0; b < 8; b++) begin : g_bank
    a_bank_once :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {bank_l0[b], bank_l1[b], bank_eng[b], init_busy}
    ))
    else $error("bank %0d granted twice", b);
  end

  // credits: every positive length of a lookup is returned exactly once,
  // as a probe or at its end
  a_credit0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_rob0_valid |-> (paid_q[prb_rob0_slot] + $countones(
      end_rem0
  ) == owed_q[prb_rob0_slot]) && (owed_q[prb_rob0_slot] <= NLONG))
  else
    $error(
        "slot %0d returned %0d + %0d credits for %0d lengths",
        prb_rob0_slot,
        paid_q[prb_rob0_slot],
        $countones(
            end_rem0
        ),
        owed_q[prb_rob0_slot]
    );

  a_credit1 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prb_rob1_valid |-> (paid_q[prb_rob1_slot] + $countones(
      end_rem1
  ) == owed_q[prb_rob1_slot]) && (owed_q[prb_rob1_slot] <= NLONG))
  else
    $error(
        "slot %0d returned %0d + %0d credits for %0d lengths",
        prb_rob1_slot,
        paid_q[prb_rob1_slot],
        $countones(
            end_rem1
        ),
        owed_q[prb_rob1_slot]
    );

  // the returns of a cycle reach the intake three cycles later, summed
  wire [7:0] credit_events = 8'(issue0) + 8'(issue1) + 8'($countones(
      end_rem0
  )) + 8'($countones(
      end_rem1
  ));

  a_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n) ##3 prb_req_pcredit_ret == $past(
      credit_events, 3
  ))
  else $error("credit return %0d, events %0d", prb_req_pcredit_ret, $past(credit_events, 3));

  a_probe_stat :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 prb_stat_probes == $past(
      2'(issue0) + 2'(issue1)
  ))
  else $error("probe count %0d", prb_stat_probes);

  a_probe_owed0 :
  assert property (@(posedge clk) disable iff (!rst_n) issue0 |-> paid_q[l0_slot] < owed_q[l0_slot])
  else $error("slot %0d probed more lengths than it has", l0_slot);

  a_probe_owed1 :
  assert property (@(posedge clk) disable iff (!rst_n) issue1 |-> paid_q[l1_slot] < owed_q[l1_slot])
  else $error("slot %0d probed more lengths than it has", l1_slot);

  a_end_rem0 :
  assert property (@(posedge clk) disable iff (!rst_n) !prb_rob0_valid |-> end_rem0 == '0)
  else $error("lane 0 remainder without a result");

  a_end_rem1 :
  assert property (@(posedge clk) disable iff (!rst_n) !prb_rob1_valid |-> end_rem1 == '0)
  else $error("lane 1 remainder without a result");

  // engine port
  a_done_req :
  assert property (@(posedge clk) disable iff (!rst_n) prb_upd_done |-> upd_prb_req)
  else $error("engine done without a request");

  a_init_done_req :
  assert property (@(posedge clk) disable iff (!rst_n) prb_upd_init_done |-> upd_prb_init_req)
  else $error("init done without a request");

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   upd_prb_req && !prb_upd_done |=> upd_prb_req && $stable(
      upd_prb_write
  ) && $stable(
      upd_prb_bank
  ) && $stable(
      upd_prb_bucket
  ) && $stable(
      upd_prb_way
  ) && $stable(
      upd_prb_wdata
  ))
  else $error("engine request changed before done");

  a_init_held :
  assert property (@(posedge clk) disable iff (!rst_n) upd_prb_init_req && !prb_upd_init_done |=> upd_prb_init_req)
  else $error("init request dropped before done");

  a_engine_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < HOLD_WAIT)
  else $error("engine waited %0d cycles for its bank", wait_q);

endmodule

bind jl_prb jl_prb_chk #(
    .HT_BUCKET_AW(HT_BUCKET_AW)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .bf_prb0_valid      (bf_prb0_valid),
    .bf_prb0_slot       (bf_prb0_slot),
    .bf_prb0_pos        (bf_prb0_pos),
    .bf_prb1_valid      (bf_prb1_valid),
    .bf_prb1_slot       (bf_prb1_slot),
    .bf_prb1_pos        (bf_prb1_pos),
    .prb_rob0_valid     (prb_rob0_valid),
    .prb_rob0_slot      (prb_rob0_slot),
    .prb_rob1_valid     (prb_rob1_valid),
    .prb_rob1_slot      (prb_rob1_slot),
    .l0_req             (prb_l0_req),
    .l0_gnt             (prb_l0_gnt),
    .l0_slot            (prb_l0_slot),
    .l0_banks           (prb_l0_banks),
    .l0_banks_a         (prb_l0_banks_a),
    .l0_bucket_a        (prb_l0_bucket_a),
    .l0_bucket_b        (prb_l0_bucket_b),
    .l1_req             (prb_l1_req),
    .l1_gnt             (prb_l1_gnt),
    .l1_slot            (prb_l1_slot),
    .l1_banks           (prb_l1_banks),
    .l1_banks_a         (prb_l1_banks_a),
    .l1_bucket_a        (prb_l1_bucket_a),
    .l1_bucket_b        (prb_l1_bucket_b),
    .head               (prb_head_q),
    .l0_older           (u_arb.prb_l0_older_q),
    .prb_req_pcredit_ret(prb_req_pcredit_ret),
    .prb_stat_probes    (prb_stat_probes),
    .end_rem0           (prb_l0_end_rem),
    .end_rem1           (prb_l1_end_rem),
    .bank_l0            (prb_bank_l0),
    .bank_l1            (prb_bank_l1),
    .bank_eng           (prb_bank_eng),
    .init_busy          (prb_init_busy),
    .ram_en             (prb_ram_en),
    .ram_we             (prb_ram_we),
    .ram_addr           (prb_ram_addr),
    .upd_prb_req        (upd_prb_req),
    .upd_prb_write      (upd_prb_write),
    .upd_prb_bank       (upd_prb_bank),
    .upd_prb_bucket     (upd_prb_bucket),
    .upd_prb_way        (upd_prb_way),
    .upd_prb_wdata      (upd_prb_wdata),
    .upd_prb_init_req   (upd_prb_init_req),
    .prb_upd_done       (prb_upd_done),
    .prb_upd_init_done  (prb_upd_init_done),
    .eng_req            (prb_eng_req),
    .eng_gnt            (prb_eng_gnt)
);

// Checker of one probe lane: every stage that holds a lookup holds its own
// slot, the pick takes only ready slots, and no stage register is loaded
// while it holds a lookup that does not leave.
module jl_prb_lane_chk (
    input logic clk,
    input logic rst_n,

    input logic [63:0] active,
    input logic [63:0] inflight,
    input logic [63:0] pick_onehot,
    input logic [63:0] pick_winners,
    input logic [63:0] pick_last,
    input logic        bypass,

    input logic       pick_v,
    input logic       pick_take,
    input logic [6:0] pick_slot,
    input logic       pick_found,
    input logic       pick_ret,
    input logic [6:0] pick_win_slot,
    input logic       key_v,
    input logic       key_take,
    input logic       key_move,
    input logic       key_ret,
    input logic [6:0] key_slot,
    input logic       spare_v,
    input logic       spare_load,
    input logic       spare_ret,
    input logic [6:0] spare_slot,
    input logic       req_v,
    input logic       req_take,
    input logic       req_oust,
    input logic       gnt,
    input logic [6:0] req_slot,
    input logic [6:0] next_slot,
    input logic [6:0] head,
    input logic       retry_want,
    input logic       retry_load,
    input logic       rd_v,
    input logic [6:0] rd_slot,
    input logic       dec_v,
    input logic [6:0] dec_slot,
    input logic       fb_v,
    input logic       fb_ret,
    input logic [6:0] fb_slot,
    input logic       hold_v,
    input logic [6:0] hold_slot
);

  localparam int STAGES = 8;

  wire  [STAGES-1:0] stage_v = {hold_v, fb_v || fb_ret, dec_v, rd_v, req_v, spare_v, key_v, pick_v};
  logic [       6:0] stage_slot[STAGES];

  assign stage_slot[0] = pick_slot;
  assign stage_slot[1] = key_slot;
  assign stage_slot[2] = spare_slot;
  assign stage_slot[3] = req_slot;
  assign stage_slot[4] = rd_slot;
  assign stage_slot[5] = dec_slot;
  assign stage_slot[6] = fb_slot;
  assign stage_slot[7] = hold_slot;

  function automatic bit stages_apart(logic [STAGES-1:0] v, logic [6:0] slot[STAGES]);
    for (int i = 0; i < STAGES; i++) begin
      for (int j = i + 1; j < STAGES; j++) begin
        if (v[i] && v[j] && slot[i] == slot[j]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit stages_in_flight(logic [STAGES-1:0] v, logic [6:0] slot[STAGES],
                                          logic [63:0] act, logic [63:0] infl);
    for (int i = 0; i < STAGES - 1; i++) begin
      if (v[i] && !(act[slot[i][6:1]] && infl[slot[i][6:1]])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // one lookup, one place in the loop
  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_onehot & ~(active & ~inflight)) == '0);
  a_stages_apart :
  assert property (@(posedge clk) disable iff (!rst_n) stages_apart(stage_v, stage_slot));
  a_stages_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) stages_in_flight(
      stage_v, stage_slot, active, inflight
  ));
  a_winners_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_winners & ~(active & ~inflight) & ~pick_last) == '0);
  a_last_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (pick_last & ~inflight) == '0);
  a_flight_active :
  assert property (@(posedge clk) disable iff (!rst_n) (inflight & ~active) == '0);
  a_hold_ended :
  assert property (@(posedge clk) disable iff (!rst_n) hold_v |-> !active[hold_slot[6:1]]);

  // no stage register is loaded over a lookup that stays
  a_pick_held :
  assert property (@(posedge clk) disable iff (!rst_n) pick_v && !pick_take |=> pick_v && $stable(
      pick_slot
  ));
  a_key_held :
  assert property (@(posedge clk) disable iff (!rst_n) key_v && !key_move && !key_ret |=> key_v && $stable(
      key_slot
  ));
  a_key_load :
  assert property (@(posedge clk) disable iff (!rst_n) key_take |-> !key_v || key_move || key_ret);
  a_bypass_alone :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> !pick_v && pick_onehot == '0 && key_take);
  a_spare_held :
  assert property (@(posedge clk) disable iff (!rst_n) spare_v && !spare_load && !req_oust |=> spare_v && $stable(
      spare_slot
  ));
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_v && !gnt && !req_take |=> req_v && $stable(
      req_slot
  ));
  a_req_load :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |=> req_v && req_slot == $past(
      next_slot
  ));

  // request order
  function automatic bit older(logic [6:0] a, logic [6:0] b, logic [6:0] from);
    return ((a >= from) == (b >= from)) ? (a < b) : (a >= from);
  endfunction

  // Lookups waiting outside the loop (ready or in P2), a cycle late as the
  // lane sees them for a retry.
  logic [63:0] waiting_q;
  logic [ 6:0] waiting_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      waiting_head_q <= '0;
    end else begin
      waiting_q <= (active & ~inflight) | (pick_v ? 64'(1) << pick_slot[6:1] : '0);
      waiting_head_q <= head;
    end
  end

  function automatic bit elder_waiting(logic [63:0] waiting, logic [6:0] slot, logic [6:0] from);
    for (int i = 0; i < 64; i++) begin
      if (waiting[i] && older({i[5:0], slot[0]}, slot, from)) return 1'b1;
    end
    return 1'b0;
  endfunction

  wire retry_cand = retry_want && !elder_waiting(waiting_q, dec_slot, waiting_head_q);
  wire req_free = !req_v || gnt;

  a_retry_yields :
  assert property (@(posedge clk) disable iff (!rst_n) retry_load |-> retry_cand && next_slot == dec_slot);
  a_oldest_over_spare :
  assert property (@(posedge clk) disable iff (!rst_n) req_take && spare_v |->
      next_slot == spare_slot || older(next_slot, spare_slot, head));
  a_oldest_over_key :
  assert property (@(posedge clk) disable iff (!rst_n) req_take && key_v |->
      next_slot == key_slot || older(next_slot, key_slot, head));
  a_oldest_over_retry :
  assert property (@(posedge clk) disable iff (!rst_n) req_take && retry_cand |->
      next_slot == dec_slot || older(next_slot, dec_slot, head));
  a_take_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_free && (retry_cand || spare_v || key_v) |-> req_take);
  a_take_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> retry_cand || spare_v || key_v);
  a_displace_older :
  assert property (@(posedge clk) disable iff (!rst_n) req_v && !gnt && req_take |->
      older(next_slot, req_slot, head));
  a_displace_when_older :
  assert property (@(posedge clk) disable iff (!rst_n) req_v && !gnt && ((retry_cand && older(
      dec_slot, req_slot, head
  )) || (spare_v && older(
      spare_slot, req_slot, head
  )) || (key_v && older(
      key_slot, req_slot, head
  ))) |-> req_take);
  a_oust_flag :
  assert property (@(posedge clk) disable iff (!rst_n) req_oust == (req_v && !gnt && req_take));
  a_displaced_spare :
  assert property (@(posedge clk) disable iff (!rst_n) req_oust |=> spare_v && spare_slot == $past(
      req_slot
  ));
  a_spare_younger :
  assert property (@(posedge clk) disable iff (!rst_n) spare_v |-> req_v && older(
      req_slot, spare_slot, head
  ));
  a_spare_ret :
  assert property (@(posedge clk) disable iff (!rst_n) spare_ret == (req_oust && spare_v && next_slot != spare_slot));
  a_spare_ret_ready :
  assert property (@(posedge clk) disable iff (!rst_n) spare_ret |=> active[$past(
      spare_slot[6:1]
  )] && !inflight[$past(
      spare_slot[6:1]
  )]);
  a_retry_lost_ready :
  assert property (@(posedge clk) disable iff (!rst_n) retry_want && !retry_load |=> active[$past(
      dec_slot[6:1]
  )] && !inflight[$past(
      dec_slot[6:1]
  )]);
  a_key_moves :
  assert property (@(posedge clk) disable iff (!rst_n) key_v && ((!spare_v && !req_oust) || (req_take && next_slot == key_slot)) |-> key_move);

  // give-way to an older lookup directly behind
  a_key_gives_way :
  assert property (@(posedge clk) disable iff (!rst_n) key_v && pick_v && older(
      pick_slot, key_slot, head
  ) |=> !(key_v && key_slot == $past(
      key_slot
  )));
  a_key_ret :
  assert property (@(posedge clk) disable iff (!rst_n) key_ret |=> active[$past(
      key_slot[6:1]
  )] && !inflight[$past(
      key_slot[6:1]
  )]);
  a_pick_gives_way :
  assert property (@(posedge clk) disable iff (!rst_n) pick_v && pick_found && older(
      pick_win_slot, pick_slot, head
  ) |=> pick_v && pick_slot == $past(
      pick_win_slot
  ));
  a_pick_ret :
  assert property (@(posedge clk) disable iff (!rst_n) pick_ret |=> active[$past(
      pick_slot[6:1]
  )] && !inflight[$past(
      pick_slot[6:1]
  )]);

  // Every active slot is in exactly one place: the ready set, P2, the key,
  // spare, request, read or decision register, or the fall-back register.
  function automatic bit one_place(logic [63:0] act, logic [63:0] infl,
                                   logic [STAGES-1:0] v, logic [6:0] slot[STAGES]);
    for (int i = 0; i < 64; i++) begin
      int places = (act[i] && !infl[i]) ? 1 : 0;
      for (int j = 0; j < STAGES - 1; j++) begin
        if (v[j] && slot[j][6:1] == i[5:0]) places++;
      end
      if (places != (act[i] ? 1 : 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) one_place(active, inflight, stage_v, stage_slot));
  a_result_regs :
  assert property (@(posedge clk) disable iff (!rst_n) !(hold_v && (fb_v || fb_ret)) && !(fb_v && fb_ret));

endmodule

bind jl_prb_lane jl_prb_lane_chk u_lane_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .active     (prb_active_q),
    .inflight   (prb_inflight_q),
    .pick_onehot(prb_pick_onehot),
    .pick_winners(u_pick.prb_hi_s1 | u_pick.prb_lo_s1),
    .pick_last  (u_pick.prb_last_q),
    .bypass     (prb_bypass),
    .pick_v     (prb_pick_v_s2),
    .pick_take  (prb_pick_accept),
    .pick_slot  (prb_pick_slot_s2),
    .pick_found (|u_pick.prb_grp_pick),
    .pick_ret   (prb_p2_ret),
    .pick_win_slot({prb_pick_idx, LANE[0]}),
    .key_v      (prb_key_v_s3),
    .key_take   (prb_key_take),
    .key_move   (prb_key_move),
    .key_ret    (prb_key_ret),
    .key_slot   (prb_key_slot_s3),
    .spare_v    (prb_spare_v_q),
    .spare_load (prb_load_spare),
    .spare_ret  (prb_spare_ret),
    .spare_slot (prb_spare_q[T_SLOT+:7]),
    .req_v      (prb_req_v_q),
    .req_take   (prb_req_load),
    .req_oust   (prb_req_oust),
    .gnt        (gnt),
    .req_slot   (prb_req_q[T_SLOT+:7]),
    .next_slot  (next_slot),
    .head       (head),
    .retry_want (prb_retry_want),
    .retry_load (prb_retry_load),
    .rd_v       (prb_rd_v_q),
    .rd_slot    (prb_rd_q[T_SLOT+:7]),
    .dec_v      (prb_dec_v_q),
    .dec_slot   (prb_dec_q[T_SLOT+:7]),
    .fb_v       (prb_fb_v_q),
    .fb_ret     (prb_fb_ret_q),
    .fb_slot    (prb_fb_slot_q),
    .hold_v     (prb_hold_v_q),
    .hold_slot  (prb_hold_slot_q)
);

// Checker of the error record: every corrected or uncorrectable entry of a
// cycle is either the one logged or counted among the unlogged of its kind.
module jl_prb_err_chk (
    input logic clk,
    input logic rst_n,

    input logic       l0_valid,
    input logic [7:0] l0_corr,
    input logic [7:0] l0_uncorr,
    input logic       l1_valid,
    input logic [7:0] l1_corr,
    input logic [7:0] l1_uncorr,
    input logic       eng_valid,
    input logic [3:0] eng_corr,
    input logic [3:0] eng_uncorr,

    input logic        prb_err_valid,
    input logic [63:0] prb_err_rec,
    input logic [ 4:0] prb_err_drop_corr,
    input logic [ 4:0] prb_err_drop_uncorr
);

  localparam int KIND_LSB = 20;
  localparam logic [3:0] KIND_CORRECTED = 4'd1;
  localparam logic [3:0] KIND_UNCORRECTABLE = 4'd2;

  wire [19:0] flagged = {
    {4{eng_valid}} & (eng_corr | eng_uncorr),
    {8{l1_valid}} & (l1_corr | l1_uncorr),
    {8{l0_valid}} & (l0_corr | l0_uncorr)
  };
  wire [19:0] uncorrectable = flagged & {eng_uncorr, l1_uncorr, l0_uncorr};
  wire [19:0] corrected = flagged & ~uncorrectable;
  wire [3:0] kind = prb_err_rec[KIND_LSB+:4];
  wire logged_corr = prb_err_valid && (kind == KIND_CORRECTED);
  wire logged_uncorr = prb_err_valid && (kind == KIND_UNCORRECTABLE);

  a_record_when_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 prb_err_valid == $past(flagged != 20'd0))
  else $error("record valid %0b for flags %h", $sampled(prb_err_valid), $past(flagged));

  a_corrected_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ##1 prb_err_drop_corr + 5'(logged_corr) == $past(5'($countones(corrected))))
  else
    $error("corrected: %0d unlogged and %0b logged, %0d seen", $sampled(prb_err_drop_corr),
           $sampled(logged_corr), $past($countones(corrected)));

  a_uncorrectable_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ##1 prb_err_drop_uncorr + 5'(logged_uncorr) == $past(5'($countones(uncorrectable))))
  else
    $error("uncorrectable: %0d unlogged and %0b logged, %0d seen", $sampled(prb_err_drop_uncorr),
           $sampled(logged_uncorr), $past($countones(uncorrectable)));

  c_several :
  cover property (@(posedge clk) disable iff (!rst_n) 6'(prb_err_drop_corr) + 6'(prb_err_drop_uncorr) >= 6'd2);

endmodule

bind jl_prb_err jl_prb_err_chk u_err_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .l0_valid           (l0_valid),
    .l0_corr            (l0_corr),
    .l0_uncorr          (l0_uncorr),
    .l1_valid           (l1_valid),
    .l1_corr            (l1_corr),
    .l1_uncorr          (l1_uncorr),
    .eng_valid          (eng_valid),
    .eng_corr           (eng_corr),
    .eng_uncorr         (eng_uncorr),
    .prb_err_valid      (prb_err_valid),
    .prb_err_rec        (prb_err_rec),
    .prb_err_drop_corr  (prb_err_drop_corr),
    .prb_err_drop_uncorr(prb_err_drop_uncorr)
);

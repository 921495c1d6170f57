// Assertions of jl_bf and its banks: credits, lanes, queues, answers, order
// and engine handshakes
module jl_bf_chk #(
    parameter BF_WORD_AW = 12,
    parameter RA_AW = 6,
    parameter QDEPTH = 6,
    parameter LANE_ROWS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire        req_bf_valid,
    input wire [ 6:0] req_bf_slot,
    input wire        req_bf_family,
    input wire        idx_bf_valid,
    input wire [47:0] idx_bf_mask,
    input wire        idx_bf_uncorrectable,
    input wire [ 6:0] bf_req_pcredit_ret,
    input wire [ 8:0] bf_req_qcredit_ret,
    input wire [ 3:0] bf_req_ecredit_ret,
    input wire        bf_prb0_valid,
    input wire [ 6:0] bf_prb0_slot,
    input wire [47:0] bf_prb0_pos,
    input wire        bf_prb1_valid,
    input wire [ 6:0] bf_prb1_slot,
    input wire [47:0] bf_prb1_pos,
    input wire        bf_rob0_valid,
    input wire [ 6:0] bf_rob0_slot,
    input wire        bf_rob1_valid,
    input wire [ 6:0] bf_rob1_slot,
    input wire [ 1:0] bf_stat_bypass,

    input wire                  upd_bf_init_req,
    input wire                  bf_upd_init_done,
    input wire                  upd_bf_wr_req,
    input wire [           4:0] upd_bf_wr_bank,
    input wire [BF_WORD_AW-1:0] upd_bf_wr_word,
    input wire [          63:0] upd_bf_wr_data,
    input wire                  bf_upd_wr_done,
    input wire                  bf_wr_take,
    input wire                  bf_upd_perr_valid,
    input wire                  upd_bf_perr_ready,
    input wire [           4:0] bf_upd_perr_bank,
    input wire [BF_WORD_AW-1:0] bf_upd_perr_word,
    input wire                  bf_err_valid,
    input wire [           5:0] bf_err_drops,

    input wire                      bf_pk_valid,
    input wire [         RA_AW-1:0] bf_pk_entry,
    input wire [               2:0] bf_pk_span,
    input wire [               5:0] bf_pk_total,
    input wire                      bf_pk_follow,
    input wire [          32*5-1:0] bf_lane_count,
    input wire [              31:0] bf_head_valid,
    input wire [         32*63-1:0] bf_head_query,
    input wire [          32*5-1:0] bf_head_bank,
    input wire [              63:0] bf_stg_valid,
    input wire [(64*(RA_AW+4))-1:0] bf_stg_tag,
    input wire [          32*3-1:0] bf_space,
    input wire [              31:0] bf_freed,
    input wire [     32*QDEPTH-1:0] bf_occupied,
    input wire [              31:0] bf_ans_valid,
    input wire [              31:0] bf_ans_pos,
    input wire [              31:0] bf_ans_take,
    input wire [              31:0] bf_ans_counted,
    input wire [(32*(RA_AW+4))-1:0] bf_ans_tag,
    input wire [           RA_AW:0] bf_ra_occupancy,
    input wire [  (1<<RA_AW)*5-1:0] bf_ra_open,
    input wire [    (1<<RA_AW)-1:0] bf_ra_zero,
    input wire                      bf_ra_release,
    input wire                      bf_ra_pair,
    input wire                      bf_ra_bypass,
    input wire [           RA_AW:0] bf_ra_head,
    input wire [           RA_AW:0] bf_ra_tail,
    input wire [    (1<<RA_AW)-1:0] bf_ra_head_oh,
    input wire [           RA_AW:0] bf_ra_lookups,
    input wire [              47:0] bf_ra_head_rank_pos,
    input wire [              47:0] bf_ra_next_rank_pos,
    input wire                      bf_ra_head_follow,
    input wire                      bf_ra_next_follow,
    input wire [               1:0] bf_ra_span,
    input wire [               1:0] bf_ra_next_span,
    input wire [               9:0] bf_pcredit_carry,
    input wire [              31:0] bf_perr,
    input wire [               2:0] bf_perr_count
);

  localparam RA_DEPTH = 1 << RA_AW;
  localparam NSLOT = 16;
  localparam TAG_W = RA_AW + 4;
  localparam QCREDITS = 32 * LANE_ROWS;
  localparam BOUND = 1024;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_in_pair :
  assert property (req_bf_valid == idx_bf_valid)
  else $error("descriptor and index result out of step");

  // filter credits as jl_req reserves them: never more back than reserved,
  // never more held than the pool, all back when the stage is idle
  longint qcredit_open;
  longint ecredit_open;
  longint pcredit_open;
  int     idle_cycles;
  int     in_flight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qcredit_open <= 0;
      ecredit_open <= 0;
      pcredit_open <= 0;
      idle_cycles  <= 0;
    end else begin
      qcredit_open <= qcredit_open + (req_bf_valid ? (req_bf_family ? 48 : 16) : 0) -
          longint'(bf_req_qcredit_ret);
      ecredit_open <= ecredit_open + (req_bf_valid ? (req_bf_family ? 3 : 1) : 0) -
          longint'(bf_req_ecredit_ret);
      pcredit_open <= pcredit_open + (req_bf_valid ? (req_bf_family ? 48 : 16) : 0) -
          longint'(bf_req_pcredit_ret) - (bf_prb0_valid ? $countones(
          bf_prb0_pos
      ) : 0) - (bf_prb1_valid ? $countones(
          bf_prb1_pos
      ) : 0);
      if (in_flight != 0 || req_bf_valid) idle_cycles <= 0;
      else if (idle_cycles < 100) idle_cycles <= idle_cycles + 1;
    end
  end

  a_qcredit_bound :
  assert property (qcredit_open >= 0 && qcredit_open <= QCREDITS)
  else $error("query credits held by the filter stage out of range: %0d", qcredit_open);

  a_ecredit_bound :
  assert property (ecredit_open >= 0 && ecredit_open <= RA_DEPTH)
  else $error("entry credits held by the filter stage out of range: %0d", ecredit_open);

  a_pcredit_bound :
  assert property (pcredit_open >= 0)
  else $error("more probe-work credits returned than reserved");

  // The carry holds credits the stage owes, so it stays within what the
  // stage holds, and with it within the pool.
  a_pcredit_carry :
  assert property (longint'(bf_pcredit_carry) <= pcredit_open)
  else $error("probe-work carry %0d over the %0d credits held", bf_pcredit_carry, pcredit_open);

  a_credit_all :
  assert property (idle_cycles >= 8 |-> qcredit_open == 0 && ecredit_open == 0 && pcredit_open == 0)
  else
    $error(
        "credits not returned: %0d query, %0d entry, %0d probe-work",
        qcredit_open,
        ecredit_open,
        pcredit_open
    );

  // lanes never hold more than their rows
  logic [31:0] lane_ok;
  always_comb begin
    for (int l = 0; l < 32; l++) lane_ok[l] = (int'(bf_lane_count[l*5+:5]) <= LANE_ROWS);
  end

  a_lane_rows :
  assert property (lane_ok == 32'hFFFF_FFFF)
  else $error("lane over its rows: %h", ~lane_ok);

  // each lane's head bank register agrees with its head row
  logic [31:0] head_bank_ok;
  always_comb begin
    for (int l = 0; l < 32; l++) begin
      head_bank_ok[l] = !bf_head_valid[l] || (bf_head_bank[l*5+:5] == bf_head_query[l*63+:5]);
    end
  end

  a_head_bank :
  assert property (head_bank_ok == 32'hFFFF_FFFF)
  else $error("head bank register differs from the head row: %h", ~head_bank_ok);

  // bank queues: room count, occupancy, staged queries and the freed entry
  // add up to the depth, and the queue never holds more than the depth
  logic [31:0] bank_ok;
  logic [31:0] bank_room_ok;
  logic [31:0] bank_within_depth;
  always_comb begin
    for (int b = 0; b < 32; b++) begin
      automatic int occ = $countones(bf_occupied[b*QDEPTH+:QDEPTH]);
      automatic int stg = $countones(bf_stg_valid[b*2+:2]);
      bank_ok[b] = (int'(bf_space[b*3+:3]) + occ + stg + int'(bf_freed[b]) == QDEPTH);
      bank_room_ok[b] = (occ + stg <= QDEPTH);
      bank_within_depth[b] = (occ <= QDEPTH);
    end
  end

  a_queue_credit :
  assert property (bank_ok == 32'hFFFF_FFFF)
  else $error("bank queue credits out of balance: %h", ~bank_ok);

  a_queue_room :
  assert property (bank_room_ok == 32'hFFFF_FFFF)
  else $error("bank queue written without room: %h", ~bank_room_ok);

  a_queue_depth :
  assert property (bank_within_depth == 32'hFFFF_FFFF)
  else $error("bank queue holds more than %0d queries: %h", QDEPTH, ~bank_within_depth);

  // reassembly ring: allocation at the tail with room, never over the depth,
  // and a lookup at the head exactly when the ring is not empty
  a_ring_room :
  assert property (bf_pk_valid |-> int'(bf_ra_occupancy) + int'(bf_pk_span) <= RA_DEPTH)
  else $error("reassembly ring overflows: %0d entries used, %0d more", bf_ra_occupancy, bf_pk_span);

  a_ring_tail :
  assert property (bf_pk_valid |-> bf_pk_entry == bf_ra_tail[RA_AW-1:0])
  else $error("lookup allocated at entry %0d, tail at %0d", bf_pk_entry, bf_ra_tail[RA_AW-1:0]);

  a_ring_bound :
  assert property (int'(bf_ra_occupancy) <= RA_DEPTH)
  else $error("reassembly ring over its depth");

  a_head_one_hot :
  assert property (bf_ra_head_oh == (RA_DEPTH)'(1) << bf_ra_head[RA_AW-1:0])
  else $error("one-hot head out of step with the head pointer");

  a_head_valid :
  assert property ((bf_ra_lookups == '0) == (bf_ra_head == bf_ra_tail))
  else $error("%0d lookups in the ring with %0d entries in use", bf_ra_lookups, bf_ra_occupancy);

  a_lookups_bound :
  assert property (int'(bf_ra_lookups) <= int'(bf_ra_occupancy))
  else $error("%0d lookups in %0d entries", bf_ra_lookups, bf_ra_occupancy);

  // Positive ports: four a cycle, as many as there are positive answers,
  // only for a positive answer, and a positive answer counts only in the
  // cycle its bit is written.
  logic take_ok;
  always_comb begin
    automatic int want = $countones(bf_ans_valid & bf_ans_pos);
    take_ok = ($countones(bf_ans_take) == ((want < 4) ? want : 4));
  end

  a_take_count :
  assert property (take_ok)
  else $error("positive ports took %0d of the positive answers", $countones(bf_ans_take));

  a_take_positive :
  assert property ((bf_ans_take & ~(bf_ans_valid & bf_ans_pos)) == '0)
  else $error("positive port given to a bank without a positive answer");

  a_counted :
  assert property (bf_ans_counted == (bf_ans_valid & (~bf_ans_pos | bf_ans_take)))
  else $error("answers counted that were not negative or taken");

  a_span :
  assert property (bf_ra_release |-> bf_ra_span >= 2'd1 && (!bf_ra_pair || bf_ra_next_span >= 2'd1))
  else $error("lookup released with a span of %0d entries", bf_ra_span);

  a_pair_head :
  assert property (bf_ra_pair |-> bf_ra_release)
  else $error("second lookup released without the head");

  // Every query is issued once, to a pending slot, and answered once, and a
  // lookup leaves reassembly only when none of its queries is outstanding
  // and its record was written.
  bit     outstanding   [RA_DEPTH*NSLOT];
  bit     open_slot     [RA_DEPTH*NSLOT];
  bit     positive      [RA_DEPTH*NSLOT];
  longint issued_at     [RA_DEPTH*NSLOT];
  bit     record_q      [      RA_DEPTH];
  longint cycle;
  bit     dup_issue;
  bit     issue_idle;
  bit     stray_answer;
  bit     early_release;
  bit     no_record;
  bit     slow_answer;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (outstanding[t]) outstanding[t] = 1'b0;
      foreach (open_slot[t]) open_slot[t] = 1'b0;
      foreach (positive[t]) positive[t] = 1'b0;
      foreach (record_q[e]) record_q[e] = 1'b0;
      cycle <= 0;
      dup_issue <= 1'b0;
      issue_idle <= 1'b0;
      stray_answer <= 1'b0;
      early_release <= 1'b0;
      no_record <= 1'b0;
      slow_answer <= 1'b0;
    end else begin
      automatic bit dup = 1'b0;
      automatic bit idle = 1'b0;
      automatic bit stray = 1'b0;
      automatic bit early = 1'b0;
      automatic bit missing = 1'b0;
      automatic bit slow = 1'b0;
      cycle <= cycle + 1;
      for (int a = 0; a < 32; a++) begin
        if (bf_ans_counted[a]) begin
          automatic int t = bf_ans_tag[a*TAG_W+:TAG_W];
          if (!outstanding[t]) stray = 1'b1;
          outstanding[t] = 1'b0;
          open_slot[t]   = 1'b0;
          if (bf_ans_pos[a]) positive[t] = 1'b1;
        end
      end
      if (bf_ra_release) begin
        automatic int first = bf_ra_head[RA_AW-1:0];
        for (int n = 0; n < (bf_ra_pair ? 2 : 1); n++) begin
          automatic int span = (n == 0) ? int'(bf_ra_span) : int'(bf_ra_next_span);
          if (!record_q[first]) missing = 1'b1;
          record_q[first] = 1'b0;
          for (int k = 0; k < span; k++) begin
            automatic int e = (first + k) % RA_DEPTH;
            for (int s = 0; s < NSLOT; s++) if (outstanding[e*NSLOT+s]) early = 1'b1;
          end
          first = (first + span) % RA_DEPTH;
        end
      end
      if (bf_pk_valid && !bf_ra_bypass) record_q[bf_pk_entry] = 1'b1;
      if (bf_pk_valid) begin
        for (int k = 0; k < int'(bf_pk_span); k++) begin
          automatic int e = (int'(bf_pk_entry) + k) % RA_DEPTH;
          for (int s = 0; s < NSLOT; s++) begin
            open_slot[e*NSLOT+s] = !bf_pk_follow && (k * NSLOT + s < int'(bf_pk_total));
            positive[e*NSLOT+s]  = 1'b0;
          end
        end
      end
      for (int p = 0; p < 64; p++) begin
        if (bf_stg_valid[p]) begin
          automatic int t = bf_stg_tag[p*TAG_W+:TAG_W];
          if (outstanding[t]) dup = 1'b1;
          if (!open_slot[t]) idle = 1'b1;
          outstanding[t] = 1'b1;
          issued_at[t]   = cycle;
        end
      end
      foreach (outstanding[t]) if (outstanding[t] && cycle - issued_at[t] > BOUND) slow = 1'b1;
      dup_issue <= dup;
      issue_idle <= idle;
      stray_answer <= stray;
      early_release <= early;
      no_record <= missing;
      slow_answer <= slow;
    end
  end

  a_issue_once :
  assert property (!dup_issue)
  else $error("query issued twice");

  a_issue_pending :
  assert property (!issue_idle)
  else $error("query issued for a slot that is not open");

  // each entry's count is the number of its open slots in the model
  logic [RA_DEPTH-1:0] count_ok;
  always_comb begin
    for (int e = 0; e < RA_DEPTH; e++) begin
      automatic int open = 0;
      for (int s = 0; s < NSLOT; s++) open += int'(open_slot[e*NSLOT+s]);
      count_ok[e] = (int'(bf_ra_open[e*5+:5]) == open);
    end
  end

  a_open_count :
  assert property (count_ok == '1)
  else $error("entry counts differ from the open slots: %h", ~count_ok);

  a_answer_once :
  assert property (!stray_answer)
  else $error("answer for a query not outstanding");

  a_release_complete :
  assert property (!early_release)
  else $error("lookup released with a query outstanding");

  a_release_record :
  assert property (!no_record)
  else $error("lookup released before its record was written");

  a_answer_bound :
  assert property (!slow_answer)
  else $error("query not answered within %0d cycles", BOUND);

  // Released lookups have every entry count at zero after this cycle's
  // answers, and their positive slots by rank are the ones the model saw
  // answered positive (a follower's come from its leader).
  logic group_pending;
  logic group_pos_bad;
  always_comb begin
    automatic int first = bf_ra_head[RA_AW-1:0];
    automatic logic [RA_DEPTH*NSLOT-1:0] pos_now;
    for (int t = 0; t < RA_DEPTH * NSLOT; t++) pos_now[t] = positive[t];
    for (int a = 0; a < 32; a++) begin
      if (bf_ans_counted[a] && bf_ans_pos[a]) pos_now[bf_ans_tag[a*TAG_W+:TAG_W]] = 1'b1;
    end
    group_pending = 1'b0;
    group_pos_bad = 1'b0;
    for (int n = 0; n < 2; n++) begin
      automatic int span = (n == 0) ? int'(bf_ra_span) : int'(bf_ra_next_span);
      automatic logic [47:0] expect_pos = '0;
      if (n == 0 || bf_ra_pair) begin
        for (int k = 0; k < span; k++) begin
          automatic int e = (first + k) % RA_DEPTH;
          if (!bf_ra_zero[e]) group_pending = 1'b1;
          expect_pos[k*NSLOT+:NSLOT] = pos_now[e*NSLOT+:NSLOT];
        end
        if (n == 0 && !bf_ra_head_follow && bf_ra_head_rank_pos != expect_pos) group_pos_bad = 1'b1;
        if (n == 1 && !bf_ra_next_follow && bf_ra_next_rank_pos != expect_pos) group_pos_bad = 1'b1;
      end
      first = (first + span) % RA_DEPTH;
    end
  end

  a_release_pending :
  assert property (bf_ra_release |-> !group_pending)
  else $error("lookup released with a slot open");

  a_release_positive :
  assert property (bf_ra_release |-> !group_pos_bad)
  else $error("lookup released with positive slots other than its answers");

  // Results leave in arrival order, up to two a cycle. A lookup goes to
  // jl_rob from the release register and to jl_prb a cycle later, so the
  // checker delays the jl_rob ports by a cycle; then all four ports speak of
  // one release, which takes the oldest one or two lookups. Port p carries
  // slots of parity p.
  typedef struct {
    logic [6:0]  slot;
    logic [47:0] queried;
    logic        follow;
    longint      arrived;
  } lookup_t;
  lookup_t        order_q     [$];
  logic    [ 1:0] rob_d_valid;
  logic    [13:0] rob_d_slot;
  logic           order_bad;
  logic           pos_bad;
  logic    [ 6:0] order_slot;
  logic    [ 1:0] released;
  int             follow_due;

  always_comb begin
    automatic logic [6:0] slots[4];
    automatic int count = 0;
    order_bad = 1'b0;
    pos_bad = 1'b0;
    order_slot = '0;
    if (rob_d_valid[0]) slots[count++] = rob_d_slot[0+:7];
    if (rob_d_valid[1]) slots[count++] = rob_d_slot[7+:7];
    if (bf_prb0_valid) slots[count++] = bf_prb0_slot;
    if (bf_prb1_valid) slots[count++] = bf_prb1_slot;
    released   = 2'(count);
    follow_due = 0;
    if (count != 0) order_slot = slots[0];
    if (count > 2 || count > order_q.size()) begin
      order_bad = 1'b1;
    end else begin
      if (count == 2 && slots[0] == slots[1]) order_bad = 1'b1;
      for (int i = 0; i < count; i++) begin
        automatic bit found = 1'b0;
        for (int n = 0; n < count; n++) begin
          if (slots[i] == order_q[n].slot) found = 1'b1;
        end
        if (!found) order_bad = 1'b1;
      end
      for (int n = 0; n < count; n++) begin
        if (order_q[n].follow) begin
          follow_due += $countones(order_q[n].queried);
          if (bf_prb0_valid && bf_prb0_slot == order_q[n].slot)
            follow_due -= $countones(bf_prb0_pos);
          if (bf_prb1_valid && bf_prb1_slot == order_q[n].slot)
            follow_due -= $countones(bf_prb1_pos);
        end
        if (bf_prb0_valid && bf_prb0_slot == order_q[n].slot &&
            (bf_prb0_pos & ~order_q[n].queried) != '0)
          pos_bad = 1'b1;
        if (bf_prb1_valid && bf_prb1_slot == order_q[n].slot &&
            (bf_prb1_pos & ~order_q[n].queried) != '0)
          pos_bad = 1'b1;
      end
    end
    in_flight = order_q.size();
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
      rob_d_valid <= 2'b00;
    end else begin
      rob_d_valid <= {bf_rob1_valid, bf_rob0_valid};
      rob_d_slot  <= {bf_rob1_slot, bf_rob0_slot};
      if (bf_pk_valid && order_q.size() != 0) order_q[order_q.size()-1].follow = bf_pk_follow;
      for (int i = 0; i < int'(released); i++) if (order_q.size() != 0) void'(order_q.pop_front());
      if (req_bf_valid) begin
        automatic lookup_t n;
        n.slot = req_bf_slot;
        n.queried = idx_bf_uncorrectable ? 48'd0 :
            (idx_bf_mask & (req_bf_family ? {48{1'b1}} : {32'd0, 16'hFFFF}));
        n.follow = 1'b0;
        n.arrived = cycle;
        order_q.push_back(n);
      end
    end
  end

  a_order :
  assert property (!order_bad)
  else $error("results for slot %0d and the others of its cycle out of arrival order", order_slot);

  a_port_parity :
  assert property ((!bf_prb0_valid || !bf_prb0_slot[0]) && (!bf_prb1_valid || bf_prb1_slot[0]) &&
                   (!bf_rob0_valid || !bf_rob0_slot[0]) && (!bf_rob1_valid || bf_rob1_slot[0]))
  else $error("a filter port carries a slot of the other parity");

  a_pos_nonzero :
  assert property ((!bf_prb0_valid || bf_prb0_pos != 48'd0) && (!bf_prb1_valid || bf_prb1_pos != 48'd0))
  else $error("probe result with no positive length");

  a_pos_queried :
  assert property (!pos_bad)
  else $error("probe result positive at a length not queried");

  // Probe-work returns, cycle by cycle: the surplus of an arrival at t, the
  // negative answers of cycle c and a follower's queried count less its
  // positive lengths, released at r, are due at t+2, c+2 and r+2, and the
  // port carries what is due and still owed up to 127.
  int     surplus_d      [2];
  int     negative_d     [2];
  longint pcredit_owed;
  longint pcredit_expect;

  always_comb begin
    pcredit_expect = pcredit_owed + surplus_d[1] + negative_d[1] + follow_due;
    if (pcredit_expect > 127) pcredit_expect = 127;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      surplus_d    <= '{0, 0};
      negative_d   <= '{0, 0};
      pcredit_owed <= 0;
    end else begin
      surplus_d[0] <= req_bf_valid ? (req_bf_family ? 48 : 16) - $countones(
          idx_bf_uncorrectable ? 48'd0 :
          (idx_bf_mask & (req_bf_family ? {48{1'b1}} : {32'd0, 16'hFFFF}))
      ) : 0;
      surplus_d[1] <= surplus_d[0];
      negative_d[0] <= $countones(bf_ans_valid & ~bf_ans_pos);
      negative_d[1] <= negative_d[0];
      pcredit_owed <= pcredit_owed + surplus_d[1] + negative_d[1] + follow_due -
          longint'(bf_req_pcredit_ret);
    end
  end

  a_pcredit_timing :
  assert property (longint'(bf_req_pcredit_ret) == pcredit_expect)
  else
    $error(
        "probe-work return %0d, expected %0d (%0d owed, %0d surplus, %0d negative, %0d follower)",
        bf_req_pcredit_ret,
        pcredit_expect,
        pcredit_owed,
        surplus_d[1],
        negative_d[1],
        follow_due
    );

  a_stat_bypass :
  assert property (int'(bf_stat_bypass) == int'($past(bf_rob0_valid)) + int'($past(bf_rob1_valid)))
  else $error("bypass statistic %0d against the jl_rob ports", bf_stat_bypass);

  a_lookup_bound :
  assert property (order_q.size() == 0 || cycle - order_q[0].arrived <= BOUND)
  else
    $error("lookup for slot %0d in the filter stage for over %0d cycles", order_q[0].slot, BOUND);

  // An engine write is loaded into its copy once per request: never in the
  // cycle after done, when the request may still be up, and not again
  // before its done.
  logic wr_taken_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_taken_q <= 1'b0;
    else if (bf_wr_take) wr_taken_q <= 1'b1;
    else if (bf_upd_wr_done) wr_taken_q <= 1'b0;
  end

  a_wr_one_load :
  assert property (bf_wr_take |-> !wr_taken_q)
  else $error("engine write loaded again before its done");

  a_wr_guard :
  assert property (bf_upd_wr_done |=> !bf_wr_take)
  else $error("engine write loaded in the cycle after done");

  // engine handshakes
  a_wr_done_req :
  assert property (bf_upd_wr_done |-> upd_bf_wr_req)
  else $error("write done with no request");

  a_wr_done_pulse :
  assert property (bf_upd_wr_done |=> !bf_upd_wr_done)
  else $error("write done longer than one cycle");

  // the request may still be up in the cycle after done, which starts nothing
  a_wr_stable :
  assert property (upd_bf_wr_req && !bf_upd_wr_done && !$past(
      bf_upd_wr_done
  ) |=> upd_bf_wr_req && $stable(
      upd_bf_wr_bank
  ) && $stable(
      upd_bf_wr_word
  ) && $stable(
      upd_bf_wr_data
  ))
  else $error("write request changed before done");

  a_init_done_req :
  assert property (bf_upd_init_done |-> upd_bf_init_req)
  else $error("init done with no request");

  a_init_done_pulse :
  assert property (bf_upd_init_done |=> !bf_upd_init_done)
  else $error("init done longer than one cycle");

  a_init_quiet :
  assert property (upd_bf_init_req |-> !req_bf_valid)
  else $error("lookup during initialisation");

  // parity: one record a cycle, the rest of the cycle counted
  a_err_count :
  assert property (bf_err_valid == $past(
      bf_perr != 32'd0
  ) && int'(bf_err_drops) == ($past(
      bf_perr != 32'd0
  ) ? $countones(
      $past(bf_perr)
  ) - 1 : 0))
  else $error("parity errors of one cycle not logged or counted");

  a_perr_bound :
  assert property (bf_perr_count <= 3'd4)
  else $error("parity report queue over its depth");

  a_perr_hold :
  assert property (bf_upd_perr_valid && !upd_bf_perr_ready |=> bf_upd_perr_valid && $stable(
      bf_upd_perr_bank
  ) && $stable(
      bf_upd_perr_word
  ))
  else $error("parity report changed while waiting");

endmodule

// One bank: port use, room, which word answers which query, and the rate
module jl_bf_bank_chk #(
    parameter BF_WORD_AW = 12,
    parameter TAG_W = 10,
    parameter DEPTH = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [                   1:0] in_valid,
    input wire [             DEPTH-1:0] bk_valid_q,
    input wire [             DEPTH-1:0] bk_read_q,
    input wire [             DEPTH-1:0] bk_give0,
    input wire [(DEPTH*BF_WORD_AW)-1:0] bk_word_q,
    input wire [        (DEPTH*36)-1:0] bk_bits_q,
    input wire                          bk_read,
    input wire                          bk_rd_b_q,
    input wire [        BF_WORD_AW-1:0] ram_addr,
    input wire [                  64:0] ram_rdata,
    input wire                          ram_en,
    input wire                          ram_we,
    input wire                          ans_valid_q,
    input wire                          ans_pos_q,
    input wire [             TAG_W-1:0] ans_tag_q,
    input wire                          ans_take
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_room :
  assert property ($countones(bk_valid_q) + $countones(in_valid) <= DEPTH)
  else $error("bank queue overrun");

  a_read_valid :
  assert property ((bk_read_q & ~bk_valid_q) == '0)
  else $error("read state on a free entry");

  a_read_is_ram_read :
  assert property (bk_read |-> ram_en && !ram_we)
  else $error("read without a RAM read");

  // the word of the group in delivery, as the model sees it
  logic [BF_WORD_AW-1:0] grp_word;
  logic [64:0] grp_data;
  always @(posedge clk) begin
    if (bk_read) grp_word <= ram_addr;
    if (bk_rd_b_q) grp_data <= ram_rdata;
  end
  wire [64:0] test_data = bk_rd_b_q ? ram_rdata : grp_data;

  // expected answer and word check, from the entries and the model's data
  logic exp_pos;
  logic word_ok;
  always_comb begin
    exp_pos = 1'b0;
    word_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (bk_give0[i]) begin
        automatic logic all_set = 1'b1;
        for (int k = 0; k < 6; k++) if (!test_data[bk_bits_q[i*36+k*6+:6]]) all_set = 1'b0;
        exp_pos = (^test_data) || all_set;
        if (bk_word_q[i*BF_WORD_AW+:BF_WORD_AW] != grp_word) word_ok = 1'b0;
      end
    end
  end

  a_answer_word :
  assert property (word_ok)
  else $error("a read answered a query for another word");

  a_answer_value :
  assert property (bk_give0 != '0 |=> ans_valid_q && ans_pos_q == $past(exp_pos))
  else $error("answer differs from the bits of its word");

  a_parity_positive :
  assert property ((bk_give0 != '0) && ^test_data |=> ans_pos_q)
  else $error("bad parity answered negative");

  a_give_read :
  assert property ((bk_give0 & ~bk_read_q) == '0)
  else $error("answer for an entry that was not read");

  // a new word is read only when the group before it is answered by then
  a_read_group :
  assert property (bk_read |-> (bk_read_q & ~bk_give0) == '0)
  else $error("word read with a query of the last group unanswered");

  // a positive answer waits in the register until it is taken
  a_answer_hold :
  assert property (ans_valid_q && ans_pos_q && !ans_take |-> bk_give0 == '0 ##1 ans_valid_q &&
                   ans_pos_q && $stable(
      ans_tag_q
  ))
  else $error("positive answer left its register without a port");

  // A read query is answered within DEPTH cycles, one a cycle, and each
  // positive answer ahead of it may wait up to 32 cycles for its port.
  genvar gi;
  generate
    for (gi = 0; gi < DEPTH; gi++) begin : g_entry
      a_answer_rate :
      assert property (bk_read_q[gi] |-> ##[0:DEPTH*32-1] bk_give0[gi])
      else $error("read query %0d not answered in %0d cycles", gi, DEPTH * 32);
    end
  endgenerate

  c_positive_waits :
  cover property (ans_valid_q && ans_pos_q && !ans_take);

  c_group_three :
  cover property ($countones(bk_read_q) >= 3);

  c_odd_port_alone :
  cover property (in_valid == 2'b10 && bk_valid_q == '0);

endmodule

bind jl_bf jl_bf_chk #(
    .BF_WORD_AW(BF_WORD_AW),
    .RA_AW     (RA_AW),
    .QDEPTH    (QDEPTH),
    .LANE_ROWS (JL_BF_LANE_ROWS)
) u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .req_bf_valid        (req_bf_valid),
    .req_bf_slot         (req_bf_slot),
    .req_bf_family       (req_bf_family),
    .idx_bf_valid        (idx_bf_valid),
    .idx_bf_mask         (idx_bf_mask),
    .idx_bf_uncorrectable(idx_bf_uncorrectable),
    .bf_req_pcredit_ret  (bf_req_pcredit_ret),
    .bf_req_qcredit_ret  (bf_req_qcredit_ret),
    .bf_req_ecredit_ret  (bf_req_ecredit_ret),
    .bf_prb0_valid       (bf_prb0_valid),
    .bf_prb0_slot        (bf_prb0_slot),
    .bf_prb0_pos         (bf_prb0_pos),
    .bf_prb1_valid       (bf_prb1_valid),
    .bf_prb1_slot        (bf_prb1_slot),
    .bf_prb1_pos         (bf_prb1_pos),
    .bf_rob0_valid       (bf_rob0_valid),
    .bf_rob0_slot        (bf_rob0_slot),
    .bf_rob1_valid       (bf_rob1_valid),
    .bf_rob1_slot        (bf_rob1_slot),
    .bf_stat_bypass      (bf_stat_bypass),
    .upd_bf_init_req     (upd_bf_init_req),
    .bf_upd_init_done    (bf_upd_init_done),
    .upd_bf_wr_req       (upd_bf_wr_req),
    .upd_bf_wr_bank      (upd_bf_wr_bank),
    .upd_bf_wr_word      (upd_bf_wr_word),
    .upd_bf_wr_data      (upd_bf_wr_data),
    .bf_upd_wr_done      (bf_upd_wr_done),
    .bf_wr_take          (bf_wr_take),
    .bf_upd_perr_valid   (bf_upd_perr_valid),
    .upd_bf_perr_ready   (upd_bf_perr_ready),
    .bf_upd_perr_bank    (bf_upd_perr_bank),
    .bf_upd_perr_word    (bf_upd_perr_word),
    .bf_err_valid        (bf_err_valid),
    .bf_err_drops        (bf_err_drops),
    .bf_pk_valid         (bf_pk_valid),
    .bf_pk_entry         (bf_pk_entry),
    .bf_pk_span          (bf_pk_span),
    .bf_pk_total         (bf_pk_total),
    .bf_pk_follow        (bf_pk_follow),
    .bf_lane_count       (bf_lane_count),
    .bf_head_valid       (bf_head_valid),
    .bf_head_query       (bf_head_query),
    .bf_head_bank        (bf_head_bank),
    .bf_stg_valid        (bf_stg_valid),
    .bf_stg_tag          (bf_stg_tag),
    .bf_space            (bf_space),
    .bf_freed            (bf_freed),
    .bf_occupied         (bf_occupied),
    .bf_ans_valid        (bf_ans_valid),
    .bf_ans_pos          (bf_ans_pos),
    .bf_ans_take         (bf_ans_take),
    .bf_ans_counted      (u_reasm.ra_counted),
    .bf_ans_tag          (bf_ans_tag),
    .bf_ra_occupancy     (bf_ra_occupancy),
    .bf_ra_open          (bf_ra_open),
    .bf_ra_zero          (u_reasm.ra_zero),
    .bf_ra_release       (u_reasm.ra_release),
    .bf_ra_pair          (u_reasm.ra_pair),
    .bf_ra_bypass        (u_reasm.ra_bypass),
    .bf_ra_head          (u_reasm.ra_head_q),
    .bf_ra_tail          (u_reasm.ra_tail_q),
    .bf_ra_head_oh       (u_reasm.ra_head_oh_q),
    .bf_ra_lookups       (u_reasm.ra_lookups_q),
    .bf_ra_head_rank_pos (u_reasm.ra_head_rank_pos),
    .bf_ra_next_rank_pos (u_reasm.ra_next_rank_pos),
    .bf_ra_head_follow   (u_reasm.ra_head_follow),
    .bf_ra_next_follow   (u_reasm.ra_next_follow),
    .bf_ra_span          (u_reasm.ra_head_span),
    .bf_ra_next_span     (u_reasm.ra_next_span),
    .bf_pcredit_carry    (bf_pcredit_carry_q),
    .bf_perr             (bf_perr),
    .bf_perr_count       (bf_perr_count)
);

bind jl_bf_bank jl_bf_bank_chk #(
    .BF_WORD_AW(BF_WORD_AW),
    .TAG_W     (TAG_W),
    .DEPTH     (DEPTH)
) u_bank_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .bk_valid_q (bk_valid_q),
    .bk_read_q  (bk_read_q),
    .bk_give0   (bk_give0),
    .bk_word_q  (bk_word_q),
    .bk_bits_q  (bk_bits_q),
    .bk_read    (bk_read),
    .bk_rd_b_q  (bk_rd_b_q),
    .ram_addr   (ram_addr),
    .ram_rdata  (ram_rdata),
    .ram_en     (ram_en),
    .ram_we     (ram_we),
    .ans_valid_q(ans_valid_q),
    .ans_pos_q  (ans_pos_q),
    .ans_tag_q  (ans_tag_q),
    .ans_take   (ans_take)
);

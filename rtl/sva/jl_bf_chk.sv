// Assertions of jl_bf and its banks: credits, lanes, queues, answers, order
// and engine handshakes
module jl_bf_chk #(
    parameter BF_WORD_AW = 12,
    parameter RA_AW = 6,
    parameter QDEPTH = 6,
    parameter LANE_ROWS = 10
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
    input wire        bf_prb_valid,
    input wire [ 6:0] bf_prb_slot,
    input wire [47:0] bf_prb_pos,
    input wire        bf_rob_valid,
    input wire [ 6:0] bf_rob_slot,

    input wire                  upd_bf_init_req,
    input wire                  bf_upd_init_done,
    input wire                  upd_bf_wr_req,
    input wire [           4:0] upd_bf_wr_bank,
    input wire [BF_WORD_AW-1:0] upd_bf_wr_word,
    input wire [          63:0] upd_bf_wr_data,
    input wire                  bf_upd_wr_done,
    input wire                  bf_upd_perr_valid,
    input wire                  upd_bf_perr_ready,
    input wire [           4:0] bf_upd_perr_bank,
    input wire [BF_WORD_AW-1:0] bf_upd_perr_word,
    input wire                  bf_err_valid,
    input wire [           5:0] bf_err_drops,

    input wire                      bf_pk_valid,
    input wire [         RA_AW-1:0] bf_pk_entry,
    input wire [               2:0] bf_pk_span,
    input wire [          32*4-1:0] bf_lane_count,
    input wire [              63:0] bf_stg_valid,
    input wire [(64*(RA_AW+3))-1:0] bf_stg_tag,
    input wire [          32*3-1:0] bf_space,
    input wire [              31:0] bf_freed,
    input wire [     32*QDEPTH-1:0] bf_occupied,
    input wire [              31:0] bf_ans_valid,
    input wire [(32*(RA_AW+3))-1:0] bf_ans_tag,
    input wire [           RA_AW:0] bf_ra_occupancy,
    input wire [  (1<<RA_AW)*8-1:0] bf_ra_pending,
    input wire                      bf_ra_release,
    input wire                      bf_ra_bypass,
    input wire [           RA_AW:0] bf_ra_head,
    input wire [           RA_AW:0] bf_ra_tail,
    input wire [    (1<<RA_AW)-1:0] bf_ra_head_oh,
    input wire [               2:0] bf_ra_span,
    input wire                      bf_ra_to_prb,
    input wire                      bf_ra_follow,
    input wire                      bf_ra_count_wr,
    input wire [         RA_AW-1:0] bf_ra_count_at,
    input wire [              31:0] bf_perr,
    input wire [               2:0] bf_perr_count
);

  localparam RA_DEPTH = 1 << RA_AW;
  localparam TAG_W = RA_AW + 3;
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
      ecredit_open <= ecredit_open + (req_bf_valid ? (req_bf_family ? 6 : 2) : 0) -
          longint'(bf_req_ecredit_ret);
      pcredit_open <= pcredit_open + (req_bf_valid ? (req_bf_family ? 48 : 16) : 0) -
          longint'(bf_req_pcredit_ret) - (bf_prb_valid ? $countones(
          bf_prb_pos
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
    for (int l = 0; l < 32; l++) lane_ok[l] = (int'(bf_lane_count[l*4+:4]) <= LANE_ROWS);
  end

  a_lane_rows :
  assert property (lane_ok == 32'hFFFF_FFFF)
  else $error("lane over its rows: %h", ~lane_ok);

  // bank queues: room count, occupancy, staged queries and the freed entry
  // add up to the depth, and the queue itself stays below the depth
  logic [31:0] bank_ok;
  logic [31:0] bank_room_ok;
  logic [31:0] bank_below_depth;
  always_comb begin
    for (int b = 0; b < 32; b++) begin
      automatic int occ = $countones(bf_occupied[b*QDEPTH+:QDEPTH]);
      automatic int stg = $countones(bf_stg_valid[b*2+:2]);
      bank_ok[b] = (int'(bf_space[b*3+:3]) + occ + stg + int'(bf_freed[b]) == QDEPTH);
      bank_room_ok[b] = (occ + stg <= QDEPTH) && !(bf_stg_valid[b*2+1] && !bf_stg_valid[b*2]);
      bank_below_depth[b] = (occ <= QDEPTH - 1);
    end
  end

  a_queue_credit :
  assert property (bank_ok == 32'hFFFF_FFFF)
  else $error("bank queue credits out of balance: %h", ~bank_ok);

  a_queue_room :
  assert property (bank_room_ok == 32'hFFFF_FFFF)
  else $error("bank queue written without room: %h", ~bank_room_ok);

  a_queue_below_depth :
  assert property (bank_below_depth == 32'hFFFF_FFFF)
  else $error("bank queue holds %0d queries: %h", QDEPTH, ~bank_below_depth);

  // reassembly ring: allocation at the tail with room, never over the depth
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

  a_span :
  assert property (bf_ra_release |-> bf_ra_span >= 3'd1 && bf_ra_span <= 3'd6)
  else $error("lookup released with a span of %0d entries", bf_ra_span);

  // Every query is issued once, to a pending slot, and answered once, and a
  // lookup leaves reassembly only when none of its queries is outstanding.
  // A lookup's record is written at the end of its allocation cycle and its
  // group counts a cycle later, so a release from the ring must find the
  // record, and a release to jl_prb must also find the counts.
  bit     outstanding   [RA_DEPTH*8];
  longint issued_at     [RA_DEPTH*8];
  bit     record_q      [  RA_DEPTH];
  bit     counts_q      [  RA_DEPTH];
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
      foreach (record_q[e]) record_q[e] = 1'b0;
      foreach (counts_q[e]) counts_q[e] = 1'b0;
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
        if (bf_ans_valid[a]) begin
          automatic int t = bf_ans_tag[a*TAG_W+:TAG_W];
          if (!outstanding[t]) stray = 1'b1;
          outstanding[t] = 1'b0;
        end
      end
      if (bf_ra_release) begin
        if (!record_q[bf_ra_head[RA_AW-1:0]]) missing = 1'b1;
        if (bf_ra_to_prb && !bf_ra_follow && !counts_q[bf_ra_head[RA_AW-1:0]]) missing = 1'b1;
        record_q[bf_ra_head[RA_AW-1:0]] = 1'b0;
        for (int k = 0; k < bf_ra_span; k++) begin
          automatic int e = (bf_ra_head[RA_AW-1:0] + k) % RA_DEPTH;
          for (int s = 0; s < 8; s++) if (outstanding[e*8+s]) early = 1'b1;
        end
      end
      if (bf_pk_valid && !bf_ra_bypass) record_q[bf_pk_entry] = 1'b1;
      if (bf_pk_valid) counts_q[bf_pk_entry] = 1'b0;
      if (bf_ra_count_wr) counts_q[bf_ra_count_at] = 1'b1;
      for (int p = 0; p < 64; p++) begin
        if (bf_stg_valid[p]) begin
          automatic int t = bf_stg_tag[p*TAG_W+:TAG_W];
          if (outstanding[t]) dup = 1'b1;
          if (!bf_ra_pending[t]) idle = 1'b1;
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
  else $error("query issued for a slot that is not pending");

  a_answer_once :
  assert property (!stray_answer)
  else $error("answer for a query not outstanding");

  a_release_complete :
  assert property (!early_release)
  else $error("lookup released with a query outstanding");

  a_release_record :
  assert property (!no_record)
  else $error("lookup released before its record or group counts were written");

  a_answer_bound :
  assert property (!slow_answer)
  else $error("query not answered within %0d cycles", BOUND);

  logic group_pending;
  always_comb begin
    automatic logic [RA_DEPTH*8-1:0] hits = '0;
    for (int a = 0; a < 32; a++) begin
      if (bf_ans_valid[a]) hits[bf_ans_tag[a*TAG_W+:TAG_W]] = 1'b1;
    end
    group_pending = 1'b0;
    for (int k = 0; k < 6; k++) begin
      automatic int e = (bf_ra_head[RA_AW-1:0] + k) % RA_DEPTH;
      if (k < bf_ra_span && (bf_ra_pending[e*8+:8] & ~hits[e*8+:8]) != 8'd0) group_pending = 1'b1;
    end
  end

  a_release_pending :
  assert property (bf_ra_release |-> !group_pending)
  else $error("lookup released with a slot pending");

  // Results leave in arrival order. A lookup goes to jl_rob from the release
  // register and to jl_prb a cycle later, so the checker delays the jl_rob
  // port by a cycle; then both ports speak of the same release, and the
  // probe result is the older of the two.
  typedef struct {
    logic [6:0]  slot;
    logic [47:0] queried;
    longint      arrived;
  } lookup_t;
  lookup_t order_q[$];
  logic    rob_d_valid;
  logic [6:0] rob_d_slot;
  logic    order_empty;
  logic    order_two;
  lookup_t order_first;
  lookup_t order_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
      rob_d_valid <= 1'b0;
    end else begin
      rob_d_valid <= bf_rob_valid;
      rob_d_slot  <= bf_rob_slot;
      if (bf_prb_valid && order_q.size() != 0) void'(order_q.pop_front());
      if (rob_d_valid && order_q.size() != 0) void'(order_q.pop_front());
      if (req_bf_valid) begin
        automatic lookup_t n;
        n.slot = req_bf_slot;
        n.queried = idx_bf_uncorrectable ? 48'd0 :
            (idx_bf_mask & (req_bf_family ? {48{1'b1}} : {32'd0, 16'hFFFF}));
        n.arrived = cycle;
        order_q.push_back(n);
      end
    end
  end

  always_comb begin
    order_empty  = (order_q.size() == 0);
    order_two    = (order_q.size() >= 2);
    order_first  = order_empty ? '{default: 0} : order_q[0];
    order_second = order_two ? order_q[1] : '{default: 0};
    in_flight    = order_q.size();
  end

  a_order_prb :
  assert property (bf_prb_valid |-> !order_empty && bf_prb_slot == order_first.slot)
  else $error("probe result for slot %0d out of order", bf_prb_slot);

  a_order_rob :
  assert property (rob_d_valid && !bf_prb_valid |-> !order_empty && rob_d_slot == order_first.slot)
  else $error("bypass result for slot %0d out of order", rob_d_slot);

  a_order_pair :
  assert property (rob_d_valid && bf_prb_valid |-> order_two && rob_d_slot == order_second.slot)
  else $error("bypass result for slot %0d paired out of order", rob_d_slot);

  a_pos_nonzero :
  assert property (bf_prb_valid |-> bf_prb_pos != 48'd0)
  else $error("probe result with no positive length");

  a_pos_queried :
  assert property (bf_prb_valid |-> (bf_prb_pos & ~order_first.queried) == 48'd0)
  else $error("probe result for slot %0d positive at a length not queried", bf_prb_slot);

  a_lookup_bound :
  assert property (order_empty || cycle - order_first.arrived <= BOUND)
  else
    $error("lookup for slot %0d in the filter stage for over %0d cycles", order_first.slot, BOUND);

  // engine handshakes
  a_wr_done_req :
  assert property (bf_upd_wr_done |-> upd_bf_wr_req)
  else $error("write done with no request");

  a_wr_done_pulse :
  assert property (bf_upd_wr_done |=> !bf_upd_wr_done)
  else $error("write done longer than one cycle");

  a_wr_stable :
  assert property (upd_bf_wr_req && !bf_upd_wr_done |=> upd_bf_wr_req && $stable(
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
    parameter TAG_W = 9,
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
    input wire                          ans_pos_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_port_order :
  assert property (in_valid[1] |-> in_valid[0])
  else $error("bank port 1 used without port 0");

  a_room :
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

  // a read query is answered within DEPTH cycles, one a cycle
  genvar gi;
  generate
    for (gi = 0; gi < DEPTH; gi++) begin : g_entry
      a_answer_rate :
      assert property (bk_read_q[gi] |-> ##[0:DEPTH-1] bk_give0[gi])
      else $error("read query %0d not answered in %0d cycles", gi, DEPTH);
    end
  endgenerate

  c_group_three :
  cover property ($countones(bk_read_q) >= 3);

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
    .bf_prb_valid        (bf_prb_valid),
    .bf_prb_slot         (bf_prb_slot),
    .bf_prb_pos          (bf_prb_pos),
    .bf_rob_valid        (bf_rob_valid),
    .bf_rob_slot         (bf_rob_slot),
    .upd_bf_init_req     (upd_bf_init_req),
    .bf_upd_init_done    (bf_upd_init_done),
    .upd_bf_wr_req       (upd_bf_wr_req),
    .upd_bf_wr_bank      (upd_bf_wr_bank),
    .upd_bf_wr_word      (upd_bf_wr_word),
    .upd_bf_wr_data      (upd_bf_wr_data),
    .bf_upd_wr_done      (bf_upd_wr_done),
    .bf_upd_perr_valid   (bf_upd_perr_valid),
    .upd_bf_perr_ready   (upd_bf_perr_ready),
    .bf_upd_perr_bank    (bf_upd_perr_bank),
    .bf_upd_perr_word    (bf_upd_perr_word),
    .bf_err_valid        (bf_err_valid),
    .bf_err_drops        (bf_err_drops),
    .bf_pk_valid         (bf_pk_valid),
    .bf_pk_entry         (bf_pk_entry),
    .bf_pk_span          (bf_pk_span),
    .bf_lane_count       (bf_lane_count),
    .bf_stg_valid        (bf_stg_valid),
    .bf_stg_tag          (bf_stg_tag),
    .bf_space            (bf_space),
    .bf_freed            (bf_freed),
    .bf_occupied         (bf_occupied),
    .bf_ans_valid        (bf_ans_valid),
    .bf_ans_tag          (bf_ans_tag),
    .bf_ra_occupancy     (bf_ra_occupancy),
    .bf_ra_pending       (bf_ra_pending),
    .bf_ra_release       (u_reasm.ra_release),
    .bf_ra_bypass        (u_reasm.ra_bypass),
    .bf_ra_head          (u_reasm.ra_head_q),
    .bf_ra_tail          (u_reasm.ra_tail_q),
    .bf_ra_head_oh       (u_reasm.ra_head_oh_q),
    .bf_ra_span          (u_reasm.ra_head_span),
    .bf_ra_to_prb        (u_reasm.ra_to_prb),
    .bf_ra_follow        (u_reasm.ra_head_follow),
    .bf_ra_count_wr      (u_reasm.ra_new_count_wr_q),
    .bf_ra_count_at      (u_reasm.ra_new_count_at_q),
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
    .ans_pos_q  (ans_pos_q)
);

// Formal harness for jl_bf_reasm
module jl_bf_reasm_formal #(
    parameter RA_AW = 2,
    parameter NPORTS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic        alloc_valid,
    input logic        alloc_follow,
    input logic        alloc_uncorrectable,
    input logic        alloc_short_valid,
    input logic [47:0] alloc_mask,
    input logic        pick,

    input logic [          NPORTS-1:0] ans_valid_in,
    input logic [          NPORTS-1:0] ans_pos_in,
    input logic [NPORTS*(RA_AW+4)-1:0] ans_tag_in
);

  localparam DEPTH = 1 << RA_AW;
  localparam TAG_W = RA_AW + 4;
  localparam SLOTS = DEPTH * 16;
  localparam CW = 10;

  // what the pack register would hold
  logic [   47:0] queried;
  logic [    5:0] total;
  logic [    2:0] span;
  logic [   98:0] ctx;
  logic [    6:0] next_in_q;
  logic [RA_AW:0] tail_q;

  assign queried = alloc_uncorrectable ? 48'd0 : alloc_mask;
  assign total = 6'($countones(queried));
  assign span = (alloc_follow || total == 6'd0) ? 3'd1 : 3'(total[5:4]) + 3'(total[3:0] != 4'd0);
  assign ctx = {alloc_uncorrectable, 20'd0, 5'd0, alloc_short_valid, 64'd0, 1'b0, next_in_q};

  logic [        31:0] ans_valid;
  logic [        31:0] ans_pos;
  logic [32*TAG_W-1:0] ans_tag;
  logic [        31:0] ans_take;
  logic [  NPORTS-1:0] counted;

  assign ans_valid = {{(32 - NPORTS) {1'b0}}, ans_valid_in};
  assign ans_pos = {{(32 - NPORTS) {1'b0}}, ans_pos_in};
  assign ans_tag = {{((32 - NPORTS) * TAG_W) {1'b0}}, ans_tag_in};

  logic [      1:0] prb_valid_q;
  logic [     13:0] prb_slot_q;
  logic [     95:0] prb_pos_q;
  logic [      1:0] rob_valid_q;
  logic [     13:0] rob_slot_q;
  logic [      3:0] rob_kind_q;
  logic [      6:0] credit_ret;
  logic [      5:0] neg_credit_q;
  logic [      3:0] ecredit_ret;
  logic [      6:0] stat_positives_q;
  logic [  RA_AW:0] occupancy;
  logic             pair;
  logic [DEPTH*5-1:0] open_count;

  jl_bf_reasm #(
      .RA_AW(RA_AW)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_entry       (tail_q[RA_AW-1:0]),
      .alloc_span        (span),
      .alloc_total       (total),
      .alloc_follow      (alloc_follow),
      .alloc_queried     (queried),
      .alloc_ctx         (ctx),
      .ans_valid         (ans_valid),
      .ans_pos           (ans_pos),
      .ans_tag           (ans_tag),
      .ans_take          (ans_take),
      .prb0_valid_q      (prb_valid_q[0]),
      .prb0_slot_q       (prb_slot_q[0+:7]),
      .prb0_family_q     (),
      .prb0_prefix_q     (),
      .prb0_pos_q        (prb_pos_q[0+:48]),
      .prb0_short_valid_q(),
      .prb0_short_len_q  (),
      .prb0_short_nh_q   (),
      .prb1_valid_q      (prb_valid_q[1]),
      .prb1_slot_q       (prb_slot_q[7+:7]),
      .prb1_family_q     (),
      .prb1_prefix_q     (),
      .prb1_pos_q        (prb_pos_q[48+:48]),
      .prb1_short_valid_q(),
      .prb1_short_len_q  (),
      .prb1_short_nh_q   (),
      .rob0_valid_q      (rob_valid_q[0]),
      .rob0_slot_q       (rob_slot_q[0+:7]),
      .rob0_kind_q       (rob_kind_q[0+:2]),
      .rob0_nh_q         (),
      .rob0_len_q        (),
      .rob1_valid_q      (rob_valid_q[1]),
      .rob1_slot_q       (rob_slot_q[7+:7]),
      .rob1_kind_q       (rob_kind_q[2+:2]),
      .rob1_nh_q         (),
      .rob1_len_q        (),
      .credit_ret        (credit_ret),
      .neg_credit_q      (neg_credit_q),
      .ecredit_ret       (ecredit_ret),
      .stat_positives_q  (stat_positives_q),
      .occupancy         (occupancy),
      .pair              (pair),
      .open_count        (open_count)
  );

  assign counted = ans_valid_in & (~ans_pos_in | ans_take[NPORTS-1:0]);

  // reset in the first cycle
  logic started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  function automatic logic [1:0] kind_of(logic unc, logic sv);
    return unc ? 2'd2 : (sv ? 2'd1 : 2'd0);
  endfunction

  // lookups allocated and not yet released, and entries reserved
  logic [7:0] live_q;
  logic [7:0] held_q;
  logic [1:0] released_now;

  assign released_now = 2'(dut.ra_bypass) + (dut.ra_release ? 2'd1 + 2'(pair) : 2'd0);

  // The pack register's contract: the entry pointer follows the spans,
  // the entry credits leave room, and a follower comes only behind a lookup
  // with the same non-empty queried lengths. The groups of eight above the
  // first are queried whole or not at all, and the first group from its
  // lowest bit up. This keeps the solver fast and still gives every count
  // of lengths, so every span and a partly used last entry; task map covers
  // the mapping of ranks to lengths for any mask.
  logic [47:0] prev_queried_q;
  always @(*) begin
    for (int g = 1; g < 6; g++) begin
      assume (alloc_mask[g*8+:8] == 8'd0 || alloc_mask[g*8+:8] == 8'hFF);
    end
    assume ((alloc_mask[7:0] & (alloc_mask[7:0] + 8'd1)) == 8'd0);
    if (alloc_valid) begin
      assume (32'(held_q) + 32'(span) <= DEPTH);
      assume (!alloc_follow || (queried != 48'd0 && queried == prev_queried_q));
    end
  end

  // Answers only for open slots, each once, and no sooner than three
  // cycles after the allocation of the slot's entry (issue, bank read and
  // test each take a cycle). Port p answers slot p or p + 8 of any entry,
  // so a lookup of three entries can finish within the depth of the check.
  // A positive answer that is not taken stays on its port, as the bank
  // holds it.
  logic [1:0] age_q[DEPTH];
  logic [SLOTS-1:0] open_q;
  logic [SLOTS-1:0] valid_now;
  logic [SLOTS-1:0] hit_now;
  logic [SLOTS-1:0] set_now;
  logic             double_answer;
  logic [NPORTS-1:0] wait_q;
  logic [NPORTS*TAG_W-1:0] held_tag_q;
  always @(*) begin
    valid_now = '0;
    hit_now = '0;
    set_now = '0;
    double_answer = 1'b0;
    for (int p = 0; p < NPORTS; p++) begin
      if (ans_valid_in[p]) begin
        if (valid_now[ans_tag_in[p*TAG_W+:TAG_W]]) double_answer = 1'b1;
        valid_now[ans_tag_in[p*TAG_W+:TAG_W]] = 1'b1;
      end
      if (counted[p]) begin
        hit_now[ans_tag_in[p*TAG_W+:TAG_W]] = 1'b1;
        if (ans_pos_in[p]) set_now[ans_tag_in[p*TAG_W+:TAG_W]] = 1'b1;
      end
      if (wait_q[p]) begin
        assume (ans_valid_in[p] && ans_pos_in[p] && ans_tag_in[p*TAG_W+:TAG_W] == held_tag_q[p*TAG_W+:TAG_W]);
      end
    end
    assume (!double_answer);
    for (int p = 0; p < NPORTS; p++) assume (ans_tag_in[p*TAG_W+:3] == 3'(p));
    assume ((valid_now & ~open_q) == '0);
    for (int e = 0; e < DEPTH; e++) begin
      if (age_q[e] < 2'd2) assume (valid_now[e*16+:16] == 16'd0);
    end
  end

  // the slots a new lookup opens, k of them from its first entry on
  logic [DEPTH-1:0] alloc_take;
  logic [SLOTS-1:0] alloc_open;
  always @(*) begin
    for (int e = 0; e < DEPTH; e++) begin
      automatic int off = (e + DEPTH - int'(tail_q[RA_AW-1:0])) % DEPTH;
      alloc_take[e] = alloc_valid && off < int'(span);
      for (int s = 0; s < 16; s++) alloc_open[e*16+s] = !alloc_follow && (off * 16 + s < int'(total));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      open_q <= '0;
    end else begin
      wait_q <= ans_valid_in & ans_pos_in & ~ans_take[NPORTS-1:0];
      held_tag_q <= ans_tag_in;
      for (int e = 0; e < DEPTH; e++) begin
        if (alloc_take[e]) open_q[e*16+:16] <= alloc_open[e*16+:16];
        else open_q[e*16+:16] <= open_q[e*16+:16] & ~hit_now[e*16+:16];
      end
    end
  end

  // the ports outside the harness never answer
  always @(*) begin
    if (rst_n && started_q) begin
      a_take_driven : assert (ans_take[31:NPORTS] == '0);
      a_take_pos : assert ((ans_take[NPORTS-1:0] & ~(ans_valid_in & ans_pos_in)) == '0);
    end
  end

  // the positive ports take as many positive answers as there are, up to four
  always @(*) begin
    if (rst_n && started_q) begin
      a_take_count : assert ($countones(ans_take[NPORTS-1:0]) ==
          (($countones(ans_valid_in & ans_pos_in) < 4) ? $countones(ans_valid_in & ans_pos_in) : 4));
    end
  end

  // One lookup, chosen by pick at its allocation, is followed until its
  // result leaves: its open and positive slots by rank, and the number of
  // live lookups ahead of it.
  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_WAIT = 2'd1;
  localparam [1:0] C_OUT = 2'd2;

  logic [      1:0] c_state_q;
  logic [      6:0] c_no_q;
  logic [RA_AW-1:0] c_entry_q;
  logic [      2:0] c_span_q;
  logic             c_follow_q;
  logic [      5:0] c_total_q;
  logic [     47:0] c_queried_q;
  logic             c_unc_q;
  logic             c_sv_q;
  logic [     47:0] c_open_q;
  logic [     47:0] c_posr_q;
  logic [      7:0] c_ahead_q;

  // C's slots answered this cycle
  logic [     47:0] c_hit;
  logic [     47:0] c_set;
  always @(*) begin
    for (int k = 0; k < 3; k++) begin
      automatic logic [RA_AW-1:0] at = c_entry_q + RA_AW'(k);
      c_hit[k*16+:16] = (k < c_span_q) ? hit_now[at*16+:16] : 16'd0;
      c_set[k*16+:16] = (k < c_span_q) ? set_now[at*16+:16] : 16'd0;
    end
  end

  wire        c_alloc = alloc_valid && pick && c_state_q == C_IDLE;
  wire [47:0] c_posr_now = c_posr_q | c_set;
  wire        c_complete = (c_open_q & ~c_hit) == 48'd0;
  wire        c_as_head = c_state_q == C_WAIT && c_ahead_q == 8'd0;
  wire        c_as_next = c_state_q == C_WAIT && c_ahead_q == 8'd1;
  wire        c_head_rel = c_as_head && dut.ra_release;
  wire        c_pair_rel = c_as_next && pair;
  wire        c_bypass = c_alloc && dut.ra_bypass;
  wire        c_port = c_no_q[0];

  // Positive slots by rank of the lookup released last, as the harness
  // sees them: the head's at its release, the second's at a pair. A
  // follower takes its leader's.
  logic [47:0] last_posr_q;
  logic [47:0] last_posr_now;
  logic [47:0] head_posr;
  always @(*) begin
    head_posr = dut.ra_head_follow ? last_posr_q : dut.ra_head_rank_pos;
    last_posr_now = c_as_head ? last_posr_q : (c_as_next ? head_posr : last_posr_q);
  end

  // C in the release register (c_rel_q[0]) and a cycle later (c_rel_q[1])
  logic [1:0] c_rel_q;
  logic       c_prb_q;
  logic [47:0] c_rel_posr_q;
  logic [47:0] c_exp_pos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_state_q <= C_IDLE;
      c_rel_q   <= 2'd0;
    end else begin
      c_rel_q <= {c_rel_q[0], 1'b0};
      if (c_alloc) begin
        c_no_q      <= next_in_q;
        c_entry_q   <= tail_q[RA_AW-1:0];
        c_span_q    <= span;
        c_follow_q  <= alloc_follow;
        c_total_q   <= total;
        c_queried_q <= queried;
        c_unc_q     <= alloc_uncorrectable;
        c_sv_q      <= alloc_short_valid;
        c_posr_q    <= 48'd0;
        for (int r = 0; r < 48; r++) c_open_q[r] <= !alloc_follow && (r < int'(total));
        c_ahead_q <= live_q - 8'(released_now);
        if (c_bypass) begin
          c_state_q    <= C_OUT;
          c_rel_q[0]   <= 1'b1;
          c_prb_q      <= 1'b0;
          c_rel_posr_q <= 48'd0;
        end else begin
          c_state_q <= C_WAIT;
        end
      end else if (c_state_q == C_WAIT) begin
        c_open_q <= c_open_q & ~c_hit;
        c_posr_q <= c_posr_now;
        if (c_head_rel || c_pair_rel) begin
          c_state_q    <= C_OUT;
          c_rel_q[0]   <= 1'b1;
          c_prb_q      <= c_follow_q ? (last_posr_now != 48'd0) : (c_posr_now != 48'd0);
          c_rel_posr_q <= c_follow_q ? last_posr_now : c_posr_now;
        end else begin
          c_ahead_q <= c_ahead_q - 8'(released_now);
        end
      end
      if (c_rel_q[0]) begin
        c_exp_pos_q <= dut.ra_pos[c_port*48+:48];
      end
    end
  end

  // Outputs in release order. jl_rob is fed from the release register and
  // jl_prb a cycle later, so the jl_rob ports delayed by a cycle and the
  // jl_prb ports speak of the same release: slot out_no on the port of its
  // parity, and out_no + 1 on the other when two leave.
  logic [ 1:0] rob_d_valid_q;
  logic [13:0] rob_d_slot_q;
  logic [ 3:0] rob_d_kind_q;
  logic [ 6:0] out_no_q;

  // running sums for the credit balances
  logic [CW-1:0] total_sum_q;
  logic [CW-1:0] span_sum_q;
  logic [CW-1:0] pos_sum_q;
  logic [CW-1:0] credit_sum_q;
  logic [CW-1:0] neg_sum_q;
  logic [CW-1:0] ecredit_sum_q;
  logic [CW-1:0] positives_sum_q;
  logic [   2:0] quiet_q;

  wire  [ 1:0] out_valid = rob_d_valid_q | prb_valid_q;
  wire  [ 1:0] out_count = 2'(out_valid[0]) + 2'(out_valid[1]);
  wire  [ 6:0] out_next = out_no_q + 7'd1;

  function automatic logic [6:0] out_slot(input int port);
    return prb_valid_q[port] ? prb_slot_q[port*7+:7] : rob_d_slot_q[port*7+:7];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_in_q       <= '0;
      tail_q          <= '0;
      prev_queried_q  <= '0;
      live_q          <= '0;
      held_q          <= '0;
      for (int e = 0; e < DEPTH; e++) age_q[e] <= 2'd3;
      rob_d_valid_q   <= 2'b00;
      out_no_q        <= '0;
      last_posr_q     <= '0;
      total_sum_q     <= '0;
      span_sum_q      <= '0;
      pos_sum_q       <= '0;
      credit_sum_q    <= '0;
      neg_sum_q       <= '0;
      ecredit_sum_q   <= '0;
      positives_sum_q <= '0;
      quiet_q         <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (alloc_valid && RA_AW'(e - int'(tail_q[RA_AW-1:0])) < RA_AW'(span)) age_q[e] <= 2'd0;
        else if (age_q[e] != 2'd3) age_q[e] <= age_q[e] + 2'd1;
      end
      if (alloc_valid) begin
        next_in_q      <= next_in_q + 7'd1;
        tail_q         <= tail_q + (RA_AW + 1)'(span);
        prev_queried_q <= queried;
      end
      if (dut.ra_bypass) last_posr_q <= 48'd0;
      else if (dut.ra_release) last_posr_q <= dut.ra_pair ? dut.ra_next_spos : head_posr;
      live_q <= live_q + 8'(alloc_valid) - 8'(released_now);
      held_q <= held_q + (alloc_valid ? 8'(span) : 8'd0) - 8'(ecredit_ret);
      rob_d_valid_q <= rob_valid_q;
      rob_d_slot_q <= rob_slot_q;
      rob_d_kind_q <= rob_kind_q;
      out_no_q <= out_no_q + 7'(out_count);
      total_sum_q <= total_sum_q + (alloc_valid ? CW'(total) : '0);
      span_sum_q <= span_sum_q + (alloc_valid ? CW'(span) : '0);
      pos_sum_q <= pos_sum_q + (prb_valid_q[0] ? CW'($countones(prb_pos_q[0+:48])) : '0) +
          (prb_valid_q[1] ? CW'($countones(prb_pos_q[48+:48])) : '0);
      credit_sum_q <= credit_sum_q + CW'(credit_ret);
      neg_sum_q <= neg_sum_q + CW'(neg_credit_q);
      ecredit_sum_q <= ecredit_sum_q + CW'(ecredit_ret);
      positives_sum_q <= positives_sum_q + CW'(stat_positives_q);
      if (live_q != 8'd0 || alloc_valid || prb_valid_q != 2'b00 || rob_valid_q != 2'b00) quiet_q <= '0;
      else if (quiet_q != 3'd7) quiet_q <= quiet_q + 3'd1;
    end
  end

  // where C stands in the aligned output stream
  wire c_out_now = c_rel_q[1];
  wire c_out_prb = c_out_now && c_prb_q;
  wire c_out_rob = c_out_now && !c_prb_q;

  always @(*) begin
    if (rst_n && started_q) begin
      // results in arrival order, each lookup once, each on its parity's port
      a_port_one : assert ((rob_d_valid_q & prb_valid_q) == 2'b00);
      a_order_first : assert (out_count == 2'd0 || (out_valid[out_no_q[0]] &&
          out_slot(out_no_q[0]) == out_no_q));
      a_order_second : assert (out_count != 2'd2 || out_slot(out_next[0]) == out_next);
      a_not_ahead : assert (7'(next_in_q - out_no_q) <= 7'(DEPTH + 4));
      // ring state against the lookups in it
      a_empty : assert ((dut.ra_head_q == dut.ra_tail_q) == (live_q == 8'd0));
      a_head_valid : assert (dut.ra_empty == (live_q == 8'd0));
      a_tail : assert (dut.ra_tail_q == tail_q);
      a_bypass : assert (dut.ra_bypass == (alloc_valid && live_q == 8'd0 && !alloc_follow && total == 6'd0));
      a_ecredit_held : assert (held_q == 8'(occupancy) + 8'(ecredit_ret));
      a_pair_head : assert (!pair || dut.ra_release);
      // the chosen lookup: at the head it is released exactly when none of
      // its slots is open, counting this cycle's answers, and right behind
      // the head it leaves with the head whenever it is complete too
      a_c_head : assert (!c_as_head || dut.ra_head_q[RA_AW-1:0] == c_entry_q);
      a_c_release : assert (!c_as_head || dut.ra_release == c_complete);
      a_c_pair : assert (!(c_as_next && dut.ra_release) || pair == c_complete);
      // the release register holds C's record and positive slots
      a_c_rel : assert (!c_rel_q[0] || (dut.ra_rel_valid_q[c_port] &&
          dut.ra_rel_prb_q[c_port] == c_prb_q &&
          dut.ra_rel_queried_q[c_port*48+:48] == c_queried_q &&
          dut.ra_rel_spos_q[c_port*48+:48] == c_rel_posr_q));
      // C's result: its port, its slot, its positive lengths
      a_c_port : assert (!c_out_now || c_prb_q == (c_rel_posr_q != 48'd0));
      a_c_prb : assert (!c_out_prb || (prb_valid_q[c_port] && prb_slot_q[c_port*7+:7] == c_no_q &&
          prb_pos_q[c_port*48+:48] == c_exp_pos_q));
      a_c_rob : assert (!c_out_rob || (rob_d_valid_q[c_port] && rob_d_slot_q[c_port*7+:7] == c_no_q &&
          rob_d_kind_q[c_port*2+:2] == kind_of(c_unc_q, c_sv_q)));
      a_prb_nonzero : assert ((!prb_valid_q[0] || prb_pos_q[0+:48] != 48'd0) &&
          (!prb_valid_q[1] || prb_pos_q[48+:48] != 48'd0));
      // credits balance once the stage is idle
      a_credit : assert (quiet_q < 3'd4 || credit_sum_q + neg_sum_q == total_sum_q - pos_sum_q);
      a_positives : assert (quiet_q < 3'd4 || positives_sum_q == pos_sum_q);
      a_ecredit : assert (quiet_q < 3'd4 || ecredit_sum_q == span_sum_q);
    end
  end

  // C's open counts are the number of slots it has open, and every entry's
  // count is the number of open slots the harness gave it
  logic c_open_ok;
  logic open_ok;
  always @(*) begin
    c_open_ok = 1'b1;
    open_ok = 1'b1;
    for (int k = 0; k < 3; k++) begin
      automatic logic [RA_AW-1:0] at = c_entry_q + RA_AW'(k);
      if (k < c_span_q && open_count[at*5+:5] != 5'($countones(c_open_q[k*16+:16]))) c_open_ok = 1'b0;
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (open_count[e*5+:5] != 5'($countones(open_q[e*16+:16]))) open_ok = 1'b0;
    end
    if (rst_n && started_q) begin
      a_c_open : assert (c_state_q != C_WAIT || c_open_ok);
      a_open : assert (open_ok);
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_pair_prb : cover (prb_valid_q == 2'b11);
      c_pair_rob : cover (rob_valid_q == 2'b11);
      c_pair_chosen : cover (c_out_now && c_rel_q[1] && out_count == 2'd2 && c_span_q == 3'd2);
      c_follow_prb : cover (c_out_prb && c_follow_q);
      c_follow_pair : cover (c_out_prb && c_follow_q && out_count == 2'd2);
      c_span3 : cover (c_out_prb && c_span_q == 3'd3);
      c_pos_waits : cover (wait_q != '0 && c_state_q == C_WAIT);
      c_full : cover (occupancy == (RA_AW + 1)'(DEPTH));
      c_bypass_chosen : cover (c_bypass);
      c_wrap : cover (dut.ra_head_q[RA_AW] && c_out_prb);
    end
  end

endmodule

// Formal harness for jl_bf_reasm
module jl_bf_reasm_formal #(
    parameter RA_AW = 2,
    parameter NPORTS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic              alloc_valid,
    input logic              alloc_family,
    input logic              alloc_short_valid,
    input logic              alloc_uncorrectable,
    input logic [      47:0] alloc_queried,
    input logic              alloc_follow,
    input logic [       2:0] alloc_span,

    input logic [      NPORTS-1:0] ans_valid_in,
    input logic [      NPORTS-1:0] ans_pos_in,
    input logic [NPORTS*(RA_AW+3)-1:0] ans_tag_in
);

  localparam DEPTH = 1 << RA_AW;
  localparam TAG_W = RA_AW + 3;

  logic             alloc_ready;
  logic [RA_AW-1:0] alloc_id;
  logic             prb_valid_q;
  logic [      6:0] prb_slot_q;
  logic [     47:0] prb_pos_q;
  logic             rob_valid_q;
  logic [      6:0] rob_slot_q;
  logic [      6:0] credit_ret_q;
  logic [      6:0] stat_positives_q;
  logic [  RA_AW:0] occupancy;
  logic [DEPTH*8-1:0] pending;
  logic [      5:0] total;
  logic [      7:0] slot_valid;
  logic [      6:0] alloc_slot;
  logic [     31:0] ans_valid;
  logic [     31:0] ans_pos;
  logic [32*TAG_W-1:0] ans_tag;
  logic             pair;

  assign total = 6'($countones(alloc_queried));
  always @(*) begin
    for (int j = 0; j < 8; j++) slot_valid[j] = !alloc_follow && (total > 6'(j));
  end
  assign ans_valid = {{(32 - NPORTS) {1'b0}}, ans_valid_in};
  assign ans_pos = {{(32 - NPORTS) {1'b0}}, ans_pos_in};
  assign ans_tag = {{((32 - NPORTS) * TAG_W) {1'b0}}, ans_tag_in};

  jl_bf_reasm #(
      .RA_AW(RA_AW)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (alloc_valid),
      .alloc_slot         (alloc_slot),
      .alloc_family       (alloc_family),
      .alloc_prefix       (64'd0),
      .alloc_short_valid  (alloc_short_valid),
      .alloc_short_len    (5'd0),
      .alloc_short_nh     (20'd0),
      .alloc_uncorrectable(alloc_uncorrectable),
      .alloc_queried      (alloc_queried),
      .alloc_slot_valid   (slot_valid),
      .alloc_follow       (alloc_follow),
      .alloc_span         (alloc_span),
      .alloc_total        (total),
      .alloc_ready        (alloc_ready),
      .alloc_id           (alloc_id),
      .ans_valid          (ans_valid),
      .ans_pos            (ans_pos),
      .ans_tag            (ans_tag),
      .prb_valid_q        (prb_valid_q),
      .prb_slot_q         (prb_slot_q),
      .prb_family_q       (),
      .prb_prefix_q       (),
      .prb_pos_q          (prb_pos_q),
      .prb_short_valid_q  (),
      .prb_short_len_q    (),
      .prb_short_nh_q     (),
      .rob_valid_q        (rob_valid_q),
      .rob_slot_q         (rob_slot_q),
      .rob_kind_q         (),
      .rob_nh_q           (),
      .rob_len_q          (),
      .credit_ret_q       (credit_ret_q),
      .stat_positives_q   (stat_positives_q),
      .occupancy          (occupancy),
      .pair               (pair),
      .pending            (pending)
  );

  // reset in the first cycle
  logic started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // Lookups are numbered in arrival order through their reorder slot. A
  // lookup takes one entry per pass of eight queried lengths, and an
  // uncorrectable one has none queried. The window only allocates on room.
  logic [6:0] next_in_q;
  logic [6:0] next_out_q;
  assign alloc_slot = next_in_q;
  always @(*) begin
    assume (!alloc_valid || alloc_ready);
    assume (alloc_span == ((alloc_follow || total == 6'd0) ? 3'd1 : 3'(total[5:3]) +
        3'(total[2:0] != 3'd0)));
    assume (alloc_span <= 3'(DEPTH));
    assume (!alloc_uncorrectable || alloc_queried == 48'd0);
    assume (!alloc_follow || alloc_queried != 48'd0);
  end

  // outstanding slots, as the issue stage and the banks would leave them
  logic [DEPTH*8-1:0] open_q;
  logic [DEPTH*8-1:0] open_next;
  logic [DEPTH*8-1:0] answered_now;
  logic               double_answer;
  always @(*) begin
    answered_now  = '0;
    double_answer = 1'b0;
    for (int p = 0; p < NPORTS; p++) begin
      if (ans_valid_in[p]) begin
        if (answered_now[ans_tag_in[p*TAG_W+:TAG_W]]) double_answer = 1'b1;
        answered_now[ans_tag_in[p*TAG_W+:TAG_W]] = 1'b1;
      end
    end
    // answers only for open slots, each once
    assume (!double_answer);
    assume ((answered_now & ~open_q) == '0);
    open_next = open_q & ~answered_now;
    if (alloc_valid) begin
      for (int k = 0; k < 8; k++) begin
        if (k < alloc_span) begin
          for (int j = 0; j < 8; j++) begin
            open_next[((alloc_id + RA_AW'(k)) % DEPTH)*8+j] = !alloc_follow &&
                (int'(total) > k * 8 + j);
          end
        end
      end
    end
  end

  // the released lookup's group of entries, as the model sees it
  logic [RA_AW:0] model_head_q;
  logic [    2:0] model_span[DEPTH];
  logic           group_open;
  logic           next_open;
  logic [RA_AW-1:0] model_next;
  always @(*) begin
    model_next = model_head_q[RA_AW-1:0] + RA_AW'(model_span[model_head_q[RA_AW-1:0]]);
    next_open = (open_q[model_next*8+:8] & ~answered_now[model_next*8+:8]) != 8'd0;
    group_open = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (k < model_span[model_head_q[RA_AW-1:0]]) begin
        if ((open_q[((model_head_q[RA_AW-1:0] + RA_AW'(k)) % DEPTH)*8+:8] &
             ~answered_now[((model_head_q[RA_AW-1:0] + RA_AW'(k)) % DEPTH)*8+:8]) != 8'd0)
          group_open = 1'b1;
      end
    end
  end

  logic        out_now;
  logic [47:0] last_pos_q;
  logic        last_follow_q;
  logic [47:0] follow_expect_q;
  logic [47:0] model_queried[DEPTH];
  logic        model_follow[DEPTH];
  logic [47:0] rel_queried_q;
  logic        rel_follow_q;
  logic [47:0] rel_last_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_in_q    <= '0;
      next_out_q   <= '0;
      open_q       <= '0;
      model_head_q <= '0;
      last_pos_q   <= '0;
    end else begin
      open_q <= open_next;
      if (alloc_valid) begin
        next_in_q <= next_in_q + 7'd1;
        model_span[alloc_id] <= alloc_span;
        model_queried[alloc_id] <= alloc_queried;
        model_follow[alloc_id] <= alloc_follow;
      end
      if (dut.ra_release) begin
        model_head_q  <= model_head_q + (RA_AW + 1)'(model_span[model_head_q[RA_AW-1:0]]) +
            (RA_AW + 1)'(pair);
        rel_queried_q <= model_queried[model_head_q[RA_AW-1:0]];
        rel_follow_q  <= model_follow[model_head_q[RA_AW-1:0]];
        rel_last_q    <= (prb_valid_q || rob_valid_q) ? (rob_valid_q ? 48'd0 : prb_pos_q) :
            last_pos_q;
      end
      if (prb_valid_q || rob_valid_q) begin
        next_out_q <= next_out_q + 7'(prb_valid_q) + 7'(rob_valid_q);
        last_pos_q <= rob_valid_q ? 48'd0 : prb_pos_q;
      end
    end
  end

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      // results in arrival order, each lookup once; a probe result beside a
      // bypass result is the older one
      a_order_prb : assert (!prb_valid_q || prb_slot_q == next_out_q);
      a_order_rob : assert (!rob_valid_q || rob_slot_q == next_out_q + 7'(prb_valid_q));
      // released only when none of its slots is open
      a_complete : assert (!dut.ra_release || !group_open);
      a_pair_complete : assert (!pair || (!next_open && model_span[model_next] == 3'd1));
      a_head : assert (dut.ra_head_q == model_head_q);
      a_pending : assert (dut.ra_pend_q == open_q);
      // positives only at queried lengths; a follower repeats the lookup before it
      a_pos_queried : assert (!prb_valid_q || (prb_pos_q & ~rel_queried_q) == 48'd0 ||
          rel_follow_q);
      a_follow : assert (!(prb_valid_q || rob_valid_q) || !rel_follow_q ||
          (prb_valid_q ? prb_pos_q : 48'd0) == rel_last_q);
      a_released_in : assert (7'(next_out_q - next_in_q) != 7'd1);
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_two_pass : cover (dut.ra_release && dut.ra_span == 3'd2);
      c_follow : cover (prb_valid_q && rel_follow_q);
      c_pair : cover (prb_valid_q && rob_valid_q);
      c_full : cover (!alloc_ready && alloc_valid == 1'b0 && occupancy == (RA_AW + 1)'(DEPTH));
    end
  end

endmodule

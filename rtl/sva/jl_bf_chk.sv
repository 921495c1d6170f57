// Assertions of jl_bf and its banks: credits, queues, answers, order and
// engine handshakes
module jl_bf_chk #(
    parameter BF_WORD_AW = 12,
    parameter RA_AW = 4
) (
    input wire clk,
    input wire rst_n,

    input wire        req_bf_valid,
    input wire [ 6:0] req_bf_slot,
    input wire        req_bf_family,
    input wire        idx_bf_valid,
    input wire        bf_req_buf_free,
    input wire [ 6:0] bf_req_pcredit_ret,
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

    input wire [                 3:0] bf_buf_count,
    input wire                        bf_take,
    input wire                        bf_ra_ready,
    input wire [             RA_AW:0] bf_ra_occupancy,
    input wire [(1<<RA_AW)*8-1:0]     bf_ra_pending,
    input wire                        bf_ra_release,
    input wire [           RA_AW-1:0] bf_ra_head,
    input wire [                 2:0] bf_ra_span,
    input wire                        bf_ra_rank_late,
    input wire [                63:0] bf_stg_valid,
    input wire [  (64*(RA_AW+3))-1:0] bf_stg_tag,
    input wire [              (32*4)-1:0] bf_space,
    input wire [                31:0] bf_freed,
    input wire [              (32*4)-1:0] bf_occupied,
    input wire [                31:0] bf_ans_valid,
    input wire [  (32*(RA_AW+3))-1:0] bf_ans_tag,
    input wire [                31:0] bf_perr,
    input wire [                 2:0] bf_perr_count
);

  localparam BUF_DEPTH = 8;
  localparam QUEUE_DEPTH = 4;
  localparam RA_DEPTH = 1 << RA_AW;
  localparam TAG_W = RA_AW + 3;

  // input buffer credits
  int buf_used;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) buf_used <= 0;
    else buf_used <= buf_used + int'(req_bf_valid) - int'(bf_req_buf_free);
  end

  a_buf_credit :
  assert property (@(posedge clk) disable iff (!rst_n) req_bf_valid |-> buf_used < BUF_DEPTH)
  else $error("lookup arrived without an input buffer credit");

  a_buf_free :
  assert property (@(posedge clk) disable iff (!rst_n) bf_req_buf_free |-> buf_used > 0)
  else $error("buffer credit returned for no lookup");

  a_in_pair :
  assert property (@(posedge clk) disable iff (!rst_n) req_bf_valid == idx_bf_valid)
  else $error("descriptor and index result out of step");

  a_buf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bf_buf_count <= BUF_DEPTH)
  else $error("input buffer over its depth");

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) bf_take |-> bf_ra_ready)
  else $error("reassembly entry taken while full");

  a_ra_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bf_ra_occupancy <= RA_DEPTH)
  else $error("reassembly window over its depth");

  // bank queues: room count, occupancy, staged queries and freed entries add up to the depth
  logic [31:0] bank_ok;
  logic [31:0] bank_room_ok;
  always_comb begin
    for (int b = 0; b < 32; b++) begin
      automatic int occ = $countones(bf_occupied[b*4+:4]);
      automatic int stg = $countones(bf_stg_valid[b*2+:2]);
      bank_ok[b] = (int'(bf_space[b*4+:4]) + occ + stg + int'(bf_freed[b]) == QUEUE_DEPTH);
      bank_room_ok[b] = (occ + stg <= QUEUE_DEPTH) && !(bf_stg_valid[b*2+1] && !bf_stg_valid[b*2]);
    end
  end

  a_queue_credit :
  assert property (@(posedge clk) disable iff (!rst_n) bank_ok == 32'hFFFF_FFFF)
  else $error("bank queue credits out of balance: %h", bank_ok);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) bank_room_ok == 32'hFFFF_FFFF)
  else $error("bank queue written without room: %h", bank_room_ok);

  // A fourth query would need two cycles in a row without a read in its
  // bank, which an engine write that waits for a free RAM cycle never causes.
  logic [31:0] bank_below_depth;
  always_comb begin
    for (int b = 0; b < 32; b++) begin
      bank_below_depth[b] = !(&bf_occupied[b*4+:4]);
    end
  end

  a_queue_three :
  assert property (@(posedge clk) disable iff (!rst_n) bank_below_depth == 32'hFFFF_FFFF)
  else $error("bank queue holds four queries: %h", bank_below_depth);

  // every query is issued once and answered once, and an entry leaves
  // reassembly only when none of its queries is outstanding
  bit outstanding[RA_DEPTH*8];
  bit dup_issue;
  bit stray_answer;
  bit early_release;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (outstanding[t]) outstanding[t] = 1'b0;
      dup_issue <= 1'b0;
      stray_answer <= 1'b0;
      early_release <= 1'b0;
    end else begin
      automatic bit dup = 1'b0;
      automatic bit stray = 1'b0;
      automatic bit early = 1'b0;
      for (int a = 0; a < 32; a++) begin
        if (bf_ans_valid[a]) begin
          automatic int t = bf_ans_tag[a*TAG_W+:TAG_W];
          if (!outstanding[t]) stray = 1'b1;
          outstanding[t] = 1'b0;
        end
      end
      if (bf_ra_release) begin
        for (int k = 0; k < bf_ra_span; k++) begin
          automatic int e = (bf_ra_head + k) % RA_DEPTH;
          for (int s = 0; s < 8; s++) if (outstanding[e*8+s]) early = 1'b1;
        end
      end
      for (int p = 0; p < 64; p++) begin
        if (bf_stg_valid[p]) begin
          automatic int t = bf_stg_tag[p*TAG_W+:TAG_W];
          if (outstanding[t]) dup = 1'b1;
          outstanding[t] = 1'b1;
        end
      end
      dup_issue <= dup;
      stray_answer <= stray;
      early_release <= early;
    end
  end

  a_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_issue)
  else $error("query issued twice");

  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_answer)
  else $error("answer for a query not outstanding");

  a_release_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !early_release)
  else $error("lookup released with a query outstanding");

  logic group_pending;
  always_comb begin
    automatic logic [RA_DEPTH*8-1:0] hits = '0;
    for (int a = 0; a < 32; a++) begin
      if (bf_ans_valid[a]) hits[bf_ans_tag[a*TAG_W+:TAG_W]] = 1'b1;
    end
    group_pending = 1'b0;
    for (int k = 0; k < 6; k++) begin
      automatic int e = (bf_ra_head + k) % RA_DEPTH;
      if (k < bf_ra_span && (bf_ra_pending[e*8+:8] & ~hits[e*8+:8]) != 8'd0) group_pending = 1'b1;
    end
  end

  a_release_pending :
  assert property (@(posedge clk) disable iff (!rst_n) bf_ra_release |-> !group_pending)
  else $error("lookup released with a slot pending");

  // the ranks of a lookup are written two cycles after its allocation
  a_release_ranks :
  assert property (@(posedge clk) disable iff (!rst_n) !bf_ra_rank_late)
  else $error("lookup released to the probe unit before its ranks were written");

  a_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_ra_release |-> bf_ra_span >= 3'd1 && bf_ra_span <= 3'd6)
  else $error("lookup released with a span of %0d entries", bf_ra_span);

  // results leave in arrival order, one a cycle
  logic [6:0] order_q[$];
  logic [6:0] expect_slot;
  logic order_empty;
  // When both ports are valid the probe result is the older of the two.
  logic [6:0] expect_next;
  logic order_two;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      if (bf_prb_valid && order_q.size() != 0) void'(order_q.pop_front());
      if (bf_rob_valid && order_q.size() != 0) void'(order_q.pop_front());
      if (req_bf_valid) order_q.push_back(req_bf_slot);
    end
  end
  always_comb begin
    order_empty = (order_q.size() == 0);
    expect_slot = order_empty ? 7'd0 : order_q[0];
    order_two   = (order_q.size() >= 2);
    expect_next = order_two ? order_q[1] : 7'd0;
  end

  a_order_prb :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_prb_valid |-> !order_empty && bf_prb_slot == expect_slot)
  else $error("probe result for slot %0d out of order", bf_prb_slot);

  a_order_rob :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_rob_valid && !bf_prb_valid |-> !order_empty && bf_rob_slot == expect_slot)
  else $error("bypass result for slot %0d out of order", bf_rob_slot);

  a_order_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_rob_valid && bf_prb_valid |-> order_two && bf_rob_slot == expect_next)
  else $error("bypass result for slot %0d paired out of order", bf_rob_slot);

  a_pos_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) bf_prb_valid |-> bf_prb_pos != 48'd0)
  else $error("probe result with no positive length");

  // probe-work credits: never more back than reserved, all back when idle
  longint credit_open;
  int idle_cycles;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_open <= 0;
      idle_cycles <= 0;
    end else begin
      credit_open <= credit_open + (req_bf_valid ? (req_bf_family ? 48 : 16) : 0)
          - bf_req_pcredit_ret - (bf_prb_valid ? $countones(
          bf_prb_pos
      ) : 0);
      if (order_q.size() != 0 || req_bf_valid) idle_cycles <= 0;
      else if (idle_cycles < 100) idle_cycles <= idle_cycles + 1;
    end
  end

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_open >= 0)
  else $error("more probe-work credits returned than reserved");

  a_credit_all :
  assert property (@(posedge clk) disable iff (!rst_n) idle_cycles >= 8 |-> credit_open == 0)
  else $error("%0d probe-work credits not returned", credit_open);

  // engine handshakes
  a_wr_done_req :
  assert property (@(posedge clk) disable iff (!rst_n) bf_upd_wr_done |-> upd_bf_wr_req)
  else $error("write done with no request");

  a_wr_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bf_upd_wr_done |=> !bf_upd_wr_done)
  else $error("write done longer than one cycle");

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_bf_wr_req && !bf_upd_wr_done |=> upd_bf_wr_req &&
      $stable(
      upd_bf_wr_bank
  ) && $stable(
      upd_bf_wr_word
  ) && $stable(
      upd_bf_wr_data
  ))
  else $error("write request changed before done");

  a_init_done_req :
  assert property (@(posedge clk) disable iff (!rst_n) bf_upd_init_done |-> upd_bf_init_req)
  else $error("init done with no request");

  a_init_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bf_upd_init_done |=> !bf_upd_init_done)
  else $error("init done longer than one cycle");

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) upd_bf_init_req |-> !req_bf_valid)
  else $error("lookup during initialisation");

  // parity: one record a cycle, the rest of the cycle counted
  a_err_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_err_valid == $past(bf_perr != 32'd0) &&
      int'(bf_err_drops) == ($past(bf_perr != 32'd0) ? $countones($past(bf_perr)) - 1 : 0))
  else $error("parity errors of one cycle not logged or counted");

  a_perr_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bf_perr_count <= 3'd4)
  else $error("parity report queue over its depth");

  a_perr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_upd_perr_valid && !upd_bf_perr_ready |=> bf_upd_perr_valid &&
      $stable(
      bf_upd_perr_bank
  ) && $stable(
      bf_upd_perr_word
  ))
  else $error("parity report changed while waiting");

endmodule

// One bank: port use, room, which word answers which query, and the rate
module jl_bf_bank_chk #(
    parameter BF_WORD_AW = 12,
    parameter TAG_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire [                 1:0] in_valid,
    input wire [                 3:0] bk_valid_q,
    input wire [                 3:0] bk_read_q,
    input wire [                 3:0] bk_give0,
    input wire [(4*BF_WORD_AW)-1:0]  bk_word_q,
    input wire [            (4*36)-1:0] bk_bits_q,
    input wire                       bk_read,
    input wire                       bk_rd_b_q,
    input wire [  BF_WORD_AW-1:0]    ram_addr,
    input wire [              64:0] ram_rdata,
    input wire                       ram_en,
    input wire                       ram_we,
    input wire                       ans_valid_q,
    input wire                       ans_pos_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_port_order :
  assert property (in_valid[1] |-> in_valid[0])
  else $error("bank port 1 used without port 0");

  a_room :
  assert property ($countones(bk_valid_q) + $countones(in_valid) <= 4)
  else $error("bank queue overrun");

  a_read_valid :
  assert property ((bk_read_q & ~bk_valid_q) == 4'd0)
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
    for (int i = 0; i < 4; i++) begin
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
  assert property (bk_give0 != 4'd0 |=> ans_valid_q && ans_pos_q == $past(exp_pos))
  else $error("answer differs from the bits of its word");

  a_parity_positive :
  assert property ((bk_give0 != 4'd0) && ^test_data |=> ans_pos_q)
  else $error("bad parity answered negative");

  a_give_read :
  assert property ((bk_give0 & ~bk_read_q) == 4'd0)
  else $error("answer for an entry that was not read");

  // a read query is answered within four cycles, one a cycle
  genvar gi;
  generate
    for (gi = 0; gi < 4; gi++) begin : g_entry
      a_answer_rate :
      assert property (bk_read_q[gi] |-> ##[0:3] bk_give0[gi])
      else $error("read query %0d not answered in four cycles", gi);
    end
  endgenerate

  c_group_three :
  cover property ($countones(bk_read_q) >= 3);

endmodule

bind jl_bf jl_bf_chk #(
    .BF_WORD_AW(BF_WORD_AW),
    .RA_AW     (4)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .req_bf_valid      (req_bf_valid),
    .req_bf_slot       (req_bf_slot),
    .req_bf_family     (req_bf_family),
    .idx_bf_valid      (idx_bf_valid),
    .bf_req_buf_free   (bf_req_buf_free),
    .bf_req_pcredit_ret(bf_req_pcredit_ret),
    .bf_prb_valid      (bf_prb_valid),
    .bf_prb_slot       (bf_prb_slot),
    .bf_prb_pos        (bf_prb_pos),
    .bf_rob_valid      (bf_rob_valid),
    .bf_rob_slot       (bf_rob_slot),
    .upd_bf_init_req   (upd_bf_init_req),
    .bf_upd_init_done  (bf_upd_init_done),
    .upd_bf_wr_req     (upd_bf_wr_req),
    .upd_bf_wr_bank    (upd_bf_wr_bank),
    .upd_bf_wr_word    (upd_bf_wr_word),
    .upd_bf_wr_data    (upd_bf_wr_data),
    .bf_upd_wr_done    (bf_upd_wr_done),
    .bf_upd_perr_valid (bf_upd_perr_valid),
    .upd_bf_perr_ready (upd_bf_perr_ready),
    .bf_upd_perr_bank  (bf_upd_perr_bank),
    .bf_upd_perr_word  (bf_upd_perr_word),
    .bf_err_valid      (bf_err_valid),
    .bf_err_drops      (bf_err_drops),
    .bf_buf_count      (bf_buf_count),
    .bf_take           (bf_take),
    .bf_ra_ready       (bf_ra_ready),
    .bf_ra_occupancy   (bf_ra_occupancy),
    .bf_ra_pending     (bf_ra_pending),
    .bf_ra_release     (u_reasm.ra_release),
    .bf_ra_head        (u_reasm.ra_head),
    .bf_ra_span        (u_reasm.ra_span),
    .bf_ra_rank_late   (u_reasm.ra_release && u_reasm.ra_to_prb && !u_reasm.ra_head_ctx[99] &&
                        ((u_reasm.ra_rank_wr_q && (u_reasm.ra_rank_at_q == u_reasm.ra_head)) ||
                         (u_reasm.ra_rank_wr2_q && (u_reasm.ra_rank_at2_q == u_reasm.ra_head)))),
    .bf_stg_valid      (bf_stg_valid),
    .bf_stg_tag        (bf_stg_tag),
    .bf_space          (bf_space),
    .bf_freed          (bf_freed),
    .bf_occupied       (bf_occupied),
    .bf_ans_valid      (bf_ans_valid),
    .bf_ans_tag        (bf_ans_tag),
    .bf_perr           (bf_perr),
    .bf_perr_count     (bf_perr_count)
);

bind jl_bf_bank jl_bf_bank_chk #(
    .BF_WORD_AW(BF_WORD_AW),
    .TAG_W     (TAG_W)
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

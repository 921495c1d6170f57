// Assertions for jl_req
// the reset is sampled here by disable iff as well as by the flops
/* verilator lint_off SYNCASYNCNET */
module jl_req_chk (
    input logic clk,
    input logic rst_n,

    input logic        s_lkp_tvalid,
    input logic        s_lkp_tready,
    input logic        csr_lkp_enable,
    input logic [ 7:0] csr_write_share,
    input logic [10:0] csr_probe_pool,
    input logic [ 7:0] csr_lkp_limit,
    input logic        idx_req_hold_req,
    input logic        rob_req_free_valid,
    input logic [ 6:0] bf_req_pcredit_ret,
    input logic [ 8:0] bf_req_qcredit_ret,
    input logic [ 3:0] bf_req_ecredit_ret,
    input logic [ 7:0] prb_req_pcredit_ret,

    input logic        req_accept,
    input logic        req_held,
    input logic [ 7:0] req_inflight_q,
    input logic [ 9:0] req_qfree_q,
    input logic [ 9:0] req_qtake,
    input logic [ 6:0] req_efree_q,
    input logic [ 6:0] req_etake,
    input logic [11:0] req_outstanding_q,
    input logic [ 8:0] req_ret_q,
    input logic        req_credit_ok_q,
    input logic [11:0] req_reserve,
    input logic [ 6:0] req_slot_q,

    input logic       req_rob_alloc_valid,
    input logic [6:0] req_rob_alloc_slot,
    input logic       req_idx_rd_valid,
    input logic       req_bf_valid,
    input logic [6:0] req_bf_slot,
    input logic       req_stat_hold,

    input logic [159:0] s_lkp_tdata,
    input logic         upd_idx_op_req,
    input logic         upd_bf_wr_req,
    input logic         upd_bf_init_req,
    input logic         upd_prb_req,
    input logic         upd_prb_write,
    input logic         upd_prb_init_req,
    input logic [ 47:0] req_bf_same
);

  localparam logic [7:0] SLOTS = 8'd128;
  localparam logic [7:0] LIMIT_MIN = 8'd8;
  localparam int QCREDITS = 512;
  localparam int QCREDIT_MIN = 48;
  localparam int ECREDITS = 64;
  localparam int ECREDIT_MIN = 3;
  localparam logic [11:0] POOL_MIN = 12'd48;
  localparam logic [10:0] POOL_RESET = 11'd512;
  localparam int RD_LAT = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // intake gating
  a_disabled :
  assert property (!csr_lkp_enable |-> !s_lkp_tready);
  a_held_refuses :
  assert property (req_held |-> !s_lkp_tready);
  a_accept_is_handshake :
  assert property (req_accept == (s_lkp_tvalid && s_lkp_tready));

  // control state stays known
  a_known :
  assert property (!$isunknown(
      {
        s_lkp_tready,
        req_inflight_q,
        req_qfree_q,
        req_efree_q,
        req_outstanding_q,
        req_slot_q,
        req_rob_alloc_valid,
        req_bf_valid
      }
  ));

  // credit counters stay in range
  a_slots_limit :
  assert property (req_inflight_q <= SLOTS);
  a_slot_free_owned :
  assert property (rob_req_free_valid |-> req_inflight_q != 8'd0);
  a_qcredit_limit :
  assert property (int'(req_qfree_q) <= QCREDITS);
  a_ecredit_limit :
  assert property (int'(req_efree_q) <= ECREDITS);
  a_limit_range :
  assert property (csr_lkp_limit >= LIMIT_MIN && csr_lkp_limit <= SLOTS);
  a_limit_refuses :
  assert property (req_inflight_q >= csr_lkp_limit |-> !s_lkp_tready);
  a_full_refuses :
  assert property (req_inflight_q == SLOTS || int'(req_qfree_q) < QCREDIT_MIN ||
      int'(req_efree_q) < ECREDIT_MIN |-> !s_lkp_tready);
  a_reserve :
  assert property (req_accept |-> (s_lkp_tdata[144] ? (req_qtake == 10'd48 && req_etake == 7'd3) :
      (req_qtake == 10'd16 && req_etake == 7'd1)));
  a_ret_sum :
  assert property (req_ret_q == $past({2'b00, bf_req_pcredit_ret} + {1'b0, prb_req_pcredit_ret}));
  a_pcredit_no_underflow :
  assert property ({1'b0, req_outstanding_q} + {1'b0, req_reserve} >= {4'd0, req_ret_q});

  // A pool written below the credits out holds intake until enough return,
  // so the limit is checked once the outstanding count is back under it.
  wire [11:0] chk_pool_eff = ({1'b0, csr_probe_pool} < POOL_MIN) ? POOL_MIN : {1'b0, csr_probe_pool};
  logic chk_pool_over_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_pool_over_q <= 1'b0;
    else if (!$stable(csr_probe_pool)) chk_pool_over_q <= 1'b1;
    else if (req_outstanding_q <= chk_pool_eff) chk_pool_over_q <= 1'b0;
  end

  a_pcredit_limit :
  assert property ($stable(
      csr_probe_pool
  ) && $past(
      $stable(csr_probe_pool)
  ) && !chk_pool_over_q |-> req_outstanding_q <= chk_pool_eff);

  // Nothing refuses on probe-work credits while the pool still holds its
  // reset value and no credit is out, the first cycles after reset included.
  logic chk_pool_moved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_pool_moved_q <= 1'b0;
    else if (csr_probe_pool != POOL_RESET) chk_pool_moved_q <= 1'b1;
  end

  a_pcredit_from_reset :
  assert property (!chk_pool_moved_q && req_outstanding_q == 12'd0 |-> req_credit_ok_q);

  // held cycles are spaced by the write share, counted here on their own
  logic [8:0] chk_since_q;
  wire  [8:0] chk_share = (csr_write_share < 8'd2) ? 9'd2 : {1'b0, csr_write_share};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_since_q <= 9'd511;
    else if (req_held) chk_since_q <= 9'd1;
    else if (chk_since_q != 9'd511) chk_since_q <= chk_since_q + 9'd1;
  end

  a_hold_spacing :
  assert property (req_held |-> chk_since_q >= chk_share);
  a_hold_needs_request :
  assert property (req_held |-> idx_req_hold_req);
  a_hold_stat :
  assert property (req_held |=> req_stat_hold);

  // slots in sequence
  a_slot_step :
  assert property (req_accept |=> req_slot_q == $past(req_slot_q) + 7'd1);
  a_slot_still :
  assert property (!req_accept |=> $stable(req_slot_q));
  a_alloc_next :
  assert property (req_accept |=> req_rob_alloc_valid && req_rob_alloc_slot == $past(req_slot_q));
  a_alloc_only :
  assert property (req_rob_alloc_valid |-> $past(req_accept));
  a_index_read :
  assert property (req_idx_rd_valid == req_rob_alloc_valid);
  a_descriptor :
  assert property (req_rob_alloc_valid |-> ##RD_LAT req_bf_valid && req_bf_slot == $past(
      req_rob_alloc_slot, RD_LAT
  ));
  a_no_extra_descriptor :
  assert property (req_bf_valid |-> $past(req_rob_alloc_valid, RD_LAT));

  c_held :
  cover property (req_held);
  // exact credit balances
  logic [12:0] work_taken_q;
  logic [ 8:0] slots_taken_q;
  int          qcredits_held;
  int          ecredits_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_taken_q  <= '0;
      slots_taken_q <= '0;
      qcredits_held <= 0;
      ecredits_held <= 0;
    end else begin
      work_taken_q  <= work_taken_q + 13'(req_reserve) - 13'(bf_req_pcredit_ret) - 13'(prb_req_pcredit_ret);
      slots_taken_q <= slots_taken_q + 9'(req_accept) - 9'(rob_req_free_valid);
      qcredits_held <= qcredits_held + int'(req_qtake) - int'(bf_req_qcredit_ret);
      ecredits_held <= ecredits_held + int'(req_etake) - int'(bf_req_ecredit_ret);
    end
  end

  a_hold_granted :
  assert property (idx_req_hold_req && chk_since_q >= chk_share |-> req_held);
  a_work_exact :
  assert property (13'(req_outstanding_q) == work_taken_q + 13'(req_ret_q));
  a_slots_exact :
  assert property (9'(req_inflight_q) == slots_taken_q);
  // the free count and the credits held by jl_bf add up to the pool, and
  // jl_bf never returns more than it holds
  a_qcredit_exact :
  assert property (int'(req_qfree_q) + qcredits_held == QCREDITS);
  a_ecredit_exact :
  assert property (int'(req_efree_q) + ecredits_held == ECREDITS);
  a_qcredit_returned :
  assert property (qcredits_held >= 0);
  a_ecredit_returned :
  assert property (ecredits_held >= 0);

  c_full :
  cover property (s_lkp_tvalid && req_inflight_q == SLOTS);


  // Same-lookup bits: set exactly where the prefix and family repeat the
  // previous acceptance and no engine write request was up from that
  // acceptance to this one.
  typedef struct {
    logic        family;
    logic [63:0] prefix;
    logic        quiet;
  } same_rec_t;
  same_rec_t        same_q            [$];
  longint           cycle_count;
  longint           last_write_cycle;
  longint           last_accept_cycle;
  logic             last_family;
  logic      [63:0] last_prefix;
  logic             have_last;
  logic             same_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_q.delete();
      cycle_count <= 0;
      last_write_cycle <= 0;
      last_accept_cycle <= 0;
      have_last <= 1'b0;
      same_ok <= 1'b1;
    end else begin
      automatic
      logic
      writing = upd_idx_op_req || upd_bf_wr_req || upd_bf_init_req ||
          (upd_prb_req && upd_prb_write) || upd_prb_init_req;
      automatic longint last_w = writing ? cycle_count : last_write_cycle;
      automatic logic ok = 1'b1;
      cycle_count <= cycle_count + 1;
      last_write_cycle <= last_w;
      if (req_bf_valid && same_q.size() != 0) begin
        automatic same_rec_t r = same_q.pop_front();
        for (int i = 0; i < 48; i++) begin
          automatic logic [63:0] top = ~(64'hFFFF_FFFF_FFFF_FFFF >> (17 + i));
          automatic logic expect_same = r.quiet && ((r.prefix ^ last_prefix) & top) == 0 &&
              r.family == last_family;
          if (req_bf_same[i] != expect_same) ok = 1'b0;
        end
        last_prefix <= r.prefix;
        last_family <= r.family;
      end
      same_ok <= ok;
      if (req_accept) begin
        automatic same_rec_t n;
        n.family = s_lkp_tdata[144];
        n.prefix = n.family ? s_lkp_tdata[127:64] : {s_lkp_tdata[31:0], 32'd0};
        n.quiet  = have_last && (last_w < last_accept_cycle);
        same_q.push_back(n);
        last_accept_cycle <= cycle_count;
        have_last <= 1'b1;
      end
    end
  end

  a_same_rule :
  assert property (same_ok)
  else $error("same-lookup bits differ from the rule: family, prefix and no write request since the last acceptance");

  c_same :
  cover property (req_bf_valid && req_bf_same != 48'd0);

endmodule

bind jl_req jl_req_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_lkp_tvalid       (s_lkp_tvalid),
    .s_lkp_tready       (s_lkp_tready),
    .csr_lkp_enable     (csr_lkp_enable),
    .csr_write_share    (csr_write_share),
    .csr_probe_pool     (csr_probe_pool),
    .csr_lkp_limit      (csr_lkp_limit),
    .idx_req_hold_req   (idx_req_hold_req),
    .rob_req_free_valid (rob_req_free_valid),
    .bf_req_pcredit_ret (bf_req_pcredit_ret),
    .bf_req_qcredit_ret (bf_req_qcredit_ret),
    .bf_req_ecredit_ret (bf_req_ecredit_ret),
    .prb_req_pcredit_ret(prb_req_pcredit_ret),
    .req_accept         (req_accept),
    .req_held           (req_held),
    .req_inflight_q     (req_inflight_q),
    .req_qfree_q        (req_qfree_q),
    .req_qtake          (req_qtake),
    .req_efree_q        (req_efree_q),
    .req_etake          (req_etake),
    .req_outstanding_q  (req_outstanding_q),
    .req_ret_q          (req_ret_q),
    .req_credit_ok_q    (req_credit_ok_q),
    .req_reserve        (req_reserve),
    .req_slot_q         (req_slot_q),
    .req_rob_alloc_valid(req_rob_alloc_valid),
    .req_rob_alloc_slot (req_rob_alloc_slot),
    .req_idx_rd_valid   (req_idx_rd_valid),
    .req_bf_valid       (req_bf_valid),
    .req_bf_slot        (req_bf_slot),
    .req_stat_hold      (req_stat_hold),
    .s_lkp_tdata        (s_lkp_tdata),
    .upd_idx_op_req     (upd_idx_op_req),
    .upd_bf_wr_req      (upd_bf_wr_req),
    .upd_bf_init_req    (upd_bf_init_req),
    .upd_prb_req        (upd_prb_req),
    .upd_prb_write      (upd_prb_write),
    .upd_prb_init_req   (upd_prb_init_req),
    .req_bf_same        (req_bf_same)
);

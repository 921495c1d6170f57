// Formal harness for jl_req
module jl_req_formal (
    input logic clk,
    input logic rst_n,

    input logic         lkp_valid,
    input logic [159:0] lkp_data,

    input logic        lkp_enable,
    input logic [ 7:0] write_share,
    input logic [10:0] probe_pool,
    input logic [ 7:0] lkp_limit,

    input logic       rob_free,
    input logic [6:0] bf_ret,
    input logic [7:0] prb_ret,
    input logic [8:0] bf_qret,
    input logic [3:0] bf_eret,
    input logic       hold_req
);

  localparam [11:0] POOL_MIN = 12'd48;
  localparam [10:0] POOL_RESET = 11'd512;
  localparam [10:0] QCREDITS = 11'd512;
  localparam [6:0] ECREDITS = 7'd64;
  localparam int FAM_BIT = 144;

  logic        lkp_ready;
  logic        alloc_valid;
  logic [ 6:0] alloc_slot;
  logic [15:0] alloc_tag;
  logic        alloc_family;
  logic        idx_valid;
  logic        idx_family;
  logic [15:0] idx_top16;
  logic        bf_valid;
  logic [ 6:0] bf_slot;
  logic        bf_family;
  logic [63:0] bf_prefix;
  logic [4:0]  stat;

  // The seed only feeds the hash network, which no property here reads.
  jl_req dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_lkp_tvalid         (lkp_valid),
      .s_lkp_tready         (lkp_ready),
      .s_lkp_tdata          (lkp_data),
      .csr_lkp_enable       (lkp_enable),
      .csr_seed             ('0),
      .csr_write_share      (write_share),
      .csr_probe_pool       (probe_pool),
      .csr_lkp_limit        (lkp_limit),
      .req_rob_alloc_valid  (alloc_valid),
      .req_rob_alloc_slot   (alloc_slot),
      .req_rob_alloc_tag    (alloc_tag),
      .req_rob_alloc_family (alloc_family),
      .rob_req_free_valid   (rob_free),
      .bf_req_pcredit_ret   (bf_ret),
      .prb_req_pcredit_ret  (prb_ret),
      .bf_req_qcredit_ret   (bf_qret),
      .bf_req_ecredit_ret   (bf_eret),
      .req_idx_rd_valid     (idx_valid),
      .req_idx_rd_family    (idx_family),
      .req_idx_rd_top16     (idx_top16),
      .idx_req_hold_req     (hold_req),
      .upd_idx_op_req       (1'b0),
      .upd_bf_wr_req        (1'b0),
      .upd_bf_init_req      (1'b0),
      .upd_prb_req          (1'b0),
      .upd_prb_write        (1'b0),
      .upd_prb_init_req     (1'b0),
      .req_bf_valid         (bf_valid),
      .req_bf_slot          (bf_slot),
      .req_bf_family        (bf_family),
      .req_bf_prefix        (bf_prefix),
      .req_bf_hash          (),
      .req_bf_same          (),
      .req_stat_accept      (stat[0]),
      .req_stat_hold        (stat[1]),
      .req_stat_stall_slot  (stat[2]),
      .req_stat_stall_credit(stat[3]),
      .req_stat_stall_buf   (stat[4])
  );

  wire        accept = lkp_valid && lkp_ready;
  wire        family = lkp_data[FAM_BIT];
  wire [11:0] reserve = !accept ? 12'd0 : (family ? 12'd48 : 12'd16);
  wire [10:0] qreserve = !accept ? 11'd0 : (family ? 11'd48 : 11'd16);
  wire [ 6:0] ereserve = !accept ? 7'd0 : (family ? 7'd3 : 7'd1);
  wire [11:0] pool_eff = ({1'b0, probe_pool} < POOL_MIN) ? POOL_MIN : {1'b0, probe_pool};
  wire [ 8:0] share = (write_share < 8'd2) ? 9'd2 : {1'b0, write_share};
  wire [ 8:0] returned = 9'(bf_ret) + 9'(prb_ret);

  // reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // what has been taken and not yet given back
  logic [ 8:0] slots_taken_q;
  logic [10:0] qcredits_taken_q;
  logic [ 6:0] ecredits_taken_q;
  logic [12:0] work_taken_q;
  logic [10:0] pool_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_taken_q <= '0;
      qcredits_taken_q <= '0;
      ecredits_taken_q <= '0;
      work_taken_q  <= '0;
    end else begin
      slots_taken_q <= slots_taken_q + 9'(accept) - 9'(rob_free);
      qcredits_taken_q <= qcredits_taken_q + qreserve - 11'(bf_qret);
      ecredits_taken_q <= ecredits_taken_q + ereserve - 7'(bf_eret);
      work_taken_q  <= work_taken_q + 13'(reserve) - 13'(returned);
    end
  end

  logic run_q;

  always @(posedge clk) pool_q <= probe_pool;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // Input contract. A credit comes back only after it was taken, and the
  // pool is 512 through reset and its first cycle after, as the register
  // file leaves reset with jl_req. Later it changes only while intake is off
  // and nothing is in flight. The lookup limit arrives clamped to 8 to 128
  // and may change in any cycle.
  always @(*) begin
    assume (lkp_limit >= 8'd8 && lkp_limit <= 8'd128);
    if (!run_q) assume (probe_pool == POOL_RESET);
    if (!rst_n) begin
      assume (!rob_free && bf_ret == '0 && prb_ret == '0 && bf_qret == '0 && bf_eret == '0);
    end
    if (rob_free) assume (slots_taken_q != '0);
    assume (11'(bf_qret) <= qcredits_taken_q);
    assume (7'(bf_eret) <= ecredits_taken_q);
    assume (13'(returned) <= work_taken_q);
    if (started_q && probe_pool != pool_q) begin
      assume (!lkp_enable && work_taken_q == '0 && dut.req_ret_q == '0);
    end
  end

  // the limit at 8 with ten or more lookups in flight, seen once
  logic limit_lowered_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) limit_lowered_q <= 1'b0;
    else if (lkp_limit == 8'd8 && slots_taken_q >= 9'd10) limit_lowered_q <= 1'b1;
  end

  // the pool has left its reset value
  logic pool_moved_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pool_moved_q <= 1'b0;
    else if (probe_pool != POOL_RESET) pool_moved_q <= 1'b1;
  end

  // cycles since the last held cycle, saturating
  logic [8:0] since_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_q <= 9'd511;
    else if (dut.req_held) since_q <= 9'd1;
    else if (since_q != 9'd511) since_q <= since_q + 9'd1;
  end

  // acceptance order and pipeline position
  logic [6:0] accept_count_q;
  logic [6:0] alloc_next_q;
  logic [3:0] accept_line_q;
  logic [6:0] slot_line_q[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_count_q <= '0;
      alloc_next_q   <= '0;
      accept_line_q  <= '0;
      for (int s = 0; s < 4; s++) slot_line_q[s] <= '0;
    end else begin
      accept_count_q <= accept_count_q + 7'(accept);
      alloc_next_q   <= alloc_next_q + 7'(alloc_valid);
      accept_line_q  <= {accept_line_q[2:0], accept};
      slot_line_q[0] <= accept_count_q;
      for (int s = 1; s < 4; s++) slot_line_q[s] <= slot_line_q[s-1];
    end
  end

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      a_disabled : assert (lkp_enable || !lkp_ready);
      a_slots_exact : assert (9'(dut.req_inflight_q) == slots_taken_q);
      a_slots_limit : assert (slots_taken_q <= 9'd128);
      a_slots_full : assert (slots_taken_q != 9'd128 || !lkp_ready);
      a_slots_at_limit : assert (slots_taken_q < 9'(lkp_limit) || !lkp_ready);
      a_qcredit_exact : assert (12'(dut.req_qfree_q) + 12'(qcredits_taken_q) == 12'(QCREDITS));
      a_qcredit_limit : assert (qcredits_taken_q <= QCREDITS);
      a_qcredit_short : assert (dut.req_qfree_q >= 10'd48 || !lkp_ready);
      a_ecredit_exact : assert (8'(dut.req_efree_q) + 8'(ecredits_taken_q) == 8'(ECREDITS));
      a_ecredit_limit : assert (ecredits_taken_q <= ECREDITS);
      a_ecredit_short : assert (dut.req_efree_q >= 7'd3 || !lkp_ready);
      a_filter_admit : assert (!(lkp_enable && dut.req_qfree_q >= 10'd48 && dut.req_efree_q >= 7'd3 &&
          slots_taken_q < 9'(lkp_limit) && dut.req_credit_ok_q && !dut.req_held) || lkp_ready);
      a_work_exact : assert (13'(dut.req_outstanding_q) == work_taken_q + 13'(dut.req_ret_q));
      a_work_no_underflow : assert (dut.req_outstanding_q >= 12'(dut.req_ret_q));
      a_work_limit : assert (dut.req_outstanding_q <= pool_eff);
      a_work_from_reset : assert (pool_moved_q || dut.req_outstanding_q != '0 || dut.req_credit_ok_q);
      a_hold_spacing : assert (!dut.req_held || since_q >= share);
      a_hold_refuses : assert (!dut.req_held || !lkp_ready);
      a_hold_granted : assert (!(hold_req && since_q >= share) || dut.req_held);
      a_alloc_follows : assert (alloc_valid == accept_line_q[0]);
      a_alloc_slot : assert (!alloc_valid || alloc_slot == alloc_next_q);
      a_alloc_count : assert (!alloc_valid || alloc_slot == 7'(accept_count_q - 7'd1));
      a_index_read : assert (idx_valid == alloc_valid);
      a_descriptor : assert (bf_valid == accept_line_q[3]);
      a_descriptor_slot : assert (!bf_valid || bf_slot == slot_line_q[3]);
    end
  end

  // Induction helpers for the registers behind the checked outputs.
  always @(*) begin
    if (rst_n && started_q) begin
      h_since : assert (dut.req_since_q == ((since_q > 9'd255) ? 8'd255 : since_q[7:0]));
      h_slot : assert (dut.req_slot_q == accept_count_q);
      h_valid_line : assert ({dut.req_valid_s4, dut.req_valid_s3, dut.req_valid_s2, dut.req_valid_s1} == accept_line_q);
      h_slot_s1 : assert (!dut.req_valid_s1 || dut.req_slot_s1 == slot_line_q[0]);
      h_slot_s2 : assert (!dut.req_valid_s2 || dut.req_slot_s2 == slot_line_q[1]);
      h_slot_s3 : assert (!dut.req_valid_s3 || dut.req_slot_s3 == slot_line_q[2]);
      h_alloc_next : assert (alloc_next_q == 7'(accept_count_q - 7'(accept_line_q[0])));
      h_ret : assert (dut.req_ret_q <= 9'd382);
      h_limit : assert (!run_q || dut.req_limit_q == (({1'b0, pool_q} < POOL_MIN) ? 12'd0 : {1'b0, pool_q} - POOL_MIN));
      h_credit_ok : assert (!dut.req_credit_ok_q || dut.req_outstanding_q <= dut.req_limit_q + 12'(dut.req_ret_q));
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_held : cover (dut.req_held && lkp_valid && lkp_enable);
      c_held_twice : cover (dut.req_held && since_q == share && write_share == 8'd3);
      c_work_full : cover (work_taken_q != 13'd0 && lkp_valid && lkp_enable && !lkp_ready && slots_taken_q < 9'(lkp_limit) && dut.req_qfree_q >= 10'd48 && dut.req_efree_q >= 7'd3 && !hold_req);
      c_at_limit : cover (lkp_valid && lkp_enable && slots_taken_q == 9'(lkp_limit) && lkp_limit == 8'd9);
      c_below_count : cover (lkp_valid && lkp_enable && slots_taken_q > 9'(lkp_limit) + 9'd1);
      c_accept_after_lower : cover (accept && limit_lowered_q && lkp_limit == 8'd8);
      c_qcredit_short : cover (lkp_valid && lkp_enable && dut.req_qfree_q < 10'd48);
      c_ecredit_short : cover (lkp_valid && lkp_enable && dut.req_efree_q < 7'd3 && dut.req_qfree_q >= 10'd48);
      c_work_at_pool : cover (dut.req_outstanding_q == pool_eff && probe_pool == 11'd100);
      c_accept_after_return : cover (accept && family && work_taken_q > 13'd40);
    end
  end

endmodule

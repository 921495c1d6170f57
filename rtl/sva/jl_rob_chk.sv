// Assertions for the reorder buffer
module jl_rob_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         req_rob_alloc_valid,
    input wire [  6:0] req_rob_alloc_slot,
    input wire [ 15:0] req_rob_alloc_tag,
    input wire         req_rob_alloc_family,
    input wire         bf_rob0_valid,
    input wire [  6:0] bf_rob0_slot,
    input wire [  1:0] bf_rob0_kind,
    input wire         bf_rob1_valid,
    input wire [  6:0] bf_rob1_slot,
    input wire [  1:0] bf_rob1_kind,
    input wire         prb_rob0_valid,
    input wire [  6:0] prb_rob0_slot,
    input wire [  1:0] prb_rob0_kind,
    input wire         prb_rob1_valid,
    input wire [  6:0] prb_rob1_slot,
    input wire [  1:0] prb_rob1_kind,
    input wire         m_rsp_tvalid,
    input wire         m_rsp_tready,
    input wire [ 47:0] m_rsp_tdata,
    input wire         rob_req_free_valid,
    input wire [  6:0] rob_prb_head,
    input wire [127:0] rob_upd_pending,
    input wire         rob_stat_rsp,
    input wire [127:0] rob_alloc_q,
    input wire [127:0] rob_pending_q,
    input wire [127:0] rob_head_onehot_q,
    input wire         rob_take,
    input wire         rob_head_arrive
);

  localparam [1:0] KIND_ERROR = 2'd2;

  logic [6:0] alloc_next_q;
  logic [8:0] rsp_owed_q;

  // expected allocation order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_next_q <= '0;
    end else if (req_rob_alloc_valid) begin
      alloc_next_q <= req_rob_alloc_slot + 7'd1;
    end
  end

  // accepted responses not yet returned as credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_owed_q <= '0;
    end else begin
      rsp_owed_q <= rsp_owed_q + 9'(m_rsp_tvalid && m_rsp_tready) - 9'(rob_req_free_valid);
    end
  end

  // allocation
  a_alloc_order :
  assert property (@(posedge clk) disable iff (!rst_n) req_rob_alloc_valid |-> req_rob_alloc_slot == alloc_next_q);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_rob_alloc_valid |-> !rob_alloc_q[req_rob_alloc_slot]);

  // results
  a_bf0_target :
  assert property (@(posedge clk) disable iff (!rst_n) bf_rob0_valid |-> rob_pending_q[bf_rob0_slot]);
  a_bf1_target :
  assert property (@(posedge clk) disable iff (!rst_n) bf_rob1_valid |-> rob_pending_q[bf_rob1_slot]);
  a_prb0_target :
  assert property (@(posedge clk) disable iff (!rst_n) prb_rob0_valid |-> rob_pending_q[prb_rob0_slot]);
  a_prb1_target :
  assert property (@(posedge clk) disable iff (!rst_n) prb_rob1_valid |-> rob_pending_q[prb_rob1_slot]);
  a_bf0_prb0_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_rob0_valid && prb_rob0_valid |-> bf_rob0_slot != prb_rob0_slot);
  a_bf0_prb1_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_rob0_valid && prb_rob1_valid |-> bf_rob0_slot != prb_rob1_slot);
  a_bf1_prb0_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_rob1_valid && prb_rob0_valid |-> bf_rob1_slot != prb_rob0_slot);
  a_bf1_prb1_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      bf_rob1_valid && prb_rob1_valid |-> bf_rob1_slot != prb_rob1_slot);
  a_prb_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      prb_rob0_valid && prb_rob1_valid |-> prb_rob0_slot != prb_rob1_slot);
  a_bf0_kind :
  assert property (@(posedge clk) disable iff (!rst_n) bf_rob0_valid |-> bf_rob0_kind <= KIND_ERROR);
  a_bf1_kind :
  assert property (@(posedge clk) disable iff (!rst_n) bf_rob1_valid |-> bf_rob1_kind <= KIND_ERROR);

  // A filter result on the port of the wrong parity would never be stored.
  a_bf0_even :
  assert property (@(posedge clk) disable iff (!rst_n) bf_rob0_valid |-> !bf_rob0_slot[0]);
  a_bf1_odd :
  assert property (@(posedge clk) disable iff (!rst_n) bf_rob1_valid |-> bf_rob1_slot[0]);
  a_prb0_kind :
  assert property (@(posedge clk) disable iff (!rst_n) prb_rob0_valid |-> prb_rob0_kind <= KIND_ERROR);
  a_prb1_kind :
  assert property (@(posedge clk) disable iff (!rst_n) prb_rob1_valid |-> prb_rob1_kind <= KIND_ERROR);

  // slot state
  a_pending_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (rob_pending_q & ~rob_alloc_q) == '0);
  a_pending_port :
  assert property (@(posedge clk) disable iff (!rst_n) rob_upd_pending == rob_pending_q);
  a_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) rob_head_onehot_q == (128'd1 << rob_prb_head));

  // release
  a_release_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_take |-> rob_alloc_q[rob_prb_head] && (!rob_pending_q[rob_prb_head] ||
      (bf_rob0_valid && bf_rob0_slot == rob_prb_head) ||
      (bf_rob1_valid && bf_rob1_slot == rob_prb_head) ||
      (prb_rob0_valid && prb_rob0_slot == rob_prb_head) ||
      (prb_rob1_valid && prb_rob1_slot == rob_prb_head)));

  // response stream
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_tvalid && !m_rsp_tready |=> m_rsp_tvalid && $stable(
      m_rsp_tdata
  ));
  a_rsp_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_tvalid |-> !m_rsp_tdata[47]);
  a_rsp_one_case :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_tvalid |-> (m_rsp_tdata[45:43] == 3'b001) || (m_rsp_tdata[45:43] == 3'b010) ||
      (m_rsp_tdata[45:43] == 3'b110));
  a_rsp_default_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_tvalid && !m_rsp_tdata[43] |-> m_rsp_tdata[42:36] == '0);

  // a head result that finds the output empty leaves in the next cycle
  a_head_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) rob_head_arrive && !m_rsp_tvalid |=> m_rsp_tvalid);

  // credits
  a_free_per_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) rob_req_free_valid |-> rsp_owed_q != '0);
  a_free_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_tvalid && m_rsp_tready |=> rob_req_free_valid);
  a_stat_per_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) rob_stat_rsp == rob_req_free_valid);

  // release order against a model of the allocations
  logic [ 6:0] accept_slot_q;
  logic [ 7:0] out_count_q;
  logic [15:0] tag_model_q                                                          [128];
  logic        family_model_q                                                       [128];
  wire         rsp_fire = m_rsp_tvalid && m_rsp_tready;
  wire         oldest_filled = (out_count_q != '0) && !rob_pending_q[accept_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_slot_q <= '0;
      out_count_q   <= '0;
    end else begin
      accept_slot_q <= accept_slot_q + 7'(rsp_fire);
      out_count_q   <= out_count_q + 8'(req_rob_alloc_valid) - 8'(rsp_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (req_rob_alloc_valid) begin
      tag_model_q[req_rob_alloc_slot]    <= req_rob_alloc_tag;
      family_model_q[req_rob_alloc_slot] <= req_rob_alloc_family;
    end
  end

  a_out_limit :
  assert property (@(posedge clk) disable iff (!rst_n) out_count_q <= 8'd128);
  a_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_tvalid |-> oldest_filled);
  a_rsp_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_tvalid |-> m_rsp_tdata[15:0] == tag_model_q[accept_slot_q]
                       && m_rsp_tdata[46] == family_model_q[accept_slot_q]);
  a_head_near :
  assert property (@(posedge clk) disable iff (!rst_n) (rob_prb_head - accept_slot_q) <= 7'd2);
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      oldest_filled && m_rsp_tready && !rsp_fire ##1 m_rsp_tready |-> rsp_fire);

endmodule

bind jl_rob jl_rob_chk u_rob_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .req_rob_alloc_valid (req_rob_alloc_valid),
    .req_rob_alloc_slot  (req_rob_alloc_slot),
    .req_rob_alloc_tag   (req_rob_alloc_tag),
    .req_rob_alloc_family(req_rob_alloc_family),
    .bf_rob0_valid       (bf_rob0_valid),
    .bf_rob0_slot        (bf_rob0_slot),
    .bf_rob0_kind        (bf_rob0_kind),
    .bf_rob1_valid       (bf_rob1_valid),
    .bf_rob1_slot        (bf_rob1_slot),
    .bf_rob1_kind        (bf_rob1_kind),
    .prb_rob0_valid      (prb_rob0_valid),
    .prb_rob0_slot       (prb_rob0_slot),
    .prb_rob0_kind       (prb_rob0_kind),
    .prb_rob1_valid      (prb_rob1_valid),
    .prb_rob1_slot       (prb_rob1_slot),
    .prb_rob1_kind       (prb_rob1_kind),
    .m_rsp_tvalid        (m_rsp_tvalid),
    .m_rsp_tready        (m_rsp_tready),
    .m_rsp_tdata         (m_rsp_tdata),
    .rob_req_free_valid  (rob_req_free_valid),
    .rob_prb_head        (rob_prb_head),
    .rob_upd_pending     (rob_upd_pending),
    .rob_stat_rsp        (rob_stat_rsp),
    .rob_alloc_q         (rob_alloc_q),
    .rob_pending_q       (rob_pending_q),
    .rob_head_onehot_q   (rob_head_onehot_q),
    .rob_take            (rob_take),
    .rob_head_arrive     (rob_head_arrive)
);

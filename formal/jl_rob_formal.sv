// Formal harness for jl_rob
module jl_rob_formal (
    input logic clk,
    input logic rst_n,

    input logic        alloc_valid,
    input logic [15:0] alloc_tag,
    input logic        alloc_family,

    input logic        bf0_valid,
    input logic [ 6:0] bf0_slot,
    input logic [ 1:0] bf0_kind,
    input logic [19:0] bf0_nh,
    input logic [ 6:0] bf0_len,
    input logic        bf1_valid,
    input logic [ 6:0] bf1_slot,
    input logic [ 1:0] bf1_kind,
    input logic [19:0] bf1_nh,
    input logic [ 6:0] bf1_len,
    input logic        prb0_valid,
    input logic [ 6:0] prb0_slot,
    input logic [ 1:0] prb0_kind,
    input logic [19:0] prb0_nh,
    input logic [ 6:0] prb0_len,
    input logic        prb1_valid,
    input logic [ 6:0] prb1_slot,
    input logic [ 1:0] prb1_kind,
    input logic [19:0] prb1_nh,
    input logic [ 6:0] prb1_len,

    input logic [19:0] default_nh_v4,
    input logic [19:0] default_nh_v6,
    input logic        rsp_ready,
    input logic        pick
);

  localparam int SLOTS = 128;

  logic         rsp_valid;
  logic [ 47:0] rsp_data;
  logic         free_valid;
  logic [  6:0] prb_head;
  logic [127:0] upd_pending;
  logic         stat_rsp;
  logic [  1:0] stat_kind;
  logic         stat_long;

  logic [  6:0] next_slot_q;

  jl_rob dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .req_rob_alloc_valid (alloc_valid),
      .req_rob_alloc_slot  (next_slot_q),
      .req_rob_alloc_tag   (alloc_tag),
      .req_rob_alloc_family(alloc_family),
      .bf_rob0_valid       (bf0_valid),
      .bf_rob0_slot        (bf0_slot),
      .bf_rob0_kind        (bf0_kind),
      .bf_rob0_nh          (bf0_nh),
      .bf_rob0_len         (bf0_len),
      .bf_rob1_valid       (bf1_valid),
      .bf_rob1_slot        (bf1_slot),
      .bf_rob1_kind        (bf1_kind),
      .bf_rob1_nh          (bf1_nh),
      .bf_rob1_len         (bf1_len),
      .prb_rob0_valid      (prb0_valid),
      .prb_rob0_slot       (prb0_slot),
      .prb_rob0_kind       (prb0_kind),
      .prb_rob0_nh         (prb0_nh),
      .prb_rob0_len        (prb0_len),
      .prb_rob1_valid      (prb1_valid),
      .prb_rob1_slot       (prb1_slot),
      .prb_rob1_kind       (prb1_kind),
      .prb_rob1_nh         (prb1_nh),
      .prb_rob1_len        (prb1_len),
      .csr_default_nh_v4   (default_nh_v4),
      .csr_default_nh_v6   (default_nh_v6),
      .m_rsp_tvalid        (rsp_valid),
      .m_rsp_tready        (rsp_ready),
      .m_rsp_tdata         (rsp_data),
      .rob_req_free_valid  (free_valid),
      .rob_prb_head        (prb_head),
      .rob_upd_pending     (upd_pending),
      .rob_stat_rsp        (stat_rsp),
      .rob_stat_kind       (stat_kind),
      .rob_stat_long       (stat_long)
  );

  wire accept = rsp_valid && rsp_ready;

  // reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // slot model: allocation order, outstanding count and unwritten slots
  logic [  6:0] accept_slot_q;
  logic [  7:0] out_count_q;
  logic [127:0] pending_q;
  logic [127:0] write_dec;
  logic [127:0] alloc_dec;

  always @(*) begin
    write_dec = '0;
    if (bf0_valid) write_dec[bf0_slot] = 1'b1;
    if (bf1_valid) write_dec[bf1_slot] = 1'b1;
    if (prb0_valid) write_dec[prb0_slot] = 1'b1;
    if (prb1_valid) write_dec[prb1_slot] = 1'b1;
    alloc_dec = '0;
    if (alloc_valid) alloc_dec[next_slot_q] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q   <= '0;
      accept_slot_q <= '0;
      out_count_q   <= '0;
      pending_q     <= '0;
    end else begin
      next_slot_q   <= next_slot_q + 7'(alloc_valid);
      accept_slot_q <= accept_slot_q + 7'(accept);
      out_count_q   <= out_count_q + 8'(alloc_valid) - 8'(accept);
      pending_q     <= (pending_q | alloc_dec) & ~write_dec;
    end
  end

  // Input contract. Allocation needs a free slot, results only name
  // allocated unwritten slots, the filter ports carry even (bf0) and odd
  // (bf1) slots, and no two ports name one slot together. The default next
  // hops are held constant because the skid buffer keeps the value sampled
  // when the response was formed.
  logic [19:0] default_v4_q;
  logic [19:0] default_v6_q;

  always @(posedge clk) begin
    default_v4_q <= default_nh_v4;
    default_v6_q <= default_nh_v6;
  end

  always @(*) begin
    if (!rst_n) begin
      assume (!alloc_valid && !bf0_valid && !bf1_valid && !prb0_valid && !prb1_valid);
    end
    if (started_q) begin
      assume (default_nh_v4 == default_v4_q);
      assume (default_nh_v6 == default_v6_q);
    end
    if (alloc_valid) assume (out_count_q < SLOTS);
    if (bf0_valid) assume (pending_q[bf0_slot] && bf0_kind != 2'd3 && !bf0_slot[0]);
    if (bf1_valid) assume (pending_q[bf1_slot] && bf1_kind != 2'd3 && bf1_slot[0]);
    if (prb0_valid) assume (pending_q[prb0_slot] && prb0_kind != 2'd3);
    if (prb1_valid) assume (pending_q[prb1_slot] && prb1_kind != 2'd3);
    if (bf0_valid && prb0_valid) assume (bf0_slot != prb0_slot);
    if (bf0_valid && prb1_valid) assume (bf0_slot != prb1_slot);
    if (bf1_valid && prb0_valid) assume (bf1_slot != prb0_slot);
    if (bf1_valid && prb1_valid) assume (bf1_slot != prb1_slot);
    if (prb0_valid && prb1_valid) assume (prb0_slot != prb1_slot);
  end

  // One allocation, chosen by the free input pick, is followed to its
  // response. Slots are allocated in order and at most 128 are out, so its
  // response is the accepted one whose slot number matches.
  logic        track_q;
  logic [ 6:0] track_slot_q;
  logic [15:0] track_tag_q;
  logic        track_family_q;
  logic        track_filled_q;
  logic [ 1:0] track_kind_q;
  logic [19:0] track_nh_q;
  logic [ 6:0] track_len_q;
  logic        tracked_out_q;

  wire         track_start = alloc_valid && pick && !track_q;
  wire         track_leave = track_q && accept && (accept_slot_q == track_slot_q);
  wire         track_bf0 = track_q && bf0_valid && (bf0_slot == track_slot_q);
  wire         track_bf1 = track_q && bf1_valid && (bf1_slot == track_slot_q);
  wire         track_prb0 = track_q && prb0_valid && (prb0_slot == track_slot_q);
  wire         track_prb1 = track_q && prb1_valid && (prb1_slot == track_slot_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q        <= 1'b0;
      track_slot_q   <= '0;
      track_tag_q    <= '0;
      track_family_q <= 1'b0;
      track_filled_q <= 1'b0;
      track_kind_q   <= '0;
      track_nh_q     <= '0;
      track_len_q    <= '0;
      tracked_out_q  <= 1'b0;
    end else begin
      if (track_start) begin
        track_q        <= 1'b1;
        track_slot_q   <= next_slot_q;
        track_tag_q    <= alloc_tag;
        track_family_q <= alloc_family;
        track_filled_q <= 1'b0;
      end else if (track_leave) begin
        track_q       <= 1'b0;
        tracked_out_q <= 1'b1;
      end
      if (track_bf0) begin
        track_filled_q <= 1'b1;
        track_kind_q   <= bf0_kind;
        track_nh_q     <= bf0_nh;
        track_len_q    <= bf0_len;
      end else if (track_bf1) begin
        track_filled_q <= 1'b1;
        track_kind_q   <= bf1_kind;
        track_nh_q     <= bf1_nh;
        track_len_q    <= bf1_len;
      end else if (track_prb0) begin
        track_filled_q <= 1'b1;
        track_kind_q   <= prb0_kind;
        track_nh_q     <= prb0_nh;
        track_len_q    <= prb0_len;
      end else if (track_prb1) begin
        track_filled_q <= 1'b1;
        track_kind_q   <= prb1_kind;
        track_nh_q     <= prb1_nh;
        track_len_q    <= prb1_len;
      end
    end
  end

  // expected response of the tracked allocation
  wire        track_match = (track_kind_q == 2'd1);
  wire        track_error = (track_kind_q == 2'd2);
  wire [19:0] track_default = track_family_q ? default_nh_v6 : default_nh_v4;
  wire [47:0] track_rsp = {
    1'b0,
    track_family_q,
    track_error,
    !track_match,
    track_match,
    track_match ? track_len_q : 7'd0,
    track_match ? track_nh_q : track_default,
    track_tag_q
  };

  // progress: cycles the oldest outstanding slot has been filled and the
  // sink ready without an accepted response
  wire        oldest_filled = (out_count_q != '0) && !pending_q[accept_slot_q];
  logic [2:0] wait_q;
  logic       accept_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q        <= '0;
      accept_prev_q <= 1'b0;
    end else begin
      wait_q        <= (oldest_filled && rsp_ready && !accept) ? ((wait_q == 3'd7) ? wait_q : wait_q + 3'd1) : '0;
      accept_prev_q <= accept;
    end
  end

  // slots held by the output skid buffer
  wire [1:0] skid_count = 2'(dut.u_out.main_valid_q) + 2'(dut.u_out.spare_valid_q);
  wire [7:0] rob_count = out_count_q - 8'(skid_count);

  // The data proof assumes the control properties, which the control proof
  // shows to hold on every reachable state.
`ifdef ROB_DATA
`define CONTROL assume
`else
`define CONTROL assert
`endif

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      a_out_limit : `CONTROL (out_count_q <= SLOTS);
      a_rsp_owed : `CONTROL (!rsp_valid || oldest_filled);
`ifdef ROB_DATA
      a_tracked_filled : assert (!track_leave || track_filled_q);
      a_tracked_rsp : assert (!track_leave || rsp_data == track_rsp);
`endif
      a_pending : `CONTROL (upd_pending == pending_q);
      a_head_near : `CONTROL (7'(prb_head - accept_slot_q) <= 7'd2);
      a_free_per_rsp : `CONTROL (free_valid == accept_prev_q);
      a_progress : `CONTROL (wait_q <= 3'd1);
    end
  end

  // Induction helpers. The slot state inside the unit is tied to the model
  // so that k-induction does not start from states no reset can reach.
  wire [6:0] track_offset = track_slot_q - accept_slot_q;
  wire [6:0] rob_offset = track_slot_q - dut.rob_head_q;
  wire [127:0] count_mask = rob_count[7] ? '1 : ((128'd1 << rob_count[6:0]) - 128'd1);
  wire [255:0] count_rotate = {count_mask, count_mask} << dut.rob_head_q;
  wire [127:0] expect_alloc = count_rotate[255:128];

  always @(*) begin
    if (rst_n && started_q) begin
      h_next : `CONTROL (next_slot_q == 7'(accept_slot_q + out_count_q));
      h_head : `CONTROL (dut.rob_head_q == 7'(accept_slot_q + skid_count));
      h_onehot : `CONTROL (dut.rob_head_onehot_q == (128'd1 << dut.rob_head_q));
      h_skid_order : `CONTROL (!dut.u_out.spare_valid_q || dut.u_out.main_valid_q);
      h_skid_in_count : `CONTROL (8'(skid_count) <= out_count_q);
      h_alloc : `CONTROL (dut.rob_alloc_q == expect_alloc);
      h_pending_alloc : `CONTROL ((pending_q & ~expect_alloc) == '0);
`ifdef ROB_DATA
      h_track_inside : assert (!track_q || 8'(track_offset) < out_count_q);
      h_track_filled : assert (!track_q || track_filled_q == !pending_q[track_slot_q]);
      h_track_kind : assert (!track_q || !track_filled_q || track_kind_q != 2'd3);
      if (track_q && 8'(rob_offset) < rob_count && !(track_offset < 7'(skid_count))) begin
        h_track_tag : assert (dut.rob_tag_q[track_slot_q] == track_tag_q);
        h_track_family : assert (dut.rob_family_q[track_slot_q] == track_family_q);
        if (track_filled_q) begin
          h_track_kind_store : assert (dut.rob_kind_q[track_slot_q] == track_kind_q);
          h_track_nh_store : assert (!track_match || dut.rob_nh_q[track_slot_q] == track_nh_q);
          h_track_len_store : assert (!track_match || dut.rob_len_q[track_slot_q] == track_len_q);
        end
      end
      if (track_q && track_offset == 7'd0 && skid_count != 2'd0) begin
        h_track_main : assert (dut.u_out.main_data_q == track_rsp);
      end
      if (track_q && track_offset == 7'd1 && skid_count == 2'd2) begin
        h_track_spare : assert (dut.u_out.spare_data_q == track_rsp);
      end
`endif
      if (skid_count != 2'd0) begin
        h_skid_filled : `CONTROL (!pending_q[accept_slot_q]);
      end
      if (skid_count == 2'd2) begin
        h_spare_filled : `CONTROL (!pending_q[7'(accept_slot_q + 7'd1)]);
      end
    end
  end

  // reachability
  wire [6:0] head_next = prb_head + 7'd1;
  wire       filter_pair = bf0_valid && bf1_valid &&
      ((bf0_slot == prb_head && bf1_slot == head_next) || (bf1_slot == prb_head && bf0_slot == head_next));

  always @(*) begin
    if (rst_n && started_q) begin
      c_four_results : cover (bf0_valid && bf1_valid && prb0_valid && prb1_valid);
      c_filter_pair : cover (filter_pair);
      c_track_out : cover (track_leave && track_match);
      c_track_error : cover (track_leave && track_error && tracked_out_q);
      c_out_of_order_fill : cover (track_leave && out_count_q == 8'd3 && !pending_q[7'(accept_slot_q + 7'd2)]);
      c_skid_full : cover (skid_count == 2'd2 && rsp_ready);
      c_oldest_ready : cover (oldest_filled && rsp_ready && out_count_q > 8'd1);
    end
  end

endmodule

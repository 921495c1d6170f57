// Block-level assertions: stream rules, intake gating, lookup order, the
// equation (4) latency bound and the counter memory master
module jl_top_chk (
    input wire clk,
    input wire rst_sync_n,

    input wire         s_lkp_tvalid,
    input wire         s_lkp_tready,
    input wire [159:0] s_lkp_tdata,
    input wire         m_rsp_tvalid,
    input wire         m_rsp_tready,
    input wire [ 47:0] m_rsp_tdata,
    input wire         s_cmd_tvalid,
    input wire         s_cmd_tready,
    input wire [127:0] s_cmd_tdata,
    input wire         m_sts_tvalid,
    input wire         m_sts_tready,
    input wire [ 31:0] m_sts_tdata,

    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [  3:0] m_axi_awid,
    input wire [ 31:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [255:0] m_axi_wdata,
    input wire [ 31:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire [  3:0] m_axi_arid,
    input wire [ 31:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire [  2:0] m_axi_arsize,
    input wire [  1:0] m_axi_arburst,

    input wire        csr_lkp_enable,
    input wire        csr_upd_enable,
    input wire [10:0] csr_probe_pool,
    input wire        upd_csr_init_busy,
    input wire        upd_csr_init_done,

    input wire       req_rob_alloc_valid,
    input wire [6:0] req_rob_alloc_slot,
    input wire       bf_rob0_valid,
    input wire [6:0] bf_rob0_slot,
    input wire       bf_rob1_valid,
    input wire [6:0] bf_rob1_slot,
    input wire       prb_rob0_valid,
    input wire [6:0] prb_rob0_slot,
    input wire       prb_rob1_valid,
    input wire [6:0] prb_rob1_slot
);

  localparam SLOTS = 128;
  localparam LKP_FIFO = 256;
  localparam CMD_FIFO = 64;
  localparam WR_TRACK = 64;
  localparam BOUND = 1024;
  localparam [10:0] BOUND_POOL = 11'd512;
  localparam BEAT_SHIFT = 5;

  wire  lkp_fire = s_lkp_tvalid && s_lkp_tready;
  wire  rsp_fire = m_rsp_tvalid && m_rsp_tready;
  wire  cmd_fire = s_cmd_tvalid && s_cmd_tready;
  wire  sts_fire = m_sts_tvalid && m_sts_tready;
  wire  aw_fire = m_axi_awvalid && m_axi_awready;
  wire  b_fire = m_axi_bvalid && m_axi_bready;
  wire  ar_fire = m_axi_arvalid && m_axi_arready;

  logic lkp_enable_past_q;
  logic upd_enable_past_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      lkp_enable_past_q <= 1'b0;
      upd_enable_past_q <= 1'b0;
    end else begin
      lkp_enable_past_q <= csr_lkp_enable;
      upd_enable_past_q <= csr_upd_enable;
    end
  end

  // streams
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      m_rsp_tvalid && !m_rsp_tready |=> m_rsp_tvalid && $stable(
      m_rsp_tdata
  ));
  a_sts_hold :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      m_sts_tvalid && !m_sts_tready |=> m_sts_tvalid && $stable(
      m_sts_tdata
  ));

  // intake gating, with the one cycle that clearing an enable may take
  a_lkp_gated :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      s_lkp_tready |-> csr_lkp_enable || lkp_enable_past_q);
  a_cmd_gated :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      s_cmd_tready |-> (csr_upd_enable || upd_enable_past_q) && upd_csr_init_done && !upd_csr_init_busy);
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_sync_n |-> !s_lkp_tready && !s_cmd_tready && !m_rsp_tvalid && !m_sts_tvalid &&
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid);

  // lookups: one response each, in acceptance order
  logic [16:0] lkp_fifo_q[LKP_FIFO];
  logic [8:0] lkp_wr_q;
  logic [8:0] lkp_rd_q;
  wire [8:0] lkp_count = lkp_wr_q - lkp_rd_q;
  wire [16:0] lkp_head = lkp_fifo_q[lkp_rd_q[7:0]];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      lkp_wr_q <= '0;
      lkp_rd_q <= '0;
    end else begin
      if (lkp_fire) begin
        lkp_fifo_q[lkp_wr_q[7:0]] <= {s_lkp_tdata[144], s_lkp_tdata[143:128]};
        lkp_wr_q <= lkp_wr_q + 9'd1;
      end
      if (rsp_fire) begin
        lkp_rd_q <= lkp_rd_q + 9'd1;
      end
    end
  end

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_sync_n) rsp_fire |-> lkp_count != '0);
  a_rsp_in_order :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      rsp_fire && lkp_count != '0 |-> {m_rsp_tdata[46], m_rsp_tdata[15:0]} == lkp_head);
  a_lkp_in_flight :
  assert property (@(posedge clk) disable iff (!rst_sync_n) lkp_count <= 9'(SLOTS));

  // commands: one status each, in order, with the opcode echoed
  logic [19:0] cmd_fifo_q[CMD_FIFO];
  logic [6:0] cmd_wr_q;
  logic [6:0] cmd_rd_q;
  wire [6:0] cmd_count = cmd_wr_q - cmd_rd_q;
  wire [19:0] cmd_head = cmd_fifo_q[cmd_rd_q[5:0]];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      cmd_wr_q <= '0;
      cmd_rd_q <= '0;
    end else begin
      if (cmd_fire) begin
        cmd_fifo_q[cmd_wr_q[5:0]] <= {s_cmd_tdata[3:0], s_cmd_tdata[31:16]};
        cmd_wr_q <= cmd_wr_q + 7'd1;
      end
      if (sts_fire) begin
        cmd_rd_q <= cmd_rd_q + 7'd1;
      end
    end
  end

  a_sts_expected :
  assert property (@(posedge clk) disable iff (!rst_sync_n) sts_fire |-> cmd_count != '0);
  a_sts_in_order :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      sts_fire && cmd_count != '0 |-> {m_sts_tdata[23:20], m_sts_tdata[15:0]} == cmd_head);
  a_cmd_tracked :
  assert property (@(posedge clk) disable iff (!rst_sync_n) cmd_count < 7'(CMD_FIFO));

  // equation (4) bound, acceptance to the result entering the reorder buffer
  logic [31:0] cycle_q;
  logic [31:0] stamp_q[SLOTS];
  logic [SLOTS-1:0] open_q;
  logic [SLOTS-1:0] result_hit;

  always_comb begin
    result_hit = '0;
    if (bf_rob0_valid) result_hit[bf_rob0_slot] = 1'b1;
    if (bf_rob1_valid) result_hit[bf_rob1_slot] = 1'b1;
    if (prb_rob0_valid) result_hit[prb_rob0_slot] = 1'b1;
    if (prb_rob1_valid) result_hit[prb_rob1_slot] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      cycle_q <= '0;
      open_q  <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      open_q  <= (open_q & ~result_hit) | (SLOTS'(req_rob_alloc_valid) << req_rob_alloc_slot);
      // the allocation comes a cycle after acceptance
      if (req_rob_alloc_valid) stamp_q[req_rob_alloc_slot] <= cycle_q - 32'd1;
    end
  end

  a_result_open :
  assert property (@(posedge clk) disable iff (!rst_sync_n) (result_hit & ~open_q) == '0);

  for (genvar s = 0; s < SLOTS; s++) begin : g_bound
    a_bound :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        open_q[s] |-> cycle_q - stamp_q[s] <= BOUND);
  end

  // the bound above holds for pools up to 512, which the register never exceeds
  a_bound_pool :
  assert property (@(posedge clk) disable iff (!rst_sync_n) csr_probe_pool <= BOUND_POOL);

  // counter memory master: payload held until accepted
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  // writes from address acceptance to response, as beat ranges
  logic [26:0] wr_first_q[WR_TRACK];
  logic [26:0] wr_last_q[WR_TRACK];
  logic [6:0] wr_head_q;
  logic [6:0] wr_tail_q;
  wire [6:0] wr_count = wr_tail_q - wr_head_q;
  wire [26:0] ar_first = m_axi_araddr[31:BEAT_SHIFT];
  wire [26:0] ar_last = ar_first + 27'(m_axi_arlen);
  logic ar_conflict;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      wr_head_q <= '0;
      wr_tail_q <= '0;
    end else begin
      if (aw_fire) begin
        wr_first_q[wr_tail_q[5:0]] <= m_axi_awaddr[31:BEAT_SHIFT];
        wr_last_q[wr_tail_q[5:0]]  <= m_axi_awaddr[31:BEAT_SHIFT] + 27'(m_axi_awlen);
        wr_tail_q                  <= wr_tail_q + 7'd1;
      end
      if (b_fire && wr_count != '0) begin
        wr_head_q <= wr_head_q + 7'd1;
      end
    end
  end

  always_comb begin
    ar_conflict = 1'b0;
    for (int i = 0; i < WR_TRACK; i++) begin
      if (7'(i) < wr_count) begin
        if (ar_first <= wr_last_q[6'(wr_head_q + 7'(i))] && wr_first_q[6'(wr_head_q + 7'(i))] <= ar_last) begin
          ar_conflict = 1'b1;
        end
      end
    end
  end

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_sync_n) b_fire |-> wr_count != '0);
  a_wr_tracked :
  assert property (@(posedge clk) disable iff (!rst_sync_n) wr_count < 7'(WR_TRACK));
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_sync_n) ar_fire |-> !ar_conflict);

endmodule

bind jl_top jl_top_chk u_top_chk (
    .clk                (clk),
    .rst_sync_n         (rst_sync_n),
    .s_lkp_tvalid       (s_lkp_tvalid),
    .s_lkp_tready       (s_lkp_tready),
    .s_lkp_tdata        (s_lkp_tdata),
    .m_rsp_tvalid       (m_rsp_tvalid),
    .m_rsp_tready       (m_rsp_tready),
    .m_rsp_tdata        (m_rsp_tdata),
    .s_cmd_tvalid       (s_cmd_tvalid),
    .s_cmd_tready       (s_cmd_tready),
    .s_cmd_tdata        (s_cmd_tdata),
    .m_sts_tvalid       (m_sts_tvalid),
    .m_sts_tready       (m_sts_tready),
    .m_sts_tdata        (m_sts_tdata),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .csr_lkp_enable     (csr_lkp_enable),
    .csr_upd_enable     (csr_upd_enable),
    .csr_probe_pool     (csr_probe_pool),
    .upd_csr_init_busy  (upd_csr_init_busy),
    .upd_csr_init_done  (upd_csr_init_done),
    .req_rob_alloc_valid(req_rob_alloc_valid),
    .req_rob_alloc_slot (req_rob_alloc_slot),
    .bf_rob0_valid      (bf_rob0_valid),
    .bf_rob0_slot       (bf_rob0_slot),
    .bf_rob1_valid      (bf_rob1_valid),
    .bf_rob1_slot       (bf_rob1_slot),
    .prb_rob0_valid     (prb_rob0_valid),
    .prb_rob0_slot      (prb_rob0_slot),
    .prb_rob1_valid     (prb_rob1_valid),
    .prb_rob1_slot      (prb_rob1_slot)
);

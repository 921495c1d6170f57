// Assertions for the register file and its AXI4-Lite slave
module jl_csr_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [11:0] s_axil_araddr,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        csr_lkp_enable,
    input wire        csr_init_start,
    input wire [ 7:0] csr_write_share,
    input wire [ 5:0] csr_kick_limit,
    input wire [10:0] csr_probe_pool,
    input wire [ 7:0] csr_lkp_limit,
    input wire [31:0] csr_fcnt_base,
    input wire [31:0] csr_lcnt_base,
    input wire        upd_csr_init_busy,
    input wire        upd_csr_init_done,
    input wire [ 4:0] csr_log_count,
    input wire [ 7:0] csr_err_status_q,
    input wire [ 7:0] csr_err_irq_en_q,
    input wire        irq
);

  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // transfers accepted and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_fire) - 2'(b_fire);
      w_open_q  <= w_open_q + 2'(w_fire) - 2'(b_fire);
      ar_open_q <= ar_open_q + 2'(ar_fire) - 2'(r_fire);
    end
  end

  // manager side
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // subordinate side
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_aw_one :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> aw_open_q == 2'd0);
  a_w_one :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_open_q == 2'd0);
  a_ar_one :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> ar_open_q == 2'd0);
  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open_q == 2'd1 && w_open_q == 2'd1);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open_q == 2'd1);
  a_resp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid |-> s_axil_bresp[0] == 1'b0) and (s_axil_rvalid |-> s_axil_rresp[0] == 1'b0));
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // register file
  a_log_bound :
  assert property (@(posedge clk) disable iff (!rst_n) csr_log_count <= 5'd16);
  a_log_free :
  assert property (@(posedge clk) disable iff (!rst_n) u_log.log_free_q + csr_log_count == 5'd16);
  a_write_share_min :
  assert property (@(posedge clk) disable iff (!rst_n) csr_write_share >= 8'd2);
  a_kick_limit_max :
  assert property (@(posedge clk) disable iff (!rst_n) csr_kick_limit <= 6'd3);
  a_probe_pool_min :
  assert property (@(posedge clk) disable iff (!rst_n) csr_probe_pool >= 11'd48);

  a_probe_pool_max :
  assert property (@(posedge clk) disable iff (!rst_n) csr_probe_pool <= 11'd512);
  a_lkp_limit_min :
  assert property (@(posedge clk) disable iff (!rst_n) csr_lkp_limit >= 8'd8);
  a_lkp_limit_max :
  assert property (@(posedge clk) disable iff (!rst_n) csr_lkp_limit <= 8'd128);
  a_base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) csr_fcnt_base[4:0] == '0 && csr_lcnt_base[7:0] == '0);
  a_init_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_init_start |=> !csr_init_start);
  a_lkp_enable :
  assert property (@(posedge clk) disable iff (!rst_n) csr_lkp_enable |-> upd_csr_init_done && !upd_csr_init_busy);
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      |(csr_err_status_q & csr_err_irq_en_q)
  ));

endmodule

bind jl_csr jl_csr_chk u_csr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .csr_lkp_enable   (csr_lkp_enable),
    .csr_init_start   (csr_init_start),
    .csr_write_share  (csr_write_share),
    .csr_kick_limit   (csr_kick_limit),
    .csr_probe_pool   (csr_probe_pool),
    .csr_lkp_limit    (csr_lkp_limit),
    .csr_fcnt_base    (csr_fcnt_base),
    .csr_lcnt_base    (csr_lcnt_base),
    .upd_csr_init_busy(upd_csr_init_busy),
    .upd_csr_init_done(upd_csr_init_done),
    .csr_log_count    (csr_log_count),
    .csr_err_status_q (csr_err_status_q),
    .csr_err_irq_en_q (csr_err_irq_en_q),
    .irq              (irq)
);

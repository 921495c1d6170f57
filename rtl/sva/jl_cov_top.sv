// Cover points of jl_top: status codes, held walk cycles, reset on busy ports
module jl_cov_top (
    input wire clk,
    input wire rst_n,

    input wire        s_lkp_tvalid,
    input wire        m_rsp_tvalid,
    input wire        s_cmd_tvalid,
    input wire        m_sts_tvalid,
    input wire        m_sts_tready,
    input wire [31:0] m_sts_tdata,
    input wire        s_axil_awvalid,
    input wire        s_axil_wvalid,
    input wire        s_axil_bvalid,
    input wire        s_axil_arvalid,
    input wire        s_axil_rvalid,
    input wire        m_axi_awvalid,
    input wire        m_axi_wvalid,
    input wire        m_axi_bvalid,
    input wire        m_axi_arvalid,
    input wire        m_axi_rvalid,

    input wire idx_req_hold_req,
    input wire req_idx_rd_valid
);

  localparam NPORT = 14;

  // status codes OK to ECC_ERROR
  genvar code;
  generate
    for (code = 0; code < 7; code = code + 1) begin : g_status
      c_status :
      cover property (@(posedge clk) disable iff (!rst_n)
          m_sts_tvalid && m_sts_tready && m_sts_tdata[19:16] == code);
    end
  endgenerate

  // a walk that waited long enough to take a held cycle from the lookups
  c_walk_held :
  cover property (@(posedge clk) disable iff (!rst_n) idx_req_hold_req && !req_idx_rd_valid);

  // Reset falls between clock edges, so a port counts as busy when its
  // valid was high at the last edge before the reset was seen.
  wire [NPORT-1:0] busy = {
    m_axi_rvalid,
    m_axi_arvalid,
    m_axi_bvalid,
    m_axi_wvalid,
    m_axi_awvalid,
    s_axil_rvalid,
    s_axil_arvalid,
    s_axil_bvalid,
    s_axil_wvalid,
    s_axil_awvalid,
    m_sts_tvalid,
    s_cmd_tvalid,
    m_rsp_tvalid,
    s_lkp_tvalid
  };
  reg [NPORT-1:0] busy_q;
  reg             rst_n_q;

  always @(posedge clk) begin
    busy_q  <= busy;
    rst_n_q <= rst_n;
  end

  genvar port;
  generate
    for (port = 0; port < NPORT; port = port + 1) begin : g_reset_busy
      c_reset_busy :
      cover property (@(posedge clk) rst_n_q && !rst_n && busy_q[port]);
    end
  endgenerate

endmodule

bind jl_top jl_cov_top u_cov_top (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_lkp_tvalid    (s_lkp_tvalid),
    .m_rsp_tvalid    (m_rsp_tvalid),
    .s_cmd_tvalid    (s_cmd_tvalid),
    .m_sts_tvalid    (m_sts_tvalid),
    .m_sts_tready    (m_sts_tready),
    .m_sts_tdata     (m_sts_tdata),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_rvalid   (s_axil_rvalid),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_rvalid    (m_axi_rvalid),
    .idx_req_hold_req(idx_req_hold_req),
    .req_idx_rd_valid(req_idx_rd_valid)
);

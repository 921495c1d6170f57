// Gate-level stand-in for jl_top in the top-level testbench
//
// The testbench sets the RTL's size parameters and elaborates a backdoor into
// the RAM models. Here the synthesized netlist (jl_top_netlist) does the work,
// and the RAMs named by the backdoor are empty arrays that nothing drives, so
// only tests that never call the backdoor (t_smoke) can pass on gates.
`timescale 1ns / 1ps

module jl_top #(
    parameter IDX_AW = 16,
    parameter BF_WORD_AW = 12,
    parameter HT_BUCKET_AW = 14
) (
    input wire clk,
    input wire rst_n,

    // lookup requests
    input  wire         s_lkp_tvalid,
    output wire         s_lkp_tready,
    input  wire [159:0] s_lkp_tdata,

    // lookup responses
    output wire        m_rsp_tvalid,
    input  wire        m_rsp_tready,
    output wire [47:0] m_rsp_tdata,

    // route commands
    input  wire         s_cmd_tvalid,
    output wire         s_cmd_tready,
    input  wire [127:0] s_cmd_tdata,

    // command status
    output wire        m_sts_tvalid,
    input  wire        m_sts_tready,
    output wire [31:0] m_sts_tdata,

    // registers
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // counter memory
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  3:0] m_axi_awid,
    output wire [ 31:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  3:0] m_axi_arid,
    output wire [ 31:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,

    output wire irq
);

  // The netlist was built at one set of sizes, so the testbench's filter and
  // hash-table sizes must agree with it. The index size is fixed in the
  // testbench and is not checked.
  initial begin
    if (BF_WORD_AW != `JL_GATE_BF_WORD_AW || HT_BUCKET_AW != `JL_GATE_HT_BUCKET_AW) begin
      $fatal(1, "gate netlist sizes BF_WORD_AW %0d HT_BUCKET_AW %0d, testbench %0d %0d",
             `JL_GATE_BF_WORD_AW, `JL_GATE_HT_BUCKET_AW, BF_WORD_AW, HT_BUCKET_AW);
    end
  end

  jl_top_netlist u_netlist (.*);

  // Outputs known from the first reset on. The testbench copies outputs into
  // two-state variables, where an x reads as 0, so an unknown response bit
  // would pass its checks. Payloads are checked while their valid is high,
  // and write data only in the bytes that are strobed.
  bit reset_seen = 0;
  longint checked_cycles = 0;
  int unknown_count = 0;

  task automatic check_known(input bit known, input string name);
    if (!known) begin
      unknown_count++;
      if (unknown_count <= 20) $error("gate output %s is unknown", name);
    end
  endtask

  function automatic bit strobed_bytes_known(input logic [255:0] data, input logic [31:0] strobe);
    for (int i = 0; i < 32; i++) begin
      if (strobe[i] && $isunknown(data[8*i+:8])) return 0;
    end
    return 1;
  endfunction

  always @(negedge clk) begin
    if (rst_n === 1'b0) reset_seen = 1;
    if (reset_seen) begin
      checked_cycles++;

      // handshakes and interrupt
      check_known(!$isunknown(s_lkp_tready), "s_lkp_tready");
      check_known(!$isunknown(m_rsp_tvalid), "m_rsp_tvalid");
      check_known(!$isunknown(s_cmd_tready), "s_cmd_tready");
      check_known(!$isunknown(m_sts_tvalid), "m_sts_tvalid");
      check_known(!$isunknown(s_axil_awready), "s_axil_awready");
      check_known(!$isunknown(s_axil_wready), "s_axil_wready");
      check_known(!$isunknown(s_axil_bvalid), "s_axil_bvalid");
      check_known(!$isunknown(s_axil_arready), "s_axil_arready");
      check_known(!$isunknown(s_axil_rvalid), "s_axil_rvalid");
      check_known(!$isunknown(m_axi_awvalid), "m_axi_awvalid");
      check_known(!$isunknown(m_axi_wvalid), "m_axi_wvalid");
      check_known(!$isunknown(m_axi_wlast), "m_axi_wlast");
      check_known(!$isunknown(m_axi_bready), "m_axi_bready");
      check_known(!$isunknown(m_axi_arvalid), "m_axi_arvalid");
      check_known(!$isunknown(m_axi_rready), "m_axi_rready");
      check_known(!$isunknown(irq), "irq");

      // payloads under their valid
      if (m_rsp_tvalid) check_known(!$isunknown(m_rsp_tdata), "m_rsp_tdata");
      if (m_sts_tvalid) check_known(!$isunknown(m_sts_tdata), "m_sts_tdata");
      if (s_axil_bvalid) check_known(!$isunknown(s_axil_bresp), "s_axil_bresp");
      if (s_axil_rvalid) check_known(!$isunknown({s_axil_rdata, s_axil_rresp}), "s_axil_rdata or rresp");
      if (m_axi_awvalid)
        check_known(!$isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}),
                    "write address channel");
      if (m_axi_wvalid) begin
        check_known(!$isunknown(m_axi_wstrb), "m_axi_wstrb");
        check_known(strobed_bytes_known(m_axi_wdata, m_axi_wstrb), "strobed m_axi_wdata");
      end
      if (m_axi_arvalid)
        check_known(!$isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}),
                    "read address channel");
    end
  end

  // read by the make target, so a run without the check does not pass
  final $display("gate outputs: %0d cycles checked, %0d unknown", checked_cycles, unknown_count);

  // names the backdoor elaborates against
  jl_gate_no_idx #(
      .IDX_AW(IDX_AW)
  ) u_idx ();
  jl_gate_no_bf #(
      .BF_WORD_AW(BF_WORD_AW)
  ) u_bf ();
  jl_gate_no_prb #(
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) u_prb ();

endmodule

module jl_gate_no_ram #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) ();
  if (1) begin : g_model
    logic [WIDTH-1:0] mem[0:DEPTH-1];
  end
endmodule

module jl_gate_no_idx #(
    parameter IDX_AW = 16
) ();
  localparam DEPTH = 1 << (IDX_AW - 1);
  jl_gate_no_ram #(.DEPTH(DEPTH), .WIDTH(49)) u_ram_v4_0 ();
  jl_gate_no_ram #(.DEPTH(DEPTH), .WIDTH(49)) u_ram_v4_1 ();
  jl_gate_no_ram #(.DEPTH(DEPTH), .WIDTH(82)) u_ram_v6_0 ();
  jl_gate_no_ram #(.DEPTH(DEPTH), .WIDTH(82)) u_ram_v6_1 ();
endmodule

module jl_gate_no_bf #(
    parameter BF_WORD_AW = 12
) ();
  for (genvar bank = 0; bank < 32; bank++) begin : g_bank
    jl_gate_no_ram #(.DEPTH(1 << BF_WORD_AW), .WIDTH(65)) u_ram ();
  end
endmodule

module jl_gate_no_prb #(
    parameter HT_BUCKET_AW = 14
) ();
  for (genvar bank = 0; bank < 8; bank++) begin : g_bank
    for (genvar way = 0; way < 4; way++) begin : g_way
      jl_gate_no_ram #(.DEPTH(1 << HT_BUCKET_AW), .WIDTH(96)) u_ram ();
    end
  end
endmodule

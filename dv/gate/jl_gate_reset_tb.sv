// Reset of the synthesized netlist from unknown state
//
// Every register and RAM output starts as x. The testbench holds rst_n low,
// releases it, and then checks on every clock that each valid, ready, last and
// irq output of jl_top, on every AXI channel as well, is 0 or 1. Inputs stay
// idle.
`timescale 1ns / 1ps

module jl_gate_reset_tb;

  localparam int RESET_CYCLES = 8;
  localparam int SYNC_CYCLES = 4;
  localparam int CHECK_CYCLES = 200;

  bit clk = 0;
  logic rst_n = 1'bx;
  always #1 clk = ~clk;

  // idle inputs
  wire         s_lkp_tvalid = 1'b0;
  wire [159:0] s_lkp_tdata = '0;
  wire         m_rsp_tready = 1'b0;
  wire         s_cmd_tvalid = 1'b0;
  wire [127:0] s_cmd_tdata = '0;
  wire         m_sts_tready = 1'b0;
  wire         s_axil_awvalid = 1'b0;
  wire [ 11:0] s_axil_awaddr = '0;
  wire [  2:0] s_axil_awprot = '0;
  wire         s_axil_wvalid = 1'b0;
  wire [ 31:0] s_axil_wdata = '0;
  wire [  3:0] s_axil_wstrb = '0;
  wire         s_axil_bready = 1'b0;
  wire         s_axil_arvalid = 1'b0;
  wire [ 11:0] s_axil_araddr = '0;
  wire [  2:0] s_axil_arprot = '0;
  wire         s_axil_rready = 1'b0;
  wire         m_axi_awready = 1'b0;
  wire         m_axi_wready = 1'b0;
  wire         m_axi_bvalid = 1'b0;
  wire [  3:0] m_axi_bid = '0;
  wire [  1:0] m_axi_bresp = '0;
  wire         m_axi_arready = 1'b0;
  wire         m_axi_rvalid = 1'b0;
  wire [  3:0] m_axi_rid = '0;
  wire [255:0] m_axi_rdata = '0;
  wire [  1:0] m_axi_rresp = '0;
  wire         m_axi_rlast = 1'b0;

  // outputs
  wire         s_lkp_tready;
  wire         m_rsp_tvalid;
  wire [ 47:0] m_rsp_tdata;
  wire         s_cmd_tready;
  wire         m_sts_tvalid;
  wire [ 31:0] m_sts_tdata;
  wire         s_axil_awready;
  wire         s_axil_wready;
  wire         s_axil_bvalid;
  wire [  1:0] s_axil_bresp;
  wire         s_axil_arready;
  wire         s_axil_rvalid;
  wire [ 31:0] s_axil_rdata;
  wire [  1:0] s_axil_rresp;
  wire         m_axi_awvalid;
  wire [  3:0] m_axi_awid;
  wire [ 31:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire         m_axi_wvalid;
  wire [255:0] m_axi_wdata;
  wire [ 31:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_bready;
  wire         m_axi_arvalid;
  wire [  3:0] m_axi_arid;
  wire [ 31:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire         m_axi_rready;
  wire         irq;

  jl_top_netlist u_dut (.*);

  // control outputs under check
  localparam int CONTROLS = 16;
  wire [CONTROLS-1:0] controls = {
    s_lkp_tready,
    m_rsp_tvalid,
    s_cmd_tready,
    m_sts_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq,
    m_axi_wlast
  };
  string control_names[CONTROLS] = '{
      "s_lkp_tready",
      "m_rsp_tvalid",
      "s_cmd_tready",
      "m_sts_tvalid",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "irq",
      "m_axi_wlast"
  };

  int failures = 0;

  task automatic check_known(input string phase, input int cycle);
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(controls[CONTROLS-1-i])) begin
        failures++;
        if (failures <= 20) $error("%s cycle %0d: %s is %b", phase, cycle, control_names[i], controls[CONTROLS-1-i]);
      end
    end
  endtask

  initial begin
    automatic int unknown_at_start = 0;

    // the netlist starts unknown
    #0.1;
    for (int i = 0; i < CONTROLS; i++) unknown_at_start += $isunknown(controls[i]);
    if (unknown_at_start == 0) $error("no control output is unknown before reset, so the check shows nothing");

    // hold reset, then release it away from the clock edge
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    check_known("in reset", RESET_CYCLES);
    #0.5 rst_n = 1'b1;

    // through the reset synchronizer and on
    repeat (SYNC_CYCLES) @(posedge clk);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end

    if (failures == 0) $display("PASS: %0d control outputs known for %0d cycles after reset", CONTROLS, CHECK_CYCLES);
    else $error("FAIL: %0d unknown control output samples", failures);
    $finish;
  end

endmodule

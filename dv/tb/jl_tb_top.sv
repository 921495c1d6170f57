// Juneau-LPM top-level testbench
//
// Tests run inside this module after one reset and before initialisation,
// and may use:
//   reset_dut()                           assert and release rst_n, drop what is in flight
//   init_table(skip_cnt)                  program the bases, run INIT, set both enables
//   csr_write(addr, data), csr_read(addr, data)    AXI4-Lite, expect OKAY
//   csr_write_resp(addr, data, strb, resp), csr_read_resp(addr, data, resp)
//   send_cmd(op, fam, len, prefix, nh, status)     one command, waits, status is the code
//   post_cmd(op, fam, len, prefix, nh, id)         queue a command and return its id
//   send_raw(data, status), post_raw(data, id), wait_cmds()
//   start_lookups(gap_percent, hit_percent), stop_lookups()
//   lookup(fam, addr, rsp)                one lookup, waits for its response
//   model, sb                             reference model and the scoreboard checking
//                                         every response and status
//   u_mem                                 counter memory, u_backdoor the RAM access
//   cycle                                 rising clock edges since time 0
`timescale 1ns / 1ps

`ifndef JL_TB_BF_WORD_AW
`define JL_TB_BF_WORD_AW 12
`endif
`ifndef JL_TB_HT_BUCKET_AW
`define JL_TB_HT_BUCKET_AW 14
`endif

module tb;
  import jl_tb_fmt_pkg::*;
  import jl_tb_pkg::*;

  localparam int BF_WORD_AW = `JL_TB_BF_WORD_AW;
  localparam int HT_BUCKET_AW = `JL_TB_HT_BUCKET_AW;

  // register map
  localparam bit [11:0] R_ID = 12'h000;
  localparam bit [11:0] R_VERSION = 12'h004;
  localparam bit [11:0] R_CTRL = 12'h008;
  localparam bit [11:0] R_STATUS = 12'h00C;
  localparam bit [11:0] R_ERR_STATUS = 12'h010;
  localparam bit [11:0] R_ERR_IRQ_EN = 12'h014;
  localparam bit [11:0] R_DEFAULT_NH_V4 = 12'h018;
  localparam bit [11:0] R_DEFAULT_NH_V6 = 12'h01C;
  localparam bit [11:0] R_WRITE_SHARE = 12'h020;
  localparam bit [11:0] R_KICK_LIMIT = 12'h024;
  localparam bit [11:0] R_PROBE_POOL = 12'h028;
  localparam bit [11:0] R_FCNT_BASE = 12'h02C;
  localparam bit [11:0] R_LCNT_BASE = 12'h030;
  localparam bit [11:0] R_LKP_LIMIT = 12'h034;
  localparam bit [11:0] R_SEED_ROW = 12'h040;
  localparam bit [11:0] R_SEED_DATA0 = 12'h044;
  localparam bit [11:0] R_SEED_DATA1 = 12'h048;
  localparam bit [11:0] R_SEED_DATA2 = 12'h04C;
  localparam bit [11:0] R_LOG_COUNT = 12'h060;
  localparam bit [11:0] R_LOG_OVERFLOW = 12'h064;
  localparam bit [11:0] R_LOG_WORD0 = 12'h068;
  localparam bit [11:0] R_LOG_WORD1 = 12'h06C;
  localparam bit [11:0] R_STAT_CTRL = 12'h080;
  localparam bit [11:0] R_STAT_BASE = 12'h100;

  localparam bit [31:0] CTRL_LOOKUP_EN = 32'h1;
  localparam bit [31:0] CTRL_UPDATE_EN = 32'h2;
  localparam bit [31:0] CTRL_INIT = 32'h4;
  localparam bit [31:0] CTRL_INIT_SKIP_CNT = 32'h8;

  localparam bit [31:0] ST_INIT_BUSY = 32'h1;
  localparam bit [31:0] ST_INITIALISED = 32'h2;
  localparam bit [31:0] ST_ENGINE_BUSY = 32'h4;
  localparam bit [31:0] ST_CNT_STALE = 32'h8;

  localparam int ERR_MEM_ERR = 5;

  // clock and reset
  bit clk = 0;
  bit rst_n = 1;
  longint cycle = 0;
  int reset_count = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic s_lkp_tvalid = 0;
  wire s_lkp_tready;
  logic [159:0] s_lkp_tdata = 0;
  wire m_rsp_tvalid;
  logic m_rsp_tready = 0;
  wire [47:0] m_rsp_tdata;
  logic s_cmd_tvalid = 0;
  wire s_cmd_tready;
  logic [127:0] s_cmd_tdata = 0;
  wire m_sts_tvalid;
  logic m_sts_tready = 0;
  wire [31:0] m_sts_tdata;

  logic s_axil_awvalid = 0;
  wire s_axil_awready;
  logic [11:0] s_axil_awaddr = 0;
  logic [2:0] s_axil_awprot = 0;
  logic s_axil_wvalid = 0;
  wire s_axil_wready;
  logic [31:0] s_axil_wdata = 0;
  logic [3:0] s_axil_wstrb = 0;
  wire s_axil_bvalid;
  logic s_axil_bready = 0;
  wire [1:0] s_axil_bresp;
  logic s_axil_arvalid = 0;
  wire s_axil_arready;
  logic [11:0] s_axil_araddr = 0;
  logic [2:0] s_axil_arprot = 0;
  wire s_axil_rvalid;
  logic s_axil_rready = 0;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  wire m_axi_awvalid, m_axi_awready;
  wire [3:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_wvalid, m_axi_wready;
  wire [255:0] m_axi_wdata;
  wire [31:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bvalid, m_axi_bready;
  wire [3:0] m_axi_bid;
  wire [1:0] m_axi_bresp;
  wire m_axi_arvalid, m_axi_arready;
  wire [3:0] m_axi_arid;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_rvalid, m_axi_rready;
  wire [3:0] m_axi_rid;
  wire [255:0] m_axi_rdata;
  wire [1:0] m_axi_rresp;
  wire m_axi_rlast;
  wire irq;

  jl_top #(
      .IDX_AW(16),
      .BF_WORD_AW(BF_WORD_AW),
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_lkp_tvalid(s_lkp_tvalid),
      .s_lkp_tready(s_lkp_tready),
      .s_lkp_tdata(s_lkp_tdata),
      .m_rsp_tvalid(m_rsp_tvalid),
      .m_rsp_tready(m_rsp_tready),
      .m_rsp_tdata(m_rsp_tdata),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata(s_cmd_tdata),
      .m_sts_tvalid(m_sts_tvalid),
      .m_sts_tready(m_sts_tready),
      .m_sts_tdata(m_sts_tdata),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .irq(irq)
  );

  // the memory's interconnect shares the block's reset
  jl_tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast)
  );

  jl_tb_backdoor u_backdoor ();

  // models
  jl_model model = new();
  jl_scoreboard sb = new(model);
  jl_route_gen gen = new();

  bit [19:0] default_nh[2] = '{20'd0, 20'd0};
  bit [31:0] fcnt_base = 32'h0000_0000;
  bit [31:0] lcnt_base = 32'h0040_0000;
  int tb_errors = 0;
  bit trace = 0;
  longint unsigned timeout_cycles = 4_000_000;

  function automatic void tb_fail(string text);
    tb_errors++;
    if (tb_errors <= 20) $error("%s", text);
  endfunction

  // ------------------------------------------------------------------
  // lookup source

  bit src_on = 0;
  int src_gap_percent = 0;
  int src_hit_percent = 50;
  int src_family = -1;
  int src_top16_parity = -1;
  int src_pool_percent = 0;
  jl_route src_pool[$];

  // bursts at the offered rate, then a quiet stretch; 0 cycles on means no bursts
  int src_burst_on = 0;
  int src_burst_off = 0;
  int src_burst_phase = 0;
  bit src_quiet = 0;

  // one fixed request, every bit of the address the same each time
  bit src_fixed = 0;
  bit src_fixed_family = 0;
  bit [127:0] src_fixed_address = '0;

  typedef struct {
    bit family;
    bit [127:0] address;
    int id;
  } lookup_req_t;

  lookup_req_t directed_q[$];
  bit [47:0] directed_rsp[int];
  int directed_next = 0;
  bit [15:0] lookup_tag = 0;
  bit lkp_presenting = 0;
  int lkp_presented_id = -1;
  longint lookups_accepted = 0;

  function automatic bit [63:0] random_key(bit family);
    jl_route route;
    bit [63:0] key = random_bits64();
    int pick = $urandom_range(99);
    if (src_pool.size() > 0 && pick < src_pool_percent) begin
      for (int tries = 0; tries < 4; tries++) begin
        route = src_pool[$urandom_range(src_pool.size() - 1)];
        if (route.family == family)
          return (route.prefix & length_mask(route.length)) | (key & ~length_mask(route.length));
      end
    end
    if (pick < src_pool_percent + src_hit_percent) begin
      route = model.pick(family);
      if (route != null) return route.prefix | (key & ~length_mask(route.length));
    end
    return key;
  endfunction

  function automatic bit [159:0] lookup_data(bit family, bit [127:0] address, bit [15:0] tag);
    return {15'($urandom), family, tag, address};
  endfunction

  always @(posedge clk) begin
    if (rst_n && s_lkp_tvalid && s_lkp_tready) begin
      automatic bit family = s_lkp_tdata[144];
      sb.lookup_accepted(s_lkp_tdata[143:128], family, address_key(family, s_lkp_tdata[127:0]), cycle,
                         default_nh[family], lkp_presented_id);
      lookups_accepted++;
      lkp_presenting = 0;
    end
    if (!rst_n && s_lkp_tready) tb_fail("s_lkp_tready high in reset");

    if (src_burst_on > 0) begin
      src_burst_phase = (src_burst_phase + 1) % (src_burst_on + src_burst_off);
      src_quiet = src_burst_phase >= src_burst_on;
    end else src_quiet = 0;

    if (!lkp_presenting) begin
      if (directed_q.size() > 0) begin
        automatic lookup_req_t req = directed_q.pop_front();
        s_lkp_tdata <= lookup_data(req.family, req.address, lookup_tag);
        lkp_presented_id = req.id;
        lkp_presenting = 1;
        lookup_tag++;
      end else if (src_on && !src_quiet && int'($urandom_range(99)) >= src_gap_percent) begin
        automatic bit family = src_family < 0 ? 1'($urandom) : 1'(src_family);
        automatic bit [63:0] key = random_key(family);
        if (src_top16_parity >= 0) key[48] = 1'(src_top16_parity);
        if (src_fixed) s_lkp_tdata <= {15'd0, src_fixed_family, lookup_tag, src_fixed_address};
        else s_lkp_tdata <= lookup_data(family, key_address(family, key), lookup_tag);
        lkp_presented_id = -1;
        lkp_presenting = 1;
        lookup_tag++;
      end
    end
    s_lkp_tvalid <= lkp_presenting;
  end

  // ------------------------------------------------------------------
  // response sink

  int rsp_stall_percent = 30;
  bit rsp_hold = 0;
  bit [47:0] rsp_last;
  longint responses_seen = 0;

  // Handshakes are scored half a cycle later, so that a command or lookup
  // accepted on the same edge is already known to the scoreboard.
  bit rsp_fire = 0;
  bit [47:0] rsp_data;
  int rsp_resets;

  always @(posedge clk) begin
    if (rst_n && rsp_hold && !(m_rsp_tvalid && m_rsp_tdata == rsp_last))
      tb_fail($sformatf("response %012h dropped or changed while stalled", rsp_last));
    if (!rst_n && m_rsp_tvalid) tb_fail("m_rsp_tvalid high in reset");
    rsp_fire = rst_n && m_rsp_tvalid && m_rsp_tready;
    rsp_data = m_rsp_tdata;
    rsp_resets = reset_count;
    rsp_hold <= rst_n && m_rsp_tvalid && !m_rsp_tready;
    rsp_last <= m_rsp_tdata;
    m_rsp_tready <= rsp_stall_percent <= 0 || int'($urandom_range(99)) >= rsp_stall_percent;
  end

  always @(negedge clk)
    if (rsp_fire && rsp_resets == reset_count) begin
      automatic int id = sb.inflight.size() > 0 ? sb.inflight[0].id : -1;
      if (trace) $display("%0d: response %012h", cycle, rsp_data);
      sb.response_received(rsp_data, cycle, default_nh);
      if (id >= 0) directed_rsp[id] = rsp_data;
      responses_seen++;
      rsp_fire = 0;
    end

  // ------------------------------------------------------------------
  // command driver and status sink

  typedef struct {
    bit [127:0] data;
    int id;
  } cmd_req_t;

  cmd_req_t cmd_q[$];
  int cmd_next = 0;
  int cmd_gap_percent = 0;
  bit cmd_presenting = 0;
  int cmd_presented_id;
  int sts_stall_percent = 30;
  int status_by_id[int];
  bit [31:0] status_word[int];
  bit sts_hold = 0;
  bit [31:0] sts_last;

  always @(posedge clk) begin
    if (rst_n && s_cmd_tvalid && s_cmd_tready) begin
      if (trace) $display("%0d: command %0d accepted %032h", cycle, cmd_presented_id, s_cmd_tdata);
      sb.command_accepted(s_cmd_tdata, cycle, cmd_presented_id);
      cmd_presenting = 0;
    end
    if (!rst_n && s_cmd_tready) tb_fail("s_cmd_tready high in reset");
    if (!cmd_presenting && cmd_q.size() > 0 && int'($urandom_range(99)) >= cmd_gap_percent) begin
      automatic cmd_req_t req = cmd_q.pop_front();
      s_cmd_tdata <= req.data;
      cmd_presented_id = req.id;
      cmd_presenting = 1;
    end
    s_cmd_tvalid <= cmd_presenting;
  end

  bit sts_fire = 0;
  bit [31:0] sts_data;
  int sts_resets;

  always @(posedge clk) begin
    if (rst_n && sts_hold && !(m_sts_tvalid && m_sts_tdata == sts_last))
      tb_fail($sformatf("status %08h dropped or changed while stalled", sts_last));
    if (!rst_n && m_sts_tvalid) tb_fail("m_sts_tvalid high in reset");
    sts_fire = rst_n && m_sts_tvalid && m_sts_tready;
    sts_data = m_sts_tdata;
    sts_resets = reset_count;
    sts_hold <= rst_n && m_sts_tvalid && !m_sts_tready;
    sts_last <= m_sts_tdata;
    m_sts_tready <= sts_stall_percent <= 0 || int'($urandom_range(99)) >= sts_stall_percent;
  end

  always @(negedge clk)
    if (sts_fire && sts_resets == reset_count) begin
      automatic int id = sb.pending.size() > 0 ? sb.pending[0].id : -1;
      if (trace) $display("%0d: status %08h", cycle, sts_data);
      sb.status_received(sts_data, cycle);
      if (id >= 0) begin
        status_by_id[id] = sts_data[19:16];
        status_word[id] = sts_data;
      end
      sts_fire = 0;
    end

  function automatic bit [127:0] cmd_data(int op, bit family, int length, bit [63:0] prefix,
                                          bit [19:0] next_hop, bit [15:0] tag);
    bit [127:0] data = '0;
    data[3:0] = op[3:0];
    data[4] = family;
    data[11:5] = length[6:0];
    data[31:16] = tag;
    data[51:32] = next_hop;
    data[127:64] = prefix;
    return data;
  endfunction

  task automatic post_raw(input bit [127:0] data, output int id);
    cmd_req_t req;
    id = cmd_next++;
    req.data = data;
    req.id = id;
    cmd_q.push_back(req);
  endtask

  task automatic post_cmd(input int op, input bit family, input int length, input bit [63:0] prefix,
                          input bit [19:0] next_hop, output int id);
    post_raw(cmd_data(op, family, length, prefix, next_hop, 16'(cmd_next)), id);
  endtask

  // status code, or -1 when a reset took the command
  task automatic wait_status(input int id, output int status);
    int resets = reset_count;
    while (!status_by_id.exists(id) && resets == reset_count) @(posedge clk);
    status = status_by_id.exists(id) ? status_by_id[id] : -1;
  endtask

  task automatic send_raw(input bit [127:0] data, output int status);
    int id;
    post_raw(data, id);
    wait_status(id, status);
  endtask

  task automatic send_cmd(input int op, input bit family, input int length, input bit [63:0] prefix,
                          input bit [19:0] next_hop, output int status);
    int id;
    post_cmd(op, family, length, prefix, next_hop, id);
    wait_status(id, status);
  endtask

  task automatic wait_cmds();
    int resets = reset_count;
    while ((cmd_q.size() > 0 || cmd_presenting || sb.pending.size() > 0) && resets == reset_count)
      @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // register host

  semaphore csr_lock = new(1);
  int csr_order = -1;
  bit csr_busy = 0;

  task automatic csr_write_resp(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                                output bit [1:0] resp);
    int resets = reset_count;
    int order = csr_order < 0 ? $urandom_range(2) : csr_order;
    bit aw_done = 0, w_done = 0;
    bit default_write = addr == R_DEFAULT_NH_V4 || addr == R_DEFAULT_NH_V6;
    bit [31:0] default_value;
    csr_lock.get(1);
    csr_busy = 1;
    resp = 2'b11;
    default_value = 32'(default_nh[addr == R_DEFAULT_NH_V6]);
    for (int i = 0; i < 4; i++) if (strb[i]) default_value[i*8+:8] = data[i*8+:8];
    if (default_write) sb.default_write_started(addr == R_DEFAULT_NH_V6, default_value[19:0]);
    @(posedge clk);
    s_axil_awaddr <= addr;
    s_axil_awprot <= 3'($urandom);
    s_axil_wdata <= data;
    s_axil_wstrb <= strb;
    s_axil_bready <= 1;
    if (order != 2) s_axil_awvalid <= 1;
    if (order != 1) s_axil_wvalid <= 1;
    while (resets == reset_count) begin
      @(posedge clk);
      if (!rst_n) break;
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        s_axil_awvalid <= 0;
        if (!w_done && !s_axil_wvalid) s_axil_wvalid <= 1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        s_axil_wvalid <= 0;
        if (!aw_done && !s_axil_awvalid) s_axil_awvalid <= 1;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        if (!aw_done || !w_done) tb_fail("AXI4-Lite write response before address and data");
        resp = s_axil_bresp;
        break;
      end
    end
    s_axil_awvalid <= 0;
    s_axil_wvalid <= 0;
    s_axil_bready <= 0;
    csr_busy = 0;
    if (resp == 2'b00 && default_write) default_nh[addr == R_DEFAULT_NH_V6] = default_value[19:0];
    if (default_write) sb.default_write_done(addr == R_DEFAULT_NH_V6);
    csr_lock.put(1);
  endtask

  task automatic csr_read_resp(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int resets = reset_count;
    csr_lock.get(1);
    csr_busy = 1;
    resp = 2'b11;
    data = 0;
    @(posedge clk);
    s_axil_araddr <= addr;
    s_axil_arprot <= 3'($urandom);
    s_axil_arvalid <= 1;
    s_axil_rready <= 1;
    while (resets == reset_count) begin
      @(posedge clk);
      if (!rst_n) break;
      if (s_axil_arvalid && s_axil_arready) s_axil_arvalid <= 0;
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        break;
      end
    end
    s_axil_arvalid <= 0;
    s_axil_rready <= 0;
    csr_busy = 0;
    csr_lock.put(1);
  endtask

  task automatic csr_write(input bit [11:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    csr_write_resp(addr, data, 4'hF, resp);
    if (resp != 0) tb_fail($sformatf("register write %03h = %08h: response %0d", addr, data, resp));
  endtask

  task automatic csr_read(input bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    csr_read_resp(addr, data, resp);
    if (resp != 0) tb_fail($sformatf("register read %03h: response %0d", addr, resp));
  endtask

  task automatic csr_expect(input bit [11:0] addr, input bit [31:0] expected, input string name,
                            input bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    csr_read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_fail($sformatf("%s (%03h) reads %08h, expected %08h", name, addr, data & mask, expected & mask));
  endtask

  // ------------------------------------------------------------------
  // reset and initialisation

  task automatic reset_assert();
    rst_n = 0;
    reset_count++;
    jl_tb_fmt_pkg::seed_reset();
    sb.flush();
    cmd_q.delete();
    cmd_presenting = 0;
    directed_q.delete();
    lkp_presenting = 0;
    default_nh = '{20'd0, 20'd0};
    fcnt_base = 32'h0000_0000;
    lcnt_base = 32'h0040_0000;
    sb.max_moves = 3;
  endtask

  // rst_n rises just after a rising edge
  task automatic reset_release();
    @(posedge clk);
    #0.3 rst_n = 1;
  endtask

  task automatic reset_dut(input int hold = 6);
    reset_assert();
    repeat (hold) @(posedge clk);
    reset_release();
    @(posedge clk);
  endtask

  task automatic wait_initialised(input int limit = 3_000_000);
    bit [31:0] status;
    longint start = cycle;
    do begin
      repeat (40) @(posedge clk);
      csr_read(R_STATUS, status);
    end while ((status & (ST_INITIALISED | ST_INIT_BUSY)) != ST_INITIALISED && cycle - start < limit);
    if ((status & (ST_INITIALISED | ST_INIT_BUSY)) != ST_INITIALISED)
      tb_fail($sformatf("initialisation not done after %0d cycles, STATUS %08h", limit, status));
  endtask

  task automatic init_table(input bit skip_cnt);
    csr_write(R_FCNT_BASE, fcnt_base);
    csr_write(R_LCNT_BASE, lcnt_base);
    csr_write(R_CTRL, CTRL_INIT | (skip_cnt ? CTRL_INIT_SKIP_CNT : 0));
    wait_initialised();
    model.clear();
    csr_write(R_CTRL, CTRL_LOOKUP_EN | CTRL_UPDATE_EN);
  endtask

  // ------------------------------------------------------------------
  // lookups from tests

  task automatic start_lookups(input int gap_percent = 0, input int hit_percent = 50);
    src_gap_percent = gap_percent;
    src_hit_percent = hit_percent;
    src_on = 1;
  endtask

  task automatic stop_lookups();
    src_on = 0;
    @(posedge clk);
  endtask

  task automatic lookup(input bit family, input bit [127:0] address, output bit [47:0] rsp);
    lookup_req_t req;
    int resets = reset_count;
    req.family = family;
    req.address = address;
    req.id = directed_next++;
    directed_q.push_back(req);
    while (!directed_rsp.exists(req.id) && resets == reset_count) @(posedge clk);
    rsp = directed_rsp.exists(req.id) ? directed_rsp[req.id] : '1;
    directed_rsp.delete(req.id);
  endtask

  // lookup of a key-form address, the answer checked by the scoreboard
  task automatic lookup_key(input bit family, input bit [63:0] key, output bit [47:0] rsp);
    lookup(family, key_address(family, key), rsp);
  endtask

  // everything sent has its answer
  task automatic drain(input int limit = 200_000);
    longint start = cycle;
    src_on = 0;
    while ((directed_q.size() > 0 || lkp_presenting || sb.inflight.size() > 0 || cmd_q.size() > 0 ||
            cmd_presenting || sb.pending.size() > 0) && cycle - start < limit)
      @(posedge clk);
    if (sb.inflight.size() > 0 || sb.pending.size() > 0 || cmd_q.size() > 0 || lkp_presenting ||
        cmd_presenting)
      tb_fail($sformatf("drain: %0d lookups and %0d commands without an answer after %0d cycles",
                        sb.inflight.size() + lkp_presenting, sb.pending.size() + cmd_q.size() + cmd_presenting,
                        limit));
  endtask

  // ------------------------------------------------------------------
  // counter memory and RAM views

  function automatic bit [31:0] length_count(bit family, bit [15:0] top, int length);
    return u_mem.read_u32(lcnt_base + 32'(4 * ((longint'(family) * 65536 + longint'(top)) * 64 + (length - 17))));
  endfunction

  function automatic bit [255:0] filter_counters(int bank, int word);
    return u_mem.read_beat(fcnt_base + 32'(32 * (bank * (1 << BF_WORD_AW) + word)));
  endfunction

  // install routes from the generator through commands, the model following
  task automatic fill_routes(input int count, input int window = 8);
    jl_route route;
    int id, status;
    for (int i = 0; i < count; i++) begin
      route = gen.next(model);
      post_cmd(OP_INSERT, route.family, route.length, route.prefix, route.next_hop, id);
      while (cmd_q.size() + sb.pending.size() >= window) @(posedge clk);
    end
    wait_cmds();
  endtask

  // one random insert, delete or modify of an installed or new route
  task automatic random_command(output int id, input int insert_percent = 40, input int delete_percent = 35);
    jl_route route;
    int pick = $urandom_range(99);
    route = model.pick();
    if (route == null || pick < insert_percent) begin
      route = gen.next(model);
      post_cmd(OP_INSERT, route.family, route.length, route.prefix, route.next_hop, id);
    end else if (pick < insert_percent + delete_percent)
      post_cmd(OP_DELETE, route.family, route.length, route.prefix, 0, id);
    else
      post_cmd(OP_MODIFY, route.family, route.length, route.prefix, 20'($urandom), id);
  endtask

  // ------------------------------------------------------------------
  // watchdog

  // A lookup should answer within 1,024 cycles of an open response channel
  // and the longest command rewrites 65,536 index entries, so both limits
  // leave wide room for backpressure and memory latency.
  int lookup_age_limit = 50_000;
  int command_age_limit = 400_000;

  always @(posedge clk) begin
    if (cycle >= timeout_cycles)
      $fatal(1, "watchdog: test still running after %0d cycles (%0d lookups and %0d commands outstanding, %0d directed waiting)",
             cycle, sb.inflight.size(), sb.pending.size() + cmd_q.size(), directed_q.size());
    if (sb.inflight.size() > 0 && cycle - sb.inflight[0].accepted > lookup_age_limit)
      $fatal(1, "watchdog: lookup tag %04h accepted at cycle %0d has no response at cycle %0d", sb.inflight[0].tag,
             sb.inflight[0].accepted, cycle);
    if (sb.pending.size() > 0 && cycle - sb.pending[0].accepted > command_age_limit)
      $fatal(1, "watchdog: command %032h accepted at cycle %0d has no status at cycle %0d", sb.pending[0].data,
             sb.pending[0].accepted, cycle);
  end

  // ------------------------------------------------------------------
  // tests

  `include "t_smoke.svh"
  `include "t_equal_low_bits.svh"
  `include "t_cmd_status.svh"
  `include "t_churn.svh"
  `include "t_cross_cmd.svh"
  `include "t_zero_route.svh"
  `include "t_walk_rate.svh"
  `include "t_short_nested.svh"
  `include "t_cnt_error.svh"
  `include "t_reset.svh"
  `include "t_regs.svh"
  `include "t_invariants.svh"
  `include "t_bank_burst.svh"
  `include "perf_tests.svh"
  `include "t_err_count.svh"
  `include "t_bound_mix.svh"

  task automatic finish_test(input string name);
    drain();
    repeat (20) @(posedge clk);
    $display("%s: %0d lookups, %0d responses, %0d commands, %0d statuses, %0d cycles", name,
             lookups_accepted, responses_seen, sb.cmd_accepted, sb.status_seen, cycle);
    if (sb.errors == 0 && tb_errors == 0 && u_mem.protocol_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else
      $fatal(1, "TEST FAILED: %0d scoreboard, %0d testbench and %0d memory protocol errors", sb.errors,
             tb_errors, u_mem.protocol_errors);
  endtask

  initial begin
    string name;
    automatic bit found = 1;
    int value;

    if ($value$plusargs("TIMEOUT=%d", value)) timeout_cycles = value;
    trace = $test$plusargs("TRACE");
    if ($value$plusargs("RSP_STALL=%d", value)) rsp_stall_percent = value;
    if ($value$plusargs("STS_STALL=%d", value)) sts_stall_percent = value;
    if ($value$plusargs("MEM_STALL=%d", value)) u_mem.stall_percent = value;
    if ($test$plusargs("MEM_FIXED_LATENCY")) u_mem.fixed_latency = 1;
    if ($test$plusargs("MEM_RANDOM_FILL")) u_mem.random_fill = 1;
    if ($value$plusargs("BURST_ON=%d", value)) src_burst_on = value;
    if ($value$plusargs("BURST_OFF=%d", value)) src_burst_off = value;
    sb.bucket_aw = HT_BUCKET_AW;
    gen.set_range(0, 17, 32, 1);
    gen.set_range(1, 17, 64, 1);

    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=name given");

    // rst_n falls after time 0 so that its edge reaches every flop
    #0.2;
    reset_dut();

    // The coverage build calls only the tests it runs. Every task is copied
    // into each of its callers in Verilator, and the whole set made this
    // process too large to compile in time.
    case (name)
      "t_cmd_status": t_cmd_status();
      "t_walk_rate": t_walk_rate();
      "t_cnt_error": t_cnt_error();
      "t_reset": t_reset();
      "t_bank_burst": t_bank_burst();
`ifndef JL_TB_COVERAGE_TESTS
      "t_err_count": t_err_count();
      "t_smoke": t_smoke();
      "t_equal_low_bits": t_equal_low_bits();
      "t_churn_long": t_churn_long();
      "t_churn_mixed": t_churn_mixed();
      "t_cross_cmd": t_cross_cmd();
      "t_zero_route": t_zero_route();
      "t_short_nested": t_short_nested();
      "t_random_init": t_random_init();
      "t_regs": t_regs();
      "t_invariants": t_invariants();
      "t_bound_mix": t_bound_mix();
`endif
      default: run_extra_test(name, found);
    endcase
    if (!found) $fatal(1, "unknown test %s", name);
    finish_test(name);
  end

`ifdef JL_TB_RANDOM_START
  // We hold the synchronized reset high until rst_n has fallen, so that its
  // falling edge clears every register from any random start. An output that
  // started low would give no edge, and the simulator would clear the
  // registers only at their first clock edge. The block stands last, so that
  // the processes above keep the random seeds they had without it.
  initial begin
    force u_dut.rst_sync_n = 1'b1;
    @(negedge rst_n);
    #0.05 release u_dut.rst_sync_n;
  end
`endif

endmodule

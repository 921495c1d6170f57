// reset in the middle of traffic, then traffic again

// every ready and valid output of the block is low
task automatic check_quiet_ports(input string when);
  if (s_lkp_tready || s_cmd_tready || m_rsp_tvalid || m_sts_tvalid || s_axil_awready || s_axil_wready ||
      s_axil_arready || s_axil_bvalid || s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid)
    tb_fail($sformatf("%s: a ready or valid output is high", when));
endtask

// valids of the ports that reset must meet busy
typedef enum int {
  HOLD_STS,
  HOLD_AXIL_AW,
  HOLD_AXIL_W,
  HOLD_AXIL_B,
  HOLD_AXIL_AR,
  HOLD_AXIL_R,
  HOLD_AXI_AW,
  HOLD_AXI_W,
  HOLD_AXI_B,
  HOLD_AXI_AR,
  HOLD_AXI_R,
  HOLD_PORTS
} hold_port_e;

function automatic bit [HOLD_PORTS-1:0] held_valids();
  return {m_axi_rvalid, m_axi_arvalid, m_axi_bvalid, m_axi_wvalid, m_axi_awvalid, s_axil_rvalid,
          s_axil_arvalid, s_axil_bvalid, s_axil_wvalid, s_axil_awvalid, m_sts_tvalid};
endfunction

// The first round stalls the status port and the register bus, the next
// ones each stall or free the counter memory, so that between them every
// channel's valid is high at the last edge before reset. The counter
// memory waits for the status port, so the first round meets no memory
// traffic, and the engine reads a counter before it writes it, so the
// write channels are met with the memory free rather than stalled.
function automatic bit [HOLD_PORTS-1:0] round_targets(int round);
  bit [HOLD_PORTS-1:0] targets = '0;
  case (round)
    0: begin
      targets[HOLD_STS] = 1;
      targets[HOLD_AXIL_AW] = 1;
      targets[HOLD_AXIL_W] = 1;
      targets[HOLD_AXIL_B] = 1;
      targets[HOLD_AXIL_AR] = 1;
      targets[HOLD_AXIL_R] = 1;
    end
    1: targets[HOLD_AXI_AR] = 1;
    2: begin
      targets[HOLD_AXI_AW] = 1;
      targets[HOLD_AXI_W] = 1;
    end
    3: targets[HOLD_AXI_B] = 1;
    4: targets[HOLD_AXI_R] = 1;
    default: ;
  endcase
  return targets;
endfunction

// Hold a register write and a register read open: both are accepted, their
// responses wait with ready low, and the next write and read stay offered.
task automatic hold_register_bus();
  int resets = reset_count;
  csr_lock.get(1);
  csr_busy = 1;
  @(posedge clk);
  s_axil_awaddr <= R_WRITE_SHARE;
  s_axil_wdata <= 16;
  s_axil_wstrb <= 4'hf;
  s_axil_araddr <= R_ID;
  s_axil_bready <= 0;
  s_axil_rready <= 0;
  s_axil_awvalid <= 1;
  s_axil_wvalid <= 1;
  s_axil_arvalid <= 1;
  while (resets == reset_count) @(posedge clk);
  s_axil_awvalid <= 0;
  s_axil_wvalid <= 0;
  s_axil_arvalid <= 0;
  csr_busy = 0;
  csr_lock.put(1);
endtask

task automatic t_reset();
  int id, status;
  bit [31:0] value;
  bit [1:0] resp;
  bit [47:0] rsp;
  int rounds = 5;
  bit [HOLD_PORTS-1:0] met = '0;
  void'($value$plusargs("ROUNDS=%d", rounds));

  for (int round = 0; round < rounds; round++) begin
    int lookups_lost, commands_lost, memory_busy, edges, accepted_edge;
    int sts_stall = sts_stall_percent, mem_stall = u_mem.stall_percent;
    bit [HOLD_PORTS-1:0] targets = round_targets(round), busy;
    bit seen_init;

    init_table(1);
    gen.nest_percent = 40;
    fill_routes(150);
    start_lookups(0, 50);
    for (int i = 0; i < 30; i++) random_command(id);

    // register traffic, held open in the first round and reads otherwise
    if (targets[HOLD_AXIL_AW]) begin
      fork
        hold_register_bus();
      join_none
    end else begin
      fork
        begin
          int resets = reset_count;
          bit [31:0] data;
          bit [1:0] answer;
          while (resets == reset_count) csr_read_resp(R_STAT_BASE, data, answer);
        end
      join_none
    end
    if (targets[HOLD_STS]) sts_stall_percent = 100;
    if (targets[HOLD_AXI_AR]) u_mem.stall_percent = 100;
    else if (targets[HOLD_AXI_AW] || targets[HOLD_AXI_B] || targets[HOLD_AXI_R]) u_mem.stall_percent = 0;

    // Reset between clock edges once a command, lookups, counter memory
    // transactions, a register access and the round's held valids are all
    // in flight. The valids are read after the edge, and reset falls after
    // the next one.
    for (int i = 0; i < 50000; i++) begin
      @(posedge clk);
      #0.5;
      busy = held_valids();
      memory_busy = u_mem.r_q.size() + u_mem.aw_q.size() + u_mem.b_q.size() +
          int'(m_axi_awvalid) + int'(m_axi_wvalid) + int'(m_axi_arvalid);
      if (sb.pending.size() > 0 && sb.inflight.size() > 0 && csr_busy &&
          (memory_busy > 0 || targets[HOLD_STS]) && (busy & targets) == targets)
        break;
    end
    lookups_lost = sb.inflight.size();
    commands_lost = sb.pending.size();
    if (!csr_busy || (memory_busy == 0 && !targets[HOLD_STS]) || commands_lost == 0 || lookups_lost == 0)
      tb_fail("reset did not meet a command, lookups, memory and register traffic in flight");
    if ((busy & targets) != targets)
      tb_fail($sformatf("reset did not meet the held valids %b (seen %b)", targets, busy));
    met |= busy;
    @(posedge clk);
    #0.4;
    reset_assert();
    sts_stall_percent = sts_stall;
    u_mem.stall_percent = mem_stall;
    #0.1 check_quiet_ports("just after rst_n fell");
    $display("reset %0d: %0d lookups, %0d commands and %0d memory transactions lost at cycle %0d", round,
             lookups_lost, commands_lost, memory_busy, cycle);

    // every port is offered a transfer during reset
    src_on = 1;
    post_cmd(OP_INSERT, 0, 24, v4(10, 20, 30, 0), 20'h0AB0, id);
    for (int i = 0; i < 5; i++) begin
      @(posedge clk);
      check_quiet_ports("in reset");
    end

    // and again in the first cycle after release
    src_on = 0;
    reset_release();
    post_cmd(OP_INSERT, 0, 24, v4(10, 20, 30, 0), 20'h0AB0, id);
    fork
      lookup(0, key_address(0, v4(10, 20, 30, 40)), rsp);
      csr_read_resp(R_ID, value, resp);
    join_none
    edges = 0;
    accepted_edge = 0;
    seen_init = 0;
    while (edges < 300) begin
      @(posedge clk);
      edges++;
      if (s_axil_arvalid && s_axil_arready && accepted_edge == 0) accepted_edge = edges;
      if (s_lkp_tready || s_cmd_tready) tb_fail("lookup or command accepted before initialisation");
    end
    if (accepted_edge == 0) tb_fail("register read presented after reset was never accepted");
    else if (accepted_edge < 3) tb_fail($sformatf("register read accepted on edge %0d after reset", accepted_edge));
    if (value !== 32'h4A4C504D || resp !== 0)
      tb_fail($sformatf("ID after reset reads %08h response %0d", value, resp));

    // registers are back at their reset values
    csr_expect(R_CTRL, 0, "CTRL after reset");
    csr_expect(R_STATUS, 0, "STATUS after reset", 32'h3);
    csr_expect(R_DEFAULT_NH_V4, 0, "DEFAULT_NH_V4 after reset");
    csr_expect(R_WRITE_SHARE, 16, "WRITE_SHARE after reset");
    csr_expect(R_STAT_BASE, 0, "lookups accepted after reset");
    csr_expect(R_LCNT_BASE, 32'h0040_0000, "LCNT_BASE after reset");

    // the waiting command and lookup go through once the table is ready
    init_table(1);
    wait_cmds();
    repeat (300) @(posedge clk);
    if (!status_by_id.exists(id)) tb_fail("command presented after reset did not complete");
    start_lookups(0, 50);
    fill_routes(100);
    for (int i = 0; i < 150; i++) begin
      random_command(id);
      while (cmd_q.size() + sb.pending.size() >= 4) @(posedge clk);
    end
    wait_cmds();
    stop_lookups();
    drain();
  end
  if (rounds >= 5 && !(&met)) tb_fail($sformatf("some valids never met a reset: %b", met));
endtask

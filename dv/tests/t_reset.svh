// reset in the middle of traffic, then traffic again

// every ready and valid output of the block is low
task automatic check_quiet_ports(input string when);
  if (s_lkp_tready || s_cmd_tready || m_rsp_tvalid || m_sts_tvalid || s_axil_awready || s_axil_wready ||
      s_axil_arready || s_axil_bvalid || s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid)
    tb_fail($sformatf("%s: a ready or valid output is high", when));
endtask

task automatic t_reset();
  int id, status;
  bit [31:0] value;
  bit [1:0] resp;
  bit [47:0] rsp;
  int rounds = 3;
  void'($value$plusargs("ROUNDS=%d", rounds));

  for (int round = 0; round < rounds; round++) begin
    int lookups_lost, commands_lost, memory_busy, edges, accepted_edge;
    bit seen_init;

    init_table(1);
    gen.nest_percent = 40;
    fill_routes(150);
    start_lookups(0, 50);
    for (int i = 0; i < 30; i++) random_command(id);

    // register reads keep one AXI4-Lite access in flight
    fork
      begin
        int resets = reset_count;
        bit [31:0] data;
        bit [1:0] answer;
        while (resets == reset_count) csr_read_resp(R_STAT_BASE, data, answer);
      end
    join_none

    // reset between clock edges once a command, lookups, counter memory
    // transactions and a register access are all in flight
    for (int i = 0; i < 50000; i++) begin
      @(posedge clk);
      if (sb.pending.size() > 0 && sb.inflight.size() > 0 && csr_busy &&
          u_mem.r_q.size() + u_mem.aw_q.size() + u_mem.b_q.size() > 0)
        break;
    end
    lookups_lost = sb.inflight.size();
    commands_lost = sb.pending.size();
    memory_busy = u_mem.r_q.size() + u_mem.aw_q.size() + u_mem.b_q.size();
    if (!csr_busy || memory_busy == 0 || commands_lost == 0 || lookups_lost == 0)
      tb_fail("reset did not meet a command, lookups, memory and register traffic in flight");
    #0.4;
    reset_assert();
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
endtask

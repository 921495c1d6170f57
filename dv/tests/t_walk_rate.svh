// lookup rate while an index walk runs under traffic aimed at one index RAM

task automatic t_walk_rate();
  int id, status;
  longint start_cycle, start_accepted, walk_cycles, walk_accepted;
  real rate;
  real target = 0.93;
  int walk_len = 4;
  bit [63:0] walk_prefix;
  void'($value$plusargs("WALK_LEN=%d", walk_len));
  walk_prefix = 64'h1000_0000_0000_0000 & length_mask(walk_len);
  // a walk on one RAM gets about one held cycle in every WRITE_SHARE per entry
  command_age_limit = 4_000_000;
  init_table(1);

  // a few routes so that lookups also probe
  gen.set_range(0, 0, 32, 0);
  gen.set_range(1, 0, 64, 0);
  gen.set_range(0, 8, 8, 1);
  gen.set_range(0, 17, 24, 2);
  gen.nest_percent = 30;
  fill_routes(100);

  // IPv4 lookups at full rate, all on even /16s, so every lookup reads the
  // same index RAM and the walk gets its even entries only in held cycles
  rsp_stall_percent = 0;
  src_family = 0;
  src_top16_parity = 0;
  for (int round = 0; round < 2; round++) begin
    start_lookups(0, 60);
    repeat (200) @(posedge clk);
    start_cycle = cycle;
    start_accepted = lookups_accepted;
    if (round == 0) send_cmd(OP_INSERT, 1'b0, walk_len, walk_prefix, 20'h0C001, status);
    else send_cmd(OP_DELETE, 1'b0, walk_len, walk_prefix, 0, status);
    walk_cycles = cycle - start_cycle;
    walk_accepted = lookups_accepted - start_accepted;
    expect_status(status, ST_OK, $sformatf("%s of the IPv4 /%0d", round == 0 ? "insert" : "delete", walk_len));
    rate = real'(walk_accepted) / real'(walk_cycles);
    $display("walk: %s of the IPv4 /%0d took %0d cycles, %0d lookups accepted", round == 0 ? "insert" : "delete",
             walk_len, walk_cycles, walk_accepted);
    $display("target: lookups per cycle during a walk on one index RAM %.4f, >= %.3f, %s", rate, target,
             rate >= target ? "PASS" : "MISS");
    if (rate < target) tb_fail($sformatf("lookups per cycle %.4f during the walk misses %.3f", rate, target));
    if (walk_cycles < (1 << (16 - walk_len)))
      tb_fail($sformatf("the walk took only %0d cycles, so intake was never held", walk_cycles));
    stop_lookups();
    drain();
  end
  src_family = -1;
  src_top16_parity = -1;
endtask

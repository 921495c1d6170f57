// reset in the middle of initialisation, a /0 walk and an index repair, and register writes in the first cycle after it

// A register write presented in the first cycle after rst_n rises is held and completes normally.
task automatic reset_first_write(input bit [11:0] addr, input bit [31:0] data, input string what);
  bit [1:0] resp;
  reset_release();
  csr_write_resp(addr, data, 4'hF, resp);
  if (resp != 0) tb_fail($sformatf("%s: write presented in the first cycle after reset: response %0d", what, resp));
endtask

// reset falls between clock edges
task automatic reset_now();
  @(posedge clk);
  #0.4;
  reset_assert();
  repeat (5) @(posedge clk);
endtask

// after a reset the block holds no table: nothing accepted before initialisation, then an empty table
task automatic reset_recover(input string what, input bit fresh = 1);
  bit [31:0] value;
  bit [47:0] rsp;
  int status;
  csr_read(R_STATUS, value);
  if (fresh && (value & (ST_INITIALISED | ST_INIT_BUSY | ST_ENGINE_BUSY)))
    tb_fail($sformatf("%s: STATUS %08h after reset", what, value));
  init_table(1);
  for (int i = 0; i < 8; i++) begin
    bit family = i % 2;
    lookup_key(family, random_bits64() & (family ? '1 : 64'hFFFF_FFFF_0000_0000), rsp);
    if (rsp[43]) tb_fail($sformatf("%s: lookup after initialisation matched %012h in an empty table", what, rsp));
  end
  send_cmd(OP_INSERT, 0, 24, v4(10, 20, 30, 0), 20'h00A24, status);
  expect_status(status, ST_OK, {what, ": first insert after initialisation"});
  expect_answer(0, v4(10, 20, 30, 99), 1, 24, 20'h00A24);
endtask

// intake and the command port stay closed until the table is initialised and enabled
bit closed_watch = 0;

always @(posedge clk)
  if (closed_watch && rst_n && (s_lkp_tready || s_cmd_tready))
    tb_fail($sformatf("cycle %0d: s_lkp_tready %0d, s_cmd_tready %0d before initialisation", cycle, s_lkp_tready,
                      s_cmd_tready));

// One IPv6 address positive at every length looked up every cycle, with hot
// addresses of its /16 between, up to 128 lookups in flight. Reset falls in
// the middle of it, and a register write, a lookup and a command are
// presented in the first cycle after it.
task automatic reset_stream(input int round);
  bit [31:0] value;
  bit [1:0] resp;
  longint accepted, commands, first;
  int id, status;
  string what = $sformatf("reset in a positive stream, round %0d", round);

  csr_write(R_LKP_LIMIT, 128);
  credit_setup(16, 16, 4);
  src_fixed = 1;
  src_fixed_family = 1;
  src_fixed_address = key_address(1, credit_hot[0]);
  src_on = 1;
  for (int i = 0; i < 64; i++) credit_push(credit_hot[i%16]);
  repeat ($urandom_range(200, 1500)) @(posedge clk);
  $display("reset meet: %0d lookups in flight when reset falls", sb.inflight.size());
  src_on = 0;
  src_fixed = 0;
  reset_now();

  reset_release();
  closed_watch = 1;
  accepted = lookups_accepted;
  commands = sb.cmd_accepted;
  credit_push(credit_hot[1]);
  post_cmd(OP_INSERT, 1, 48, credit_hot[2] & length_mask(48), 20'h00B48, id);
  csr_write_resp(R_PROBE_POOL, POOL_MIN, 4'hF, resp);
  if (resp != 0) tb_fail($sformatf("%s: PROBE_POOL written in the first cycle after reset: response %0d", what, resp));
  csr_expect(R_PROBE_POOL, POOL_MIN, "PROBE_POOL written in the first cycle after reset");
  csr_expect(R_LKP_LIMIT, 24, "LKP_LIMIT after reset");
  csr_read(R_STATUS, value);
  if (value & (ST_INITIALISED | ST_INIT_BUSY | ST_ENGINE_BUSY)) tb_fail($sformatf("%s: STATUS %08h", what, value));

  csr_write(R_FCNT_BASE, fcnt_base);
  csr_write(R_LCNT_BASE, lcnt_base);
  csr_write(R_CTRL, CTRL_INIT | CTRL_INIT_SKIP_CNT);
  wait_initialised();
  closed_watch = 0;
  if (lookups_accepted != accepted || sb.cmd_accepted != commands)
    tb_fail($sformatf("%s: %0d lookups and %0d commands accepted before the table was enabled", what,
                      lookups_accepted - accepted, sb.cmd_accepted - commands));
  model.clear();
  csr_write(R_CTRL, CTRL_LOOKUP_EN | CTRL_UPDATE_EN);
  wait_status(id, status);
  expect_status(status, ST_OK, {what, ": insert presented in the first cycle after reset"});
  drain();

  // the same stream at the smallest pool, which a credit kept from before reset would stop
  pool_allowed = POOL_MIN;
  pool_peak = 0;
  pool_watch = 1;
  csr_write(R_LKP_LIMIT, 128);
  credit_setup(16, 16, 4);
  first = lookups_accepted;
  src_fixed = 1;
  src_fixed_address = key_address(1, credit_hot[0]);
  src_on = 1;
  for (int i = 0; i < 64; i++) credit_push(credit_hot[i%16]);
  while (lookups_accepted - first < 300) @(posedge clk);
  src_on = 0;
  src_fixed = 0;
  drain();
  $display("reset meet: %0d lookups after reset at pool %0d, most held at an acceptance, its 48 included, %0d",
           lookups_accepted - first, POOL_MIN, pool_peak);
  pool_watch = 0;
  pool_set(POOL_MAX);
  csr_write(R_LKP_LIMIT, 24);
endtask

task automatic t_reset_meet();
  bit [31:0] value;
  int id, status;

  if ($test$plusargs("STREAM")) begin
    init_table(1);
    rsp_stall_percent = 0;
    sts_stall_percent = 0;
    for (int round = 0; round < 3; round++) reset_stream(round);
    return;
  end

  // reset during initialisation with the counter regions being zeroed
  csr_write(R_FCNT_BASE, fcnt_base);
  csr_write(R_LCNT_BASE, lcnt_base);
  csr_write(R_CTRL, CTRL_INIT);
  do begin
    @(posedge clk);
  end while (!(m_axi_awvalid || m_axi_wvalid));
  repeat ($urandom_range(10, 2000)) @(posedge clk);
  csr_read(R_STATUS, value);
  if (!(value & ST_INIT_BUSY)) tb_fail($sformatf("STATUS %08h without INIT_BUSY while zeroing", value));
  reset_now();
  reset_first_write(R_DEFAULT_NH_V4, 32'h0001_2345, "during initialisation");
  csr_expect(R_DEFAULT_NH_V4, 32'h0001_2345, "DEFAULT_NH_V4 written in the first cycle after reset");
  reset_recover("reset during initialisation");

  // reset in the middle of a /0 walk under lookups
  gen.nest_percent = 50;
  fill_routes(60);
  start_lookups(0, 50);
  post_cmd(OP_INSERT, 1, 0, 0, 20'h00F06, id);
  while (sb.pending.size() == 0) @(posedge clk);
  repeat ($urandom_range(1000, 20000)) @(posedge clk);
  csr_read(R_STATUS, value);
  if (!(value & ST_ENGINE_BUSY)) tb_fail($sformatf("STATUS %08h without ENGINE_BUSY during a /0 walk", value));
  reset_now();
  src_on = 0;
  reset_first_write(R_CTRL, CTRL_INIT | CTRL_INIT_SKIP_CNT, "during a /0 walk");
  repeat (50) @(posedge clk);
  csr_read(R_STATUS, value);
  if (!(value & (ST_INIT_BUSY | ST_INITIALISED)))
    tb_fail($sformatf("STATUS %08h: CTRL.INIT written in the first cycle after reset did not start", value));
  wait_initialised();
  model.clear();
  csr_write(R_CTRL, CTRL_LOOKUP_EN | CTRL_UPDATE_EN);
  begin
    bit [47:0] rsp;
    lookup_key(1, random_bits64(), rsp);
    if (rsp[43]) tb_fail($sformatf("IPv6 lookup after a reset in a /0 walk and initialisation matched: %012h", rsp));
  end
  csr_write(R_CTRL, 0);
  reset_recover("reset during a /0 walk", 0);

  // reset while the engine rebuilds a bad index entry
  begin
    bit [127:0] word;
    bit [47:0] rsp;
    bit [15:0] top;
    bit [63:0] prefix = v4(172, 20, 0, 0);
    send_cmd(OP_INSERT, 0, 28, v4(172, 20, 5, 16), 20'h00C28, status);
    expect_status(status, ST_OK, "insert before the repair");
    top = prefix[63:48];
    u_mem.fixed_latency = 1;
    idx_break(0, top, word);
    lookup_key(0, v4(172, 20, 5, 17), rsp);
    repeat ($urandom_range(5, 60)) @(posedge clk);
    csr_read(R_STATUS, value);
    $display("reset meet: STATUS %08h when reset meets the repair", value);
    reset_now();
    u_mem.fixed_latency = 0;
    sb.error_region.delete();
    reset_first_write(R_ERR_IRQ_EN, 32'hFF, "during a repair");
    csr_expect(R_ERR_IRQ_EN, 32'hFF, "ERR_IRQ_EN written in the first cycle after reset");
    csr_expect(R_ERR_STATUS, 0, "ERR_STATUS after reset");
    if (irq !== 0) tb_fail("irq high after reset with ERR_STATUS clear");
    csr_write(R_ERR_IRQ_EN, 0);
    reset_recover("reset during an index repair");
  end
endtask

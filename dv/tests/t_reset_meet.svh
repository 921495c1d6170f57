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

task automatic t_reset_meet();
  bit [31:0] value;
  int id, status;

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

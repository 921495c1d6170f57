// registers through AXI4-Lite, statistics and the interrupt

typedef struct {
  bit [11:0] addr;
  string name;
  bit [31:0] reset;
  bit [31:0] writable;
} reg_desc_t;

task automatic t_regs();
  reg_desc_t regs[$];
  bit [31:0] value, expected;
  bit [1:0] resp;
  bit [11:0] unmapped[$] = '{12'h038, 12'h03C, 12'h050, 12'h05C, 12'h070, 12'h07C, 12'h084,
                             12'h0FC, 12'h194, 12'h200, 12'h7F0, 12'hFFC};
  jl_tb_fmt_pkg::seed_rows_t seeds = jl_tb_fmt_pkg::seed_default_rows();
  jl_tb_fmt_pkg::hash_t committed;
  int status, id;
  int lkp_limits[$] = '{0, 1, 7, 8, 9, 24, 127, 128, 129, 255};

  regs.push_back('{R_ID, "ID", 32'h4A4C504D, 0});
  regs.push_back('{R_VERSION, "VERSION", 32'h00010000, 0});
  regs.push_back('{R_CTRL, "CTRL", 0, 32'h3});
  regs.push_back('{R_STATUS, "STATUS", 0, 0});
  regs.push_back('{R_ERR_STATUS, "ERR_STATUS", 0, 0});
  regs.push_back('{R_ERR_IRQ_EN, "ERR_IRQ_EN", 0, 32'hFF});
  regs.push_back('{R_DEFAULT_NH_V4, "DEFAULT_NH_V4", 0, 32'hFFFFF});
  regs.push_back('{R_DEFAULT_NH_V6, "DEFAULT_NH_V6", 0, 32'hFFFFF});
  regs.push_back('{R_WRITE_SHARE, "WRITE_SHARE", 16, 32'hFF});
  regs.push_back('{R_KICK_LIMIT, "KICK_LIMIT", 3, 32'h3F});
  regs.push_back('{R_PROBE_POOL, "PROBE_POOL", 512, 32'h7FF});
  regs.push_back('{R_FCNT_BASE, "FCNT_BASE", 0, 32'hFFFF_FFE0});
  regs.push_back('{R_LCNT_BASE, "LCNT_BASE", 32'h0040_0000, 32'hFFFF_FF00});
  regs.push_back('{R_LKP_LIMIT, "LKP_LIMIT", 24, 32'hFF});
  regs.push_back('{R_SEED_ROW, "SEED_ROW", 0, 32'h7F});
  regs.push_back('{R_LOG_COUNT, "LOG_COUNT", 0, 0});
  regs.push_back('{R_LOG_OVERFLOW, "LOG_OVERFLOW", 0, 0});
  regs.push_back('{R_LOG_WORD0, "LOG_WORD0", 0, 0});

  // reset values
  foreach (regs[i]) csr_expect(regs[i].addr, regs[i].reset, {regs[i].name, " at reset"});
  for (int a = 'h100; a <= 'h190; a += 4) csr_expect(12'(a), 0, $sformatf("statistic %03h at reset", a));

  // access types: ones, zeros, a pattern, then the reset value back
  foreach (regs[i]) begin
    bit [31:0] patterns[3];
    if (regs[i].addr == R_CTRL) continue;
    patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5C3_5A3C};
    foreach (patterns[p]) begin
      csr_write_resp(regs[i].addr, patterns[p], 4'hF, resp);
      if (resp != 0) tb_fail($sformatf("write of %s: response %0d", regs[i].name, resp));
      expected = regs[i].writable ? (patterns[p] & regs[i].writable) : regs[i].reset;
      // a pool above the largest the 1,024-cycle bound allows is stored as that,
      // and so is a lookup limit above the 128 reorder slots
      if (regs[i].addr == R_PROBE_POOL && expected > 512) expected = 512;
      if (regs[i].addr == R_LKP_LIMIT && expected > 128) expected = 128;
      csr_expect(regs[i].addr, expected, $sformatf("%s after writing %08h", regs[i].name, patterns[p]));
    end
    csr_write(regs[i].addr, regs[i].reset);
  end

  // LKP_LIMIT around its limits; values below 8 read back as written, and
  // t_backpressure checks that they act as 8
  foreach (lkp_limits[i]) begin
    csr_write(R_LKP_LIMIT, lkp_limits[i]);
    expected = lkp_limits[i] > 128 ? 128 : lkp_limits[i];
    csr_expect(R_LKP_LIMIT, expected, $sformatf("LKP_LIMIT after writing %0d", lkp_limits[i]));
  end
  csr_write(R_LKP_LIMIT, 40);
  csr_write_resp(R_LKP_LIMIT, 32'h0000_4000, 4'b0010, resp);
  csr_expect(R_LKP_LIMIT, 40, "LKP_LIMIT after a write of byte 1 only");
  csr_write(R_LKP_LIMIT, 24);

  // CTRL without the INIT bit, which would start an initialisation
  csr_write(R_CTRL, 32'hFFFF_FFFB);
  csr_expect(R_CTRL, 32'hB, "CTRL after writing every bit but INIT");
  csr_write(R_CTRL, 0);
  csr_expect(R_CTRL, 0, "CTRL after writing 0");

  // byte strobes
  csr_write(R_DEFAULT_NH_V4, 32'h000A_BCDE);
  csr_write_resp(R_DEFAULT_NH_V4, 32'h0003_1200, 4'b0010, resp);
  csr_expect(R_DEFAULT_NH_V4, 32'h000A_12DE, "DEFAULT_NH_V4 after a write of byte 1");
  csr_write_resp(R_DEFAULT_NH_V4, 32'h0007_0000, 4'b0100, resp);
  csr_expect(R_DEFAULT_NH_V4, 32'h0007_12DE, "DEFAULT_NH_V4 after a write of byte 2");
  csr_write_resp(R_LCNT_BASE, 32'h1234_5678, 4'b1000, resp);
  csr_expect(R_LCNT_BASE, 32'h1240_0000, "LCNT_BASE after a write of byte 3");
  csr_write(R_LCNT_BASE, 32'h0040_0000);
  csr_write(R_DEFAULT_NH_V4, 0);

  // address and data in every order
  for (int order = 0; order < 3; order++) begin
    csr_order = order;
    csr_write(R_DEFAULT_NH_V6, 32'h1000 + order);
    csr_expect(R_DEFAULT_NH_V6, 32'h1000 + order, $sformatf("DEFAULT_NH_V6 written in order %0d", order));
  end
  csr_order = -1;
  csr_write(R_DEFAULT_NH_V6, 0);

  // unmapped addresses
  foreach (unmapped[i]) begin
    csr_read_resp(unmapped[i], value, resp);
    if (resp != 2'b10 || value != 0)
      tb_fail($sformatf("read of unmapped %03h: %08h response %0d, expected 0 and SLVERR", unmapped[i], value, resp));
    csr_write_resp(unmapped[i], 32'hFFFF_FFFF, 4'hF, resp);
    if (resp != 2'b10) tb_fail($sformatf("write of unmapped %03h: response %0d", unmapped[i], resp));
  end

  // seed window: the reset table, a commit, and a refused commit
  for (int row = 0; row < 72; row++) begin
    bit [95:0] read_back;
    csr_write(R_SEED_ROW, row);
    csr_read(R_SEED_DATA0, read_back[31:0]);
    csr_read(R_SEED_DATA1, read_back[63:32]);
    csr_read(R_SEED_DATA2, read_back[95:64]);
    if (read_back[86:0] !== seeds[row] || read_back[95:87] !== 0)
      tb_fail($sformatf("seed row %0d reads %h, expected %h", row, read_back[86:0], seeds[row]));
  end
  csr_write(R_SEED_ROW, 33);
  csr_write(R_SEED_DATA0, 32'h1111_2222);
  csr_write(R_SEED_DATA1, 32'h3333_4444);
  csr_expect(R_SEED_DATA0, seeds[33][31:0], "seed row 33 before the commit");
  csr_write_resp(R_SEED_DATA2, 32'hFF55_5555, 4'hF, resp);
  if (resp != 0) tb_fail($sformatf("seed commit with the block idle: response %0d", resp));
  committed = jl_tb_fmt_pkg::seed_in_force(33, {23'h55_5555, 32'h3333_4444, 32'h1111_2222});
  csr_expect(R_SEED_DATA0, committed[31:0], "seed row 33 word 0 after the commit");
  csr_expect(R_SEED_DATA1, committed[63:32], "seed row 33 word 1 after the commit");
  csr_expect(R_SEED_DATA2, 32'(committed[86:64]), "seed row 33 word 2 after the commit");
  for (int en = 1; en <= 3; en++) begin
    csr_write(R_CTRL, en);
    csr_write(R_SEED_DATA0, 32'hDEAD_BEEF);
    csr_write_resp(R_SEED_DATA2, 32'h0, 4'hF, resp);
    if (resp != 2'b10) tb_fail($sformatf("seed commit with CTRL %0d: response %0d, expected SLVERR", en, resp));
    csr_expect(R_SEED_DATA0, committed[31:0], $sformatf("seed row 33 after a refused commit, CTRL %0d", en));
  end
  csr_write(R_CTRL, 0);

  // back to the reset seeds for the traffic below
  csr_write(R_SEED_DATA0, seeds[33][31:0]);
  csr_write(R_SEED_DATA1, seeds[33][63:32]);
  csr_write(R_SEED_DATA2, 32'(seeds[33][86:64]));
  csr_expect(R_SEED_DATA2, 32'(seeds[33][86:64]), "seed row 33 restored");

  // statistics after a known pattern
  init_table(1);
  csr_write(R_STAT_CTRL, 1);
  sb.clear_stats();
  lookups_accepted = 0;
  csr_write(R_DEFAULT_NH_V4, 32'h77);
  send_cmd(OP_INSERT, 0, 8, v4(10, 0, 0, 0), 20'h8, status);
  send_cmd(OP_INSERT, 0, 24, v4(10, 1, 2, 0), 20'h24, status);
  send_cmd(OP_INSERT, 1, 48, 64'h2001_0db8_0001_0000, 20'h48, status);
  send_cmd(OP_INSERT, 1, 12, 64'h2000_0000_0000_0000, 20'h12, status);
  send_cmd(OP_INSERT, 0, 24, v4(10, 1, 2, 0), 20'h99, status);
  send_cmd(OP_DELETE, 0, 16, v4(10, 1, 0, 0), 0, status);
  send_cmd(OP_MODIFY, 0, 8, v4(10, 0, 0, 0), 20'h9, status);
  send_cmd(OP_MODIFY, 1, 64, 64'h1, 20'h9, status);
  send_raw(cmd_data(9, 0, 0, 0, 0, 16'h0909), status);
  send_raw(cmd_data(OP_CLEAR, 0, 0, 0, 0, 16'h0404), status);
  send_cmd(OP_INSERT, 0, 28, v4(10, 1, 2, 16), 20'h28, status);
  send_cmd(OP_DELETE, 0, 28, v4(10, 1, 2, 16), 0, status);
  for (int i = 0; i < 40; i++) begin
    bit [47:0] rsp;
    case (i % 5)
      0: lookup_key(0, v4(10, 1, 2, i), rsp);
      1: lookup_key(0, v4(10, 9, 2, i), rsp);
      2: lookup_key(0, v4(11, 1, 2, i), rsp);
      3: lookup_key(1, 64'h2001_0db8_0001_0000 | i, rsp);
      default: lookup_key(1, 64'h2009_0000_0000_0000 | i, rsp);
    endcase
  end
  drain();
  csr_expect(R_STAT_BASE + 12'h000, 32'(sb.n_lookups), "statistic lookups accepted");
  csr_expect(R_STAT_BASE + 12'h004, 32'(sb.n_responses), "statistic responses");
  csr_expect(R_STAT_BASE + 12'h008, 32'(sb.n_match_short), "statistic matches of /16 or less");
  csr_expect(R_STAT_BASE + 12'h00C, 32'(sb.n_match_long), "statistic matches longer than /16");
  csr_expect(R_STAT_BASE + 12'h010, 32'(sb.n_default), "statistic default responses");
  csr_expect(R_STAT_BASE + 12'h014, 0, "statistic error responses");
  csr_read(R_STAT_BASE + 12'h088, value);
  if (value > sb.n_lookups) tb_fail($sformatf("%0d lookups without a probe out of %0d", value, sb.n_lookups));
  csr_expect(R_STAT_BASE + 12'h038, 32'(sb.n_cmd_op[1]), "statistic insert commands");
  csr_expect(R_STAT_BASE + 12'h03C, 32'(sb.n_cmd_op[2]), "statistic delete commands");
  csr_expect(R_STAT_BASE + 12'h040, 32'(sb.n_cmd_op[3]), "statistic modify commands");
  csr_expect(R_STAT_BASE + 12'h044, 32'(sb.n_cmd_op[4]), "statistic other commands");
  for (int code = 0; code < 7; code++)
    csr_expect(R_STAT_BASE + 12'h048 + 12'(4 * code), 32'(sb.n_status[code]),
               $sformatf("statistic of status %s", status_name(code)));
  for (int a = 'h164; a <= 'h184; a += 4)
    if (a != 'h168 && a != 'h164) csr_expect(12'(a), 0, $sformatf("statistic %03h with no errors", a));
  csr_read(R_STAT_BASE + 12'h068, value);
  if (value > 3) tb_fail($sformatf("longest relocation chain %0d above the limit", value));

  // clearing every statistic
  csr_write(R_STAT_CTRL, 1);
  for (int a = 'h100; a <= 'h18C; a += 4) csr_expect(12'(a), 0, $sformatf("statistic %03h after STAT_CTRL", a));
  csr_expect(R_STAT_CTRL, 0, "STAT_CTRL reads");

  // interrupt enable without an error
  csr_write(R_ERR_IRQ_EN, 32'hFF);
  repeat (4) @(posedge clk);
  if (irq !== 0) tb_fail("irq high with ERR_STATUS clear");

  // a counter memory error raises MEM_ERR and the interrupt
  u_mem.inject_read_error_nth(u_mem.read_count);
  sb.auto_model = 0;
  send_cmd(OP_INSERT, 0, 30, v4(10, 1, 2, 4), 20'h30, status);
  sb.auto_model = 1;
  u_mem.clear_errors();
  expect_status(status, ST_MEM_ERROR, "insert with a counter read error");
  repeat (4) @(posedge clk);
  csr_expect(R_ERR_STATUS, 32'h20, "ERR_STATUS after a counter memory error");
  if (irq !== 1) tb_fail("irq low with MEM_ERR set and enabled");
  csr_write(R_ERR_IRQ_EN, 32'hDF);
  repeat (4) @(posedge clk);
  if (irq !== 0) tb_fail("irq high with MEM_ERR disabled");
  csr_write(R_ERR_IRQ_EN, 32'h20);
  csr_write(R_ERR_STATUS, 32'hDF);
  csr_expect(R_ERR_STATUS, 32'h20, "ERR_STATUS after writing ones to other bits");
  repeat (4) @(posedge clk);
  if (irq !== 1) tb_fail("irq low after clearing other bits");
  csr_write(R_ERR_STATUS, 32'h20);
  csr_expect(R_ERR_STATUS, 0, "ERR_STATUS after clearing MEM_ERR");
  repeat (4) @(posedge clk);
  if (irq !== 0) tb_fail("irq high after clearing MEM_ERR");
  csr_write(R_ERR_IRQ_EN, 0);
  csr_expect(R_LOG_COUNT, 1, "LOG_COUNT after one error");
  csr_read(R_LOG_WORD1, value);
  csr_expect(R_LOG_COUNT, 0, "LOG_COUNT after the pop");

  // a running command refuses a seed commit with both enables clear
  post_cmd(OP_INSERT, 1, 0, 0, 20'h6, id);
  while (sb.pending.size() == 0) @(posedge clk);
  repeat (100) @(posedge clk);
  csr_write(R_CTRL, 0);
  csr_read(R_STATUS, value);
  if (!(value & ST_ENGINE_BUSY)) tb_fail($sformatf("STATUS %08h without ENGINE_BUSY during a /0 insert", value));
  csr_write(R_SEED_ROW, 40);
  csr_write(R_SEED_DATA0, ~seeds[40][31:0]);
  csr_write(R_SEED_DATA1, seeds[40][63:32]);
  csr_write_resp(R_SEED_DATA2, 32'(seeds[40][86:64]), 4'hF, resp);
  if (resp != 2'b10) tb_fail($sformatf("seed commit with the engine busy: response %0d, expected SLVERR", resp));
  csr_expect(R_SEED_DATA0, seeds[40][31:0], "seed row 40 after a refused commit");
  wait_status(id, status);
  expect_status(status, ST_OK, "insert of the IPv6 /0 with UPDATE_EN cleared while it ran");
  csr_expect(R_STATUS, ST_INITIALISED, "STATUS after the command", ST_INITIALISED | ST_ENGINE_BUSY | ST_INIT_BUSY);
endtask

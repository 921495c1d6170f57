// directed lookups on a handful of routes of both families

// answer of one lookup compared with a value given by the test
task automatic expect_answer(input bit family, input bit [63:0] key, input bit match, input int length,
                             input bit [19:0] next_hop);
  bit [47:0] rsp;
  bit [19:0] want_nh = match ? next_hop : default_nh[family];
  lookup_key(family, key, rsp);
  if (rsp[43] !== match || rsp[44] !== !match || rsp[45] !== 0 || int'(rsp[42:36]) != (match ? length : 0) ||
      rsp[35:16] !== want_nh)
    tb_fail($sformatf("v%0d %016h: response %012h, expected match %0d /%0d nh %05h", family ? 6 : 4, key,
                      rsp, match, length, want_nh));
endtask

task automatic expect_status(input int status, input int expected, input string what);
  if (status != expected)
    tb_fail($sformatf("%s: status %s, expected %s", what, status_name(status), status_name(expected)));
endtask

function automatic bit [63:0] v4(int a, int b, int c, int d);
  return {a[7:0], b[7:0], c[7:0], d[7:0], 32'd0};
endfunction

task automatic t_smoke();
  int status;
  bit [63:0] v6_base = 64'h2001_0db8_0000_0000;

  init_table($test$plusargs("SKIP_CNT"));

  // zeroing reached both counter regions, checked where the memory starts random
  if (!$test$plusargs("SKIP_CNT") && u_mem.random_fill)
    for (int i = 0; i < 4000; i++) begin
      bit [31:0] addr = i % 2 ? lcnt_base + 32 * $urandom_range(32'h0010_0000 - 1)
                              : fcnt_base + 32 * $urandom_range(32 * (1 << BF_WORD_AW) - 1);
      if (!u_mem.written(addr) || u_mem.read_beat(addr) != 0)
        tb_fail($sformatf("counter beat %08h not zeroed by initialisation", addr));
    end
  csr_write(R_DEFAULT_NH_V4, 32'h0000_4444);
  csr_write(R_DEFAULT_NH_V6, 32'h0000_6666);

  // empty table
  for (int i = 0; i < 16; i++) begin
    expect_answer(0, random_bits64() & length_mask(32), 0, 0, 0);
    expect_answer(1, random_bits64(), 0, 0, 0);
  end

  // IPv4 /8 /16 /24 /32
  send_cmd(OP_INSERT, 0, 8, v4(10, 0, 0, 0), 20'h00008, status);
  expect_status(status, ST_OK, "insert 10/8");
  send_cmd(OP_INSERT, 0, 16, v4(10, 1, 0, 0), 20'h00016, status);
  expect_status(status, ST_OK, "insert 10.1/16");
  send_cmd(OP_INSERT, 0, 24, v4(10, 1, 2, 0), 20'h00024, status);
  expect_status(status, ST_OK, "insert 10.1.2/24");
  send_cmd(OP_INSERT, 0, 32, v4(10, 1, 2, 3), 20'h00032, status);
  expect_status(status, ST_OK, "insert 10.1.2.3/32");

  expect_answer(0, v4(10, 1, 2, 3), 1, 32, 20'h00032);
  expect_answer(0, v4(10, 1, 2, 4), 1, 24, 20'h00024);
  expect_answer(0, v4(10, 1, 3, 4), 1, 16, 20'h00016);
  expect_answer(0, v4(10, 2, 3, 4), 1, 8, 20'h00008);
  expect_answer(0, v4(11, 1, 2, 3), 0, 0, 0);
  expect_answer(1, v4(10, 1, 2, 3), 0, 0, 0);

  // IPv6 /16 /48 /64
  send_cmd(OP_INSERT, 1, 16, v6_base & length_mask(16), 20'h60016, status);
  expect_status(status, ST_OK, "insert 2001::/16");
  send_cmd(OP_INSERT, 1, 48, 64'h2001_0db8_0001_0000, 20'h60048, status);
  expect_status(status, ST_OK, "insert 2001:db8:1::/48");
  send_cmd(OP_INSERT, 1, 64, 64'h2001_0db8_0001_0002, 20'h60064, status);
  expect_status(status, ST_OK, "insert 2001:db8:1:2::/64");

  expect_answer(1, 64'h2001_0db8_0001_0002, 1, 64, 20'h60064);
  expect_answer(1, 64'h2001_0db8_0001_0003, 1, 48, 20'h60048);
  expect_answer(1, 64'h2001_0db9_0001_0002, 1, 16, 20'h60016);
  expect_answer(1, 64'h3001_0db8_0001_0002, 0, 0, 0);

  // /0 of each family
  send_cmd(OP_INSERT, 0, 0, 0, 20'h40000, status);
  expect_status(status, ST_OK, "insert v4 /0");
  expect_answer(0, v4(11, 1, 2, 3), 1, 0, 20'h40000);
  expect_answer(0, v4(10, 1, 2, 4), 1, 24, 20'h00024);
  expect_answer(1, 64'h3001_0db8_0001_0002, 0, 0, 0);
  send_cmd(OP_INSERT, 1, 0, 0, 20'h60000, status);
  expect_status(status, ST_OK, "insert v6 /0");
  expect_answer(1, 64'h3001_0db8_0001_0002, 1, 0, 20'h60000);

  // random lookups against the model
  for (int i = 0; i < 200; i++) begin
    bit [47:0] rsp;
    bit family = 1'($urandom);
    lookup(family, key_address(family, random_key(family)), rsp);
  end

  // delete back to an empty table
  send_cmd(OP_DELETE, 0, 24, v4(10, 1, 2, 0), 0, status);
  expect_status(status, ST_OK, "delete 10.1.2/24");
  expect_answer(0, v4(10, 1, 2, 4), 1, 16, 20'h00016);
  expect_answer(0, v4(10, 1, 2, 3), 1, 32, 20'h00032);
  send_cmd(OP_DELETE, 0, 0, 0, 0, status);
  expect_status(status, ST_OK, "delete v4 /0");
  expect_answer(0, v4(11, 1, 2, 3), 0, 0, 0);
  while (model.size() > 0) begin
    jl_route route = model.routes[0];
    send_cmd(OP_DELETE, route.family, route.length, route.prefix, 0, status);
    expect_status(status, ST_OK, {"delete ", route.sprint()});
  end
  csr_write(R_DEFAULT_NH_V4, 32'h0000_0004);
  for (int i = 0; i < 16; i++) begin
    expect_answer(0, v4(10, 1, 2, i), 0, 0, 0);
    expect_answer(1, 64'h2001_0db8_0001_0002 + i, 0, 0, 0);
  end
endtask

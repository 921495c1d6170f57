// status codes, tags and order of commands

task automatic t_cmd_status();
  int status;
  bit [127:0] data;
  bit [47:0] rsp;
  bit [63:0] p24 = v4(192, 168, 7, 0);
  bit [63:0] p48 = 64'h2001_0db8_0042_0000;

  init_table(1);
  csr_write(R_DEFAULT_NH_V4, 32'h0000_0bad);

  send_cmd(OP_INSERT, 0, 24, p24, 20'h11111, status);
  expect_status(status, ST_OK, "insert 192.168.7/24");
  send_cmd(OP_INSERT, 1, 48, p48, 20'h22222, status);
  expect_status(status, ST_OK, "insert 2001:db8:42::/48");

  // malformed commands change nothing
  begin
    bit [127:0] bad[$];
    bad.push_back(cmd_data(0, 0, 24, p24, 20'h33333, 16'hb000));
    bad.push_back(cmd_data(5, 0, 24, p24, 20'h33333, 16'hb001));
    bad.push_back(cmd_data(15, 1, 48, p48, 20'h33333, 16'hb002));
    bad.push_back(cmd_data(OP_INSERT, 0, 33, p24, 20'h33333, 16'hb003));
    bad.push_back(cmd_data(OP_INSERT, 1, 65, p48, 20'h33333, 16'hb004));
    bad.push_back(cmd_data(OP_INSERT, 1, 127, p48, 20'h33333, 16'hb005));
    bad.push_back(cmd_data(OP_INSERT, 0, 24, p24 | 64'h0000_0080_0000_0000, 20'h33333, 16'hb006));
    bad.push_back(cmd_data(OP_INSERT, 0, 32, v4(192, 168, 7, 9) | 64'h1, 20'h33333, 16'hb007));
    bad.push_back(cmd_data(OP_INSERT, 0, 24, p24 | 64'h0000_0000_8000_0000, 20'h33333, 16'hb008));
    bad.push_back(cmd_data(OP_INSERT, 1, 10, 64'h1, 20'h33333, 16'hb009));
    bad.push_back(cmd_data(OP_INSERT, 1, 0, 64'h8000_0000_0000_0000, 20'h33333, 16'hb00a));
    bad.push_back(cmd_data(OP_DELETE, 0, 24, p24 | 64'h0000_0001_0000_0000, 0, 16'hb00b));
    bad.push_back(cmd_data(OP_DELETE, 0, 40, p24, 0, 16'hb00c));
    bad.push_back(cmd_data(OP_MODIFY, 1, 40, p48, 20'h44444, 16'hb00d));
    bad.push_back(cmd_data(OP_MODIFY, 0, 24, p24 | 64'h0000_0000_0000_0100, 20'h44444, 16'hb00e));
    bad.push_back(cmd_data(OP_MODIFY, 1, 80, p48, 20'h44444, 16'hb00f));
    foreach (bad[i]) begin
      send_raw(bad[i], status);
      expect_status(status, ST_BAD_CMD, $sformatf("malformed command %032h", bad[i]));
      if (status_word[cmd_next - 1][15:0] != bad[i][31:16])
        tb_fail($sformatf("malformed command tag %04h came back as %04h", bad[i][31:16],
                          status_word[cmd_next - 1][15:0]));
    end
  end
  expect_answer(0, v4(192, 168, 7, 9), 1, 24, 20'h11111);
  expect_answer(1, 64'h2001_0db8_0042_0001, 1, 48, 20'h22222);

  // EXISTS keeps the installed next hop
  send_cmd(OP_INSERT, 0, 24, p24, 20'h55555, status);
  expect_status(status, ST_EXISTS, "second insert of 192.168.7/24");
  expect_answer(0, v4(192, 168, 7, 9), 1, 24, 20'h11111);
  send_cmd(OP_INSERT, 1, 48, p48, 20'h55555, status);
  expect_status(status, ST_EXISTS, "second insert of 2001:db8:42::/48");

  // NOT_FOUND for a route that is not there
  send_cmd(OP_DELETE, 0, 23, p24 & length_mask(23), 0, status);
  expect_status(status, ST_NOT_FOUND, "delete of 192.168.6/23");
  send_cmd(OP_DELETE, 0, 25, p24, 0, status);
  expect_status(status, ST_NOT_FOUND, "delete of 192.168.7.0/25");
  send_cmd(OP_MODIFY, 0, 24, v4(192, 168, 8, 0), 20'h1, status);
  expect_status(status, ST_NOT_FOUND, "modify of 192.168.8/24");
  send_cmd(OP_DELETE, 1, 24, p24, 0, status);
  expect_status(status, ST_NOT_FOUND, "delete of the IPv6 twin of 192.168.7/24");
  send_cmd(OP_MODIFY, 1, 47, p48, 20'h1, status);
  expect_status(status, ST_NOT_FOUND, "modify of 2001:db8:42::/47");
  send_cmd(OP_DELETE, 0, 8, v4(10, 0, 0, 0), 0, status);
  expect_status(status, ST_NOT_FOUND, "delete of 10/8");
  send_cmd(OP_DELETE, 1, 0, 0, 0, status);
  expect_status(status, ST_NOT_FOUND, "delete of the IPv6 /0");

  // modify changes the answer
  send_cmd(OP_MODIFY, 0, 24, p24, 20'h66666, status);
  expect_status(status, ST_OK, "modify 192.168.7/24");
  expect_answer(0, v4(192, 168, 7, 200), 1, 24, 20'h66666);
  send_cmd(OP_MODIFY, 1, 48, p48, 20'h77777, status);
  expect_status(status, ST_OK, "modify 2001:db8:42::/48");
  expect_answer(1, 64'h2001_0db8_0042_ffff, 1, 48, 20'h77777);

  // clear entry of a clean entry
  data = '0;
  data[3:0] = OP_CLEAR;
  data[31:16] = 16'hc1ea;
  data[66:64] = 3'd5;
  data[80:67] = 14'(HT_BUCKET_AW < 14 ? (1 << HT_BUCKET_AW) - 1 : 14'h1234);
  data[82:81] = 2'd3;
  send_raw(data, status);
  expect_status(status, ST_NOT_FOUND, "clear entry of a clean entry");
  if (HT_BUCKET_AW < 14) begin
    data[80:67] = 14'(1 << HT_BUCKET_AW);
    send_raw(data, status);
    expect_status(status, ST_BAD_CMD, "clear entry above the bucket depth");
  end

  // reserved fields are ignored
  data = cmd_data(OP_INSERT, 0, 16, v4(172, 16, 0, 0), 20'h88888, 16'h5eed);
  data[15:12] = 4'hF;
  data[63:52] = 12'hABC;
  send_raw(data, status);
  expect_status(status, ST_OK, "insert with reserved bits set");
  expect_answer(0, v4(172, 16, 9, 9), 1, 16, 20'h88888);
  data = cmd_data(OP_DELETE, 0, 16, v4(172, 16, 0, 0), 20'hFFFFF, 16'h5eee);
  data[15:12] = 4'h5;
  data[63:52] = 12'hFFF;
  send_raw(data, status);
  expect_status(status, ST_OK, "delete with reserved bits and a next hop");
  expect_answer(0, v4(172, 16, 9, 9), 0, 0, 0);

  // a burst of commands back to back: statuses in order with their own tags
  sts_stall_percent = 60;
  for (int i = 0; i < 60; i++) begin
    int op = $urandom_range(1, 4);
    int id;
    jl_route route = model.pick();
    bit [15:0] tag = 16'($urandom);
    if (op == OP_INSERT || route == null) route = gen.next(model);
    if (op == OP_CLEAR) data = cmd_data(OP_CLEAR, 0, 0, 0, 0, tag);
    else data = cmd_data(op, route.family, route.length, route.prefix, 20'($urandom), tag);
    if (i % 7 == 3) data[3:0] = 4'($urandom_range(5, 15));
    post_raw(data, id);
  end
  wait_cmds();
  sts_stall_percent = 30;
  for (int i = 0; i < 100; i++) begin
    bit family = 1'($urandom);
    lookup(family, key_address(family, random_key(family)), rsp);
  end
endtask

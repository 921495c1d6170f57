// IPv4 and IPv6 routes with equal key bits never answer each other

task automatic t_equal_low_bits();
  int lengths[$] = '{0, 1, 8, 15, 16, 17, 20, 24, 31, 32};
  int status;

  init_table(1);
  csr_write(R_DEFAULT_NH_V4, 32'h0000_0a44);
  csr_write(R_DEFAULT_NH_V6, 32'h0000_0a66);

  // a twin pair at every length, only IPv4 installed first
  foreach (lengths[i]) begin
    bit [63:0] prefix = v4($urandom_range(255), $urandom_range(255), $urandom_range(255),
                           $urandom_range(255)) & length_mask(lengths[i]);
    bit [63:0] below = random_bits64() & ~length_mask(lengths[i]);

    send_cmd(OP_INSERT, 0, lengths[i], prefix, 20'h40000 + i, status);
    expect_status(status, ST_OK, $sformatf("insert v4 /%0d", lengths[i]));
    expect_answer(0, (prefix | below) & length_mask(32), 1, lengths[i], 20'h40000 + i);
    expect_answer(1, prefix | below, 0, 0, 0);

    send_cmd(OP_INSERT, 1, lengths[i], prefix, 20'h60000 + i, status);
    expect_status(status, ST_OK, $sformatf("insert v6 /%0d", lengths[i]));
    expect_answer(0, (prefix | below) & length_mask(32), 1, lengths[i], 20'h40000 + i);
    expect_answer(1, prefix | below, 1, lengths[i], 20'h60000 + i);

    send_cmd(OP_DELETE, 0, lengths[i], prefix, 0, status);
    expect_status(status, ST_OK, $sformatf("delete v4 /%0d", lengths[i]));
    expect_answer(0, (prefix | below) & length_mask(32), 0, 0, 0);
    expect_answer(1, prefix | below, 1, lengths[i], 20'h60000 + i);

    // the wrong family's twin is not there to delete or modify
    send_cmd(OP_DELETE, 0, lengths[i], prefix, 0, status);
    expect_status(status, ST_NOT_FOUND, "delete of the removed v4 twin");
    send_cmd(OP_MODIFY, 0, lengths[i], prefix, 20'h1, status);
    expect_status(status, ST_NOT_FOUND, "modify of the removed v4 twin");

    send_cmd(OP_DELETE, 1, lengths[i], prefix, 0, status);
    expect_status(status, ST_OK, $sformatf("delete v6 /%0d", lengths[i]));
  end

  // many twin pairs installed together with different next hops
  for (int i = 0; i < 120; i++) begin
    int length = $urandom_range(32);
    bit [63:0] prefix = random_bits64() & length_mask(length);
    bit [19:0] old;
    if (model.find(0, length, prefix, old) || model.find(1, length, prefix, old)) continue;
    post_cmd(OP_INSERT, 0, length, prefix, 20'($urandom), status);
    post_cmd(OP_INSERT, 1, length, prefix, 20'($urandom), status);
    if (i % 3 == 0) post_cmd(OP_INSERT, 1, length + 8 + $urandom_range(24), prefix | (random_bits64() & ~length_mask(length)) & length_mask(length + 8), 20'($urandom), status);
  end
  wait_cmds();

  // lookups to both families at the same key bits
  for (int i = 0; i < 400; i++) begin
    jl_route route = model.pick();
    bit [63:0] key = route.prefix | (random_bits64() & ~length_mask(route.length));
    bit [47:0] rsp;
    lookup(0, key_address(0, key & length_mask(32)), rsp);
    lookup(1, key_address(1, key), rsp);
  end

  // the same under full-rate random traffic with half the IPv6 twins gone
  start_lookups(0, 80);
  foreach (model.routes[i]) begin
    int id;
    if (model.routes[i].family && $urandom_range(1))
      post_cmd(OP_DELETE, 1, model.routes[i].length, model.routes[i].prefix, 0, id);
  end
  wait_cmds();
  repeat (3000) @(posedge clk);
  stop_lookups();
endtask

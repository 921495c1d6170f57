// status of insert, delete and modify beside, on and near uncorrectable hash-table entries

// one command, the status compared, the hash table checked for no change when it must not move
task automatic ecc_command(input int op, input test_route_t route, input int expected, input string what);
  int status, changed;
  if (expected != ST_OK) u_backdoor.ht_snapshot();
  send_cmd(op, route.family, route.length, route.prefix, op == OP_DELETE ? 20'd0 : route.next_hop, status);
  if (status != expected)
    tb_fail($sformatf("%s: %s of v%0d %016h/%0d gave %s, expected %s", what,
                      op == OP_INSERT ? "insert" : op == OP_DELETE ? "delete" : "modify", route.family ? 6 : 4,
                      route.prefix, route.length, status_name(status), status_name(expected)));
  if (expected != ST_OK) begin
    u_backdoor.ht_compare(changed);
    if (changed != 0) tb_fail($sformatf("%s: %s changed %0d hash-table entries", what, status_name(status), changed));
  end

  // follow what the block did, so that later lookups are checked against it
  if (status == ST_OK) begin
    if (op == OP_DELETE) model.take(route.family, route.length, route.prefix);
    else model.put(route.family, route.length, route.prefix, route.next_hop);
  end
endtask

// the engine logged an uncorrectable hash-table error at this entry
task automatic ecc_engine_log(input int bank, input int bucket, input int way, input bit [7:0] code,
                              input string what);
  expect_err_status(ERR_HT_UNCORR, what);
  expect_log(jl_tb_fmt_pkg::JL_RAM_HASH, jl_tb_fmt_pkg::JL_EK_UNCORRECTABLE, jl_tb_fmt_pkg::JL_AGENT_ENGINE,
             jl_tb_fmt_pkg::log_ht_location(bank, bucket, way), code, what);
endtask

// an empty way of the bucket, or -1
task automatic empty_way(input int bank, input int bucket, output int chosen);
  bit [95:0] word;
  chosen = -1;
  for (int w = 3; w >= 0; w--) begin
    u_backdoor.ht_get(bank, w, bucket, word);
    if (word == jl_tb_fmt_pkg::ht_empty()) chosen = w;
  end
endtask

task automatic clear_expect(input int bank, input int bucket, input int way, input int expected, input string what);
  bit [127:0] data = '0;
  int status;
  bit [95:0] word;
  data[3:0] = OP_CLEAR;
  data[11:5] = 7'h7F;
  data[31:16] = 16'hC1EA;
  data[66:64] = bank[2:0];
  data[80:67] = bucket[13:0];
  data[82:81] = way[1:0];
  data[127:83] = '1;
  send_raw(data, status);
  if (status != expected)
    tb_fail($sformatf("%s: clear entry %0d.%0d.%0d gave %s, expected %s", what, bank, bucket, way,
                      status_name(status), status_name(expected)));
  u_backdoor.ht_get(bank, way, bucket, word);
  if (expected == ST_OK && word != jl_tb_fmt_pkg::ht_empty()) tb_fail($sformatf("%s: clear left %h", what, word));
endtask

task automatic ecc_status_case(input bit family, input int length);
  test_route_t route, absent;
  jl_tb_fmt_pkg::hash_t hash;
  int bank, way, bucket, bad_way, other_bank, other_bucket;
  bit [7:0] code;
  string name = $sformatf("v%0d /%0d", family ? 6 : 4, length);

  // a bad entry beside the installed route
  install_fresh(family, length, route);
  locate(route, bank, way, bucket);
  empty_way(bank, bucket, bad_way);
  if (bad_way < 0) begin
    $display("ecc status: %s has no empty way beside it, case left out", name);
    return;
  end
  log_clear();
  ht_break(bank, bad_way, bucket, 1, code);
  route.next_hop = random_next_hop();
  ecc_command(OP_INSERT, route, ST_EXISTS, {name, " installed, bad entry beside"});
  ecc_command(OP_MODIFY, route, ST_OK, {name, " installed, bad entry beside"});
  probe_route(route, 3, 0, {name, " modified beside a bad entry"});
  ecc_command(OP_DELETE, route, ST_OK, {name, " installed, bad entry beside"});

  // now absent, with the bad entry in one of its buckets
  route.next_hop = random_next_hop();
  ecc_command(OP_INSERT, route, ST_ECC_ERROR, {name, " deleted, bad entry in its bucket"});
  ecc_command(OP_MODIFY, route, ST_ECC_ERROR, {name, " deleted, bad entry in its bucket"});
  ecc_command(OP_DELETE, route, ST_ECC_ERROR, {name, " deleted, bad entry in its bucket"});
  ecc_engine_log(bank, bucket, bad_way, code, {name, " commands meeting a bad entry"});
  clear_expect(bank, bucket, bad_way, ST_OK, {name, " bad entry beside"});
  clear_expect(bank, bucket, bad_way, ST_NOT_FOUND, {name, " entry already cleared"});
  ecc_command(OP_INSERT, route, ST_OK, {name, " after the clear"});
  probe_route(route, 3, 0, {name, " inserted after the clear"});

  // the route's own entry is bad: it cannot be found cleanly
  locate(route, bank, way, bucket);
  log_clear();
  ht_break(bank, way, bucket, 1, code);
  ecc_command(OP_INSERT, route, ST_ECC_ERROR, {name, " own entry bad"});
  ecc_command(OP_MODIFY, route, ST_ECC_ERROR, {name, " own entry bad"});
  ecc_command(OP_DELETE, route, ST_ECC_ERROR, {name, " own entry bad"});
  ecc_engine_log(bank, bucket, way, code, {name, " commands on a bad entry"});
  clear_expect(bank, bucket, way, ST_OK, {name, " own entry"});
  model.take(route.family, route.length, route.prefix);
  route.next_hop = random_next_hop();
  ecc_command(OP_INSERT, route, ST_OK, {name, " reinserted after the clear"});
  probe_route(route, 3, 0, {name, " reinserted after the clear"});
  ecc_command(OP_DELETE, route, ST_OK, {name, " reinserted"});

  // absent route, a bad empty way in bucket B and then in bucket A
  for (int side = 1; side >= 0; side--) begin
    fresh_route(family, length, absent);
    hash = jl_tb_fmt_pkg::route_hash(family, length, absent.prefix);
    other_bank = side ? jl_tb_fmt_pkg::ht_bank_b(hash) : jl_tb_fmt_pkg::ht_bank_a(hash);
    other_bucket = side ? jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW) : jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW);
    empty_way(other_bank, other_bucket, bad_way);
    if (bad_way < 0) begin
      $display("ecc status: %s bucket %s has no empty way, case left out", name, side ? "B" : "A");
      continue;
    end
    log_clear();
    ht_break(other_bank, bad_way, other_bucket, 1, code);
    ecc_command(OP_DELETE, absent, ST_ECC_ERROR, $sformatf("%s absent, bad entry in bucket %s", name, side ? "B" : "A"));
    ecc_command(OP_MODIFY, absent, ST_ECC_ERROR, $sformatf("%s absent, bad entry in bucket %s", name, side ? "B" : "A"));
    ecc_command(OP_INSERT, absent, ST_ECC_ERROR, $sformatf("%s absent, bad entry in bucket %s", name, side ? "B" : "A"));
    ecc_engine_log(other_bank, other_bucket, bad_way, code,
                   $sformatf("%s absent, bad entry in bucket %s", name, side ? "B" : "A"));
    probe_route(absent, 2, 0, $sformatf("%s refused beside a bad entry", name));
    clear_expect(other_bank, other_bucket, bad_way, ST_OK, $sformatf("%s bucket %s", name, side ? "B" : "A"));
    ecc_command(OP_DELETE, absent, ST_NOT_FOUND, $sformatf("%s absent after the clear", name));
    ecc_command(OP_MODIFY, absent, ST_NOT_FOUND, $sformatf("%s absent after the clear", name));
  end

  // a single-bit error in the route's own entry is corrected, so the route is found
  install_fresh(family, length, route);
  locate(route, bank, way, bucket);
  u_backdoor.ht_flip(bank, way, bucket, $urandom_range(95));
  route.next_hop = random_next_hop();
  ecc_command(OP_INSERT, route, ST_EXISTS, {name, " own entry with a single-bit error"});
  ecc_command(OP_MODIFY, route, ST_OK, {name, " own entry with a single-bit error"});
  probe_route(route, 2, 0, {name, " modified through a corrected entry"});
  ecc_command(OP_DELETE, route, ST_OK, {name, " own entry with a single-bit error"});
  begin
    int found_bank, found_way, found_bucket;
    bit found;
    u_backdoor.ht_locate(family, length, route.prefix, found, found_bank, found_way, found_bucket);
    if (found) tb_fail($sformatf("%s: route deleted through a corrected entry is still in the table", name));
  end

  // a single-bit error in bucket A corrects and does not stop a command
  fresh_route(family, length, absent);
  hash = jl_tb_fmt_pkg::route_hash(family, length, absent.prefix);
  other_bank = jl_tb_fmt_pkg::ht_bank_a(hash);
  other_bucket = jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW);
  bad_way = $urandom_range(3);
  begin
    int position = $urandom_range(95);
    jl_tb_fmt_pkg::ecc_check_t check;
    u_backdoor.ht_flip(other_bank, bad_way, other_bucket, position);
    ecc_command(OP_DELETE, absent, ST_NOT_FOUND, {name, " absent, single-bit error in bucket A"});
    ecc_command(OP_INSERT, absent, ST_OK, {name, " absent, single-bit error in bucket A"});
    probe_route(absent, 2, 0, {name, " inserted beside a corrected entry"});
    ecc_command(OP_DELETE, absent, ST_OK, {name, " beside a corrected entry"});
    ht_result(other_bank, bad_way, other_bucket, check);
    if (check.result == jl_tb_fmt_pkg::ECC_CORRECTED) u_backdoor.ht_flip(other_bank, bad_way, other_bucket, position);
  end
  log_clear();
endtask

task automatic t_ecc_status();
  int lengths[2][$] = '{'{12, 16, 20, 24, 32}, '{16, 32, 48, 64}};
  test_route_t other;

  init_table(1);
  csr_write(R_DEFAULT_NH_V4, 32'h0000_0E44);
  csr_write(R_DEFAULT_NH_V6, 32'h0000_0E66);
  for (int i = 0; i < 30; i++) begin
    bit family = 1'($urandom);
    install_fresh(family, family ? 40 : 22, other);
  end
  wait_cmds();

  // the test keeps the model and checks every status itself
  sb.auto_model = 0;
  sb.allow_error = 1;
  for (int family = 0; family < 2; family++)
    for (int i = 0; i < lengths[family].size(); i++) ecc_status_case(family, lengths[family][i]);

  // no error left behind: lookups at full rate are all clean and right
  sb.allow_error = 0;
  start_lookups(0, 80);
  repeat (1500) @(posedge clk);
  stop_lookups();
  drain();
  sb.auto_model = 1;
endtask

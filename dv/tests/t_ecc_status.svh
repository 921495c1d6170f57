// status of insert, delete and modify beside, on and near uncorrectable hash-table entries

// the shorter length at which the covering search of a delete stops on an
// uncorrectable entry, or -1 when it finds a clean match or reaches /0 cleanly
task automatic cover_search_stop(input bit family, input int length, input bit [63:0] prefix, output int stop);
  stop = -1;
  if (length > 16) return;
  for (int shorter = length - 1; shorter >= 0; shorter--) begin
    jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(family, shorter, prefix);
    bit matched = 0, bad = 0;
    for (int side = 0; side < 2; side++) begin
      int bank = side ? jl_tb_fmt_pkg::ht_bank_b(hash) : jl_tb_fmt_pkg::ht_bank_a(hash);
      int bucket = side ? jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW) : jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW);
      for (int way = 0; way < 4; way++) begin
        jl_tb_fmt_pkg::ecc_check_t check;
        jl_tb_fmt_pkg::ht_entry_t entry;
        ht_result(bank, way, bucket, check);
        entry = jl_tb_fmt_pkg::ht_unpack(check.data[jl_tb_fmt_pkg::JL_HT_DATA_W-1:0]);
        if (check.result == jl_tb_fmt_pkg::ECC_UNCORRECTABLE) bad = 1;
        else if (entry.valid && entry.family == family && entry.marker_ok && entry.length == shorter &&
                 entry.prefix == (prefix & length_mask(shorter)))
          matched = 1;
      end
    end
    if (matched) return;
    if (bad) begin
      stop = shorter;
      return;
    end
  end
endtask

// the bucket is one of the two candidates of the hash
function automatic bit candidate_bucket(jl_tb_fmt_pkg::hash_t hash, int bank, int bucket);
  return (bank == jl_tb_fmt_pkg::ht_bank_a(hash) && bucket == jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW)) ||
         (bank == jl_tb_fmt_pkg::ht_bank_b(hash) && bucket == jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW));
endfunction

// a bucket of the route at its own length is also read by its covering search
function automatic bit meets_cover_search(bit family, int length, bit [63:0] prefix);
  jl_tb_fmt_pkg::hash_t own = jl_tb_fmt_pkg::route_hash(family, length, prefix);
  if (length > 16) return 0;
  for (int shorter = length - 1; shorter >= 0; shorter--) begin
    jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(family, shorter, prefix);
    if (candidate_bucket(hash, jl_tb_fmt_pkg::ht_bank_a(own), jl_tb_fmt_pkg::ht_bucket_a(own, HT_BUCKET_AW)) ||
        candidate_bucket(hash, jl_tb_fmt_pkg::ht_bank_b(own), jl_tb_fmt_pkg::ht_bucket_b(own, HT_BUCKET_AW)))
      return 1;
  end
  return 0;
endfunction

// one command, the status compared, the hash table checked for no change when it must not move
task automatic ecc_command(input int op, input test_route_t route, input int expected, input string what);
  int status, changed;

  // a found short route is still refused when its covering search meets a bad entry
  if (op == OP_DELETE && expected == ST_OK) begin
    int stop;
    cover_search_stop(route.family, route.length, route.prefix, stop);
    if (stop >= 0) begin
      $display("ecc status: %s, the covering search of the delete stops at /%0d", what, stop);
      expected = ST_ECC_ERROR;
    end
  end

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

// A delete of a short route meets a bad empty way in a bucket of a shorter
// length, so its covering search cannot finish. The route stays, a modify still
// goes through, and after the clear the delete completes.
task automatic cover_search_case(inout test_route_t route, input string name);
  jl_tb_fmt_pkg::hash_t hash;
  int shorter, side, bank, bucket, bad_way = -1, stop, tries;
  bit [7:0] code;
  string what;

  // a bucket of a shorter length, not one of the route's own, with an empty way
  for (tries = 0; tries < 50 && bad_way < 0; tries++) begin
    shorter = $urandom_range(route.length - 1);
    side = $urandom_range(1);
    hash = jl_tb_fmt_pkg::route_hash(route.family, shorter, route.prefix);
    bank = side ? jl_tb_fmt_pkg::ht_bank_b(hash) : jl_tb_fmt_pkg::ht_bank_a(hash);
    bucket = side ? jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW) : jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW);
    if (candidate_bucket(jl_tb_fmt_pkg::route_hash(route.family, route.length, route.prefix), bank, bucket)) continue;
    empty_way(bank, bucket, bad_way);
  end
  if (bad_way < 0) begin
    $display("ecc status: %s has no free way in its covering search, case left out", name);
    return;
  end
  what = $sformatf("%s, bad entry at /%0d bucket %s", name, shorter, side ? "B" : "A");

  log_clear();
  ht_break(bank, bad_way, bucket, 1, code);
  cover_search_stop(route.family, route.length, route.prefix, stop);
  if (stop < 0) tb_fail($sformatf("%s: the planted entry is not in the covering search", what));
  ecc_command(OP_DELETE, route, ST_ECC_ERROR, what);
  ecc_engine_log(bank, bucket, bad_way, code, what);
  probe_route(route, 3, 0, {what, " after the refused delete"});
  route.next_hop = random_next_hop();
  ecc_command(OP_MODIFY, route, ST_OK, what);
  probe_route(route, 3, 0, {what, " after the modify"});

  clear_expect(bank, bucket, bad_way, ST_OK, what);
endtask

// The covering search stops at the first clean match, so a bad entry read
// only below the covering route's length does not stop the delete. The route
// is inserted again at the end.
task automatic cover_found_case(input test_route_t route, input string name);
  test_route_t covering = route;
  int shorter, side, bank, bucket, bad_way = -1, stop, status;
  bit [7:0] code;
  string what;

  // a covering route, and a bucket read only below its length with an empty way
  covering.length = $urandom_range(route.length - 1, 1);
  covering.prefix = route.prefix & length_mask(covering.length);
  covering.next_hop = random_next_hop();
  for (int tries = 0; tries < 50 && bad_way < 0; tries++) begin
    bit read_above = 0;
    shorter = $urandom_range(covering.length - 1);
    side = $urandom_range(1);
    begin
      jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(route.family, shorter, route.prefix);
      bank = side ? jl_tb_fmt_pkg::ht_bank_b(hash) : jl_tb_fmt_pkg::ht_bank_a(hash);
      bucket = side ? jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW) : jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW);
    end
    for (int length = covering.length; length <= route.length; length++)
      if (candidate_bucket(jl_tb_fmt_pkg::route_hash(route.family, length, route.prefix), bank, bucket)) read_above = 1;
    if (!read_above) empty_way(bank, bucket, bad_way);
  end
  if (bad_way < 0) begin
    $display("ecc status: %s has no free way below a covering /%0d, case left out", name, covering.length);
    return;
  end
  what = $sformatf("%s under a /%0d, bad entry at /%0d bucket %s", name, covering.length, shorter, side ? "B" : "A");

  install(covering);
  log_clear();
  ht_break(bank, bad_way, bucket, 1, code);
  cover_search_stop(route.family, route.length, route.prefix, stop);
  if (stop >= 0) tb_fail($sformatf("%s: the covering search stops at /%0d", what, stop));
  ecc_command(OP_DELETE, route, ST_OK, what);
  probe_route(route, 3, 0, {what, " deleted, the covering route answers"});

  // clean up first, as the covering route's own delete would meet the bad entry
  clear_expect(bank, bucket, bad_way, ST_OK, what);
  send_cmd(OP_DELETE, covering.family, covering.length, covering.prefix, 20'd0, status);
  if (status == ST_OK) model.take(covering.family, covering.length, covering.prefix);
  else tb_fail($sformatf("%s: delete of the covering route gave %s", what, status_name(status)));
  install(route);
  log_clear();
endtask

task automatic ecc_status_case(input bit family, input int length);
  test_route_t route, absent;
  jl_tb_fmt_pkg::hash_t hash;
  int bank, way, bucket, bad_way, other_bank, other_bucket;
  bit [7:0] code;
  string name = $sformatf("v%0d /%0d", family ? 6 : 4, length);

  // a bad entry beside the installed route
  // At the reduced table size a short route's bucket can also be a bucket of
  // a shorter length, where the bad entry would stop the delete's covering
  // search. We draw the route again until neither of its buckets is one.
  for (int tries = 0; tries < 200; tries++) begin
    fresh_route(family, length, route);
    if (!meets_cover_search(family, length, route.prefix)) break;
  end
  if (meets_cover_search(family, length, route.prefix)) begin
    $display("ecc status: %s shares a bucket with its covering search at every draw, case left out", name);
    return;
  end
  install(route);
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
  if (length <= 16) begin
    cover_search_case(route, name);
    cover_found_case(route, name);
  end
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

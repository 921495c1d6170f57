// memory errors: SECDED in hash and index entries, filter parity

localparam bit [31:0] ERR_IDX_CORR = 32'h01;
localparam bit [31:0] ERR_IDX_UNCORR = 32'h02;
localparam bit [31:0] ERR_HT_CORR = 32'h04;
localparam bit [31:0] ERR_HT_UNCORR = 32'h08;
localparam bit [31:0] ERR_BF_PARITY = 32'h10;
localparam bit [31:0] ERR_CNT_SAT = 32'h80;

typedef struct {
  bit family;
  int length;
  bit [63:0] prefix;
  bit [19:0] next_hop;
} test_route_t;

// a route under a /16 whose index entry is still empty
task automatic fresh_route(input bit family, input int length, output test_route_t route);
  bit [19:0] next_hop;
  bit [127:0] entry;
  forever begin
    route.family = family;
    route.length = length;
    route.prefix = {$urandom, $urandom} & length_mask(length);
    if (!family) route.prefix[31:0] = 0;
    if (model.find(family, length, route.prefix, next_hop) || model.answer(family, route.prefix).match) continue;
    u_backdoor.idx_get(family, route.prefix[63:48], entry);
    if (entry == jl_tb_fmt_pkg::idx_encode(family, '{default: 0})) break;
  end
  route.next_hop = random_next_hop();
endtask

task automatic install_fresh(input bit family, input int length, output test_route_t route);
  fresh_route(family, length, route);
  install(route);
endtask

task automatic install(input test_route_t route);
  int status;
  send_cmd(OP_INSERT, route.family, route.length, route.prefix, route.next_hop, status);
  if (status != ST_OK) tb_fail($sformatf("insert of %016h/%0d: %s", route.prefix, route.length, status_name(status)));
  else if (!sb.auto_model) model.put(route.family, route.length, route.prefix, route.next_hop);
endtask

function automatic bit [63:0] address_under(test_route_t route);
  return route.prefix | ({$urandom, $urandom} & ~length_mask(route.length));
endfunction

// n lookups under a route, each response compared with the expectation
task automatic probe_route(input test_route_t route, input int n, input bit expect_error, input string what);
  for (int i = 0; i < n; i++) begin
    bit [47:0] rsp;
    bit [63:0] key = address_under(route);
    answer_t want = model.answer(route.family, key);
    lookup_key(route.family, key, rsp);
    if (expect_error) begin
      if (rsp[45] !== 1 || rsp[43] !== 0 || rsp[44] !== 1 || rsp[35:16] !== default_nh[route.family])
        tb_fail($sformatf("%s: response %012h, expected the error flag and the default next hop", what, rsp));
    end else if (rsp[45] !== 0 || rsp[43] !== want.match || (want.match && rsp[35:16] !== want.next_hop))
      tb_fail($sformatf("%s: response %012h, expected match %0d nh %05h without error", what, rsp, want.match,
                        want.next_hop));
  end
endtask

task automatic locate(input test_route_t route, output int bank, output int way, output int bucket);
  bit found;
  u_backdoor.ht_locate(route.family, route.length, route.prefix, found, bank, way, bucket);
  if (!found) $fatal(1, "route %016h/%0d is not in the hash table", route.prefix, route.length);
endtask

// a way of the bucket other than `way`, an empty one when there is one
task automatic other_way(input int bank, input int bucket, input int way, output int chosen);
  bit [95:0] word;
  chosen = (way + 1) % 4;
  for (int w = 3; w >= 0; w--) begin
    u_backdoor.ht_get(bank, w, bucket, word);
    if (w != way && word == jl_tb_fmt_pkg::ht_empty()) chosen = w;
  end
endtask

// flips one or two distinct bits, gives the syndrome the checker will see
task automatic ht_break(input int bank, input int way, input int bucket, input bit two, output bit [7:0] code);
  int first = $urandom_range(95);
  int second = (first + 1 + $urandom_range(94)) % 96;
  bit [95:0] word;
  u_backdoor.ht_flip(bank, way, bucket, first);
  if (two) u_backdoor.ht_flip(bank, way, bucket, second);
  u_backdoor.ht_get(bank, way, bucket, word);
  code = jl_tb_fmt_pkg::ht_check(word).syndrome;
endtask

task automatic ht_result(input int bank, input int way, input int bucket, output jl_tb_fmt_pkg::ecc_check_t check);
  bit [95:0] word;
  u_backdoor.ht_get(bank, way, bucket, word);
  check = jl_tb_fmt_pkg::ht_check(word);
endtask

task automatic idx_result(input bit family, input bit [15:0] top, output jl_tb_fmt_pkg::ecc_check_t check);
  bit [127:0] word;
  u_backdoor.idx_get(family, top, word);
  check = jl_tb_fmt_pkg::idx_check(family, word);
endtask

task automatic expect_stat_at_least(input int offset, input int minimum, input string what);
  bit [31:0] value;
  stat_read(offset, value);
  if (value < minimum) tb_fail($sformatf("%s statistic (%03h) is %0d, expected at least %0d", what, 12'h100 + offset,
                                         value, minimum));
endtask

task automatic expect_log(input bit [3:0] ram, input bit [3:0] kind, input bit [3:0] agent,
                          input bit [31:0] location, input bit [7:0] code, input string what);
  log_record_t records[$];
  log_pop_all(records);
  if (!log_has(records, ram, kind, agent, location, code))
    tb_fail($sformatf("%s: no log record ram %0d kind %0d agent %0d location %08h code %02h, log holds%s", what,
                      ram, kind, agent, location, code, log_text(records)));
  log_clear();
endtask

task automatic clear_entry(input int bank, input int bucket, input int way, output int status);
  bit [127:0] data = '0;
  data[3:0] = OP_CLEAR;
  data[31:16] = 16'hC1EA;
  data[66:64] = bank[2:0];
  data[80:67] = bucket[13:0];
  data[82:81] = way[1:0];
  send_raw(data, status);
endtask

task automatic t_ecc_double();
  test_route_t r_double, r_beside, r_single, r_idx_single, r_idx_double, r_insert, r_delete;
  int bank, way, bucket, bad_way, status, position, second, changed;
  bit [7:0] code;
  jl_tb_fmt_pkg::ecc_check_t check;
  test_route_t other;
  bit [95:0] word;
  bit found;

  init_table(1);
  rsp_stall_percent = 10;
  sts_stall_percent = 10;
  csr_write(R_DEFAULT_NH_V4, 32'h0000_0D44);
  csr_write(R_DEFAULT_NH_V6, 32'h0000_0D66);

  install_fresh(0, 24, r_double);
  install_fresh(1, 48, r_beside);
  install_fresh(0, 20, r_single);
  install_fresh(1, 32, r_idx_single);
  install_fresh(0, 24, r_idx_double);
  install_fresh(1, 40, r_delete);
  for (int i = 0; i < 40; i++) install_fresh(1'($urandom), 1'($urandom) ? 22 : 30, other);

  // from here the test keeps the model itself and checks each response
  wait_cmds();
  sb.auto_model = 0;
  sb.allow_error = 1;
  log_clear();
  stat_clear();

  // double-bit error in the matching entry, met mid-run
  locate(r_double, bank, way, bucket);
  start_lookups(0, 80);
  repeat (200) @(posedge clk);
  ht_break(bank, way, bucket, 1, code);
  probe_route(r_double, 20, 1, "double-bit error in the matching entry");
  stop_lookups();
  drain();
  expect_err_status(ERR_HT_UNCORR, "double-bit hash entry");
  expect_stat_at_least('h7C, 20, "uncorrectable hash-table errors");
  expect_stat_at_least('h14, 20, "error responses");
  expect_log(jl_tb_fmt_pkg::JL_RAM_HASH, jl_tb_fmt_pkg::JL_EK_UNCORRECTABLE, jl_tb_fmt_pkg::JL_AGENT_LOOKUP,
             jl_tb_fmt_pkg::log_ht_location(bank, bucket, way), code, "double-bit hash entry");
  probe_route(r_single, 4, 0, "clean route beside the error");

  // clear entry of the bad entry empties it, of a clean one does nothing
  clear_entry(bank, bucket, way, status);
  if (status != ST_OK) tb_fail($sformatf("clear of an uncorrectable entry: %s", status_name(status)));
  u_backdoor.ht_get(bank, way, bucket, word);
  if (word != jl_tb_fmt_pkg::ht_empty()) tb_fail($sformatf("clear left %h", word));
  model.take(r_double.family, r_double.length, r_double.prefix);
  probe_route(r_double, 4, 0, "route lost by clear entry");
  locate(r_single, bank, way, bucket);
  begin
    bit [95:0] kept;
    u_backdoor.ht_get(bank, way, bucket, kept);
    clear_entry(bank, bucket, way, status);
    if (status != ST_NOT_FOUND) tb_fail($sformatf("clear of a clean entry: %s", status_name(status)));
    u_backdoor.ht_get(bank, way, bucket, word);
    if (word != kept) tb_fail("clear of a clean entry changed it");
  end
  install(r_double);
  probe_route(r_double, 4, 0, "route inserted again after clear");

  // double-bit error in another way of the bucket that holds the match
  locate(r_beside, bank, way, bucket);
  other_way(bank, bucket, way, bad_way);
  start_lookups(0, 80);
  ht_break(bank, bad_way, bucket, 1, code);
  probe_route(r_beside, 20, 0, "double-bit error beside the match");
  stop_lookups();
  drain();
  clear_entry(bank, bucket, bad_way, status);
  if (status != ST_OK) tb_fail($sformatf("clear beside the match: %s", status_name(status)));
  log_clear();
  stat_clear();

  // single-bit error in a hash entry
  locate(r_single, bank, way, bucket);
  position = $urandom_range(95);
  u_backdoor.ht_flip(bank, way, bucket, position);
  ht_result(bank, way, bucket, check);
  code = check.syndrome;
  start_lookups(0, 80);
  probe_route(r_single, 20, 0, $sformatf("single-bit error at bit %0d of the matching entry", position));
  stop_lookups();
  drain();
  expect_err_status(ERR_HT_CORR, "single-bit hash entry");
  expect_stat_at_least('h78, 1, "corrected hash-table errors");
  expect_log(jl_tb_fmt_pkg::JL_RAM_HASH, jl_tb_fmt_pkg::JL_EK_CORRECTED, jl_tb_fmt_pkg::JL_AGENT_LOOKUP,
             jl_tb_fmt_pkg::log_ht_location(bank, bucket, way), code, "single-bit hash entry");
  ht_result(bank, way, bucket, check);
  if (check.result == jl_tb_fmt_pkg::ECC_CORRECTED) u_backdoor.ht_flip(bank, way, bucket, position);

  // single-bit error in an index entry
  begin
    bit [15:0] top = r_idx_single.prefix[63:48];
    bit family = r_idx_single.family;
    position = $urandom_range(jl_tb_fmt_pkg::idx_word_w(family) - 1);
    u_backdoor.idx_flip(family, top, position);
    idx_result(family, top, check);
    code = check.syndrome;
    probe_route(r_idx_single, 20, 0, $sformatf("single-bit error at bit %0d of the index entry", position));
    expect_err_status(ERR_IDX_CORR, "single-bit index entry");
    expect_stat_at_least('h70, 1, "corrected index errors");
    expect_log(family ? jl_tb_fmt_pkg::JL_RAM_IDX_V6 : jl_tb_fmt_pkg::JL_RAM_IDX_V4, jl_tb_fmt_pkg::JL_EK_CORRECTED,
               jl_tb_fmt_pkg::JL_AGENT_LOOKUP, 32'(top), code, "single-bit index entry");
    idx_result(family, top, check);
    if (check.result == jl_tb_fmt_pkg::ECC_CORRECTED) u_backdoor.idx_flip(family, top, position);
  end

  // double-bit error in an index entry ends the lookup with the error flag
  begin
    bit [15:0] top = r_idx_double.prefix[63:48];
    bit family = r_idx_double.family;
    int width = jl_tb_fmt_pkg::idx_word_w(family);
    position = $urandom_range(width - 1);
    second = (position + 1 + $urandom_range(width - 2)) % width;
    u_backdoor.idx_flip(family, top, position);
    u_backdoor.idx_flip(family, top, second);
    idx_result(family, top, check);
    code = check.syndrome;
    probe_route(r_idx_double, 20, 1, "double-bit error in the index entry");
    expect_err_status(ERR_IDX_UNCORR, "double-bit index entry");
    expect_stat_at_least('h74, 20, "uncorrectable index errors");
    expect_log(family ? jl_tb_fmt_pkg::JL_RAM_IDX_V6 : jl_tb_fmt_pkg::JL_RAM_IDX_V4,
               jl_tb_fmt_pkg::JL_EK_UNCORRECTABLE, jl_tb_fmt_pkg::JL_AGENT_LOOKUP, 32'(top), code,
               "double-bit index entry");
    u_backdoor.idx_flip(family, top, position);
    u_backdoor.idx_flip(family, top, second);
    probe_route(r_idx_double, 4, 0, "index entry restored");
  end

  // insert that meets an uncorrectable entry in a candidate bucket
  begin
    jl_tb_fmt_pkg::hash_t hash;
    fresh_route(0, 28, r_insert);
    hash = jl_tb_fmt_pkg::route_hash(r_insert.family, r_insert.length, r_insert.prefix);
    bank = jl_tb_fmt_pkg::ht_bank_a(hash);
    bucket = jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW);
    other_way(bank, bucket, -1, bad_way);
    ht_break(bank, bad_way, bucket, 1, code);
    u_backdoor.ht_snapshot();
    log_clear();
    send_cmd(OP_INSERT, r_insert.family, r_insert.length, r_insert.prefix, r_insert.next_hop, status);
    if (status != ST_ECC_ERROR) tb_fail($sformatf("insert beside an uncorrectable entry: %s, expected ECC_ERROR",
                                                  status_name(status)));
    u_backdoor.ht_compare(changed);
    if (changed != 0) tb_fail("insert with ECC_ERROR changed the hash table");
    if (status == ST_OK) model.put(r_insert.family, r_insert.length, r_insert.prefix, r_insert.next_hop);
    expect_err_status(ERR_HT_UNCORR, "insert meets an uncorrectable entry");
    expect_log(jl_tb_fmt_pkg::JL_RAM_HASH, jl_tb_fmt_pkg::JL_EK_UNCORRECTABLE, jl_tb_fmt_pkg::JL_AGENT_ENGINE,
               jl_tb_fmt_pkg::log_ht_location(bank, bucket, bad_way), code, "insert meets an uncorrectable entry");
    probe_route(r_insert, 4, 0, "route refused with ECC_ERROR");
    clear_entry(bank, bucket, bad_way, status);
    if (status != ST_OK) tb_fail($sformatf("clear after the refused insert: %s", status_name(status)));
  end

  // delete of a clean match beside an uncorrectable entry acts
  locate(r_delete, bank, way, bucket);
  other_way(bank, bucket, way, bad_way);
  ht_break(bank, bad_way, bucket, 1, code);
  send_cmd(OP_DELETE, r_delete.family, r_delete.length, r_delete.prefix, 0, status);
  if (status != ST_OK) tb_fail($sformatf("delete beside an uncorrectable entry: %s, expected OK", status_name(status)));
  else model.take(r_delete.family, r_delete.length, r_delete.prefix);
  begin
    int found_bank, found_way, found_bucket;
    u_backdoor.ht_locate(r_delete.family, r_delete.length, r_delete.prefix, found, found_bank, found_way,
                         found_bucket);
    if (found) tb_fail("the deleted route is still in the hash table");
  end
  probe_route(r_delete, 4, 0, "deleted route");
  clear_entry(bank, bucket, bad_way, status);
  if (status != ST_OK) tb_fail($sformatf("clear after the delete: %s", status_name(status)));

  // after every repair no lookup is flagged
  sb.allow_error = 0;
  start_lookups(0, 80);
  repeat (2000) @(posedge clk);
  stop_lookups();
  drain();
  sb.auto_model = 1;
endtask

// parity error in a filter word under traffic, then repair from the counters
task automatic t_parity();
  test_route_t routes[$];
  test_route_t target, extra;
  int bank, word, position, status;
  bit [63:0] bits;
  bit [255:0] beat;
  bit [64:0] repaired, stored;
  jl_tb_fmt_pkg::hash_t hash;

  init_table(1);
  for (int i = 0; i < 60; i++) begin
    bit family = 1'($urandom);
    test_route_t route;
    install_fresh(family, family ? 44 : 24, route);
    routes.push_back(route);
  end
  wait_cmds();
  log_clear();
  stat_clear();

  // clear one of the target's own bits, so only the parity keeps it found
  target = routes[$urandom_range(routes.size() - 1)];
  hash = jl_tb_fmt_pkg::route_hash(target.family, target.length, target.prefix);
  bank = jl_tb_fmt_pkg::bf_bank(hash);
  word = jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW);
  bits = jl_tb_fmt_pkg::bf_bits(hash);
  do position = $urandom_range(63); while (!bits[position]);
  start_lookups(0, 80);
  repeat (100) @(posedge clk);
  u_backdoor.bf_flip(bank, word, position);
  probe_route(target, 20, 0, $sformatf("filter bit %0d of bank %0d word %0d flipped", position, bank, word));
  stop_lookups();
  drain();
  expect_err_status(ERR_BF_PARITY, "filter parity");
  expect_stat_at_least('h80, 1, "filter parity errors");
  expect_log(jl_tb_fmt_pkg::JL_RAM_FILTER, jl_tb_fmt_pkg::JL_EK_PARITY, jl_tb_fmt_pkg::JL_AGENT_LOOKUP,
             jl_tb_fmt_pkg::log_bf_location(bank, word), 8'h00, "filter parity");

  // the next command is followed by the rewrite from the counter beat
  install_fresh(0, 26, extra);
  repeat (200) @(posedge clk);
  beat = u_backdoor.memory_fcnt(fcnt_base, bank, word);
  repaired = jl_tb_fmt_pkg::bf_encode(u_backdoor.beat_bits(beat));
  u_backdoor.bf_get(bank, word, stored);
  if (stored !== repaired)
    tb_fail($sformatf("filter bank %0d word %0d reads %h after the next command, counters give %h", bank, word,
                      stored, repaired));
  probe_route(target, 4, 0, "after the repair");
  start_lookups(0, 80);
  repeat (1000) @(posedge clk);
  stop_lookups();
endtask

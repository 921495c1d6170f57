// several memory errors met in one cycle, counted against the statistics and the log

typedef struct {
  int ram;
  int bank;
  int way;
  int address;
  int first;
  int second;
  bit [127:0] broken;
} planted_t;

planted_t planted[$];
// {kind, code} of every planted location, by {ram, log location}
bit [11:0] planted_record[bit [35:0]];
jl_err_stats err_expect = new();
int err_records[5];
longint err_responses_before;

function automatic bit [35:0] record_key(bit [3:0] ram, bit [31:0] location);
  return {ram, location};
endfunction

// one or two bits of a hash-table entry flipped
task automatic plant_ht(input int bank, input int way, input int bucket, input bit two);
  planted_t entry;
  bit [95:0] word;
  jl_tb_fmt_pkg::ecc_check_t check;
  entry.ram = jl_tb_fmt_pkg::JL_RAM_HASH;
  entry.bank = bank;
  entry.way = way;
  entry.address = bucket;
  entry.first = $urandom_range(95);
  entry.second = two ? (entry.first + 1 + $urandom_range(94)) % 96 : -1;
  u_backdoor.ht_flip(bank, way, bucket, entry.first);
  if (two) u_backdoor.ht_flip(bank, way, bucket, entry.second);
  u_backdoor.ht_get(bank, way, bucket, word);
  entry.broken = 128'(word);
  check = jl_tb_fmt_pkg::ht_check(word);
  planted.push_back(entry);
  planted_record[record_key(jl_tb_fmt_pkg::JL_RAM_HASH, jl_tb_fmt_pkg::log_ht_location(bank, bucket, way))] =
      {two ? jl_tb_fmt_pkg::JL_EK_UNCORRECTABLE : jl_tb_fmt_pkg::JL_EK_CORRECTED, check.syndrome};
endtask

task automatic plant_idx(input bit family, input bit [15:0] top, input bit two);
  planted_t entry;
  bit [127:0] word;
  int width = jl_tb_fmt_pkg::idx_word_w(family);
  jl_tb_fmt_pkg::ecc_check_t check;
  entry.ram = family ? jl_tb_fmt_pkg::JL_RAM_IDX_V6 : jl_tb_fmt_pkg::JL_RAM_IDX_V4;
  entry.bank = family;
  entry.way = 0;
  entry.address = top;
  entry.first = $urandom_range(width - 1);
  entry.second = two ? (entry.first + 1 + $urandom_range(width - 2)) % width : -1;
  u_backdoor.idx_flip(family, top, entry.first);
  if (two) u_backdoor.idx_flip(family, top, entry.second);
  u_backdoor.idx_get(family, top, word);
  entry.broken = word;
  check = jl_tb_fmt_pkg::idx_check(family, word);
  planted.push_back(entry);
  planted_record[record_key(entry.ram[3:0], 32'(top))] =
      {two ? jl_tb_fmt_pkg::JL_EK_UNCORRECTABLE : jl_tb_fmt_pkg::JL_EK_CORRECTED, check.syndrome};
endtask

// The parity bit itself is flipped, so the word keeps its bits and every
// answer stays the same.
task automatic plant_bf(input int bank, input int word);
  planted_t entry;
  bit [64:0] value;
  entry.ram = jl_tb_fmt_pkg::JL_RAM_FILTER;
  entry.bank = bank;
  entry.way = 0;
  entry.address = word;
  entry.first = 64;
  entry.second = -1;
  u_backdoor.bf_flip(bank, word, 64);
  u_backdoor.bf_get(bank, word, value);
  entry.broken = 128'(value);
  planted.push_back(entry);
  planted_record[record_key(jl_tb_fmt_pkg::JL_RAM_FILTER, jl_tb_fmt_pkg::log_bf_location(bank, word))] =
      {jl_tb_fmt_pkg::JL_EK_PARITY, 8'h00};
endtask

// Flip the bits back where the block has not rewritten the word since.
task automatic unplant_all();
  foreach (planted[i]) begin
    planted_t entry = planted[i];
    if (entry.ram == jl_tb_fmt_pkg::JL_RAM_HASH) begin
      bit [95:0] word;
      u_backdoor.ht_get(entry.bank, entry.way, entry.address, word);
      if (128'(word) != entry.broken) continue;
      u_backdoor.ht_flip(entry.bank, entry.way, entry.address, entry.first);
      if (entry.second >= 0) u_backdoor.ht_flip(entry.bank, entry.way, entry.address, entry.second);
    end else if (entry.ram == jl_tb_fmt_pkg::JL_RAM_FILTER) begin
      bit [64:0] value;
      u_backdoor.bf_get(entry.bank, entry.address, value);
      if (128'(value) == entry.broken) u_backdoor.bf_flip(entry.bank, entry.address, 64);
    end else begin
      bit [127:0] word;
      u_backdoor.idx_get(entry.bank[0], entry.address[15:0], word);
      if (word != entry.broken) continue;
      u_backdoor.idx_flip(entry.bank[0], entry.address[15:0], entry.first);
      if (entry.second >= 0) u_backdoor.idx_flip(entry.bank[0], entry.address[15:0], entry.second);
    end
  end
  planted.delete();
  planted_record.delete();
endtask

task automatic count_start();
  drain();
  log_clear();
  stat_clear();
  err_expect.clear();
  foreach (err_records[k]) err_records[k] = 0;
  err_responses_before = sb.n_error;
endtask

// pops the log; every record must name a planted location with its kind and code
task automatic count_collect(input string what, input int agent = -1);
  log_record_t records[$];
  log_pop_all(records);
  foreach (records[i]) begin
    int kind = record_kind(records[i].word0);
    bit [35:0] key = record_key(records[i].word0[19:16], records[i].word1);
    if (kind < 0) begin
      tb_fail($sformatf("%s: unexpected log record %08h:%08h", what, records[i].word0, records[i].word1));
      continue;
    end
    err_records[kind]++;
    if (!planted_record.exists(key))
      tb_fail($sformatf("%s: log record %08h:%08h names no planted error", what, records[i].word0, records[i].word1));
    else if (planted_record[key] != {records[i].word0[23:20], records[i].word0[7:0]})
      tb_fail($sformatf("%s: log record %08h:%08h, the planted error has kind %0d code %02h", what,
                        records[i].word0, records[i].word1, planted_record[key][11:8], planted_record[key][7:0]));
    if (agent >= 0 && records[i].word0[27:24] != agent)
      tb_fail($sformatf("%s: log record %08h:%08h from agent %0d, expected %0d", what, records[i].word0,
                        records[i].word1, records[i].word0[27:24], agent));
    if (records[i].word0[31:28] != 0 || records[i].word0[15:8] != 0)
      tb_fail($sformatf("%s: log record %08h has reserved bits set", what, records[i].word0));
  end
endtask

task automatic count_check(input string what, input int agent = -1);
  bit [31:0] counts[5];
  bit [31:0] same_cycle, overflow, status, error_responses;
  string problems[$];
  drain();
  repeat (50) @(posedge clk);
  count_collect(what, agent);
  foreach (counts[k]) stat_read('h70 + 4 * k, counts[k]);
  stat_read('h8C, same_cycle);
  stat_read('h14, error_responses);
  csr_read(R_LOG_OVERFLOW, overflow);
  csr_read(R_ERR_STATUS, status);
  $display("%s: counters 170-180 %0d %0d %0d %0d %0d, 0x18C %0d, records %0d %0d %0d %0d %0d, overflow %0d", what,
           counts[0], counts[1], counts[2], counts[3], counts[4], same_cycle, err_records[0], err_records[1],
           err_records[2], err_records[3], err_records[4], overflow);
  err_expect.check(counts, same_cycle, err_records, overflow, status, problems);
  foreach (problems[i]) tb_fail({what, ": ", problems[i]});
  if (error_responses != 32'(sb.n_error - err_responses_before))
    tb_fail($sformatf("%s: 0x114 counts %0d error responses, the testbench saw %0d", what, error_responses,
                      sb.n_error - err_responses_before));
  unplant_all();
endtask

function automatic void queue_lookup(bit family, bit [63:0] key);
  lookup_req_t req;
  req.family = family;
  req.address = key_address(family, key);
  req.id = directed_next++;
  directed_q.push_back(req);
endfunction

// A /12 walk over six corrected entries of its family while lookups read
// a corrected entry of the same family and an uncorrectable one of the other.
task automatic walk_round(input bit family, input test_route_t near);
  string what = $sformatf("IPv%0d index walk with lookups on two bad entries", family ? 6 : 4);
  bit [63:0] base;
  bit [127:0] word, empty_walk, empty_other;
  bit [15:0] top_y;
  bit clean;
  int walked[$];
  bit taken[16];
  int id_walk;
  int x_lookups = 0;
  longint errors_before;
  bit [19:0] next_hop = random_next_hop();

  empty_walk = jl_tb_fmt_pkg::idx_encode(family, '{default: 0});
  empty_other = jl_tb_fmt_pkg::idx_encode(!family, '{default: 0});
  do begin
    base = random_bits64() & length_mask(12);
    clean = 1;
    for (int i = 0; i < 16; i++) begin
      u_backdoor.idx_get(family, base[63:48] | 16'(i), word);
      if (word != empty_walk) clean = 0;
    end
  end while (!clean || model.answer(family, base).match);
  do begin
    top_y = 16'($urandom);
    u_backdoor.idx_get(!family, top_y, word);
  end while (word != empty_other || model.answer(!family, {top_y, 48'd0}).match);

  count_start();
  foreach (taken[i]) taken[i] = 0;
  while (walked.size() < 6) begin
    int pick = $urandom_range(15);
    if (!taken[pick]) walked.push_back(pick);
    taken[pick] = 1;
  end
  foreach (walked[i]) plant_idx(family, base[63:48] | 16'(walked[i]), 0);
  plant_idx(family, near.prefix[63:48], 0);
  plant_idx(!family, top_y, 1);
  sb.error_region[{!family, top_y}] = 1'b1;
  errors_before = sb.n_error;

  for (int i = 0; i < 300; i++) begin
    if (i % 2 == 0) begin
      queue_lookup(family, address_under(near));
      x_lookups++;
    end else queue_lookup(!family, {top_y, 48'(random_bits64())});
    if (i == 40) post_cmd(OP_INSERT, family, 12, base, next_hop, id_walk);
  end
  wait_cmds();
  drain();
  if (status_by_id[id_walk] == ST_OK) model.put(family, 12, base, next_hop);
  else tb_fail($sformatf("%s: insert of the /12: %s", what, status_name(status_by_id[id_walk])));

  // each lookup reads its entry once, the walk reads every entry at least once
  err_expect.expect_errors(EK_IDX_CORR, x_lookups + walked.size(), 1);
  err_expect.expect_errors(EK_IDX_UNCORR, sb.n_error - errors_before);
  err_expect.expect_records(0, 1);
  foreach (walked[i]) begin
    u_backdoor.idx_get(family, base[63:48] | 16'(walked[i]), word);
    if (jl_tb_fmt_pkg::idx_check(family, word).result != jl_tb_fmt_pkg::ECC_CLEAN)
      tb_fail($sformatf("%s: index entry %04h not rewritten by the walk", what, base[63:48] | 16'(walked[i])));
  end
  if (sb.n_error == errors_before) tb_fail($sformatf("%s: no error response under the broken /16", what));
  count_check(what);
  sb.error_region.delete({!family, top_y});
endtask

task automatic t_err_count();
  test_route_t r_one, r_lost, r_insert, r_absent, r_near, r_near6;
  test_route_t nested[4];
  int bank, way, bucket, status, banks[2], buckets[2];
  jl_tb_fmt_pkg::hash_t hash;
  string what;

  init_table(1);
  rsp_stall_percent = 10;
  sts_stall_percent = 10;
  install_fresh(0, 24, r_one);
  install_fresh(1, 40, r_lost);
  install_fresh(0, 24, r_near);
  install_fresh(1, 48, r_near6);
  for (int i = 0; i < 20; i++) begin
    test_route_t other;
    bit family = 1'($urandom);
    install_fresh(family, family ? 44 : 22, other);
  end
  wait_cmds();
  sb.auto_model = 0;

  // every way of the bucket that holds the match, one probe per lookup
  what = "four corrected ways in one bucket";
  count_start();
  locate(r_one, bank, way, bucket);
  for (int w = 0; w < 4; w++) plant_ht(bank, w, bucket, 0);
  probe_route(r_one, 6, 0, what);
  err_expect.expect_errors(EK_HT_CORR, 24);
  err_expect.expect_records(2, 6);
  count_check(what, jl_tb_fmt_pkg::JL_AGENT_LOOKUP);

  // A route lost by clear entry keeps its filter bits and mask bit, so its
  // lookups probe, find nothing and must read both buckets.
  locate(r_lost, bank, way, bucket);
  plant_ht(bank, way, bucket, 1);
  planted.delete();
  planted_record.delete();
  clear_entry(bank, bucket, way, status);
  if (status != ST_OK) tb_fail($sformatf("clear of the planted entry: %s", status_name(status)));
  model.take(r_lost.family, r_lost.length, r_lost.prefix);
  hash = jl_tb_fmt_pkg::route_hash(r_lost.family, r_lost.length, r_lost.prefix);
  banks = '{jl_tb_fmt_pkg::ht_bank_a(hash), jl_tb_fmt_pkg::ht_bank_b(hash)};
  buckets = '{jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW), jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW)};

  what = "eight corrected ways in both buckets";
  count_start();
  for (int side = 0; side < 2; side++) for (int w = 0; w < 4; w++) plant_ht(banks[side], w, buckets[side], 0);
  probe_route(r_lost, 4, 0, what);
  err_expect.expect_errors(EK_HT_CORR, 32);
  err_expect.expect_records(2, 4);
  count_check(what, jl_tb_fmt_pkg::JL_AGENT_LOOKUP);

  what = "six corrected and two uncorrectable ways";
  count_start();
  sb.error_region[{r_lost.family, r_lost.prefix[63:48]}] = 1'b1;
  for (int side = 0; side < 2; side++) for (int w = 0; w < 4; w++) plant_ht(banks[side], w, buckets[side], side && w >= 2);
  probe_route(r_lost, 4, 1, what);
  err_expect.expect_errors(EK_HT_CORR, 24);
  err_expect.expect_errors(EK_HT_UNCORR, 8);
  err_expect.expect_records(2, 4);
  count_check(what, jl_tb_fmt_pkg::JL_AGENT_LOOKUP);

  // One to four bad ways of either kind at random places. The rounds with
  // one bad way have no second error in any cycle.
  for (int round = 0; round < 16; round++) begin
    int corrected = 0, uncorrectable = 0;
    int lookups = $urandom_range(3, 1);
    int slots[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    what = $sformatf("round %0d with %0d bad way%s", round, 1 + round % 4, round % 4 ? "s" : "");
    for (int i = 7; i > 0; i--) begin
      int j = $urandom_range(i);
      int swap = slots[i];
      slots[i] = slots[j];
      slots[j] = swap;
    end
    count_start();
    for (int i = 0; i < 1 + round % 4; i++) begin
      bit two = 1'($urandom);
      plant_ht(banks[slots[i] / 4], slots[i] % 4, buckets[slots[i] / 4], two);
      if (two) uncorrectable++;
      else corrected++;
    end
    probe_route(r_lost, lookups, uncorrectable > 0, what);
    err_expect.expect_errors(EK_HT_CORR, corrected * lookups);
    err_expect.expect_errors(EK_HT_UNCORR, uncorrectable * lookups);
    err_expect.expect_records(2, lookups);
    count_check(what, jl_tb_fmt_pkg::JL_AGENT_LOOKUP);
  end
  sb.error_region.delete({r_lost.family, r_lost.prefix[63:48]});

  // an insert reads both candidate buckets at least once
  what = "insert into two buckets of corrected entries";
  fresh_route(0, 28, r_insert);
  hash = jl_tb_fmt_pkg::route_hash(r_insert.family, r_insert.length, r_insert.prefix);
  banks = '{jl_tb_fmt_pkg::ht_bank_a(hash), jl_tb_fmt_pkg::ht_bank_b(hash)};
  buckets = '{jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW), jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW)};
  count_start();
  for (int side = 0; side < 2; side++) for (int w = 0; w < 4; w++) plant_ht(banks[side], w, buckets[side], 0);
  install(r_insert);
  err_expect.expect_errors(EK_HT_CORR, 8, 1);
  count_check(what, jl_tb_fmt_pkg::JL_AGENT_ENGINE);
  probe_route(r_insert, 2, 0, "route inserted beside corrected entries");

  // a delete of a route that is absent, with uncorrectable entries on both sides
  what = "delete beside three uncorrectable entries";
  fresh_route(1, 50, r_absent);
  hash = jl_tb_fmt_pkg::route_hash(r_absent.family, r_absent.length, r_absent.prefix);
  banks = '{jl_tb_fmt_pkg::ht_bank_a(hash), jl_tb_fmt_pkg::ht_bank_b(hash)};
  buckets = '{jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW), jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW)};
  count_start();
  plant_ht(banks[0], 0, buckets[0], 1);
  plant_ht(banks[0], 1, buckets[0], 1);
  plant_ht(banks[0], 2, buckets[0], 0);
  plant_ht(banks[1], 0, buckets[1], 1);
  plant_ht(banks[1], 1, buckets[1], 0);
  send_cmd(OP_DELETE, r_absent.family, r_absent.length, r_absent.prefix, 0, status);
  if (status != ST_ECC_ERROR)
    tb_fail($sformatf("delete of an absent route beside uncorrectable entries: %s, expected ECC_ERROR",
                      status_name(status)));
  err_expect.expect_errors(EK_HT_CORR, 2, 1);
  err_expect.expect_errors(EK_HT_UNCORR, 3, 1);
  count_check(what, jl_tb_fmt_pkg::JL_AGENT_ENGINE);

  walk_round(0, r_near);
  walk_round(1, r_near6);

  // four nested routes whose filter words lie in four banks, read by one lookup
  what = "four filter words of one lookup";
  begin
    bit [63:0] base;
    bit distinct;
    int lengths[4] = '{20, 24, 28, 32};
    int bf_banks[4], bf_words[4];
    bit [47:0] rsp;
    do begin
      fresh_route(0, 32, nested[3]);
      base = nested[3].prefix;
      distinct = 1;
      foreach (lengths[i]) begin
        hash = jl_tb_fmt_pkg::route_hash(0, lengths[i], base & length_mask(lengths[i]));
        bf_banks[i] = jl_tb_fmt_pkg::bf_bank(hash);
        bf_words[i] = jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW);
        for (int j = 0; j < i; j++) if (bf_banks[j] == bf_banks[i]) distinct = 0;
      end
    end while (!distinct);
    foreach (lengths[i]) begin
      nested[i].family = 0;
      nested[i].length = lengths[i];
      nested[i].prefix = base & length_mask(lengths[i]);
      nested[i].next_hop = random_next_hop();
      install(nested[i]);
    end
    wait_cmds();

    count_start();
    foreach (lengths[i]) plant_bf(bf_banks[i], bf_words[i]);
    lookup_key(0, address_under(nested[3]), rsp);
    err_expect.expect_errors(EK_BF_PARITY, 4);
    count_check(what, jl_tb_fmt_pkg::JL_AGENT_LOOKUP);
  end

  // the table still answers every route
  sb.auto_model = 1;
  start_lookups(0, 80);
  repeat (2000) @(posedge clk);
  stop_lookups();
  drain();
endtask

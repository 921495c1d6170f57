// a filter word with bad parity changed by a command on another route in the same word

// the word must match its counter beat, with good parity, and hold the bits of every route given
task automatic parity_word_check(input int bank, input int word, input jl_route routes[$], input string what);
  bit [255:0] beat = u_backdoor.memory_fcnt(fcnt_base, bank, word);
  bit [64:0] expected = jl_tb_fmt_pkg::bf_encode(u_backdoor.beat_bits(beat));
  bit [64:0] stored;
  bit [19:0] old;
  u_backdoor.bf_get(bank, word, stored);
  if (stored !== expected)
    tb_fail($sformatf("%s: filter bank %0d word %0d reads %h, its counters give %h", what, bank, word, stored, expected));
  foreach (routes[i]) begin
    bit [63:0] bits = jl_tb_fmt_pkg::bf_bits(jl_tb_fmt_pkg::route_hash(routes[i].family, routes[i].length,
                                                                       routes[i].prefix));
    if (model.find(routes[i].family, routes[i].length, routes[i].prefix, old) && (stored[63:0] & bits) != bits)
      tb_fail($sformatf("%s: %s lacks filter bits %h of word %h", what, routes[i].sprint(), bits, stored[63:0]));
  end
endtask

// clears one bit that only `keep` sets in the word, so that only the parity keeps it found
task automatic parity_break(input jl_route keep, input jl_route other, input int bank, input int word);
  bit [63:0] mine = jl_tb_fmt_pkg::bf_bits(jl_tb_fmt_pkg::route_hash(keep.family, keep.length, keep.prefix));
  bit [63:0] theirs = jl_tb_fmt_pkg::bf_bits(jl_tb_fmt_pkg::route_hash(other.family, other.length, other.prefix));
  bit [63:0] only = mine & ~theirs;
  int position;
  if (only == 0) only = mine;
  do position = $urandom_range(63); while (!only[position]);
  u_backdoor.bf_flip(bank, word, position);
endtask

task automatic parity_meet_case(input bit family, input int length);
  jl_route first, second, pair[$];
  jl_tb_fmt_pkg::hash_t hash;
  int bank, word, id;
  string name = $sformatf("v%0d /%0d", family ? 6 : 4, length);

  first = same_pick(family, length, null);
  post_cmd(OP_INSERT, family, length, first.prefix, first.next_hop, id);
  wait_cmds();
  second = same_neighbour(first, 1);
  if (second == null) begin
    $display("parity meet: no route shares the filter word of %s, case left out", first.sprint());
    return;
  end
  hash = jl_tb_fmt_pkg::route_hash(family, length, first.prefix);
  bank = jl_tb_fmt_pkg::bf_bank(hash);
  word = jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW);
  pair.push_back(first);
  pair.push_back(second);
  same_aim(pair);
  repeat (50) @(posedge clk);

  // insert into the bad word
  parity_break(first, second, bank, word);
  post_cmd(OP_INSERT, family, length, second.prefix, second.next_hop, id);
  wait_cmds();
  repeat (300) @(posedge clk);
  parity_word_check(bank, word, pair, {name, " insert into a word with bad parity"});

  // delete from the bad word
  parity_break(first, second, bank, word);
  post_cmd(OP_DELETE, family, length, second.prefix, 0, id);
  wait_cmds();
  repeat (300) @(posedge clk);
  parity_word_check(bank, word, pair, {name, " delete from a word with bad parity"});

  // the route whose bit broke, deleted itself
  parity_break(first, second, bank, word);
  post_cmd(OP_DELETE, family, length, first.prefix, 0, id);
  wait_cmds();
  repeat (300) @(posedge clk);
  parity_word_check(bank, word, pair, {name, " delete of the route with the cleared bit"});
  stop_lookups();
  drain();
endtask

// Lengths of the key that read negative, each in a word that no other length
// of the key reads and in a bank of its own.
task automatic parity_negative_words(input bit [63:0] key, input int most, output int banks[$], output int words[$]);
  int bank_of[48], word_of[48];
  banks.delete();
  words.delete();
  for (int j = 0; j < 48; j++) begin
    jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(1, 17 + j, key);
    bank_of[j] = jl_tb_fmt_pkg::bf_bank(hash);
    word_of[j] = jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW);
  end
  for (int j = 0; j < 48 && banks.size() < most; j++) begin
    bit positive, shared = 0;
    filter_says(1, key, 17 + j, positive);
    for (int k = 0; k < 48; k++) if (k != j && bank_of[k] == bank_of[j] && word_of[k] == word_of[j]) shared = 1;
    foreach (banks[i]) if (banks[i] == bank_of[j]) shared = 1;
    if (positive || shared) continue;
    banks.push_back(bank_of[j]);
    words.push_back(word_of[j]);
  end
endtask

// filter parity errors against the statistics and the log
task automatic parity_counts(input int errors, input bit exact, input int banks[$], input int words[$],
                             input string what);
  log_record_t records[$];
  bit [31:0] parity, unlogged, overflow;
  int logged = 0;
  stat_read('h80, parity);
  stat_read('h8C, unlogged);
  csr_read(R_LOG_OVERFLOW, overflow);
  log_pop_all(records);
  foreach (records[i]) begin
    bit known = 0;
    if (records[i].word0 !== jl_tb_fmt_pkg::log_word0(jl_tb_fmt_pkg::JL_RAM_FILTER, jl_tb_fmt_pkg::JL_EK_PARITY,
                                                      jl_tb_fmt_pkg::JL_AGENT_LOOKUP, 8'h00)) begin
      tb_fail($sformatf("%s: record %08h:%08h is not a filter parity error of a lookup", what, records[i].word0,
                        records[i].word1));
      continue;
    end
    foreach (banks[k]) if (records[i].word1 == jl_tb_fmt_pkg::log_bf_location(banks[k], words[k])) known = 1;
    if (!known) tb_fail($sformatf("%s: parity record for location %08h, no such word was broken", what, records[i].word1));
    logged++;
  end
  $display("parity credit: %s, %0d parity errors counted, %0d logged, %0d not logged, %0d lost", what, parity, logged,
           unlogged, overflow);
  if (exact ? parity != errors : parity < errors)
    tb_fail($sformatf("%s: %0d filter parity errors counted (0x180), expected %s%0d", what, parity,
                      exact ? "" : "at least ", errors));
  if (logged + unlogged + overflow != parity)
    tb_fail($sformatf("%s: %0d records logged, %0d not logged and %0d lost for %0d errors", what, logged, unlogged,
                      overflow, parity));
  if (parity > 0) expect_err_status(ERR_BF_PARITY, what);
endtask

// Parity errors on words whose negative answers have already given back their
// probe-work credits, at the smallest pool, where a credit lost or counted
// twice changes intake.
task automatic parity_credit();
  bit [15:0] top;
  bit [63:0] key, other;
  bit [63:0] none[$];
  bit [47:0] rsp;
  int banks[$], words[$];
  int id;
  bit [255:0] beat;
  bit [64:0] stored;
  longint first;

  empty_top(1, top);
  key = {top, 16'($urandom), 32'($urandom)};
  other = {top, 16'($urandom), 32'($urandom)};
  post_cmd(OP_INSERT, 1, 40, key & length_mask(40), random_next_hop(), id);
  wait_cmds();
  force_positive(1, top, none);
  for (int j = 0; j < 8; j++) make_positive(1, key, $urandom_range(17, 64));
  parity_negative_words(key, 4, banks, words);
  if (banks.size() < 4) tb_fail($sformatf("parity credit: only %0d negative words of their own", banks.size()));

  csr_write(R_LKP_LIMIT, 128);
  pool_set(POOL_MIN);
  pool_peak = 0;
  pool_watch = 1;

  // the words answer negative first
  lookup_key(1, other, rsp);
  lookup_key(1, key, rsp);
  lookup_key(1, other, rsp);
  log_clear();
  stat_clear();

  // one lookup reads the broken words once each
  foreach (banks[i]) u_backdoor.bf_flip(banks[i], words[i], 64);
  lookup_key(1, key, rsp);
  repeat (20) @(posedge clk);
  parity_counts(banks.size(), 1, banks, words, "one lookup over four broken words");

  // each word is rewritten from its counters
  post_cmd(OP_INSERT, 0, 24, {16'h0B0C, 16'h0D00, 32'd0}, random_next_hop(), id);
  wait_cmds();
  repeat (300) @(posedge clk);
  foreach (banks[i]) begin
    beat = u_backdoor.memory_fcnt(fcnt_base, banks[i], words[i]);
    u_backdoor.bf_get(banks[i], words[i], stored);
    if (stored !== jl_tb_fmt_pkg::bf_encode(u_backdoor.beat_bits(beat)))
      tb_fail($sformatf("parity credit: filter bank %0d word %0d reads %h after its repair", banks[i], words[i],
                        stored));
  end

  // the key and another address of its /16 in turn, each word broken again mid-stream
  log_clear();
  stat_clear();
  first = lookups_accepted;
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < 200; i++) begin
      credit_push(key);
      credit_push(other);
    end
    repeat (100) @(posedge clk);
    u_backdoor.bf_flip(banks[round], words[round], 64);
    while (directed_q.size() > 0) @(posedge clk);
  end
  drain();
  repeat (20) @(posedge clk);
  parity_counts(4, 0, banks, words, "alternating stream, a word broken every 400 lookups");
  $display("parity credit: %0d lookups at pool %0d, most held at an acceptance, its 48 included, %0d", lookups_accepted - first,
           POOL_MIN, pool_peak);
  pool_watch = 0;
  pool_set(POOL_MAX);
  csr_write(R_LKP_LIMIT, 24);
endtask

task automatic t_parity_meet();
  int lengths[2][$] = '{'{20, 24, 28, 32}, '{20, 44, 48, 64}};
  init_table(1);
  if ($test$plusargs("CREDIT")) begin
    sts_stall_percent = 0;
    parity_credit();
    return;
  end
  gen.nest_percent = 50;
  fill_routes(80);
  for (int round = 0; round < 2; round++)
    for (int family = 0; family < 2; family++)
      for (int i = 0; i < lengths[family].size(); i++) parity_meet_case(family, lengths[family][i]);
  src_pool.delete();
  src_pool_percent = 0;
  src_family = -1;
  start_lookups(0, 50);
  repeat (1000) @(posedge clk);
  stop_lookups();
  drain();
endtask

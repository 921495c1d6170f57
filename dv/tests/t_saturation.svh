// counters of one filter word driven to 15 by colliding routes, then deleted

task automatic check_filter_word(input int bank, input int word, input bit [3:0] counters[64], input string what);
  bit [255:0] want_beat = '0;
  bit [63:0] want_bits = '0;
  bit [255:0] beat = u_backdoor.memory_fcnt(fcnt_base, bank, word);
  bit [64:0] stored;
  u_backdoor.bf_get(bank, word, stored);
  for (int j = 0; j < 64; j++) begin
    want_beat[4*j+:4] = counters[j];
    want_bits[j] = counters[j] != 0;
  end
  if (beat !== want_beat) tb_fail($sformatf("%s: counter beat %h, expected %h", what, beat, want_beat));
  if (stored !== jl_tb_fmt_pkg::bf_encode(want_bits))
    tb_fail($sformatf("%s: filter word %h, expected %h", what, stored, jl_tb_fmt_pkg::bf_encode(want_bits)));
endtask

task automatic t_saturation();
  int count = 18;
  test_route_t members[$];
  bit [3:0] counters[64];
  int bank, word, shared_bit, saturations = 0, status, tries = 0;
  bit [31:0] saturation_stat;
  jl_tb_fmt_pkg::hash_t hash;

  void'($value$plusargs("COLLIDE=%d", count));
  init_table(1);
  foreach (counters[j]) counters[j] = 0;

  // routes that land in one word and all set one bit position there
  begin
    test_route_t first;
    fresh_route(0, 24, first);
    members.push_back(first);
  end
  hash = jl_tb_fmt_pkg::route_hash(0, 24, members[0].prefix);
  bank = jl_tb_fmt_pkg::bf_bank(hash);
  word = jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW);
  shared_bit = jl_tb_fmt_pkg::bf_bit(hash, 0);
  while (members.size() < count && tries < 20_000_000) begin
    test_route_t route;
    bit family = 1'($urandom);
    tries++;
    route.family = family;
    route.length = family ? 48 : 24;
    route.prefix = {$urandom, $urandom} & length_mask(route.length);
    route.next_hop = random_next_hop();
    hash = jl_tb_fmt_pkg::route_hash(route.family, route.length, route.prefix);
    if (jl_tb_fmt_pkg::bf_bank(hash) != bank || jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW) != word) continue;
    if (!jl_tb_fmt_pkg::bf_bits(hash)[shared_bit]) continue;
    if (model.answer(route.family, route.prefix).match) continue;
    members.push_back(route);
  end
  if (members.size() < count) begin
    tb_fail($sformatf("only %0d routes share bit %0d of bank %0d word %0d", members.size(), shared_bit, bank, word));
    return;
  end
  $display("saturation: %0d routes share bit %0d of filter bank %0d word %0d (%0d candidates tried)", count,
           shared_bit, bank, word, tries);

  log_clear();
  stat_clear();
  start_lookups(0, 80);
  foreach (members[i]) begin
    bit [63:0] bits;
    hash = jl_tb_fmt_pkg::route_hash(members[i].family, members[i].length, members[i].prefix);
    bits = jl_tb_fmt_pkg::bf_bits(hash);
    install(members[i]);
    for (int j = 0; j < 64; j++)
      if (bits[j]) begin
        if (counters[j] == 15) saturations++;
        else counters[j]++;
      end
    check_filter_word(bank, word, counters, $sformatf("after insert %0d", i));
  end
  stop_lookups();
  drain();
  stat_read('h6C, saturation_stat);
  $display("saturation: bit %0d counter %0d, %0d saturating increments expected, statistic %0d", shared_bit,
           counters[shared_bit], saturations, saturation_stat);
  if (saturation_stat != saturations)
    tb_fail($sformatf("saturation statistic %0d, expected %0d", saturation_stat, saturations));
  if (saturations > 0) expect_err_status(ERR_CNT_SAT, "saturated counter");

  // deletes in random order, the rest must keep matching throughout
  members.shuffle();
  start_lookups(0, 80);
  while (members.size() > 0) begin
    test_route_t route = members.pop_front();
    bit [63:0] bits;
    hash = jl_tb_fmt_pkg::route_hash(route.family, route.length, route.prefix);
    bits = jl_tb_fmt_pkg::bf_bits(hash);
    send_cmd(OP_DELETE, route.family, route.length, route.prefix, 0, status);
    if (status != ST_OK) tb_fail($sformatf("delete of %016h/%0d: %s", route.prefix, route.length, status_name(status)));
    for (int j = 0; j < 64; j++)
      if (bits[j] && counters[j] != 15 && counters[j] != 0) counters[j]--;
    check_filter_word(bank, word, counters, $sformatf("with %0d routes left", members.size()));
    foreach (members[i]) probe_route(members[i], 1, 0, "route sharing the saturated word");
  end
  stop_lookups();
  drain();
  begin
    bit [64:0] stored;
    u_backdoor.bf_get(bank, word, stored);
    if (!stored[shared_bit]) tb_fail("the saturated bit was cleared");
  end
  stat_read('h6C, saturation_stat);
  if (saturation_stat != saturations)
    tb_fail($sformatf("saturation statistic %0d after the deletes, expected %0d", saturation_stat, saturations));
endtask

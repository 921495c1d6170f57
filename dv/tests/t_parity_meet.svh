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

task automatic t_parity_meet();
  int lengths[2][$] = '{'{20, 24, 28, 32}, '{20, 44, 48, 64}};
  init_table(1);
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

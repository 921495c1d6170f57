// unloaded latency by number of probes, against the figures of the Performance section

// Performance section: no queried length 7 cycles, queried lengths with no
// probe 10, one probe 15, each further probe 3 more
localparam int LATENCY_NO_QUERY = 7;
localparam int LATENCY_NO_PROBE = 10;
localparam int LATENCY_ONE_PROBE = 15;
localparam int LATENCY_PER_PROBE = 3;

int latency_figure[4][$];

// acceptance cycle and response cycle of one lookup on an idle block
task automatic timed_lookup(input bit family, input bit [63:0] key, output int latency, output bit [47:0] rsp,
                            output int probes, output int no_probe);
  longint accepted, answered;
  bit [31:0] probes_before, probes_after, none_before, none_after;
  drain();
  repeat (8) @(posedge clk);
  stat_read('h20, probes_before);
  stat_read('h88, none_before);
  accepted = -1;
  answered = -1;
  fork
    lookup_key(family, key, rsp);
    begin
      @(posedge clk iff (rst_n && s_lkp_tvalid && s_lkp_tready));
      accepted = cycle;
      @(posedge clk iff (rst_n && m_rsp_tvalid));
      answered = cycle;
    end
  join
  latency = int'(answered - accepted);
  stat_read('h20, probes_after);
  stat_read('h88, none_after);
  probes = int'(probes_after - probes_before);
  no_probe = int'(none_after - none_before);
endtask

// a /16 of the family with an empty index entry and no covering route
task automatic empty_top(input bit family, output bit [15:0] top);
  bit [127:0] word;
  forever begin
    top = 16'($urandom);
    if (model.answer(family, {top, 48'd0}).match) continue;
    u_backdoor.idx_get(family, top, word);
    if (word == jl_tb_fmt_pkg::idx_encode(family, '{default: 0})) break;
  end
endtask

// mask bit and the six filter bits of the key at one length, so that the
// lookup probes that length and finds nothing there
task automatic make_positive(input bit family, input bit [63:0] key, input int length);
  jl_tb_fmt_pkg::idx_entry_t entry;
  jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(family, length, key);
  int bank = jl_tb_fmt_pkg::bf_bank(hash);
  int word = jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW);
  bit [127:0] index_word;
  bit [64:0] value;
  u_backdoor.idx_get(family, key[63:48], index_word);
  entry = jl_tb_fmt_pkg::idx_unpack(family, index_word);
  entry.mask[length-17] = 1'b1;
  u_backdoor.idx_write_entry(family, key[63:48], entry);
  u_backdoor.bf_get(bank, word, value);
  u_backdoor.bf_put(bank, word, jl_tb_fmt_pkg::bf_encode(value[63:0] | jl_tb_fmt_pkg::bf_bits(hash)));
endtask

// whether the filter word in the RAM tests positive for the key at a length
task automatic filter_says(input bit family, input bit [63:0] key, input int length, output bit positive);
  jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(family, length, key);
  bit [63:0] bits = jl_tb_fmt_pkg::bf_bits(hash);
  bit [64:0] value;
  u_backdoor.bf_get(jl_tb_fmt_pkg::bf_bank(hash), jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW), value);
  positive = (value[63:0] & bits) == bits;
endtask

task automatic latency_case(input string what, input bit family, input bit [63:0] key, input int want_probes,
                            input answer_t want, input bit queried = 1'b1);
  int latency, probes, no_probe, limit;
  bit [47:0] rsp;
  timed_lookup(family, key, latency, rsp, probes, no_probe);
  if (want_probes == 0) limit = queried ? LATENCY_NO_PROBE : LATENCY_NO_QUERY;
  else limit = LATENCY_ONE_PROBE + LATENCY_PER_PROBE * (want_probes - 1);
  $display("latency: IPv%0d %s: %0d probes, %0d cycles (figure %0d)", family ? 6 : 4, what, probes, latency,
           limit);
  if (probes != want_probes || no_probe != (want_probes == 0))
    tb_fail($sformatf("%s: the statistics count %0d probes and %0d lookups without a probe, expected %0d and %0d",
                      what, probes, no_probe, want_probes, want_probes == 0));
  if (rsp[43] !== want.match || (want.match && (rsp[42:36] !== want.length || rsp[35:16] !== want.next_hop)))
    tb_fail($sformatf("%s: response %012h, expected match %0d /%0d nh %05h", what, rsp, want.match, want.length,
                      want.next_hop));
  if (latency > limit)
    tb_fail($sformatf("%s: %0d cycles from acceptance to response, the figure is %0d", what, latency, limit));
  latency_figure[want_probes].push_back(latency);
endtask

// routes at /20 (IPv4) or /40 (IPv6) and a hit at the longest present length
task automatic latency_family(input bit family);
  int status;
  bit [15:0] top;
  bit [63:0] key, other;
  int hit = family ? 48 : 24;
  int shorter = family ? 40 : 20;
  int longer[2] = family ? '{56, 64} : '{28, 32};
  bit positive;

  // no route under the /16 at all, then a short route
  empty_top(family, top);
  key = {top, 16'($urandom), 32'($urandom)};
  if (!family) key[31:0] = 0;
  latency_case("default, empty index entry", family, key, 0, make_answer(0, 0, 0), 1'b0);
  send_cmd(OP_INSERT, family, 16, key & length_mask(16), 20'h16000 + family, status);
  expect_status(status, ST_OK, "insert of the /16");
  latency_case("/16 in the index", family, key, 0, model.answer(family, key), 1'b0);

  // long routes, lookups under the longest
  send_cmd(OP_INSERT, family, shorter, key & length_mask(shorter), 20'h20000 + family, status);
  expect_status(status, ST_OK, "insert of the shorter route");
  send_cmd(OP_INSERT, family, hit, key & length_mask(hit), 20'h24000 + family, status);
  expect_status(status, ST_OK, "insert of the longest route");
  latency_case("one probe, hit at the longest length", family, key, 1, model.answer(family, key));

  // a key with a mask but no positive length
  for (int tries = 0; tries < 200; tries++) begin
    bit positive_short;
    other = {top, 16'($urandom), 32'($urandom)};
    if (!family) other[31:0] = 0;
    if (model.answer(family, other).length > 16) continue;
    filter_says(family, other, hit, positive);
    filter_says(family, other, shorter, positive_short);
    if (!positive && !positive_short) break;
  end
  latency_case("mask set, no positive length", family, other, 0, model.answer(family, other));

  // one and two longer lengths positive with no route there
  make_positive(family, key, longer[0]);
  latency_case("two probes, first without a route", family, key, 2, model.answer(family, key));
  make_positive(family, key, longer[1]);
  latency_case("three probes, two without a route", family, key, 3, model.answer(family, key));
endtask

task automatic t_latency();
  int rounds = 3;
  void'($value$plusargs("ROUNDS=%d", rounds));
  init_table(1);
  rsp_stall_percent = 0;
  sts_stall_percent = 0;
  repeat (4) @(posedge clk);

  for (int round = 0; round < rounds; round++) begin
    latency_family(0);
    latency_family(1);
  end

  for (int probes = 0; probes < 4; probes++) begin
    int sorted[$] = latency_figure[probes];
    sorted.sort();
    if (sorted.size() > 0)
      $display("latency: %0d probes, %0d lookups, min %0d, max %0d cycles", probes, sorted.size(), sorted[0],
               sorted[sorted.size()-1]);
  end
endtask

// equation (4) case: Bloom-positive at every candidate length, latency bound

localparam int LATENCY_BOUND = 1024;

// sets every mask bit of the /16 and the filter bits of each address at
// every candidate length, with correct parity, so each length is probed
task automatic force_positive(input bit family, input bit [15:0] top, input bit [63:0] keys[$]);
  jl_tb_fmt_pkg::idx_entry_t entry;
  int lengths = family ? 48 : 16;
  bit [127:0] word;
  u_backdoor.idx_get(family, top, word);
  entry = jl_tb_fmt_pkg::idx_unpack(family, word);
  entry.mask = family ? '1 : 48'hFFFF;
  u_backdoor.idx_write_entry(family, top, entry);
  foreach (keys[i])
    for (int length = 17; length < 17 + lengths; length++) begin
      jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(family, length, keys[i]);
      int bank = jl_tb_fmt_pkg::bf_bank(hash);
      int word = jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW);
      bit [64:0] value;
      u_backdoor.bf_get(bank, word, value);
      u_backdoor.bf_put(bank, word, jl_tb_fmt_pkg::bf_encode(value[63:0] | jl_tb_fmt_pkg::bf_bits(hash)));
    end
endtask

task automatic push_lookups(input bit family, input bit [63:0] keys[$]);
  foreach (keys[i]) begin
    lookup_req_t req;
    req.family = family;
    req.address = key_address(family, keys[i]);
    req.id = directed_next++;
    directed_q.push_back(req);
  end
endtask

task automatic wait_directed(input int limit);
  longint start = cycle;
  while ((directed_q.size() > 0 || (lkp_presenting && lkp_presented_id >= 0)) && cycle - start < limit)
    @(posedge clk);
  repeat (2 * LATENCY_BOUND) @(posedge clk);
endtask

task automatic eq4_family(input bit family);
  bit [15:0] top;
  bit [63:0] distinct[$], repeated[$], single[$];
  bit [63:0] key;
  int first_max, burst_max;
  bit [19:0] next_hop;

  // a /16 that holds no route
  forever begin
    bit [127:0] word;
    top = 16'($urandom);
    if (model.answer(family, {top, 48'd0}).match) continue;
    u_backdoor.idx_get(family, top, word);
    if (word == jl_tb_fmt_pkg::idx_encode(family, '{default: 0})) break;
  end
  for (int i = 0; i < 128; i++) begin
    key = {top, 16'($urandom), 32'($urandom)};
    if (!family) key[31:0] = 0;
    distinct.push_back(key);
  end
  key = {top, 48'h5A5A_0F0F_3C3C};
  if (!family) key[31:0] = 0;
  for (int i = 0; i < 128; i++) repeated.push_back(key);
  force_positive(family, top, distinct);
  force_positive(family, top, repeated);
  marked_family = family;
  marked_top = top;
  marked_seen = 0;

  // single lookups among normal traffic
  latency_max_marked = 0;
  start_lookups(0, 80);
  repeat (100) @(posedge clk);
  for (int i = 0; i < 16; i++) begin
    single.delete();
    single.push_back(distinct[i]);
    push_lookups(family, single);
    repeat (60) @(posedge clk);
  end
  wait_directed(20_000);
  first_max = latency_max_marked;

  // bursts that fill every reorder slot
  latency_max_marked = 0;
  push_lookups(family, distinct);
  wait_directed(200_000);
  burst_max = latency_max_marked;
  latency_max_marked = 0;
  push_lookups(family, repeated);
  wait_directed(200_000);
  stop_lookups();
  drain();

  $display("eq4: IPv%0d /16 %04h positive at %0d lengths, %0d marked responses", family ? 6 : 4, top,
           family ? 48 : 16, marked_seen);
  $display("eq4: IPv%0d acceptance to response, single %0d, distinct burst %0d, repeated burst %0d cycles",
           family ? 6 : 4, first_max, burst_max, latency_max_marked);
  if (marked_seen < 16 + 256) tb_fail($sformatf("only %0d of the forced lookups were answered", marked_seen));
  report_target($sformatf("IPv%0d equation (4) worst latency (cycles)", family ? 6 : 4),
                real'(first_max > burst_max ? (first_max > latency_max_marked ? first_max : latency_max_marked)
                                            : (burst_max > latency_max_marked ? burst_max : latency_max_marked)),
                real'(LATENCY_BOUND), 1);
  marked_family = -1;
endtask

// every marked lookup against the bound, by tag
int marked_over = 0;
int inflight_max = 0;

always @(posedge clk) begin
  if (rst_n && m_rsp_tvalid && m_rsp_tready && tag_marked[m_rsp_tdata[15:0]]) begin
    automatic int latency = int'(cycle - accepted_at[m_rsp_tdata[15:0]]);
    if (latency > LATENCY_BOUND) begin
      marked_over++;
      tb_fail($sformatf("eq4: tag %04h answered %0d cycles after acceptance", m_rsp_tdata[15:0], latency));
    end
  end
  if (sb.inflight.size() > inflight_max) inflight_max = sb.inflight.size();
end

// One IPv6 address positive at all 48 lengths, looked up every cycle. Each
// lookup follows the one before it, so only the first reads the filter, and
// every one of them probes all 48 lengths.
task automatic eq4_stream(input int count);
  bit [15:0] top;
  bit [63:0] key[$];
  longint first;
  int over_before = marked_over;
  bit [31:0] limit, no_slot, no_credit;
  empty_top(1, top);
  key.push_back({top, 16'($urandom), 32'($urandom)});
  force_positive(1, top, key);
  marked_family = 1;
  marked_top = top;
  marked_seen = 0;
  latency_max_marked = 0;
  inflight_max = 0;

  csr_read(R_LKP_LIMIT, limit);
  stat_clear();
  src_fixed = 1;
  src_fixed_family = 1;
  src_fixed_address = key_address(1, key[0]);
  first = lookups_accepted;
  src_on = 1;
  while (lookups_accepted - first < count) @(posedge clk);
  src_on = 0;
  drain();
  src_fixed = 0;
  stat_read('h2C, no_slot);
  stat_read('h30, no_credit);

  $display("eq4: IPv6 stream of one address at /16 %04h, %0d lookups, most in flight %0d (LKP_LIMIT %0d), worst latency %0d cycles",
           top, marked_seen, inflight_max, limit, latency_max_marked);
  $display("eq4: intake refused at LKP_LIMIT in %0d cycles, for probe-work credits in %0d", no_slot, no_credit);
  if (marked_seen != lookups_accepted - first)
    tb_fail($sformatf("eq4 stream: %0d of %0d lookups answered", marked_seen, lookups_accepted - first));
  if (marked_over != over_before)
    tb_fail($sformatf("eq4 stream: %0d lookups over %0d cycles", marked_over - over_before, LATENCY_BOUND));
  report_target("IPv6 one-address stream worst latency (cycles)", real'(latency_max_marked),
                real'(LATENCY_BOUND), 1);
  marked_family = -1;
endtask

// oldest lookup in flight against the bound, while the response port is held ready
bit bound_watch = 0;
longint bound_reported = -1;

always @(posedge clk)
  if (bound_watch && rst_n && sb.inflight.size() > 0 && cycle - sb.inflight[0].accepted > LATENCY_BOUND &&
      sb.inflight[0].accepted != bound_reported) begin
    automatic int older = 0;
    foreach (sb.inflight[i]) if (cycle - sb.inflight[i].accepted > LATENCY_BOUND / 2) older++;
    bound_reported = sb.inflight[0].accepted;
    tb_fail($sformatf("eq4: tag %04h accepted at cycle %0d is unanswered at cycle %0d, %0d in flight, %0d older than %0d cycles",
                      sb.inflight[0].tag, sb.inflight[0].accepted, cycle, sb.inflight.size(), older,
                      LATENCY_BOUND / 2));
  end

// Every key gets hash-table bank A 0 and bank B 1. Rows 0 to 42 carry no
// filter word or bit position, so the filter sees only the family, the
// length and the top 21 prefix bits of a key.
task automatic seeds_bank_pair();
  for (int row = 0; row < JL_KEY_W; row++) begin
    hash_t value = {$urandom, $urandom, $urandom};
    bit [31:0] word0, word1, word2;
    if (row < 43) value[JL_H_BF_WORD_LSB+:JL_H_BF_W-JL_H_BF_WORD_LSB] = '0;
    value[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W] = '0;
    value[JL_H_HT_OFFSET_LSB+:JL_HT_BANK_W] = '0;
    csr_write(R_SEED_ROW, row);
    csr_write(R_SEED_DATA0, value[31:0]);
    csr_write(R_SEED_DATA1, value[63:32]);
    csr_write(R_SEED_DATA2, 32'(value[86:64]));
    jl_tb_fmt_pkg::seed_set_row(row, value);
    csr_read(R_SEED_DATA0, word0);
    csr_read(R_SEED_DATA1, word1);
    csr_read(R_SEED_DATA2, word2);
    if ({word2[22:0], word1, word0} !== jl_tb_fmt_pkg::seed_row[row])
      tb_fail($sformatf("seed row %0d reads %h after its commit, expected %h", row, {word2[22:0], word1, word0},
                        jl_tb_fmt_pkg::seed_row[row]));
  end
endtask

function automatic void latency_summary(input int from, output int median, output int worst);
  int values[$];
  worst = 0;
  for (int i = from; i < sb.latency_hist.size(); i++) begin
    values.push_back(sb.latency_hist[i]);
    if (sb.latency_hist[i] > worst) worst = sb.latency_hist[i];
  end
  median = percentile_of(values, 0.5);
endfunction

// Routes /17 to /64 on one address, all in the one bank pair. Bursts of
// distinct addresses under the address's /21 then test positive at all 48
// lengths and probe from /64 down to their match, and so does a stream of
// one address that matches at /21.
task automatic eq4_bank_pair();
  int rounds = 4;
  int follow = 1024;
  int status, median, worst, round_worst = 0;
  int over_before;
  bit [63:0] anchor, key;
  bit [63:0] burst[$];
  bit drawn[bit [63:0]];
  bit [31:0] probes, no_credit, no_slot;
  longint first;
  void'($value$plusargs("ROUNDS=%d", rounds));
  void'($value$plusargs("FOLLOW=%d", follow));

  seeds_bank_pair();
  init_table(1);
  rsp_stall_percent = 0;
  sts_stall_percent = 0;

  anchor = random_bits64();
  for (int length = 17; length <= 64; length++) begin
    hash_t hash = jl_tb_fmt_pkg::route_hash(1, length, anchor);
    if (jl_tb_fmt_pkg::ht_bank_a(hash) != 0 || jl_tb_fmt_pkg::ht_bank_b(hash) != 1)
      tb_fail($sformatf("bank pair: /%0d hashes to banks %0d and %0d", length, jl_tb_fmt_pkg::ht_bank_a(hash),
                        jl_tb_fmt_pkg::ht_bank_b(hash)));
    send_cmd(OP_INSERT, 1, length, anchor & length_mask(length), random_next_hop(), status);
    if (status != ST_OK) tb_fail($sformatf("bank pair: insert of /%0d returned status %0d", length, status));
  end
  csr_write(R_LKP_LIMIT, 128);
  marked_family = 1;
  marked_top = anchor[63:48];
  over_before = marked_over;
  bound_watch = 1;

  // bursts of distinct addresses, one offered every cycle
  for (int round = 0; round < rounds; round++) begin
    int from = sb.latency_hist.size();
    burst.delete();
    while (burst.size() < 256) begin
      key = {anchor[63:43], 43'(random_bits64())};
      if (drawn.exists(key)) continue;
      drawn[key] = 1;
      burst.push_back(key);
    end
    stat_clear();
    inflight_max = 0;
    push_lookups(1, burst);
    drain();
    stat_read('h20, probes);
    stat_read('h30, no_credit);
    latency_summary(from, median, worst);
    if (worst > round_worst) round_worst = worst;
    $display("eq4 bank pair: round %0d, %0d lookups, %0.1f probes each, most in flight %0d, %0d cycles short of probe-work credits, latency median %0d worst %0d cycles",
             round, burst.size(), real'(probes) / real'(burst.size()), inflight_max, no_credit, median, worst);
  end

  // one address, each lookup following the one before
  key = {anchor[63:43], ~anchor[42], 42'(random_bits64())};
  first = lookups_accepted;
  begin
    int from = sb.latency_hist.size();
    stat_clear();
    inflight_max = 0;
    src_fixed = 1;
    src_fixed_family = 1;
    src_fixed_address = key_address(1, key);
    src_on = 1;
    while (lookups_accepted - first < follow) @(posedge clk);
    src_on = 0;
    drain();
    src_fixed = 0;
    stat_read('h20, probes);
    stat_read('h2C, no_slot);
    stat_read('h30, no_credit);
    latency_summary(from, median, worst);
  end
  bound_watch = 0;
  marked_family = -1;
  $display("eq4 bank pair: one address matching at /21, %0d lookups, %0.1f probes each, most in flight %0d, refused at LKP_LIMIT %0d and for probe-work credits %0d cycles, latency median %0d worst %0d cycles",
           lookups_accepted - first, real'(probes) / real'(lookups_accepted - first), inflight_max, no_slot,
           no_credit, median, worst);
  if (marked_over != over_before)
    $display("eq4 bank pair: %0d lookups answered more than %0d cycles after acceptance", marked_over - over_before,
             LATENCY_BOUND);
  report_target("IPv6 bank pair, distinct addresses, worst latency (cycles)", real'(round_worst),
                real'(LATENCY_BOUND), 1);
  report_target("IPv6 bank pair, one address, worst latency (cycles)", real'(worst), real'(LATENCY_BOUND), 1);
endtask

task automatic t_eq4_bound();
  int routes = 400;
  int stream = 0;
  string seeds = "reset";
  void'($value$plusargs("ROUTES=%d", routes));
  void'($value$plusargs("STREAM=%d", stream));
  void'($value$plusargs("SEEDS=%s", seeds));
  if (seeds == "bankpair") begin
    eq4_bank_pair();
    return;
  end
  if (seeds != "reset") $fatal(1, "t_eq4_bound: unknown +SEEDS=%s", seeds);
  use_length_histogram();
  init_table(1);
  rsp_stall_percent = 0;
  sts_stall_percent = 0;
  build_table(routes);

  // the bound holds for every slot in flight, the most that LKP_LIMIT allows
  csr_write(R_LKP_LIMIT, 128);
  latency_max = 0;
  if (stream > 0) begin
    eq4_stream(stream);
    return;
  end
  eq4_family(1);
  eq4_family(0);
  $display("eq4: worst latency of any lookup in the test %0d cycles", latency_max);
  report_target("worst latency of any lookup (cycles)", real'(latency_max), real'(LATENCY_BOUND), 1);
endtask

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

task automatic t_eq4_bound();
  int routes = 400;
  int stream = 0;
  void'($value$plusargs("ROUTES=%d", routes));
  void'($value$plusargs("STREAM=%d", stream));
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

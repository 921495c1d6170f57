// positive filter answers many at once, lookups of one to three reassembly groups, and followers

// Performance section: up to four positive answers of a cycle pass at once,
// and a follower of an answered leader takes two cycles less
localparam int POSITIVE_PORTS = 4;
localparam int BORROW_SAVING = 2;

// kinds of keys in the bursts
localparam int MIX_V4_NONE = 0;
localparam int MIX_V4_ONE = 1;
localparam int MIX_V4_FULL = 2;
localparam int MIX_V6_WIDE = 3;
localparam int MIX_TWIN = 4;

typedef struct packed {
  int queries;
  int positives;
  int probes;
  int no_probe;
} filter_work_t;

// statistics of filter_work_t, in its field order
int work_stat[4] = '{'h18, 'h1C, 'h20, 'h88};

function automatic string work_text(filter_work_t work);
  return $sformatf("%0d queries, %0d positive, %0d probes, %0d without a probe", work.queries, work.positives,
                   work.probes, work.no_probe);
endfunction

function automatic filter_work_t work_add(filter_work_t sum, filter_work_t work);
  sum.queries += work.queries;
  sum.positives += work.positives;
  sum.probes += work.probes;
  sum.no_probe += work.no_probe;
  return sum;
endfunction

// lengths above /16 of the family's routes under the /16
function automatic bit [47:0] model_mask(bit family, bit [15:0] top);
  bit [47:0] mask = '0;
  foreach (model.routes[i])
    if (model.routes[i].family == family && model.routes[i].length > 16 && model.routes[i].prefix[63:48] == top)
      mask[model.routes[i].length-17] = 1'b1;
  return mask;
endfunction

function automatic int longest_length(bit [47:0] mask);
  int longest = 0;
  for (int length = 17; length <= 64; length++) if (mask[length-17]) longest = length;
  return longest;
endfunction

// queries, positive answers and probes of a lookup, from the model's lengths
// and the filter words in the RAMs; probes go longest first and stop at a hit
task automatic expected_work(input bit family, input bit [63:0] key, output filter_work_t work);
  bit [47:0] mask = model_mask(family, key[63:48]);
  bit [19:0] next_hop;
  bit matched = 0;
  work = '0;
  for (int length = family_max(family); length > 16; length--)
    if (mask[length-17]) begin
      bit positive;
      work.queries++;
      filter_says(family, key, length, positive);
      if (positive) begin
        work.positives++;
        if (!matched) begin
          work.probes++;
          matched = model.find(family, length, key, next_hop);
        end
      end
    end
  work.no_probe = work.probes == 0;
endtask

// most queries of the lookup in one filter bank
function automatic int bank_most(bit family, bit [63:0] key, bit [47:0] mask);
  int per_bank[32];
  int most = 0;
  foreach (per_bank[b]) per_bank[b] = 0;
  for (int length = 17; length <= 64; length++)
    if (mask[length-17]) begin
      int bank = jl_tb_fmt_pkg::bf_bank(jl_tb_fmt_pkg::route_hash(family, length, key));
      per_bank[bank]++;
      if (per_bank[bank] > most) most = per_bank[bank];
    end
  return most;
endfunction

// the lookup accepted last, the leader of the next one
bit lead_valid = 0;
bit lead_family;
bit [63:0] lead_key;
int lead_commands;
bit lead_quiet;
int lead_resets;

always @(posedge clk)
  if (rst_n && s_lkp_tvalid && s_lkp_tready) begin
    lead_valid = 1;
    lead_family = s_lkp_tdata[144];
    lead_key = address_key(s_lkp_tdata[144], s_lkp_tdata[127:0]);
    lead_commands = sb.cmd_accepted;
    lead_quiet = sb.pending.size() == 0;
    lead_resets = reset_count;
  end

// Whether a lookup accepted next borrows from the last one. The tests run
// only commands that succeed, so a command since the leader always wrote.
function automatic bit borrows(bit family, bit [63:0] key);
  bit [47:0] mask;
  if (!lead_valid || lead_resets != reset_count || lead_family != family) return 0;
  if (lead_commands != sb.cmd_accepted || !lead_quiet) return 0;
  mask = model_mask(family, key[63:48]);
  if (mask == 0 || mask != model_mask(family, lead_key[63:48])) return 0;
  return ((key ^ lead_key) & length_mask(longest_length(mask))) == 0;
endfunction

// positive lengths with their filter bank, the other queried lengths in that
// bank and the two hash-table banks, for the report of a latency that misses its figure
task automatic positive_text(input bit family, input bit [63:0] key, output string text);
  bit [47:0] mask = model_mask(family, key[63:48]);
  text = "";
  for (int length = family_max(family); length > 16; length--)
    if (mask[length-17]) begin
      jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(family, length, key);
      string sharing = "";
      bit positive;
      filter_says(family, key, length, positive);
      if (!positive) continue;
      for (int other = 17; other <= 64; other++)
        if (other != length && mask[other-17] &&
            jl_tb_fmt_pkg::bf_bank(jl_tb_fmt_pkg::route_hash(family, other, key)) == jl_tb_fmt_pkg::bf_bank(hash))
          sharing = {sharing, $sformatf(" /%0d", other)};
      text = {text, $sformatf(" /%0d in filter bank %0d (shared with%s) and hash banks %0d and %0d", length,
                              jl_tb_fmt_pkg::bf_bank(hash), sharing.len() ? sharing : " none",
                              jl_tb_fmt_pkg::ht_bank_a(hash), jl_tb_fmt_pkg::ht_bank_b(hash))};
    end
endtask

// Unloaded latency by the Performance section, or -1 where it gives none:
// more than four positive answers with a second probe, and a follower with
// more than four positive answers. A follower reads no filter bank, so its
// figure does not depend on how its leader's queries share banks.
function automatic int latency_rule(filter_work_t work, int most_in_bank, bit borrow);
  int cycles;
  if (work.queries == 0) return LATENCY_NO_QUERY;
  cycles = work.probes == 0 ? LATENCY_NO_PROBE : LATENCY_ONE_PROBE + LATENCY_PER_PROBE * (work.probes - 1);
  if (borrow) return work.positives <= POSITIVE_PORTS ? cycles - BORROW_SAVING : -1;
  if (work.positives > POSITIVE_PORTS && work.probes > 1) return -1;
  if (work.positives > 0) cycles += (work.positives - 1) / POSITIVE_PORTS;
  return cycles + most_in_bank - 1;
endfunction

int timed_checked = 0;
int timed_unchecked = 0;

// One lookup on an idle block with the response port open. Its latency and
// its statistics must be those of the rules, and `borrow` says whether the
// case is meant as a follower. The scoreboard checks the answer.
task automatic timed_case(input string what, input bit family, input bit [63:0] key, input bit borrow,
                          output int latency);
  filter_work_t want, seen;
  bit [31:0] count_before[4], count_after[4];
  bit [47:0] rsp;
  bit [47:0] mask;
  longint accepted = -1, answered = -1;
  int most, rule;
  bit follows;
  drain();
  repeat (8) @(posedge clk);
  if (rsp_stall_percent != 0) tb_fail($sformatf("%s: timed with the response port stalled", what));
  mask = model_mask(family, key[63:48]);
  expected_work(family, key, want);
  most = bank_most(family, key, mask);
  follows = borrows(family, key);
  if (follows != borrow)
    tb_fail($sformatf("%s: the case %s its leader, meant to %s", what, follows ? "borrows from" : "does not borrow from",
                      borrow ? "borrow" : "not borrow"));
  rule = latency_rule(want, most, follows);
  foreach (work_stat[i]) stat_read(work_stat[i], count_before[i]);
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
  foreach (work_stat[i]) stat_read(work_stat[i], count_after[i]);
  seen.queries = count_after[0] - count_before[0];
  seen.positives = count_after[1] - count_before[1];
  seen.probes = count_after[2] - count_before[2];
  seen.no_probe = count_after[3] - count_before[3];

  $display("timed: IPv%0d %s%s: %0d queried lengths, at most %0d in one bank, %0d positive, %0d probes: %0d cycles (%s)",
           family ? 6 : 4, what, follows ? ", follower" : "", want.queries, most, want.positives, want.probes,
           latency, rule < 0 ? "no figure" : $sformatf("figure %0d", rule));
  if (seen != want) tb_fail($sformatf("%s: statistics count %s, expected %s", what, work_text(seen), work_text(want)));
  if (rule >= 0) begin
    timed_checked++;
    if (latency != rule) begin
      string text;
      positive_text(family, key, text);
      tb_fail($sformatf("IPv%0d %s, key %016h: %0d cycles from acceptance to response, the figure is %0d; positive:%s",
                        family ? 6 : 4, what, key, latency, rule, text));
    end
  end else timed_unchecked++;
endtask

// a key under the anchor that agrees with it in its first `depth` bits only
function automatic bit [63:0] key_at_depth(bit family, bit [63:0] anchor, int depth);
  bit [63:0] key = random_bits64();
  key = (anchor & length_mask(depth)) | (key & ~length_mask(depth));
  if (depth < family_max(family)) key[63-depth] = ~anchor[63-depth];
  if (!family) key[31:0] = 32'd0;
  return key;
endfunction

// route of the key at a length, or a neighbour that differs in its last bit
function automatic bit [63:0] route_prefix(bit family, bit [63:0] key, int length, bit neighbour);
  bit [63:0] prefix = key & length_mask(length);
  if (neighbour) prefix[64-length] = ~prefix[64-length];
  if (!family) prefix[31:0] = 32'd0;
  return prefix;
endfunction

task automatic post_route(input bit family, input int length, input bit [63:0] prefix);
  int id;
  post_cmd(OP_INSERT, family, length, prefix & length_mask(length), random_next_hop(), id);
  while (cmd_q.size() + sb.pending.size() >= 8) @(posedge clk);
endtask

// Lengths whose queries go to 32 different banks for a key with prefix bits
// 16 to 20 clear. The bank is then T XOR f(L) with one T for every length,
// and f(L) takes each value once over these lengths: 17 to 31 or the length
// 16 above, 32, 48 to 63, and 53 or 64. IPv4 has all its 16 lengths.
function automatic void spread_lengths(bit family, ref int lengths[$]);
  lengths.delete();
  if (!family) begin
    for (int length = 17; length <= 32; length++) lengths.push_back(length);
    return;
  end
  for (int length = 17; length <= 31; length++) lengths.push_back($urandom_range(1) ? length : length + 16);
  lengths.push_back(32);
  for (int length = 48; length <= 63; length++) lengths.push_back(length == 53 && $urandom_range(1) ? 64 : length);
  lengths.sort();
endfunction

function automatic bit [63:0] spread_key(bit family, bit [15:0] top);
  bit [63:0] key = {top, 5'd0, 43'(random_bits64())};
  if (!family) key[31:0] = 32'd0;
  return key;
endfunction

function automatic void shuffle_lengths(ref int lengths[$]);
  for (int i = lengths.size() - 1; i > 0; i--) begin
    int j = $urandom_range(i);
    int swap = lengths[i];
    lengths[i] = lengths[j];
    lengths[j] = swap;
  end
endfunction

// A key in an empty /16 whose queries all go to different banks: covering
// routes at `positives` lengths, the longest of which answers, and
// neighbours at the other queried lengths.
task automatic positive_case(input bit family, input int positives, input int queried, output bit [63:0] key);
  filter_work_t work;
  for (int tries = 0; tries < 4; tries++) begin
    int lengths[$];
    bit [15:0] top;
    spread_lengths(family, lengths);
    shuffle_lengths(lengths);
    empty_top(family, top);
    key = spread_key(family, top);
    for (int i = 0; i < queried; i++) post_route(family, lengths[i], route_prefix(family, key, lengths[i], i >= positives));
    wait_cmds();
    expected_work(family, key, work);
    if (work.queries == queried && work.positives == positives && work.probes == 1 &&
        bank_most(family, key, model_mask(family, top)) == 1)
      return;
    $display("positive case: /16 %04h gives %s, another /16 is drawn", top, work_text(work));
  end
  tb_fail($sformatf("no IPv%0d key positive at exactly %0d of %0d lengths in different banks", family ? 6 : 4,
                    positives, queried));
endtask

// ------------------------------------------------------------------
// bursts

filter_work_t burst_sum;
longint burst_count;

task automatic burst_start();
  burst_sum = '0;
  burst_count = 0;
  stat_clear();
endtask

task automatic burst_push(input bit family, input bit [63:0] key, input filter_work_t work);
  lookup_req_t req;
  req.family = family;
  req.address = key_address(family, key);
  req.id = directed_next++;
  directed_q.push_back(req);
  burst_sum = work_add(burst_sum, work);
  burst_count++;
endtask

// every lookup of the burst answered, and the statistics of all of them
task automatic burst_end(input string what);
  bit [31:0] lookups, responses, value[4];
  filter_work_t seen;
  int from = sb.latency_hist.size() - int'(burst_count);
  int median, worst;
  drain();
  stat_read('h00, lookups);
  stat_read('h04, responses);
  foreach (work_stat[i]) stat_read(work_stat[i], value[i]);
  seen = {value[0], value[1], value[2], value[3]};
  latency_summary(from < 0 ? 0 : from, median, worst);
  $display("burst: %s: %0d lookups, %s, latency median %0d worst %0d cycles", what, burst_count,
           work_text(seen), median, worst);
  if (lookups != burst_count || responses != burst_count)
    tb_fail($sformatf("%s: %0d lookups and %0d responses counted, %0d sent", what, lookups, responses, burst_count));
  if (seen != burst_sum)
    tb_fail($sformatf("%s: statistics count %s, expected %s", what, work_text(seen), work_text(burst_sum)));
  directed_rsp.delete();
endtask

// keys with the work each one makes, fixed while no command runs
bit pool_family[$];
bit [63:0] pool_key[$];
filter_work_t pool_work[$];
int pool_kind[$];

// the RAM's mask of every /16 of the pool against the model's
task automatic pool_check_masks();
  bit seen[bit [16:0]];
  foreach (pool_key[i]) begin
    bit [127:0] word;
    jl_tb_fmt_pkg::idx_entry_t entry;
    bit [47:0] want = model_mask(pool_family[i], pool_key[i][63:48]);
    if (seen.exists({pool_family[i], pool_key[i][63:48]})) continue;
    seen[{pool_family[i], pool_key[i][63:48]}] = 1;
    u_backdoor.idx_get(pool_family[i], pool_key[i][63:48], word);
    entry = jl_tb_fmt_pkg::idx_unpack(pool_family[i], word);
    if (entry.mask != want)
      tb_fail($sformatf("IPv%0d /16 %04h: index mask %012h, the routes give %012h", pool_family[i] ? 6 : 4,
                        pool_key[i][63:48], entry.mask, want));
  end
endtask

// Nested routes at `count` lengths under an anchor in an empty /16, and
// keys at random depths under it, so that a key is positive at every length
// of the chain down to its depth. The work of the keys is taken only once
// every filter word is final (pool_finish).
task automatic chain_top(input bit family, input int count, input int keys, input int kind,
                         output bit [63:0] anchor);
  int lengths[$];
  bit [15:0] top;
  empty_top(family, top);
  anchor = {top, 48'(random_bits64())};
  if (!family) anchor[31:0] = 32'd0;
  for (int length = 17; length <= family_max(family); length++) lengths.push_back(length);
  shuffle_lengths(lengths);
  lengths = lengths[0:count-1];
  foreach (lengths[i]) post_route(family, lengths[i], anchor);
  wait_cmds();
  for (int i = 0; i < keys; i++) begin
    pool_family.push_back(family);
    pool_key.push_back(key_at_depth(family, anchor, $urandom_range(16, family_max(family))));
    pool_kind.push_back(kind);
  end
endtask

// A quarter of the keys get one to three queried lengths without a route
// made positive, so that their probes miss first. No command may run after
// this, because a command rewrites the words it changes.
task automatic pool_finish(input int force_percent);
  pool_work.delete();
  foreach (pool_key[i]) begin
    bit family = pool_family[i];
    bit [47:0] mask = model_mask(family, pool_key[i][63:48]);
    int unrouted[$];
    bit [19:0] next_hop;
    for (int length = 17; length <= family_max(family); length++)
      if (mask[length-17] && !model.find(family, length, pool_key[i], next_hop)) unrouted.push_back(length);
    if (unrouted.size() > 0 && int'($urandom_range(99)) < force_percent)
      repeat ($urandom_range(1, 3)) make_positive(family, pool_key[i], unrouted[$urandom_range(unrouted.size() - 1)]);
  end
  foreach (pool_key[i]) begin
    filter_work_t work;
    expected_work(pool_family[i], pool_key[i], work);
    pool_work.push_back(work);
  end
endtask

// bursts of the pool's keys back to back, each followed at random by a lookup
// that borrows from it
task automatic pool_bursts(input string what, input int lookups, input int follow_percent);
  burst_start();
  for (int i = 0; i < lookups; i++) begin
    int pick = $urandom_range(pool_key.size() - 1);
    burst_push(pool_family[pick], pool_key[pick], pool_work[pick]);
    if (int'($urandom_range(99)) < follow_percent) burst_push(pool_family[pick], pool_key[pick], pool_work[pick]);
  end
  burst_end(what);
endtask

// ------------------------------------------------------------------

// Lone lookups positive at exactly 1 to 12 lengths in one cycle, then
// bursts of lookups positive at many lengths each.
task automatic t_positive_ports();
  int lookups = 1500;
  int latency;
  bit [63:0] anchor;
  filter_work_t total;
  void'($value$plusargs("LOOKUPS=%d", lookups));
  init_table(1);
  rsp_stall_percent = 0;
  sts_stall_percent = 0;

  // every query in its own bank, with 1 to 12 positive; IPv6 in one group of
  // sixteen queried lengths and in two
  for (int positives = 1; positives <= 12; positives++) begin
    bit [63:0] key;
    positive_case(0, positives, $urandom_range(positives, 16), key);
    timed_case($sformatf("%0d positive lengths", positives), 0, key, 0, latency);
    positive_case(1, positives, $urandom_range(positives, 16), key);
    timed_case($sformatf("%0d positive lengths, one group", positives), 1, key, 0, latency);
    positive_case(1, positives, $urandom_range(17, 32), key);
    timed_case($sformatf("%0d positive lengths, two groups", positives), 1, key, 0, latency);
  end

  // nested routes at many lengths, keys at every depth
  for (int i = 0; i < 6; i++) begin
    chain_top(0, $urandom_range(10, 16), 24, MIX_V4_FULL, anchor);
    chain_top(1, $urandom_range(20, 48), 24, MIX_V6_WIDE, anchor);
  end
  pool_check_masks();
  pool_finish(25);
  total = '0;
  foreach (pool_work[i]) total = work_add(total, pool_work[i]);
  $display("burst: %0d keys, %0.2f positive lengths a key on average", pool_key.size(),
           real'(total.positives) / real'(pool_key.size()));

  csr_write(R_LKP_LIMIT, 128);
  bound_watch = 1;
  pool_bursts("LKP_LIMIT 128, response port open", lookups, 0);
  bound_watch = 0;
  rsp_stall_percent = 30;
  pool_bursts("LKP_LIMIT 128, response port stalled 30%", lookups, 0);
  csr_write(R_LKP_LIMIT, 24);
  rsp_stall_percent = 0;
  bound_watch = 1;
  pool_bursts("LKP_LIMIT 24, followers, response port open", lookups / 2, 25);
  bound_watch = 0;
  $display("timed: %0d cases against a figure, %0d without one", timed_checked, timed_unchecked);
endtask

// ------------------------------------------------------------------
// lookups of three reassembly groups among IPv4 lookups of none, one and sixteen queried lengths

// for each key, one of its /16 and lengths that differs inside them, or -1
int pool_twin[$];

// A key that borrows from `key`: the bits past its longest queried length
// are drawn again.
function automatic bit [63:0] follower_key(bit family, bit [63:0] key);
  int longest = longest_length(model_mask(family, key[63:48]));
  bit [63:0] other = (key & length_mask(longest)) | (random_bits64() & ~length_mask(longest));
  if (!family) other[31:0] = 32'd0;
  return other;
endfunction

// /16s without a queried length: one with a /16 route and IPv6 routes of
// the same top bits, one with nothing
task automatic mix_none_tops(input int keys);
  bit [15:0] top;
  for (int round = 0; round < 2; round++) begin
    empty_top(0, top);
    if (round == 0) begin
      post_route(0, 16, {top, 48'd0});
      post_route(1, 40, {top, 48'(random_bits64())});
      post_route(1, 56, {top, 48'(random_bits64())});
    end
    for (int i = 0; i < keys; i++) begin
      pool_family.push_back(0);
      pool_key.push_back({top, 16'($urandom), 32'd0});
      pool_kind.push_back(MIX_V4_NONE);
    end
  end
  wait_cmds();
endtask

// an IPv4 /16 with /24 routes only: the anchor's and a neighbour's
task automatic mix_one_top(input int keys, output bit [63:0] anchor);
  bit [15:0] top;
  empty_top(0, top);
  anchor = {top, 16'($urandom), 32'd0};
  post_route(0, 24, anchor);
  post_route(0, 24, route_prefix(0, anchor, 24, 1));
  wait_cmds();
  for (int i = 0; i < keys; i++) begin
    pool_family.push_back(0);
    pool_key.push_back($urandom_range(1) ? key_at_depth(0, anchor, $urandom_range(24, 32))
                                          : key_at_depth(0, anchor, $urandom_range(16, 22)));
    pool_kind.push_back(MIX_V4_ONE);
  end
endtask

// a key of each key's /16 and lengths that differs from it in one bit inside them
task automatic mix_twins();
  int count = pool_key.size();
  for (int i = 0; i < count; i++) begin
    int longest = longest_length(model_mask(pool_family[i], pool_key[i][63:48]));
    bit [63:0] twin = pool_key[i];
    if (longest == 0) begin
      pool_twin.push_back(-1);
      continue;
    end
    twin[63-$urandom_range(16, longest - 1)] ^= 1'b1;
    pool_twin.push_back(pool_key.size());
    pool_family.push_back(pool_family[i]);
    pool_key.push_back(twin);
    pool_kind.push_back(MIX_TWIN);
  end
  while (pool_twin.size() < pool_key.size()) pool_twin.push_back(-1);
endtask

// Half the lookups are IPv6 of 33 to 48 queried lengths and half IPv4 of
// none, one or sixteen, drawn at random and offered back to back, so that
// lookups of one and of three reassembly entries meet, with and without
// positive answers. A fifth are followed by a lookup that borrows from them
// and a tenth by their twin, which must not borrow.
task automatic mix_burst(input string what, input int lookups);
  int by_kind[4][$];
  foreach (pool_kind[i]) if (pool_kind[i] < MIX_TWIN) by_kind[pool_kind[i]].push_back(i);
  burst_start();
  for (int i = 0; i < lookups; i++) begin
    int kind = $urandom_range(1) ? MIX_V6_WIDE : $urandom_range(MIX_V4_FULL);
    int pick = by_kind[kind][$urandom_range(by_kind[kind].size() - 1)];
    int next = $urandom_range(99);
    burst_push(pool_family[pick], pool_key[pick], pool_work[pick]);
    if (next < 20) burst_push(pool_family[pick], follower_key(pool_family[pick], pool_key[pick]), pool_work[pick]);
    else if (next < 30 && pool_twin[pick] >= 0) begin
      int twin = pool_twin[pick];
      burst_push(pool_family[twin], pool_key[twin], pool_work[twin]);
    end
  end
  burst_end(what);
endtask

// a key positive at the first length of its chain only, with `forced`
// longer lengths made positive without a route
task automatic lone_key(input bit family, input bit [63:0] anchor, input int forced, output bit [63:0] key);
  bit [47:0] mask = model_mask(family, anchor[63:48]);
  int lengths[$];
  for (int length = 17; length <= family_max(family); length++) if (mask[length-17]) lengths.push_back(length);
  do key = key_at_depth(family, anchor, lengths[0]); while (borrows(family, key));
  lengths = lengths[1:$];
  shuffle_lengths(lengths);
  for (int i = 0; i < forced; i++) make_positive(family, key, lengths[i]);
endtask

// a lone leader, answered, and then a lookup that borrows from it
task automatic timed_pair(input string what, input bit family, input bit [63:0] key);
  int latency;
  timed_case({what, ", leader"}, family, key, 0, latency);
  timed_case(what, family, follower_key(family, key), 1, latency);
endtask

task automatic t_release_mix();
  int lookups = 1200;
  int leaders = 0;
  bit [63:0] one_anchor, full_anchor, wide_anchor[3], key;
  int wide_lengths[3] = '{33, 40, 48};
  int latency;
  void'($value$plusargs("LOOKUPS=%d", lookups));
  void'($value$plusargs("LEADERS=%d", leaders));
  init_table(1);
  rsp_stall_percent = 0;
  sts_stall_percent = 0;

  // the /16s, their keys and twins, then the forced positives
  mix_none_tops(16);
  mix_one_top(16, one_anchor);
  for (int i = 0; i < 2; i++) chain_top(0, 16, 16, MIX_V4_FULL, full_anchor);
  foreach (wide_lengths[i]) chain_top(1, wide_lengths[i], 24, MIX_V6_WIDE, wide_anchor[i]);
  mix_twins();
  pool_check_masks();
  pool_finish(25);

  csr_write(R_LKP_LIMIT, 128);
  bound_watch = 1;
  mix_burst("LKP_LIMIT 128, response port open", lookups);
  bound_watch = 0;
  rsp_stall_percent = 30;
  mix_burst("LKP_LIMIT 128, response port stalled 30%", lookups);
  csr_write(R_LKP_LIMIT, 24);
  rsp_stall_percent = 60;
  mix_burst("LKP_LIMIT 24, response port stalled 60%", lookups / 2);
  rsp_stall_percent = 0;
  bound_watch = 1;
  mix_burst("LKP_LIMIT 24, response port open", lookups / 2);
  bound_watch = 0;

  // lone followers of answered leaders, with no, one, two and three probes
  mix_one_top(0, one_anchor);
  timed_pair("one queried length, negative", 0, key_at_depth(0, one_anchor, 20));
  timed_pair("one queried length, positive", 0, key_at_depth(0, one_anchor, 28));
  chain_top(0, 16, 0, MIX_V4_FULL, full_anchor);
  for (int forced = 0; forced < 3; forced++) begin
    lone_key(0, full_anchor, forced, key);
    timed_pair($sformatf("16 queried lengths, %0d probes", forced + 1), 0, key);
  end
  timed_pair("16 queried lengths, none positive", 0, key_at_depth(0, full_anchor, 16));
  for (int i = 0; i < 3; i++) begin
    chain_top(1, wide_lengths[i], 0, MIX_V6_WIDE, wide_anchor[i]);
    timed_pair($sformatf("%0d queried lengths, none positive", wide_lengths[i]), 1,
               key_at_depth(1, wide_anchor[i], 16));
    lone_key(1, wide_anchor[i], i, key);
    timed_pair($sformatf("%0d queried lengths, %0d probes", wide_lengths[i], i + 1), 1, key);
  end

  // a twin right after its leader reads the filter itself
  lone_key(0, full_anchor, 0, key);
  timed_case("16 queried lengths, leader of a twin", 0, key, 0, latency);
  key[63-$urandom_range(16, 30)] ^= 1'b1;
  timed_case("16 queried lengths, twin", 0, key, 0, latency);

  // an insert between two identical lookups makes the second read the filter
  lone_key(0, full_anchor, 0, key);
  timed_case("16 queried lengths, before an insert", 0, key, 0, latency);
  post_route(0, 32, key);
  wait_cmds();
  timed_case("16 queried lengths, same key after an insert", 0, key, 0, latency);

  // more lone IPv6 leaders of three groups, three keys to a chain
  for (int i = 0; i < leaders; i++) begin
    if (i % 3 == 0) chain_top(1, $urandom_range(33, 48), 0, MIX_V6_WIDE, wide_anchor[0]);
    lone_key(1, wide_anchor[0], i % 3, key);
    timed_pair($sformatf("three groups, %0d probes", i % 3 + 1), 1, key);
  end
  $display("timed: %0d cases against a figure, %0d without one", timed_checked, timed_unchecked);
endtask

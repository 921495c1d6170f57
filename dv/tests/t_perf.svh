// lookup rate, probes and latency at full load, on the table of
// dv/tests/cases/route_lengths.txt or the one named by +TABLE

// what the lookups accepted in a window meet in the built table
bit candidates_on = 0;
longint candidate_queries, candidate_negative, candidate_false_positive, candidate_probes;

// by family, for lookups matched above /16, at /16 or less, and unmatched
longint long_matched[2], long_probes[2], long_longer[2];
longint short_matched[2], short_probes[2], short_queried[2];
longint none_lookups[2], none_probes[2], none_queried[2];

function automatic void candidates_clear();
  candidate_queries = 0;
  candidate_negative = 0;
  candidate_false_positive = 0;
  candidate_probes = 0;
  long_matched = '{0, 0};
  long_probes = '{0, 0};
  long_longer = '{0, 0};
  short_matched = '{0, 0};
  short_probes = '{0, 0};
  short_queried = '{0, 0};
  none_lookups = '{0, 0};
  none_probes = '{0, 0};
  none_queried = '{0, 0};
  queried_clear();
endfunction

// Probes are the positive lengths from the longest down to the first one
// with a route. A lookup matched in the index counts as matching.
function automatic void candidates_account(bit family, bit [63:0] key);
  bit [47:0] mask = u_backdoor.mask_of(family, key[63:48]);
  int queried = $countones(mask);
  int match = -1;
  int probes = 0;
  queried_hist[family][queried]++;
  for (int length = family ? 64 : 32; length > 16; length--) begin
    bit placed, positive;
    if (!mask[length-17]) continue;
    candidate_queries++;
    placed = u_backdoor.route_placed(family, length, key);
    positive = placed || u_backdoor.filter_positive(family, length, key);
    if (!placed) begin
      candidate_negative++;
      if (positive) candidate_false_positive++;
    end
    if (match < 0 && positive) probes++;
    if (match < 0 && placed) match = length;
  end
  if (match < 0 && u_backdoor.short_valid[family][key[63:48]])
    match = int'(u_backdoor.short_length[family][key[63:48]]);
  candidate_probes += probes;
  if (match > 16) begin
    long_matched[family]++;
    long_probes[family] += probes;
    for (int length = match + 1; length <= (family ? 64 : 32); length++)
      if (mask[length-17]) long_longer[family]++;
  end else if (match >= 0) begin
    short_matched[family]++;
    short_probes[family] += probes;
    short_queried[family] += queried;
  end else begin
    none_lookups[family]++;
    none_probes[family] += probes;
    none_queried[family] += queried;
  end
endfunction

always @(posedge clk)
  if (candidates_on && rst_n && s_lkp_tvalid && s_lkp_tready)
    candidates_account(s_lkp_tdata[144], address_key(s_lkp_tdata[144], s_lkp_tdata[127:0]));

// backdoor-loaded table of the histogram, lookups enabled
task automatic perf_setup(input int offered);
  int limit;
  if ($value$plusargs("LKP_LIMIT=%d", limit)) begin
    csr_write(R_LKP_LIMIT, limit);
    $display("perf: LKP_LIMIT %0d", limit);
  end
  use_length_histogram();
  init_table(1);
  build_table(offered);
  rsp_stall_percent = 0;
  sts_stall_percent = 0;
  cmd_gap_percent = 0;
  u_mem.stall_percent = 0;
  u_mem.set_latency(4, 24);
endtask

// runs lookups at full rate until `count` are accepted, returns the rate
task automatic run_lookups(input int count, input int hit_percent, output real rate,
                           output longint cycles);
  longint first_accept, start_count;
  start_count = lookups_accepted;
  sb.latency_hist.delete();
  start_lookups(0, hit_percent);
  while (lookups_accepted == start_count) @(posedge clk);
  first_accept = cycle - 1;
  while (lookups_accepted - start_count < count) @(posedge clk);
  cycles = cycle - first_accept;
  rate = real'(lookups_accepted - start_count) / real'(cycles);
  stop_lookups();
endtask

function automatic real per_lookup(longint counts[2], longint lookups);
  return lookups ? real'(counts[0] + counts[1]) / real'(lookups) : 0.0;
endfunction

// Equation (3) for lookups of one family (0 or 1) or of both (-1): every
// lookup matched above /16 probes once for its match and once for each
// false positive above it, and every other lookup once for each false
// positive among its queried lengths. Returns probes per matching lookup.
function automatic real probes_predicted(int family, real f, bit long_only);
  longint matched = 0, certain = 0, candidates = 0;
  for (int i = 0; i < 2; i++) begin
    if (family >= 0 && family != i) continue;
    matched += long_matched[i];
    certain += long_matched[i];
    candidates += long_longer[i];
    if (!long_only) begin
      matched += short_matched[i];
      candidates += short_queried[i] + none_queried[i];
    end
  end
  return matched ? (real'(certain) + f * real'(candidates)) / real'(matched) : 0.0;
endfunction

function automatic void report_long_matches(int family, real f_equation, real f_measured);
  longint matched = 0, probes = 0, longer = 0;
  for (int i = 0; i < 2; i++)
    if (family < 0 || family == i) begin
      matched += long_matched[i];
      probes += long_probes[i];
      longer += long_longer[i];
    end
  $display("perf: %s lookups matched above /16 %0d, %0.4f probes each, equation (3) %0.4f with f of equation (6), %0.4f with the measured f, %0.3f candidate lengths above the match",
           family < 0 ? "all" : family_name(family[0]), matched, matched ? real'(probes) / real'(matched) : 0.0,
           probes_predicted(family, f_equation, 1), probes_predicted(family, f_measured, 1),
           matched ? real'(longer) / real'(matched) : 0.0);
endfunction

// Builds the shadow table alone and draws lookups as the lookup source does,
// without sending them, for the queried lengths of a full-size table.
task automatic table_only(input int offered, input int count, input int hit_percent);
  string file_name;
  bit family;
  use_length_histogram();
  build_table(offered, 0);
  src_hit_percent = hit_percent;
  queried_clear();
  repeat (count) begin
    family = 1'($urandom);
    queried_hist[family][queried_lengths(family, random_key(family))]++;
  end
  queried_report("table");
  if ($value$plusargs("QUERIED_FILE=%s", file_name)) queried_write(file_name);
  if (tb_errors > 0) $fatal(1, "table only: %0d errors", tb_errors);
  $display("table only: %0d lookups drawn, none sent", count);
  $finish;
endtask

task automatic t_perf_lookup();
  int offered = table_entries();
  int count = 200_000;
  int hit_percent = 85;
  real rate, probes_per_match, f_equation, f_measured;
  longint cycles, matched, short_matches, unmatched;
  bit [31:0] accepted, probes, matched_short, matched_long, queries, positives, no_probe;
  int median, tail;

  void'($value$plusargs("ROUTES=%d", offered));
  void'($value$plusargs("LOOKUPS=%d", count));
  void'($value$plusargs("HIT=%d", hit_percent));
  if ($test$plusargs("TABLE_ONLY")) table_only(offered, count, hit_percent);
  perf_setup(offered);

  stat_clear();
  candidates_clear();
  candidates_on = 1;
  run_lookups(count, hit_percent, rate, cycles);
  drain();
  candidates_on = 0;

  stat_read('h00, accepted);
  stat_read('h08, matched_short);
  stat_read('h0C, matched_long);
  stat_read('h18, queries);
  stat_read('h1C, positives);
  stat_read('h20, probes);
  stat_read('h88, no_probe);

  // Equation (6) with M/N = 16 bits per route, and the blocked filter's own
  // rate measured on lengths that hold no route for the address.
  f_equation = 0.5 ** (16.0 * $ln(2.0));
  f_measured = candidate_negative ? real'(candidate_false_positive) / real'(candidate_negative) : 0.0;
  probes_per_match = (matched_short + matched_long) ? real'(probes) / real'(matched_short + matched_long) : 0.0;
  median = percentile_of(sb.latency_hist, 0.5);
  tail = percentile_of(sb.latency_hist, 0.999);
  short_matches = short_matched[0] + short_matched[1];
  matched = long_matched[0] + long_matched[1] + short_matches;
  unmatched = none_lookups[0] + none_lookups[1];

  $display("perf: table load %0.4f (%0d routes), %0d lookups in %0d cycles, %0d%% under installed routes",
           u_backdoor.table_load(), model.size(), lookups_accepted, cycles, hit_percent);
  begin
    bit [31:0] held, no_slot, no_credit, no_filter;
    stat_read('h28, held);
    stat_read('h2C, no_slot);
    stat_read('h30, no_credit);
    stat_read('h34, no_filter);
    $display("perf: intake refused with a request waiting: %0d cycles held, %0d at LKP_LIMIT or no slot, %0d short of probe-work credits, %0d short of filter credits",
             held, no_slot, no_credit, no_filter);
  end
  $display("perf: accepted %0d, matched %0d (%0d by /16 or less), filter queries %0d, positive %0d, probes %0d, no probe %0d",
           accepted, matched_short + matched_long, matched_short, queries, positives, probes, no_probe);
  $display("perf: testbench count of the same lookups: queries %0d, probes %0d, matched %0d",
           candidate_queries, candidate_probes, matched);
  $display("perf: matched at /16 or less %0d, %0.3f queried lengths and %0.4f probes each; unmatched %0d, %0.3f and %0.4f",
           short_matches, per_lookup(short_queried, short_matches), per_lookup(short_probes, short_matches),
           unmatched, per_lookup(none_queried, unmatched), per_lookup(none_probes, unmatched));
  queried_report("perf");
  $display("perf: false-positive rate, equation (6) %0.6f, measured %0.6f (%0d of %0d)", f_equation,
           f_measured, candidate_false_positive, candidate_negative);
  report_long_matches(-1, f_equation, f_measured);
  report_long_matches(0, f_equation, f_measured);
  report_long_matches(1, f_equation, f_measured);
  $display("perf: probes per matching lookup %0.4f, equation (3) over the same lookups %0.4f with f of equation (6), %0.4f with the measured f",
           probes_per_match, probes_predicted(-1, f_equation, 0), probes_predicted(-1, f_measured, 0));
  $display("perf: latency min %0d, median %0d, 99th percentile %0d, 99.9th percentile %0d, max %0d cycles",
           percentile_of(sb.latency_hist, 0.0), median, percentile_of(sb.latency_hist, 0.99), tail,
           percentile_of(sb.latency_hist, 1.0));
  report_target("lookups per cycle", rate, 0.99, 0);
  report_target("hash probes per matching lookup", probes_per_match, 1.02, 1);
  report_target("median latency (cycles)", real'(median), 24.0, 1);
  report_target("99.9th percentile latency (cycles)", real'(tail), 64.0, 1);

  if (accepted != lookups_accepted)
    tb_fail($sformatf("lookups accepted statistic %0d, testbench counted %0d", accepted, lookups_accepted));
  if (queries != candidate_queries)
    tb_fail($sformatf("filter query statistic %0d, the table gives %0d", queries, candidate_queries));
  if (probes != candidate_probes)
    tb_fail($sformatf("probe statistic %0d, the table gives %0d", probes, candidate_probes));
endtask

// Commands run beside the lookups: long inserts from the histogram, short
// inserts of /8 to /16 whose index ranges are rewritten, deletes and modifies
// of both, with recent routes kept as lookup targets.
bit churn_on = 0;
int churn_done = 0;
int churn_short = 0;
jl_route churn_recent[$];
jl_route churn_short_routes[$];

function automatic void churn_remember(bit family, int length, bit [63:0] prefix);
  jl_route route = new(family, length, prefix);
  churn_recent.push_back(route);
  if (churn_recent.size() > 24) void'(churn_recent.pop_front());
  src_pool = churn_recent;
endfunction

task automatic churn_commands(input int window);
  int id;
  bit family;
  int length;
  bit [63:0] prefix;
  bit [19:0] old;
  jl_route route;
  while (churn_on) begin
    int pick = $urandom_range(99);
    route = model.pick();
    if (route == null || pick < 30) begin
      if (new_route(family, length, prefix, 17, 64)) begin
        post_cmd(OP_INSERT, family, length, prefix, random_next_hop(), id);
        churn_remember(family, length, prefix);
      end
    end else if (pick < 45) begin
      if (new_route(family, length, prefix, 8, 16)) begin
        post_cmd(OP_INSERT, family, length, prefix, random_next_hop(), id);
        churn_remember(family, length, prefix);
        route = new(family, length, prefix);
        churn_short_routes.push_back(route);
        churn_short++;
      end
    end else if (pick < 60 && churn_short_routes.size() > 0) begin
      // a short route inserted earlier, deleted or modified
      int at = $urandom_range(churn_short_routes.size() - 1);
      route = churn_short_routes[at];
      if (pick < 53) begin
        post_cmd(OP_DELETE, route.family, route.length, route.prefix, 0, id);
        churn_short_routes.delete(at);
      end else post_cmd(OP_MODIFY, route.family, route.length, route.prefix, random_next_hop(), id);
      churn_remember(route.family, route.length, route.prefix);
      churn_short++;
    end else if (pick < 85) begin
      post_cmd(OP_DELETE, route.family, route.length, route.prefix, 0, id);
      churn_remember(route.family, route.length, route.prefix);
    end else begin
      post_cmd(OP_MODIFY, route.family, route.length, route.prefix, random_next_hop(), id);
      churn_remember(route.family, route.length, route.prefix);
    end
    churn_done++;
    while (churn_on && cmd_q.size() + sb.pending.size() >= window) @(posedge clk);
  end
endtask

// the engine's share of the window as the command and status ports show it
bit busy_on = 0;
longint busy_window, busy_cycles, busy_starved;

always @(posedge clk)
  if (busy_on) begin
    busy_window++;
    if (sb.pending.size() > 0) busy_cycles++;
    if (cmd_q.size() == 0 && !cmd_presenting) busy_starved++;
  end

task automatic t_perf_update();
  int offered = table_entries();
  int count = 200_000;
  int hit_percent = 85;
  int target_percent = 70;
  real rate, busy;
  longint cycles;
  bit [31:0] held, statuses_ok, full, inserts, deletes, modifies;
  int start_done, start_short;

  void'($value$plusargs("ROUTES=%d", offered));
  void'($value$plusargs("LOOKUPS=%d", count));
  void'($value$plusargs("TARGET=%d", target_percent));
  perf_setup(offered);
  sb.allow_table_full = 1;

  // most lookups go under the routes of the latest commands
  src_pool_percent = target_percent;
  hit_percent = 100 - target_percent - 5;

  // commands start first so the queue is full for the whole window
  churn_on = 1;
  fork
    churn_commands(8);
  join_none
  repeat (2000) @(posedge clk);
  stat_clear();
  start_done = churn_done;
  start_short = churn_short;
  busy_window = 0;
  busy_cycles = 0;
  busy_starved = 0;
  busy_on = 1;
  run_lookups(count, hit_percent, rate, cycles);
  busy_on = 0;
  stat_read('h28, held);
  stat_read('h38, inserts);
  stat_read('h3C, deletes);
  stat_read('h40, modifies);
  stat_read('h48, statuses_ok);
  stat_read('h54, full);
  churn_on = 0;
  wait_cmds();
  drain();
  src_pool.delete();
  src_pool_percent = 0;

  busy = busy_window ? real'(busy_cycles) / real'(busy_window) : 0.0;
  $display("perf: table load %0.4f at the start, %0d routes at the end", u_backdoor.table_load(), model.size());
  $display("perf: %0d lookups in %0d cycles beside %0d commands (%0d of /16 or shorter; %0d inserts, %0d deletes, %0d modifies, %0d OK, %0d TABLE_FULL)",
           count, cycles, churn_done - start_done, churn_short - start_short, inserts, deletes, modifies,
           statuses_ok, full);
  $display("perf: %0d%% of lookups under the routes of the latest commands", target_percent);
  $display("perf: engine busy %0d of %0d cycles (%0.4f), command queue empty %0d cycles, intake held %0d cycles (%0.4f)",
           busy_cycles, busy_window, busy, busy_starved, held, real'(held) / real'(cycles));
  if (churn_done - start_done < 10) tb_fail("the engine was not kept busy");
  if (busy_starved > 0) tb_fail($sformatf("the command queue ran empty for %0d cycles", busy_starved));
  report_target("lookups per cycle with updates", rate, 0.93, 0);
endtask

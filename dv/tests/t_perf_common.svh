// route tables from a length histogram, register helpers and lookup monitors

// length histogram, percent of the family
real hist_family_share[2];
real hist_length_share[2][65];
bit [63:0] generated_by_length[2][65][$];
int generated_count[2][65];
int nest_percent = 70;
bit generated_key[bit [71:0]];

// ranked /16s of each family and the running sum of their weights
int spread_count[2];
real spread_exponent[2];
bit [15:0] spread_top[2][$];
real spread_sum[2][$];

function automatic bit load_length_histogram(string file_name);
  int fd, family, length, count;
  real percent, exponent;
  string line;
  fd = $fopen(file_name, "r");
  if (fd == 0) return 0;
  hist_family_share = '{0.0, 0.0};
  foreach (hist_length_share[f, l]) hist_length_share[f][l] = 0.0;
  spread_count = '{0, 0};
  spread_exponent = '{0.0, 0.0};
  while (!$feof(fd)) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() < 3 || line[0] == "#") continue;
    if ($sscanf(line, "spread %d %d %f", family, count, exponent) == 3) begin
      if ((family == 4 || family == 6) && count >= 1 && count <= 65536 && exponent >= 0.0) begin
        spread_count[family == 6] = count;
        spread_exponent[family == 6] = exponent;
      end else $fatal(1, "%s: bad spread line: %s", file_name, line);
    end else if ($sscanf(line, "share %d %f", family, percent) == 2) begin
      if (family == 4 || family == 6) hist_family_share[family == 6] = percent;
    end else if ($sscanf(line, "%d %d %f", family, length, percent) == 3) begin
      if ((family == 4 && length <= 32) || (family == 6 && length <= 64))
        hist_length_share[family == 6][length] = percent;
    end
  end
  $fclose(fd);
  for (int f = 0; f < 2; f++) spread_rank(f[0]);
  return hist_family_share[0] + hist_family_share[1] > 0.0;
endfunction

// picks the family's /16s in random order, rank 1 first
function automatic void spread_rank(bit family);
  int order[];
  real sum = 0.0;
  spread_top[family].delete();
  spread_sum[family].delete();
  if (spread_count[family] == 0) return;
  order = new[65536];
  foreach (order[i]) order[i] = i;
  for (int i = 0; i < spread_count[family]; i++) begin
    int j = $urandom_range(65535, i);
    int swap = order[i];
    order[i] = order[j];
    order[j] = swap;
    sum += 1.0 / (real'(i + 1) ** spread_exponent[family]);
    spread_top[family].push_back(16'(order[i]));
    spread_sum[family].push_back(sum);
  end
endfunction

function automatic bit [15:0] draw_spread_top(bit family);
  int low = 0;
  int high = spread_count[family] - 1;
  real pick = unit_random() * spread_sum[family][high];
  while (low < high) begin
    int middle = (low + high) / 2;
    if (pick < spread_sum[family][middle]) high = middle;
    else low = middle + 1;
  end
  return spread_top[family][low];
endfunction

task automatic use_length_histogram();
  string file_name = "dv/tests/cases/route_lengths.txt";
  string table_name;
  if ($value$plusargs("TABLE=%s", table_name)) file_name = {"dv/tests/cases/route_lengths_", table_name, ".txt"};
  void'($value$plusargs("LENGTHS=%s", file_name));
  if (!load_length_histogram(file_name)) $fatal(1, "cannot read the length histogram %s", file_name);
  $display("table: lengths from %s", file_name);
  void'($value$plusargs("NEST=%d", nest_percent));
  foreach (generated_by_length[f, l]) generated_by_length[f][l].delete();
  foreach (generated_count[f, l]) generated_count[f][l] = 0;
  generated_key.delete();
endtask

function automatic real unit_random();
  return real'($urandom) / 4294967296.0;
endfunction

function automatic bit draw_family_share();
  return unit_random() * (hist_family_share[0] + hist_family_share[1]) >= hist_family_share[0];
endfunction

function automatic int draw_length_share(bit family, int minimum = 0, int maximum = 64);
  real total = 0.0;
  real pick;
  for (int l = minimum; l <= maximum; l++) total += hist_length_share[family][l];
  pick = unit_random() * total;
  for (int l = minimum; l <= maximum; l++) begin
    if (pick < hist_length_share[family][l]) return l;
    pick -= hist_length_share[family][l];
  end
  for (int l = maximum; l >= minimum; l--) if (hist_length_share[family][l] > 0.0) return l;
  return minimum;
endfunction

// New routes nest under an earlier shorter route of the family, when there
// is one, with probability nest_percent. With a spread, the parent is /16 or
// longer, so the route keeps to a ranked /16.
//
// A busy IPv4 /16 runs out of prefixes (it holds 256 /24s), so with a spread
// a retry keeps the family and length and draws only a new prefix. Drawing
// them again would lower the IPv4 share and the share of /24.
function automatic bit new_route(output bit family, output int length, output bit [63:0] prefix,
                                 input int minimum = 0, input int maximum = 64);
  for (int tries = 0; tries < 16; tries++) begin
    int shorter = 0;
    int parent_min;
    if (tries == 0 || spread_count[family] == 0) begin
      family = draw_family_share();
      length = draw_length_share(family, minimum, maximum);
    end
    prefix = {$urandom, $urandom};
    parent_min = 0;
    if (spread_count[family] > 0) begin
      prefix[63:48] = draw_spread_top(family);
      parent_min = 16;
    end
    for (int l = parent_min; l < length; l++) shorter += generated_count[family][l];
    if (shorter > 0 && int'($urandom_range(99)) < nest_percent) begin
      int pick = $urandom_range(shorter - 1);
      for (int l = parent_min; l < length; l++) begin
        if (pick < generated_count[family][l]) begin
          bit [63:0] parent = generated_by_length[family][l][pick];
          prefix = (parent & jl_tb_fmt_pkg::prefix_mask(l)) | (prefix & ~jl_tb_fmt_pkg::prefix_mask(l));
          break;
        end
        pick -= generated_count[family][l];
      end
    end
    prefix &= jl_tb_fmt_pkg::prefix_mask(length);
    if (!family) prefix[31:0] = 32'd0;
    if (!generated_key.exists({family, 7'(length), prefix})) begin
      generated_key[{family, 7'(length), prefix}] = 1'b1;
      generated_by_length[family][length].push_back(prefix);
      generated_count[family][length]++;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic bit [19:0] random_next_hop();
  return 20'($urandom_range(20'hFFFFF, 1));
endfunction

// Offers routes to the backdoor builder, keeps every placed one in the model
// and, unless only the shadow table is wanted, writes the RAMs and the
// counter memory.
task automatic build_table(input int offered, input bit write = 1);
  bit family;
  int length;
  bit [63:0] prefix;
  bit [19:0] next_hop;
  int skipped = 0;
  u_backdoor.table_clear();
  for (int i = 0; i < offered; i++) begin
    if (!new_route(family, length, prefix)) begin
      skipped++;
      continue;
    end
    next_hop = random_next_hop();
    if (u_backdoor.table_add(family, length, prefix, next_hop)) model.put(family, length, prefix, next_hop);
  end
  if (write) begin
    u_backdoor.table_write_rams();
    u_backdoor.table_write_counters(fcnt_base, lcnt_base);
  end
  $display("table: %0d routes offered, %0d placed (%0d IPv4, %0d IPv6), %0d dropped, %0d duplicates",
           offered, u_backdoor.placed, model.count[0], model.count[1], u_backdoor.dropped, skipped);
  $display("table: load %0.4f of %0d entries, %0d counter saturations", u_backdoor.table_load(),
           32 * u_backdoor.ht_buckets, u_backdoor.saturations);
  busiest_report();
endtask

function automatic string family_name(bit family);
  return family ? "IPv6" : "IPv4";
endfunction

// lengths above /16 under the ten /16s with the most placed routes of /16 or longer
function automatic void busiest_report();
  int routes_under[2][65536];
  int used[2];
  foreach (routes_under[f, t]) routes_under[f][t] = 0;
  used = '{0, 0};
  foreach (u_backdoor.routes[i])
    if (u_backdoor.routes[i].length >= 16)
      routes_under[u_backdoor.routes[i].family][u_backdoor.routes[i].prefix[63:48]]++;
  for (int f = 0; f < 2; f++) begin
    string text = "";
    for (int t = 0; t < 65536; t++) if (routes_under[f][t] > 0) used[f]++;
    for (int rank = 1; rank <= 10; rank++) begin
      int best = 0;
      for (int t = 1; t < 65536; t++) if (routes_under[f][t] > routes_under[f][best]) best = t;
      if (routes_under[f][best] == 0) break;
      text = {text, $sformatf(" %04h:%0d/%0d", best, routes_under[f][best],
                              $countones(u_backdoor.mask_of(f[0], 16'(best))))};
      routes_under[f][best] = 0;
    end
    $display("table: %s routes of /16 or longer under %0d /16s, busiest as /16:routes/lengths above /16:%s",
             family_name(f[0]), used[f], text);
  end
endfunction

// lengths above /16 present under a lookup's /16, which are the filter
// queries of the lookup
longint queried_hist[2][49];

function automatic void queried_clear();
  foreach (queried_hist[f, n]) queried_hist[f][n] = 0;
endfunction

function automatic int queried_lengths(bit family, bit [63:0] key);
  return $countones(u_backdoor.mask_of(family, key[63:48]));
endfunction

function automatic real queried_mean(int family);
  longint lookups = 0, sum = 0;
  for (int f = 0; f < 2; f++)
    if (family < 0 || family == f)
      for (int n = 0; n <= 48; n++) begin
        lookups += queried_hist[f][n];
        sum += n * queried_hist[f][n];
      end
  return lookups ? real'(sum) / real'(lookups) : 0.0;
endfunction

function automatic void queried_report(string label);
  for (int family = -1; family < 2; family++) begin
    longint lookups = 0;
    string text = "";
    for (int n = 0; n <= 48; n++) begin
      longint count = family < 0 ? queried_hist[0][n] + queried_hist[1][n] : queried_hist[family][n];
      lookups += count;
      if (count > 0) text = {text, $sformatf(" %0d:%0d", n, count)};
    end
    $display("%s: queried lengths per lookup, %s, %0d lookups, mean %0.3f, histogram as lengths:lookups%s",
             label, family < 0 ? "both families" : family_name(family[0]), lookups, queried_mean(family), text);
  end
endfunction

// One line per count of queried lengths with its probability over both
// families, for tables outside the testbench.
function automatic void queried_write(string file_name);
  longint lookups = 0;
  int last = 0;
  int fd = $fopen(file_name, "w");
  if (fd == 0) begin
    tb_fail($sformatf("cannot write %s", file_name));
    return;
  end
  for (int n = 0; n <= 48; n++) begin
    lookups += queried_hist[0][n] + queried_hist[1][n];
    if (queried_hist[0][n] + queried_hist[1][n] > 0) last = n;
  end
  if (lookups == 0) begin
    tb_fail("no lookups for the queried lengths");
    $fclose(fd);
    return;
  end
  $fdisplay(fd, "# lengths above /16 under the lookup's /16, probability (%0d lookups, %0d routes placed, mean %0.4f)",
            lookups, u_backdoor.placed, queried_mean(-1));
  for (int n = 0; n <= last; n++)
    $fdisplay(fd, "%0d %0.6f", n, real'(queried_hist[0][n] + queried_hist[1][n]) / real'(lookups));
  $fclose(fd);
  $display("table: queried lengths written to %s", file_name);
endfunction

function automatic int table_entries();
  return 32 * (1 << HT_BUCKET_AW);
endfunction

// statistics and error log
task automatic stat_read(input int offset, output bit [31:0] value);
  csr_read(R_STAT_BASE + 12'(offset), value);
endtask

task automatic stat_clear();
  csr_write(R_STAT_CTRL, 32'h1);
endtask

typedef struct {
  bit [31:0] word0;
  bit [31:0] word1;
} log_record_t;

task automatic log_pop_all(output log_record_t records[$]);
  bit [31:0] count;
  log_record_t record;
  records.delete();
  csr_read(R_LOG_COUNT, count);
  repeat (count) begin
    csr_read(R_LOG_WORD0, record.word0);
    csr_read(R_LOG_WORD1, record.word1);
    records.push_back(record);
  end
endtask

task automatic log_clear();
  log_record_t records[$];
  log_pop_all(records);
  csr_write(R_LOG_OVERFLOW, 0);
  csr_write(R_ERR_STATUS, 32'hFF);
endtask

// whether a record with these fields was logged, code compared under code_mask
function automatic bit log_has(input log_record_t records[$], input bit [3:0] ram, input bit [3:0] kind,
                               input bit [3:0] agent, input bit [31:0] location, input bit [7:0] code,
                               input bit [7:0] code_mask = 8'hFF);
  bit [31:0] want = jl_tb_fmt_pkg::log_word0(ram, kind, agent, code);
  bit [31:0] mask = 32'h0FFF_FF00 | 32'(code_mask);
  foreach (records[i])
    if ((records[i].word0 & mask) == (want & mask) && records[i].word1 == location &&
        (records[i].word0 & 32'hF000_FF00) == 0)
      return 1'b1;
  return 1'b0;
endfunction

function automatic string log_text(input log_record_t records[$]);
  string text = "";
  foreach (records[i]) text = {text, $sformatf(" %08h:%08h", records[i].word0, records[i].word1)};
  return text.len() ? text : " none";
endfunction

task automatic expect_err_status(input bit [31:0] bits, input string what);
  bit [31:0] value;
  csr_read(R_ERR_STATUS, value);
  if ((value & bits) != bits) tb_fail($sformatf("%s: ERR_STATUS %08h, expected bits %08h", what, value, bits));
endtask

// acceptance cycle by tag, for latencies of single lookups
longint accepted_at[65536];
int latency_max = 0;
int latency_max_marked = 0;
bit [65535:0] tag_marked;
int marked_family = -1;
bit [15:0] marked_top;
int marked_seen = 0;

always @(posedge clk) begin
  if (rst_n && s_lkp_tvalid && s_lkp_tready) begin
    automatic bit [15:0] tag = s_lkp_tdata[143:128];
    automatic bit family = s_lkp_tdata[144];
    automatic bit [63:0] key = address_key(family, s_lkp_tdata[127:0]);
    accepted_at[tag] = cycle;
    tag_marked[tag] = marked_family == int'(family) && key[63:48] == marked_top;
  end
  if (rst_n && m_rsp_tvalid && m_rsp_tready) begin
    automatic bit [15:0] tag = m_rsp_tdata[15:0];
    automatic int latency = int'(cycle - accepted_at[tag]);
    if (latency > latency_max) latency_max = latency;
    if (tag_marked[tag]) begin
      marked_seen++;
      if (latency > latency_max_marked) latency_max_marked = latency;
    end
  end
end

// target figures
function automatic string verdict(bit met);
  return met ? "PASS" : "MISS";
endfunction

task automatic report_target(input string what, input real value, input real target, input bit at_most);
  bit met = at_most ? value <= target : value >= target;
  $display("target: %s %0.4f, %s %0.3f, %s", what, value, at_most ? "<=" : ">=", target, verdict(met));
  if (!met) tb_fail($sformatf("%s %0.4f misses its target %0.3f", what, value, target));
endtask

function automatic int percentile_of(input int values[$], input real fraction);
  int sorted[$];
  int index;
  if (values.size() == 0) return 0;
  sorted = values;
  sorted.sort();
  index = int'($ceil(fraction * sorted.size())) - 1;
  if (index < 0) index = 0;
  if (index >= sorted.size()) index = sorted.size() - 1;
  return sorted[index];
endfunction

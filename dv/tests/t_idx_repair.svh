// uncorrectable index entries rebuilt by the engine while lookups and commands run

localparam int REPAIR_RETRY = 1024;

// the entry the table implies: best route of /16 or less and the long lengths present
function automatic jl_tb_fmt_pkg::idx_entry_t implied_entry(bit family, bit [15:0] top);
  jl_tb_fmt_pkg::idx_entry_t entry = '{default: 0};
  bit matched;
  int length;
  bit [19:0] next_hop;
  model.trie[family].lookup({top, 48'd0}, 16, matched, length, next_hop);
  entry.short_valid = matched;
  entry.short_length = matched ? length : 0;
  entry.short_next_hop = matched ? next_hop : 20'd0;
  foreach (model.routes[i])
    if (model.routes[i].family == family && model.routes[i].length > 16 && model.routes[i].prefix[63:48] == top)
      entry.mask[model.routes[i].length-17] = 1'b1;
  return entry;
endfunction

// Repair time of the specification for n count beats, memory latency M, index
// wait W and bank wait B.
function automatic int repair_time(bit family, int memory, int index_wait, int bank_wait);
  int n = family ? 6 : 2;
  return 3 + (8 + index_wait) + (2 * n + ((n + 3) / 4) * (memory + 1) + 3) + 17 * (6 + 2 * (bank_wait + 4)) +
         (10 + 2 * index_wait);
endfunction

// first error response by {family, /16}
longint first_error_at[bit [16:0]];

always @(posedge clk)
  if (rst_n && m_rsp_tvalid && m_rsp_tready && m_rsp_tdata[45] && sb.inflight.size() > 0) begin
    automatic bit [16:0] where = {sb.inflight[0].family, sb.inflight[0].key[63:48]};
    if (!first_error_at.exists(where)) first_error_at[where] = cycle;
  end

// the cycle one watched index entry stops holding the broken word
bit watch_on = 0;
bit watch_family;
bit [15:0] watch_top;
bit [127:0] watch_word;
longint watch_written_at = -1;

always @(posedge clk)
  if (watch_on && watch_written_at < 0 && u_backdoor.idx_read(watch_family, watch_top) !== watch_word)
    watch_written_at = cycle;

// counter memory read latency, first arvalid to the last read beat
longint read_started[$];
bit read_waiting = 0;
int read_latency_max = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    read_started.delete();
    read_waiting = 0;
  end else begin
    if (m_axi_arvalid && !read_waiting) read_started.push_back(cycle);
    read_waiting = m_axi_arvalid && !m_axi_arready;
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast && read_started.size() > 0) begin
      automatic int latency = int'(cycle - read_started.pop_front());
      if (latency > read_latency_max) read_latency_max = latency;
    end
  end
end

// two distinct bits of the entry flipped, error responses allowed under it
task automatic idx_break(input bit family, input bit [15:0] top, output bit [127:0] word);
  int width = jl_tb_fmt_pkg::idx_word_w(family);
  int first = $urandom_range(width - 1);
  int second = (first + 1 + $urandom_range(width - 2)) % width;
  sb.error_region[{family, top}] = 1'b1;
  first_error_at.delete({family, top});
  u_backdoor.idx_flip(family, top, first);
  u_backdoor.idx_flip(family, top, second);
  u_backdoor.idx_get(family, top, word);
endtask

task automatic idx_state(input bit family, input bit [15:0] top, output bit clean, output bit same,
                         output string text);
  bit [127:0] word;
  jl_tb_fmt_pkg::idx_entry_t want = implied_entry(family, top);
  u_backdoor.idx_get(family, top, word);
  clean = jl_tb_fmt_pkg::idx_check(family, word).result == jl_tb_fmt_pkg::ECC_CLEAN;
  same = clean && word == jl_tb_fmt_pkg::idx_encode(family, want);
  text = $sformatf("RAM %h, expected %h", word, jl_tb_fmt_pkg::idx_encode(family, want));
endtask

// polls the entry until it reads clean, cycles waited or -1
task automatic wait_clean(input bit family, input bit [15:0] top, input int limit, output int cycles);
  longint start = cycle;
  bit clean, same;
  string text;
  cycles = -1;
  while (cycle - start < limit) begin
    repeat (8) @(posedge clk);
    idx_state(family, top, clean, same, text);
    if (clean) begin
      cycles = int'(cycle - start);
      break;
    end
  end
endtask

// /16s of four kinds: short routes only, long only, both, and none but a covering /8
task automatic repair_routes(input bit family, output bit [15:0] tops[$]);
  int id;
  bit [63:0] base;
  bit [19:0] old;
  tops.delete();
  for (int kind = 0; kind < 4; kind++) begin
    base = random_bits64();
    if (!family) base[31:0] = 32'd0;
    tops.push_back(base[63:48]);
    if (kind == 0 || kind == 2) post_cmd(OP_INSERT, family, 16, base & length_mask(16), random_next_hop(), id);
    if (kind == 0) post_cmd(OP_INSERT, family, 12, base & length_mask(12), random_next_hop(), id);
    if (kind == 1 || kind == 2)
      for (int i = 0; i < 6; i++) begin
        int length = family ? $urandom_range(17, 64) : $urandom_range(17, 32);
        bit [63:0] prefix = (base & length_mask(16)) | (random_bits64() & ~length_mask(16));
        prefix &= length_mask(length);
        if (!family) prefix[31:0] = 32'd0;
        if (!model.find(family, length, prefix, old)) post_cmd(OP_INSERT, family, length, prefix, random_next_hop(), id);
      end
    if (kind == 3) post_cmd(OP_INSERT, family, 8, base & length_mask(8), random_next_hop(), id);
  end
  wait_cmds();
endtask

// lookups under the /16s, most of them at the routes there
task automatic aim_lookups(input bit family, input bit [15:0] tops[$]);
  jl_route route;
  src_pool.delete();
  foreach (tops[i]) begin
    route = new(family, 16, {tops[i], 48'd0});
    src_pool.push_back(route);
  end
  foreach (model.routes[i])
    if (model.routes[i].family == family && model.routes[i].length > 16)
      foreach (tops[j])
        if (model.routes[i].prefix[63:48] == tops[j]) src_pool.push_back(model.routes[i]);
  src_pool_percent = 85;
  src_family = family;
endtask

// every lookup under the /16s answers as the model does and without the error flag
task automatic check_tops(input bit family, input bit [15:0] tops[$], input string what);
  bit [47:0] rsp;
  bit clean, same;
  string text;
  foreach (tops[i]) begin
    idx_state(family, tops[i], clean, same, text);
    if (!same) tb_fail($sformatf("%s: v%0d /16 %04h rebuilt wrongly, %s", what, family ? 6 : 4, tops[i], text));
    sb.error_region.delete({family, tops[i]});
  end
  foreach (tops[i])
    for (int n = 0; n < 8; n++) begin
      bit [63:0] key = {tops[i], 16'($urandom), 32'($urandom)};
      if (n < 4 && src_pool.size() > 0) key = random_key(family);
      key[63:48] = tops[i];
      if (!family) key[31:0] = 32'd0;
      lookup_key(family, key, rsp);
      if (rsp[45]) tb_fail($sformatf("%s: lookup under v%0d /16 %04h answered with the error flag", what,
                                     family ? 6 : 4, tops[i]));
    end
endtask

// one entry broken under full-rate lookups to it and no command: the time bound
task automatic repair_timed(input bit family);
  bit [15:0] tops[$];
  bit [15:0] top;
  int bound, taken;
  bit [31:0] rebuilt;

  repair_routes(family, tops);
  top = tops[2];
  aim_lookups(family, tops);
  start_lookups(0, 50);
  repeat (REPAIR_RETRY + 200) @(posedge clk);
  stat_clear();
  read_latency_max = 0;
  watch_family = family;
  watch_top = top;
  watch_written_at = -1;
  idx_break(family, top, watch_word);
  watch_on = 1;
  bound = repair_time(family, 24, 18 + 16, 16);
  for (int wait_cycles = 0; watch_written_at < 0 && wait_cycles < 8 * bound; wait_cycles++) @(posedge clk);
  watch_on = 0;
  stop_lookups();
  drain();

  // full lookup traffic: W at most 18 + WRITE_SHARE, B at most 16
  if (read_latency_max > 0) bound = repair_time(family, read_latency_max, 18 + 16, 16);
  taken = first_error_at.exists({family, top}) && watch_written_at >= 0 ?
      int'(watch_written_at - first_error_at[{family, top}]) : -1;
  stat_read('h90, rebuilt);
  $display("repair: v%0d /16 %04h rewritten %0d cycles after its first error response, bound %0d (memory latency %0d), %0d entries rebuilt",
           family ? 6 : 4, top, taken, bound, read_latency_max, rebuilt);
  if (watch_written_at < 0)
    tb_fail($sformatf("v%0d /16 %04h not rewritten within %0d cycles of the break", family ? 6 : 4, top, 8 * bound));
  else if (!first_error_at.exists({family, top}))
    tb_fail($sformatf("v%0d /16 %04h: no error response before the rewrite", family ? 6 : 4, top));
  else if (taken > bound)
    tb_fail($sformatf("v%0d /16 %04h rewritten %0d cycles after its first error response, bound %0d", family ? 6 : 4,
                      top, taken, bound));
  if (rebuilt != 1) tb_fail($sformatf("statistic 0x190 counts %0d rebuilt entries, expected 1", rebuilt));
  check_tops(family, tops, "timed repair");
endtask

// several entries broken while commands run
bit repair_churn_on = 0;

task automatic repair_churn();
  int id;
  while (repair_churn_on) begin
    random_command(id, 45, 30);
    while (repair_churn_on && cmd_q.size() + sb.pending.size() >= 2) @(posedge clk);
    repeat ($urandom_range(0, 100)) @(posedge clk);
  end
endtask

task automatic repair_busy(input bit family, input int limit);
  bit [15:0] tops[$];
  int cycles, worst = 0;

  repair_routes(family, tops);
  aim_lookups(family, tops);
  start_lookups(0, 50);
  repair_churn_on = 1;
  fork
    repair_churn();
  join_none
  repeat (300) @(posedge clk);
  foreach (tops[i]) begin
    bit [127:0] word;
    idx_break(family, tops[i], word);
    repeat ($urandom_range(0, 40)) @(posedge clk);
  end
  begin
    longint start = cycle;
    foreach (tops[i]) begin
      wait_clean(family, tops[i], limit - int'(cycle - start), cycles);
      if (cycles < 0)
        tb_fail($sformatf("v%0d /16 %04h still bad %0d cycles into the commands", family ? 6 : 4, tops[i], limit));
    end
    worst = int'(cycle - start);
  end
  repair_churn_on = 0;
  wait_cmds();
  stop_lookups();
  drain();
  $display("repair: v%0d, four entries broken under commands, %0d cycles until the last read clean or the limit", family ? 6 : 4, worst);
  check_tops(family, tops, "repair under commands");
endtask

// the rebuild's count reads fail: the entry stays bad and is tried again
task automatic repair_read_error(input bit family, input bit by_count);
  bit [15:0] tops[$];
  bit [15:0] top;
  bit [31:0] first_beat, errors_before, errors_after, value, rebuilt;
  int bound, cycles;
  bit clean, same;
  string text;
  bit [127:0] word;

  repair_routes(family, tops);
  top = tops[1];
  first_beat = lcnt_base + 32'(256 * (longint'(family) * 65536 + longint'(top)));
  aim_lookups(family, tops);
  start_lookups(0, 50);
  repeat (REPAIR_RETRY + 200) @(posedge clk);
  log_clear();
  stat_clear();
  read_latency_max = 0;
  stat_read('h84, errors_before);

  // the next counter read fails, or every read of the entry's count beats
  if (by_count) u_mem.inject_read_error_nth(u_mem.read_count);
  else for (int b = 0; b < 8; b++) u_mem.inject_read_error(first_beat + 32'(32 * b));
  idx_break(family, top, word);

  if (!by_count) begin
    repeat (3 * REPAIR_RETRY) @(posedge clk);
    idx_state(family, top, clean, same, text);
    stat_read('h84, errors_after);
    $display("repair: v%0d /16 %04h with its counts unreadable, %0d read errors in %0d cycles, entry %s",
             family ? 6 : 4, top, errors_after - errors_before, 3 * REPAIR_RETRY, clean ? "clean" : "still bad");
    if (clean) tb_fail($sformatf("v%0d /16 %04h reads clean although its counts could not be read", family ? 6 : 4, top));
    if (errors_after - errors_before < 2)
      tb_fail($sformatf("v%0d /16 %04h: %0d failed count reads in %0d cycles, expected a retry", family ? 6 : 4, top,
                        errors_after - errors_before, 3 * REPAIR_RETRY));
    expect_err_status(32'(1) << ERR_MEM_ERR, "failed repair read");
    csr_read(R_STATUS, value);
    if (!(value & ST_CNT_STALE)) tb_fail($sformatf("failed repair read: STATUS %08h without CNT_STALE", value));
    u_mem.clear_errors();
  end

  // Mended by a retry: after a mended memory within the retry interval and
  // one repair, after one failed read within two repairs and the interval.
  wait_clean(family, top, 8 * REPAIR_RETRY, cycles);
  bound = REPAIR_RETRY + (by_count ? 2 : 1) * repair_time(family, read_latency_max, 18 + 16, 16);
  stat_read('h84, errors_after);
  stat_read('h90, rebuilt);
  $display("repair: v%0d /16 %04h clean %0d cycles %s, %0d counter read errors, %0d entries rebuilt",
           family ? 6 : 4, top, cycles, by_count ? "after its break, one count read failing" :
           "after the memory was mended", errors_after - errors_before, rebuilt);
  if (cycles < 0 || cycles > bound)
    tb_fail($sformatf("v%0d /16 %04h: not rebuilt by a retry within %0d cycles (%0d)", family ? 6 : 4, top, bound,
                      cycles));
  if (by_count && errors_after == errors_before)
    tb_fail("the failing counter read was not met by the repair");
  u_mem.clear_errors();
  stop_lookups();
  drain();
  check_tops(family, tops, by_count ? "retry after one failed read" : "retry after failed reads");
endtask

task automatic t_idx_repair();
  int busy_limit = 10_000;
  void'($value$plusargs("BUSY_LIMIT=%d", busy_limit));
  init_table(1);
  csr_write(R_DEFAULT_NH_V4, 32'h0000_0E44);
  csr_write(R_DEFAULT_NH_V6, 32'h0000_0E66);
  rsp_stall_percent = 0;
  sts_stall_percent = 0;
  u_mem.stall_percent = 0;
  u_mem.fixed_latency = 1;
  u_mem.fixed_cycles = 10;
  gen.nest_percent = 40;
  fill_routes(60);

  repair_timed(0);
  repair_timed(1);

  // random memory latency and backpressure from here
  u_mem.stall_percent = 20;
  u_mem.set_latency(1, 24);
  rsp_stall_percent = 20;
  repair_busy(0, busy_limit);
  repair_busy(1, busy_limit);

  repair_read_error(0, 0);
  repair_read_error(1, 0);
  repair_read_error(1, 1);
  src_pool.delete();
  src_pool_percent = 0;
  src_family = -1;
endtask

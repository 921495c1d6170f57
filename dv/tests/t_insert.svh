// inserts through the command path: rate with slow memory, load at the first TABLE_FULL

task automatic t_insert_rate();
  int count = 400;
  int window = 8;
  int ids[$];
  int relocated = 0, other = 0;
  longint first_status_cycle = -1, last_status_cycle;
  longint start_statuses;
  bit family;
  int length;
  bit [63:0] prefix;
  real per_insert;

  void'($value$plusargs("INSERTS=%d", count));
  use_length_histogram();
  init_table(1);
  u_mem.fixed_latency = 1;
  u_mem.fixed_cycles = 100;
  u_mem.stall_percent = 0;
  sts_stall_percent = 0;
  cmd_gap_percent = 0;

  // short routes walk the index, so only routes longer than 16 are timed
  start_statuses = sb.status_seen;
  fork
    begin
      while (sb.status_seen - start_statuses < count) begin
        @(posedge clk);
        if (sb.status_seen - start_statuses == 1 && first_status_cycle < 0) first_status_cycle = cycle;
      end
      last_status_cycle = cycle;
    end
    for (int i = 0; i < count; i++) begin
      int id;
      while (!new_route(family, length, prefix, 17)) ;
      post_cmd(OP_INSERT, family, length, prefix, random_next_hop(), id);
      ids.push_back(id);
      while (cmd_q.size() + sb.pending.size() >= window) @(posedge clk);
    end
  join
  wait_cmds();

  foreach (ids[i]) begin
    if (status_by_id[ids[i]] != ST_OK) other++;
    else if (status_word[ids[i]][29:24] != 0) relocated++;
  end
  // the first status is the start of the clock, so count-1 intervals
  per_insert = real'(last_status_cycle - first_status_cycle) / real'(count - 1);
  $display("insert rate: %0d inserts with 100-cycle memory, %0d relocated, %0d not OK, load %0.4f",
           count, relocated, other, real'(model.size()) / real'(table_entries()));
  if (other != 0) tb_fail($sformatf("%0d inserts into a light table did not return OK", other));
  report_target("cycles per insert without relocation", per_insert, 400.0, 1);
endtask

// Buckets an insert can touch: both of the key's buckets and, within `depth`
// moves, the other buckets of the entries held there.
task automatic reachable_buckets(input bit family, input int length, input bit [63:0] prefix, input int depth,
                                output int found[$]);
  int frontier[$], next[$];
  bit seen[int];
  jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(family, length, prefix);
  found.delete();
  frontier.push_back(jl_tb_fmt_pkg::ht_bank_a(hash) * 65536 + jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW));
  frontier.push_back(jl_tb_fmt_pkg::ht_bank_b(hash) * 65536 + jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW));
  for (int level = 0; level <= depth; level++) begin
    next.delete();
    foreach (frontier[i]) begin
      int bank = frontier[i] / 65536, bucket = frontier[i] % 65536;
      if (seen.exists(frontier[i])) continue;
      seen[frontier[i]] = 1'b1;
      found.push_back(frontier[i]);
      if (level == depth) continue;
      for (int way = 0; way < 4; way++) begin
        jl_tb_fmt_pkg::ecc_check_t check;
        jl_tb_fmt_pkg::ht_entry_t entry;
        jl_tb_fmt_pkg::hash_t other;
        bit [95:0] word;
        u_backdoor.ht_get(bank, way, bucket, word);
        check = jl_tb_fmt_pkg::ht_check(word);
        entry = jl_tb_fmt_pkg::ht_unpack(check.data[87:0]);
        if (!entry.valid || !entry.marker_ok) continue;
        other = jl_tb_fmt_pkg::route_hash(entry.family, entry.length, entry.prefix);
        if (jl_tb_fmt_pkg::ht_bank_a(other) == bank && jl_tb_fmt_pkg::ht_bucket_a(other, HT_BUCKET_AW) == bucket)
          next.push_back(jl_tb_fmt_pkg::ht_bank_b(other) * 65536 + jl_tb_fmt_pkg::ht_bucket_b(other, HT_BUCKET_AW));
        else
          next.push_back(jl_tb_fmt_pkg::ht_bank_a(other) * 65536 + jl_tb_fmt_pkg::ht_bucket_a(other, HT_BUCKET_AW));
      end
    end
    frontier = next;
  end
endtask

// A copy of the hash table follows each insert by rereading the buckets it
// could reach, so the failed insert is compared against the table before it
// without a full snapshot per command.
task automatic t_insert_fail();
  int buckets = 1 << HT_BUCKET_AW;
  int limit = table_entries() * 2;
  int reach[$];
  int status, inserted = 0, failures = 0, lost = 0;
  bit family;
  int length;
  bit [63:0] prefix;
  bit [19:0] next_hop;
  bit [31:0] kick_limit;
  real load;

  use_length_histogram();
  init_table(1);
  u_mem.stall_percent = 0;
  u_mem.set_latency(2, 8);
  sts_stall_percent = 0;
  sb.allow_table_full = 1;
  csr_read(R_KICK_LIMIT, kick_limit);
  u_backdoor.ht_snapshot();

  for (int i = 0; i < limit; i++) begin
    while (!new_route(family, length, prefix)) ;
    next_hop = random_next_hop();
    reachable_buckets(family, length, prefix, int'(kick_limit), reach);
    send_cmd(OP_INSERT, family, length, prefix, next_hop, status);
    if (status == ST_OK) begin
      inserted++;
      foreach (reach[r])
        for (int way = 0; way < 4; way++)
          u_backdoor.ht_get(reach[r] / 65536, way, reach[r] % 65536,
                            u_backdoor.snapshot[((reach[r] / 65536) * 4 + way) * buckets + reach[r] % 65536]);
      continue;
    end
    if (status != ST_TABLE_FULL) begin
      tb_fail($sformatf("insert %0d returned %s", i, status_name(status)));
      break;
    end
    u_backdoor.ht_compare(failures);
    if (failures != 0) tb_fail($sformatf("the failed insert left %0d entries changed", failures));
    break;
  end

  // every route the model holds is still in one of its buckets
  foreach (model.routes[i]) begin
    int bank, way, bucket;
    bit found;
    u_backdoor.ht_locate(model.routes[i].family, model.routes[i].length, model.routes[i].prefix, found, bank, way,
                         bucket);
    if (!found) lost++;
  end
  if (lost) tb_fail($sformatf("%0d installed routes are in neither of their buckets", lost));

  load = real'(inserted) / real'(table_entries());
  $display("insert fail: first TABLE_FULL after %0d inserts, load %0.4f of %0d entries, kick limit %0d",
           inserted, load, table_entries(), kick_limit);
  if (inserted == limit) tb_fail("no insert failed");
  report_target("load at the first failed insert", load, 0.90, 0);

  // lookups of a sample of the installed routes
  rsp_stall_percent = 0;
  start_lookups(0, 90);
  repeat (4000) @(posedge clk);
  stop_lookups();
endtask

// kick chain bound: full neighbourhood, TABLE_FULL at limits 0 and 1, moves at limit 3

// a long route not yet placed, random in family and prefix
function automatic void random_long_route(output bit family, output int length, output bit [63:0] prefix);
  family = 1'($urandom);
  length = family ? 48 : 24;
  prefix = {$urandom, $urandom} & jl_tb_fmt_pkg::prefix_mask(length);
endfunction

// a new route with one of its buckets at (bank, bucket), and which side that is
function automatic bit route_into_bucket(int bank, int bucket, output bit family, output int length,
                                         output bit [63:0] prefix, output int side);
  for (int tries = 0; tries < 4_000_000; tries++) begin
    jl_tb_fmt_pkg::hash_t hash;
    random_long_route(family, length, prefix);
    if (u_backdoor.route_placed(family, length, prefix)) continue;
    hash = jl_tb_fmt_pkg::route_hash(family, length, prefix);
    if (jl_tb_fmt_pkg::ht_bank_a(hash) == bank && jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW) == bucket) begin
      side = 0;
      return 1'b1;
    end
    if (jl_tb_fmt_pkg::ht_bank_b(hash) == bank && jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW) == bucket) begin
      side = 1;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// routes of the neighbourhood and the other buckets of the last level filled
int kick_members[$];
int kick_next[$];

// fills every free way of a bucket
function automatic void fill_bucket(int bank, int bucket);
  for (int way = 0; way < 4; way++) begin
    bit family;
    int length, side, id;
    bit [63:0] prefix;
    if (u_backdoor.slot_route[u_backdoor.slot_index(bank, way, bucket)] >= 0) continue;
    if (!route_into_bucket(bank, bucket, family, length, prefix, side)) return;
    void'(u_backdoor.table_add_at(family, length, prefix, random_next_hop(), side, way));
    id = u_backdoor.routes.size() - 1;
    kick_members.push_back(id);
    kick_next.push_back(u_backdoor.routes[id].bank[1-side] * 65536 + u_backdoor.routes[id].bucket[1-side]);
  end
endfunction

bit kick_lookups_on = 0;

// full-rate lookups cycling over the given routes
task automatic lookups_to_routes();
  int next = 0;
  while (kick_lookups_on) begin
    while (directed_q.size() < 4 && kick_lookups_on) begin
      lookup_req_t req;
      jl_tb_fmt_pkg::route_t route = u_backdoor.routes[kick_members[next]];
      req.family = route.family;
      req.address = key_address(route.family, route.prefix | ({$urandom, $urandom} & ~length_mask(route.length)));
      req.id = directed_next++;
      directed_q.push_back(req);
      next = (next + 1) % kick_members.size();
    end
    @(posedge clk);
  end
endtask

task automatic t_kick_bound();
  bit family;
  int length, status, id, attempt;
  bit [63:0] prefix;
  int level0[$], level1[$], level2[$];
  bit built = 0;

  init_table(1);
  rsp_stall_percent = 0;
  sts_stall_percent = 0;
  u_mem.stall_percent = 0;

  // neighbourhood: the key's two buckets and every bucket one move away are
  // full, and a bucket two moves away has a free way
  for (attempt = 0; attempt < 20 && !built; attempt++) begin
    jl_tb_fmt_pkg::hash_t hash;
    bit free_at_two = 0;
    u_backdoor.table_clear();
    level0.delete();
    level1.delete();
    level2.delete();
    kick_members.delete();
    random_long_route(family, length, prefix);
    hash = jl_tb_fmt_pkg::route_hash(family, length, prefix);
    level0.push_back(jl_tb_fmt_pkg::ht_bank_a(hash) * 65536 + jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW));
    level0.push_back(jl_tb_fmt_pkg::ht_bank_b(hash) * 65536 + jl_tb_fmt_pkg::ht_bucket_b(hash, HT_BUCKET_AW));
    kick_next.delete();
    foreach (level0[i]) fill_bucket(level0[i] / 65536, level0[i] % 65536);
    level1 = kick_next;
    kick_next.delete();
    foreach (level1[i]) fill_bucket(level1[i] / 65536, level1[i] % 65536);
    level2 = kick_next;
    built = 1;
    foreach (level0[i]) if (u_backdoor.shadow_free_ways(level0[i] / 65536, level0[i] % 65536) != 0) built = 0;
    foreach (level1[i]) if (u_backdoor.shadow_free_ways(level1[i] / 65536, level1[i] % 65536) != 0) built = 0;
    foreach (level2[i]) if (u_backdoor.shadow_free_ways(level2[i] / 65536, level2[i] % 65536) != 0) free_at_two = 1;
    built &= free_at_two;
  end
  if (!built) begin
    tb_fail("no neighbourhood with a free way two moves away was found");
    return;
  end
  u_backdoor.table_write_rams();
  u_backdoor.table_write_counters(fcnt_base, lcnt_base);
  foreach (u_backdoor.routes[i])
    model.put(u_backdoor.routes[i].family, u_backdoor.routes[i].length, u_backdoor.routes[i].prefix,
              u_backdoor.routes[i].next_hop);
  $display("kick bound: %0d routes fill %0d buckets around v%0d %016h/%0d, %0d buckets two moves away",
           kick_members.size(), level0.size() + level1.size(), family ? 6 : 4, prefix, length, level2.size());

  // limits 0 and 1 fail and change nothing
  sb.allow_table_full = 1;
  for (int limit = 0; limit <= 1; limit++) begin
    int changed;
    csr_write(R_KICK_LIMIT, limit);
    u_backdoor.ht_snapshot();
    send_cmd(OP_INSERT, family, length, prefix, 20'h4B1D0, status);
    if (status != ST_TABLE_FULL)
      tb_fail($sformatf("insert with KICK_LIMIT %0d: status %s, expected TABLE_FULL", limit, status_name(status)));
    u_backdoor.ht_compare(changed);
    if (changed != 0) tb_fail($sformatf("KICK_LIMIT %0d: %0d entries changed by a failed insert", limit, changed));
  end

  // limit 3 moves entries while lookups to every member run at full rate
  sb.allow_table_full = 0;
  csr_write(R_KICK_LIMIT, 3);
  kick_lookups_on = 1;
  fork
    lookups_to_routes();
  join_none
  repeat (50) @(posedge clk);
  post_cmd(OP_INSERT, family, length, prefix, 20'h4B1D3, id);
  wait_status(id, status);
  repeat (100) @(posedge clk);
  kick_lookups_on = 0;
  drain();
  if (status != ST_OK)
    tb_fail($sformatf("insert with KICK_LIMIT 3: status %s, expected OK", status_name(status)));
  else if (status_word[id][29:24] == 0)
    tb_fail("insert with KICK_LIMIT 3 returned OK without moves into a full neighbourhood");
  else
    $display("kick bound: insert with KICK_LIMIT 3 made %0d moves", status_word[id][29:24]);

  // every route, the new one too, in one of its buckets with its own next hop
  foreach (model.routes[i]) begin
    int bank, way, bucket;
    bit found;
    u_backdoor.ht_locate(model.routes[i].family, model.routes[i].length, model.routes[i].prefix, found, bank, way,
                         bucket);
    if (!found)
      tb_fail($sformatf("%s is in neither of its buckets", model.routes[i].sprint()));
  end
  for (int i = 0; i < kick_members.size(); i++) begin
    bit [47:0] rsp;
    jl_tb_fmt_pkg::route_t route = u_backdoor.routes[kick_members[i]];
    lookup_key(route.family, route.prefix, rsp);
  end
  csr_write(R_KICK_LIMIT, 3);
endtask

// uncorrectable hash-table entries on the path of a relocating insert

// The new route's two buckets and every bucket one move away are full, and a
// bucket two moves away has a free way, as in t_kick_bound. Returns the
// buckets of each level as bank * 65536 + bucket.
task automatic reloc_build(output bit family, output int length, output bit [63:0] prefix, output int level1[$],
                           output int level2[$], output bit built);
  int level0[$];
  built = 0;
  for (int attempt = 0; attempt < 20 && !built; attempt++) begin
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
endtask

typedef struct {
  int bank;
  int way;
  int bucket;
  int route;
} reloc_bad_t;

// variant 0 breaks one full way in each bucket one move away, variant 1 every
// free way two moves away, variant 2 both
task automatic reloc_case(input int variant);
  bit family, built;
  int length, status, id, changed;
  bit [63:0] prefix;
  int level1[$], level2[$];
  reloc_bad_t bad[$];
  bit [7:0] code;

  init_table(1);
  reloc_build(family, length, prefix, level1, level2, built);
  if (!built) begin
    tb_fail("no neighbourhood with a free way two moves away was found");
    return;
  end
  u_backdoor.table_write_rams();
  u_backdoor.table_write_counters(fcnt_base, lcnt_base);
  foreach (u_backdoor.routes[i])
    model.put(u_backdoor.routes[i].family, u_backdoor.routes[i].length, u_backdoor.routes[i].prefix,
              u_backdoor.routes[i].next_hop);

  // the broken entries; a lookup of a route whose entry broke may answer with the error flag
  if (variant != 1)
    foreach (level1[i]) begin
      reloc_bad_t entry;
      entry.bank = level1[i] / 65536;
      entry.bucket = level1[i] % 65536;
      entry.way = $urandom_range(3);
      entry.route = u_backdoor.slot_route[u_backdoor.slot_index(entry.bank, entry.way, entry.bucket)];
      bad.push_back(entry);
    end
  if (variant != 0)
    foreach (level2[i])
      for (int way = 0; way < 4; way++)
        if (u_backdoor.slot_route[u_backdoor.slot_index(level2[i] / 65536, way, level2[i] % 65536)] < 0) begin
          reloc_bad_t entry;
          entry.bank = level2[i] / 65536;
          entry.bucket = level2[i] % 65536;
          entry.way = way;
          entry.route = -1;
          bad.push_back(entry);
        end
  foreach (bad[i]) begin
    bit duplicate = 0;
    for (int j = 0; j < i; j++)
      if (bad[j].bank == bad[i].bank && bad[j].bucket == bad[i].bucket && bad[j].way == bad[i].way) duplicate = 1;
    if (duplicate) continue;
    ht_break(bad[i].bank, bad[i].way, bad[i].bucket, 1, code);
    if (bad[i].route >= 0) sb.error_region[{u_backdoor.routes[bad[i].route].family,
                                            u_backdoor.routes[bad[i].route].prefix[63:48]}] = 1;
  end
  $display("reloc ecc: variant %0d, %0d routes around v%0d %016h/%0d, %0d entries broken", variant,
           kick_members.size(), family ? 6 : 4, prefix, length, bad.size());

  // the insert under full-rate lookups of every member
  sb.allow_table_full = 1;
  csr_write(R_KICK_LIMIT, 3);
  kick_lookups_on = 1;
  fork
    lookups_to_routes();
  join_none
  repeat (50) @(posedge clk);
  post_cmd(OP_INSERT, family, length, prefix, 20'h5EC0 + variant, id);
  wait_status(id, status);
  repeat (100) @(posedge clk);
  kick_lookups_on = 0;
  drain();
  sb.allow_table_full = 0;
  $display("reloc ecc: variant %0d insert %s with %0d moves", variant, status_name(status), status_word[id][29:24]);
  if (status != ST_OK && status != ST_TABLE_FULL)
    tb_fail($sformatf("variant %0d: insert with bad entries off its buckets gave %s", variant, status_name(status)));

  // A bad entry that held a route must still read bad, since overwriting it
  // would lose that route without an error flag.
  foreach (bad[i])
    if (bad[i].route >= 0) begin
      jl_tb_fmt_pkg::ecc_check_t check;
      ht_result(bad[i].bank, bad[i].way, bad[i].bucket, check);
      if (check.result != jl_tb_fmt_pkg::ECC_UNCORRECTABLE)
        tb_fail($sformatf("variant %0d: the bad entry %0d.%0d.%0d of v%0d %016h/%0d was overwritten", variant,
                          bad[i].bank, bad[i].bucket, bad[i].way, u_backdoor.routes[bad[i].route].family ? 6 : 4,
                          u_backdoor.routes[bad[i].route].prefix, u_backdoor.routes[bad[i].route].length));
    end

  // every other route is still in one of its buckets and answers
  foreach (model.routes[i]) begin
    int bank, way, bucket;
    bit found, broken = 0;
    foreach (bad[j])
      if (bad[j].route >= 0 && u_backdoor.routes[bad[j].route].family == model.routes[i].family &&
          u_backdoor.routes[bad[j].route].length == model.routes[i].length &&
          u_backdoor.routes[bad[j].route].prefix == model.routes[i].prefix)
        broken = 1;
    if (broken) continue;
    u_backdoor.ht_locate(model.routes[i].family, model.routes[i].length, model.routes[i].prefix, found, bank, way,
                         bucket);
    if (!found) tb_fail($sformatf("variant %0d: %s is in neither of its buckets", variant, model.routes[i].sprint()));
  end
  for (int i = 0; i < kick_members.size(); i++) begin
    bit [47:0] rsp;
    jl_tb_fmt_pkg::route_t route = u_backdoor.routes[kick_members[i]];
    lookup_key(route.family, route.prefix, rsp);
  end
  if (status == ST_OK) begin
    bit [47:0] rsp;
    lookup_key(family, prefix, rsp);
  end
  drain();
  sb.error_region.delete();
  csr_write(R_CTRL, 0);
endtask

task automatic t_reloc_ecc();
  rsp_stall_percent = 0;
  sts_stall_percent = 0;
  u_mem.stall_percent = 0;
  for (int variant = 0; variant < 3; variant++) reloc_case(variant);
endtask

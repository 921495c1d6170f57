// a short route deleted while the hash-table entry of the route covering it is uncorrectable

task automatic cover_case(input bit family, input int outer, input int inner);
  test_route_t covering, route;
  jl_route aim[$], target;
  int bank, way, bucket, status, wrong = 0, bad = 0;
  bit [7:0] code;
  bit [15:0] first;
  string name = $sformatf("v%0d /%0d under /%0d", family ? 6 : 4, inner, outer);

  // the covering route and a shorter-than-/16 route under it
  fresh_route(family, outer, covering);
  install(covering);
  route = covering;
  route.length = inner;
  route.prefix = (covering.prefix | (random_bits64() & ~length_mask(outer))) & length_mask(inner);
  if (!family) route.prefix[31:0] = 32'd0;
  route.next_hop = random_next_hop();
  install(route);
  locate(covering, bank, way, bucket);
  ht_break(bank, way, bucket, 1, code);

  // lookups under the inner route while it is deleted; a non-error answer must be right
  target = new(family, inner, route.prefix);
  aim.push_back(target);
  src_pool = aim;
  src_pool_percent = 95;
  src_family = family;
  start_lookups(0, 0);
  repeat (50) @(posedge clk);
  // The model is left as it is, so every lookup in flight must still see the inner route.
  send_cmd(OP_DELETE, family, inner, route.prefix, 0, status);
  // The covering search meets the bad entry, so the delete must end with
  // ECC_ERROR and change nothing (Command semantics, Delete).
  begin
    int found_bank, found_way, found_bucket;
    bit found;
    u_backdoor.ht_locate(family, inner, route.prefix, found, found_bank, found_way, found_bucket);
    if (found) model.put(family, inner, route.prefix, route.next_hop);
    if (status != ST_ECC_ERROR)
      tb_fail($sformatf("%s: delete under a bad covering entry gave %s, expected ECC_ERROR", name, status_name(status)));
    if (!found) tb_fail($sformatf("%s: route gone after a delete that ended with %s", name, status_name(status)));
  end
  repeat (500) @(posedge clk);
  stop_lookups();
  drain();

  // each index entry of the range holds the covering route or reads bad
  first = route.prefix[63:48];
  for (int i = 0; i < (1 << (16 - inner)); i++) begin
    bit clean, same;
    string text;
    idx_state(family, first + 16'(i), clean, same, text);
    if (!clean) bad++;
    else if (!same) begin
      wrong++;
      if (wrong <= 2) tb_fail($sformatf("%s: /16 %04h after the delete, %s", name, first + 16'(i), text));
    end
  end
  $display("cover ecc: %s, %0d index entries of the range bad, %0d wrong", name, bad, wrong);

  // clear the bad entry and put the covering route back with its next hop
  clear_expect(bank, bucket, way, ST_OK, {name, " covering entry"});
  model.take(family, outer, covering.prefix);
  install(covering);
  probe_route(covering, 4, 0, {name, " covering route put back"});

  // with the covering entry clean the inner route deletes, and its range answers the covering route
  send_cmd(OP_DELETE, family, inner, route.prefix, 0, status);
  if (status == ST_OK) model.take(family, inner, route.prefix);
  else tb_fail($sformatf("%s: second delete of the inner route gave %s", name, status_name(status)));
  for (int i = 0; i < (1 << (16 - inner)); i++) begin
    bit clean, same;
    string text;
    idx_state(family, first + 16'(i), clean, same, text);
    if (!clean || !same) begin
      tb_fail($sformatf("%s: /16 %04h after the second delete, %s", name, first + 16'(i), text));
      break;
    end
  end

  send_cmd(OP_DELETE, family, outer, covering.prefix, 0, status);
  if (status == ST_OK) model.take(family, outer, covering.prefix);
  else tb_fail($sformatf("%s: delete of the covering route gave %s", name, status_name(status)));
  log_clear();
endtask

// An index entry under a covering route whose hash-table entry is bad cannot
// be rebuilt: it must stay bad, every lookup under it flagged, until the
// covering entry is cleared and the route inserted again.
task automatic cover_repair(input bit family, input int outer);
  test_route_t covering;
  jl_route aim[$], target;
  int bank, way, bucket, cycles;
  bit clean, same;
  bit [7:0] code;
  bit [127:0] word;
  bit [15:0] top;
  bit [63:0] key;
  string text, name = $sformatf("v%0d repair under a bad /%0d", family ? 6 : 4, outer);

  fresh_route(family, outer, covering);
  install(covering);
  key = covering.prefix | (random_bits64() & ~length_mask(outer));
  if (!family) key[31:0] = 32'd0;
  top = key[63:48];
  locate(covering, bank, way, bucket);
  ht_break(bank, way, bucket, 1, code);
  idx_break(family, top, word);

  // lookups under the /16 for three retry periods: the entry stays bad and every answer is flagged
  sb.allow_error = 0;
  target = new(family, 16, {top, 48'd0});
  aim.push_back(target);
  src_pool = aim;
  src_pool_percent = 100;
  src_family = family;
  start_lookups(20, 0);
  repeat (3 * REPAIR_RETRY + 500) @(posedge clk);
  idx_state(family, top, clean, same, text);
  if (clean) tb_fail($sformatf("%s: /16 %04h rewritten while the covering entry is bad, %s", name, top, text));
  stop_lookups();
  drain();
  begin
    bit [31:0] errors;
    stat_read('h14, errors);
    if (errors == 0) tb_fail($sformatf("%s: no error responses under the bad entry", name));
  end

  // clear, insert again, and the entry is rebuilt with the covering route
  clear_expect(bank, bucket, way, ST_OK, {name, " covering entry"});
  model.take(family, outer, covering.prefix);
  install(covering);
  start_lookups(0, 0);
  wait_clean(family, top, 3 * REPAIR_RETRY + 2000, cycles);
  stop_lookups();
  drain();
  idx_state(family, top, clean, same, text);
  if (!same) tb_fail($sformatf("%s: /16 %04h after the covering route was put back, %s", name, top, text));
  sb.error_region.delete();
  probe_route(covering, 4, 0, {name, " after the repair"});
  log_clear();
endtask

task automatic t_cover_ecc();
  test_route_t other;
  init_table(1);
  for (int i = 0; i < 20; i++) begin
    bit family = 1'($urandom);
    install_fresh(family, family ? 40 : 22, other);
  end
  wait_cmds();
  sb.auto_model = 0;
  sb.allow_error = 1;
  cover_case(0, 8, 12);
  cover_case(0, 4, 14);
  cover_case(1, 8, 13);
  cover_case(1, 10, 16);
  stat_clear();
  cover_repair(0, 8);
  cover_repair(1, 12);
  sb.allow_error = 0;
  src_pool.delete();
  src_pool_percent = 0;
  src_family = -1;
  start_lookups(0, 80);
  repeat (1000) @(posedge clk);
  stop_lookups();
  drain();
  sb.auto_model = 1;
endtask

// commands on one route, or on two routes sharing a bucket or filter word,
// back to back under full-rate lookups aimed at them

localparam int SAME_PATTERNS = 8;

// a route of the given length, under the covering route when there is one
function automatic jl_route same_pick(bit family, int length, jl_route covering);
  bit [63:0] prefix = random_bits64();
  jl_route route;
  if (covering != null) prefix = covering.prefix | (prefix & ~length_mask(covering.length));
  if (!family) prefix[31:0] = 32'd0;
  route = new(family, length, prefix, random_next_hop());
  return route;
endfunction

// a second route of the same family and length whose bucket A or filter word
// equals the first's, or null when none turns up
function automatic jl_route same_neighbour(jl_route route, bit by_filter);
  jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(route.family, route.length, route.prefix);
  bit [19:0] old;
  jl_route found;
  for (int tries = 0; tries < 20000; tries++) begin
    bit [63:0] prefix = random_bits64() & length_mask(route.length);
    jl_tb_fmt_pkg::hash_t other;
    if (!route.family) prefix[31:0] = 32'd0;
    if (prefix == route.prefix || model.find(route.family, route.length, prefix, old)) continue;
    other = jl_tb_fmt_pkg::route_hash(route.family, route.length, prefix);
    if (by_filter ? (jl_tb_fmt_pkg::bf_bank(other) == jl_tb_fmt_pkg::bf_bank(hash) &&
                     jl_tb_fmt_pkg::bf_word(other, BF_WORD_AW) == jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW))
                  : (jl_tb_fmt_pkg::ht_bank_a(other) == jl_tb_fmt_pkg::ht_bank_a(hash) &&
                     jl_tb_fmt_pkg::ht_bucket_a(other, HT_BUCKET_AW) ==
                     jl_tb_fmt_pkg::ht_bucket_a(hash, HT_BUCKET_AW))) begin
      found = new(route.family, route.length, prefix, random_next_hop());
      return found;
    end
  end
  return null;
endfunction

task automatic same_post(input int op, input jl_route route);
  int id;
  post_cmd(op, route.family, route.length, route.prefix, op == OP_DELETE ? 20'd0 : random_next_hop(), id);
endtask

// One pattern of commands with no gap between them. Whether the route is
// installed before it depends on the pattern.
task automatic same_sequence(input jl_route route, input int pattern);
  case (pattern)
    0: begin
      same_post(OP_INSERT, route);
      same_post(OP_DELETE, route);
    end
    1: begin
      same_post(OP_INSERT, route);
      same_post(OP_DELETE, route);
      same_post(OP_INSERT, route);
    end
    2: begin
      same_post(OP_INSERT, route);
      same_post(OP_MODIFY, route);
      same_post(OP_DELETE, route);
    end
    3: begin
      same_post(OP_INSERT, route);
      same_post(OP_INSERT, route);
      same_post(OP_MODIFY, route);
      same_post(OP_MODIFY, route);
    end
    4: begin
      same_post(OP_DELETE, route);
      same_post(OP_MODIFY, route);
      same_post(OP_INSERT, route);
      same_post(OP_DELETE, route);
      same_post(OP_DELETE, route);
      same_post(OP_MODIFY, route);
    end
    5: begin
      same_post(OP_INSERT, route);
      same_post(OP_MODIFY, route);
      same_post(OP_INSERT, route);
      same_post(OP_DELETE, route);
      same_post(OP_INSERT, route);
    end
    6: begin
      same_post(OP_MODIFY, route);
      same_post(OP_DELETE, route);
      same_post(OP_INSERT, route);
      same_post(OP_MODIFY, route);
    end
    default: begin
      same_post(OP_DELETE, route);
      same_post(OP_INSERT, route);
      same_post(OP_DELETE, route);
    end
  endcase
endtask

// lookups split between the routes and random addresses under them
task automatic same_aim(input jl_route routes[$]);
  src_pool = routes;
  src_pool_percent = 90;
  src_family = routes[0].family;
  start_lookups(0, 5);
endtask

task automatic same_round(input bit family, input int length, input int pattern, input bit with_cover,
                          input bit with_longer);
  jl_route covering = null, route, longer, aim[$];
  bit [19:0] old;
  int id;

  // optional covering route and a longer route under the one under test
  if (with_cover && length > 0) begin
    covering = same_pick(family, $urandom_range(0, length - 1), null);
    if (covering.length == 0) covering = null;
  end
  route = same_pick(family, length, covering);
  while (model.find(family, length, route.prefix, old)) route = same_pick(family, length, covering);
  if (covering != null && !model.find(family, covering.length, covering.prefix, old))
    same_post(OP_INSERT, covering);
  if (with_longer && length < family_max(family)) begin
    longer = same_pick(family, $urandom_range(length + 1, family_max(family)), route);
    if (!model.find(family, longer.length, longer.prefix, old)) same_post(OP_INSERT, longer);
    aim.push_back(longer);
  end
  if (pattern >= 6) same_post(OP_INSERT, route);
  wait_cmds();

  aim.push_back(route);
  if (covering != null) aim.push_back(covering);
  same_aim(aim);
  repeat ($urandom_range(5, 40)) @(posedge clk);
  cmd_gap_percent = 0;
  same_sequence(route, pattern);
  wait_cmds();
  repeat ($urandom_range(10, 80)) @(posedge clk);

  // leave the table without the route under test
  if (model.find(family, length, route.prefix, old)) post_cmd(OP_DELETE, family, length, route.prefix, 0, id);
  wait_cmds();
  stop_lookups();
endtask

// two routes sharing a bucket or a filter word, their commands interleaved
task automatic same_pair(input bit family, input int length, input bit by_filter);
  jl_route first = same_pick(family, length, null), second, aim[$];
  bit [19:0] old;
  int id;
  while (model.find(family, length, first.prefix, old)) first = same_pick(family, length, null);
  second = same_neighbour(first, by_filter);
  if (second == null) begin
    $display("same route: no %s neighbour found for %s", by_filter ? "filter word" : "bucket", first.sprint());
    return;
  end
  aim.push_back(first);
  aim.push_back(second);
  same_aim(aim);
  repeat ($urandom_range(5, 40)) @(posedge clk);
  cmd_gap_percent = 0;
  same_post(OP_INSERT, first);
  same_post(OP_INSERT, second);
  same_post(OP_DELETE, first);
  same_post(OP_MODIFY, second);
  same_post(OP_INSERT, first);
  same_post(OP_DELETE, second);
  same_post(OP_MODIFY, first);
  same_post(OP_INSERT, second);
  wait_cmds();
  repeat ($urandom_range(10, 80)) @(posedge clk);
  if (model.find(family, length, first.prefix, old)) post_cmd(OP_DELETE, family, length, first.prefix, 0, id);
  if (model.find(family, length, second.prefix, old)) post_cmd(OP_DELETE, family, length, second.prefix, 0, id);
  wait_cmds();
  stop_lookups();
endtask

task automatic t_same_route();
  int v4_lengths[$] = '{8, 12, 16, 17, 20, 24, 28, 32};
  int v6_lengths[$] = '{10, 16, 17, 32, 44, 48, 56, 64};
  int rounds = 3;
  int zero = 0;
  void'($value$plusargs("ROUNDS=%d", rounds));
  void'($value$plusargs("ZERO=%d", zero));

  init_table(1);
  gen.nest_percent = 50;
  fill_routes(120);

  // every pattern at every length, with and without covering and longer routes
  for (int round = 0; round < rounds; round++)
    for (int family = 0; family < 2; family++)
      foreach (v4_lengths[i])
        for (int pattern = 0; pattern < SAME_PATTERNS; pattern++)
          same_round(family, family ? v6_lengths[i] : v4_lengths[i], pattern, 1'((round + pattern) % 2),
                     1'((round + i) % 3 == 0));
  $display("same route: %0d commands, %0d lookups by cycle %0d", sb.cmd_accepted, lookups_accepted, cycle);

  // neighbours in one bucket and in one filter word
  for (int round = 0; round < 4 * rounds; round++) begin
    bit family = round % 2;
    same_pair(family, family ? v6_lengths[3 + round % 5] : v4_lengths[3 + round % 5], 0);
    same_pair(family, family ? v6_lengths[3 + round % 5] : v4_lengths[3 + round % 5], 1);
  end

  // counts, filter bits and masks after all of it
  drain();
  check_invariants("same route");

  // the /0 of each family, each walk of 65,536 entries right behind the other
  if (zero) begin
    src_burst_on = 256;
    src_burst_off = 768;
    for (int family = 0; family < 2; family++) begin
      same_round(family, 0, 0, 0, 1);
      same_round(family, 0, 7, 0, 0);
    end
    src_burst_on = 0;
  end

  src_pool.delete();
  src_pool_percent = 0;
  src_family = -1;
  drain();
endtask

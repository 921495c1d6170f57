// nested short routes down to /0 in random orders

task automatic t_short_nested();
  jl_route set[$];
  int rounds = 2;
  int only_round = -1;
  void'($value$plusargs("ROUNDS=%d", rounds));
  // one round per run when +ROUND is given, so rounds can run side by side
  void'($value$plusargs("ROUND=%d", only_round));
  init_table(1);

  for (int round = 0; round < rounds; round++) begin
    bit family = round % 2;
    bit [63:0] base = random_bits64() & length_mask(family ? 64 : 32);
    jl_route route;
    int order[$];
    int id;
    if (only_round >= 0 && round != only_round) continue;

    // /0, /2, /4 and its sibling, /8, a /16 under the /8, a long route below
    set.delete();
    route = new(family, 0, 0, 20'($urandom)); set.push_back(route);
    route = new(family, 2, base, 20'($urandom)); set.push_back(route);
    route = new(family, 4, base, 20'($urandom)); set.push_back(route);
    route = new(family, 4, base ^ 64'h1000_0000_0000_0000, 20'($urandom)); set.push_back(route);
    route = new(family, 8, base, 20'($urandom)); set.push_back(route);
    route = new(family, 16, base, 20'($urandom)); set.push_back(route);
    route = new(family, 16, base ^ 64'h0001_0000_0000_0000, 20'($urandom)); set.push_back(route);
    route = new(family, 12, base ^ 64'h0010_0000_0000_0000, 20'($urandom)); set.push_back(route);
    route = new(family, family ? 40 : 24, base, 20'($urandom)); set.push_back(route);

    src_pool = set;
    src_pool_percent = 85;
    src_family = family;
    start_lookups(round % 3 == 0 ? 50 : 0, 10);

    // inserts, modifies and deletes in a random order, checked by the scoreboard as they land
    for (int step = 0; step < 3; step++) begin
      order.delete();
      foreach (set[i]) order.push_back(i);
      order.shuffle();
      foreach (order[k]) begin
        route = set[order[k]];
        case (step)
          0: post_cmd(OP_INSERT, family, route.length, route.prefix, route.next_hop, id);
          1: if ($urandom_range(1)) post_cmd(OP_MODIFY, family, route.length, route.prefix, 20'($urandom), id);
          default: post_cmd(OP_DELETE, family, route.length, route.prefix, 0, id);
        endcase
        if ($urandom_range(1)) wait_cmds();
        repeat ($urandom_range(0, 40)) @(posedge clk);

        // directed lookups at each level, for the answer after every change
        if (step != 1 && k % 2 == 0) begin
          bit [47:0] rsp;
          foreach (set[j]) lookup(family, key_address(family, set[j].prefix |
                                  (random_bits64() & ~length_mask(set[j].length))), rsp);
        end
      end
      wait_cmds();
    end
    stop_lookups();
    drain();
  end
  src_pool.delete();
  src_pool_percent = 0;
  src_family = -1;
endtask

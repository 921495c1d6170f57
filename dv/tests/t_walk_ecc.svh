// uncorrectable index entries inside the range of a short-route walk or under a mask update

// a short prefix whose range holds no short route yet
function automatic bit [63:0] walk_base(bit family, int length);
  bit [63:0] base;
  bit matched;
  int found;
  bit [19:0] next_hop;
  for (int tries = 0; tries < 1000; tries++) begin
    base = random_bits64() & length_mask(length);
    model.trie[family].lookup(base, 16, matched, found, next_hop);
    if (!matched) return base;
  end
  return base;
endfunction

// every index entry of the range against the table, after the bad ones were rebuilt
task automatic walk_check_range(input bit family, input bit [63:0] base, input int length, input bit [15:0] broken[$],
                                input int limit, input string what);
  bit clean, same;
  string text;
  int cycles, wrong = 0;
  bit [15:0] first = base[63:48];
  int count = 1 << (16 - length);

  foreach (broken[i]) begin
    wait_clean(family, broken[i], limit, cycles);
    if (cycles < 0)
      tb_fail($sformatf("%s: v%0d /16 %04h still bad %0d cycles after the command", what, family ? 6 : 4, broken[i],
                        limit));
  end
  for (int i = 0; i < count; i++) begin
    idx_state(family, first + 16'(i), clean, same, text);
    if (!same) begin
      wrong++;
      if (wrong <= 4)
        tb_fail($sformatf("%s: v%0d /16 %04h %s, %s", what, family ? 6 : 4, first + 16'(i), clean ? "wrong" : "bad",
                          text));
    end
  end
  if (wrong > 4) tb_fail($sformatf("%s: %0d index entries of the range wrong", what, wrong));
endtask

// Lookups that read a bad entry just before its rewrite may still answer
// with the error flag, so the regions are dropped only once they are drained.
task automatic walk_settle(input bit family, input bit [15:0] broken[$]);
  stop_lookups();
  drain();
  foreach (broken[i]) sb.error_region.delete({family, broken[i]});
endtask

// long routes under some /16s of the range, lookups aimed at all of it
task automatic walk_setup(input bit family, input bit [63:0] base, input int length, output bit [15:0] tops[$]);
  int id;
  bit [19:0] old;
  jl_route route;
  tops.delete();
  for (int i = 0; i < 6; i++) begin
    bit [63:0] top = (base & length_mask(length)) | (random_bits64() & ~length_mask(length));
    top &= length_mask(16);
    tops.push_back(top[63:48]);
    if (i < 4)
      for (int j = 0; j < 3; j++) begin
        int long_length = family ? $urandom_range(17, 64) : $urandom_range(17, 32);
        bit [63:0] prefix = (top | (random_bits64() & ~length_mask(16))) & length_mask(long_length);
        if (!family) prefix[31:0] = 32'd0;
        if (!model.find(family, long_length, prefix, old))
          post_cmd(OP_INSERT, family, long_length, prefix, random_next_hop(), id);
      end
  end
  wait_cmds();
  src_pool.delete();
  route = new(family, length, base);
  src_pool.push_back(route);
  foreach (tops[i]) begin
    route = new(family, 16, {tops[i], 48'd0});
    src_pool.push_back(route);
  end
  src_pool_percent = 90;
  src_family = family;
endtask

// break some entries of the range, then run one command over it
task automatic walk_case(input bit family, input bit [63:0] base, input int length, input bit [15:0] tops[$],
                         input int op, input int limit, input string what);
  bit [15:0] broken[$];
  bit [127:0] word;
  int id;
  bit [19:0] old;

  // two with long routes, one without, and one random entry of the range
  begin
    bit [15:0] picks[4];
    bit taken[bit [15:0]];
    picks = '{tops[0], tops[1], tops[5], base[63:48] + 16'($urandom_range((1 << (16 - length)) - 1))};
    foreach (picks[i])
      if (!taken.exists(picks[i])) begin
        taken[picks[i]] = 1;
        broken.push_back(picks[i]);
        idx_break(family, picks[i], word);
      end
  end

  start_lookups(0, 10);
  repeat ($urandom_range(0, 30)) @(posedge clk);
  if (op == OP_DELETE) post_cmd(OP_DELETE, family, length, base, 0, id);
  else post_cmd(op, family, length, base, random_next_hop(), id);
  wait_cmds();
  walk_check_range(family, base, length, broken, limit, what);
  walk_settle(family, broken);
endtask

// a long route inserted or deleted under a /16 whose entry is bad
task automatic mask_case(input bit family, input bit [15:0] top, input int limit, input string what);
  bit [15:0] broken[$];
  bit [127:0] word;
  bit [19:0] old;
  int id;
  int long_length = family ? $urandom_range(17, 64) : $urandom_range(17, 32);
  bit [63:0] prefix = ({top, 48'd0} | (random_bits64() & ~length_mask(16))) & length_mask(long_length);
  if (!family) prefix[31:0] = 32'd0;
  broken.push_back(top);
  idx_break(family, top, word);
  start_lookups(0, 10);
  if (!model.find(family, long_length, prefix, old))
    post_cmd(OP_INSERT, family, long_length, prefix, random_next_hop(), id);
  wait_cmds();
  walk_check_range(family, {top, 48'd0}, 16, broken, limit, {what, " insert"});
  idx_break(family, top, word);
  post_cmd(OP_DELETE, family, long_length, prefix, 0, id);
  wait_cmds();
  walk_check_range(family, {top, 48'd0}, 16, broken, limit, {what, " delete"});
  walk_settle(family, broken);
endtask

task automatic t_walk_ecc();
  int limit = 20000;
  int rounds = 2;
  void'($value$plusargs("LIMIT=%d", limit));
  void'($value$plusargs("ROUNDS=%d", rounds));
  init_table(1);
  gen.nest_percent = 40;
  fill_routes(100);

  for (int round = 0; round < rounds; round++)
    for (int family = 0; family < 2; family++) begin
      int length = family ? 10 + round : 8 + round;
      bit [63:0] base = walk_base(family, length);
      bit [63:0] covering = base & length_mask(length - 4);
      bit [15:0] tops[$];
      string name = $sformatf("v%0d /%0d round %0d", family ? 6 : 4, length, round);
      int id;

      walk_setup(family, base, length, tops);
      if (round % 2) begin
        post_cmd(OP_INSERT, family, length - 4, covering, random_next_hop(), id);
        wait_cmds();
      end
      walk_case(family, base, length, tops, OP_INSERT, limit, {name, " insert"});
      walk_case(family, base, length, tops, OP_MODIFY, limit, {name, " modify"});
      mask_case(family, tops[2], limit, {name, " mask"});
      walk_case(family, base, length, tops, OP_DELETE, limit, {name, " delete"});
      if (round % 2) begin
        post_cmd(OP_DELETE, family, length - 4, covering, 0, id);
        wait_cmds();
      end
    end

  // no error flag left anywhere
  src_pool.delete();
  src_pool_percent = 0;
  src_family = -1;
  start_lookups(0, 50);
  repeat (1000) @(posedge clk);
  stop_lookups();
  drain();
endtask

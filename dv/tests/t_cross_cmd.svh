// an insert under a covering route and the delete of that route, back to back

task automatic cross_case(input bit family, input bit [63:0] base, input int outer, input int inner,
                          input int siblings, input int variant);
  int id;
  bit [63:0] span = ~length_mask(outer) & length_mask(inner);
  bit [63:0] covering = base & length_mask(outer);
  bit [63:0] target = covering | (random_bits64() & span);
  bit [19:0] old;
  jl_route focus;

  // the covering route, often a short route above it, and siblings under the same /16
  if (!model.find(family, outer, covering, old)) post_cmd(OP_INSERT, family, outer, covering, 20'($urandom), id);
  if (outer > 16 && $urandom_range(3) != 0 && !model.find(family, 16, base & length_mask(16), old))
    post_cmd(OP_INSERT, family, 16, base & length_mask(16), 20'($urandom), id);
  for (int i = 0; i < siblings; i++) begin
    bit [63:0] sibling = (base & length_mask(16)) | (random_bits64() & ~length_mask(16) & length_mask(inner));
    if (!model.find(family, inner, sibling, old) && sibling != target)
      post_cmd(OP_INSERT, family, inner, sibling, 20'($urandom), id);
  end
  wait_cmds();

  focus = new(family, outer, covering);
  src_pool.delete();
  src_pool.push_back(focus);
  focus = new(family, inner, target);
  src_pool.push_back(focus);
  src_pool_percent = 90;
  src_family = family;
  start_lookups(0, 5);
  repeat ($urandom_range(10, 60)) @(posedge clk);

  // the pair under test, with no gap between them
  cmd_gap_percent = 0;
  case (variant)
    0: begin
      post_cmd(OP_INSERT, family, inner, target, 20'($urandom), id);
      post_cmd(OP_DELETE, family, outer, covering, 0, id);
    end
    1: begin
      post_cmd(OP_DELETE, family, outer, covering, 0, id);
      post_cmd(OP_INSERT, family, inner, target, 20'($urandom), id);
    end
    2: begin
      post_cmd(OP_INSERT, family, inner, target, 20'($urandom), id);
      post_cmd(OP_MODIFY, family, outer, covering, 20'($urandom), id);
      post_cmd(OP_DELETE, family, outer, covering, 0, id);
    end
    default: begin
      post_cmd(OP_INSERT, family, inner, target, 20'($urandom), id);
      post_cmd(OP_DELETE, family, outer, covering, 0, id);
      post_cmd(OP_INSERT, family, outer, covering, 20'($urandom), id);
    end
  endcase
  wait_cmds();
  repeat ($urandom_range(20, 200)) @(posedge clk);

  // back to the covering route alone
  if (model.find(family, inner, target, old)) post_cmd(OP_DELETE, family, inner, target, 0, id);
  if (!model.find(family, outer, covering, old)) post_cmd(OP_INSERT, family, outer, covering, 20'($urandom), id);
  wait_cmds();
  repeat (50) @(posedge clk);
  src_on = 0;
endtask

task automatic t_cross_cmd();
  int rounds = 40;
  void'($value$plusargs("ROUNDS=%d", rounds));
  init_table(1);

  // the reviewed case first: 10.1.0.0/20 and 10.1.2.0/24
  for (int i = 0; i < 4; i++) cross_case(0, v4(10, 1, 2, 0), 20, 24, 3, i);

  for (int round = 0; round < rounds; round++) begin
    bit family = round % 3 == 2;
    int outer, inner;
    bit [63:0] base;
    if (family) begin
      outer = $urandom_range(17, 56);
      inner = $urandom_range(outer + 1, 64);
      base = (round % 2) ? 64'h2001_0db8_0000_0000 | (random_bits64() & ~length_mask(32)) : random_bits64();
    end else begin
      outer = $urandom_range(17, 30);
      inner = $urandom_range(outer + 1, 32);
      base = (round % 2) ? v4(10, 1, $urandom_range(255), $urandom_range(255)) : random_bits64() & length_mask(32);
    end
    cross_case(family, base, outer, inner, $urandom_range(0, 5), $urandom_range(3));
  end

  // short covering routes over long ones
  for (int round = 0; round < 8; round++) begin
    bit family = round % 2;
    cross_case(family, random_bits64() & length_mask(family ? 64 : 32), $urandom_range(9, 16),
               $urandom_range(17, family ? 64 : 32), 2, round % 4);
  end
  src_pool.delete();
  src_pool_percent = 0;
  src_family = -1;
endtask

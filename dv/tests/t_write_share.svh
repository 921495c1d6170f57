// short-route walks under full-rate lookups at the extremes of WRITE_SHARE

// one walk: the held cycles (0x128) against one in every max(share, 2) cycles of the command
task automatic share_walk(input int share, input int op, input bit family, input int length, input bit [63:0] prefix);
  int id, status;
  longint accepted_at, window;
  bit [31:0] held;
  int period = share < 2 ? 2 : share;
  int allowed;

  // every lookup on the index RAM that the walk's even /16s need
  src_family = family;
  src_top16_parity = 0;
  repeat (20) @(posedge clk);
  stat_clear();
  post_cmd(op, family, length, prefix, random_next_hop(), id);
  while (sb.pending.size() == 0 && !status_by_id.exists(id)) @(posedge clk);
  accepted_at = cycle;
  wait_status(id, status);
  window = cycle - accepted_at;
  stat_read('h28, held);
  src_family = -1;
  src_top16_parity = -1;
  allowed = int'(window / period) + 2;
  $display("write share %0d: %s of v%0d /%0d took %0d cycles with intake held %0d of them (at most %0d)", share,
           op == OP_INSERT ? "insert" : op == OP_DELETE ? "delete" : "modify", family ? 6 : 4, length, window, held,
           allowed);
  if (int'(held) > allowed)
    tb_fail($sformatf("WRITE_SHARE %0d: intake held %0d cycles in a command of %0d cycles, at most %0d allowed", share,
                      held, window, allowed));
endtask

task automatic t_write_share();
  int shares[$] = '{0, 1, 2, 3, 16, 255};
  init_table(1);
  gen.nest_percent = 50;
  fill_routes(100);

  // KICK_LIMIT above 3 acts as 3, which the scoreboard checks on every insert
  csr_write(R_KICK_LIMIT, 63);
  rsp_stall_percent = 0;
  foreach (shares[i]) begin
    int v4_length = shares[i] >= 16 ? 12 : 8;
    bit [63:0] v4_prefix = walk_base(0, v4_length);
    bit [63:0] v6_prefix = walk_base(1, 12);
    csr_write(R_WRITE_SHARE, shares[i]);
    csr_expect(R_WRITE_SHARE, shares[i], "WRITE_SHARE");
    start_lookups(0, 50);
    share_walk(shares[i], OP_INSERT, 0, v4_length, v4_prefix);
    share_walk(shares[i], OP_MODIFY, 0, v4_length, v4_prefix);
    share_walk(shares[i], OP_INSERT, 1, 12, v6_prefix);
    share_walk(shares[i], OP_DELETE, 0, v4_length, v4_prefix);
    share_walk(shares[i], OP_DELETE, 1, 12, v6_prefix);
    stop_lookups();
    drain();
  end
  csr_write(R_WRITE_SHARE, 16);
  csr_write(R_KICK_LIMIT, 3);
  check_invariants("write share");
endtask

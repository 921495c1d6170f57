// churn near a full hash table, where most inserts relocate and some fail, under lookups of installed routes

task automatic t_full_churn();
  int routes = 920, operations = 300, id;
  bit [31:0] moves, longest, full;
  void'($value$plusargs("ROUTES=%d", routes));
  void'($value$plusargs("OPS=%d", operations));
  init_table(1);
  sb.allow_table_full = 1;
  gen.nest_percent = 30;
  start_lookups(0, 90);
  fill_routes(routes, 4);
  $display("full churn: %0d of %0d routes placed, %0d hash-table entries", model.size(), routes,
           8 * 4 * (1 << HT_BUCKET_AW));
  for (int i = 0; i < operations; i++) begin
    random_command(id, 50, 35);
    while (cmd_q.size() + sb.pending.size() >= 4) @(posedge clk);
    if (i % 100 == 99) $display("full churn: %0d operations by cycle %0d, %0d routes", i + 1, cycle, model.size());
  end
  wait_cmds();
  stop_lookups();
  drain();
  stat_read('h64, moves);
  stat_read('h68, longest);
  stat_read('h54, full);
  $display("full churn: %0d routes left, %0d relocations, longest chain %0d, %0d TABLE_FULL", model.size(), moves,
           longest, full);
  if (moves == 0) tb_fail("no insert relocated an entry near a full table");

  // a failed insert leaves its counters as they were
  check_invariants("full churn");
  sb.allow_table_full = 0;
endtask

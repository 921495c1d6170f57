// random route churn under full-rate lookups

task automatic churn(input int routes, input int operations, input int window);
  int id;
  longint start_cycle, start_lookups_count;
  real rate;

  gen.nest_percent = 60;
  start_lookups(0, 50);
  fill_routes(routes, window);
  $display("churn: %0d routes installed (%0d IPv4, %0d IPv6) at cycle %0d", model.size(), model.count[0],
           model.count[1], cycle);

  sb.latency_hist.delete();
  start_cycle = cycle;
  start_lookups_count = lookups_accepted;
  for (int i = 0; i < operations; i++) begin
    random_command(id);
    while (cmd_q.size() + sb.pending.size() >= window) @(posedge clk);
  end
  wait_cmds();
  repeat (200) @(posedge clk);
  rate = real'(lookups_accepted - start_lookups_count) / real'(cycle - start_cycle);
  stop_lookups();
  drain();
  $display("churn: %0d operations in %0d cycles, %0d routes left, %0.3f lookups per cycle with %0d%% response stalls",
           operations, cycle - start_cycle, model.size(), rate, rsp_stall_percent);
  $display("churn: latency p50 %0d, p90 %0d, p99 %0d, max %0d cycles", sb.latency_percentile(50),
           sb.latency_percentile(90), sb.latency_percentile(99), sb.latency_percentile(100));
endtask

task automatic load_histogram(input string fallback);
  string file_name;
  if (!$value$plusargs("HIST=%s", file_name)) file_name = fallback;
  if (!gen.load(file_name)) tb_fail($sformatf("cannot read route histogram %s", file_name));
endtask

task automatic t_churn_long();
  int routes = 1500, operations = 1500;
  void'($value$plusargs("ROUTES=%d", routes));
  void'($value$plusargs("OPS=%d", operations));
  load_histogram("dv/tests/cases/hist_long.txt");
  init_table(1);
  churn(routes, operations, 4);
endtask

task automatic t_churn_mixed();
  int routes = 1200, operations = 1200;
  void'($value$plusargs("ROUTES=%d", routes));
  void'($value$plusargs("OPS=%d", operations));
  load_histogram("dv/tests/cases/hist_mixed.txt");
  init_table(1);
  churn(routes, operations, 4);
endtask

// from random RAM and register contents: the smoke sequence, then churn
task automatic t_random_init();
  int routes = 600, operations = 800;
  void'($value$plusargs("ROUTES=%d", routes));
  void'($value$plusargs("OPS=%d", operations));
  t_smoke();
  load_histogram("dv/tests/cases/hist_mixed.txt");
  init_table(1);
  churn(routes, operations, 4);
endtask

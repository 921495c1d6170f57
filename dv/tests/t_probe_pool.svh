// lookups under probe-work pools at and beyond the limits of PROBE_POOL

task automatic t_probe_pool();
  int pools[$] = '{0, 1, 47, 48, 49, 100, 512, 2047};
  int lookups = 1000;
  void'($value$plusargs("LOOKUPS=%d", lookups));
  init_table(1);

  // many lengths under few /16s, so that lookups probe several times
  gen.nest_percent = 90;
  fill_routes(250);
  rsp_stall_percent = 0;

  // every slot may hold a lookup, so the most work queues ahead of each one
  csr_write(R_LKP_LIMIT, 128);
  foreach (pools[i]) begin
    longint first = lookups_accepted;
    int from = sb.latency_hist.size(), worst = 0;
    bit [31:0] no_credit, stored;

    // the pool changes only with lookups stopped and drained
    csr_write(R_CTRL, CTRL_UPDATE_EN);
    csr_write(R_PROBE_POOL, pools[i]);
    csr_read(R_PROBE_POOL, stored);
    if (stored != (pools[i] > 512 ? 512 : pools[i]))
      tb_fail($sformatf("PROBE_POOL written %0d reads %0d", pools[i], stored));
    csr_write(R_CTRL, CTRL_LOOKUP_EN | CTRL_UPDATE_EN);
    stat_clear();
    start_lookups(0, 90);
    while (lookups_accepted - first < lookups) @(posedge clk);
    stop_lookups();
    drain();
    for (int j = from; j < sb.latency_hist.size(); j++) if (sb.latency_hist[j] > worst) worst = sb.latency_hist[j];
    stat_read('h30, no_credit);
    $display("probe pool %0d: worst latency %0d cycles, %0d cycles short of credits", pools[i], worst, no_credit);
    if (worst > 1024) tb_fail($sformatf("PROBE_POOL %0d: a lookup took %0d cycles with the response port open",
                                        pools[i], worst));
  end
  csr_write(R_CTRL, CTRL_UPDATE_EN);
  csr_write(R_PROBE_POOL, 512);
  csr_write(R_LKP_LIMIT, 24);
  csr_write(R_CTRL, CTRL_LOOKUP_EN | CTRL_UPDATE_EN);
  rsp_stall_percent = 30;
endtask

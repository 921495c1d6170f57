// lookups under probe-work pools at and beyond the limits of PROBE_POOL

// PROBE_POOL written up and down while lookups of many positive lengths are
// in flight
task automatic pool_write_live(input int value);
  bit [31:0] stored;
  int target = pool_effective(value);
  if (target > pool_allowed) pool_allowed = target;
  csr_write(R_PROBE_POOL, value);
  repeat (POOL_SETTLE) @(posedge clk);
  pool_allowed = target;
  csr_read(R_PROBE_POOL, stored);
  if (stored != (value > POOL_MAX ? POOL_MAX : value))
    tb_fail($sformatf("PROBE_POOL written %0d under traffic reads %0d", value, stored));
endtask

task automatic pool_in_flight(input int rounds);
  int values[$] = '{48, 512, 100, 2047, 49, 300, 0, 1000, 150, 48, 512};
  int worst = 0, from;
  longint first = lookups_accepted;
  bit feeding = 1;
  credit_setup(32, 32, 12);
  csr_write(R_LKP_LIMIT, 128);
  pool_peak = 0;
  pool_watch = 1;
  from = sb.latency_hist.size();
  start_lookups(0, 90);
  fork
    while (feeding) begin
      if (directed_q.size() < 2 && $urandom_range(2) == 0) begin
        automatic int pick = $urandom_range(31);
        credit_push($urandom_range(1) ? credit_hot[pick] : credit_mixed[pick]);
      end
      @(posedge clk);
    end
  join_none
  repeat (rounds)
    foreach (values[i]) begin
      repeat ($urandom_range(50, 600)) @(posedge clk);
      pool_write_live(values[i]);
    end
  repeat (500) @(posedge clk);
  feeding = 0;
  stop_lookups();
  drain();
  pool_watch = 0;
  for (int j = from; j < sb.latency_hist.size(); j++) if (sb.latency_hist[j] > worst) worst = sb.latency_hist[j];
  $display("probe pool written under traffic: %0d lookups, %0d writes, most held at an acceptance, its 48 included, %0d, worst latency %0d",
           lookups_accepted - first, rounds * values.size(), pool_peak, worst);

  // every credit came back: at the smallest pool an IPv6 lookup needs all of them
  pool_set(POOL_MIN);
  pool_peak = 0;
  pool_watch = 1;
  first = lookups_accepted;
  for (int i = 0; i < 200; i++) credit_push(credit_hot[i%32]);
  drain();
  pool_watch = 0;
  if (lookups_accepted - first != 200) tb_fail("probe pool after writes under traffic: lookups not accepted");
  pool_set(POOL_MAX);
  csr_write(R_LKP_LIMIT, 24);
endtask

// A request offered from the first cycle after a reset, with the table not
// initialised, is never accepted and counts as no stall of any kind.
task automatic pool_after_reset(input string when);
  int ready_cycles = 0;
  longint accepted_before;
  bit [31:0] value;

  // three edges in reset
  @(posedge clk);
  #0.3 reset_assert();
  repeat (2) @(posedge clk);
  @(posedge clk);

  // A lookup of the traffic before the reset can still be accepted at the
  // first edge above, so the count starts in reset.
  accepted_before = lookups_accepted;

  // tvalid rises with rst_n and stays up for 100 cycles
  #0.3;
  s_lkp_tdata = lookup_data(1, key_address(1, random_bits64()), lookup_tag++);
  lkp_presented_id = -1;
  lkp_presenting = 1;
  s_lkp_tvalid = 1;
  rst_n = 1;
  repeat (100) begin
    @(posedge clk);
    if (s_lkp_tready) ready_cycles++;
  end
  lkp_presenting = 0;
  @(posedge clk);

  if (ready_cycles > 0 || lookups_accepted != accepted_before)
    tb_fail($sformatf("%s: s_lkp_tready high in %0d cycles before initialisation, %0d lookups accepted", when,
                      ready_cycles, lookups_accepted - accepted_before));
  for (int offset = 'h28; offset <= 'h34; offset += 4) begin
    stat_read(offset, value);
    $display("probe pool %s: statistics %03h reads %0d", when, R_STAT_BASE + offset, value);
    if (value != 0)
      tb_fail($sformatf("%s: statistics %03h reads %0d, expected 0", when, R_STAT_BASE + offset, value));
  end
  stat_read('h00, value);
  if (value != 0) tb_fail($sformatf("%s: %0d lookups counted as accepted, expected 0", when, value));
endtask

task automatic t_probe_pool();
  int pools[$] = '{0, 1, 47, 48, 49, 100, 512, 2047};
  int lookups = 1000;
  void'($value$plusargs("LOOKUPS=%d", lookups));
  if ($test$plusargs("AFTER_RESET")) begin
    pool_after_reset("after a reset with nothing in flight");

    // again after a reset that takes lookups of many probes in flight
    init_table(1);
    gen.nest_percent = 90;
    fill_routes(100);
    csr_write(R_LKP_LIMIT, 128);
    rsp_stall_percent = 0;
    start_lookups(0, 90);
    repeat (2000) @(posedge clk);
    stop_lookups();
    pool_after_reset("after a reset in mid-traffic");
    rsp_stall_percent = 30;
    init_table(1);
    return;
  end
  init_table(1);
  if ($test$plusargs("IN_FLIGHT")) begin
    rsp_stall_percent = 0;
    sts_stall_percent = 0;
    gen.nest_percent = 90;
    fill_routes(100);
    pool_in_flight(2);
    return;
  end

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

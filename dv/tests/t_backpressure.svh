// long stretches of backpressure on the status and response ports, commands queued behind them

// port held not ready for the given cycles, then back to its random stalls
int bp_sts_hold = 0;
int bp_rsp_hold = 0;

task automatic bp_hold_status(input int cycles);
  int saved = sts_stall_percent;
  bp_sts_hold = cycles;
  sts_stall_percent = 100;
  while (bp_sts_hold > 0) begin
    @(posedge clk);
    bp_sts_hold--;
  end
  sts_stall_percent = saved;
endtask

task automatic bp_hold_response(input int cycles);
  int saved = rsp_stall_percent;
  bp_rsp_hold = cycles;
  rsp_stall_percent = 100;
  while (bp_rsp_hold > 0) begin
    @(posedge clk);
    bp_rsp_hold--;
  end
  rsp_stall_percent = saved;
endtask

// keep the command queue full of random commands until `count` have been offered
task automatic bp_commands(input int count, input int queued);
  int id;
  for (int i = 0; i < count; i++) begin
    random_command(id, 40, 30);
    while (cmd_q.size() >= queued) @(posedge clk);
  end
endtask

// Status port held for a long stretch while commands queue up: lookups must
// go on at full rate and within 1,024 cycles, since the response port is open.
task automatic bp_status_stall(input int hold);
  longint start, first_count, refused = 0;
  int worst = 0, latency_first;
  real rate;
  bit [31:0] held, no_slot, no_credit, filter_full;
  int id;

  rsp_stall_percent = 0;
  start_lookups(0, 50);
  repeat (200) @(posedge clk);
  stat_clear();
  latency_first = sb.latency_hist.size();
  fork
    bp_hold_status(hold);
  join_none
  @(posedge clk);
  first_count = lookups_accepted;
  start = cycle;
  fork
    bp_commands(60, 8);
  join_none
  while (bp_sts_hold > 0) begin
    @(posedge clk);
    if (s_cmd_tvalid && !s_cmd_tready) refused++;
  end
  rate = real'(lookups_accepted - first_count) / real'(cycle - start);
  for (int i = latency_first; i < sb.latency_hist.size(); i++)
    if (sb.latency_hist[i] > worst) worst = sb.latency_hist[i];
  stat_read('h28, held);
  stat_read('h2C, no_slot);
  stat_read('h30, no_credit);
  stat_read('h34, filter_full);
  $display("backpressure: status port held %0d cycles, %0d commands accepted and %0d statuses left, command port refused %0d cycles",
           hold, sb.cmd_accepted, sb.status_seen, refused);
  $display("backpressure: %0.3f lookups per cycle, worst latency %0d, intake held %0d, no slot %0d, no credit %0d, filter full %0d",
           rate, worst, held, no_slot, no_credit, filter_full);
  if (worst > 1024) tb_fail($sformatf("lookup latency %0d with the status port held and the response port open", worst));
  if (rate < 0.9) tb_fail($sformatf("%0.3f lookups per cycle while the status port was held", rate));
  wait fork;
  wait_cmds();
  stop_lookups();
  drain();
endtask

// Response port held for a long stretch with commands and lookups offered.
// Intake stops at the reorder slots, and every lookup and command completes
// once the port opens.
task automatic bp_response_stall(input int hold);
  longint peak = 0;
  int statuses_before = sb.status_seen;
  rsp_stall_percent = 30;
  start_lookups(0, 50);
  repeat (100) @(posedge clk);
  fork
    bp_hold_response(hold);
  join_none
  @(posedge clk);
  fork
    bp_commands(30, 6);
  join_none
  while (bp_rsp_hold > 0) begin
    @(posedge clk);
    if (sb.inflight.size() > peak) peak = sb.inflight.size();
  end
  $display("backpressure: response port held %0d cycles, peak %0d lookups in flight, %0d statuses meanwhile", hold,
           peak, sb.status_seen - statuses_before);
  if (peak > 130) tb_fail($sformatf("%0d lookups accepted without a response, beyond the 128 reorder slots", peak));
  wait fork;
  wait_cmds();
  stop_lookups();
  drain();
endtask

// both ports held at random, each for hundreds to thousands of cycles
task automatic bp_both(input int cycles);
  longint stop_at = cycle + cycles;
  start_lookups(0, 50);
  fork
    bp_commands(cycles / 150, 6);
    while (cycle < stop_at) begin
      if (bp_sts_hold == 0 && $urandom_range(99) < 2) begin
        bp_sts_hold = 1;
        fork
          bp_hold_status($urandom_range(200, 4000));
        join_none
      end
      if (bp_rsp_hold == 0 && $urandom_range(99) < 2) begin
        bp_rsp_hold = 1;
        fork
          bp_hold_response($urandom_range(200, 4000));
        join_none
      end
      @(posedge clk);
    end
  join
  wait_cmds();
  stop_lookups();
  drain();
endtask

task automatic t_backpressure();
  int hold = 20000;
  void'($value$plusargs("HOLD=%d", hold));
  init_table(1);
  gen.nest_percent = 50;
  fill_routes(150);
  command_age_limit = 3 * hold + 400_000;
  lookup_age_limit = 3 * hold + 50_000;

  bp_status_stall(hold);
  bp_response_stall(hold);
  bp_status_stall(hold / 4);
  bp_response_stall(hold / 4);
  bp_both(2 * hold);
  check_invariants("backpressure");
endtask

// long stretches of backpressure on the status and response ports, commands queued behind them

// port held not ready for the given cycles, then back to its random stalls
int bp_sts_hold = 0;
int bp_rsp_hold = 0;

// Lookups accepted and not yet answered, counted at the ports. The block's
// own count falls a little later, so it is never below this one, and no
// lookup may be accepted while this count is at LKP_LIMIT. The peak and the
// cycles refused at the limit are sampled here, on the edge, for the tasks.
int bp_open = 0;
int bp_limit = 24;
bit bp_limit_check = 0;
int bp_peak = 0;
int bp_refused_at_limit = 0;

always @(posedge clk) begin
  if (!rst_n) bp_open <= 0;
  else bp_open <= bp_open + int'(s_lkp_tvalid && s_lkp_tready) - int'(m_rsp_tvalid && m_rsp_tready);
  if (rst_n && bp_limit_check && s_lkp_tvalid && s_lkp_tready && bp_open >= bp_limit)
    tb_fail($sformatf("lookup accepted with %0d in flight and LKP_LIMIT acting as %0d", bp_open, bp_limit));
  if (bp_open > bp_peak) bp_peak = bp_open;
  if (rst_n && s_lkp_tvalid && !s_lkp_tready && bp_open >= bp_limit) bp_refused_at_limit++;
end

// A raised limit is checked from the write on, a lowered one once the write
// has reached the intake.
task automatic bp_set_limit(input int value);
  int acting = value < 8 ? 8 : (value > 128 ? 128 : value);
  if (acting > bp_limit) bp_limit = acting;
  csr_write(R_LKP_LIMIT, value);
  repeat (4) @(posedge clk);
  bp_limit = acting;
endtask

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
// Intake stops at LKP_LIMIT lookups in flight, every held cycle counts at
// 0x12C, and every lookup and command completes once the port opens.
task automatic bp_response_stall(input int hold, input int limit);
  int peak, at_limit;
  int statuses_before = sb.status_seen;
  bit [31:0] no_slot;
  rsp_stall_percent = 30;
  bp_set_limit(limit);
  start_lookups(0, 50);
  repeat (100) @(posedge clk);
  stat_clear();
  fork
    bp_hold_response(hold);
  join_none
  @(posedge clk);
  fork
    bp_commands(30, 6);
  join_none
  bp_peak = 0;
  at_limit = bp_refused_at_limit;
  while (bp_rsp_hold > 0) @(posedge clk);
  peak = bp_peak;
  at_limit = bp_refused_at_limit - at_limit;
  stat_read('h2C, no_slot);
  $display("backpressure: response port held %0d cycles with LKP_LIMIT %0d, peak %0d lookups in flight, %0d cycles refused at the limit, 0x12C %0d, %0d statuses meanwhile",
           hold, limit, peak, at_limit, no_slot, sb.status_seen - statuses_before);
  if (peak != bp_limit)
    tb_fail($sformatf("peak of %0d lookups in flight with the response port held and LKP_LIMIT acting as %0d", peak,
                      bp_limit));
  if (no_slot < at_limit || at_limit < hold / 2)
    tb_fail($sformatf("0x12C counted %0d cycles, %0d were refused at the limit in a hold of %0d", no_slot, at_limit,
                      hold));
  wait fork;
  wait_cmds();
  stop_lookups();
  drain();
endtask

// Every slot filled behind the held response port, then LKP_LIMIT lowered to
// 8. Intake must stay closed until fewer than 8 lookups are in flight, and
// then take lookups again.
task automatic bp_limit_lowered();
  longint accepted;
  rsp_stall_percent = 0;
  bp_set_limit(128);
  start_lookups(0, 50);
  bp_rsp_hold = 1;
  fork
    bp_hold_response(3000);
  join_none
  while (bp_open < 128 && bp_rsp_hold > 0) @(posedge clk);
  if (bp_open != 128) tb_fail($sformatf("%0d lookups in flight behind the held response port, expected 128", bp_open));
  bp_set_limit(8);
  accepted = lookups_accepted;
  wait fork;
  repeat (2000) @(posedge clk);
  $display("backpressure: LKP_LIMIT lowered from 128 to 8 with every slot in flight, %0d lookups accepted after the port opened",
           lookups_accepted - accepted);
  if (lookups_accepted - accepted < 100)
    tb_fail($sformatf("only %0d lookups accepted in 2,000 cycles after LKP_LIMIT was lowered", lookups_accepted - accepted));
  stop_lookups();
  drain();
  bp_set_limit(24);
  rsp_stall_percent = 30;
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

  bp_limit_check = 1;
  bp_status_stall(hold);
  bp_response_stall(hold, 24);
  bp_status_stall(hold / 4);
  bp_response_stall(hold / 4, 255);
  bp_response_stall(hold / 4, 3);
  bp_limit_lowered();
  bp_set_limit(24);
  bp_both(2 * hold);
  check_invariants("backpressure");
endtask

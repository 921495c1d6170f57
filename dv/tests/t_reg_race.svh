// register writes and reads that meet the traffic they count, log or steer

// default next hops rewritten back to back under lookups that mostly miss
task automatic race_defaults(input int writes);
  src_family = -1;
  start_lookups(0, 10);
  for (int i = 0; i < writes; i++) begin
    csr_write($urandom_range(1) ? R_DEFAULT_NH_V6 : R_DEFAULT_NH_V4, $urandom);
    repeat ($urandom_range(0, 6)) @(posedge clk);
  end
  stop_lookups();
  drain();
endtask

// STAT_CTRL cleared under lookups and commands. An event counted in the
// cycle of the clear may go either way, so each counter must lie between the
// events after the write's response and the events since it was issued. A
// command may be counted at any point from its acceptance to its status, so
// command and status counts are bounded by the commands accepted after the
// clear and the statuses still to come when it was issued.
task automatic race_stat_clear(input int rounds);
  for (int round = 0; round < rounds; round++) begin
    longint lookups_before, lookups_after, responses_before, responses_after;
    int commands_after, statuses_before;
    bit [31:0] value, sum;
    int id;

    start_lookups(0, 50);
    fork
      for (int i = 0; i < 12; i++) begin
        random_command(id, 45, 30);
        while (cmd_q.size() + sb.pending.size() >= 3) @(posedge clk);
      end
    join_none
    repeat ($urandom_range(20, 400)) @(posedge clk);
    lookups_before = lookups_accepted;
    responses_before = responses_seen;
    statuses_before = sb.status_seen;
    stat_clear();
    lookups_after = lookups_accepted;
    responses_after = responses_seen;
    commands_after = sb.cmd_accepted;
    wait fork;
    wait_cmds();
    stop_lookups();
    drain();

    stat_read('h00, value);
    if (value < lookups_accepted - lookups_after || value > lookups_accepted - lookups_before)
      tb_fail($sformatf("round %0d: lookups accepted %0d after a clear, expected %0d to %0d", round, value,
                        lookups_accepted - lookups_after, lookups_accepted - lookups_before));
    stat_read('h04, value);
    if (value < responses_seen - responses_after || value > responses_seen - responses_before)
      tb_fail($sformatf("round %0d: responses %0d after a clear, expected %0d to %0d", round, value,
                        responses_seen - responses_after, responses_seen - responses_before));
    sum = 0;
    for (int offset = 'h38; offset <= 'h44; offset += 4) begin
      stat_read(offset, value);
      sum += value;
    end
    if (sum < sb.cmd_accepted - commands_after || sum > sb.cmd_accepted - statuses_before)
      tb_fail($sformatf("round %0d: %0d commands counted after a clear, expected %0d to %0d", round, sum,
                        sb.cmd_accepted - commands_after, sb.cmd_accepted - statuses_before));
    sum = 0;
    for (int offset = 'h48; offset <= 'h60; offset += 4) begin
      stat_read(offset, value);
      sum += value;
    end
    if (sum < sb.status_seen - commands_after || sum > sb.status_seen - statuses_before)
      tb_fail($sformatf("round %0d: %0d statuses counted after a clear, expected %0d to %0d", round, sum,
                        sb.status_seen - commands_after, sb.status_seen - statuses_before));
  end
endtask

// Records of an uncorrectable hash-table entry arrive every cycle while the
// log is popped, and ERR_STATUS is cleared while they still arrive. Every
// detected error is then either popped, left in the log, counted as lost
// to a full log, or counted as not logged.
task automatic race_log(input int cycles);
  test_route_t route;
  jl_route target;
  int bank, way, bucket, popped = 0, strays = 0;
  bit [7:0] code;
  bit [31:0] word0, word1, value, last_overflow = 0, detected, unlogged, overflow, want0, location;
  longint stop_at;
  log_record_t rest[$];

  install_fresh(0, 24, route);
  locate(route, bank, way, bucket);
  location = jl_tb_fmt_pkg::log_ht_location(bank, bucket, way);
  drain();
  log_clear();
  stat_clear();
  sb.clear_stats();
  ht_break(bank, way, bucket, 1, code);
  want0 = jl_tb_fmt_pkg::log_word0(jl_tb_fmt_pkg::JL_RAM_HASH, jl_tb_fmt_pkg::JL_EK_UNCORRECTABLE,
                                   jl_tb_fmt_pkg::JL_AGENT_LOOKUP, code);
  sb.error_region[{1'b0, route.prefix[63:48]}] = 1;
  target = new(route.family, route.length, route.prefix, route.next_hop);
  src_pool.delete();
  src_pool.push_back(target);
  src_pool_percent = 100;
  src_family = 0;
  rsp_stall_percent = 0;
  start_lookups(0, 0);

  stop_at = cycle + cycles;
  while (cycle < stop_at) begin
    csr_read(R_LOG_WORD0, word0);
    csr_read(R_LOG_WORD1, word1);
    if (word1 == location) popped++;
    else if (word1 != 0) strays++;
    if (word0 != 0 && word0 != want0) tb_fail($sformatf("log word 0 %08h, expected %08h or 0", word0, want0));
    csr_read(R_LOG_OVERFLOW, value);
    if (value < last_overflow) tb_fail($sformatf("LOG_OVERFLOW went down from %0d to %0d", last_overflow, value));
    last_overflow = value;
    if (popped % 8 == 3) begin
      csr_write(R_ERR_STATUS, ERR_HT_UNCORR);
      repeat (100) @(posedge clk);
      csr_read(R_ERR_STATUS, value);
      if (!(value & ERR_HT_UNCORR))
        tb_fail($sformatf("ERR_STATUS %08h without HT_UNCORR 100 cycles after a clear, errors still arriving", value));
    end
  end
  stop_lookups();
  drain();
  repeat (20) @(posedge clk);

  log_pop_all(rest);
  foreach (rest[i]) begin
    if (rest[i].word0 != want0 || rest[i].word1 != location)
      tb_fail($sformatf("log record %08h:%08h, expected %08h:%08h", rest[i].word0, rest[i].word1, want0, location));
    popped++;
  end
  csr_read(R_LOG_OVERFLOW, overflow);
  stat_read('h7C, detected);
  stat_read('h8C, unlogged);
  stat_read('h14, value);
  $display("log race: %0d errors detected, %0d not logged, %0d popped, %0d lost to a full log, %0d error responses",
           detected, unlogged, popped, overflow, value);
  if (strays != 0) tb_fail($sformatf("%0d popped records with a location other than %08h", strays, location));
  if (value != sb.n_error) tb_fail($sformatf("%0d error responses counted, %0d seen", value, sb.n_error));
  if (detected < sb.n_error) tb_fail($sformatf("%0d uncorrectable hash errors counted for %0d error responses",
                                               detected, sb.n_error));
  if (popped + overflow + unlogged != detected)
    tb_fail($sformatf("%0d records popped, %0d lost and %0d not logged do not add up to %0d detected", popped,
                      overflow, unlogged, detected));
  csr_read(R_ERR_STATUS, value);
  if (overflow > 0 && !(value & 32'h40)) tb_fail($sformatf("ERR_STATUS %08h without LOG_OVERFLOW", value));
  csr_write(R_ERR_STATUS, 32'hFF);
  csr_expect(R_ERR_STATUS, 0, "ERR_STATUS cleared with no error arriving");

  // the entry is cleared and the route put back
  sb.auto_model = 0;
  clear_expect(bank, bucket, way, ST_OK, "log race entry");
  sb.error_region.delete();
  src_pool.delete();
  src_pool_percent = 0;
  src_family = -1;
  rsp_stall_percent = 30;
  model.take(route.family, route.length, route.prefix);
  install(route);
  sb.auto_model = 1;
  log_clear();
endtask

// clearing LOOKUP_EN or UPDATE_EN under traffic stops intake at once
task automatic race_enables(input int rounds);
  for (int round = 0; round < rounds; round++) begin
    longint done_at;
    int id;
    bit lookups_off = round % 2 == 0;
    start_lookups(0, 50);
    fork
      for (int i = 0; i < 8; i++) begin
        random_command(id, 45, 30);
        while (cmd_q.size() + sb.pending.size() >= 3) @(posedge clk);
      end
    join_none
    repeat ($urandom_range(50, 600)) @(posedge clk);
    csr_write(R_CTRL, lookups_off ? CTRL_UPDATE_EN : CTRL_LOOKUP_EN);
    done_at = cycle;
    repeat (300) begin
      @(posedge clk);
      if (cycle > done_at + 2 && lookups_off && s_lkp_tvalid && s_lkp_tready)
        tb_fail($sformatf("lookup accepted at cycle %0d, LOOKUP_EN cleared by cycle %0d", cycle, done_at));
      if (cycle > done_at + 2 && !lookups_off && s_cmd_tvalid && s_cmd_tready)
        tb_fail($sformatf("command accepted at cycle %0d, UPDATE_EN cleared by cycle %0d", cycle, done_at));
    end
    if (lookups_off && sb.inflight.size() != 0)
      tb_fail($sformatf("%0d lookups still in flight 300 cycles after LOOKUP_EN was cleared", sb.inflight.size()));
    csr_write(R_CTRL, CTRL_LOOKUP_EN | CTRL_UPDATE_EN);
    wait fork;
    wait_cmds();
    stop_lookups();
    drain();
  end
endtask

// SEED_ROW past the last row selects nothing: data reads 0 and a commit is
// ignored with OKAY, leaving every row as it was
task automatic race_seed_window();
  jl_tb_fmt_pkg::seed_rows_t seeds = jl_tb_fmt_pkg::seed_default_rows();
  bit [1:0] resp;
  int rows[3] = '{72, 100, 127};
  foreach (rows[i]) begin
    int row = rows[i];
    csr_write(R_SEED_ROW, row);
    csr_expect(R_SEED_DATA0, 0, $sformatf("SEED_DATA0 of row %0d", row));
    csr_expect(R_SEED_DATA2, 0, $sformatf("SEED_DATA2 of row %0d", row));
    csr_write(R_SEED_DATA0, 32'hFFFF_FFFF);
    csr_write(R_SEED_DATA1, 32'hFFFF_FFFF);
    csr_write_resp(R_SEED_DATA2, 32'h7F_FFFF, 4'hF, resp);
    if (resp != 0) tb_fail($sformatf("seed commit to row %0d: response %0d, expected OKAY", row, resp));
    csr_expect(R_SEED_DATA1, 0, $sformatf("SEED_DATA1 of row %0d after a commit", row));
  end
  for (int row = 0; row < 72; row++) begin
    bit [95:0] read_back;
    csr_write(R_SEED_ROW, row);
    csr_read(R_SEED_DATA0, read_back[31:0]);
    csr_read(R_SEED_DATA1, read_back[63:32]);
    csr_read(R_SEED_DATA2, read_back[95:64]);
    if (read_back[86:0] !== seeds[row])
      tb_fail($sformatf("seed row %0d reads %h after commits past the last row", row, read_back[86:0]));
  end
  csr_write(R_SEED_ROW, 0);
endtask

task automatic t_reg_race();
  race_seed_window();
  init_table(1);
  gen.nest_percent = 50;
  fill_routes(120);
  race_defaults(150);
  race_stat_clear(12);
  race_enables(8);
  race_log(3000);
  race_defaults(50);
endtask

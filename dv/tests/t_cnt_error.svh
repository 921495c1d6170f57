// counter memory error responses on the reads and writes of commands

function automatic bit [31:0] length_count_addr(bit family, bit [15:0] top, int length);
  return lcnt_base + 32'(4 * ((longint'(family) * 65536 + longint'(top)) * 64 + (length - 17)));
endfunction

int cnt_mem_errors = 0;

// one command meeting one error; the model is edited here from what the
// specification says the command leaves behind
task automatic cnt_case(input string what, input int op, input jl_route route, input bit on_read,
                        input bit [1:0] resp, input bit by_count);
  int status;
  bit [31:0] addr = length_count_addr(route.family, route.prefix[63:48], route.length);
  bit [31:0] word0, word1, value, count, enable;

  u_mem.clear_errors();
  if (by_count && on_read) u_mem.inject_read_error_nth(u_mem.read_count, resp);
  else if (by_count) u_mem.inject_write_error_nth(u_mem.write_count, resp);
  else if (on_read) u_mem.inject_read_error(addr, resp);
  else u_mem.inject_write_error(addr, resp);
  csr_read(R_LOG_COUNT, count);

  sb.auto_model = 0;
  send_cmd(op, route.family, route.length, route.prefix, route.next_hop, status);
  sb.auto_model = 1;
  u_mem.clear_errors();
  expect_status(status, ST_MEM_ERROR, what);
  if (status == ST_MEM_ERROR) cnt_mem_errors++;
  else if (status == ST_OK) begin
    // keep the model with the block so later checks stay meaningful
    if (op == OP_INSERT) void'(model.insert(route.family, route.length, route.prefix, route.next_hop));
    if (op == OP_DELETE) void'(model.delete_route(route.family, route.length, route.prefix));
  end
  if (status == ST_MEM_ERROR && op == OP_DELETE && !on_read)
    void'(model.delete_route(route.family, route.length, route.prefix));

  // error status, stale flag and the log record
  csr_read(R_ERR_STATUS, value);
  if (!value[ERR_MEM_ERR]) tb_fail($sformatf("%s: ERR_STATUS %08h without MEM_ERR", what, value));
  csr_read(R_ERR_IRQ_EN, enable);
  if (irq !== |(value & enable))
    tb_fail($sformatf("%s: irq %0d with ERR_STATUS %08h and ERR_IRQ_EN %08h", what, irq, value, enable));
  csr_read(R_STATUS, value);
  if (!(value & ST_CNT_STALE)) tb_fail($sformatf("%s: STATUS %08h without CNT_STALE", what, value));
  csr_expect(R_LOG_COUNT, count + 1, {what, ": LOG_COUNT"});
  if (count == 0) begin
    csr_read(R_LOG_WORD0, word0);
    csr_read(R_LOG_WORD1, word1);
    if (word0 !== {4'd0, 4'd1, on_read ? 4'd4 : 4'd5, 4'd4, 14'd0, resp})
      tb_fail($sformatf("%s: log word 0 %08h, expected memory 4 kind %0d agent 1 code %0d", what, word0,
                        on_read ? 4 : 5, resp));
    if (!by_count && word1 !== addr && word1 !== {addr[31:5], 5'd0})
      tb_fail($sformatf("%s: log word 1 %08h, expected the address %08h", what, word1, addr));
    csr_expect(R_LOG_COUNT, 0, {what, ": LOG_COUNT after the pop"});
  end
  csr_write(R_ERR_STATUS, 32'(1) << ERR_MEM_ERR);
  csr_expect(R_ERR_STATUS, 0, {what, ": ERR_STATUS after clearing MEM_ERR"}, 32'(1) << ERR_MEM_ERR);
  csr_read(R_ERR_STATUS, value);
  if (irq !== |(value & enable))
    tb_fail($sformatf("%s: irq %0d after clearing, ERR_STATUS %08h", what, irq, value));

  // the route answers as the model says
  for (int i = 0; i < 4; i++) begin
    bit [47:0] rsp;
    lookup_key(route.family, route.prefix | (random_bits64() & ~length_mask(route.length)), rsp);
  end
endtask

task automatic t_cnt_error();
  jl_route route;
  int status, id;
  bit [31:0] value, log_before;

  init_table(1);
  gen.nest_percent = 40;
  fill_routes(200);

  // insert: read and write errors leave it uninstalled
  for (int i = 0; i < 6; i++) begin
    route = gen.next(model);
    if (route.length <= 16) continue;
    cnt_case($sformatf("insert %s, read SLVERR", route.sprint()), OP_INSERT, route, 1, 2'b10, 0);
    route = gen.next(model);
    if (route.length <= 16) continue;
    cnt_case($sformatf("insert %s, write SLVERR", route.sprint()), OP_INSERT, route, 0, 2'b10, 0);
    route = gen.next(model);
    if (route.length <= 16) continue;
    cnt_case($sformatf("insert %s, read DECERR", route.sprint()), OP_INSERT, route, 1, 2'b11, 0);
    route = gen.next(model);
    if (route.length <= 16) continue;
    cnt_case($sformatf("insert %s, next write DECERR", route.sprint()), OP_INSERT, route, 0, 2'b11, 1);
    route = gen.next(model);
    if (route.length <= 16) continue;
    cnt_case($sformatf("insert %s, next read SLVERR", route.sprint()), OP_INSERT, route, 1, 2'b10, 1);
  end

  // delete: a read error keeps the route, a write error removes it
  for (int i = 0; i < 6; i++) begin
    route = model.pick();
    if (route == null || route.length <= 16) continue;
    route = new(route.family, route.length, route.prefix, route.next_hop);
    cnt_case($sformatf("delete %s, read %s", route.sprint(), i % 2 ? "DECERR" : "SLVERR"), OP_DELETE,
             route, 1, i % 2 ? 2'b11 : 2'b10, i >= 4);
    route = model.pick();
    if (route == null || route.length <= 16) continue;
    route = new(route.family, route.length, route.prefix, route.next_hop);
    cnt_case($sformatf("delete %s, write %s", route.sprint(), i % 2 ? "DECERR" : "SLVERR"), OP_DELETE,
             route, 0, i % 2 ? 2'b11 : 2'b10, i >= 4);
  end

  // the interrupt follows ERR_STATUS and ERR_IRQ_EN
  csr_write(R_ERR_IRQ_EN, 32'(1) << ERR_MEM_ERR);
  repeat (4) @(posedge clk);
  if (irq !== 0) tb_fail("irq high with ERR_STATUS clear");
  route = gen.next(model);
  while (route.length <= 16) route = gen.next(model);
  cnt_case("insert with the interrupt enabled", OP_INSERT, route, 1, 2'b10, 0);
  csr_write(R_ERR_IRQ_EN, 0);

  // log overflow: more errors than the log holds
  csr_read(R_LOG_COUNT, log_before);
  for (int i = 0; i < 18 - int'(log_before); i++) begin
    route = gen.next(model);
    while (route.length <= 16) route = gen.next(model);
    u_mem.inject_read_error(length_count_addr(route.family, route.prefix[63:48], route.length));
    sb.auto_model = 0;
    send_cmd(OP_INSERT, route.family, route.length, route.prefix, route.next_hop, status);
    sb.auto_model = 1;
    u_mem.clear_errors();
    expect_status(status, ST_MEM_ERROR, "insert for the log overflow");
    if (status == ST_MEM_ERROR) cnt_mem_errors++;
    else if (status == ST_OK) void'(model.insert(route.family, route.length, route.prefix, route.next_hop));
  end
  csr_expect(R_LOG_COUNT, 16, "LOG_COUNT when full");
  csr_expect(R_LOG_OVERFLOW, 2, "LOG_OVERFLOW");
  csr_read(R_ERR_STATUS, value);
  if (!value[6]) tb_fail($sformatf("ERR_STATUS %08h without LOG_OVERFLOW", value));
  csr_write(R_LOG_OVERFLOW, 32'h1234);
  csr_expect(R_LOG_OVERFLOW, 0, "LOG_OVERFLOW after a write");
  for (int i = 0; i < 16; i++) begin
    csr_read(R_LOG_WORD0, value);
    if (value[19:16] != 4 || value[23:20] != 4) tb_fail($sformatf("log record %0d word 0 %08h", i, value));
    csr_read(R_LOG_WORD1, value);
  end
  csr_expect(R_LOG_COUNT, 0, "LOG_COUNT after popping every record");
  csr_expect(R_LOG_WORD0, 0, "LOG_WORD0 of an empty log");

  // statistics of the errors
  csr_expect(R_STAT_BASE + 12'h084, u_mem.read_errors + u_mem.write_errors, "counter memory error responses");
  csr_expect(R_STAT_BASE + 12'h05C, cnt_mem_errors, "MEM_ERROR statuses");

  // answers stay right with counts too high, under churn
  begin
    bit [47:0] rsp;
    foreach (model.routes[i])
      lookup_key(model.routes[i].family, model.routes[i].prefix |
                 (random_bits64() & ~length_mask(model.routes[i].length)), rsp);
  end
  start_lookups(0, 60);
  for (int i = 0; i < 400; i++) begin
    random_command(id, 30, 50);
    while (cmd_q.size() + sb.pending.size() >= 4) @(posedge clk);
  end
  wait_cmds();
  stop_lookups();
  drain();

  // initialisation clears the stale flag
  csr_write(R_CTRL, 0);
  init_table(1);
  csr_read(R_STATUS, value);
  if (value & ST_CNT_STALE) tb_fail($sformatf("STATUS %08h keeps CNT_STALE after initialisation", value));
endtask

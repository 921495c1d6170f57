// back-to-back lookups whose filter queries all meet in one bank

// Addresses under one /16 whose /24 and /32 keys both hash to the bank, so
// that every lookup brings two queries to it in the same cycle.
task automatic bank_burst_addresses(input bit [15:0] top, input int per_bank, output bit [63:0] found[32][$]);
  for (int low = 0; low < 65536; low++) begin
    bit [63:0] key = {top, low[15:0], 32'd0};
    int bank = jl_tb_fmt_pkg::bf_bank(jl_tb_fmt_pkg::route_hash(0, 32, key));
    if (found[bank].size() >= per_bank) continue;
    if (jl_tb_fmt_pkg::bf_bank(jl_tb_fmt_pkg::route_hash(0, 24, key & length_mask(24))) == bank)
      found[bank].push_back(key);
  end
endtask

task automatic t_bank_burst();
  bit [15:0] top = 16'h0A01;
  bit [63:0] found[32][$];
  int per_bank = 12;
  int status;
  void'($value$plusargs("PER_BANK=%d", per_bank));

  init_table(1);

  // one route at each of /24 and /32, so both lengths are queried under the /16
  send_cmd(OP_INSERT, 0, 24, {top, 16'h0100, 32'd0}, 20'h00024, status);
  expect_status(status, ST_OK, "insert /24");
  send_cmd(OP_INSERT, 0, 32, {top, 16'h0305, 32'd0}, 20'h00032, status);
  expect_status(status, ST_OK, "insert /32");

  bank_burst_addresses(top, per_bank, found);
  for (int bank = 0; bank < 32; bank++)
    if (found[bank].size() < per_bank)
      tb_fail($sformatf("only %0d addresses for filter bank %0d", found[bank].size(), bank));

  // Each bank in turn gets its whole list in consecutive cycles, and the
  // scoreboard checks every answer.
  rsp_stall_percent = 0;
  for (int bank = 0; bank < 32; bank++) begin
    foreach (found[bank][i]) begin
      lookup_req_t req;
      req.family = 0;
      req.address = key_address(0, found[bank][i]);
      req.id = directed_next++;
      directed_q.push_back(req);
    end
    drain();
    directed_rsp.delete();
  end
endtask

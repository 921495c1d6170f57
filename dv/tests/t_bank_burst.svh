// back-to-back lookups whose filter queries all meet in one bank

// IPv6 addresses whose /24 and /40 keys go to the bank. The two lengths
// share f(L), and both keep the whole /21, so every lookup of a /21 brings
// two queries to the bank T21 XOR 24. One address is taken per /24, because
// queries for one word share a read, and its /40 is picked in another word
// than its /24 so that each lookup needs two reads.
task automatic bank_burst_addresses(input bit [15:0] tops[$], input int per_bank, output bit [63:0] found[32][$]);
  foreach (tops[t])
    for (int mid = 0; mid < 256; mid++) begin
      bit [63:0] net = {tops[t], mid[7:0], 40'd0};
      jl_tb_fmt_pkg::hash_t short_hash = jl_tb_fmt_pkg::route_hash(1, 24, net);
      int bank = jl_tb_fmt_pkg::bf_bank(short_hash);
      if (found[bank].size() >= per_bank) continue;
      for (int low = 0; low < 65536; low++) begin
        bit [63:0] key = net | {24'd0, low[15:0], 24'd0};
        jl_tb_fmt_pkg::hash_t long_hash = jl_tb_fmt_pkg::route_hash(1, 40, key);
        if (jl_tb_fmt_pkg::bf_bank(long_hash) == bank &&
            jl_tb_fmt_pkg::bf_word(long_hash, BF_WORD_AW) != jl_tb_fmt_pkg::bf_word(short_hash, BF_WORD_AW)) begin
          found[bank].push_back(key);
          break;
        end
      end
    end
endtask

// a /32 in an otherwise empty /16 whose filter word lies in the bank
function automatic bit [63:0] bank_burst_route(int bank);
  for (int low = 0; low < 65536; low++) begin
    bit [63:0] key = {16'h0A07, low[15:0], 32'd0};
    if (jl_tb_fmt_pkg::bf_bank(jl_tb_fmt_pkg::route_hash(0, 32, key)) == bank) return key;
  end
  return '0;
endfunction

task automatic t_bank_burst();
  bit [15:0] tops[$] = '{16'h2A01, 16'h2A02, 16'h2A03, 16'h2A04, 16'h2A05, 16'h2A06};
  bit [63:0] found[32][$];
  int per_bank = 16;
  int rounds = 4;
  int status;
  void'($value$plusargs("PER_BANK=%d", per_bank));
  void'($value$plusargs("ROUNDS=%d", rounds));

  init_table(1);

  // one route at each of /24 and /40 in every /16, so both lengths are queried
  foreach (tops[t]) begin
    send_cmd(OP_INSERT, 1, 24, {tops[t], 16'h0100, 32'd0}, 20'h00024, status);
    expect_status(status, ST_OK, "insert /24");
    send_cmd(OP_INSERT, 1, 40, {tops[t], 16'h0305, 16'h0700, 16'd0}, 20'h00040, status);
    expect_status(status, ST_OK, "insert /40");
  end

  bank_burst_addresses(tops, per_bank, found);
  for (int bank = 0; bank < 32; bank++)
    if (found[bank].size() < per_bank)
      tb_fail($sformatf("only %0d addresses for filter bank %0d", found[bank].size(), bank));

  // Each bank in turn gets its list several times over in consecutive
  // cycles, and the scoreboard checks every answer. A lookup puts its two
  // queries into adjacent lanes, one even and one odd, so both ports of the
  // bank are offered a query every cycle while the bank answers one. Its
  // queue stays full, and the lanes, credits and reassembly back up behind
  // it. Consecutive lookups differ in their /24, so none follows the one
  // before.
  //
  // An insert whose filter word lies in the same bank goes in with each
  // burst. Its write waits for the busy bank and then takes the RAM ahead
  // of the queries, the one case in which a bank that is free to read does
  // not.
  rsp_stall_percent = 0;
  for (int bank = 0; bank < 32; bank++) begin
    int id;
    bit [63:0] route = bank_burst_route(bank);
    if (route == '0) tb_fail($sformatf("no route for filter bank %0d", bank));
    post_cmd(OP_INSERT, 0, 32, route, 20'h00777, id);
    repeat (rounds)
    for (int i = 0; i < found[bank].size(); i++) begin
      lookup_req_t req;
      req.family = 1;
      req.address = key_address(1, found[bank][i]);
      req.id = directed_next++;
      directed_q.push_back(req);
    end
    drain();
    wait_status(id, status);
    expect_status(status, ST_OK, "insert during a burst");
    directed_rsp.delete();
  end
endtask

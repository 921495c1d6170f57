// counter memory, filter, index masks and hash table against the model at quiet points

task automatic check_invariants(input string when);
  int expected_len[bit [79:0]];
  int expected_bit[bit [79:0]];
  bit [79:0] key;
  bit [255:0] beat;
  int checked_routes = 0, checked_words = 0, faults = 0;
  bit [31:0] words = 1 << BF_WORD_AW;
  bit [31:0] fcnt_end = fcnt_base + 32 * 32 * words;

  // expected counts from the model
  foreach (model.routes[i]) begin
    jl_route route = model.routes[i];
    jl_tb_fmt_pkg::hash_t hash;
    bit [63:0] bits;
    int bank, way, bucket;
    if (!u_backdoor.ht_find(route.family, route.length, route.prefix, bank, way, bucket)) begin
      faults++;
      if (faults <= 10) tb_fail($sformatf("%s: %s is in neither bucket", when, route.sprint()));
    end else begin
      bit [95:0] entry = u_backdoor.ht_read(bank, way, bucket);
      if (entry[86:67] !== route.next_hop) begin
        faults++;
        if (faults <= 10) tb_fail($sformatf("%s: %s stored with next hop %05h", when, route.sprint(), entry[86:67]));
      end
    end
    if (route.length <= 16) continue;
    key = {31'd0, route.family, route.prefix[63:48], 32'(route.length)};
    expected_len[key] = expected_len.exists(key) ? expected_len[key] + 1 : 1;
    hash = jl_tb_fmt_pkg::route_hash(route.family, route.length, route.prefix);
    bits = jl_tb_fmt_pkg::bf_bits(hash);
    for (int j = 0; j < 64; j++)
      if (bits[j]) begin
        key = {16'd0, 32'(jl_tb_fmt_pkg::bf_bank(hash)), 24'(jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW)), 8'(j)};
        expected_bit[key] = expected_bit.exists(key) ? expected_bit[key] + 1 : 1;
      end
    checked_routes++;
  end

  // every installed long route has its length count and mask bit
  foreach (expected_len[k]) begin
    bit family = k[48];
    bit [15:0] top = k[47:32];
    int length = k[31:0];
    bit [31:0] count = length_count(family, top, length);
    bit [127:0] entry = u_backdoor.idx_read(family, top);
    if (count != expected_len[k]) begin
      faults++;
      if (faults <= 10) tb_fail($sformatf("%s: v%0d /16 %04h length %0d count %0d, expected %0d", when,
                                          family ? 6 : 4, top, length, count, expected_len[k]));
    end
    if (!entry[26 + length - 17]) begin
      faults++;
      if (faults <= 10) tb_fail($sformatf("%s: v%0d /16 %04h index mask bit for /%0d clear", when,
                                          family ? 6 : 4, top, length));
    end
  end

  // every nonzero count in memory belongs to a route, and its mask bit is set
  foreach (u_mem.store[b]) begin
    bit [31:0] addr = {b, 5'd0};
    if (addr >= lcnt_base && addr < lcnt_base + 32'h0200_0000) begin
      beat = u_mem.store[b];
      for (int w = 0; w < 8; w++)
        if (beat[w*32+:32] != 0) begin
          int index = (addr - lcnt_base) / 4 + w;
          bit family = index / (65536 * 64);
          bit [15:0] top = 16'((index / 64) % 65536);
          int length = index % 64 + 17;
          bit [127:0] entry = u_backdoor.idx_read(family, top);
          key = {31'd0, family, top, 32'(length)};
          if (!expected_len.exists(key) || length > family_max(family)) begin
            faults++;
            if (faults <= 10) tb_fail($sformatf("%s: v%0d /16 %04h length %0d count %0d with no route", when,
                                                family ? 6 : 4, top, length, beat[w*32+:32]));
          end
          if (length <= family_max(family) && !entry[26 + length - 17]) begin
            faults++;
            if (faults <= 10) tb_fail($sformatf("%s: mask bit clear under a count", when));
          end
        end
    end

    // filter counters against the filter bits
    if (addr >= fcnt_base && addr < fcnt_end) begin
      int index = (addr - fcnt_base) / 32;
      int bank = index / words;
      int word = index % words;
      bit [64:0] filter = u_backdoor.bf_read(bank, word);
      beat = u_mem.store[b];
      checked_words++;
      for (int j = 0; j < 64; j++) begin
        int count = beat[4*j+:4];
        int want;
        key = {16'd0, 32'(bank), 24'(word), 8'(j)};
        want = expected_bit.exists(key) ? (expected_bit[key] > 15 ? 15 : expected_bit[key]) : 0;
        if (count != want || filter[j] !== (count != 0)) begin
          faults++;
          if (faults <= 10) tb_fail($sformatf("%s: filter bank %0d word %0d bit %0d counter %0d filter %0d, expected %0d",
                                              when, bank, word, j, count, filter[j], want));
        end
      end
      if (filter[64] !== ^filter[63:0]) tb_fail($sformatf("%s: filter bank %0d word %0d parity", when, bank, word));
    end
  end

  // filter bits of routes whose counter beat is missing from memory
  foreach (expected_bit[k]) begin
    int bank = k[63:32];
    int word = k[31:8];
    int j = k[7:0];
    bit [64:0] filter = u_backdoor.bf_read(bank, word);
    bit [255:0] counters = filter_counters(bank, word);
    if (!filter[j] || counters[4*j+:4] == 0) begin
      faults++;
      if (faults <= 10) tb_fail($sformatf("%s: filter bank %0d word %0d bit %0d clear or uncounted", when, bank, word, j));
    end
  end
  // a mask bit without installed routes of its length
  for (int family = 0; family < 2; family++)
    for (int top = 0; top < 65536; top++) begin
      bit [127:0] entry = u_backdoor.idx_read(family[0], 16'(top));
      for (int length = 17; length <= family_max(family[0]); length++)
        if (entry[26 + length - 17] && !expected_len.exists({31'd0, family[0], 16'(top), 32'(length)})) begin
          faults++;
          if (faults <= 10) tb_fail($sformatf("%s: v%0d /16 %04h mask bit for /%0d set with no route", when,
                                              family ? 6 : 4, top, length));
        end
    end

  // a filter word without counters is empty
  for (int bank = 0; bank < 32; bank++)
    for (int word = 0; word < words; word++)
      if (!u_mem.written(fcnt_base + 32 * (bank * words + word))) begin
        bit [64:0] filter = u_backdoor.bf_read(bank, word);
        if (filter !== 0) begin
          faults++;
          if (faults <= 10) tb_fail($sformatf("%s: filter bank %0d word %0d is %h with no counters", when, bank,
                                              word, filter));
        end
      end

  $display("%s: %0d long routes, %0d length counts, %0d filter words checked, %0d faults", when, checked_routes,
           expected_len.size(), checked_words, faults);
endtask

task automatic t_invariants();
  int id;
  init_table(1);
  load_histogram("dv/tests/cases/hist_mixed.txt");
  gen.nest_percent = 60;
  start_lookups(0, 50);
  fill_routes(1000, 4);
  wait_cmds();
  drain();
  check_invariants("after filling");

  for (int phase = 0; phase < 2; phase++) begin
    start_lookups(0, 50);
    for (int i = 0; i < 600; i++) begin
      random_command(id, phase ? 20 : 45, phase ? 60 : 30);
      while (cmd_q.size() + sb.pending.size() >= 4) @(posedge clk);
    end
    wait_cmds();
    drain();
    check_invariants($sformatf("after churn %0d", phase));
  end
endtask

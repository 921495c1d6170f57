// one address looked up every cycle while commands change what it meets

// routes under the address's /16: the ones covering it and the neighbours
jl_route follow_cover[$];
jl_route follow_other[$];
jl_route follow_anchor[$];

function automatic bit [63:0] follow_prefix(bit family, bit [63:0] key, int length, bit flip);
  bit [63:0] prefix = key & length_mask(length);
  // a neighbour differs from the key in its last prefix bit
  if (flip && length > 16) prefix[64-length] = ~prefix[64-length];
  if (!family) prefix[31:0] = 32'd0;
  return prefix;
endfunction

// a route for a command: a covering route, a neighbour at a length that
// stays present, or one at a length that comes and goes
task automatic follow_command(input bit family, input bit [63:0] key, input int lengths[$], input bit mask_moves,
                              output int id);
  int pick = $urandom_range(99);
  int length = lengths[$urandom_range(lengths.size() - 1)];
  bit [63:0] prefix;
  bit [19:0] old;
  bit present;
  if (pick < 45) prefix = follow_prefix(family, key, length, 0);
  else if (pick < 90 || !mask_moves) begin
    // neighbours share the /16 but not the address's own bits at that length
    prefix = follow_prefix(family, key, length, 1);
    if (length > 16 && $urandom_range(1)) begin
      bit [63:0] noise = random_bits64() & ~length_mask(16) & length_mask(length);
      prefix = (key & length_mask(16)) | noise;
      if (!family) prefix[31:0] = 32'd0;
      if (prefix == (key & length_mask(length))) prefix = follow_prefix(family, key, length, 1);
    end
  end else begin
    // a length with no anchor, so the mask bit follows the command
    length = family ? $urandom_range(49, 63) : $urandom_range(29, 31);
    prefix = follow_prefix(family, key, length, $urandom_range(1));
  end
  present = model.find(family, length, prefix, old);
  if (!present) post_cmd(OP_INSERT, family, length, prefix, random_next_hop(), id);
  else if ($urandom_range(2) == 0) post_cmd(OP_MODIFY, family, length, prefix, random_next_hop(), id);
  else post_cmd(OP_DELETE, family, length, prefix, 0, id);
endtask

// rate of the fixed stream with no command running
task automatic follow_rate(input bit family, input bit [63:0] key, input int lengths[$], input int count,
                           output real rate);
  longint start_count, first;
  bit [31:0] no_slot, no_credit, filter_full, held;
  int banks[int];
  string text = "";
  stat_clear();
  start_count = lookups_accepted;
  src_on = 1;
  while (lookups_accepted == start_count) @(posedge clk);
  first = cycle - 1;
  while (lookups_accepted - start_count < count) @(posedge clk);
  rate = real'(lookups_accepted - start_count) / real'(cycle - first);
  src_on = 0;
  drain();
  stat_read('h28, held);
  stat_read('h2C, no_slot);
  stat_read('h30, no_credit);
  stat_read('h34, filter_full);
  $display("follower: intake refused for want of a reorder slot %0d, credits %0d, filter buffer %0d, held %0d cycles",
           no_slot, no_credit, filter_full, held);

  // filter banks of the candidate lengths, where two lengths can meet
  foreach (lengths[i]) begin
    jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(family, lengths[i], key);
    int bank = jl_tb_fmt_pkg::bf_bank(hash);
    banks[bank] = banks.exists(bank) ? banks[bank] + 1 : 1;
    text = {text, $sformatf(" /%0d:%0d.%0d", lengths[i], bank, jl_tb_fmt_pkg::bf_word(hash, BF_WORD_AW))};
  end
  $display("follower: filter bank.word by length%s, %0d banks for %0d lengths", text, banks.size(), lengths.size());
endtask

task automatic follow_family(input bit family, input int commands, input int rate_lookups, input bit check_rate);
  int id;
  bit [63:0] key;
  bit [15:0] top;
  int lengths[$];
  int anchors[$];
  real rate;
  bit [19:0] old;

  // address and its /16
  key = random_bits64();
  if (!family) key[31:0] = 32'd0;
  top = key[63:48];
  anchors = family ? '{20, 32, 40, 44, 48, 56, 64} : '{18, 20, 22, 24, 26, 28, 32};
  lengths = family ? '{8, 12, 16, 20, 32, 40, 44, 48, 56, 64} : '{8, 12, 16, 18, 20, 22, 24, 26, 28, 32};

  // the address is covered at every anchor length, and each length also has
  // a neighbour that the commands leave alone
  foreach (anchors[i]) begin
    post_cmd(OP_INSERT, family, anchors[i], follow_prefix(family, key, anchors[i], 0), random_next_hop(), id);
    post_cmd(OP_INSERT, family, anchors[i], follow_prefix(family, key, anchors[i], 1) ^
             (anchors[i] > 17 ? (64'd1 << (65 - anchors[i])) : 64'd0), random_next_hop(), id);
  end
  wait_cmds();

  // one exact request, then the same key with other ignored bits
  src_fixed = 1;
  src_fixed_family = family;
  src_fixed_address = key_address(family, key);
  follow_rate(family, key, anchors, rate_lookups, rate);
  $display("follower: IPv%0d stream of one address, %0d lengths under its /16, %0.4f lookups per cycle", family ? 6 : 4,
           anchors.size(), rate);
  if (check_rate)
    report_target($sformatf("IPv%0d lookups per cycle, one address, no command", family ? 6 : 4), rate, 0.99, 0);

  // commands under the stream, first keeping the mask, then moving it too
  for (int phase = 0; phase < 2; phase++) begin
    int done = 0;
    src_on = 1;
    while (done < commands) begin
      if (phase) follow_command(family, key, lengths, 1, id);
      else follow_command(family, key, anchors, 0, id);
      done++;
      // two commands outstanding at most, so they land one after another under the stream
      while (cmd_q.size() + sb.pending.size() >= 2) @(posedge clk);
      if (done % 16 == 0) src_fixed_address = key_address(family, key);
    end
    wait_cmds();
    repeat (50) @(posedge clk);
    src_on = 0;
    drain();
  end

  // the anchors go, then the stream sees the short routes or the default
  src_on = 1;
  foreach (model.routes[i])
    if (model.routes[i].family == family && model.routes[i].prefix[63:48] == top)
      post_cmd(OP_DELETE, family, model.routes[i].length, model.routes[i].prefix, 0, id);
  wait_cmds();
  repeat (50) @(posedge clk);
  src_on = 0;
  drain();
  src_fixed = 0;
endtask

task automatic t_follower();
  int commands = 60;
  int rate_lookups = 3000;
  void'($value$plusargs("OPS=%d", commands));
  void'($value$plusargs("LOOKUPS=%d", rate_lookups));
  init_table(1);
  rsp_stall_percent = 0;
  sts_stall_percent = 0;
  cmd_gap_percent = 0;

  // some unrelated routes so that other /16s are not empty
  gen.nest_percent = 30;
  fill_routes(60);

  follow_family(0, commands, rate_lookups, 1);
  follow_family(1, commands, rate_lookups, 1);

  // with backpressure on the responses
  rsp_stall_percent = 30;
  follow_family(0, commands / 2, 500, 0);
endtask

// unloaded latencies of the Performance section's table, right after a reset and in mid-run

localparam int KIND_NO_QUERY = 0;
localparam int KIND_NO_POSITIVE = 1;
localparam int KIND_ONE_PROBE = 2;
localparam int KIND_THREE_PROBES = 4;

function automatic string kind_name(int kind);
  if (kind == KIND_NO_QUERY) return "no queried length";
  if (kind == KIND_NO_POSITIVE) return "queried lengths, none positive";
  return $sformatf("%0d probes", kind - 1);
endfunction

// Routes of one case of the table around a key with prefix bits 16 to 20
// clear, in an empty /16, so that every query goes to its own bank (16 for
// IPv4, 32 for IPv6). Every length of spread_lengths is queried and holds a
// neighbour, except for the one that answers, above which one or two
// lengths are made positive without a route for two or three probes. A
// case without a queried length has a /16 route, and a route of the other
// family with the same top bits sets that family's mask only.
task automatic table_case(input bit family, input int kind, input bit [63:0] key);
  int lengths[$];
  int hit = -1;
  if (kind == KIND_NO_QUERY) begin
    post_route(family, 16, key);
    if (family) post_route(0, 24, {key[63:48], 8'($urandom), 40'd0});
    else post_route(1, 40, {key[63:48], 48'(random_bits64())});
    wait_cmds();
    return;
  end
  spread_lengths(family, lengths);
  if (kind >= KIND_ONE_PROBE) hit = $urandom_range(lengths.size() - 3);
  foreach (lengths[i]) post_route(family, lengths[i], route_prefix(family, key, lengths[i], i != hit));
  wait_cmds();
  if (kind > KIND_ONE_PROBE) begin
    int above[$];
    for (int i = hit + 1; i < lengths.size(); i++) above.push_back(lengths[i]);
    shuffle_lengths(above);
    for (int i = 0; i < kind - KIND_ONE_PROBE; i++) make_positive(family, key, above[i]);
  end
endtask

// first rise of bvalid while armed
bit bvalid_armed = 0;
longint bvalid_rise = -1;
bit bvalid_last = 0;

always @(posedge clk) begin
  if (bvalid_armed && rst_n && s_axil_bvalid && !bvalid_last && bvalid_rise < 0) bvalid_rise = cycle;
  bvalid_last = rst_n && s_axil_bvalid;
end

// A lookup offered from the first cycle after a reset and held while the
// table is initialised and the case built with updates enabled alone. The
// LOOKUP_EN write then lets it in, in the cycle in which bvalid of its
// response rises, and it must take the latency of the table.
task automatic reset_case(input bit family, input int kind);
  bit [63:0] key = spread_key(family, 16'($urandom));
  filter_work_t want, seen;
  bit [31:0] value[4], accepted_count;
  longint accepted = -1, answered = -1;
  int id = directed_next++;
  int most, rule, latency;
  string what = $sformatf("IPv%0d %s after a reset", family ? 6 : 4, kind_name(kind));

  @(posedge clk);
  #0.3 reset_assert();
  repeat (4) @(posedge clk);
  #0.3;
  s_lkp_tdata = lookup_data(family, key_address(family, key), lookup_tag++);
  lkp_presented_id = id;
  lkp_presenting = 1;
  s_lkp_tvalid = 1;
  rst_n = 1;

  csr_write(R_FCNT_BASE, fcnt_base);
  csr_write(R_LCNT_BASE, lcnt_base);
  csr_write(R_CTRL, CTRL_INIT | CTRL_INIT_SKIP_CNT);
  wait_initialised();
  model.clear();
  csr_write(R_CTRL, CTRL_UPDATE_EN);
  table_case(family, kind, key);
  if (lead_resets == reset_count)
    tb_fail($sformatf("%s: the lookup was accepted before LOOKUP_EN", what));
  expected_work(family, key, want);
  most = bank_most(family, key, model_mask(family, key[63:48]));
  rule = latency_rule(want, most, 0);
  repeat (8) @(posedge clk);

  bvalid_rise = -1;
  bvalid_armed = 1;
  fork
    csr_write(R_CTRL, CTRL_LOOKUP_EN | CTRL_UPDATE_EN);
    begin
      @(posedge clk iff (rst_n && s_lkp_tvalid && s_lkp_tready));
      accepted = cycle;
      @(posedge clk iff (rst_n && m_rsp_tvalid));
      answered = cycle;
    end
  join
  bvalid_armed = 0;
  while (!directed_rsp.exists(id)) @(posedge clk);
  directed_rsp.delete(id);
  latency = int'(answered - accepted);

  stat_read('h00, accepted_count);
  foreach (work_stat[i]) stat_read(work_stat[i], value[i]);
  seen = {value[0], value[1], value[2], value[3]};
  $display("timed: %s: %0d queried lengths, at most %0d in one bank, %0d positive, %0d probes: accepted %0d cycles after bvalid rose, %0d cycles (figure %0d)",
           what, want.queries, most, want.positives, want.probes, accepted - bvalid_rise, latency, rule);
  if (accepted != bvalid_rise)
    tb_fail($sformatf("%s: accepted in cycle %0d, bvalid of the LOOKUP_EN write rose in %0d", what, accepted,
                      bvalid_rise));
  if (accepted_count != 1 || seen != want)
    tb_fail($sformatf("%s: statistics count %0d lookups, %s, expected 1, %s", what, accepted_count, work_text(seen),
                      work_text(want)));
  if (latency != rule)
    tb_fail($sformatf("%s: %0d cycles from acceptance to response, the figure is %0d", what, latency, rule));
  timed_checked++;
endtask

task automatic t_latency_reset();
  int rounds = 1;
  int only = -1;
  int latency;
  void'($value$plusargs("ROUNDS=%d", rounds));
  void'($value$plusargs("FAMILY=%d", only));
  rsp_stall_percent = 0;
  sts_stall_percent = 0;

  for (int kind = KIND_NO_QUERY; kind <= KIND_THREE_PROBES; kind++)
    for (int family = 0; family < 2; family++)
      if (only < 0 || only == family) reset_case(family[0], kind);

  // the same cases between stretches of lookups and commands
  init_table(1);
  gen.nest_percent = 70;
  fill_routes(150);
  for (int round = 0; round < rounds; round++)
    for (int kind = KIND_NO_QUERY; kind <= KIND_THREE_PROBES; kind++)
      for (int family = 0; family < 2; family++) begin
        bit [15:0] top;
        bit [63:0] key;
        int id;
        if (only >= 0 && only != family) continue;
        start_lookups(0, 70);
        repeat (4) begin
          random_command(id);
          repeat ($urandom_range(100, 300)) @(posedge clk);
        end
        stop_lookups();
        drain();
        empty_top(family[0], top);
        key = spread_key(family[0], top);
        table_case(family[0], kind, key);
        timed_case($sformatf("%s in mid-run", kind_name(kind)), family[0], key, 0, latency);
      end
  $display("timed: %0d cases against a figure", timed_checked);
endtask

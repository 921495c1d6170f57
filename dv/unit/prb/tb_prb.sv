// Unit testbench of jl_prb
`timescale 1ns / 1ps

module tb;

`ifdef TB_AW
  localparam int AW = `TB_AW;
`else
  localparam int AW = 5;
`endif
  localparam int DEPTH = 1 << AW;
  localparam int BANKS = 8;
  localparam int WAYS = 4;
  localparam int SLOTS = 128;
  localparam int HOLD_WAIT = 16;
  localparam int ENG_LAT_MAX = HOLD_WAIT + 3;
  localparam int LOOKUP_LAT_MAX = 4000;
  localparam int ALL48_LAT_MAX = 400;
  localparam int ONE_PROBE_LAT_MAX = 8;
  localparam int WATCHDOG = 400000;

  localparam bit [1:0] KIND_DEFAULT = 2'd0;
  localparam bit [1:0] KIND_MATCH = 2'd1;
  localparam bit [1:0] KIND_ERROR = 2'd2;

  // ---------------------------------------------------------------------------
  // DUT

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic [6263:0] csr_seed;
  logic          bf_prb0_valid = 1'b0;
  logic [   6:0] bf_prb0_slot = '0;
  logic          bf_prb0_family = 1'b0;
  logic [  63:0] bf_prb0_prefix = '0;
  logic [  47:0] bf_prb0_pos = '0;
  logic          bf_prb0_short_valid = 1'b0;
  logic [   4:0] bf_prb0_short_len = '0;
  logic [  19:0] bf_prb0_short_nh = '0;
  logic          bf_prb1_valid = 1'b0;
  logic [   6:0] bf_prb1_slot = '0;
  logic          bf_prb1_family = 1'b0;
  logic [  63:0] bf_prb1_prefix = '0;
  logic [  47:0] bf_prb1_pos = '0;
  logic          bf_prb1_short_valid = 1'b0;
  logic [   4:0] bf_prb1_short_len = '0;
  logic [  19:0] bf_prb1_short_nh = '0;
  logic [   6:0] rob_prb_head = '0;
  wire           prb_rob0_valid;
  wire  [   6:0] prb_rob0_slot;
  wire  [   1:0] prb_rob0_kind;
  wire  [  19:0] prb_rob0_nh;
  wire  [   6:0] prb_rob0_len;
  wire           prb_rob1_valid;
  wire  [   6:0] prb_rob1_slot;
  wire  [   1:0] prb_rob1_kind;
  wire  [  19:0] prb_rob1_nh;
  wire  [   6:0] prb_rob1_len;
  wire  [   7:0] prb_req_pcredit_ret;
  logic          upd_prb_init_req = 1'b0;
  wire           prb_upd_init_done;
  logic          upd_prb_req = 1'b0;
  logic          upd_prb_write = 1'b0;
  logic [   2:0] upd_prb_bank = '0;
  logic [AW-1:0] upd_prb_bucket = '0;
  logic [   1:0] upd_prb_way = '0;
  logic [  87:0] upd_prb_wdata = '0;
  wire           prb_upd_done;
  wire  [ 351:0] prb_upd_rdata;
  wire  [   3:0] prb_upd_rerr;
  wire           prb_err_valid;
  wire  [  63:0] prb_err_rec;
  wire  [   4:0] prb_err_drop_corr;
  wire  [   4:0] prb_err_drop_uncorr;
  wire  [   1:0] prb_stat_probes;
  wire  [   1:0] prb_stat_misses;

  jl_prb #(
      .HT_BUCKET_AW(AW)
  ) u_prb (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_seed           (csr_seed),
      .bf_prb0_valid      (bf_prb0_valid),
      .bf_prb0_slot       (bf_prb0_slot),
      .bf_prb0_family     (bf_prb0_family),
      .bf_prb0_prefix     (bf_prb0_prefix),
      .bf_prb0_pos        (bf_prb0_pos),
      .bf_prb0_short_valid(bf_prb0_short_valid),
      .bf_prb0_short_len  (bf_prb0_short_len),
      .bf_prb0_short_nh   (bf_prb0_short_nh),
      .bf_prb1_valid      (bf_prb1_valid),
      .bf_prb1_slot       (bf_prb1_slot),
      .bf_prb1_family     (bf_prb1_family),
      .bf_prb1_prefix     (bf_prb1_prefix),
      .bf_prb1_pos        (bf_prb1_pos),
      .bf_prb1_short_valid(bf_prb1_short_valid),
      .bf_prb1_short_len  (bf_prb1_short_len),
      .bf_prb1_short_nh   (bf_prb1_short_nh),
      .rob_prb_head       (rob_prb_head),
      .prb_rob0_valid     (prb_rob0_valid),
      .prb_rob0_slot      (prb_rob0_slot),
      .prb_rob0_kind      (prb_rob0_kind),
      .prb_rob0_nh        (prb_rob0_nh),
      .prb_rob0_len       (prb_rob0_len),
      .prb_rob1_valid     (prb_rob1_valid),
      .prb_rob1_slot      (prb_rob1_slot),
      .prb_rob1_kind      (prb_rob1_kind),
      .prb_rob1_nh        (prb_rob1_nh),
      .prb_rob1_len       (prb_rob1_len),
      .prb_req_pcredit_ret(prb_req_pcredit_ret),
      .upd_prb_init_req   (upd_prb_init_req),
      .prb_upd_init_done  (prb_upd_init_done),
      .upd_prb_req        (upd_prb_req),
      .upd_prb_write      (upd_prb_write),
      .upd_prb_bank       (upd_prb_bank),
      .upd_prb_bucket     (upd_prb_bucket),
      .upd_prb_way        (upd_prb_way),
      .upd_prb_wdata      (upd_prb_wdata),
      .prb_upd_done       (prb_upd_done),
      .prb_upd_rdata      (prb_upd_rdata),
      .prb_upd_rerr       (prb_upd_rerr),
      .prb_err_valid      (prb_err_valid),
      .prb_err_rec        (prb_err_rec),
      .prb_err_drop_corr  (prb_err_drop_corr),
      .prb_err_drop_uncorr(prb_err_drop_uncorr),
      .prb_stat_probes    (prb_stat_probes),
      .prb_stat_misses    (prb_stat_misses)
  );

  always #5 clk = ~clk;

  int unsigned cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  int failures = 0;

  function automatic void fail(string msg);
    failures++;
    $error("%s", msg);
  endfunction

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  // ---------------------------------------------------------------------------
  // backdoor to the way RAMs

  for (genvar b = 0; b < BANKS; b++) begin : g_bd
    for (genvar w = 0; w < WAYS; w++) begin : g_w
      function automatic void put(int a, logic [95:0] d);
        u_prb.g_bank[b].g_way[w].u_ram.g_model.mem[a] = d;
      endfunction
      function automatic logic [95:0] get(int a);
        return u_prb.g_bank[b].g_way[w].u_ram.g_model.mem[a];
      endfunction
    end
  end

  function automatic void ram_put(int b, int w, int a, logic [95:0] d);
    case (b * 4 + w)
      0: g_bd[0].g_w[0].put(a, d);
      1: g_bd[0].g_w[1].put(a, d);
      2: g_bd[0].g_w[2].put(a, d);
      3: g_bd[0].g_w[3].put(a, d);
      4: g_bd[1].g_w[0].put(a, d);
      5: g_bd[1].g_w[1].put(a, d);
      6: g_bd[1].g_w[2].put(a, d);
      7: g_bd[1].g_w[3].put(a, d);
      8: g_bd[2].g_w[0].put(a, d);
      9: g_bd[2].g_w[1].put(a, d);
      10: g_bd[2].g_w[2].put(a, d);
      11: g_bd[2].g_w[3].put(a, d);
      12: g_bd[3].g_w[0].put(a, d);
      13: g_bd[3].g_w[1].put(a, d);
      14: g_bd[3].g_w[2].put(a, d);
      15: g_bd[3].g_w[3].put(a, d);
      16: g_bd[4].g_w[0].put(a, d);
      17: g_bd[4].g_w[1].put(a, d);
      18: g_bd[4].g_w[2].put(a, d);
      19: g_bd[4].g_w[3].put(a, d);
      20: g_bd[5].g_w[0].put(a, d);
      21: g_bd[5].g_w[1].put(a, d);
      22: g_bd[5].g_w[2].put(a, d);
      23: g_bd[5].g_w[3].put(a, d);
      24: g_bd[6].g_w[0].put(a, d);
      25: g_bd[6].g_w[1].put(a, d);
      26: g_bd[6].g_w[2].put(a, d);
      27: g_bd[6].g_w[3].put(a, d);
      28: g_bd[7].g_w[0].put(a, d);
      29: g_bd[7].g_w[1].put(a, d);
      30: g_bd[7].g_w[2].put(a, d);
      31: g_bd[7].g_w[3].put(a, d);
      default: $fatal(1, "bad RAM %0d %0d", b, w);
    endcase
  endfunction

  function automatic logic [95:0] ram_get(int b, int w, int a);
    case (b * 4 + w)
      0: return g_bd[0].g_w[0].get(a);
      1: return g_bd[0].g_w[1].get(a);
      2: return g_bd[0].g_w[2].get(a);
      3: return g_bd[0].g_w[3].get(a);
      4: return g_bd[1].g_w[0].get(a);
      5: return g_bd[1].g_w[1].get(a);
      6: return g_bd[1].g_w[2].get(a);
      7: return g_bd[1].g_w[3].get(a);
      8: return g_bd[2].g_w[0].get(a);
      9: return g_bd[2].g_w[1].get(a);
      10: return g_bd[2].g_w[2].get(a);
      11: return g_bd[2].g_w[3].get(a);
      12: return g_bd[3].g_w[0].get(a);
      13: return g_bd[3].g_w[1].get(a);
      14: return g_bd[3].g_w[2].get(a);
      15: return g_bd[3].g_w[3].get(a);
      16: return g_bd[4].g_w[0].get(a);
      17: return g_bd[4].g_w[1].get(a);
      18: return g_bd[4].g_w[2].get(a);
      19: return g_bd[4].g_w[3].get(a);
      20: return g_bd[5].g_w[0].get(a);
      21: return g_bd[5].g_w[1].get(a);
      22: return g_bd[5].g_w[2].get(a);
      23: return g_bd[5].g_w[3].get(a);
      24: return g_bd[6].g_w[0].get(a);
      25: return g_bd[6].g_w[1].get(a);
      26: return g_bd[6].g_w[2].get(a);
      27: return g_bd[6].g_w[3].get(a);
      28: return g_bd[7].g_w[0].get(a);
      29: return g_bd[7].g_w[1].get(a);
      30: return g_bd[7].g_w[2].get(a);
      31: return g_bd[7].g_w[3].get(a);
      default: return 'x;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // reference formats, written from the interface specification

  bit [86:0] seed_row[72];

  function automatic bit [86:0] h3(bit [71:0] key);
    bit [86:0] h = '0;
    for (int i = 0; i < 72; i++) if (key[i]) h ^= seed_row[i];
    return h;
  endfunction

  function automatic bit [7:0] check_bits(bit [87:0] d);
    bit [6:0] c = '0;
    int k = 0;
    for (int pos = 1; k < 88; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        for (int j = 0; j < 7; j++) if ((pos >> j) & 1) c[j] ^= d[k];
        k++;
      end
    end
    return {(^d) ^ (^c), c};
  endfunction

  function automatic bit [7:0] syndrome_of(bit [95:0] word);
    bit [7:0] c = check_bits(word[87:0]);
    return {^word, c[6:0] ^ word[94:88]};
  endfunction

  function automatic bit [63:0] keep_bits(int len);
    bit [63:0] m = '0;
    for (int k = 0; k < len; k++) m[63-k] = 1'b1;
    return m;
  endfunction

  function automatic bit [71:0] make_key(bit fam, int len, bit [63:0] pfx);
    return {fam, 7'(len), pfx & keep_bits(len)};
  endfunction

  function automatic bit [64:0] marker(int len, bit [63:0] pfx);
    bit [64:0] m = '0;
    for (int k = 0; k < len; k++) m[64-k] = pfx[63-k];
    m[64-len] = 1'b1;
    return m;
  endfunction

  function automatic bit [87:0] entry_data(bit fam, int len, bit [63:0] pfx, bit [19:0] nh);
    bit [87:0] d = '0;
    d[0] = 1'b1;
    d[1] = fam;
    d[66:2] = marker(len, pfx);
    d[86:67] = nh;
    return d;
  endfunction

  function automatic bit [95:0] entry_word(bit [87:0] d);
    return {check_bits(d), d};
  endfunction

  // both candidate buckets of a key, as {bank, bucket}
  function automatic void buckets(bit [71:0] key, output int bank_a, output int bkt_a,
                                  output int bank_b, output int bkt_b);
    bit [86:0] h = h3(key);
    bit [ 2:0] off = h[72:70];
    if (off == 0) off = 1;
    bank_a = h[55:53];
    bkt_a  = h[69:56] & (DEPTH - 1);
    bank_b = h[55:53] ^ off;
    bkt_b  = h[86:73] & (DEPTH - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // table image: the clean word of every entry and the bits flipped in the RAM

  bit [95:0] shadow[BANKS][WAYS][DEPTH];
  bit [95:0] flips[BANKS][WAYS][DEPTH];
  bit [19:0] route_nh[bit [71:0]];
  int route_loc0[bit [71:0]];
  int route_loc1[bit [71:0]];
  bit [71:0] route_keys[$];
  bit [63:0] bases[2][$];

  function automatic int loc_of(int b, int w, int a);
    return (b * WAYS + w) * DEPTH + a;
  endfunction

  function automatic void loc_split(int loc, output int b, output int w, output int a);
    a = loc % DEPTH;
    w = (loc / DEPTH) % WAYS;
    b = loc / (DEPTH * WAYS);
  endfunction

  function automatic bit entry_free(int b, int w, int a);
    return shadow[b][w][a] == '0 && flips[b][w][a] == '0;
  endfunction

  function automatic void write_entry(int b, int w, int a, bit [95:0] word);
    shadow[b][w][a] = word;
    ram_put(b, w, a, word ^ flips[b][w][a]);
  endfunction

  // a free way of the bucket {bank, bucket}, or -1
  function automatic int free_way(int b, int a);
    int q[$];
    for (int w = 0; w < WAYS; w++) if (entry_free(b, w, a)) q.push_back(w);
    if (q.size() == 0) return -1;
    return q[$urandom_range(q.size()-1)];
  endfunction

  int routes_placed = 0;
  int routes_full = 0;
  int routes_dup = 0;
  int routes_in_b = 0;

  function automatic void add_route(bit fam, int len, bit [63:0] pfx, bit dup);
    bit [71:0] key = make_key(fam, len, pfx);
    int ba, ka, bb, kb, wa, wb, first;
    bit [19:0] nh = 20'($urandom);
    if (route_nh.exists(key)) return;
    buckets(key, ba, ka, bb, kb);
    wa = free_way(ba, ka);
    wb = free_way(bb, kb);
    first = $urandom_range(1);
    if (wa < 0 && wb < 0) begin
      routes_full++;
      return;
    end
    route_nh[key]   = nh;
    route_loc1[key] = -1;
    route_keys.push_back(key);
    routes_placed++;
    if ((first == 0 && wa >= 0) || wb < 0) begin
      write_entry(ba, wa, ka, entry_word(entry_data(fam, len, pfx, nh)));
      route_loc0[key] = loc_of(ba, wa, ka);
      if (dup && wb >= 0) begin
        write_entry(bb, wb, kb, entry_word(entry_data(fam, len, pfx, nh)));
        route_loc1[key] = loc_of(bb, wb, kb);
        routes_dup++;
      end
    end else begin
      write_entry(bb, wb, kb, entry_word(entry_data(fam, len, pfx, nh)));
      route_loc0[key] = loc_of(bb, wb, kb);
      routes_in_b++;
      if (dup && wa >= 0) begin
        write_entry(ba, wa, ka, entry_word(entry_data(fam, len, pfx, nh)));
        route_loc1[key] = loc_of(ba, wa, ka);
        routes_dup++;
      end
    end
  endfunction

  // an entry that no lookup may match: the IPv4 route's marker under family 1,
  // placed in the IPv4 route's bucket where the IPv6 key never looks
  int decoys = 0;

  function automatic void add_decoy(bit [71:0] key4);
    int b, w, a, ba, ka, bb, kb, fw;
    bit [71:0] key6 = key4;
    bit [87:0] d;
    key6[71] = 1'b1;
    loc_split(route_loc0[key4], b, w, a);
    buckets(key6, ba, ka, bb, kb);
    if ((ba == b && ka == a) || (bb == b && kb == a)) return;
    fw = free_way(b, a);
    if (fw < 0) return;
    d = shadow[b][w][a][87:0];
    d[1] = 1'b1;
    d[86:67] = ~d[86:67];
    write_entry(b, fw, a, entry_word(d));
    decoys++;
  endfunction

  function automatic bit [63:0] rand_addr(bit fam);
    bit [63:0] p = {$urandom, $urandom};
    if (!fam) p[31:0] = '0;
    return p;
  endfunction

  function automatic void build_table(int n_bases, int n_single, int n_short);
    for (int fam = 0; fam < 2; fam++) begin
      int maxl = (fam != 0) ? 64 : 32;
      for (int i = 0; i < n_bases; i++) begin
        bit [63:0] p = rand_addr(1'(fam));
        int n = $urandom_range(2, 5);
        bases[fam].push_back(p);
        for (int j = 0; j < n; j++)
        add_route(1'(fam), $urandom_range(17, maxl), p, $urandom_range(9) == 0);
      end
      for (int i = 0; i < n_single; i++) begin
        add_route(1'(fam), $urandom_range(17, maxl), rand_addr(1'(fam)), $urandom_range(9) == 0);
      end
      for (int i = 0; i < n_short; i++) begin
        add_route(1'(fam), $urandom_range(0, 16), rand_addr(1'(fam)), 1'b0);
      end
    end
    foreach (route_keys[i]) begin
      if (!route_keys[i][71] && route_keys[i][70:64] > 16 && $urandom_range(7) == 0)
        add_decoy(route_keys[i]);
    end
  endfunction

  // flip one or two bits of an entry in the RAM
  int flips_single = 0;
  int flip_locs[$];
  int flips_double = 0;

  function automatic void inject(int b, int w, int a, int nbits);
    bit [95:0] f = '0;
    int p0 = $urandom_range(95);
    int p1;
    f[p0] = 1'b1;
    if (nbits == 2) begin
      do p1 = $urandom_range(95); while (p1 == p0);
      f[p1] = 1'b1;
      flips_double++;
    end else begin
      flips_single++;
    end
    flips[b][w][a] = f;
    ram_put(b, w, a, shadow[b][w][a] ^ f);
    flip_locs.push_back(loc_of(b, w, a));
  endfunction

  // ---------------------------------------------------------------------------
  // lookup reference model: probe positive lengths longest first; a clean
  // copy of the route ends it, otherwise an uncorrectable entry in either
  // bucket ends it with an error

  typedef struct {
    bit [1:0]  kind;
    bit [19:0] nh;
    int        len;
    int        probes;
    bit        probe_hit;
  } result_t;

  function automatic bit loc_clean(int loc);
    int b, w, a;
    if (loc < 0) return 0;
    loc_split(loc, b, w, a);
    return $countones(flips[b][w][a]) <= 1;
  endfunction

  function automatic result_t model(bit fam, bit [63:0] pfx, bit [47:0] pos, bit sv, int slen,
                                    bit [19:0] snh);
    result_t r;
    r.probes = 0;
    r.probe_hit = 0;
    for (int t = 47; t >= 0; t--) begin
      if (pos[t]) begin
        bit [71:0] key = make_key(fam, 17 + t, pfx);
        int ba, ka, bb, kb;
        bit unc = 0;
        r.probes++;
        if (route_nh.exists(
                key
            ) && (loc_clean(
                route_loc0[key]
            ) || loc_clean(
                route_loc1[key]
            ))) begin
          r.kind = KIND_MATCH;
          r.nh = route_nh[key];
          r.len = 17 + t;
          r.probe_hit = 1;
          return r;
        end
        buckets(key, ba, ka, bb, kb);
        for (int w = 0; w < WAYS; w++) begin
          if ($countones(flips[ba][w][ka]) == 2 || $countones(flips[bb][w][kb]) == 2) unc = 1;
        end
        if (unc) begin
          r.kind = KIND_ERROR;
          r.nh   = '0;
          r.len  = 0;
          return r;
        end
      end
    end
    r.kind = sv ? KIND_MATCH : KIND_DEFAULT;
    r.nh   = sv ? snh : '0;
    r.len  = sv ? slen : 0;
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // reorder slots: in-order allocation, results by slot, in-order release

  typedef enum {
    S_FREE,
    S_PROBE,
    S_DONE
  } slot_state_e;

  slot_state_e slot_state[SLOTS];
  result_t slot_expect[SLOTS];
  int unsigned slot_sent[SLOTS];
  bit slot_timed[SLOTS];
  int unsigned slot_arrived[SLOTS];
  int slot_exact[SLOTS];
  int exact_checked = 0;
  int unsigned alloc_seq = 0;
  int unsigned rel_seq = 0;
  int sent = 0;
  int bypassed = 0;
  int results = 0;
  int res_kind_count[3] = '{0, 0, 0};
  longint credit_expect = 0;
  longint credit_seen = 0;
  longint probes_expect = 0;
  longint probes_seen = 0;
  longint misses_expect = 0;
  longint misses_seen = 0;
  int max_latency = 0;
  int timed_latency = -1;

  initial for (int i = 0; i < SLOTS; i++) slot_state[i] = S_FREE;

  function automatic void check_result(int lane, bit [6:0] slot, bit [1:0] kind, bit [19:0] nh,
                                       bit [6:0] len);
    result_t e;
    int lat;
    if (slot[0] != lane[0])
      fail($sformatf("lane %0d returned slot %0d of the other parity", lane, slot));
    if (slot_state[slot] != S_PROBE) begin
      fail($sformatf("lane %0d result for slot %0d that is not waiting for one", lane, slot));
      return;
    end
    e = slot_expect[slot];
    if (kind != e.kind) begin
      fail($sformatf(
           "slot %0d kind %0d, expected %0d (nh %h len %0d)", slot, kind, e.kind, e.nh, e.len));
    end else if (kind == KIND_MATCH && (nh != e.nh || len != e.len)) begin
      fail($sformatf(
           "slot %0d match nh %h len %0d, expected nh %h len %0d", slot, nh, len, e.nh, e.len));
    end
    lat = cyc - slot_sent[slot];
    if (lat > max_latency) max_latency = lat;
    if (lat > LOOKUP_LAT_MAX) fail($sformatf("slot %0d took %0d cycles", slot, lat));
    if (slot_timed[slot]) timed_latency = lat;
    if (slot_exact[slot] >= 0) begin
      automatic int took = cyc - slot_arrived[slot];
      exact_checked++;
      if (took != slot_exact[slot])
        fail($sformatf("slot %0d: result %0d cycles after bf_prb_valid, expected exactly %0d", slot,
                       took, slot_exact[slot]));
    end
    res_kind_count[kind]++;
    results++;
    slot_state[slot] = S_DONE;
  endfunction

  // results, credits and statistics
  int both_ports = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (bf_prb0_valid) slot_arrived[bf_prb0_slot] = cyc;
      if (bf_prb1_valid) slot_arrived[bf_prb1_slot] = cyc;
      if (bf_prb0_valid && bf_prb1_valid) both_ports++;
      if (prb_rob0_valid) check_result(0, prb_rob0_slot, prb_rob0_kind, prb_rob0_nh, prb_rob0_len);
      if (prb_rob1_valid) check_result(1, prb_rob1_slot, prb_rob1_kind, prb_rob1_nh, prb_rob1_len);
      if (prb_rob0_valid && prb_rob1_valid && prb_rob0_slot == prb_rob1_slot)
        fail($sformatf("two results for one slot"));
      credit_seen += prb_req_pcredit_ret;
      probes_seen += prb_stat_probes;
      misses_seen += prb_stat_misses;
      if (credit_seen > credit_expect)
        fail($sformatf("credits returned %0d ahead of the %0d reserved", credit_seen, credit_expect
             ));
    end
  end

  // in-order release of finished slots, with random hold-ups
  always @(negedge clk) begin
    if (rst_n && rel_seq != alloc_seq) begin
      automatic int s = rel_seq % SLOTS;
      if (slot_state[s] == S_DONE && $urandom_range(3) != 0) begin
        slot_state[s] = S_FREE;
        rel_seq++;
      end
    end
    rob_prb_head = 7'(rel_seq % SLOTS);
  end

  // one lookup to the probe unit, in the next cycle
  // With hold set the lookup stays on its port and the next call sends the
  // following slot, on the other port, in the same cycle.
  task automatic send_lookup(bit fam, bit [63:0] pfx, bit [47:0] pos, bit timed = 0,
                             int exact = -1, bit hold = 0);
    int s;
    bit sv = 1'($urandom_range(1));
    int slen = $urandom_range(16);
    bit [19:0] snh = 20'($urandom);
    while (alloc_seq - rel_seq >= SLOTS) @(negedge clk);
    s = alloc_seq % SLOTS;
    alloc_seq++;
    slot_expect[s] = model(fam, pfx, pos, sv, slen, snh);
    slot_state[s]  = S_PROBE;
    slot_sent[s]   = cyc + 1;
    slot_timed[s]  = timed;
    slot_exact[s]  = exact;
    credit_expect += $countones(pos);
    probes_expect += slot_expect[s].probes;
    misses_expect += slot_expect[s].probes - slot_expect[s].probe_hit;
    if (s % 2 == 0) begin
      bf_prb0_valid = 1'b1;
      bf_prb0_slot = 7'(s);
      bf_prb0_family = fam;
      bf_prb0_prefix = pfx;
      bf_prb0_pos = pos;
      bf_prb0_short_valid = sv;
      bf_prb0_short_len = 5'(slen);
      bf_prb0_short_nh = snh;
    end else begin
      bf_prb1_valid = 1'b1;
      bf_prb1_slot = 7'(s);
      bf_prb1_family = fam;
      bf_prb1_prefix = pfx;
      bf_prb1_pos = pos;
      bf_prb1_short_valid = sv;
      bf_prb1_short_len = 5'(slen);
      bf_prb1_short_nh = snh;
    end
    sent++;
    if (!hold) begin
      @(negedge clk);
      bf_prb0_valid = 1'b0;
      bf_prb1_valid = 1'b0;
    end
  endtask

  // a slot the filter stage answers itself, never seen by the probe unit
  task automatic skip_slot();
    while (alloc_seq - rel_seq >= SLOTS) @(negedge clk);
    slot_state[alloc_seq%SLOTS] = S_DONE;
    alloc_seq++;
    bypassed++;
  endtask

  // random lookup: mostly under a loaded base, true lengths plus false positives
  task automatic random_lookup(bit hold = 0);
    bit fam = 1'($urandom_range(1));
    int maxl = fam ? 64 : 32;
    bit [63:0] pfx;
    bit [47:0] pos = '0;
    if ($urandom_range(4) != 0) begin
      int cut = $urandom_range(17, maxl);
      pfx = bases[fam][$urandom_range(bases[fam].size()-1)];
      pfx = (pfx & keep_bits(cut)) | (rand_addr(fam) & ~keep_bits(cut));
    end else begin
      pfx = rand_addr(fam);
    end
    for (int t = 0; t < maxl - 16; t++) begin
      if (route_nh.exists(make_key(fam, 17 + t, pfx))) pos[t] = 1'b1;
      else if ($urandom_range(11) == 0) pos[t] = 1'b1;
    end
    if (pos == '0) pos[$urandom_range(maxl-17)] = 1'b1;
    send_lookup(fam, pfx, pos, 0, -1, hold);
  endtask

  task automatic drain();
    int t0 = cyc;
    while (rel_seq != alloc_seq) begin
      @(negedge clk);
      if (cyc - t0 > 20000) $fatal(1, "lookups did not drain: %0d in flight", alloc_seq - rel_seq);
    end
    repeat (8) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // engine port

  int eng_ops = 0;
  int eng_reads = 0;
  int eng_moves = 0;
  int eng_waited = 0;
  int eng_max_lat = 0;
  bit eng_done_seen = 0;

  task automatic eng_access(bit write, int b, int a, int w, bit [87:0] wdata,
                            output bit [351:0] rdata, output bit [3:0] rerr);
    int t0;
    upd_prb_req = 1'b1;
    upd_prb_write = write;
    upd_prb_bank = 3'(b);
    upd_prb_bucket = AW'(a);
    upd_prb_way = 2'(w);
    upd_prb_wdata = wdata;
    @(posedge clk);
    t0 = cyc;
    while (!prb_upd_done) @(posedge clk);
    rdata = prb_upd_rdata;
    rerr  = prb_upd_rerr;
    if (cyc - t0 > eng_max_lat) eng_max_lat = cyc - t0;
    if (cyc - t0 > ENG_LAT_MAX) fail($sformatf("engine access took %0d cycles", cyc - t0));
    if (cyc - t0 > HOLD_WAIT) eng_waited++;
    eng_ops++;
    @(negedge clk);
    upd_prb_req   = 1'b0;
    upd_prb_write = 1'b0;
  endtask

  task automatic eng_read(int b, int a);
    bit [351:0] rdata;
    bit [  3:0] rerr;
    eng_access(0, b, a, 0, '0, rdata, rerr);
    for (int w = 0; w < WAYS; w++) begin
      int n = $countones(flips[b][w][a]);
      if (rerr[w] != (n == 2))
        fail($sformatf(
             "engine read %0d/%0d way %0d: rerr %0b with %0d flipped bits", b, a, w, rerr[w], n));
      if (n < 2 && rdata[w*88+:88] != shadow[b][w][a][87:0]) begin
        fail($sformatf(
             "engine read %0d/%0d way %0d: %h, expected %h",
             b,
             a,
             w,
             rdata[w*88+:88],
             shadow[b][w][a][87:0]
             ));
      end
    end
    eng_reads++;
  endtask

  task automatic eng_write(int b, int a, int w, bit [87:0] d);
    bit   [351:0] rdata;
    bit   [  3:0] rerr;
    logic [ 95:0] prior [WAYS];
    for (int i = 0; i < WAYS; i++) prior[i] = ram_get(b, i, a);
    eng_access(1, b, a, w, d, rdata, rerr);
    shadow[b][w][a] = entry_word(d);
    for (int i = 0; i < WAYS; i++) begin
      logic [95:0] now = ram_get(b, i, a);
      if (i == w && now !== entry_word(d))
        fail($sformatf(
             "engine write %0d/%0d way %0d: RAM holds %h, expected %h", b, a, w, now, entry_word(d)
             ));
      if (i != w && now !== prior[i])
        fail($sformatf("engine write %0d/%0d way %0d changed way %0d", b, a, w, i));
    end
  endtask

  // move a route to a free way of its other bucket, copy first, as the
  // relocation does
  task automatic eng_move();
    bit [71:0] key;
    int b, w, a, ba, ka, bb, kb, ob, oa, ow;
    for (int tries = 0; tries < 50; tries++) begin
      key = route_keys[$urandom_range(route_keys.size()-1)];
      if (route_loc1[key] >= 0) continue;
      loc_split(route_loc0[key], b, w, a);
      if (flips[b][w][a] != '0) continue;
      buckets(key, ba, ka, bb, kb);
      if (b == ba && a == ka) begin
        ob = bb;
        oa = kb;
      end else begin
        ob = ba;
        oa = ka;
      end
      ow = free_way(ob, oa);
      if (ow < 0) continue;
      eng_write(ob, oa, ow, shadow[b][w][a][87:0]);
      route_loc1[key] = loc_of(ob, ow, oa);
      eng_write(b, a, w, '0);
      route_loc0[key] = route_loc1[key];
      route_loc1[key] = -1;
      eng_moves++;
      return;
    end
  endtask

  // ---------------------------------------------------------------------------
  // error records

  int err_records = 0;
  int err_engine = 0;
  int err_corr = 0;
  int err_unc = 0;
  int err_drops_corr = 0;
  int err_drops_unc = 0;

  always @(posedge clk) begin
    if (rst_n && (prb_err_drop_corr != 0 || prb_err_drop_uncorr != 0)) begin
      err_drops_corr += prb_err_drop_corr;
      err_drops_unc += prb_err_drop_uncorr;
      if (!prb_err_valid) fail($sformatf("unlogged errors without a logged record"));
    end
    if (rst_n && prb_err_valid) begin
      automatic int b = prb_err_rec[34:32];
      automatic int a = prb_err_rec[48:35];
      automatic int w = prb_err_rec[50:49];
      automatic int n = (a < DEPTH) ? $countones(flips[b][w][a]) : 0;
      automatic bit [3:0] kind = prb_err_rec[23:20];
      automatic bit [3:0] agent = prb_err_rec[27:24];
      err_records++;
      if (n == 0)
        fail($sformatf("error record for clean entry bank %0d bucket %0d way %0d", b, a, w));
      else begin
        automatic bit [7:0] syn = syndrome_of(shadow[b][w][a] ^ flips[b][w][a]);
        if (kind != ((n == 2) ? 4'd2 : 4'd1))
          fail($sformatf("error record kind %0d for %0d flipped bits", kind, n));
        if (prb_err_rec[7:0] != syn)
          fail($sformatf("error record syndrome %h, expected %h", prb_err_rec[7:0], syn));
      end
      if (prb_err_rec[19:16] != 4'd3)
        fail($sformatf("error record names RAM %0d", prb_err_rec[19:16]));
      if (agent > 1) fail($sformatf("error record agent %0d", agent));
      if (prb_err_rec[15:8] != 0 || prb_err_rec[31:28] != 0 || prb_err_rec[63:51] != 0)
        fail($sformatf("error record reserved bits set: %h", prb_err_rec));
      if (agent == 1) err_engine++;
      if (kind == 4'd1) err_corr++;
      if (kind == 4'd2) err_unc++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && prb_upd_done && !upd_prb_req) fail($sformatf("engine done without a request"));
    if (rst_n && prb_upd_init_done && !upd_prb_init_req)
      fail($sformatf("init done without a request"));
  end

  // ---------------------------------------------------------------------------
  // cycle-exact latencies, one lookup at a time on an idle unit

  localparam int LAT_FIRST = 4;
  localparam int LAT_FURTHER = 3;
  localparam int LAT_FALLBACK = 1;

  int exact_cases = 0;

  // a route with a single copy and no route at the two lengths above it
  function automatic bit pick_timed_route(output bit [71:0] key);
    foreach (route_keys[i]) begin
      automatic bit [71:0] k = route_keys[i];
      automatic bit fam = k[71];
      automatic int len = k[70:64];
      automatic int maxl = fam ? 64 : 32;
      if (len < 17 || len + 2 > maxl || route_loc1[k] >= 0) continue;
      if (route_nh.exists(make_key(fam, len + 1, k[63:0]))) continue;
      if (route_nh.exists(make_key(fam, len + 2, k[63:0]))) continue;
      key = k;
      return 1;
    end
    return 0;
  endfunction

  task automatic exact_lookup(string what, bit [71:0] key, int above, int expect_lat);
    bit fam = key[71];
    int len = key[70:64];
    bit [47:0] pos = '0;
    for (int i = 0; i <= above; i++) pos[len-17+i] = 1'b1;
    drain();
    send_lookup(fam, key[63:0], pos, 0, expect_lat);
    drain();
    exact_cases++;
    $display("exact latency: %s, %0d cycles expected", what, expect_lat);
  endtask

  task automatic repair(int b, int w, int a);
    flips[b][w][a] = '0;
    ram_put(b, w, a, shadow[b][w][a]);
  endtask

  task automatic exact_phase();
    bit [71:0] key;
    int b, w, a, ow;
    if (!pick_timed_route(key)) begin
      fail("no route suits the latency cases");
      return;
    end
    loc_split(route_loc0[key], b, w, a);

    // clean table: one, two and three probes, and a lookup that misses
    exact_lookup("hit on the first probe", key, 0, LAT_FIRST);
    exact_lookup("hit on the second probe", key, 1, LAT_FIRST + LAT_FURTHER);
    exact_lookup("hit on the third probe", key, 2, LAT_FIRST + 2 * LAT_FURTHER);
    begin
      bit [71:0] longer = make_key(key[71], key[70:64] + 1, key[63:0]);
      exact_lookup("single probe that misses", longer, 0, LAT_FIRST);
    end

    // nonzero syndromes: the decision falls back to the corrected entries
    inject(b, w, a, 1);
    exact_lookup("hit on an entry with one flipped bit", key, 0, LAT_FIRST + LAT_FALLBACK);
    exact_lookup("hit on the second probe, flipped bit", key, 1,
                 LAT_FIRST + LAT_FURTHER + LAT_FALLBACK);
    repair(b, w, a);
    ow = (w + 1) % WAYS;
    inject(b, ow, a, 2);
    exact_lookup("clean hit beside an uncorrectable entry", key, 0, LAT_FIRST + LAT_FALLBACK);
    repair(b, ow, a);
    inject(b, w, a, 2);
    exact_lookup("uncorrectable route entry, error result", key, 0, LAT_FIRST + LAT_FALLBACK);
    repair(b, w, a);
  endtask

  // ---------------------------------------------------------------------------
  // several errors in one cycle: one is logged, and every one is counted at
  // its kind, logged or not

  int several_cases = 0;

  task automatic expect_counted(string what, int records0, int corr0, int unc0, int drop_corr0,
                                int drop_unc0, int want_corr, int want_unc);
    int records = err_records - records0;
    int corr = err_corr - corr0 + err_drops_corr - drop_corr0;
    int unc = err_unc - unc0 + err_drops_unc - drop_unc0;
    several_cases++;
    $display("%s: %0d record, %0d corrected and %0d uncorrectable counted", what, records, corr,
             unc);
    if (records != 1) fail($sformatf("%s: %0d records, want 1", what, records));
    if (corr != want_corr || unc != want_unc)
      fail($sformatf("%s: %0d corrected and %0d uncorrectable counted, want %0d and %0d", what,
                     corr, unc, want_corr, want_unc));
  endtask

  task automatic several_errors_phase();
    int b, a;
    int ba, ka, bb, kb;
    int t;
    bit [63:0] pfx;
    bit [71:0] key;
    int records0, corr0, unc0, drop_corr0, drop_unc0;
    drain();

    // engine read of a bucket with four bad ways, one of them uncorrectable
    b = $urandom_range(BANKS - 1);
    a = $urandom_range(DEPTH - 1);
    for (int w = 0; w < WAYS; w++) inject(b, w, a, (w == 2) ? 2 : 1);
    {records0, corr0, unc0, drop_corr0, drop_unc0} =
        {err_records, err_corr, err_unc, err_drops_corr, err_drops_unc};
    eng_read(b, a);
    repeat (4) @(negedge clk);
    expect_counted("engine read of four bad ways", records0, corr0, unc0, drop_corr0, drop_unc0, 3,
                   1);
    for (int w = 0; w < WAYS; w++) repair(b, w, a);

    // one probe over two buckets with all eight entries bad
    do begin
      pfx = rand_addr(1);
      t = $urandom_range(47);
      key = make_key(1, 17 + t, pfx);
      buckets(key, ba, ka, bb, kb);
    end while (ba == bb && ka == kb);
    for (int w = 0; w < WAYS; w++) begin
      inject(ba, w, ka, 1);
      inject(bb, w, kb, (w < 2) ? 2 : 1);
    end
    {records0, corr0, unc0, drop_corr0, drop_unc0} =
        {err_records, err_corr, err_unc, err_drops_corr, err_drops_unc};
    send_lookup(1, pfx, 48'd1 << t);
    drain();
    expect_counted("probe of eight bad entries", records0, corr0, unc0, drop_corr0, drop_unc0, 6,
                   2);
    for (int w = 0; w < WAYS; w++) begin
      repair(ba, w, ka);
      repair(bb, w, kb);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Oldest lookup under contention. With every key on banks 0 and 1 the two
  // lanes take turns at the banks, and a lane keeps its loop full with the
  // retries of three lookups. The oldest lookup in the unit must still be
  // granted within a few cycles of the last grant, or of becoming the oldest.

  localparam int OLDEST_GAP_MAX = 24;
  localparam int CROWD_LOOKUPS = 256;
  // lookups of 48 probes that the probe-work pool of 512 lets in at once
  localparam int CROWD_IN_FLIGHT = 10;

  bit oldest_watch = 0;
  int oldest_slot = -1;
  int unsigned oldest_since = 0;
  int oldest_gap = 0;
  int oldest_late = 0;

  always @(negedge clk) begin
    if (rst_n && oldest_watch) begin
      automatic int found = -1;
      for (int unsigned q = rel_seq; q != alloc_seq; q++) begin
        if (slot_state[q%SLOTS] == S_PROBE) begin
          found = q % SLOTS;
          break;
        end
      end
      if (found != oldest_slot) begin
        oldest_slot  = found;
        oldest_since = cyc;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && oldest_watch && oldest_slot >= 0) begin
      automatic bit granted =
          (u_prb.prb_l0_req && u_prb.prb_l0_gnt && u_prb.prb_l0_slot == 7'(oldest_slot)) ||
          (u_prb.prb_l1_req && u_prb.prb_l1_gnt && u_prb.prb_l1_slot == 7'(oldest_slot));
      automatic int gap = cyc - oldest_since;
      if (gap > oldest_gap) oldest_gap = gap;
      if (gap == OLDEST_GAP_MAX + 1) begin
        oldest_late++;
        fail($sformatf("oldest lookup, slot %0d, not granted for %0d cycles", oldest_slot, gap));
      end
      if (granted) oldest_since = cyc;
    end
  end

  task automatic crowd_phase();
    bit [63:0] x = rand_addr(1);
    bit [86:0] saved[72] = seed_row;
    drain();
    foreach (seed_row[i]) seed_row[i] = '0;
    csr_seed = '0;
    oldest_watch = 1;
    for (int i = 0; i < CROWD_LOOKUPS; i++) begin
      bit [63:0] pfx;
      while (alloc_seq - rel_seq >= CROWD_IN_FLIGHT) @(negedge clk);
      pfx = (x & keep_bits(21)) | (rand_addr(1) & ~keep_bits(21));
      send_lookup(1, pfx, {48{1'b1}});
    end
    drain();
    oldest_watch = 0;
    seed_row = saved;
    for (int i = 0; i < 72; i++) csr_seed[i*87+:87] = seed_row[i];
    $display("oldest lookup under contention: longest wait for a grant %0d cycles, %0d over %0d",
             oldest_gap, oldest_late, OLDEST_GAP_MAX);
  endtask

  // ---------------------------------------------------------------------------
  // Older lookup behind younger ones. Lookup X of lane 0 is the oldest in the
  // unit, and every one of its probes reads a flipped bit, so it goes round
  // through the fall-back and the pick. Lane 1 keeps three lookups older than
  // the rest of lane 0 at the banks, so lane 0's younger lookups never win
  // the banks. With six of them they fill the request, spare, key and P2,
  // with one only the request. X must still be granted within a few cycles
  // of coming back, and a request that X displaces must keep its probe in
  // the spare.

  localparam int BEHIND_GAP_MAX = 12;
  // probe record layout of the lane, for the spare's slot
  localparam int REC_SLOT = 169 + 2 * AW;

  bit behind_watch = 0;
  int behind_slot = -1;
  int unsigned behind_last = 0;
  int behind_gap = 0;
  int behind_grants = 0;
  int displaced = 0;
  bit req_wait_q = 0;
  bit [6:0] req_slot_q = '0;

  always @(posedge clk) begin
    if (rst_n && behind_watch && behind_slot >= 0) begin
      automatic bit req = u_prb.prb_l0_req;
      automatic bit [6:0] slot = u_prb.prb_l0_slot;

      // wait of X between grants
      if (req && u_prb.prb_l0_gnt && slot == 7'(behind_slot)) begin
        if (behind_grants > 0 && cyc - behind_last > behind_gap) behind_gap = cyc - behind_last;
        behind_grants++;
        behind_last = cyc;
      end else if (behind_grants > 0 && slot_state[behind_slot] == S_PROBE &&
                   cyc - behind_last == BEHIND_GAP_MAX + 1) begin
        fail($sformatf("lookup %0d behind younger ones not granted for %0d cycles", behind_slot,
                       BEHIND_GAP_MAX + 1));
      end

      // a request that left without a grant waits in the spare, still in flight
      if (req_wait_q && (!req || slot != req_slot_q)) begin
        displaced++;
        if (!u_prb.u_lane0.prb_spare_v_q ||
            u_prb.u_lane0.prb_spare_q[REC_SLOT+:7] != req_slot_q ||
            !u_prb.u_lane0.prb_inflight_q[req_slot_q[6:1]])
          fail($sformatf("displaced request of slot %0d is not in the spare", req_slot_q));
      end
      req_wait_q = req && !u_prb.prb_l0_gnt;
      req_slot_q = slot;
    end else begin
      req_wait_q = 0;
    end
  end

  task automatic behind_phase(int younger);
    bit [86:0] saved[72] = seed_row;
    bit [63:0] pfx;
    drain();
    displaced = 0;

    // bucket 0 of banks 0 and 1 for every key, bucket 1 for prefix bit 63
    foreach (seed_row[i]) seed_row[i] = '0;
    seed_row[63][56] = 1'b1;
    seed_row[63][73] = 1'b1;
    for (int i = 0; i < 72; i++) csr_seed[i*87+:87] = seed_row[i];
    flips[0][0][1] = 96'd1 << $urandom_range(95);
    ram_put(0, 0, 1, shadow[0][0][1] ^ flips[0][0][1]);

    // X, then three of lane 1, then the younger ones of lane 0
    if (alloc_seq % 2 == 1) skip_slot();
    behind_slot = alloc_seq % SLOTS;
    behind_grants = 0;
    behind_gap = 0;
    behind_watch = 1;
    pfx = rand_addr(1);
    pfx[63] = 1'b1;
    send_lookup(1, pfx, {48{1'b1}});
    for (int i = 0; i < 3; i++) begin
      pfx = rand_addr(1);
      pfx[63] = 1'b0;
      send_lookup(1, pfx, {48{1'b1}});
      if (i < 2) skip_slot();
    end
    for (int i = 0; i < younger; i++) begin
      pfx = rand_addr(1);
      pfx[63] = 1'b0;
      send_lookup(1, pfx, {48{1'b1}});
      if (i < younger - 1) skip_slot();
    end
    drain();
    behind_watch = 0;

    flips[0][0][1] = '0;
    ram_put(0, 0, 1, shadow[0][0][1]);
    seed_row = saved;
    for (int i = 0; i < 72; i++) csr_seed[i*87+:87] = seed_row[i];
    $display(
        "older lookup behind %0d younger: %0d grants, longest gap %0d cycles, %0d displaced",
        younger, behind_grants, behind_gap, displaced);
    if (behind_grants != 48) fail($sformatf("lookup %0d had %0d grants", behind_slot, behind_grants));
    if (displaced == 0) fail("no request was displaced by the older lookup");
  endtask

  // ---------------------------------------------------------------------------
  // phases

  bit traffic_on = 0;
  int traffic_rate = 1;

  task automatic traffic(int n);
    for (int i = 0; i < n; i++) begin
      while ($urandom_range(traffic_rate) != 0) @(negedge clk);
      if ($urandom_range(9) == 0) skip_slot();
      else if (alloc_seq % 2 == 0 && alloc_seq - rel_seq < SLOTS - 1 && $urandom_range(3) == 0) begin
        // two lookups in one cycle, one on each port
        random_lookup(1);
        random_lookup();
        i++;
      end else random_lookup();
    end
  endtask

  task automatic engine_traffic(ref bit stop);
    while (!stop) begin
      repeat ($urandom_range(30)) @(negedge clk);
      if ($urandom_range(2) == 0) begin
        eng_move();
      end else if ($urandom_range(3) == 0 && flip_locs.size() > 0) begin
        int b, w, a;
        loc_split(flip_locs[$urandom_range(flip_locs.size()-1)], b, w, a);
        eng_read(b, a);
      end else begin
        eng_read($urandom_range(BANKS - 1), $urandom_range(DEPTH - 1));
      end
    end
  endtask

  // lookups whose every positive length uses the target bank
  task automatic bank_storm(int target, int n);
    for (int i = 0; i < n; i++) begin
      bit [63:0] pfx;
      bit [47:0] pos;
      do begin
        pfx = rand_addr(1);
        pos = '0;
        for (int t = 0; t < 48; t++) begin
          int ba, ka, bb, kb;
          buckets(make_key(1, 17 + t, pfx), ba, ka, bb, kb);
          if (ba == target || bb == target) pos[t] = 1'b1;
        end
      end while (pos == '0);
      send_lookup(1, pfx, pos);
    end
  endtask

  initial begin
    int t0;
    bit stop;
    int storm_waited;
    if ($value$plusargs("seed=%d", t0)) void'($urandom(t0));
    foreach (seed_row[i]) seed_row[i] = 87'({$urandom, $urandom, $urandom});
    for (int i = 0; i < 72; i++) csr_seed[i*87+:87] = seed_row[i];

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // initialisation
    upd_prb_init_req = 1'b1;
    @(posedge clk);
    t0 = cyc;
    while (!prb_upd_init_done) @(posedge clk);
    $display("init took %0d cycles for %0d buckets", cyc - t0, DEPTH);
    if (cyc - t0 < DEPTH || cyc - t0 > DEPTH + 3) fail($sformatf("init took %0d cycles", cyc - t0));
    @(negedge clk);
    upd_prb_init_req = 1'b0;
    for (int b = 0; b < BANKS; b++)
    for (int w = 0; w < WAYS; w++)
    for (int a = 0; a < DEPTH; a++)
    if (ram_get(b, w, a) !== '0) fail($sformatf("entry %0d/%0d/%0d not empty after init", b, w, a));

    // an empty table, so every probe misses
    crowd_phase();
    behind_phase(6);
    behind_phase(1);

    // table with corrupted entries
    build_table((DEPTH < 64) ? DEPTH * 2 : 128, (DEPTH < 64) ? DEPTH * 3 : 192, 16);
    $display(
        "table: %0d routes placed (%0d in bucket B, %0d with two copies), %0d refused, %0d decoys",
        routes_placed, routes_in_b, routes_dup, routes_full, decoys);
    // half of them in entries that hold routes
    for (int i = 0; i < 16; i++) begin
      automatic int b = $urandom_range(BANKS - 1);
      automatic int w = $urandom_range(WAYS - 1);
      automatic int a = $urandom_range(DEPTH - 1);
      if (i % 2 == 0)
        loc_split(route_loc0[route_keys[$urandom_range(route_keys.size()-1)]], b, w, a);
      if (flips[b][w][a] == '0) inject(b, w, a, (i % 3 == 0) ? 2 : 1);
    end
    $display("flipped: %0d single, %0d double", flips_single, flips_double);

    // random lookups at full rate and at half rate, engine reads and moves
    stop = 0;
    fork
      begin
        traffic_rate = 0;
        traffic(3000);
        traffic_rate = 1;
        traffic(1000);
        drain();
        stop = 1;
      end
      engine_traffic(stop);
    join
    $display(
        "random phase: %0d lookups, %0d skipped slots, %0d engine reads, %0d moves, engine wait max %0d",
        sent, bypassed, eng_reads, eng_moves, eng_max_lat);

    // every probe needs one bank while the engine reads it
    storm_waited = eng_waited;
    stop = 0;
    fork
      begin
        bank_storm(3, 400);
        drain();
        stop = 1;
      end
      begin
        repeat (40) @(negedge clk);
        while (!stop) eng_read(3, $urandom_range(DEPTH - 1));
      end
    join
    storm_waited = eng_waited - storm_waited;
    $display("bank storm: %0d engine accesses went ahead of the probes, engine wait max %0d",
             storm_waited, eng_max_lat);
    if (storm_waited == 0)
      fail($sformatf("no engine access waited for the hold limit under the bank storm"));

    // one lookup positive at every length, alone, on a repaired table
    drain();
    for (int b = 0; b < BANKS; b++)
    for (int w = 0; w < WAYS; w++)
    for (int a = 0; a < DEPTH; a++)
    if (flips[b][w][a] != '0) begin
      flips[b][w][a] = '0;
      ram_put(b, w, a, shadow[b][w][a]);
    end
    send_lookup(1, rand_addr(1), 48'd1 << $urandom_range(47), 1);
    drain();
    $display("lookup with one probe: %0d cycles", timed_latency);
    if (timed_latency < 0 || timed_latency > ONE_PROBE_LAT_MAX)
      fail($sformatf("one-probe lookup took %0d cycles", timed_latency));
    timed_latency = -1;
    send_lookup(1, rand_addr(1), {48{1'b1}}, 1);
    drain();
    $display("lookup positive at all 48 lengths: %0d cycles", timed_latency);
    if (timed_latency < 0 || timed_latency > ALL48_LAT_MAX)
      fail($sformatf("all-length lookup took %0d cycles", timed_latency));

    exact_phase();
    $display("exact latency cases: %0d lookups checked", exact_checked);
    if (exact_checked != exact_cases) fail("an exact latency case gave no result");

    several_errors_phase();
    if (several_cases != 2) fail("a case of several errors in one cycle did not run");

    repeat (10) @(negedge clk);
    $display("results: %0d (match %0d, default %0d, error %0d), longest lookup %0d cycles",
             results, res_kind_count[KIND_MATCH], res_kind_count[KIND_DEFAULT],
             res_kind_count[KIND_ERROR], max_latency);
    $display("credits: %0d returned, %0d expected; probes %0d/%0d; misses %0d/%0d", credit_seen,
             credit_expect, probes_seen, probes_expect, misses_seen, misses_expect);
    $display(
        "error records: %0d (%0d corrected, %0d uncorrectable, %0d engine), unlogged %0d corrected and %0d uncorrectable",
        err_records, err_corr, err_unc, err_engine, err_drops_corr, err_drops_unc);
    if (results != sent) fail($sformatf("%0d lookups sent, %0d results", sent, results));
    if (credit_seen != credit_expect) fail($sformatf("credit mismatch"));
    if (probes_seen != probes_expect) fail($sformatf("probe count mismatch"));
    if (misses_seen != misses_expect) fail($sformatf("miss count mismatch"));
    if (res_kind_count[KIND_ERROR] == 0 || res_kind_count[KIND_DEFAULT] == 0)
      fail($sformatf("a result kind was never seen"));
    if (err_corr == 0 || err_unc == 0 || err_engine == 0)
      fail($sformatf("an error record kind was never seen"));
    if (routes_dup == 0 || routes_in_b == 0 || eng_moves == 0)
      fail($sformatf("table or engine coverage missing"));
    $display("cycles with a lookup on both ports: %0d", both_ports);
    if (both_ports == 0) fail("no cycle had a lookup on both ports");
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("PASS");
    $finish;
  end

endmodule

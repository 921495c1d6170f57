// latency bound over drawn seed matrices, pools, limits and traffic mixes

typedef enum int {
  MATRIX_RANDOM,
  MATRIX_BANK_PAIR,
  MATRIX_FLAT_FILTER,
  MATRIX_WORST
} matrix_kind_e;

typedef enum int {
  MIX_BURST21,
  MIX_BURST16,
  MIX_STREAM,
  MIX_FAMILIES
} mix_phase_e;

string matrix_names[4] = '{"random", "pair", "flat", "worst"};
string matrix_text[4] = '{
    "random",
    "every key on hash-table banks 0/1",
    "filter word and bits set by the /16 only, banks of /17 to /21 collapsed",
    "banks 0/1, filter word and bits the same for every length under a /16, banks of /17 to /21 collapsed"
};
string phase_text[4] = '{"/21 burst", "/16 burst", "one-address stream", "mixed families"};

// Two hot regions per family. Each is a /21 with prefix bits 17 to 20 set,
// the pattern under which the flat matrices put /17 to /21 in one filter bank.
bit [63:0] mix_chain[2][2];

typedef struct {
  bit family;
  int length;
  bit [63:0] prefix;
} mix_route_t;

mix_route_t mix_routes[$];
bit mix_route_seen[bit [71:0]];

// every lookup of the measured phases, by tag
bit mix_watch = 0;
int mix_phase = 0;
int mix_phase_worst[$];
longint mix_accepted[65536];
bit mix_family[65536];
bit [63:0] mix_key[65536];
int mix_phase_of[65536];
int mix_worst = 0;
bit [15:0] mix_worst_tag;
int mix_over = 0;
int mix_inflight_max = 0;
longint mix_answered = 0;
longint mix_ready_low = 0;

always @(posedge clk) begin
  if (mix_watch && rst_n) begin
    if (s_lkp_tvalid && s_lkp_tready) begin
      automatic bit [15:0] tag = s_lkp_tdata[143:128];
      mix_accepted[tag] = cycle;
      mix_family[tag] = s_lkp_tdata[144];
      mix_key[tag] = address_key(s_lkp_tdata[144], s_lkp_tdata[127:0]);
      mix_phase_of[tag] = mix_phase;
    end
    if (m_rsp_tvalid && !m_rsp_tready) mix_ready_low++;
    if (m_rsp_tvalid && m_rsp_tready) begin
      automatic bit [15:0] tag = m_rsp_tdata[15:0];
      automatic int latency = int'(cycle - mix_accepted[tag]);
      automatic int phase = mix_phase_of[tag];
      mix_answered++;
      if (latency > mix_phase_worst[phase]) mix_phase_worst[phase] = latency;
      if (latency > mix_worst) begin
        mix_worst = latency;
        mix_worst_tag = tag;
      end
      if (latency > LATENCY_BOUND) begin
        mix_over++;
        tb_fail($sformatf("bound mix: tag %04h IPv%0d key %016h (phase %0d) accepted at cycle %0d, answered %0d cycles later",
                          tag, mix_family[tag] ? 6 : 4, mix_key[tag], phase, mix_accepted[tag], latency));
      end
    end
    if (sb.inflight.size() > mix_inflight_max) mix_inflight_max = sb.inflight.size();
  end
end

// filter bank offset of a length, the fixed bits 4:0 of the length rows
function automatic bit [4:0] length_bank(int length);
  bit [6:0] bits = 7'(length);
  return bits[4:0] ^ (bits[5] ? 5'd16 : 5'd0) ^ (bits[6] ? 5'd5 : 5'd0);
endfunction

function automatic void draw_matrix(input int kind, output bit [86:0] rows[72]);
  bit pair = kind == MATRIX_BANK_PAIR || kind == MATRIX_WORST;
  bit flat = kind == MATRIX_FLAT_FILTER || kind == MATRIX_WORST;
  for (int row = 0; row < 72; row++) begin
    bit [86:0] value = 87'({$urandom, $urandom, $urandom});

    // Bank A is always 0. Offset bit 0 stays random, because an offset of
    // 0 is read as 1, so bank B is 1 either way.
    if (pair) begin
      value[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W] = '0;
      value[JL_H_HT_OFFSET_LSB+1+:JL_HT_BANK_W-1] = '0;
    end

    // filter word and bit positions blind to prefix bits 16 to 63
    if (flat && row < 48) value[JL_H_HT_BANK_A_LSB-1:JL_H_BF_WORD_LSB] = '0;
    if (kind == MATRIX_WORST && row >= 64 && row <= 70) value[JL_H_HT_BANK_A_LSB-1:JL_H_BF_WORD_LSB] = '0;
    rows[row] = value;
  end

  // Length L keeps prefix bit L-1 (row 64-L), whose bank bits are
  // programmed, so they can cancel the change of length_bank from L-1 to L.
  if (flat)
    for (int length = 18; length <= 21; length++)
      rows[64-length][JL_BF_BANK_W-1:0] = length_bank(length) ^ length_bank(length - 1);
endfunction

task automatic seed_program(input bit [86:0] rows[72]);
  bit [31:0] word0, word1, word2;
  int mismatches = 0;
  for (int row = 0; row < 72; row++) begin
    csr_write(R_SEED_ROW, row);
    csr_write(R_SEED_DATA0, rows[row][31:0]);
    csr_write(R_SEED_DATA1, rows[row][63:32]);
    csr_write(R_SEED_DATA2, 32'(rows[row][86:64]));
    jl_tb_fmt_pkg::seed_set_row(row, rows[row]);
  end

  // read back as used, fixed bank bits included
  for (int row = 0; row < 72; row++) begin
    csr_write(R_SEED_ROW, row);
    csr_read(R_SEED_DATA0, word0);
    csr_read(R_SEED_DATA1, word1);
    csr_read(R_SEED_DATA2, word2);
    if ({word2[22:0], word1, word0} !== jl_tb_fmt_pkg::seed_row[row]) begin
      mismatches++;
      tb_fail($sformatf("seed row %0d reads %h after programming, expected %h", row, {word2[22:0], word1, word0},
                        jl_tb_fmt_pkg::seed_row[row]));
    end
  end
  if (mismatches == 0) $display("bound mix: 72 seed rows programmed and read back");
endtask

// the drawn matrix does what its kind says
function automatic void matrix_check(input int kind);
  for (int family = 0; family < 2; family++)
    for (int region = 0; region < 2; region++) begin
      bit [63:0] chain = mix_chain[family][region];
      int bank17 = jl_tb_fmt_pkg::bf_bank(jl_tb_fmt_pkg::route_hash(family[0], 17, chain));
      for (int length = 17; length <= jl_tb_fmt_pkg::max_length(family[0]); length++) begin
        jl_tb_fmt_pkg::hash_t hash = jl_tb_fmt_pkg::route_hash(family[0], length, chain);
        if ((kind == MATRIX_BANK_PAIR || kind == MATRIX_WORST) &&
            (jl_tb_fmt_pkg::ht_bank_a(hash) != 0 || jl_tb_fmt_pkg::ht_bank_b(hash) != 1))
          tb_fail($sformatf("bound mix: /%0d of %016h on banks %0d/%0d", length, chain, jl_tb_fmt_pkg::ht_bank_a(hash),
                            jl_tb_fmt_pkg::ht_bank_b(hash)));
        if ((kind == MATRIX_FLAT_FILTER || kind == MATRIX_WORST) && length <= 21 &&
            jl_tb_fmt_pkg::bf_bank(hash) != bank17)
          tb_fail($sformatf("bound mix: /%0d of %016h in filter bank %0d, /17 in %0d", length, chain,
                            jl_tb_fmt_pkg::bf_bank(hash), bank17));
      end
    end
endfunction

function automatic bit [63:0] family_key(bit family, bit [63:0] key);
  if (!family) key[31:0] = 32'd0;
  return key;
endfunction

// a key that shares the first `length` bits of `key`, the rest random
function automatic bit [63:0] key_under(bit family, bit [63:0] key, int length);
  bit [63:0] mask = jl_tb_fmt_pkg::prefix_mask(length);
  return family_key(family, (key & mask) | (random_bits64() & ~mask));
endfunction

// a key that follows `key` for length-1 bits and leaves it at bit length-1
function automatic bit [63:0] key_leaving(bit family, bit [63:0] key, int length);
  bit [63:0] branch = key ^ (64'd1 << (64 - length));
  return key_under(family, branch, length);
endfunction

function automatic void mix_regions();
  for (int family = 0; family < 2; family++)
    for (int region = 0; region < 2; region++) begin
      bit [63:0] key;
      do key = random_bits64(); while (region == 1 && key[63:48] == mix_chain[family][0][63:48]);
      key[46:43] = 4'hF;
      mix_chain[family][region] = family_key(family[0], key);
    end
endfunction

task automatic mix_add(input bit family, input int length, input bit [63:0] prefix);
  mix_route_t route;
  int id;
  route.family = family;
  route.length = length;
  route.prefix = family_key(family, prefix & jl_tb_fmt_pkg::prefix_mask(length));
  if (mix_route_seen.exists({family, 7'(length), route.prefix})) return;
  mix_route_seen[{family, 7'(length), route.prefix}] = 1'b1;
  mix_routes.push_back(route);
  post_cmd(OP_INSERT, family, length, route.prefix, random_next_hop(), id);
  while (cmd_q.size() + sb.pending.size() >= 8) @(posedge clk);
endtask

// Nested chains under each hot /21, branches that leave them at every depth,
// a short covering route and some routes elsewhere.
task automatic mix_route_set(input int background);
  int status;
  mix_routes.delete();
  mix_route_seen.delete();
  for (int family = 0; family < 2; family++)
    for (int region = 0; region < 2; region++) begin
      bit [63:0] chain = mix_chain[family][region];
      int chain_percent = $urandom_range(60, 100);
      int branch_percent = $urandom_range(20, 50);
      int top = jl_tb_fmt_pkg::max_length(family[0]);
      for (int length = 17; length <= top; length++) begin
        if (int'($urandom_range(99)) < chain_percent) mix_add(family[0], length, chain);
        if (int'($urandom_range(99)) < branch_percent)
          mix_add(family[0], $urandom_range(length, top), key_leaving(family[0], chain, length));
      end
      if ($urandom_range(1)) mix_add(family[0], $urandom_range(1, 16), chain);
    end
  for (int i = 0; i < background; i++) begin
    jl_route route = gen.next(model);
    mix_add(route.family, route.length, route.prefix);
  end
  wait_cmds();
endtask

// Every route sits in one of the buckets that the testbench computes from
// the programmed matrix.
task automatic mix_placement_check();
  int missing = 0;
  int bank_count[8] = '{default: 0};
  foreach (mix_routes[i]) begin
    bit found;
    int bank, way, bucket;
    u_backdoor.ht_locate(mix_routes[i].family, mix_routes[i].length, mix_routes[i].prefix, found, bank, way, bucket);
    if (!found) begin
      missing++;
      tb_fail($sformatf("bound mix: IPv%0d /%0d %016h not in its buckets under the programmed matrix",
                        mix_routes[i].family ? 6 : 4, mix_routes[i].length, mix_routes[i].prefix));
    end else bank_count[bank]++;
  end
  $display("bound mix: %0d routes inserted, %0d found in their buckets, per hash-table bank %p", mix_routes.size(),
           mix_routes.size() - missing, bank_count);
endtask

task automatic mix_push(input bit family, input bit [63:0] key);
  lookup_req_t req;
  req.family = family;
  req.address = key_address(family, key);
  req.id = directed_next++;
  directed_q.push_back(req);
endtask

// an address that follows a chain past /21 and leaves it, or the chain itself
function automatic bit [63:0] stream_key(bit family, int region);
  bit [63:0] chain = mix_chain[family][region];
  if ($urandom_range(3) == 0) return chain;
  return key_leaving(family, chain, $urandom_range(22, jl_tb_fmt_pkg::max_length(family)));
endfunction

function automatic bit draw_burst_family();
  return $urandom_range(2) != 0;
endfunction

task automatic mix_phase_run(input int kind, input int count, output string text);
  bit family = draw_burst_family();
  int region = $urandom_range(1);
  bit [63:0] key;
  mix_phase = mix_phase_worst.size();
  mix_phase_worst.push_back(0);
  case (kind)
    MIX_BURST21: for (int i = 0; i < count; i++) mix_push(family, key_under(family, mix_chain[family][region], 21));
    MIX_BURST16: for (int i = 0; i < count; i++) mix_push(family, key_under(family, mix_chain[family][region], 16));
    MIX_STREAM: begin
      key = stream_key(family, region);
      for (int i = 0; i < count; i++) mix_push(family, key);
    end
    default:
      for (int i = 0; i < count; i++) begin
        bit each = $urandom_range(1);
        int where = $urandom_range(1);
        case ($urandom_range(3))
          0: mix_push(each, key_under(each, mix_chain[each][where], 21));
          1: mix_push(each, key_under(each, mix_chain[each][where], 16));
          2: mix_push(each, stream_key(each, where));
          default: mix_push(each, family_key(each, random_bits64()));
        endcase
      end
  endcase
  drain();
  if (kind == MIX_FAMILIES) text = $sformatf("%s, %0d lookups", phase_text[kind], count);
  else if (kind == MIX_STREAM)
    text = $sformatf("%s, IPv%0d %016h, %0d lookups", phase_text[kind], family ? 6 : 4, key, count);
  else text = $sformatf("%s, IPv%0d region %0d, %0d lookups", phase_text[kind], family ? 6 : 4, region, count);
endtask

function automatic int draw_between(int low, int high);
  case ($urandom_range(3))
    0: return low;
    1: return high;
    default: return $urandom_range(low, high);
  endcase
endfunction

task automatic t_bound_mix();
  int kind = $urandom_range(3);
  int pool = draw_between(48, 512);
  int limit = draw_between(8, 128);
  int phase_count = $urandom_range(8, 12);
  int phases[$] = '{MIX_BURST21, MIX_BURST16, MIX_STREAM, MIX_FAMILIES};
  int background = 40;
  bit [86:0] rows[72];
  bit [31:0] stored, no_slot, no_credit, no_filter, probes;
  string name, mix = "";
  longint first;

  if ($value$plusargs("MATRIX=%s", name)) begin
    kind = -1;
    foreach (matrix_names[i]) if (matrix_names[i] == name) kind = i;
    if (kind < 0) $fatal(1, "unknown +MATRIX=%s", name);
  end
  void'($value$plusargs("ROUTES=%d", background));
  while (phases.size() < phase_count) phases.push_back($urandom_range(3));
  phases.shuffle();

  // seeds go in before initialisation, with both enables clear
  mix_regions();
  draw_matrix(kind, rows);
  seed_program(rows);
  matrix_check(kind);
  init_table(1);
  csr_write(R_DEFAULT_NH_V4, random_next_hop());
  csr_write(R_DEFAULT_NH_V6, random_next_hop());

  // pool and limit stay as written for the whole run
  csr_write(R_PROBE_POOL, pool);
  csr_read(R_PROBE_POOL, stored);
  if (stored != pool) tb_fail($sformatf("PROBE_POOL written %0d reads %0d", pool, stored));
  csr_write(R_LKP_LIMIT, limit);
  csr_read(R_LKP_LIMIT, stored);
  if (stored != limit) tb_fail($sformatf("LKP_LIMIT written %0d reads %0d", limit, stored));
  $display("bound mix: draw PROBE_POOL %0d, LKP_LIMIT %0d, matrix %s (%s), %0d phases", pool, limit,
           matrix_names[kind], matrix_text[kind], phase_count);

  mix_route_set(background);
  mix_placement_check();

  rsp_stall_percent = 0;
  repeat (4) @(posedge clk);
  stat_clear();
  first = lookups_accepted;
  mix_phase_worst.delete();
  mix_watch = 1;
  foreach (phases[i]) begin
    string text;
    int count = phases[i] == MIX_STREAM ? $urandom_range(256, 768) : $urandom_range(128, 512);
    mix_phase_run(phases[i], count, text);
    $display("bound mix: phase %0d %s, worst latency %0d cycles", i, text, mix_phase_worst[i]);
    mix = {mix, i ? ", " : "", phase_text[phases[i]]};
  end
  mix_watch = 0;

  stat_read('h20, probes);
  stat_read('h2C, no_slot);
  stat_read('h30, no_credit);
  stat_read('h34, no_filter);
  $display("bound mix: %0d lookups, %0d answered, %0d probes (%0.2f a lookup), most in flight %0d",
           lookups_accepted - first, mix_answered, probes, real'(probes) / real'(mix_answered > 0 ? mix_answered : 1),
           mix_inflight_max);
  $display("bound mix: intake held at LKP_LIMIT %0d cycles, for probe-work credits %0d, for filter credits %0d",
           no_slot, no_credit, no_filter);
  $display("bound mix: PROBE_POOL %0d, LKP_LIMIT %0d, matrix %s, mix %s", pool, limit, matrix_names[kind], mix);
  $display("bound mix: worst latency %0d cycles, tag %04h IPv%0d key %016h in phase %0d, %0d lookups over %0d",
           mix_worst, mix_worst_tag, mix_family[mix_worst_tag] ? 6 : 4, mix_key[mix_worst_tag],
           mix_phase_of[mix_worst_tag], mix_over, LATENCY_BOUND);
  if (mix_answered != lookups_accepted - first)
    tb_fail($sformatf("bound mix: %0d of %0d lookups answered", mix_answered, lookups_accepted - first));
  if (mix_ready_low != 0) tb_fail($sformatf("bound mix: response channel not ready in %0d cycles", mix_ready_low));
  report_target("worst latency of a drawn mix (cycles)", real'(mix_worst), real'(LATENCY_BOUND), 1);
endtask

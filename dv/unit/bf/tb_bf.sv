// Unit testbench of the filter stage against a behavioral model
module tb;

  localparam AW = 12;
  localparam WORDS = 1 << AW;
  localparam NB = 32;
  localparam NL = 48;
  localparam HW = 53;
  localparam FE_DELAY = 3;
  localparam QPOOL = 512;
  localparam EPOOL = 64;
  localparam PPOOL = 512;
  localparam QMIN = 48;
  localparam EMIN = 3;
  localparam PRET_MAX = 127;
  localparam WATCHDOG = 4000;
  localparam LOG_DEPTH = 64;
  localparam DEFAULT_LENGTHS = "dv/tests/cases/queried_lengths_public.txt";

  // unloaded latencies from idx_bf_valid: to a probe port, to jl_rob after
  // negative answers, and without a query; the answers of a lone lookup are
  // in their answer registers two cycles before it reaches a probe port
  localparam LAT_PRB = 6;
  localparam LAT_ROB = 5;
  localparam LAT_NONE = 2;
  localparam LAT_ANSWER = LAT_PRB - 2;
  localparam LAT_READ = LAT_PRB - 4;

  localparam [1:0] KIND_DEFAULT = 2'd0;
  localparam [1:0] KIND_MATCH = 2'd1;
  localparam [1:0] KIND_ERROR = 2'd2;

  // result ports: the probe ports, then the two ports into jl_rob
  localparam PORT_ROB0 = 2;

  typedef struct {
    int             id;
    bit [6:0]       slot;
    bit             family;
    bit [63:0]      prefix;
    bit [NL*HW-1:0] hash;
    bit             short_valid;
    bit [4:0]       short_len;
    bit [19:0]      short_nh;
    bit [NL-1:0]    mask;
    bit             unc;
    bit [NL-1:0]    same;
  } lookup_t;

  typedef struct {
    lookup_t     lk;
    bit [NL-1:0] queried;
    bit [NL-1:0] pos;
    bit [NL-1:0] amb;
    bit          follow;
    int          queries;
    int          span;
    int          qsurplus;
    int          esurplus;
    int          psurplus;
    longint      arrive;
  } expect_t;

  typedef struct {
    int          port;
    bit [6:0]    slot;
    bit          family;
    bit [63:0]   prefix;
    bit [NL-1:0] pos;
    bit          short_valid;
    bit [4:0]    short_len;
    bit [19:0]   short_nh;
    bit [1:0]    kind;
    bit [19:0]   nh;
    bit [6:0]    len;
    longint      when;
  } result_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic             req_bf_valid = 1'b0;
  logic [      6:0] req_bf_slot = '0;
  logic             req_bf_family = 1'b0;
  logic [     63:0] req_bf_prefix = '0;
  logic [NL*HW-1:0] req_bf_hash = '0;
  logic [     47:0] req_bf_same = '0;
  logic             idx_bf_valid = 1'b0;
  logic             idx_bf_short_valid = 1'b0;
  logic [      4:0] idx_bf_short_len = '0;
  logic [     19:0] idx_bf_short_nh = '0;
  logic [     47:0] idx_bf_mask = '0;
  logic             idx_bf_uncorrectable = 1'b0;
  wire  [      8:0] bf_req_qcredit_ret;
  wire  [      3:0] bf_req_ecredit_ret;
  wire  [      6:0] bf_req_pcredit_ret;
  wire              bf_prb0_valid;
  wire  [      6:0] bf_prb0_slot;
  wire              bf_prb0_family;
  wire  [     63:0] bf_prb0_prefix;
  wire  [     47:0] bf_prb0_pos;
  wire              bf_prb0_short_valid;
  wire  [      4:0] bf_prb0_short_len;
  wire  [     19:0] bf_prb0_short_nh;
  wire              bf_prb1_valid;
  wire  [      6:0] bf_prb1_slot;
  wire              bf_prb1_family;
  wire  [     63:0] bf_prb1_prefix;
  wire  [     47:0] bf_prb1_pos;
  wire              bf_prb1_short_valid;
  wire  [      4:0] bf_prb1_short_len;
  wire  [     19:0] bf_prb1_short_nh;
  wire              bf_rob0_valid;
  wire  [      6:0] bf_rob0_slot;
  wire  [      1:0] bf_rob0_kind;
  wire  [     19:0] bf_rob0_nh;
  wire  [      6:0] bf_rob0_len;
  wire              bf_rob1_valid;
  wire  [      6:0] bf_rob1_slot;
  wire  [      1:0] bf_rob1_kind;
  wire  [     19:0] bf_rob1_nh;
  wire  [      6:0] bf_rob1_len;
  logic             upd_bf_init_req = 1'b0;
  wire              bf_upd_init_done;
  logic             upd_bf_wr_req = 1'b0;
  logic [      4:0] upd_bf_wr_bank = '0;
  logic [   AW-1:0] upd_bf_wr_word = '0;
  logic [     63:0] upd_bf_wr_data = '0;
  wire              bf_upd_wr_done;
  wire              bf_upd_perr_valid;
  logic             upd_bf_perr_ready = 1'b1;
  wire  [      4:0] bf_upd_perr_bank;
  wire  [   AW-1:0] bf_upd_perr_word;
  wire              bf_err_valid;
  wire  [     63:0] bf_err_rec;
  wire  [      5:0] bf_err_drops;
  wire  [      6:0] bf_stat_queries;
  wire  [      6:0] bf_stat_positives;
  wire  [      1:0] bf_stat_bypass;

  jl_bf #(
      .BF_WORD_AW(AW)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .req_bf_valid        (req_bf_valid),
      .req_bf_slot         (req_bf_slot),
      .req_bf_family       (req_bf_family),
      .req_bf_prefix       (req_bf_prefix),
      .req_bf_hash         (req_bf_hash),
      .req_bf_same         (req_bf_same),
      .idx_bf_valid        (idx_bf_valid),
      .idx_bf_short_valid  (idx_bf_short_valid),
      .idx_bf_short_len    (idx_bf_short_len),
      .idx_bf_short_nh     (idx_bf_short_nh),
      .idx_bf_mask         (idx_bf_mask),
      .idx_bf_uncorrectable(idx_bf_uncorrectable),
      .bf_req_qcredit_ret  (bf_req_qcredit_ret),
      .bf_req_ecredit_ret  (bf_req_ecredit_ret),
      .bf_req_pcredit_ret  (bf_req_pcredit_ret),
      .bf_prb0_valid       (bf_prb0_valid),
      .bf_prb0_slot        (bf_prb0_slot),
      .bf_prb0_family      (bf_prb0_family),
      .bf_prb0_prefix      (bf_prb0_prefix),
      .bf_prb0_pos         (bf_prb0_pos),
      .bf_prb0_short_valid (bf_prb0_short_valid),
      .bf_prb0_short_len   (bf_prb0_short_len),
      .bf_prb0_short_nh    (bf_prb0_short_nh),
      .bf_prb1_valid       (bf_prb1_valid),
      .bf_prb1_slot        (bf_prb1_slot),
      .bf_prb1_family      (bf_prb1_family),
      .bf_prb1_prefix      (bf_prb1_prefix),
      .bf_prb1_pos         (bf_prb1_pos),
      .bf_prb1_short_valid (bf_prb1_short_valid),
      .bf_prb1_short_len   (bf_prb1_short_len),
      .bf_prb1_short_nh    (bf_prb1_short_nh),
      .bf_rob0_valid       (bf_rob0_valid),
      .bf_rob0_slot        (bf_rob0_slot),
      .bf_rob0_kind        (bf_rob0_kind),
      .bf_rob0_nh          (bf_rob0_nh),
      .bf_rob0_len         (bf_rob0_len),
      .bf_rob1_valid       (bf_rob1_valid),
      .bf_rob1_slot        (bf_rob1_slot),
      .bf_rob1_kind        (bf_rob1_kind),
      .bf_rob1_nh          (bf_rob1_nh),
      .bf_rob1_len         (bf_rob1_len),
      .upd_bf_init_req     (upd_bf_init_req),
      .bf_upd_init_done    (bf_upd_init_done),
      .upd_bf_wr_req       (upd_bf_wr_req),
      .upd_bf_wr_bank      (upd_bf_wr_bank),
      .upd_bf_wr_word      (upd_bf_wr_word),
      .upd_bf_wr_data      (upd_bf_wr_data),
      .bf_upd_wr_done      (bf_upd_wr_done),
      .bf_upd_perr_valid   (bf_upd_perr_valid),
      .upd_bf_perr_ready   (upd_bf_perr_ready),
      .bf_upd_perr_bank    (bf_upd_perr_bank),
      .bf_upd_perr_word    (bf_upd_perr_word),
      .bf_err_valid        (bf_err_valid),
      .bf_err_rec          (bf_err_rec),
      .bf_err_drops        (bf_err_drops),
      .bf_stat_queries     (bf_stat_queries),
      .bf_stat_positives   (bf_stat_positives),
      .bf_stat_bypass      (bf_stat_bypass)
  );

  int errors;

  // filter model and backdoor access to the bank arrays
  logic [64:0] model[NB][WORDS];
  logic [64:0] model_old[NB][WORDS];
  bit changing[NB][WORDS];
  bit read_bad[NB][WORDS];
  bit reported[NB][WORDS];
  int bd_bank;
  int bd_word;
  int bd_mismatch;
  event ev_load_all;
  event ev_load_one;
  event ev_compare_all;

  // RAM reads seen at the bank ports
  longint bank_reads[NB];
  int log_count[NB];
  int log_word[NB][LOG_DEPTH];
  longint log_cycle[NB][LOG_DEPTH];
  bit bad_read_now[NB];
  bit read_now[NB];
  int bad_word_now[NB];
  longint cycle;

  genvar gb;
  generate
    for (gb = 0; gb < NB; gb = gb + 1) begin : g_bd
      always @(ev_load_all) begin
        for (int w = 0; w < WORDS; w++) dut.g_bank[gb].u_ram.g_model.mem[w] = model[gb][w];
      end
      always @(ev_load_one) begin
        if (bd_bank == gb) dut.g_bank[gb].u_ram.g_model.mem[bd_word] = model[gb][bd_word];
      end
      always @(posedge clk) if (rst_n && dut.g_bank[gb].u_ram.en && dut.g_bank[gb].u_ram.we) bank_writes[gb]++;

      // done means the RAM holds the new word
      always @(posedge clk) begin
        if (rst_n && bf_upd_wr_done && upd_bf_wr_req && upd_bf_wr_bank == gb &&
            dut.g_bank[gb].u_ram.g_model.mem[upd_bf_wr_word] !== with_parity(upd_bf_wr_data)) begin
          $error("write done for bank %0d word %0d before the RAM holds the word", gb, upd_bf_wr_word);
          errors++;
        end
      end
      always @(ev_compare_all) begin
        for (int w = 0; w < WORDS; w++) begin
          if (dut.g_bank[gb].u_ram.g_model.mem[w] !== model[gb][w]) bd_mismatch++;
        end
      end

      // A read takes the word as it stands in the array at this edge, so a
      // bad parity here is exactly one error of the filter stage.
      always @(posedge clk) begin
        automatic bit rd = rst_n && dut.g_bank[gb].u_ram.en && !dut.g_bank[gb].u_ram.we;
        automatic int addr = int'(dut.g_bank[gb].u_ram.addr);
        automatic bit bad = 1'b0;
        if (rd) begin
          bad = ^dut.g_bank[gb].u_ram.g_model.mem[addr];
          bank_reads[gb]++;
          if (log_count[gb] < LOG_DEPTH) begin
            log_word[gb][log_count[gb]]  = addr;
            log_cycle[gb][log_count[gb]] = cycle;
          end
          log_count[gb]++;
          if (bad) read_bad[gb][addr] = 1'b1;
        end
        bad_read_now[gb] <= rd && bad;
        read_now[gb] <= rd;
        bad_word_now[gb] <= addr;
      end
    end
  endgenerate

  function automatic logic [64:0] with_parity(logic [63:0] d);
    return {^d, d};
  endfunction

  function automatic logic [63:0] rand_word(int density_pct);
    logic [63:0] d;
    for (int i = 0; i < 64; i++) d[i] = ($urandom_range(99) < density_pct);
    return d;
  endfunction

  function automatic int hash_bank(bit [HW-1:0] h);
    return int'(h[4:0]);
  endfunction

  function automatic int hash_word(bit [HW-1:0] h);
    return int'(h[5+:AW]);
  endfunction

  function automatic bit word_positive(logic [64:0] w, bit [HW-1:0] h);
    bit all_set = 1'b1;
    for (int k = 0; k < 6; k++) if (!w[h[17+6*k+:6]]) all_set = 1'b0;
    return (^w) || all_set;
  endfunction

  function automatic bit [NL-1:0] queried_of(lookup_t lk);
    bit [NL-1:0] q = lk.mask;
    if (!lk.family) q[NL-1:16] = '0;
    if (lk.unc) q = '0;
    return q;
  endfunction

  function automatic int reserve_q(bit family);
    return family ? 48 : 16;
  endfunction

  function automatic int reserve_e(bit family);
    return family ? 3 : 1;
  endfunction

  // expected answer of one lookup
  function automatic expect_t model_lookup(lookup_t lk);
    expect_t e;
    bit [HW-1:0] h;
    e.lk = lk;
    e.pos = '0;
    e.amb = '0;
    e.follow = 1'b0;
    e.arrive = -1;
    e.queried = queried_of(lk);
    e.queries = $countones(e.queried);
    for (int i = 0; i < NL; i++) begin
      if (e.queried[i]) begin
        h = lk.hash[i*HW+:HW];
        e.pos[i] = word_positive(model[hash_bank(h)][hash_word(h)], h);
        if (changing[hash_bank(h)][hash_word(h)]) begin
          e.amb[i] = word_positive(model_old[hash_bank(h)][hash_word(h)], h) != e.pos[i];
        end
      end
    end
    return e;
  endfunction

  // Six bit positions chosen from the word's set bits for a positive query,
  // and at least one clear bit for a negative one. A word without such a bit
  // keeps the random positions, and the model decides.
  function automatic bit [HW-1:0] steer_hash(bit [HW-1:0] h, bit positive);
    logic [63:0] d = model[hash_bank(h)][hash_word(h)][63:0];
    int ones[$];
    int zeros[$];
    for (int i = 0; i < 64; i++) begin
      if (d[i]) ones.push_back(i);
      else zeros.push_back(i);
    end
    if (positive && ones.size() != 0) begin
      for (int k = 0; k < 6; k++) h[17+6*k+:6] = 6'(ones[$urandom_range(ones.size()-1)]);
    end else if (!positive && zeros.size() != 0) begin
      h[17+6*$urandom_range(5)+:6] = 6'(zeros[$urandom_range(zeros.size()-1)]);
    end
    return h;
  endfunction

  function automatic bit [HW-1:0] rand_hash();
    bit [HW-1:0] h;
    h[31:0]  = $urandom;
    h[52:32] = 21'($urandom);
    return h;
  endfunction

  // A word that cannot give the wanted answer (no set bit, or every bit set)
  // is passed over for the next one.
  function automatic bit [HW-1:0] place_hash(int bank, int word, int positive);
    bit [HW-1:0] h = rand_hash();
    h[4:0]   = 5'(bank);
    h[5+:AW] = AW'(word);
    if (positive >= 0) begin
      for (int n = 0; n < WORDS; n++) begin
        h[5+:AW] = AW'(word + n);
        h = steer_hash(h, positive != 0);
        if (word_positive(model[bank][hash_word(h)], h) == (positive != 0)) break;
      end
    end
    return h;
  endfunction

  function automatic lookup_t blank_lookup(bit family);
    lookup_t lk;
    lk.id = 0;
    lk.slot = '0;
    lk.family = family;
    lk.prefix = {$urandom, $urandom};
    for (int i = 0; i < NL; i++) lk.hash[i*HW+:HW] = rand_hash();
    lk.short_valid = 1'($urandom_range(1));
    lk.short_len = 5'($urandom_range(16));
    lk.short_nh = 20'($urandom);
    lk.mask = '0;
    lk.unc = 1'b0;
    lk.same = '0;
    return lk;
  endfunction

  function automatic lookup_t with_query(lookup_t lk, int length, int bank, int word, int positive);
    lk.mask[length] = 1'b1;
    lk.hash[length*HW+:HW] = place_hash(bank, word, positive);
    return lk;
  endfunction

  // one matching length at match_pct, the others positive at fp_permille
  function automatic lookup_t steer_lookup(lookup_t lk, int match_pct, int fp_permille);
    bit [NL-1:0] q = queried_of(lk);
    int picks[$];
    int match = -1;
    for (int i = 0; i < NL; i++) if (q[i]) picks.push_back(i);
    if (picks.size() != 0 && $urandom_range(99) < match_pct)
      match = picks[$urandom_range(picks.size()-1)];
    foreach (picks[n]) begin
      automatic int i = picks[n];
      lk.hash[i*HW+:HW] =
          steer_hash(lk.hash[i*HW+:HW], i == match || $urandom_range(999) < fp_permille);
    end
    return lk;
  endfunction

  function automatic void shuffle_banks(ref int banks[NB]);
    for (int i = 0; i < NB; i++) banks[i] = i;
    for (int i = NB - 1; i > 0; i--) begin
      automatic int j = $urandom_range(i);
      automatic int t = banks[i];
      banks[i] = banks[j];
      banks[j] = t;
    end
  endfunction

  // queried-length distribution of the public-shaped table
  int dist_count[$];
  real dist_cum[$];
  real ipv6_low_share;
  real ipv6_high_share;

  function automatic bit read_distribution(string path);
    int fd;
    string line;
    int got;
    int count;
    real p;
    real sum = 0.0;
    real high = 0.0;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    forever begin
      got = $fgets(line, fd);
      if (got == 0) break;
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%d %f", count, p) != 2) continue;
      if (count < 0 || count > NL || p < 0.0) begin
        $error("queried-length file: bad line '%s'", line);
        errors++;
        continue;
      end
      sum += p;
      if (count > 16) high += p;
      dist_count.push_back(count);
      dist_cum.push_back(sum);
    end
    $fclose(fd);
    if (dist_count.size() == 0 || sum <= 0.0) return 1'b0;
    foreach (dist_cum[i]) dist_cum[i] = dist_cum[i] / sum;
    ipv6_high_share = high / sum;
    // A count above 16 is IPv6, and counts of 16 or less are IPv6 at the
    // share that brings the whole stream to 30%, or never when the counts
    // above 16 already pass it.
    ipv6_low_share  = (0.3 - ipv6_high_share) / (1.0 - ipv6_high_share);
    if (ipv6_low_share < 0.0) ipv6_low_share = 0.0;
    return 1'b1;
  endfunction

  function automatic int draw_count();
    real u = real'($urandom) / 4294967296.0;
    foreach (dist_cum[i]) if (u < dist_cum[i]) return dist_count[i];
    return dist_count[dist_count.size()-1];
  endfunction

  function automatic bit [NL-1:0] pick_lengths(int count, int range);
    bit [NL-1:0] m = '0;
    int n = 0;
    while (n < count) begin
      automatic int i = $urandom_range(range - 1);
      if (!m[i]) begin
        m[i] = 1'b1;
        n++;
      end
    end
    return m;
  endfunction

  // lookup generator
  localparam int MODE_ORDINARY = 0;
  localparam int MODE_IDENTICAL = 1;
  localparam int MODE_PUBLIC = 2;
  localparam int MODE_LEN32 = 3;
  localparam int MODE_LEN48 = 4;
  localparam int MODE_SLOW48 = 5;
  localparam int MODE_MIXED = 6;
  localparam int MODE_PARITY = 7;
  localparam int MODE_HOT = 8;
  localparam int MODE_NEGATIVE = 9;
  localparam int MODE_ALLPOS = 10;
  localparam int HOT_WORDS = 16;

  int gen_mode;
  int gen_enable;
  lookup_t fixed_lk;
  lookup_t directed_q[$];
  int next_id;
  int hot_bank[HOT_WORDS];
  int hot_word[HOT_WORDS];
  int slow_bank[2];
  int full_words[NB][$];
  int bad_list_bank[$];
  int bad_list_word[$];
  longint public_lookups;
  longint public_ipv6;

  function automatic lookup_t make_lookup();
    lookup_t lk = blank_lookup(1'($urandom_range(1)));
    int n;
    int pick;
    int base_bank;
    case (gen_mode)
      MODE_ORDINARY: begin
        n = $urandom_range(2, 6);
        for (int i = 0; i < n; i++) begin
          pick = lk.family ? $urandom_range(NL - 1) : $urandom_range(15);
          lk.mask[pick] = 1'b1;
        end
      end
      MODE_IDENTICAL: lk = fixed_lk;
      MODE_NEGATIVE: begin
        n = $urandom_range(1, 6);
        for (int i = 0; i < n; i++) begin
          pick = lk.family ? $urandom_range(NL - 1) : $urandom_range(15);
          lk.mask[pick] = 1'b1;
        end
        lk = steer_lookup(lk, 0, 0);
      end
      MODE_PUBLIC: begin
        n = draw_count();
        lk.family = n > 16 || real'($urandom) / 4294967296.0 < ipv6_low_share;
        lk.mask = pick_lengths(n, lk.family ? NL : 16);
        lk = steer_lookup(lk, 50, 10);
        public_lookups++;
        if (lk.family) public_ipv6++;
      end
      MODE_LEN32: begin
        lk.family = 1'b1;
        lk.mask = pick_lengths(32, NL);
        lk = steer_lookup(lk, 50, 10);
      end
      MODE_LEN48: begin
        lk.family = 1'b1;
        lk.mask = '1;
        lk = steer_lookup(lk, 50, 10);
      end
      MODE_SLOW48: begin
        lk.family = 1'b1;
        lk.mask   = '1;
        for (int i = 0; i < NL; i++) begin
          lk.hash[i*HW+:HW] = place_hash(slow_bank[i%2], $urandom_range(WORDS - 1), -1);
        end
      end
      MODE_MIXED: begin
        pick = $urandom_range(9);
        if (pick == 0) lk.mask = '0;
        else if (pick == 1) lk.mask = 48'({$urandom, $urandom});
        else begin
          n = $urandom_range(1, 10);
          for (int i = 0; i < n; i++) lk.mask[$urandom_range(NL-1)] = 1'b1;
        end
        if ($urandom_range(7) == 0) lk.unc = 1'b1;
        if ($urandom_range(3) == 0) begin
          base_bank = $urandom_range(NB - 1);
          for (int i = 0; i < NL; i++) if ($urandom_range(1) != 0) lk.hash[i*HW+:5] = 5'(base_bank);
        end
        // IPv4 mask bits above 16 are not lengths of the family and must be ignored
        if (!lk.family && $urandom_range(1) == 0) lk.mask[NL-1:16] = '0;
      end
      MODE_HOT: begin
        n = $urandom_range(2, 6);
        for (int i = 0; i < n; i++) begin
          pick = lk.family ? $urandom_range(NL - 1) : $urandom_range(15);
          lk.mask[pick] = 1'b1;
          if ($urandom_range(1) == 0) begin
            automatic int s = $urandom_range(HOT_WORDS - 1);
            lk.hash[pick*HW+:HW] = place_hash(hot_bank[s], hot_word[s], -1);
          end
        end
      end
      MODE_PARITY: begin
        n = $urandom_range(1, 4);
        for (int i = 0; i < n; i++) begin
          pick = lk.family ? $urandom_range(NL - 1) : $urandom_range(15);
          lk.mask[pick] = 1'b1;
          if ($urandom_range(1) == 0) begin
            automatic int s = $urandom_range(bad_list_bank.size() - 1);
            lk.hash[pick*HW+:HW] = place_hash(bad_list_bank[s], bad_list_word[s], -1);
          end
        end
      end
      MODE_ALLPOS: begin
        lk.family = 1'b1;
        lk.mask   = '1;
        for (int i = 0; i < NL; i++) begin
          automatic int b = $urandom_range(NB - 1);
          lk.hash[i*HW+:HW] = place_hash(b, full_words[b][$urandom_range(full_words[b].size()-1)], -1);
        end
      end
      default: ;
    endcase
    return lk;
  endfunction

  // directed lookups go ahead of the generator
  function automatic int send(lookup_t lk);
    lk.id = next_id++;
    directed_q.push_back(lk);
    return lk.id;
  endfunction

  // front end: credit pools, then the request unit's four cycles from
  // acceptance to the filter input (three stages and the drive register)
  int q_pool;
  int e_pool;
  int p_pool;
  lookup_t fe_lk[FE_DELAY];
  bit fe_valid[FE_DELAY];
  expect_t sb[$];
  bit [6:0] next_slot;
  longint accepted;
  longint q_stalls;
  longint e_stalls;
  int q_pool_min;
  int e_pool_min;
  int force_same;
  bit rst_n_next;
  longint lost;
  bit inject_valid;
  lookup_t inject_lk;
  int inject_id;

  // expected sums, from the arrivals
  longint exp_stat_queries;
  longint arrived_total;
  longint follower_count;

  // The request unit's same-lookup bits: prefix and family equal to the
  // previous acceptance at the top 17 + i bits, with no engine write request
  // from that acceptance to this one. other_write stands for the index and
  // hash-table requests, which this testbench does not otherwise drive.
  logic other_write = 1'b0;
  bit fe_quiet;
  bit fe_have_last;
  bit fe_last_family;
  bit [63:0] fe_last_prefix;
  bit [NL-1:0] fe_prev_queried;

  function automatic bit [NL-1:0] same_bits(lookup_t lk, bit clean);
    bit [NL-1:0] r = '0;
    for (int i = 0; i < NL; i++) begin
      automatic bit [63:0] top = ~(64'hFFFF_FFFF_FFFF_FFFF >> (17 + i));
      r[i] = clean && fe_have_last && (lk.family == fe_last_family) &&
          (((lk.prefix ^ fe_last_prefix) & top) == 0);
    end
    return r;
  endfunction

  task automatic drive_lookup(lookup_t lk);
    expect_t e;
    req_bf_valid <= 1'b1;
    idx_bf_valid <= 1'b1;
    req_bf_slot <= lk.slot;
    req_bf_family <= lk.family;
    req_bf_prefix <= lk.prefix;
    req_bf_hash <= lk.hash;
    req_bf_same <= lk.same;
    idx_bf_short_valid <= lk.short_valid;
    idx_bf_short_len <= lk.short_len;
    idx_bf_short_nh <= lk.short_nh;
    idx_bf_mask <= lk.mask;
    idx_bf_uncorrectable <= lk.unc;
    e = model_lookup(lk);
    e.follow = (e.queried != '0) && (e.queried == fe_prev_queried) && ((e.queried & ~lk.same) == '0);
    fe_prev_queried = e.queried;
    if (e.follow) begin
      e.queries = 0;
      follower_count++;
    end
    e.span = (e.queries + 15) / 16;
    if (e.span == 0) e.span = 1;
    e.qsurplus = reserve_q(lk.family) - e.queries;
    e.esurplus = reserve_e(lk.family) - e.span;
    e.psurplus = reserve_q(lk.family) - $countones(e.queried);
    sb.push_back(e);
    exp_stat_queries += $countones(e.queried);
    arrived_total++;
  endtask

  task automatic drive_idle();
    req_bf_valid <= 1'b0;
    idx_bf_valid <= 1'b0;
    req_bf_hash  <= 'x;
    idx_bf_mask  <= 'x;
    req_bf_same  <= 'x;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      q_pool <= QPOOL;
      e_pool <= EPOOL;
      p_pool <= PPOOL;
      fe_quiet <= 1'b0;
      fe_have_last <= 1'b0;
      fe_prev_queried = '0;
      for (int i = 0; i < FE_DELAY; i++) fe_valid[i] <= 1'b0;
      sb.delete();
      exp_stat_queries = 0;
      arrived_total = 0;
      // a lookup in the first cycle after reset, as if accepted before it
      if (inject_valid && rst_n_next) begin
        inject_lk.slot = next_slot;
        next_slot++;
        inject_lk.id = inject_id;
        q_pool <= QPOOL - reserve_q(inject_lk.family);
        e_pool <= EPOOL - reserve_e(inject_lk.family);
        p_pool <= PPOOL - reserve_q(inject_lk.family);
        accepted++;
        drive_lookup(inject_lk);
        inject_valid = 1'b0;
      end else begin
        drive_idle();
      end
    end else begin
      automatic bit want = (gen_enable != 0) || (directed_q.size() != 0);
      automatic bit accept = want && (q_pool >= QMIN) && (e_pool >= EMIN);
      automatic bit busy = upd_bf_wr_req || upd_bf_init_req || other_write;
      automatic int q_new;
      automatic int e_new;
      automatic int p_new;
      automatic int prb_return = 0;
      automatic lookup_t lk;
      if (bf_prb0_valid) prb_return += $countones(bf_prb0_pos);
      if (bf_prb1_valid) prb_return += $countones(bf_prb1_pos);
      q_new = q_pool + int'(bf_req_qcredit_ret);
      e_new = e_pool + int'(bf_req_ecredit_ret);
      // The probe unit is taken to return a lookup's work at once. Intake
      // does not wait for probe-work credits here, so the rates are those of
      // the filter stage alone and the pool may dip below zero.
      p_new = p_pool + int'(bf_req_pcredit_ret) + prb_return;
      if (want && !accept) begin
        if (q_pool < QMIN) q_stalls++;
        if (e_pool < EMIN) e_stalls++;
      end
      if (accept) begin
        if (directed_q.size() != 0) lk = directed_q.pop_front();
        else begin
          lk = make_lookup();
          lk.id = next_id++;
        end
        lk.slot = next_slot;
        next_slot++;
        if (force_same != 0) begin
          lk.same = '1;
          force_same--;
        end else begin
          lk.same = same_bits(lk, fe_quiet && !busy);
        end
        fe_have_last   <= 1'b1;
        fe_last_family <= lk.family;
        fe_last_prefix <= lk.prefix;
        q_new -= reserve_q(lk.family);
        e_new -= reserve_e(lk.family);
        p_new -= reserve_q(lk.family);
        fe_lk[0] <= lk;
        accepted++;
      end
      if (accept) fe_quiet <= !busy;
      else if (busy) fe_quiet <= 1'b0;
      if (q_new > QPOOL || e_new > EPOOL || p_new > PPOOL || q_new < 0 || e_new < 0) begin
        $error(
            "credit pools out of range: query %0d of %0d, entry %0d of %0d, probe-work %0d of %0d",
            q_new, QPOOL, e_new, EPOOL, p_new, PPOOL);
        errors++;
      end
      if (q_new < q_pool_min) q_pool_min = q_new;
      if (e_new < e_pool_min) e_pool_min = e_new;
      q_pool <= q_new;
      e_pool <= e_new;
      p_pool <= p_new;
      fe_valid[0] <= accept;
      for (int i = 1; i < FE_DELAY; i++) begin
        fe_valid[i] <= fe_valid[i-1];
        fe_lk[i] <= fe_lk[i-1];
      end
      if (fe_valid[FE_DELAY-1]) drive_lookup(fe_lk[FE_DELAY-1]);
      else drive_idle();
    end
  end

  // scoreboard
  expect_t last_done;
  bit [NL-1:0] last_pos;
  result_t rob_prev[$];
  longint released;
  longint rob_count;
  longint pos_sum;
  longint last_progress;
  int fin_latency[int];
  longint fin_arrive[int];
  int fin_port[int];
  bit [NL-1:0] fin_pos[int];
  int latency_min_prb;
  int latency_min_rob;
  longint either_count;
  longint pair_count;
  longint rob_pair_count;

  // cumulative credits: returned, and due from arrivals and releases
  longint q_ret_sum;
  longint e_ret_sum;
  longint p_ret_sum;
  longint q_surplus_sum;
  longint e_surplus_sum;
  longint queries_sum;
  longint queries_sum_d1;
  longint queries_sum_d2;
  longint queries_sum_d3;
  longint span_sum;
  longint p_owed_max;
  longint e_ret_prev;
  longint e_surplus_prev;
  int credit_error_count[6];

  // Probe-work returns of the filter stage. The surplus (t+2) and a
  // follower's return at release (r+2) are due in a known cycle. A negative
  // answer is due two cycles after it is in its bank's answer register,
  // which is no earlier than four cycles after a read of its word, and no
  // later than its lookup's release.
  typedef struct {
    int     word;
    longint ready;
  } neg_wait_t;
  neg_wait_t neg_wait[NB][$];
  longint p_exact_at[longint];
  longint p_upper_at[longint];
  longint p_exact_sum;
  longint p_neg_upper_sum;
  longint p_neg_lower_sum;
  longint p_follower_sum;

  // A timing fault repeats every cycle until the sums meet again, so only
  // the first few of each kind are printed. Every one is counted.
  function automatic void credit_error(int kind, string what, longint returned, longint due);
    if (credit_error_count[kind] < 5) $error("%s: %0d returned, %0d due", what, returned, due);
    credit_error_count[kind]++;
    errors++;
  endfunction
  longint p_ret_full_cycles;
  bit log_returns;
  int q_ret_at[longint];
  int e_ret_at[longint];
  int p_ret_at[longint];

  // statistics and parity
  longint stat_queries_sum;
  longint stat_positives_sum;
  longint stat_bypass_sum;
  int perr_reports;
  int err_records;
  longint drop_sum;
  longint bad_reads;
  longint exp_drop_sum;
  longint drop_base;
  longint exp_drop_base;
  int exp_rec_bank[$];
  int exp_rec_word[$];
  bit reset_seen;

  function automatic result_t port_result(int port);
    result_t r;
    r.port = port;
    r.when = cycle;
    r.kind = '0;
    r.nh = '0;
    r.len = '0;
    r.pos = '0;
    r.family = 1'b0;
    r.prefix = '0;
    r.short_valid = 1'b0;
    r.short_len = '0;
    r.short_nh = '0;
    case (port)
      0: begin
        r.slot = bf_prb0_slot;
        r.family = bf_prb0_family;
        r.prefix = bf_prb0_prefix;
        r.pos = bf_prb0_pos;
        r.short_valid = bf_prb0_short_valid;
        r.short_len = bf_prb0_short_len;
        r.short_nh = bf_prb0_short_nh;
      end
      1: begin
        r.slot = bf_prb1_slot;
        r.family = bf_prb1_family;
        r.prefix = bf_prb1_prefix;
        r.pos = bf_prb1_pos;
        r.short_valid = bf_prb1_short_valid;
        r.short_len = bf_prb1_short_len;
        r.short_nh = bf_prb1_short_nh;
      end
      2: begin
        r.slot = bf_rob0_slot;
        r.kind = bf_rob0_kind;
        r.nh   = bf_rob0_nh;
        r.len  = bf_rob0_len;
      end
      default: begin
        r.slot = bf_rob1_slot;
        r.kind = bf_rob1_kind;
        r.nh   = bf_rob1_nh;
        r.len  = bf_rob1_len;
      end
    endcase
    return r;
  endfunction

  function automatic void check_result(expect_t e, result_t r);
    bit [NL-1:0] want = e.follow ? last_pos : e.pos;
    bit [NL-1:0] loose = e.follow ? '0 : e.amb;
    bit [NL-1:0] seen = '0;
    bit [1:0] kind;
    int latency = int'(r.when - e.arrive);
    if (e.amb != '0) either_count++;
    if (r.port % 2 != int'(e.lk.slot[0])) begin
      $error("slot %0d on port %0d, which takes the other parity", e.lk.slot, r.port);
      errors++;
    end
    if (r.port >= PORT_ROB0) begin
      kind = e.lk.unc ? KIND_ERROR : e.lk.short_valid ? KIND_MATCH : KIND_DEFAULT;
      if ((want & ~loose) != '0 || r.kind !== kind ||
          (kind == KIND_MATCH && (r.nh !== e.lk.short_nh || r.len !== {2'b00, e.lk.short_len}))) begin
        $error("slot %0d: to jl_rob with kind %0d, expected kind %0d and positives %h%s",
               e.lk.slot, r.kind, kind, want, e.follow ? " (follower)" : "");
        errors++;
      end
      rob_count++;
      if (e.queries != 0 && latency < latency_min_rob) latency_min_rob = latency;
    end else begin
      seen = r.pos;
      if (r.pos == '0 || ((r.pos ^ want) & ~loose) != '0 ||
          r.family !== e.lk.family || r.prefix !== e.lk.prefix ||
          r.short_valid !== e.lk.short_valid || r.short_len !== e.lk.short_len ||
          r.short_nh !== e.lk.short_nh) begin
        $error("slot %0d: probe port %0d with positives %h, expected %h (ambiguous %h)%s",
               e.lk.slot, r.port, r.pos, want, loose, e.follow ? " (follower)" : "");
        errors++;
      end
      if (latency < latency_min_prb) latency_min_prb = latency;
    end
    last_pos = seen;
    fin_latency[e.lk.id] = latency;
    fin_arrive[e.lk.id] = e.arrive;
    fin_port[e.lk.id] = r.port;
    fin_pos[e.lk.id] = seen;
    span_sum += e.span;
    if (e.follow) begin
      p_exact_sum += $countones(e.queried) - $countones(seen);
      p_follower_sum += $countones(e.queried) - $countones(seen);
    end else begin
      p_neg_lower_sum += $countones(e.queried) - $countones(seen);
    end
    pos_sum += $countones(seen);
    released++;
  endfunction

  // Results leave in arrival order, up to two a release cycle (the head and
  // the next). A lookup for jl_rob leaves from the release register and one
  // for jl_prb a cycle later, so the results of one release cycle are the
  // jl_rob results of the previous cycle and the probe results of this one.
  task automatic check_release(result_t group[$]);
    int index[$];
    bit in_order;
    if (group.size() == 0) return;
    last_progress = cycle;
    if (group.size() > 2) begin
      $error("three lookups released in one cycle");
      errors++;
    end
    foreach (group[g]) begin
      automatic int found = -1;
      for (int i = 0; i < sb.size() && i < 8; i++) begin
        if (found < 0 && sb[i].arrive >= 0 && sb[i].lk.slot == group[g].slot) found = i;
      end
      if (found < 0) begin
        $error("result for slot %0d on port %0d, which no arrived lookup holds", group[g].slot,
               group[g].port);
        errors++;
        return;
      end
      index.push_back(found);
    end
    if (index.size() == 2 && index[0] > index[1]) begin
      automatic int t = index[0];
      automatic result_t r = group[0];
      index[0] = index[1];
      index[1] = t;
      group[0] = group[1];
      group[1] = r;
    end
    in_order = (index[0] == 0) && (index.size() == 1 || index[1] == 1);
    if (!in_order) begin
      $error("release out of order: slot %0d (arrival %0d of those waiting)%s", group[0].slot,
             index[0], index.size() > 1 ? " with a second lookup" : "");
      errors++;
    end
    if (index.size() == 2) pair_count++;
    if (index.size() == 2 && group[0].port >= PORT_ROB0 && group[1].port >= PORT_ROB0)
      rob_pair_count++;
    foreach (index[g]) check_result(sb[index[g]], group[g]);
    for (int g = index.size() - 1; g >= 0; g--) sb.delete(index[g]);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_seen && (bf_prb0_valid !== 1'b0 || bf_prb1_valid !== 1'b0 ||
                         bf_rob0_valid !== 1'b0 || bf_rob1_valid !== 1'b0 ||
                         bf_req_qcredit_ret !== '0 || bf_req_ecredit_ret !== '0 ||
                         bf_req_pcredit_ret !== '0 || bf_err_valid !== 1'b0 ||
                         bf_upd_perr_valid !== 1'b0)) begin
        $error("outputs active during reset");
        errors++;
      end
      reset_seen = 1'b1;
      rob_prev.delete();
      last_pos = '0;
      q_ret_sum = 0;
      e_ret_sum = 0;
      p_ret_sum = 0;
      e_ret_prev = 0;
      e_surplus_prev = 0;
      q_surplus_sum = 0;
      e_surplus_sum = 0;
      p_exact_sum = 0;
      p_neg_upper_sum = 0;
      p_neg_lower_sum = 0;
      p_exact_at.delete();
      p_upper_at.delete();
      for (int b = 0; b < NB; b++) neg_wait[b].delete();
      queries_sum = 0;
      queries_sum_d1 = 0;
      queries_sum_d2 = 0;
      queries_sum_d3 = 0;
      span_sum = 0;
      stat_queries_sum = 0;
      stat_positives_sum = 0;
      stat_bypass_sum = 0;
      exp_rec_bank.delete();
      exp_rec_word.delete();
    end else begin
      automatic result_t group[$];
      automatic longint span_before;
      automatic longint owed;
      automatic int bad_count = 0;
      cycle++;

      // returns of this cycle
      q_ret_sum += bf_req_qcredit_ret;
      e_ret_sum += bf_req_ecredit_ret;
      p_ret_sum += bf_req_pcredit_ret;
      if (bf_req_pcredit_ret == PRET_MAX) p_ret_full_cycles++;
      if (log_returns) begin
        q_ret_at[cycle] = bf_req_qcredit_ret;
        e_ret_at[cycle] = bf_req_ecredit_ret;
        p_ret_at[cycle] = bf_req_pcredit_ret;
      end

      // port rules
      if (bf_prb0_valid && bf_prb0_slot[0] !== 1'b0 || bf_prb1_valid && bf_prb1_slot[0] !== 1'b1) begin
        $error("probe port carries a slot of the other parity: port 0 slot %0d, port 1 slot %0d",
               bf_prb0_slot, bf_prb1_slot);
        errors++;
      end
      if (bf_prb0_valid && bf_rob0_valid && bf_prb0_slot == bf_rob0_slot ||
          bf_prb1_valid && bf_rob1_valid && bf_prb1_slot == bf_rob1_slot) begin
        $error("a probe port and a jl_rob port name one slot in one cycle");
        errors++;
      end
      if (bf_prb0_valid && bf_prb0_pos == '0 || bf_prb1_valid && bf_prb1_pos == '0) begin
        $error("probe port with no positive length");
        errors++;
      end

      // releases of the previous cycle's release register
      span_before = span_sum;
      group = rob_prev;
      if (bf_prb0_valid) group.push_back(port_result(0));
      if (bf_prb1_valid) group.push_back(port_result(1));
      check_release(group);
      rob_prev.delete();
      if (bf_rob0_valid) rob_prev.push_back(port_result(PORT_ROB0));
      if (bf_rob1_valid) rob_prev.push_back(port_result(PORT_ROB0 + 1));

      // Credit timing. A surplus counted at arrival t is returned at t+1 and
      // a lane place three cycles after its query issued (t+1 at the
      // earliest). The release returns come in the release register cycle
      // or the one after it, so those bounds are checked a cycle late.
      if (q_ret_sum < q_surplus_sum) begin
        credit_error(0, "query surplus returned late", q_ret_sum, q_surplus_sum);
      end
      if (q_ret_sum > q_surplus_sum + queries_sum_d3) begin
        credit_error(1, "query credits returned early", q_ret_sum, q_surplus_sum + queries_sum_d3);
      end
      if (e_ret_prev > e_surplus_prev + span_sum) begin
        credit_error(2, "entry credits returned early", e_ret_prev, e_surplus_prev + span_sum);
      end
      if (e_ret_sum < e_surplus_sum + span_before) begin
        credit_error(3, "entry credits returned late", e_ret_sum, e_surplus_sum + span_before);
      end
      e_ret_prev = e_ret_sum;
      e_surplus_prev = e_surplus_sum;

      // Probe-work credits. A read in the previous cycle lets the waiting
      // negative queries of its word return four cycles after it. The port
      // is never early, and below its maximum it has nothing left over, so
      // then everything due has come back.
      for (int b = 0; b < NB; b++) begin
        if (read_now[b]) begin
          for (int i = neg_wait[b].size() - 1; i >= 0; i--) begin
            if (neg_wait[b][i].word == bad_word_now[b] && neg_wait[b][i].ready <= cycle - 1) begin
              p_upper_at[cycle+3] = p_upper_at.exists(cycle + 3) ? p_upper_at[cycle+3] + 1 : 1;
              neg_wait[b].delete(i);
            end
          end
        end
      end
      if (p_exact_at.exists(cycle)) begin
        p_exact_sum += p_exact_at[cycle];
        p_exact_at.delete(cycle);
      end
      if (p_upper_at.exists(cycle)) begin
        p_neg_upper_sum += p_upper_at[cycle];
        p_upper_at.delete(cycle);
      end
      if (p_ret_sum > p_exact_sum + p_neg_upper_sum) begin
        credit_error(4, "probe-work credits returned early", p_ret_sum, p_exact_sum + p_neg_upper_sum);
      end
      if (bf_req_pcredit_ret < PRET_MAX && p_ret_sum < p_exact_sum + p_neg_lower_sum) begin
        credit_error(5, "probe-work credits returned late", p_ret_sum, p_exact_sum + p_neg_lower_sum);
      end
      owed = p_exact_sum + p_neg_lower_sum - p_ret_sum;
      if (owed > p_owed_max) p_owed_max = owed;

      // arrival of this cycle
      if (idx_bf_valid) begin
        automatic int found = -1;
        foreach (sb[i]) if (found < 0 && sb[i].arrive < 0) found = i;
        if (found < 0) begin
          $error("arrival with no lookup driven");
          errors++;
        end else begin
          sb[found].arrive = cycle;
          q_surplus_sum += sb[found].qsurplus;
          e_surplus_sum += sb[found].esurplus;
          queries_sum += sb[found].queries;
          p_exact_at[cycle+2] = p_exact_at.exists(cycle + 2) ? p_exact_at[cycle+2] + sb[found].psurplus :
              sb[found].psurplus;
          if (!sb[found].follow) begin
            for (int i = 0; i < NL; i++) begin
              if (sb[found].queried[i] && (!sb[found].pos[i] || sb[found].amb[i])) begin
                automatic bit [HW-1:0] h = sb[found].lk.hash[i*HW+:HW];
                automatic neg_wait_t n;
                n.word  = hash_word(h);
                n.ready = cycle + LAT_READ;
                neg_wait[hash_bank(h)].push_back(n);
              end
            end
          end
        end
      end
      queries_sum_d3 = queries_sum_d2;
      queries_sum_d2 = queries_sum_d1;
      queries_sum_d1 = queries_sum;

      // statistics
      stat_queries_sum += bf_stat_queries;
      stat_positives_sum += bf_stat_positives;
      stat_bypass_sum += bf_stat_bypass;

      // Parity errors: one per bad read, the lowest bank of a cycle logged
      // and the others counted as drops.
      for (int b = 0; b < NB; b++) bad_count += bad_read_now[b];
      if (bad_count != 0) begin
        for (int b = 0; b < NB; b++) begin
          if (bad_read_now[b]) begin
            exp_rec_bank.push_back(b);
            exp_rec_word.push_back(bad_word_now[b]);
            break;
          end
        end
        bad_reads += bad_count;
        exp_drop_sum += bad_count - 1;
      end
      drop_sum += bf_err_drops;
      if (bf_err_valid) begin
        err_records++;
        if (exp_rec_bank.size() == 0) begin
          $error("error record %h with no bad read before it", bf_err_rec);
          errors++;
        end else begin
          automatic int b = exp_rec_bank.pop_front();
          automatic int w = exp_rec_word.pop_front();
          if (bf_err_rec[31:0] !== {4'd0, 4'd0, 4'd3, 4'd2, 16'd0} || bf_err_rec[63:37+AW] !== '0 ||
              bf_err_rec[36:32] !== 5'(b) || bf_err_rec[37+:AW] !== AW'(w)) begin
            $error("error record %h, expected bank %0d word %0d", bf_err_rec, b, w);
            errors++;
          end
        end
      end
      if (bf_upd_perr_valid && upd_bf_perr_ready) begin
        perr_reports++;
        reported[bf_upd_perr_bank][bf_upd_perr_word] = 1'b1;
        if (!read_bad[bf_upd_perr_bank][bf_upd_perr_word]) begin
          $error("parity report for a word never read bad: bank %0d word %0d", bf_upd_perr_bank,
                 bf_upd_perr_word);
          errors++;
        end
      end
      upd_bf_perr_ready <= ($urandom_range(3) != 0);

      if (sb.size() == 0) last_progress = cycle;
      if (cycle - last_progress > WATCHDOG) begin
        $fatal(1, "watchdog: no result for %0d cycles with %0d lookups outstanding", WATCHDOG,
               sb.size());
      end
    end
  end

  // engine port
  int wr_done_count;
  int bank_writes[NB];
  int init_done_count;
  always @(posedge clk) begin
    if (rst_n) begin
      if (bf_upd_wr_done) wr_done_count++;
      if (bf_upd_init_done) init_done_count++;
      if (bf_upd_wr_done && !upd_bf_wr_req) begin
        $error("write done with no request");
        errors++;
      end
    end
  end

  // lookups already in flight may read a rewritten word before or after the write
  function automatic void widen_outstanding(int bank, int word);
    bit [HW-1:0] h;
    bit hit;
    foreach (sb[n]) begin
      for (int i = 0; i < NL; i++) begin
        h   = sb[n].lk.hash[i*HW+:HW];
        hit = sb[n].queried[i] && hash_bank(h) == bank && hash_word(h) == word;
        if (hit && word_positive(model[bank][word], h) != sb[n].pos[i]) begin
          // an arrived query expected positive may now read negative
          if (sb[n].pos[i] && !sb[n].amb[i] && sb[n].arrive >= 0 && !sb[n].follow) begin
            automatic neg_wait_t w;
            w.word  = word;
            w.ready = (sb[n].arrive + LAT_READ > cycle) ? sb[n].arrive + LAT_READ : cycle;
            neg_wait[bank].push_back(w);
          end
          sb[n].amb[i] = 1'b1;
        end
      end
    end
  endfunction

  task automatic engine_write(int bank, int word, logic [63:0] data, output int wait_cycles);
    int done_before;
    done_before = wr_done_count;
    @(posedge clk);
    upd_bf_wr_req  <= 1'b1;
    upd_bf_wr_bank <= 5'(bank);
    upd_bf_wr_word <= AW'(word);
    upd_bf_wr_data <= data;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 200) $fatal(1, "engine write to bank %0d never completed", bank);
    end while (!bf_upd_wr_done);
    // Lookups accepted before the request dropped may still borrow the old
    // answer from a leader, so the word stays ambiguous for the front-end
    // delay after the write.
    fork
      begin
        repeat (FE_DELAY + 3) @(posedge clk);
        changing[bank][word] = 1'b0;
      end
    join_none
    upd_bf_wr_req <= 1'b0;
    @(posedge clk);
    if (wr_done_count != done_before + 1) begin
      $error("write request gave %0d done pulses", wr_done_count - done_before);
      errors++;
    end
  endtask

  // an engine write of new contents to a word that lookups may be reading
  task automatic rewrite_word(int bank, int word, logic [63:0] data, output int wait_cycles);
    model_old[bank][word] = model[bank][word];
    model[bank][word] = with_parity(data);
    changing[bank][word] = 1'b1;
    widen_outstanding(bank, word);
    engine_write(bank, word, data, wait_cycles);
  endtask

  task automatic load_word(int bank, int word);
    bd_bank = bank;
    bd_word = word;
    ->ev_load_one;
    #1;
  endtask

  task automatic make_bad(int bank, int word);
    if (^model[bank][word] == 1'b0) begin
      model[bank][word][64] = ~model[bank][word][64];
      load_word(bank, word);
      bad_list_bank.push_back(bank);
      bad_list_word.push_back(word);
    end
  endtask

  task automatic compare_arrays(string what);
    bd_mismatch = 0;
    ->ev_compare_all;
    #1;
    if (bd_mismatch != 0) begin
      $error("%s: %0d words differ from the model", what, bd_mismatch);
      errors++;
    end
  endtask

  task automatic clear_read_log();
    for (int b = 0; b < NB; b++) log_count[b] = 0;
  endtask

  function automatic longint reads_total();
    longint n = 0;
    for (int b = 0; b < NB; b++) n += bank_reads[b];
    return n;
  endfunction

  // Every pool is full and every count balances once the stage is empty.
  int drained_checks;
  task automatic check_drained(string where);
    int waiting = 0;
    drained_checks++;
    for (int b = 0; b < NB; b++) waiting += neg_wait[b].size();
    if (p_ret_sum != p_exact_sum + p_neg_lower_sum || p_exact_at.size() != 0 || waiting != 0) begin
      $error(
          "%s: filter stage returned %0d probe-work credits, %0d due; %0d queries never read after arrival",
          where, p_ret_sum, p_exact_sum + p_neg_lower_sum, waiting);
      errors++;
    end
    if (q_pool != QPOOL || e_pool != EPOOL || p_pool != PPOOL) begin
      $error(
          "%s: pools not full after draining: query %0d of %0d, entry %0d of %0d, probe-work %0d of %0d",
          where, q_pool, QPOOL, e_pool, EPOOL, p_pool, PPOOL);
      errors++;
    end
    if (stat_queries_sum != exp_stat_queries || stat_positives_sum != pos_sum_since_reset() ||
        stat_bypass_sum != rob_since_reset()) begin
      $error("%s: statistics queries %0d, positives %0d, bypass %0d; expected %0d, %0d, %0d",
             where, stat_queries_sum, stat_positives_sum, stat_bypass_sum, exp_stat_queries,
             pos_sum_since_reset(), rob_since_reset());
      errors++;
    end
    if (exp_rec_bank.size() != 0 || drop_sum - drop_base != exp_drop_sum - exp_drop_base) begin
      $error("%s: %0d bad reads without a record, %0d drops counted against %0d", where,
             exp_rec_bank.size(), drop_sum - drop_base, exp_drop_sum - exp_drop_base);
      errors++;
    end
  endtask

  // counts since the last reset, for the statistics
  longint pos_base;
  longint rob_base;
  function automatic longint pos_sum_since_reset();
    return pos_sum - pos_base;
  endfunction
  function automatic longint rob_since_reset();
    return rob_count - rob_base;
  endfunction

  task automatic drain(string where = "");
    int n = 0;
    while (sb.size() != 0 || fe_valid.or() != 0 || directed_q.size() != 0 || gen_enable != 0) begin
      @(posedge clk);
      n++;
      if (n > 20000) $fatal(1, "drain did not finish (%s)", where);
    end
    repeat (20) @(posedge clk);
    check_drained(where);
  endtask

  task automatic run_cycles(int mode, int n_cycles);
    gen_mode   = mode;
    gen_enable = 1;
    repeat (n_cycles) @(posedge clk);
    gen_enable = 0;
  endtask

  // lookups per cycle over count acceptances, after a warm-up
  task automatic run_rate(int mode, int count, output real rate);
    longint acc0;
    longint cyc0;
    gen_mode   = mode;
    gen_enable = 1;
    repeat (300) @(posedge clk);
    acc0 = accepted;
    cyc0 = cycle;
    while (accepted - acc0 < count) @(posedge clk);
    rate = real'(accepted - acc0) / real'(cycle - cyc0);
    gen_enable = 0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask


  // checks of one unloaded lookup
  task automatic expect_alone(int id, bit to_rob, int latency, string what);
    if (!fin_latency.exists(id)) begin
      $error("%s: no result", what);
      errors++;
    end else if ((fin_port[id] >= PORT_ROB0) != to_rob || fin_latency[id] != latency) begin
      $error("%s: %s after %0d cycles, expected %s after %0d", what,
             fin_port[id] >= PORT_ROB0 ? "jl_rob" : "a probe port", fin_latency[id],
             to_rob ? "jl_rob" : "a probe port", latency);
      errors++;
    end
  endtask

  // the words a lookup reads, each once, longest length first within a bank
  task automatic expect_reads(lookup_t lk, string what);
    int want_count[NB];
    int seen = 0;
    for (int b = 0; b < NB; b++) want_count[b] = 0;
    for (int i = NL - 1; i >= 0; i--) begin
      if (queried_of(lk) [i]) begin
        automatic bit [HW-1:0] h = lk.hash[i*HW+:HW];
        automatic int b = hash_bank(h);
        automatic int w = hash_word(h);
        automatic bit dup = 1'b0;
        for (int i2 = NL - 1; i2 > i; i2--) begin
          automatic bit [HW-1:0] h2 = lk.hash[i2*HW+:HW];
          if (queried_of(lk) [i2] && hash_bank(h2) == b && hash_word(h2) == w) dup = 1'b1;
        end
        if (!dup) begin
          if (want_count[b] >= log_count[b] || log_word[b][want_count[b]] != w) begin
            $error("%s: bank %0d read %0d words, expected word %0d (length %0d) as read %0d", what,
                   b, log_count[b], w, 17 + i, want_count[b] + 1);
            errors++;
          end
          want_count[b]++;
        end
      end
    end
    for (int b = 0; b < NB; b++) begin
      if (log_count[b] != want_count[b]) begin
        $error("%s: bank %0d read %0d words, expected %0d", what, b, log_count[b], want_count[b]);
        errors++;
      end
    end
  endtask

  // directed cases that ran to their end
  int latency_done;
  int full_queue_done;
  int fill_done;
  int identical_done;
  int follower_span_done;
  int split_done;
  int parity_split_done;
  int reset_done;
  int busy_write_done;

  // bank and word of queries chosen so that no two share a bank
  task automatic latency_checks();
    string what;
    int banks[NB];
    lookup_t lk;
    int id;
    int lengths[$];

    // probe ports, both parities and both families
    for (int n = 0; n < 4; n++) begin
      automatic bit family = n >= 2;
      shuffle_banks(banks);
      lk = blank_lookup(family);
      for (int k = 0; k < 6; k++) begin
        automatic int length = family ? $urandom_range(NL - 1) : $urandom_range(15);
        while (lk.mask[length]) length = family ? $urandom_range(NL - 1) : $urandom_range(15);
        lk = with_query(lk, length, banks[k], $urandom_range(WORDS - 1), k == 0);
      end
      if (model_lookup(lk).pos == '0) $fatal(1, "latency case without a positive length");
      clear_read_log();
      id = send(lk);
      drain("latency to a probe port");
      expect_alone(id, 0, LAT_PRB, "unloaded lookup to a probe port");
      expect_reads(lk, "unloaded lookup to a probe port");
    end

    // every query negative
    shuffle_banks(banks);
    lk = blank_lookup(1'b1);
    for (int k = 0; k < 8; k++)
      lk = with_query(lk, 5 * k + 2, banks[k], $urandom_range(WORDS - 1), 0);
    if (model_lookup(lk).pos != '0) $fatal(1, "negative latency case with a positive length");
    clear_read_log();
    id = send(lk);
    drain("latency to jl_rob");
    expect_alone(id, 1, LAT_ROB, "unloaded lookup with every query negative");
    expect_reads(lk, "unloaded lookup with every query negative");

    // no query: empty mask, uncorrectable entry, IPv4 with only upper mask bits
    for (int n = 0; n < 3; n++) begin
      lk = blank_lookup(n == 2 ? 1'b0 : 1'b1);
      if (n == 1) begin
        lk.mask = 48'h0000_0F0F_00F1;
        lk.unc  = 1'b1;
      end
      if (n == 2) lk.mask = 48'hFFFF_FFFF_0000;
      clear_read_log();
      id = send(lk);
      drain("latency without a query");
      expect_alone(id, 1, LAT_NONE, "unloaded lookup without a query");
      expect_reads(lk, "unloaded lookup without a query");
    end

    // Two and three words in one bank: one cycle more for each further word.
    // Each case runs twice, one stream position apart, so that the longer
    // length is once in an even and once in an odd lane.
    for (int round = 0; round < 4; round++) begin
      automatic int extra = 1 + round / 2;
      if (round % 2 != 0) shift_stream();
      shuffle_banks(banks);
      lk = blank_lookup(1'b1);
      lengths.delete();
      for (int k = 0; k < 5; k++) lengths.push_back(9 * k + $urandom_range(8));
      for (int k = 0; k < 5; k++) begin
        automatic int b = (k <= extra) ? banks[0] : banks[k];
        automatic int w = (k <= extra) ? 100 * k + $urandom_range(99) : $urandom_range(WORDS - 1);
        lk = with_query(lk, lengths[k], b, w, k == 4);
      end
      clear_read_log();
      id = send(lk);
      drain("latency with words in one bank");
      what = $sformatf("unloaded lookup with %0d words in one bank", extra + 1);
      expect_alone(id, 0, LAT_PRB + extra, what);
      expect_reads(lk, what);
    end
    latency_done = 1;
  endtask

  // one lookup with one query, which moves the stream position by one
  task automatic shift_stream();
    lookup_t lk = blank_lookup(1'b0);
    lk = with_query(lk, 3, $urandom_range(NB - 1), $urandom_range(WORDS - 1), -1);
    void'(send(lk));
    drain("stream position");
  endtask

  // many queries to one bank: the bank queue fills and the lane heads wait
  task automatic full_queue_checks();
    lookup_t lk;
    int id;
    int b = $urandom_range(NB - 1);
    int ids[$];
    for (int shift = 0; shift < 2; shift++) begin
      if (shift != 0) shift_stream();
      lk = blank_lookup(1'b1);
      for (int k = 0; k < 20; k++) lk = with_query(lk, 2 * k + 1, b, 37 * k + 5, k % 7 == 0);
      clear_read_log();
      id = send(lk);
      drain("full bank queue");
      expect_alone(id, 0, LAT_PRB + 19, "lookup with 20 words in one bank");
      expect_reads(lk, "lookup with 20 words in one bank");
      $display("lookup with 20 words in one bank: %0d cycles to its probe port", fin_latency[id]);
    end

    // several such lookups back to back, and short ones behind them
    for (int n = 0; n < 6; n++) begin
      lk = blank_lookup(1'b1);
      for (int k = 0; k < 24; k++) lk = with_query(lk, 2 * k, b, $urandom_range(WORDS - 1), -1);
      ids.push_back(send(lk));
    end
    for (int n = 0; n < 20; n++) begin
      lk = blank_lookup(1'($urandom_range(1)));
      lk =
          with_query(lk, $urandom_range(15), $urandom_range(NB - 1), $urandom_range(WORDS - 1), -1);
      ids.push_back(send(lk));
    end
    drain("full bank queue, back to back");
    full_queue_done = 1;
  endtask

  // 48-length lookups that fill the query credits, then the ring
  task automatic fill_checks();
    longint qs0;
    longint es0;
    longint q_fill;
    longint e_fill;
    lookup_t lk;
    int b = $urandom_range(NB - 1);

    // queries on two banks: the lanes back up and the query credits run out
    slow_bank[0] = $urandom_range(NB - 1);
    slow_bank[1] = (slow_bank[0] + 1 + $urandom_range(NB - 2)) % NB;
    qs0 = q_stalls;
    es0 = e_stalls;
    q_pool_min = QPOOL;
    run_cycles(MODE_SLOW48, 1500);
    drain("query credits full");
    q_fill = q_stalls - qs0;
    $display(
        "48-length lookups on two banks: %0d cycles waiting for query credits, fewest free %0d",
        q_fill, q_pool_min);
    if (q_fill == 0 || q_pool_min >= QMIN) begin
      $error("48-length lookups on two banks never ran out of query credits");
      errors++;
    end

    // A leader whose 48 queries all read one bank, and identical lookups
    // behind it. Followers take one entry and no query, so they fill the
    // ring while the leader waits for its bank.
    for (int round = 0; round < 3; round++) begin
      es0 = e_stalls;
      e_pool_min = EPOOL;
      fixed_lk = blank_lookup(1'b1);
      for (int i = 0; i < NL; i++) fixed_lk = with_query(fixed_lk, i, b, 50 * i + round, i == 7);
      void'(send(fixed_lk));
      run_cycles(MODE_IDENTICAL, 300);
      drain("ring full");
      e_fill = e_stalls - es0;
      $display(
          "followers behind a 48-query leader on one bank: %0d cycles waiting for entry credits, fewest free %0d",
          e_fill, e_pool_min);
      if (e_fill == 0 || e_pool_min >= EMIN) begin
        $error("followers behind a slow leader never filled the ring");
        errors++;
      end
    end

    // both at once: slow 48-length lookups between bursts of followers
    for (int n = 0; n < 10; n++) begin
      run_cycles(MODE_SLOW48, 40);
      fixed_lk = blank_lookup(1'b1);
      for (int i = 0; i < NL; i++)
      fixed_lk = with_query(fixed_lk, i, slow_bank[i%2], 64 * i + n, -1);
      run_cycles(MODE_IDENTICAL, 60);
    end
    drain("credits and ring full");
    fill_done = 1;
  endtask

  // a stream of identical lookups: only the first reads the filter
  task automatic identical_stream_checks();
    longint reads0;
    longint fol0;
    longint acc0;
    int banks[NB];
    int flip_bank;
    int flip_word;
    shuffle_banks(banks);
    fixed_lk = blank_lookup(1'b1);
    for (int k = 0; k < 5; k++)
      fixed_lk = with_query(fixed_lk, 9 * k + 3, banks[k], $urandom_range(WORDS - 1), k < 2);
    flip_bank = hash_bank(fixed_lk.hash[3*HW+:HW]);
    flip_word = hash_word(fixed_lk.hash[3*HW+:HW]);
    reads0 = reads_total();
    fol0 = follower_count;
    acc0 = accepted;
    gen_mode = MODE_IDENTICAL;
    gen_enable = 1;
    while (accepted - acc0 < 500) @(posedge clk);
    // A follower must keep its leader's answer even when the word changes
    // under it without an engine write, since it reads nothing.
    model[flip_bank][flip_word] = with_parity(~model[flip_bank][flip_word][63:0]);
    load_word(flip_bank, flip_word);
    while (accepted - acc0 < 1000) @(posedge clk);
    gen_enable = 0;
    drain("1,000 identical lookups");
    model[flip_bank][flip_word] = with_parity(~model[flip_bank][flip_word][63:0]);
    load_word(flip_bank, flip_word);
    $display("1,000 identical lookups: %0d followers, %0d filter reads", follower_count - fol0,
             reads_total() - reads0);
    if (reads_total() - reads0 != 5 || follower_count - fol0 < accepted - acc0 - 1) begin
      $error(
          "1,000 identical lookups read %0d words with %0d followers, expected 5 reads and %0d followers",
          reads_total() - reads0, follower_count - fol0, accepted - acc0 - 1);
      errors++;
    end
    identical_done = 1;
  endtask

  // a follower behind a leader whose queries span several cycles
  task automatic follower_span_checks();
    int banks[NB];
    longint reads0;
    int lead_id;
    int fol_id;
    int checked = 0;
    for (int gap = 0; gap <= 8; gap++) begin
      for (int positive = 0; positive < 2; positive++) begin
        shuffle_banks(banks);
        fixed_lk = blank_lookup(1'b1);
        for (int i = 0; i < NL; i++) begin
          automatic int b = (i % 4 == 0) ? banks[0] : banks[1+i%31];
          fixed_lk = with_query(fixed_lk, i, b, 30 * i + gap, (positive != 0 && i == 20) ? 1 : 0);
        end
        if ((model_lookup(fixed_lk).pos != '0) != (positive != 0))
          $fatal(1, "follower case not as planned: positives %h", model_lookup(fixed_lk).pos);
        reads0  = reads_total();
        lead_id = send(fixed_lk);
        wait_cycles(gap);
        fol_id = send(fixed_lk);
        void'(send(fixed_lk));
        drain("follower behind a split leader");
        if (reads_total() - reads0 != 48) begin
          $error("leader with followers read %0d words, expected 48", reads_total() - reads0);
          errors++;
        end
        if (!fin_pos.exists(fol_id) || fin_pos[fol_id] != fin_pos[lead_id]) begin
          $error("follower %0d cycles behind its leader: positives %h, leader %h", gap,
                 fin_pos[fol_id], fin_pos[lead_id]);
          errors++;
        end
        checked++;
      end
    end
    follower_span_done = checked;
  endtask

  // probe-work credits of a lookup split over cycles, and the carry
  task automatic split_credit_checks();
    int banks[NB];
    lookup_t lk;
    int id;
    longint arrive;
    longint leave;
    int p_total = 0;
    int p_first;
    longint full0;
    lookup_t a;

    shuffle_banks(banks);
    lk = blank_lookup(1'b1);
    for (int i = 0; i < 40; i++) begin
      automatic int bank = (i < 4) ? banks[0] : banks[1+i%31];
      lk = with_query(lk, i, bank, 10 * i + 1, (i == 2 || i == 17 || i == 33) ? 1 : 0);
    end
    q_ret_at.delete();
    e_ret_at.delete();
    p_ret_at.delete();
    log_returns = 1'b1;
    id = send(lk);
    drain("split lookup credits");
    log_returns = 1'b0;
    // The 8 unqueried credits come two cycles after arrival, and the 37
    // negative answers from the first answers to the release.
    arrive = fin_arrive[id];
    leave = arrive + fin_latency[id];
    p_first = 0;
    foreach (p_ret_at[t]) begin
      p_total += p_ret_at[t];
      if (t == arrive + 2) p_first += p_ret_at[t];
      if (p_ret_at[t] != 0 && t != arrive + 2 && (t < arrive + LAT_ANSWER + 2 || t > leave)) begin
        $error("split lookup: %0d probe-work credits at cycle %0d, it arrived at 0 and left at %0d",
               p_ret_at[t], t - arrive, leave - arrive);
        errors++;
      end
    end
    if (p_total != 48 - $countones(fin_pos[id]) || p_first != 48 - 40 || fin_pos[id] == '0) begin
      $error(
          "split lookup with 40 lengths, %0d positive: %0d probe-work credits, %0d of them two cycles after arrival; expected %0d and 8",
          $countones(fin_pos[id]), p_total, p_first, 48 - $countones(fin_pos[id]));
      errors++;
    end

    // A 48-length leader whose answers all test negative, eight of them in
    // one bank, and ten followers behind it. The followers leave two a
    // cycle once the leader is complete, each returning 48, while empty IPv6
    // lookups arrive behind them with 48 each, so the port carries its most
    // and the excess waits in the carry.
    full0 = p_ret_full_cycles;
    for (int n = 0; n < 60; n++) begin
      shuffle_banks(banks);
      a = blank_lookup(1'b1);
      for (int i = 0; i < NL; i++) begin
        automatic int slow = (i < 8) ? banks[0] : banks[1+i%31];
        a = with_query(a, i, slow, 16 * i + n, 0);
      end
      for (int k = 0; k < 11; k++) void'(send(a));
      for (int k = 0; k < 16; k++) void'(send(blank_lookup(1'b1)));
    end
    drain("probe-work carry");
    $display("probe-work returns: %0d cycles at %0d, most owed at once %0d",
             p_ret_full_cycles - full0, PRET_MAX, p_owed_max);
    if (p_ret_full_cycles == full0) begin
      $error("no cycle returned %0d probe-work credits, so the carry was not exercised", PRET_MAX);
      errors++;
    end
    split_done = 1;
  endtask

  // probe-work returns of one lookup, or a leader and its follower, on an idle stage
  task automatic expect_returns(string what, longint arrive, int want[int]);
    foreach (p_ret_at[t]) begin
      automatic int offset = int'(t - arrive);
      automatic int expected = want.exists(offset) ? want[offset] : 0;
      if (p_ret_at[t] != expected) begin
        $error("%s: %0d probe-work credits at t+%0d, expected %0d", what, p_ret_at[t], offset, expected);
        errors++;
      end
    end
    foreach (want[offset]) begin
      if (!p_ret_at.exists(arrive + offset)) begin
        $error("%s: t+%0d not seen", what, offset);
        errors++;
      end
    end
  endtask

  // Exact return cycles of lone lookups whose queries are all in different
  // banks, so every answer is in its answer register at once. Positive
  // answers of one port's eight banks are taken one a cycle, and the lookup
  // leaves a cycle later for each one that waits.
  int lone_done;
  task automatic lone_credit_checks();
    int banks[NB];
    int want[int];
    int groups[4];
    int id;
    int lead;
    int most;
    lookup_t lk;
    string what;

    // the example of the design: A with 10 lengths in 10 banks and its follower B
    for (int all_negative = 0; all_negative < 2; all_negative++) begin
      shuffle_banks(banks);
      lk = blank_lookup(1'b1);
      for (int k = 0; k < 10; k++)
        lk = with_query(lk, 4 * k + 3, banks[k], $urandom_range(WORDS - 1), (k == 6 && all_negative == 0));
      p_ret_at.delete();
      log_returns = 1'b1;
      lead = send(lk);
      id = send(lk);
      drain("leader and follower credits");
      log_returns = 1'b0;
      want.delete();
      want[2] = 38;
      want[3] = 38;
      want[LAT_ANSWER+2] = all_negative ? 20 : 18;
      what = all_negative ? "leader and follower, 10 negative lengths" :
          "leader and follower, 9 negative lengths and 1 positive";
      expect_returns(what, fin_arrive[lead], want);
      expect_alone(lead, all_negative != 0, all_negative ? LAT_ROB : LAT_PRB, what);
      if (!fin_latency.exists(id) || fin_arrive[id] + fin_latency[id] != fin_arrive[lead] + fin_latency[lead]) begin
        $error("%s: the follower did not leave with its leader", what);
        errors++;
      end
    end

    // A negative answer returns two cycles after it is in its answer
    // register, also when its lookup waits behind a slower head. A has eight
    // positive lengths in one bank, B arrives a cycle later with ten negative
    // lengths in ten other banks and leaves with A.
    for (int round = 0; round < 4; round++) begin
      automatic lookup_t a = blank_lookup(1'b1);
      shuffle_banks(banks);
      for (int k = 0; k < 8; k++) a = with_query(a, 40 + k, banks[0], 300 * k + round, 1);
      lk = blank_lookup(1'b1);
      for (int k = 0; k < 10; k++) lk = with_query(lk, 3 * k + round, banks[k+1], $urandom_range(WORDS - 1), 0);
      p_ret_at.delete();
      log_returns = 1'b1;
      lead = send(a);
      id = send(lk);
      drain("negative answers behind a slow head");
      log_returns = 1'b0;
      want.delete();
      want[2] = 40;
      want[3] = 38;
      want[LAT_ANSWER+3] = 10;
      expect_returns("ten negative answers behind a head with eight positive lengths in one bank", fin_arrive[lead],
                     want);
      if (fin_arrive[id] + fin_latency[id] <= fin_arrive[lead] + LAT_ANSWER + 3)
        $fatal(1, "the lookup behind the slow head left at t+%0d, before its returns could be told apart",
               fin_arrive[id] + fin_latency[id] - fin_arrive[lead]);
    end

    // positives spread over the banks, or stacked in the banks of one group
    for (int round = 0; round < 24; round++) begin
      automatic int count = 6 + $urandom_range(26);
      automatic int positives = (round < 8) ? round + 1 : $urandom_range(count);
      automatic bit family = (round % 5 != 4);
      shuffle_banks(banks);
      // the first rounds put 1 to 8 positives into banks of one port
      if (round < 8) begin
        automatic int g = $urandom_range(3);
        for (int k = 0; k < 8; k++) banks[k] = 8 * g + k;
        for (int k = 8; k < NB; k++) banks[k] = (8 * g + k) % NB;
      end
      if (!family && count > 16) count = 16;
      if (positives > count) positives = count;
      lk = blank_lookup(family);
      foreach (groups[g]) groups[g] = 0;
      for (int k = 0; k < count; k++) begin
        lk = with_query(lk, family ? 47 - k : 15 - k, banks[k], $urandom_range(WORDS - 1), k < positives);
        if (k < positives) groups[banks[k]/8]++;
      end
      if ($countones(model_lookup(lk).pos) != positives) $fatal(1, "lone lookup not as planned");
      most = 0;
      foreach (groups[g]) if (groups[g] > most) most = groups[g];
      p_ret_at.delete();
      log_returns = 1'b1;
      id = send(lk);
      drain("lone lookup credits");
      log_returns = 1'b0;
      want.delete();
      want[2] = reserve_q(family) - count;
      want[LAT_ANSWER+2] = count - positives;
      what = $sformatf("lone lookup with %0d lengths, %0d positive, at most %0d on one positive port", count,
                       positives, most);
      expect_returns(what, fin_arrive[id], want);
      // up to four positive answers of a cycle take the four ports at once,
      // and each further four wait one more cycle, whatever their banks
      expect_alone(id, positives == 0, positives == 0 ? LAT_ROB : LAT_PRB + (positives + 3) / 4 - 1, what);
    end

    // no query: the whole reservation two cycles after arrival
    for (int n = 0; n < 3; n++) begin
      lk = blank_lookup(n != 0);
      if (n == 2) begin
        lk.mask = 48'h0000_00F0_F00F;
        lk.unc  = 1'b1;
      end
      p_ret_at.delete();
      log_returns = 1'b1;
      id = send(lk);
      drain("lone lookup without a query");
      log_returns = 1'b0;
      want.delete();
      want[2] = reserve_q(lk.family);
      expect_returns($sformatf("lone IPv%0d lookup without a query", lk.family ? 6 : 4), fin_arrive[id], want);
    end
    // An IPv4 lookup whose last answer is a positive one, taken by an idle
    // positive port in the cycle it is in its answer register, with a
    // follower behind it: both must carry the positive length.
    for (int round = 0; round < 4; round++) begin
      lk = blank_lookup(1'b0);
      lk = with_query(lk, 7, (3 + 8 * round) % NB, $urandom_range(WORDS - 1), 0);
      lk = with_query(lk, 3, (9 + 8 * round) % NB, $urandom_range(WORDS - 1), 1);
      p_ret_at.delete();
      log_returns = 1'b1;
      lead = send(lk);
      id = send(lk);
      drain("last answer positive, follower behind");
      log_returns = 1'b0;
      want.delete();
      want[2] = 14;
      want[3] = 14;
      want[LAT_ANSWER+2] = 2;
      what = "IPv4 lookup whose last answer is positive, with a follower";
      expect_returns(what, fin_arrive[lead], want);
      expect_alone(lead, 0, LAT_PRB, what);
      if (!fin_pos.exists(id) || fin_pos[lead] != 48'h8 || fin_pos[id] != 48'h8) begin
        $error("%s: positives %h and %h, expected length 20 in both", what, fin_pos[lead],
               fin_pos.exists(id) ? fin_pos[id] : '0);
        errors++;
      end
    end

    // The ring drained, one lookup without a query that leaves at once,
    // then an IPv6 lookup of 20 queries with five words in one bank, whose
    // answers come over five cycles. It must leave only with all of them,
    // with its positives at their own lengths.
    for (int round = 0; round < 6; round++) begin
      automatic lookup_t z = blank_lookup(1'b1);
      shuffle_banks(banks);
      lk = blank_lookup(1'b1);
      for (int k = 0; k < 20; k++) begin
        automatic int b = (k < 5) ? banks[0] : banks[k-4];
        automatic int w = (k < 5) ? 200 * k + round : $urandom_range(WORDS - 1);
        lk = with_query(lk, 2 * k + (round % 3), b, w, (k == 2 || k == 11 || k == 19) ? 1 : 0);
      end
      if (round >= 3) void'(send(z));
      lead = send(z);
      if (round % 2 != 0) wait_cycles(1 + round / 2);
      id = send(lk);
      drain("a lookup without a query ahead of a split lookup");
      what = $sformatf("20-query lookup behind a lookup without a query, round %0d", round);
      expect_alone(lead, 1, LAT_NONE, {what, ", the lookup without a query"});
      expect_alone(id, 0, LAT_PRB + 4, what);
      if (!fin_pos.exists(id) || fin_pos[id] != model_lookup(lk).pos) begin
        $error("%s: positives %h, expected %h", what, fin_pos.exists(id) ? fin_pos[id] : '0,
               model_lookup(lk).pos);
        errors++;
      end
    end
    lone_done = 1;
  endtask

  // Lookups of 48 lengths that all test positive, from words with every bit
  // set or with bad parity, so that the four positive ports carry the run.
  task automatic all_positive_run(bit bad_parity, int count, output real rate);
    for (int b = 0; b < NB; b++) begin
      full_words[b].delete();
      for (int n = 0; n < 4; n++) begin
        automatic int w = (1000 + 37 * n + 5 * b + (bad_parity ? 2000 : 0)) % WORDS;
        if (bad_parity) begin
          model[b][w] = with_parity(rand_word(50));
          make_bad(b, w);
        end else begin
          model[b][w] = with_parity('1);
          load_word(b, w);
        end
        full_words[b].push_back(w);
      end
    end
    // From an empty stage every released positive length went through one
    // of the four positive ports since the start.
    begin
      automatic longint pos0 = pos_sum;
      automatic longint cycle0 = cycle;
      automatic bit watch = 1'b1;
      automatic longint most = 0;
      fork
        while (watch) begin
          @(posedge clk);
          #1;
          if (pos_sum - pos0 - 4 * (cycle - cycle0) > most) most = pos_sum - pos0 - 4 * (cycle - cycle0);
        end
      join_none
      run_rate(MODE_ALLPOS, count, rate);
      drain(bad_parity ? "48 positive lengths from bad words" : "48 positive lengths from full words");
      watch = 1'b0;
      @(posedge clk);
      if (most > 0) begin
        $error("48 positive lengths: %0d more positive answers released than four ports carry since the start",
               most);
        errors++;
      end
    end
  endtask

  // A bank answering a group of queries on one word does not read until the
  // group is nearly answered, so its RAM has free cycles even while queries
  // wait. An engine write must take one of them rather than wait for the
  // urgency after JL_HOLD_WAIT (16) cycles.
  task automatic busy_bank_write_checks(ref int max_wait);
    lookup_t lk;
    int wait_count;
    int longest = 0;
    int b = $urandom_range(NB - 1);
    int hot = $urandom_range(WORDS - 1);
    for (int n = 0; n < 300; n++) begin
      lk = blank_lookup(1'b1);
      for (int i = 0; i < 6; i++) lk = with_query(lk, 7 * i + 1, b, hot, -1);
      void'(send(lk));
    end
    wait_cycles(40);
    for (int n = 0; n < 8; n++) begin
      automatic int w = (hot + 1 + $urandom_range(WORDS - 2)) % WORDS;
      engine_write(b, w, model[b][w][63:0], wait_count);
      if (wait_count > longest) longest = wait_count;
      wait_cycles(3);
    end
    if (directed_q.size() == 0) $fatal(1, "busy bank case ran out of lookups");
    drain("engine writes to a bank answering groups");
    $display("engine writes to a bank answering groups: longest %0d cycles", longest);
    if (longest >= 16) begin
      $error("engine write to a bank with free RAM cycles waited %0d cycles", longest);
      errors++;
    end
    if (longest > max_wait) max_wait = longest;
    busy_write_done = 1;
  endtask

  // A write request still up in the cycle after its done is not taken
  // again, and the next request is written, with a bank busy reading for
  // lookups.
  int held_done;
  task automatic held_request_checks();
    lookup_t lk;
    int b = $urandom_range(NB - 1);
    int words[2];
    logic [63:0] data[2];
    int writes0;
    int done0;
    int n;
    for (int k = 0; k < 2; k++) begin
      words[k] = 500 + 700 * k + $urandom_range(99);
      data[k] = {$urandom, $urandom};
    end
    for (int r = 0; r < 4; r++) begin
      for (int i = 0; i < 200; i++) begin
        lk = blank_lookup(1'b1);
        for (int q = 0; q < 6; q++) lk = with_query(lk, 8 * q + 1, b, 2000 + 10 * i + q, -1);
        void'(send(lk));
      end
      wait_cycles(30);
      writes0 = bank_writes[b];
      done0 = wr_done_count;
      @(posedge clk);
      upd_bf_wr_req  <= 1'b1;
      upd_bf_wr_bank <= 5'(b);
      upd_bf_wr_word <= AW'(words[0]);
      upd_bf_wr_data <= data[0];
      n = 0;
      do begin
        @(posedge clk);
        n++;
        if (n > 200) $fatal(1, "held request case: first write never done");
      end while (!bf_upd_wr_done);
      // the request stays up for the cycle after done, drops for one cycle
      // and rises again for another word
      @(posedge clk);
      upd_bf_wr_req <= 1'b0;
      @(posedge clk);
      upd_bf_wr_req  <= 1'b1;
      upd_bf_wr_word <= AW'(words[1]);
      upd_bf_wr_data <= data[1];
      n = 0;
      do begin
        @(posedge clk);
        n++;
        if (n > 200) $fatal(1, "held request case: second write never done");
      end while (!bf_upd_wr_done);
      upd_bf_wr_req <= 1'b0;
      for (int k = 0; k < 2; k++) model[b][words[k]] = with_parity(data[k]);
      wait_cycles(40);
      if (bank_writes[b] - writes0 != 2 || wr_done_count - done0 != 2) begin
        $error("a request held a cycle after done, then another: %0d RAM writes and %0d done pulses, expected 2 and 2",
               bank_writes[b] - writes0, wr_done_count - done0);
        errors++;
      end
      if (directed_q.size() == 0) $fatal(1, "held request case ran out of lookups");
      drain("a write request held a cycle after done");
      compare_arrays("a write request held a cycle after done");
      data[0] = {$urandom, $urandom};
      data[1] = {$urandom, $urandom};
    end
    held_done = 1;
  endtask

  // Parity errors and engine writes while lookups' queries are split over
  // cycles: four words of one bank, two of them bad, read by 48-length
  // lookups, with writes to those words while the lookups wait.
  task automatic parity_split_checks(ref int max_wait);
    int banks[NB];
    int words[4];
    int wait_count;
    int rec0;
    longint drop0;
    lookup_t lk;
    shuffle_banks(banks);
    for (int k = 0; k < 4; k++) words[k] = 200 * k + $urandom_range(199);
    make_bad(banks[0], words[0]);
    make_bad(banks[0], words[1]);
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 12; n++) begin
        lk = blank_lookup(1'b1);
        for (int i = 0; i < NL; i++) begin
          automatic int bank = (i < 4) ? banks[0] : banks[1+i%31];
          automatic int word = (i < 4) ? words[i] : $urandom_range(WORDS - 1);
          lk = with_query(lk, i, bank, word, (i < 4) ? -1 : int'($urandom_range(9) == 0));
        end
        void'(send(lk));
      end
      wait_cycles(6);
      rewrite_word(banks[0], words[2+round%2], rand_word(60), wait_count);
      if (wait_count > max_wait) max_wait = wait_count;
      if (round == 2) begin
        rewrite_word(banks[0], words[1], rand_word(60), wait_count);
        if (wait_count > max_wait) max_wait = wait_count;
      end
      drain("parity and writes on split lookups");
    end

    // one lookup on four bad words of one bank: four records, no drop
    lk = blank_lookup(1'b1);
    for (int k = 0; k < 4; k++) begin
      words[k] = 300 * k + $urandom_range(299);
      make_bad(banks[5], words[k]);
      lk = with_query(lk, 10 * k + 4, banks[5], words[k], -1);
    end
    rec0  = err_records;
    drop0 = drop_sum;
    void'(send(lk));
    drain("four bad words in one bank");
    if (err_records - rec0 != 4 || drop_sum != drop0) begin
      $error("four bad words of one bank read by one lookup gave %0d records and %0d drops",
             err_records - rec0, drop_sum - drop0);
      errors++;
    end
    parity_split_done = 1;
  endtask

  // reset in the middle of a stream of one address
  task automatic reset_checks();
    int banks[NB];
    int id;
    longint reads0;
    int fb;
    int fw;
    bit [NL-1:0] old_pos;
    shuffle_banks(banks);
    fixed_lk = blank_lookup(1'b1);
    for (int k = 0; k < 4; k++)
      fixed_lk = with_query(fixed_lk, 11 * k + 2, banks[k], $urandom_range(WORDS - 1), 1);
    gen_mode   = MODE_IDENTICAL;
    gen_enable = 1;
    wait_cycles(200);
    old_pos = last_pos;

    // the words change while in reset, so a lookup that followed would
    // answer with the old positives
    apply_reset_begin();
    for (int k = 0; k < 4; k++) begin
      fb = hash_bank(fixed_lk.hash[(11*k+2)*HW+:HW]);
      fw = hash_word(fixed_lk.hash[(11*k+2)*HW+:HW]);
      model[fb][fw] = with_parity(k == 0 ? '1 : '0);
      load_word(fb, fw);
    end
    force_same = 1;
    gen_enable = 0;
    reads0 = reads_total();
    apply_reset_end(1'b0);
    id = send(fixed_lk);
    wait_cycles(30);
    if (!fin_port.exists(id) || reads_total() - reads0 != 4 || fin_pos[id] == old_pos) begin
      $error("first lookup after reset: %0d reads, positives %h, before reset %h",
             reads_total() - reads0, fin_pos.exists(id) ? fin_pos[id] : '0, old_pos);
      errors++;
    end

    // traffic resumes
    run_cycles(MODE_IDENTICAL, 200);
    drain("identical stream after reset");
    run_cycles(MODE_ORDINARY, 1000);
    drain("ordinary traffic after reset");
    compare_arrays("after reset");

    // reset with the lanes, banks and ring full of 48-length lookups
    gen_mode   = MODE_LEN48;
    gen_enable = 1;
    wait_cycles(300);
    apply_reset_begin();
    gen_enable = 0;
    apply_reset_end(1'b0);
    run_cycles(MODE_ORDINARY, 1000);
    drain("traffic after a reset under load");

    // a lookup and an engine write in the first cycle after reset
    apply_reset_begin();
    shuffle_banks(banks);
    inject_lk = blank_lookup(1'b1);
    for (int k = 0; k < 5; k++)
      inject_lk = with_query(inject_lk, 7 * k + 1, banks[k], $urandom_range(WORDS - 1), k == 3);
    inject_id = next_id++;
    upd_bf_wr_bank <= 5'(banks[0]);
    upd_bf_wr_word <= AW'((hash_word(inject_lk.hash[1*HW+:HW]) + 1) % WORDS);
    upd_bf_wr_data <= 64'h0123_4567_89AB_CDEF;
    model[banks[0]][(hash_word(inject_lk.hash[1*HW+:HW])+1)%WORDS] =
        with_parity(64'h0123_4567_89AB_CDEF);
    apply_reset_end(1'b1);
    upd_bf_wr_req <= 1'b1;
    begin
      automatic int n = 0;
      while (!bf_upd_wr_done) begin
        @(posedge clk);
        n++;
        if (n > 100) $fatal(1, "engine write in the first cycle after reset never completed");
      end
    end
    upd_bf_wr_req <= 1'b0;
    drain("access in the first cycle after reset");
    if (!fin_latency.exists(inject_id) || fin_latency[inject_id] != LAT_PRB) begin
      $error("lookup in the first cycle after reset: %s", fin_latency.exists(inject_id) ? $sformatf
             ("%0d cycles, expected %0d", fin_latency[inject_id], LAT_PRB) : "no result");
      errors++;
    end
    compare_arrays("engine write in the first cycle after reset");
    run_cycles(MODE_ORDINARY, 500);
    drain("traffic after the second reset");
    reset_done = 1;
  endtask

  task automatic apply_reset_begin();
    @(negedge clk);
    rst_n = 1'b0;
    rst_n_next = 1'b0;
    upd_bf_wr_req <= 1'b0;
    lost += sb.size();
    foreach (fe_valid[i]) lost += fe_valid[i];
    repeat (4) @(posedge clk);
    pos_base = pos_sum;
    rob_base = rob_count;
    drop_base = drop_sum;
    exp_drop_base = exp_drop_sum;
  endtask

  // Releases on a clock edge. With inject set, the first cycle out of
  // reset carries a lookup.
  task automatic apply_reset_end(bit inject);
    @(negedge clk);
    rst_n_next   = 1'b1;
    inject_valid = inject;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
  endtask

  initial begin
    real rate_ordinary;
    real rate_identical;
    real rate_public;
    real rate_len32;
    real rate_len48;
    real rate_parity;
    real rate_negative;
    real rate_allpos;
    real rate_badpos;
    real rate_same[5];
    int wait_count;
    int max_wait;
    int init_cycles;
    int init_write_done;
    int seed;
    int multi_bank_checks;
    int blocked_checks;
    bit have_lengths;
    string lengths_path;
    gen_enable = 0;
    gen_mode = MODE_ORDINARY;
    next_slot = 0;
    next_id = 1;
    errors = 0;
    max_wait = 0;
    multi_bank_checks = 0;
    blocked_checks = 0;
    latency_min_prb = 1000;
    latency_min_rob = 1000;
    q_pool_min = QPOOL;
    e_pool_min = EPOOL;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("QUERIED_LENGTHS=%s", lengths_path)) lengths_path = DEFAULT_LENGTHS;
    have_lengths = read_distribution(lengths_path);
    if (!have_lengths) begin
      $error("cannot read the queried-length distribution %s", lengths_path);
      errors++;
    end

    // garbage in the arrays before initialisation
    for (int b = 0; b < NB; b++) begin
      for (int w = 0; w < WORDS; w++) model[b][w] = 65'({$urandom, $urandom, $urandom});
    end
    ->ev_load_all;
    #1;
    rst_n_next = 1'b0;
    repeat (5) @(posedge clk);
    rst_n_next = 1'b1;
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Initialisation writes every word to zero. An engine write that
    // arrives while it runs waits for it to end, so its word keeps the data.
    upd_bf_init_req <= 1'b1;
    init_cycles = 0;
    init_write_done = -1;
    fork
      begin
        repeat (100) @(posedge clk);
        upd_bf_wr_bank <= 5'd9;
        upd_bf_wr_word <= AW'(WORDS - 3);
        upd_bf_wr_data <= 64'hFEDC_BA98_7654_3210;
        upd_bf_wr_req  <= 1'b1;
        do @(posedge clk); while (!bf_upd_wr_done);
        init_write_done = init_cycles;
        upd_bf_wr_req <= 1'b0;
      end
    join_none
    do begin
      @(posedge clk);
      init_cycles++;
      if (init_cycles > WORDS + 100) $fatal(1, "init did not finish");
    end while (!bf_upd_init_done);
    upd_bf_init_req <= 1'b0;
    while (init_write_done < 0 && init_cycles < WORDS + 200) begin
      @(posedge clk);
      init_cycles++;
    end
    repeat (3) @(posedge clk);
    for (int b = 0; b < NB; b++) for (int w = 0; w < WORDS; w++) model[b][w] = '0;
    model[9][WORDS-3] = with_parity(64'hFEDC_BA98_7654_3210);
    compare_arrays("init with an engine write during it");
    if (init_write_done < WORDS) begin
      $error("engine write during initialisation done at cycle %0d of it", init_write_done);
      errors++;
    end
    if (init_done_count != 1) begin
      $error("init: %0d done pulses", init_done_count);
      errors++;
    end
    $display("init: %0d cycles", init_cycles);

    // Engine writes with no traffic. A request that rises in cycle a at an
    // idle bank writes the RAM in a+1 and raises done in a+3.
    for (int n = 0; n < 64; n++) begin
      automatic int b = $urandom_range(NB - 1);
      automatic int w = $urandom_range(WORDS - 1);
      automatic logic [63:0] d = rand_word(70);
      engine_write(b, w, d, wait_count);
      model[b][w] = with_parity(d);
      if (wait_count != 4) begin
        $error("engine write to an idle bank: done in a+%0d, expected a+3", wait_count - 1);
        errors++;
      end
    end
    compare_arrays("engine writes");

    // filter contents: a mix of sparse, half-full and dense words
    for (int b = 0; b < NB; b++) begin
      for (int w = 0; w < WORDS; w++) begin
        automatic int kind = $urandom_range(9);
        model[b][w] = with_parity(rand_word(kind < 3 ? 10 : kind < 7 ? 50 : 92));
      end
    end
    ->ev_load_all;
    #1;

    // unloaded latency
    latency_checks();

    // ordinary masks
    run_rate(MODE_ORDINARY, 3000, rate_ordinary);
    drain("ordinary traffic");

    // no positive length: pairs leave on both ports into jl_rob
    begin
      automatic longint pairs0 = rob_pair_count;
      run_rate(MODE_NEGATIVE, 3000, rate_negative);
      drain("lookups without a positive length");
      if (rob_pair_count == pairs0) begin
        $error("no two lookups without a positive length left in one cycle");
        errors++;
      end
    end

    // identical lookups, two pairs of lengths sharing a bank
    fixed_lk   = blank_lookup(1'b1);
    fixed_lk   = with_query(fixed_lk, 3, 7, 100, -1);
    fixed_lk   = with_query(fixed_lk, 10, 7, 200, -1);
    fixed_lk   = with_query(fixed_lk, 20, 19, $urandom_range(WORDS - 1), -1);
    fixed_lk   = with_query(fixed_lk, 41, 19, $urandom_range(WORDS - 1), -1);
    gen_mode   = MODE_IDENTICAL;
    gen_enable = 1;
    repeat (300) @(posedge clk);
    // writes to the banks of the stream must still complete
    for (int n = 0; n < 8; n++) begin
      automatic int b = (n % 2 != 0) ? 7 : 19;
      automatic int w = $urandom_range(WORDS - 1);
      engine_write(b, w, model[b][w][63:0], wait_count);
      if (wait_count > max_wait) max_wait = wait_count;
    end
    gen_enable = 0;
    drain("identical lookups with writes");
    run_rate(MODE_IDENTICAL, 2000, rate_identical);
    drain("identical lookups");

    // identical streams with 2, 3 and 4 lengths in one bank: only the first
    // lookup reads, and the stream runs at one lookup a cycle
    for (int n = 2; n <= 4; n++) begin
      automatic longint reads0;
      automatic int lengths[$];
      fixed_lk = blank_lookup(1'b1);
      while (lengths.size() < n) begin
        automatic int l = $urandom_range(NL - 1);
        if (!fixed_lk.mask[l]) begin
          fixed_lk = with_query(fixed_lk, l, 11, 100 * lengths.size() + 3, -1);
          lengths.push_back(l);
        end
      end
      reads0 = reads_total();
      run_rate(MODE_IDENTICAL, 2000, rate_same[n]);
      drain("identical stream in one bank");
      if (reads_total() - reads0 != n) begin
        $error("identical stream of %0d lengths in one bank read %0d words", n,
               reads_total() - reads0);
        errors++;
      end
      if (rate_same[n] < 0.999) begin
        $error("identical stream of %0d lengths in one bank ran at %0.4f lookups a cycle", n,
               rate_same[n]);
        errors++;
      end
    end

    // An engine write between a leader and its follower stops the borrowing.
    // The stream's word reads negative, the engine then sets every bit, and
    // every lookup accepted after the write must see it.
    begin
      automatic int b = 23;
      automatic int w = $urandom_range(WORDS - 1);
      automatic longint reads0;
      automatic longint pos0;
      model[b][w] = with_parity(64'd0);
      load_word(b, w);
      fixed_lk = blank_lookup(1'b1);
      fixed_lk = with_query(fixed_lk, 30, b, w, -1);
      reads0 = reads_total();
      gen_mode = MODE_IDENTICAL;
      gen_enable = 1;
      repeat (200) @(posedge clk);
      pos0 = pos_sum;
      rewrite_word(b, w, '1, wait_count);
      repeat (200) @(posedge clk);
      gen_enable = 0;
      drain("stream across a filter write");
      if (pos_sum - pos0 < 150 || reads_total() - reads0 < 2) begin
        $error("stream across a filter write: %0d positives after it, %0d reads", pos_sum - pos0,
               reads_total() - reads0);
        errors++;
      end

      // index and hash-table write requests stop it as well
      reads0 = reads_total();
      gen_enable = 1;
      repeat (100) @(posedge clk);
      other_write <= 1'b1;
      repeat (3) @(posedge clk);
      other_write <= 1'b0;
      repeat (100) @(posedge clk);
      gen_enable = 0;
      drain("stream across an index write request");
      if (reads_total() - reads0 < 1 || reads_total() - reads0 > 6) begin
        $error("stream across an index write request read %0d words", reads_total() - reads0);
        errors++;
      end
      blocked_checks++;
    end

    identical_stream_checks();
    follower_span_checks();
    full_queue_checks();
    fill_checks();

    // rates at full size
    if (have_lengths) begin
      run_rate(MODE_PUBLIC, 20000, rate_public);
      drain("public-shaped stream");
      $display(
          "public-shaped stream: %0d lookups, %0.1f%% IPv6 (lookups above 16 lengths alone %0.1f%%)",
          public_lookups, 100.0 * real'(public_ipv6) / real'(public_lookups),
          100.0 * ipv6_high_share);
    end
    run_rate(MODE_LEN32, 10000, rate_len32);
    drain("32-length run");
    run_rate(MODE_LEN48, 6000, rate_len48);
    drain("48-length run");

    split_credit_checks();
    lone_credit_checks();
    all_positive_run(1'b0, 1500, rate_allpos);
    all_positive_run(1'b1, 1000, rate_badpos);

    // mixed masks, uncorrectable entries and forced collisions, with engine rewrites
    gen_mode   = MODE_MIXED;
    gen_enable = 1;
    for (int n = 0; n < 40; n++) begin
      automatic int b = $urandom_range(NB - 1);
      automatic int w = $urandom_range(WORDS - 1);
      engine_write(b, w, model[b][w][63:0], wait_count);
      if (wait_count > max_wait) max_wait = wait_count;
      repeat ($urandom_range(20)) @(posedge clk);
    end
    gen_enable = 0;
    drain("mixed traffic with writes");
    run_cycles(MODE_MIXED, 3000);
    drain("mixed traffic");

    // engine rewrites of words that lookups hit, with new contents
    for (int n = 0; n < HOT_WORDS; n++) begin
      hot_bank[n] = $urandom_range(NB - 1);
      hot_word[n] = $urandom_range(WORDS - 1);
    end
    gen_mode   = MODE_HOT;
    gen_enable = 1;
    for (int n = 0; n < 120; n++) begin
      automatic int s = $urandom_range(HOT_WORDS - 1);
      automatic int b = hot_bank[s];
      automatic int w = hot_word[s];
      automatic int density = ($urandom_range(1) == 0) ? 97 : 30;
      if (!changing[b][w]) begin
        rewrite_word(b, w, rand_word(density), wait_count);
        if (wait_count > max_wait) max_wait = wait_count;
      end
      repeat ($urandom_range(6)) @(posedge clk);
    end
    gen_enable = 0;
    drain("rewrites under traffic");
    compare_arrays("rewrites under traffic");

    // parity errors: flip the parity bit of some words
    for (int n = 0; n < 24; n++) make_bad($urandom_range(NB - 1), $urandom_range(WORDS - 1));
    run_rate(MODE_PARITY, 2000, rate_parity);
    drain("parity traffic");

    // bad words in several banks read in one cycle: one record, the rest counted
    for (int n = 0; n < 8; n++) begin
      automatic int nbanks = 2 + (n % 4);
      automatic int banks[NB];
      automatic int before_records = err_records;
      automatic longint before_drops = drop_sum;
      automatic lookup_t lk = blank_lookup(1'b1);
      shuffle_banks(banks);
      for (int k = 0; k < nbanks; k++) begin
        automatic int w = $urandom_range(WORDS - 1);
        make_bad(banks[k], w);
        lk = with_query(lk, 5 + 9 * k, banks[k], w, -1);
      end
      void'(send(lk));
      drain("bad words in several banks");
      if (err_records - before_records != 1 || drop_sum - before_drops != nbanks - 1) begin
        $error("%0d bad words read in one cycle gave %0d records and %0d counted drops", nbanks,
               err_records - before_records, drop_sum - before_drops);
        errors++;
      end
      multi_bank_checks++;
    end

    parity_split_checks(max_wait);
    busy_bank_write_checks(max_wait);
    held_request_checks();

    // Every bad word that was read reaches the engine. A report that found its
    // bank's pending word taken comes back when the word is read again, so we
    // read each word not yet reported again, a bounded number of times.
    begin
      automatic int rounds = 0;
      automatic int missing;
      do begin
        missing = 0;
        repeat (50) @(posedge clk);
        for (int b = 0; b < NB; b++) begin
          for (int w = 0; w < WORDS; w++) begin
            if (read_bad[b][w] && !reported[b][w] && ^model[b][w] == 1'b1) begin
              automatic lookup_t lk = blank_lookup(1'b1);
              missing++;
              lk = with_query(lk, 40, b, w, -1);
              void'(send(lk));
              @(posedge clk);
            end
          end
        end
        drain("parity rereads");
        rounds++;
      end while (missing != 0 && rounds < 20);
      if (missing != 0) begin
        $error("%0d bad words never reported to the engine", missing);
        errors++;
      end
      $display(
          "parity: %0d bad words, %0d bad reads, %0d records, %0d drops, all reported after %0d rounds of rereads",
          bad_list_bank.size(), bad_reads, err_records, drop_sum, rounds);
    end

    reset_checks();

    // end checks
    if (perr_reports == 0 || err_records == 0) begin
      $error("parity errors gave %0d reports and %0d records", perr_reports, err_records);
      errors++;
    end
    if (released != accepted - lost) begin
      $error("%0d lookups accepted, %0d released", accepted, released);
      errors++;
    end
    if (either_count == 0) begin
      $error("no lookup read a word while it was rewritten");
      errors++;
    end
    if (max_wait > 40) begin
      $error("engine write waited %0d cycles", max_wait);
      errors++;
    end
    $display(
        "lookups %0d, positive lengths %0d, followers %0d, pairs released together %0d (%0d to jl_rob)",
        released, pos_sum, follower_count, pair_count, rob_pair_count);
    $display("parity reports %0d, error records %0d; longest engine write under traffic %0d cycles",
             perr_reports, err_records, max_wait);
    $display("lookups that read a word while it was rewritten: %0d", either_count);
    $display(
        "shortest latency from the filter input: %0d to a probe port, %0d to jl_rob with queries",
        latency_min_prb, latency_min_rob);
    $display(
        "identical streams in one bank, lookups per cycle: 2 lengths %0.4f, 3 lengths %0.4f, 4 lengths %0.4f",
        rate_same[2], rate_same[3], rate_same[4]);
    $display("parity checks of several banks in one cycle: %0d, counted drops %0d",
             multi_bank_checks, drop_sum);
    if (blocked_checks != 1 || multi_bank_checks != 8 || follower_count == 0 || latency_done != 1 ||
        full_queue_done != 1 || fill_done != 1 || identical_done != 1 || follower_span_done != 18 ||
        split_done != 1 || parity_split_done != 1 || reset_done != 1 || busy_write_done != 1 || lone_done != 1 || held_done != 1 ||
        drained_checks < 30) begin
      $error("a directed check did not run");
      errors++;
    end
    $display("lookups per cycle: ordinary %0.3f, identical %0.3f, parity %0.3f, no positive %0.3f",
             rate_ordinary, rate_identical, rate_parity, rate_negative);
    if (have_lengths) begin
      $display("lookups per cycle: public-shaped stream %0.4f (target 0.99)", rate_public);
    end
    $display("lookups per cycle: 32-length run %0.4f (target 0.5)", rate_len32);
    $display("lookups per cycle: 48-length run %0.4f (target 0.33)", rate_len48);
    if (rate_ordinary < 0.999 || rate_identical < 0.999) begin
      $error("throughput below one lookup a cycle");
      errors++;
    end
    if (rate_negative < 0.99) begin
      $error("lookups without a positive length below 0.99 lookups a cycle");
      errors++;
    end
    if (!have_lengths || rate_public < 0.99) begin
      $error("public-shaped stream below 0.99 lookups a cycle");
      errors++;
    end
    if (rate_len32 < 0.5) begin
      $error("32-length run below 0.5 lookups a cycle");
      errors++;
    end
    if (rate_len48 < 0.33) begin
      $error("48-length run below 0.33 lookups a cycle");
      errors++;
    end

    // Lookups positive at every length must pass the four positive ports
    // faster than the two probe lanes, one probe a cycle each, take them.
    $display(
        "lookups per cycle: 48 positive lengths from full words %0.4f, from bad words %0.4f (%0.2f and %0.2f positive answers a cycle, four ports)",
        rate_allpos, rate_badpos, 48.0 * rate_allpos, 48.0 * rate_badpos);
    if (48.0 * rate_allpos < 2.0 || 48.0 * rate_badpos < 2.0) begin
      $error("48 positive lengths below two positive answers a cycle");
      errors++;
    end
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule

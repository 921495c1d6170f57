// Unit testbench of jl_bf against a behavioral filter model
module tb;

  localparam AW = 12;
  localparam WORDS = 1 << AW;
  localparam NB = 32;
  localparam NL = 48;
  localparam HW = 53;
  localparam FE_DELAY = 3;
  localparam BUF_CREDITS = 8;
  localparam WATCHDOG = 4000;

  localparam [1:0] KIND_DEFAULT = 2'd0;
  localparam [1:0] KIND_MATCH = 2'd1;
  localparam [1:0] KIND_ERROR = 2'd2;

  typedef struct {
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
    bit          to_prb;
    bit [NL-1:0] pos;
    longint      arrive;
    bit          has_query;
    bit [NL-1:0] amb;
    bit          follow;
    int          queries;
  } expect_t;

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
  logic             req_bf_replay = 1'b0;
  wire              bf_req_replay_valid;
  wire              bf_req_replay_family;
  wire  [     63:0] bf_req_replay_prefix;
  logic             idx_bf_valid = 1'b0;
  logic             idx_bf_short_valid = 1'b0;
  logic [      4:0] idx_bf_short_len = '0;
  logic [     19:0] idx_bf_short_nh = '0;
  logic [     47:0] idx_bf_mask = '0;
  logic             idx_bf_uncorrectable = 1'b0;
  wire              bf_req_buf_free;
  wire  [      6:0] bf_req_pcredit_ret;
  wire              bf_prb_valid;
  wire  [      6:0] bf_prb_slot;
  wire              bf_prb_family;
  wire  [     63:0] bf_prb_prefix;
  wire  [     47:0] bf_prb_pos;
  wire              bf_prb_short_valid;
  wire  [      4:0] bf_prb_short_len;
  wire  [     19:0] bf_prb_short_nh;
  wire              bf_rob_valid;
  wire  [      6:0] bf_rob_slot;
  wire  [      1:0] bf_rob_kind;
  wire  [     19:0] bf_rob_nh;
  wire  [      6:0] bf_rob_len;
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
  wire              bf_stat_bypass;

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
      .req_bf_replay       (req_bf_replay),
      .bf_req_replay_valid (bf_req_replay_valid),
      .bf_req_replay_family(bf_req_replay_family),
      .bf_req_replay_prefix(bf_req_replay_prefix),
      .idx_bf_valid        (idx_bf_valid),
      .idx_bf_short_valid  (idx_bf_short_valid),
      .idx_bf_short_len    (idx_bf_short_len),
      .idx_bf_short_nh     (idx_bf_short_nh),
      .idx_bf_mask         (idx_bf_mask),
      .idx_bf_uncorrectable(idx_bf_uncorrectable),
      .bf_req_buf_free     (bf_req_buf_free),
      .bf_req_pcredit_ret  (bf_req_pcredit_ret),
      .bf_prb_valid        (bf_prb_valid),
      .bf_prb_slot         (bf_prb_slot),
      .bf_prb_family       (bf_prb_family),
      .bf_prb_prefix       (bf_prb_prefix),
      .bf_prb_pos          (bf_prb_pos),
      .bf_prb_short_valid  (bf_prb_short_valid),
      .bf_prb_short_len    (bf_prb_short_len),
      .bf_prb_short_nh     (bf_prb_short_nh),
      .bf_rob_valid        (bf_rob_valid),
      .bf_rob_slot         (bf_rob_slot),
      .bf_rob_kind         (bf_rob_kind),
      .bf_rob_nh           (bf_rob_nh),
      .bf_rob_len          (bf_rob_len),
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

  // filter model and backdoor access to the bank arrays
  logic [64:0] model[NB][WORDS];
  bit bad_word[NB][WORDS];
  // a word being rewritten by the engine may answer with either value
  logic [64:0] model_old[NB][WORDS];
  bit changing[NB][WORDS];
  int bd_bank;
  int bd_word;
  int bd_mismatch;
  event ev_load_all;
  event ev_load_one;
  event ev_compare_all;

  genvar gb;
  generate
    for (gb = 0; gb < NB; gb = gb + 1) begin : g_bd
      always @(ev_load_all) begin
        for (int w = 0; w < WORDS; w++) dut.g_bank[gb].u_ram.g_model.mem[w] = model[gb][w];
      end
      always @(ev_load_one) begin
        if (bd_bank == gb) dut.g_bank[gb].u_ram.g_model.mem[bd_word] = model[gb][bd_word];
      end
      always @(ev_compare_all) begin
        for (int w = 0; w < WORDS; w++) begin
          if (dut.g_bank[gb].u_ram.g_model.mem[w] !== model[gb][w]) bd_mismatch++;
        end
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

  localparam SLOTS = 8;

  function automatic bit [NL-1:0] queried_of(lookup_t lk);
    bit [NL-1:0] eff = lk.mask;
    if (!lk.family) eff[NL-1:16] = '0;
    if (lk.unc) eff = '0;
    return eff;
  endfunction

  // expected answer of one lookup
  function automatic bit word_positive(logic [64:0] w, bit [HW-1:0] h);
    bit all_set = 1'b1;
    for (int k = 0; k < 6; k++) if (!w[h[17+6*k+:6]]) all_set = 1'b0;
    return (^w) || all_set;
  endfunction

  function automatic expect_t model_lookup(lookup_t lk);
    expect_t e;
    bit [NL-1:0] eff;
    bit [HW-1:0] h;
    int b;
    int w;
    e.lk  = lk;
    e.pos = '0;
    e.amb = '0;
    eff   = queried_of(lk);
    e.queries = 0;
    for (int i = NL - 1; i >= 0; i--) begin
      if (eff[i]) begin
        e.queries++;
        h = lk.hash[i*HW+:HW];
        b = h[4:0];
        w = h[16:5] % WORDS;
        e.pos[i] = word_positive(model[b][w], h);
        if (changing[b][w]) e.amb[i] = (word_positive(model_old[b][w], h) != e.pos[i]);
      end
    end
    e.to_prb = (e.pos != '0);
    e.has_query = (eff != '0);
    return e;
  endfunction

  // lookup generator state
  int gen_mode;
  int gen_enable;
  lookup_t fixed_lk;
  bit [6:0] next_slot;

  localparam int MODE_ORDINARY = 0;
  localparam int MODE_IDENTICAL = 1;
  localparam int MODE_ALL48 = 2;
  localparam int MODE_MIXED = 3;
  localparam int MODE_PARITY = 4;
  localparam int MODE_HOT = 5;
  localparam int HOT_WORDS = 16;
  int hot_bank[HOT_WORDS];
  int hot_word[HOT_WORDS];

  int bad_list_bank[$];
  int bad_list_word[$];

  function automatic bit [HW-1:0] rand_hash();
    bit [HW-1:0] h;
    h[31:0]  = $urandom;
    h[52:32] = 21'($urandom);
    return h;
  endfunction

  function automatic lookup_t make_lookup();
    lookup_t lk;
    int n;
    int pick;
    int base_bank;
    lk.slot   = next_slot;
    lk.family = 1'($urandom_range(1));
    lk.prefix = {$urandom, $urandom};
    for (int i = 0; i < NL; i++) lk.hash[i*HW+:HW] = rand_hash();
    lk.short_valid = 1'($urandom_range(1));
    lk.short_len = 5'($urandom_range(16));
    lk.short_nh = 20'($urandom);
    lk.unc = 1'b0;
    lk.mask = '0;
    case (gen_mode)
      MODE_ORDINARY: begin
        n = $urandom_range(2, 6);
        for (int i = 0; i < n; i++) begin
          pick = lk.family ? $urandom_range(NL - 1) : $urandom_range(15);
          lk.mask[pick] = 1'b1;
        end
      end
      MODE_IDENTICAL: lk = fixed_lk;
      MODE_ALL48: begin
        lk.family = 1'b1;
        lk.mask   = '1;
        if ($urandom_range(3) == 0) begin
          base_bank = $urandom_range(NB - 1);
          for (int i = 0; i < NL; i++) lk.hash[i*HW+:5] = 5'(base_bank + (i % 3));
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
        if (!lk.family) lk.mask[NL-1:16] = '0;
      end
      MODE_HOT: begin
        n = $urandom_range(2, 6);
        for (int i = 0; i < n; i++) begin
          pick = lk.family ? $urandom_range(NL - 1) : $urandom_range(15);
          lk.mask[pick] = 1'b1;
          if ($urandom_range(1) == 0) begin
            int s = $urandom_range(HOT_WORDS - 1);
            lk.hash[pick*HW+:17] = {hot_word[s][11:0], hot_bank[s][4:0]};
          end
        end
      end
      MODE_PARITY: begin
        n = $urandom_range(1, 4);
        for (int i = 0; i < n; i++) begin
          pick = lk.family ? $urandom_range(NL - 1) : $urandom_range(15);
          lk.mask[pick] = 1'b1;
          if ($urandom_range(1) == 0) begin
            int s = $urandom_range(bad_list_bank.size() - 1);
            lk.hash[pick*HW+:17] = {bad_list_word[s][11:0], bad_list_bank[s][4:0]};
          end
        end
      end
      default: ;
    endcase
    lk.slot = next_slot;
    return lk;
  endfunction

  // front end: credits, then three stages and the drive register, which
  // gives the request unit's four cycles from acceptance to the filter input
  int credits;
  lookup_t fe_lk[FE_DELAY];
  bit fe_valid[FE_DELAY];
  bit fe_replay[FE_DELAY];
  bit [NL*HW-1:0] hash_by_key[bit [64:0]];
  int replay_count;
  expect_t sb[$];
  longint accepted;
  longint released;
  longint reserved_sum;
  longint pos_sum;
  longint credit_sum;
  longint cycle;
  longint last_progress;
  longint stat_query_sum;
  longint issued_sum;
  longint stat_pos_sum;
  longint stat_bypass_sum;
  longint bypass_count;
  longint either_count;
  longint paired_count;
  longint latency_min = 1000;
  longint expect_query_sum;
  int errors;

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
  bit [NL-1:0] last_released_pos;
  longint follower_count;

  function automatic bit [NL-1:0] same_bits(lookup_t lk, bit clean);
    bit [NL-1:0] r = '0;
    for (int i = 0; i < NL; i++) begin
      automatic bit [63:0] top = ~(64'hFFFF_FFFF_FFFF_FFFF >> (17 + i));
      r[i] = clean && fe_have_last && (lk.family == fe_last_family) &&
          (((lk.prefix ^ fe_last_prefix) & top) == 0);
    end
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      credits <= BUF_CREDITS;
      fe_quiet <= 1'b0;
      fe_have_last <= 1'b0;
      fe_prev_queried <= '0;
      for (int i = 0; i < FE_DELAY; i++) fe_valid[i] <= 1'b0;
      for (int i = 0; i < FE_DELAY; i++) fe_replay[i] <= 1'b0;
      req_bf_valid <= 1'b0;
      req_bf_replay <= 1'b0;
      idx_bf_valid <= 1'b0;
    end else begin
      automatic bit accept = (gen_enable != 0) && (credits > 0) && !bf_req_replay_valid;
      automatic bit busy = upd_bf_wr_req || upd_bf_init_req || other_write;
      automatic lookup_t lk;
      automatic expect_t e;
      credits <= credits - accept + bf_req_buf_free;
      if (accept) fe_quiet <= !busy;
      else if (busy) fe_quiet <= 1'b0;
      if (accept) begin
        lk = make_lookup();
        lk.same = same_bits(lk, fe_quiet && !busy);
        fe_have_last <= 1'b1;
        fe_last_family <= lk.family;
        fe_last_prefix <= lk.prefix;
        hash_by_key[{lk.family, lk.prefix}] = lk.hash;
        next_slot <= next_slot + 1;
        fe_lk[0]  <= lk;
        accepted++;
      end
      fe_valid[0] <= accept;
      fe_replay[0] <= bf_req_replay_valid;
      if (bf_req_replay_valid) begin
        replay_count++;
        if (!hash_by_key.exists({bf_req_replay_family, bf_req_replay_prefix})) begin
          $error("replay of a prefix never accepted");
          errors++;
        end else begin
          fe_lk[0].hash <= hash_by_key[{bf_req_replay_family, bf_req_replay_prefix}];
        end
      end
      for (int i = 1; i < FE_DELAY; i++) begin
        fe_valid[i] <= fe_valid[i-1];
        fe_replay[i] <= fe_replay[i-1];
        fe_lk[i] <= fe_lk[i-1];
      end
      req_bf_valid <= fe_valid[FE_DELAY-1];
      idx_bf_valid <= fe_valid[FE_DELAY-1];
      req_bf_replay <= fe_replay[FE_DELAY-1];
      if (fe_replay[FE_DELAY-1]) req_bf_hash <= fe_lk[FE_DELAY-1].hash;
      if (fe_valid[FE_DELAY-1]) begin
        lk = fe_lk[FE_DELAY-1];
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
        e.arrive = cycle + 1;
        e.follow = (queried_of(lk) != '0) && (queried_of(lk) == fe_prev_queried) &&
            ((queried_of(lk) & ~lk.same) == '0);
        fe_prev_queried <= queried_of(lk);
        if (e.follow) begin
          e.has_query = 1'b0;
          follower_count++;
        end
        sb.push_back(e);
        reserved_sum += lk.family ? 48 : 16;
        expect_query_sum += e.queries;
      end else begin
        if (!fe_replay[FE_DELAY-1]) req_bf_hash <= 'x;
        idx_bf_mask <= 'x;
      end
    end
  end

  // scoreboard
  // arrival cycles, sampled at the clock like the results
  longint arrive_q[$];
  longint latency_max_unloaded;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (idx_bf_valid) arrive_q.push_back(cycle);
      credit_sum += bf_req_pcredit_ret;
      stat_query_sum += bf_stat_queries;
      issued_sum += $countones(dut.bf_stg_valid);
      stat_pos_sum += bf_stat_positives;
      stat_bypass_sum += bf_stat_bypass;
      if (bf_prb_valid && bf_rob_valid) paired_count++;
      // the probe result is the older one when both ports carry a result
      for (int port = 0; port < 2; port++) begin
        automatic bit to_prb = (port == 0);
        if (to_prb ? bf_prb_valid : bf_rob_valid) begin
          automatic expect_t e;
          automatic logic [1:0] kind;
          last_progress = cycle;
          released++;
          if (sb.size() == 0) begin
            $error("result with no lookup outstanding");
            errors++;
          end else begin
            e = sb.pop_front();
            e.arrive = arrive_q.pop_front();
            if (e.has_query && cycle - e.arrive < latency_min) latency_min = cycle - e.arrive;
            if (e.follow && (to_prb ? bf_prb_pos : '0) !== last_released_pos) begin
              $error("slot %0d: follower pos %h, leader released %h", e.lk.slot,
                     to_prb ? bf_prb_pos : '0, last_released_pos);
              errors++;
            end
            last_released_pos = to_prb ? bf_prb_pos : '0;
            if (to_prb) begin
              pos_sum += $countones(bf_prb_pos);
              if (e.amb != '0) either_count++;
              if (((bf_prb_pos ^ e.pos) & ~e.amb) != '0 || bf_prb_slot !== e.lk.slot ||
                  bf_prb_family !== e.lk.family || bf_prb_prefix !== e.lk.prefix ||
                  bf_prb_short_valid !== e.lk.short_valid || bf_prb_short_len !== e.lk.short_len ||
                  bf_prb_short_nh !== e.lk.short_nh) begin
                $error("slot %0d: probe result pos %h, expected %s pos %h", e.lk.slot, bf_prb_pos,
                       e.to_prb ? "probe" : "bypass", e.pos);
                errors++;
              end
            end else begin
              bypass_count++;
              if (e.amb != '0) either_count++;
              kind = e.lk.unc ? KIND_ERROR : e.lk.short_valid ? KIND_MATCH : KIND_DEFAULT;
              if ((e.pos & ~e.amb) != '0 || bf_rob_slot !== e.lk.slot || bf_rob_kind !== kind ||
                  (kind == KIND_MATCH && (bf_rob_nh !== e.lk.short_nh ||
                                          bf_rob_len !== {2'b00, e.lk.short_len}))) begin
                $error("slot %0d: bypass kind %0d, expected %s kind %0d pos %h", e.lk.slot,
                       bf_rob_kind, e.to_prb ? "probe" : "bypass", kind, e.pos);
                errors++;
              end
            end
          end
        end
      end
      if (sb.size() != 0 && cycle - last_progress > WATCHDOG) begin
        $fatal(1, "watchdog: no result for %0d cycles with %0d lookups outstanding", WATCHDOG,
               sb.size());
      end
      if (sb.size() == 0) last_progress = cycle;
    end
  end

  // parity reports and error records
  int perr_reports;
  int err_records;
  int bank_records[NB];
  longint drop_sum;
  bit reported[NB][WORDS];
  int multi_bank_checks;
  int blocked_checks;
  always @(posedge clk) begin
    if (rst_n) begin
      drop_sum += bf_err_drops;
      if (bf_upd_perr_valid && upd_bf_perr_ready) begin
        perr_reports++;
        reported[bf_upd_perr_bank][bf_upd_perr_word] = 1'b1;
        if (!bad_word[bf_upd_perr_bank][bf_upd_perr_word]) begin
          $error("parity report for a good word: bank %0d word %0d", bf_upd_perr_bank,
                 bf_upd_perr_word);
          errors++;
        end
      end
      if (bf_err_valid) begin
        err_records++;
        bank_records[bf_err_rec[36:32]]++;
        if (bf_err_rec[31:0] !== {4'd0, 4'd0, 4'd3, 4'd2, 16'd0} ||
            bf_err_rec[63:49] !== '0 ||
            !bad_word[bf_err_rec[36:32]][bf_err_rec[48:37]%WORDS]) begin
          $error("bad error record %h", bf_err_rec);
          errors++;
        end
      end
      upd_bf_perr_ready <= ($urandom_range(3) != 0);
    end
  end

  // engine port
  int wr_done_count;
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
    foreach (sb[n]) begin
      for (int i = 0; i < NL; i++) begin
        h = sb[n].lk.hash[i*HW+:HW];
        if (sb[n].has_query && sb[n].lk.mask[i] && !sb[n].lk.unc &&
            (sb[n].lk.family || i < 16) && h[4:0] == bank && h[16:5] % WORDS == word &&
            word_positive(
                model[bank][word], h
            ) != sb[n].pos[i]) begin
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

  task automatic run_traffic(int mode, int n_cycles, output real rate);
    longint acc0;
    longint cyc0;
    gen_mode   = mode;
    gen_enable = 1;
    repeat (300) @(posedge clk);
    acc0 = accepted;
    cyc0 = cycle;
    repeat (n_cycles) @(posedge clk);
    rate = real'(accepted - acc0) / real'(cycle - cyc0);
    gen_enable = 0;
  endtask

  task automatic drain();
    int n = 0;
    while (sb.size() != 0 || fe_valid.or() != 0) begin
      @(posedge clk);
      n++;
      if (n > 20000) $fatal(1, "drain did not finish");
    end
    repeat (20) @(posedge clk);
  endtask

  initial begin
    real rate_ordinary;
    real rate_identical;
    real rate_all48;
    real rate_mixed;
    real rate_parity;
    real rate_same[5];
    int  wait_cycles;
    int  max_wait;
    int  init_cycles;
    int  seed;
    gen_enable = 0;
    gen_mode = MODE_ORDINARY;
    next_slot = 0;
    errors = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    // garbage in the arrays before initialisation
    for (int b = 0; b < NB; b++) begin
      for (int w = 0; w < WORDS; w++) model[b][w] = 65'({$urandom, $urandom, $urandom});
    end
    ->ev_load_all;
    #1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // initialisation writes every word to zero
    upd_bf_init_req <= 1'b1;
    init_cycles = 0;
    do begin
      @(posedge clk);
      init_cycles++;
      if (init_cycles > WORDS + 100) $fatal(1, "init did not finish");
    end while (!bf_upd_init_done);
    upd_bf_init_req <= 1'b0;
    repeat (3) @(posedge clk);
    for (int b = 0; b < NB; b++) for (int w = 0; w < WORDS; w++) model[b][w] = '0;
    bd_mismatch = 0;
    ->ev_compare_all;
    #1;
    if (bd_mismatch != 0 || init_done_count != 1) begin
      $error("init: %0d words not zero, %0d done pulses", bd_mismatch, init_done_count);
      errors++;
    end
    $display("init: %0d cycles", init_cycles);

    // engine writes with no traffic
    for (int n = 0; n < 64; n++) begin
      automatic int b = $urandom_range(NB - 1);
      automatic int w = $urandom_range(WORDS - 1);
      automatic logic [63:0] d = rand_word(70);
      engine_write(b, w, d, wait_cycles);
      model[b][w] = with_parity(d);
    end
    bd_mismatch = 0;
    ->ev_compare_all;
    #1;
    if (bd_mismatch != 0) begin
      $error("engine writes: %0d words differ from the model", bd_mismatch);
      errors++;
    end

    // filter contents: a mix of sparse, half-full and dense words
    for (int b = 0; b < NB; b++) begin
      for (int w = 0; w < WORDS; w++) begin
        automatic int kind = $urandom_range(9);
        model[b][w] = with_parity(rand_word(kind < 3 ? 10 : kind < 7 ? 50 : 92));
      end
    end
    ->ev_load_all;
    #1;

    // ordinary masks
    run_traffic(MODE_ORDINARY, 3000, rate_ordinary);
    drain();

    // identical lookups, two pairs of lengths sharing a bank
    fixed_lk = make_lookup();
    fixed_lk.family = 1'b1;
    fixed_lk.unc = 1'b0;
    fixed_lk.mask = '0;
    fixed_lk.mask[3] = 1'b1;
    fixed_lk.mask[10] = 1'b1;
    fixed_lk.mask[20] = 1'b1;
    fixed_lk.mask[41] = 1'b1;
    fixed_lk.hash[3*HW+:5] = 5'd7;
    fixed_lk.hash[10*HW+:5] = 5'd7;
    fixed_lk.hash[20*HW+:5] = 5'd19;
    fixed_lk.hash[41*HW+:5] = 5'd19;
    fixed_lk.hash[3*HW+5+:12] = 12'd100;
    fixed_lk.hash[10*HW+5+:12] = 12'd200;
    gen_mode = MODE_IDENTICAL;
    gen_enable = 1;
    repeat (300) @(posedge clk);
    // writes to a bank that reads every cycle must still complete
    max_wait = 0;
    for (int n = 0; n < 8; n++) begin
      automatic int b = (n % 2 != 0) ? 7 : 19;
      automatic int w = $urandom_range(WORDS - 1);
      engine_write(b, w, model[b][w][63:0], wait_cycles);
      if (wait_cycles > max_wait) max_wait = wait_cycles;
    end
    gen_enable = 0;
    drain();
    run_traffic(MODE_IDENTICAL, 2000, rate_identical);
    drain();

    // identical streams with 2, 3 and 4 lengths in one bank: only the first
    // lookup queries, and the stream runs at one lookup a cycle
    for (int n = 2; n <= 4; n++) begin
      automatic longint q0;
      automatic int lengths[$];
      fixed_lk = make_lookup();
      fixed_lk.family = 1'b1;
      fixed_lk.unc = 1'b0;
      fixed_lk.mask = '0;
      while (lengths.size() < n) begin
        automatic int l = $urandom_range(NL - 1);
        if (!fixed_lk.mask[l]) begin
          fixed_lk.mask[l] = 1'b1;
          lengths.push_back(l);
        end
      end
      foreach (lengths[k]) begin
        fixed_lk.hash[lengths[k]*HW+:5] = 5'd11;
        fixed_lk.hash[lengths[k]*HW+5+:12] = 12'(100 * k + 3);
      end
      q0 = issued_sum;
      run_traffic(MODE_IDENTICAL, 2000, rate_same[n]);
      drain();
      if (issued_sum - q0 != n) begin
        $error("identical stream of %0d lengths in one bank issued %0d queries", n,
               issued_sum - q0);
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
      automatic longint q0;
      automatic longint pos0;
      fixed_lk = make_lookup();
      fixed_lk.family = 1'b1;
      fixed_lk.unc = 1'b0;
      fixed_lk.mask = '0;
      fixed_lk.mask[30] = 1'b1;
      fixed_lk.hash[30*HW+:17] = {w[11:0], b[4:0]};
      model[b][w] = with_parity(64'd0);
      bd_bank = b;
      bd_word = w;
      ->ev_load_one;
      #1;
      q0 = issued_sum;
      gen_mode = MODE_IDENTICAL;
      gen_enable = 1;
      repeat (200) @(posedge clk);
      pos0 = pos_sum;
      model_old[b][w] = model[b][w];
      model[b][w] = with_parity('1);
      changing[b][w] = 1'b1;
      widen_outstanding(b, w);
      engine_write(b, w, '1, wait_cycles);
      repeat (200) @(posedge clk);
      gen_enable = 0;
      drain();
      if (pos_sum - pos0 < 150 || issued_sum - q0 < 2) begin
        $error("stream across a filter write: %0d positives after it, %0d queries", pos_sum - pos0,
               issued_sum - q0);
        errors++;
      end

      // index and hash-table write requests stop it as well
      q0 = issued_sum;
      gen_enable = 1;
      repeat (100) @(posedge clk);
      other_write <= 1'b1;
      repeat (3) @(posedge clk);
      other_write <= 1'b0;
      repeat (100) @(posedge clk);
      gen_enable = 0;
      drain();
      if (issued_sum - q0 < 2 || issued_sum - q0 > 6) begin
        $error("stream across an index write request issued %0d queries", issued_sum - q0);
        errors++;
      end
      blocked_checks++;
    end

    // all 48 lengths
    run_traffic(MODE_ALL48, 2000, rate_all48);
    drain();

    // mixed masks, uncorrectable entries and forced collisions, with engine rewrites
    gen_mode   = MODE_MIXED;
    gen_enable = 1;
    for (int n = 0; n < 40; n++) begin
      automatic int b = $urandom_range(NB - 1);
      automatic int w = $urandom_range(WORDS - 1);
      engine_write(b, w, model[b][w][63:0], wait_cycles);
      if (wait_cycles > max_wait) max_wait = wait_cycles;
      repeat ($urandom_range(20)) @(posedge clk);
    end
    gen_enable = 0;
    drain();
    run_traffic(MODE_MIXED, 3000, rate_mixed);
    drain();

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
      automatic logic [63:0] d = rand_word(density);
      if (!changing[b][w]) begin
        model_old[b][w] = model[b][w];
        model[b][w] = with_parity(d);
        changing[b][w] = 1'b1;
        widen_outstanding(b, w);
        engine_write(b, w, d, wait_cycles);
        if (wait_cycles > max_wait) max_wait = wait_cycles;
      end
      repeat ($urandom_range(6)) @(posedge clk);
    end
    gen_enable = 0;
    drain();
    bd_mismatch = 0;
    ->ev_compare_all;
    #1;
    if (bd_mismatch != 0) begin
      $error("rewrites under traffic: %0d words differ from the model", bd_mismatch);
      errors++;
    end

    // parity errors: flip the parity bit of some words
    for (int n = 0; n < 24; n++) begin
      automatic int b = $urandom_range(NB - 1);
      automatic int w = $urandom_range(WORDS - 1);
      model[b][w][64] = ~model[b][w][64];
      bad_word[b][w]  = 1'b1;
      bad_list_bank.push_back(b);
      bad_list_word.push_back(w);
      bd_bank = b;
      bd_word = w;
      ->ev_load_one;
      #1;
    end
    run_traffic(MODE_PARITY, 2000, rate_parity);
    drain();

    // bad words in several banks read in one cycle: one record, the rest counted
    for (int n = 0; n < 8; n++) begin
      automatic int nbanks = 2 + (n % 4);
      automatic int banks[$];
      automatic int words[$];
      automatic int before_records = err_records;
      automatic longint before_drops = drop_sum;
      while (banks.size() < nbanks) begin
        automatic int b = $urandom_range(NB - 1);
        automatic bit fresh = 1'b1;
        foreach (banks[k]) if (banks[k] == b) fresh = 1'b0;
        if (fresh) begin
          automatic int w = $urandom_range(WORDS - 1);
          banks.push_back(b);
          words.push_back(w);
          if (!bad_word[b][w]) begin
            model[b][w][64] = ~model[b][w][64];
            bad_word[b][w] = 1'b1;
            bad_list_bank.push_back(b);
            bad_list_word.push_back(w);
            bd_bank = b;
            bd_word = w;
            ->ev_load_one;
            #1;
          end
        end
      end
      fixed_lk = make_lookup();
      fixed_lk.family = 1'b1;
      fixed_lk.unc = 1'b0;
      fixed_lk.mask = '0;
      foreach (banks[k]) begin
        fixed_lk.mask[5+9*k] = 1'b1;
        fixed_lk.hash[(5+9*k)*HW+:17] = {words[k][11:0], banks[k][4:0]};
      end
      gen_mode = MODE_IDENTICAL;
      gen_enable <= 1;
      @(posedge clk);
      gen_enable <= 0;
      @(posedge clk);
      drain();
      if (err_records - before_records != 1 || drop_sum - before_drops != nbanks - 1) begin
        $error("%0d bad words read in one cycle gave %0d records and %0d counted drops", nbanks,
               err_records - before_records, drop_sum - before_drops);
        errors++;
      end
      multi_bank_checks++;
    end

    // Every bad word that was read reaches the engine. A report that found its
    // bank's pending word taken comes back when the word is read again, so we
    // read each word not yet reported again, a bounded number of times.
    begin
      automatic int rounds = 0;
      automatic int missing;
      do begin
        missing = 0;
        repeat (50) @(posedge clk);
        foreach (bad_list_bank[n]) begin
          automatic int b = bad_list_bank[n];
          automatic int w = bad_list_word[n];
          if (!reported[b][w]) begin
            missing++;
            fixed_lk = make_lookup();
            fixed_lk.family = 1'b1;
            fixed_lk.unc = 1'b0;
            fixed_lk.mask = '0;
            fixed_lk.mask[40] = 1'b1;
            fixed_lk.hash[40*HW+:17] = {w[11:0], b[4:0]};
            gen_mode = MODE_IDENTICAL;
            gen_enable <= 1;
            @(posedge clk);
            gen_enable <= 0;
            @(posedge clk);
          end
        end
        drain();
        rounds++;
      end while (missing != 0 && rounds < 20);
      if (missing != 0) begin
        $error("%0d bad words never reported to the engine", missing);
        errors++;
      end
      $display("parity: %0d bad words, all reported after %0d rounds of rereads", bad_list_bank.size(),
               rounds);
    end

    // end checks
    if (credit_sum != reserved_sum - pos_sum) begin
      $error("credits returned %0d, expected %0d reserved less %0d positives", credit_sum,
             reserved_sum, pos_sum);
      errors++;
    end
    if (stat_query_sum != expect_query_sum) begin
      $error("query statistic %0d, expected %0d", stat_query_sum, expect_query_sum);
      errors++;
    end
    if (stat_pos_sum != pos_sum) begin
      $error("positive statistic %0d, expected %0d", stat_pos_sum, pos_sum);
      errors++;
    end
    if (stat_bypass_sum != bypass_count) begin
      $error("bypass statistic %0d, expected %0d", stat_bypass_sum, bypass_count);
      errors++;
    end
    if (perr_reports == 0 || err_records == 0) begin
      $error("parity errors gave %0d reports and %0d records", perr_reports, err_records);
      errors++;
    end
    if (released != accepted) begin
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
    $display("lookups %0d, positive lengths %0d, parity reports %0d, error records %0d", released,
             pos_sum, perr_reports, err_records);
    $display("longest engine write under traffic: %0d cycles", max_wait);
    $display("lookups that read a word while it was rewritten: %0d", either_count);
    $display("shortest latency of a lookup with queries, filter input to result: %0d cycles",
             latency_min);
    $display("replayed passes %0d, cycles with a probe and a bypass result %0d", replay_count,
             paired_count);
    $display("followers %0d; identical streams in one bank, lookups per cycle: 2 lengths %0.4f, 3 lengths %0.4f, 4 lengths %0.4f",
             follower_count, rate_same[2], rate_same[3], rate_same[4]);
    $display("parity checks of several banks in one cycle: %0d, counted drops %0d", multi_bank_checks,
             drop_sum);
    if (latency_min > 5) begin
      $error("filter stage latency %0d cycles, more than 5", latency_min);
      errors++;
    end
    if (blocked_checks != 1 || multi_bank_checks != 8 || follower_count == 0) begin
      $error("a directed check did not run");
      errors++;
    end
    $display(
        "lookups per cycle: ordinary %0.3f, identical %0.3f, all 48 lengths %0.3f, mixed %0.3f, parity %0.3f",
        rate_ordinary, rate_identical, rate_all48, rate_mixed, rate_parity);
    if (rate_ordinary < 0.999 || rate_identical < 0.999) begin
      $error("throughput below one lookup a cycle");
      errors++;
    end
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule

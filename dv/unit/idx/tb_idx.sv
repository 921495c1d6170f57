// Unit testbench of jl_idx, random lookups and engine walks against a table model

module tb;

  localparam int IDX_AW = 16;
  localparam int ENTRIES = 1 << IDX_AW;
  localparam int LAT = 3;
  localparam int SHARE = 16;
  localparam int V4_K = 42;
  localparam int V6_K = 74;

  localparam logic [2:0] OP_INIT = 3'd0;
  localparam logic [2:0] OP_INS = 3'd1;
  localparam logic [2:0] OP_DEL = 3'd2;
  localparam logic [2:0] OP_MOD = 3'd3;
  localparam logic [2:0] OP_MSET = 3'd4;
  localparam logic [2:0] OP_MCLR = 3'd5;
  localparam logic [2:0] OP_CHECK = 3'd6;
  localparam logic [2:0] OP_WRITE = 3'd7;

  // traffic modes
  localparam int LK_OFF = 0;
  localparam int LK_RANDOM = 1;
  localparam int LK_ONE_RAM = 2;
  localparam int LK_DIRECT = 3;
  localparam int LK_RANGE = 4;
  localparam int LK_ENTRY = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT ports
  logic rd_valid;
  logic rd_family;
  logic [15:0] rd_top16;
  logic hold_req;
  logic bf_valid;
  logic bf_short_valid;
  logic [4:0] bf_short_len;
  logic [19:0] bf_short_nh;
  logic [47:0] bf_mask;
  logic bf_uncorrectable;
  logic op_req;
  logic [2:0] op_code;
  logic op_family;
  logic [15:0] op_top16;
  logic [16:0] op_count;
  logic [4:0] op_len;
  logic [19:0] op_nh;
  logic op_cover_valid;
  logic [4:0] op_cover_len;
  logic [19:0] op_cover_nh;
  logic [5:0] op_mask_idx;
  logic [47:0] op_mask;
  logic op_done;
  logic op_bad;
  logic bad_valid;
  logic bad_ready = 1'b1;
  logic bad_family;
  logic [15:0] bad_top16;
  logic err_valid;
  logic [63:0] err_rec;
  logic [1:0] err_drop_corr;
  logic [1:0] err_drop_uncorr;

  jl_idx #(
      .IDX_AW(IDX_AW)
  ) u_idx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .req_idx_rd_valid      (rd_valid),
      .req_idx_rd_family     (rd_family),
      .req_idx_rd_top16      (rd_top16),
      .idx_req_hold_req      (hold_req),
      .idx_bf_valid          (bf_valid),
      .idx_bf_short_valid    (bf_short_valid),
      .idx_bf_short_len      (bf_short_len),
      .idx_bf_short_nh       (bf_short_nh),
      .idx_bf_mask           (bf_mask),
      .idx_bf_uncorrectable  (bf_uncorrectable),
      .upd_idx_op_req        (op_req),
      .upd_idx_op_code       (op_code),
      .upd_idx_op_family     (op_family),
      .upd_idx_op_top16      (op_top16),
      .upd_idx_op_count      (op_count),
      .upd_idx_op_len        (op_len),
      .upd_idx_op_nh         (op_nh),
      .upd_idx_op_cover_valid(op_cover_valid),
      .upd_idx_op_cover_len  (op_cover_len),
      .upd_idx_op_cover_nh   (op_cover_nh),
      .upd_idx_op_mask_idx   (op_mask_idx),
      .upd_idx_op_mask       (op_mask),
      .idx_upd_op_done       (op_done),
      .idx_upd_op_bad        (op_bad),
      .idx_upd_bad_valid     (bad_valid),
      .upd_idx_bad_ready     (bad_ready),
      .idx_upd_bad_family    (bad_family),
      .idx_upd_bad_top16     (bad_top16),
      .idx_err_valid         (err_valid),
      .idx_err_rec           (err_rec),
      .idx_err_drop_corr     (err_drop_corr),
      .idx_err_drop_uncorr   (err_drop_uncorr)
  );

  // table model, entry data by family and /16
  logic [73:0] model[2][ENTRIES];
  logic [73:0] pending[int];
  bit poisoned[int];

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // SECDED check bits written from the code's definition
  function automatic logic [7:0] check_bits(logic [73:0] data, int k);
    int r;
    int pos;
    logic [7:0] c;
    logic p;
    r = 0;
    while ((1 << r) < k + r + 1) r++;
    c   = '0;
    p   = 1'b0;
    pos = 1;
    for (int d = 0; d < k; d++) begin
      while ((pos & (pos - 1)) == 0) pos++;
      for (int j = 0; j < r; j++) if (pos[j]) c[j] ^= data[d];
      p ^= data[d];
      pos++;
    end
    for (int j = 0; j < r; j++) p ^= c[j];
    c[r] = p;
    return c;
  endfunction

  // codeword position of a data bit
  function automatic int data_position(int d);
    int pos = 1;
    int n = -1;
    while (1) begin
      if ((pos & (pos - 1)) != 0) begin
        n++;
        if (n == d) return pos;
      end
      pos++;
    end
  endfunction

  function automatic logic [81:0] ram_word(bit fam, logic [73:0] data);
    if (fam) return {check_bits(data, V6_K), data};
    return {33'd0, check_bits(data, V4_K) [6:0], data[41:0]};
  endfunction

  function automatic int key(bit fam, int e);
    return (fam ? ENTRIES : 0) + e;
  endfunction

  // backdoor access to the RAM arrays
  function automatic logic [81:0] mem_read(bit fam, int e);
    int a = e >> 1;
    case ({
      fam, e[0]
    })
      2'b00:   return {33'd0, u_idx.u_ram_v4_0.g_model.mem[a]};
      2'b01:   return {33'd0, u_idx.u_ram_v4_1.g_model.mem[a]};
      2'b10:   return u_idx.u_ram_v6_0.g_model.mem[a];
      default: return u_idx.u_ram_v6_1.g_model.mem[a];
    endcase
  endfunction

  task automatic mem_write(bit fam, int e, logic [81:0] word);
    int a = e >> 1;
    case ({
      fam, e[0]
    })
      2'b00:   u_idx.u_ram_v4_0.g_model.mem[a] = word[48:0];
      2'b01:   u_idx.u_ram_v4_1.g_model.mem[a] = word[48:0];
      2'b10:   u_idx.u_ram_v6_0.g_model.mem[a] = word;
      default: u_idx.u_ram_v6_1.g_model.mem[a] = word;
    endcase
  endtask

  // expected entry after one op, from the op rules
  function automatic logic [73:0] apply_op(logic [73:0] d, bit fam, logic [2:0] code,
                                           logic [4:0] len, logic [19:0] nh, bit cv, logic [4:0] cl,
                                           logic [19:0] cn, int midx, logic [47:0] wmask = '0);
    logic [73:0] n = d;
    bit valid = d[0];
    int slen = d[5:1];
    int mask_bits = fam ? 48 : 16;
    case (code)
      OP_INS:
      if (!valid || slen <= len) begin
        n[0] = 1'b1;
        n[5:1] = len;
        n[25:6] = nh;
      end
      OP_DEL:
      if (valid && slen == len) begin
        n[0] = cv;
        n[5:1] = cv ? cl[4:0] : 5'd0;
        n[25:6] = cv ? cn[19:0] : 20'd0;
      end
      OP_MOD:  if (valid && slen == len) n[25:6] = nh;
      OP_MSET: if (midx < mask_bits) n[26+midx] = 1'b1;
      OP_MCLR: if (midx < mask_bits) n[26+midx] = 1'b0;
      OP_WRITE: begin
        n = '0;
        n[0] = cv;
        n[5:1] = cl[4:0];
        n[25:6] = cn[19:0];
        for (int i = 0; i < mask_bits; i++) n[26+i] = wmask[i];
      end
      default: ;
    endcase
    return n;
  endfunction

  // lookup expectations
  typedef struct {
    int due;
    bit fam;
    int e;
    logic [73:0] old_data;
    logic [73:0] new_data;
    bit unc;
    bit directed;
  } lookup_t;

  lookup_t expect_q[$];
  int lk_mode = LK_OFF;
  int lk_rate = 100;
  bit lk_fam_sel = 0;
  bit lk_parity_sel = 0;
  bit lk_range_fam = 0;
  int lk_range_first = 0;
  int lk_range_count = 1;
  int lookups_checked = 0;
  int held_cycles = 0;
  int since_hold = 1000;
  bit stage_valid = 0;
  bit stage_fam;
  int stage_e;
  bit direct_valid = 0;
  bit direct_fam;
  int direct_e;
  bit direct_unc;

  function automatic lookup_t make_lookup(bit fam, int e, int due);
    lookup_t t;
    int k = key(fam, e);
    t.due = due;
    t.fam = fam;
    t.e = e;
    t.old_data = model[fam][e];
    t.new_data = pending.exists(k) ? pending[k] : model[fam][e];
    t.unc = 0;
    t.directed = 0;
    return t;
  endfunction

  // Lookup source. Like the intake unit, a hold seen in one cycle leaves the
  // next RAM cycle free, at most once every SHARE cycles.
  always @(negedge clk) begin
    bit held;
    held = 0;
    if (rst_n) begin
      if (hold_req && since_hold >= SHARE) begin
        held = 1;
        since_hold = 1;
        held_cycles++;
      end else if (since_hold < 1000) begin
        since_hold++;
      end
    end
    rd_valid  <= 1'b0;
    rd_family <= 1'bx;
    rd_top16  <= 'x;
    if (stage_valid) begin
      lookup_t t;
      rd_valid  <= 1'b1;
      rd_family <= stage_fam;
      rd_top16  <= stage_e[15:0];
      t = make_lookup(stage_fam, stage_e, cycle + LAT);
      if (direct_valid) begin
        t.directed = 1;
        t.unc = direct_unc;
        direct_valid = 0;
      end
      expect_q.push_back(t);
    end
    stage_valid = 0;
    if (!held) begin
      case (lk_mode)
        LK_RANDOM:
        if ($urandom_range(99) < lk_rate) begin
          stage_valid = 1;
          stage_fam = $urandom_range(1);
          stage_e = $urandom_range(ENTRIES - 1);
        end
        LK_ONE_RAM:
        if ($urandom_range(99) < lk_rate) begin
          stage_valid = 1;
          stage_fam = lk_fam_sel;
          stage_e = {$urandom_range(ENTRIES / 2 - 1), lk_parity_sel};
        end
        LK_RANGE:
        if ($urandom_range(99) < lk_rate) begin
          stage_valid = 1;
          stage_fam = $urandom_range(3) == 0 ? !lk_range_fam : lk_range_fam;
          stage_e = lk_range_first + $urandom_range(lk_range_count - 1);
        end
        LK_ENTRY:
        if ($urandom_range(99) < lk_rate) begin
          stage_valid = 1;
          stage_fam = lk_range_fam;
          stage_e = lk_range_first;
        end
        LK_DIRECT:
        if (direct_valid) begin
          stage_valid = 1;
          stage_fam = direct_fam;
          stage_e = direct_e;
        end
        default: ;
      endcase
    end
  end

  // lookup results
  function automatic bit result_is(lookup_t t, logic [73:0] d);
    logic [47:0] mask = t.fam ? d[73:26] : {32'd0, d[41:26]};
    return bf_short_valid === d[0] && bf_short_len === d[5:1] && bf_short_nh === d[25:6] &&
        bf_mask === mask && bf_uncorrectable === 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (expect_q.size() != 0 && expect_q[0].due == cycle) begin
        automatic lookup_t t = expect_q.pop_front();
        if (bf_valid !== 1'b1) begin
          fail($sformatf("no result for lookup of %0d/%04h", t.fam, t.e));
        end else if (t.unc) begin
          if (bf_uncorrectable !== 1'b1 || bf_short_valid !== 1'b0 || bf_mask !== '0)
            fail($sformatf("lookup of %0d/%04h not flagged uncorrectable", t.fam, t.e));
        end else if (!result_is(t, t.old_data) && !result_is(t, t.new_data)) begin
          fail($sformatf(
               "lookup %0d/%04h gave v%0d l%0d nh%05h m%012h u%0d, want %019h or %019h",
               t.fam,
               t.e,
               bf_short_valid,
               bf_short_len,
               bf_short_nh,
               bf_mask,
               bf_uncorrectable,
               t.old_data,
               t.new_data
               ));
        end
        lookups_checked++;
      end else if (bf_valid === 1'b1) begin
        fail("result without a lookup");
      end
    end
  end

  // error records and the counts of errors left out of them
  typedef struct {
    logic [63:0] rec;
    int drop_corr;
    int drop_uncorr;
  } err_t;
  err_t err_log[$];
  int drop_corr_count = 0;
  int drop_uncorr_count = 0;

  always @(posedge clk) begin
    if (rst_n && err_valid === 1'b1) begin
      err_t r;
      r.rec = err_rec;
      r.drop_corr = err_drop_corr;
      r.drop_uncorr = err_drop_uncorr;
      err_log.push_back(r);
      drop_corr_count += err_drop_corr;
      drop_uncorr_count += err_drop_uncorr;
    end
    if (rst_n && $isunknown({err_drop_corr, err_drop_uncorr})) fail("unlogged counts unknown");
    else if (rst_n && err_valid !== 1'b1 && {err_drop_corr, err_drop_uncorr} != 4'd0)
      fail("unlogged errors without a record");
  end

  // Errors as the unit detects them, from its ECC decoders, against the next
  // cycle's record and counts: every one is logged or counted by its kind.
  int detected_corr_q = 0;
  int detected_uncorr_q = 0;
  int cycles_by_errors[4] = '{0, 0, 0, 0};
  int triple_checked = 0;

  always @(posedge clk) begin
    int corr;
    int uncorr;
    int logged_corr;
    int logged_uncorr;
    if (rst_n && detected_corr_q + detected_uncorr_q > 0) begin
      logged_corr = (err_valid === 1'b1 && err_rec[23:20] == 4'd1);
      logged_uncorr = (err_valid === 1'b1 && err_rec[23:20] == 4'd2);
      if (err_valid !== 1'b1) fail("errors detected without a record");
      if (err_drop_corr + logged_corr != detected_corr_q ||
          err_drop_uncorr + logged_uncorr != detected_uncorr_q)
        fail($sformatf(
             "%0d corrected and %0d uncorrectable detected, %0d and %0d counted",
             detected_corr_q,
             detected_uncorr_q,
             err_drop_corr + logged_corr,
             err_drop_uncorr + logged_uncorr
             ));
      cycles_by_errors[detected_corr_q+detected_uncorr_q]++;
      if (detected_corr_q == 3) begin
        triple_checked++;
        if (err_drop_corr != 2 || !logged_corr)
          fail($sformatf("three corrected errors: %0d unlogged, logged %0d", err_drop_corr,
                         logged_corr));
      end
    end
    corr = 0;
    uncorr = 0;
    if (u_idx.idx_lk_err_3) begin
      if (u_idx.idx_lk_err_uncorrectable_3) uncorr++;
      else corr++;
    end
    if (u_idx.idx_lane0_err) begin
      if (u_idx.lane0_err_uncorrectable) uncorr++;
      else corr++;
    end
    if (u_idx.idx_lane1_err) begin
      if (u_idx.lane1_err_uncorrectable) uncorr++;
      else corr++;
    end
    detected_corr_q   = rst_n ? corr : 0;
    detected_uncorr_q = rst_n ? uncorr : 0;
  end

  // lookups read from one entry
  int entry_lookups = 0;

  always @(posedge clk) begin
    if (rst_n && rd_valid === 1'b1 && rd_family == lk_range_fam && rd_top16 == 16'(lk_range_first))
      entry_lookups++;
  end

  // reports for repair, as the engine pops them
  logic [16:0] reports[$];

  always @(posedge clk) begin
    if (rst_n && bad_valid === 1'b1 && bad_ready === 1'b1) reports.push_back({bad_family, bad_top16});
    if (rst_n && $isunknown(bad_valid)) fail("report valid unknown");
  end

  task automatic expect_reports(string what, logic [16:0] want[$]);
    repeat (8) @(negedge clk);
    if (reports != want) begin
      string got = "";
      string exp = "";
      foreach (reports[i]) got = {got, $sformatf(" %05h", reports[i])};
      foreach (want[i]) exp = {exp, $sformatf(" %05h", want[i])};
      fail($sformatf("%s: reports%s, want%s", what, got, exp));
    end
    reports.delete();
  endtask

  // A named empty queue is passed, since not every simulator takes {} as an argument.
  task automatic expect_no_reports(string what);
    logic [16:0] none[$];
    expect_reports(what, none);
  endtask

  // engine port
  int op_cycles;
  logic op_bad_seen;
  int done_count = 0;

  always @(posedge clk) if (rst_n && op_done === 1'b1) done_count++;

  task automatic run_op(logic [2:0] code, bit fam, int top, int count, int len = 0, int nh = 0,
                        bit cv = 0, int cl = 0, int cn = 0, int midx = 0,
                        logic [47:0] wmask = '0);
    int watchdog;
    int first;
    int last;
    // expected new values
    pending.delete();
    if (code != OP_INIT) begin
      first = top;
      last  = (code == OP_MSET || code == OP_MCLR || code == OP_CHECK || code == OP_WRITE) ?
          top : top + count - 1;
      for (int e = first; e <= last; e++) begin
        int k = key(fam, e);
        if (!poisoned.exists(k) || code == OP_WRITE)
          pending[k] = apply_op(model[fam][e], fam, code, len, nh, cv, cl, cn, midx, wmask);
      end
    end
    @(negedge clk);
    op_req = 1'b1;
    op_code = code;
    op_family = fam;
    op_top16 = top[15:0];
    op_count = count[16:0];
    op_len = len[4:0];
    op_nh = nh[19:0];
    // the engine may leave the cover fields undriven when there is no cover
    op_cover_valid = cv;
    op_cover_len = cv ? cl[4:0] : 'x;
    op_cover_nh = cv ? cn[19:0] : 'x;
    op_mask_idx = midx[5:0];
    op_mask = (code == OP_WRITE) ? wmask : 'x;
    // fields an op does not use are left undriven
    if (code == OP_INIT) begin
      op_family = 'x;
      op_top16  = 'x;
      op_count  = 'x;
    end
    if (code == OP_MSET || code == OP_MCLR || code == OP_CHECK || code == OP_WRITE) begin
      op_count = 'x;
      op_len = 'x;
      op_nh = 'x;
    end else begin
      op_mask_idx = 'x;
    end
    if (code == OP_WRITE) begin
      op_cover_len = cl[4:0];
      op_cover_nh  = cn[19:0];
    end else if (code != OP_DEL) begin
      op_cover_valid = 'x;
      op_cover_len = 'x;
      op_cover_nh = 'x;
    end
    watchdog   = (code == OP_INIT) ? ENTRIES + 1000 : 64 * count + 2000;
    op_cycles  = 0;
    done_count = 0;
    while (1) begin
      @(posedge clk);
      op_cycles++;
      if (op_done === 1'b1) begin
        op_bad_seen = op_bad;
        break;
      end
      if (op_cycles > watchdog) begin
        fail($sformatf("op %0d on %0d/%04h x%0d did not finish", code, fam, top, count));
        $fatal(1, "walk watchdog");
      end
    end
    @(negedge clk);
    // the request may stay up one more cycle after done
    if ($urandom_range(1)) @(negedge clk);
    op_req = 1'b0;
    op_code = 'x;
    op_top16 = 'x;
    op_nh = 'x;
    // results into the model
    if (code == OP_INIT) begin
      for (int e = 0; e < ENTRIES; e++) begin
        model[0][e] = '0;
        model[1][e] = '0;
      end
      poisoned.delete();
    end else begin
      foreach (pending[k]) begin
        model[k/ENTRIES][k%ENTRIES] = pending[k];
        if (code == OP_WRITE) poisoned.delete(k);
      end
    end
    pending.delete();
    repeat (4) @(negedge clk);
    if (done_count != 1) fail($sformatf("%0d done pulses for one op", done_count));
  endtask

  // every RAM word against the model
  task automatic check_range(bit fam, int first, int count);
    for (int e = first; e < first + count; e++) begin
      logic [81:0] want;
      if (poisoned.exists(key(fam, e))) continue;
      want = ram_word(fam, model[fam][e]);
      if (mem_read(fam, e) !== want)
        fail($sformatf("entry %0d/%04h holds %021h, want %021h", fam, e, mem_read(fam, e), want));
    end
  endtask

  // random walk of one short route
  task automatic random_walk(bit fam, int min_len);
    int len = $urandom_range(16, min_len);
    int count = 1 << (16 - len);
    int top = $urandom_range(ENTRIES - 1) & ~(count - 1);
    int pick = $urandom_range(9);
    logic [2:0] code = (pick < 5) ? OP_INS : (pick < 8) ? OP_DEL : OP_MOD;
    int cl = (len == 0) ? 0 : $urandom_range(len - 1);
    // aim deletes and modifies at a length already in the range
    if (code != OP_INS && model[fam][top][0]) len = model[fam][top][5:1];
    // an insert at the length already held must leave the entry alone
    if (code == OP_INS && model[fam][top][0] && $urandom_range(3) == 0) len = model[fam][top][5:1];
    lk_range_fam   = fam;
    lk_range_first = top;
    lk_range_count = count;
    run_op(code, fam, top, count, len, $urandom, $urandom_range(1), cl, $urandom);
    check_range(fam, top, count);
  endtask

  task automatic mask_op(bit fam);
    int e = $urandom_range(ENTRIES - 1);
    int midx = $urandom_range(fam ? 47 : 20);
    run_op($urandom_range(1) ? OP_MSET : OP_MCLR, fam, e, 1, 0, 0, 0, 0, 0, midx);
    check_range(fam, e, 1);
  endtask

  task automatic drain;
    lk_mode = LK_OFF;
    repeat (LAT + 4) @(negedge clk);
  endtask

  // one directed lookup, flagged when the entry is expected to be lost
  task automatic direct_lookup(bit fam, int e, bit unc);
    lk_mode = LK_DIRECT;
    @(negedge clk);
    direct_fam = fam;
    direct_e = e;
    direct_unc = unc;
    direct_valid = 1;
    repeat (LAT + 4) @(negedge clk);
  endtask

  function automatic logic [31:0] rec_word0(logic [7:0] syn, int ram, int kind, int agent);
    return {4'd0, agent[3:0], kind[3:0], ram[3:0], 8'd0, syn};
  endfunction

  task automatic expect_record(string what, int e, logic [31:0] word0, bit check_syn);
    bit found = 0;
    foreach (err_log[i]) begin
      logic [63:0] r = err_log[i].rec;
      logic [31:0] mask = check_syn ? 32'hffff_ffff : 32'hffff_ff00;
      if (r[63:32] == e && ((r[31:0] ^ word0) & mask) == 0) found = 1;
    end
    if (!found) fail($sformatf("no %s error record for %04h (want word0 %08h)", what, e, word0));
    err_log.delete();
  endtask

  // errors in the stored words
  task automatic error_tests;
    int e4 = 16'h1234;
    int e6 = 16'h8765;
    int bitpos;
    logic [81:0] w;
    logic [81:0] good4;
    logic [81:0] good6;
    drain();
    err_log.delete();

    // single data bit, IPv4, lookup corrects
    good4 = mem_read(0, e4);
    bitpos = $urandom_range(V4_K - 1);
    w = good4;
    w[bitpos] = ~w[bitpos];
    mem_write(0, e4, w);
    direct_lookup(0, e4, 0);
    expect_record("corrected lookup", e4, rec_word0({1'b1, 7'(data_position(bitpos))}, 0, 1, 0), 1);
    if (mem_read(0, e4) !== w) fail("corrected entry was written back");

    // double error, IPv4, lookup flags it
    w = good4;
    w[3] = ~w[3];
    w[V4_K+1] = ~w[V4_K+1];
    mem_write(0, e4, w);
    direct_lookup(0, e4, 1);
    expect_record("uncorrectable lookup", e4, rec_word0(8'd0, 0, 2, 0), 0);
    mem_write(0, e4, good4);

    // single check bit, IPv6
    good6 = mem_read(1, e6);
    w = good6;
    w[V6_K+2] = ~w[V6_K+2];
    mem_write(1, e6, w);
    direct_lookup(1, e6, 0);
    expect_record("corrected IPv6 lookup", e6, rec_word0(8'd0, 1, 1, 0), 0);

    // engine meets a single error: corrected, logged, and the change lands
    lk_mode = LK_OFF;
    run_op(OP_MSET, 1, e6, 1, 0, 0, 0, 0, 0, 40);
    expect_record("corrected engine", e6, rec_word0(8'd0, 1, 1, 1), 0);
    check_range(1, e6, 1);

    // engine meets a double error: left as it is and logged
    w = mem_read(1, e6);
    w[10] = ~w[10];
    w[50] = ~w[50];
    mem_write(1, e6, w);
    poisoned[key(1, e6)] = 1;
    run_op(OP_INS, 1, e6 & ~16'h000f, 16, 12, 20'h5a5a5);
    expect_record("uncorrectable engine", e6, rec_word0(8'd0, 1, 2, 1), 0);
    if (mem_read(1, e6) !== w) fail("uncorrectable entry was written");
    check_range(1, e6 & ~16'h000f, 16);
    poisoned.delete();
    mem_write(1, e6, ram_word(1, model[1][e6]));
    direct_lookup(1, e6, 0);
    if (err_log.size() != 0) fail("record after repair");
    lk_mode = LK_OFF;

    // A corrected error in every entry of a walk, while lookups read a
    // corrected IPv6 entry. Every error is either the one record of its cycle
    // or counted as unlogged, and a cycle can meet three of them.
    begin
      int first = 16'h4400;
      int n = 128;
      int engine_records = 0;
      int lookup_records = 0;
      int triples_before = triple_checked;
      w = mem_read(1, e6);
      w[5] = ~w[5];
      mem_write(1, e6, w);
      for (int e = first; e < first + n; e++) begin
        w = mem_read(0, e);
        bitpos = $urandom_range(V4_K - 1);
        w[bitpos] = ~w[bitpos];
        mem_write(0, e, w);
      end
      err_log.delete();
      drop_corr_count = 0;
      drop_uncorr_count = 0;
      entry_lookups = 0;
      lk_range_fam = 1;
      lk_range_first = e6;
      lk_rate = 100;
      lk_mode = LK_ENTRY;
      run_op(OP_MOD, 0, first, n, 31, 20'h12345);
      drain();
      foreach (err_log[i]) begin
        logic [63:0] r = err_log[i].rec;
        if (r[23:20] != 4'd1) fail($sformatf("record kind %0d, want corrected", r[23:20]));
        if (err_log[i].drop_uncorr != 0) fail("uncorrectable error counted in a corrected walk");
        if (r[31:0] == rec_word0(r[7:0], 0, 1, 1) && r[63:32] >= first && r[63:32] < first + n)
          engine_records++;
        else if (r[31:0] == rec_word0(r[7:0], 1, 1, 0) && r[63:32] == e6) lookup_records++;
        else fail($sformatf("stray record %016h", r));
      end
      $display("walk over %0d corrected entries with %0d lookups of %04h: %0d engine and %0d lookup records, %0d unlogged, %0d cycles with three errors",
               n, entry_lookups, e6, engine_records, lookup_records, drop_corr_count,
               triple_checked - triples_before);
      // each entry read once by the walk, the IPv6 entry once by each lookup
      if (err_log.size() + drop_corr_count != n + entry_lookups)
        fail($sformatf("%0d records and %0d unlogged for %0d corrected errors", err_log.size(),
                       drop_corr_count, n + entry_lookups));
      if (triple_checked == triples_before) fail("no cycle with three errors");
      mem_write(1, e6, ram_word(1, model[1][e6]));
      for (int e = first; e < first + n; e++) mem_write(0, e, ram_word(0, model[0][e]));
      err_log.delete();
    end
  endtask

  // reports of uncorrectable entries, CHECK and WRITE
  task automatic report_tests;
    int ents[6] = '{16'h2000, 16'h2003, 16'h2104, 16'h2205, 16'h2306, 16'h2407};
    int e6 = 16'h9abd;
    logic [81:0] w;
    logic [47:0] wmask;
    drain();
    err_log.delete();
    reports.delete();
    foreach (ents[i]) begin
      w = mem_read(0, ents[i]);
      w[2] = ~w[2];
      w[20] = ~w[20];
      mem_write(0, ents[i], w);
      poisoned[key(0, ents[i])] = 1;
    end

    // a corrected entry is not reported
    w = mem_read(0, 16'h2800);
    mem_write(0, 16'h2800, w ^ 82'h10);
    direct_lookup(0, 16'h2800, 0);
    mem_write(0, 16'h2800, w);
    expect_no_reports("corrected lookup");

    // repeated lookups of one bad entry take one place
    bad_ready = 1'b0;
    repeat (5) direct_lookup(0, ents[0], 1);
    direct_lookup(0, ents[1], 1);
    if (bad_valid !== 1'b1 || {bad_family, bad_top16} !== {1'b0, 16'(ents[0])})
      fail("oldest report not at the head");
    // the queue holds four, further reports are dropped
    for (int i = 2; i < 6; i++) direct_lookup(0, ents[i], 1);
    bad_ready = 1'b1;
    expect_reports("queue of four", '{{1'b0, 16'(ents[0])}, {1'b0, 16'(ents[1])}, {1'b0, 16'(ents[2])},
                                      {1'b0, 16'(ents[3])}});
    if (bad_valid !== 1'b0) fail("queue not empty after four pops");

    // a dropped report comes again at the next read
    direct_lookup(0, ents[4], 1);
    expect_reports("report after a drop", '{{1'b0, 16'(ents[4])}});

    // a walk over a bad entry logs and reports it
    lk_mode = LK_OFF;
    err_log.delete();
    run_op(OP_INS, 0, ents[5] & ~3, 4, 14, 20'h13579);
    expect_record("uncorrectable walk", ents[5], rec_word0(8'd0, 0, 2, 1), 0);
    expect_reports("walk over a bad entry", '{{1'b0, 16'(ents[5])}});
    check_range(0, ents[5] & ~3, 4);

    // CHECK flags a bad entry, quietly
    err_log.delete();
    run_op(OP_CHECK, 0, ents[0], 1);
    if (op_bad_seen !== 1'b1) fail("CHECK of a bad entry not flagged");
    run_op(OP_CHECK, 0, 16'h3001, 1);
    if (op_bad_seen !== 1'b0) fail("CHECK of a clean entry flagged");
    w = mem_read(0, 16'h3002);
    mem_write(0, 16'h3002, w ^ 82'h100);
    run_op(OP_CHECK, 0, 16'h3002, 1);
    if (op_bad_seen !== 1'b0) fail("CHECK of a corrected entry flagged");
    mem_write(0, 16'h3002, w);
    if (err_log.size() != 0) fail("CHECK logged a record");
    expect_no_reports("CHECK");

    // WRITE replaces a bad entry whole, quietly
    wmask = {$urandom, $urandom};
    run_op(OP_WRITE, 0, ents[0], 1, 0, 0, 1, 9, 20'habcde, 0, wmask);
    check_range(0, ents[0], 1);
    if (model[0][ents[0]] !== {32'd0, wmask[15:0], 20'habcde, 5'd9, 1'b1})
      fail("WRITE model entry");
    if (err_log.size() != 0) fail("WRITE logged a record");
    expect_no_reports("WRITE");
    direct_lookup(0, ents[0], 0);
    if (err_log.size() != 0) fail("record after WRITE");
    expect_no_reports("lookup after WRITE");

    // IPv6, with the whole mask, under lookups of that RAM
    w = mem_read(1, e6);
    w[0] = ~w[0];
    w[77] = ~w[77];
    mem_write(1, e6, w);
    poisoned[key(1, e6)] = 1;
    direct_lookup(1, e6, 1);
    expect_reports("IPv6 lookup", '{{1'b1, 16'(e6)}});
    err_log.delete();
    lk_mode = LK_ONE_RAM;
    lk_fam_sel = 1'b0;
    lk_parity_sel = 1'b1;
    wmask = {$urandom, $urandom};
    run_op(OP_WRITE, 1, e6, 1, 0, 0, 0, 0, 0, 0, wmask);
    drain();
    check_range(1, e6, 1);
    if (model[1][e6] !== {wmask, 26'd0}) fail("WRITE without a short part");
    direct_lookup(1, e6, 0);
    if (err_log.size() != 0) fail("record after the IPv6 WRITE");
    expect_no_reports("IPv6 WRITE");

    // INIT empties the queue
    bad_ready = 1'b0;
    direct_lookup(0, ents[1], 1);
    if (bad_valid !== 1'b1) fail("no report before INIT");
    lk_mode = LK_OFF;
    run_op(OP_INIT, 0, 0, 0);
    if (bad_valid !== 1'b0) fail("report survived INIT");
    bad_ready = 1'b1;
    expect_no_reports("INIT");
    check_range(0, 0, ENTRIES);
    err_log.delete();
  endtask

  // bad entries met by both lanes in one cycle
  task automatic same_cycle_tests;
    int pair[2] = '{16'h5a02, 16'h5a03};
    int mixed[2] = '{16'h5b04, 16'h5b05};
    logic [81:0] w;
    drain();
    err_log.delete();
    reports.delete();
    drop_corr_count = 0;
    drop_uncorr_count = 0;
    foreach (pair[i]) begin
      w = mem_read(0, pair[i]);
      w[4] = ~w[4];
      w[30] = ~w[30];
      mem_write(0, pair[i], w);
      poisoned[key(0, pair[i])] = 1;
    end

    // lane 0 wins the record and the queue, lane 1 loses both
    run_op(OP_INS, 0, pair[0], 2, 15, 20'h2468a);
    if (err_log.size() != 1)
      fail($sformatf("%0d records for one pair of bad entries, want one", err_log.size()));
    else if (err_log[0].drop_uncorr != 1 || err_log[0].drop_corr != 0)
      fail($sformatf("pair of bad entries: %0d corrected and %0d uncorrectable unlogged, want 0 and 1",
                     err_log[0].drop_corr, err_log[0].drop_uncorr));
    expect_record("uncorrectable pair", pair[0], rec_word0(8'd0, 0, 2, 1), 0);
    expect_reports("pair walk", '{{1'b0, 16'(pair[0])}});
    check_range(0, pair[0], 2);

    // the entry that lost is logged and reported at its next read
    direct_lookup(0, pair[1], 1);
    if (err_log.size() != 1) fail($sformatf("%0d records for the lookup after a drop", err_log.size()));
    expect_record("lookup after a drop", pair[1], rec_word0(8'd0, 0, 2, 0), 0);
    expect_reports("lookup after a drop", '{{1'b0, 16'(pair[1])}});

    foreach (pair[i]) begin
      mem_write(0, pair[i], ram_word(0, model[0][pair[i]]));
      poisoned.delete(key(0, pair[i]));
    end
    direct_lookup(0, pair[1], 0);
    if (err_log.size() != 0) fail("record after the pair was rewritten");
    expect_no_reports("pair rewritten");

    // A corrected entry on lane 0 beside an uncorrectable one on lane 1: the
    // corrected one is logged and the other one is counted by its own kind.
    w = mem_read(0, mixed[0]);
    w[7] = ~w[7];
    mem_write(0, mixed[0], w);
    w = mem_read(0, mixed[1]);
    w[4] = ~w[4];
    w[30] = ~w[30];
    mem_write(0, mixed[1], w);
    poisoned[key(0, mixed[1])] = 1;
    drop_corr_count = 0;
    drop_uncorr_count = 0;
    run_op(OP_INS, 0, mixed[0], 2, 15, 20'h13579);
    if (err_log.size() != 1)
      fail($sformatf("%0d records for a mixed pair, want one", err_log.size()));
    else if (err_log[0].drop_uncorr != 1 || err_log[0].drop_corr != 0)
      fail($sformatf("mixed pair: %0d corrected and %0d uncorrectable unlogged, want 0 and 1",
                     err_log[0].drop_corr, err_log[0].drop_uncorr));
    expect_record("mixed pair", mixed[0], rec_word0(8'd0, 0, 1, 1), 0);
    expect_reports("mixed pair", '{{1'b0, 16'(mixed[1])}});
    check_range(0, mixed[0], 2);
    mem_write(0, mixed[1], ram_word(0, model[0][mixed[1]]));
    poisoned.delete(key(0, mixed[1]));
    err_log.delete();
  endtask

  int walk_cycles_idle;

  initial begin
    rd_valid = 1'b0;
    op_req = 1'b0;
    op_code = OP_INIT;
    op_family = 1'b0;
    op_top16 = '0;
    op_count = '0;
    op_len = '0;
    op_nh = '0;
    op_cover_valid = 1'b0;
    op_cover_len = '0;
    op_cover_nh = '0;
    op_mask_idx = '0;
    op_mask = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // empty table, no lookups during init
    run_op(OP_INIT, 0, 0, 0);
    check_range(0, 0, ENTRIES);
    check_range(1, 0, ENTRIES);
    $display("init done after %0d cycles", op_cycles);

    // /0 walk on an idle RAM
    run_op(OP_INS, 0, 0, ENTRIES, 0, 20'h00abc);
    walk_cycles_idle = op_cycles;
    check_range(0, 0, ENTRIES);
    $display("walk of %0d entries took %0d cycles, %0.3f entries per cycle", ENTRIES,
             walk_cycles_idle, real'(ENTRIES) / real'(walk_cycles_idle));
    if (real'(ENTRIES) / real'(walk_cycles_idle) < 0.95) fail("walk slower than 0.95 per cycle");

    // random ops under random traffic
    lk_mode = LK_RANDOM;
    lk_rate = 100;
    for (int n = 0; n < 60; n++) begin
      lk_rate = (n % 3 == 0) ? 100 : 60;
      if (n % 4 == 3) mask_op($urandom_range(1));
      else random_walk($urandom_range(1), 6);
    end

    // lookups aimed at the range being walked
    lk_mode = LK_RANGE;
    for (int n = 0; n < 80; n++) begin
      lk_rate = (n % 2 == 0) ? 100 : 70;
      random_walk($urandom_range(1), 4);
    end

    // /0 walk on IPv6 under full random traffic
    lk_mode = LK_RANDOM;
    lk_rate = 100;
    run_op(OP_INS, 1, 0, ENTRIES, 0, 20'h00def);
    check_range(1, 0, ENTRIES);
    $display("IPv6 /0 walk under traffic took %0d cycles", op_cycles);

    // every lookup on the one RAM the walk needs most
    for (int n = 0; n < 6; n++) begin
      automatic bit fam = $urandom_range(1);
      automatic int held_before = held_cycles;
      lk_mode = LK_ONE_RAM;
      lk_rate = 100;
      lk_fam_sel = fam;
      lk_parity_sel = $urandom_range(1);
      random_walk(fam, 10);
      if (held_cycles == held_before && op_cycles > 40)
        fail($sformatf("walk of %0d cycles on a busy RAM made no hold", op_cycles));
    end
    $display("held cycles so far %0d", held_cycles);

    // mask ops under single-RAM traffic
    for (int n = 0; n < 10; n++) begin
      lk_fam_sel = $urandom_range(1);
      lk_parity_sel = $urandom_range(1);
      mask_op(lk_fam_sel);
    end

    error_tests();
    report_tests();
    same_cycle_tests();

    // final contents
    drain();
    lk_mode = LK_RANDOM;
    for (int n = 0; n < 20; n++) random_walk($urandom_range(1), 8);
    drain();
    check_range(0, 0, ENTRIES);
    check_range(1, 0, ENTRIES);
    if (expect_q.size() != 0) fail("lookups without results");
    $display("lookups checked %0d, held cycles %0d", lookups_checked, held_cycles);
    $display("cycles with 1, 2 and 3 detected errors: %0d, %0d, %0d", cycles_by_errors[1],
             cycles_by_errors[2], cycles_by_errors[3]);
    if (lookups_checked < 100000) fail("too few lookups checked");
    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule

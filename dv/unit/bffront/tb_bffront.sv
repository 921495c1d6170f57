// Unit testbench of the filter stage front end (pack, lanes, issue) against a query model
`timescale 1ns / 1ps
module tb;

  localparam AW = 12;
  localparam RA_AW = 6;
  localparam POS_W = 10;
  localparam ROWS = 16;
  localparam QDEPTH = 6;
  localparam NL = 48;
  localparam HW = 53;
  localparam TW = 10;
  localparam QW = HW + TW;
  localparam NB = 32;
  localparam ENTRIES = 1 << RA_AW;
  localparam QCREDITS = NB * ROWS;
  localparam ECREDITS = ENTRIES;
  localparam OLDEST_WAIT = 1;
  localparam WATCHDOG = 2000;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // pack inputs
  logic             in_valid = 1'b0;
  logic [      6:0] in_slot = '0;
  logic             in_family = 1'b0;
  logic [     63:0] in_prefix = '0;
  logic [NL*HW-1:0] in_hash = '0;
  logic [     47:0] in_same = '0;
  logic [     47:0] in_mask = '0;
  logic             in_uncorrectable = 1'b0;
  logic             in_short_valid = 1'b0;
  logic [      4:0] in_short_len = '0;
  logic [     19:0] in_short_nh = '0;

  // pack register
  wire              pk_valid_q;
  wire  [     63:0] pk_query_valid_q;
  wire  [64*QW-1:0] pk_query_q;
  wire  [POS_W-1:0] pk_wpos_q;
  wire  [RA_AW-1:0] pk_entry_q;
  wire  [      2:0] pk_span_q;
  wire  [      5:0] pk_total_q;
  wire              pk_follow_q;
  wire  [     47:0] pk_queried_q;
  wire  [     98:0] pk_ctx_q;
  wire  [     35:0] pk_group_above_q;
  wire  [      6:0] pk_pcredit_q;
  wire  [      5:0] pk_qcredit;
  wire  [      1:0] pk_ecredit;

  // lanes and issue
  wire  [     31:0] head_valid;
  wire  [32*QW-1:0] head_query;
  wire  [   32*5-1:0] head_bank;
  wire  [     31:0] head_pop;
  wire  [      4:0] oldest_lane_q;
  wire  [      8:0] qcredit_ret;
  wire  [      8:0] credit_sum;
  wire  [ 32*5-1:0] lane_count;
  logic [     31:0] bank_freed = '0;
  wire  [     63:0] stg_valid_q;
  wire  [64*AW-1:0] stg_word_q;
  wire  [64*36-1:0] stg_bits_q;
  wire  [64*TW-1:0] stg_tag_q;
  wire  [ 32*3-1:0] space;

  jl_bf_pack #(
      .RA_AW(RA_AW),
      .POS_W(POS_W)
  ) u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_slot         (in_slot),
      .in_family       (in_family),
      .in_prefix       (in_prefix),
      .in_hash         (in_hash),
      .in_same         (in_same),
      .in_mask         (in_mask),
      .in_uncorrectable(in_uncorrectable),
      .in_short_valid  (in_short_valid),
      .in_short_len    (in_short_len),
      .in_short_nh     (in_short_nh),
      .pk_valid_q      (pk_valid_q),
      .pk_query_valid_q(pk_query_valid_q),
      .pk_query_q      (pk_query_q),
      .pk_wpos_q       (pk_wpos_q),
      .pk_entry_q      (pk_entry_q),
      .pk_span_q       (pk_span_q),
      .pk_total_q      (pk_total_q),
      .pk_follow_q     (pk_follow_q),
      .pk_queried_q    (pk_queried_q),
      .pk_ctx_q        (pk_ctx_q),
      .pk_group_above_q(pk_group_above_q),
      .pk_pcredit_q    (pk_pcredit_q),
      .pk_qcredit      (pk_qcredit),
      .pk_ecredit      (pk_ecredit)
  );

  jl_bf_lanes #(
      .ROWS (ROWS),
      .POS_W(POS_W)
  ) u_lanes (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_load      (pk_valid_q),
      .in_valid     (pk_query_valid_q),
      .in_query     (pk_query_q),
      .in_wpos      (pk_wpos_q),
      .head_valid   (head_valid),
      .head_query   (head_query),
      .head_bank    (head_bank),
      .head_pop     (head_pop),
      .oldest_lane_q(oldest_lane_q),
      .qcredit_ret  (qcredit_ret),
      .in_credit    (pk_qcredit),
      .credit_sum   (credit_sum),
      .lane_count   (lane_count)
  );

  jl_bf_issue #(
      .BF_WORD_AW(AW),
      .TAG_W     (TW),
      .QDEPTH    (QDEPTH)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_valid (head_valid),
      .head_query (head_query),
      .head_bank  (head_bank),
      .oldest_lane(oldest_lane_q),
      .head_pop   (head_pop),
      .bank_freed (bank_freed),
      .stg_valid_q(stg_valid_q),
      .stg_word_q (stg_word_q),
      .stg_bits_q (stg_bits_q),
      .stg_tag_q  (stg_tag_q),
      .space      (space)
  );

  // lookups as the request unit and the index hand them over
  typedef struct {
    int             id;
    bit             family;
    bit [6:0]       slot;
    bit [63:0]      prefix;
    bit [NL*HW-1:0] hash;
    bit [NL-1:0]    same;
    bit [NL-1:0]    mask;
    bit             unc;
    bit             short_valid;
    bit [4:0]       short_len;
    bit [19:0]      short_nh;
  } lookup_t;

  // one expected query, found by its tag
  typedef struct {
    bit [HW-1:0] hash;
    longint      pos;
    int          lookup;
  } query_t;

  // traffic and bank settings of a phase
  localparam MODE_MIXED = 0;
  localparam MODE_FIXED = 1;
  int gen_mode;
  int gen_k;
  int offer_pct;
  int follow_pct;
  int unc_pct;
  int skew_pct;
  int serve_pct;
  int stall_pct;
  int fe_delay;
  int ret_delay;
  bit gen_on;
  int gen_left;

  // front end and credit pools
  lookup_t fe_q[$];
  longint fe_ready[$];
  lookup_t pack_wait[$];
  int qfree;
  int efree;
  int qret_pipe[$];
  int eret_pipe[$];
  longint q_reserved;
  longint q_returned;
  longint e_reserved;
  longint e_returned;
  int next_id;

  // model of the pack register and the stream
  bit [NL-1:0] prev_queried;
  longint w_model;
  int entry_model;
  query_t expect_q[int];
  longint lane_next[NB];
  longint lane_written[NB];
  longint lane_popped[NB];
  bit issued_ring[1024];
  int bank_ring[1024];
  longint w_present;
  longint oldest_tb;
  longint oldest_hist[$];
  longint dut_returned;

  // staging, banks and release
  query_t popped_prev[int];
  int popped_prev_bank[int];
  int popped_prev_lane[int];
  int bank_q[NB][$];
  int bank_stall[NB];
  int open_queries[int];
  int span_of[int];
  int release_q[$];

  // values for the inputs at the next edge
  logic [31:0] freed_next;
  bit drive_valid;
  lookup_t drive;

  // results
  int errors;
  longint cycle;
  longint lookups_in;
  longint queries_issued;
  longint followers;
  longint unc_seen;
  longint idle_since;
  int oldest_wait;
  int oldest_wait_max;
  longint oldest_prev;
  int lane_max;
  int bank_max;
  longint win_cycles;
  longint win_queries;
  longint win_lookups;
  bit win_on;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic bit [NL-1:0] queried_of(lookup_t lk);
    bit [NL-1:0] q = lk.mask;
    if (!lk.family) q[NL-1:16] = '0;
    if (lk.unc) q = '0;
    return q;
  endfunction

  function automatic int count_of(bit [NL-1:0] q);
    int n = 0;
    for (int i = 0; i < NL; i++) n += q[i];
    return n;
  endfunction

  function automatic bit [HW-1:0] rand_hash();
    bit [HW-1:0] h;
    h = {$urandom, $urandom};
    if ($urandom_range(99) < skew_pct) h[4:0] = 5'($urandom_range(3));
    return h;
  endfunction

  // a new lookup of the phase's traffic
  function automatic lookup_t make_lookup(bit [NL-1:0] last);
    lookup_t lk;
    int density;
    lk.id = next_id++;
    lk.slot = 7'(lk.id);
    lk.prefix = {$urandom, $urandom};
    lk.short_valid = 1'($urandom);
    lk.short_len = 5'($urandom);
    lk.short_nh = 20'($urandom);
    for (int i = 0; i < NL; i++) lk.hash[i*HW+:HW] = rand_hash();
    lk.same = ($urandom_range(1) == 0) ? '1 : {$urandom, $urandom};
    lk.unc  = 1'b0;
    if (gen_mode == MODE_FIXED) begin
      int placed = 0;
      lk.family = 1'b1;
      lk.same   = '0;
      lk.mask   = '0;
      while (placed < gen_k) begin
        int i = $urandom_range(NL - 1);
        if (!lk.mask[i]) begin
          lk.mask[i] = 1'b1;
          placed++;
        end
      end
      return lk;
    end
    lk.family = ($urandom_range(99) < 30);
    case ($urandom_range(
        4
    ))
      0: density = 0;
      1: density = 10;
      2: density = 30;
      3: density = 60;
      default: density = 100;
    endcase
    for (int i = 0; i < NL; i++) lk.mask[i] = ($urandom_range(99) < density);
    if ($urandom_range(99) < unc_pct) lk.unc = 1'b1;
    // a repeat of the lookup before, which becomes a follower when same covers it
    if (last != '0 && $urandom_range(99) < follow_pct) begin
      lk.family = (last[NL-1:16] != '0) ? 1'b1 : 1'($urandom);
      lk.mask   = last;
      if (!lk.family) lk.mask[NL-1:16] = 32'($urandom);
      lk.unc  = 1'b0;
      lk.same = ($urandom_range(3) == 0) ? last ^ (48'd1 << $urandom_range(NL - 1)) : '1;
    end
    return lk;
  endfunction

  function automatic bit follows(lookup_t lk);
    bit [NL-1:0] q = queried_of(lk);
    return (q != '0) && (q == prev_queried) && ((q & ~lk.same) == '0);
  endfunction

  function automatic int span_of_lookup(lookup_t lk, bit follow);
    int k = count_of(queried_of(lk));
    return (follow || k == 0) ? 1 : (k + 15) / 16;
  endfunction

  // queried lengths in the groups of eight above each group
  function automatic bit [35:0] group_above_of(bit [NL-1:0] q);
    bit [35:0] above = '0;
    for (int g = 0; g < 6; g++) above[g*6+:6] = 6'(count_of(q >> (8 * (g + 1))));
    return above;
  endfunction

  // the surpluses of the lookup in its arrival cycle, after the lookup before has been taken
  task automatic check_arrival();
    if (in_valid && pack_wait.size() == 0) begin
      fail("lookup at the pack input that was never driven");
    end else if (in_valid) begin
      automatic lookup_t lk = pack_wait[0];
      automatic bit follow = follows(lk);
      automatic int span = span_of_lookup(lk, follow);
      automatic int issued = follow ? 0 : count_of(queried_of(lk));
      automatic int reserve = lk.family ? 48 : 16;
      if (pk_qcredit != 6'(reserve - issued) || pk_ecredit != 2'((lk.family ? 3 : 1) - span)) begin
        fail($sformatf(
             "lookup %0d: query and entry surpluses %0d %0d, expected %0d %0d",
             lk.id,
             pk_qcredit,
             pk_ecredit,
             reserve - issued,
             (lk.family ? 3 : 1) - span
             ));
      end
    end else if (pk_qcredit != '0 || pk_ecredit != '0) begin
      fail("query or entry surplus without a lookup");
    end
  endtask

  // the pack register against the model, and the queries it adds to the stream
  task automatic take_pack(lookup_t lk);
    bit [NL-1:0] q = queried_of(lk);
    int k = count_of(q);
    bit follow = follows(lk);
    int span = span_of_lookup(lk, follow);
    int issued = follow ? 0 : k;
    int reserve = lk.family ? 48 : 16;
    bit [98:0] ctx = {
      lk.unc, lk.short_nh, lk.short_len, lk.short_valid, lk.prefix, lk.family, lk.slot
    };
    bit [63:0] valid_exp = '0;
    prev_queried = q;
    lookups_in++;
    if (follow) followers++;
    if (lk.unc) unc_seen++;
    if (pk_total_q != 6'(k) || pk_span_q != 3'(span) || pk_follow_q != follow ||
        pk_queried_q != q || pk_ctx_q != ctx || pk_entry_q != RA_AW'(entry_model) ||
        pk_wpos_q != POS_W'(w_model + issued) || pk_group_above_q != group_above_of(
            q
        )) begin
      fail($sformatf(
           "lookup %0d: pack record total %0d span %0d follow %0d entry %0d wpos %0d, expected %0d %0d %0d %0d %0d",
           lk.id,
           pk_total_q,
           pk_span_q,
           pk_follow_q,
           pk_entry_q,
           pk_wpos_q,
           k,
           span,
           follow,
           entry_model % ENTRIES,
           (w_model + issued) % 1024
           ));
    end
    if (pk_pcredit_q != 7'(reserve - k)) begin
      fail($sformatf("lookup %0d: probe-work surplus %0d", lk.id, pk_pcredit_q));
    end
    // ranks longest length first, each at position w + rank
    if (!follow) begin
      int rank = 0;
      for (int i = NL - 1; i >= 0; i--) begin
        if (q[i]) begin
          automatic query_t e;
          automatic int tag = (((entry_model + rank / 16) % ENTRIES) << 4) | (rank % 16);
          automatic int lane = int'((w_model + rank) % NB);
          e.hash = lk.hash[i*HW+:HW];
          e.pos = w_model + rank;
          e.lookup = lk.id;
          if (expect_q.exists(tag)) begin
            fail($sformatf("tag %0d given twice while outstanding", tag));
          end
          expect_q[tag] = e;
          issued_ring[e.pos%1024] = 1'b0;
          bank_ring[e.pos%1024] = int'(e.hash[4:0]);
          valid_exp[rank<NB?lane : NB+lane] = 1'b1;
          lane_written[lane]++;
          rank++;
        end
      end
    end
    if (pk_query_valid_q != valid_exp) begin
      fail($sformatf(
           "lookup %0d: query valid bits %h, expected %h", lk.id, pk_query_valid_q, valid_exp));
    end
    open_queries[lk.id] = issued;
    span_of[lk.id] = span;
    release_q.push_back(lk.id);
    w_model += issued;
    w_present   = w_model;
    entry_model = (entry_model + span) % ENTRIES;
  endtask

  // one cycle of the model, from the values the cycle ended with
  task automatic step();
    query_t popped_now[int];
    int popped_now_bank[int];
    int popped_now_lane[int];
    int staged[NB];
    int served[NB];
    int qret;
    int eret = 0;
    longint oldest_start;
    bit oldest_present;
    int pops = 0;

    // lane occupancy, from the lookups packed and the queries issued before this cycle
    for (int l = 0; l < NB; l++) begin
      automatic int n = int'(lane_count[l*5+:5]);
      if (n > ROWS) fail($sformatf("lane %0d holds %0d queries", l, n));
      if (n > lane_max) lane_max = n;
      if (longint'(n) != lane_written[l] - lane_popped[l]) begin
        fail($sformatf("lane %0d count %0d, model %0d", l, n, lane_written[l] - lane_popped[l]));
      end
    end

    // pack register
    if (pk_valid_q) begin
      if (pack_wait.size() == 0) fail("pack register holds a lookup that never arrived");
      else take_pack(pack_wait.pop_front());
    end else if (pk_query_valid_q != '0) begin
      fail("query valid bits without a lookup");
    end
    check_arrival();
    oldest_start   = oldest_tb;
    oldest_present = (oldest_tb < w_present);

    // pops: each lane's next position, in stream order
    for (int l = 0; l < NB; l++) begin
      if (head_pop[l]) begin
        automatic int tag = int'(head_query[l*QW+HW+:TW]);
        pops++;
        if (!head_valid[l]) fail($sformatf("lane %0d popped without a head", l));
        if (!expect_q.exists(tag)) begin
          fail($sformatf("lane %0d issued tag %0d, not outstanding", l, tag));
        end else begin
          automatic query_t e = expect_q[tag];
          if (e.hash != head_query[l*QW+:HW])
            fail($sformatf("tag %0d issued with another hash", tag));
          if (e.pos != lane_next[l]) begin
            fail($sformatf("lane %0d issued position %0d, expected %0d", l, e.pos, lane_next[l]));
          end
          lane_next[l] += NB;
          lane_popped[l]++;
          issued_ring[e.pos%1024] = 1'b1;
          expect_q.delete(tag);
          popped_now[tag] = e;
          popped_now_bank[tag] = int'(e.hash[4:0]);
          popped_now_lane[tag] = l;
        end
      end
    end
    queries_issued += pops;
    if (win_on) begin
      win_cycles++;
      win_queries += pops;
      win_lookups += pk_valid_q;
    end

    // the oldest query issues within a bound once its bank has room
    if (oldest_present) begin
      automatic int bank = bank_ring[oldest_start%1024];
      if (oldest_start != oldest_prev) oldest_wait = 0;
      if (!issued_ring[oldest_start%1024] && space[bank*3+:3] != 3'd0) begin
        oldest_wait++;
        if (oldest_wait > oldest_wait_max) oldest_wait_max = oldest_wait;
        if (oldest_wait > OLDEST_WAIT) begin
          fail($sformatf(
               "oldest query %0d waits %0d cycles with room in bank %0d",
               oldest_start,
               oldest_wait,
               bank
               ));
        end
      end
      oldest_prev = oldest_start;
    end
    while (oldest_tb < w_present && issued_ring[oldest_tb%1024]) oldest_tb++;
    oldest_hist.push_back(oldest_tb);

    // query credits come back as the oldest position moves, a cycle later
    dut_returned += qcredit_ret;
    if (oldest_hist.size() > 1) begin
      automatic longint expect_ret = oldest_hist.pop_front();
      if (dut_returned != expect_ret) begin
        fail($sformatf("query credits returned %0d, oldest position %0d", dut_returned, expect_ret
             ));
      end
    end

    // staging: the queries popped the cycle before, each on a port of its bank
    for (int b = 0; b < NB; b++) staged[b] = 0;
    for (int p = 0; p < 64; p++) begin
      if (stg_valid_q[p]) begin
        automatic int tag = int'(stg_tag_q[p*TW+:TW]);
        automatic int b = p / 2;
        staged[b]++;
        if (!popped_prev.exists(tag)) begin
          fail($sformatf("port %0d staged tag %0d, not issued the cycle before", p, tag));
        end else begin
          automatic query_t e = popped_prev[tag];
          if (popped_prev_bank[tag] != b || stg_word_q[p*AW+:AW] != e.hash[5+:AW] ||
              stg_bits_q[p*36+:36] != e.hash[17+:36]) begin
            fail($sformatf("port %0d staged tag %0d with a wrong bank, word or bits", p, tag));
          end
          if (popped_prev_lane[tag] % 2 != p % 2) begin
            fail($sformatf("port %0d staged tag %0d from lane %0d", p, tag, popped_prev_lane[tag]));
          end
          bank_q[b].push_back(e.lookup);
          popped_prev.delete(tag);
        end
      end
    end
    if (popped_prev.size() != 0)
      fail($sformatf("%0d issued queries never staged", popped_prev.size()));
    popped_prev = popped_now;
    popped_prev_bank = popped_now_bank;
    popped_prev_lane = popped_now_lane;

    // banks: each answers its oldest query when it may, and frees the entry a cycle later
    for (int b = 0; b < NB; b++) begin
      served[b] = 0;
      if (bank_stall[b] > 0) begin
        bank_stall[b]--;
      end else if ($urandom_range(99) < stall_pct) begin
        bank_stall[b] = $urandom_range(30, 5);
      end
      if (bank_stall[b] == 0 && bank_q[b].size() > staged[b] && $urandom_range(
              99
          ) < serve_pct) begin
        automatic int id = bank_q[b].pop_front();
        open_queries[id]--;
        served[b] = 1;
      end
      if (bank_q[b].size() > QDEPTH) fail($sformatf("bank %0d queue over %0d", b, QDEPTH));
      if (bank_q[b].size() > bank_max) bank_max = bank_q[b].size();
    end
    for (int b = 0; b < NB; b++) freed_next[b] = served[b][0];

    // reassembly: the head lookup and the one after it leave once all their queries are answered
    for (int r = 0; r < 2; r++) begin
      if (release_q.size() != 0 && open_queries[release_q[0]] == 0) begin
        automatic int id = release_q.pop_front();
        eret += span_of[id];
        open_queries.delete(id);
        span_of.delete(id);
      end
    end

    // credit returns through the registers of the filter stage and the request unit
    qret = int'(pk_qcredit) + int'(qcredit_ret);
    if (credit_sum != 9'(qret))
      fail($sformatf("lane credit sum %0d, pack surplus %0d plus lane return %0d", credit_sum, pk_qcredit,
                     qcredit_ret));
    eret += int'(pk_ecredit);
    q_returned += qret;
    e_returned += eret;
    qret_pipe.push_back(qret);
    eret_pipe.push_back(eret);
    while (qret_pipe.size() > ret_delay) begin
      qfree += qret_pipe.pop_front();
      efree += eret_pipe.pop_front();
    end
    if (qfree > QCREDITS || efree > ECREDITS) fail("more credits returned than reserved");

    if (pops != 0 || pk_valid_q || (release_q.size() == 0 && !gen_on)) idle_since = cycle;
    if (cycle - idle_since > WATCHDOG) begin
      $fatal(
          1,
          "no progress for %0d cycles, %0d queries outstanding, %0d query and %0d entry credits free",
          WATCHDOG, expect_q.size(), qfree, efree);
    end
  endtask

  // admission with the credit rule of the request unit, and the front end's latency
  task automatic admit();
    lookup_t lk;
    if (gen_on && gen_left > 0 && qfree >= 48 && efree >= 3 && $urandom_range(99) < offer_pct) begin
      lk = make_lookup(
          fe_q.size() != 0 ? queried_of(
              fe_q[$]
          ) : pack_wait.size() != 0 ? queried_of(
              pack_wait[$]) : prev_queried
      );
      qfree -= lk.family ? 48 : 16;
      efree -= lk.family ? 3 : 1;
      q_reserved += lk.family ? 48 : 16;
      e_reserved += lk.family ? 3 : 1;
      fe_q.push_back(lk);
      fe_ready.push_back(cycle + fe_delay);
      gen_left--;
    end
    if (fe_q.size() != 0 && fe_ready[0] <= cycle) begin
      lk = fe_q.pop_front();
      void'(fe_ready.pop_front());
      pack_wait.push_back(lk);
      drive_valid = 1'b1;
      drive = lk;
    end else begin
      drive_valid = 1'b0;
      drive.mask  = {$urandom, $urandom};
      drive.unc   = 1'($urandom);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      step();
      admit();
      bank_freed <= freed_next;
      in_valid <= drive_valid;
      in_slot <= drive.slot;
      in_family <= drive.family;
      in_prefix <= drive.prefix;
      in_hash <= drive.hash;
      in_same <= drive.same;
      in_mask <= drive.mask;
      in_uncorrectable <= drive.unc;
      in_short_valid <= drive.short_valid;
      in_short_len <= drive.short_len;
      in_short_nh <= drive.short_nh;
    end
  end

  // runs until every lookup of the phase has been admitted, then drains
  task automatic run_phase(string name, int lookups);
    longint start = cycle;
    gen_left = lookups;
    gen_on   = 1'b1;
    while (gen_left > 0) @(posedge clk);
    gen_on = 1'b0;
    drain();
    $display("%s: %0d lookups in %0d cycles, lanes up to %0d queries, banks up to %0d", name,
             lookups, cycle - start, lane_max, bank_max);
  endtask

  task automatic drain();
    int n = 0;
    int keep_serve = serve_pct;
    int keep_stall = stall_pct;
    serve_pct = 100;
    stall_pct = 0;
    while (fe_q.size() != 0 || pack_wait.size() != 0 || expect_q.size() != 0 ||
           release_q.size() != 0 || qfree != QCREDITS || efree != ECREDITS || n < 10) begin
      @(posedge clk);
      n++;
      if (n > 20000) $fatal(1, "drain did not finish");
    end
    serve_pct = keep_serve;
    stall_pct = keep_stall;
  endtask

  // issue rate of a run of lookups with k lengths each, banks taking one query a cycle
  task automatic measure(int k, output real queries_per_cycle, output real lookups_per_cycle);
    gen_mode = MODE_FIXED;
    gen_k = k;
    offer_pct = 100;
    skew_pct = 0;
    serve_pct = 100;
    stall_pct = 0;
    fe_delay = 4;
    ret_delay = 2;
    gen_left = 3000;
    gen_on = 1'b1;
    repeat (300) @(posedge clk);
    win_cycles = 0;
    win_queries = 0;
    win_lookups = 0;
    win_on = 1'b1;
    while (gen_left > 300) @(posedge clk);
    win_on   = 1'b0;
    gen_left = 0;
    gen_on   = 1'b0;
    drain();
    queries_per_cycle = real'(win_queries) / real'(win_cycles);
    lookups_per_cycle = real'(win_lookups) / real'(win_cycles);
  endtask

  initial begin
    real rate32_q, rate32_l, rate48_q, rate48_l;
    for (int l = 0; l < NB; l++) begin
      lane_next[l] = l;
      lane_written[l] = 0;
      lane_popped[l] = 0;
      bank_stall[l] = 0;
    end
    qfree  = QCREDITS;
    efree  = ECREDITS;
    gen_on = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // mixed traffic, banks at random rates
    gen_mode = MODE_MIXED;
    offer_pct = 90;
    follow_pct = 15;
    unc_pct = 3;
    skew_pct = 10;
    serve_pct = 70;
    stall_pct = 1;
    fe_delay = 4;
    ret_delay = 2;
    run_phase("mixed", 6000);

    // slow banks, so that the lanes fill and the credits hold the lookups back
    serve_pct = 15;
    stall_pct = 2;
    skew_pct  = 40;
    offer_pct = 100;
    run_phase("slow banks", 3000);

    // credits back at once and a short front end
    serve_pct = 50;
    stall_pct = 1;
    skew_pct  = 20;
    fe_delay  = 1;
    ret_delay = 0;
    run_phase("short credit loop", 4000);

    // identical lookups in a row
    follow_pct = 80;
    fe_delay   = 4;
    ret_delay  = 2;
    serve_pct  = 80;
    run_phase("followers", 2000);

    // all 48 lengths, with conflicts in few banks
    gen_mode = MODE_FIXED;
    gen_k = 48;
    skew_pct = 50;
    serve_pct = 60;
    run_phase("48 lengths, skewed banks", 1500);

    measure(32, rate32_q, rate32_l);
    measure(48, rate48_q, rate48_l);

    // end checks
    if (q_returned != q_reserved || qfree != QCREDITS) begin
      fail($sformatf("query credits: %0d reserved, %0d returned", q_reserved, q_returned));
    end
    if (e_returned != e_reserved || efree != ECREDITS) begin
      fail($sformatf("entry credits: %0d reserved, %0d returned", e_reserved, e_returned));
    end
    if (dut_returned != w_model) begin
      fail($sformatf("lanes returned %0d query credits for %0d queries", dut_returned, w_model));
    end
    if (followers == 0 || unc_seen == 0) fail("no follower or no uncorrectable entry was seen");
    $display("lookups %0d, queries issued %0d, followers %0d, uncorrectable %0d", lookups_in,
             queries_issued, followers, unc_seen);
    $display("query credits reserved %0d, returned %0d (pack %0d, lanes %0d)", q_reserved,
             q_returned, q_returned - dut_returned, dut_returned);
    $display(
        "fullest lane %0d of %0d rows, fullest bank queue %0d of %0d, longest wait of the oldest query with room %0d cycles",
        lane_max, ROWS, bank_max, QDEPTH, oldest_wait_max);
    $display(
        "issue rate, banks taking one query a cycle: 32 lengths %0.2f queries (%0.3f lookups) a cycle, 48 lengths %0.2f queries (%0.3f lookups) a cycle",
        rate32_q, rate32_l, rate48_q, rate48_l);
    if (rate32_l < 0.5 || rate48_l < 0.33) begin
      fail("issue rate below 0.5 lookups a cycle for 32 lengths or 0.33 for 48 lengths");
    end
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule

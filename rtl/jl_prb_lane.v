// One probe lane: the context of the 64 reorder slots of one parity and the
// probe loop around the lane's bank request. A lookup enters the loop from
// the age pick, or straight from the filter stage when the lane has nothing
// ready, and probes its longest remaining length. While a probe is in flight
// the key and hash of the next length are prepared, so a miss can go
// straight back to the bank request, which always goes to the oldest lookup
// with a probe ready. The hit or miss is decided on the raw entries when all
// eight are clean, and on the corrected entries a cycle later otherwise.
module jl_prb_lane #(
    parameter LANE = 0,
    parameter HT_BUCKET_AW = 14
) (
    input wire          clk,
    input wire          rst_n,
    input wire [2447:0] seed_hi,
    input wire [   6:0] head,

    // lookups from the filter stage
    input wire        in_valid,
    input wire [ 6:0] in_slot,
    input wire        in_family,
    input wire [63:0] in_prefix,
    input wire [47:0] in_pos,
    input wire        in_short_valid,
    input wire [ 4:0] in_short_len,
    input wire [19:0] in_short_nh,

    // bank request, held until granted
    output wire                    req_valid,
    output wire [             6:0] req_slot,
    output wire [HT_BUCKET_AW-1:0] req_bucket_a,
    output wire [HT_BUCKET_AW-1:0] req_bucket_b,
    output wire [             7:0] req_banks,
    output wire [             7:0] req_banks_a,
    output wire                    req_take,
    output wire [             6:0] next_slot,
    input  wire                    gnt,

    // read data of every way RAM, bank b way w at [(b*4+w)*96 +: 96]
    input wire [3071:0] rd_data,

    // results
    output wire        res_valid,
    output wire [ 6:0] res_slot,
    output wire [ 1:0] res_kind,
    output wire [19:0] res_nh,
    output wire [ 6:0] res_len,

    // positive lengths never probed, with the lookup's result
    output wire [47:0] end_rem,
    output wire        miss,

    // correction report of the fall-back stage, entries 0-3 bucket A, 4-7 bucket B
    output wire                    ecc_valid,
    output wire [             7:0] ecc_corr,
    output wire [             7:0] ecc_uncorr,
    output wire [            63:0] ecc_syn,
    output wire [             2:0] ecc_bank_a,
    output wire [             2:0] ecc_bank_b,
    output wire [HT_BUCKET_AW-1:0] ecc_bucket_a,
    output wire [HT_BUCKET_AW-1:0] ecc_bucket_b
);

  // shared constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_SLOTS = JL_SLOTS / 2;
  localparam IDX_W = JL_SLOT_W - 1;
  localparam TOP_W = JL_LIDX_W;
  localparam AW = HT_BUCKET_AW;
  localparam ENTRIES = 2 * JL_HT_WAYS;
  localparam SHORT_W = 1 + JL_SLEN_W + JL_NH_W;

  // probe record, from the request register to the decision stage
  localparam T_SNH = 0;
  localparam T_SLEN = T_SNH + JL_NH_W;
  localparam T_SV = T_SLEN + JL_SLEN_W;
  localparam T_REM = T_SV + 1;
  localparam T_BKTB = T_REM + JL_NLONG;
  localparam T_BKTA = T_BKTB + AW;
  localparam T_SELA = T_BKTA + AW;
  localparam T_BANKS = T_SELA + JL_HT_BANKS;
  localparam T_BANKB = T_BANKS + JL_HT_BANKS;
  localparam T_BANKA = T_BANKB + JL_HT_BANK_W;
  localparam T_MARK = T_BANKA + JL_HT_BANK_W;
  localparam T_LEN = T_MARK + JL_HE_MARK_W;
  localparam T_FAM = T_LEN + JL_LEN_W;
  localparam T_SLOT = T_FAM + 1;
  localparam T_W = T_SLOT + JL_SLOT_W;

  // Positive lengths above each length, as a log-depth prefix OR. The
  // highest length, the lengths left after it and the prefix mask all come
  // from it without a priority chain.
  function [JL_NLONG-1:0] f_above;
    input [JL_NLONG-1:0] pos;
    reg [JL_NLONG-1:0] span;
    integer step;
    begin
      span = pos;
      for (step = 1; step < JL_NLONG; step = step * 2) begin
        span = span | (span >> step);
      end
      f_above = span >> 1;
    end
  endfunction

  // index of a one-hot length vector, from length 17
  function [TOP_W-1:0] f_index;
    input [JL_NLONG-1:0] onehot;
    integer i;
    integer b;
    begin
      f_index = {TOP_W{1'b0}};
      for (b = 0; b < TOP_W; b = b + 1) begin
        for (i = 0; i < JL_NLONG; i = i + 1) begin
          if (((i >> b) & 1) != 0) f_index[b] = f_index[b] | onehot[i];
        end
      end
    end
  endfunction

  // key-form prefix bits kept, from the lengths above the probed one
  function [JL_PFX_W-1:0] f_keep_above;
    input [JL_NLONG-1:0] above;
    integer u;
    begin
      f_keep_above = {JL_PFX_W{1'b1}};
      for (u = 0; u < JL_NLONG - 1; u = u + 1) begin
        f_keep_above[JL_NLONG-2-u] = above[u];
      end
    end
  endfunction

  // the same mask from the index of the probed length
  function [JL_PFX_W-1:0] f_keep;
    input [TOP_W-1:0] t;
    integer u;
    begin
      f_keep = {JL_PFX_W{1'b1}};
      for (u = 0; u < JL_NLONG - 1; u = u + 1) begin
        f_keep[JL_NLONG-2-u] = (t > u[TOP_W-1:0]);
      end
    end
  endfunction

  function [JL_NLONG-1:0] f_onehot;
    input [TOP_W-1:0] t;
    integer u;
    begin
      f_onehot = {JL_NLONG{1'b0}};
      for (u = 0; u < JL_NLONG; u = u + 1) begin
        f_onehot[u] = (t == u[TOP_W-1:0]);
      end
    end
  endfunction

  // age order from the head, as at the banks
  function f_older;
    input [JL_SLOT_W-1:0] slot_a;
    input [JL_SLOT_W-1:0] slot_b;
    input [JL_SLOT_W-1:0] from;
    begin
      f_older = ((slot_a >= from) == (slot_b >= from)) ? (slot_a < slot_b) : (slot_a >= from);
    end
  endfunction

  // context
  reg [LANE_SLOTS-1:0] prb_active_q;
  reg [LANE_SLOTS-1:0] prb_inflight_q;
  reg [JL_NLONG-1:0] prb_ctx_pos_q[0:LANE_SLOTS-1];
  reg [TOP_W-1:0] prb_ctx_top_q[0:LANE_SLOTS-1];
  reg [JL_PFX_W-1:0] prb_ctx_pfx_q[0:LANE_SLOTS-1];
  reg prb_ctx_fam_q[0:LANE_SLOTS-1];
  reg [SHORT_W-1:0] prb_ctx_short_q[0:LANE_SLOTS-1];

  wire [IDX_W-1:0] prb_in_idx = in_slot[JL_SLOT_W-1:1];
  wire [JL_NLONG-1:0] prb_in_above = f_above(in_pos);
  wire [JL_NLONG-1:0] prb_in_first = in_pos & ~prb_in_above;

  wire [LANE_SLOTS-1:0] prb_ready = prb_active_q & ~prb_inflight_q;

  // stage valids
  reg prb_pick_v_s2;
  reg [IDX_W-1:0] prb_pick_idx_s2;
  reg prb_key_v_s3;
  reg [JL_SLOT_W-1:0] prb_key_slot_s3;
  reg prb_req_v_q;
  reg prb_spare_v_q;
  reg prb_rd_v_q;
  reg prb_dec_v_q;

  // Request candidates are the retry from the decision stage, the spare and
  // the key register. Their order is formed here from registers, and only
  // the load enable waits for the grant.
  wire prb_retry_want;
  wire [T_W-1:0] prb_retry_tail;
  wire prb_retry_cand;
  wire prb_retry_win;
  wire prb_spare_win;
  wire prb_key_win;
  wire prb_win_over_req;
  wire prb_req_load;
  wire prb_req_oust;
  wire prb_retry_load = prb_req_load && prb_retry_win;
  wire prb_load_spare = prb_req_load && prb_spare_win;
  wire prb_load_key = prb_req_load && prb_key_win;

  // A displaced request goes into the spare, which sends a spare that does
  // not move up back to the ready set.
  wire prb_spare_ret = prb_spare_v_q && prb_req_oust && !prb_spare_win;
  wire prb_key_to_spare = prb_key_v_s3 && !prb_spare_v_q && !prb_load_key && !prb_req_oust;
  wire prb_key_move = prb_load_key || prb_key_to_spare;

  // give-way of the key register to an older lookup in P2
  wire [JL_SLOT_W-1:0] prb_pick_slot_s2 = {prb_pick_idx_s2, LANE[0]};
  wire prb_key_yield = prb_pick_v_s2 && prb_key_v_s3 &&
      f_older(prb_pick_slot_s2, prb_key_slot_s3, head);
  wire prb_key_ret = prb_key_yield && !prb_key_move;

  // The key register refills only when its key surely leaves or gives way,
  // decided without the grant, which keeps the grant off the pick. A key
  // that leaves only on the grant leaves the register empty for a cycle.
  wire prb_key_sure = (prb_key_win && (!prb_req_v_q || prb_win_over_req)) ||
      (!prb_spare_v_q && !(prb_req_v_q && prb_win_over_req));
  wire prb_key_take = !prb_key_v_s3 || prb_key_yield || prb_key_sure;
  wire prb_pick_take = !prb_pick_v_s2 || prb_key_take;
  wire prb_pick_cand;
  wire prb_pick_older;
  wire prb_pick_fire;
  wire [IDX_W-1:0] prb_pick_idx;
  wire [LANE_SLOTS-1:0] prb_pick_onehot;

  // P2 gives way to an older level-two winner, whose fire then does not wait
  // for the key register. The test runs beside level two and stays off the
  // grant.
  wire prb_p2_yield = prb_pick_older;
  wire prb_pick_accept = prb_pick_take || prb_p2_yield;
  wire prb_p2_ret = prb_p2_yield && !prb_pick_take;

  wire prb_bypass = in_valid && !prb_pick_v_s2 && !prb_pick_cand && prb_key_take;

  // age pick
  jl_prb_pick #(
      .LANE(LANE)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (prb_ready),
      .head       (head),
      .accept     (prb_pick_accept),
      .held_valid (prb_pick_v_s2),
      .held_idx   (prb_pick_idx_s2),
      .cand       (prb_pick_cand),
      .older      (prb_pick_older),
      .fire       (prb_pick_fire),
      .fire_onehot(prb_pick_onehot),
      .fire_idx   (prb_pick_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_pick_v_s2   <= 1'b0;
      prb_pick_idx_s2 <= {IDX_W{1'b0}};
    end else if (prb_pick_accept) begin
      prb_pick_v_s2   <= prb_pick_fire;
      prb_pick_idx_s2 <= prb_pick_idx;
    end
  end

  // key of the picked lookup, or of an arrival
  wire [ JL_NLONG-1:0] prb_sel_pos = prb_ctx_pos_q[prb_pick_idx_s2];
  wire [    TOP_W-1:0] prb_sel_top = prb_ctx_top_q[prb_pick_idx_s2];
  wire [ JL_PFX_W-1:0] prb_sel_pfx = prb_ctx_pfx_q[prb_pick_idx_s2];
  wire                 prb_sel_fam = prb_ctx_fam_q[prb_pick_idx_s2];
  wire [  SHORT_W-1:0] prb_sel_short = prb_ctx_short_q[prb_pick_idx_s2];

  reg                  prb_key_fam_s3;
  reg  [ JL_NLONG-1:0] prb_key_first_s3;
  reg  [ JL_PFX_W-1:0] prb_key_pfx_s3;
  reg  [ JL_NLONG-1:0] prb_key_rem_s3;
  reg  [  SHORT_W-1:0] prb_key_short_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_key_v_s3 <= 1'b0;
    end else if (prb_key_take) begin
      prb_key_v_s3 <= prb_pick_v_s2 || prb_bypass;
    end else if (prb_key_move) begin
      prb_key_v_s3 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (prb_key_take) begin
      if (prb_pick_v_s2) begin
        prb_key_slot_s3  <= prb_pick_slot_s2;
        prb_key_fam_s3   <= prb_sel_fam;
        prb_key_first_s3 <= f_onehot(prb_sel_top);
        prb_key_pfx_s3   <= prb_sel_pfx & f_keep(prb_sel_top);
        prb_key_rem_s3   <= prb_sel_pos & ~f_onehot(prb_sel_top);
        prb_key_short_s3 <= prb_sel_short;
      end else begin
        prb_key_slot_s3  <= in_slot;
        prb_key_fam_s3   <= in_family;
        prb_key_first_s3 <= prb_in_first;
        prb_key_pfx_s3   <= in_prefix & f_keep_above(prb_in_above);
        prb_key_rem_s3   <= in_pos & prb_in_above;
        prb_key_short_s3 <= {in_short_valid, in_short_len, in_short_nh};
      end
    end
  end

  // hash stage
  wire [    JL_LEN_W-1:0] prb_key_len;
  wire [JL_HE_MARK_W-1:0] prb_key_marker;
  wire [JL_HT_BANK_W-1:0] prb_key_bank_a;
  wire [JL_HT_BANK_W-1:0] prb_key_bank_b;
  wire [ JL_HT_BANKS-1:0] prb_key_banks;
  wire [ JL_HT_BANKS-1:0] prb_key_banks_a;
  wire [          AW-1:0] prb_key_bkt_a;
  wire [          AW-1:0] prb_key_bkt_b;

  jl_prb_hash #(
      .HT_BUCKET_AW(AW)
  ) u_hash (
      .seed_hi (seed_hi),
      .fam     (prb_key_fam_s3),
      .first   (prb_key_first_s3),
      .pfx     (prb_key_pfx_s3),
      .len     (prb_key_len),
      .marker  (prb_key_marker),
      .bank_a  (prb_key_bank_a),
      .bank_b  (prb_key_bank_b),
      .banks   (prb_key_banks),
      .banks_a (prb_key_banks_a),
      .bucket_a(prb_key_bkt_a),
      .bucket_b(prb_key_bkt_b)
  );

  wire [T_W-1:0] prb_key_tail = {
    prb_key_slot_s3,
    prb_key_fam_s3,
    prb_key_len,
    prb_key_marker,
    prb_key_bank_a,
    prb_key_bank_b,
    prb_key_banks,
    prb_key_banks_a,
    prb_key_bkt_a,
    prb_key_bkt_b,
    prb_key_rem_s3,
    prb_key_short_s3
  };

  // request, held until both banks are granted
  reg [T_W-1:0] prb_req_q;
  reg [T_W-1:0] prb_spare_q;

  wire [JL_SLOT_W-1:0] prb_req_slot = prb_req_q[T_SLOT+:JL_SLOT_W];
  wire [JL_SLOT_W-1:0] prb_spare_slot = prb_spare_q[T_SLOT+:JL_SLOT_W];
  wire [JL_SLOT_W-1:0] prb_retry_slot = prb_retry_tail[T_SLOT+:JL_SLOT_W];

  // candidate ages, pair by pair
  wire prb_retry_over_spare = f_older(prb_retry_slot, prb_spare_slot, head);
  wire prb_retry_over_key = f_older(prb_retry_slot, prb_key_slot_s3, head);
  wire prb_spare_over_key = f_older(prb_spare_slot, prb_key_slot_s3, head);
  wire prb_retry_over_req = f_older(prb_retry_slot, prb_req_slot, head);
  wire prb_spare_over_req = f_older(prb_spare_slot, prb_req_slot, head);
  wire prb_key_over_req = f_older(prb_key_slot_s3, prb_req_slot, head);

  // oldest candidate
  assign prb_retry_win = prb_retry_cand && (!prb_spare_v_q || prb_retry_over_spare) &&
      (!prb_key_v_s3 || prb_retry_over_key);
  assign prb_spare_win = prb_spare_v_q && (!prb_retry_cand || !prb_retry_over_spare) &&
      (!prb_key_v_s3 || prb_spare_over_key);
  assign prb_key_win = prb_key_v_s3 && (!prb_retry_cand || !prb_retry_over_key) &&
      (!prb_spare_v_q || !prb_spare_over_key);
  assign prb_win_over_req = (prb_retry_win && prb_retry_over_req) ||
      (prb_spare_win && prb_spare_over_req) || (prb_key_win && prb_key_over_req);

  // An older candidate displaces an ungranted request into the spare.
  assign prb_req_load = (prb_retry_cand || prb_spare_v_q || prb_key_v_s3) &&
      (!prb_req_v_q || prb_win_over_req || gnt);
  assign prb_req_oust = prb_req_v_q && prb_win_over_req && !gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_req_v_q   <= 1'b0;
      prb_spare_v_q <= 1'b0;
    end else begin
      prb_req_v_q <= prb_req_load || (prb_req_v_q && !gnt);
      if (prb_req_oust) begin
        prb_spare_v_q <= 1'b1;
      end else if (prb_spare_v_q) begin
        prb_spare_v_q <= !prb_load_spare;
      end else begin
        prb_spare_v_q <= prb_key_to_spare;
      end
    end
  end

  always @(posedge clk) begin
    if (prb_req_oust) begin
      prb_spare_q <= prb_req_q;
    end else if (prb_key_to_spare) begin
      prb_spare_q <= prb_key_tail;
    end
    if (prb_req_load) begin
      prb_req_q <= prb_retry_win ? prb_retry_tail : prb_spare_win ? prb_spare_q : prb_key_tail;
    end
  end

  assign req_valid = prb_req_v_q;
  assign req_banks = prb_req_q[T_BANKS+:JL_HT_BANKS];
  assign req_banks_a = prb_req_q[T_SELA+:JL_HT_BANKS];
  assign req_take = prb_req_load;
  assign next_slot = prb_retry_win ? prb_retry_slot : prb_spare_win ? prb_spare_slot :
      prb_key_slot_s3;
  assign req_slot = prb_req_slot;
  assign req_bucket_a = prb_req_q[T_BKTA+:AW];
  assign req_bucket_b = prb_req_q[T_BKTB+:AW];

  // key of the next length, from the request
  wire [JL_NLONG-1:0] prb_req_rem = prb_req_q[T_REM+:JL_NLONG];
  wire [JL_NLONG-1:0] prb_req_above = f_above(prb_req_rem);
  wire [JL_NLONG-1:0] prb_req_next = prb_req_rem & ~prb_req_above;
  wire [JL_PFX_W-1:0] prb_req_next_pfx = prb_req_q[T_MARK+1+:JL_PFX_W] & f_keep_above(
      prb_req_above
  );

  // read in flight, with the next key
  reg [T_W-1:0] prb_rd_q;
  reg [JL_NLONG-1:0] prb_rd_next_first_q;
  reg [JL_PFX_W-1:0] prb_rd_next_pfx_q;
  reg [JL_NLONG-1:0] prb_rd_next_rem_q;
  reg [TOP_W-1:0] prb_rd_next_top_q;
  wire prb_issue = prb_req_v_q && gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_rd_v_q <= 1'b0;
    end else begin
      prb_rd_v_q <= prb_issue;
    end
  end

  always @(posedge clk) begin
    if (prb_issue) begin
      prb_rd_q            <= prb_req_q;
      prb_rd_next_first_q <= prb_req_next;
      prb_rd_next_pfx_q   <= prb_req_next_pfx;
      prb_rd_next_rem_q   <= prb_req_rem & prb_req_above;
      prb_rd_next_top_q   <= f_index(prb_req_next);
    end
  end

  // Older lookups waiting in the ready set or in P2 hold off the retry of
  // the probe now in the read stage. The test is registered a cycle ahead to
  // keep the 64-slot reduction off the request mux, so a lookup that returns
  // to the ready set in the read cycle does not hold the retry off.
  wire [JL_SLOT_W-1:0] prb_rd_slot = prb_rd_q[T_SLOT+:JL_SLOT_W];
  reg  [LANE_SLOTS-1:0] prb_rd_elder;
  reg prb_dec_behind_q;
  integer elder_i;

  always @(*) begin
    for (elder_i = 0; elder_i < LANE_SLOTS; elder_i = elder_i + 1) begin
      prb_rd_elder[elder_i] = f_older({elder_i[IDX_W-1:0], LANE[0]}, prb_rd_slot, head);
    end
  end

  wire prb_rd_behind = (|(prb_ready & prb_rd_elder)) ||
      (prb_pick_v_s2 && f_older(prb_pick_slot_s2, prb_rd_slot, head));

  always @(posedge clk) begin
    if (prb_rd_v_q) begin
      prb_dec_behind_q <= prb_rd_behind;
    end
  end

  // bucket words, raw compare and syndrome check
  wire [              ENTRIES-1:0] prb_rd_first;
  wire                             prb_rd_hit;
  wire [              ENTRIES-1:0] prb_rd_clean;
  wire [ENTRIES*JL_HT_ENTRY_W-1:0] prb_rd_words;
  wire [          JL_HT_BANKS-1:0] prb_rd_sel_a = prb_rd_q[T_SELA+:JL_HT_BANKS];

  jl_prb_read u_read (
      .rd_data    (rd_data),
      .sel_a      (prb_rd_sel_a),
      .sel_b      (prb_rd_q[T_BANKS+:JL_HT_BANKS] & ~prb_rd_sel_a),
      .fam        (prb_rd_q[T_FAM]),
      .marker     (prb_rd_q[T_MARK+:JL_HE_MARK_W]),
      .match_first(prb_rd_first),
      .hit        (prb_rd_hit),
      .clean      (prb_rd_clean),
      .words      (prb_rd_words)
  );

  // hash of the next length
  wire [    JL_LEN_W-1:0] prb_next_len;
  wire [JL_HE_MARK_W-1:0] prb_next_marker;
  wire [JL_HT_BANK_W-1:0] prb_next_bank_a;
  wire [JL_HT_BANK_W-1:0] prb_next_bank_b;
  wire [ JL_HT_BANKS-1:0] prb_next_banks;
  wire [ JL_HT_BANKS-1:0] prb_next_banks_a;
  wire [          AW-1:0] prb_next_bkt_a;
  wire [          AW-1:0] prb_next_bkt_b;

  jl_prb_hash #(
      .HT_BUCKET_AW(AW)
  ) u_hash_next (
      .seed_hi (seed_hi),
      .fam     (prb_rd_q[T_FAM]),
      .first   (prb_rd_next_first_q),
      .pfx     (prb_rd_next_pfx_q),
      .len     (prb_next_len),
      .marker  (prb_next_marker),
      .bank_a  (prb_next_bank_a),
      .bank_b  (prb_next_bank_b),
      .banks   (prb_next_banks),
      .banks_a (prb_next_banks_a),
      .bucket_a(prb_next_bkt_a),
      .bucket_b(prb_next_bkt_b)
  );

  // decision register
  reg [T_W-1:0] prb_dec_q;
  reg [T_W-1:0] prb_dec_next_q;
  reg [TOP_W-1:0] prb_dec_next_top_q;
  reg [ENTRIES-1:0] prb_dec_first_q;
  reg prb_dec_hit_q;
  reg prb_dec_more_q;
  reg [ENTRIES-1:0] prb_dec_clean_q;
  reg [ENTRIES*JL_HT_ENTRY_W-1:0] prb_dec_raw_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_dec_v_q <= 1'b0;
    end else begin
      prb_dec_v_q <= prb_rd_v_q;
    end
  end

  always @(posedge clk) begin
    if (prb_rd_v_q) begin
      prb_dec_q <= prb_rd_q;
      prb_dec_next_q <= {
        prb_rd_q[T_SLOT+:JL_SLOT_W],
        prb_rd_q[T_FAM],
        prb_next_len,
        prb_next_marker,
        prb_next_bank_a,
        prb_next_bank_b,
        prb_next_banks,
        prb_next_banks_a,
        prb_next_bkt_a,
        prb_next_bkt_b,
        prb_rd_next_rem_q,
        prb_rd_q[T_SV],
        prb_rd_q[T_SLEN+:JL_SLEN_W],
        prb_rd_q[T_SNH+:JL_NH_W]
      };
      prb_dec_next_top_q <= prb_rd_next_top_q;
      prb_dec_first_q <= prb_rd_first;
      prb_dec_hit_q <= prb_rd_hit;
      prb_dec_more_q <= |prb_rd_q[T_REM+:JL_NLONG];
      prb_dec_clean_q <= prb_rd_clean;
      prb_dec_raw_q <= prb_rd_words;
    end
  end

  // fast decision on the raw compare
  wire [JL_SLOT_W-1:0] prb_dec_slot = prb_dec_q[T_SLOT+:JL_SLOT_W];
  wire prb_dec_more = prb_dec_more_q;
  wire prb_dec_short = prb_dec_q[T_SV];
  wire prb_dec_all_clean = &prb_dec_clean_q;
  wire prb_fast = prb_dec_v_q && prb_dec_all_clean;
  wire prb_fast_end = prb_fast && (prb_dec_hit_q || !prb_dec_more);
  wire prb_fast_ret = prb_retry_want && !prb_retry_load;
  wire prb_slow = prb_dec_v_q && !prb_dec_all_clean;

  assign prb_retry_want = prb_fast && !prb_dec_hit_q && prb_dec_more;
  assign prb_retry_tail = prb_dec_next_q;
  assign prb_retry_cand = prb_retry_want && !prb_dec_behind_q;

  reg [JL_NH_W-1:0] prb_fast_nh;
  integer entry_i;

  always @(*) begin
    prb_fast_nh = {JL_NH_W{1'b0}};
    for (entry_i = 0; entry_i < ENTRIES; entry_i = entry_i + 1) begin
      prb_fast_nh = prb_fast_nh | ({JL_NH_W{prb_dec_first_q[entry_i]}} &
          prb_dec_raw_q[entry_i*JL_HT_ENTRY_W+JL_HE_NH_LSB+:JL_NH_W]);
    end
  end

  wire [JL_KIND_W-1:0] prb_fast_kind = (prb_dec_hit_q || prb_dec_short) ? JL_KIND_MATCH :
      JL_KIND_DEFAULT;
  wire [JL_NH_W-1:0] prb_fast_res_nh = prb_dec_hit_q ? prb_fast_nh : prb_dec_q[T_SNH+:JL_NH_W];
  wire [JL_LEN_W-1:0] prb_fast_len = prb_dec_hit_q ? prb_dec_q[T_LEN+:JL_LEN_W] :
      {{(JL_LEN_W - JL_SLEN_W) {1'b0}}, prb_dec_q[T_SLEN+:JL_SLEN_W]};

  // fall-back: correction and compare of the corrected entries
  wire [ENTRIES*JL_HT_DATA_W-1:0] prb_dec_fix;
  wire [ENTRIES-1:0] prb_dec_corr;
  wire [ENTRIES-1:0] prb_dec_uncorr;
  wire [ENTRIES*8-1:0] prb_dec_syn;

  genvar entry_g;
  generate
    for (entry_g = 0; entry_g < ENTRIES; entry_g = entry_g + 1) begin : g_fix
      jl_secded_dec #(
          .K (JL_HT_DATA_W),
          .CW(JL_HT_CHECK_W)
      ) u_dec (
          .data_in      (prb_dec_raw_q[entry_g*JL_HT_ENTRY_W+:JL_HT_DATA_W]),
          .check_in     (prb_dec_raw_q[entry_g*JL_HT_ENTRY_W+JL_HT_DATA_W+:JL_HT_CHECK_W]),
          .data_out     (prb_dec_fix[entry_g*JL_HT_DATA_W+:JL_HT_DATA_W]),
          .corrected    (prb_dec_corr[entry_g]),
          .uncorrectable(prb_dec_uncorr[entry_g]),
          .syndrome     (prb_dec_syn[entry_g*8+:8])
      );
    end
  endgenerate

  wire [JL_HE_MARK_W-1:0] prb_dec_marker = prb_dec_q[T_MARK+:JL_HE_MARK_W];
  wire prb_dec_fam = prb_dec_q[T_FAM];
  reg [ENTRIES-1:0] prb_fix_match;
  reg [JL_NH_W-1:0] prb_fix_nh;

  always @(*) begin
    prb_fix_nh = {JL_NH_W{1'b0}};
    for (entry_i = ENTRIES - 1; entry_i >= 0; entry_i = entry_i - 1) begin
      prb_fix_match[entry_i] = prb_dec_fix[entry_i*JL_HT_DATA_W+JL_HE_VALID_BIT] &&
          (prb_dec_fix[entry_i*JL_HT_DATA_W+JL_HE_FAM_BIT] == prb_dec_fam) &&
          (prb_dec_fix[entry_i*JL_HT_DATA_W+JL_HE_MARK_LSB+:JL_HE_MARK_W] == prb_dec_marker) &&
          !prb_dec_uncorr[entry_i];
      if (prb_fix_match[entry_i]) begin
        prb_fix_nh = prb_dec_fix[entry_i*JL_HT_DATA_W+JL_HE_NH_LSB+:JL_NH_W];
      end
    end
  end

  wire prb_fix_hit = |prb_fix_match;
  wire prb_fix_err = |prb_dec_uncorr;
  wire prb_slow_end = prb_slow && (prb_fix_hit || prb_fix_err || !prb_dec_more);
  wire prb_slow_ret = prb_slow && !prb_slow_end;

  // fall-back result, one cycle after the decision
  reg prb_fb_v_q;
  reg prb_fb_ret_q;
  reg [JL_SLOT_W-1:0] prb_fb_slot_q;
  reg [JL_KIND_W-1:0] prb_fb_kind_q;
  reg [JL_NH_W-1:0] prb_fb_nh_q;
  reg [JL_LEN_W-1:0] prb_fb_len_q;
  reg [JL_NLONG-1:0] prb_fb_rem_q;
  reg prb_fb_ecc_q;
  reg [ENTRIES-1:0] prb_fb_corr_q;
  reg [ENTRIES-1:0] prb_fb_uncorr_q;
  reg [ENTRIES*8-1:0] prb_fb_syn_q;
  reg [JL_HT_BANK_W-1:0] prb_fb_bank_a_q;
  reg [JL_HT_BANK_W-1:0] prb_fb_bank_b_q;
  reg [AW-1:0] prb_fb_bkt_a_q;
  reg [AW-1:0] prb_fb_bkt_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_fb_v_q   <= 1'b0;
      prb_fb_ret_q <= 1'b0;
      prb_fb_ecc_q <= 1'b0;
    end else begin
      prb_fb_v_q   <= prb_slow_end;
      prb_fb_ret_q <= prb_slow_ret;
      prb_fb_ecc_q <= prb_slow;
    end
  end

  always @(posedge clk) begin
    if (prb_slow) begin
      prb_fb_slot_q   <= prb_dec_slot;
      prb_fb_rem_q    <= prb_dec_q[T_REM+:JL_NLONG];
      prb_fb_corr_q   <= prb_dec_corr;
      prb_fb_uncorr_q <= prb_dec_uncorr;
      prb_fb_syn_q    <= prb_dec_syn;
      prb_fb_bank_a_q <= prb_dec_q[T_BANKA+:JL_HT_BANK_W];
      prb_fb_bank_b_q <= prb_dec_q[T_BANKB+:JL_HT_BANK_W];
      prb_fb_bkt_a_q  <= prb_dec_q[T_BKTA+:AW];
      prb_fb_bkt_b_q  <= prb_dec_q[T_BKTB+:AW];
      if (prb_fix_hit) begin
        prb_fb_kind_q <= JL_KIND_MATCH;
        prb_fb_nh_q   <= prb_fix_nh;
        prb_fb_len_q  <= prb_dec_q[T_LEN+:JL_LEN_W];
      end else if (prb_fix_err) begin
        prb_fb_kind_q <= JL_KIND_ERROR;
        prb_fb_nh_q   <= {JL_NH_W{1'b0}};
        prb_fb_len_q  <= {JL_LEN_W{1'b0}};
      end else begin
        prb_fb_kind_q <= prb_dec_short ? JL_KIND_MATCH : JL_KIND_DEFAULT;
        prb_fb_nh_q   <= prb_dec_q[T_SNH+:JL_NH_W];
        prb_fb_len_q  <= {{(JL_LEN_W - JL_SLEN_W) {1'b0}}, prb_dec_q[T_SLEN+:JL_SLEN_W]};
      end
    end
  end

  // Result port. A registered result (fall-back or hold) goes first, and a
  // fast result of the same cycle waits one cycle in the hold register.
  reg prb_hold_v_q;
  reg [JL_SLOT_W-1:0] prb_hold_slot_q;
  reg [JL_KIND_W-1:0] prb_hold_kind_q;
  reg [JL_NH_W-1:0] prb_hold_nh_q;
  reg [JL_LEN_W-1:0] prb_hold_len_q;
  reg [JL_NLONG-1:0] prb_hold_rem_q;
  wire prb_out_reg = prb_fb_v_q || prb_hold_v_q;
  wire prb_hold_load = prb_fast_end && prb_out_reg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_hold_v_q <= 1'b0;
    end else begin
      prb_hold_v_q <= prb_hold_load;
    end
  end

  always @(posedge clk) begin
    if (prb_hold_load) begin
      prb_hold_slot_q <= prb_dec_slot;
      prb_hold_kind_q <= prb_fast_kind;
      prb_hold_nh_q   <= prb_fast_res_nh;
      prb_hold_len_q  <= prb_fast_len;
      prb_hold_rem_q  <= prb_dec_q[T_REM+:JL_NLONG];
    end
  end

  assign res_valid = prb_out_reg || prb_fast_end;
  assign res_slot = prb_fb_v_q ? prb_fb_slot_q : prb_hold_v_q ? prb_hold_slot_q : prb_dec_slot;
  assign res_kind = prb_fb_v_q ? prb_fb_kind_q : prb_hold_v_q ? prb_hold_kind_q : prb_fast_kind;
  assign res_nh = prb_fb_v_q ? prb_fb_nh_q : prb_hold_v_q ? prb_hold_nh_q : prb_fast_res_nh;
  assign res_len = prb_fb_v_q ? prb_fb_len_q : prb_hold_v_q ? prb_hold_len_q : prb_fast_len;
  assign end_rem = prb_fb_v_q ? prb_fb_rem_q : prb_hold_v_q ? prb_hold_rem_q :
      prb_fast_end ? prb_dec_q[T_REM+:JL_NLONG] : {JL_NLONG{1'b0}};
  assign miss = prb_dec_v_q && (prb_dec_all_clean ? !prb_dec_hit_q : !prb_fix_hit);

  // Only an unclean probe can have a corrected or uncorrectable entry, so
  // the report comes from the fall-back registers.
  assign ecc_valid = prb_fb_ecc_q;
  assign ecc_corr = prb_fb_corr_q;
  assign ecc_uncorr = prb_fb_uncorr_q;
  assign ecc_syn = prb_fb_syn_q;
  assign ecc_bank_a = prb_fb_bank_a_q;
  assign ecc_bank_b = prb_fb_bank_b_q;
  assign ecc_bucket_a = prb_fb_bkt_a_q;
  assign ecc_bucket_b = prb_fb_bkt_b_q;

  // context flags
  wire [IDX_W-1:0] prb_dec_idx = prb_dec_slot[JL_SLOT_W-1:1];
  wire [IDX_W-1:0] prb_fb_idx = prb_fb_slot_q[JL_SLOT_W-1:1];
  wire [IDX_W-1:0] prb_spare_idx = prb_spare_slot[JL_SLOT_W-1:1];
  wire [IDX_W-1:0] prb_key_idx = prb_key_slot_s3[JL_SLOT_W-1:1];
  integer slot_i;

  // Arrivals take free slots, the pick fires ready ones and every clear
  // names a slot in flight, so the three never meet on one slot. The fire,
  // which comes last through the key register's take, enters at the final OR.
  reg [LANE_SLOTS-1:0] prb_arrive;
  reg [LANE_SLOTS-1:0] prb_clear;
  reg [LANE_SLOTS-1:0] prb_end;

  always @(*) begin
    for (slot_i = 0; slot_i < LANE_SLOTS; slot_i = slot_i + 1) begin
      prb_arrive[slot_i] = in_valid && (prb_in_idx == slot_i[IDX_W-1:0]);
      prb_end[slot_i] = (prb_fast_end && (prb_dec_idx == slot_i[IDX_W-1:0])) ||
          (prb_fb_v_q && (prb_fb_idx == slot_i[IDX_W-1:0]));
      prb_clear[slot_i] = ((prb_fast_end || prb_fast_ret) && (prb_dec_idx == slot_i[IDX_W-1:0])) ||
          ((prb_fb_v_q || prb_fb_ret_q) && (prb_fb_idx == slot_i[IDX_W-1:0])) ||
          (prb_spare_ret && (prb_spare_idx == slot_i[IDX_W-1:0])) ||
          (prb_key_ret && (prb_key_idx == slot_i[IDX_W-1:0])) ||
          (prb_p2_ret && (prb_pick_idx_s2 == slot_i[IDX_W-1:0]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_active_q   <= {LANE_SLOTS{1'b0}};
      prb_inflight_q <= {LANE_SLOTS{1'b0}};
    end else begin
      prb_active_q <= prb_arrive | (prb_active_q & ~prb_end);
      prb_inflight_q <= (prb_arrive & {LANE_SLOTS{prb_bypass}}) | prb_pick_onehot |
          (prb_inflight_q & ~prb_clear & ~prb_arrive);
    end
  end

  // The first length of an arriving lookup is written a cycle late, from a
  // registered copy. The slot cannot be picked before that.
  reg prb_arr_v_q;
  reg [IDX_W-1:0] prb_arr_idx_q;
  reg [JL_NLONG-1:0] prb_arr_pos_q;
  wire [TOP_W-1:0] prb_arr_top = f_index(prb_arr_pos_q & ~f_above(prb_arr_pos_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_arr_v_q <= 1'b0;
    end else begin
      prb_arr_v_q <= in_valid;
    end
  end

  always @(posedge clk) begin
    prb_arr_idx_q <= prb_in_idx;
    prb_arr_pos_q <= in_pos;
  end

  // Context data is written on arrival and for every probe that may send its
  // lookup back to the ready set: a miss with lengths left, whether or not
  // its retry gets the request register, and an unclean probe, whatever the
  // fall-back decides. The write enables then do not wait for the grant, and
  // a lookup that stays in the loop or ends ignores its context.
  wire prb_ctx_ret = prb_retry_want || prb_slow;

  always @(posedge clk) begin
    if (in_valid) begin
      prb_ctx_pos_q[prb_in_idx]   <= in_pos;
      prb_ctx_pfx_q[prb_in_idx]   <= in_prefix;
      prb_ctx_fam_q[prb_in_idx]   <= in_family;
      prb_ctx_short_q[prb_in_idx] <= {in_short_valid, in_short_len, in_short_nh};
    end
    if (prb_arr_v_q) begin
      prb_ctx_top_q[prb_arr_idx_q] <= prb_arr_top;
    end
    if (prb_ctx_ret) begin
      prb_ctx_pos_q[prb_dec_idx] <= prb_dec_q[T_REM+:JL_NLONG];
      prb_ctx_top_q[prb_dec_idx] <= prb_dec_next_top_q;
    end
  end

endmodule

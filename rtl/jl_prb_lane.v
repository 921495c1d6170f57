// One probe lane: the context of the 64 reorder slots of one parity, the age
// pick, key and hash of the longest remaining positive length, the held bank
// request, and after the grant the bucket words, their correction, the compare
// and the per-lookup decision. A lookup has at most one probe in flight, and a
// lookup that arrives while the lane is idle skips the pick and goes straight
// to the hash stage.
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

    // positive lengths never probed, at the lookup's result
    output wire [47:0] end_rem,
    output wire        miss,

    // correction report of the compare stage, entries 0-3 bucket A, 4-7 bucket B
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
  localparam HASH_W = JL_HASH_W - JL_H_HT_BANK_A_LSB;
  localparam H_BANK_A = 0;
  localparam H_BUCKET_A = JL_H_HT_BUCKET_A_LSB - JL_H_HT_BANK_A_LSB;
  localparam H_OFFSET = JL_H_HT_OFFSET_LSB - JL_H_HT_BANK_A_LSB;
  localparam H_BUCKET_B = JL_H_HT_BUCKET_B_LSB - JL_H_HT_BANK_A_LSB;
  localparam ENTRIES = 2 * JL_HT_WAYS;
  localparam SHORT_W = 1 + JL_SLEN_W + JL_NH_W;

  // fields carried from the request stage to the compare
  localparam T_SNH = 0;
  localparam T_SLEN = T_SNH + JL_NH_W;
  localparam T_SV = T_SLEN + JL_SLEN_W;
  localparam T_REMNZ = T_SV + 1;
  localparam T_REM = T_REMNZ + 1;
  localparam T_BKTB = T_REM + JL_NLONG;
  localparam T_BKTA = T_BKTB + AW;
  localparam T_BANKB = T_BKTA + AW;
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

  function [JL_HT_BANKS-1:0] f_bank;
    input [JL_HT_BANK_W-1:0] bank;
    integer i;
    begin
      f_bank = {JL_HT_BANKS{1'b0}};
      for (i = 0; i < JL_HT_BANKS; i = i + 1) begin
        f_bank[i] = (bank == i[JL_HT_BANK_W-1:0]);
      end
    end
  endfunction

  // length of a one-hot length vector
  function [JL_LEN_W-1:0] f_len;
    input [JL_NLONG-1:0] onehot;
    integer i;
    integer b;
    begin
      f_len = {JL_LEN_W{1'b0}};
      for (b = 0; b < JL_LEN_W; b = b + 1) begin
        for (i = 0; i < JL_NLONG; i = i + 1) begin
          if ((((i + JL_SHORT_MAX + 1) >> b) & 1) != 0) f_len[b] = f_len[b] | onehot[i];
        end
      end
    end
  endfunction

  // marker bit of each length, length 17 at bit 47
  function [JL_NLONG-1:0] f_reverse;
    input [JL_NLONG-1:0] onehot;
    integer i;
    begin
      f_reverse = {JL_NLONG{1'b0}};
      for (i = 0; i < JL_NLONG; i = i + 1) begin
        f_reverse[JL_NLONG-1-i] = onehot[i];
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

  // pipeline valids and hand-over
  reg prb_pick_v_s2;
  reg [IDX_W-1:0] prb_pick_idx_s2;
  reg prb_key_v_s3;
  reg prb_req_v_s4;
  reg prb_rd_v_s5;
  reg prb_raw_v_s6;
  reg prb_cor_v_s7;

  // The request stage has a spare entry, so the stages ahead of it move on
  // registered valids alone and the grant only loads the request register.
  reg prb_spare_v_q;
  wire prb_req_take = !prb_req_v_s4 || gnt;
  wire prb_key_take = !prb_key_v_s3 || !prb_spare_v_q;
  wire prb_key_move = prb_key_v_s3 && !prb_spare_v_q;
  wire prb_pick_take = !prb_pick_v_s2 || prb_key_take;
  wire prb_pick_cand;
  wire prb_pick_fire;
  wire [IDX_W-1:0] prb_pick_idx;
  wire [LANE_SLOTS-1:0] prb_pick_onehot;

  wire prb_bypass = in_valid && !prb_pick_v_s2 && !prb_pick_cand && prb_key_take;

  jl_prb_pick #(
      .LANE(LANE)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (prb_ready),
      .head       (head),
      .accept     (prb_pick_take),
      .cand       (prb_pick_cand),
      .fire       (prb_pick_fire),
      .fire_onehot(prb_pick_onehot),
      .fire_idx   (prb_pick_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_pick_v_s2   <= 1'b0;
      prb_pick_idx_s2 <= {IDX_W{1'b0}};
    end else if (prb_pick_take) begin
      prb_pick_v_s2   <= prb_pick_fire;
      prb_pick_idx_s2 <= prb_pick_idx;
    end
  end

  // key of the picked lookup
  wire [ JL_NLONG-1:0] prb_sel_pos = prb_ctx_pos_q[prb_pick_idx_s2];
  wire [    TOP_W-1:0] prb_sel_top = prb_ctx_top_q[prb_pick_idx_s2];
  wire [ JL_PFX_W-1:0] prb_sel_pfx = prb_ctx_pfx_q[prb_pick_idx_s2];
  wire                 prb_sel_fam = prb_ctx_fam_q[prb_pick_idx_s2];
  wire [  SHORT_W-1:0] prb_sel_short = prb_ctx_short_q[prb_pick_idx_s2];

  reg  [JL_SLOT_W-1:0] prb_key_slot_s3;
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
    end
  end

  always @(posedge clk) begin
    if (prb_key_take) begin
      if (prb_pick_v_s2) begin
        prb_key_slot_s3  <= {prb_pick_idx_s2, LANE[0]};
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

  // hash and marker
  wire [JL_LEN_W-1:0] prb_key_len = f_len(prb_key_first_s3);
  wire [JL_KEY_W-1:0] prb_key = {prb_key_fam_s3, prb_key_len, prb_key_pfx_s3};
  wire [HASH_W-1:0] prb_hash;
  wire [JL_HE_MARK_W-1:0] prb_marker = {prb_key_pfx_s3, 1'b0} | {{(JL_HE_MARK_W - JL_NLONG) {1'b0}}, f_reverse(
      prb_key_first_s3
  )};
  wire [JL_HT_BANK_W-1:0] prb_bank_a = prb_hash[H_BANK_A+:JL_HT_BANK_W];
  wire [JL_HT_BANK_W-1:0] prb_offset = prb_hash[H_OFFSET+:JL_HT_BANK_W];
  wire [ JL_HT_BANK_W-1:0] prb_bank_b = prb_bank_a ^ ((prb_offset == {JL_HT_BANK_W{1'b0}}) ? {{(JL_HT_BANK_W - 1) {1'b0}}, 1'b1} : prb_offset);

  jl_h3 #(
      .KEY_W(JL_KEY_W),
      .OUT_W(HASH_W)
  ) u_h3 (
      .key (prb_key),
      .seed(seed_hi),
      .hash(prb_hash)
  );

  wire [T_W-1:0] prb_tail_key = {
    prb_key_slot_s3,
    prb_key_fam_s3,
    prb_key_len,
    prb_marker,
    prb_bank_a,
    prb_bank_b,
    prb_hash[H_BUCKET_A+:AW],
    prb_hash[H_BUCKET_B+:AW],
    prb_key_rem_s3,
    |prb_key_rem_s3,
    prb_key_short_s3
  };

  // request, held until both banks are granted
  reg [T_W-1:0] prb_tail_s4;
  reg [JL_HT_BANKS-1:0] prb_banks_s4;
  reg [JL_HT_BANKS-1:0] prb_banks_a_s4;
  reg [T_W-1:0] prb_spare_tail_q;
  reg [JL_HT_BANKS-1:0] prb_spare_banks_q;
  reg [JL_HT_BANKS-1:0] prb_spare_banks_a_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_req_v_s4  <= 1'b0;
      prb_spare_v_q <= 1'b0;
    end else if (prb_req_take) begin
      prb_req_v_s4  <= prb_spare_v_q || prb_key_move;
      prb_spare_v_q <= 1'b0;
    end else begin
      prb_spare_v_q <= prb_spare_v_q || prb_key_move;
    end
  end

  // the spare copies every key that moves on, and is used only when the
  // request register was busy
  always @(posedge clk) begin
    if (prb_key_move) begin
      prb_spare_tail_q    <= prb_tail_key;
      prb_spare_banks_q   <= f_bank(prb_bank_a) | f_bank(prb_bank_b);
      prb_spare_banks_a_q <= f_bank(prb_bank_a);
    end
    if (prb_req_take) begin
      prb_tail_s4    <= prb_spare_v_q ? prb_spare_tail_q : prb_tail_key;
      prb_banks_s4   <= prb_spare_v_q ? prb_spare_banks_q : f_bank(prb_bank_a) | f_bank(prb_bank_b);
      prb_banks_a_s4 <= prb_spare_v_q ? prb_spare_banks_a_q : f_bank(prb_bank_a);
    end
  end

  assign req_valid    = prb_req_v_s4;
  assign req_banks    = prb_banks_s4;
  assign req_banks_a  = prb_banks_a_s4;
  assign req_take     = prb_req_take;
  assign next_slot    = prb_spare_v_q ? prb_spare_tail_q[T_SLOT+:JL_SLOT_W] : prb_key_slot_s3;
  assign req_slot     = prb_tail_s4[T_SLOT+:JL_SLOT_W];
  assign req_bucket_a = prb_tail_s4[T_BKTA+:AW];
  assign req_bucket_b = prb_tail_s4[T_BKTB+:AW];

  // read in flight
  reg [T_W-1:0] prb_tail_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_rd_v_s5 <= 1'b0;
    end else begin
      prb_rd_v_s5 <= prb_req_v_s4 && gnt;
    end
  end

  always @(posedge clk) begin
    prb_tail_s5 <= prb_tail_s4;
  end

  // bucket words of both banks
  wire [JL_HT_BANK_W-1:0] prb_rd_bank_a = prb_tail_s5[T_BANKA+:JL_HT_BANK_W];
  wire [JL_HT_BANK_W-1:0] prb_rd_bank_b = prb_tail_s5[T_BANKB+:JL_HT_BANK_W];
  reg [ENTRIES*JL_HT_ENTRY_W-1:0] prb_rd_words;
  integer bank_i;
  integer way_i;

  always @(*) begin
    prb_rd_words = {ENTRIES * JL_HT_ENTRY_W{1'b0}};
    for (bank_i = 0; bank_i < JL_HT_BANKS; bank_i = bank_i + 1) begin
      for (way_i = 0; way_i < JL_HT_WAYS; way_i = way_i + 1) begin
        if (prb_rd_bank_a == bank_i[JL_HT_BANK_W-1:0]) begin
          prb_rd_words[way_i*JL_HT_ENTRY_W+:JL_HT_ENTRY_W] =
              rd_data[(bank_i*JL_HT_WAYS+way_i)*JL_HT_ENTRY_W+:JL_HT_ENTRY_W];
        end
        if (prb_rd_bank_b == bank_i[JL_HT_BANK_W-1:0]) begin
          prb_rd_words[(JL_HT_WAYS+way_i)*JL_HT_ENTRY_W+:JL_HT_ENTRY_W] =
              rd_data[(bank_i*JL_HT_WAYS+way_i)*JL_HT_ENTRY_W+:JL_HT_ENTRY_W];
        end
      end
    end
  end

  reg [                  T_W-1:0] prb_tail_s6;
  reg [ENTRIES*JL_HT_ENTRY_W-1:0] prb_raw_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_raw_v_s6 <= 1'b0;
    end else begin
      prb_raw_v_s6 <= prb_rd_v_s5;
    end
  end

  always @(posedge clk) begin
    if (prb_rd_v_s5) begin
      prb_tail_s6 <= prb_tail_s5;
      prb_raw_s6  <= prb_rd_words;
    end
  end

  // correction
  wire [ENTRIES*JL_HT_DATA_W-1:0] prb_fix_data;
  wire [             ENTRIES-1:0] prb_fix_corr;
  wire [             ENTRIES-1:0] prb_fix_uncorr;
  wire [           ENTRIES*8-1:0] prb_fix_syn;

  genvar entry_g;
  generate
    for (entry_g = 0; entry_g < ENTRIES; entry_g = entry_g + 1) begin : g_fix
      jl_secded_dec #(
          .K (JL_HT_DATA_W),
          .CW(JL_HT_CHECK_W)
      ) u_dec (
          .data_in      (prb_raw_s6[entry_g*JL_HT_ENTRY_W+:JL_HT_DATA_W]),
          .check_in     (prb_raw_s6[entry_g*JL_HT_ENTRY_W+JL_HT_DATA_W+:JL_HT_CHECK_W]),
          .data_out     (prb_fix_data[entry_g*JL_HT_DATA_W+:JL_HT_DATA_W]),
          .corrected    (prb_fix_corr[entry_g]),
          .uncorrectable(prb_fix_uncorr[entry_g]),
          .syndrome     (prb_fix_syn[entry_g*8+:8])
      );
    end
  endgenerate

  reg [                 T_W-1:0] prb_tail_s7;
  reg [ENTRIES*JL_HT_DATA_W-1:0] prb_cor_data_s7;
  reg [             ENTRIES-1:0] prb_cor_corr_s7;
  reg [             ENTRIES-1:0] prb_cor_uncorr_s7;
  reg [           ENTRIES*8-1:0] prb_cor_syn_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_cor_v_s7 <= 1'b0;
    end else begin
      prb_cor_v_s7 <= prb_raw_v_s6;
    end
  end

  always @(posedge clk) begin
    if (prb_raw_v_s6) begin
      prb_tail_s7       <= prb_tail_s6;
      prb_cor_data_s7   <= prb_fix_data;
      prb_cor_corr_s7   <= prb_fix_corr;
      prb_cor_uncorr_s7 <= prb_fix_uncorr;
      prb_cor_syn_s7    <= prb_fix_syn;
    end
  end

  // compare
  wire    [   JL_SLOT_W-1:0] prb_cmp_slot = prb_tail_s7[T_SLOT+:JL_SLOT_W];
  wire                       prb_cmp_fam = prb_tail_s7[T_FAM];
  wire    [JL_HE_MARK_W-1:0] prb_cmp_marker = prb_tail_s7[T_MARK+:JL_HE_MARK_W];
  reg     [     ENTRIES-1:0] prb_cmp_match;
  reg     [     JL_NH_W-1:0] prb_cmp_nh;
  integer                    entry_i;

  always @(*) begin
    prb_cmp_nh = {JL_NH_W{1'b0}};
    for (entry_i = ENTRIES - 1; entry_i >= 0; entry_i = entry_i - 1) begin
      prb_cmp_match[entry_i] = prb_cor_data_s7[entry_i*JL_HT_DATA_W+JL_HE_VALID_BIT] &&
          (prb_cor_data_s7[entry_i*JL_HT_DATA_W+JL_HE_FAM_BIT] == prb_cmp_fam) &&
          (prb_cor_data_s7[entry_i*JL_HT_DATA_W+JL_HE_MARK_LSB+:JL_HE_MARK_W] == prb_cmp_marker) &&
          !prb_cor_uncorr_s7[entry_i];
      if (prb_cmp_match[entry_i]) begin
        prb_cmp_nh = prb_cor_data_s7[entry_i*JL_HT_DATA_W+JL_HE_NH_LSB+:JL_NH_W];
      end
    end
  end

  wire                 prb_cmp_hit = |prb_cmp_match;
  wire                 prb_cmp_err = |prb_cor_uncorr_s7;
  wire                 prb_cmp_more = prb_tail_s7[T_REMNZ];
  wire                 prb_cmp_end = prb_cor_v_s7 && (prb_cmp_hit || prb_cmp_err || !prb_cmp_more);
  wire                 prb_cmp_short = prb_tail_s7[T_SV];

  // results and lookup end
  reg                  prb_res_v_q;
  reg  [JL_SLOT_W-1:0] prb_res_slot_q;
  reg  [JL_KIND_W-1:0] prb_res_kind_q;
  reg  [  JL_NH_W-1:0] prb_res_nh_q;
  reg  [ JL_LEN_W-1:0] prb_res_len_q;
  reg  [ JL_NLONG-1:0] prb_end_rem_q;
  reg                  prb_miss_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_res_v_q <= 1'b0;
      prb_miss_q  <= 1'b0;
    end else begin
      prb_res_v_q <= prb_cmp_end;
      prb_miss_q  <= prb_cor_v_s7 && !prb_cmp_hit;
    end
  end

  always @(posedge clk) begin
    prb_res_slot_q <= prb_cmp_slot;
    prb_end_rem_q  <= prb_cmp_end ? prb_tail_s7[T_REM+:JL_NLONG] : {JL_NLONG{1'b0}};
    if (prb_cmp_hit) begin
      prb_res_kind_q <= JL_KIND_MATCH;
      prb_res_nh_q   <= prb_cmp_nh;
      prb_res_len_q  <= prb_tail_s7[T_LEN+:JL_LEN_W];
    end else if (prb_cmp_err) begin
      prb_res_kind_q <= JL_KIND_ERROR;
      prb_res_nh_q   <= {JL_NH_W{1'b0}};
      prb_res_len_q  <= {JL_LEN_W{1'b0}};
    end else if (prb_cmp_short) begin
      prb_res_kind_q <= JL_KIND_MATCH;
      prb_res_nh_q   <= prb_tail_s7[T_SNH+:JL_NH_W];
      prb_res_len_q  <= {{(JL_LEN_W - JL_SLEN_W) {1'b0}}, prb_tail_s7[T_SLEN+:JL_SLEN_W]};
    end else begin
      prb_res_kind_q <= JL_KIND_DEFAULT;
      prb_res_nh_q   <= {JL_NH_W{1'b0}};
      prb_res_len_q  <= {JL_LEN_W{1'b0}};
    end
  end

  assign res_valid    = prb_res_v_q;
  assign res_slot     = prb_res_slot_q;
  assign res_kind     = prb_res_kind_q;
  assign res_nh       = prb_res_nh_q;
  assign res_len      = prb_res_len_q;
  assign end_rem      = prb_end_rem_q;
  assign miss         = prb_miss_q;

  assign ecc_valid    = prb_cor_v_s7;
  assign ecc_corr     = prb_cor_corr_s7;
  assign ecc_uncorr   = prb_cor_uncorr_s7;
  assign ecc_syn      = prb_cor_syn_s7;
  assign ecc_bank_a   = prb_tail_s7[T_BANKA+:JL_HT_BANK_W];
  assign ecc_bank_b   = prb_tail_s7[T_BANKB+:JL_HT_BANK_W];
  assign ecc_bucket_a = prb_tail_s7[T_BKTA+:AW];
  assign ecc_bucket_b = prb_tail_s7[T_BKTB+:AW];

  // next length to probe, written back while the lookup is in flight
  wire [JL_NLONG-1:0] prb_key_above = f_above(prb_key_rem_s3);
  wire [TOP_W-1:0] prb_key_next = f_index(prb_key_rem_s3 & ~prb_key_above);

  // context flags
  wire [IDX_W-1:0] prb_key_idx = prb_key_slot_s3[JL_SLOT_W-1:1];
  wire [IDX_W-1:0] prb_cmp_idx = prb_cmp_slot[JL_SLOT_W-1:1];
  integer slot_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_active_q   <= {LANE_SLOTS{1'b0}};
      prb_inflight_q <= {LANE_SLOTS{1'b0}};
    end else begin
      for (slot_i = 0; slot_i < LANE_SLOTS; slot_i = slot_i + 1) begin
        if (in_valid && (prb_in_idx == slot_i[IDX_W-1:0])) begin
          prb_active_q[slot_i]   <= 1'b1;
          prb_inflight_q[slot_i] <= prb_bypass;
        end else if (prb_pick_onehot[slot_i]) begin
          prb_inflight_q[slot_i] <= 1'b1;
        end else if (prb_cor_v_s7 && (prb_cmp_idx == slot_i[IDX_W-1:0])) begin
          prb_inflight_q[slot_i] <= 1'b0;
          if (prb_cmp_end) prb_active_q[slot_i] <= 1'b0;
        end
      end
    end
  end

  // The first length of an arriving lookup is written a cycle late, from a
  // registered copy. The slot cannot be picked before that, and the hash-stage
  // write of a bypassed lookup in the same cycle comes last and wins.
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

  // context data: written on arrival, and the remaining lengths written back
  // from the hash stage while the lookup is in flight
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
    if (prb_key_v_s3) begin
      prb_ctx_pos_q[prb_key_idx] <= prb_key_rem_s3;
      prb_ctx_top_q[prb_key_idx] <= prb_key_next;
    end
  end

endmodule

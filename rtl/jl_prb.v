// Probe unit: lookups with positive filter lengths are held by reorder slot
// and probed longest first in the cuckoo hash table, two lanes split by slot
// parity. Each probe reads both candidate buckets of its key in one cycle from
// eight banks of four way RAMs, which the lanes share with the engine port.
module jl_prb #(
    parameter HT_BUCKET_AW = 14
) (
    input wire clk,
    input wire rst_n,

    input wire [6263:0] csr_seed,

    // lookups from the filter stage, even slots on port 0 and odd on port 1
    input wire        bf_prb0_valid,
    input wire [ 6:0] bf_prb0_slot,
    input wire        bf_prb0_family,
    input wire [63:0] bf_prb0_prefix,
    input wire [47:0] bf_prb0_pos,
    input wire        bf_prb0_short_valid,
    input wire [ 4:0] bf_prb0_short_len,
    input wire [19:0] bf_prb0_short_nh,
    input wire        bf_prb1_valid,
    input wire [ 6:0] bf_prb1_slot,
    input wire        bf_prb1_family,
    input wire [63:0] bf_prb1_prefix,
    input wire [47:0] bf_prb1_pos,
    input wire        bf_prb1_short_valid,
    input wire [ 4:0] bf_prb1_short_len,
    input wire [19:0] bf_prb1_short_nh,

    input wire [6:0] rob_prb_head,

    // results
    output wire        prb_rob0_valid,
    output wire [ 6:0] prb_rob0_slot,
    output wire [ 1:0] prb_rob0_kind,
    output wire [19:0] prb_rob0_nh,
    output wire [ 6:0] prb_rob0_len,
    output wire        prb_rob1_valid,
    output wire [ 6:0] prb_rob1_slot,
    output wire [ 1:0] prb_rob1_kind,
    output wire [19:0] prb_rob1_nh,
    output wire [ 6:0] prb_rob1_len,

    output wire [7:0] prb_req_pcredit_ret,

    // engine port
    input  wire                    upd_prb_init_req,
    output wire                    prb_upd_init_done,
    input  wire                    upd_prb_req,
    input  wire                    upd_prb_write,
    input  wire [             2:0] upd_prb_bank,
    input  wire [HT_BUCKET_AW-1:0] upd_prb_bucket,
    input  wire [             1:0] upd_prb_way,
    input  wire [            87:0] upd_prb_wdata,
    output wire                    prb_upd_done,
    output wire [           351:0] prb_upd_rdata,
    output wire [             3:0] prb_upd_rerr,

    // error records and statistics
    output wire        prb_err_valid,
    output wire [63:0] prb_err_rec,
    output wire [ 4:0] prb_err_drop_corr,
    output wire [ 4:0] prb_err_drop_uncorr,
    output wire [ 1:0] prb_stat_probes,
    output wire [ 1:0] prb_stat_misses
);

  // shared constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HT_BUCKET_AW;
  localparam HASH_W = JL_HASH_W - JL_H_HT_BANK_A_LSB;
  localparam RAMS = JL_HT_BANKS * JL_HT_WAYS;

  // table hash bits of every seed row; the filter bits belong to jl_req
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JL_SEED_W-1:0] prb_seed_all = csr_seed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [JL_KEY_W*HASH_W-1:0] prb_seed_hi;

  genvar row_g;
  generate
    for (row_g = 0; row_g < JL_KEY_W; row_g = row_g + 1) begin : g_seed
      assign prb_seed_hi[row_g*HASH_W+:HASH_W] = prb_seed_all[row_g*JL_HASH_W+JL_H_HT_BANK_A_LSB+:HASH_W];
    end
  endgenerate

  reg [JL_SLOT_W-1:0] prb_head_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_head_q <= {JL_SLOT_W{1'b0}};
    end else begin
      prb_head_q <= rob_prb_head;
    end
  end

  // lanes
  wire [RAMS*JL_HT_ENTRY_W-1:0] prb_rd_data;
  wire                          prb_l0_req;
  wire [         JL_SLOT_W-1:0] prb_l0_slot;
  wire [                AW-1:0] prb_l0_bucket_a;
  wire [                AW-1:0] prb_l0_bucket_b;
  wire                          prb_l0_gnt;
  wire [       JL_HT_BANKS-1:0] prb_l0_banks;
  wire [       JL_HT_BANKS-1:0] prb_l0_banks_a;
  wire                          prb_l0_take;
  wire [         JL_SLOT_W-1:0] prb_l0_next_slot;
  wire [          JL_NLONG-1:0] prb_l0_end_rem;
  wire                          prb_l0_miss;
  wire                          prb_l0_ecc_v;
  wire [      2*JL_HT_WAYS-1:0] prb_l0_ecc_corr;
  wire [      2*JL_HT_WAYS-1:0] prb_l0_ecc_uncorr;
  wire [     16*JL_HT_WAYS-1:0] prb_l0_ecc_syn;
  wire [      JL_HT_BANK_W-1:0] prb_l0_ecc_bank_a;
  wire [      JL_HT_BANK_W-1:0] prb_l0_ecc_bank_b;
  wire [                AW-1:0] prb_l0_ecc_bucket_a;
  wire [                AW-1:0] prb_l0_ecc_bucket_b;
  wire                          prb_l1_req;
  wire [         JL_SLOT_W-1:0] prb_l1_slot;
  wire [                AW-1:0] prb_l1_bucket_a;
  wire [                AW-1:0] prb_l1_bucket_b;
  wire                          prb_l1_gnt;
  wire [       JL_HT_BANKS-1:0] prb_l1_banks;
  wire [       JL_HT_BANKS-1:0] prb_l1_banks_a;
  wire                          prb_l1_take;
  wire [         JL_SLOT_W-1:0] prb_l1_next_slot;
  wire [          JL_NLONG-1:0] prb_l1_end_rem;
  wire                          prb_l1_miss;
  wire                          prb_l1_ecc_v;
  wire [      2*JL_HT_WAYS-1:0] prb_l1_ecc_corr;
  wire [      2*JL_HT_WAYS-1:0] prb_l1_ecc_uncorr;
  wire [     16*JL_HT_WAYS-1:0] prb_l1_ecc_syn;
  wire [      JL_HT_BANK_W-1:0] prb_l1_ecc_bank_a;
  wire [      JL_HT_BANK_W-1:0] prb_l1_ecc_bank_b;
  wire [                AW-1:0] prb_l1_ecc_bucket_a;
  wire [                AW-1:0] prb_l1_ecc_bucket_b;

  jl_prb_lane #(
      .LANE        (0),
      .HT_BUCKET_AW(AW)
  ) u_lane0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .seed_hi       (prb_seed_hi),
      .head          (prb_head_q),
      .in_valid      (bf_prb0_valid),
      .in_slot       (bf_prb0_slot),
      .in_family     (bf_prb0_family),
      .in_prefix     (bf_prb0_prefix),
      .in_pos        (bf_prb0_pos),
      .in_short_valid(bf_prb0_short_valid),
      .in_short_len  (bf_prb0_short_len),
      .in_short_nh   (bf_prb0_short_nh),
      .req_valid     (prb_l0_req),
      .req_slot      (prb_l0_slot),
      .req_bucket_a  (prb_l0_bucket_a),
      .req_bucket_b  (prb_l0_bucket_b),
      .req_banks     (prb_l0_banks),
      .req_banks_a   (prb_l0_banks_a),
      .req_take      (prb_l0_take),
      .next_slot     (prb_l0_next_slot),
      .gnt           (prb_l0_gnt),
      .rd_data       (prb_rd_data),
      .res_valid     (prb_rob0_valid),
      .res_slot      (prb_rob0_slot),
      .res_kind      (prb_rob0_kind),
      .res_nh        (prb_rob0_nh),
      .res_len       (prb_rob0_len),
      .end_rem       (prb_l0_end_rem),
      .miss          (prb_l0_miss),
      .ecc_valid     (prb_l0_ecc_v),
      .ecc_corr      (prb_l0_ecc_corr),
      .ecc_uncorr    (prb_l0_ecc_uncorr),
      .ecc_syn       (prb_l0_ecc_syn),
      .ecc_bank_a    (prb_l0_ecc_bank_a),
      .ecc_bank_b    (prb_l0_ecc_bank_b),
      .ecc_bucket_a  (prb_l0_ecc_bucket_a),
      .ecc_bucket_b  (prb_l0_ecc_bucket_b)
  );

  jl_prb_lane #(
      .LANE        (1),
      .HT_BUCKET_AW(AW)
  ) u_lane1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .seed_hi       (prb_seed_hi),
      .head          (prb_head_q),
      .in_valid      (bf_prb1_valid),
      .in_slot       (bf_prb1_slot),
      .in_family     (bf_prb1_family),
      .in_prefix     (bf_prb1_prefix),
      .in_pos        (bf_prb1_pos),
      .in_short_valid(bf_prb1_short_valid),
      .in_short_len  (bf_prb1_short_len),
      .in_short_nh   (bf_prb1_short_nh),
      .req_valid     (prb_l1_req),
      .req_slot      (prb_l1_slot),
      .req_bucket_a  (prb_l1_bucket_a),
      .req_bucket_b  (prb_l1_bucket_b),
      .req_banks     (prb_l1_banks),
      .req_banks_a   (prb_l1_banks_a),
      .req_take      (prb_l1_take),
      .next_slot     (prb_l1_next_slot),
      .gnt           (prb_l1_gnt),
      .rd_data       (prb_rd_data),
      .res_valid     (prb_rob1_valid),
      .res_slot      (prb_rob1_slot),
      .res_kind      (prb_rob1_kind),
      .res_nh        (prb_rob1_nh),
      .res_len       (prb_rob1_len),
      .end_rem       (prb_l1_end_rem),
      .miss          (prb_l1_miss),
      .ecc_valid     (prb_l1_ecc_v),
      .ecc_corr      (prb_l1_ecc_corr),
      .ecc_uncorr    (prb_l1_ecc_uncorr),
      .ecc_syn       (prb_l1_ecc_syn),
      .ecc_bank_a    (prb_l1_ecc_bank_a),
      .ecc_bank_b    (prb_l1_ecc_bank_b),
      .ecc_bucket_a  (prb_l1_ecc_bucket_a),
      .ecc_bucket_b  (prb_l1_ecc_bucket_b)
  );

  // engine port
  wire                     prb_eng_req;
  wire                     prb_eng_force;
  wire [  JL_HT_BANKS-1:0] prb_eng_banks;
  wire                     prb_eng_gnt;
  wire [JL_HT_BANKS*JL_HT_ENTRY_W-1:0] prb_eng_word;
  wire [          JL_HT_BANKS*AW-1:0] prb_eng_bucket;
  wire [ JL_HT_BANKS*JL_HT_WAY_W-1:0] prb_eng_way;
  wire [             JL_HT_BANKS-1:0] prb_eng_write;
  wire                     prb_init_busy;
  wire [           AW-1:0] prb_init_addr;
  wire                     prb_eng_ecc_v;
  wire [   JL_HT_WAYS-1:0] prb_eng_ecc_corr;
  wire [   JL_HT_WAYS-1:0] prb_eng_ecc_uncorr;
  wire [ 8*JL_HT_WAYS-1:0] prb_eng_ecc_syn;
  wire [ JL_HT_BANK_W-1:0] prb_eng_ecc_bank;
  wire [           AW-1:0] prb_eng_ecc_bucket;

  jl_prb_eng #(
      .HT_BUCKET_AW(AW)
  ) u_eng (
      .clk              (clk),
      .rst_n            (rst_n),
      .upd_prb_init_req (upd_prb_init_req),
      .prb_upd_init_done(prb_upd_init_done),
      .upd_prb_req      (upd_prb_req),
      .upd_prb_write    (upd_prb_write),
      .upd_prb_bank     (upd_prb_bank),
      .upd_prb_bucket   (upd_prb_bucket),
      .upd_prb_way      (upd_prb_way),
      .upd_prb_wdata    (upd_prb_wdata),
      .prb_upd_done     (prb_upd_done),
      .prb_upd_rdata    (prb_upd_rdata),
      .prb_upd_rerr     (prb_upd_rerr),
      .eng_req          (prb_eng_req),
      .eng_force        (prb_eng_force),
      .eng_banks        (prb_eng_banks),
      .eng_gnt          (prb_eng_gnt),
      .wr_word          (prb_eng_word),
      .wr_bucket        (prb_eng_bucket),
      .wr_way           (prb_eng_way),
      .wr_write         (prb_eng_write),
      .init_busy        (prb_init_busy),
      .init_addr        (prb_init_addr),
      .rd_data          (prb_rd_data),
      .ecc_valid        (prb_eng_ecc_v),
      .ecc_corr         (prb_eng_ecc_corr),
      .ecc_uncorr       (prb_eng_ecc_uncorr),
      .ecc_syn          (prb_eng_ecc_syn),
      .ecc_bank         (prb_eng_ecc_bank),
      .ecc_bucket       (prb_eng_ecc_bucket)
  );

  // bank grants
  wire [JL_HT_BANKS-1:0] prb_bank_l0;
  wire [JL_HT_BANKS-1:0] prb_bank_l1;
  wire [JL_HT_BANKS-1:0] prb_bank_eng;

  jl_prb_arb u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .head        (prb_head_q),
      .init_busy   (prb_init_busy),
      .l0_req      (prb_l0_req),
      .l0_take     (prb_l0_take),
      .l0_slot     (prb_l0_slot),
      .l0_next_slot(prb_l0_next_slot),
      .l0_banks    (prb_l0_banks),
      .l1_req      (prb_l1_req),
      .l1_take     (prb_l1_take),
      .l1_slot     (prb_l1_slot),
      .l1_next_slot(prb_l1_next_slot),
      .l1_banks    (prb_l1_banks),
      .eng_req     (prb_eng_req),
      .eng_force   (prb_eng_force),
      .eng_banks   (prb_eng_banks),
      .l0_gnt      (prb_l0_gnt),
      .l1_gnt      (prb_l1_gnt),
      .eng_gnt     (prb_eng_gnt),
      .bank_l0     (prb_bank_l0),
      .bank_l1     (prb_bank_l1),
      .bank_eng    (prb_bank_eng)
  );

  // way RAMs
  wire [   RAMS-1:0] prb_ram_en;
  wire [   RAMS-1:0] prb_ram_we;
  // the RAM addresses are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RAMS*AW-1:0] prb_ram_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar bank_g;
  genvar way_g;
  generate
    for (bank_g = 0; bank_g < JL_HT_BANKS; bank_g = bank_g + 1) begin : g_bank
      wire [AW-1:0] prb_l0_addr = prb_l0_banks_a[bank_g] ? prb_l0_bucket_a : prb_l0_bucket_b;
      wire [AW-1:0] prb_l1_addr = prb_l1_banks_a[bank_g] ? prb_l1_bucket_a : prb_l1_bucket_b;
      wire prb_eng_here = prb_bank_eng[bank_g];
      wire prb_eng_wr = prb_eng_write[bank_g];
      wire [JL_HT_WAY_W-1:0] prb_eng_way_here = prb_eng_way[bank_g*JL_HT_WAY_W+:JL_HT_WAY_W];

      // The engine grant settles last, so its address sits at the far end of
      // the select. Init and the engine never share a bank with a lane.
      wire [AW-1:0] prb_addr = prb_bank_l0[bank_g] ? prb_l0_addr :
          prb_bank_l1[bank_g] ? prb_l1_addr : prb_init_busy ? prb_init_addr : prb_eng_bucket[bank_g*AW+:AW];
      wire [JL_HT_ENTRY_W-1:0] prb_wdata = prb_init_busy ? {JL_HT_ENTRY_W{1'b0}} :
          prb_eng_word[bank_g*JL_HT_ENTRY_W+:JL_HT_ENTRY_W];

      for (way_g = 0; way_g < JL_HT_WAYS; way_g = way_g + 1) begin : g_way
        localparam RAM_I = bank_g * JL_HT_WAYS + way_g;

        // an engine write enables only its own way
        assign prb_ram_en[RAM_I] = prb_init_busy || prb_bank_l0[bank_g] || prb_bank_l1[bank_g] ||
            (prb_eng_here && (!prb_eng_wr || (prb_eng_way_here == way_g)));
        assign prb_ram_we[RAM_I] = prb_init_busy || (prb_eng_here && prb_eng_wr);
        assign prb_ram_addr[RAM_I*AW+:AW] = prb_addr;

        jl_ram_sp #(
            .DEPTH(1 << AW),
            .WIDTH(JL_HT_ENTRY_W),
            .AW   (AW)
        ) u_ram (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (prb_ram_en[RAM_I]),
            .we   (prb_ram_we[RAM_I]),
            .addr (prb_addr),
            .wdata(prb_wdata),
            .rdata(prb_rd_data[RAM_I*JL_HT_ENTRY_W+:JL_HT_ENTRY_W])
        );
      end
    end
  endgenerate

  // credits and statistics
  jl_prb_credit u_credit (
      .clk                (clk),
      .rst_n              (rst_n),
      .issue0             (prb_l0_req && prb_l0_gnt),
      .issue1             (prb_l1_req && prb_l1_gnt),
      .end_rem0           (prb_l0_end_rem),
      .end_rem1           (prb_l1_end_rem),
      .prb_req_pcredit_ret(prb_req_pcredit_ret),
      .prb_stat_probes    (prb_stat_probes)
  );

  reg [1:0] prb_misses_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_misses_q <= 2'd0;
    end else begin
      prb_misses_q <= {1'b0, prb_l0_miss} + {1'b0, prb_l1_miss};
    end
  end

  assign prb_stat_misses = prb_misses_q;

  // error records
  jl_prb_err #(
      .HT_BUCKET_AW(AW)
  ) u_err (
      .clk                (clk),
      .rst_n              (rst_n),
      .l0_valid           (prb_l0_ecc_v),
      .l0_corr            (prb_l0_ecc_corr),
      .l0_uncorr          (prb_l0_ecc_uncorr),
      .l0_syn             (prb_l0_ecc_syn),
      .l0_bank_a          (prb_l0_ecc_bank_a),
      .l0_bank_b          (prb_l0_ecc_bank_b),
      .l0_bucket_a        (prb_l0_ecc_bucket_a),
      .l0_bucket_b        (prb_l0_ecc_bucket_b),
      .l1_valid           (prb_l1_ecc_v),
      .l1_corr            (prb_l1_ecc_corr),
      .l1_uncorr          (prb_l1_ecc_uncorr),
      .l1_syn             (prb_l1_ecc_syn),
      .l1_bank_a          (prb_l1_ecc_bank_a),
      .l1_bank_b          (prb_l1_ecc_bank_b),
      .l1_bucket_a        (prb_l1_ecc_bucket_a),
      .l1_bucket_b        (prb_l1_ecc_bucket_b),
      .eng_valid          (prb_eng_ecc_v),
      .eng_corr           (prb_eng_ecc_corr),
      .eng_uncorr         (prb_eng_ecc_uncorr),
      .eng_syn            (prb_eng_ecc_syn),
      .eng_bank           (prb_eng_ecc_bank),
      .eng_bucket         (prb_eng_ecc_bucket),
      .prb_err_valid      (prb_err_valid),
      .prb_err_rec        (prb_err_rec),
      .prb_err_drop_corr  (prb_err_drop_corr),
      .prb_err_drop_uncorr(prb_err_drop_uncorr)
  );

endmodule

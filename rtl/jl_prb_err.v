// Error record of the cycle: the first corrected or uncorrectable entry among
// lane 0, lane 1 and the engine read, in that order. The further entries of
// the same cycle are not logged, and we count them by kind for the statistics.
module jl_prb_err #(
    parameter HT_BUCKET_AW = 14
) (
    input wire clk,
    input wire rst_n,

    input wire                    l0_valid,
    input wire [             7:0] l0_corr,
    input wire [             7:0] l0_uncorr,
    input wire [            63:0] l0_syn,
    input wire [             2:0] l0_bank_a,
    input wire [             2:0] l0_bank_b,
    input wire [HT_BUCKET_AW-1:0] l0_bucket_a,
    input wire [HT_BUCKET_AW-1:0] l0_bucket_b,
    input wire                    l1_valid,
    input wire [             7:0] l1_corr,
    input wire [             7:0] l1_uncorr,
    input wire [            63:0] l1_syn,
    input wire [             2:0] l1_bank_a,
    input wire [             2:0] l1_bank_b,
    input wire [HT_BUCKET_AW-1:0] l1_bucket_a,
    input wire [HT_BUCKET_AW-1:0] l1_bucket_b,
    input wire                    eng_valid,
    input wire [             3:0] eng_corr,
    input wire [             3:0] eng_uncorr,
    input wire [            31:0] eng_syn,
    input wire [             2:0] eng_bank,
    input wire [HT_BUCKET_AW-1:0] eng_bucket,

    output wire        prb_err_valid,
    output wire [63:0] prb_err_rec,
    output wire [ 4:0] prb_err_drop_corr,
    output wire [ 4:0] prb_err_drop_uncorr
);

  // shared constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HT_BUCKET_AW;
  localparam LANE_ENTRIES = 2 * JL_HT_WAYS;
  localparam SOURCES = 2 * LANE_ENTRIES + JL_HT_WAYS;
  localparam SYN_W = 8;
  localparam REC_W = 64;
  localparam WORD1_LSB = 32;
  localparam LOC_BUCKET_LSB = WORD1_LSB + JL_HT_BANK_W;
  localparam LOC_WAY_LSB = LOC_BUCKET_LSB + JL_HT_BUCKET_AW_MAX;
  localparam DROP_W = 5;

  // candidates in priority order
  reg [SOURCES-1:0] prb_flag;
  reg [SOURCES-1:0] prb_unc;
  reg [SOURCES*SYN_W-1:0] prb_syn;
  reg [SOURCES*JL_HT_BANK_W-1:0] prb_bank;
  reg [SOURCES*AW-1:0] prb_bucket;
  reg [SOURCES*JL_HT_WAY_W-1:0] prb_way;
  reg [SOURCES-1:0] prb_engine;
  integer src_i;

  always @(*) begin
    for (src_i = 0; src_i < SOURCES; src_i = src_i + 1) begin
      prb_way[src_i*JL_HT_WAY_W+:JL_HT_WAY_W] = src_i[JL_HT_WAY_W-1:0];
      prb_engine[src_i] = (src_i >= 2 * LANE_ENTRIES);
    end
    for (src_i = 0; src_i < LANE_ENTRIES; src_i = src_i + 1) begin
      prb_flag[src_i] = l0_valid && (l0_corr[src_i] || l0_uncorr[src_i]);
      prb_unc[src_i] = l0_uncorr[src_i];
      prb_syn[src_i*SYN_W+:SYN_W] = l0_syn[src_i*SYN_W+:SYN_W];
      prb_bank[src_i*JL_HT_BANK_W+:JL_HT_BANK_W] = (src_i < JL_HT_WAYS) ? l0_bank_a : l0_bank_b;
      prb_bucket[src_i*AW+:AW] = (src_i < JL_HT_WAYS) ? l0_bucket_a : l0_bucket_b;
      prb_flag[LANE_ENTRIES+src_i] = l1_valid && (l1_corr[src_i] || l1_uncorr[src_i]);
      prb_unc[LANE_ENTRIES+src_i] = l1_uncorr[src_i];
      prb_syn[(LANE_ENTRIES+src_i)*SYN_W+:SYN_W] = l1_syn[src_i*SYN_W+:SYN_W];
      prb_bank[(LANE_ENTRIES+src_i)*JL_HT_BANK_W+:JL_HT_BANK_W] =
          (src_i < JL_HT_WAYS) ? l1_bank_a : l1_bank_b;
      prb_bucket[(LANE_ENTRIES+src_i)*AW+:AW] = (src_i < JL_HT_WAYS) ? l1_bucket_a : l1_bucket_b;
    end
    for (src_i = 0; src_i < JL_HT_WAYS; src_i = src_i + 1) begin
      prb_flag[2*LANE_ENTRIES+src_i] = eng_valid && (eng_corr[src_i] || eng_uncorr[src_i]);
      prb_unc[2*LANE_ENTRIES+src_i] = eng_uncorr[src_i];
      prb_syn[(2*LANE_ENTRIES+src_i)*SYN_W+:SYN_W] = eng_syn[src_i*SYN_W+:SYN_W];
      prb_bank[(2*LANE_ENTRIES+src_i)*JL_HT_BANK_W+:JL_HT_BANK_W] = eng_bank;
      prb_bucket[(2*LANE_ENTRIES+src_i)*AW+:AW] = eng_bucket;
    end
  end

  // first flagged entry
  reg [SOURCES-1:0] prb_first;
  reg [  REC_W-1:0] prb_rec;

  always @(*) begin
    prb_first = {SOURCES{1'b0}};
    prb_rec   = {REC_W{1'b0}};
    for (src_i = SOURCES - 1; src_i >= 0; src_i = src_i - 1) begin
      if (prb_flag[src_i]) begin
        prb_first = {SOURCES{1'b0}};
        prb_first[src_i] = 1'b1;
        prb_rec = {REC_W{1'b0}};
        prb_rec[JL_ER_SYN_LSB+:SYN_W] = prb_syn[src_i*SYN_W+:SYN_W];
        prb_rec[JL_ER_RAM_LSB+:4] = JL_RAM_HASH;
        prb_rec[JL_ER_KIND_LSB+:4] = prb_unc[src_i] ? JL_EK_UNCORRECTABLE : JL_EK_CORRECTED;
        prb_rec[JL_ER_AGENT_LSB+:4] = prb_engine[src_i] ? JL_AGENT_ENGINE : JL_AGENT_LOOKUP;
        prb_rec[WORD1_LSB+:JL_HT_BANK_W] = prb_bank[src_i*JL_HT_BANK_W+:JL_HT_BANK_W];
        prb_rec[LOC_BUCKET_LSB+:AW] = prb_bucket[src_i*AW+:AW];
        prb_rec[LOC_WAY_LSB+:JL_HT_WAY_W] = prb_way[src_i*JL_HT_WAY_W+:JL_HT_WAY_W];
      end
    end
  end

  // unlogged entries by kind
  function [DROP_W-1:0] prb_ones;
    input [SOURCES-1:0] bits;
    integer b;
    begin
      prb_ones = {DROP_W{1'b0}};
      for (b = 0; b < SOURCES; b = b + 1) begin
        prb_ones = prb_ones + {{(DROP_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  wire [SOURCES-1:0] prb_unlogged = prb_flag & ~prb_first;

  reg                prb_err_v_q;
  reg  [  REC_W-1:0] prb_err_rec_q;
  reg  [ DROP_W-1:0] prb_err_drop_corr_q;
  reg  [ DROP_W-1:0] prb_err_drop_uncorr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_err_v_q           <= 1'b0;
      prb_err_drop_corr_q   <= {DROP_W{1'b0}};
      prb_err_drop_uncorr_q <= {DROP_W{1'b0}};
    end else begin
      prb_err_v_q           <= |prb_flag;
      prb_err_drop_corr_q   <= prb_ones(prb_unlogged & ~prb_unc);
      prb_err_drop_uncorr_q <= prb_ones(prb_unlogged & prb_unc);
    end
  end

  always @(posedge clk) begin
    prb_err_rec_q <= prb_rec;
  end

  assign prb_err_valid = prb_err_v_q;
  assign prb_err_rec = prb_err_rec_q;
  assign prb_err_drop_corr = prb_err_drop_corr_q;
  assign prb_err_drop_uncorr = prb_err_drop_uncorr_q;

endmodule

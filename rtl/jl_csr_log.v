// Error log and error classification for the register file. Records from
// the four sources are registered, classified for ERR_STATUS and the
// statistics, and written into a 16-record FIFO in one cycle, all of them
// at once, in the fixed order index, filter, probe, engine. A record is
// dropped only when the log has no room for it.
module jl_csr_log (
    input wire clk,
    input wire rst_n,

    // error records
    input wire        idx_err_valid,
    input wire [63:0] idx_err_rec,
    input wire        bf_err_valid,
    input wire [63:0] bf_err_rec,
    input wire        prb_err_valid,
    input wire [63:0] prb_err_rec,
    input wire        upd_err_valid,
    input wire [63:0] upd_err_rec,

    // register accesses
    input wire log_pop,
    input wire log_overflow_clear,

    output wire [ 4:0] log_count,
    output wire [63:0] log_head,
    output wire [31:0] log_overflow,

    // ERR_STATUS bits 6:0 to set
    output wire [6:0] log_err_set,

    // records this cycle by class
    output wire [2:0] log_idx_corr,
    output wire [2:0] log_idx_uncorr,
    output wire [2:0] log_ht_corr,
    output wire [2:0] log_ht_uncorr,
    output wire [2:0] log_parity,
    output wire [2:0] log_mem
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LOG_DEPTH = 16;
  localparam LOG_AW = 4;
  localparam LOG_REC_W = 64;
  localparam LOG_SRC = 4;
  localparam LOG_SRC_CNT_W = 3;
  localparam LOG_OVF_W = 32;

  // ERR_STATUS bits
  localparam ES_IDX_CORR = 0;
  localparam ES_IDX_UNCORR = 1;
  localparam ES_HT_CORR = 2;
  localparam ES_HT_UNCORR = 3;
  localparam ES_BF_PARITY = 4;
  localparam ES_MEM_ERR = 5;
  localparam ES_LOG_OVERFLOW = 6;

  integer                     k;
  integer                     e;

  // registered records
  reg     [      LOG_SRC-1:0] log_valid_s1;
  reg     [    LOG_REC_W-1:0] log_rec_s1        [  0:LOG_SRC-1];

  // classification
  reg     [      LOG_SRC-1:0] log_is_idx_corr;
  reg     [      LOG_SRC-1:0] log_is_idx_uncorr;
  reg     [      LOG_SRC-1:0] log_is_ht_corr;
  reg     [      LOG_SRC-1:0] log_is_ht_uncorr;
  reg     [      LOG_SRC-1:0] log_is_parity;
  reg     [      LOG_SRC-1:0] log_is_mem;
  reg     [              3:0] log_ram;
  reg     [              3:0] log_kind;
  reg                         log_ram_idx;

  // FIFO
  reg     [    LOG_REC_W-1:0] log_store_q       [0:LOG_DEPTH-1];
  reg     [       LOG_AW-1:0] log_wr_ptr_q;
  reg     [       LOG_AW-1:0] log_rd_ptr_q;
  reg     [         LOG_AW:0] log_count_q;
  reg     [         LOG_AW:0] log_free_q;
  reg     [    LOG_OVF_W-1:0] log_overflow_q;

  // push
  wire                        log_pop_do;
  wire    [         LOG_AW:0] log_space;
  reg     [      LOG_SRC-1:0] log_accept;
  reg     [LOG_SRC_CNT_W-1:0] log_accept_cnt;
  reg     [LOG_SRC_CNT_W-1:0] log_drop_cnt;
  reg     [       LOG_AW-1:0] log_wr_pos        [  0:LOG_SRC-1];

  // overflow count
  wire    [  LOG_SRC_CNT_W:0] log_ovf_low;
  wire    [LOG_OVF_W-LOG_SRC_CNT_W-1:0] log_ovf_high;
  wire    [LOG_OVF_W-LOG_SRC_CNT_W-1:0] log_ovf_high_step;
  wire                        log_ovf_high_full;

  // input register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_s1 <= {LOG_SRC{1'b0}};
    end else begin
      log_valid_s1 <= {upd_err_valid, prb_err_valid, bf_err_valid, idx_err_valid};
    end
  end

  always @(posedge clk) begin
    log_rec_s1[0] <= idx_err_rec;
    log_rec_s1[1] <= bf_err_rec;
    log_rec_s1[2] <= prb_err_rec;
    log_rec_s1[3] <= upd_err_rec;
  end

  // classify by memory and kind
  always @(*) begin
    for (k = 0; k < LOG_SRC; k = k + 1) begin
      log_ram = log_rec_s1[k][JL_ER_RAM_LSB+:4];
      log_kind = log_rec_s1[k][JL_ER_KIND_LSB+:4];
      log_ram_idx = (log_ram == JL_RAM_IDX_V4) || (log_ram == JL_RAM_IDX_V6);
      log_is_idx_corr[k] = log_valid_s1[k] && log_ram_idx && (log_kind == JL_EK_CORRECTED);
      log_is_idx_uncorr[k] = log_valid_s1[k] && log_ram_idx && (log_kind == JL_EK_UNCORRECTABLE);
      log_is_ht_corr[k]    = log_valid_s1[k] && (log_ram == JL_RAM_HASH) && (log_kind == JL_EK_CORRECTED);
      log_is_ht_uncorr[k]  = log_valid_s1[k] && (log_ram == JL_RAM_HASH) && (log_kind == JL_EK_UNCORRECTABLE);
      log_is_parity[k] = log_valid_s1[k] && (log_kind == JL_EK_PARITY);
      log_is_mem[k] = log_valid_s1[k] && ((log_kind == JL_EK_AXI_READ) || (log_kind == JL_EK_AXI_WRITE));
    end
  end

  function [LOG_SRC_CNT_W-1:0] log_ones;
    input [LOG_SRC-1:0] bits;
    integer b;
    begin
      log_ones = {LOG_SRC_CNT_W{1'b0}};
      for (b = 0; b < LOG_SRC; b = b + 1) begin
        log_ones = log_ones + {{(LOG_SRC_CNT_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  assign log_idx_corr   = log_ones(log_is_idx_corr);
  assign log_idx_uncorr = log_ones(log_is_idx_uncorr);
  assign log_ht_corr    = log_ones(log_is_ht_corr);
  assign log_ht_uncorr  = log_ones(log_is_ht_uncorr);
  assign log_parity     = log_ones(log_is_parity);
  assign log_mem        = log_ones(log_is_mem);

  // placement of this cycle's records
  assign log_pop_do     = log_pop && (log_count_q != {(LOG_AW + 1) {1'b0}});
  assign log_space      = log_free_q + {{LOG_AW{1'b0}}, log_pop_do};

  always @(*) begin
    log_accept_cnt = {LOG_SRC_CNT_W{1'b0}};
    log_drop_cnt   = {LOG_SRC_CNT_W{1'b0}};
    for (k = 0; k < LOG_SRC; k = k + 1) begin
      log_accept[k] = log_valid_s1[k] && ({{(LOG_AW + 1 - LOG_SRC_CNT_W) {1'b0}}, log_accept_cnt} < log_space);
      log_wr_pos[k] = log_wr_ptr_q + {{(LOG_AW - LOG_SRC_CNT_W) {1'b0}}, log_accept_cnt};
      if (log_accept[k]) begin
        log_accept_cnt = log_accept_cnt + 1'b1;
      end else if (log_valid_s1[k]) begin
        log_drop_cnt = log_drop_cnt + 1'b1;
      end
    end
  end

  // The overflow count saturates. The drops go into the low bits, and the
  // upper bits take the carry or saturate, both prepared from the register
  // alone, which keeps a full-width compare off the drop count.
  assign log_ovf_low = {1'b0, log_overflow_q[LOG_SRC_CNT_W-1:0]} + {1'b0, log_drop_cnt};
  assign log_ovf_high = log_overflow_q[LOG_OVF_W-1:LOG_SRC_CNT_W];
  assign log_ovf_high_step = log_ovf_high + 1'b1;
  assign log_ovf_high_full = &log_ovf_high;

  // pointers, count and overflow
  // log_free_q is kept beside the count, always LOG_DEPTH minus it, so the
  // space check need not subtract
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_wr_ptr_q   <= {LOG_AW{1'b0}};
      log_rd_ptr_q   <= {LOG_AW{1'b0}};
      log_count_q    <= {(LOG_AW + 1) {1'b0}};
      log_free_q     <= LOG_DEPTH[LOG_AW:0];
      log_overflow_q <= {LOG_OVF_W{1'b0}};
    end else begin
      log_wr_ptr_q <= log_wr_ptr_q + {{(LOG_AW - LOG_SRC_CNT_W) {1'b0}}, log_accept_cnt};
      log_rd_ptr_q <= log_rd_ptr_q + {{(LOG_AW - 1) {1'b0}}, log_pop_do};
      log_count_q  <= log_count_q + {{(LOG_AW + 1 - LOG_SRC_CNT_W) {1'b0}}, log_accept_cnt} -
          {{LOG_AW{1'b0}}, log_pop_do};
      log_free_q   <= log_free_q - {{(LOG_AW + 1 - LOG_SRC_CNT_W) {1'b0}}, log_accept_cnt} +
          {{LOG_AW{1'b0}}, log_pop_do};
      if (log_overflow_clear) begin
        log_overflow_q <= {{(LOG_OVF_W - LOG_SRC_CNT_W) {1'b0}}, log_drop_cnt};
      end else if (!log_ovf_low[LOG_SRC_CNT_W]) begin
        log_overflow_q <= {log_ovf_high, log_ovf_low[LOG_SRC_CNT_W-1:0]};
      end else if (!log_ovf_high_full) begin
        log_overflow_q <= {log_ovf_high_step, log_ovf_low[LOG_SRC_CNT_W-1:0]};
      end else begin
        log_overflow_q <= {LOG_OVF_W{1'b1}};
      end
    end
  end

  // record store
  always @(posedge clk) begin
    for (e = 0; e < LOG_DEPTH; e = e + 1) begin
      for (k = 0; k < LOG_SRC; k = k + 1) begin
        if (log_accept[k] && (log_wr_pos[k] == e[LOG_AW-1:0])) begin
          log_store_q[e] <= log_rec_s1[k];
        end
      end
    end
  end

  assign log_count = log_count_q;
  assign log_head = (log_count_q == {(LOG_AW + 1) {1'b0}}) ? {LOG_REC_W{1'b0}} : log_store_q[log_rd_ptr_q];
  assign log_overflow = log_overflow_q;

  assign log_err_set[ES_IDX_CORR] = |log_is_idx_corr;
  assign log_err_set[ES_IDX_UNCORR] = |log_is_idx_uncorr;
  assign log_err_set[ES_HT_CORR] = |log_is_ht_corr;
  assign log_err_set[ES_HT_UNCORR] = |log_is_ht_uncorr;
  assign log_err_set[ES_BF_PARITY] = |log_is_parity;
  assign log_err_set[ES_MEM_ERR] = |log_is_mem;
  assign log_err_set[ES_LOG_OVERFLOW] = (log_drop_cnt != {LOG_SRC_CNT_W{1'b0}});

endmodule

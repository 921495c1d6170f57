// Juneau-LPM top level.
// Lookups flow jl_req -> jl_idx -> jl_bf -> jl_prb -> jl_rob, with jl_bf
// sending lookups that have no positive length straight to jl_rob. The
// update engine jl_upd owns commands and the counter memory and reaches the
// lookup RAMs only through the ports of jl_idx, jl_bf and jl_prb.
module jl_top #(
    parameter IDX_AW = 16,
    parameter BF_WORD_AW = 12,
    parameter HT_BUCKET_AW = 14
) (
    input wire clk,
    input wire rst_n,

    // lookup requests
    input  wire         s_lkp_tvalid,
    output wire         s_lkp_tready,
    input  wire [159:0] s_lkp_tdata,

    // lookup responses
    output wire        m_rsp_tvalid,
    input  wire        m_rsp_tready,
    output wire [47:0] m_rsp_tdata,

    // route commands
    input  wire         s_cmd_tvalid,
    output wire         s_cmd_tready,
    input  wire [127:0] s_cmd_tdata,

    // command status
    output wire        m_sts_tvalid,
    input  wire        m_sts_tready,
    output wire [31:0] m_sts_tdata,

    // registers
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // counter memory
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  3:0] m_axi_awid,
    output wire [ 31:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  3:0] m_axi_arid,
    output wire [ 31:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,

    output wire irq
);

  `include "jl_defs.vh"

  wire                               rst_sync_n;

  // configuration
  wire                               csr_lkp_enable;
  wire                               csr_upd_enable;
  wire                               csr_init_start;
  wire                               csr_init_skip_cnt;
  wire [                JL_NH_W-1:0] csr_default_nh_v4;
  wire [                JL_NH_W-1:0] csr_default_nh_v6;
  wire [                        7:0] csr_write_share;
  wire [                        5:0] csr_kick_limit;
  wire [              JL_POOL_W-1:0] csr_probe_pool;
  wire [                        7:0] csr_lkp_limit;
  wire [              JL_AXI_AW-1:0] csr_fcnt_base;
  wire [              JL_AXI_AW-1:0] csr_lcnt_base;
  wire [              JL_SEED_W-1:0] csr_seed;

  // engine state for the register file
  wire                               upd_csr_init_busy;
  wire                               upd_csr_init_done;
  wire                               upd_csr_busy;
  wire                               upd_csr_cnt_stale;

  // reorder slots
  wire                               req_rob_alloc_valid;
  wire [              JL_SLOT_W-1:0] req_rob_alloc_slot;
  wire [               JL_TAG_W-1:0] req_rob_alloc_tag;
  wire                               req_rob_alloc_family;
  wire                               rob_req_free_valid;
  wire [              JL_SLOT_W-1:0] rob_prb_head;
  wire [               JL_SLOTS-1:0] rob_upd_pending;

  // probe-work and filter credits
  wire [                        6:0] bf_req_pcredit_ret;
  wire [                        7:0] prb_req_pcredit_ret;
  wire [                        8:0] bf_req_qcredit_ret;
  wire [                        3:0] bf_req_ecredit_ret;

  // index reads
  wire                               req_idx_rd_valid;
  wire                               req_idx_rd_family;
  wire [               JL_TOP_W-1:0] req_idx_rd_top16;
  wire                               idx_req_hold_req;

  // lookup descriptor and index result into jl_bf
  wire                               req_bf_valid;
  wire [              JL_SLOT_W-1:0] req_bf_slot;
  wire                               req_bf_family;
  wire [               JL_PFX_W-1:0] req_bf_prefix;
  wire [     JL_NLONG*JL_H_BF_W-1:0] req_bf_hash;
  wire [               JL_NLONG-1:0] req_bf_same;
  wire                               idx_bf_valid;
  wire                               idx_bf_short_valid;
  wire [              JL_SLEN_W-1:0] idx_bf_short_len;
  wire [                JL_NH_W-1:0] idx_bf_short_nh;
  wire [               JL_NLONG-1:0] idx_bf_mask;
  wire                               idx_bf_uncorrectable;

  // lookups with positive lengths into jl_prb
  wire                               bf_prb0_valid;
  wire [              JL_SLOT_W-1:0] bf_prb0_slot;
  wire                               bf_prb0_family;
  wire [               JL_PFX_W-1:0] bf_prb0_prefix;
  wire [               JL_NLONG-1:0] bf_prb0_pos;
  wire                               bf_prb0_short_valid;
  wire [              JL_SLEN_W-1:0] bf_prb0_short_len;
  wire [                JL_NH_W-1:0] bf_prb0_short_nh;
  wire                               bf_prb1_valid;
  wire [              JL_SLOT_W-1:0] bf_prb1_slot;
  wire                               bf_prb1_family;
  wire [               JL_PFX_W-1:0] bf_prb1_prefix;
  wire [               JL_NLONG-1:0] bf_prb1_pos;
  wire                               bf_prb1_short_valid;
  wire [              JL_SLEN_W-1:0] bf_prb1_short_len;
  wire [                JL_NH_W-1:0] bf_prb1_short_nh;

  // results into jl_rob
  wire                               bf_rob0_valid;
  wire [              JL_SLOT_W-1:0] bf_rob0_slot;
  wire [              JL_KIND_W-1:0] bf_rob0_kind;
  wire [                JL_NH_W-1:0] bf_rob0_nh;
  wire [               JL_LEN_W-1:0] bf_rob0_len;
  wire                               bf_rob1_valid;
  wire [              JL_SLOT_W-1:0] bf_rob1_slot;
  wire [              JL_KIND_W-1:0] bf_rob1_kind;
  wire [                JL_NH_W-1:0] bf_rob1_nh;
  wire [               JL_LEN_W-1:0] bf_rob1_len;
  wire                               prb_rob0_valid;
  wire [              JL_SLOT_W-1:0] prb_rob0_slot;
  wire [              JL_KIND_W-1:0] prb_rob0_kind;
  wire [                JL_NH_W-1:0] prb_rob0_nh;
  wire [               JL_LEN_W-1:0] prb_rob0_len;
  wire                               prb_rob1_valid;
  wire [              JL_SLOT_W-1:0] prb_rob1_slot;
  wire [              JL_KIND_W-1:0] prb_rob1_kind;
  wire [                JL_NH_W-1:0] prb_rob1_nh;
  wire [               JL_LEN_W-1:0] prb_rob1_len;

  // engine port of jl_idx
  wire                               upd_idx_op_req;
  wire [               JL_IOP_W-1:0] upd_idx_op_code;
  wire                               upd_idx_op_family;
  wire [               JL_TOP_W-1:0] upd_idx_op_top16;
  wire [                 JL_TOP_W:0] upd_idx_op_count;
  wire [              JL_SLEN_W-1:0] upd_idx_op_len;
  wire [                JL_NH_W-1:0] upd_idx_op_nh;
  wire                               upd_idx_op_cover_valid;
  wire [              JL_SLEN_W-1:0] upd_idx_op_cover_len;
  wire [                JL_NH_W-1:0] upd_idx_op_cover_nh;
  wire [              JL_LIDX_W-1:0] upd_idx_op_mask_idx;
  wire                               idx_upd_op_done;
  wire [               JL_NLONG-1:0] upd_idx_op_mask;
  wire                               idx_upd_op_bad;
  wire                               idx_upd_bad_valid;
  wire                               upd_idx_bad_ready;
  wire                               idx_upd_bad_family;
  wire [               JL_TOP_W-1:0] idx_upd_bad_top16;

  // engine port of jl_bf
  wire                               upd_bf_init_req;
  wire                               bf_upd_init_done;
  wire                               upd_bf_wr_req;
  wire [           JL_BF_BANK_W-1:0] upd_bf_wr_bank;
  wire [             BF_WORD_AW-1:0] upd_bf_wr_word;
  wire [           JL_BF_WORD_W-1:0] upd_bf_wr_data;
  wire                               bf_upd_wr_done;
  wire                               bf_upd_perr_valid;
  wire                               upd_bf_perr_ready;
  wire [           JL_BF_BANK_W-1:0] bf_upd_perr_bank;
  wire [             BF_WORD_AW-1:0] bf_upd_perr_word;

  // engine port of jl_prb
  wire                               upd_prb_init_req;
  wire                               prb_upd_init_done;
  wire                               upd_prb_req;
  wire                               upd_prb_write;
  wire [           JL_HT_BANK_W-1:0] upd_prb_bank;
  wire [           HT_BUCKET_AW-1:0] upd_prb_bucket;
  wire [            JL_HT_WAY_W-1:0] upd_prb_way;
  wire [           JL_HT_DATA_W-1:0] upd_prb_wdata;
  wire                               prb_upd_done;
  wire [JL_HT_WAYS*JL_HT_DATA_W-1:0] prb_upd_rdata;
  wire [             JL_HT_WAYS-1:0] prb_upd_rerr;

  // error records
  wire                               idx_err_valid;
  wire [                       63:0] idx_err_rec;
  wire                               bf_err_valid;
  wire [                       63:0] bf_err_rec;
  wire [                        5:0] bf_err_drops;
  wire                               prb_err_valid;
  wire [                       63:0] prb_err_rec;
  wire                               upd_err_valid;
  wire [                       63:0] upd_err_rec;
  wire [                        1:0] idx_err_drop_corr;
  wire [                        1:0] idx_err_drop_uncorr;
  wire [                        4:0] prb_err_drop_corr;
  wire [                        4:0] prb_err_drop_uncorr;

  // statistics events
  wire                               req_stat_accept;
  wire                               req_stat_hold;
  wire                               req_stat_stall_slot;
  wire                               req_stat_stall_credit;
  wire                               req_stat_stall_buf;
  wire [                        6:0] bf_stat_queries;
  wire [                        6:0] bf_stat_positives;
  wire [                        1:0] bf_stat_bypass;
  wire [                        1:0] prb_stat_probes;
  wire [                        1:0] prb_stat_misses;
  wire                               rob_stat_rsp;
  wire [              JL_KIND_W-1:0] rob_stat_kind;
  wire                               rob_stat_long;
  wire                               upd_stat_cmd;
  wire [                        3:0] upd_stat_opcode;
  wire [                        3:0] upd_stat_code;
  wire [                        5:0] upd_stat_moves;
  wire [                        2:0] upd_stat_sat;
  wire                               upd_stat_rebuild;

  jl_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  jl_req u_req (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_lkp_tvalid         (s_lkp_tvalid),
      .s_lkp_tready         (s_lkp_tready),
      .s_lkp_tdata          (s_lkp_tdata),
      .csr_lkp_enable       (csr_lkp_enable),
      .csr_seed             (csr_seed),
      .csr_write_share      (csr_write_share),
      .csr_probe_pool       (csr_probe_pool),
      .csr_lkp_limit        (csr_lkp_limit),
      .req_rob_alloc_valid  (req_rob_alloc_valid),
      .req_rob_alloc_slot   (req_rob_alloc_slot),
      .req_rob_alloc_tag    (req_rob_alloc_tag),
      .req_rob_alloc_family (req_rob_alloc_family),
      .rob_req_free_valid   (rob_req_free_valid),
      .bf_req_pcredit_ret   (bf_req_pcredit_ret),
      .prb_req_pcredit_ret  (prb_req_pcredit_ret),
      .bf_req_qcredit_ret   (bf_req_qcredit_ret),
      .bf_req_ecredit_ret   (bf_req_ecredit_ret),
      .req_idx_rd_valid     (req_idx_rd_valid),
      .req_idx_rd_family    (req_idx_rd_family),
      .req_idx_rd_top16     (req_idx_rd_top16),
      .idx_req_hold_req     (idx_req_hold_req),
      .upd_idx_op_req       (upd_idx_op_req),
      .upd_bf_wr_req        (upd_bf_wr_req),
      .upd_bf_init_req      (upd_bf_init_req),
      .upd_prb_req          (upd_prb_req),
      .upd_prb_write        (upd_prb_write),
      .upd_prb_init_req     (upd_prb_init_req),
      .req_bf_valid         (req_bf_valid),
      .req_bf_slot          (req_bf_slot),
      .req_bf_family        (req_bf_family),
      .req_bf_prefix        (req_bf_prefix),
      .req_bf_hash          (req_bf_hash),
      .req_bf_same          (req_bf_same),
      .req_stat_accept      (req_stat_accept),
      .req_stat_hold        (req_stat_hold),
      .req_stat_stall_slot  (req_stat_stall_slot),
      .req_stat_stall_credit(req_stat_stall_credit),
      .req_stat_stall_buf   (req_stat_stall_buf)
  );

  jl_idx #(
      .IDX_AW(IDX_AW)
  ) u_idx (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .req_idx_rd_valid      (req_idx_rd_valid),
      .req_idx_rd_family     (req_idx_rd_family),
      .req_idx_rd_top16      (req_idx_rd_top16),
      .idx_req_hold_req      (idx_req_hold_req),
      .idx_bf_valid          (idx_bf_valid),
      .idx_bf_short_valid    (idx_bf_short_valid),
      .idx_bf_short_len      (idx_bf_short_len),
      .idx_bf_short_nh       (idx_bf_short_nh),
      .idx_bf_mask           (idx_bf_mask),
      .idx_bf_uncorrectable  (idx_bf_uncorrectable),
      .upd_idx_op_req        (upd_idx_op_req),
      .upd_idx_op_code       (upd_idx_op_code),
      .upd_idx_op_family     (upd_idx_op_family),
      .upd_idx_op_top16      (upd_idx_op_top16),
      .upd_idx_op_count      (upd_idx_op_count),
      .upd_idx_op_len        (upd_idx_op_len),
      .upd_idx_op_nh         (upd_idx_op_nh),
      .upd_idx_op_cover_valid(upd_idx_op_cover_valid),
      .upd_idx_op_cover_len  (upd_idx_op_cover_len),
      .upd_idx_op_cover_nh   (upd_idx_op_cover_nh),
      .upd_idx_op_mask_idx   (upd_idx_op_mask_idx),
      .upd_idx_op_mask       (upd_idx_op_mask),
      .idx_upd_op_done       (idx_upd_op_done),
      .idx_upd_op_bad        (idx_upd_op_bad),
      .idx_upd_bad_valid     (idx_upd_bad_valid),
      .upd_idx_bad_ready     (upd_idx_bad_ready),
      .idx_upd_bad_family    (idx_upd_bad_family),
      .idx_upd_bad_top16     (idx_upd_bad_top16),
      .idx_err_valid         (idx_err_valid),
      .idx_err_rec           (idx_err_rec),
      .idx_err_drop_corr     (idx_err_drop_corr),
      .idx_err_drop_uncorr   (idx_err_drop_uncorr)
  );

  jl_bf #(
      .BF_WORD_AW(BF_WORD_AW)
  ) u_bf (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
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
      .bf_req_pcredit_ret  (bf_req_pcredit_ret),
      .bf_req_qcredit_ret  (bf_req_qcredit_ret),
      .bf_req_ecredit_ret  (bf_req_ecredit_ret),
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

  jl_prb #(
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) u_prb (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .csr_seed           (csr_seed),
      .bf_prb0_valid      (bf_prb0_valid),
      .bf_prb0_slot       (bf_prb0_slot),
      .bf_prb0_family     (bf_prb0_family),
      .bf_prb0_prefix     (bf_prb0_prefix),
      .bf_prb0_pos        (bf_prb0_pos),
      .bf_prb0_short_valid(bf_prb0_short_valid),
      .bf_prb0_short_len  (bf_prb0_short_len),
      .bf_prb0_short_nh   (bf_prb0_short_nh),
      .bf_prb1_valid      (bf_prb1_valid),
      .bf_prb1_slot       (bf_prb1_slot),
      .bf_prb1_family     (bf_prb1_family),
      .bf_prb1_prefix     (bf_prb1_prefix),
      .bf_prb1_pos        (bf_prb1_pos),
      .bf_prb1_short_valid(bf_prb1_short_valid),
      .bf_prb1_short_len  (bf_prb1_short_len),
      .bf_prb1_short_nh   (bf_prb1_short_nh),
      .rob_prb_head       (rob_prb_head),
      .prb_rob0_valid     (prb_rob0_valid),
      .prb_rob0_slot      (prb_rob0_slot),
      .prb_rob0_kind      (prb_rob0_kind),
      .prb_rob0_nh        (prb_rob0_nh),
      .prb_rob0_len       (prb_rob0_len),
      .prb_rob1_valid     (prb_rob1_valid),
      .prb_rob1_slot      (prb_rob1_slot),
      .prb_rob1_kind      (prb_rob1_kind),
      .prb_rob1_nh        (prb_rob1_nh),
      .prb_rob1_len       (prb_rob1_len),
      .prb_req_pcredit_ret(prb_req_pcredit_ret),
      .upd_prb_init_req   (upd_prb_init_req),
      .prb_upd_init_done  (prb_upd_init_done),
      .upd_prb_req        (upd_prb_req),
      .upd_prb_write      (upd_prb_write),
      .upd_prb_bank       (upd_prb_bank),
      .upd_prb_bucket     (upd_prb_bucket),
      .upd_prb_way        (upd_prb_way),
      .upd_prb_wdata      (upd_prb_wdata),
      .prb_upd_done       (prb_upd_done),
      .prb_upd_rdata      (prb_upd_rdata),
      .prb_upd_rerr       (prb_upd_rerr),
      .prb_err_valid      (prb_err_valid),
      .prb_err_rec        (prb_err_rec),
      .prb_err_drop_corr  (prb_err_drop_corr),
      .prb_err_drop_uncorr(prb_err_drop_uncorr),
      .prb_stat_probes    (prb_stat_probes),
      .prb_stat_misses    (prb_stat_misses)
  );

  jl_rob u_rob (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .req_rob_alloc_valid (req_rob_alloc_valid),
      .req_rob_alloc_slot  (req_rob_alloc_slot),
      .req_rob_alloc_tag   (req_rob_alloc_tag),
      .req_rob_alloc_family(req_rob_alloc_family),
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
      .prb_rob0_valid      (prb_rob0_valid),
      .prb_rob0_slot       (prb_rob0_slot),
      .prb_rob0_kind       (prb_rob0_kind),
      .prb_rob0_nh         (prb_rob0_nh),
      .prb_rob0_len        (prb_rob0_len),
      .prb_rob1_valid      (prb_rob1_valid),
      .prb_rob1_slot       (prb_rob1_slot),
      .prb_rob1_kind       (prb_rob1_kind),
      .prb_rob1_nh         (prb_rob1_nh),
      .prb_rob1_len        (prb_rob1_len),
      .csr_default_nh_v4   (csr_default_nh_v4),
      .csr_default_nh_v6   (csr_default_nh_v6),
      .m_rsp_tvalid        (m_rsp_tvalid),
      .m_rsp_tready        (m_rsp_tready),
      .m_rsp_tdata         (m_rsp_tdata),
      .rob_req_free_valid  (rob_req_free_valid),
      .rob_prb_head        (rob_prb_head),
      .rob_upd_pending     (rob_upd_pending),
      .rob_stat_rsp        (rob_stat_rsp),
      .rob_stat_kind       (rob_stat_kind),
      .rob_stat_long       (rob_stat_long)
  );

  jl_upd #(
      .BF_WORD_AW  (BF_WORD_AW),
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) u_upd (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .s_cmd_tvalid          (s_cmd_tvalid),
      .s_cmd_tready          (s_cmd_tready),
      .s_cmd_tdata           (s_cmd_tdata),
      .m_sts_tvalid          (m_sts_tvalid),
      .m_sts_tready          (m_sts_tready),
      .m_sts_tdata           (m_sts_tdata),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_arvalid         (m_axi_arvalid),
      .m_axi_arready         (m_axi_arready),
      .m_axi_arid            (m_axi_arid),
      .m_axi_araddr          (m_axi_araddr),
      .m_axi_arlen           (m_axi_arlen),
      .m_axi_arsize          (m_axi_arsize),
      .m_axi_arburst         (m_axi_arburst),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .csr_upd_enable        (csr_upd_enable),
      .csr_init_start        (csr_init_start),
      .csr_init_skip_cnt     (csr_init_skip_cnt),
      .csr_kick_limit        (csr_kick_limit),
      .csr_fcnt_base         (csr_fcnt_base),
      .csr_lcnt_base         (csr_lcnt_base),
      .csr_seed              (csr_seed),
      .upd_csr_init_busy     (upd_csr_init_busy),
      .upd_csr_init_done     (upd_csr_init_done),
      .upd_csr_busy          (upd_csr_busy),
      .upd_csr_cnt_stale     (upd_csr_cnt_stale),
      .rob_upd_pending       (rob_upd_pending),
      .upd_idx_op_req        (upd_idx_op_req),
      .upd_idx_op_code       (upd_idx_op_code),
      .upd_idx_op_family     (upd_idx_op_family),
      .upd_idx_op_top16      (upd_idx_op_top16),
      .upd_idx_op_count      (upd_idx_op_count),
      .upd_idx_op_len        (upd_idx_op_len),
      .upd_idx_op_nh         (upd_idx_op_nh),
      .upd_idx_op_cover_valid(upd_idx_op_cover_valid),
      .upd_idx_op_cover_len  (upd_idx_op_cover_len),
      .upd_idx_op_cover_nh   (upd_idx_op_cover_nh),
      .upd_idx_op_mask_idx   (upd_idx_op_mask_idx),
      .upd_idx_op_mask       (upd_idx_op_mask),
      .idx_upd_op_done       (idx_upd_op_done),
      .idx_upd_op_bad        (idx_upd_op_bad),
      .idx_upd_bad_valid     (idx_upd_bad_valid),
      .upd_idx_bad_ready     (upd_idx_bad_ready),
      .idx_upd_bad_family    (idx_upd_bad_family),
      .idx_upd_bad_top16     (idx_upd_bad_top16),
      .upd_bf_init_req       (upd_bf_init_req),
      .bf_upd_init_done      (bf_upd_init_done),
      .upd_bf_wr_req         (upd_bf_wr_req),
      .upd_bf_wr_bank        (upd_bf_wr_bank),
      .upd_bf_wr_word        (upd_bf_wr_word),
      .upd_bf_wr_data        (upd_bf_wr_data),
      .bf_upd_wr_done        (bf_upd_wr_done),
      .bf_upd_perr_valid     (bf_upd_perr_valid),
      .upd_bf_perr_ready     (upd_bf_perr_ready),
      .bf_upd_perr_bank      (bf_upd_perr_bank),
      .bf_upd_perr_word      (bf_upd_perr_word),
      .upd_prb_init_req      (upd_prb_init_req),
      .prb_upd_init_done     (prb_upd_init_done),
      .upd_prb_req           (upd_prb_req),
      .upd_prb_write         (upd_prb_write),
      .upd_prb_bank          (upd_prb_bank),
      .upd_prb_bucket        (upd_prb_bucket),
      .upd_prb_way           (upd_prb_way),
      .upd_prb_wdata         (upd_prb_wdata),
      .prb_upd_done          (prb_upd_done),
      .prb_upd_rdata         (prb_upd_rdata),
      .prb_upd_rerr          (prb_upd_rerr),
      .upd_err_valid         (upd_err_valid),
      .upd_err_rec           (upd_err_rec),
      .upd_stat_cmd          (upd_stat_cmd),
      .upd_stat_opcode       (upd_stat_opcode),
      .upd_stat_code         (upd_stat_code),
      .upd_stat_moves        (upd_stat_moves),
      .upd_stat_sat          (upd_stat_sat),
      .upd_stat_rebuild      (upd_stat_rebuild)
  );

  jl_csr u_csr (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axil_awvalid       (s_axil_awvalid),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        (s_axil_awaddr),
      .s_axil_awprot        (s_axil_awprot),
      .s_axil_wvalid        (s_axil_wvalid),
      .s_axil_wready        (s_axil_wready),
      .s_axil_wdata         (s_axil_wdata),
      .s_axil_wstrb         (s_axil_wstrb),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (s_axil_bready),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (s_axil_arvalid),
      .s_axil_arready       (s_axil_arready),
      .s_axil_araddr        (s_axil_araddr),
      .s_axil_arprot        (s_axil_arprot),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (s_axil_rready),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .csr_lkp_enable       (csr_lkp_enable),
      .csr_upd_enable       (csr_upd_enable),
      .csr_init_start       (csr_init_start),
      .csr_init_skip_cnt    (csr_init_skip_cnt),
      .csr_default_nh_v4    (csr_default_nh_v4),
      .csr_default_nh_v6    (csr_default_nh_v6),
      .csr_write_share      (csr_write_share),
      .csr_kick_limit       (csr_kick_limit),
      .csr_probe_pool       (csr_probe_pool),
      .csr_lkp_limit        (csr_lkp_limit),
      .csr_fcnt_base        (csr_fcnt_base),
      .csr_lcnt_base        (csr_lcnt_base),
      .csr_seed             (csr_seed),
      .upd_csr_init_busy    (upd_csr_init_busy),
      .upd_csr_init_done    (upd_csr_init_done),
      .upd_csr_busy         (upd_csr_busy),
      .upd_csr_cnt_stale    (upd_csr_cnt_stale),
      .idx_err_valid        (idx_err_valid),
      .idx_err_rec          (idx_err_rec),
      .idx_err_drop_corr    (idx_err_drop_corr),
      .idx_err_drop_uncorr  (idx_err_drop_uncorr),
      .bf_err_valid         (bf_err_valid),
      .bf_err_rec           (bf_err_rec),
      .bf_err_drops         (bf_err_drops),
      .prb_err_valid        (prb_err_valid),
      .prb_err_rec          (prb_err_rec),
      .prb_err_drop_corr    (prb_err_drop_corr),
      .prb_err_drop_uncorr  (prb_err_drop_uncorr),
      .upd_err_valid        (upd_err_valid),
      .upd_err_rec          (upd_err_rec),
      .req_stat_accept      (req_stat_accept),
      .req_stat_hold        (req_stat_hold),
      .req_stat_stall_slot  (req_stat_stall_slot),
      .req_stat_stall_credit(req_stat_stall_credit),
      .req_stat_stall_buf   (req_stat_stall_buf),
      .bf_stat_queries      (bf_stat_queries),
      .bf_stat_positives    (bf_stat_positives),
      .bf_stat_bypass       (bf_stat_bypass),
      .prb_stat_probes      (prb_stat_probes),
      .prb_stat_misses      (prb_stat_misses),
      .rob_stat_rsp         (rob_stat_rsp),
      .rob_stat_kind        (rob_stat_kind),
      .rob_stat_long        (rob_stat_long),
      .upd_stat_cmd         (upd_stat_cmd),
      .upd_stat_opcode      (upd_stat_opcode),
      .upd_stat_code        (upd_stat_code),
      .upd_stat_moves       (upd_stat_moves),
      .upd_stat_sat         (upd_stat_sat),
      .upd_stat_rebuild     (upd_stat_rebuild),
      .irq                  (irq)
  );

endmodule

// Update engine. Commands run one at a time: the engine settles the outcome
// from its bucket reads, relocation search and counter reads, writes the
// counter memory, waits for the fence, and then performs the command's
// on-chip writes in order, each acknowledged before the next. Between
// commands it rewrites filter words reported with bad parity, rebuilds index
// entries reported uncorrectable, and it runs table initialisation. This
// level only connects the engine's steps (doc/design.rst lists them).
module jl_upd #(
    parameter BF_WORD_AW   = 12,
    parameter HT_BUCKET_AW = 14
) (
    input wire clk,
    input wire rst_n,

    // route commands and status
    input  wire         s_cmd_tvalid,
    output wire         s_cmd_tready,
    input  wire [127:0] s_cmd_tdata,
    output wire         m_sts_tvalid,
    input  wire         m_sts_tready,
    output wire [ 31:0] m_sts_tdata,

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
    // verilator lint_off UNUSEDSIGNAL
    // one ID and single-beat reads, so the IDs and rlast carry nothing
    input  wire [  3:0] m_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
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
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  3:0] m_axi_rid,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    // verilator lint_off UNUSEDSIGNAL
    input  wire         m_axi_rlast,
    // verilator lint_on UNUSEDSIGNAL

    // configuration and state
    input  wire          csr_upd_enable,
    input  wire          csr_init_start,
    input  wire          csr_init_skip_cnt,
    input  wire [   5:0] csr_kick_limit,
    input  wire [  31:0] csr_fcnt_base,
    input  wire [  31:0] csr_lcnt_base,
    input  wire [6263:0] csr_seed,
    output wire          upd_csr_init_busy,
    output wire          upd_csr_init_done,
    output wire          upd_csr_busy,
    output wire          upd_csr_cnt_stale,

    // fence
    input wire [127:0] rob_upd_pending,

    // index port
    output wire        upd_idx_op_req,
    output wire [ 2:0] upd_idx_op_code,
    output wire        upd_idx_op_family,
    output wire [15:0] upd_idx_op_top16,
    output wire [16:0] upd_idx_op_count,
    output wire [ 4:0] upd_idx_op_len,
    output wire [19:0] upd_idx_op_nh,
    output wire        upd_idx_op_cover_valid,
    output wire [ 4:0] upd_idx_op_cover_len,
    output wire [19:0] upd_idx_op_cover_nh,
    output wire [ 5:0] upd_idx_op_mask_idx,
    output wire [47:0] upd_idx_op_mask,
    input  wire        idx_upd_op_done,
    input  wire        idx_upd_op_bad,

    // index entries to rebuild
    input  wire        idx_upd_bad_valid,
    output wire        upd_idx_bad_ready,
    input  wire        idx_upd_bad_family,
    input  wire [15:0] idx_upd_bad_top16,

    // filter port
    output wire                  upd_bf_init_req,
    input  wire                  bf_upd_init_done,
    output wire                  upd_bf_wr_req,
    output wire [           4:0] upd_bf_wr_bank,
    output wire [BF_WORD_AW-1:0] upd_bf_wr_word,
    output wire [          63:0] upd_bf_wr_data,
    input  wire                  bf_upd_wr_done,
    input  wire                  bf_upd_perr_valid,
    output wire                  upd_bf_perr_ready,
    input  wire [           4:0] bf_upd_perr_bank,
    input  wire [BF_WORD_AW-1:0] bf_upd_perr_word,

    // bucket port
    output wire                    upd_prb_init_req,
    input  wire                    prb_upd_init_done,
    output wire                    upd_prb_req,
    output wire                    upd_prb_write,
    output wire [             2:0] upd_prb_bank,
    output wire [HT_BUCKET_AW-1:0] upd_prb_bucket,
    output wire [             1:0] upd_prb_way,
    output wire [            87:0] upd_prb_wdata,
    input  wire                    prb_upd_done,
    input  wire [           351:0] prb_upd_rdata,
    input  wire [             3:0] prb_upd_rerr,

    // errors and statistics
    output wire        upd_err_valid,
    output wire [63:0] upd_err_rec,
    output wire        upd_stat_cmd,
    output wire [ 3:0] upd_stat_opcode,
    output wire [ 3:0] upd_stat_code,
    output wire [ 5:0] upd_stat_moves,
    output wire [ 2:0] upd_stat_sat,
    output wire        upd_stat_rebuild
);

  // verilator lint_off UNUSEDPARAM
  // the shared include carries every unit's constants
  `include "jl_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // command
  wire                           upd_cmd_fire;
  wire                           upd_cmd_waiting;
  wire                           upd_bad;
  wire                           upd_insert;
  wire                           upd_delete;
  wire                           upd_modify;
  wire                           upd_clear;
  wire                           upd_family_q;
  wire [           JL_LEN_W-1:0] upd_len_q;
  wire [            JL_NH_W-1:0] upd_nh_q;
  wire [           JL_PFX_W-1:0] upd_prefix_q;
  wire [       JL_HT_BANK_W-1:0] upd_loc_bank_q;
  wire [       HT_BUCKET_AW-1:0] upd_loc_bucket;
  wire [        JL_HT_WAY_W-1:0] upd_loc_way_q;
  wire                           upd_long_q;
  wire [          JL_LIDX_W-1:0] upd_lidx_q;
  wire [             JL_TOP_W:0] upd_walk_count_q;
  wire                           upd_fence_clear;

  // sequencer
  wire [                    4:0] upd_state_q;
  wire                           upd_hash_done;
  wire                           upd_repair_q;
  wire                           upd_fix_q;
  wire                           upd_cover_q;
  wire [           JL_LEN_W-1:0] upd_cover_len_q;
  wire                           upd_cover_valid_q;
  wire [      JL_STS_CODE_W-1:0] upd_code_q;
  wire [     JL_STS_MOVES_W-1:0] upd_moves_q;
  wire                           upd_init_busy_q;
  wire                           upd_init_done_q;
  wire                           upd_cnt_stale_q;
  wire                           upd_prb_req_q;
  wire                           upd_prb_write_q;

  // locations and candidate buckets
  wire [         JL_HT_WAYS-1:0] upd_match_a_q;
  wire [         JL_HT_WAYS-1:0] upd_match_b_q;
  wire [         JL_HT_WAYS-1:0] upd_free_a_q;
  wire [         JL_HT_WAYS-1:0] upd_free_b_q;
  wire                           upd_any_err_q;
  wire [       JL_HT_BANK_W-1:0] upd_bank_a_q;
  wire [       HT_BUCKET_AW-1:0] upd_bucket_a_q;
  wire [       JL_HT_BANK_W-1:0] upd_bank_b_q;
  wire [       HT_BUCKET_AW-1:0] upd_bucket_b_q;
  wire [       JL_HT_BANK_W-1:0] upd_target_bank_q;
  wire [       HT_BUCKET_AW-1:0] upd_target_bucket_q;
  wire [        JL_HT_WAY_W-1:0] upd_target_way_q;
  wire [       JL_HE_MARK_W-1:0] upd_marker_q;
  wire [          JL_SLEN_W-1:0] upd_cover_found_len_q;
  wire [            JL_NH_W-1:0] upd_cover_nh_q;
  wire [       JL_BF_BANK_W-1:0] upd_bf_bank_q;
  wire [         BF_WORD_AW-1:0] upd_bf_word_q;
  wire [JL_BF_K*JL_BF_BIT_W-1:0] upd_positions_q;
  wire [          JL_AXI_AW-1:8] upd_lcnt_base;
  wire [          JL_AXI_AW-1:0] upd_faddr_q;
  wire [          JL_AXI_AW-1:0] upd_laddr_q;

  // counter memory
  wire                           upd_cnt_done;
  wire                           upd_mem_err_q;
  wire [                    2:0] upd_resp_q;
  wire [       JL_BF_WORD_W-1:0] upd_word_s3;
  wire [                    2:0] upd_sat_s3;
  wire                           upd_sat_valid;
  wire                           upd_length_zero_s3;
  wire                           upd_mem_rd_valid;
  wire                           upd_mem_rd_ready;
  wire [          JL_AXI_AW-1:0] upd_mem_rd_addr;
  wire                           upd_mem_rd_rsp_valid;
  wire [          JL_AXI_DW-1:0] upd_mem_rd_rsp_data;
  wire                           upd_mem_rd_rsp_error;
  wire                           upd_mem_wr_valid;
  wire                           upd_mem_wr_ready;
  wire [          JL_AXI_AW-1:0] upd_mem_wr_addr;
  wire [          JL_AXI_DW-1:0] upd_mem_wr_data;
  wire [                   31:0] upd_mem_wr_strb;
  wire                           upd_mem_wr_rsp_valid;
  wire                           upd_mem_wr_rsp_error;
  wire                           upd_zero_req_q;
  wire                           upd_zero_done;
  wire                           upd_mem_err_valid;

  // relocation
  wire [                    1:0] upd_kick_limit;
  wire                           upd_reloc_start_q;
  wire                           upd_reloc_exec_q;
  wire                           upd_reloc_search_done;
  wire                           upd_reloc_found;
  wire [                    1:0] upd_reloc_moves;
  wire                           upd_reloc_exec_done;
  wire [       JL_HT_BANK_W-1:0] upd_reloc_final_bank;
  wire [       HT_BUCKET_AW-1:0] upd_reloc_final_bucket;
  wire [        JL_HT_WAY_W-1:0] upd_reloc_final_way;
  wire                           upd_reloc_prb_req;
  wire                           upd_reloc_prb_write;
  wire [       JL_HT_BANK_W-1:0] upd_reloc_prb_bank;
  wire [       HT_BUCKET_AW-1:0] upd_reloc_prb_bucket;
  wire [        JL_HT_WAY_W-1:0] upd_reloc_prb_way;
  wire [       JL_HT_DATA_W-1:0] upd_reloc_prb_wdata;

  // background jobs and index repair
  wire                           upd_job_idle;
  wire                           upd_job_block_cmd;
  wire                           upd_parity_start;
  wire                           upd_parity_end;
  wire                           upd_fix_start;
  wire                           upd_fix_family;
  wire [           JL_TOP_W-1:0] upd_fix_top16;
  wire                           upd_fix_end_ok;
  wire                           upd_fix_end_fail;
  wire                           upd_fix_beat_valid;
  wire [           JL_NLONG-1:0] upd_fix_mask;

  // intake, decode, status, statistics and fence
  jl_upd_cmd #(
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_cmd_tvalid     (s_cmd_tvalid),
      .s_cmd_tready     (s_cmd_tready),
      .s_cmd_tdata      (s_cmd_tdata),
      .m_sts_tvalid     (m_sts_tvalid),
      .m_sts_tready     (m_sts_tready),
      .m_sts_tdata      (m_sts_tdata),
      .csr_upd_enable   (csr_upd_enable),
      .upd_state_q      (upd_state_q),
      .upd_job_idle     (upd_job_idle),
      .upd_job_block_cmd(upd_job_block_cmd),
      .upd_code_q       (upd_code_q),
      .upd_moves_q      (upd_moves_q),
      .upd_cmd_fire     (upd_cmd_fire),
      .upd_cmd_waiting  (upd_cmd_waiting),
      .upd_bad          (upd_bad),
      .upd_insert       (upd_insert),
      .upd_delete       (upd_delete),
      .upd_modify       (upd_modify),
      .upd_clear        (upd_clear),
      .upd_family_q     (upd_family_q),
      .upd_len_q        (upd_len_q),
      .upd_nh_q         (upd_nh_q),
      .upd_prefix_q     (upd_prefix_q),
      .upd_loc_bank_q   (upd_loc_bank_q),
      .upd_loc_bucket   (upd_loc_bucket),
      .upd_loc_way_q    (upd_loc_way_q),
      .upd_long_q       (upd_long_q),
      .upd_lidx_q       (upd_lidx_q),
      .upd_walk_count_q (upd_walk_count_q),
      .upd_fix_start    (upd_fix_start),
      .upd_fix_family   (upd_fix_family),
      .upd_fix_top16    (upd_fix_top16),
      .rob_upd_pending  (rob_upd_pending),
      .upd_fence_clear  (upd_fence_clear),
      .upd_fix_end_ok   (upd_fix_end_ok),
      .upd_sat_valid    (upd_sat_valid),
      .upd_sat_s3       (upd_sat_s3),
      .upd_stat_cmd     (upd_stat_cmd),
      .upd_stat_opcode  (upd_stat_opcode),
      .upd_stat_code    (upd_stat_code),
      .upd_stat_moves   (upd_stat_moves),
      .upd_stat_sat     (upd_stat_sat),
      .upd_stat_rebuild (upd_stat_rebuild)
  );

  // sequencer
  jl_upd_seq u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_init_start       (csr_init_start),
      .csr_init_skip_cnt    (csr_init_skip_cnt),
      .csr_kick_limit       (csr_kick_limit),
      .rob_upd_pending      (rob_upd_pending),
      .upd_csr_busy         (upd_csr_busy),
      .upd_init_busy_q      (upd_init_busy_q),
      .upd_init_done_q      (upd_init_done_q),
      .upd_cnt_stale_q      (upd_cnt_stale_q),
      .upd_cmd_fire         (upd_cmd_fire),
      .upd_bad              (upd_bad),
      .upd_insert           (upd_insert),
      .upd_delete           (upd_delete),
      .upd_modify           (upd_modify),
      .upd_clear            (upd_clear),
      .upd_len_q            (upd_len_q),
      .upd_long_q           (upd_long_q),
      .upd_loc_way_q        (upd_loc_way_q),
      .upd_fence_clear      (upd_fence_clear),
      .upd_job_idle         (upd_job_idle),
      .upd_parity_start     (upd_parity_start),
      .upd_parity_end       (upd_parity_end),
      .upd_fix_start        (upd_fix_start),
      .upd_fix_end_ok       (upd_fix_end_ok),
      .upd_fix_end_fail     (upd_fix_end_fail),
      .upd_match_a_q        (upd_match_a_q),
      .upd_match_b_q        (upd_match_b_q),
      .upd_free_a_q         (upd_free_a_q),
      .upd_free_b_q         (upd_free_b_q),
      .upd_any_err_q        (upd_any_err_q),
      .upd_kick_limit       (upd_kick_limit),
      .upd_reloc_start_q    (upd_reloc_start_q),
      .upd_reloc_exec_q     (upd_reloc_exec_q),
      .upd_reloc_search_done(upd_reloc_search_done),
      .upd_reloc_found      (upd_reloc_found),
      .upd_reloc_moves      (upd_reloc_moves),
      .upd_reloc_exec_done  (upd_reloc_exec_done),
      .upd_cnt_done         (upd_cnt_done),
      .upd_mem_err_q        (upd_mem_err_q),
      .upd_length_zero_s3   (upd_length_zero_s3),
      .upd_mem_err_valid    (upd_mem_err_valid),
      .upd_zero_req_q       (upd_zero_req_q),
      .upd_zero_done        (upd_zero_done),
      .upd_idx_op_req       (upd_idx_op_req),
      .idx_upd_op_done      (idx_upd_op_done),
      .idx_upd_op_bad       (idx_upd_op_bad),
      .upd_bf_init_req      (upd_bf_init_req),
      .bf_upd_init_done     (bf_upd_init_done),
      .upd_bf_wr_req        (upd_bf_wr_req),
      .bf_upd_wr_done       (bf_upd_wr_done),
      .upd_prb_init_req     (upd_prb_init_req),
      .prb_upd_init_done    (prb_upd_init_done),
      .upd_prb_req_q        (upd_prb_req_q),
      .upd_prb_write_q      (upd_prb_write_q),
      .prb_upd_done         (prb_upd_done),
      .prb_upd_rerr         (prb_upd_rerr),
      .upd_state_q          (upd_state_q),
      .upd_hash_done        (upd_hash_done),
      .upd_repair_q         (upd_repair_q),
      .upd_fix_q            (upd_fix_q),
      .upd_cover_q          (upd_cover_q),
      .upd_cover_len_q      (upd_cover_len_q),
      .upd_cover_valid_q    (upd_cover_valid_q),
      .upd_code_q           (upd_code_q),
      .upd_moves_q          (upd_moves_q)
  );

  assign upd_csr_init_busy = upd_init_busy_q;
  assign upd_csr_init_done = upd_init_done_q;
  assign upd_csr_cnt_stale = upd_cnt_stale_q;

  // background jobs; they take turns with waiting commands
  jl_upd_fix #(
      .BF_WORD_AW(BF_WORD_AW)
  ) u_fix (
      .clk               (clk),
      .rst_n             (rst_n),
      .bf_upd_perr_valid (bf_upd_perr_valid),
      .upd_bf_perr_ready (upd_bf_perr_ready),
      .bf_upd_perr_bank  (bf_upd_perr_bank),
      .bf_upd_perr_word  (bf_upd_perr_word),
      .idx_upd_bad_valid (idx_upd_bad_valid),
      .upd_idx_bad_ready (upd_idx_bad_ready),
      .idx_upd_bad_family(idx_upd_bad_family),
      .idx_upd_bad_top16 (idx_upd_bad_top16),
      .job_idle          (upd_job_idle),
      .job_cmd_waiting   (upd_cmd_waiting),
      .job_cmd_accept    (upd_cmd_fire),
      .job_init          (csr_init_start),
      .job_block_cmd     (upd_job_block_cmd),
      .job_parity_start  (upd_parity_start),
      .job_parity_end    (upd_parity_end),
      .fix_start         (upd_fix_start),
      .fix_family        (upd_fix_family),
      .fix_top16         (upd_fix_top16),
      .fix_end_fail      (upd_fix_end_fail),
      .fix_beat_valid    (upd_fix_beat_valid),
      .fix_beat_index    (upd_resp_q),
      .fix_beat_data     (upd_mem_rd_rsp_data),
      .fix_mask          (upd_fix_mask)
  );

  // key hash, candidate buckets and target way
  jl_upd_loc #(
      .BF_WORD_AW  (BF_WORD_AW),
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) u_loc (
      .clk                   (clk),
      .csr_fcnt_base         (csr_fcnt_base),
      .csr_lcnt_base         (csr_lcnt_base),
      .csr_seed              (csr_seed),
      .upd_state_q           (upd_state_q),
      .upd_hash_done         (upd_hash_done),
      .upd_cover_q           (upd_cover_q),
      .upd_cover_len_q       (upd_cover_len_q),
      .upd_family_q          (upd_family_q),
      .upd_len_q             (upd_len_q),
      .upd_prefix_q          (upd_prefix_q),
      .upd_lidx_q            (upd_lidx_q),
      .upd_loc_bank_q        (upd_loc_bank_q),
      .upd_loc_bucket        (upd_loc_bucket),
      .upd_loc_way_q         (upd_loc_way_q),
      .upd_parity_start      (upd_parity_start),
      .bf_upd_perr_bank      (bf_upd_perr_bank),
      .bf_upd_perr_word      (bf_upd_perr_word),
      .prb_upd_done          (prb_upd_done),
      .prb_upd_rdata         (prb_upd_rdata),
      .prb_upd_rerr          (prb_upd_rerr),
      .upd_reloc_exec_done   (upd_reloc_exec_done),
      .upd_reloc_final_bank  (upd_reloc_final_bank),
      .upd_reloc_final_bucket(upd_reloc_final_bucket),
      .upd_reloc_final_way   (upd_reloc_final_way),
      .upd_match_a_q         (upd_match_a_q),
      .upd_match_b_q         (upd_match_b_q),
      .upd_free_a_q          (upd_free_a_q),
      .upd_free_b_q          (upd_free_b_q),
      .upd_any_err_q         (upd_any_err_q),
      .upd_bank_a_q          (upd_bank_a_q),
      .upd_bucket_a_q        (upd_bucket_a_q),
      .upd_bank_b_q          (upd_bank_b_q),
      .upd_bucket_b_q        (upd_bucket_b_q),
      .upd_target_bank_q     (upd_target_bank_q),
      .upd_target_bucket_q   (upd_target_bucket_q),
      .upd_target_way_q      (upd_target_way_q),
      .upd_marker_q          (upd_marker_q),
      .upd_cover_found_len_q (upd_cover_found_len_q),
      .upd_cover_nh_q        (upd_cover_nh_q),
      .upd_bf_bank_q         (upd_bf_bank_q),
      .upd_bf_word_q         (upd_bf_word_q),
      .upd_positions_q       (upd_positions_q),
      .upd_lcnt_base         (upd_lcnt_base),
      .upd_faddr_q           (upd_faddr_q),
      .upd_laddr_q           (upd_laddr_q)
  );

  // counter reads and writes
  jl_upd_beat u_beat (
      .clk                 (clk),
      .rst_n               (rst_n),
      .upd_state_q         (upd_state_q),
      .upd_repair_q        (upd_repair_q),
      .upd_fix_q           (upd_fix_q),
      .upd_cnt_done        (upd_cnt_done),
      .upd_mem_err_q       (upd_mem_err_q),
      .upd_insert          (upd_insert),
      .upd_family_q        (upd_family_q),
      .upd_top16           (upd_prefix_q[JL_PFX_W-1-:JL_TOP_W]),
      .upd_positions_q     (upd_positions_q),
      .upd_lcnt_base       (upd_lcnt_base),
      .upd_faddr_q         (upd_faddr_q),
      .upd_laddr_q         (upd_laddr_q),
      .upd_mem_rd_valid    (upd_mem_rd_valid),
      .upd_mem_rd_ready    (upd_mem_rd_ready),
      .upd_mem_rd_addr     (upd_mem_rd_addr),
      .upd_mem_rd_rsp_valid(upd_mem_rd_rsp_valid),
      .upd_mem_rd_rsp_data (upd_mem_rd_rsp_data),
      .upd_mem_rd_rsp_error(upd_mem_rd_rsp_error),
      .upd_mem_wr_valid    (upd_mem_wr_valid),
      .upd_mem_wr_ready    (upd_mem_wr_ready),
      .upd_mem_wr_addr     (upd_mem_wr_addr),
      .upd_mem_wr_data     (upd_mem_wr_data),
      .upd_mem_wr_strb     (upd_mem_wr_strb),
      .upd_mem_wr_rsp_valid(upd_mem_wr_rsp_valid),
      .upd_mem_wr_rsp_error(upd_mem_wr_rsp_error),
      .upd_fix_beat_valid  (upd_fix_beat_valid),
      .upd_resp_q          (upd_resp_q),
      .upd_word_s3         (upd_word_s3),
      .upd_sat_s3          (upd_sat_s3),
      .upd_sat_valid       (upd_sat_valid),
      .upd_length_zero_s3  (upd_length_zero_s3)
  );

  jl_upd_mem #(
      .BF_WORD_AW(BF_WORD_AW)
  ) u_cnt_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .mem_rd_valid    (upd_mem_rd_valid),
      .mem_rd_ready    (upd_mem_rd_ready),
      .mem_rd_addr     (upd_mem_rd_addr),
      .mem_rd_rsp_valid(upd_mem_rd_rsp_valid),
      .mem_rd_rsp_data (upd_mem_rd_rsp_data),
      .mem_rd_rsp_error(upd_mem_rd_rsp_error),
      .mem_wr_valid    (upd_mem_wr_valid),
      .mem_wr_ready    (upd_mem_wr_ready),
      .mem_wr_addr     (upd_mem_wr_addr),
      .mem_wr_data     (upd_mem_wr_data),
      .mem_wr_strb     (upd_mem_wr_strb),
      .mem_wr_rsp_valid(upd_mem_wr_rsp_valid),
      .mem_wr_rsp_error(upd_mem_wr_rsp_error),
      .mem_zero_req    (upd_zero_req_q),
      .mem_zero_done   (upd_zero_done),
      .mem_fcnt_base   (csr_fcnt_base),
      .mem_lcnt_base   (csr_lcnt_base),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .mem_err_valid   (upd_mem_err_valid),
      .mem_err_rec     (upd_err_rec)
  );

  assign upd_err_valid = upd_mem_err_valid;

  // relocation
  jl_upd_reloc #(
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) u_reloc (
      .clk                (clk),
      .rst_n              (rst_n),
      .reloc_start        (upd_reloc_start_q),
      .reloc_root_a_bank  (upd_bank_a_q),
      .reloc_root_a_bucket(upd_bucket_a_q),
      .reloc_root_b_bank  (upd_bank_b_q),
      .reloc_root_b_bucket(upd_bucket_b_q),
      .reloc_limit        (upd_kick_limit),
      .reloc_seed         (csr_seed),
      .reloc_search_done  (upd_reloc_search_done),
      .reloc_found        (upd_reloc_found),
      .reloc_moves        (upd_reloc_moves),
      .reloc_exec         (upd_reloc_exec_q),
      .reloc_exec_done    (upd_reloc_exec_done),
      .reloc_final_bank   (upd_reloc_final_bank),
      .reloc_final_bucket (upd_reloc_final_bucket),
      .reloc_final_way    (upd_reloc_final_way),
      .reloc_prb_req      (upd_reloc_prb_req),
      .reloc_prb_write    (upd_reloc_prb_write),
      .reloc_prb_bank     (upd_reloc_prb_bank),
      .reloc_prb_bucket   (upd_reloc_prb_bucket),
      .reloc_prb_way      (upd_reloc_prb_way),
      .reloc_prb_wdata    (upd_reloc_prb_wdata),
      .prb_upd_done       (prb_upd_done),
      .prb_upd_rdata      (prb_upd_rdata),
      .prb_upd_rerr       (prb_upd_rerr)
  );

  // request fields of the bucket, filter and index ports
  jl_upd_port #(
      .BF_WORD_AW  (BF_WORD_AW),
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) u_port (
      .clk                   (clk),
      .upd_state_q           (upd_state_q),
      .upd_prb_req_q         (upd_prb_req_q),
      .upd_prb_write_q       (upd_prb_write_q),
      .upd_bf_wr_req         (upd_bf_wr_req),
      .upd_idx_op_req        (upd_idx_op_req),
      .upd_cover_valid_q     (upd_cover_valid_q),
      .upd_insert            (upd_insert),
      .upd_delete            (upd_delete),
      .upd_modify            (upd_modify),
      .upd_family_q          (upd_family_q),
      .upd_short_len         (upd_len_q[JL_SLEN_W-1:0]),
      .upd_nh_q              (upd_nh_q),
      .upd_top16             (upd_prefix_q[JL_PFX_W-1-:JL_TOP_W]),
      .upd_lidx_q            (upd_lidx_q),
      .upd_walk_count_q      (upd_walk_count_q),
      .upd_loc_bank_q        (upd_loc_bank_q),
      .upd_loc_bucket        (upd_loc_bucket),
      .upd_bank_a_q          (upd_bank_a_q),
      .upd_bucket_a_q        (upd_bucket_a_q),
      .upd_bank_b_q          (upd_bank_b_q),
      .upd_bucket_b_q        (upd_bucket_b_q),
      .upd_target_bank_q     (upd_target_bank_q),
      .upd_target_bucket_q   (upd_target_bucket_q),
      .upd_target_way_q      (upd_target_way_q),
      .upd_marker_q          (upd_marker_q),
      .upd_cover_found_len_q (upd_cover_found_len_q),
      .upd_cover_nh_q        (upd_cover_nh_q),
      .upd_bf_bank_q         (upd_bf_bank_q),
      .upd_bf_word_q         (upd_bf_word_q),
      .upd_word_s3           (upd_word_s3),
      .upd_fix_mask          (upd_fix_mask),
      .upd_reloc_prb_req     (upd_reloc_prb_req),
      .upd_reloc_prb_write   (upd_reloc_prb_write),
      .upd_reloc_prb_bank    (upd_reloc_prb_bank),
      .upd_reloc_prb_bucket  (upd_reloc_prb_bucket),
      .upd_reloc_prb_way     (upd_reloc_prb_way),
      .upd_reloc_prb_wdata   (upd_reloc_prb_wdata),
      .upd_prb_req           (upd_prb_req),
      .upd_prb_write         (upd_prb_write),
      .upd_prb_bank          (upd_prb_bank),
      .upd_prb_bucket        (upd_prb_bucket),
      .upd_prb_way           (upd_prb_way),
      .upd_prb_wdata         (upd_prb_wdata),
      .upd_bf_wr_bank        (upd_bf_wr_bank),
      .upd_bf_wr_word        (upd_bf_wr_word),
      .upd_bf_wr_data        (upd_bf_wr_data),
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
      .upd_idx_op_mask       (upd_idx_op_mask)
  );

endmodule

// Update engine. Commands run one at a time: the engine settles the outcome
// from its bucket reads, relocation search and counter reads, writes the
// counter memory, waits for the fence, and then performs the command's
// on-chip writes in order, each acknowledged before the next. Between
// commands it rewrites filter words reported with bad parity, rebuilds index
// entries reported uncorrectable, and it runs table initialisation.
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
    output reg         upd_idx_op_req,
    output reg  [ 2:0] upd_idx_op_code,
    output reg         upd_idx_op_family,
    output reg  [15:0] upd_idx_op_top16,
    output reg  [16:0] upd_idx_op_count,
    output reg  [ 4:0] upd_idx_op_len,
    output reg  [19:0] upd_idx_op_nh,
    output reg         upd_idx_op_cover_valid,
    output reg  [ 4:0] upd_idx_op_cover_len,
    output reg  [19:0] upd_idx_op_cover_nh,
    output reg  [ 5:0] upd_idx_op_mask_idx,
    output reg  [47:0] upd_idx_op_mask,
    input  wire        idx_upd_op_done,
    input  wire        idx_upd_op_bad,

    // index entries to rebuild
    input  wire        idx_upd_bad_valid,
    output wire        upd_idx_bad_ready,
    input  wire        idx_upd_bad_family,
    input  wire [15:0] idx_upd_bad_top16,

    // filter port
    output reg                   upd_bf_init_req,
    input  wire                  bf_upd_init_done,
    output reg                   upd_bf_wr_req,
    output reg  [           4:0] upd_bf_wr_bank,
    output reg  [BF_WORD_AW-1:0] upd_bf_wr_word,
    output reg  [          63:0] upd_bf_wr_data,
    input  wire                  bf_upd_wr_done,
    input  wire                  bf_upd_perr_valid,
    output wire                  upd_bf_perr_ready,
    input  wire [           4:0] bf_upd_perr_bank,
    input  wire [BF_WORD_AW-1:0] bf_upd_perr_word,

    // bucket port
    output reg                     upd_prb_init_req,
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
    output reg         upd_stat_cmd,
    output reg  [ 3:0] upd_stat_opcode,
    output reg  [ 3:0] upd_stat_code,
    output reg  [ 5:0] upd_stat_moves,
    output reg  [ 2:0] upd_stat_sat,
    output reg         upd_stat_rebuild
);

  // verilator lint_off UNUSEDPARAM
  // the shared include carries every unit's constants
  `include "jl_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FENCE_SETTLE = 3;
  localparam HASH_WAIT = 3;
  localparam CNT_WAIT = 4;
  localparam WAIT_W = 3;
  localparam BEAT_LSB = 5;
  localparam [6:0] LEN_V4_MAX = 7'd32;
  localparam [6:0] LEN_V6_MAX = 7'd64;
  localparam [6:0] LEN_SHORT_MAX = JL_SHORT_MAX;
  localparam [6:0] LEN_LONG_MIN = JL_SHORT_MAX + 1;
  localparam [JL_HT_BUCKET_AW_MAX-1:0] BUCKET_KEEP = (1 << HT_BUCKET_AW) - 1;

  // sequencer states
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_DECODE = 5'd1;
  localparam [4:0] ST_HASH = 5'd2;
  localparam [4:0] ST_READ_A = 5'd3;
  localparam [4:0] ST_READ_B = 5'd4;
  localparam [4:0] ST_MATCH = 5'd5;
  localparam [4:0] ST_DECIDE = 5'd6;
  localparam [4:0] ST_CLEAR_READ = 5'd7;
  localparam [4:0] ST_RELOC_SEARCH = 5'd8;
  localparam [4:0] ST_CNT_READ = 5'd9;
  localparam [4:0] ST_CNT_CALC = 5'd10;
  localparam [4:0] ST_CNT_WRITE = 5'd11;
  localparam [4:0] ST_FENCE = 5'd12;
  localparam [4:0] ST_FILTER = 5'd13;
  localparam [4:0] ST_MASK = 5'd14;
  localparam [4:0] ST_RELOC_EXEC = 5'd15;
  localparam [4:0] ST_ENTRY = 5'd16;
  localparam [4:0] ST_WALK = 5'd17;
  localparam [4:0] ST_SNAP = 5'd18;
  localparam [4:0] ST_STATUS = 5'd19;
  localparam [4:0] ST_REPAIR = 5'd20;
  localparam [4:0] ST_INIT_DRAIN = 5'd21;
  localparam [4:0] ST_INIT_RUN = 5'd22;
  localparam [4:0] ST_FIX_CHECK = 5'd23;
  localparam [4:0] ST_FIX_WRITE = 5'd24;

  // init parts
  localparam INIT_IDX = 0;
  localparam INIT_BF = 1;
  localparam INIT_PRB = 2;
  localparam INIT_CNT = 3;

  reg  [                    4:0] upd_state_q;
  reg  [             WAIT_W-1:0] upd_wait_q;

  // command
  reg  [        JL_CMD_OP_W-1:0] upd_op_q;
  reg                            upd_family_q;
  reg  [           JL_LEN_W-1:0] upd_len_q;
  reg  [          JL_CTAG_W-1:0] upd_tag_q;
  reg  [            JL_NH_W-1:0] upd_nh_q;
  reg  [           JL_PFX_W-1:0] upd_prefix_q;
  reg  [       JL_HT_BANK_W-1:0] upd_loc_bank_q;
  reg  [JL_HT_BUCKET_AW_MAX-1:0] upd_loc_bucket_q;
  reg  [        JL_HT_WAY_W-1:0] upd_loc_way_q;
  reg                            upd_long_q;
  reg  [          JL_LIDX_W-1:0] upd_lidx_q;
  reg  [             JL_TOP_W:0] upd_walk_count_q;
  reg                            upd_repair_q;
  reg                            upd_fix_q;
  wire                           upd_insert = (upd_op_q == JL_OP_INSERT);
  wire                           upd_delete = (upd_op_q == JL_OP_DELETE);
  wire                           upd_modify = (upd_op_q == JL_OP_MODIFY);
  wire                           upd_clear = (upd_op_q == JL_OP_CLEAR);

  // hash and locations
  reg                            upd_cover_q;
  reg  [           JL_LEN_W-1:0] upd_cover_len_q;
  reg  [           JL_LEN_W-1:0] upd_key_len;
  wire [       JL_HE_MARK_W-1:0] upd_key_marker_s2;
  // verilator lint_off UNUSEDSIGNAL
  // bucket and word fields are wider than a reduced table uses
  wire [          JL_HASH_W-1:0] upd_key_hash_s3;
  // verilator lint_on UNUSEDSIGNAL
  reg  [       JL_HT_BANK_W-1:0] upd_offset;
  reg  [       JL_HE_MARK_W-1:0] upd_marker_q;
  reg  [       JL_HE_MARK_W-1:0] upd_cmp_marker_q;
  reg  [       JL_HT_BANK_W-1:0] upd_bank_a_q;
  reg  [       HT_BUCKET_AW-1:0] upd_bucket_a_q;
  reg  [       JL_HT_BANK_W-1:0] upd_bank_b_q;
  reg  [       HT_BUCKET_AW-1:0] upd_bucket_b_q;
  reg  [       JL_BF_BANK_W-1:0] upd_bf_bank_q;
  reg  [         BF_WORD_AW-1:0] upd_bf_word_q;
  reg  [JL_BF_K*JL_BF_BIT_W-1:0] upd_positions_q;
  reg  [          JL_AXI_AW-1:0] upd_fcnt_base_q;
  reg  [          JL_AXI_AW-1:0] upd_lcnt_base_q;
  reg  [          JL_AXI_AW-1:0] upd_faddr_q;
  reg  [          JL_AXI_AW-1:0] upd_laddr_q;

  // buckets and match
  wire [         JL_HT_WAYS-1:0] upd_match_a_q;
  wire [         JL_HT_WAYS-1:0] upd_match_b_q;
  wire [         JL_HT_WAYS-1:0] upd_free_a_q;
  wire [         JL_HT_WAYS-1:0] upd_free_b_q;
  wire                           upd_any_err_q;
  wire [        JL_HT_WAY_W-1:0] upd_match_way;
  wire [        JL_HT_WAY_W-1:0] upd_free_way;
  wire [            JL_NH_W-1:0] upd_match_nh;
  reg  [       JL_HT_BANK_W-1:0] upd_target_bank_q;
  reg  [       HT_BUCKET_AW-1:0] upd_target_bucket_q;
  reg  [        JL_HT_WAY_W-1:0] upd_target_way_q;
  reg                            upd_cover_valid_q;
  reg  [          JL_SLEN_W-1:0] upd_cover_found_len_q;
  reg  [            JL_NH_W-1:0] upd_cover_nh_q;
  reg                            upd_reloc_q;

  // status
  reg  [      JL_STS_CODE_W-1:0] upd_code_q;
  reg  [     JL_STS_MOVES_W-1:0] upd_moves_q;
  reg                            upd_sts_valid_q;
  reg  [           JL_STS_W-1:0] upd_sts_data_q;

  // counters
  reg  [                    2:0] upd_issue_q;
  reg  [                    2:0] upd_resp_q;
  reg                            upd_mem_err_q;
  reg  [          JL_AXI_DW-1:0] upd_filter_beat_q;
  reg  [          JL_AXI_DW-1:0] upd_length_beat_q;
  wire [          JL_AXI_DW-1:0] upd_filter_new_s3;
  wire [       JL_BF_WORD_W-1:0] upd_word_s3;
  wire [                    2:0] upd_sat_s3;
  wire [          JL_AXI_DW-1:0] upd_length_new_s3;
  wire                           upd_length_zero_s3;
  wire [                    2:0] upd_cnt_need;
  wire                           upd_mem_rd_valid;
  wire                           upd_mem_rd_ready;
  wire                           upd_mem_rd_rsp_valid;
  wire [          JL_AXI_DW-1:0] upd_mem_rd_rsp_data;
  wire                           upd_mem_rd_rsp_error;
  wire                           upd_mem_wr_valid;
  wire                           upd_mem_wr_ready;
  wire [                   31:0] upd_mem_wr_strb;
  wire                           upd_mem_wr_rsp_valid;
  wire                           upd_mem_wr_rsp_error;
  reg                            upd_zero_req_q;
  wire                           upd_zero_done;
  wire                           upd_mem_err_valid;

  // fence, init and ports
  reg  [           JL_SLOTS-1:0] upd_snap_q;
  reg  [                    1:0] upd_settle_q;
  wire                           upd_fence_clear;
  reg                            upd_init_busy_q;
  reg                            upd_init_done_q;
  reg                            upd_cnt_stale_q;
  reg  [                    3:0] upd_init_left_q;
  reg                            upd_prb_req_q;
  reg                            upd_prb_write_q;
  reg  [       JL_HT_BANK_W-1:0] upd_prb_bank_q;
  reg  [       HT_BUCKET_AW-1:0] upd_prb_bucket_q;
  reg  [        JL_HT_WAY_W-1:0] upd_prb_way_q;
  reg  [       JL_HT_DATA_W-1:0] upd_prb_wdata_q;
  reg                            upd_reloc_start_q;
  reg                            upd_reloc_exec_q;
  wire                           upd_reloc_owner;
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
  wire [                    1:0] upd_kick_limit;
  wire                           upd_cmd_fire;
  wire                           upd_sts_fire;
  reg                            upd_bad;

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
  wire [           JL_NLONG-1:0] upd_fix_mask;
  reg  [          JL_AXI_AW-1:8] upd_fix_laddr_q;
  wire [          JL_AXI_AW-1:0] upd_fix_rd_addr;

  assign upd_cmd_fire = s_cmd_tvalid && s_cmd_tready;
  assign upd_sts_fire = upd_sts_valid_q && m_sts_tready;
  assign upd_kick_limit = (csr_kick_limit > JL_KICK_LIMIT_MAX) ? JL_KICK_LIMIT_MAX[1:0] : csr_kick_limit[1:0];
  assign upd_fence_clear = (upd_snap_q == {JL_SLOTS{1'b0}}) && (upd_settle_q == 2'd0);

  // intake; background jobs take turns with waiting commands
  assign upd_job_idle = (upd_state_q == ST_IDLE) && upd_init_done_q && !upd_init_busy_q;
  assign s_cmd_tready = upd_job_idle && csr_upd_enable && !upd_sts_valid_q && !upd_job_block_cmd;
  assign upd_parity_end = upd_repair_q && (upd_state_q == ST_FILTER) && upd_bf_wr_req && bf_upd_wr_done;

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
      .job_cmd_waiting   (s_cmd_tvalid && csr_upd_enable && !upd_sts_valid_q),
      .job_cmd_accept    (upd_cmd_fire),
      .job_init          (csr_init_start),
      .job_block_cmd     (upd_job_block_cmd),
      .job_parity_start  (upd_parity_start),
      .job_parity_end    (upd_parity_end),
      .fix_start         (upd_fix_start),
      .fix_family        (upd_fix_family),
      .fix_top16         (upd_fix_top16),
      .fix_end_fail      (upd_fix_end_fail),
      .fix_beat_valid    (upd_fix_q && (upd_state_q == ST_CNT_READ) && upd_mem_rd_rsp_valid),
      .fix_beat_index    (upd_resp_q),
      .fix_beat_data     (upd_mem_rd_rsp_data),
      .fix_mask          (upd_fix_mask)
  );

  assign upd_fix_end_ok = upd_fix_q && (upd_state_q == ST_FIX_WRITE) && upd_idx_op_req &&
      idx_upd_op_done;
  assign upd_fix_end_fail = upd_fix_q &&
      (((upd_state_q == ST_CNT_READ) && (upd_resp_q == upd_cnt_need) && upd_mem_err_q) ||
       ((upd_state_q == ST_DECIDE) && upd_cover_q && (upd_match_a_q == 4'd0) &&
        (upd_match_b_q == 4'd0) && upd_any_err_q));

  // malformed command
  always @(*) begin
    upd_bad = 1'b0;
    if (upd_op_q == JL_OP_CLEAR) begin
      upd_bad = (upd_loc_bucket_q & ~BUCKET_KEEP) != {JL_HT_BUCKET_AW_MAX{1'b0}};
    end else if (upd_op_q == JL_OP_INSERT || upd_op_q == JL_OP_DELETE || upd_op_q == JL_OP_MODIFY) begin
      upd_bad = (upd_len_q > (upd_family_q ? LEN_V6_MAX : LEN_V4_MAX)) ||
          ((upd_prefix_q & ({JL_PFX_W{1'b1}} >> upd_len_q)) != {JL_PFX_W{1'b0}});
    end else begin
      upd_bad = 1'b1;
    end
  end

  // key source: the route itself, or a shorter length while looking for the cover
  always @(*) begin
    upd_key_len = upd_cover_q ? upd_cover_len_q : upd_len_q;
  end

  jl_upd_key u_key (
      .clk          (clk),
      .key_len      (upd_key_len),
      .key_family   (upd_family_q),
      .key_prefix   (upd_prefix_q),
      .key_seed     (csr_seed),
      .key_marker_s2(upd_key_marker_s2),
      .key_hash_s3  (upd_key_hash_s3)
  );

  always @(*) begin
    upd_offset = upd_key_hash_s3[JL_H_HT_OFFSET_LSB+:JL_HT_BANK_W];
    if (upd_offset == {JL_HT_BANK_W{1'b0}}) begin
      upd_offset = {{(JL_HT_BANK_W - 1) {1'b0}}, 1'b1};
    end
  end

  // candidate buckets
  jl_upd_match u_match (
      .clk            (clk),
      .match_load_a   (prb_upd_done && upd_state_q == ST_READ_A),
      .match_load_b   (prb_upd_done && upd_state_q == ST_READ_B),
      .match_compare  (upd_state_q == ST_MATCH),
      .prb_upd_rdata  (prb_upd_rdata),
      .prb_upd_rerr   (prb_upd_rerr),
      .match_family   (upd_family_q),
      .match_marker   (upd_cmp_marker_q),
      .match_hit_a_q  (upd_match_a_q),
      .match_hit_b_q  (upd_match_b_q),
      .match_free_a_q (upd_free_a_q),
      .match_free_b_q (upd_free_b_q),
      .match_any_err_q(upd_any_err_q),
      .match_hit_way  (upd_match_way),
      .match_free_way (upd_free_way),
      .match_hit_nh   (upd_match_nh)
  );

  // counter arithmetic
  jl_upd_cnt u_cnt (
      .clk               (clk),
      .cnt_touch         (!upd_repair_q),
      .cnt_increment     (upd_insert),
      .cnt_positions     (upd_positions_q),
      .cnt_filter_beat   (upd_filter_beat_q),
      .cnt_length_beat   (upd_length_beat_q),
      .cnt_length_sel    (upd_laddr_q[BEAT_LSB-1:2]),
      .cnt_filter_new_s3 (upd_filter_new_s3),
      .cnt_word_s3       (upd_word_s3),
      .cnt_sat_s3        (upd_sat_s3),
      .cnt_length_new_s3 (upd_length_new_s3),
      .cnt_length_zero_s3(upd_length_zero_s3)
  );

  // counter memory requests: the filter beat first, then the length count;
  // a repair reads the length-count beats of its /16 instead
  assign upd_cnt_need = upd_fix_q ? (upd_family_q ? 3'd6 : 3'd2) : (upd_repair_q ? 3'd1 : 3'd2);
  assign upd_mem_rd_valid = (upd_state_q == ST_CNT_READ) && (upd_issue_q != upd_cnt_need);
  assign upd_mem_wr_valid = (upd_state_q == ST_CNT_WRITE) && (upd_issue_q != upd_cnt_need);
  assign upd_mem_wr_strb  = (upd_issue_q == 3'd0) ? {32{1'b1}} : (32'hF << upd_laddr_q[BEAT_LSB-1:0]);
  assign upd_fix_rd_addr = {upd_fix_laddr_q, upd_issue_q, {BEAT_LSB{1'b0}}};

  jl_upd_mem #(
      .BF_WORD_AW(BF_WORD_AW)
  ) u_cnt_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .mem_rd_valid    (upd_mem_rd_valid),
      .mem_rd_ready    (upd_mem_rd_ready),
      .mem_rd_addr     (upd_fix_q ? upd_fix_rd_addr : ((upd_issue_q == 3'd0) ? upd_faddr_q : upd_laddr_q)),
      .mem_rd_rsp_valid(upd_mem_rd_rsp_valid),
      .mem_rd_rsp_data (upd_mem_rd_rsp_data),
      .mem_rd_rsp_error(upd_mem_rd_rsp_error),
      .mem_wr_valid    (upd_mem_wr_valid),
      .mem_wr_ready    (upd_mem_wr_ready),
      .mem_wr_addr     ((upd_issue_q == 3'd0) ? upd_faddr_q : upd_laddr_q),
      .mem_wr_data     ((upd_issue_q == 3'd0) ? upd_filter_new_s3 : upd_length_new_s3),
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

  // the relocation unit owns the bucket port while it runs
  assign upd_reloc_owner = (upd_state_q == ST_RELOC_SEARCH) || (upd_state_q == ST_RELOC_EXEC);
  assign upd_prb_req     = upd_reloc_owner ? upd_reloc_prb_req : upd_prb_req_q;
  assign upd_prb_write   = upd_reloc_owner ? upd_reloc_prb_write : upd_prb_write_q;
  assign upd_prb_bank    = upd_reloc_owner ? upd_reloc_prb_bank : upd_prb_bank_q;
  assign upd_prb_bucket  = upd_reloc_owner ? upd_reloc_prb_bucket : upd_prb_bucket_q;
  assign upd_prb_way     = upd_reloc_owner ? upd_reloc_prb_way : upd_prb_way_q;
  assign upd_prb_wdata   = upd_reloc_owner ? upd_reloc_prb_wdata : upd_prb_wdata_q;

  // fence: the pending vector trails acceptance by two cycles, so the
  // snapshot is retaken for a few cycles after the last write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_snap_q   <= {JL_SLOTS{1'b0}};
      upd_settle_q <= 2'd0;
    end else if (upd_state_q == ST_SNAP) begin
      upd_snap_q   <= rob_upd_pending;
      upd_settle_q <= FENCE_SETTLE[1:0];
    end else if (upd_settle_q != 2'd0) begin
      upd_snap_q   <= rob_upd_pending;
      upd_settle_q <= upd_settle_q - 1'b1;
    end else begin
      upd_snap_q <= upd_snap_q & rob_upd_pending;
    end
  end

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_state_q       <= ST_IDLE;
      upd_wait_q        <= {WAIT_W{1'b0}};
      upd_op_q          <= {JL_CMD_OP_W{1'b0}};
      upd_repair_q      <= 1'b0;
      upd_fix_q         <= 1'b0;
      upd_cover_q       <= 1'b0;
      upd_cover_len_q   <= {JL_LEN_W{1'b0}};
      upd_reloc_q       <= 1'b0;
      upd_code_q        <= JL_ST_OK;
      upd_moves_q       <= {JL_STS_MOVES_W{1'b0}};
      upd_sts_valid_q   <= 1'b0;
      upd_issue_q       <= 3'd0;
      upd_resp_q        <= 3'd0;
      upd_mem_err_q     <= 1'b0;
      upd_zero_req_q    <= 1'b0;
      upd_init_busy_q   <= 1'b0;
      upd_init_done_q   <= 1'b0;
      upd_cnt_stale_q   <= 1'b0;
      upd_init_left_q   <= 4'd0;
      upd_prb_req_q     <= 1'b0;
      upd_prb_write_q   <= 1'b0;
      upd_reloc_start_q <= 1'b0;
      upd_reloc_exec_q  <= 1'b0;
      upd_idx_op_req    <= 1'b0;
      upd_bf_wr_req     <= 1'b0;
      upd_bf_init_req   <= 1'b0;
      upd_prb_init_req  <= 1'b0;
      upd_cover_valid_q <= 1'b0;
      upd_stat_cmd      <= 1'b0;
      upd_stat_opcode   <= 4'd0;
      upd_stat_code     <= 4'd0;
      upd_stat_moves    <= 6'd0;
      upd_stat_sat      <= 3'd0;
      upd_stat_rebuild  <= 1'b0;
    end else begin
      upd_reloc_start_q <= 1'b0;
      upd_reloc_exec_q  <= 1'b0;
      upd_stat_sat      <= 3'd0;
      upd_stat_rebuild  <= upd_fix_end_ok;

      // statistics follow the status
      upd_stat_cmd      <= upd_sts_fire;
      upd_stat_opcode   <= upd_sts_data_q[JL_STS_OP_LSB+:JL_CMD_OP_W];
      upd_stat_code     <= upd_sts_data_q[JL_STS_CODE_LSB+:JL_STS_CODE_W];
      upd_stat_moves    <= upd_sts_data_q[JL_STS_MOVES_LSB+:JL_STS_MOVES_W];
      if (upd_sts_fire) begin
        upd_sts_valid_q <= 1'b0;
      end

      if (csr_init_start) begin
        upd_init_busy_q <= 1'b1;
      end
      if (upd_mem_err_valid) begin
        upd_cnt_stale_q <= 1'b1;
      end

      case (upd_state_q)
        ST_IDLE: begin
          upd_cover_q  <= 1'b0;
          upd_repair_q <= 1'b0;
          upd_fix_q    <= 1'b0;
          upd_wait_q   <= {WAIT_W{1'b0}};
          if (upd_init_busy_q) begin
            upd_state_q <= ST_INIT_DRAIN;
          end else if (upd_cmd_fire) begin
            upd_op_q    <= s_cmd_tdata[JL_CMD_OP_LSB+:JL_CMD_OP_W];
            upd_reloc_q <= 1'b0;
            upd_code_q  <= JL_ST_OK;
            upd_moves_q <= {JL_STS_MOVES_W{1'b0}};
            upd_state_q <= ST_DECODE;
          end else if (upd_parity_start) begin
            upd_repair_q <= 1'b1;
            upd_state_q  <= ST_REPAIR;
          end else if (upd_fix_start) begin
            upd_fix_q   <= 1'b1;
            upd_state_q <= ST_FIX_CHECK;
          end
        end

        // a clean entry means the report is stale
        ST_FIX_CHECK: begin
          if (!upd_idx_op_req) begin
            upd_idx_op_req <= 1'b1;
          end else if (idx_upd_op_done) begin
            upd_idx_op_req <= 1'b0;
            upd_state_q    <= idx_upd_op_bad ? ST_CNT_READ : ST_IDLE;
          end
        end

        ST_FIX_WRITE: begin
          if (!upd_idx_op_req) begin
            upd_idx_op_req <= 1'b1;
          end else if (idx_upd_op_done) begin
            upd_idx_op_req <= 1'b0;
            upd_state_q    <= ST_SNAP;
          end
        end

        ST_DECODE: begin
          if (upd_bad) begin
            upd_code_q  <= JL_ST_BAD_CMD;
            upd_state_q <= ST_STATUS;
          end else if (upd_clear) begin
            upd_state_q <= ST_CLEAR_READ;
          end else begin
            upd_state_q <= ST_HASH;
          end
        end

        ST_HASH: begin
          upd_wait_q <= upd_wait_q + 1'b1;
          if (upd_wait_q == HASH_WAIT[WAIT_W-1:0]) begin
            upd_wait_q  <= {WAIT_W{1'b0}};
            upd_state_q <= ST_READ_A;
          end
        end

        ST_READ_A: begin
          if (!upd_prb_req_q) begin
            upd_prb_req_q   <= 1'b1;
            upd_prb_write_q <= 1'b0;
          end else if (prb_upd_done) begin
            upd_prb_req_q <= 1'b0;
            upd_state_q   <= ST_READ_B;
          end
        end

        ST_READ_B: begin
          if (!upd_prb_req_q) begin
            upd_prb_req_q   <= 1'b1;
            upd_prb_write_q <= 1'b0;
          end else if (prb_upd_done) begin
            upd_prb_req_q <= 1'b0;
            upd_state_q   <= ST_MATCH;
          end
        end

        ST_MATCH: begin
          upd_state_q <= ST_DECIDE;
        end

        ST_DECIDE: begin
          if (upd_cover_q) begin
            // covering route search for a short delete
            if (upd_match_a_q != 4'd0 || upd_match_b_q != 4'd0) begin
              upd_cover_valid_q <= 1'b1;
              upd_state_q       <= ST_FENCE;
            end else if (upd_any_err_q) begin
              upd_code_q  <= JL_ST_ECC_ERROR;
              upd_state_q <= upd_fix_q ? ST_IDLE : ST_STATUS;
            end else if (upd_cover_len_q == {JL_LEN_W{1'b0}}) begin
              upd_cover_valid_q <= 1'b0;
              upd_state_q       <= ST_FENCE;
            end else begin
              upd_cover_len_q <= upd_cover_len_q - 1'b1;
              upd_state_q     <= ST_HASH;
            end
          end else if (upd_insert) begin
            if (upd_match_a_q != 4'd0 || upd_match_b_q != 4'd0) begin
              upd_code_q  <= JL_ST_EXISTS;
              upd_state_q <= ST_STATUS;
            end else if (upd_any_err_q) begin
              upd_code_q  <= JL_ST_ECC_ERROR;
              upd_state_q <= ST_STATUS;
            end else if (upd_free_a_q != 4'd0 || upd_free_b_q != 4'd0) begin
              upd_state_q <= upd_long_q ? ST_CNT_READ : ST_FENCE;
            end else if (upd_kick_limit == 2'd0) begin
              upd_code_q  <= JL_ST_TABLE_FULL;
              upd_state_q <= ST_STATUS;
            end else begin
              upd_reloc_q       <= 1'b1;
              upd_reloc_start_q <= 1'b1;
              upd_state_q       <= ST_RELOC_SEARCH;
            end
          end else begin
            // delete and modify
            if (upd_match_a_q == 4'd0 && upd_match_b_q == 4'd0) begin
              upd_code_q  <= upd_any_err_q ? JL_ST_ECC_ERROR : JL_ST_NOT_FOUND;
              upd_state_q <= ST_STATUS;
            end else if (upd_modify) begin
              upd_state_q <= ST_FENCE;
            end else if (upd_long_q) begin
              upd_state_q <= ST_CNT_READ;
            end else if (upd_len_q == {JL_LEN_W{1'b0}}) begin
              upd_cover_valid_q <= 1'b0;
              upd_state_q       <= ST_FENCE;
            end else begin
              upd_cover_q     <= 1'b1;
              upd_cover_len_q <= upd_len_q - 1'b1;
              upd_state_q     <= ST_HASH;
            end
          end
        end

        ST_CLEAR_READ: begin
          if (!upd_prb_req_q) begin
            upd_prb_req_q   <= 1'b1;
            upd_prb_write_q <= 1'b0;
          end else if (prb_upd_done) begin
            upd_prb_req_q <= 1'b0;
            if (prb_upd_rerr[upd_loc_way_q]) begin
              upd_state_q <= ST_FENCE;
            end else begin
              upd_code_q  <= JL_ST_NOT_FOUND;
              upd_state_q <= ST_STATUS;
            end
          end
        end

        ST_RELOC_SEARCH: begin
          if (upd_reloc_search_done) begin
            if (!upd_reloc_found) begin
              upd_code_q  <= JL_ST_TABLE_FULL;
              upd_state_q <= ST_STATUS;
            end else begin
              upd_moves_q <= {{(JL_STS_MOVES_W - 2) {1'b0}}, upd_reloc_moves};
              upd_state_q <= upd_long_q ? ST_CNT_READ : ST_FENCE;
            end
          end
        end

        ST_REPAIR: begin
          upd_state_q <= ST_CNT_READ;
        end

        ST_CNT_READ: begin
          if (upd_mem_rd_valid && upd_mem_rd_ready) begin
            upd_issue_q <= upd_issue_q + 1'b1;
          end
          if (upd_mem_rd_rsp_valid) begin
            upd_resp_q <= upd_resp_q + 1'b1;
            if (upd_mem_rd_rsp_error) begin
              upd_mem_err_q <= 1'b1;
            end
          end
          if (upd_resp_q == upd_cnt_need) begin
            upd_issue_q   <= 3'd0;
            upd_resp_q    <= 3'd0;
            upd_mem_err_q <= 1'b0;
            if (upd_mem_err_q) begin
              upd_code_q  <= JL_ST_MEM_ERROR;
              upd_state_q <= (upd_repair_q || upd_fix_q) ? ST_IDLE : ST_STATUS;
            end else if (upd_fix_q) begin
              // the short part comes from the longest covering route, /16 down to /0
              upd_cover_q     <= 1'b1;
              upd_cover_len_q <= LEN_SHORT_MAX;
              upd_state_q     <= ST_HASH;
            end else begin
              upd_state_q <= ST_CNT_CALC;
            end
          end
        end

        ST_CNT_CALC: begin
          upd_wait_q <= upd_wait_q + 1'b1;
          if (upd_wait_q == CNT_WAIT[WAIT_W-1:0]) begin
            upd_wait_q  <= {WAIT_W{1'b0}};
            upd_state_q <= upd_insert && !upd_repair_q ? ST_CNT_WRITE : ST_FENCE;
          end
        end

        ST_CNT_WRITE: begin
          if (upd_mem_wr_valid && upd_mem_wr_ready) begin
            upd_issue_q <= upd_issue_q + 1'b1;
            if (upd_issue_q == 3'd0 && upd_insert) begin
              upd_stat_sat <= upd_sat_s3;
            end
          end
          if (upd_mem_wr_rsp_valid) begin
            upd_resp_q <= upd_resp_q + 1'b1;
            if (upd_mem_wr_rsp_error) begin
              upd_mem_err_q <= 1'b1;
            end
          end
          if (upd_resp_q == upd_cnt_need) begin
            upd_issue_q   <= 3'd0;
            upd_resp_q    <= 3'd0;
            upd_mem_err_q <= 1'b0;
            if (upd_mem_err_q) begin
              // a delete has already removed its entry
              upd_code_q  <= JL_ST_MEM_ERROR;
              upd_state_q <= upd_delete ? ST_SNAP : ST_STATUS;
            end else if (upd_delete) begin
              upd_state_q <= upd_length_zero_s3 ? ST_MASK : ST_FILTER;
            end else begin
              upd_state_q <= ST_FENCE;
            end
          end
        end

        ST_FENCE: begin
          if (upd_fence_clear) begin
            if (upd_fix_q) begin
              upd_state_q <= ST_FIX_WRITE;
            end else if (upd_repair_q) begin
              upd_state_q <= ST_FILTER;
            end else if (upd_insert) begin
              upd_state_q <= upd_long_q ? ST_FILTER : (upd_reloc_q ? ST_RELOC_EXEC : ST_ENTRY);
            end else if (upd_delete && !upd_long_q) begin
              upd_state_q <= ST_WALK;
            end else begin
              upd_state_q <= ST_ENTRY;
            end
            upd_reloc_exec_q <= upd_insert && !upd_long_q && upd_reloc_q && !upd_repair_q && !upd_fix_q;
          end
        end

        ST_FILTER: begin
          if (!upd_bf_wr_req) begin
            upd_bf_wr_req <= 1'b1;
          end else if (bf_upd_wr_done) begin
            upd_bf_wr_req <= 1'b0;
            if (upd_insert && !upd_repair_q) begin
              upd_state_q <= ST_MASK;
            end else begin
              upd_state_q <= ST_SNAP;
            end
          end
        end

        ST_MASK: begin
          if (!upd_idx_op_req) begin
            upd_idx_op_req <= 1'b1;
          end else if (idx_upd_op_done) begin
            upd_idx_op_req <= 1'b0;
            if (upd_delete) begin
              upd_state_q <= ST_FILTER;
            end else begin
              upd_state_q      <= upd_reloc_q ? ST_RELOC_EXEC : ST_ENTRY;
              upd_reloc_exec_q <= upd_reloc_q;
            end
          end
        end

        ST_RELOC_EXEC: begin
          if (upd_reloc_exec_done) begin
            upd_state_q <= ST_ENTRY;
          end
        end

        ST_ENTRY: begin
          if (!upd_prb_req_q) begin
            upd_prb_req_q   <= 1'b1;
            upd_prb_write_q <= 1'b1;
          end else if (prb_upd_done) begin
            upd_prb_req_q   <= 1'b0;
            upd_prb_write_q <= 1'b0;
            if (upd_delete && upd_long_q) begin
              upd_state_q <= ST_CNT_WRITE;
            end else if ((upd_insert || upd_modify) && !upd_long_q) begin
              upd_state_q <= ST_WALK;
            end else begin
              upd_state_q <= ST_SNAP;
            end
          end
        end

        ST_WALK: begin
          if (!upd_idx_op_req) begin
            upd_idx_op_req <= 1'b1;
          end else if (idx_upd_op_done) begin
            upd_idx_op_req <= 1'b0;
            upd_state_q    <= upd_delete ? ST_ENTRY : ST_SNAP;
          end
        end

        ST_SNAP: begin
          upd_state_q <= (upd_repair_q || upd_fix_q) ? ST_IDLE : ST_STATUS;
        end

        ST_STATUS: begin
          upd_sts_valid_q <= 1'b1;
          upd_state_q     <= ST_IDLE;
        end

        ST_INIT_DRAIN: begin
          if (rob_upd_pending == {JL_SLOTS{1'b0}} && upd_fence_clear) begin
            upd_idx_op_req   <= 1'b1;
            upd_bf_init_req  <= 1'b1;
            upd_prb_init_req <= 1'b1;
            upd_zero_req_q   <= !csr_init_skip_cnt;
            upd_init_left_q  <= {!csr_init_skip_cnt, 3'b111};
            upd_cnt_stale_q  <= 1'b0;
            upd_state_q      <= ST_INIT_RUN;
          end
        end

        ST_INIT_RUN: begin
          if (idx_upd_op_done) begin
            upd_idx_op_req            <= 1'b0;
            upd_init_left_q[INIT_IDX] <= 1'b0;
          end
          if (bf_upd_init_done) begin
            upd_bf_init_req          <= 1'b0;
            upd_init_left_q[INIT_BF] <= 1'b0;
          end
          if (prb_upd_init_done) begin
            upd_prb_init_req          <= 1'b0;
            upd_init_left_q[INIT_PRB] <= 1'b0;
          end
          if (upd_zero_done) begin
            upd_zero_req_q            <= 1'b0;
            upd_init_left_q[INIT_CNT] <= 1'b0;
          end
          if (upd_init_left_q == 4'd0) begin
            upd_init_busy_q <= 1'b0;
            upd_init_done_q <= 1'b1;
            upd_state_q     <= ST_IDLE;
          end
        end

        default: begin
          upd_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // command fields
  always @(posedge clk) begin
    if (upd_cmd_fire) begin
      upd_family_q     <= s_cmd_tdata[JL_CMD_FAM_BIT];
      upd_len_q        <= s_cmd_tdata[JL_CMD_LEN_LSB+:JL_LEN_W];
      upd_tag_q        <= s_cmd_tdata[JL_CMD_TAG_LSB+:JL_CTAG_W];
      upd_nh_q         <= s_cmd_tdata[JL_CMD_NH_LSB+:JL_NH_W];
      upd_prefix_q     <= s_cmd_tdata[JL_CMD_PFX_LSB+:JL_PFX_W];
      upd_loc_bank_q   <= s_cmd_tdata[JL_CMD_LOC_BANK_LSB+:JL_HT_BANK_W];
      upd_loc_bucket_q <= s_cmd_tdata[JL_CMD_LOC_BUCKET_LSB+:JL_HT_BUCKET_AW_MAX];
      upd_loc_way_q    <= s_cmd_tdata[JL_CMD_LOC_WAY_LSB+:JL_HT_WAY_W];
    end else if (upd_fix_start) begin
      upd_family_q <= upd_fix_family;
      upd_prefix_q <= {upd_fix_top16, {(JL_PFX_W - JL_TOP_W) {1'b0}}};
    end
    if (upd_state_q == ST_FIX_CHECK) begin
      upd_fix_laddr_q <= upd_lcnt_base_q[JL_AXI_AW-1:8] + {
        {(JL_AXI_AW - 1 - JL_TOP_W - 8) {1'b0}},
        upd_family_q,
        upd_prefix_q[JL_PFX_W-1-:JL_TOP_W]
      };
    end
    if (upd_state_q == ST_DECODE) begin
      upd_long_q       <= (upd_len_q > LEN_SHORT_MAX);
      upd_lidx_q       <= upd_len_q[JL_LIDX_W-1:0] - LEN_LONG_MIN[JL_LIDX_W-1:0];
      upd_walk_count_q <= {{JL_TOP_W{1'b0}}, 1'b1} << (LEN_SHORT_MAX - upd_len_q);
    end
  end

  // the bases change only while the engine is idle, so a register in front
  // of the address adders costs nothing
  always @(posedge clk) begin
    upd_fcnt_base_q <= csr_fcnt_base;
    upd_lcnt_base_q <= csr_lcnt_base;
  end

  // hash fields and counter addresses
  always @(posedge clk) begin
    if (upd_state_q == ST_HASH && upd_wait_q == HASH_WAIT[WAIT_W-1:0]) begin
      upd_bank_a_q     <= upd_key_hash_s3[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W];
      upd_bucket_a_q   <= upd_key_hash_s3[JL_H_HT_BUCKET_A_LSB+:HT_BUCKET_AW];
      upd_bank_b_q     <= upd_key_hash_s3[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W] ^ upd_offset;
      upd_bucket_b_q   <= upd_key_hash_s3[JL_H_HT_BUCKET_B_LSB+:HT_BUCKET_AW];
      upd_cmp_marker_q <= upd_key_marker_s2;
      if (!upd_cover_q) begin
        upd_marker_q <= upd_key_marker_s2;
        upd_bf_bank_q <= upd_key_hash_s3[JL_H_BF_BANK_LSB+:JL_BF_BANK_W];
        upd_bf_word_q <= upd_key_hash_s3[JL_H_BF_WORD_LSB+:BF_WORD_AW];
        upd_positions_q <= upd_key_hash_s3[JL_H_BF_BIT_LSB+:JL_BF_K*JL_BF_BIT_W];
        upd_faddr_q     <= upd_fcnt_base_q + {
          {(JL_AXI_AW - JL_BF_BANK_W - BF_WORD_AW - BEAT_LSB) {1'b0}},
          upd_key_hash_s3[JL_H_BF_BANK_LSB+:JL_BF_BANK_W],
          upd_key_hash_s3[JL_H_BF_WORD_LSB+:BF_WORD_AW],
          {BEAT_LSB{1'b0}}
        };
        upd_laddr_q     <= upd_lcnt_base_q + {
          {(JL_AXI_AW - 1 - JL_TOP_W - JL_LIDX_W - 2) {1'b0}},
          upd_family_q,
          upd_prefix_q[JL_PFX_W-1-:JL_TOP_W],
          upd_lidx_q,
          2'b00
        };
      end
    end else if (upd_state_q == ST_REPAIR) begin
      upd_faddr_q <= upd_fcnt_base_q + {
        {(JL_AXI_AW - JL_BF_BANK_W - BF_WORD_AW - BEAT_LSB) {1'b0}},
        upd_bf_bank_q,
        upd_bf_word_q,
        {BEAT_LSB{1'b0}}
      };
    end else if (upd_parity_start) begin
      upd_bf_bank_q <= bf_upd_perr_bank;
      upd_bf_word_q <= bf_upd_perr_word;
    end
  end

  // target way and cover route
  always @(posedge clk) begin
    if (upd_state_q == ST_DECIDE && upd_cover_q) begin
      // the route's own way stays put while we look for its cover
      upd_cover_nh_q        <= upd_match_nh;
      upd_cover_found_len_q <= upd_cover_len_q[JL_SLEN_W-1:0];
    end else if (upd_state_q == ST_DECIDE) begin
      if (upd_match_a_q != 4'd0 || upd_match_b_q == 4'd0 && upd_free_a_q != 4'd0) begin
        upd_target_bank_q   <= upd_bank_a_q;
        upd_target_bucket_q <= upd_bucket_a_q;
      end else begin
        upd_target_bank_q   <= upd_bank_b_q;
        upd_target_bucket_q <= upd_bucket_b_q;
      end
      upd_target_way_q <= (upd_match_a_q != 4'd0 || upd_match_b_q != 4'd0) ? upd_match_way : upd_free_way;
    end else if (upd_state_q == ST_CLEAR_READ) begin
      upd_target_bank_q   <= upd_loc_bank_q;
      upd_target_bucket_q <= upd_loc_bucket_q[HT_BUCKET_AW-1:0];
      upd_target_way_q    <= upd_loc_way_q;
    end else if (upd_state_q == ST_RELOC_EXEC && upd_reloc_exec_done) begin
      upd_target_bank_q   <= upd_reloc_final_bank;
      upd_target_bucket_q <= upd_reloc_final_bucket;
      upd_target_way_q    <= upd_reloc_final_way;
    end
  end

  // counter beats
  always @(posedge clk) begin
    if (upd_state_q == ST_CNT_READ && upd_mem_rd_rsp_valid) begin
      if (upd_resp_q == 3'd0) begin
        upd_filter_beat_q <= upd_mem_rd_rsp_data;
      end else begin
        upd_length_beat_q <= upd_mem_rd_rsp_data;
      end
    end
  end

  // bucket port fields, loaded while the request is down
  always @(posedge clk) begin
    if (!upd_prb_req_q) begin
      case (upd_state_q)
        ST_READ_A: begin
          upd_prb_bank_q   <= upd_bank_a_q;
          upd_prb_bucket_q <= upd_bucket_a_q;
        end
        ST_READ_B: begin
          upd_prb_bank_q   <= upd_bank_b_q;
          upd_prb_bucket_q <= upd_bucket_b_q;
        end
        ST_CLEAR_READ: begin
          upd_prb_bank_q   <= upd_loc_bank_q;
          upd_prb_bucket_q <= upd_loc_bucket_q[HT_BUCKET_AW-1:0];
        end
        default: begin
          upd_prb_bank_q   <= upd_target_bank_q;
          upd_prb_bucket_q <= upd_target_bucket_q;
        end
      endcase
      upd_prb_way_q <= upd_target_way_q;
      if (upd_insert || upd_modify) begin
        upd_prb_wdata_q <= {1'b0, upd_nh_q, upd_marker_q, upd_family_q, 1'b1};
      end else begin
        upd_prb_wdata_q <= {JL_HT_DATA_W{1'b0}};
      end
    end
  end

  // filter port fields
  always @(posedge clk) begin
    if (!upd_bf_wr_req) begin
      upd_bf_wr_bank <= upd_bf_bank_q;
      upd_bf_wr_word <= upd_bf_word_q;
      upd_bf_wr_data <= upd_word_s3;
    end
  end

  // index port fields
  always @(posedge clk) begin
    if (!upd_idx_op_req) begin
      case (upd_state_q)
        ST_FIX_CHECK: upd_idx_op_code <= JL_IOP_CHECK;
        ST_FIX_WRITE: upd_idx_op_code <= JL_IOP_WRITE;
        ST_MASK: upd_idx_op_code <= upd_insert ? JL_IOP_MASK_SET : JL_IOP_MASK_CLR;
        ST_WALK:
        upd_idx_op_code <= upd_insert ? JL_IOP_SHORT_INS : (upd_delete ? JL_IOP_SHORT_DEL : JL_IOP_SHORT_MOD);
        default: upd_idx_op_code <= JL_IOP_INIT;
      endcase
      upd_idx_op_family      <= upd_family_q;
      upd_idx_op_top16       <= upd_prefix_q[JL_PFX_W-1-:JL_TOP_W];
      upd_idx_op_count       <= upd_walk_count_q;
      upd_idx_op_len         <= upd_len_q[JL_SLEN_W-1:0];
      upd_idx_op_nh          <= upd_nh_q;
      upd_idx_op_cover_valid <= upd_cover_valid_q;
      upd_idx_op_cover_len   <= upd_cover_found_len_q;
      upd_idx_op_cover_nh    <= upd_cover_nh_q;
      upd_idx_op_mask_idx    <= upd_lidx_q;
      upd_idx_op_mask        <= upd_fix_mask;
    end
  end

  // status word
  always @(posedge clk) begin
    if (upd_state_q == ST_STATUS) begin
      upd_sts_data_q <= {
        2'b00,
        upd_code_q == JL_ST_OK ? upd_moves_q : {JL_STS_MOVES_W{1'b0}},
        upd_op_q,
        upd_code_q,
        upd_tag_q
      };
    end
  end

  assign m_sts_tvalid      = upd_sts_valid_q;
  assign m_sts_tdata       = upd_sts_data_q;
  assign upd_csr_init_busy = upd_init_busy_q;
  assign upd_csr_init_done = upd_init_done_q;
  assign upd_csr_busy      = (upd_state_q != ST_IDLE) || upd_init_busy_q;
  assign upd_csr_cnt_stale = upd_cnt_stale_q;

endmodule

// Command side of the update engine. A command is taken only when the
// sequencer is idle and no status is waiting, its fields are held until the
// next command, and its status word is sent once the sequencer has settled
// the outcome. The statistics outputs, which follow the status, and the
// fence snapshot of pending lookups are kept here as well.
module jl_upd_cmd #(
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
    input  wire         csr_upd_enable,

    // sequencer
    input  wire [4:0] upd_state_q,
    input  wire       upd_job_idle,
    input  wire       upd_job_block_cmd,
    input  wire [3:0] upd_code_q,
    input  wire [5:0] upd_moves_q,
    output wire       upd_cmd_fire,
    output wire       upd_cmd_waiting,

    // decoded command
    output reg                     upd_bad,
    output wire                    upd_insert,
    output wire                    upd_delete,
    output wire                    upd_modify,
    output wire                    upd_clear,
    output reg                     upd_family_q,
    output reg  [             6:0] upd_len_q,
    output reg  [            19:0] upd_nh_q,
    output reg  [            63:0] upd_prefix_q,
    output reg  [             2:0] upd_loc_bank_q,
    output wire [HT_BUCKET_AW-1:0] upd_loc_bucket,
    output reg  [             1:0] upd_loc_way_q,
    output reg                     upd_long_q,
    output reg  [             5:0] upd_lidx_q,
    output reg  [            16:0] upd_walk_count_q,

    // index repair
    input wire        upd_fix_start,
    input wire        upd_fix_family,
    input wire [15:0] upd_fix_top16,

    // fence
    input  wire [127:0] rob_upd_pending,
    output wire         upd_fence_clear,

    // statistics
    input  wire       upd_fix_end_ok,
    input  wire       upd_sat_valid,
    input  wire [2:0] upd_sat_s3,
    output reg        upd_stat_cmd,
    output reg  [3:0] upd_stat_opcode,
    output reg  [3:0] upd_stat_code,
    output reg  [5:0] upd_stat_moves,
    output reg  [2:0] upd_stat_sat,
    output reg        upd_stat_rebuild
);

  // verilator lint_off UNUSEDPARAM
  // the shared includes carry every unit's constants and every state
  `include "jl_defs.vh"
  `include "jl_upd_states.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FENCE_SETTLE = 3;
  localparam [6:0] LEN_V4_MAX = 7'd32;
  localparam [6:0] LEN_V6_MAX = 7'd64;
  localparam [6:0] LEN_SHORT_MAX = JL_SHORT_MAX;
  localparam [6:0] LEN_LONG_MIN = JL_SHORT_MAX + 1;
  localparam [JL_HT_BUCKET_AW_MAX-1:0] BUCKET_KEEP = (1 << HT_BUCKET_AW) - 1;

  reg  [        JL_CMD_OP_W-1:0] upd_op_q;
  reg  [          JL_CTAG_W-1:0] upd_tag_q;
  reg  [JL_HT_BUCKET_AW_MAX-1:0] upd_loc_bucket_q;
  reg                            upd_sts_valid_q;
  reg  [           JL_STS_W-1:0] upd_sts_data_q;
  reg  [           JL_SLOTS-1:0] upd_snap_q;
  reg  [                    1:0] upd_settle_q;
  wire                           upd_sts_fire;

  assign upd_cmd_waiting = s_cmd_tvalid && csr_upd_enable && !upd_sts_valid_q;
  assign s_cmd_tready    = upd_job_idle && csr_upd_enable && !upd_sts_valid_q && !upd_job_block_cmd;
  assign upd_cmd_fire    = s_cmd_tvalid && s_cmd_tready;
  assign upd_sts_fire    = upd_sts_valid_q && m_sts_tready;

  // opcode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_op_q <= {JL_CMD_OP_W{1'b0}};
    end else if (upd_cmd_fire) begin
      upd_op_q <= s_cmd_tdata[JL_CMD_OP_LSB+:JL_CMD_OP_W];
    end
  end

  assign upd_insert = (upd_op_q == JL_OP_INSERT);
  assign upd_delete = (upd_op_q == JL_OP_DELETE);
  assign upd_modify = (upd_op_q == JL_OP_MODIFY);
  assign upd_clear  = (upd_op_q == JL_OP_CLEAR);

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
    if (upd_state_q == ST_DECODE) begin
      upd_long_q       <= (upd_len_q > LEN_SHORT_MAX);
      upd_lidx_q       <= upd_len_q[JL_LIDX_W-1:0] - LEN_LONG_MIN[JL_LIDX_W-1:0];
      upd_walk_count_q <= {{JL_TOP_W{1'b0}}, 1'b1} << (LEN_SHORT_MAX - upd_len_q);
    end
  end

  assign upd_loc_bucket = upd_loc_bucket_q[HT_BUCKET_AW-1:0];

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

  // status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_sts_valid_q <= 1'b0;
    end else if (upd_state_q == ST_STATUS) begin
      upd_sts_valid_q <= 1'b1;
    end else if (upd_sts_fire) begin
      upd_sts_valid_q <= 1'b0;
    end
  end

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

  assign m_sts_tvalid = upd_sts_valid_q;
  assign m_sts_tdata  = upd_sts_data_q;

  // statistics follow the status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_stat_cmd     <= 1'b0;
      upd_stat_opcode  <= 4'd0;
      upd_stat_code    <= 4'd0;
      upd_stat_moves   <= 6'd0;
      upd_stat_sat     <= 3'd0;
      upd_stat_rebuild <= 1'b0;
    end else begin
      upd_stat_cmd     <= upd_sts_fire;
      upd_stat_opcode  <= upd_sts_data_q[JL_STS_OP_LSB+:JL_CMD_OP_W];
      upd_stat_code    <= upd_sts_data_q[JL_STS_CODE_LSB+:JL_STS_CODE_W];
      upd_stat_moves   <= upd_sts_data_q[JL_STS_MOVES_LSB+:JL_STS_MOVES_W];
      upd_stat_sat     <= upd_sat_valid ? upd_sat_s3 : 3'd0;
      upd_stat_rebuild <= upd_fix_end_ok;
    end
  end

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

  assign upd_fence_clear = (upd_snap_q == {JL_SLOTS{1'b0}}) && (upd_settle_q == 2'd0);

endmodule

// Sequencer of the update engine. A command settles its outcome from the
// bucket reads, the relocation search and the counter reads, writes the
// counter memory, waits for the fence and then raises the on-chip writes in
// their order, each held until its done. Between commands it runs the
// background jobs that the job picker hands it, and initialisation.
module jl_upd_seq (
    input wire clk,
    input wire rst_n,

    // configuration and state
    input  wire         csr_init_start,
    input  wire         csr_init_skip_cnt,
    input  wire [  5:0] csr_kick_limit,
    input  wire [127:0] rob_upd_pending,
    output wire         upd_csr_busy,
    output reg          upd_init_busy_q,
    output reg          upd_init_done_q,
    output reg          upd_cnt_stale_q,

    // command
    input wire       upd_cmd_fire,
    input wire       upd_bad,
    input wire       upd_insert,
    input wire       upd_delete,
    input wire       upd_modify,
    input wire       upd_clear,
    input wire [6:0] upd_len_q,
    input wire       upd_long_q,
    input wire [1:0] upd_loc_way_q,
    input wire       upd_fence_clear,

    // background jobs
    output wire upd_job_idle,
    input  wire upd_parity_start,
    output wire upd_parity_end,
    input  wire upd_fix_start,
    output wire upd_fix_end_ok,
    output wire upd_fix_end_fail,

    // candidate buckets
    input wire [3:0] upd_match_a_q,
    input wire [3:0] upd_match_b_q,
    input wire [3:0] upd_free_a_q,
    input wire [3:0] upd_free_b_q,
    input wire       upd_any_err_q,

    // relocation
    output wire [1:0] upd_kick_limit,
    output reg        upd_reloc_start_q,
    output reg        upd_reloc_exec_q,
    input  wire       upd_reloc_search_done,
    input  wire       upd_reloc_found,
    input  wire [1:0] upd_reloc_moves,
    input  wire       upd_reloc_exec_done,

    // counter memory
    input  wire upd_cnt_done,
    input  wire upd_mem_err_q,
    input  wire upd_length_zero_s3,
    input  wire upd_mem_err_valid,
    output reg  upd_zero_req_q,
    input  wire upd_zero_done,

    // engine ports
    output reg upd_idx_op_req,
    input wire idx_upd_op_done,
    input wire idx_upd_op_bad,
    output reg upd_bf_init_req,
    input wire bf_upd_init_done,
    output reg upd_bf_wr_req,
    input wire bf_upd_wr_done,
    output reg upd_prb_init_req,
    input wire prb_upd_init_done,
    output reg upd_prb_req_q,
    output reg upd_prb_write_q,
    input wire prb_upd_done,
    input wire [3:0] prb_upd_rerr,

    // state
    output reg  [4:0] upd_state_q,
    output wire       upd_hash_done,
    output reg        upd_repair_q,
    output reg        upd_fix_q,
    output reg        upd_cover_q,
    output reg  [6:0] upd_cover_len_q,
    output reg        upd_cover_valid_q,
    output reg  [3:0] upd_code_q,
    output reg  [5:0] upd_moves_q
);

  // verilator lint_off UNUSEDPARAM
  // the shared includes carry every unit's constants and every state
  `include "jl_defs.vh"
  `include "jl_upd_states.vh"
  // verilator lint_on UNUSEDPARAM

  localparam HASH_WAIT = 3;
  localparam CNT_WAIT = 4;
  localparam WAIT_W = 3;
  localparam [6:0] LEN_SHORT_MAX = JL_SHORT_MAX;

  // init parts
  localparam INIT_IDX = 0;
  localparam INIT_BF = 1;
  localparam INIT_PRB = 2;
  localparam INIT_CNT = 3;

  reg [WAIT_W-1:0] upd_wait_q;
  reg              upd_reloc_q;
  reg [       3:0] upd_init_left_q;

  assign upd_kick_limit = (csr_kick_limit > JL_KICK_LIMIT_MAX) ? JL_KICK_LIMIT_MAX[1:0] : csr_kick_limit[1:0];
  assign upd_hash_done = (upd_state_q == ST_HASH) && (upd_wait_q == HASH_WAIT[WAIT_W-1:0]);

  // background jobs start and end
  assign upd_job_idle = (upd_state_q == ST_IDLE) && upd_init_done_q && !upd_init_busy_q;
  assign upd_parity_end = upd_repair_q && (upd_state_q == ST_FILTER) && upd_bf_wr_req && bf_upd_wr_done;
  assign upd_fix_end_ok = upd_fix_q && (upd_state_q == ST_FIX_WRITE) && upd_idx_op_req && idx_upd_op_done;
  assign upd_fix_end_fail = upd_fix_q &&
      (((upd_state_q == ST_CNT_READ) && upd_cnt_done && upd_mem_err_q) ||
       ((upd_state_q == ST_DECIDE) && upd_cover_q && (upd_match_a_q == 4'd0) &&
        (upd_match_b_q == 4'd0) && upd_any_err_q));

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_state_q       <= ST_IDLE;
      upd_wait_q        <= {WAIT_W{1'b0}};
      upd_repair_q      <= 1'b0;
      upd_fix_q         <= 1'b0;
      upd_cover_q       <= 1'b0;
      upd_cover_len_q   <= {JL_LEN_W{1'b0}};
      upd_reloc_q       <= 1'b0;
      upd_code_q        <= JL_ST_OK;
      upd_moves_q       <= {JL_STS_MOVES_W{1'b0}};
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
    end else begin
      upd_reloc_start_q <= 1'b0;
      upd_reloc_exec_q  <= 1'b0;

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
          if (upd_hash_done) begin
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
          if (upd_cnt_done) begin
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
          if (upd_cnt_done) begin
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
          upd_state_q <= ST_IDLE;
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

  assign upd_csr_busy = (upd_state_q != ST_IDLE) || upd_init_busy_q;

endmodule

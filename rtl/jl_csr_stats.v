// Statistics counters at 0x100 to 0x190. Event counts are turned into one
// increment per counter and registered, then added the next cycle, so each
// stage holds either the event decode or a single 32-bit add.
module jl_csr_stats (
    input wire clk,
    input wire rst_n,

    input wire stats_clear,

    // intake
    input wire req_stat_accept,
    input wire req_stat_hold,
    input wire req_stat_stall_slot,
    input wire req_stat_stall_credit,
    input wire req_stat_stall_buf,

    // filter
    input wire [6:0] bf_stat_queries,
    input wire [6:0] bf_stat_positives,
    input wire [1:0] bf_stat_bypass,

    // probes
    input wire [1:0] prb_stat_probes,
    input wire [1:0] prb_stat_misses,

    // responses
    input wire       rob_stat_rsp,
    input wire [1:0] rob_stat_kind,
    input wire       rob_stat_long,

    // commands
    input wire       upd_stat_cmd,
    input wire [3:0] upd_stat_opcode,
    input wire [3:0] upd_stat_code,
    input wire [5:0] upd_stat_moves,
    input wire [2:0] upd_stat_sat,
    input wire       upd_stat_rebuild,

    // error records by class
    input wire [2:0] log_idx_corr,
    input wire [2:0] log_idx_uncorr,
    input wire [2:0] log_ht_corr,
    input wire [2:0] log_ht_uncorr,
    input wire [2:0] log_parity,
    input wire [2:0] log_mem,

    // errors of the cycle that were not logged, by kind
    input wire [1:0] idx_err_drop_corr,
    input wire [1:0] idx_err_drop_uncorr,
    input wire [4:0] prb_err_drop_corr,
    input wire [4:0] prb_err_drop_uncorr,
    input wire [5:0] bf_err_drops,

    // read port
    input  wire [ 5:0] stats_rd_index,
    output wire [31:0] stats_rd_data
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ST_N = 37;
  localparam ST_W = 32;
  localparam ST_INC_W = 7;

  // counter numbers, address 0x100 + 4 * n
  localparam ST_ACCEPT = 0;
  localparam ST_RSP = 1;
  localparam ST_RSP_SHORT = 2;
  localparam ST_RSP_LONG = 3;
  localparam ST_RSP_DEFAULT = 4;
  localparam ST_RSP_ERROR = 5;
  localparam ST_BF_QUERY = 6;
  localparam ST_BF_POS = 7;
  localparam ST_PROBE = 8;
  localparam ST_PROBE_MISS = 9;
  localparam ST_HOLD = 10;
  localparam ST_STALL_SLOT = 11;
  localparam ST_STALL_CREDIT = 12;
  localparam ST_STALL_BUF = 13;
  localparam ST_CMD_INSERT = 14;
  localparam ST_CMD_DELETE = 15;
  localparam ST_CMD_MODIFY = 16;
  localparam ST_CMD_OTHER = 17;
  localparam ST_CODE_FIRST = 18;
  localparam ST_CODES = 7;
  localparam ST_MOVES = 25;
  localparam ST_MOVES_MAX = 26;
  localparam ST_SAT = 27;
  localparam ST_IDX_CORR = 28;
  localparam ST_IDX_UNCORR = 29;
  localparam ST_HT_CORR = 30;
  localparam ST_HT_UNCORR = 31;
  localparam ST_PARITY = 32;
  localparam ST_MEM = 33;
  localparam ST_BYPASS = 34;
  localparam ST_DROP = 35;
  localparam ST_REBUILD = 36;

  integer                n;

  reg     [ST_INC_W-1:0] stats_inc        [0:ST_N-1];
  reg     [ST_INC_W-1:0] stats_inc_s1     [0:ST_N-1];
  reg                    stats_insert_s1;
  reg     [         5:0] stats_moves_s1;
  reg                    stats_clear_s1;
  reg     [    ST_W-1:0] stats_count_q    [0:ST_N-1];

  wire                   stats_insert;
  wire    [ST_INC_W-1:0] stats_idx_corr;
  wire    [ST_INC_W-1:0] stats_idx_uncorr;
  wire    [ST_INC_W-1:0] stats_ht_corr;
  wire    [ST_INC_W-1:0] stats_ht_uncorr;
  wire    [ST_INC_W-1:0] stats_parity;
  wire    [ST_INC_W-1:0] stats_drops;

  function [ST_INC_W-1:0] stats_bit;
    input flag;
    begin
      stats_bit = {{(ST_INC_W - 1) {1'b0}}, flag};
    end
  endfunction

  assign stats_insert = upd_stat_cmd && (upd_stat_opcode == JL_OP_INSERT);

  // every detected error counts at its kind, logged or not
  assign stats_idx_corr = {4'd0, log_idx_corr} + {5'd0, idx_err_drop_corr};
  assign stats_idx_uncorr = {4'd0, log_idx_uncorr} + {5'd0, idx_err_drop_uncorr};
  assign stats_ht_corr = {4'd0, log_ht_corr} + {2'd0, prb_err_drop_corr};
  assign stats_ht_uncorr = {4'd0, log_ht_uncorr} + {2'd0, prb_err_drop_uncorr};
  assign stats_parity = {4'd0, log_parity} + {1'b0, bf_err_drops};
  assign stats_drops = {5'd0, idx_err_drop_corr} + {5'd0, idx_err_drop_uncorr} +
      {2'd0, prb_err_drop_corr} + {2'd0, prb_err_drop_uncorr} + {1'b0, bf_err_drops};

  // increments, one per counter
  always @(*) begin
    for (n = 0; n < ST_N; n = n + 1) begin
      case (n)
        ST_ACCEPT: stats_inc[n] = stats_bit(req_stat_accept);
        ST_RSP: stats_inc[n] = stats_bit(rob_stat_rsp);
        ST_RSP_SHORT:
        stats_inc[n] =
            stats_bit(rob_stat_rsp && (rob_stat_kind == JL_KIND_MATCH) && !rob_stat_long);
        ST_RSP_LONG:
        stats_inc[n] = stats_bit(rob_stat_rsp && (rob_stat_kind == JL_KIND_MATCH) && rob_stat_long);
        ST_RSP_DEFAULT:
        stats_inc[n] = stats_bit(rob_stat_rsp && (rob_stat_kind == JL_KIND_DEFAULT));
        ST_RSP_ERROR: stats_inc[n] = stats_bit(rob_stat_rsp && (rob_stat_kind == JL_KIND_ERROR));
        ST_BF_QUERY: stats_inc[n] = bf_stat_queries;
        ST_BF_POS: stats_inc[n] = bf_stat_positives;
        ST_PROBE: stats_inc[n] = {5'd0, prb_stat_probes};
        ST_PROBE_MISS: stats_inc[n] = {5'd0, prb_stat_misses};
        ST_HOLD: stats_inc[n] = stats_bit(req_stat_hold);
        ST_STALL_SLOT: stats_inc[n] = stats_bit(req_stat_stall_slot);
        ST_STALL_CREDIT: stats_inc[n] = stats_bit(req_stat_stall_credit);
        ST_STALL_BUF: stats_inc[n] = stats_bit(req_stat_stall_buf);
        ST_CMD_INSERT: stats_inc[n] = stats_bit(stats_insert);
        ST_CMD_DELETE: stats_inc[n] = stats_bit(upd_stat_cmd && (upd_stat_opcode == JL_OP_DELETE));
        ST_CMD_MODIFY: stats_inc[n] = stats_bit(upd_stat_cmd && (upd_stat_opcode == JL_OP_MODIFY));
        ST_CMD_OTHER:
        stats_inc[n] = stats_bit(upd_stat_cmd && (upd_stat_opcode != JL_OP_INSERT) &&
            (upd_stat_opcode != JL_OP_DELETE) && (upd_stat_opcode != JL_OP_MODIFY));
        ST_MOVES: stats_inc[n] = stats_insert ? {1'b0, upd_stat_moves} : {ST_INC_W{1'b0}};
        ST_MOVES_MAX: stats_inc[n] = {ST_INC_W{1'b0}};
        ST_SAT: stats_inc[n] = {4'd0, upd_stat_sat};
        ST_IDX_CORR: stats_inc[n] = stats_idx_corr;
        ST_IDX_UNCORR: stats_inc[n] = stats_idx_uncorr;
        ST_HT_CORR: stats_inc[n] = stats_ht_corr;
        ST_HT_UNCORR: stats_inc[n] = stats_ht_uncorr;
        ST_PARITY: stats_inc[n] = stats_parity;
        ST_MEM: stats_inc[n] = {4'd0, log_mem};
        ST_BYPASS: stats_inc[n] = {{(ST_INC_W - 2) {1'b0}}, bf_stat_bypass};
        ST_DROP: stats_inc[n] = stats_drops;
        ST_REBUILD: stats_inc[n] = stats_bit(upd_stat_rebuild);
        default: begin
          stats_inc[n] = stats_bit(upd_stat_cmd && (n < ST_CODE_FIRST + ST_CODES) && ({28'd0, upd_stat_code} == n - ST_CODE_FIRST)
              );
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < ST_N; n = n + 1) begin
        stats_inc_s1[n] <= {ST_INC_W{1'b0}};
      end
      stats_insert_s1 <= 1'b0;
      stats_moves_s1  <= 6'd0;
      stats_clear_s1  <= 1'b0;
    end else begin
      for (n = 0; n < ST_N; n = n + 1) begin
        stats_inc_s1[n] <= stats_inc[n];
      end
      stats_insert_s1 <= stats_insert;
      stats_moves_s1  <= upd_stat_moves;
      stats_clear_s1  <= stats_clear;
    end
  end

  // counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < ST_N; n = n + 1) begin
        stats_count_q[n] <= {ST_W{1'b0}};
      end
    end else if (stats_clear_s1) begin
      for (n = 0; n < ST_N; n = n + 1) begin
        stats_count_q[n] <= {ST_W{1'b0}};
      end
    end else begin
      for (n = 0; n < ST_N; n = n + 1) begin
        if (n == ST_MOVES_MAX) begin
          if (stats_insert_s1 && ({26'd0, stats_moves_s1} > stats_count_q[n])) begin
            stats_count_q[n] <= {26'd0, stats_moves_s1};
          end
        end else begin
          stats_count_q[n] <= stats_count_q[n] + {{(ST_W - ST_INC_W) {1'b0}}, stats_inc_s1[n]};
        end
      end
    end
  end

  assign stats_rd_data = (stats_rd_index < ST_N) ? stats_count_q[stats_rd_index] : {ST_W{1'b0}};

endmodule

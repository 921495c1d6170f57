// Register file behind the AXI4-Lite slave. We take one write and one read at
// a time: address and data of a write are captured in either order and the
// write is performed in the cycle after both are held, and a read is
// decoded from its captured address into a registered read data. The seed
// matrix sits here in flops and is written one row at a time through the
// staged window, except the fixed filter-bank bits, which are constants. The
// error log and statistics counters live in submodules.
module jl_csr (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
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

    // configuration
    output wire          csr_lkp_enable,
    output wire          csr_upd_enable,
    output wire          csr_init_start,
    output wire          csr_init_skip_cnt,
    output wire [  19:0] csr_default_nh_v4,
    output wire [  19:0] csr_default_nh_v6,
    output wire [   7:0] csr_write_share,
    output wire [   5:0] csr_kick_limit,
    output wire [  10:0] csr_probe_pool,
    output wire [   7:0] csr_lkp_limit,
    output wire [  31:0] csr_fcnt_base,
    output wire [  31:0] csr_lcnt_base,
    output wire [6263:0] csr_seed,

    // engine state
    input wire upd_csr_init_busy,
    input wire upd_csr_init_done,
    input wire upd_csr_busy,
    input wire upd_csr_cnt_stale,

    // error records
    input wire        idx_err_valid,
    input wire [63:0] idx_err_rec,
    input wire [ 1:0] idx_err_drop_corr,
    input wire [ 1:0] idx_err_drop_uncorr,
    input wire        bf_err_valid,
    input wire [63:0] bf_err_rec,
    input wire [ 5:0] bf_err_drops,
    input wire        prb_err_valid,
    input wire [63:0] prb_err_rec,
    input wire [ 4:0] prb_err_drop_corr,
    input wire [ 4:0] prb_err_drop_uncorr,
    input wire        upd_err_valid,
    input wire [63:0] upd_err_rec,

    // statistics events
    input wire       req_stat_accept,
    input wire       req_stat_hold,
    input wire       req_stat_stall_slot,
    input wire       req_stat_stall_credit,
    input wire       req_stat_stall_buf,
    input wire [6:0] bf_stat_queries,
    input wire [6:0] bf_stat_positives,
    input wire [1:0] bf_stat_bypass,
    input wire [1:0] prb_stat_probes,
    input wire [1:0] prb_stat_misses,
    input wire       rob_stat_rsp,
    input wire [1:0] rob_stat_kind,
    input wire       rob_stat_long,
    input wire       upd_stat_cmd,
    input wire [3:0] upd_stat_opcode,
    input wire [3:0] upd_stat_code,
    input wire [5:0] upd_stat_moves,
    input wire [2:0] upd_stat_sat,
    input wire       upd_stat_rebuild,

    output wire irq
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  `include "jl_seed_default.vh"
  /* verilator lint_on UNUSEDPARAM */

  // register word addresses (byte address bits 11:2)
  localparam CSR_AW = 10;
  localparam [CSR_AW-1:0] RA_ID = 10'h000;
  localparam [CSR_AW-1:0] RA_VERSION = 10'h001;
  localparam [CSR_AW-1:0] RA_CTRL = 10'h002;
  localparam [CSR_AW-1:0] RA_STATUS = 10'h003;
  localparam [CSR_AW-1:0] RA_ERR_STATUS = 10'h004;
  localparam [CSR_AW-1:0] RA_ERR_IRQ_EN = 10'h005;
  localparam [CSR_AW-1:0] RA_DEFAULT_NH_V4 = 10'h006;
  localparam [CSR_AW-1:0] RA_DEFAULT_NH_V6 = 10'h007;
  localparam [CSR_AW-1:0] RA_WRITE_SHARE = 10'h008;
  localparam [CSR_AW-1:0] RA_KICK_LIMIT = 10'h009;
  localparam [CSR_AW-1:0] RA_PROBE_POOL = 10'h00A;
  localparam [CSR_AW-1:0] RA_FCNT_BASE = 10'h00B;
  localparam [CSR_AW-1:0] RA_LCNT_BASE = 10'h00C;
  localparam [CSR_AW-1:0] RA_LKP_LIMIT = 10'h00D;
  localparam [CSR_AW-1:0] RA_SEED_ROW = 10'h010;
  localparam [CSR_AW-1:0] RA_SEED_DATA0 = 10'h011;
  localparam [CSR_AW-1:0] RA_SEED_DATA1 = 10'h012;
  localparam [CSR_AW-1:0] RA_SEED_DATA2 = 10'h013;
  localparam [CSR_AW-1:0] RA_LOG_COUNT = 10'h018;
  localparam [CSR_AW-1:0] RA_LOG_OVERFLOW = 10'h019;
  localparam [CSR_AW-1:0] RA_LOG_WORD0 = 10'h01A;
  localparam [CSR_AW-1:0] RA_LOG_WORD1 = 10'h01B;
  localparam [CSR_AW-1:0] RA_STAT_CTRL = 10'h020;
  localparam [CSR_AW-1:0] RA_STAT_FIRST = 10'h040;
  localparam [CSR_AW-1:0] RA_STAT_LAST = 10'h064;

  // constants and reset values
  localparam [31:0] CSR_ID_VALUE = 32'h4A4C504D;
  localparam [31:0] CSR_VERSION_VALUE = 32'h00010000;
  localparam [31:0] CSR_LCNT_BASE_RESET = 32'h00400000;
  localparam [7:0] CSR_WRITE_SHARE_MIN = 8'd2;
  localparam [JL_POOL_W-1:0] CSR_PROBE_POOL_MIN = 11'd48;
  localparam [JL_POOL_W-1:0] CSR_PROBE_POOL_MAX = 11'd512;
  localparam [7:0] CSR_LKP_LIMIT_MIN = 8'd8;
  localparam [7:0] CSR_LKP_LIMIT_MAX = 8'd128;

  // CTRL bits
  localparam CTRL_LOOKUP_EN = 0;
  localparam CTRL_UPDATE_EN = 1;
  localparam CTRL_INIT = 2;
  localparam CTRL_INIT_SKIP_CNT = 3;

  // ERR_STATUS bits
  localparam ES_W = 8;
  localparam ES_LOG_W = 7;
  localparam ES_CNT_SAT = 7;
  localparam ES_IDX_CORR = 0;
  localparam ES_IDX_UNCORR = 1;
  localparam ES_HT_CORR = 2;
  localparam ES_HT_UNCORR = 3;
  localparam ES_BF_PARITY = 4;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // seed window
  localparam SEED_ROWS = JL_KEY_W;
  localparam SEED_ROW_W = 7;
  localparam SEED_HI_W = JL_HASH_W - 64;
  localparam SEED_BANK_W = JL_BF_BANK_W;
  localparam FCNT_LOW = 5;
  localparam LCNT_LOW = 8;

  integer r;

  // write channel
  reg csr_aw_ready_q;
  reg csr_w_ready_q;
  reg csr_aw_held_q;
  reg csr_w_held_q;
  reg [CSR_AW-1:0] csr_aw_addr_q;
  reg [31:0] csr_w_data_q;
  reg [3:0] csr_w_strb_q;
  reg csr_b_valid_q;
  reg [1:0] csr_b_resp_q;
  wire csr_aw_fire;
  wire csr_w_fire;
  wire csr_b_fire;
  wire csr_wr_exec;
  wire csr_aw_held_d;
  wire csr_w_held_d;
  wire csr_b_valid_d;

  // read channel
  reg csr_ar_ready_q;
  reg csr_ar_held_q;
  reg [CSR_AW-1:0] csr_ar_addr_q;
  reg csr_log_pop_q;
  reg csr_r_valid_q;
  reg [31:0] csr_r_data_q;
  reg [1:0] csr_r_resp_q;
  wire csr_ar_fire;
  wire csr_r_fire;
  wire csr_rd_exec;
  wire csr_r_valid_d;
  reg [31:0] csr_rd_value;

  // registers
  reg csr_lookup_en_q;
  reg csr_update_en_q;
  reg csr_skip_cnt_q;
  reg csr_init_start_q;
  reg [ES_W-1:0] csr_err_status_q;
  reg [ES_W-1:0] csr_err_irq_en_q;
  reg [JL_NH_W-1:0] csr_nh_v4_q;
  reg [JL_NH_W-1:0] csr_nh_v6_q;
  reg [7:0] csr_write_share_q;
  reg [5:0] csr_kick_limit_q;
  reg [JL_POOL_W-1:0] csr_probe_pool_q;
  reg [7:0] csr_lkp_limit_q;
  reg [7:0] csr_lkp_limit_clamped_q;
  reg [31:FCNT_LOW] csr_fcnt_base_q;
  reg [31:LCNT_LOW] csr_lcnt_base_q;
  reg [SEED_ROW_W-1:0] csr_seed_row_q;
  reg [31:0] csr_seed_stage0_q;
  reg [31:0] csr_seed_stage1_q;
  reg [SEED_HI_W-1:0] csr_seed_stage2_q;
  wire [JL_SEED_W-1:0] csr_seed_rows;
  wire [JL_HASH_W-1:0] csr_seed_commit_data;
  wire csr_seed_commit;
  reg [JL_HASH_W-1:0] csr_seed_sel_q;
  reg [JL_HASH_W-1:0] csr_seed_sel_d;
  wire csr_stats_clear;
  reg csr_irq_q;

  // write decode
  wire [31:0] csr_wr_data;
  wire [3:0] csr_wr_strb;
  wire csr_wr_mapped;
  wire csr_seed_open;
  wire csr_seed_refuse;
  reg [31:0] csr_wr_old;
  wire [31:0] csr_wr_merged;
  wire [ES_W-1:0] csr_err_clear;
  wire [ES_W-1:0] csr_err_set;

  // status and log
  wire [3:0] csr_status;
  wire [4:0] csr_log_count;
  wire [63:0] csr_log_head;
  wire [31:0] csr_log_overflow;
  wire [ES_LOG_W-1:0] csr_log_err_set;
  wire [ES_LOG_W-1:0] csr_drop_err_set;
  wire csr_log_pop;
  wire csr_log_overflow_clear;
  wire [2:0] csr_log_idx_corr;
  wire [2:0] csr_log_idx_uncorr;
  wire [2:0] csr_log_ht_corr;
  wire [2:0] csr_log_ht_uncorr;
  wire [2:0] csr_log_parity;
  wire [2:0] csr_log_mem;
  wire [31:0] csr_stats_rd_data;

  // protection bits and byte offsets are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire csr_unused = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  function [31:0] csr_merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strb;
    integer b;
    begin
      csr_merge = old_value;
      for (b = 0; b < 4; b = b + 1) begin
        if (strb[b]) begin
          csr_merge[b*8+:8] = new_value[b*8+:8];
        end
      end
    end
  endfunction

  function csr_is_mapped;
    input [CSR_AW-1:0] addr;
    begin
      case (addr)
        RA_ID, RA_VERSION, RA_CTRL, RA_STATUS, RA_ERR_STATUS, RA_ERR_IRQ_EN, RA_DEFAULT_NH_V4,
        RA_DEFAULT_NH_V6, RA_WRITE_SHARE, RA_KICK_LIMIT, RA_PROBE_POOL, RA_FCNT_BASE, RA_LCNT_BASE,
        RA_LKP_LIMIT, RA_SEED_ROW, RA_SEED_DATA0, RA_SEED_DATA1, RA_SEED_DATA2, RA_LOG_COUNT, RA_LOG_OVERFLOW,
        RA_LOG_WORD0, RA_LOG_WORD1, RA_STAT_CTRL:
        csr_is_mapped = 1'b1;
        default: csr_is_mapped = (addr >= RA_STAT_FIRST) && (addr <= RA_STAT_LAST);
      endcase
    end
  endfunction

  // write handshake
  assign csr_aw_fire   = s_axil_awvalid && csr_aw_ready_q;
  assign csr_w_fire    = s_axil_wvalid && csr_w_ready_q;
  assign csr_b_fire    = csr_b_valid_q && s_axil_bready;
  assign csr_wr_exec   = csr_aw_held_q && csr_w_held_q;
  assign csr_aw_held_d = (csr_aw_held_q && !csr_wr_exec) || csr_aw_fire;
  assign csr_w_held_d  = (csr_w_held_q && !csr_wr_exec) || csr_w_fire;
  assign csr_b_valid_d = csr_wr_exec || (csr_b_valid_q && !csr_b_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_aw_ready_q <= 1'b0;
      csr_w_ready_q  <= 1'b0;
      csr_aw_held_q  <= 1'b0;
      csr_w_held_q   <= 1'b0;
      csr_b_valid_q  <= 1'b0;
      csr_b_resp_q   <= RESP_OKAY;
      csr_aw_addr_q  <= {CSR_AW{1'b0}};
      csr_w_data_q   <= 32'd0;
      csr_w_strb_q   <= 4'd0;
    end else begin
      csr_aw_ready_q <= !csr_aw_held_d && !csr_b_valid_d;
      csr_w_ready_q  <= !csr_w_held_d && !csr_b_valid_d;
      csr_aw_held_q  <= csr_aw_held_d;
      csr_w_held_q   <= csr_w_held_d;
      csr_b_valid_q  <= csr_b_valid_d;
      if (csr_aw_fire) begin
        csr_aw_addr_q <= s_axil_awaddr[11:2];
      end
      if (csr_w_fire) begin
        csr_w_data_q <= s_axil_wdata;
        csr_w_strb_q <= s_axil_wstrb;
      end
      if (csr_wr_exec) begin
        csr_b_resp_q <= (csr_wr_mapped && !csr_seed_refuse) ? RESP_OKAY : RESP_SLVERR;
      end
    end
  end

  // write decode
  assign csr_wr_data = csr_w_data_q;
  assign csr_wr_strb = csr_w_strb_q;
  assign csr_wr_mapped = csr_is_mapped(csr_aw_addr_q);
  assign csr_seed_open = !csr_lookup_en_q && !csr_update_en_q && !upd_csr_busy && !upd_csr_init_busy;
  assign csr_seed_refuse = (csr_aw_addr_q == RA_SEED_DATA2) && !csr_seed_open;

  // old value of a byte-written register
  always @(*) begin
    case (csr_aw_addr_q)
      RA_DEFAULT_NH_V4: csr_wr_old = {12'd0, csr_nh_v4_q};
      RA_DEFAULT_NH_V6: csr_wr_old = {12'd0, csr_nh_v6_q};
      RA_PROBE_POOL:    csr_wr_old = {21'd0, csr_probe_pool_q};
      RA_FCNT_BASE:     csr_wr_old = {csr_fcnt_base_q, {FCNT_LOW{1'b0}}};
      RA_LCNT_BASE:     csr_wr_old = {csr_lcnt_base_q, {LCNT_LOW{1'b0}}};
      RA_SEED_DATA0:    csr_wr_old = csr_seed_stage0_q;
      RA_SEED_DATA1:    csr_wr_old = csr_seed_stage1_q;
      default:          csr_wr_old = {{(32 - SEED_HI_W) {1'b0}}, csr_seed_stage2_q};
    endcase
  end

  assign csr_wr_merged = csr_merge(csr_wr_old, csr_wr_data, csr_wr_strb);
  assign csr_err_clear = (csr_wr_exec && (csr_aw_addr_q == RA_ERR_STATUS) && csr_wr_strb[0]) ?
      csr_wr_data[ES_W-1:0] : {ES_W{1'b0}};
  assign csr_err_set[ES_CNT_SAT] = (upd_stat_sat != 3'd0);

  // Errors that were not logged set their bits directly, because the log
  // classifies only the one record of each unit.
  assign csr_drop_err_set[ES_IDX_CORR] = (idx_err_drop_corr != 2'd0);
  assign csr_drop_err_set[ES_IDX_UNCORR] = (idx_err_drop_uncorr != 2'd0);
  assign csr_drop_err_set[ES_HT_CORR] = (prb_err_drop_corr != 5'd0);
  assign csr_drop_err_set[ES_HT_UNCORR] = (prb_err_drop_uncorr != 5'd0);
  assign csr_drop_err_set[ES_BF_PARITY] = (bf_err_drops != 6'd0);
  assign csr_drop_err_set[ES_LOG_W-1:ES_BF_PARITY+1] = {(ES_LOG_W - ES_BF_PARITY - 1) {1'b0}};
  assign csr_err_set[ES_LOG_W-1:0] = csr_log_err_set | csr_drop_err_set;
  assign csr_log_overflow_clear = csr_wr_exec && (csr_aw_addr_q == RA_LOG_OVERFLOW);
  assign csr_stats_clear = csr_wr_exec && (csr_aw_addr_q == RA_STAT_CTRL) && csr_wr_strb[0] && csr_wr_data[0];

  // control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_lookup_en_q   <= 1'b0;
      csr_update_en_q   <= 1'b0;
      csr_skip_cnt_q    <= 1'b0;
      csr_init_start_q  <= 1'b0;
      csr_err_irq_en_q  <= {ES_W{1'b0}};
      csr_nh_v4_q       <= {JL_NH_W{1'b0}};
      csr_nh_v6_q       <= {JL_NH_W{1'b0}};
      csr_write_share_q <= JL_DEF_WRITE_SHARE;
      csr_kick_limit_q  <= JL_DEF_KICK_LIMIT;
      csr_probe_pool_q  <= JL_DEF_PROBE_POOL;
      csr_fcnt_base_q   <= {(32 - FCNT_LOW) {1'b0}};
      csr_lcnt_base_q   <= CSR_LCNT_BASE_RESET[31:LCNT_LOW];
      csr_lkp_limit_q   <= JL_DEF_LKP_LIMIT;
      csr_seed_row_q    <= {SEED_ROW_W{1'b0}};
      csr_seed_stage0_q <= 32'd0;
      csr_seed_stage1_q <= 32'd0;
      csr_seed_stage2_q <= {SEED_HI_W{1'b0}};
    end else begin
      csr_init_start_q <= 1'b0;
      if (csr_wr_exec) begin
        case (csr_aw_addr_q)
          RA_CTRL: begin
            if (csr_wr_strb[0]) begin
              csr_lookup_en_q  <= csr_wr_data[CTRL_LOOKUP_EN];
              csr_update_en_q  <= csr_wr_data[CTRL_UPDATE_EN];
              csr_skip_cnt_q   <= csr_wr_data[CTRL_INIT_SKIP_CNT];
              csr_init_start_q <= csr_wr_data[CTRL_INIT];
            end
          end
          RA_ERR_IRQ_EN: begin
            if (csr_wr_strb[0]) begin
              csr_err_irq_en_q <= csr_wr_data[ES_W-1:0];
            end
          end
          RA_DEFAULT_NH_V4: begin
            csr_nh_v4_q <= csr_wr_merged[JL_NH_W-1:0];
          end
          RA_DEFAULT_NH_V6: begin
            csr_nh_v6_q <= csr_wr_merged[JL_NH_W-1:0];
          end
          RA_WRITE_SHARE: begin
            if (csr_wr_strb[0]) begin
              csr_write_share_q <= csr_wr_data[7:0];
            end
          end
          RA_KICK_LIMIT: begin
            if (csr_wr_strb[0]) begin
              csr_kick_limit_q <= csr_wr_data[5:0];
            end
          end
          RA_PROBE_POOL: begin
            // the lookup bound holds only up to 512 credits, so larger writes store 512
            csr_probe_pool_q <= (csr_wr_merged[JL_POOL_W-1:0] > CSR_PROBE_POOL_MAX) ?
                CSR_PROBE_POOL_MAX : csr_wr_merged[JL_POOL_W-1:0];
          end
          RA_FCNT_BASE: begin
            csr_fcnt_base_q <= csr_wr_merged[31:FCNT_LOW];
          end
          RA_LCNT_BASE: begin
            csr_lcnt_base_q <= csr_wr_merged[31:LCNT_LOW];
          end
          RA_LKP_LIMIT: begin
            // the reorder buffer has 128 slots, so larger writes store 128
            if (csr_wr_strb[0]) begin
              csr_lkp_limit_q <= (csr_wr_data[7:0] > CSR_LKP_LIMIT_MAX) ?
                  CSR_LKP_LIMIT_MAX : csr_wr_data[7:0];
            end
          end
          RA_SEED_ROW: begin
            if (csr_wr_strb[0]) begin
              csr_seed_row_q <= csr_wr_data[SEED_ROW_W-1:0];
            end
          end
          RA_SEED_DATA0: begin
            csr_seed_stage0_q <= csr_wr_merged;
          end
          RA_SEED_DATA1: begin
            csr_seed_stage1_q <= csr_wr_merged;
          end
          RA_SEED_DATA2: begin
            if (csr_seed_open) begin
              csr_seed_stage2_q <= csr_wr_merged[SEED_HI_W-1:0];
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // sticky errors and interrupt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_err_status_q <= {ES_W{1'b0}};
      csr_irq_q        <= 1'b0;
    end else begin
      csr_err_status_q <= (csr_err_status_q & ~csr_err_clear) | csr_err_set;
      csr_irq_q        <= |(csr_err_status_q & csr_err_irq_en_q);
    end
  end

  // seed matrix
  assign csr_seed_commit = csr_wr_exec && (csr_aw_addr_q == RA_SEED_DATA2) && csr_seed_open;
  assign csr_seed_commit_data = {
    csr_wr_merged[SEED_HI_W-1:0], csr_seed_stage1_q, csr_seed_stage0_q
  };

  // Rows outside JL_SEED_BANK_FREE keep no flops for their bank bits. A commit
  // drops the written bank bits of such a row, and the row reads back the
  // constant that every hash unit sees.
  genvar row;
  generate
    for (row = 0; row < SEED_ROWS; row = row + 1) begin : g_seed
      localparam [SEED_ROW_W-1:0] ROW_INDEX = row;

      if (JL_SEED_BANK_FREE[row]) begin : g_bank_free
        reg [JL_HASH_W-1:0] csr_seed_row_bits_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            csr_seed_row_bits_q <= JL_SEED_DEFAULT[row*JL_HASH_W+:JL_HASH_W];
          end else if (csr_seed_commit && (csr_seed_row_q == ROW_INDEX)) begin
            csr_seed_row_bits_q <= csr_seed_commit_data;
          end
        end

        assign csr_seed_rows[row*JL_HASH_W+:JL_HASH_W] = csr_seed_row_bits_q;
      end else begin : g_bank_fixed
        reg [JL_HASH_W-1:SEED_BANK_W] csr_seed_row_bits_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            csr_seed_row_bits_q <= JL_SEED_DEFAULT[row*JL_HASH_W+SEED_BANK_W+:JL_HASH_W-SEED_BANK_W];
          end else if (csr_seed_commit && (csr_seed_row_q == ROW_INDEX)) begin
            csr_seed_row_bits_q <= csr_seed_commit_data[JL_HASH_W-1:SEED_BANK_W];
          end
        end

        assign csr_seed_rows[row*JL_HASH_W+:JL_HASH_W] = {
          csr_seed_row_bits_q, JL_SEED_BANK_FIXED[row*SEED_BANK_W+:SEED_BANK_W]
        };
      end
    end
  endgenerate

  // Lookup limit with its floor applied, registered so that jl_req compares
  // two flops on its way to s_lkp_tready. A write takes effect a cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_lkp_limit_clamped_q <= JL_DEF_LKP_LIMIT;
    end else begin
      csr_lkp_limit_clamped_q <= (csr_lkp_limit_q < CSR_LKP_LIMIT_MIN) ? CSR_LKP_LIMIT_MIN : csr_lkp_limit_q;
    end
  end

  // selected row for the window, registered off the read path
  always @(*) begin
    csr_seed_sel_d = {JL_HASH_W{1'b0}};
    for (r = 0; r < SEED_ROWS; r = r + 1) begin
      if (csr_seed_row_q == r[SEED_ROW_W-1:0]) begin
        csr_seed_sel_d = csr_seed_rows[r*JL_HASH_W+:JL_HASH_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_seed_sel_q <= {JL_HASH_W{1'b0}};
    end else begin
      csr_seed_sel_q <= csr_seed_sel_d;
    end
  end

  // read handshake
  assign csr_ar_fire   = s_axil_arvalid && csr_ar_ready_q;
  assign csr_r_fire    = csr_r_valid_q && s_axil_rready;
  assign csr_rd_exec   = csr_ar_held_q;
  assign csr_r_valid_d = csr_rd_exec || (csr_r_valid_q && !csr_r_fire);
  assign csr_log_pop   = csr_log_pop_q;

  assign csr_status    = {upd_csr_cnt_stale, upd_csr_busy, upd_csr_init_done, upd_csr_init_busy};

  always @(*) begin
    case (csr_ar_addr_q)
      RA_ID: csr_rd_value = CSR_ID_VALUE;
      RA_VERSION: csr_rd_value = CSR_VERSION_VALUE;
      RA_CTRL: csr_rd_value = {28'd0, csr_skip_cnt_q, 1'b0, csr_update_en_q, csr_lookup_en_q};
      RA_STATUS: csr_rd_value = {28'd0, csr_status};
      RA_ERR_STATUS: csr_rd_value = {24'd0, csr_err_status_q};
      RA_ERR_IRQ_EN: csr_rd_value = {24'd0, csr_err_irq_en_q};
      RA_DEFAULT_NH_V4: csr_rd_value = {12'd0, csr_nh_v4_q};
      RA_DEFAULT_NH_V6: csr_rd_value = {12'd0, csr_nh_v6_q};
      RA_WRITE_SHARE: csr_rd_value = {24'd0, csr_write_share_q};
      RA_KICK_LIMIT: csr_rd_value = {26'd0, csr_kick_limit_q};
      RA_PROBE_POOL: csr_rd_value = {21'd0, csr_probe_pool_q};
      RA_FCNT_BASE: csr_rd_value = {csr_fcnt_base_q, {FCNT_LOW{1'b0}}};
      RA_LCNT_BASE: csr_rd_value = {csr_lcnt_base_q, {LCNT_LOW{1'b0}}};
      RA_LKP_LIMIT: csr_rd_value = {24'd0, csr_lkp_limit_q};
      RA_SEED_ROW: csr_rd_value = {25'd0, csr_seed_row_q};
      RA_SEED_DATA0: csr_rd_value = csr_seed_sel_q[31:0];
      RA_SEED_DATA1: csr_rd_value = csr_seed_sel_q[63:32];
      RA_SEED_DATA2: csr_rd_value = {{(32 - SEED_HI_W) {1'b0}}, csr_seed_sel_q[JL_HASH_W-1:64]};
      RA_LOG_COUNT: csr_rd_value = {27'd0, csr_log_count};
      RA_LOG_OVERFLOW: csr_rd_value = csr_log_overflow;
      RA_LOG_WORD0: csr_rd_value = csr_log_head[31:0];
      RA_LOG_WORD1: csr_rd_value = csr_log_head[63:32];
      default: begin
        csr_rd_value = (csr_ar_addr_q >= RA_STAT_FIRST) && (csr_ar_addr_q <= RA_STAT_LAST) ?
            csr_stats_rd_data : 32'd0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ar_ready_q <= 1'b0;
      csr_ar_held_q  <= 1'b0;
      csr_ar_addr_q  <= {CSR_AW{1'b0}};
      csr_log_pop_q  <= 1'b0;
      csr_r_valid_q  <= 1'b0;
      csr_r_data_q   <= 32'd0;
      csr_r_resp_q   <= RESP_OKAY;
    end else begin
      csr_ar_ready_q <= !csr_ar_fire && !csr_r_valid_d;
      csr_ar_held_q  <= csr_ar_fire;
      // the log pop is decoded from the incoming address, to keep the address
      // compare out of the log's push logic in the next cycle
      csr_log_pop_q  <= csr_ar_fire && (s_axil_araddr[11:2] == RA_LOG_WORD1);
      csr_r_valid_q  <= csr_r_valid_d;
      if (csr_ar_fire) begin
        csr_ar_addr_q <= s_axil_araddr[11:2];
      end
      if (csr_rd_exec) begin
        csr_r_data_q <= csr_rd_value;
        csr_r_resp_q <= csr_is_mapped(csr_ar_addr_q) ? RESP_OKAY : RESP_SLVERR;
      end
    end
  end

  assign s_axil_awready = csr_aw_ready_q;
  assign s_axil_wready = csr_w_ready_q;
  assign s_axil_bvalid = csr_b_valid_q;
  assign s_axil_bresp = csr_b_resp_q;
  assign s_axil_arready = csr_ar_ready_q;
  assign s_axil_rvalid = csr_r_valid_q;
  assign s_axil_rdata = csr_r_data_q;
  assign s_axil_rresp = csr_r_resp_q;

  // configuration outputs
  assign csr_lkp_enable = csr_lookup_en_q && upd_csr_init_done && !upd_csr_init_busy;
  assign csr_upd_enable = csr_update_en_q;
  assign csr_init_start = csr_init_start_q;
  assign csr_init_skip_cnt = csr_skip_cnt_q;
  assign csr_default_nh_v4 = csr_nh_v4_q;
  assign csr_default_nh_v6 = csr_nh_v6_q;
  assign csr_write_share   = (csr_write_share_q < CSR_WRITE_SHARE_MIN) ? CSR_WRITE_SHARE_MIN : csr_write_share_q;
  assign csr_kick_limit    = (csr_kick_limit_q > JL_KICK_LIMIT_MAX) ? JL_KICK_LIMIT_MAX : csr_kick_limit_q;
  assign csr_probe_pool    = (csr_probe_pool_q < CSR_PROBE_POOL_MIN) ? CSR_PROBE_POOL_MIN : csr_probe_pool_q;
  assign csr_lkp_limit = csr_lkp_limit_clamped_q;
  assign csr_fcnt_base = {csr_fcnt_base_q, {FCNT_LOW{1'b0}}};
  assign csr_lcnt_base = {csr_lcnt_base_q, {LCNT_LOW{1'b0}}};
  assign csr_seed = csr_seed_rows;
  assign irq = csr_irq_q;

  jl_csr_log u_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .idx_err_valid     (idx_err_valid),
      .idx_err_rec       (idx_err_rec),
      .bf_err_valid      (bf_err_valid),
      .bf_err_rec        (bf_err_rec),
      .prb_err_valid     (prb_err_valid),
      .prb_err_rec       (prb_err_rec),
      .upd_err_valid     (upd_err_valid),
      .upd_err_rec       (upd_err_rec),
      .log_pop           (csr_log_pop),
      .log_overflow_clear(csr_log_overflow_clear),
      .log_count         (csr_log_count),
      .log_head          (csr_log_head),
      .log_overflow      (csr_log_overflow),
      .log_err_set       (csr_log_err_set),
      .log_idx_corr      (csr_log_idx_corr),
      .log_idx_uncorr    (csr_log_idx_uncorr),
      .log_ht_corr       (csr_log_ht_corr),
      .log_ht_uncorr     (csr_log_ht_uncorr),
      .log_parity        (csr_log_parity),
      .log_mem           (csr_log_mem)
  );

  jl_csr_stats u_stats (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stats_clear          (csr_stats_clear),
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
      .log_idx_corr         (csr_log_idx_corr),
      .log_idx_uncorr       (csr_log_idx_uncorr),
      .log_ht_corr          (csr_log_ht_corr),
      .log_ht_uncorr        (csr_log_ht_uncorr),
      .log_parity           (csr_log_parity),
      .log_mem              (csr_log_mem),
      .idx_err_drop_corr    (idx_err_drop_corr),
      .idx_err_drop_uncorr  (idx_err_drop_uncorr),
      .prb_err_drop_corr    (prb_err_drop_corr),
      .prb_err_drop_uncorr  (prb_err_drop_uncorr),
      .bf_err_drops         (bf_err_drops),
      .stats_rd_index       (csr_ar_addr_q[5:0]),
      .stats_rd_data        (csr_stats_rd_data)
  );

endmodule

// Filter stage. Each lookup's candidate lengths become one query each, which
// are spread over 32 single-port banks of 64-bit words with even parity. The
// answers are collected per lookup in arrival order and the lookup goes to
// jl_prb when a length tested positive, or to jl_rob when none did. The
// input stages rank the queries per bank, the expander issues two queries a
// bank per cycle from a window of two lookups, and each bank coalesces
// queued queries for the same word into one read.
module jl_bf #(
    parameter BF_WORD_AW = 12
) (
    input wire clk,
    input wire rst_n,

    input wire               req_bf_valid,
    input wire [        6:0] req_bf_slot,
    input wire               req_bf_family,
    input wire [       63:0] req_bf_prefix,
    input wire [(48*53)-1:0] req_bf_hash,
    input wire               idx_bf_valid,
    input wire               idx_bf_short_valid,
    input wire [        4:0] idx_bf_short_len,
    input wire [       19:0] idx_bf_short_nh,
    input wire [       47:0] idx_bf_mask,
    input wire               idx_bf_uncorrectable,

    output reg       bf_req_buf_free,
    output reg [6:0] bf_req_pcredit_ret,

    output wire        bf_prb_valid,
    output wire [ 6:0] bf_prb_slot,
    output wire        bf_prb_family,
    output wire [63:0] bf_prb_prefix,
    output wire [47:0] bf_prb_pos,
    output wire        bf_prb_short_valid,
    output wire [ 4:0] bf_prb_short_len,
    output wire [19:0] bf_prb_short_nh,

    output wire        bf_rob_valid,
    output wire [ 6:0] bf_rob_slot,
    output wire [ 1:0] bf_rob_kind,
    output wire [19:0] bf_rob_nh,
    output wire [ 6:0] bf_rob_len,

    input  wire                  upd_bf_init_req,
    output reg                   bf_upd_init_done,
    input  wire                  upd_bf_wr_req,
    input  wire [           4:0] upd_bf_wr_bank,
    input  wire [BF_WORD_AW-1:0] upd_bf_wr_word,
    input  wire [          63:0] upd_bf_wr_data,
    output reg                   bf_upd_wr_done,
    output wire                  bf_upd_perr_valid,
    input  wire                  upd_bf_perr_ready,
    output wire [           4:0] bf_upd_perr_bank,
    output wire [BF_WORD_AW-1:0] bf_upd_perr_word,

    output reg        bf_err_valid,
    output reg [63:0] bf_err_rec,

    output reg  [6:0] bf_stat_queries,
    output wire [6:0] bf_stat_positives,
    output wire       bf_stat_bypass
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // unit sizes
  localparam RA_AW = 4;
  localparam RANK_W = 6;
  localparam NPORT = 2 * JL_BF_BANKS;
  localparam QDEPTH = 8;
  localparam NANS = JL_BF_BANKS * QDEPTH;
  localparam BITS_W = JL_BF_K * JL_BF_BIT_W;
  localparam RAM_W = JL_BF_WORD_W + 1;
  localparam WORDS = 1 << BF_WORD_AW;
  localparam [BF_WORD_AW-1:0] LAST_WORD = WORDS - 1;
  localparam PERR_W = JL_BF_BANK_W + BF_WORD_AW;

  // input record fields
  localparam REC_CTX = 0;
  localparam CTX_W = 105;
  localparam REC_MASK = REC_CTX + CTX_W;
  localparam REC_HASH = REC_MASK + JL_NLONG;
  localparam REC_RANK = REC_HASH + JL_NLONG * JL_H_BF_W;
  localparam REC_COUNT = REC_RANK + JL_NLONG * RANK_W;
  localparam REC_W = REC_COUNT + JL_BF_BANKS * RANK_W;
  localparam CX_FAM = 7;
  localparam CX_PFX = 8;
  localparam CX_SV = 72;
  localparam CX_SLEN = 73;
  localparam CX_SNH = 78;
  localparam CX_UNC = 98;
  localparam CX_MCNT = 99;

  // engine port states
  localparam [1:0] INIT_IDLE = 2'd0;
  localparam [1:0] INIT_RUN = 2'd1;
  localparam [1:0] INIT_FLUSH = 2'd2;
  localparam [1:0] INIT_HOLD = 2'd3;
  localparam [1:0] WR_IDLE = 2'd0;
  localparam [1:0] WR_WRITE = 2'd1;
  localparam [1:0] WR_HOLD = 2'd2;
  localparam WAIT_W = 5;
  localparam [WAIT_W-1:0] WAIT_LIMIT = JL_HOLD_WAIT;

  integer               b;
  integer               g;
  integer               k;

  // input stages
  wire                  bf_valid_s2;
  wire    [        6:0] bf_slot_s2;
  wire                  bf_family_s2;
  wire    [       63:0] bf_prefix_s2;
  wire    [(48*53)-1:0] bf_hash_s2;
  wire                  bf_short_valid_s2;
  wire    [        4:0] bf_short_len_s2;
  wire    [       19:0] bf_short_nh_s2;
  wire    [       47:0] bf_mask_s2;
  wire                  bf_uncorrectable_s2;
  wire    [ (48*6)-1:0] bf_rank_s2;
  wire    [ (32*6)-1:0] bf_count_s2;
  wire    [        5:0] bf_mask_count_s2;

  jl_bf_rank u_rank (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_valid            (req_bf_valid && idx_bf_valid),
      .in_slot             (req_bf_slot),
      .in_family           (req_bf_family),
      .in_prefix           (req_bf_prefix),
      .in_hash             (req_bf_hash),
      .in_short_valid      (idx_bf_short_valid),
      .in_short_len        (idx_bf_short_len),
      .in_short_nh         (idx_bf_short_nh),
      .in_mask             (idx_bf_mask),
      .in_uncorrectable    (idx_bf_uncorrectable),
      .out_valid_s2        (bf_valid_s2),
      .out_slot_s2         (bf_slot_s2),
      .out_family_s2       (bf_family_s2),
      .out_prefix_s2       (bf_prefix_s2),
      .out_hash_s2         (bf_hash_s2),
      .out_short_valid_s2  (bf_short_valid_s2),
      .out_short_len_s2    (bf_short_len_s2),
      .out_short_nh_s2     (bf_short_nh_s2),
      .out_mask_s2         (bf_mask_s2),
      .out_uncorrectable_s2(bf_uncorrectable_s2),
      .out_rank_s2         (bf_rank_s2),
      .out_count_s2        (bf_count_s2),
      .out_mask_count_s2   (bf_mask_count_s2)
  );

  // input buffer
  wire [REC_W-1:0] bf_rec_s2;
  wire             bf_head_valid;
  wire [REC_W-1:0] bf_head;
  wire             bf_take;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      3:0] bf_buf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bf_rec_s2 = {
    bf_count_s2,
    bf_rank_s2,
    bf_hash_s2,
    bf_mask_s2,
    bf_mask_count_s2,
    bf_uncorrectable_s2,
    bf_short_nh_s2,
    bf_short_len_s2,
    bf_short_valid_s2,
    bf_prefix_s2,
    bf_family_s2,
    bf_slot_s2
  };

  jl_bf_buf #(
      .WIDTH(REC_W),
      .SLICE(400)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bf_valid_s2),
      .in_data  (bf_rec_s2),
      .out_valid(bf_head_valid),
      .out_take (bf_take),
      .out_data (bf_head),
      .count    (bf_buf_count)
  );

  // expander
  wire                        bf_ra_ready;
  wire [           RA_AW-1:0] bf_ra_id;
  wire [           NPORT-1:0] bf_stg_valid;
  wire [NPORT*BF_WORD_AW-1:0] bf_stg_word;
  wire [    NPORT*BITS_W-1:0] bf_stg_bits;
  wire [     NPORT*RA_AW-1:0] bf_stg_id;
  wire [    NPORT*RANK_W-1:0] bf_stg_len;
  wire [   JL_BF_BANKS*4-1:0] bf_freed;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   JL_BF_BANKS*4-1:0] bf_space;
  /* verilator lint_on UNUSEDSIGNAL */

  jl_bf_issue #(
      .BF_WORD_AW(BF_WORD_AW),
      .RA_AW     (RA_AW)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (bf_head_valid),
      .in_mask    (bf_head[REC_MASK+:JL_NLONG]),
      .in_hash    (bf_head[REC_HASH+:JL_NLONG*JL_H_BF_W]),
      .in_rank    (bf_head[REC_RANK+:JL_NLONG*RANK_W]),
      .in_count   (bf_head[REC_COUNT+:JL_BF_BANKS*RANK_W]),
      .ra_ready   (bf_ra_ready),
      .ra_id      (bf_ra_id),
      .in_take    (bf_take),
      .bank_freed (bf_freed),
      .stg_valid_q(bf_stg_valid),
      .stg_word_q (bf_stg_word),
      .stg_bits_q (bf_stg_bits),
      .stg_id_q   (bf_stg_id),
      .stg_len_q  (bf_stg_len),
      .space      (bf_space)
  );

  // engine init
  reg  [           1:0] bf_init_state_q;
  reg  [BF_WORD_AW-1:0] bf_init_addr_q;
  wire                  bf_init_go;

  assign bf_init_go = (bf_init_state_q == INIT_RUN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_init_state_q  <= INIT_IDLE;
      bf_init_addr_q   <= {BF_WORD_AW{1'b0}};
      bf_upd_init_done <= 1'b0;
    end else begin
      bf_upd_init_done <= (bf_init_state_q == INIT_FLUSH);
      case (bf_init_state_q)
        INIT_IDLE: begin
          bf_init_addr_q <= {BF_WORD_AW{1'b0}};
          if (upd_bf_init_req) begin
            bf_init_state_q <= INIT_RUN;
          end
        end
        INIT_RUN: begin
          bf_init_addr_q <= bf_init_addr_q + 1'b1;
          if (bf_init_addr_q == LAST_WORD) begin
            bf_init_state_q <= INIT_FLUSH;
          end
        end
        INIT_FLUSH: bf_init_state_q <= INIT_HOLD;
        // the request is still up in the done cycle, so skip that cycle
        default: bf_init_state_q <= INIT_IDLE;
      endcase
    end
  end

  // engine word writes
  reg  [            1:0] bf_wr_state_q;
  reg  [     WAIT_W-1:0] bf_wr_wait_q;
  wire                   bf_wr_active;
  wire                   bf_wr_urgent;
  wire [JL_BF_BANKS-1:0] bf_wr_claim;

  assign bf_wr_active = upd_bf_wr_req && (bf_wr_state_q == WR_IDLE) &&
      (bf_init_state_q == INIT_IDLE);
  assign bf_wr_urgent = (bf_wr_wait_q >= WAIT_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_wr_state_q  <= WR_IDLE;
      bf_wr_wait_q   <= {WAIT_W{1'b0}};
      bf_upd_wr_done <= 1'b0;
    end else begin
      bf_upd_wr_done <= (bf_wr_state_q == WR_WRITE);
      case (bf_wr_state_q)
        WR_IDLE: begin
          if (|bf_wr_claim) begin
            bf_wr_state_q <= WR_WRITE;
            bf_wr_wait_q  <= {WAIT_W{1'b0}};
          end else if (bf_wr_active && !bf_wr_urgent) begin
            bf_wr_wait_q <= bf_wr_wait_q + 1'b1;
          end
        end
        WR_WRITE: bf_wr_state_q <= WR_HOLD;
        // the request is still up in the done cycle, so skip that cycle
        default:  bf_wr_state_q <= WR_IDLE;
      endcase
    end
  end

  // banks
  wire [                  NANS-1:0] bf_read_valid;
  wire [            NANS*RA_AW-1:0] bf_read_id;
  wire [           NANS*RANK_W-1:0] bf_read_len;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  NANS-1:0] bf_ans_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                  NANS-1:0] bf_ans_pos;
  wire [            NANS*RA_AW-1:0] bf_ans_id;
  wire [           NANS*RANK_W-1:0] bf_ans_len;
  wire [           JL_BF_BANKS-1:0] bf_perr;
  wire [JL_BF_BANKS*BF_WORD_AW-1:0] bf_perr_word;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    JL_BF_BANKS*QDEPTH-1:0] bf_occupied;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar gb;
  generate
    for (gb = 0; gb < JL_BF_BANKS; gb = gb + 1) begin : g_bank
      wire                  ram_en;
      wire                  ram_we;
      wire [BF_WORD_AW-1:0] ram_addr;
      wire [     RAM_W-1:0] ram_wdata;
      wire [     RAM_W-1:0] ram_rdata;

      jl_bf_queue #(
          .BF_WORD_AW(BF_WORD_AW),
          .RA_AW     (RA_AW)
      ) u_queue (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (bf_stg_valid[gb*2+:2]),
          .in_word     (bf_stg_word[gb*2*BF_WORD_AW+:2*BF_WORD_AW]),
          .in_bits     (bf_stg_bits[gb*2*BITS_W+:2*BITS_W]),
          .in_id       (bf_stg_id[gb*2*RA_AW+:2*RA_AW]),
          .in_len      (bf_stg_len[gb*2*RANK_W+:2*RANK_W]),
          .wr_req      (bf_wr_active && (upd_bf_wr_bank == gb)),
          .wr_urgent   (bf_wr_urgent),
          .wr_word     (upd_bf_wr_word),
          .wr_data     (upd_bf_wr_data),
          .wr_claim    (bf_wr_claim[gb]),
          .init_go     (bf_init_go),
          .init_addr   (bf_init_addr_q),
          .ram_en      (ram_en),
          .ram_we      (ram_we),
          .ram_addr    (ram_addr),
          .ram_wdata   (ram_wdata),
          .ram_rdata   (ram_rdata),
          .read_valid_b(bf_read_valid[gb*QDEPTH+:QDEPTH]),
          .read_id_b   (bf_read_id[gb*QDEPTH*RA_AW+:QDEPTH*RA_AW]),
          .read_len_b  (bf_read_len[gb*QDEPTH*RANK_W+:QDEPTH*RANK_W]),
          .ans_valid_q (bf_ans_valid[gb*QDEPTH+:QDEPTH]),
          .ans_pos_q   (bf_ans_pos[gb*QDEPTH+:QDEPTH]),
          .ans_id_q    (bf_ans_id[gb*QDEPTH*RA_AW+:QDEPTH*RA_AW]),
          .ans_len_q   (bf_ans_len[gb*QDEPTH*RANK_W+:QDEPTH*RANK_W]),
          .freed_q     (bf_freed[gb*4+:4]),
          .perr_q      (bf_perr[gb]),
          .perr_word_q (bf_perr_word[gb*BF_WORD_AW+:BF_WORD_AW]),
          .occupied    (bf_occupied[gb*QDEPTH+:QDEPTH])
      );

      jl_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(RAM_W),
          .AW   (BF_WORD_AW)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );
    end
  endgenerate

  // reassembly
  // Positive answers are counted per lookup when it is released, from the
  // same count that sizes its credit return. The totals equal a per-answer
  // count, and the count stays within 48 a cycle.
  wire [    5:0] bf_rel_credit;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RA_AW:0] bf_ra_occupancy;
  /* verilator lint_on UNUSEDSIGNAL */

  jl_bf_reasm #(
      .RA_AW(RA_AW)
  ) u_reasm (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (bf_take),
      .alloc_slot         (bf_head[REC_CTX+:7]),
      .alloc_family       (bf_head[REC_CTX+CX_FAM]),
      .alloc_prefix       (bf_head[REC_CTX+CX_PFX+:64]),
      .alloc_short_valid  (bf_head[REC_CTX+CX_SV]),
      .alloc_short_len    (bf_head[REC_CTX+CX_SLEN+:5]),
      .alloc_short_nh     (bf_head[REC_CTX+CX_SNH+:20]),
      .alloc_uncorrectable(bf_head[REC_CTX+CX_UNC]),
      .alloc_mask         (bf_head[REC_MASK+:JL_NLONG]),
      .alloc_mask_count   (bf_head[REC_CTX+CX_MCNT+:6]),
      .alloc_ready        (bf_ra_ready),
      .alloc_id           (bf_ra_id),
      .read_valid         (bf_read_valid),
      .read_id            (bf_read_id),
      .read_len           (bf_read_len),
      .ans_pos            (bf_ans_pos),
      .ans_id             (bf_ans_id),
      .ans_len            (bf_ans_len),
      .prb_valid_q        (bf_prb_valid),
      .prb_slot_q         (bf_prb_slot),
      .prb_family_q       (bf_prb_family),
      .prb_prefix_q       (bf_prb_prefix),
      .prb_pos_q          (bf_prb_pos),
      .prb_short_valid_q  (bf_prb_short_valid),
      .prb_short_len_q    (bf_prb_short_len),
      .prb_short_nh_q     (bf_prb_short_nh),
      .rob_valid_q        (bf_rob_valid),
      .rob_slot_q         (bf_rob_slot),
      .rob_kind_q         (bf_rob_kind),
      .rob_nh_q           (bf_rob_nh),
      .rob_len_q          (bf_rob_len),
      .credit_ret_q       (bf_rel_credit),
      .stat_positives_q   (bf_stat_positives),
      .occupancy          (bf_ra_occupancy)
  );

  assign bf_stat_bypass = bf_rob_valid;

  // buffer and probe-work credits
  reg  [5:0] bf_read_credit_q;
  wire [5:0] bf_reserved_s2;

  assign bf_reserved_s2 = bf_family_s2 ? JL_NLONG[5:0] : JL_NLONG_V4[5:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_req_buf_free    <= 1'b0;
      bf_read_credit_q   <= 6'd0;
      bf_req_pcredit_ret <= 7'd0;
    end else begin
      bf_req_buf_free    <= bf_take;
      bf_read_credit_q   <= bf_valid_s2 ? bf_reserved_s2 - bf_mask_count_s2 : 6'd0;
      bf_req_pcredit_ret <= {1'b0, bf_read_credit_q} + {1'b0, bf_rel_credit};
    end
  end

  // parity reports, one bank a cycle
  reg  [           JL_BF_BANKS-1:0] bf_er_pend_q;
  reg  [JL_BF_BANKS*BF_WORD_AW-1:0] bf_er_word_q;
  reg  [           JL_BF_BANKS-1:0] bf_er_pick;
  reg  [          JL_BF_BANK_W-1:0] bf_er_bank;
  reg  [            BF_WORD_AW-1:0] bf_er_word;
  reg  [                      11:0] bf_er_word12;
  reg                               bf_er_seen;
  wire                              bf_er_any;
  // a report that finds the queue full is dropped, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire                              bf_perr_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       2:0] bf_perr_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                PERR_W-1:0] bf_perr_out;

  assign bf_er_any = |bf_er_pend_q;

  always @* begin
    bf_er_pick = {JL_BF_BANKS{1'b0}};
    bf_er_bank = {JL_BF_BANK_W{1'b0}};
    bf_er_word = {BF_WORD_AW{1'b0}};
    bf_er_seen = 1'b0;
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      if (bf_er_pend_q[b] && !bf_er_seen) begin
        bf_er_pick[b] = 1'b1;
        bf_er_bank = b[JL_BF_BANK_W-1:0];
        bf_er_word = bf_er_word_q[b*BF_WORD_AW+:BF_WORD_AW];
        bf_er_seen = 1'b1;
      end
    end
    bf_er_word12 = 12'd0;
    bf_er_word12[BF_WORD_AW-1:0] = bf_er_word;
  end

  // a new report for a bank whose last one is still waiting is dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_er_pend_q <= {JL_BF_BANKS{1'b0}};
      bf_err_valid <= 1'b0;
    end else begin
      bf_er_pend_q <= (bf_er_pend_q & ~bf_er_pick) | bf_perr;
      bf_err_valid <= bf_er_any;
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      if (bf_perr[b] && !(bf_er_pend_q[b] && !bf_er_pick[b])) begin
        bf_er_word_q[b*BF_WORD_AW+:BF_WORD_AW] <= bf_perr_word[b*BF_WORD_AW+:BF_WORD_AW];
      end
    end
    bf_err_rec <= {
      15'd0, bf_er_word12, bf_er_bank, 4'd0, JL_AGENT_LOOKUP, JL_EK_PARITY, JL_RAM_FILTER, 16'd0
    };
  end

  // reports to the engine, dropped when the queue is full
  jl_fifo #(
      .WIDTH(PERR_W),
      .DEPTH(4),
      .AW   (2)
  ) u_perr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bf_er_any),
      .in_ready (bf_perr_in_ready),
      .in_data  ({bf_er_bank, bf_er_word}),
      .out_valid(bf_upd_perr_valid),
      .out_ready(upd_bf_perr_ready),
      .out_data (bf_perr_out),
      .count    (bf_perr_count)
  );

  assign bf_upd_perr_bank = bf_perr_out[BF_WORD_AW+:JL_BF_BANK_W];
  assign bf_upd_perr_word = bf_perr_out[0+:BF_WORD_AW];

  // query statistics
  reg [8*4-1:0] bf_query_grp;
  reg [8*4-1:0] bf_query_grp_q;
  reg [    3:0] bf_query_acc;
  reg [    6:0] bf_query_sum;

  always @* begin
    for (g = 0; g < 8; g = g + 1) begin
      bf_query_acc = 4'd0;
      for (k = 0; k < 8; k = k + 1) begin
        bf_query_acc = bf_query_acc + {3'b000, bf_stg_valid[g*8+k]};
      end
      bf_query_grp[g*4+:4] = bf_query_acc;
    end
    bf_query_sum = 7'd0;
    for (g = 0; g < 8; g = g + 1) begin
      bf_query_sum = bf_query_sum + {3'b000, bf_query_grp_q[g*4+:4]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_query_grp_q  <= 32'd0;
      bf_stat_queries <= 7'd0;
    end else begin
      bf_query_grp_q  <= bf_query_grp;
      bf_stat_queries <= bf_query_sum;
    end
  end

endmodule

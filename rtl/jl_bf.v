// Filter stage. Each lookup's eight longest queried lengths are packed into
// slots as it arrives, and each slot becomes one query to one of 32
// single-port banks of 64-bit words with even parity. A bank reads one word a
// cycle for every query waiting on it and answers two queries a cycle. The
// answers are collected per lookup in arrival order, and the lookup goes to
// jl_prb when a length tested positive, or to jl_rob when none did. A lookup
// that repeats the one before it takes that lookup's answers. A lookup with
// more than sixteen queried lengths has its hashes replayed by jl_req for
// each further pass of eight.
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
    input wire [       47:0] req_bf_same,
    input wire               req_bf_replay,
    input wire               idx_bf_valid,
    input wire               idx_bf_short_valid,
    input wire [        4:0] idx_bf_short_len,
    input wire [       19:0] idx_bf_short_nh,
    input wire [       47:0] idx_bf_mask,
    input wire               idx_bf_uncorrectable,

    output reg        bf_req_buf_free,
    output reg [ 6:0] bf_req_pcredit_ret,
    output reg        bf_req_replay_valid,
    output reg        bf_req_replay_family,
    output reg [63:0] bf_req_replay_prefix,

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

    output wire        bf_err_valid,
    output wire [63:0] bf_err_rec,
    output wire [ 5:0] bf_err_drops,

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
  localparam NSLOT = 16;
  localparam NPASS = 8;
  localparam TAG_W = RA_AW + 3;
  localparam NPORT = 2 * JL_BF_BANKS;
  localparam NANS = JL_BF_BANKS;
  localparam QDEPTH = 4;
  localparam BITS_W = JL_BF_K * JL_BF_BIT_W;
  localparam RAM_W = JL_BF_WORD_W + 1;
  localparam WORDS = 1 << BF_WORD_AW;
  localparam [BF_WORD_AW-1:0] LAST_WORD = WORDS - 1;

  // packed record fields
  localparam REC_CTX = 0;
  localparam CTX_W = 99;
  localparam REC_QUERIED = REC_CTX + CTX_W;
  localparam REC_HASH = REC_QUERIED + JL_NLONG;
  localparam REC_SVALID = REC_HASH + NSLOT * JL_H_BF_W;
  localparam REC_FOLLOW = REC_SVALID + NSLOT;
  localparam REC_SPAN = REC_FOLLOW + 1;
  localparam REC_TOTAL = REC_SPAN + 3;
  localparam REC_W = REC_TOTAL + 6;
  localparam RP_W = 64 + 1 + JL_NLONG + RA_AW + 3;
  localparam RP_DEPTH = 2;
  localparam CX_FAM = 7;
  localparam CX_PFX = 8;
  localparam CX_SV = 72;
  localparam CX_SLEN = 73;
  localparam CX_SNH = 78;
  localparam CX_UNC = 98;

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

  integer                  g;
  integer                  k;

  // packing
  wire                     bf_in_valid;
  wire    [  JL_NLONG-1:0] bf_queried;
  wire    [NSLOT*JL_H_BF_W-1:0] bf_slot_hash;
  wire    [     NSLOT-1:0] bf_slot_valid;
  wire                     bf_follow;
  wire    [           6:0] bf_pack_credit;
  wire    [           5:0] bf_total;
  wire    [           2:0] bf_span;
  reg     [           2:0] bf_rp_pass_q;
  wire    [  JL_NLONG-1:0] bf_rp_queried;

  assign bf_in_valid = req_bf_valid && idx_bf_valid;

  jl_bf_pack u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (bf_in_valid),
      .in_family       (req_bf_family),
      .in_mask         (idx_bf_mask),
      .in_uncorrectable(idx_bf_uncorrectable),
      .in_hash         (req_bf_hash),
      .in_same         (req_bf_same),
      .in_replay       (req_bf_replay),
      .in_replay_queried(bf_rp_queried),
      .in_replay_pass  (bf_rp_pass_q),
      .pk_queried      (bf_queried),
      .pk_total        (bf_total),
      .pk_span         (bf_span),
      .pk_slot_hash    (bf_slot_hash),
      .pk_slot_valid   (bf_slot_valid),
      .pk_follow       (bf_follow),
      .pk_credit_q     (bf_pack_credit)
  );

  // input buffer
  wire [REC_W-1:0] bf_rec;
  wire             bf_head_valid;
  wire [REC_W-1:0] bf_head;
  wire             bf_take;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      3:0] bf_buf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bf_rec = {
    bf_total,
    bf_span,
    bf_follow,
    bf_slot_valid,
    bf_slot_hash,
    bf_queried,
    idx_bf_uncorrectable,
    idx_bf_short_nh,
    idx_bf_short_len,
    idx_bf_short_valid,
    req_bf_prefix,
    req_bf_family,
    req_bf_slot
  };

  jl_bf_buf #(
      .WIDTH(REC_W),
      .SLICE(290)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bf_in_valid),
      .in_data  (bf_rec),
      .out_valid(bf_head_valid),
      .out_take (bf_take),
      .out_data (bf_head),
      .count    (bf_buf_count)
  );

  // issue
  wire                        bf_ra_ready;
  wire [           RA_AW-1:0] bf_ra_id;
  wire [           NPORT-1:0] bf_stg_valid;
  wire [NPORT*BF_WORD_AW-1:0] bf_stg_word;
  wire [    NPORT*BITS_W-1:0] bf_stg_bits;
  wire [     NPORT*TAG_W-1:0] bf_stg_tag;
  wire [     JL_BF_BANKS-1:0] bf_freed;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   JL_BF_BANKS*4-1:0] bf_space;
  /* verilator lint_on UNUSEDSIGNAL */

  // further passes: one replay at a time, its slots held until the window takes them
  wire              bf_rp_push;
  wire              bf_rp_ready;
  wire              bf_rp_valid;
  wire [  RP_W-1:0] bf_rp_head;
  wire              bf_rp_pop;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       1:0] bf_rp_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg               bf_rp_wait_q;
  reg               bf_cont_valid_q;
  reg  [NPASS*JL_H_BF_W-1:0] bf_cont_hash_q;
  reg  [     NPASS-1:0] bf_cont_svalid_q;
  reg  [     RA_AW-1:0] bf_cont_id_q;
  wire              bf_cont_take;
  wire              bf_take_ok;
  wire [     RA_AW-1:0] bf_rp_base;
  wire [       2:0] bf_rp_span;
  wire              bf_rp_last;
  // the pass number widened past the entry width, of which the low bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RA_AW+2:0]  bf_rp_pass_w = {{RA_AW{1'b0}}, bf_rp_pass_q};
  /* verilator lint_on UNUSEDSIGNAL */

  // a lookup that needs further passes waits for room in the replay queue
  assign bf_take_ok = bf_ra_ready && (bf_head[REC_SPAN+:3] <= 3'd2 || bf_rp_ready);
  assign bf_rp_push = bf_take && bf_head[REC_SPAN+:3] > 3'd2;

  jl_fifo #(
      .WIDTH(RP_W),
      .DEPTH(RP_DEPTH),
      .AW   (1)
  ) u_replay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bf_rp_push),
      .in_ready (bf_rp_ready),
      .in_data  ({
        bf_head[REC_SPAN+:3],
        bf_ra_id,
        bf_head[REC_QUERIED+:JL_NLONG],
        bf_head[REC_CTX+CX_FAM],
        bf_head[REC_CTX+CX_PFX+:64]
      }),
      .out_valid(bf_rp_valid),
      .out_ready(bf_rp_pop),
      .out_data (bf_rp_head),
      .count    (bf_rp_count)
  );

  assign bf_rp_queried = bf_rp_head[65+:JL_NLONG];
  assign bf_rp_base = bf_rp_head[65+JL_NLONG+:RA_AW];
  assign bf_rp_span = bf_rp_head[65+JL_NLONG+RA_AW+:3];
  assign bf_rp_last = (bf_rp_pass_q + 3'd1 == bf_rp_span);
  assign bf_rp_pop = req_bf_replay && bf_rp_last;

  // Replay requests. The request unit takes a request in the cycle it is
  // raised and returns the hashes four cycles later on the descriptor bus.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_req_replay_valid <= 1'b0;
      bf_rp_wait_q        <= 1'b0;
      bf_rp_pass_q        <= 3'd2;
      bf_cont_valid_q     <= 1'b0;
    end else begin
      bf_req_replay_valid <= bf_rp_valid && !bf_rp_wait_q && !bf_req_replay_valid &&
          !bf_cont_valid_q;
      if (bf_req_replay_valid) begin
        bf_rp_wait_q <= 1'b1;
      end else if (req_bf_replay) begin
        bf_rp_wait_q <= 1'b0;
      end
      if (req_bf_replay) begin
        bf_rp_pass_q <= bf_rp_last ? 3'd2 : bf_rp_pass_q + 3'd1;
      end
      if (req_bf_replay) begin
        bf_cont_valid_q <= 1'b1;
      end else if (bf_cont_take) begin
        bf_cont_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    bf_req_replay_family <= bf_rp_head[64];
    bf_req_replay_prefix <= bf_rp_head[0+:64];
    if (req_bf_replay) begin
      bf_cont_hash_q   <= bf_slot_hash[0+:NPASS*JL_H_BF_W];
      bf_cont_svalid_q <= bf_slot_valid[0+:NPASS];
      bf_cont_id_q     <= bf_rp_base + bf_rp_pass_w[RA_AW-1:0];
    end
  end

  jl_bf_issue #(
      .BF_WORD_AW(BF_WORD_AW),
      .RA_AW     (RA_AW)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (bf_head_valid),
      .in_slot_hash (bf_head[REC_HASH+:NSLOT*JL_H_BF_W]),
      .in_slot_valid(bf_head[REC_SVALID+:NSLOT]),
      .ra_ready       (bf_take_ok),
      .ra_id          (bf_ra_id),
      .in_take        (bf_take),
      .cont_valid     (bf_cont_valid_q),
      .cont_slot_hash (bf_cont_hash_q),
      .cont_slot_valid(bf_cont_svalid_q),
      .cont_id        (bf_cont_id_q),
      .cont_take      (bf_cont_take),
      .bank_freed   (bf_freed),
      .stg_valid_q  (bf_stg_valid),
      .stg_word_q   (bf_stg_word),
      .stg_bits_q   (bf_stg_bits),
      .stg_tag_q    (bf_stg_tag),
      .space        (bf_space)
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
  wire [                  NANS-1:0] bf_ans_valid;
  wire [                  NANS-1:0] bf_ans_pos;
  wire [            NANS*TAG_W-1:0] bf_ans_tag;
  wire [           JL_BF_BANKS-1:0] bf_perr;
  wire [JL_BF_BANKS*BF_WORD_AW-1:0] bf_perr_word;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    JL_BF_BANKS*QDEPTH-1:0] bf_occupied;
  wire [    JL_BF_BANKS*QDEPTH-1:0] bf_read_state;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar gb;
  generate
    for (gb = 0; gb < JL_BF_BANKS; gb = gb + 1) begin : g_bank
      wire                  ram_en;
      wire                  ram_we;
      wire [BF_WORD_AW-1:0] ram_addr;
      wire [     RAM_W-1:0] ram_wdata;
      wire [     RAM_W-1:0] ram_rdata;

      jl_bf_bank #(
          .BF_WORD_AW(BF_WORD_AW),
          .TAG_W     (TAG_W)
      ) u_queue (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_valid   (bf_stg_valid[gb*2+:2]),
          .in_word    (bf_stg_word[gb*2*BF_WORD_AW+:2*BF_WORD_AW]),
          .in_bits    (bf_stg_bits[gb*2*BITS_W+:2*BITS_W]),
          .in_tag     (bf_stg_tag[gb*2*TAG_W+:2*TAG_W]),
          .wr_req     (bf_wr_active && (upd_bf_wr_bank == gb)),
          .wr_urgent  (bf_wr_urgent),
          .wr_word    (upd_bf_wr_word),
          .wr_data    (upd_bf_wr_data),
          .wr_claim   (bf_wr_claim[gb]),
          .init_go    (bf_init_go),
          .init_addr  (bf_init_addr_q),
          .ram_en     (ram_en),
          .ram_we     (ram_we),
          .ram_addr   (ram_addr),
          .ram_wdata  (ram_wdata),
          .ram_rdata  (ram_rdata),
          .ans_valid_q(bf_ans_valid[gb]),
          .ans_pos_q  (bf_ans_pos[gb]),
          .ans_tag_q  (bf_ans_tag[gb*TAG_W+:TAG_W]),
          .freed_q    (bf_freed[gb]),
          .perr_q     (bf_perr[gb]),
          .perr_word_q(bf_perr_word[gb*BF_WORD_AW+:BF_WORD_AW]),
          .occupied   (bf_occupied[gb*QDEPTH+:QDEPTH]),
          .read_state (bf_read_state[gb*QDEPTH+:QDEPTH])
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
  wire [          6:0] bf_rel_credit;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      RA_AW:0] bf_ra_occupancy;
  wire [(1<<RA_AW)*NPASS-1:0] bf_ra_pending;
  wire                        bf_ra_pair;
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
      .alloc_queried      (bf_head[REC_QUERIED+:JL_NLONG]),
      .alloc_slot_valid   (bf_head[REC_SVALID+:NPASS]),
      .alloc_follow       (bf_head[REC_FOLLOW]),
      .alloc_span         (bf_head[REC_SPAN+:3]),
      .alloc_total        (bf_head[REC_TOTAL+:6]),
      .alloc_ready        (bf_ra_ready),
      .alloc_id           (bf_ra_id),
      .ans_valid          (bf_ans_valid),
      .ans_pos            (bf_ans_pos),
      .ans_tag            (bf_ans_tag),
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
      .occupancy          (bf_ra_occupancy),
      .pair               (bf_ra_pair),
      .pending            (bf_ra_pending)
  );

  assign bf_stat_bypass = bf_rob_valid;

  // Buffer and probe-work credits. Two releases and an arrival can return
  // more than the port carries in one cycle, so the excess waits a cycle.
  reg  [7:0] bf_credit_owed_q;
  wire [8:0] bf_credit_sum;
  wire       bf_credit_over;

  assign bf_credit_sum = {2'b00, bf_pack_credit} + {2'b00, bf_rel_credit} + {1'b0, bf_credit_owed_q};
  assign bf_credit_over = (bf_credit_sum > 9'd127);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_req_buf_free    <= 1'b0;
      bf_req_pcredit_ret <= 7'd0;
      bf_credit_owed_q   <= 8'd0;
    end else begin
      bf_req_buf_free    <= bf_take;
      bf_req_pcredit_ret <= bf_credit_over ? 7'd127 : bf_credit_sum[6:0];
      bf_credit_owed_q   <= bf_credit_over ? bf_credit_sum[7:0] - 8'd127 : 8'd0;
    end
  end

  // parity log and repair reports
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            2:0] bf_perr_count;
  wire [JL_BF_BANKS-1:0] bf_perr_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  jl_bf_perr #(
      .BF_WORD_AW(BF_WORD_AW)
  ) u_perr (
      .clk        (clk),
      .rst_n      (rst_n),
      .perr       (bf_perr),
      .perr_word  (bf_perr_word),
      .err_valid  (bf_err_valid),
      .err_rec    (bf_err_rec),
      .err_drops  (bf_err_drops),
      .rep_valid  (bf_upd_perr_valid),
      .rep_ready  (upd_bf_perr_ready),
      .rep_bank   (bf_upd_perr_bank),
      .rep_word   (bf_upd_perr_word),
      .rep_count  (bf_perr_count),
      .rep_pending(bf_perr_pending)
  );

  // Query statistics. A follower's lengths count as queries, answered by
  // its leader's reads, so the count does not depend on the traffic's order.
  reg [8*4-1:0] bf_query_grp;
  reg [8*4-1:0] bf_query_grp_q;
  reg [    3:0] bf_query_acc;
  reg [    6:0] bf_query_sum;
  reg [    5:0] bf_borrowed_q;

  always @* begin
    for (g = 0; g < 8; g = g + 1) begin
      bf_query_acc = 4'd0;
      for (k = 0; k < 8; k = k + 1) begin
        bf_query_acc = bf_query_acc + {3'b000, bf_stg_valid[g*8+k]};
      end
      bf_query_grp[g*4+:4] = bf_query_acc;
    end
    bf_query_sum = {1'b0, bf_borrowed_q};
    for (g = 0; g < 8; g = g + 1) begin
      bf_query_sum = bf_query_sum + {3'b000, bf_query_grp_q[g*4+:4]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_query_grp_q  <= 32'd0;
      bf_borrowed_q   <= 6'd0;
      bf_stat_queries <= 7'd0;
    end else begin
      bf_query_grp_q  <= bf_query_grp;
      bf_borrowed_q   <= (bf_take && bf_head[REC_FOLLOW]) ? bf_head[REC_TOTAL+:6] : 6'd0;
      bf_stat_queries <= bf_query_sum;
    end
  end

endmodule

// Filter stage. Every queried length of a lookup becomes one query, and the
// queries of all lookups form one stream, longest length first within a
// lookup, cut into 32 lanes. Each lane issues its head to the head's bank,
// a single-port RAM of 64-bit words with even parity, which reads one word a
// cycle for every query waiting on it. The answers are collected per lookup
// in arrival order, and up to two lookups a cycle leave, each on the port of
// its slot's parity: to jl_prb when a length tested positive, or to jl_rob
// when none did. A lookup that repeats the one before it issues no query and
// takes that lookup's answers.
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
    input wire               idx_bf_valid,
    input wire               idx_bf_short_valid,
    input wire [        4:0] idx_bf_short_len,
    input wire [       19:0] idx_bf_short_nh,
    input wire [       47:0] idx_bf_mask,
    input wire               idx_bf_uncorrectable,

    output reg [6:0] bf_req_pcredit_ret,
    output reg [8:0] bf_req_qcredit_ret,
    output reg [3:0] bf_req_ecredit_ret,

    output wire        bf_prb0_valid,
    output wire [ 6:0] bf_prb0_slot,
    output wire        bf_prb0_family,
    output wire [63:0] bf_prb0_prefix,
    output wire [47:0] bf_prb0_pos,
    output wire        bf_prb0_short_valid,
    output wire [ 4:0] bf_prb0_short_len,
    output wire [19:0] bf_prb0_short_nh,
    output wire        bf_prb1_valid,
    output wire [ 6:0] bf_prb1_slot,
    output wire        bf_prb1_family,
    output wire [63:0] bf_prb1_prefix,
    output wire [47:0] bf_prb1_pos,
    output wire        bf_prb1_short_valid,
    output wire [ 4:0] bf_prb1_short_len,
    output wire [19:0] bf_prb1_short_nh,

    output wire        bf_rob0_valid,
    output wire [ 6:0] bf_rob0_slot,
    output wire [ 1:0] bf_rob0_kind,
    output wire [19:0] bf_rob0_nh,
    output wire [ 6:0] bf_rob0_len,
    output wire        bf_rob1_valid,
    output wire [ 6:0] bf_rob1_slot,
    output wire [ 1:0] bf_rob1_kind,
    output wire [19:0] bf_rob1_nh,
    output wire [ 6:0] bf_rob1_len,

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
    output reg  [1:0] bf_stat_bypass
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // unit sizes
  localparam RA_AW = JL_BF_RA_AW;
  localparam RA_DEPTH = 1 << RA_AW;
  localparam TAG_W = RA_AW + JL_BF_RA_SLOT_W;
  localparam QUERY_W = JL_BF_QUERY_W;
  localparam LANES = JL_BF_LANES;
  localparam NPORT = 2 * JL_BF_BANKS;
  localparam NANS = JL_BF_BANKS;
  localparam QDEPTH = JL_BF_QDEPTH;
  localparam SPACE_W = 3;
  localparam COUNT_W = 5;
  localparam BITS_W = JL_BF_K * JL_BF_BIT_W;
  localparam RAM_W = JL_BF_WORD_W + 1;
  localparam WORDS = 1 << BF_WORD_AW;
  localparam [BF_WORD_AW-1:0] LAST_WORD = WORDS - 1;
  localparam CTX_W = 99;
  localparam ABOVE_W = 36;

  // engine port states
  localparam [1:0] INIT_IDLE = 2'd0;
  localparam [1:0] INIT_RUN = 2'd1;
  localparam [1:0] INIT_FLUSH = 2'd2;
  localparam [1:0] INIT_HOLD = 2'd3;
  localparam [1:0] WR_IDLE = 2'd0;
  localparam [1:0] WR_WRITE = 2'd1;
  localparam [1:0] WR_HOLD = 2'd2;
  localparam [1:0] WR_GUARD = 2'd3;
  localparam WAIT_W = 5;
  localparam [WAIT_W-1:0] WAIT_LIMIT = JL_HOLD_WAIT;

  integer                       g;
  integer                       k;

  // pack register
  wire                          bf_in_valid;
  wire                          bf_pk_valid;
  wire    [        2*LANES-1:0] bf_pk_query_valid;
  wire    [2*LANES*QUERY_W-1:0] bf_pk_query;
  wire    [    JL_BF_POS_W-1:0] bf_pk_wpos;
  wire    [          RA_AW-1:0] bf_pk_entry;
  wire    [                2:0] bf_pk_span;
  wire    [                5:0] bf_pk_total;
  wire                          bf_pk_follow;
  wire    [       JL_NLONG-1:0] bf_pk_queried;
  wire    [          CTX_W-1:0] bf_pk_ctx;
  // the positive-length stages count the groups from the mask themselves
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [        ABOVE_W-1:0] bf_pk_group_above;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [                6:0] bf_pk_pcredit;
  wire    [                5:0] bf_pk_qcredit;
  wire    [                1:0] bf_pk_ecredit;

  assign bf_in_valid = req_bf_valid && idx_bf_valid;

  jl_bf_pack #(
      .RA_AW(RA_AW),
      .POS_W(JL_BF_POS_W)
  ) u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (bf_in_valid),
      .in_slot         (req_bf_slot),
      .in_family       (req_bf_family),
      .in_prefix       (req_bf_prefix),
      .in_hash         (req_bf_hash),
      .in_same         (req_bf_same),
      .in_mask         (idx_bf_mask),
      .in_uncorrectable(idx_bf_uncorrectable),
      .in_short_valid  (idx_bf_short_valid),
      .in_short_len    (idx_bf_short_len),
      .in_short_nh     (idx_bf_short_nh),
      .pk_valid_q      (bf_pk_valid),
      .pk_query_valid_q(bf_pk_query_valid),
      .pk_query_q      (bf_pk_query),
      .pk_wpos_q       (bf_pk_wpos),
      .pk_entry_q      (bf_pk_entry),
      .pk_span_q       (bf_pk_span),
      .pk_total_q      (bf_pk_total),
      .pk_follow_q     (bf_pk_follow),
      .pk_queried_q    (bf_pk_queried),
      .pk_ctx_q        (bf_pk_ctx),
      .pk_group_above_q(bf_pk_group_above),
      .pk_pcredit_q    (bf_pk_pcredit),
      .pk_qcredit      (bf_pk_qcredit),
      .pk_ecredit      (bf_pk_ecredit)
  );

  // lanes
  wire [             LANES-1:0] bf_head_valid;
  wire [     LANES*QUERY_W-1:0] bf_head_query;
  wire [LANES*JL_BF_BANK_W-1:0] bf_head_bank;
  wire [             LANES-1:0] bf_head_pop;
  wire [                   4:0] bf_oldest_lane;
  // the lanes' own return is read by the checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                   8:0] bf_lane_qcredit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                   8:0] bf_qcredit_sum;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     LANES*COUNT_W-1:0] bf_lane_count;
  /* verilator lint_on UNUSEDSIGNAL */

  jl_bf_lanes #(
      .ROWS (JL_BF_LANE_ROWS),
      .POS_W(JL_BF_POS_W)
  ) u_lanes (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_load      (bf_pk_valid),
      .in_valid     (bf_pk_query_valid),
      .in_query     (bf_pk_query),
      .in_wpos      (bf_pk_wpos),
      .head_valid   (bf_head_valid),
      .head_query   (bf_head_query),
      .head_bank    (bf_head_bank),
      .head_pop     (bf_head_pop),
      .oldest_lane_q(bf_oldest_lane),
      .qcredit_ret  (bf_lane_qcredit),
      .in_credit    (bf_pk_qcredit),
      .credit_sum   (bf_qcredit_sum),
      .lane_count   (bf_lane_count)
  );

  // issue
  wire [              NPORT-1:0] bf_stg_valid;
  wire [   NPORT*BF_WORD_AW-1:0] bf_stg_word;
  wire [       NPORT*BITS_W-1:0] bf_stg_bits;
  wire [        NPORT*TAG_W-1:0] bf_stg_tag;
  wire [        JL_BF_BANKS-1:0] bf_freed;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JL_BF_BANKS*SPACE_W-1:0] bf_space;
  /* verilator lint_on UNUSEDSIGNAL */

  jl_bf_issue #(
      .BF_WORD_AW(BF_WORD_AW),
      .TAG_W     (TAG_W),
      .QDEPTH    (QDEPTH)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_valid (bf_head_valid),
      .head_query (bf_head_query),
      .head_bank  (bf_head_bank),
      .oldest_lane(bf_oldest_lane),
      .head_pop   (bf_head_pop),
      .bank_freed (bf_freed),
      .stg_valid_q(bf_stg_valid),
      .stg_word_q (bf_stg_word),
      .stg_bits_q (bf_stg_bits),
      .stg_tag_q  (bf_stg_tag),
      .space      (bf_space)
  );

  // Engine init. The words are written through the write copies below,
  // which hold the address of the next cycle and zero data, and every bank
  // takes them at once, so that the RAM pins see only the copies.
  reg  [           1:0] bf_init_state_q;
  reg  [BF_WORD_AW-1:0] bf_init_addr_q;
  reg                   bf_init_wr_q;
  wire                  bf_init_start;
  wire                  bf_init_load;
  wire [BF_WORD_AW-1:0] bf_init_next;

  assign bf_init_start = (bf_init_state_q == INIT_IDLE) && upd_bf_init_req;
  assign bf_init_load = bf_init_start ||
      ((bf_init_state_q == INIT_RUN) && (bf_init_addr_q != LAST_WORD));
  assign bf_init_next = bf_init_start ? {BF_WORD_AW{1'b0}} : bf_init_addr_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_init_state_q  <= INIT_IDLE;
      bf_init_addr_q   <= {BF_WORD_AW{1'b0}};
      bf_init_wr_q     <= 1'b0;
      bf_upd_init_done <= 1'b0;
    end else begin
      bf_init_wr_q     <= bf_init_load;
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

  // Engine word writes. A write is first loaded into the copy of its group
  // of banks (one bank a group as set in the constants), so that each copy
  // of the word and data, and the parity tree behind it, drives only the
  // RAMs of its group. The other copies keep their contents, which also
  // keeps them apart in synthesis. The request may still be up in the cycle
  // after done, so that cycle takes no write. While no write is pending, the
  // copy of the requested bank follows the request's word and data whatever
  // the request level, so the late request bit only sets the pending flag;
  // a copy is read only while pending.
  localparam WR_GROUPS = JL_BF_BANKS >> JL_BF_WR_GROUP_AW;
  localparam WR_GROUP_W = JL_BF_BANK_W - JL_BF_WR_GROUP_AW;

  reg  [                       1:0] bf_wr_state_q;
  reg  [                WAIT_W-1:0] bf_wr_wait_q;
  reg  [             WR_GROUPS-1:0] bf_wr_pend_q;
  reg  [          JL_BF_BANK_W-1:0] bf_wr_bank_q;
  reg  [  WR_GROUPS*BF_WORD_AW-1:0] bf_wr_word_q;
  reg  [WR_GROUPS*JL_BF_WORD_W-1:0] bf_wr_data_q;
  wire                              bf_wr_open;
  wire                              bf_wr_take;
  wire                              bf_wr_urgent;
  wire [           JL_BF_BANKS-1:0] bf_wr_claim;
  wire                              bf_wr_claimed;

  assign bf_wr_open = (bf_wr_state_q == WR_IDLE) && (bf_wr_pend_q == {WR_GROUPS{1'b0}}) &&
      (bf_init_state_q == INIT_IDLE);
  assign bf_wr_take = upd_bf_wr_req && bf_wr_open;
  assign bf_wr_urgent = (bf_wr_wait_q >= WAIT_LIMIT);
  assign bf_wr_claimed = (bf_wr_claim != {JL_BF_BANKS{1'b0}}) && !bf_init_wr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_wr_state_q  <= WR_IDLE;
      bf_wr_wait_q   <= {WAIT_W{1'b0}};
      bf_wr_pend_q   <= {WR_GROUPS{1'b0}};
      bf_upd_wr_done <= 1'b0;
    end else begin
      bf_upd_wr_done <= (bf_wr_state_q == WR_WRITE);
      for (g = 0; g < WR_GROUPS; g = g + 1) begin
        if (bf_wr_take && (upd_bf_wr_bank[JL_BF_BANK_W-1-:WR_GROUP_W] == g[WR_GROUP_W-1:0])) begin
          bf_wr_pend_q[g] <= 1'b1;
        end else if (bf_wr_claimed) begin
          bf_wr_pend_q[g] <= 1'b0;
        end
      end
      case (bf_wr_state_q)
        WR_IDLE: begin
          if (bf_wr_claimed) begin
            bf_wr_state_q <= WR_WRITE;
            bf_wr_wait_q  <= {WAIT_W{1'b0}};
          end else if ((bf_wr_pend_q != {WR_GROUPS{1'b0}}) && !bf_wr_urgent) begin
            bf_wr_wait_q <= bf_wr_wait_q + 1'b1;
          end
        end
        WR_WRITE: bf_wr_state_q <= WR_HOLD;
        WR_HOLD:  bf_wr_state_q <= WR_GUARD;
        WR_GUARD: bf_wr_state_q <= WR_IDLE;
        default:  bf_wr_state_q <= WR_IDLE;
      endcase
    end
  end

  // write copies, read only while pending
  always @(posedge clk) begin
    if (bf_wr_take) begin
      bf_wr_bank_q <= upd_bf_wr_bank;
    end
    for (g = 0; g < WR_GROUPS; g = g + 1) begin
      if (bf_init_load) begin
        bf_wr_word_q[g*BF_WORD_AW+:BF_WORD_AW] <= bf_init_next;
        bf_wr_data_q[g*JL_BF_WORD_W+:JL_BF_WORD_W] <= {JL_BF_WORD_W{1'b0}};
      end else if (bf_wr_open && (upd_bf_wr_bank[JL_BF_BANK_W-1-:WR_GROUP_W] == g[WR_GROUP_W-1:0])) begin
        bf_wr_word_q[g*BF_WORD_AW+:BF_WORD_AW] <= upd_bf_wr_word;
        bf_wr_data_q[g*JL_BF_WORD_W+:JL_BF_WORD_W] <= upd_bf_wr_data;
      end
    end
  end

  // banks
  wire [                  NANS-1:0] bf_ans_valid;
  wire [                  NANS-1:0] bf_ans_pos;
  wire [                  NANS-1:0] bf_ans_take;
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
          .TAG_W     (TAG_W),
          .DEPTH     (QDEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(bf_stg_valid[gb*2+:2]),
          .in_word(bf_stg_word[gb*2*BF_WORD_AW+:2*BF_WORD_AW]),
          .in_bits(bf_stg_bits[gb*2*BITS_W+:2*BITS_W]),
          .in_tag(bf_stg_tag[gb*2*TAG_W+:2*TAG_W]),
          .wr_req(bf_init_wr_q || (bf_wr_pend_q[gb>>JL_BF_WR_GROUP_AW] && (bf_wr_bank_q == gb))),
          .wr_urgent(bf_wr_urgent || bf_init_wr_q),
          .wr_word(bf_wr_word_q[(gb>>JL_BF_WR_GROUP_AW)*BF_WORD_AW+:BF_WORD_AW]),
          .wr_data(bf_wr_data_q[(gb>>JL_BF_WR_GROUP_AW)*JL_BF_WORD_W+:JL_BF_WORD_W]),
          .wr_claim(bf_wr_claim[gb]),
          .init_go(1'b0),
          .init_addr({BF_WORD_AW{1'b0}}),
          .ram_en(ram_en),
          .ram_we(ram_we),
          .ram_addr(ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(ram_rdata),
          .ans_valid_q(bf_ans_valid[gb]),
          .ans_pos_q(bf_ans_pos[gb]),
          .ans_tag_q(bf_ans_tag[gb*TAG_W+:TAG_W]),
          .ans_take(bf_ans_take[gb]),
          .freed_q(bf_freed[gb]),
          .perr_q(bf_perr[gb]),
          .perr_word_q(bf_perr_word[gb*BF_WORD_AW+:BF_WORD_AW]),
          .occupied(bf_occupied[gb*QDEPTH+:QDEPTH]),
          .read_state(bf_read_state[gb*QDEPTH+:QDEPTH])
      );

      jl_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(RAM_W),
          .AW   (BF_WORD_AW)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );
    end
  endgenerate

  // reassembly
  wire [           6:0] bf_rel_credit;
  wire [           5:0] bf_neg_credit;
  wire [           3:0] bf_rel_ecredit;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       RA_AW:0] bf_ra_occupancy;
  wire [RA_DEPTH*5-1:0] bf_ra_open;
  wire                  bf_ra_pair;
  /* verilator lint_on UNUSEDSIGNAL */

  jl_bf_reasm #(
      .RA_AW(RA_AW)
  ) u_reasm (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (bf_pk_valid),
      .alloc_entry       (bf_pk_entry),
      .alloc_span        (bf_pk_span),
      .alloc_total       (bf_pk_total),
      .alloc_follow      (bf_pk_follow),
      .alloc_queried     (bf_pk_queried),
      .alloc_ctx         (bf_pk_ctx),
      .ans_valid         (bf_ans_valid),
      .ans_pos           (bf_ans_pos),
      .ans_tag           (bf_ans_tag),
      .ans_take          (bf_ans_take),
      .prb0_valid_q      (bf_prb0_valid),
      .prb0_slot_q       (bf_prb0_slot),
      .prb0_family_q     (bf_prb0_family),
      .prb0_prefix_q     (bf_prb0_prefix),
      .prb0_pos_q        (bf_prb0_pos),
      .prb0_short_valid_q(bf_prb0_short_valid),
      .prb0_short_len_q  (bf_prb0_short_len),
      .prb0_short_nh_q   (bf_prb0_short_nh),
      .prb1_valid_q      (bf_prb1_valid),
      .prb1_slot_q       (bf_prb1_slot),
      .prb1_family_q     (bf_prb1_family),
      .prb1_prefix_q     (bf_prb1_prefix),
      .prb1_pos_q        (bf_prb1_pos),
      .prb1_short_valid_q(bf_prb1_short_valid),
      .prb1_short_len_q  (bf_prb1_short_len),
      .prb1_short_nh_q   (bf_prb1_short_nh),
      .rob0_valid_q      (bf_rob0_valid),
      .rob0_slot_q       (bf_rob0_slot),
      .rob0_kind_q       (bf_rob0_kind),
      .rob0_nh_q         (bf_rob0_nh),
      .rob0_len_q        (bf_rob0_len),
      .rob1_valid_q      (bf_rob1_valid),
      .rob1_slot_q       (bf_rob1_slot),
      .rob1_kind_q       (bf_rob1_kind),
      .rob1_nh_q         (bf_rob1_nh),
      .rob1_len_q        (bf_rob1_len),
      .credit_ret        (bf_rel_credit),
      .neg_credit_q      (bf_neg_credit),
      .ecredit_ret       (bf_rel_ecredit),
      .stat_positives_q  (bf_stat_positives),
      .occupancy         (bf_ra_occupancy),
      .pair              (bf_ra_pair),
      .open_count        (bf_ra_open)
  );

  // Bypass statistic, registered to start the port from flops. It counts a
  // cycle after the lookups leave on the jl_rob ports.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_stat_bypass <= 2'd0;
    end else begin
      bf_stat_bypass <= {1'b0, bf_rob0_valid} + {1'b0, bf_rob1_valid};
    end
  end

  // Credit returns, registered once. The query and entry surpluses of the
  // arriving lookup, the lanes' return, the release returns and the count of
  // the last cycle's negative answers are summed in the cycle they are
  // known, because every register on the credit loop holds each reservation
  // a cycle longer. One cycle can return up to 176 probe-work credits, more
  // than the port carries, so the excess waits in a carry that can hold the
  // whole pool.
  localparam CARRY_W = 10;
  localparam [CARRY_W-1:0] PRET_MAX = 10'd127;

  reg  [CARRY_W-1:0] bf_pcredit_carry_q;
  wire [CARRY_W-1:0] bf_pcredit_sum;
  wire               bf_pcredit_over;

  assign bf_pcredit_sum = {3'b000, bf_pk_pcredit} + {3'b000, bf_rel_credit} +
      {4'b0000, bf_neg_credit} + bf_pcredit_carry_q;
  assign bf_pcredit_over = (bf_pcredit_sum > PRET_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_req_pcredit_ret <= 7'd0;
      bf_req_qcredit_ret <= 9'd0;
      bf_req_ecredit_ret <= 4'd0;
      bf_pcredit_carry_q <= {CARRY_W{1'b0}};
    end else begin
      bf_req_pcredit_ret <= bf_pcredit_over ? PRET_MAX[6:0] : bf_pcredit_sum[6:0];
      bf_pcredit_carry_q <= bf_pcredit_over ? bf_pcredit_sum - PRET_MAX : {CARRY_W{1'b0}};
      bf_req_qcredit_ret <= bf_qcredit_sum;
      bf_req_ecredit_ret <= {2'b00, bf_pk_ecredit} + bf_rel_ecredit;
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
      bf_borrowed_q   <= (bf_pk_valid && bf_pk_follow) ? bf_pk_total : 6'd0;
      bf_stat_queries <= bf_query_sum;
    end
  end

endmodule

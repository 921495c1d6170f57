// Reassembly of each lookup's filter answers, in arrival order. A lookup
// takes span adjacent entries of sixteen slots in a ring, with its record and
// a valid bit in the first, and the answer ports clear pending and set
// positive bits by tag. Every entry is judged as if it were the head, with
// the lookup after it, so the oldest lookup and the next one leave in the
// cycle both are complete by single-bit selects of the head. Each goes to the
// port of its slot's parity: to jl_rob from the release register, or to
// jl_prb through that port's positive-length stage.
module jl_bf_reasm #(
    parameter RA_AW = 6
) (
    input wire clk,
    input wire rst_n,

    input wire             alloc_valid,
    input wire [RA_AW-1:0] alloc_entry,
    input wire [      2:0] alloc_span,
    input wire [      5:0] alloc_total,
    input wire             alloc_follow,
    input wire [     47:0] alloc_queried,
    input wire [     35:0] alloc_group_above,
    input wire [     98:0] alloc_ctx,

    input wire [              31:0] ans_valid,
    input wire [              31:0] ans_pos,
    input wire [(32*(RA_AW+4))-1:0] ans_tag,

    output reg        prb0_valid_q,
    output reg [ 6:0] prb0_slot_q,
    output reg        prb0_family_q,
    output reg [63:0] prb0_prefix_q,
    output reg [47:0] prb0_pos_q,
    output reg        prb0_short_valid_q,
    output reg [ 4:0] prb0_short_len_q,
    output reg [19:0] prb0_short_nh_q,
    output reg        prb1_valid_q,
    output reg [ 6:0] prb1_slot_q,
    output reg        prb1_family_q,
    output reg [63:0] prb1_prefix_q,
    output reg [47:0] prb1_pos_q,
    output reg        prb1_short_valid_q,
    output reg [ 4:0] prb1_short_len_q,
    output reg [19:0] prb1_short_nh_q,

    output reg        rob0_valid_q,
    output reg [ 6:0] rob0_slot_q,
    output reg [ 1:0] rob0_kind_q,
    output reg [19:0] rob0_nh_q,
    output reg [ 6:0] rob0_len_q,
    output reg        rob1_valid_q,
    output reg [ 6:0] rob1_slot_q,
    output reg [ 1:0] rob1_kind_q,
    output reg [19:0] rob1_nh_q,
    output reg [ 6:0] rob1_len_q,

    output reg  [                6:0] credit_ret,
    output reg  [                3:0] ecredit_ret,
    output reg  [                6:0] stat_positives_q,
    output wire [            RA_AW:0] occupancy,
    output wire                       pair,
    output wire [((1<<RA_AW)*16)-1:0] pending
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 1 << RA_AW;
  localparam NSLOT = JL_BF_RA_SLOTS;
  localparam SLOT_W = JL_BF_RA_SLOT_W;
  localparam TAG_W = RA_AW + SLOT_W;
  localparam NANS = 32;
  localparam MAX_SPAN = JL_BF_MAX_SPAN;
  localparam SPAN_W = 2;
  localparam ABOVE_W = 36;
  localparam TOTAL_W = 6;
  localparam NPORT = 2;

  // context fields
  localparam CTX_W = 99;
  localparam CX_SLOT = 0;
  localparam CX_FAM = 7;
  localparam CX_PFX = 8;
  localparam CX_SV = 72;
  localparam CX_SLEN = 73;
  localparam CX_SNH = 78;
  localparam CX_UNC = 98;

  // jl_rob result of a lookup sent there: kind, next hop and length
  localparam ROB_W = JL_KIND_W + JL_NH_W + JL_LEN_W;

  function [ROB_W-1:0] rob_fields;
    input [CTX_W-1:0] ctx;
    begin
      if (ctx[CX_UNC]) begin
        rob_fields = {JL_KIND_ERROR, {JL_NH_W{1'b0}}, {JL_LEN_W{1'b0}}};
      end else if (ctx[CX_SV]) begin
        rob_fields = {JL_KIND_MATCH, ctx[CX_SNH+:20], 2'b00, ctx[CX_SLEN+:5]};
      end else begin
        rob_fields = {JL_KIND_DEFAULT, {JL_NH_W{1'b0}}, {JL_LEN_W{1'b0}}};
      end
    end
  endfunction

  integer                      a;
  integer                      e;
  integer                      j;
  integer                      p;
  integer                      s;

  // ring pointers; the head also one-hot
  reg     [           RA_AW:0] ra_head_q;
  reg     [           RA_AW:0] ra_tail_q;
  reg     [         DEPTH-1:0] ra_head_oh_q;

  // slot state
  reg     [   DEPTH*NSLOT-1:0] ra_pend_q;
  reg     [   DEPTH*NSLOT-1:0] ra_spos_q;

  // lookup records, in the first entry of each lookup
  reg     [         DEPTH-1:0] ra_valid_q;
  reg     [   DEPTH*CTX_W-1:0] ra_ctx_q;
  reg     [DEPTH*JL_NLONG-1:0] ra_queried_q;
  reg     [ DEPTH*ABOVE_W-1:0] ra_above_q;
  reg     [ DEPTH*TOTAL_W-1:0] ra_total_q;
  reg     [  DEPTH*SPAN_W-1:0] ra_span_q;
  reg     [         DEPTH-1:0] ra_follow_q;

  // positive slots by rank of the lookup released last
  reg     [      JL_NLONG-1:0] ra_last_spos_q;

  wire                         ra_empty;

  assign ra_empty  = !(|(ra_head_oh_q & ra_valid_q));
  assign occupancy = ra_tail_q - ra_head_q;
  assign pending   = ra_pend_q;

  // answers of every bank, by entry and slot
  reg [DEPTH*NSLOT-1:0] ra_hit;
  reg [DEPTH*NSLOT-1:0] ra_set;

  always @* begin
    ra_hit = {(DEPTH * NSLOT) {1'b0}};
    ra_set = {(DEPTH * NSLOT) {1'b0}};
    for (a = 0; a < NANS; a = a + 1) begin
      if (ans_valid[a]) begin
        ra_hit[ans_tag[a*TAG_W+:TAG_W]] = 1'b1;
        if (ans_pos[a]) begin
          ra_set[ans_tag[a*TAG_W+:TAG_W]] = 1'b1;
        end
      end
    end
  end

  // slot state after this cycle's answers
  reg [DEPTH*NSLOT-1:0] ra_pend_now;
  reg [DEPTH*NSLOT-1:0] ra_spos_now;
  reg [      DEPTH-1:0] ra_clear;

  always @* begin
    ra_pend_now = ra_pend_q & ~ra_hit;
    ra_spos_now = ra_spos_q | ra_set;
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_clear[e] = (ra_pend_now[e*NSLOT+:NSLOT] == {NSLOT{1'b0}});
    end
  end

  // Each entry as the first of a lookup: complete, and its positive slots
  // in rank order, below k only. Entry e + j holds ranks 16j to 16j + 15.
  reg [         DEPTH-1:0] ra_done;
  reg [         DEPTH-1:0] ra_any;
  reg [DEPTH*JL_NLONG-1:0] ra_rank_pos;
  reg [MAX_SPAN*NSLOT-1:0] ra_in_k;
  reg [       TOTAL_W-1:0] ra_k;
  reg [        SPAN_W-1:0] ra_span;
  reg [         RA_AW-1:0] ra_at;

  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_k = ra_total_q[e*TOTAL_W+:TOTAL_W];
      ra_span = ra_span_q[e*SPAN_W+:SPAN_W];
      for (j = 0; j < MAX_SPAN; j = j + 1) begin
        for (s = 0; s < NSLOT; s = s + 1) begin
          ra_in_k[j*NSLOT+s] = (ra_k > {j[1:0], s[SLOT_W-1:0]});
        end
      end
      ra_done[e] = ra_valid_q[e];
      for (j = 0; j < MAX_SPAN; j = j + 1) begin
        ra_at = e[RA_AW-1:0] + j[RA_AW-1:0];
        if (j < ra_span) begin
          ra_done[e] = ra_done[e] && ra_clear[ra_at];
        end
        ra_rank_pos[e*JL_NLONG+j*NSLOT+:NSLOT] = ra_spos_now[ra_at*NSLOT+:NSLOT] &
            ra_in_k[j*NSLOT+:NSLOT];
      end
      ra_any[e] = (ra_rank_pos[e*JL_NLONG+:JL_NLONG] != {JL_NLONG{1'b0}});
    end
  end

  // The lookup after each entry's lookup: its first entry one-hot, and the
  // same judgement taken from there.
  reg [DEPTH*DEPTH-1:0] ra_after_oh;
  reg [      DEPTH-1:0] ra_next_done;
  reg [      DEPTH-1:0] ra_next_oh;
  reg [      DEPTH-1:0] ra_pair_oh;
  reg [      RA_AW-1:0] ra_after;

  always @* begin
    ra_after_oh = {(DEPTH * DEPTH) {1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_next_done[e] = 1'b0;
      for (j = 1; j <= MAX_SPAN; j = j + 1) begin
        ra_after = e[RA_AW-1:0] + j[RA_AW-1:0];
        if (ra_span_q[e*SPAN_W+:SPAN_W] == j[SPAN_W-1:0]) begin
          ra_after_oh[e*DEPTH+:DEPTH] = {{(DEPTH - 1) {1'b0}}, 1'b1} << ra_after;
          ra_next_done[e] = ra_done[ra_after];
        end
      end
    end
    ra_next_oh = {DEPTH{1'b0}};
    ra_pair_oh = {DEPTH{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_next_oh = ra_next_oh | ({DEPTH{ra_head_oh_q[e]}} & ra_after_oh[e*DEPTH+:DEPTH]);
    end
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_pair_oh = ra_pair_oh | ({DEPTH{ra_next_oh[e]}} & ra_after_oh[e*DEPTH+:DEPTH]);
    end
  end

  // the head lookup and the one after it, selected by the one-hot pointers
  reg [   CTX_W-1:0] ra_head_ctx;
  reg [JL_NLONG-1:0] ra_head_queried;
  reg [ ABOVE_W-1:0] ra_head_above;
  reg [ TOTAL_W-1:0] ra_head_total;
  reg [  SPAN_W-1:0] ra_head_span;
  reg                ra_head_follow;
  reg [JL_NLONG-1:0] ra_head_rank_pos;
  reg                ra_head_done;
  reg                ra_head_any;
  reg                ra_head_next_done;
  reg [   CTX_W-1:0] ra_next_ctx;
  reg [JL_NLONG-1:0] ra_next_queried;
  reg [ ABOVE_W-1:0] ra_next_above;
  reg [ TOTAL_W-1:0] ra_next_total;
  reg [  SPAN_W-1:0] ra_next_span;
  reg                ra_next_follow;
  reg [JL_NLONG-1:0] ra_next_rank_pos;
  reg                ra_next_any;

  always @* begin
    ra_head_ctx       = {CTX_W{1'b0}};
    ra_head_queried   = {JL_NLONG{1'b0}};
    ra_head_above     = {ABOVE_W{1'b0}};
    ra_head_total     = {TOTAL_W{1'b0}};
    ra_head_span      = {SPAN_W{1'b0}};
    ra_head_follow    = 1'b0;
    ra_head_rank_pos  = {JL_NLONG{1'b0}};
    ra_head_done      = 1'b0;
    ra_head_any       = 1'b0;
    ra_head_next_done = 1'b0;
    ra_next_ctx       = {CTX_W{1'b0}};
    ra_next_queried   = {JL_NLONG{1'b0}};
    ra_next_above     = {ABOVE_W{1'b0}};
    ra_next_total     = {TOTAL_W{1'b0}};
    ra_next_span      = {SPAN_W{1'b0}};
    ra_next_follow    = 1'b0;
    ra_next_rank_pos  = {JL_NLONG{1'b0}};
    ra_next_any       = 1'b0;
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_head_ctx = ra_head_ctx | ({CTX_W{ra_head_oh_q[e]}} & ra_ctx_q[e*CTX_W+:CTX_W]);
      ra_head_queried = ra_head_queried |
          ({JL_NLONG{ra_head_oh_q[e]}} & ra_queried_q[e*JL_NLONG+:JL_NLONG]);
      ra_head_above = ra_head_above | ({ABOVE_W{ra_head_oh_q[e]}} & ra_above_q[e*ABOVE_W+:ABOVE_W]);
      ra_head_total = ra_head_total | ({TOTAL_W{ra_head_oh_q[e]}} & ra_total_q[e*TOTAL_W+:TOTAL_W]);
      ra_head_span = ra_head_span | ({SPAN_W{ra_head_oh_q[e]}} & ra_span_q[e*SPAN_W+:SPAN_W]);
      ra_head_follow = ra_head_follow || (ra_head_oh_q[e] && ra_follow_q[e]);
      ra_head_rank_pos = ra_head_rank_pos |
          ({JL_NLONG{ra_head_oh_q[e]}} & ra_rank_pos[e*JL_NLONG+:JL_NLONG]);
      ra_head_done = ra_head_done || (ra_head_oh_q[e] && ra_done[e]);
      ra_head_any = ra_head_any || (ra_head_oh_q[e] && ra_any[e]);
      ra_head_next_done = ra_head_next_done || (ra_head_oh_q[e] && ra_next_done[e]);
      ra_next_ctx = ra_next_ctx | ({CTX_W{ra_next_oh[e]}} & ra_ctx_q[e*CTX_W+:CTX_W]);
      ra_next_queried = ra_next_queried |
          ({JL_NLONG{ra_next_oh[e]}} & ra_queried_q[e*JL_NLONG+:JL_NLONG]);
      ra_next_above = ra_next_above | ({ABOVE_W{ra_next_oh[e]}} & ra_above_q[e*ABOVE_W+:ABOVE_W]);
      ra_next_total = ra_next_total | ({TOTAL_W{ra_next_oh[e]}} & ra_total_q[e*TOTAL_W+:TOTAL_W]);
      ra_next_span = ra_next_span | ({SPAN_W{ra_next_oh[e]}} & ra_span_q[e*SPAN_W+:SPAN_W]);
      ra_next_follow = ra_next_follow || (ra_next_oh[e] && ra_follow_q[e]);
      ra_next_rank_pos = ra_next_rank_pos |
          ({JL_NLONG{ra_next_oh[e]}} & ra_rank_pos[e*JL_NLONG+:JL_NLONG]);
      ra_next_any = ra_next_any || (ra_next_oh[e] && ra_any[e]);
    end
  end

  // Release. The head leaves when complete, and the lookup after it with it
  // when that one is complete too. A follower takes the positive slots of
  // the lookup released just before it, which may be the head of this
  // cycle. A lookup with no query that arrives at an empty ring leaves in
  // its allocation cycle.
  wire                ra_release;
  wire                ra_pair;
  wire                ra_bypass;
  wire [JL_NLONG-1:0] ra_head_spos;
  wire [JL_NLONG-1:0] ra_next_spos;
  wire                ra_head_to_prb;
  wire                ra_next_to_prb;
  wire                ra_head_odd;

  assign ra_release = ra_head_done;
  assign ra_pair = ra_release && ra_head_next_done;
  assign ra_bypass = alloc_valid && ra_empty && !alloc_follow && (alloc_total == {TOTAL_W{1'b0}});
  assign ra_head_spos = ra_head_follow ? ra_last_spos_q : ra_head_rank_pos;
  assign ra_next_spos = ra_next_follow ? ra_head_spos : ra_next_rank_pos;
  assign ra_head_to_prb = ra_head_follow ? (ra_last_spos_q != {JL_NLONG{1'b0}}) : ra_head_any;
  assign ra_next_to_prb = ra_next_follow ? ra_head_to_prb : ra_next_any;
  assign ra_head_odd = ra_empty ? alloc_ctx[CX_SLOT] : ra_head_ctx[CX_SLOT];
  assign pair = ra_pair;

  // next head pointers, for one release and for a pair, both ready before
  // the pair is known
  wire [RA_AW:0] ra_head_after = ra_head_q + {{(RA_AW - 1) {1'b0}}, ra_head_span};
  wire [RA_AW:0] ra_head_after_pair = ra_head_after + {{(RA_AW - 1) {1'b0}}, ra_next_span};
  wire [RA_AW:0] ra_head_one = ra_head_q + {{RA_AW{1'b0}}, 1'b1};
  wire [DEPTH-1:0] ra_head_oh_one = {ra_head_oh_q[DEPTH-2:0], ra_head_oh_q[DEPTH-1]};

  // entries taken by the lookup in the pack register; the span widened
  // past the pointer, of which the low bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RA_AW+3:0] ra_alloc_span_w = {{(RA_AW + 1) {1'b0}}, alloc_span};
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DEPTH-1:0] ra_alloc_take;
  reg [DEPTH-1:0] ra_alloc_first;
  reg [DEPTH*NSLOT-1:0] ra_alloc_pend;
  reg [RA_AW-1:0] ra_alloc_off;

  always @* begin
    ra_alloc_pend = {(DEPTH * NSLOT) {1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_alloc_off = e[RA_AW-1:0] - alloc_entry;
      ra_alloc_take[e] = alloc_valid && ({3'b000, ra_alloc_off} < {{RA_AW{1'b0}}, alloc_span});
      ra_alloc_first[e] = alloc_valid && !ra_bypass && (ra_alloc_off == {RA_AW{1'b0}});
      for (s = 0; s < NSLOT; s = s + 1) begin
        ra_alloc_pend[e*NSLOT+s] = !alloc_follow &&
            (alloc_total > {ra_alloc_off[1:0], s[SLOT_W-1:0]});
      end
    end
  end

  // ring and slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_head_q      <= {(RA_AW + 1) {1'b0}};
      ra_tail_q      <= {(RA_AW + 1) {1'b0}};
      ra_head_oh_q   <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      ra_pend_q      <= {(DEPTH * NSLOT) {1'b0}};
      ra_spos_q      <= {(DEPTH * NSLOT) {1'b0}};
      ra_valid_q     <= {DEPTH{1'b0}};
      ra_last_spos_q <= {JL_NLONG{1'b0}};
    end else begin
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (ra_alloc_take[e]) begin
          ra_pend_q[e*NSLOT+:NSLOT] <= ra_alloc_pend[e*NSLOT+:NSLOT];
          ra_spos_q[e*NSLOT+:NSLOT] <= {NSLOT{1'b0}};
          ra_valid_q[e]             <= ra_alloc_first[e];
        end else begin
          ra_pend_q[e*NSLOT+:NSLOT] <= ra_pend_now[e*NSLOT+:NSLOT];
          ra_spos_q[e*NSLOT+:NSLOT] <= ra_spos_now[e*NSLOT+:NSLOT];
          if (ra_release && ra_head_oh_q[e] || ra_pair && ra_next_oh[e]) begin
            ra_valid_q[e] <= 1'b0;
          end
        end
      end
      if (alloc_valid) begin
        ra_tail_q <= ra_tail_q + ra_alloc_span_w[RA_AW:0];
      end
      if (ra_bypass) begin
        ra_head_q      <= ra_head_one;
        ra_head_oh_q   <= ra_head_oh_one;
        ra_last_spos_q <= {JL_NLONG{1'b0}};
      end else if (ra_release) begin
        ra_head_q      <= ra_pair ? ra_head_after_pair : ra_head_after;
        ra_head_oh_q   <= ra_pair ? ra_pair_oh : ra_next_oh;
        ra_last_spos_q <= ra_pair ? ra_next_spos : ra_head_spos;
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (ra_alloc_first[e]) begin
        ra_ctx_q[e*CTX_W+:CTX_W]           <= alloc_ctx;
        ra_queried_q[e*JL_NLONG+:JL_NLONG] <= alloc_queried;
        ra_above_q[e*ABOVE_W+:ABOVE_W]     <= alloc_group_above;
        ra_total_q[e*TOTAL_W+:TOTAL_W]     <= alloc_total;
        ra_span_q[e*SPAN_W+:SPAN_W]        <= alloc_span[SPAN_W-1:0];
        ra_follow_q[e]                     <= alloc_follow;
      end
    end
  end

  // Release register, one side per port. Port p takes the head when the
  // head's slot has parity p and the lookup after it otherwise; a lookup
  // sent on in its allocation cycle takes the port of its own slot.
  reg [NPORT-1:0] ra_port_valid;
  reg [NPORT*CTX_W-1:0] ra_port_ctx;
  reg [NPORT*JL_NLONG-1:0] ra_port_queried;
  reg [NPORT*ABOVE_W-1:0] ra_port_above;
  reg [NPORT*TOTAL_W-1:0] ra_port_total;
  reg [NPORT*SPAN_W-1:0] ra_port_span;
  reg [NPORT*JL_NLONG-1:0] ra_port_spos;
  reg [NPORT-1:0] ra_port_prb;
  reg [NPORT*ROB_W-1:0] ra_port_rob;
  reg ra_port_head;

  always @* begin
    for (p = 0; p < NPORT; p = p + 1) begin
      ra_port_head = (ra_head_odd == p[0]);
      if (ra_empty) begin
        ra_port_valid[p] = ra_bypass && ra_port_head;
        ra_port_ctx[p*CTX_W+:CTX_W] = alloc_ctx;
        ra_port_queried[p*JL_NLONG+:JL_NLONG] = {JL_NLONG{1'b0}};
        ra_port_above[p*ABOVE_W+:ABOVE_W] = {ABOVE_W{1'b0}};
        ra_port_total[p*TOTAL_W+:TOTAL_W] = {TOTAL_W{1'b0}};
        ra_port_span[p*SPAN_W+:SPAN_W] = 2'd1;
        ra_port_spos[p*JL_NLONG+:JL_NLONG] = {JL_NLONG{1'b0}};
        ra_port_prb[p] = 1'b0;
      end else if (ra_port_head) begin
        ra_port_valid[p] = ra_release;
        ra_port_ctx[p*CTX_W+:CTX_W] = ra_head_ctx;
        ra_port_queried[p*JL_NLONG+:JL_NLONG] = ra_head_queried;
        ra_port_above[p*ABOVE_W+:ABOVE_W] = ra_head_above;
        ra_port_total[p*TOTAL_W+:TOTAL_W] = ra_head_total;
        ra_port_span[p*SPAN_W+:SPAN_W] = ra_head_span;
        ra_port_spos[p*JL_NLONG+:JL_NLONG] = ra_head_spos;
        ra_port_prb[p] = ra_head_to_prb;
      end else begin
        ra_port_valid[p] = ra_pair;
        ra_port_ctx[p*CTX_W+:CTX_W] = ra_next_ctx;
        ra_port_queried[p*JL_NLONG+:JL_NLONG] = ra_next_queried;
        ra_port_above[p*ABOVE_W+:ABOVE_W] = ra_next_above;
        ra_port_total[p*TOTAL_W+:TOTAL_W] = ra_next_total;
        ra_port_span[p*SPAN_W+:SPAN_W] = ra_next_span;
        ra_port_spos[p*JL_NLONG+:JL_NLONG] = ra_next_spos;
        ra_port_prb[p] = ra_next_to_prb;
      end
      ra_port_rob[p*ROB_W+:ROB_W] = rob_fields(ra_port_ctx[p*CTX_W+:CTX_W]);
    end
  end

  reg [NPORT-1:0] ra_rel_valid_q;
  reg [NPORT-1:0] ra_rel_prb_q;
  reg [NPORT*(CTX_W-1)-1:0] ra_rel_ctx_q;
  reg [NPORT*JL_NLONG-1:0] ra_rel_queried_q;
  reg [NPORT*ABOVE_W-1:0] ra_rel_above_q;
  reg [NPORT*TOTAL_W-1:0] ra_rel_total_q;
  reg [NPORT*SPAN_W-1:0] ra_rel_span_q;
  reg [NPORT*JL_NLONG-1:0] ra_rel_spos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_rel_valid_q <= {NPORT{1'b0}};
      ra_rel_prb_q   <= {NPORT{1'b0}};
      rob0_valid_q   <= 1'b0;
      rob1_valid_q   <= 1'b0;
    end else begin
      ra_rel_valid_q <= ra_port_valid;
      ra_rel_prb_q   <= ra_port_valid & ra_port_prb;
      rob0_valid_q   <= ra_port_valid[0] && !ra_port_prb[0];
      rob1_valid_q   <= ra_port_valid[1] && !ra_port_prb[1];
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NPORT; p = p + 1) begin
      ra_rel_ctx_q[p*(CTX_W-1)+:CTX_W-1]     <= ra_port_ctx[p*CTX_W+:CTX_W-1];
      ra_rel_queried_q[p*JL_NLONG+:JL_NLONG] <= ra_port_queried[p*JL_NLONG+:JL_NLONG];
      ra_rel_above_q[p*ABOVE_W+:ABOVE_W]     <= ra_port_above[p*ABOVE_W+:ABOVE_W];
      ra_rel_total_q[p*TOTAL_W+:TOTAL_W]     <= ra_port_total[p*TOTAL_W+:TOTAL_W];
      ra_rel_span_q[p*SPAN_W+:SPAN_W]        <= ra_port_span[p*SPAN_W+:SPAN_W];
      ra_rel_spos_q[p*JL_NLONG+:JL_NLONG]    <= ra_port_spos[p*JL_NLONG+:JL_NLONG];
    end
    rob0_slot_q <= ra_port_ctx[CX_SLOT+:7];
    {rob0_kind_q, rob0_nh_q, rob0_len_q} <= ra_port_rob[0+:ROB_W];
    rob1_slot_q <= ra_port_ctx[CTX_W+CX_SLOT+:7];
    {rob1_kind_q, rob1_nh_q, rob1_len_q} <= ra_port_rob[ROB_W+:ROB_W];
  end

  // Credit returns of the release register: a lookup's queried lengths
  // less its positive slots as probe-work credits, and its span as entry
  // credits. A lookup sent to jl_rob has no positive slot.
  reg [6:0] ra_pos_count;
  reg [6:0] ra_pos_sum;
  reg [6:0] ra_work_sum;
  reg [3:0] ra_span_sum;

  always @* begin
    ra_pos_sum  = 7'd0;
    ra_work_sum = 7'd0;
    ra_span_sum = 4'd0;
    for (p = 0; p < NPORT; p = p + 1) begin
      ra_pos_count = 7'd0;
      for (j = 0; j < JL_NLONG; j = j + 1) begin
        ra_pos_count = ra_pos_count + {6'd0, ra_rel_spos_q[p*JL_NLONG+j]};
      end
      if (ra_rel_valid_q[p]) begin
        ra_pos_sum  = ra_pos_sum + ra_pos_count;
        ra_work_sum = ra_work_sum + {1'b0, ra_rel_total_q[p*TOTAL_W+:TOTAL_W]} - ra_pos_count;
        ra_span_sum = ra_span_sum + {2'b00, ra_rel_span_q[p*SPAN_W+:SPAN_W]};
      end
    end
    credit_ret  = ra_work_sum;
    ecredit_ret = ra_span_sum;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_positives_q <= 7'd0;
    end else begin
      stat_positives_q <= ra_pos_sum;
    end
  end

  // positive-length stages, one a port
  wire [NPORT*JL_NLONG-1:0] ra_pos;

  genvar gp;
  generate
    for (gp = 0; gp < NPORT; gp = gp + 1) begin : g_poslen
      jl_bf_poslen u_poslen (
          .queried    (ra_rel_queried_q[gp*JL_NLONG+:JL_NLONG]),
          .by_rank    (ra_rel_spos_q[gp*JL_NLONG+:JL_NLONG]),
          .group_above(ra_rel_above_q[gp*ABOVE_W+:ABOVE_W]),
          .pos        (ra_pos[gp*JL_NLONG+:JL_NLONG])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb0_valid_q <= 1'b0;
      prb1_valid_q <= 1'b0;
    end else begin
      prb0_valid_q <= ra_rel_prb_q[0];
      prb1_valid_q <= ra_rel_prb_q[1];
    end
  end

  always @(posedge clk) begin
    prb0_slot_q        <= ra_rel_ctx_q[CX_SLOT+:7];
    prb0_family_q      <= ra_rel_ctx_q[CX_FAM];
    prb0_prefix_q      <= ra_rel_ctx_q[CX_PFX+:64];
    prb0_pos_q         <= ra_pos[0+:JL_NLONG];
    prb0_short_valid_q <= ra_rel_ctx_q[CX_SV];
    prb0_short_len_q   <= ra_rel_ctx_q[CX_SLEN+:5];
    prb0_short_nh_q    <= ra_rel_ctx_q[CX_SNH+:20];
    prb1_slot_q        <= ra_rel_ctx_q[CTX_W-1+CX_SLOT+:7];
    prb1_family_q      <= ra_rel_ctx_q[CTX_W-1+CX_FAM];
    prb1_prefix_q      <= ra_rel_ctx_q[CTX_W-1+CX_PFX+:64];
    prb1_pos_q         <= ra_pos[JL_NLONG+:JL_NLONG];
    prb1_short_valid_q <= ra_rel_ctx_q[CTX_W-1+CX_SV];
    prb1_short_len_q   <= ra_rel_ctx_q[CTX_W-1+CX_SLEN+:5];
    prb1_short_nh_q    <= ra_rel_ctx_q[CTX_W-1+CX_SNH+:20];
  end

endmodule

// Reassembly of each lookup's filter answers, in arrival order. An entry
// holds a pending and a positive bit per slot, and a lookup with more than
// eight queried lengths takes one entry per pass of eight, allocated
// together. The oldest lookup is released once none of its slots is pending,
// counting the answers of this cycle: to the probe unit if a length is
// positive, else straight to the reorder buffer with the index answer. A
// follower takes the positive lengths of the lookup released before it.
// When the oldest lookup goes to the probe unit and the next one is complete
// with no positive length, the next one goes to the reorder buffer in the
// same cycle, which lets a backlog drain.
module jl_bf_reasm #(
    parameter RA_AW = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire             alloc_valid,
    input  wire [      6:0] alloc_slot,
    input  wire             alloc_family,
    input  wire [     63:0] alloc_prefix,
    input  wire             alloc_short_valid,
    input  wire [      4:0] alloc_short_len,
    input  wire [     19:0] alloc_short_nh,
    input  wire             alloc_uncorrectable,
    input  wire [     47:0] alloc_queried,
    input  wire [      7:0] alloc_slot_valid,
    input  wire             alloc_follow,
    input  wire [      2:0] alloc_span,
    input  wire [      5:0] alloc_total,
    output wire             alloc_ready,
    output wire [RA_AW-1:0] alloc_id,

    input wire [              31:0] ans_valid,
    input wire [              31:0] ans_pos,
    input wire [(32*(RA_AW+3))-1:0] ans_tag,

    output reg        prb_valid_q,
    output reg [ 6:0] prb_slot_q,
    output reg        prb_family_q,
    output reg [63:0] prb_prefix_q,
    output reg [47:0] prb_pos_q,
    output reg        prb_short_valid_q,
    output reg [ 4:0] prb_short_len_q,
    output reg [19:0] prb_short_nh_q,
    output reg        rob_valid_q,
    output reg [ 6:0] rob_slot_q,
    output reg [ 1:0] rob_kind_q,
    output reg [19:0] rob_nh_q,
    output reg [ 6:0] rob_len_q,

    output reg  [        6:0] credit_ret_q,
    output reg  [        6:0] stat_positives_q,
    output wire [    RA_AW:0] occupancy,
    output wire               pair,
    output wire [(1<<RA_AW)*8-1:0] pending
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 1 << RA_AW;
  localparam NSLOT = 8;
  localparam SLOT_W = 3;
  localparam TAG_W = RA_AW + SLOT_W;
  localparam NANS = 32;
  localparam RANK_W = 6;
  localparam MAX_SPAN = 6;
  localparam GROUP = 8;
  localparam NGROUP = JL_NLONG / GROUP;
  localparam GC_W = 4;
  localparam [RA_AW:0] FULL = DEPTH;

  // context fields
  localparam CX_SLOT = 0;
  localparam CX_FAM = 7;
  localparam CX_PFX = 8;
  localparam CX_SV = 72;
  localparam CX_SLEN = 73;
  localparam CX_SNH = 78;
  localparam CX_UNC = 98;
  localparam CX_FOLLOW = 99;
  localparam CX_SPAN = 100;
  localparam CX_TOTAL = 103;
  localparam CX_W = 109;

  integer                       a;
  integer                       e;
  integer                       g;
  integer                       i;
  integer                       k;

  reg     [            RA_AW:0] ra_head_q;
  reg     [            RA_AW:0] ra_tail_q;
  reg     [      DEPTH*NSLOT-1:0] ra_pend_q;
  reg     [      DEPTH*NSLOT-1:0] ra_spos_q;
  reg     [           CX_W-1:0] ra_ctx_q      [0:DEPTH-1];
  reg     [       JL_NLONG-1:0] ra_mask_q     [0:DEPTH-1];
  reg     [JL_NLONG*RANK_W-1:0] ra_rank_q     [0:DEPTH-1];
  reg                           ra_rank_wr_q;
  reg                           ra_rank_wr2_q;
  reg     [          RA_AW-1:0] ra_rank_at_q;
  reg     [          RA_AW-1:0] ra_rank_at2_q;
  reg     [       JL_NLONG-1:0] ra_rank_mask_q;
  reg     [       JL_NLONG-1:0] ra_last_pos_q;

  reg     [      DEPTH*NSLOT-1:0] ra_hit;
  reg     [      DEPTH*NSLOT-1:0] ra_set;
  reg     [      DEPTH*NSLOT-1:0] ra_pend_next;
  reg     [      DEPTH*NSLOT-1:0] ra_spos_next;
  reg                           ra_match;
  reg     [          DEPTH-1:0] ra_done;
  reg     [          DEPTH-1:0] ra_any_pos;
  reg     [          DEPTH-1:0] ra_single_ok;
  reg     [          DEPTH-1:0] ra_lk_done;
  reg     [          DEPTH-1:0] ra_lk_pos;
  reg     [          DEPTH-1:0] ra_lk_pair_ok;
  reg     [       JL_NLONG-1:0] ra_lk_spos    [0:DEPTH-1];
  reg     [                2:0] ra_entry_span;
  reg     [          RA_AW-1:0] ra_later;
  reg     [       JL_NLONG-1:0] ra_rank_pos;
  reg     [         RANK_W-1:0] ra_rank;
  wire    [             63:0] ra_group_spos;
  reg     [          RA_AW-1:0] ra_at;
  reg     [                5:0] ra_left;
  reg     [            RA_AW:0] ra_free;

  wire    [          RA_AW-1:0] ra_head;
  wire    [          RA_AW-1:0] ra_tail;
  wire                          ra_empty;
  wire    [           CX_W-1:0] ra_head_ctx;
  wire    [       JL_NLONG-1:0] ra_head_mask;
  wire                          ra_release;
  wire    [       JL_NLONG-1:0] ra_head_pos;
  wire                          ra_to_prb;
  wire    [           CX_W-1:0] ra_alloc_ctx;
  reg     [JL_NLONG*RANK_W-1:0] ra_above;
  reg     [    NGROUP*GC_W-1:0] ra_rk_group;
  reg     [  JL_NLONG*GC_W-1:0] ra_rk_local;
  reg     [    NGROUP*GC_W-1:0] ra_rk_group_q;
  reg     [  JL_NLONG*GC_W-1:0] ra_rk_local_q;
  reg     [  NGROUP*RANK_W-1:0] ra_rk_above;
  reg     [         RANK_W-1:0] ra_rk_sum;
  reg     [           GC_W-1:0] ra_rk_acc;
  wire    [JL_NLONG*RANK_W-1:0] ra_head_rank;
  wire    [                2:0] ra_span;

  // release credit pipeline
  reg                           ra_rel_valid_q;
  reg     [       JL_NLONG-1:0] ra_rel_pos_q;
  reg     [       JL_NLONG-1:0] ra_rel_mask_q;
  reg                           ra_cnt_valid_q;
  reg     [                5:0] ra_pair_total_q;
  reg     [                5:0] ra_pair_cnt_q;
  wire    [           CX_W-1:0] ra_rob_ctx;
  reg     [    NGROUP*GC_W-1:0] ra_pos_grp_q;
  reg     [    NGROUP*GC_W-1:0] ra_mask_grp_q;
  reg     [    NGROUP*GC_W-1:0] ra_pos_grp;
  reg     [    NGROUP*GC_W-1:0] ra_mask_grp;
  reg     [           GC_W-1:0] ra_acc;
  reg     [           GC_W-1:0] ra_macc;
  reg     [                6:0] ra_pos_count;
  reg     [                6:0] ra_mask_count;

  assign ra_head = ra_head_q[RA_AW-1:0];
  assign ra_tail = ra_tail_q[RA_AW-1:0];
  assign ra_empty = (ra_head_q == ra_tail_q);
  assign occupancy = ra_tail_q - ra_head_q;
  always @* begin
    ra_free = FULL - occupancy;
  end
  // spans and steps widened past the pointer width, of which the low bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RA_AW+3:0] ra_alloc_span_w = {{(RA_AW + 1) {1'b0}}, alloc_span};
  wire [RA_AW+3:0] ra_span_w = {{(RA_AW + 1) {1'b0}}, ra_span};
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_ready = (ra_free >= ra_alloc_span_w[RA_AW:0]);
  assign alloc_id = ra_tail;
  assign pending = ra_pend_q;

  assign ra_head_ctx = ra_ctx_q[ra_head];
  assign ra_head_mask = ra_mask_q[ra_head];
  assign ra_head_rank = ra_rank_q[ra_head];
  assign ra_span = ra_head_ctx[CX_SPAN+:3];
  assign ra_release = !ra_empty && ra_lk_done[ra_head];

  assign ra_alloc_ctx = {
    alloc_total,
    alloc_span,
    alloc_follow,
    alloc_uncorrectable,
    alloc_short_nh,
    alloc_short_len,
    alloc_short_valid,
    alloc_prefix,
    alloc_family,
    alloc_slot
  };

  // answers of every bank, by entry and slot
  always @* begin
    ra_hit = {(DEPTH * NSLOT) {1'b0}};
    ra_set = {(DEPTH * NSLOT) {1'b0}};
    for (a = 0; a < NANS; a = a + 1) begin
      for (e = 0; e < DEPTH * NSLOT; e = e + 1) begin
        ra_match = ans_valid[a] && (ans_tag[a*TAG_W+:TAG_W] == e[TAG_W-1:0]);
        ra_hit[e] = ra_hit[e] || ra_match;
        ra_set[e] = ra_set[e] || (ra_match && ans_pos[a]);
      end
    end
    ra_at = ra_tail;
    ra_left = alloc_total;
    ra_pend_next = ra_pend_q & ~ra_hit;
    ra_spos_next = ra_spos_q | ra_set;
    // the first pass's slots, and for each further pass the lengths left
    if (alloc_valid) begin
      ra_pend_next[ra_tail*NSLOT+:NSLOT] = alloc_slot_valid;
      ra_spos_next[ra_tail*NSLOT+:NSLOT] = {NSLOT{1'b0}};
      for (k = 1; k < MAX_SPAN; k = k + 1) begin
        if (k < alloc_span) begin
          ra_at   = ra_tail + k[RA_AW-1:0];
          ra_left = alloc_total - {k[2:0], 3'b000};
          for (i = 0; i < NSLOT; i = i + 1) begin
            ra_pend_next[ra_at*NSLOT+i] = (ra_left > i[5:0]);
          end
          ra_spos_next[ra_at*NSLOT+:NSLOT] = {NSLOT{1'b0}};
        end
      end
    end
  end

  // Every entry is judged as if it were the head, from its own span and the
  // entries that follow it, so the release decision of the real head is a
  // single select by the head pointer. The pointer sum and its decode used
  // to sit between the head register and the release.
  // state of each entry after this cycle's answers
  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_done[e] = ((ra_pend_q[e*NSLOT+:NSLOT] & ~ra_hit[e*NSLOT+:NSLOT]) == {NSLOT{1'b0}});
      ra_any_pos[e] = ((ra_spos_q[e*NSLOT+:NSLOT] | ra_set[e*NSLOT+:NSLOT]) != {NSLOT{1'b0}});
      ra_single_ok[e] = (ra_ctx_q[e][CX_SPAN+:3] == 3'd1) && !ra_ctx_q[e][CX_FOLLOW] &&
          ra_done[e] && !ra_any_pos[e];
    end
  end

  // each entry as the head of a lookup
  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_entry_span = ra_ctx_q[e][CX_SPAN+:3];
      ra_lk_done[e] = 1'b1;
      ra_lk_pos[e] = 1'b0;
      ra_lk_pair_ok[e] = 1'b0;
      ra_lk_spos[e] = {JL_NLONG{1'b0}};
      for (k = 0; k < MAX_SPAN; k = k + 1) begin
        ra_later = e[RA_AW-1:0] + k[RA_AW-1:0];
        if (k < ra_entry_span) begin
          ra_lk_done[e] = ra_lk_done[e] && ra_done[ra_later];
          ra_lk_pos[e] = ra_lk_pos[e] || ra_any_pos[ra_later];
          ra_lk_spos[e][k*NSLOT+:NSLOT] = ra_spos_q[ra_later*NSLOT+:NSLOT] |
              ra_set[ra_later*NSLOT+:NSLOT];
        end
      end
      for (k = 1; k <= MAX_SPAN; k = k + 1) begin
        ra_later = e[RA_AW-1:0] + k[RA_AW-1:0];
        if (k[2:0] == ra_entry_span) begin
          ra_lk_pair_ok[e] = ra_single_ok[ra_later];
        end
      end
    end
  end

  assign ra_group_spos = {{(64 - JL_NLONG) {1'b0}}, ra_lk_spos[ra_head]};

  // Each length's rank is counted over the two cycles after allocation and
  // kept with the entry, because counting it from the head's mask at release
  // was the longest path of the stage. The ranks are written by the end of
  // cycle t+2 for an allocation in cycle t, and the first answers of the
  // lookup reach reassembly in cycle t+4, so a lookup with a positive slot
  // always finds them. Lookups released earlier have no answered slot, and
  // their positive lengths do not depend on the ranks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_rank_wr_q  <= 1'b0;
      ra_rank_wr2_q <= 1'b0;
    end else begin
      ra_rank_wr_q  <= alloc_valid;
      ra_rank_wr2_q <= ra_rank_wr_q;
    end
  end

  always @(posedge clk) begin
    ra_rank_at_q   <= ra_tail;
    ra_rank_at2_q  <= ra_rank_at_q;
    ra_rank_mask_q <= alloc_queried;
    if (ra_rank_wr2_q) begin
      ra_rank_q[ra_rank_at2_q] <= ra_above;
    end
  end

  // counts within each group of eight, registered
  always @* begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      ra_rk_acc = {GC_W{1'b0}};
      for (k = 0; k < GROUP; k = k + 1) begin
        ra_rk_acc = ra_rk_acc + {{(GC_W - 1) {1'b0}}, ra_rank_mask_q[g*GROUP+k]};
      end
      ra_rk_group[g*GC_W+:GC_W] = ra_rk_acc;
    end
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      ra_rk_acc = {GC_W{1'b0}};
      for (k = i + 1; k < (i / GROUP + 1) * GROUP; k = k + 1) begin
        ra_rk_acc = ra_rk_acc + {{(GC_W - 1) {1'b0}}, ra_rank_mask_q[k]};
      end
      ra_rk_local[i*GC_W+:GC_W] = ra_rk_acc;
    end
  end

  always @(posedge clk) begin
    ra_rk_group_q <= ra_rk_group;
    ra_rk_local_q <= ra_rk_local;
  end

  // counts of the groups above, and the ranks
  always @* begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      ra_rk_sum = {RANK_W{1'b0}};
      for (k = g + 1; k < NGROUP; k = k + 1) begin
        ra_rk_sum = ra_rk_sum + {{(RANK_W - GC_W) {1'b0}}, ra_rk_group_q[k*GC_W+:GC_W]};
      end
      ra_rk_above[g*RANK_W+:RANK_W] = ra_rk_sum;
    end
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      ra_above[i*RANK_W+:RANK_W] = ra_rk_above[(i/GROUP)*RANK_W+:RANK_W] +
          {{(RANK_W - GC_W) {1'b0}}, ra_rk_local_q[i*GC_W+:GC_W]};
    end
  end

  // positive lengths of the head: the slot answer of each length's rank
  always @* begin
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      ra_rank = ra_head_rank[i*RANK_W+:RANK_W];
      ra_rank_pos[i] = ra_head_mask[i] && ra_group_spos[ra_rank];
    end
  end

  assign ra_head_pos = ra_head_ctx[CX_FOLLOW] ? ra_last_pos_q : ra_rank_pos;

  // Only slots of a queried length are ever answered, so any positive slot
  // of the group sends the lookup to the probe unit, with no rank needed.
  assign ra_to_prb = ra_head_ctx[CX_FOLLOW] ? (ra_last_pos_q != {JL_NLONG{1'b0}}) :
      ra_lk_pos[ra_head];

  // the lookup after the head: one entry, not a follower, answered, no positive slot
  wire [RA_AW-1:0] ra_next;
  wire [ CX_W-1:0] ra_next_ctx;
  wire             ra_next_ok;
  wire             ra_pair;

  assign ra_next = ra_head + ra_span_w[RA_AW-1:0];
  assign ra_next_ctx = ra_ctx_q[ra_next];
  assign ra_next_ok = (occupancy > ra_span_w[RA_AW:0]) && ra_lk_pair_ok[ra_head];
  assign ra_pair = ra_release && ra_to_prb && ra_next_ok;

  // both sums are ready before the pairing decision
  wire [RA_AW:0] ra_head_after = ra_head_q + ra_span_w[RA_AW:0];
  wire [RA_AW:0] ra_head_after_pair = ra_head_q + ra_span_w[RA_AW:0] + 1'b1;

  assign pair = ra_pair;

  // ring
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_head_q     <= {(RA_AW + 1) {1'b0}};
      ra_tail_q     <= {(RA_AW + 1) {1'b0}};
      ra_pend_q     <= {(DEPTH * NSLOT) {1'b0}};
      ra_spos_q     <= {(DEPTH * NSLOT) {1'b0}};
      ra_last_pos_q <= {JL_NLONG{1'b0}};
    end else begin
      ra_pend_q <= ra_pend_next;
      ra_spos_q <= ra_spos_next;
      if (alloc_valid) begin
        ra_tail_q <= ra_tail_q + ra_alloc_span_w[RA_AW:0];
      end
      if (ra_release) begin
        ra_head_q     <= ra_pair ? ra_head_after_pair : ra_head_after;
        ra_last_pos_q <= ra_pair ? {JL_NLONG{1'b0}} : ra_head_pos;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      ra_ctx_q[ra_tail]  <= ra_alloc_ctx;
      ra_mask_q[ra_tail] <= alloc_queried;
    end
  end

  // release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_valid_q    <= 1'b0;
      rob_valid_q    <= 1'b0;
      ra_rel_valid_q <= 1'b0;
    end else begin
      prb_valid_q    <= ra_release && ra_to_prb;
      rob_valid_q    <= (ra_release && !ra_to_prb) || ra_pair;
      ra_rel_valid_q <= ra_release;
    end
  end

  always @(posedge clk) begin
    prb_slot_q        <= ra_head_ctx[CX_SLOT+:7];
    prb_family_q      <= ra_head_ctx[CX_FAM];
    prb_prefix_q      <= ra_head_ctx[CX_PFX+:64];
    prb_pos_q         <= ra_head_pos;
    prb_short_valid_q <= ra_head_ctx[CX_SV];
    prb_short_len_q   <= ra_head_ctx[CX_SLEN+:5];
    prb_short_nh_q    <= ra_head_ctx[CX_SNH+:20];
    rob_slot_q        <= ra_rob_ctx[CX_SLOT+:7];
    if (ra_rob_ctx[CX_UNC]) begin
      rob_kind_q <= JL_KIND_ERROR;
      rob_nh_q   <= {JL_NH_W{1'b0}};
      rob_len_q  <= {JL_LEN_W{1'b0}};
    end else if (ra_rob_ctx[CX_SV]) begin
      rob_kind_q <= JL_KIND_MATCH;
      rob_nh_q   <= ra_rob_ctx[CX_SNH+:20];
      rob_len_q  <= {2'b00, ra_rob_ctx[CX_SLEN+:5]};
    end else begin
      rob_kind_q <= JL_KIND_DEFAULT;
      rob_nh_q   <= {JL_NH_W{1'b0}};
      rob_len_q  <= {JL_LEN_W{1'b0}};
    end
    ra_rel_pos_q  <= ra_head_pos;
    ra_rel_mask_q <= ra_head_mask;
    ra_pair_total_q <= ra_pair ? ra_next_ctx[CX_TOTAL+:6] : 6'd0;
  end

  assign ra_rob_ctx = ra_pair ? ra_next_ctx : ra_head_ctx;

  // release credits: queried count less positive count, over two stages
  always @* begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      ra_acc  = {GC_W{1'b0}};
      ra_macc = {GC_W{1'b0}};
      for (k = 0; k < GROUP; k = k + 1) begin
        ra_acc  = ra_acc + {3'b000, ra_rel_pos_q[g*GROUP+k]};
        ra_macc = ra_macc + {3'b000, ra_rel_mask_q[g*GROUP+k]};
      end
      ra_pos_grp[g*GC_W+:GC_W]  = ra_acc;
      ra_mask_grp[g*GC_W+:GC_W] = ra_macc;
    end
    ra_pos_count  = 7'd0;
    ra_mask_count = 7'd0;
    for (g = 0; g < NGROUP; g = g + 1) begin
      ra_pos_count  = ra_pos_count + {3'b000, ra_pos_grp_q[g*GC_W+:GC_W]};
      ra_mask_count = ra_mask_count + {3'b000, ra_mask_grp_q[g*GC_W+:GC_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_cnt_valid_q   <= 1'b0;
      ra_pos_grp_q     <= {(NGROUP * GC_W) {1'b0}};
      ra_mask_grp_q    <= {(NGROUP * GC_W) {1'b0}};
      credit_ret_q     <= 7'd0;
      stat_positives_q <= 7'd0;
    end else begin
      ra_cnt_valid_q <= ra_rel_valid_q;
      ra_pair_cnt_q  <= ra_rel_valid_q ? ra_pair_total_q : 6'd0;
      ra_pos_grp_q   <= ra_pos_grp;
      ra_mask_grp_q  <= ra_mask_grp;
      if (ra_cnt_valid_q) begin
        credit_ret_q     <= ra_mask_count - ra_pos_count + {1'b0, ra_pair_cnt_q};
        stat_positives_q <= ra_pos_count;
      end else begin
        credit_ret_q     <= 7'd0;
        stat_positives_q <= 7'd0;
      end
    end
  end

endmodule

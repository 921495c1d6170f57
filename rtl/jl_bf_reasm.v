// Reassembly of each lookup's filter answers, in arrival order. A lookup
// takes span adjacent entries of eight slots in a ring, with its record in
// the first, and the answer ports clear pending and set positive bits by
// tag. The oldest lookup is released once none of its slots is pending,
// counting this cycle's answers, to jl_rob from the release register or,
// with a positive slot, to jl_prb through the positive-length stage. The
// head's answers are decoded against its own entries and the pairing is
// judged for every entry, so the release decision stays shallow.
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
    input wire [     98:0] alloc_ctx,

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

    output reg  [               6:0] credit_ret_q,
    output reg  [               3:0] ecredit_ret_q,
    output reg  [               6:0] stat_positives_q,
    output wire [           RA_AW:0] occupancy,
    output wire                      pair,
    output wire [((1<<RA_AW)*8)-1:0] pending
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
  localparam MAX_SPAN = 6;
  localparam GROUP = 8;
  localparam NGROUP = JL_NLONG / GROUP;
  localparam GC_W = 4;
  localparam RANK_W = 6;
  localparam BASE_W = (NGROUP - 1) * RANK_W;
  localparam COUNT_W = (NGROUP - 1) * GC_W;

  // context fields
  localparam CTX_W = 99;
  localparam CX_SLOT = 0;
  localparam CX_FAM = 7;
  localparam CX_PFX = 8;
  localparam CX_SV = 72;
  localparam CX_SLEN = 73;
  localparam CX_SNH = 78;
  localparam CX_UNC = 98;

  // jl_rob result of a lookup sent there: slot, kind, next hop and length,
  // formed for each candidate ahead of the late port decision
  localparam ROB_W = JL_SLOT_W + JL_KIND_W + JL_NH_W + JL_LEN_W;

  function [ROB_W-1:0] rob_fields;
    input [CTX_W-1:0] ctx;
    begin
      if (ctx[CX_UNC]) begin
        rob_fields = {ctx[CX_SLOT+:7], JL_KIND_ERROR, {JL_NH_W{1'b0}}, {JL_LEN_W{1'b0}}};
      end else if (ctx[CX_SV]) begin
        rob_fields = {ctx[CX_SLOT+:7], JL_KIND_MATCH, ctx[CX_SNH+:20], 2'b00, ctx[CX_SLEN+:5]};
      end else begin
        rob_fields = {ctx[CX_SLOT+:7], JL_KIND_DEFAULT, {JL_NH_W{1'b0}}, {JL_LEN_W{1'b0}}};
      end
    end
  endfunction

  integer                      a;
  integer                      e;
  integer                      g;
  integer                      i;
  integer                      j;
  integer                      k;

  // ring pointers; the head also as a one-hot vector
  reg     [           RA_AW:0] ra_head_q;
  reg     [           RA_AW:0] ra_tail_q;
  reg     [         DEPTH-1:0] ra_head_oh_q;
  reg     [MAX_SPAN*RA_AW-1:0] ra_head_at_q;

  // slot state
  reg     [   DEPTH*NSLOT-1:0] ra_pend_q;
  reg     [   DEPTH*NSLOT-1:0] ra_spos_q;

  // lookup records, in the first entry of each lookup
  reg     [   DEPTH*CTX_W-1:0] ra_ctx_q;
  reg     [DEPTH*JL_NLONG-1:0] ra_queried_q;
  reg     [ DEPTH*COUNT_W-1:0] ra_count_q;
  reg     [       DEPTH*3-1:0] ra_span_q;
  reg     [       DEPTH*6-1:0] ra_total_q;
  reg     [         DEPTH-1:0] ra_follow_q;

  // positive set of the lookup released last, at the release and after the
  // positive-length stage
  reg                          ra_last_any_q;
  reg     [      JL_NLONG-1:0] ra_last_pos_q;

  wire                         ra_empty;

  assign ra_empty  = (ra_head_q == ra_tail_q);
  assign occupancy = ra_tail_q - ra_head_q;
  assign pending   = ra_pend_q;

  // Queried lengths of a new lookup in each group of eight but the lowest,
  // from which the rank bases are summed at release. The counts are
  // registered in the allocation cycle and written into the entry in the
  // next, because counting and the write to every entry miss the clock in
  // one cycle. A lookup with a positive slot is released three cycles after
  // its allocation at the earliest, so it always finds its counts.
  reg [COUNT_W-1:0] ra_alloc_count;
  reg [COUNT_W-1:0] ra_new_count_q;
  reg               ra_new_count_wr_q;
  reg [  RA_AW-1:0] ra_new_count_at_q;
  reg [   GC_W-1:0] ra_count_acc;

  always @* begin
    for (g = 1; g < NGROUP; g = g + 1) begin
      ra_count_acc = {GC_W{1'b0}};
      for (j = 0; j < GROUP; j = j + 1) begin
        ra_count_acc = ra_count_acc + {{(GC_W - 1) {1'b0}}, alloc_queried[g*GROUP+j]};
      end
      ra_alloc_count[(g-1)*GC_W+:GC_W] = ra_count_acc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_new_count_wr_q <= 1'b0;
    end else begin
      ra_new_count_wr_q <= alloc_valid;
    end
  end

  always @(posedge clk) begin
    ra_new_count_q    <= ra_alloc_count;
    ra_new_count_at_q <= alloc_entry;
  end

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

  // slot state after this cycle's answers, and the slots of a new lookup
  reg [DEPTH*NSLOT-1:0] ra_spos_now;
  reg [DEPTH*NSLOT-1:0] ra_pend_next;
  reg [DEPTH*NSLOT-1:0] ra_spos_next;
  reg [      RA_AW-1:0] ra_alloc_off;

  always @* begin
    ra_spos_now  = ra_spos_q | ra_set;
    ra_pend_next = ra_pend_q & ~ra_hit;
    ra_spos_next = ra_spos_now;
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_alloc_off = e[RA_AW-1:0] - alloc_entry;
      if (alloc_valid && ra_alloc_off < {{(RA_AW - 3) {1'b0}}, alloc_span}) begin
        for (i = 0; i < NSLOT; i = i + 1) begin
          ra_pend_next[e*NSLOT+i] = !alloc_follow && (alloc_total > {ra_alloc_off[2:0], i[2:0]});
        end
        ra_spos_next[e*NSLOT+:NSLOT] = {NSLOT{1'b0}};
      end
    end
  end

  // The head lookup and the one after it, gathered from the registers by
  // the one-hot head: records, pending and positive slots by rank, and the
  // entry numbers that this cycle's answers are compared with.
  reg [   DEPTH-1:0] ra_next_oh;
  reg [   RA_AW-1:0] ra_later;
  reg [   RA_AW-1:0] ra_at;
  reg [   CTX_W-1:0] ra_head_ctx;
  reg [JL_NLONG-1:0] ra_head_queried;
  reg [ COUNT_W-1:0] ra_head_count;
  reg [  RANK_W-1:0] ra_count_top;
  reg [  RANK_W-1:0] ra_count_mid;
  reg [  BASE_W-1:0] ra_head_base;
  reg [         2:0] ra_head_span;
  reg [         5:0] ra_head_total;
  reg                ra_head_follow;
  reg [JL_NLONG-1:0] ra_head_pend;
  reg [JL_NLONG-1:0] ra_head_held;
  reg [MAX_SPAN-1:0] ra_head_in;
  reg [JL_NLONG-1:0] ra_head_mask;
  reg [   CTX_W-1:0] ra_next_ctx;
  reg [         5:0] ra_next_total;
  reg [   DEPTH-1:0] ra_single_ok;
  reg [   DEPTH-1:0] ra_lk_pair_ok;
  reg                ra_next_ok;

  // Each entry as the head of a lookup: the entry after the lookup, and
  // whether the lookup after it can go to jl_rob beside it, from the
  // registers alone.
  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_single_ok[e] = (ra_span_q[e*3+:3] == 3'd1) && !ra_follow_q[e] &&
          (ra_pend_q[e*NSLOT+:NSLOT] == {NSLOT{1'b0}}) && (ra_spos_q[e*NSLOT+:NSLOT] == {NSLOT{1'b0}});
    end
    ra_next_oh = {DEPTH{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_lk_pair_ok[e] = 1'b0;
      for (k = 1; k <= MAX_SPAN; k = k + 1) begin
        ra_later = e[RA_AW-1:0] + k[RA_AW-1:0];
        if (k[2:0] == ra_span_q[e*3+:3]) begin
          ra_next_oh[ra_later] = ra_next_oh[ra_later] || ra_head_oh_q[e];
          ra_lk_pair_ok[e] = ra_single_ok[ra_later];
        end
      end
    end
  end

  always @* begin
    ra_head_ctx     = {CTX_W{1'b0}};
    ra_head_queried = {JL_NLONG{1'b0}};
    ra_head_count   = {COUNT_W{1'b0}};
    ra_head_span    = 3'd0;
    ra_head_total   = 6'd0;
    ra_head_follow  = 1'b0;
    ra_next_ctx     = {CTX_W{1'b0}};
    ra_next_total   = 6'd0;
    ra_next_ok      = 1'b0;
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_head_ctx = ra_head_ctx | ({CTX_W{ra_head_oh_q[e]}} & ra_ctx_q[e*CTX_W+:CTX_W]);
      ra_head_queried = ra_head_queried |
          ({JL_NLONG{ra_head_oh_q[e]}} & ra_queried_q[e*JL_NLONG+:JL_NLONG]);
      ra_head_count = ra_head_count | ({COUNT_W{ra_head_oh_q[e]}} & ra_count_q[e*COUNT_W+:COUNT_W]);
      ra_head_span = ra_head_span | ({3{ra_head_oh_q[e]}} & ra_span_q[e*3+:3]);
      ra_head_total = ra_head_total | ({6{ra_head_oh_q[e]}} & ra_total_q[e*6+:6]);
      ra_head_follow = ra_head_follow || (ra_head_oh_q[e] && ra_follow_q[e]);
      ra_next_ctx = ra_next_ctx | ({CTX_W{ra_next_oh[e]}} & ra_ctx_q[e*CTX_W+:CTX_W]);
      ra_next_total = ra_next_total | ({6{ra_next_oh[e]}} & ra_total_q[e*6+:6]);
      ra_next_ok = ra_next_ok || (ra_head_oh_q[e] && ra_lk_pair_ok[e]);
    end
    for (k = 0; k < MAX_SPAN; k = k + 1) begin
      ra_head_in[k] = (k < ra_head_span);
      ra_head_pend[k*NSLOT+:NSLOT] = {NSLOT{1'b0}};
      ra_head_held[k*NSLOT+:NSLOT] = {NSLOT{1'b0}};
      ra_head_mask[k*NSLOT+:NSLOT] = {NSLOT{ra_head_in[k]}};
      for (e = 0; e < DEPTH; e = e + 1) begin
        ra_at = e[RA_AW-1:0] + k[RA_AW-1:0];
        ra_head_pend[k*NSLOT+:NSLOT] = ra_head_pend[k*NSLOT+:NSLOT] |
            ({NSLOT{ra_head_oh_q[e]}} & ra_pend_q[ra_at*NSLOT+:NSLOT]);
        ra_head_held[k*NSLOT+:NSLOT] = ra_head_held[k*NSLOT+:NSLOT] |
            ({NSLOT{ra_head_oh_q[e]}} & ra_spos_q[ra_at*NSLOT+:NSLOT]);
      end
    end
    ra_head_pend = ra_head_pend & ra_head_mask;
    ra_head_held = ra_head_held & ra_head_mask;
  end

  // rank bases of the head's groups 4 to 0, summed over groups 5 to 1
  always @* begin
    ra_count_top = {2'b00, ra_head_count[4*GC_W+:GC_W]} + {2'b00, ra_head_count[3*GC_W+:GC_W]};
    ra_count_mid = {2'b00, ra_head_count[2*GC_W+:GC_W]} + {2'b00, ra_head_count[1*GC_W+:GC_W]};
    ra_head_base[4*RANK_W+:RANK_W] = {2'b00, ra_head_count[4*GC_W+:GC_W]};
    ra_head_base[3*RANK_W+:RANK_W] = ra_count_top;
    ra_head_base[2*RANK_W+:RANK_W] = ra_count_top + {2'b00, ra_head_count[2*GC_W+:GC_W]};
    ra_head_base[1*RANK_W+:RANK_W] = ra_count_top + ra_count_mid;
    ra_head_base[0*RANK_W+:RANK_W] = ra_count_top + ra_count_mid +
        {2'b00, ra_head_count[0*GC_W+:GC_W]};
  end

  // This cycle's answers for the head lookup, decoded against its own
  // entries. Judging every entry from the full decode and selecting the
  // head's result came out about 180 ps over the clock. Slots past the
  // head's span are not pending, so only the positive answers are masked.
  reg [JL_NLONG-1:0] ra_head_hit;
  reg [JL_NLONG-1:0] ra_head_set;
  reg [   RA_AW-1:0] ra_ans_entry;
  reg [  SLOT_W-1:0] ra_ans_slot;

  always @* begin
    ra_head_hit = {JL_NLONG{1'b0}};
    ra_head_set = {JL_NLONG{1'b0}};
    for (a = 0; a < NANS; a = a + 1) begin
      ra_ans_entry = ans_tag[a*TAG_W+SLOT_W+:RA_AW];
      ra_ans_slot  = ans_tag[a*TAG_W+:SLOT_W];
      for (k = 0; k < MAX_SPAN; k = k + 1) begin
        if (ans_valid[a] && ra_ans_entry == ra_head_at_q[k*RA_AW+:RA_AW]) begin
          ra_head_hit[{k[2:0], ra_ans_slot}] = 1'b1;
          if (ans_pos[a]) begin
            ra_head_set[{k[2:0], ra_ans_slot}] = 1'b1;
          end
        end
      end
    end
  end

  // Release. A follower goes where its leader went. When the head goes to
  // jl_prb, the next lookup goes to jl_rob in the same cycle if it has one
  // entry, is not a follower, and had all its answers and no positive slot
  // at the start of the cycle; its answers of this cycle are not counted,
  // which keeps the pairing off the answer decode. A lookup with no query
  // that arrives at an empty ring goes to jl_rob in its allocation cycle.
  wire [JL_NLONG-1:0] ra_head_spos;
  wire                ra_head_done;
  wire                ra_release;
  wire                ra_to_prb;
  wire                ra_more;
  wire                ra_pair;
  wire                ra_bypass;
  wire [   ROB_W-1:0] ra_rob;

  assign ra_head_spos = ra_head_held | (ra_head_set & ra_head_mask);
  assign ra_head_done = ((ra_head_pend & ~ra_head_hit) == {JL_NLONG{1'b0}});
  assign ra_release = !ra_empty && ra_head_done;
  assign ra_to_prb = ra_head_follow ? ra_last_any_q : (ra_head_spos != {JL_NLONG{1'b0}});
  assign ra_more = (occupancy > {{(RA_AW - 2) {1'b0}}, ra_head_span});
  assign ra_pair = ra_release && ra_to_prb && ra_more && ra_next_ok;
  assign ra_bypass = alloc_valid && ra_empty && !alloc_follow && (alloc_total == 6'd0);
  assign ra_rob = ra_empty ? rob_fields(
      alloc_ctx
  ) : (ra_to_prb ? rob_fields(
      ra_next_ctx
  ) : rob_fields(
      ra_head_ctx
  ));
  assign pair = ra_pair;

  // pointer steps, widened past the pointer width, of which the low bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         RA_AW+3:0] ra_alloc_span_w = {{(RA_AW + 1) {1'b0}}, alloc_span};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           RA_AW:0] ra_head_one = ra_head_q + {{RA_AW{1'b0}}, 1'b1};
  wire [         DEPTH-1:0] ra_head_oh_one = {ra_head_oh_q[DEPTH-2:0], ra_head_oh_q[DEPTH-1]};
  wire [         DEPTH-1:0] ra_next_oh_one = {ra_next_oh[DEPTH-2:0], ra_next_oh[DEPTH-1]};

  // The numbers of the head lookup's entries, kept in registers for the
  // answer compare, and the head pointer, for the next cycle. After a
  // release they are encoded from the one-hot entry after the lookup, and
  // after a paired one. Adders on the pointer would take the pairing
  // decision as their carry in and miss the clock. The wrap bit flips when
  // the new entry number is below the old one.
  reg  [MAX_SPAN*RA_AW-1:0] ra_at_after;
  reg  [MAX_SPAN*RA_AW-1:0] ra_at_after_pair;
  reg  [MAX_SPAN*RA_AW-1:0] ra_at_one;
  wire [         RA_AW-1:0] ra_after_entry;
  wire [         RA_AW-1:0] ra_after_pair_entry;
  wire [           RA_AW:0] ra_head_after;
  wire [           RA_AW:0] ra_head_after_pair;

  always @* begin
    for (k = 0; k < MAX_SPAN; k = k + 1) begin
      ra_at_after[k*RA_AW+:RA_AW]      = {RA_AW{1'b0}};
      ra_at_after_pair[k*RA_AW+:RA_AW] = {RA_AW{1'b0}};
      ra_at_one[k*RA_AW+:RA_AW]        = {RA_AW{1'b0}};
      for (e = 0; e < DEPTH; e = e + 1) begin
        ra_at_after[k*RA_AW+:RA_AW] = ra_at_after[k*RA_AW+:RA_AW] |
            ({RA_AW{ra_next_oh[e]}} & (e[RA_AW-1:0] + k[RA_AW-1:0]));
        ra_at_after_pair[k*RA_AW+:RA_AW] = ra_at_after_pair[k*RA_AW+:RA_AW] |
            ({RA_AW{ra_next_oh_one[e]}} & (e[RA_AW-1:0] + k[RA_AW-1:0]));
        ra_at_one[k*RA_AW+:RA_AW] = ra_at_one[k*RA_AW+:RA_AW] |
            ({RA_AW{ra_head_oh_one[e]}} & (e[RA_AW-1:0] + k[RA_AW-1:0]));
      end
    end
  end

  assign ra_after_entry = ra_at_after[0+:RA_AW];
  assign ra_after_pair_entry = ra_at_after_pair[0+:RA_AW];
  assign ra_head_after = {
    ra_head_q[RA_AW] ^ (ra_after_entry < ra_head_q[RA_AW-1:0]), ra_after_entry
  };
  assign ra_head_after_pair = {
    ra_head_q[RA_AW] ^ (ra_after_pair_entry < ra_head_q[RA_AW-1:0]), ra_after_pair_entry
  };

  // ring and slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_head_q    <= {(RA_AW + 1) {1'b0}};
      ra_tail_q    <= {(RA_AW + 1) {1'b0}};
      ra_head_oh_q <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      for (k = 0; k < MAX_SPAN; k = k + 1) begin
        ra_head_at_q[k*RA_AW+:RA_AW] <= k[RA_AW-1:0];
      end
      ra_pend_q     <= {(DEPTH * NSLOT) {1'b0}};
      ra_spos_q     <= {(DEPTH * NSLOT) {1'b0}};
      ra_last_any_q <= 1'b0;
      ra_span_q     <= {(DEPTH * 3) {1'b0}};
      ra_follow_q   <= {DEPTH{1'b0}};
    end else begin
      ra_pend_q <= ra_pend_next;
      ra_spos_q <= ra_spos_next;
      if (alloc_valid) begin
        ra_tail_q <= ra_tail_q + ra_alloc_span_w[RA_AW:0];
      end
      if (ra_bypass) begin
        ra_head_q     <= ra_head_one;
        ra_head_oh_q  <= ra_head_oh_one;
        ra_head_at_q  <= ra_at_one;
        ra_last_any_q <= 1'b0;
      end else if (ra_release) begin
        ra_head_q     <= ra_pair ? ra_head_after_pair : ra_head_after;
        ra_head_oh_q  <= ra_pair ? ra_next_oh_one : ra_next_oh;
        ra_head_at_q  <= ra_pair ? ra_at_after_pair : ra_at_after;
        ra_last_any_q <= ra_to_prb && !ra_pair;
      end
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (alloc_valid && alloc_entry == e[RA_AW-1:0]) begin
          ra_span_q[e*3+:3] <= alloc_span;
          ra_follow_q[e]    <= alloc_follow;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (alloc_valid && alloc_entry == e[RA_AW-1:0]) begin
        ra_ctx_q[e*CTX_W+:CTX_W]           <= alloc_ctx;
        ra_queried_q[e*JL_NLONG+:JL_NLONG] <= alloc_queried;
        ra_total_q[e*6+:6]                 <= alloc_total;
      end
      if (ra_new_count_wr_q && ra_new_count_at_q == e[RA_AW-1:0]) begin
        ra_count_q[e*COUNT_W+:COUNT_W] <= ra_new_count_q;
      end
    end
  end

  // release register; jl_rob is fed from it directly
  reg                ra_rel_valid_q;
  reg                ra_rel_prb_q;
  reg                ra_rel_pair_q;
  reg                ra_rel_follow_q;
  reg [   CTX_W-2:0] ra_rel_ctx_q;
  reg [JL_NLONG-1:0] ra_rel_spos_q;
  reg [JL_NLONG-1:0] ra_rel_queried_q;
  reg [  BASE_W-1:0] ra_rel_base_q;
  reg [         5:0] ra_rel_total_q;
  reg [         5:0] ra_rel_pair_total_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_rel_valid_q <= 1'b0;
      ra_rel_prb_q   <= 1'b0;
      ra_rel_pair_q  <= 1'b0;
      rob_valid_q    <= 1'b0;
      ecredit_ret_q  <= 4'd0;
    end else begin
      ra_rel_valid_q <= ra_release;
      ra_rel_prb_q   <= ra_release && ra_to_prb;
      ra_rel_pair_q  <= ra_pair;
      rob_valid_q    <= ra_bypass || (ra_release && !ra_to_prb) || ra_pair;
      if (ra_bypass) begin
        ecredit_ret_q <= 4'd1;
      end else if (ra_release) begin
        ecredit_ret_q <= {1'b0, ra_head_span} + {3'b000, ra_pair};
      end else begin
        ecredit_ret_q <= 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    ra_rel_follow_q                               <= ra_head_follow;
    ra_rel_ctx_q                                  <= ra_head_ctx[CTX_W-2:0];
    ra_rel_spos_q                                 <= ra_head_spos;
    ra_rel_queried_q                              <= ra_head_queried;
    ra_rel_base_q                                 <= ra_head_base;
    ra_rel_total_q                                <= ra_head_total;
    ra_rel_pair_total_q                           <= ra_next_total;
    {rob_slot_q, rob_kind_q, rob_nh_q, rob_len_q} <= ra_rob;
  end

  // positive-length stage
  wire [JL_NLONG-1:0] ra_pos_calc;
  wire [JL_NLONG-1:0] ra_pos;

  jl_bf_poslen u_poslen (
      .queried(ra_rel_queried_q),
      .by_rank(ra_rel_spos_q),
      .base   (ra_rel_base_q),
      .pos    (ra_pos_calc)
  );

  assign ra_pos = ra_rel_follow_q ? ra_last_pos_q : ra_pos_calc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_valid_q   <= 1'b0;
      ra_last_pos_q <= {JL_NLONG{1'b0}};
    end else begin
      prb_valid_q <= ra_rel_prb_q;
      if (ra_rel_valid_q) begin
        ra_last_pos_q <= ra_rel_pair_q ? {JL_NLONG{1'b0}} : ra_pos;
      end
    end
  end

  always @(posedge clk) begin
    prb_slot_q        <= ra_rel_ctx_q[CX_SLOT+:7];
    prb_family_q      <= ra_rel_ctx_q[CX_FAM];
    prb_prefix_q      <= ra_rel_ctx_q[CX_PFX+:64];
    prb_pos_q         <= ra_pos;
    prb_short_valid_q <= ra_rel_ctx_q[CX_SV];
    prb_short_len_q   <= ra_rel_ctx_q[CX_SLEN+:5];
    prb_short_nh_q    <= ra_rel_ctx_q[CX_SNH+:20];
  end

  // Probe-work credits at release: queried count less positive count, and
  // all of a paired lookup's, over two stages. A follower's positives are
  // its leader's, which are settled by the time it is counted.
  reg  [NGROUP*GC_W-1:0] ra_cnt_group;
  reg  [NGROUP*GC_W-1:0] ra_cnt_group_q;
  reg                    ra_cnt_valid_q;
  reg  [            6:0] ra_cnt_total_q;
  reg  [       GC_W-1:0] ra_cnt_acc;
  reg  [            6:0] ra_pos_count;
  wire [   JL_NLONG-1:0] ra_cnt_pos = ra_rel_follow_q ? ra_last_pos_q : ra_rel_spos_q;

  always @* begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      ra_cnt_acc = {GC_W{1'b0}};
      for (j = 0; j < GROUP; j = j + 1) begin
        ra_cnt_acc = ra_cnt_acc + {{(GC_W - 1) {1'b0}}, ra_cnt_pos[g*GROUP+j]};
      end
      ra_cnt_group[g*GC_W+:GC_W] = ra_cnt_acc;
    end
    ra_pos_count = 7'd0;
    for (g = 0; g < NGROUP; g = g + 1) begin
      ra_pos_count = ra_pos_count + {3'b000, ra_cnt_group_q[g*GC_W+:GC_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_cnt_valid_q   <= 1'b0;
      ra_cnt_group_q   <= {(NGROUP * GC_W) {1'b0}};
      ra_cnt_total_q   <= 7'd0;
      credit_ret_q     <= 7'd0;
      stat_positives_q <= 7'd0;
    end else begin
      ra_cnt_valid_q <= ra_rel_valid_q;
      ra_cnt_group_q <= ra_cnt_group;
      ra_cnt_total_q <= {1'b0, ra_rel_total_q} +
          (ra_rel_pair_q ? {1'b0, ra_rel_pair_total_q} : 7'd0);
      if (ra_cnt_valid_q) begin
        credit_ret_q     <= ra_cnt_total_q - ra_pos_count;
        stat_positives_q <= ra_pos_count;
      end else begin
        credit_ret_q     <= 7'd0;
        stat_positives_q <= 7'd0;
      end
    end
  end

endmodule

// Filter query packing. The queried lengths of an arriving lookup are
// compacted into rank order, longest first, and rank r becomes the query of
// lane (w + r) mod 32, the lane's first query for r < 32 and its second for
// r >= 32, where w is the stream position after the lookup before. The pack
// register holds the 64 queries with their reassembly tags and the record
// that reassembly allocates. A lookup that repeats the one before it is a
// follower and issues no query.
module jl_bf_pack #(
    parameter RA_AW = 6,
    parameter POS_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire               in_valid,
    input wire [        6:0] in_slot,
    input wire               in_family,
    input wire [       63:0] in_prefix,
    input wire [(48*53)-1:0] in_hash,
    input wire [       47:0] in_same,
    input wire [       47:0] in_mask,
    input wire               in_uncorrectable,
    input wire               in_short_valid,
    input wire [        4:0] in_short_len,
    input wire [       19:0] in_short_nh,

    output reg                pk_valid_q,
    output reg  [       63:0] pk_query_valid_q,
    output wire [(64*63)-1:0] pk_query_q,
    output reg  [  POS_W-1:0] pk_wpos_q,
    output reg  [  RA_AW-1:0] pk_entry_q,
    output reg  [        2:0] pk_span_q,
    output reg  [        5:0] pk_total_q,
    output reg                pk_follow_q,
    output reg  [       47:0] pk_queried_q,
    output reg  [       98:0] pk_ctx_q,
    output reg  [       35:0] pk_group_above_q,
    output reg  [        6:0] pk_pcredit_q,
    output reg  [        5:0] pk_qcredit,
    output reg  [        1:0] pk_ecredit
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 32;
  localparam LANE_W = 5;
  localparam NQUERY = 2 * LANES;
  localparam NSECOND = JL_NLONG - LANES;
  localparam RANK_W = 6;
  localparam SHIFT_W = 6;
  localparam GROUP = 8;
  localparam NGROUP = JL_NLONG / GROUP;
  localparam INNER_W = 3;
  localparam COUNT_W = 4;
  localparam INNER_STAGES = (INNER_W + 1) / 2;
  localparam GROUP_STAGES = SHIFT_W / 2;
  localparam TURNS = (LANE_W + 1) / 2;
  localparam ABOVE_W = 36;
  localparam HW = JL_H_BF_W;
  localparam TAG_W = 10;
  localparam SLOT_W = 4;
  localparam ENTRY_W = TAG_W - SLOT_W;
  localparam QUERY_W = TAG_W + HW;
  localparam [JL_NLONG-1:0] V4_LENGTHS = {{(JL_NLONG - JL_NLONG_V4) {1'b0}}, {JL_NLONG_V4{1'b1}}};
  localparam [5:0] V4_QUERIES = JL_NLONG_V4;
  localparam [5:0] V6_QUERIES = JL_NLONG;
  localparam [1:0] V6_ENTRIES = 2'd3;

  integer                        i;
  integer                        j;
  integer                        g;

  reg     [  NQUERY*QUERY_W-1:0] pk_query_n_q;
  reg     [        JL_NLONG-1:0] pk_prev_q;
  reg     [           RA_AW-1:0] pk_next_entry_q;

  reg     [        JL_NLONG-1:0] pk_lengths;
  reg     [        JL_NLONG-1:0] pk_queried;
  wire    [          RANK_W-1:0] pk_count_v6;
  wire    [          RANK_W-1:0] pk_count_v4;
  wire    [         ABOVE_W-1:0] pk_above_v6;
  wire    [         ABOVE_W-1:0] pk_above_v4;
  // Of the gap units only the group sums are used, and of the IPv4 ones
  // only the groups of the IPv4 lengths.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ JL_NLONG*RANK_W-1:0] pk_rank_v6;
  wire    [ JL_NLONG*RANK_W-1:0] pk_rank_v4;
  wire    [          RANK_W-1:0] pk_gap_total_v6;
  wire    [          RANK_W-1:0] pk_gap_total_v4;
  wire    [         ABOVE_W-1:0] pk_gap_above_v6;
  wire    [         ABOVE_W-1:0] pk_gap_above_v4;
  wire    [ JL_NLONG*RANK_W-1:0] pk_gap_v4;
  wire    [ JL_NLONG*RANK_W-1:0] pk_gap_v6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [          RANK_W-1:0] pk_count;
  reg     [          RANK_W-1:0] pk_total;
  reg     [           RA_AW-1:0] pk_entry_next;
  reg     [           RA_AW-1:0] pk_entry_v6;
  reg     [           RA_AW-1:0] pk_entry_one;
  reg     [                 1:0] pk_span_v6;
  reg                            pk_single;
  reg                            pk_follow;
  reg     [                 1:0] pk_span;
  reg     [          RANK_W-1:0] pk_reserve;
  reg     [         ABOVE_W-1:0] pk_above;
  reg     [           POS_W-1:0] pk_wpos_v6;
  reg     [           POS_W-1:0] pk_wpos_v4;
  reg     [           POS_W-1:0] pk_wpos_next;
  reg     [          RANK_W-1:0] pk_surplus_v6;
  reg     [          RANK_W-1:0] pk_surplus_v4;
  reg     [          RANK_W-1:0] pk_surplus;

  // compaction input, by position 47 - i for length i
  reg     [        JL_NLONG-1:0] pk_in_valid;
  reg     [     JL_NLONG*HW-1:0] pk_in_hash;
  reg     [JL_NLONG*INNER_W-1:0] pk_in_inner;
  reg     [         INNER_W-1:0] pk_inner;
  reg     [  NGROUP*COUNT_W-1:0] pk_group_count;
  reg     [  NGROUP*SHIFT_W-1:0] pk_group_gap;

  // lane order
  wire    [           LANES-1:0] pk_first_valid;
  wire    [        LANES*HW-1:0] pk_first_hash;
  wire    [           LANES-1:0] pk_second_valid;
  wire    [        LANES*HW-1:0] pk_second_hash;

  reg     [    LANES*LANE_W-1:0] pk_target;
  reg     [           RA_AW-1:0] pk_entry_at;
  reg     [         ENTRY_W-1:0] pk_tag_entry;
  reg     [          NQUERY-1:0] pk_sel_valid;
  reg     [    NQUERY*TAG_W-1:0] pk_sel_tag;
  reg     [  NQUERY*QUERY_W-1:0] pk_query;

  // queried lengths: the family's mask bits, none for an uncorrectable entry
  always @* begin
    pk_lengths = in_mask & (in_family ? {JL_NLONG{1'b1}} : V4_LENGTHS);
    pk_queried = pk_lengths & {JL_NLONG{!in_uncorrectable}};
  end

  // Counts and gaps are taken on the mask as it arrives, over all 48 lengths
  // and over the IPv4 lengths alone, and the family picks one at the end. The
  // family and uncorrectable flags fan out to every length, so they are kept
  // off the count paths.
  jl_bf_rank u_count (
      .queried(in_mask),
      .rank   (pk_rank_v6),
      .total  (pk_count_v6),
      .above  (pk_above_v6)
  );

  jl_bf_rank u_count_v4 (
      .queried(in_mask & V4_LENGTHS),
      .rank   (pk_rank_v4),
      .total  (pk_count_v4),
      .above  (pk_above_v4)
  );

  // gap of a length: the lengths above it that are not queried
  jl_bf_rank u_gap (
      .queried(~in_mask),
      .rank   (pk_gap_v6),
      .total  (pk_gap_total_v6),
      .above  (pk_gap_above_v6)
  );

  jl_bf_rank u_gap_v4 (
      .queried(~in_mask & V4_LENGTHS),
      .rank   (pk_gap_v4),
      .total  (pk_gap_total_v4),
      .above  (pk_gap_above_v4)
  );

  always @* begin
    pk_count = in_family ? pk_count_v6 : pk_count_v4;
    pk_above = in_family ? pk_above_v6 : pk_above_v4;
  end

  // follower: same non-empty lengths as the lookup before, same prefix at each of them
  always @* begin
    pk_follow = in_valid && !in_uncorrectable && (pk_lengths != {JL_NLONG{1'b0}}) &&
        (pk_lengths == pk_prev_q) && ((pk_lengths & ~in_same) == {JL_NLONG{1'b0}});
    pk_total = in_uncorrectable ? {RANK_W{1'b0}} : pk_count;
    pk_reserve = in_family ? V6_QUERIES : V4_QUERIES;
  end

  // Span. An IPv4 lookup, a follower and an uncorrectable entry take one
  // entry, so only the IPv6 count sets a longer span, and the flags pick
  // after the compares.
  always @* begin
    if (pk_count_v6 > 6'd32) begin
      pk_span_v6 = 2'd3;
    end else if (pk_count_v6 > 6'd16) begin
      pk_span_v6 = 2'd2;
    end else begin
      pk_span_v6 = 2'd1;
    end
    pk_single = pk_follow || in_uncorrectable || !in_family;
    pk_span = pk_single ? 2'd1 : pk_span_v6;
  end

  // Stream position and probe-work surplus. Both families' sums are formed
  // from their own counts, and the family, follower and uncorrectable flags
  // pick one after the adders rather than in front of them.
  always @* begin
    pk_wpos_v6 = pk_wpos_q + {{(POS_W - RANK_W) {1'b0}}, pk_count_v6};
    pk_wpos_v4 = pk_wpos_q + {{(POS_W - RANK_W) {1'b0}}, pk_count_v4};
    pk_surplus_v6 = V6_QUERIES - pk_count_v6;
    pk_surplus_v4 = V4_QUERIES - pk_count_v4;
    if (pk_follow || in_uncorrectable) begin
      pk_wpos_next = pk_wpos_q;
    end else begin
      pk_wpos_next = in_family ? pk_wpos_v6 : pk_wpos_v4;
    end
    if (in_uncorrectable) begin
      pk_surplus = pk_reserve;
    end else begin
      pk_surplus = in_family ? pk_surplus_v6 : pk_surplus_v4;
    end
  end

  // next entry pointer for each span, ahead of the flags
  always @* begin
    pk_entry_v6 = pk_next_entry_q + {{(RA_AW - 2) {1'b0}}, pk_span_v6};
    pk_entry_one = pk_next_entry_q + {{(RA_AW - 1) {1'b0}}, 1'b1};
    pk_entry_next = pk_single ? pk_entry_one : pk_entry_v6;
  end

  // Credit surpluses of the arriving lookup, summed with the other returns
  // and registered by the filter stage top.
  always @* begin
    pk_qcredit = 6'd0;
    pk_ecredit = 2'd0;
    if (in_valid) begin
      pk_qcredit = pk_follow ? pk_reserve : pk_surplus;
      if (in_family) begin
        pk_ecredit = V6_ENTRIES - ((pk_follow || in_uncorrectable) ? 2'd1 : pk_span_v6);
      end
    end
  end

  // Length i enters at position 47 - i, so its group of eight lengths g
  // takes positions 40 - 8g to 47 - 8g, longest first. Its inner gap is
  // the number of lengths above it in its group that are not queried, and
  // the gap of group g the number of lengths not queried in the groups above
  // g. An IPv4 group also counts the 32 IPv6 lengths above it.
  always @* begin
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      pk_in_valid[JL_NLONG-1-i] = in_mask[i] && (in_family || i < JL_NLONG_V4);
      pk_in_hash[(JL_NLONG-1-i)*HW+:HW] = in_hash[i*HW+:HW];
      pk_inner = {INNER_W{1'b0}};
      for (j = i + 1; j < (i / GROUP + 1) * GROUP; j = j + 1) begin
        pk_inner = pk_inner + {{(INNER_W - 1) {1'b0}}, !in_mask[j]};
      end
      pk_in_inner[(JL_NLONG-1-i)*INNER_W+:INNER_W] = pk_inner;
    end
    for (g = 0; g < NGROUP; g = g + 1) begin
      pk_group_count[g*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      for (j = 0; j < GROUP; j = j + 1) begin
        pk_group_count[g*COUNT_W+:COUNT_W] = pk_group_count[g*COUNT_W+:COUNT_W] +
            {{(COUNT_W - 1) {1'b0}}, pk_in_valid[JL_NLONG-1-g*GROUP-j]};
      end
      pk_group_gap[g*SHIFT_W+:SHIFT_W] = pk_gap_above_v6[g*RANK_W+:RANK_W];
      if (g < JL_NLONG_V4 / GROUP && !in_family) begin
        pk_group_gap[g*SHIFT_W+:SHIFT_W] = {1'b1, pk_gap_above_v4[g*RANK_W+:RANK_W-1]};
      end
    end
  end

  // Compaction in two steps. First each group moves its queried lengths down
  // to the bottom of its eight positions, by its inner gaps. Then each group
  // moves down as one block by its group gap, which leaves rank r at
  // position r. In each step stage s moves an entry down by c * 4^s, where c
  // is digit s of its gap. The gaps never fall as the position rises and the
  // low digits go first, so no two entries meet at a stage. The inner gaps
  // and the group counts take a few gates only, so the lengths move while
  // the group gaps, the deepest sums, are still being formed, and no stage
  // waits for the per-length ranks.
  wire [(INNER_STAGES+1)*JL_NLONG*HW-1:0] pk_in_step_hash;
  wire [(GROUP_STAGES+1)*JL_NLONG*HW-1:0] pk_block_hash;
  wire [GROUP_STAGES*JL_NLONG*4-1:0] pk_block_take;
  wire [JL_NLONG-1:0] pk_ranked_valid;
  wire [JL_NLONG*HW-1:0] pk_ranked_hash;

  assign pk_in_step_hash[0+:JL_NLONG*HW] = pk_in_hash;

  genvar gs;
  genvar gp;
  genvar gc;
  genvar go;
  genvar gg;
  generate
    // Inner step. The entry that sits at position x before stage s started
    // at x + o, where o is its inner gap modulo 4^s, so the selects are
    // decoded straight from the inner gaps.
    for (gs = 0; gs < INNER_STAGES; gs = gs + 1) begin : g_inner
      localparam STEP = 1 << (2 * gs);
      localparam [INNER_W-1:0] LOW = STEP - 1;
      localparam IN_P = gs * JL_NLONG;
      localparam OUT_P = (gs + 1) * JL_NLONG;
      for (gp = 0; gp < JL_NLONG; gp = gp + 1) begin : g_pos
        localparam TOP = (gp / GROUP) * GROUP + GROUP;
        wire [4*HW-1:0] ig_hash;
        for (gc = 0; gc < 4; gc = gc + 1) begin : g_from
          localparam FROM = gp + gc * STEP;
          if (FROM < TOP) begin : g_in
            wire [STEP-1:0] ig_start;
            wire ig_take;
            for (go = 0; go < STEP; go = go + 1) begin : g_start
              localparam START = FROM + go;
              if (START < TOP) begin : g_entry
                assign ig_start[go] = pk_in_valid[START] &&
                    ((pk_in_inner[START*INNER_W+:INNER_W] & LOW) == go) &&
                    (((pk_in_inner[START*INNER_W+:INNER_W] >> (2 * gs)) & 3'd3) == gc);
              end else begin : g_none
                assign ig_start[go] = 1'b0;
              end
            end
            assign ig_take = ig_start != {STEP{1'b0}};
            assign ig_hash[gc*HW+:HW] = {HW{ig_take}} & pk_in_step_hash[(IN_P+FROM)*HW+:HW];
          end else begin : g_out
            assign ig_hash[gc*HW+:HW] = {HW{1'b0}};
          end
        end
        assign pk_in_step_hash[(OUT_P+gp)*HW+:HW] = ig_hash[0+:HW] | ig_hash[HW+:HW] |
            ig_hash[2*HW+:HW] | ig_hash[3*HW+:HW];
      end
    end

    // Group step selects, from the group counts and gaps alone. Before
    // stage s the block of group g fills positions 40 - 8g - (gap mod 4^s)
    // upward, one for each of its queried lengths, so a position holds an
    // entry of g when its offset into that range is below the group's count.
    // An entry moves when digit s of its group's gap is c. The selects of all
    // three stages are formed side by side, and no gap rides with the data,
    // so the late gap sums meet each select once.
    for (gs = 0; gs < GROUP_STAGES; gs = gs + 1) begin : g_group_sel
      localparam STEP = 1 << (2 * gs);
      localparam [SHIFT_W-1:0] LOW = STEP - 1;
      for (gp = 0; gp < JL_NLONG; gp = gp + 1) begin : g_pos
        for (gc = 0; gc < 4; gc = gc + 1) begin : g_from
          localparam FROM = gp + gc * STEP;
          if (FROM < JL_NLONG) begin : g_in
            wire [NGROUP-1:0] gs_holds;
            for (gg = 0; gg < NGROUP; gg = gg + 1) begin : g_grp
              localparam integer BASE = JL_NLONG - GROUP - GROUP * gg;
              localparam integer OFFSET = FROM - BASE;
              localparam [7:0] OFFSET_W = OFFSET[7:0];
              localparam integer NEAR = (OFFSET < 0) ? -OFFSET : 0;
              localparam [7:0] NEAR_LOW = NEAR[7:0];
              // low + OFFSET < count, with the early count on one side
              if (OFFSET <= -STEP || OFFSET >= GROUP) begin : g_far
                assign gs_holds[gg] = 1'b0;
              end else if (gs == 0) begin : g_first
                wire [COUNT_W-1:0] gs_count = pk_group_count[gg*COUNT_W+:COUNT_W];
                wire gs_digit = (pk_group_gap[gg*SHIFT_W+2*gs+:2] == gc);
                assign gs_holds[gg] = (gs_count > OFFSET_W[COUNT_W-1:0]) && gs_digit;
              end else if (OFFSET < 0) begin : g_below
                wire [SHIFT_W-1:0] gs_low = pk_group_gap[gg*SHIFT_W+:SHIFT_W] & LOW;
                wire [COUNT_W-1:0] gs_count = pk_group_count[gg*COUNT_W+:COUNT_W];
                wire gs_digit = (pk_group_gap[gg*SHIFT_W+2*gs+:2] == gc);
                wire [7:0] gs_limit = {4'd0, gs_count} + NEAR_LOW;
                assign gs_holds[gg] = ({2'b00, gs_low} >= NEAR_LOW) && ({2'b00, gs_low} < gs_limit) &&
                    gs_digit;
              end else begin : g_above
                wire [SHIFT_W-1:0] gs_low = pk_group_gap[gg*SHIFT_W+:SHIFT_W] & LOW;
                wire [COUNT_W-1:0] gs_count = pk_group_count[gg*COUNT_W+:COUNT_W];
                wire gs_digit = (pk_group_gap[gg*SHIFT_W+2*gs+:2] == gc);
                wire [7:0] gs_limit = {4'd0, gs_count} - OFFSET_W;
                assign gs_holds[gg] = (gs_count > OFFSET_W[COUNT_W-1:0]) &&
                    ({2'b00, gs_low} < gs_limit) && gs_digit;
              end
            end
            assign pk_block_take[(gs*JL_NLONG+gp)*4+gc] = gs_holds != {NGROUP{1'b0}};
          end else begin : g_out
            assign pk_block_take[(gs*JL_NLONG+gp)*4+gc] = 1'b0;
          end
        end
      end
    end

    // Group step data. A group's queried lengths now fill the bottom of its
    // positions.
    assign pk_block_hash[0+:JL_NLONG*HW] = pk_in_step_hash[INNER_STAGES*JL_NLONG*HW+:JL_NLONG*HW];

    for (gs = 0; gs < GROUP_STAGES; gs = gs + 1) begin : g_group
      localparam STEP = 1 << (2 * gs);
      localparam IN_P = gs * JL_NLONG;
      localparam OUT_P = (gs + 1) * JL_NLONG;
      for (gp = 0; gp < JL_NLONG; gp = gp + 1) begin : g_pos
        wire [4*HW-1:0] bl_hash;
        for (gc = 0; gc < 4; gc = gc + 1) begin : g_from
          localparam FROM = gp + gc * STEP;
          if (FROM < JL_NLONG) begin : g_in
            assign bl_hash[gc*HW+:HW] = {HW{pk_block_take[(gs*JL_NLONG+gp)*4+gc]}} &
                pk_block_hash[(IN_P+FROM)*HW+:HW];
          end else begin : g_out
            assign bl_hash[gc*HW+:HW] = {HW{1'b0}};
          end
        end
        assign pk_block_hash[(OUT_P+gp)*HW+:HW] = bl_hash[0+:HW] | bl_hash[HW+:HW] |
            bl_hash[2*HW+:HW] | bl_hash[3*HW+:HW];
      end
    end

    // a rank is filled when the last stage takes an entry into it
    for (gp = 0; gp < JL_NLONG; gp = gp + 1) begin : g_ranked
      assign pk_ranked_valid[gp] = pk_block_take[((GROUP_STAGES-1)*JL_NLONG+gp)*4+:4] != 4'd0;
    end
  endgenerate

  assign pk_ranked_hash = pk_block_hash[GROUP_STAGES*JL_NLONG*HW+:JL_NLONG*HW];

  // Lane order. Ranks 0 to 31 and ranks 32 to 47 each turn by w, so rank r
  // lands in lane (w + r) mod 32, two bits of w a stage. The turn amount is
  // a register, so the turn only adds its mux depth after the compaction.
  wire [(TURNS+1)*NQUERY-1:0] pk_tn_valid;
  wire [(TURNS+1)*NQUERY*HW-1:0] pk_tn_hash;

  assign pk_tn_valid[0+:NQUERY] = {
    {(LANES - NSECOND) {1'b0}}, pk_ranked_valid[LANES+:NSECOND], pk_ranked_valid[0+:LANES]
  };
  assign pk_tn_hash[0+:NQUERY*HW] = {{((LANES - NSECOND) * HW) {1'b0}}, pk_ranked_hash};

  generate
    for (gs = 0; gs < TURNS; gs = gs + 1) begin : g_turn
      localparam STEP = 1 << (2 * gs);
      localparam IN_Q = gs * NQUERY;
      localparam OUT_Q = (gs + 1) * NQUERY;
      wire [3:0] tn_by;
      for (gc = 0; gc < 4; gc = gc + 1) begin : g_by
        if (2 * gs + 1 < LANE_W) begin : g_pair
          assign tn_by[gc] = (pk_wpos_q[2*gs+:2] == gc);
        end else begin : g_single
          assign tn_by[gc] = ({1'b0, pk_wpos_q[2*gs]} == gc);
        end
      end
      for (gp = 0; gp < NQUERY; gp = gp + 1) begin : g_query
        wire [3:0] tn_valid;
        wire [4*HW-1:0] tn_hash;
        for (gc = 0; gc < 4; gc = gc + 1) begin : g_from
          localparam FROM = (gp / LANES) * LANES + (gp % LANES + LANES - (gc * STEP) % LANES) % LANES;
          assign tn_valid[gc] = tn_by[gc] && pk_tn_valid[IN_Q+FROM];
          assign tn_hash[gc*HW+:HW] = {HW{tn_by[gc]}} & pk_tn_hash[(IN_Q+FROM)*HW+:HW];
        end
        assign pk_tn_valid[OUT_Q+gp] = tn_valid != 4'd0;
        assign pk_tn_hash[(OUT_Q+gp)*HW+:HW] = tn_hash[0+:HW] | tn_hash[HW+:HW] |
            tn_hash[2*HW+:HW] | tn_hash[3*HW+:HW];
      end
    end
  endgenerate

  assign pk_first_valid  = pk_tn_valid[TURNS*NQUERY+:LANES];
  assign pk_first_hash   = pk_tn_hash[TURNS*NQUERY*HW+:LANES*HW];
  assign pk_second_valid = pk_tn_valid[TURNS*NQUERY+LANES+:LANES];
  assign pk_second_hash  = pk_tn_hash[(TURNS*NQUERY+LANES)*HW+:LANES*HW];

  always @* begin
    pk_sel_valid = {pk_second_valid, pk_first_valid} &
        {NQUERY{in_valid && !in_uncorrectable && !pk_follow}};
  end

  // Tags: rank r goes to slot r mod 16 of entry e + r / 16. The rank of each
  // lane's first query is (lane - w) mod 32, and its second query has rank
  // 32 more, which only lanes with a first rank below 16 can have.
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      pk_target[j*LANE_W+:LANE_W] = j[LANE_W-1:0] - pk_wpos_q[LANE_W-1:0];
    end
    for (j = 0; j < LANES; j = j + 1) begin
      pk_entry_at = pk_next_entry_q + {{(RA_AW - 1) {1'b0}}, pk_target[j*LANE_W+SLOT_W]};
      pk_tag_entry = {ENTRY_W{1'b0}};
      pk_tag_entry[RA_AW-1:0] = pk_entry_at;
      pk_sel_tag[j*TAG_W+:TAG_W] = {pk_tag_entry, pk_target[j*LANE_W+:SLOT_W]};
      pk_entry_at = pk_next_entry_q + {{(RA_AW - 2) {1'b0}}, 2'd2};
      pk_tag_entry[RA_AW-1:0] = pk_entry_at;
      pk_sel_tag[(LANES+j)*TAG_W+:TAG_W] = {pk_tag_entry, pk_target[j*LANE_W+:SLOT_W]};
    end
    for (j = 0; j < LANES; j = j + 1) begin
      pk_query[j*QUERY_W+:QUERY_W] = {pk_sel_tag[j*TAG_W+:TAG_W], pk_first_hash[j*HW+:HW]};
      pk_query[(LANES+j)*QUERY_W+:QUERY_W] = {
        pk_sel_tag[(LANES+j)*TAG_W+:TAG_W], pk_second_hash[j*HW+:HW]
      };
    end
  end

  // pack register control, stream position, entry pointer and probe-work surplus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_q       <= 1'b0;
      pk_query_valid_q <= {NQUERY{1'b0}};
      pk_wpos_q        <= {POS_W{1'b0}};
      pk_next_entry_q  <= {RA_AW{1'b0}};
      pk_prev_q        <= {JL_NLONG{1'b0}};
      pk_pcredit_q     <= 7'd0;
    end else begin
      pk_valid_q       <= in_valid;
      pk_query_valid_q <= pk_sel_valid;
      if (in_valid) begin
        pk_wpos_q       <= pk_wpos_next;
        pk_next_entry_q <= pk_entry_next;
        pk_prev_q       <= pk_queried;
        pk_pcredit_q    <= {1'b0, pk_surplus};
      end else begin
        pk_pcredit_q <= 7'd0;
      end
    end
  end

  // Pack register data, loaded every cycle and read only with pk_valid_q.
  // The queries are kept inverted, so that each flop's inverted output
  // drives the lanes without an inverter, one cell less a bit.
  assign pk_query_q = ~pk_query_n_q;

  always @(posedge clk) begin
    pk_query_n_q <= ~pk_query;
    pk_entry_q <= pk_next_entry_q;
    pk_span_q <= {1'b0, pk_span};
    pk_total_q <= pk_total;
    pk_follow_q <= pk_follow;
    pk_queried_q <= pk_queried;
    pk_group_above_q <= in_uncorrectable ? {ABOVE_W{1'b0}} : pk_above;
    pk_ctx_q <= {
      in_uncorrectable, in_short_nh, in_short_len, in_short_valid, in_prefix, in_family, in_slot
    };
  end

endmodule

// Reassembly of each lookup's filter answers, in arrival order. A lookup
// takes span adjacent entries of sixteen slots in a ring, and each entry
// keeps a count of its unanswered slots and a positive bit per slot. Negative
// answers count at once, and positive ones when one of four ports writes
// their bit, so a bank keeps a positive answer until its port takes it. The
// records sit in two stores, even and odd lookups, so the head and the lookup
// after it are each one select of 32, and both leave in the cycle they are
// complete, to jl_rob from the release register or to jl_prb through the
// positive-length stage of their port.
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

    input  wire [              31:0] ans_valid,
    input  wire [              31:0] ans_pos,
    input  wire [(32*(RA_AW+4))-1:0] ans_tag,
    output reg  [              31:0] ans_take,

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

    output reg  [               6:0] credit_ret,
    output reg  [               5:0] neg_credit_q,
    output reg  [               3:0] ecredit_ret,
    output reg  [               6:0] stat_positives_q,
    output wire [           RA_AW:0] occupancy,
    output wire                      pair,
    output wire [((1<<RA_AW)*5)-1:0] open_count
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
  localparam NPOS = 4;
  localparam BANK_W = 5;
  localparam CNT_W = 5;
  localparam HIT_W = 6;
  localparam MAX_SPAN = JL_BF_MAX_SPAN;
  localparam SPAN_W = 2;
  localparam NPORT = 2;

  // record stores, even and odd lookups
  localparam STORE_N = DEPTH / 2;

  // context fields
  localparam CTX_W = 99;
  localparam CX_SLOT = 0;
  localparam CX_FAM = 7;
  localparam CX_PFX = 8;
  localparam CX_SV = 72;
  localparam CX_SLEN = 73;
  localparam CX_SNH = 78;
  localparam CX_UNC = 98;

  // Record fields. The slot is not stored: lookups arrive with consecutive
  // reorder slots, so the head's slot is kept in a register instead.
  localparam SLOT_BITS = 7;
  localparam RC_CTX = 0;
  localparam RC_QUERIED = CTX_W - SLOT_BITS;
  localparam RC_FOLLOW = RC_QUERIED + JL_NLONG;
  localparam RC_SPAN = RC_FOLLOW + 1;
  localparam REC_W = RC_SPAN + SPAN_W;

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

  function [6:0] count48;
    input [JL_NLONG-1:0] bits;
    integer n;
    begin
      count48 = 7'd0;
      for (n = 0; n < JL_NLONG; n = n + 1) begin
        count48 = count48 + {6'd0, bits[n]};
      end
    end
  endfunction

  integer a;
  integer e;
  integer g;
  integer i;
  integer j;
  integer p;
  integer s;

  // ring pointers; the head also one-hot
  reg [RA_AW:0] ra_head_q;
  reg [RA_AW:0] ra_tail_q;
  reg [DEPTH-1:0] ra_head_oh_q;

  // slot state
  reg [DEPTH*CNT_W-1:0] ra_count_q;
  reg [DEPTH*NSLOT-1:0] ra_spos_q;

  // lookups in the ring, and the store of the head
  reg [RA_AW:0] ra_lookups_q;
  reg ra_head_store_q;
  reg ra_wr_store_q;

  // positive slots by rank of the lookup released last
  reg [JL_NLONG-1:0] ra_last_spos_q;

  wire ra_empty;

  assign ra_empty   = (ra_lookups_q == {(RA_AW + 1) {1'b0}});
  assign occupancy  = ra_tail_q - ra_head_q;
  assign open_count = ra_count_q;

  // Positive ports. The banks are ordered from a start bank that moves on
  // every cycle, so a waiting answer is taken within 32 cycles. Ports 0 and
  // 1 take the first and the last positive answer in that order, and ports 2
  // and 3 the first and the last of the others, so up to four never wait.
  // The start bank is also kept as a mask of the banks from it up, so the
  // pick starts from registers.
  reg [BANK_W-1:0] ra_turn_q;
  reg [NANS-1:0] ra_pw_hi_q;
  reg [BANK_W-1:0] ra_turn_next;
  reg [NANS-1:0] ra_pw_hi_next;
  reg [NPOS-1:0] ra_pw_valid;
  reg [NPOS*TAG_W-1:0] ra_pw_tag;
  reg [NPOS*NANS-1:0] ra_pw_pick;
  reg [NANS-1:0] ra_pw_req;

  always @* begin
    ra_turn_next = ra_turn_q + {{(BANK_W - 1) {1'b0}}, 1'b1};
    for (a = 0; a < NANS; a = a + 1) begin
      ra_pw_hi_next[a] = (a >= ra_turn_next);
    end
  end

  // Set bits at or below each position, saturated at two, as {two, any};
  // rising counts from bit 0 up, falling ones from the top down.
  function [2*NANS-1:0] count_rising;
    input [NANS-1:0] bits;
    reg [NANS-1:0] one;
    reg [NANS-1:0] two;
    integer l;
    begin
      one = bits;
      two = {NANS{1'b0}};
      for (l = 1; l < NANS; l = l * 2) begin
        two = two | (two << l) | (one & (one << l));
        one = one | (one << l);
      end
      count_rising = {two, one};
    end
  endfunction

  function [2*NANS-1:0] count_falling;
    input [NANS-1:0] bits;
    reg [NANS-1:0] one;
    reg [NANS-1:0] two;
    integer l;
    begin
      one = bits;
      two = {NANS{1'b0}};
      for (l = 1; l < NANS; l = l * 2) begin
        two = two | (two >> l) | (one & (one >> l));
        one = one | (one >> l);
      end
      count_falling = {two, one};
    end
  endfunction

  // Each half of the turned order (banks from the start bank up, then the
  // banks below it) gives its first two and last two answers from one count
  // each way, so the second pick of each end needs no second prefix pass.
  reg [NANS-1:0] ra_pw_upper;
  reg [NANS-1:0] ra_pw_lower;
  reg [2*NANS-1:0] ra_upper_rise;
  reg [2*NANS-1:0] ra_upper_fall;
  reg [2*NANS-1:0] ra_lower_rise;
  reg [2*NANS-1:0] ra_lower_fall;
  reg ra_upper_any;
  reg ra_upper_two;
  reg ra_lower_any;
  reg ra_lower_two;
  reg [NANS-1:0] ra_pw_first;
  reg [NANS-1:0] ra_pw_second;
  reg [NANS-1:0] ra_pw_last;
  reg [NANS-1:0] ra_pw_before_last;

  always @* begin
    ra_pw_req = ans_valid & ans_pos;
    ra_pw_upper = ra_pw_req & ra_pw_hi_q;
    ra_pw_lower = ra_pw_req & ~ra_pw_hi_q;
    ra_upper_rise = count_rising(ra_pw_upper);
    ra_upper_fall = count_falling(ra_pw_upper);
    ra_lower_rise = count_rising(ra_pw_lower);
    ra_lower_fall = count_falling(ra_pw_lower);
    ra_upper_any = ra_upper_rise[NANS-1];
    ra_upper_two = ra_upper_rise[2*NANS-1];
    ra_lower_any = ra_lower_rise[NANS-1];
    ra_lower_two = ra_lower_rise[2*NANS-1];

    if (ra_upper_any) begin
      ra_pw_first = ra_pw_upper & ~(ra_upper_rise[0+:NANS] << 1);
    end else begin
      ra_pw_first = ra_pw_lower & ~(ra_lower_rise[0+:NANS] << 1);
    end
    if (ra_upper_two) begin
      ra_pw_second = ra_pw_upper & (ra_upper_rise[0+:NANS] << 1) &
          ~(ra_upper_rise[NANS+:NANS] << 1);
    end else if (ra_upper_any) begin
      ra_pw_second = ra_pw_lower & ~(ra_lower_rise[0+:NANS] << 1);
    end else begin
      ra_pw_second = ra_pw_lower & (ra_lower_rise[0+:NANS] << 1) &
          ~(ra_lower_rise[NANS+:NANS] << 1);
    end
    if (ra_lower_any) begin
      ra_pw_last = ra_pw_lower & ~(ra_lower_fall[0+:NANS] >> 1);
    end else begin
      ra_pw_last = ra_pw_upper & ~(ra_upper_fall[0+:NANS] >> 1);
    end
    if (ra_lower_two) begin
      ra_pw_before_last = ra_pw_lower & (ra_lower_fall[0+:NANS] >> 1) &
          ~(ra_lower_fall[NANS+:NANS] >> 1);
    end else if (ra_lower_any) begin
      ra_pw_before_last = ra_pw_upper & ~(ra_upper_fall[0+:NANS] >> 1);
    end else begin
      ra_pw_before_last = ra_pw_upper & (ra_upper_fall[0+:NANS] >> 1) &
          ~(ra_upper_fall[NANS+:NANS] >> 1);
    end

    // With three answers the second is the first of the others, and with
    // four the one before the last is the last of the others.
    ra_pw_pick[0*NANS+:NANS] = ra_pw_first;
    ra_pw_pick[1*NANS+:NANS] = ra_pw_last & ~ra_pw_first;
    ra_pw_pick[2*NANS+:NANS] = ra_pw_second & ~ra_pw_last;
    ra_pw_pick[3*NANS+:NANS] = ra_pw_before_last & ~ra_pw_first & ~ra_pw_second;

    ans_take = {NANS{1'b0}};
    ra_pw_tag = {(NPOS * TAG_W) {1'b0}};
    for (g = 0; g < NPOS; g = g + 1) begin
      ra_pw_valid[g] = (ra_pw_pick[g*NANS+:NANS] != {NANS{1'b0}});
      ans_take = ans_take | ra_pw_pick[g*NANS+:NANS];
      for (a = 0; a < NANS; a = a + 1) begin
        ra_pw_tag[g*TAG_W+:TAG_W] = ra_pw_tag[g*TAG_W+:TAG_W] |
            ({TAG_W{ra_pw_pick[g*NANS+a]}} & ans_tag[a*TAG_W+:TAG_W]);
      end
    end
  end

  // Answers that count this cycle: every negative one, and the positive
  // ones whose bit is written. The negative ones are counted per entry
  // without the pick, and the port writes, at most four, come off last.
  wire [NANS-1:0] ra_negative = ans_valid & ~ans_pos;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NANS-1:0] ra_counted = ans_valid & (~ans_pos | ans_take);
  /* verilator lint_on UNUSEDSIGNAL */

  // negative answers per entry
  reg [DEPTH*HIT_W-1:0] ra_hits;
  reg [DEPTH*NANS-1:0] ra_hit_at;

  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      for (a = 0; a < NANS; a = a + 1) begin
        ra_hit_at[e*NANS+a] = ra_negative[a] && (ans_tag[a*TAG_W+SLOT_W+:RA_AW] == e[RA_AW-1:0]);
      end
    end
  end

  genvar ge;
  generate
    for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_hits
      reg [16*2-1:0] sum2;
      reg [ 8*3-1:0] sum3;
      reg [ 4*4-1:0] sum4;
      reg [ 2*5-1:0] sum5;

      always @* begin
        for (i = 0; i < 16; i = i + 1) begin
          sum2[i*2+:2] = {1'b0, ra_hit_at[ge*NANS+2*i]} + {1'b0, ra_hit_at[ge*NANS+2*i+1]};
        end
        for (i = 0; i < 8; i = i + 1) begin
          sum3[i*3+:3] = {1'b0, sum2[(2*i)*2+:2]} + {1'b0, sum2[(2*i+1)*2+:2]};
        end
        for (i = 0; i < 4; i = i + 1) begin
          sum4[i*4+:4] = {1'b0, sum3[(2*i)*3+:3]} + {1'b0, sum3[(2*i+1)*3+:3]};
        end
        for (i = 0; i < 2; i = i + 1) begin
          sum5[i*5+:5] = {1'b0, sum4[(2*i)*4+:4]} + {1'b0, sum4[(2*i+1)*4+:4]};
        end
        ra_hits[ge*HIT_W+:HIT_W] = {1'b0, sum5[0+:5]} + {1'b0, sum5[5+:5]};
      end
    end
  endgenerate

  // positive bits written this cycle, and the port writes per entry
  reg [DEPTH*NSLOT-1:0] ra_spos_now;
  reg [ NPOS*DEPTH-1:0] ra_pw_entry;
  reg [ NPOS*NSLOT-1:0] ra_pw_slot;

  always @* begin
    for (g = 0; g < NPOS; g = g + 1) begin
      for (e = 0; e < DEPTH; e = e + 1) begin
        ra_pw_entry[g*DEPTH+e] = ra_pw_valid[g] &&
            (ra_pw_tag[g*TAG_W+SLOT_W+:RA_AW] == e[RA_AW-1:0]);
      end
      for (s = 0; s < NSLOT; s = s + 1) begin
        ra_pw_slot[g*NSLOT+s] = (ra_pw_tag[g*TAG_W+:SLOT_W] == s[SLOT_W-1:0]);
      end
    end
    ra_spos_now = ra_spos_q;
    for (e = 0; e < DEPTH; e = e + 1) begin
      for (s = 0; s < NSLOT; s = s + 1) begin
        for (g = 0; g < NPOS; g = g + 1) begin
          if (ra_pw_entry[g*DEPTH+e] && ra_pw_slot[g*NSLOT+s]) begin
            ra_spos_now[e*NSLOT+s] = 1'b1;
          end
        end
      end
    end
  end

  function automatic [2:0] count4;
    input [NPOS-1:0] bits;
    begin
      count4 = {2'd0, bits[0]} + {2'd0, bits[1]} + {2'd0, bits[2]} + {2'd0, bits[3]};
    end
  endfunction

  // Counts after this cycle's answers. The zero flags are only read by the
  // bound checker; release uses the candidates below.
  reg [DEPTH*CNT_W-1:0] ra_count_neg;
  reg [DEPTH*CNT_W-1:0] ra_count_now;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DEPTH-1:0] ra_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_count_neg[e*CNT_W+:CNT_W] = ra_count_q[e*CNT_W+:CNT_W] - ra_hits[e*HIT_W+:CNT_W];
      ra_count_now[e*CNT_W+:CNT_W] = ra_count_neg[e*CNT_W+:CNT_W] - {2'd0, count4({ra_pw_entry[3*DEPTH+e], ra_pw_entry[2*DEPTH+e],
                         ra_pw_entry[1*DEPTH+e], ra_pw_entry[0*DEPTH+e]})};
      ra_zero[e] = (ra_count_now[e*CNT_W+:CNT_W] == {CNT_W{1'b0}});
    end
  end

  // record stores
  reg [STORE_N*REC_W-1:0] ra_rec0_q;
  reg [STORE_N*REC_W-1:0] ra_rec1_q;
  reg [STORE_N-1:0] ra_rd0_oh_q;
  reg [STORE_N-1:0] ra_rd1_oh_q;
  reg [STORE_N-1:0] ra_wr0_oh_q;
  reg [STORE_N-1:0] ra_wr1_oh_q;
  reg [REC_W-1:0] ra_out0;
  reg [REC_W-1:0] ra_out1;

  always @* begin
    ra_out0 = {REC_W{1'b0}};
    ra_out1 = {REC_W{1'b0}};
    for (i = 0; i < STORE_N; i = i + 1) begin
      ra_out0 = ra_out0 | ({REC_W{ra_rd0_oh_q[i]}} & ra_rec0_q[i*REC_W+:REC_W]);
      ra_out1 = ra_out1 | ({REC_W{ra_rd1_oh_q[i]}} & ra_rec1_q[i*REC_W+:REC_W]);
    end
  end

  // the head lookup and the one after it
  wire [REC_W-1:0] ra_head_rec = ra_head_store_q ? ra_out1 : ra_out0;
  wire [REC_W-1:0] ra_next_rec = ra_head_store_q ? ra_out0 : ra_out1;
  reg [SLOT_BITS-1:0] ra_head_slot_q;
  wire [SLOT_BITS-1:0] ra_head_slot = ra_empty ? alloc_ctx[CX_SLOT+:SLOT_BITS] : ra_head_slot_q;
  wire [SLOT_BITS-1:0] ra_next_slot = ra_head_slot + {{(SLOT_BITS - 1) {1'b0}}, 1'b1};
  wire [CTX_W-1:0] ra_head_ctx = {ra_head_rec[RC_CTX+:CTX_W-SLOT_BITS], ra_head_slot};
  wire [JL_NLONG-1:0] ra_head_queried = ra_head_rec[RC_QUERIED+:JL_NLONG];
  wire ra_head_follow = ra_head_rec[RC_FOLLOW];
  wire [SPAN_W-1:0] ra_head_span = ra_head_rec[RC_SPAN+:SPAN_W];
  wire [CTX_W-1:0] ra_next_ctx = {ra_next_rec[RC_CTX+:CTX_W-SLOT_BITS], ra_next_slot};
  wire [JL_NLONG-1:0] ra_next_queried = ra_next_rec[RC_QUERIED+:JL_NLONG];
  wire ra_next_follow = ra_next_rec[RC_FOLLOW];
  wire [SPAN_W-1:0] ra_next_span = ra_next_rec[RC_SPAN+:SPAN_W];
  wire ra_head_valid = !ra_empty;
  wire ra_next_valid = (ra_lookups_q > {{(RA_AW - 1) {1'b0}}, 2'd1});

  // The first entry of the lookup after the head, and the one after that,
  // one-hot: the head pointer turned by the spans.
  function [DEPTH-1:0] turn;
    input [DEPTH-1:0] oh;
    input [SPAN_W-1:0] by;
    begin
      case (by)
        2'd1: turn = {oh[DEPTH-2:0], oh[DEPTH-1]};
        2'd2: turn = {oh[DEPTH-3:0], oh[DEPTH-1:DEPTH-2]};
        2'd3: turn = {oh[DEPTH-4:0], oh[DEPTH-1:DEPTH-3]};
        default: turn = oh;
      endcase
    end
  endfunction

  wire [DEPTH-1:0] ra_next_oh = turn(ra_head_oh_q, ra_head_span);
  wire [DEPTH-1:0] ra_pair_oh = turn(ra_next_oh, ra_next_span);
  wire [DEPTH-1:0] ra_head_oh_one = turn(ra_head_oh_q, 2'd1);

  // Candidates: the six entries from the head's first entry on, which hold
  // the head and the lookup after it. Their counts after the negative
  // answers and their positive bits are selected in parallel with the pick,
  // and each answer's tag is compared with their numbers.
  localparam NCAND = 2 * MAX_SPAN;

  reg [NCAND*CNT_W-1:0] ra_cand_rem;
  reg [NCAND*NSLOT-1:0] ra_cand_spos;
  reg [NANS*NCAND-1:0] ra_ans_cand;
  reg [NCAND*RA_AW-1:0] ra_cand_entry;
  reg [RA_AW-1:0] ra_at;

  always @* begin
    for (j = 0; j < NCAND; j = j + 1) begin
      ra_cand_entry[j*RA_AW+:RA_AW] = ra_head_q[RA_AW-1:0] + j[RA_AW-1:0];
      ra_cand_rem[j*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      ra_cand_spos[j*NSLOT+:NSLOT] = {NSLOT{1'b0}};
      for (e = 0; e < DEPTH; e = e + 1) begin
        ra_at = e[RA_AW-1:0] + j[RA_AW-1:0];
        ra_cand_rem[j*CNT_W+:CNT_W] = ra_cand_rem[j*CNT_W+:CNT_W] |
            ({CNT_W{ra_head_oh_q[e]}} & ra_count_neg[ra_at*CNT_W+:CNT_W]);
        ra_cand_spos[j*NSLOT+:NSLOT] = ra_cand_spos[j*NSLOT+:NSLOT] |
            ({NSLOT{ra_head_oh_q[e]}} & ra_spos_q[ra_at*NSLOT+:NSLOT]);
      end
    end
    for (a = 0; a < NANS; a = a + 1) begin
      for (j = 0; j < NCAND; j = j + 1) begin
        ra_ans_cand[a*NCAND+j] = (ans_tag[a*TAG_W+SLOT_W+:RA_AW] == ra_cand_entry[j*RA_AW+:RA_AW]);
      end
    end
  end

  // ports that write into each candidate
  reg [NPOS*NCAND-1:0] ra_pw_cand;
  reg [NPOS-1:0] ra_cand_pw;
  reg [NCAND-1:0] ra_cand_done;
  reg [NCAND*NSLOT-1:0] ra_cand_spos_now;
  reg [NCAND-1:0] ra_cand_pos_any;

  always @* begin
    for (g = 0; g < NPOS; g = g + 1) begin
      for (j = 0; j < NCAND; j = j + 1) begin
        ra_pw_cand[g*NCAND+j] = 1'b0;
        for (a = 0; a < NANS; a = a + 1) begin
          ra_pw_cand[g*NCAND+j] = ra_pw_cand[g*NCAND+j] |
              (ra_pw_pick[g*NANS+a] & ra_ans_cand[a*NCAND+j]);
        end
      end
    end
    for (j = 0; j < NCAND; j = j + 1) begin
      ra_cand_pw = {ra_pw_cand[3*NCAND+j], ra_pw_cand[2*NCAND+j], ra_pw_cand[1*NCAND+j],
                    ra_pw_cand[0*NCAND+j]};
      ra_cand_done[j] = (ra_cand_rem[j*CNT_W+:CNT_W] == {2'd0, count4(ra_cand_pw)});
      ra_cand_spos_now[j*NSLOT+:NSLOT] = ra_cand_spos[j*NSLOT+:NSLOT];
      for (g = 0; g < NPOS; g = g + 1) begin
        ra_cand_spos_now[j*NSLOT+:NSLOT] = ra_cand_spos_now[j*NSLOT+:NSLOT] |
            ({NSLOT{ra_pw_cand[g*NCAND+j]}} & ra_pw_slot[g*NSLOT+:NSLOT]);
      end
      ra_cand_pos_any[j] = (ra_cand_spos[j*NSLOT+:NSLOT] != {NSLOT{1'b0}}) ||
          (ra_cand_pw != {NPOS{1'b0}});
    end
  end

  // Candidates each lookup needs complete: the head's are 0 to span - 1,
  // and the next lookup's start at the head's span (at 1 when it reads 0).
  reg [NCAND-1:0] ra_head_need;
  reg [NCAND-1:0] ra_next_need;
  reg [2:0] ra_next_first;

  always @* begin
    case (ra_head_span)
      2'd2: ra_next_first = 3'd2;
      2'd3: ra_next_first = 3'd3;
      default: ra_next_first = 3'd1;
    endcase
    for (j = 0; j < NCAND; j = j + 1) begin
      ra_head_need[j] = (j < ra_head_span) || (j == 0);
      ra_next_need[j] = (j[2:0] >= ra_next_first) &&
          (j[2:0] < ra_next_first + {1'b0, ra_next_span}) || (j[2:0] == ra_next_first);
    end
  end

  wire ra_head_done = ra_head_valid && ((ra_cand_done | ~ra_head_need) == {NCAND{1'b1}});
  wire ra_next_done = ra_next_valid && ((ra_cand_done | ~ra_next_need) == {NCAND{1'b1}});

  // Positive slots by rank of the head and the next lookup, within the span.
  // The next lookup's three entries start at the head's span, at 0 when it
  // reads 0, so both selects match the one-hot turn of the head pointer.
  reg [JL_NLONG-1:0] ra_head_rank_pos;
  reg [JL_NLONG-1:0] ra_next_rank_pos;
  reg ra_head_any;
  reg ra_next_any;

  always @* begin
    ra_head_any = 1'b0;
    ra_next_any = 1'b0;
    for (j = 0; j < MAX_SPAN; j = j + 1) begin
      ra_head_rank_pos[j*NSLOT+:NSLOT] = ra_cand_spos_now[j*NSLOT+:NSLOT];
      case (ra_head_span)
        2'd1: ra_next_rank_pos[j*NSLOT+:NSLOT] = ra_cand_spos_now[(j+1)*NSLOT+:NSLOT];
        2'd2: ra_next_rank_pos[j*NSLOT+:NSLOT] = ra_cand_spos_now[(j+2)*NSLOT+:NSLOT];
        2'd3: ra_next_rank_pos[j*NSLOT+:NSLOT] = ra_cand_spos_now[(j+3)*NSLOT+:NSLOT];
        default: ra_next_rank_pos[j*NSLOT+:NSLOT] = ra_cand_spos_now[j*NSLOT+:NSLOT];
      endcase
      if (j >= ra_head_span) begin
        ra_head_rank_pos[j*NSLOT+:NSLOT] = {NSLOT{1'b0}};
      end else begin
        ra_head_any = ra_head_any || ra_cand_pos_any[j];
      end
      if (j >= ra_next_span) begin
        ra_next_rank_pos[j*NSLOT+:NSLOT] = {NSLOT{1'b0}};
      end else begin
        case (ra_head_span)
          2'd1: ra_next_any = ra_next_any || ra_cand_pos_any[j+1];
          2'd2: ra_next_any = ra_next_any || ra_cand_pos_any[j+2];
          2'd3: ra_next_any = ra_next_any || ra_cand_pos_any[j+3];
          default: ra_next_any = ra_next_any || ra_cand_pos_any[j];
        endcase
      end
    end
  end

  // Release. The head leaves when complete, and the lookup after it with it
  // when that one is complete too. A follower takes the positive slots of
  // the lookup released just before it, which may be the head of this
  // cycle. A lookup with no query that arrives at an empty ring leaves in
  // its allocation cycle.
  wire ra_release;
  wire ra_pair;
  wire ra_bypass;
  wire [JL_NLONG-1:0] ra_head_spos;
  wire [JL_NLONG-1:0] ra_next_spos;
  wire ra_head_to_prb;
  wire ra_next_to_prb;
  wire ra_head_odd;

  assign ra_release = ra_head_done;
  assign ra_pair = ra_release && ra_next_done;
  assign ra_bypass = alloc_valid && ra_empty && !alloc_follow && (alloc_total == 6'd0);
  assign ra_head_spos = ra_head_follow ? ra_last_spos_q : ra_head_rank_pos;
  assign ra_next_spos = ra_next_follow ? ra_head_spos : ra_next_rank_pos;
  assign ra_head_to_prb = ra_head_follow ? (ra_last_spos_q != {JL_NLONG{1'b0}}) : ra_head_any;
  assign ra_next_to_prb = ra_next_follow ? ra_head_to_prb : ra_next_any;
  assign ra_head_odd = ra_head_slot[0];
  assign pair = ra_pair;

  // next head pointers, for one release and for a pair
  wire [RA_AW:0] ra_head_after = ra_head_q + {{(RA_AW - 1) {1'b0}}, ra_head_span};
  wire [RA_AW:0] ra_head_after_pair = ra_head_after + {{(RA_AW - 1) {1'b0}}, ra_next_span};
  wire [RA_AW:0] ra_head_one = ra_head_q + {{RA_AW{1'b0}}, 1'b1};

  // Entries taken by the lookup in the pack register. Entry j of it gets
  // min(16, k - 16j) open slots, none for a follower.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RA_AW+3:0] ra_alloc_span_w = {{(RA_AW + 1) {1'b0}}, alloc_span};
  /* verilator lint_on UNUSEDSIGNAL */
  wire ra_alloc_store = alloc_valid && !ra_bypass;
  reg [DEPTH-1:0] ra_alloc_take;
  reg [MAX_SPAN*CNT_W-1:0] ra_alloc_open;
  reg [DEPTH*CNT_W-1:0] ra_alloc_count;
  reg [RA_AW-1:0] ra_alloc_off;
  reg [5:0] ra_alloc_left;

  always @* begin
    for (j = 0; j < MAX_SPAN; j = j + 1) begin
      ra_alloc_left = alloc_total - {j[1:0], 4'd0};
      if (alloc_follow || alloc_total <= {j[1:0], 4'd0}) begin
        ra_alloc_open[j*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      end else if (ra_alloc_left >= 6'd16) begin
        ra_alloc_open[j*CNT_W+:CNT_W] = 5'd16;
      end else begin
        ra_alloc_open[j*CNT_W+:CNT_W] = ra_alloc_left[CNT_W-1:0];
      end
    end
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_alloc_off = e[RA_AW-1:0] - alloc_entry;
      ra_alloc_take[e] = alloc_valid && ({3'b000, ra_alloc_off} < {{RA_AW{1'b0}}, alloc_span});
      case (ra_alloc_off[1:0])
        2'd1: ra_alloc_count[e*CNT_W+:CNT_W] = ra_alloc_open[1*CNT_W+:CNT_W];
        2'd2: ra_alloc_count[e*CNT_W+:CNT_W] = ra_alloc_open[2*CNT_W+:CNT_W];
        default: ra_alloc_count[e*CNT_W+:CNT_W] = ra_alloc_open[0+:CNT_W];
      endcase
    end
  end

  // lookups in the ring with this cycle's allocation, before release
  wire [RA_AW:0] ra_lookups_kept = ra_lookups_q + {{RA_AW{1'b0}}, ra_alloc_store};

  // ring, counts and positive bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_head_q       <= {(RA_AW + 1) {1'b0}};
      ra_tail_q       <= {(RA_AW + 1) {1'b0}};
      ra_head_oh_q    <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      ra_count_q      <= {(DEPTH * CNT_W) {1'b0}};
      ra_spos_q       <= {(DEPTH * NSLOT) {1'b0}};
      ra_lookups_q    <= {(RA_AW + 1) {1'b0}};
      ra_head_store_q <= 1'b0;
      ra_wr_store_q   <= 1'b0;
      ra_rd0_oh_q     <= {{(STORE_N - 1) {1'b0}}, 1'b1};
      ra_rd1_oh_q     <= {{(STORE_N - 1) {1'b0}}, 1'b1};
      ra_wr0_oh_q     <= {{(STORE_N - 1) {1'b0}}, 1'b1};
      ra_wr1_oh_q     <= {{(STORE_N - 1) {1'b0}}, 1'b1};
      ra_last_spos_q  <= {JL_NLONG{1'b0}};
      ra_head_slot_q  <= {SLOT_BITS{1'b0}};
      ra_turn_q       <= {BANK_W{1'b0}};
      ra_pw_hi_q      <= {NANS{1'b1}};
    end else begin
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (ra_alloc_take[e]) begin
          ra_count_q[e*CNT_W+:CNT_W] <= ra_alloc_count[e*CNT_W+:CNT_W];
          ra_spos_q[e*NSLOT+:NSLOT]  <= {NSLOT{1'b0}};
        end else begin
          ra_count_q[e*CNT_W+:CNT_W] <= ra_count_now[e*CNT_W+:CNT_W];
          ra_spos_q[e*NSLOT+:NSLOT]  <= ra_spos_now[e*NSLOT+:NSLOT];
        end
      end
      ra_turn_q  <= ra_turn_next;
      ra_pw_hi_q <= ra_pw_hi_next;
      if (alloc_valid) begin
        ra_tail_q <= ra_tail_q + ra_alloc_span_w[RA_AW:0];
      end
      if (ra_pair) begin
        ra_lookups_q <= ra_lookups_kept - {{(RA_AW - 1) {1'b0}}, 2'd2};
      end else if (ra_release) begin
        ra_lookups_q <= ra_lookups_kept - {{RA_AW{1'b0}}, 1'b1};
      end else begin
        ra_lookups_q <= ra_lookups_kept;
      end
      if (ra_alloc_store) begin
        ra_wr_store_q <= !ra_wr_store_q;
        if (ra_wr_store_q) begin
          ra_wr1_oh_q <= {ra_wr1_oh_q[STORE_N-2:0], ra_wr1_oh_q[STORE_N-1]};
        end else begin
          ra_wr0_oh_q <= {ra_wr0_oh_q[STORE_N-2:0], ra_wr0_oh_q[STORE_N-1]};
        end
      end
      if (ra_release && (ra_pair || !ra_head_store_q)) begin
        ra_rd0_oh_q <= {ra_rd0_oh_q[STORE_N-2:0], ra_rd0_oh_q[STORE_N-1]};
      end
      if (ra_release && (ra_pair || ra_head_store_q)) begin
        ra_rd1_oh_q <= {ra_rd1_oh_q[STORE_N-2:0], ra_rd1_oh_q[STORE_N-1]};
      end
      if (ra_bypass) begin
        ra_head_slot_q <= ra_next_slot;
      end else if (ra_release) begin
        ra_head_slot_q <= ra_pair ? ra_next_slot + {{(SLOT_BITS - 1) {1'b0}}, 1'b1} : ra_next_slot;
      end else if (ra_empty) begin
        ra_head_slot_q <= alloc_ctx[CX_SLOT+:SLOT_BITS];
      end
      if (ra_bypass) begin
        ra_head_q      <= ra_head_one;
        ra_head_oh_q   <= ra_head_oh_one;
        ra_last_spos_q <= {JL_NLONG{1'b0}};
      end else if (ra_release) begin
        ra_head_q       <= ra_pair ? ra_head_after_pair : ra_head_after;
        ra_head_oh_q    <= ra_pair ? ra_pair_oh : ra_next_oh;
        ra_head_store_q <= ra_pair ? ra_head_store_q : !ra_head_store_q;
        ra_last_spos_q  <= ra_pair ? ra_next_spos : ra_head_spos;
      end
    end
  end

  wire [REC_W-1:0] ra_alloc_rec = {
    alloc_span[SPAN_W-1:0], alloc_follow, alloc_queried, alloc_ctx[CTX_W-1:SLOT_BITS]
  };

  always @(posedge clk) begin
    for (i = 0; i < STORE_N; i = i + 1) begin
      if (ra_alloc_store && !ra_wr_store_q && ra_wr0_oh_q[i]) begin
        ra_rec0_q[i*REC_W+:REC_W] <= ra_alloc_rec;
      end
      if (ra_alloc_store && ra_wr_store_q && ra_wr1_oh_q[i]) begin
        ra_rec1_q[i*REC_W+:REC_W] <= ra_alloc_rec;
      end
    end
  end

  // Release register, one side per port. Port p takes the head when the
  // head's slot has parity p and the lookup after it otherwise; a lookup
  // sent on in its allocation cycle takes the port of its own slot.
  reg [NPORT-1:0] ra_port_valid;
  reg [NPORT*CTX_W-1:0] ra_port_ctx;
  reg [NPORT*JL_NLONG-1:0] ra_port_queried;
  reg [NPORT-1:0] ra_port_follow;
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
        ra_port_follow[p] = 1'b0;
        ra_port_span[p*SPAN_W+:SPAN_W] = 2'd1;
        ra_port_spos[p*JL_NLONG+:JL_NLONG] = {JL_NLONG{1'b0}};
        ra_port_prb[p] = 1'b0;
      end else if (ra_port_head) begin
        ra_port_valid[p] = ra_release;
        ra_port_ctx[p*CTX_W+:CTX_W] = ra_head_ctx;
        ra_port_queried[p*JL_NLONG+:JL_NLONG] = ra_head_queried;
        ra_port_follow[p] = ra_head_follow;
        ra_port_span[p*SPAN_W+:SPAN_W] = ra_head_span;
        ra_port_spos[p*JL_NLONG+:JL_NLONG] = ra_head_spos;
        ra_port_prb[p] = ra_head_to_prb;
      end else begin
        ra_port_valid[p] = ra_pair;
        ra_port_ctx[p*CTX_W+:CTX_W] = ra_next_ctx;
        ra_port_queried[p*JL_NLONG+:JL_NLONG] = ra_next_queried;
        ra_port_follow[p] = ra_next_follow;
        ra_port_span[p*SPAN_W+:SPAN_W] = ra_next_span;
        ra_port_spos[p*JL_NLONG+:JL_NLONG] = ra_next_spos;
        ra_port_prb[p] = ra_next_to_prb;
      end
      ra_port_rob[p*ROB_W+:ROB_W] = rob_fields(ra_port_ctx[p*CTX_W+:CTX_W]);
    end
  end

  reg [NPORT-1:0] ra_rel_valid_q;
  reg [NPORT-1:0] ra_rel_prb_q;
  reg [NPORT-1:0] ra_rel_follow_q;
  reg [NPORT*(CTX_W-1)-1:0] ra_rel_ctx_q;
  reg [NPORT*JL_NLONG-1:0] ra_rel_queried_q;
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
      ra_rel_follow_q[p]                     <= ra_port_follow[p];
      ra_rel_span_q[p*SPAN_W+:SPAN_W]        <= ra_port_span[p*SPAN_W+:SPAN_W];
      ra_rel_spos_q[p*JL_NLONG+:JL_NLONG]    <= ra_port_spos[p*JL_NLONG+:JL_NLONG];
    end
    rob0_slot_q <= ra_port_ctx[CX_SLOT+:7];
    {rob0_kind_q, rob0_nh_q, rob0_len_q} <= ra_port_rob[0+:ROB_W];
    rob1_slot_q <= ra_port_ctx[CTX_W+CX_SLOT+:7];
    {rob1_kind_q, rob1_nh_q, rob1_len_q} <= ra_port_rob[ROB_W+:ROB_W];
  end

  // Credit returns of the release register. A follower holds its leader's
  // queried count and returns what the positive lengths it takes do not
  // cover; any other lookup has returned its negative answers already. Each
  // released lookup returns its span as entry credits.
  reg [6:0] ra_pos_count;
  reg [6:0] ra_pos_sum;
  reg [6:0] ra_work_sum;
  reg [3:0] ra_span_sum;

  always @* begin
    ra_pos_sum  = 7'd0;
    ra_work_sum = 7'd0;
    ra_span_sum = 4'd0;
    for (p = 0; p < NPORT; p = p + 1) begin
      ra_pos_count = count48(ra_rel_spos_q[p*JL_NLONG+:JL_NLONG]);
      if (ra_rel_valid_q[p]) begin
        ra_pos_sum  = ra_pos_sum + ra_pos_count;
        ra_span_sum = ra_span_sum + {2'b00, ra_rel_span_q[p*SPAN_W+:SPAN_W]};
        if (ra_rel_follow_q[p]) begin
          ra_work_sum = ra_work_sum + count48(ra_rel_queried_q[p*JL_NLONG+:JL_NLONG]) -
              ra_pos_count;
        end
      end
    end
    credit_ret  = ra_work_sum;
    ecredit_ret = ra_span_sum;
  end

  // negative answers of the cycle, returned from a register
  reg [5:0] ra_neg_sum;

  always @* begin
    ra_neg_sum = 6'd0;
    for (a = 0; a < NANS; a = a + 1) begin
      ra_neg_sum = ra_neg_sum + {5'd0, ra_negative[a]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_positives_q <= 7'd0;
      neg_credit_q     <= 6'd0;
    end else begin
      stat_positives_q <= ra_pos_sum;
      neg_credit_q     <= ra_neg_sum;
    end
  end

  // positive-length stages, one a port
  wire [NPORT*JL_NLONG-1:0] ra_pos;

  genvar gp;
  generate
    for (gp = 0; gp < NPORT; gp = gp + 1) begin : g_poslen
      jl_bf_poslen u_poslen (
          .queried(ra_rel_queried_q[gp*JL_NLONG+:JL_NLONG]),
          .by_rank(ra_rel_spos_q[gp*JL_NLONG+:JL_NLONG]),
          .pos    (ra_pos[gp*JL_NLONG+:JL_NLONG])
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

// Reassembly of each lookup's filter answers, in arrival order. An entry
// holds a pending and a positive bit per candidate length. The oldest entry
// is released once it has no pending length: to the probe unit if any length
// was positive, else straight to the reorder buffer with the index answer.
// A pending bit clears when its word leaves the RAM, a cycle ahead of the
// test result, so the oldest entry can be released in the cycle its last
// results arrive, with those results merged into its positive set.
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
    input  wire [     47:0] alloc_mask,
    input  wire [      5:0] alloc_mask_count,
    output wire             alloc_ready,
    output wire [RA_AW-1:0] alloc_id,

    input wire [          255:0] read_valid,
    input wire [(256*RA_AW)-1:0] read_id,
    input wire [    (256*6)-1:0] read_len,

    input wire [          255:0] ans_pos,
    input wire [(256*RA_AW)-1:0] ans_id,
    input wire [    (256*6)-1:0] ans_len,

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

    output reg  [    5:0] credit_ret_q,
    output reg  [    6:0] stat_positives_q,
    output wire [RA_AW:0] occupancy
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 1 << RA_AW;
  localparam NANS = 256;
  localparam LEN_W = 6;
  localparam LSTRIDE = 1 << LEN_W;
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
  localparam CX_MCNT = 99;
  localparam CX_W = 105;

  integer                      a;
  integer                      e;
  integer                      g;
  integer                      k;

  reg     [           RA_AW:0] ra_head_q;
  reg     [           RA_AW:0] ra_tail_q;
  reg     [DEPTH*JL_NLONG-1:0] ra_pend_q;
  reg     [DEPTH*JL_NLONG-1:0] ra_pos_q;
  reg     [          CX_W-1:0] ra_ctx_q         [0:DEPTH-1];

  reg     [DEPTH*JL_NLONG-1:0] ra_clear;
  reg     [DEPTH*JL_NLONG-1:0] ra_set;
  reg     [DEPTH*JL_NLONG-1:0] ra_pend_next;
  reg     [DEPTH*JL_NLONG-1:0] ra_pos_next;
  reg     [ DEPTH*LSTRIDE-1:0] ra_clear_wide;
  reg     [ DEPTH*LSTRIDE-1:0] ra_set_wide;
  reg     [       LSTRIDE-1:0] ra_len_dec;
  reg     [         DEPTH-1:0] ra_id_dec;
  reg     [       LSTRIDE-1:0] ra_head_set_wide;
  reg                          ra_head_hit;
  reg                          ra_head_any_set;

  wire    [         RA_AW-1:0] ra_head;
  wire    [         RA_AW-1:0] ra_tail;
  wire                         ra_empty;
  wire    [      JL_NLONG-1:0] ra_head_pend;
  wire    [      JL_NLONG-1:0] ra_head_pos;
  wire    [      JL_NLONG-1:0] ra_head_pos_q;
  wire    [          CX_W-1:0] ra_head_ctx;
  wire                         ra_release;
  wire                         ra_to_prb;
  wire    [          CX_W-1:0] ra_alloc_ctx;

  // release credit pipeline
  reg                          ra_rel_valid_q;
  reg     [      JL_NLONG-1:0] ra_rel_pos_q;
  reg     [               5:0] ra_rel_mcnt_q;
  reg                          ra_cnt_valid_q;
  reg     [   NGROUP*GC_W-1:0] ra_cnt_grp_q;
  reg     [               5:0] ra_cnt_mcnt_q;
  reg     [   NGROUP*GC_W-1:0] ra_cnt_grp;
  reg     [          GC_W-1:0] ra_acc;
  reg     [               5:0] ra_pos_count;

  assign ra_head = ra_head_q[RA_AW-1:0];
  assign ra_tail = ra_tail_q[RA_AW-1:0];
  assign ra_empty = (ra_head_q == ra_tail_q);
  assign occupancy = ra_tail_q - ra_head_q;
  assign alloc_ready = (occupancy != FULL);
  assign alloc_id = ra_tail;

  assign ra_head_pend = ra_pend_q[ra_head*JL_NLONG+:JL_NLONG];
  assign ra_head_pos_q = ra_pos_q[ra_head*JL_NLONG+:JL_NLONG];
  assign ra_head_pos = ra_head_pos_q | ra_head_set_wide[JL_NLONG-1:0];
  assign ra_head_ctx = ra_ctx_q[ra_head];
  assign ra_release = !ra_empty && (ra_head_pend == {JL_NLONG{1'b0}});
  assign ra_to_prb = (ra_head_pos_q != {JL_NLONG{1'b0}}) || ra_head_any_set;

  assign ra_alloc_ctx = {
    alloc_mask_count,
    alloc_uncorrectable,
    alloc_short_nh,
    alloc_short_len,
    alloc_short_valid,
    alloc_prefix,
    alloc_family,
    alloc_slot
  };

  // reads and answers from every bank, decoded over a stride of 64 lengths
  always @* begin
    ra_clear_wide = {(DEPTH * LSTRIDE) {1'b0}};
    ra_set_wide   = {(DEPTH * LSTRIDE) {1'b0}};
    for (a = 0; a < NANS; a = a + 1) begin
      ra_len_dec = {{(LSTRIDE - 1) {1'b0}}, 1'b1} << read_len[a*LEN_W+:LEN_W];
      ra_id_dec  = {{(DEPTH - 1) {1'b0}}, 1'b1} << read_id[a*RA_AW+:RA_AW];
      for (e = 0; e < DEPTH; e = e + 1) begin
        ra_clear_wide[e*LSTRIDE+:LSTRIDE] = ra_clear_wide[e*LSTRIDE+:LSTRIDE] |
            (ra_len_dec & {LSTRIDE{read_valid[a] && ra_id_dec[e]}});
      end
      ra_len_dec = {{(LSTRIDE - 1) {1'b0}}, 1'b1} << ans_len[a*LEN_W+:LEN_W];
      ra_id_dec  = {{(DEPTH - 1) {1'b0}}, 1'b1} << ans_id[a*RA_AW+:RA_AW];
      for (e = 0; e < DEPTH; e = e + 1) begin
        ra_set_wide[e*LSTRIDE+:LSTRIDE] = ra_set_wide[e*LSTRIDE+:LSTRIDE] |
            (ra_len_dec & {LSTRIDE{ans_pos[a] && ra_id_dec[e]}});
      end
    end
    for (e = 0; e < DEPTH; e = e + 1) begin
      ra_clear[e*JL_NLONG+:JL_NLONG] = ra_clear_wide[e*LSTRIDE+:JL_NLONG];
      ra_set[e*JL_NLONG+:JL_NLONG]   = ra_set_wide[e*LSTRIDE+:JL_NLONG];
    end
    ra_pend_next = ra_pend_q & ~ra_clear;
    ra_pos_next  = ra_pos_q | ra_set;
    if (alloc_valid) begin
      ra_pend_next[ra_tail*JL_NLONG+:JL_NLONG] = alloc_mask;
      ra_pos_next[ra_tail*JL_NLONG+:JL_NLONG]  = {JL_NLONG{1'b0}};
    end
  end

  // positive answers for the oldest entry in this cycle, compared against the
  // head directly to keep the full decode off the release path
  always @* begin
    ra_head_set_wide = {LSTRIDE{1'b0}};
    ra_head_any_set  = 1'b0;
    for (a = 0; a < NANS; a = a + 1) begin
      ra_head_hit = ans_pos[a] && (ans_id[a*RA_AW+:RA_AW] == ra_head);
      ra_head_any_set = ra_head_any_set || ra_head_hit;
      ra_head_set_wide = ra_head_set_wide |
          (({{(LSTRIDE - 1) {1'b0}}, 1'b1} << ans_len[a*LEN_W+:LEN_W]) & {LSTRIDE{ra_head_hit}});
    end
  end

  // window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_head_q <= {(RA_AW + 1) {1'b0}};
      ra_tail_q <= {(RA_AW + 1) {1'b0}};
      ra_pend_q <= {(DEPTH * JL_NLONG) {1'b0}};
      ra_pos_q  <= {(DEPTH * JL_NLONG) {1'b0}};
    end else begin
      ra_pend_q <= ra_pend_next;
      ra_pos_q  <= ra_pos_next;
      if (alloc_valid) begin
        ra_tail_q <= ra_tail_q + 1'b1;
      end
      if (ra_release) begin
        ra_head_q <= ra_head_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      ra_ctx_q[ra_tail] <= ra_alloc_ctx;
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
      rob_valid_q    <= ra_release && !ra_to_prb;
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
    rob_slot_q        <= ra_head_ctx[CX_SLOT+:7];
    if (ra_head_ctx[CX_UNC]) begin
      rob_kind_q <= JL_KIND_ERROR;
      rob_nh_q   <= {JL_NH_W{1'b0}};
      rob_len_q  <= {JL_LEN_W{1'b0}};
    end else if (ra_head_ctx[CX_SV]) begin
      rob_kind_q <= JL_KIND_MATCH;
      rob_nh_q   <= ra_head_ctx[CX_SNH+:20];
      rob_len_q  <= {2'b00, ra_head_ctx[CX_SLEN+:5]};
    end else begin
      rob_kind_q <= JL_KIND_DEFAULT;
      rob_nh_q   <= {JL_NH_W{1'b0}};
      rob_len_q  <= {JL_LEN_W{1'b0}};
    end
    ra_rel_pos_q  <= ra_head_pos;
    ra_rel_mcnt_q <= ra_head_ctx[CX_MCNT+:6];
  end

  // release credits: mask count less positive count, over two stages
  always @* begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      ra_acc = {GC_W{1'b0}};
      for (k = 0; k < GROUP; k = k + 1) begin
        ra_acc = ra_acc + {3'b000, ra_rel_pos_q[g*GROUP+k]};
      end
      ra_cnt_grp[g*GC_W+:GC_W] = ra_acc;
    end
    ra_pos_count = 6'd0;
    for (g = 0; g < NGROUP; g = g + 1) begin
      ra_pos_count = ra_pos_count + {2'b00, ra_cnt_grp_q[g*GC_W+:GC_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_cnt_valid_q   <= 1'b0;
      ra_cnt_grp_q     <= {(NGROUP * GC_W) {1'b0}};
      ra_cnt_mcnt_q    <= 6'd0;
      credit_ret_q     <= 6'd0;
      stat_positives_q <= 7'd0;
    end else begin
      ra_cnt_valid_q <= ra_rel_valid_q;
      ra_cnt_grp_q   <= ra_cnt_grp;
      ra_cnt_mcnt_q  <= ra_rel_mcnt_q;
      if (ra_cnt_valid_q) begin
        credit_ret_q     <= ra_cnt_mcnt_q - ra_pos_count;
        stat_positives_q <= {1'b0, ra_pos_count};
      end else begin
        credit_ret_q     <= 6'd0;
        stat_positives_q <= 7'd0;
      end
    end
  end

endmodule

// One filter bank's query queue, read pipeline and test. Queries wait in
// eight entries kept in age order. Each cycle the oldest query (an incoming
// one when the queue is empty) picks the word to read, and every queued or
// incoming query for that word leaves the queue with it as one group. The
// group travels beside the read, and the word answers every query in it as
// it leaves the RAM. An engine write takes the RAM cycle when no
// query waits, or at once when it is urgent. The RAM is driven straight from
// the pick, so a query that finds the queue empty is read in the cycle it
// arrives.
module jl_bf_queue #(
    parameter BF_WORD_AW = 12,
    parameter RA_AW = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [               1:0] in_valid,
    input wire [(2*BF_WORD_AW)-1:0] in_word,
    input wire [        (2*36)-1:0] in_bits,
    input wire [     (2*RA_AW)-1:0] in_id,
    input wire [         (2*6)-1:0] in_len,

    input  wire                  wr_req,
    input  wire                  wr_urgent,
    input  wire [BF_WORD_AW-1:0] wr_word,
    input  wire [          63:0] wr_data,
    output wire                  wr_claim,

    input wire                  init_go,
    input wire [BF_WORD_AW-1:0] init_addr,

    output wire                  ram_en,
    output wire                  ram_we,
    output reg  [BF_WORD_AW-1:0] ram_addr,
    output reg  [          64:0] ram_wdata,
    input  wire [          64:0] ram_rdata,

    output wire [          7:0] read_valid_b,
    output wire [(8*RA_AW)-1:0] read_id_b,
    output wire [    (8*6)-1:0] read_len_b,

    output reg  [           7:0] ans_valid_q,
    output reg  [           7:0] ans_pos_q,
    output reg  [ (8*RA_AW)-1:0] ans_id_q,
    output reg  [     (8*6)-1:0] ans_len_q,
    output reg  [           3:0] freed_q,
    output reg                   perr_q,
    output reg  [BF_WORD_AW-1:0] perr_word_q,
    output wire [           7:0] occupied
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 8;
  localparam BITS_W = JL_BF_K * JL_BF_BIT_W;
  localparam LEN_W = 6;

  integer                          i;
  integer                          j;
  integer                          k;

  // queued queries
  reg     [             DEPTH-1:0] qu_valid_q;
  reg     [       DEPTH*DEPTH-1:0] qu_age_q;
  reg     [  DEPTH*BF_WORD_AW-1:0] qu_word_q;
  reg     [      DEPTH*BITS_W-1:0] qu_bits_q;
  reg     [       DEPTH*RA_AW-1:0] qu_id_q;
  reg     [       DEPTH*LEN_W-1:0] qu_len_q;

  // group beside the read, at the RAM output
  reg     [             DEPTH-1:0] qu_grp_valid_b_q;
  reg     [DEPTH*JL_BF_WORD_W-1:0] qu_grp_mask_b_q;
  reg     [       DEPTH*RA_AW-1:0] qu_grp_id_b_q;
  reg     [       DEPTH*LEN_W-1:0] qu_grp_len_b_q;
  reg                              qu_rd_b_q;
  reg     [        BF_WORD_AW-1:0] qu_word_b_q;

  reg     [             DEPTH-1:0] qu_oldest;
  reg     [        BF_WORD_AW-1:0] qu_pick_word;
  reg     [             DEPTH-1:0] qu_cover;
  reg     [                   1:0] qu_in_cover;
  reg     [             DEPTH-1:0] qu_slot0;
  reg     [             DEPTH-1:0] qu_slot1;
  reg                              qu_seen;
  reg     [             DEPTH-1:0] qu_grp_valid;
  reg     [       DEPTH*RA_AW-1:0] qu_grp_id;
  reg     [       DEPTH*LEN_W-1:0] qu_grp_len;
  reg     [             DEPTH-1:0] qu_valid_next;
  reg     [       DEPTH*DEPTH-1:0] qu_age_next;
  reg     [                   3:0] qu_leave_count;
  reg     [             DEPTH-1:0] qu_grp_match;
  reg     [                   3:0] qu_match_count;

  reg     [             DEPTH-1:0] qu_pos;
  reg                              qu_bad;
  reg     [DEPTH*JL_BF_WORD_W-1:0] qu_grp_mask;
  reg     [DEPTH*JL_BF_WORD_W-1:0] qu_mask;
  reg     [    2*JL_BF_WORD_W-1:0] qu_in_mask;

  wire                             qu_any_queued;
  wire                             qu_any_cand;
  wire                             qu_read;
  wire    [      JL_BF_WORD_W-1:0] qu_bits_b;

  assign qu_any_queued = |qu_valid_q;
  assign qu_any_cand = qu_any_queued || in_valid[0];
  assign wr_claim = wr_req && !init_go && (!qu_any_cand || wr_urgent);
  assign qu_read = qu_any_cand && !wr_claim && !init_go;
  assign ram_en = init_go || wr_claim || qu_read;
  assign ram_we = init_go || wr_claim;
  assign occupied = qu_valid_q;
  assign qu_bits_b = ram_rdata[JL_BF_WORD_W-1:0];
  assign read_valid_b = qu_grp_valid_b_q;
  assign read_id_b = qu_grp_id_b_q;
  assign read_len_b = qu_grp_len_b_q;

  // word to read: the oldest queued query, else the first incoming one
  always @* begin
    qu_pick_word = {BF_WORD_AW{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      qu_oldest[i] = qu_valid_q[i];
      for (j = 0; j < DEPTH; j = j + 1) begin
        if (qu_valid_q[j] && qu_age_q[j*DEPTH+i]) begin
          qu_oldest[i] = 1'b0;
        end
      end
      if (qu_oldest[i]) begin
        qu_pick_word = qu_pick_word | qu_word_q[i*BF_WORD_AW+:BF_WORD_AW];
      end
    end
    if (!qu_any_queued) begin
      qu_pick_word = in_word[0+:BF_WORD_AW];
    end
  end

  // free slots for the incoming queries
  always @* begin
    qu_slot0 = {DEPTH{1'b0}};
    qu_slot1 = {DEPTH{1'b0}};
    qu_seen  = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (!qu_valid_q[i] && !qu_seen) begin
        qu_slot0[i] = 1'b1;
        qu_seen = 1'b1;
      end
    end
    qu_seen = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (!qu_valid_q[i] && !qu_slot0[i] && !qu_seen) begin
        qu_slot1[i] = 1'b1;
        qu_seen = 1'b1;
      end
    end
    if (!in_valid[0]) begin
      qu_slot0 = {DEPTH{1'b0}};
    end
    if (!in_valid[1]) begin
      qu_slot1 = {DEPTH{1'b0}};
    end
  end

  // group of the read: every query for the picked word
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      qu_cover[i] = qu_valid_q[i] && (qu_word_q[i*BF_WORD_AW+:BF_WORD_AW] == qu_pick_word);
    end
    qu_in_cover[0] = in_valid[0] && (in_word[0+:BF_WORD_AW] == qu_pick_word);
    qu_in_cover[1] = in_valid[1] && (in_word[BF_WORD_AW+:BF_WORD_AW] == qu_pick_word);
    qu_grp_match = qu_cover | (qu_slot0 & {DEPTH{qu_in_cover[0]}}) |
        (qu_slot1 & {DEPTH{qu_in_cover[1]}});
    qu_match_count = 4'd0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      qu_match_count = qu_match_count + {3'b000, qu_grp_match[i]};
    end

    // the read decision gates the group last, so engine and init requests
    // stay off the compare and count paths
    qu_grp_valid   = qu_grp_match & {DEPTH{qu_read}};
    qu_leave_count = qu_read ? qu_match_count : 4'd0;
    qu_valid_next  = qu_valid_q | qu_slot0 | qu_slot1;
    if (qu_read) begin
      qu_valid_next = qu_valid_next & ~qu_grp_match;
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (qu_slot0[i]) begin
        qu_grp_id[i*RA_AW+:RA_AW]  = in_id[0+:RA_AW];
        qu_grp_len[i*LEN_W+:LEN_W] = in_len[0+:LEN_W];
      end else if (qu_slot1[i]) begin
        qu_grp_id[i*RA_AW+:RA_AW]  = in_id[RA_AW+:RA_AW];
        qu_grp_len[i*LEN_W+:LEN_W] = in_len[LEN_W+:LEN_W];
      end else begin
        qu_grp_id[i*RA_AW+:RA_AW]  = qu_id_q[i*RA_AW+:RA_AW];
        qu_grp_len[i*LEN_W+:LEN_W] = qu_len_q[i*LEN_W+:LEN_W];
      end
    end
  end

  // age order: a new query is younger than every other, port 0 older than port 1
  always @* begin
    qu_age_next = qu_age_q;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (qu_slot0[i]) begin
        for (j = 0; j < DEPTH; j = j + 1) begin
          qu_age_next[i*DEPTH+j] = 1'b0;
          qu_age_next[j*DEPTH+i] = (j != i);
        end
      end
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (qu_slot1[i]) begin
        for (j = 0; j < DEPTH; j = j + 1) begin
          qu_age_next[i*DEPTH+j] = 1'b0;
          qu_age_next[j*DEPTH+i] = (j != i);
        end
      end
    end
  end

  // bit masks of the group, decoded in the RAM cycle so that each bit of
  // the read word drives one gate per entry at the RAM output. Queued and
  // incoming queries are decoded apart and selected after, which keeps the
  // decode off the free-slot path.
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      qu_mask[i*JL_BF_WORD_W+:JL_BF_WORD_W] = {JL_BF_WORD_W{1'b0}};
      for (k = 0; k < JL_BF_K; k = k + 1) begin
        qu_mask[i*JL_BF_WORD_W+:JL_BF_WORD_W] = qu_mask[i*JL_BF_WORD_W+:JL_BF_WORD_W] |
            ({{(JL_BF_WORD_W - 1) {1'b0}}, 1'b1} <<
             qu_bits_q[i*BITS_W+k*JL_BF_BIT_W+:JL_BF_BIT_W]);
      end
    end
    for (i = 0; i < 2; i = i + 1) begin
      qu_in_mask[i*JL_BF_WORD_W+:JL_BF_WORD_W] = {JL_BF_WORD_W{1'b0}};
      for (k = 0; k < JL_BF_K; k = k + 1) begin
        qu_in_mask[i*JL_BF_WORD_W+:JL_BF_WORD_W] = qu_in_mask[i*JL_BF_WORD_W+:JL_BF_WORD_W] |
            ({{(JL_BF_WORD_W - 1) {1'b0}}, 1'b1} <<
             in_bits[i*BITS_W+k*JL_BF_BIT_W+:JL_BF_BIT_W]);
      end
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (qu_slot0[i]) begin
        qu_grp_mask[i*JL_BF_WORD_W+:JL_BF_WORD_W] = qu_in_mask[0+:JL_BF_WORD_W];
      end else if (qu_slot1[i]) begin
        qu_grp_mask[i*JL_BF_WORD_W+:JL_BF_WORD_W] = qu_in_mask[JL_BF_WORD_W+:JL_BF_WORD_W];
      end else begin
        qu_grp_mask[i*JL_BF_WORD_W+:JL_BF_WORD_W] = qu_mask[i*JL_BF_WORD_W+:JL_BF_WORD_W];
      end
    end
  end

  // test of the returned word
  always @* begin
    qu_bad = ^ram_rdata;
    for (i = 0; i < DEPTH; i = i + 1) begin
      qu_pos[i] = qu_grp_valid_b_q[i] &&
          (qu_bad || ((qu_grp_mask_b_q[i*JL_BF_WORD_W+:JL_BF_WORD_W] & ~qu_bits_b) == {JL_BF_WORD_W{1'b0}}));
    end
  end

  // control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qu_valid_q       <= {DEPTH{1'b0}};
      qu_age_q         <= {(DEPTH * DEPTH) {1'b0}};
      qu_rd_b_q        <= 1'b0;
      qu_grp_valid_b_q <= {DEPTH{1'b0}};
      ans_valid_q      <= {DEPTH{1'b0}};
      ans_pos_q        <= {DEPTH{1'b0}};
      freed_q          <= 4'd0;
      perr_q           <= 1'b0;
    end else begin
      qu_valid_q       <= qu_valid_next;
      qu_age_q         <= qu_age_next;
      qu_rd_b_q        <= qu_read;
      qu_grp_valid_b_q <= qu_grp_valid;
      ans_valid_q      <= qu_grp_valid_b_q;
      ans_pos_q        <= qu_pos;
      freed_q          <= qu_leave_count;
      perr_q           <= qu_rd_b_q && qu_bad;
    end
  end

  // RAM port
  always @* begin
    if (init_go) begin
      ram_addr  = init_addr;
      ram_wdata = {(JL_BF_WORD_W + 1) {1'b0}};
    end else if (wr_claim) begin
      ram_addr  = wr_word;
      ram_wdata = {^wr_data, wr_data};
    end else begin
      ram_addr  = qu_pick_word;
      ram_wdata = {^wr_data, wr_data};
    end
  end

  // data registers
  always @(posedge clk) begin
    qu_word_b_q     <= ram_addr;
    perr_word_q     <= qu_word_b_q;
    qu_grp_mask_b_q <= qu_grp_mask;
    qu_grp_id_b_q   <= qu_grp_id;
    qu_grp_len_b_q  <= qu_grp_len;
    ans_id_q        <= qu_grp_id_b_q;
    ans_len_q       <= qu_grp_len_b_q;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (qu_slot0[i]) begin
        qu_word_q[i*BF_WORD_AW+:BF_WORD_AW] <= in_word[0+:BF_WORD_AW];
        qu_bits_q[i*BITS_W+:BITS_W] <= in_bits[0+:BITS_W];
        qu_id_q[i*RA_AW+:RA_AW] <= in_id[0+:RA_AW];
        qu_len_q[i*LEN_W+:LEN_W] <= in_len[0+:LEN_W];
      end
      if (qu_slot1[i]) begin
        qu_word_q[i*BF_WORD_AW+:BF_WORD_AW] <= in_word[BF_WORD_AW+:BF_WORD_AW];
        qu_bits_q[i*BITS_W+:BITS_W] <= in_bits[BITS_W+:BITS_W];
        qu_id_q[i*RA_AW+:RA_AW] <= in_id[RA_AW+:RA_AW];
        qu_len_q[i*LEN_W+:LEN_W] <= in_len[LEN_W+:LEN_W];
      end
    end
  end

endmodule

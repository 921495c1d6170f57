// One filter bank's queue, read and test. Queries wait in DEPTH entries.
// When the bank may read, the oldest waiting query (an incoming one when
// none waits) picks the word, and every waiting or incoming query for that
// word is marked read. The word is tested against one read query a cycle,
// from the RAM output in the first cycle and from the held copy after, and
// the bank reads again only when at most one read query remains. A positive
// answer stays in the answer register until reassembly takes it, and the
// bank answers nothing else meanwhile. An engine write takes the RAM in a
// cycle without a read, or at once when urgent.
module jl_bf_bank #(
    parameter BF_WORD_AW = 12,
    parameter TAG_W = 10,
    parameter DEPTH = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [               1:0] in_valid,
    input wire [(2*BF_WORD_AW)-1:0] in_word,
    input wire [        (2*36)-1:0] in_bits,
    input wire [     (2*TAG_W)-1:0] in_tag,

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

    output reg                   ans_valid_q,
    output reg                   ans_pos_q,
    output reg  [     TAG_W-1:0] ans_tag_q,
    input  wire                  ans_take,
    output reg                   freed_q,
    output reg                   perr_q,
    output reg  [BF_WORD_AW-1:0] perr_word_q,
    output wire [     DEPTH-1:0] occupied,
    output wire [     DEPTH-1:0] read_state
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BITS_W = JL_BF_K * JL_BF_BIT_W;
  localparam RAM_W = JL_BF_WORD_W + 1;

  integer                        i;
  integer                        j;
  integer                        k;

  // entries
  reg     [           DEPTH-1:0] bk_valid_q;
  reg     [           DEPTH-1:0] bk_read_q;
  reg     [     DEPTH*DEPTH-1:0] bk_age_q;
  reg     [DEPTH*BF_WORD_AW-1:0] bk_word_q;
  reg     [    DEPTH*BITS_W-1:0] bk_bits_q;
  reg     [     DEPTH*TAG_W-1:0] bk_tag_q;

  // read in flight and held word
  reg                            bk_rd_b_q;
  reg     [           RAM_W-1:0] bk_held_q;
  reg     [      BF_WORD_AW-1:0] bk_word_b_q;

  reg     [           DEPTH-1:0] bk_wait;
  reg     [           DEPTH-1:0] bk_oldest;
  reg     [      BF_WORD_AW-1:0] bk_pick_word;
  reg     [           DEPTH-1:0] bk_slot0;
  reg     [           DEPTH-1:0] bk_slot1;
  reg     [           DEPTH-1:0] bk_free0;
  reg     [           DEPTH-1:0] bk_free1;
  reg     [           DEPTH-1:0] bk_first;
  reg     [           DEPTH-1:0] bk_second;
  reg                            bk_seen;
  reg                            bk_found;
  reg     [           DEPTH-1:0] bk_match;
  reg     [                 1:0] bk_in_match;
  reg     [           DEPTH-1:0] bk_read_add;
  // read by the formal harness only
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [           DEPTH-1:0] bk_cover;
  reg     [                 1:0] bk_in_cover;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [     DEPTH*DEPTH-1:0] bk_age_next;
  reg                            bk_one_left;
  reg                            bk_none_left;

  // answers
  reg     [           DEPTH-1:0] bk_lowest;
  reg     [           DEPTH-1:0] bk_give0;
  reg     [          BITS_W-1:0] bk_bits0;
  reg     [           TAG_W-1:0] bk_tag0;
  reg     [           RAM_W-1:0] bk_data;
  reg                            bk_bad;
  reg     [    JL_BF_WORD_W-1:0] bk_bits_word;
  reg                            bk_set0;

  wire                           bk_any_wait;
  wire                           bk_ans_wait;
  wire                           bk_ans_free;
  wire                           bk_cand;
  wire                           bk_claim_free;
  wire                           bk_claim_busy;
  wire                           bk_read_free;
  wire                           bk_read_busy;
  wire                           bk_read;
  wire                           bk_any_read;
  wire                           bk_give_any0;
  reg     [      BF_WORD_AW-1:0] bk_addr_free;
  reg     [      BF_WORD_AW-1:0] bk_addr_busy;

  assign occupied   = bk_valid_q;
  assign read_state = bk_read_q;

  // the bank may read when the read query left, if any, is answered this cycle
  always @* begin
    bk_wait = bk_valid_q & ~bk_read_q;
    bk_one_left = ((bk_read_q & (bk_read_q - {{(DEPTH - 1) {1'b0}}, 1'b1})) == {DEPTH{1'b0}});
    bk_none_left = (bk_read_q == {DEPTH{1'b0}});
  end

  // Read decision. Reassembly drives ans_take late in the cycle, so the
  // claim and the read are formed for a free and for a busy answer register
  // from registers alone, and bk_ans_free picks between them last.
  assign bk_ans_wait = ans_valid_q && ans_pos_q;
  assign bk_ans_free = !bk_ans_wait || ans_take;
  assign bk_any_wait = |bk_wait;
  assign bk_cand = bk_any_wait || (in_valid != 2'b00);
  assign bk_claim_free = wr_req && !init_go && (!bk_cand || !bk_one_left || wr_urgent);
  assign bk_claim_busy = wr_req && !init_go && (!bk_cand || !bk_none_left || wr_urgent);
  assign bk_read_free = bk_cand && bk_one_left && !init_go && !bk_claim_free;
  assign bk_read_busy = bk_cand && bk_none_left && !init_go && !bk_claim_busy;

  assign wr_claim = bk_ans_free ? bk_claim_free : bk_claim_busy;
  assign bk_read = bk_ans_free ? bk_read_free : bk_read_busy;
  assign ram_en = init_go || (bk_ans_free ? (bk_claim_free || bk_read_free) :
                              (bk_claim_busy || bk_read_busy));
  assign ram_we = init_go || wr_claim;

  // Two queries that arrive together are taken in stream order, judged from
  // their reassembly tags modulo the tag space. Two queries more than half
  // the ring apart can be misjudged, which only delays a read. Port 1 can
  // also come alone, because the ports serve the even and the odd lanes.
  wire [TAG_W-1:0] bk_tag_gap = in_tag[0+:TAG_W] - in_tag[TAG_W+:TAG_W];
  wire bk_in_swap = (in_valid == 2'b11) && !bk_tag_gap[TAG_W-1];

  // word to read: the oldest waiting query, else the older incoming one
  always @* begin
    bk_pick_word = {BF_WORD_AW{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      bk_oldest[i] = bk_wait[i];
      for (j = 0; j < DEPTH; j = j + 1) begin
        if (bk_wait[j] && bk_age_q[j*DEPTH+i]) begin
          bk_oldest[i] = 1'b0;
        end
      end
      if (bk_oldest[i]) begin
        bk_pick_word = bk_pick_word | bk_word_q[i*BF_WORD_AW+:BF_WORD_AW];
      end
    end
    if (!bk_any_wait) begin
      bk_pick_word = (in_valid[0] && !bk_in_swap) ? in_word[0+:BF_WORD_AW] :
          in_word[BF_WORD_AW+:BF_WORD_AW];
    end
  end

  // free entries for the incoming queries; port 1 alone takes the first
  always @* begin
    bk_free0 = {DEPTH{1'b0}};
    bk_free1 = {DEPTH{1'b0}};
    bk_seen  = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (!bk_valid_q[i] && !bk_seen) begin
        bk_free0[i] = 1'b1;
        bk_seen = 1'b1;
      end
    end
    bk_seen = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (!bk_valid_q[i] && !bk_free0[i] && !bk_seen) begin
        bk_free1[i] = 1'b1;
        bk_seen = 1'b1;
      end
    end
    bk_slot0 = bk_free0;
    bk_slot1 = bk_free1;
    if (!in_valid[0]) begin
      bk_slot0 = {DEPTH{1'b0}};
      bk_slot1 = bk_free0;
    end
    if (!in_valid[1]) begin
      bk_slot1 = {DEPTH{1'b0}};
    end
  end

  // the group of a read, which bk_read then enables
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      bk_match[i] = bk_wait[i] && (bk_word_q[i*BF_WORD_AW+:BF_WORD_AW] == bk_pick_word);
    end
    bk_in_match[0] = in_valid[0] && (in_word[0+:BF_WORD_AW] == bk_pick_word);
    bk_in_match[1] = in_valid[1] && (in_word[BF_WORD_AW+:BF_WORD_AW] == bk_pick_word);
    bk_read_add = bk_match | (bk_slot0 & {DEPTH{bk_in_match[0]}}) |
        (bk_slot1 & {DEPTH{bk_in_match[1]}});
    bk_cover = bk_match & {DEPTH{bk_read}};
    bk_in_cover = bk_in_match & {2{bk_read}};
  end

  // age order: a new query is younger than every other, and of two new ones
  // the one later in the stream is the younger
  always @* begin
    bk_first = bk_in_swap ? bk_slot1 : bk_slot0;
    bk_second = bk_in_swap ? bk_slot0 : bk_slot1;
    bk_age_next = bk_age_q;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (bk_first[i]) begin
        for (j = 0; j < DEPTH; j = j + 1) begin
          bk_age_next[i*DEPTH+j] = 1'b0;
          bk_age_next[j*DEPTH+i] = (j != i);
        end
      end
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (bk_second[i]) begin
        for (j = 0; j < DEPTH; j = j + 1) begin
          bk_age_next[i*DEPTH+j] = 1'b0;
          bk_age_next[j*DEPTH+i] = (j != i);
        end
      end
    end
  end

  // The lowest read entry is answered when the answer register is free.
  // Its bits, tag and test come from registers and the RAM output alone,
  // and bk_ans_free only enables the answer and the entry update.
  always @* begin
    bk_lowest = {DEPTH{1'b0}};
    bk_found  = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (bk_read_q[i] && !bk_found) begin
        bk_lowest[i] = 1'b1;
        bk_found = 1'b1;
      end
    end
    bk_bits0 = {BITS_W{1'b0}};
    bk_tag0  = {TAG_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      bk_bits0 = bk_bits0 | ({BITS_W{bk_lowest[i]}} & bk_bits_q[i*BITS_W+:BITS_W]);
      bk_tag0  = bk_tag0 | ({TAG_W{bk_lowest[i]}} & bk_tag_q[i*TAG_W+:TAG_W]);
    end
    bk_give0 = bk_lowest & {DEPTH{bk_ans_free}};
  end

  assign bk_any_read  = |bk_read_q;
  assign bk_give_any0 = bk_any_read && bk_ans_free;

  // test: six selects on the word, positive on bad parity
  always @* begin
    bk_data = bk_rd_b_q ? ram_rdata : bk_held_q;
    bk_bad = ^bk_data;
    bk_bits_word = bk_data[JL_BF_WORD_W-1:0];
    bk_set0 = 1'b1;
    for (k = 0; k < JL_BF_K; k = k + 1) begin
      bk_set0 = bk_set0 && bk_bits_word[bk_bits0[k*JL_BF_BIT_W+:JL_BF_BIT_W]];
    end
  end

  // control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_valid_q  <= {DEPTH{1'b0}};
      bk_read_q   <= {DEPTH{1'b0}};
      bk_age_q    <= {(DEPTH * DEPTH) {1'b0}};
      bk_rd_b_q   <= 1'b0;
      ans_valid_q <= 1'b0;
      ans_pos_q   <= 1'b0;
      freed_q     <= 1'b0;
      perr_q      <= 1'b0;
    end else begin
      bk_valid_q <= (bk_valid_q & ~bk_give0) | bk_slot0 | bk_slot1;
      if (bk_ans_free) begin
        bk_read_q <= (bk_read_q & ~bk_lowest) | (bk_read_add & {DEPTH{bk_read_free}});
      end else begin
        bk_read_q <= bk_read_q | (bk_read_add & {DEPTH{bk_read_busy}});
      end
      bk_age_q  <= bk_age_next;
      bk_rd_b_q <= bk_read;
      if (bk_ans_free) begin
        ans_valid_q <= bk_any_read;
        ans_pos_q   <= bk_any_read && (bk_bad || bk_set0);
      end
      freed_q <= bk_give_any0;
      perr_q  <= bk_rd_b_q && ^ram_rdata;
    end
  end

  // RAM port, with the late select last
  always @* begin
    bk_addr_free = bk_claim_free ? wr_word : bk_pick_word;
    bk_addr_busy = bk_claim_busy ? wr_word : bk_pick_word;
    if (init_go) begin
      ram_addr  = init_addr;
      ram_wdata = {RAM_W{1'b0}};
    end else begin
      ram_addr  = bk_ans_free ? bk_addr_free : bk_addr_busy;
      ram_wdata = {^wr_data, wr_data};
    end
  end

  // data registers
  always @(posedge clk) begin
    bk_word_b_q <= ram_addr;
    perr_word_q <= bk_word_b_q;
    if (bk_ans_free) begin
      ans_tag_q <= bk_tag0;
    end
    if (bk_rd_b_q) begin
      bk_held_q <= ram_rdata;
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (bk_slot0[i]) begin
        bk_word_q[i*BF_WORD_AW+:BF_WORD_AW] <= in_word[0+:BF_WORD_AW];
        bk_bits_q[i*BITS_W+:BITS_W] <= in_bits[0+:BITS_W];
        bk_tag_q[i*TAG_W+:TAG_W] <= in_tag[0+:TAG_W];
      end
      if (bk_slot1[i]) begin
        bk_word_q[i*BF_WORD_AW+:BF_WORD_AW] <= in_word[BF_WORD_AW+:BF_WORD_AW];
        bk_bits_q[i*BITS_W+:BITS_W] <= in_bits[BITS_W+:BITS_W];
        bk_tag_q[i*TAG_W+:TAG_W] <= in_tag[TAG_W+:TAG_W];
      end
    end
  end

endmodule

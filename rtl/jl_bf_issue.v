// Query issue. One lookup (or one further pass of a lookup with more than
// sixteen lengths) sits in the window with its sixteen slots. A slot goes to
// port 0 or 1 of its bank by its rank among the pending slots of that bank,
// and it issues when the bank has room for it. A lone slot left over after a
// cycle moves to the spill register, which holds rank 0 of its bank, so the
// next lookup can enter the window at once. A further pass enters ahead of
// the buffer, with the reassembly entry reserved for it at the first pass.
// Bank room is kept here as a count per bank.
module jl_bf_issue #(
    parameter BF_WORD_AW = 12,
    parameter RA_AW = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire              in_valid,
    input  wire [(16*53)-1:0] in_slot_hash,
    input  wire [       15:0] in_slot_valid,
    input  wire              ra_ready,
    input  wire [ RA_AW-1:0] ra_id,
    output wire              in_take,

    input  wire              cont_valid,
    input  wire [(8*53)-1:0] cont_slot_hash,
    input  wire [       7:0] cont_slot_valid,
    input  wire [ RA_AW-1:0] cont_id,
    output wire              cont_take,

    input wire [31:0] bank_freed,

    output reg  [                 63:0] stg_valid_q,
    output reg  [ (64*BF_WORD_AW)-1:0] stg_word_q,
    output reg  [         (64*36)-1:0] stg_bits_q,
    output reg  [(64*(RA_AW+3))-1:0] stg_tag_q,
    output wire [          (32*4)-1:0] space
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSLOT = 16;
  localparam NCONT = 8;
  localparam SLOT_W = 4;
  localparam TAG_W = RA_AW + 3;
  localparam HW = JL_H_BF_W;
  localparam BITS_W = JL_BF_K * JL_BF_BIT_W;
  localparam NPORT = 2 * JL_BF_BANKS;
  localparam SPACE_W = 4;
  localparam [SPACE_W-1:0] QUEUE_DEPTH = 4'd4;

  integer                         b;
  integer                         i;
  integer                         j;

  // window and spill
  reg                             is_w_valid_q;
  reg     [            RA_AW-1:0] is_w_id_q;
  reg     [            NSLOT-1:0] is_w_pend_q;
  reg     [         NSLOT*HW-1:0] is_w_hash_q;
  reg                             is_sp_valid_q;
  reg     [               HW-1:0] is_sp_hash_q;
  reg     [            TAG_W-1:0] is_sp_tag_q;
  reg     [JL_BF_BANKS*SPACE_W-1:0] is_space_q;

  // grants
  reg     [      JL_BF_BANKS-1:0] is_room1;
  reg     [      JL_BF_BANKS-1:0] is_room2;
  reg     [ JL_BF_BANK_W-1:0] is_sp_bank;
  reg                             is_sp_go;
  reg     [NSLOT*JL_BF_BANK_W-1:0] is_bank;
  reg     [            NSLOT-1:0] is_go;
  reg     [            NSLOT-1:0] is_port;
  reg                             is_none_below;
  reg                             is_one_below;
  reg                             is_same;
  reg                             is_sp_same;
  reg                             is_rank0;
  reg                             is_rank1;
  reg     [            NSLOT-1:0] is_pend_next;
  reg                             is_none_left;
  reg                             is_one_left;
  reg     [               HW-1:0] is_left_hash;
  reg     [           SLOT_W-1:0] is_left_idx;

  // ports
  reg     [            NPORT-1:0] is_stg_valid;
  reg     [NPORT*BF_WORD_AW-1:0] is_stg_word;
  reg     [     NPORT*BITS_W-1:0] is_stg_bits;
  reg     [      NPORT*TAG_W-1:0] is_stg_tag;
  reg     [JL_BF_BANKS*SPACE_W-1:0] is_space_next;
  reg     [          SPACE_W-1:0] is_sp;
  reg     [          SPACE_W-1:0] is_taken;
  reg                             is_hit;
  reg     [            TAG_W-1:0] is_tag;

  wire                            is_sp_free;
  wire                            is_w_done;
  wire                            is_spill;

  assign space = is_space_q;

  // bank room
  always @* begin
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      is_sp       = is_space_q[b*SPACE_W+:SPACE_W];
      is_room1[b] = (is_sp != {SPACE_W{1'b0}});
      is_room2[b] = (is_sp[SPACE_W-1:1] != {(SPACE_W - 1) {1'b0}});
    end
    is_sp_bank = is_sp_hash_q[JL_H_BF_BANK_LSB+:JL_BF_BANK_W];
    is_sp_go   = is_sp_valid_q && is_room1[is_sp_bank];
  end

  // slot ranks and grants
  always @* begin
    for (j = 0; j < NSLOT; j = j + 1) begin
      is_bank[j*JL_BF_BANK_W+:JL_BF_BANK_W] = is_w_hash_q[j*HW+JL_H_BF_BANK_LSB+:JL_BF_BANK_W];
    end
    for (j = 0; j < NSLOT; j = j + 1) begin
      is_none_below = 1'b1;
      is_one_below  = 1'b0;
      for (i = 0; i < j; i = i + 1) begin
        is_same = is_w_pend_q[i] && (is_bank[i*JL_BF_BANK_W+:JL_BF_BANK_W] ==
                                     is_bank[j*JL_BF_BANK_W+:JL_BF_BANK_W]);
        if (is_same) begin
          is_one_below  = is_none_below;
          is_none_below = 1'b0;
        end
      end
      is_sp_same = is_sp_valid_q && (is_sp_bank == is_bank[j*JL_BF_BANK_W+:JL_BF_BANK_W]);
      is_rank0 = !is_sp_same && is_none_below;
      is_rank1 = (is_sp_same && is_none_below) || (!is_sp_same && is_one_below);
      is_port[j] = is_rank1;
      is_go[j] = is_w_valid_q && is_w_pend_q[j] &&
          ((is_rank0 && is_room1[is_bank[j*JL_BF_BANK_W+:JL_BF_BANK_W]]) ||
           (is_rank1 && is_room2[is_bank[j*JL_BF_BANK_W+:JL_BF_BANK_W]]));
    end
  end

  // what stays in the window
  always @* begin
    is_pend_next = is_w_pend_q & ~is_go;
    is_none_left = (is_pend_next == {NSLOT{1'b0}});
    is_one_left  = 1'b0;
    is_left_hash = {HW{1'b0}};
    is_left_idx  = {SLOT_W{1'b0}};
    for (j = 0; j < NSLOT; j = j + 1) begin
      if (is_pend_next[j]) begin
        is_left_hash = is_left_hash | is_w_hash_q[j*HW+:HW];
        is_left_idx  = is_left_idx | j[SLOT_W-1:0];
      end
    end
    is_one_left = !is_none_left &&
        ((is_pend_next & (is_pend_next - {{(NSLOT - 1) {1'b0}}, 1'b1})) == {NSLOT{1'b0}});
  end

  assign is_sp_free = !is_sp_valid_q || is_sp_go;
  assign is_w_done = !is_w_valid_q || is_none_left || (is_one_left && is_sp_free);
  assign is_spill = is_w_valid_q && is_one_left && is_sp_free;
  assign cont_take = cont_valid && is_w_done;
  assign in_take = in_valid && ra_ready && is_w_done && !cont_valid;

  // ports: the spill on port 0 of its bank, window slots by rank
  always @* begin
    is_stg_valid = {NPORT{1'b0}};
    is_stg_word  = {(NPORT * BF_WORD_AW) {1'b0}};
    is_stg_bits  = {(NPORT * BITS_W) {1'b0}};
    is_stg_tag   = {(NPORT * TAG_W) {1'b0}};
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      is_hit = is_sp_go && (is_sp_bank == b[JL_BF_BANK_W-1:0]);
      is_stg_valid[b*2] = is_hit;
      is_stg_word[(b*2)*BF_WORD_AW+:BF_WORD_AW] = {BF_WORD_AW{is_hit}} &
          is_sp_hash_q[JL_H_BF_WORD_LSB+:BF_WORD_AW];
      is_stg_bits[(b*2)*BITS_W+:BITS_W] = {BITS_W{is_hit}} &
          is_sp_hash_q[JL_H_BF_BIT_LSB+:BITS_W];
      is_stg_tag[(b*2)*TAG_W+:TAG_W] = {TAG_W{is_hit}} & is_sp_tag_q;
      for (j = 0; j < NSLOT; j = j + 1) begin
        is_tag = {is_w_id_q + {{(RA_AW - 1) {1'b0}}, j[3]}, j[2:0]};
        for (i = 0; i < 2; i = i + 1) begin
          is_hit = is_go[j] && (is_port[j] == i[0]) &&
              (is_bank[j*JL_BF_BANK_W+:JL_BF_BANK_W] == b[JL_BF_BANK_W-1:0]);
          is_stg_valid[b*2+i] = is_stg_valid[b*2+i] || is_hit;
          is_stg_word[(b*2+i)*BF_WORD_AW+:BF_WORD_AW] =
              is_stg_word[(b*2+i)*BF_WORD_AW+:BF_WORD_AW] |
              ({BF_WORD_AW{is_hit}} & is_w_hash_q[j*HW+JL_H_BF_WORD_LSB+:BF_WORD_AW]);
          is_stg_bits[(b*2+i)*BITS_W+:BITS_W] = is_stg_bits[(b*2+i)*BITS_W+:BITS_W] |
              ({BITS_W{is_hit}} & is_w_hash_q[j*HW+JL_H_BF_BIT_LSB+:BITS_W]);
          is_stg_tag[(b*2+i)*TAG_W+:TAG_W] = is_stg_tag[(b*2+i)*TAG_W+:TAG_W] |
              ({TAG_W{is_hit}} & is_tag);
        end
      end
    end
  end

  // bank room: less this cycle's queries, plus the entries freed a cycle ago
  always @* begin
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      is_taken = {{(SPACE_W - 1) {1'b0}}, is_stg_valid[b*2]} +
          {{(SPACE_W - 1) {1'b0}}, is_stg_valid[b*2+1]};
      is_space_next[b*SPACE_W+:SPACE_W] = is_space_q[b*SPACE_W+:SPACE_W] - is_taken +
          {{(SPACE_W - 1) {1'b0}}, bank_freed[b]};
    end
  end

  // window and spill control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_w_valid_q  <= 1'b0;
      is_w_pend_q   <= {NSLOT{1'b0}};
      is_sp_valid_q <= 1'b0;
      is_space_q    <= {JL_BF_BANKS{QUEUE_DEPTH}};
      stg_valid_q   <= {NPORT{1'b0}};
    end else begin
      is_space_q  <= is_space_next;
      stg_valid_q <= is_stg_valid;
      if (is_w_done) begin
        is_w_valid_q <= in_take || cont_take;
        is_w_pend_q  <= cont_take ? {{(NSLOT - NCONT) {1'b0}}, cont_slot_valid} :
            in_take ? in_slot_valid : {NSLOT{1'b0}};
      end else begin
        is_w_pend_q <= is_pend_next;
      end
      if (is_spill) begin
        is_sp_valid_q <= 1'b1;
      end else if (is_sp_go) begin
        is_sp_valid_q <= 1'b0;
      end
    end
  end

  // window and spill data, staging
  always @(posedge clk) begin
    if (cont_take) begin
      is_w_id_q   <= cont_id;
      is_w_hash_q <= {{((NSLOT - NCONT) * HW) {1'b0}}, cont_slot_hash};
    end else if (in_take) begin
      is_w_id_q   <= ra_id;
      is_w_hash_q <= in_slot_hash;
    end
    if (is_spill) begin
      is_sp_hash_q <= is_left_hash;
      is_sp_tag_q  <= {is_w_id_q + {{(RA_AW - 1) {1'b0}}, is_left_idx[3]}, is_left_idx[2:0]};
    end
    stg_word_q <= is_stg_word;
    stg_bits_q <= is_stg_bits;
    stg_tag_q  <= is_stg_tag;
  end

endmodule

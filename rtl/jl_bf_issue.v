// Filter query issue. The 32 lane heads are ordered from the lane of the
// oldest query upward, and port p of each bank takes the first head in that
// order among the lanes of parity p that go to the bank. Both ports issue
// when the bank has room for two, and with room for one only the port whose
// head comes first. The ports are registered for the banks, and bank room is
// kept here as a count per bank, one cycle behind the staging register.
module jl_bf_issue #(
    parameter BF_WORD_AW = 12,
    parameter TAG_W = 10,
    parameter QDEPTH = 6
) (
    input wire clk,
    input wire rst_n,

    input  wire [               31:0] head_valid,
    input  wire [(32*(53+TAG_W))-1:0] head_query,
    input  wire [         (32*5)-1:0] head_bank,
    input  wire [                4:0] oldest_lane,
    output wire [               31:0] head_pop,

    input wire [31:0] bank_freed,

    output reg  [               63:0] stg_valid_q,
    output reg  [(64*BF_WORD_AW)-1:0] stg_word_q,
    output reg  [        (64*36)-1:0] stg_bits_q,
    output reg  [     (64*TAG_W)-1:0] stg_tag_q,
    output wire [         (32*3)-1:0] space
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 32;
  localparam LANE_W = 5;
  localparam QUERY_W = JL_H_BF_W + TAG_W;
  localparam TAG_LSB = JL_H_BF_W;
  localparam BITS_W = JL_BF_K * JL_BF_BIT_W;
  localparam NPORT = 2 * JL_BF_BANKS;
  localparam SPACE_W = 3;
  localparam [SPACE_W-1:0] ROOM_FULL = QDEPTH;

  integer                           b;
  integer                           l;
  integer                           m;
  integer                           p;

  reg     [JL_BF_BANKS*SPACE_W-1:0] is_space_q;

  // order
  reg     [ LANES*JL_BF_BANK_W-1:0] is_bank;
  reg     [  LANES*JL_BF_BANKS-1:0] is_bank_hot;
  reg     [              LANES-1:0] is_from_oldest;
  reg     [        LANES*LANES-1:0] is_ahead;
  reg     [              LANES-1:0] is_first_own;
  reg     [              LANES-1:0] is_first_all;

  // room and grants
  reg     [JL_BF_BANKS*SPACE_W-1:0] is_avail;
  reg     [        JL_BF_BANKS-1:0] is_room1;
  reg     [        JL_BF_BANKS-1:0] is_room2;
  reg     [              NPORT-1:0] is_port_any;
  reg     [              NPORT-1:0] is_port_first;
  reg     [              LANES-1:0] is_go;

  // ports
  reg     [      LANES*QUERY_W-1:0] is_first_query;
  reg     [              NPORT-1:0] is_stg_valid;
  reg     [   NPORT*BF_WORD_AW-1:0] is_stg_word;
  reg     [       NPORT*BITS_W-1:0] is_stg_bits;
  reg     [        NPORT*TAG_W-1:0] is_stg_tag;
  reg     [JL_BF_BANKS*SPACE_W-1:0] is_space_next;

  assign space = is_avail;
  assign head_pop = is_go;

  // Bank room. The count register has not yet taken off the ports staged
  // in the cycle before, so the room of this cycle is the count less them,
  // and the grants of this cycle reach the count only through the staging
  // register.
  always @* begin
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      is_avail[b*SPACE_W+:SPACE_W] = is_space_q[b*SPACE_W+:SPACE_W] -
          {{(SPACE_W - 1) {1'b0}}, stg_valid_q[2*b]} - {{(SPACE_W - 1) {1'b0}}, stg_valid_q[2*b+1]};
      is_room1[b] = (is_avail[b*SPACE_W+:SPACE_W] != {SPACE_W{1'b0}});
      is_room2[b] = (is_avail[b*SPACE_W+1+:SPACE_W-1] != {(SPACE_W - 1) {1'b0}});
      is_space_next[b*SPACE_W+:SPACE_W] = is_avail[b*SPACE_W+:SPACE_W] +
          {{(SPACE_W - 1) {1'b0}}, bank_freed[b]};
    end
  end

  // heads' banks, and the lanes at or after the oldest lane
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      is_bank[l*JL_BF_BANK_W+:JL_BF_BANK_W] = head_bank[l*JL_BF_BANK_W+:JL_BF_BANK_W];
      for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
        is_bank_hot[l*JL_BF_BANKS+b] = head_valid[l] &&
            (is_bank[l*JL_BF_BANK_W+:JL_BF_BANK_W] == b[JL_BF_BANK_W-1:0]);
      end
      is_from_oldest[l] = (l[LANE_W-1:0] >= oldest_lane);
    end
  end

  // Lane m is ahead of lane l when it comes first counting upward from the
  // oldest lane and holds a valid head of the same bank. A head is first of
  // its port with none of its own parity ahead, and first at its bank with
  // none ahead at all.
  always @* begin
    is_ahead = {(LANES * LANES) {1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      for (m = l + 1; m < LANES; m = m + 1) begin
        if (is_bank[l*JL_BF_BANK_W+:JL_BF_BANK_W] == is_bank[m*JL_BF_BANK_W+:JL_BF_BANK_W]) begin
          is_ahead[l*LANES+m] = head_valid[m] && is_from_oldest[m] && !is_from_oldest[l];
          is_ahead[m*LANES+l] = head_valid[l] && (is_from_oldest[l] || !is_from_oldest[m]);
        end
      end
    end
    for (l = 0; l < LANES; l = l + 1) begin
      is_first_own[l] = head_valid[l];
      is_first_all[l] = head_valid[l];
      for (m = 0; m < LANES; m = m + 1) begin
        if (is_ahead[l*LANES+m]) begin
          is_first_all[l] = 1'b0;
          if (m % 2 == l % 2) begin
            is_first_own[l] = 1'b0;
          end
        end
      end
    end
  end

  // Ports, port p of bank b at 2b + p, each from the 16 lanes of parity p.
  // A port is valid when any of its lanes has a head for the bank, so the
  // valid bit waits for the order at the bank only with room for one.
  always @* begin
    is_port_any   = {NPORT{1'b0}};
    is_port_first = {NPORT{1'b0}};
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        is_port_any[2*b+l%2] = is_port_any[2*b+l%2] || is_bank_hot[l*JL_BF_BANKS+b];
        is_port_first[2*b+l%2] = is_port_first[2*b+l%2] ||
            (is_bank_hot[l*JL_BF_BANKS+b] && is_first_all[l]);
      end
    end
    for (p = 0; p < NPORT; p = p + 1) begin
      is_stg_valid[p] = is_port_any[p] && (is_room2[p/2] || (is_room1[p/2] && is_port_first[p]));
    end
    // A head that is first of its port holds the port's valid bit, and is
    // first at its bank exactly when its port is.
    for (l = 0; l < LANES; l = l + 1) begin
      is_go[l] = is_first_own[l] &&
          (((is_bank_hot[l*JL_BF_BANKS+:JL_BF_BANKS] & is_room2) != {JL_BF_BANKS{1'b0}}) ||
           (is_first_all[l] &&
            ((is_bank_hot[l*JL_BF_BANKS+:JL_BF_BANKS] & is_room1) != {JL_BF_BANKS{1'b0}})));
    end
  end

  // Port data. Each head is cleared unless it is first of its port, and
  // the ports then take their lanes by bank alone. The late order bit thus
  // meets the data once, where a port select would load the data of every
  // bank's port with it.
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      is_first_query[l*QUERY_W+:QUERY_W] = {QUERY_W{is_first_own[l]}} & head_query[l*QUERY_W+:QUERY_W];
    end
    is_stg_word = {(NPORT * BF_WORD_AW) {1'b0}};
    is_stg_bits = {(NPORT * BITS_W) {1'b0}};
    is_stg_tag  = {(NPORT * TAG_W) {1'b0}};
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        p = 2 * b + l % 2;
        is_stg_word[p*BF_WORD_AW+:BF_WORD_AW] = is_stg_word[p*BF_WORD_AW+:BF_WORD_AW] |
            ({BF_WORD_AW{is_bank_hot[l*JL_BF_BANKS+b]}} &
             is_first_query[l*QUERY_W+JL_H_BF_WORD_LSB+:BF_WORD_AW]);
        is_stg_bits[p*BITS_W+:BITS_W] = is_stg_bits[p*BITS_W+:BITS_W] |
            ({BITS_W{is_bank_hot[l*JL_BF_BANKS+b]}} &
             is_first_query[l*QUERY_W+JL_H_BF_BIT_LSB+:BITS_W]);
        is_stg_tag[p*TAG_W+:TAG_W] = is_stg_tag[p*TAG_W+:TAG_W] |
            ({TAG_W{is_bank_hot[l*JL_BF_BANKS+b]}} & is_first_query[l*QUERY_W+TAG_LSB+:TAG_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_space_q  <= {JL_BF_BANKS{ROOM_FULL}};
      stg_valid_q <= {NPORT{1'b0}};
    end else begin
      is_space_q  <= is_space_next;
      stg_valid_q <= is_stg_valid;
    end
  end

  // staging data, read only with its valid bit
  always @(posedge clk) begin
    stg_word_q <= is_stg_word;
    stg_bits_q <= is_stg_bits;
    stg_tag_q  <= is_stg_tag;
  end

endmodule

// Oldest-ready pick over the 64 slots of one probe lane, in two registered
// levels. The first level finds, in each group of eight, the lowest ready slot
// at or above the head and the lowest ready slot overall. The second level
// takes the first group with a slot at or above the head, else the first group
// with any ready slot, which is the oldest in circular order from the head.
module jl_prb_pick #(
    parameter LANE = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] ready,
    input  wire [ 6:0] head,
    input  wire        accept,
    input  wire        held_valid,
    input  wire [ 5:0] held_idx,
    output wire        cand,
    output wire        older,
    output wire        fire,
    output wire [63:0] fire_onehot,
    output wire [ 5:0] fire_idx
);

  // shared constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_SLOTS = JL_SLOTS / 2;
  localparam GROUP_SIZE = 8;
  localparam GROUP_W = 3;
  localparam GROUPS = LANE_SLOTS / GROUP_SIZE;

  // lowest set bit of eight, one-hot
  function [GROUP_SIZE-1:0] f_first;
    input [GROUP_SIZE-1:0] v;
    begin
      f_first = v & ~((v << 1) | (v << 2) | (v << 3) | (v << 4) | (v << 5) | (v << 6) | (v << 7));
    end
  endfunction

  function [GROUP_W-1:0] f_encode;
    input [GROUP_SIZE-1:0] onehot;
    integer i;
    integer b;
    begin
      f_encode = {GROUP_W{1'b0}};
      for (b = 0; b < GROUP_W; b = b + 1) begin
        for (i = 0; i < GROUP_SIZE; i = i + 1) begin
          if (((i >> b) & 1) != 0) f_encode[b] = f_encode[b] | onehot[i];
        end
      end
    end
  endfunction

  // slots at or above the head, from the registered head
  reg     [LANE_SLOTS-1:0] prb_upper_q;
  reg     [ JL_SLOT_W-1:0] prb_head_q;
  integer                  slot_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_upper_q <= {LANE_SLOTS{1'b0}};
      prb_head_q  <= {JL_SLOT_W{1'b0}};
    end else begin
      prb_head_q <= head;
      for (slot_i = 0; slot_i < LANE_SLOTS; slot_i = slot_i + 1) begin
        prb_upper_q[slot_i] <= ({slot_i[JL_SLOT_W-2:0], LANE[0]} >= head);
      end
    end
  end

  // level 1, one-hot winners per group
  reg [LANE_SLOTS-1:0] prb_hi_s1;
  reg [LANE_SLOTS-1:0] prb_lo_s1;
  integer grp_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_hi_s1 <= {LANE_SLOTS{1'b0}};
      prb_lo_s1 <= {LANE_SLOTS{1'b0}};
    end else begin
      for (grp_i = 0; grp_i < GROUPS; grp_i = grp_i + 1) begin
        prb_hi_s1[grp_i*GROUP_SIZE+:GROUP_SIZE] <= f_first(
            ready[grp_i*GROUP_SIZE+:GROUP_SIZE] & prb_upper_q[grp_i*GROUP_SIZE+:GROUP_SIZE]
        );
        prb_lo_s1[grp_i*GROUP_SIZE+:GROUP_SIZE] <= f_first(ready[grp_i*GROUP_SIZE+:GROUP_SIZE]);
      end
    end
  end

  // level 2
  // The group winners were loaded in the same edge that marked the last pick
  // in flight, so that slot is masked here for one cycle.
  reg  [LANE_SLOTS-1:0] prb_last_q;
  wire [LANE_SLOTS-1:0] prb_hi_live = prb_hi_s1 & ~prb_last_q;
  wire [LANE_SLOTS-1:0] prb_lo_live = prb_lo_s1 & ~prb_last_q;
  reg  [    GROUPS-1:0] prb_hi_grp;
  reg  [    GROUPS-1:0] prb_lo_grp;
  wire                  prb_any_hi = |prb_hi_s1;

  always @(*) begin
    for (grp_i = 0; grp_i < GROUPS; grp_i = grp_i + 1) begin
      prb_hi_grp[grp_i] = |prb_hi_live[grp_i*GROUP_SIZE+:GROUP_SIZE];
      prb_lo_grp[grp_i] = |prb_lo_live[grp_i*GROUP_SIZE+:GROUP_SIZE];
    end
  end

  // An older slot masked for a cycle holds off the younger ones.
  wire [    GROUPS-1:0] prb_grp_pick = prb_any_hi ? f_first(prb_hi_grp) : f_first(prb_lo_grp);
  wire [LANE_SLOTS-1:0] prb_live = prb_any_hi ? prb_hi_live : prb_lo_live;
  reg  [LANE_SLOTS-1:0] prb_pick_onehot;
  reg  [GROUP_SIZE-1:0] prb_member;

  always @(*) begin
    prb_member = {GROUP_SIZE{1'b0}};
    for (grp_i = 0; grp_i < GROUPS; grp_i = grp_i + 1) begin
      prb_pick_onehot[grp_i*GROUP_SIZE+:GROUP_SIZE] =
          prb_live[grp_i*GROUP_SIZE+:GROUP_SIZE] & {GROUP_SIZE{prb_grp_pick[grp_i]}};
      prb_member = prb_member | prb_pick_onehot[grp_i*GROUP_SIZE+:GROUP_SIZE];
    end
  end

  // Level two's winner is older than the slot held in P2 when any live
  // winner of its half is, so the test masks the winners instead of waiting
  // for the encoded pick. The held slot is placed against the head of the
  // upper flags, because the two halves swap when the head wraps.
  wire [JL_SLOT_W-1:0] prb_held_slot = {held_idx, LANE[0]};
  wire prb_held_upper = (prb_held_slot >= prb_head_q);
  reg [LANE_SLOTS-1:0] prb_over_held;
  integer held_i;

  always @(*) begin
    for (held_i = 0; held_i < LANE_SLOTS; held_i = held_i + 1) begin
      prb_over_held[held_i] = (prb_upper_q[held_i] == prb_held_upper) ?
          (held_i[JL_SLOT_W-2:0] < held_idx) : prb_upper_q[held_i];
    end
  end

  assign older = held_valid && (prb_any_hi ? |(prb_hi_live & prb_over_held) :
      |(prb_lo_live & prb_over_held));

  assign cand        = prb_any_hi || (|prb_lo_s1);
  assign fire        = (|prb_grp_pick) && accept;
  assign fire_onehot = prb_pick_onehot & {LANE_SLOTS{accept}};
  assign fire_idx    = {f_encode(prb_grp_pick), f_encode(prb_member)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_last_q <= {LANE_SLOTS{1'b0}};
    end else begin
      prb_last_q <= fire_onehot;
    end
  end

endmodule

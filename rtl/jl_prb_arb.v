// Bank grants for one cycle. A probe gets both of its banks or neither. The
// older of the two lane requests goes first, the younger takes its banks when
// they do not overlap, and the engine takes an idle bank, or its bank ahead of
// both lanes once it has waited long enough. The age order of the two
// requests is registered, because the grants feed the RAM address pins.
module jl_prb_arb (
    input wire       clk,
    input wire       rst_n,
    input wire [6:0] head,
    input wire       init_busy,

    input wire       l0_req,
    input wire       l0_take,
    input wire [6:0] l0_slot,
    input wire [6:0] l0_next_slot,
    input wire [7:0] l0_banks,
    input wire       l1_req,
    input wire       l1_take,
    input wire [6:0] l1_slot,
    input wire [6:0] l1_next_slot,
    input wire [7:0] l1_banks,
    input wire       eng_req,
    input wire       eng_force,
    input wire [7:0] eng_banks,

    output wire       l0_gnt,
    output wire       l1_gnt,
    output wire       eng_gnt,
    output wire [7:0] bank_l0,
    output wire [7:0] bank_l1,
    output wire [7:0] bank_eng
);

  // shared constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // age order from the head: a slot at or above the head is older than one
  // that has wrapped below it
  function f_older;
    input [JL_SLOT_W-1:0] slot_a;
    input [JL_SLOT_W-1:0] slot_b;
    input [JL_SLOT_W-1:0] from;
    begin
      f_older = ((slot_a >= from) == (slot_b >= from)) ? (slot_a < slot_b) : (slot_a >= from);
    end
  endfunction

  // order of next cycle's requests, for each lane holding or taking
  wire prb_older_hold = f_older(l0_slot, l1_slot, head);
  wire prb_older_take0 = f_older(l0_next_slot, l1_slot, head);
  wire prb_older_take1 = f_older(l0_slot, l1_next_slot, head);
  wire prb_older_take = f_older(l0_next_slot, l1_next_slot, head);
  reg  prb_l0_older_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_l0_older_q <= 1'b1;
    end else begin
      prb_l0_older_q <= l0_take ? (l1_take ? prb_older_take : prb_older_take0) :
          (l1_take ? prb_older_take1 : prb_older_hold);
    end
  end

  wire prb_l0_older = prb_l0_older_q;

  wire [JL_HT_BANKS-1:0] prb_l0_banks = l0_banks;
  wire [JL_HT_BANKS-1:0] prb_l1_banks = l1_banks;
  wire [JL_HT_BANKS-1:0] prb_eng_bank = eng_banks;
  wire prb_forced = eng_req && eng_force;
  wire prb_overlap = |(prb_l0_banks & prb_l1_banks);

  // each lane alone, then the pair by age
  wire prb_l0_alone = l0_req && !init_busy && !(prb_forced && |(prb_l0_banks & prb_eng_bank));
  wire prb_l1_alone = l1_req && !init_busy && !(prb_forced && |(prb_l1_banks & prb_eng_bank));

  assign l0_gnt  = prb_l0_alone && (prb_l0_older || !(prb_l1_alone && prb_overlap));
  assign l1_gnt  = prb_l1_alone && (!prb_l0_older || !(prb_l0_alone && prb_overlap));

  assign bank_l0 = l0_gnt ? prb_l0_banks : {JL_HT_BANKS{1'b0}};
  assign bank_l1 = l1_gnt ? prb_l1_banks : {JL_HT_BANKS{1'b0}};

  // Unless forced, the engine takes a bank that neither lane asks for, which
  // keeps its grant off the end of the lane grants.
  wire [JL_HT_BANKS-1:0] prb_asked = (l0_req ? prb_l0_banks : {JL_HT_BANKS{1'b0}}) |
      (l1_req ? prb_l1_banks : {JL_HT_BANKS{1'b0}});

  assign eng_gnt  = eng_req && !init_busy && (eng_force || !(|(prb_asked & prb_eng_bank)));
  assign bank_eng = eng_gnt ? prb_eng_bank : {JL_HT_BANKS{1'b0}};

endmodule

// Formal harness for jl_prb_arb
module jl_prb_arb_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [6:0] head,
    input logic       init_busy,
    input logic       l0_req,
    input logic       l0_take,
    input logic [6:0] l0_slot,
    input logic [6:0] l0_next_slot,
    input logic [7:0] l0_banks,
    input logic       l1_req,
    input logic       l1_take,
    input logic [6:0] l1_slot,
    input logic [6:0] l1_next_slot,
    input logic [7:0] l1_banks,
    input logic       eng_req,
    input logic       eng_force,
    input logic [7:0] eng_banks
);

  logic       l0_gnt;
  logic       l1_gnt;
  logic       eng_gnt;
  logic [7:0] bank_l0;
  logic [7:0] bank_l1;
  logic [7:0] bank_eng;

  jl_prb_arb dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .head        (head),
      .init_busy   (init_busy),
      .l0_req      (l0_req),
      .l0_take     (l0_take),
      .l0_slot     (l0_slot),
      .l0_next_slot(l0_next_slot),
      .l0_banks    (l0_banks),
      .l1_req      (l1_req),
      .l1_take     (l1_take),
      .l1_slot     (l1_slot),
      .l1_next_slot(l1_next_slot),
      .l1_banks    (l1_banks),
      .eng_req     (eng_req),
      .eng_force   (eng_force),
      .eng_banks   (eng_banks),
      .l0_gnt      (l0_gnt),
      .l1_gnt      (l1_gnt),
      .eng_gnt     (eng_gnt),
      .bank_l0     (bank_l0),
      .bank_l1     (bank_l1),
      .bank_eng    (bank_eng)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // a probe names two banks, the engine one
  always @(*) begin
    assume ($countones(l0_banks) == 2);
    assume ($countones(l1_banks) == 2);
    assume ($countones(eng_banks) == 1);
  end

  wire forced = eng_req && eng_force;
  wire l0_free = !init_busy && !(forced && (l0_banks & eng_banks) != '0);
  wire l1_free = !init_busy && !(forced && (l1_banks & eng_banks) != '0);

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      a_gnt_req : assert ((!l0_gnt || l0_req) && (!l1_gnt || l1_req) && (!eng_gnt || eng_req));
      a_lane0_pair : assert (bank_l0 == (l0_gnt ? l0_banks : 8'd0));
      a_lane1_pair : assert (bank_l1 == (l1_gnt ? l1_banks : 8'd0));
      a_engine_bank : assert (bank_eng == (eng_gnt ? eng_banks : 8'd0));
      a_bank_once : assert ((bank_l0 & bank_l1) == '0 && (bank_l0 & bank_eng) == '0 && (bank_l1 & bank_eng) == '0);
      a_init_alone : assert (!init_busy || (!l0_gnt && !l1_gnt && !eng_gnt));
      a_forced_wins : assert (!(forced && !init_busy) || eng_gnt);
      a_lane0_alone : assert (!(l0_req && l0_free && !l1_req) || l0_gnt);
      a_lane1_alone : assert (!(l1_req && l1_free && !l0_req) || l1_gnt);
      a_one_lane : assert (!((l0_req && l0_free) || (l1_req && l1_free)) || l0_gnt || l1_gnt);
      a_both_apart : assert (!(l0_req && l0_free && l1_req && l1_free && (l0_banks & l1_banks) == '0) || (l0_gnt && l1_gnt));
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_both : cover (l0_gnt && l1_gnt && eng_gnt);
      c_l1_first : cover (l0_req && l1_req && !l0_gnt && l1_gnt);
      c_forced : cover (forced && eng_gnt && l0_req && !l0_gnt);
    end
  end

endmodule

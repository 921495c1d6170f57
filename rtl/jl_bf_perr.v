// Filter parity errors. A read with bad parity is one error. The error log
// takes the one of the lowest bank each cycle and the others of that cycle
// are counted as dropped. For repair each bank keeps one pending word, and a
// rotating pick queues one a cycle for the engine. A bad read that finds its
// bank's pending word taken by another word is not kept: the word stays bad
// and is reported again when a lookup next reads it. The report queue ends
// in a register, so the ports to the engine start from flops.
module jl_bf_perr #(
    parameter BF_WORD_AW = 12
) (
    input wire clk,
    input wire rst_n,

    input wire [             32-1:0] perr,
    input wire [(32*BF_WORD_AW)-1:0] perr_word,

    output reg        err_valid,
    output reg [63:0] err_rec,
    output reg [ 5:0] err_drops,

    output reg                   rep_valid,
    input  wire                  rep_ready,
    output wire [           4:0] rep_bank,
    output wire [BF_WORD_AW-1:0] rep_word,
    output wire [           2:0] rep_count,
    output wire [          31:0] rep_pending
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REP_W = JL_BF_BANK_W + BF_WORD_AW;

  integer                    b;
  integer                    s;

  // error log
  reg     [JL_BF_BANK_W-1:0] pe_log_bank;
  reg     [  BF_WORD_AW-1:0] pe_log_word;
  reg     [            11:0] pe_log_word12;
  reg                        pe_log_seen;
  reg     [             5:0] pe_count;

  always @* begin
    pe_log_bank = {JL_BF_BANK_W{1'b0}};
    pe_log_word = {BF_WORD_AW{1'b0}};
    pe_log_seen = 1'b0;
    pe_count    = 6'd0;
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      pe_count = pe_count + {5'd0, perr[b]};
      if (perr[b] && !pe_log_seen) begin
        pe_log_bank = b[JL_BF_BANK_W-1:0];
        pe_log_word = perr_word[b*BF_WORD_AW+:BF_WORD_AW];
        pe_log_seen = 1'b1;
      end
    end
    pe_log_word12 = 12'd0;
    pe_log_word12[BF_WORD_AW-1:0] = pe_log_word;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_drops <= 6'd0;
    end else begin
      err_valid <= pe_log_seen;
      err_drops <= pe_log_seen ? pe_count - 6'd1 : 6'd0;
    end
  end

  always @(posedge clk) begin
    err_rec <= {
      15'd0, pe_log_word12, pe_log_bank, 4'd0, JL_AGENT_LOOKUP, JL_EK_PARITY, JL_RAM_FILTER, 16'd0
    };
  end

  // pending repair per bank
  reg  [           JL_BF_BANKS-1:0] pe_pend_q;
  reg  [JL_BF_BANKS*BF_WORD_AW-1:0] pe_word_q;
  reg  [          JL_BF_BANK_W-1:0] pe_ptr_q;
  reg  [           JL_BF_BANKS-1:0] pe_upper;
  reg  [           JL_BF_BANKS-1:0] pe_upper_below;
  reg  [           JL_BF_BANKS-1:0] pe_pend_below;
  reg  [           JL_BF_BANKS-1:0] pe_pick;
  reg  [           JL_BF_BANKS-1:0] pe_pick_next;
  reg  [          JL_BF_BANK_W-1:0] pe_pick_bank;
  reg  [          JL_BF_BANK_W-1:0] pe_ptr_next;
  reg  [            BF_WORD_AW-1:0] pe_pick_word;
  reg                               pe_found;
  wire                              pe_in_ready;
  wire                              pe_push;
  wire                              pe_out_valid;
  wire                              pe_out_ready;
  wire [                 REP_W-1:0] pe_out;
  reg  [                 REP_W-1:0] pe_rep_q;

  // The first pending bank at or after the pointer, else the first one.
  // Both firsts come from prefix ORs of log depth, and the pointer takes the
  // bank after the pick from the pick rotated by one, without an adder.
  always @* begin
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      pe_upper[b] = pe_pend_q[b] && (b[JL_BF_BANK_W-1:0] >= pe_ptr_q);
    end
    pe_upper_below = {pe_upper[JL_BF_BANKS-2:0], 1'b0};
    pe_pend_below  = {pe_pend_q[JL_BF_BANKS-2:0], 1'b0};
    for (s = 1; s < JL_BF_BANKS; s = s * 2) begin
      pe_upper_below = pe_upper_below | (pe_upper_below << s);
      pe_pend_below  = pe_pend_below | (pe_pend_below << s);
    end
    pe_found = (pe_pend_q != {JL_BF_BANKS{1'b0}});
    if (pe_upper != {JL_BF_BANKS{1'b0}}) begin
      pe_pick = pe_upper & ~pe_upper_below;
    end else begin
      pe_pick = pe_pend_q & ~pe_pend_below;
    end
    pe_pick_next = {pe_pick[JL_BF_BANKS-2:0], pe_pick[JL_BF_BANKS-1]};

    pe_pick_bank = {JL_BF_BANK_W{1'b0}};
    pe_ptr_next  = {JL_BF_BANK_W{1'b0}};
    pe_pick_word = {BF_WORD_AW{1'b0}};
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      if (pe_pick[b]) begin
        pe_pick_bank = pe_pick_bank | b[JL_BF_BANK_W-1:0];
        pe_pick_word = pe_pick_word | pe_word_q[b*BF_WORD_AW+:BF_WORD_AW];
      end
      if (pe_pick_next[b]) begin
        pe_ptr_next = pe_ptr_next | b[JL_BF_BANK_W-1:0];
      end
    end
  end

  assign pe_push = pe_found && pe_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_pend_q <= {JL_BF_BANKS{1'b0}};
      pe_ptr_q  <= {JL_BF_BANK_W{1'b0}};
    end else begin
      pe_pend_q <= (pe_pend_q & ~(pe_pick &{JL_BF_BANKS{pe_push}})) | perr;
      if (pe_push) begin
        pe_ptr_q <= pe_ptr_next;
      end
    end
  end

  // a bank's pending word is replaced only once it has been queued
  always @(posedge clk) begin
    for (b = 0; b < JL_BF_BANKS; b = b + 1) begin
      if (perr[b] && !(pe_pend_q[b] && !(pe_pick[b] && pe_push))) begin
        pe_word_q[b*BF_WORD_AW+:BF_WORD_AW] <= perr_word[b*BF_WORD_AW+:BF_WORD_AW];
      end
    end
  end

  jl_fifo #(
      .WIDTH(REP_W),
      .DEPTH(4),
      .AW   (2)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pe_push),
      .in_ready (pe_in_ready),
      .in_data  ({pe_pick_bank, pe_pick_word}),
      .out_valid(pe_out_valid),
      .out_ready(pe_out_ready),
      .out_data (pe_out),
      .count    (rep_count)
  );

  // Report register. It is loaded only while empty, so the engine's ready
  // goes to the valid flop alone and not into the queue pointers. A report
  // then takes two cycles, far less than one repair.
  assign pe_out_ready = !rep_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_valid <= 1'b0;
    end else if (pe_out_ready) begin
      rep_valid <= pe_out_valid;
    end else if (rep_ready) begin
      rep_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pe_out_ready && pe_out_valid) begin
      pe_rep_q <= pe_out;
    end
  end

  assign rep_bank = pe_rep_q[BF_WORD_AW+:JL_BF_BANK_W];
  assign rep_word = pe_rep_q[0+:BF_WORD_AW];
  assign rep_pending = pe_pend_q;

endmodule

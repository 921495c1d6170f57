// Read cycle of a probe: the four ways of bank A and of bank B are selected
// from the way RAM outputs, compared raw with the probe's family and marker,
// and checked for a zero syndrome, side by side. The raw match is trusted
// only when all eight entries are clean, which the decision stage checks;
// correction waits for the decision stage.
module jl_prb_read (
    input wire [3071:0] rd_data,
    input wire [   7:0] sel_a,
    input wire [   7:0] sel_b,
    input wire          fam,
    input wire [  64:0] marker,

    output wire [  7:0] match_first,
    output wire         hit,
    output wire [  7:0] clean,
    output wire [767:0] words
);

  // shared constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = 2 * JL_HT_WAYS;

  // bank select by one-hot masks, entries 0-3 bucket A, 4-7 bucket B
  reg [ENTRIES*JL_HT_ENTRY_W-1:0] prb_words;
  integer bank_i;
  integer way_i;

  always @(*) begin
    prb_words = {ENTRIES * JL_HT_ENTRY_W{1'b0}};
    for (bank_i = 0; bank_i < JL_HT_BANKS; bank_i = bank_i + 1) begin
      for (way_i = 0; way_i < JL_HT_WAYS; way_i = way_i + 1) begin
        prb_words[way_i*JL_HT_ENTRY_W+:JL_HT_ENTRY_W] =
            prb_words[way_i*JL_HT_ENTRY_W+:JL_HT_ENTRY_W] |
            ({JL_HT_ENTRY_W{sel_a[bank_i]}} &
             rd_data[(bank_i*JL_HT_WAYS+way_i)*JL_HT_ENTRY_W+:JL_HT_ENTRY_W]);
        prb_words[(JL_HT_WAYS+way_i)*JL_HT_ENTRY_W+:JL_HT_ENTRY_W] =
            prb_words[(JL_HT_WAYS+way_i)*JL_HT_ENTRY_W+:JL_HT_ENTRY_W] |
            ({JL_HT_ENTRY_W{sel_b[bank_i]}} &
             rd_data[(bank_i*JL_HT_WAYS+way_i)*JL_HT_ENTRY_W+:JL_HT_ENTRY_W]);
      end
    end
  end

  // raw compare
  reg [ENTRIES-1:0] prb_match;

  always @(*) begin
    for (way_i = 0; way_i < ENTRIES; way_i = way_i + 1) begin
      prb_match[way_i] = prb_words[way_i*JL_HT_ENTRY_W+JL_HE_VALID_BIT] &&
          (prb_words[way_i*JL_HT_ENTRY_W+JL_HE_FAM_BIT] == fam) &&
          (prb_words[way_i*JL_HT_ENTRY_W+JL_HE_MARK_LSB+:JL_HE_MARK_W] == marker);
    end
  end

  // lowest matching entry, one-hot
  reg [ENTRIES-1:0] prb_below;

  always @(*) begin
    prb_below[0] = 1'b0;
    for (way_i = 1; way_i < ENTRIES; way_i = way_i + 1) begin
      prb_below[way_i] = prb_below[way_i-1] || prb_match[way_i-1];
    end
  end

  assign match_first = prb_match & ~prb_below;
  assign hit         = |prb_match;

  assign words       = prb_words;

  // syndromes; only their zero test is used here
  genvar entry_g;
  generate
    for (entry_g = 0; entry_g < ENTRIES; entry_g = entry_g + 1) begin : g_syn
      /* verilator lint_off UNUSEDSIGNAL */
      wire [JL_HT_DATA_W-1:0] prb_fix_data;
      wire                    prb_fix_corr;
      wire                    prb_fix_uncorr;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [             7:0] prb_syn;

      jl_secded_dec #(
          .K (JL_HT_DATA_W),
          .CW(JL_HT_CHECK_W)
      ) u_dec (
          .data_in      (prb_words[entry_g*JL_HT_ENTRY_W+:JL_HT_DATA_W]),
          .check_in     (prb_words[entry_g*JL_HT_ENTRY_W+JL_HT_DATA_W+:JL_HT_CHECK_W]),
          .data_out     (prb_fix_data),
          .corrected    (prb_fix_corr),
          .uncorrectable(prb_fix_uncorr),
          .syndrome     (prb_syn)
      );

      // syndrome zero and parity even
      assign clean[entry_g] = (prb_syn == 8'd0);
    end
  endgenerate

endmodule

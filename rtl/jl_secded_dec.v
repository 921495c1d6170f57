// SECDED check and correction of one word, matching jl_secded_enc
module jl_secded_dec #(
    parameter K  = 88,
    parameter CW = 8
) (
    input  wire [ K-1:0] data_in,
    input  wire [CW-1:0] check_in,
    output reg  [ K-1:0] data_out,
    output wire          corrected,
    output wire          uncorrectable,
    output wire [   7:0] syndrome
);

  localparam R = CW - 1;

  // the recomputed overall parity bit is unused, we take parity over the stored word
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CW-1:0] check_calc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ R-1:0] synd;
  wire          overall;
  wire          synd_zero;
  wire          synd_pow2;
  wire          synd_in_range;
  wire [  31:0] synd_ext;

  jl_secded_enc #(
      .K (K),
      .CW(CW)
  ) u_enc (
      .data (data_in),
      .check(check_calc)
  );

  assign synd          = check_calc[R-1:0] ^ check_in[R-1:0];
  assign overall       = (^data_in) ^ (^check_in);
  assign synd_zero     = (synd == {R{1'b0}});
  assign synd_pow2     = ((synd & (synd - 1'b1)) == {R{1'b0}});
  assign synd_ext      = {{(32 - R) {1'b0}}, synd};
  assign synd_in_range = (synd_ext <= K + R);

  // a single error at a data position is flipped back
  integer pos;
  integer bit_idx;
  always @(*) begin
    data_out = data_in;
    bit_idx  = 0;
    for (pos = 1; pos <= K + R; pos = pos + 1) begin
      if ((pos & (pos - 1)) != 0) begin
        if (overall && (synd_ext == pos)) begin
          data_out[bit_idx] = ~data_in[bit_idx];
        end
        bit_idx = bit_idx + 1;
      end
    end
  end

  assign corrected     = overall && (synd_zero || synd_pow2 || synd_in_range);
  assign uncorrectable = (!overall && !synd_zero) || (overall && !synd_pow2 && !synd_in_range);
  assign syndrome      = {overall, synd_ext[6:0]};

endmodule

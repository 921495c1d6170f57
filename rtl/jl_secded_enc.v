// Extended Hamming (SECDED) check bits, stored as {overall parity, c[R-1:0]}
module jl_secded_enc #(
    parameter K  = 88,
    parameter CW = 8
) (
    input  wire [ K-1:0] data,
    output wire [CW-1:0] check
);

  localparam R = CW - 1;

  reg     [R-1:0] hamming;
  integer         pos;
  integer         bit_idx;
  integer         j;

  // data bits fill the positions that are not powers of two, in order
  always @(*) begin
    hamming = {R{1'b0}};
    bit_idx = 0;
    for (pos = 1; pos <= K + R; pos = pos + 1) begin
      if ((pos & (pos - 1)) != 0) begin
        for (j = 0; j < R; j = j + 1) begin
          if (((pos >> j) & 1) == 1) begin
            hamming[j] = hamming[j] ^ data[bit_idx];
          end
        end
        bit_idx = bit_idx + 1;
      end
    end
  end

  assign check = {(^data) ^ (^hamming), hamming};

endmodule

// H3 hash: each output bit is the XOR of the key bits selected by its seed column
module jl_h3 #(
    parameter KEY_W = 72,
    parameter OUT_W = 87
) (
    input  wire [      KEY_W-1:0] key,
    input  wire [KEY_W*OUT_W-1:0] seed,
    output reg  [      OUT_W-1:0] hash
);

  integer row;

  always @(*) begin
    hash = {OUT_W{1'b0}};
    for (row = 0; row < KEY_W; row = row + 1) begin
      hash = hash ^ (seed[row*OUT_W+:OUT_W] & {OUT_W{key[row]}});
    end
  end

endmodule

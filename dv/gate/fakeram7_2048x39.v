// Simulation model of the ASAP7 fakeram7_2048x39 macro
`timescale 1ns / 1ps

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg [38:0] mem[0:2047];
  integer i;

  // Read data changes only on a read, as in the RAM wrapper's own model. An
  // unknown enable, write enable or address turns whatever the access might
  // have written or read into x, so an unknown macro pin cannot pass unseen.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if ($isunknown(addr_in)) begin
        for (i = 0; i <= 2047; i = i + 1) mem[i] <= 'x;
      end else begin
        mem[addr_in] <= 'x;
      end
    end

    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b1) begin
      rd_out <= 'x;
    end
  end

endmodule

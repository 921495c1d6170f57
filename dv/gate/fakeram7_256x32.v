// Simulation model of the ASAP7 fakeram7_256x32 macro
`timescale 1ns / 1ps

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  reg [31:0] mem[0:255];
  integer i;

  // Read data changes only on a read, as in the RAM wrapper's own model. An
  // unknown enable, write enable or address turns whatever the access might
  // have written or read into x, so an unknown macro pin cannot pass unseen.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if ($isunknown(addr_in)) begin
        for (i = 0; i <= 255; i = i + 1) mem[i] <= 'x;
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

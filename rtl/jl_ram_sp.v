// Single-port RAM wrapper, one read or one write per cycle, read data the
// next cycle. With JL_RAM_MACROS defined, arrays over 4,096 bits are tiled
// from the PDK's fakeram7 macros; otherwise the array below is the model.
module jl_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32,
    parameter AW = 10
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

`ifdef JL_RAM_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (!USE_MACRO) begin : g_model
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macro
      jl_ram_tiles #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .AW   (AW)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate

endmodule

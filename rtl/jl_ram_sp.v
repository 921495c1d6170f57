// Single-port RAM wrapper, one read or one write per cycle, read data the
// next cycle. With JL_RAM_MACROS defined, arrays over 4,096 bits are tiled
// from the PDK's fakeram7 macros; otherwise the array below is the model.
// With IN_REG set, enable, write enable and address are registered inside the
// wrapper and the access is performed the next cycle, so those macro pins are
// driven straight from flops (one copy per macro row when tiled). The write
// data still comes in the cycle of the write.
module jl_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32,
    parameter AW = 10,
    parameter IN_REG = 0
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
      wire ram_en;
      wire ram_we;
      wire [AW-1:0] ram_addr;
      wire [WIDTH-1:0] ram_wdata;

      if (IN_REG != 0) begin : g_in_reg
        reg en_q;
        reg we_q;
        reg [AW-1:0] addr_q;

        // the enable is control state; the rest only matters under it
        always @(posedge clk) begin
          en_q    <= en;
          we_q    <= we;
          addr_q  <= addr;
        end

        assign ram_en    = en_q;
        assign ram_we    = we_q;
        assign ram_addr  = addr_q;
        assign ram_wdata = wdata;
      end else begin : g_direct
        assign ram_en    = en;
        assign ram_we    = we;
        assign ram_addr  = addr;
        assign ram_wdata = wdata;
      end

      always @(posedge clk) begin
        if (ram_en && ram_we) begin
          mem[ram_addr] <= ram_wdata;
        end
        if (ram_en && !ram_we) begin
          rdata_q <= mem[ram_addr];
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macro
      jl_ram_tiles #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .AW    (AW),
          .IN_REG(IN_REG)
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

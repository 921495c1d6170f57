// Tiling of one single-port array over fakeram7_2048x39 macros (depth of
// 2,048 or more) or fakeram7_256x32 macros (smaller depths). With IN_REG set
// enable, write enable and address come a cycle ahead and are registered here,
// one copy per macro row, so none of them drives more than one row of pins.
module jl_ram_tiles #(
    parameter DEPTH = 2048,
    parameter WIDTH = 39,
    parameter AW = 11,
    parameter IN_REG = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  localparam TILE_DEPTH = (DEPTH >= 2048) ? 2048 : 256;
  localparam TILE_AW = (DEPTH >= 2048) ? 11 : 8;
  localparam TILE_W = (DEPTH >= 2048) ? 39 : 32;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam ROW_AW = (AW > TILE_AW) ? AW - TILE_AW : 1;
  localparam PAD_W = COLS * TILE_W;

  wire [     PAD_W-1:0] wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
  wire [    ROW_AW-1:0] row_sel;
  wire [PAD_W*ROWS-1:0] row_rdata;

  generate
    if (AW > TILE_AW) begin : g_rows
      assign row_sel = addr[AW-1:TILE_AW];
    end else begin : g_one_row
      assign row_sel = {ROW_AW{1'b0}};
    end
  endgenerate

  genvar row;
  genvar col;
  generate
    if (IN_REG != 0) begin : g_in_reg
      // Each row keeps its own write enable and address, loaded only when the
      // request is for that row. The copies are therefore not equal and
      // synthesis keeps them apart, and the pins of idle rows stay still. The
      // write data reaches one macro per row and bit and comes in the cycle
      // of the write.
      reg [ROWS-1:0] row_ce_q;
      reg [ROWS-1:0] row_we_q;
      reg [TILE_AW-1:0] row_addr_q[0:ROWS-1];
      reg [ROWS-1:0] row_rd_q;
      reg [PAD_W-1:0] rd_data;
      integer r;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_ce_q <= {ROWS{1'b0}};
          row_we_q <= {ROWS{1'b0}};
          row_rd_q <= {ROWS{1'b0}};
        end else begin
          for (r = 0; r < ROWS; r = r + 1) begin
            row_ce_q[r] <= en && (row_sel == r[ROW_AW-1:0]);
            if (en && (row_sel == r[ROW_AW-1:0])) begin
              row_we_q[r] <= we;
            end
          end
          // one-hot row of the last read, for an AND-OR output select
          if ((row_ce_q & ~row_we_q) != {ROWS{1'b0}}) begin
            row_rd_q <= row_ce_q & ~row_we_q;
          end
        end
      end

      always @(posedge clk) begin
        for (r = 0; r < ROWS; r = r + 1) begin
          if (en && (row_sel == r[ROW_AW-1:0])) begin
            row_addr_q[r] <= addr[TILE_AW-1:0];
          end
        end
      end

      always @(*) begin
        rd_data = {PAD_W{1'b0}};
        for (r = 0; r < ROWS; r = r + 1) begin
          rd_data = rd_data | ({PAD_W{row_rd_q[r]}} & row_rdata[r*PAD_W+:PAD_W]);
        end
      end

      assign rdata = rd_data[WIDTH-1:0];

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 2048) begin : g_big
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce_q[row]),
                .we_in  (row_we_q[row]),
                .addr_in(row_addr_q[row]),
                .wd_in  (wdata_pad[col*TILE_W+:TILE_W]),
                .rd_out (row_rdata[row*PAD_W+col*TILE_W+:TILE_W])
            );
          end else begin : g_small
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce_q[row]),
                .we_in  (row_we_q[row]),
                .addr_in(row_addr_q[row]),
                .wd_in  (wdata_pad[col*TILE_W+:TILE_W]),
                .rd_out (row_rdata[row*PAD_W+col*TILE_W+:TILE_W])
            );
          end
        end
      end
    end else begin : g_direct
      wire [TILE_AW-1:0] tile_addr = addr[TILE_AW-1:0];
      reg  [ ROW_AW-1:0] row_sel_q;

      // output row select follows the read by one cycle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_sel_q <= {ROW_AW{1'b0}};
        end else if (en && !we) begin
          row_sel_q <= row_sel;
        end
      end

      if (ROWS > 1) begin : g_row_mux
        assign rdata = row_rdata[row_sel_q*PAD_W+:WIDTH];
      end else begin : g_row_one
        assign rdata = row_rdata[WIDTH-1:0];
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_ce = en && (row_sel == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 2048) begin : g_big
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_W+:TILE_W]),
                .rd_out (row_rdata[row*PAD_W+col*TILE_W+:TILE_W])
            );
          end else begin : g_small
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TILE_W+:TILE_W]),
                .rd_out (row_rdata[row*PAD_W+col*TILE_W+:TILE_W])
            );
          end
        end
      end
    end
  endgenerate

endmodule

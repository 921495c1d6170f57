// Filter input buffer. Eight lookups in arrival order, with a bypass from
// the input when the buffer is empty. The record is stored in slices so that
// no single register array grows past a few thousand bits.
module jl_bf_buf #(
    parameter WIDTH = 3200,
    parameter SLICE = 400
) (
    input wire clk,
    input wire rst_n,

    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,

    output wire             out_valid,
    input  wire             out_take,
    output wire [WIDTH-1:0] out_data,
    output wire [      3:0] count
);

  localparam DEPTH = 8;
  localparam AW = 3;
  localparam NSLICE = (WIDTH + SLICE - 1) / SLICE;
  localparam PAD_W = NSLICE * SLICE;

  reg  [   AW-1:0] buf_wr_ptr_q;
  reg  [   AW-1:0] buf_rd_ptr_q;
  reg  [     AW:0] buf_count_q;
  wire [PAD_W-1:0] buf_in_pad;
  // the padding above WIDTH is never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] buf_head_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             buf_empty;
  wire             buf_push;
  wire             buf_pop;

  assign buf_empty = (buf_count_q == {(AW + 1) {1'b0}});
  assign buf_pop = out_take && !buf_empty;
  assign buf_push = in_valid && !(buf_empty && out_take);
  assign buf_in_pad = {{(PAD_W - WIDTH) {1'b0}}, in_data};

  assign out_valid = !buf_empty || in_valid;
  assign out_data = buf_empty ? in_data : buf_head_pad[WIDTH-1:0];
  assign count = buf_count_q;

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr_q <= {AW{1'b0}};
      buf_rd_ptr_q <= {AW{1'b0}};
      buf_count_q  <= {(AW + 1) {1'b0}};
    end else begin
      if (buf_push) begin
        buf_wr_ptr_q <= buf_wr_ptr_q + 1'b1;
      end
      if (buf_pop) begin
        buf_rd_ptr_q <= buf_rd_ptr_q + 1'b1;
      end
      if (buf_push && !buf_pop) begin
        buf_count_q <= buf_count_q + 1'b1;
      end else if (buf_pop && !buf_push) begin
        buf_count_q <= buf_count_q - 1'b1;
      end
    end
  end

  // storage slices
  genvar s;
  generate
    for (s = 0; s < NSLICE; s = s + 1) begin : g_slice
      reg [SLICE-1:0] store_q[0:DEPTH-1];

      always @(posedge clk) begin
        if (buf_push) begin
          store_q[buf_wr_ptr_q] <= buf_in_pad[s*SLICE+:SLICE];
        end
      end

      assign buf_head_pad[s*SLICE+:SLICE] = store_q[buf_rd_ptr_q];
    end
  endgenerate

endmodule

// Assertions for jl_fifo: order, occupancy and handshake rules
module jl_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [AW:0] count
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [WIDTH-1:0] model_q[$];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_q.delete();
    else begin
      if (out_valid && out_ready) void'(model_q.pop_front());
      if (in_valid && in_ready) model_q.push_back(in_data);
    end
  end

  a_count :
  assert property (count == model_q.size());
  a_no_overflow :
  assert property (count <= DEPTH);
  a_ready_rule :
  assert property (in_ready == (count != DEPTH));
  a_valid_rule :
  assert property (out_valid == (count != 0));
  a_order :
  assert property (out_valid |-> out_data == model_q[0]);
  a_stall_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
endmodule
bind jl_fifo jl_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW(AW)
) u_fifo_chk (.*);

// Assertions for jl_skid: order, occupancy and handshake rules
module jl_skid_chk #(
    parameter WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [WIDTH-1:0] model_q[$];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_q.delete();
    else begin
      if (m_valid && m_ready) void'(model_q.pop_front());
      if (s_valid && s_ready) model_q.push_back(s_data);
    end
  end

  a_no_overflow :
  assert property (model_q.size() <= 2);
  a_ready_rule :
  assert property (s_ready == (model_q.size() != 2));
  a_valid_rule :
  assert property (m_valid == (model_q.size() != 0));
  a_order :
  assert property (m_valid |-> m_data == model_q[0]);
  a_stall_hold :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data));
endmodule
bind jl_skid jl_skid_chk #(.WIDTH(WIDTH)) u_skid_chk (.*);

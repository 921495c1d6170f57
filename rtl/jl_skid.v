// Two-entry skid buffer: registers valid, ready and data between stages
module jl_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg             main_valid_q;
  reg [WIDTH-1:0] main_data_q;
  reg             spare_valid_q;
  reg [WIDTH-1:0] spare_data_q;

  assign s_ready = !spare_valid_q;
  assign m_valid = main_valid_q;
  assign m_data  = main_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (!main_valid_q || m_ready) begin
        main_valid_q  <= spare_valid_q || s_valid;
        spare_valid_q <= 1'b0;
      end else if (s_valid && !spare_valid_q) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!main_valid_q || m_ready) begin
      main_data_q <= spare_valid_q ? spare_data_q : s_data;
    end
    if (s_valid && !spare_valid_q && main_valid_q && !m_ready) begin
      spare_data_q <= s_data;
    end
  end

endmodule

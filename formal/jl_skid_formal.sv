// Formal harness for jl_skid
module jl_skid_formal #(
    parameter WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             pick
);

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;

  jl_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // occupancy model
  logic [1:0] model_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_count_q <= '0;
    else model_count_q <= model_count_q + 2'(push) - 2'(pop);
  end

  // tracked item, as in the FIFO harness
  logic             track_q;
  logic [      1:0] ahead_q;
  logic [WIDTH-1:0] track_data_q;
  logic             tracked_out_q;

  wire track_start = push && pick && !track_q;
  wire track_leave = track_q && pop && (ahead_q == '0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q       <= 1'b0;
      ahead_q       <= '0;
      track_data_q  <= '0;
      tracked_out_q <= 1'b0;
    end else begin
      if (track_start) begin
        track_q      <= 1'b1;
        ahead_q      <= model_count_q - 2'(pop);
        track_data_q <= s_data;
      end else if (track_leave) begin
        track_q       <= 1'b0;
        tracked_out_q <= 1'b1;
      end else if (track_q && pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // stall hold on the output
  logic             stall_q;
  logic [WIDTH-1:0] stall_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q      <= 1'b0;
      stall_data_q <= '0;
    end else begin
      stall_q      <= m_valid && !m_ready;
      stall_data_q <= m_data;
    end
  end

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      a_no_overflow : assert (model_count_q <= 2'd2);
      a_ready_rule : assert (s_ready == (model_count_q != 2'd2));
      a_valid_rule : assert (m_valid == (model_count_q != 2'd0));
      a_tracked_inside : assert (!track_q || ahead_q < model_count_q);
      a_tracked_order : assert (!track_leave || m_data == track_data_q);
      a_stall_hold : assert (!stall_q || (m_valid && m_data == stall_data_q));
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_full : cover (model_count_q == 2'd2 && s_valid && m_ready);
      c_track_second : cover (track_leave && ahead_q == '0 && tracked_out_q && model_count_q == 2'd2);
      c_stream : cover (push && pop && model_count_q == 2'd1 && tracked_out_q);
    end
  end

endmodule

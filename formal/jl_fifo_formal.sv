// Formal harness for jl_fifo
module jl_fifo_formal #(
    parameter WIDTH = 4,
    parameter DEPTH = 4,
    parameter AW = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [   AW:0]   count;

  jl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW   (AW)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // occupancy model
  logic [AW:0] model_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_count_q <= '0;
    else model_count_q <= model_count_q + (AW + 1)'(push) - (AW + 1)'(pop);
  end

  // One accepted item, chosen by the free input pick, is followed through
  // the queue. ahead counts the items in front of it, so it must leave on
  // exactly the pop that finds ahead at zero.
  logic             track_q;
  logic [   AW:0]   ahead_q;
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
        ahead_q      <= model_count_q - (AW + 1)'(pop);
        track_data_q <= in_data;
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
      stall_q      <= out_valid && !out_ready;
      stall_data_q <= out_data;
    end
  end

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      a_count : assert (count == model_count_q);
      a_no_overflow : assert (model_count_q <= DEPTH);
      a_ready_rule : assert (in_ready == (model_count_q != DEPTH));
      a_valid_rule : assert (out_valid == (model_count_q != '0));
      a_tracked_inside : assert (!track_q || ahead_q < model_count_q);
      a_tracked_order : assert (!track_leave || out_data == track_data_q);
      a_stall_hold : assert (!stall_q || (out_valid && out_data == stall_data_q));
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_full : cover (model_count_q == DEPTH && in_valid && out_ready);
      c_track_deep : cover (track_leave && tracked_out_q);
      c_track_behind_full : cover (track_q && ahead_q == DEPTH - 1);
    end
  end

endmodule

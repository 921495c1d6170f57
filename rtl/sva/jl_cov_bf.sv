// Cover points of jl_bf: full bank queues, group reads, a full reassembly window
module jl_cov_bf #(
    parameter BANKS = 32,
    parameter QUEUE_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [BANKS*QUEUE_DEPTH-1:0] occupied,
    input wire [BANKS*QUEUE_DEPTH-1:0] read_valid,
    input wire [BANKS*QUEUE_DEPTH-1:0] ans_valid,
    input wire                         ra_ready
);

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      c_queue_full :
      cover property (@(posedge clk) disable iff (!rst_n) &occupied[bank*QUEUE_DEPTH+:QUEUE_DEPTH]);
    end
  endgenerate

  // one word read answering two or more queries, in any bank
  reg group_read;
  integer b;
  always @* begin
    group_read = 1'b0;
    for (b = 0; b < BANKS; b = b + 1) begin
      if ($countones(read_valid[b*QUEUE_DEPTH+:QUEUE_DEPTH]) >= 2) group_read = 1'b1;
    end
  end

  c_group_read : cover property (@(posedge clk) disable iff (!rst_n) group_read);

  // answers arriving while the window has no room for another lookup
  c_answers_at_full_window :
  cover property (@(posedge clk) disable iff (!rst_n) !ra_ready && |ans_valid);

endmodule

bind jl_bf jl_cov_bf u_cov_bf (
    .clk       (clk),
    .rst_n     (rst_n),
    .occupied  (bf_occupied),
    .read_valid(bf_read_valid),
    .ans_valid (bf_ans_valid),
    .ra_ready  (bf_ra_ready)
);

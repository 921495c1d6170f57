// Cover point of the probe arbiter: both lanes granted in one cycle
module jl_cov_prb (
    input wire clk,
    input wire rst_n,
    input wire l0_gnt,
    input wire l1_gnt
);

  c_both_lanes : cover property (@(posedge clk) disable iff (!rst_n) l0_gnt && l1_gnt);

endmodule

bind jl_prb_arb jl_cov_prb u_cov_prb (
    .clk   (clk),
    .rst_n (rst_n),
    .l0_gnt(l0_gnt),
    .l1_gnt(l1_gnt)
);

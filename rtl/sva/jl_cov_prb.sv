// Cover points of the probe stage
module jl_cov_prb (
    input wire clk,
    input wire rst_n,
    input wire l0_gnt,
    input wire l1_gnt
);

  c_both_lanes : cover property (@(posedge clk) disable iff (!rst_n) l0_gnt && l1_gnt);

endmodule

// A retry that misses the request register goes back through the pick.
module jl_cov_prb_lane (
    input wire clk,
    input wire rst_n,
    input wire retry_want,
    input wire retry_load,
    input wire slow
);

  c_retry_loaded : cover property (@(posedge clk) disable iff (!rst_n) retry_load);
  c_retry_to_pick : cover property (@(posedge clk) disable iff (!rst_n) retry_want && !retry_load);
  c_ecc_fall_back : cover property (@(posedge clk) disable iff (!rst_n) slow);

endmodule

bind jl_prb_arb jl_cov_prb u_cov_prb (
    .clk   (clk),
    .rst_n (rst_n),
    .l0_gnt(l0_gnt),
    .l1_gnt(l1_gnt)
);

bind jl_prb_lane jl_cov_prb_lane u_cov_prb_lane (
    .clk       (clk),
    .rst_n     (rst_n),
    .retry_want(prb_retry_want),
    .retry_load(prb_retry_load),
    .slow      (prb_slow)
);

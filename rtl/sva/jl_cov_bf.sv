// Cover points of the filter stage
module jl_cov_bf #(
    parameter BANKS  = 32,
    parameter QDEPTH = 6,
    parameter LANES  = 32,
    parameter RA_AW  = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [     BANKS*3-1:0] space,
    input wire [BANKS*QDEPTH-1:0] read_state,
    input wire [     LANES*5-1:0] lane_count,
    input wire [     2*LANES-1:0] pk_query_valid,
    input wire                    pk_valid,
    input wire                    pk_follow,
    input wire [             2:0] pk_span,
    input wire [         RA_AW:0] ra_occupancy,
    input wire                    ra_bypass,
    input wire                    pair,
    input wire [             1:0] rob_valid,
    input wire [             1:0] prb_valid
);

  // bank queues full, as the issue side sees them
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      c_queue_full :
      cover property (@(posedge clk) disable iff (!rst_n) space[bank*3+:3] == 3'd0);
    end
  endgenerate

  // one word read for two or more queries, in any bank; a lane with two
  // queries or more waiting behind its head
  reg     group_read;
  reg     lane_backlog;
  integer b;
  always @* begin
    group_read   = 1'b0;
    lane_backlog = 1'b0;
    for (b = 0; b < BANKS; b = b + 1) begin
      if ($countones(read_state[b*QDEPTH+:QDEPTH]) >= 2) group_read = 1'b1;
    end
    for (b = 0; b < LANES; b = b + 1) begin
      if (lane_count[b*5+:5] >= 5'd3) lane_backlog = 1'b1;
    end
  end

  c_group_read :
  cover property (@(posedge clk) disable iff (!rst_n) group_read);
  c_lane_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) lane_backlog);

  // a lookup with more than 32 queries gives some lanes two
  c_second_query :
  cover property (@(posedge clk) disable iff (!rst_n) pk_query_valid[2*LANES-1:LANES] != '0);

  // reassembly: three entries for one lookup, the ring more than half full,
  // two lookups released in one cycle, two sent to jl_rob or two to jl_prb
  // in one cycle, one of each in one release, a lookup sent on in its
  // allocation cycle
  c_span_three :
  cover property (@(posedge clk) disable iff (!rst_n) pk_valid && pk_span == 3'd3);
  c_ring_half :
  cover property (@(posedge clk) disable iff (!rst_n) ra_occupancy > (RA_AW + 1)'(1 << (RA_AW - 1)));
  c_pair_release :
  cover property (@(posedge clk) disable iff (!rst_n) pair);
  c_pair_rob :
  cover property (@(posedge clk) disable iff (!rst_n) rob_valid == 2'b11);
  c_pair_prb :
  cover property (@(posedge clk) disable iff (!rst_n) prb_valid == 2'b11);
  c_pair_mixed :
  cover property (@(posedge clk) disable iff (!rst_n) rob_valid == 2'b01 ##1 prb_valid == 2'b10);
  c_bypass_release :
  cover property (@(posedge clk) disable iff (!rst_n) ra_bypass);

  // followers
  c_follower :
  cover property (@(posedge clk) disable iff (!rst_n) pk_valid && pk_follow);

endmodule

bind jl_bf jl_cov_bf #(
    .BANKS (JL_BF_BANKS),
    .QDEPTH(QDEPTH),
    .LANES (LANES),
    .RA_AW (RA_AW)
) u_cov_bf (
    .clk           (clk),
    .rst_n         (rst_n),
    .space         (bf_space),
    .read_state    (bf_read_state),
    .lane_count    (bf_lane_count),
    .pk_query_valid(bf_pk_query_valid),
    .pk_valid      (bf_pk_valid),
    .pk_follow     (bf_pk_follow),
    .pk_span       (bf_pk_span),
    .ra_occupancy  (bf_ra_occupancy),
    .ra_bypass     (u_reasm.ra_bypass),
    .pair          (bf_ra_pair),
    .rob_valid     ({bf_rob1_valid, bf_rob0_valid}),
    .prb_valid     ({bf_prb1_valid, bf_prb0_valid})
);

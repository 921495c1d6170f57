// Probe-work credit returns: one per probe issued and, at the end of a lookup,
// one per positive length it never probed. The counts are summed over three
// stages, so a return reaches the intake three cycles after its event.
module jl_prb_credit (
    input wire clk,
    input wire rst_n,

    input wire        issue0,
    input wire        issue1,
    input wire [47:0] end_rem0,
    input wire [47:0] end_rem1,

    output wire [7:0] prb_req_pcredit_ret,
    output wire [1:0] prb_stat_probes
);

  // shared constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHUNK_W = 16;
  localparam CHUNKS = JL_NLONG / CHUNK_W;
  localparam CHUNK_CNT_W = 5;
  localparam LANE_CNT_W = 6;
  localparam RET_W = 8;

  function [CHUNK_CNT_W-1:0] f_count;
    input [CHUNK_W-1:0] bits;
    integer i;
    begin
      f_count = {CHUNK_CNT_W{1'b0}};
      for (i = 0; i < CHUNK_W; i = i + 1) begin
        f_count = f_count + {{(CHUNK_CNT_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  // chunk counts
  reg     [CHUNKS*CHUNK_CNT_W-1:0] prb_cnt0_s1;
  reg     [CHUNKS*CHUNK_CNT_W-1:0] prb_cnt1_s1;
  reg     [                   1:0] prb_issue_s1;
  integer                          chunk_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_cnt0_s1  <= {CHUNKS * CHUNK_CNT_W{1'b0}};
      prb_cnt1_s1  <= {CHUNKS * CHUNK_CNT_W{1'b0}};
      prb_issue_s1 <= 2'd0;
    end else begin
      for (chunk_i = 0; chunk_i < CHUNKS; chunk_i = chunk_i + 1) begin
        prb_cnt0_s1[chunk_i*CHUNK_CNT_W+:CHUNK_CNT_W] <= f_count(
            end_rem0[chunk_i*CHUNK_W+:CHUNK_W]
        );
        prb_cnt1_s1[chunk_i*CHUNK_CNT_W+:CHUNK_CNT_W] <= f_count(
            end_rem1[chunk_i*CHUNK_W+:CHUNK_W]
        );
      end
      prb_issue_s1 <= {1'b0, issue0} + {1'b0, issue1};
    end
  end

  // lane sums
  reg [LANE_CNT_W-1:0] prb_sum0_s2;
  reg [LANE_CNT_W-1:0] prb_sum1_s2;
  reg [           1:0] prb_issue_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_sum0_s2  <= {LANE_CNT_W{1'b0}};
      prb_sum1_s2  <= {LANE_CNT_W{1'b0}};
      prb_issue_s2 <= 2'd0;
    end else begin
      prb_sum0_s2 <= {1'b0, prb_cnt0_s1[0+:CHUNK_CNT_W]} +
          {1'b0, prb_cnt0_s1[CHUNK_CNT_W+:CHUNK_CNT_W]} +
          {1'b0, prb_cnt0_s1[2*CHUNK_CNT_W+:CHUNK_CNT_W]};
      prb_sum1_s2 <= {1'b0, prb_cnt1_s1[0+:CHUNK_CNT_W]} +
          {1'b0, prb_cnt1_s1[CHUNK_CNT_W+:CHUNK_CNT_W]} +
          {1'b0, prb_cnt1_s1[2*CHUNK_CNT_W+:CHUNK_CNT_W]};
      prb_issue_s2 <= prb_issue_s1;
    end
  end

  // total
  reg [RET_W-1:0] prb_ret_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_ret_q <= {RET_W{1'b0}};
    end else begin
      prb_ret_q <= {2'b00, prb_sum0_s2} + {2'b00, prb_sum1_s2} + {6'd0, prb_issue_s2};
    end
  end

  assign prb_req_pcredit_ret = prb_ret_q;
  assign prb_stat_probes     = prb_issue_s1;

endmodule

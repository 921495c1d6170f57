// Counter memory traffic of one command. A command reads its filter beat
// and then its length-count beat, and an insert or delete writes both back
// once the counter arithmetic has updated them. A parity rewrite reads only
// the filter beat, and an index repair reads the two or six length-count
// beats of its /16. The sequencer waits until every response is in.
module jl_upd_beat (
    input wire clk,
    input wire rst_n,

    // sequencer
    input  wire [4:0] upd_state_q,
    input  wire       upd_repair_q,
    input  wire       upd_fix_q,
    output wire       upd_cnt_done,
    output reg        upd_mem_err_q,

    // command and addresses
    input wire        upd_insert,
    input wire        upd_family_q,
    input wire [15:0] upd_top16,
    input wire [35:0] upd_positions_q,
    input wire [31:8] upd_lcnt_base,
    input wire [31:0] upd_faddr_q,
    input wire [31:0] upd_laddr_q,

    // counter memory port
    output wire         upd_mem_rd_valid,
    input  wire         upd_mem_rd_ready,
    output wire [ 31:0] upd_mem_rd_addr,
    input  wire         upd_mem_rd_rsp_valid,
    input  wire [255:0] upd_mem_rd_rsp_data,
    input  wire         upd_mem_rd_rsp_error,
    output wire         upd_mem_wr_valid,
    input  wire         upd_mem_wr_ready,
    output wire [ 31:0] upd_mem_wr_addr,
    output wire [255:0] upd_mem_wr_data,
    output wire [ 31:0] upd_mem_wr_strb,
    input  wire         upd_mem_wr_rsp_valid,
    input  wire         upd_mem_wr_rsp_error,

    // length-count beats of an index repair
    output wire       upd_fix_beat_valid,
    output reg  [2:0] upd_resp_q,

    // results
    output wire [63:0] upd_word_s3,
    output wire [ 2:0] upd_sat_s3,
    output wire        upd_sat_valid,
    output wire        upd_length_zero_s3
);

  // verilator lint_off UNUSEDPARAM
  // the shared includes carry every unit's constants and every state
  `include "jl_defs.vh"
  `include "jl_upd_states.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BEAT_LSB = 5;

  reg  [          2:0] upd_issue_q;
  reg  [JL_AXI_DW-1:0] upd_filter_beat_q;
  reg  [JL_AXI_DW-1:0] upd_length_beat_q;
  reg  [JL_AXI_AW-1:8] upd_fix_laddr_q;
  wire [JL_AXI_AW-1:0] upd_fix_rd_addr;
  wire [JL_AXI_DW-1:0] upd_filter_new_s3;
  wire [JL_AXI_DW-1:0] upd_length_new_s3;
  wire [          2:0] upd_cnt_need;

  // counter arithmetic
  jl_upd_cnt u_cnt (
      .clk               (clk),
      .cnt_touch         (!upd_repair_q),
      .cnt_increment     (upd_insert),
      .cnt_positions     (upd_positions_q),
      .cnt_filter_beat   (upd_filter_beat_q),
      .cnt_length_beat   (upd_length_beat_q),
      .cnt_length_sel    (upd_laddr_q[BEAT_LSB-1:2]),
      .cnt_filter_new_s3 (upd_filter_new_s3),
      .cnt_word_s3       (upd_word_s3),
      .cnt_sat_s3        (upd_sat_s3),
      .cnt_length_new_s3 (upd_length_new_s3),
      .cnt_length_zero_s3(upd_length_zero_s3)
  );

  // counter memory requests: the filter beat first, then the length count;
  // a repair reads the length-count beats of its /16 instead
  assign upd_cnt_need = upd_fix_q ? (upd_family_q ? 3'd6 : 3'd2) : (upd_repair_q ? 3'd1 : 3'd2);
  assign upd_cnt_done = (upd_resp_q == upd_cnt_need);
  assign upd_mem_rd_valid = (upd_state_q == ST_CNT_READ) && (upd_issue_q != upd_cnt_need);
  assign upd_mem_wr_valid = (upd_state_q == ST_CNT_WRITE) && (upd_issue_q != upd_cnt_need);
  assign upd_mem_wr_strb = (upd_issue_q == 3'd0) ? {32{1'b1}} : (32'hF << upd_laddr_q[BEAT_LSB-1:0]);
  assign upd_fix_rd_addr = {upd_fix_laddr_q, upd_issue_q, {BEAT_LSB{1'b0}}};
  assign upd_mem_rd_addr = upd_fix_q ? upd_fix_rd_addr : ((upd_issue_q == 3'd0) ? upd_faddr_q : upd_laddr_q);
  assign upd_mem_wr_addr = (upd_issue_q == 3'd0) ? upd_faddr_q : upd_laddr_q;
  assign upd_mem_wr_data = (upd_issue_q == 3'd0) ? upd_filter_new_s3 : upd_length_new_s3;

  // issue and response counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_issue_q   <= 3'd0;
      upd_resp_q    <= 3'd0;
      upd_mem_err_q <= 1'b0;
    end else if (upd_state_q == ST_CNT_READ) begin
      if (upd_mem_rd_valid && upd_mem_rd_ready) begin
        upd_issue_q <= upd_issue_q + 1'b1;
      end
      if (upd_mem_rd_rsp_valid) begin
        upd_resp_q <= upd_resp_q + 1'b1;
        if (upd_mem_rd_rsp_error) begin
          upd_mem_err_q <= 1'b1;
        end
      end
      if (upd_cnt_done) begin
        upd_issue_q   <= 3'd0;
        upd_resp_q    <= 3'd0;
        upd_mem_err_q <= 1'b0;
      end
    end else if (upd_state_q == ST_CNT_WRITE) begin
      if (upd_mem_wr_valid && upd_mem_wr_ready) begin
        upd_issue_q <= upd_issue_q + 1'b1;
      end
      if (upd_mem_wr_rsp_valid) begin
        upd_resp_q <= upd_resp_q + 1'b1;
        if (upd_mem_wr_rsp_error) begin
          upd_mem_err_q <= 1'b1;
        end
      end
      if (upd_cnt_done) begin
        upd_issue_q   <= 3'd0;
        upd_resp_q    <= 3'd0;
        upd_mem_err_q <= 1'b0;
      end
    end
  end

  // the saturation count of an insert goes out with its filter beat write
  assign upd_sat_valid = upd_mem_wr_valid && upd_mem_wr_ready && (upd_issue_q == 3'd0) && upd_insert;

  // counter beats
  always @(posedge clk) begin
    if (upd_state_q == ST_CNT_READ && upd_mem_rd_rsp_valid) begin
      if (upd_resp_q == 3'd0) begin
        upd_filter_beat_q <= upd_mem_rd_rsp_data;
      end else begin
        upd_length_beat_q <= upd_mem_rd_rsp_data;
      end
    end
  end

  assign upd_fix_beat_valid = upd_fix_q && (upd_state_q == ST_CNT_READ) && upd_mem_rd_rsp_valid;

  // first length-count beat of the /16 under repair
  always @(posedge clk) begin
    if (upd_state_q == ST_FIX_CHECK) begin
      upd_fix_laddr_q <= upd_lcnt_base + {{(JL_AXI_AW - 1 - JL_TOP_W - 8) {1'b0}}, upd_family_q, upd_top16};
    end
  end

endmodule

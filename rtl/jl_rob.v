// Reorder buffer. Each of the 128 slots holds the tag and family written at
// allocation and the result written by one of the four result ports: the
// filter stage's even and odd ports and the two probe lanes. The head slot is
// tracked in binary and one-hot form, so the ready check and the response mux
// are AND-OR trees, and a filled head is handed to a skid buffer whose
// registered ready keeps m_rsp_tready out of the release path. A result for
// the head slot goes to the skid buffer in the cycle it arrives.
module jl_rob (
    input wire clk,
    input wire rst_n,

    // allocation from intake
    input wire        req_rob_alloc_valid,
    input wire [ 6:0] req_rob_alloc_slot,
    input wire [15:0] req_rob_alloc_tag,
    input wire        req_rob_alloc_family,

    // filter results, even slots
    input wire        bf_rob0_valid,
    input wire [ 6:0] bf_rob0_slot,
    input wire [ 1:0] bf_rob0_kind,
    input wire [19:0] bf_rob0_nh,
    input wire [ 6:0] bf_rob0_len,

    // filter results, odd slots
    input wire        bf_rob1_valid,
    input wire [ 6:0] bf_rob1_slot,
    input wire [ 1:0] bf_rob1_kind,
    input wire [19:0] bf_rob1_nh,
    input wire [ 6:0] bf_rob1_len,

    // probe lane 0 results
    input wire        prb_rob0_valid,
    input wire [ 6:0] prb_rob0_slot,
    input wire [ 1:0] prb_rob0_kind,
    input wire [19:0] prb_rob0_nh,
    input wire [ 6:0] prb_rob0_len,

    // probe lane 1 results
    input wire        prb_rob1_valid,
    input wire [ 6:0] prb_rob1_slot,
    input wire [ 1:0] prb_rob1_kind,
    input wire [19:0] prb_rob1_nh,
    input wire [ 6:0] prb_rob1_len,

    input wire [19:0] csr_default_nh_v4,
    input wire [19:0] csr_default_nh_v6,

    // lookup responses
    output wire        m_rsp_tvalid,
    input  wire        m_rsp_tready,
    output wire [47:0] m_rsp_tdata,

    output reg          rob_req_free_valid,
    output wire [  6:0] rob_prb_head,
    output wire [127:0] rob_upd_pending,

    // statistics
    output reg       rob_stat_rsp,
    output reg [1:0] rob_stat_kind,
    output reg       rob_stat_long
);

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  integer                   i;

  // slot state
  reg     [   JL_SLOTS-1:0] rob_alloc_q;
  reg     [   JL_SLOTS-1:0] rob_pending_q;
  reg     [   JL_TAG_W-1:0] rob_tag_q          [0:JL_SLOTS-1];
  reg     [   JL_SLOTS-1:0] rob_family_q;
  reg     [  JL_KIND_W-1:0] rob_kind_q         [0:JL_SLOTS-1];
  reg     [    JL_NH_W-1:0] rob_nh_q           [0:JL_SLOTS-1];
  reg     [   JL_LEN_W-1:0] rob_len_q          [0:JL_SLOTS-1];

  // head
  reg     [  JL_SLOT_W-1:0] rob_head_q;
  reg     [   JL_SLOTS-1:0] rob_head_onehot_q;

  // filter port of the head's parity
  wire                      rob_bf_head_valid;
  wire    [  JL_SLOT_W-1:0] rob_bf_head_slot;
  wire    [  JL_KIND_W-1:0] rob_bf_head_kind;
  wire    [    JL_NH_W-1:0] rob_bf_head_nh;
  wire    [   JL_LEN_W-1:0] rob_bf_head_len;

  // head read-out
  wire                      rob_head_ready;
  wire                      rob_head_filled;
  wire                      rob_head_bf;
  wire                      rob_head_prb0;
  wire                      rob_head_prb1;
  wire                      rob_head_arrive;
  reg     [   JL_TAG_W-1:0] rob_head_tag;
  reg                       rob_head_family;
  reg     [  JL_KIND_W-1:0] rob_head_kind;
  reg     [    JL_NH_W-1:0] rob_head_nh;
  reg     [   JL_LEN_W-1:0] rob_head_len;

  // response formation
  wire    [            3:0] rob_src_sel;
  wire    [4*JL_KIND_W-1:0] rob_src_kind;
  wire    [  4*JL_NH_W-1:0] rob_src_nh;
  wire    [ 4*JL_LEN_W-1:0] rob_src_len;
  reg                       rob_src_match;
  reg                       rob_src_error;
  reg                       rob_rsp_match;
  reg                       rob_rsp_error;
  wire    [    JL_NH_W-1:0] rob_rsp_default_nh;
  reg     [    JL_NH_W-1:0] rob_rsp_nh;
  reg     [   JL_LEN_W-1:0] rob_rsp_len;
  wire    [   JL_RSP_W-1:0] rob_rsp_data;
  wire                      rob_skid_ready;
  wire                      rob_take;

  // result decode
  reg     [   JL_SLOTS-1:0] rob_wr_bf;
  reg     [   JL_SLOTS-1:0] rob_wr_prb0;
  reg     [   JL_SLOTS-1:0] rob_wr_prb1;
  wire    [   JL_SLOTS-1:0] rob_wr_any;
  reg     [   JL_SLOTS-1:0] rob_alloc_dec;

  // accepted response fields
  wire                      rob_out_fire;
  wire                      rob_out_match;
  wire                      rob_out_error;
  wire    [   JL_LEN_W-1:0] rob_out_len;

  always @(*) begin
    for (i = 0; i < JL_SLOTS; i = i + 1) begin
      rob_alloc_dec[i] = req_rob_alloc_valid && (req_rob_alloc_slot == i[JL_SLOT_W-1:0]);
      rob_wr_prb0[i]   = prb_rob0_valid && (prb_rob0_slot == i[JL_SLOT_W-1:0]);
      rob_wr_prb1[i]   = prb_rob1_valid && (prb_rob1_slot == i[JL_SLOT_W-1:0]);
      if (i[0]) begin
        rob_wr_bf[i] = bf_rob1_valid && (bf_rob1_slot == i[JL_SLOT_W-1:0]);
      end else begin
        rob_wr_bf[i] = bf_rob0_valid && (bf_rob0_slot == i[JL_SLOT_W-1:0]);
      end
    end
  end

  assign rob_wr_any = rob_wr_bf | rob_wr_prb0 | rob_wr_prb1;

  // slot control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_alloc_q   <= {JL_SLOTS{1'b0}};
      rob_pending_q <= {JL_SLOTS{1'b0}};
    end else begin
      rob_alloc_q   <= (rob_alloc_q | rob_alloc_dec) & ~(rob_head_onehot_q &{JL_SLOTS{rob_take}});
      rob_pending_q <= (rob_pending_q | rob_alloc_dec) & ~rob_wr_any;
    end
  end

  // slot data
  // Each slot takes filter results from the port of its own parity only,
  // which keeps it at three writers.
  always @(posedge clk) begin
    for (i = 0; i < JL_SLOTS; i = i + 1) begin
      if (rob_alloc_dec[i]) begin
        rob_tag_q[i]    <= req_rob_alloc_tag;
        rob_family_q[i] <= req_rob_alloc_family;
      end
      if (rob_wr_bf[i]) begin
        rob_kind_q[i] <= i[0] ? bf_rob1_kind : bf_rob0_kind;
        rob_nh_q[i]   <= i[0] ? bf_rob1_nh : bf_rob0_nh;
        rob_len_q[i]  <= i[0] ? bf_rob1_len : bf_rob0_len;
      end else if (rob_wr_prb0[i]) begin
        rob_kind_q[i] <= prb_rob0_kind;
        rob_nh_q[i]   <= prb_rob0_nh;
        rob_len_q[i]  <= prb_rob0_len;
      end else if (rob_wr_prb1[i]) begin
        rob_kind_q[i] <= prb_rob1_kind;
        rob_nh_q[i]   <= prb_rob1_nh;
        rob_len_q[i]  <= prb_rob1_len;
      end
    end
  end

  // head pointer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_head_q        <= {JL_SLOT_W{1'b0}};
      rob_head_onehot_q <= {{(JL_SLOTS - 1) {1'b0}}, 1'b1};
    end else if (rob_take) begin
      rob_head_q        <= rob_head_q + 1'b1;
      rob_head_onehot_q <= {rob_head_onehot_q[JL_SLOTS-2:0], rob_head_onehot_q[JL_SLOTS-1]};
    end
  end

  // head read-out
  assign rob_head_filled = |(rob_head_onehot_q & rob_alloc_q & ~rob_pending_q);

  // The head's parity picks one filter port ahead of the compare. The pick is
  // a mux on a register select, and the filter ports come from registers in
  // the filter stage, so the probe ports stay the latest inputs of the merge.
  assign rob_bf_head_valid = rob_head_q[0] ? bf_rob1_valid : bf_rob0_valid;
  assign rob_bf_head_slot = rob_head_q[0] ? bf_rob1_slot : bf_rob0_slot;
  assign rob_bf_head_kind = rob_head_q[0] ? bf_rob1_kind : bf_rob0_kind;
  assign rob_bf_head_nh = rob_head_q[0] ? bf_rob1_nh : bf_rob0_nh;
  assign rob_bf_head_len = rob_head_q[0] ? bf_rob1_len : bf_rob0_len;

  // result for the head slot arriving this cycle
  assign rob_head_bf = rob_bf_head_valid && (rob_bf_head_slot == rob_head_q);
  assign rob_head_prb0 = prb_rob0_valid && (prb_rob0_slot == rob_head_q);
  assign rob_head_prb1 = prb_rob1_valid && (prb_rob1_slot == rob_head_q);
  assign rob_head_arrive = rob_head_bf || rob_head_prb0 || rob_head_prb1;
  assign rob_head_ready = rob_head_filled || rob_head_arrive;

  always @(*) begin
    rob_head_tag    = {JL_TAG_W{1'b0}};
    rob_head_family = 1'b0;
    rob_head_kind   = {JL_KIND_W{1'b0}};
    rob_head_nh     = {JL_NH_W{1'b0}};
    rob_head_len    = {JL_LEN_W{1'b0}};
    for (i = 0; i < JL_SLOTS; i = i + 1) begin
      rob_head_tag    = rob_head_tag | ({JL_TAG_W{rob_head_onehot_q[i]}} & rob_tag_q[i]);
      rob_head_family = rob_head_family | (rob_head_onehot_q[i] & rob_family_q[i]);
      rob_head_kind   = rob_head_kind | ({JL_KIND_W{rob_head_onehot_q[i]}} & rob_kind_q[i]);
      rob_head_nh     = rob_head_nh | ({JL_NH_W{rob_head_onehot_q[i]}} & rob_nh_q[i]);
      rob_head_len    = rob_head_len | ({JL_LEN_W{rob_head_onehot_q[i]}} & rob_len_q[i]);
    end
  end

  // response formation
  // The result is decoded per source (stored head, the filter port of the
  // head's parity, the two lanes) and the sources are merged last, so a port
  // result reaches the skid buffer through a few gates. The ports never name
  // the same slot, so at most one source is selected.
  assign rob_src_sel = {rob_head_prb1, rob_head_prb0, rob_head_bf, !rob_head_arrive};
  assign rob_src_kind = {prb_rob1_kind, prb_rob0_kind, rob_bf_head_kind, rob_head_kind};
  assign rob_src_nh = {prb_rob1_nh, prb_rob0_nh, rob_bf_head_nh, rob_head_nh};
  assign rob_src_len = {prb_rob1_len, prb_rob0_len, rob_bf_head_len, rob_head_len};
  assign rob_rsp_default_nh = rob_head_family ? csr_default_nh_v6 : csr_default_nh_v4;

  always @(*) begin
    rob_rsp_match = 1'b0;
    rob_rsp_error = 1'b0;
    rob_rsp_nh    = {JL_NH_W{1'b0}};
    rob_rsp_len   = {JL_LEN_W{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      rob_src_match = (rob_src_kind[i*JL_KIND_W+:JL_KIND_W] == JL_KIND_MATCH);
      rob_src_error = !rob_src_match && (rob_src_kind[i*JL_KIND_W+:JL_KIND_W] != JL_KIND_DEFAULT);
      rob_rsp_match = rob_rsp_match || (rob_src_sel[i] && rob_src_match);
      rob_rsp_error = rob_rsp_error || (rob_src_sel[i] && rob_src_error);
      rob_rsp_nh = rob_rsp_nh | ({JL_NH_W{rob_src_sel[i] && rob_src_match}} &
          rob_src_nh[i*JL_NH_W+:JL_NH_W]) | ({JL_NH_W{rob_src_sel[i] && !rob_src_match}} &
          rob_rsp_default_nh);
      rob_rsp_len = rob_rsp_len | ({JL_LEN_W{rob_src_sel[i] && rob_src_match}} &
          rob_src_len[i*JL_LEN_W+:JL_LEN_W]);
    end
  end

  assign rob_rsp_data = {
    1'b0,
    rob_head_family,
    rob_rsp_error,
    !rob_rsp_match,
    rob_rsp_match,
    rob_rsp_len,
    rob_rsp_nh,
    rob_head_tag
  };

  assign rob_take = rob_head_ready && rob_skid_ready;

  jl_skid #(
      .WIDTH(JL_RSP_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rob_head_ready),
      .s_ready(rob_skid_ready),
      .s_data (rob_rsp_data),
      .m_valid(m_rsp_tvalid),
      .m_ready(m_rsp_tready),
      .m_data (m_rsp_tdata)
  );

  assign rob_prb_head    = rob_head_q;
  assign rob_upd_pending = rob_pending_q;

  // credit return and statistics
  assign rob_out_fire  = m_rsp_tvalid && m_rsp_tready;
  assign rob_out_match = m_rsp_tdata[JL_RSP_MATCH_BIT];
  assign rob_out_error = m_rsp_tdata[JL_RSP_ERROR_BIT];
  assign rob_out_len   = m_rsp_tdata[JL_RSP_LEN_LSB+:JL_LEN_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_req_free_valid <= 1'b0;
      rob_stat_rsp       <= 1'b0;
      rob_stat_kind      <= JL_KIND_DEFAULT;
      rob_stat_long      <= 1'b0;
    end else begin
      rob_req_free_valid <= rob_out_fire;
      rob_stat_rsp <= rob_out_fire;
      rob_stat_kind      <= rob_out_match ? JL_KIND_MATCH : rob_out_error ? JL_KIND_ERROR : JL_KIND_DEFAULT;
      rob_stat_long <= rob_out_fire && (rob_out_len > JL_SHORT_MAX);
    end
  end

endmodule

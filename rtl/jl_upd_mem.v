// Counter-memory master. Single-beat reads and writes for commands, and
// zeroing bursts over both counter regions for initialisation. Responses come
// back in order on the one ID. A read waits while a write to its beat, or any
// zeroing burst, is still waiting for its response.
module jl_upd_mem #(
    parameter BF_WORD_AW = 12
) (
    input wire clk,
    input wire rst_n,

    // single-beat reads
    input  wire         mem_rd_valid,
    output wire         mem_rd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // byte offsets within a beat are dropped, every access is a whole beat
    input  wire [ 31:0] mem_rd_addr,
    // verilator lint_on UNUSEDSIGNAL
    output wire         mem_rd_rsp_valid,
    output wire [255:0] mem_rd_rsp_data,
    output wire         mem_rd_rsp_error,

    // single-beat writes
    input  wire         mem_wr_valid,
    output wire         mem_wr_ready,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 31:0] mem_wr_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [255:0] mem_wr_data,
    input  wire [ 31:0] mem_wr_strb,
    output wire         mem_wr_rsp_valid,
    output wire         mem_wr_rsp_error,

    // zeroing
    input  wire        mem_zero_req,
    output reg         mem_zero_done,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [31:0] mem_fcnt_base,
    input  wire [31:0] mem_lcnt_base,
    // verilator lint_on UNUSEDSIGNAL

    // AXI4 master
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  3:0] m_axi_awid,
    output wire [ 31:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  1:0] m_axi_bresp,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  3:0] m_axi_arid,
    output wire [ 31:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,

    // error records
    output reg        mem_err_valid,
    output reg [63:0] mem_err_rec
);

  // verilator lint_off UNUSEDPARAM
  // the shared include carries every unit's constants
  `include "jl_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BEAT_LSB = 5;
  localparam BEAT_W = JL_AXI_AW - BEAT_LSB;
  localparam OUTSTANDING = 4;
  localparam OUT_PTR_W = 2;
  localparam BURST_MAX = 128;
  localparam BURST_W = 8;
  localparam REGION_W = 21;
  localparam [REGION_W-1:0] FCNT_BEATS = 1 << (JL_BF_BANK_W + BF_WORD_AW);
  localparam [REGION_W-1:0] LCNT_BEATS = 1 << 20;
  localparam [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [1:0] AXI_OKAY = 2'b00;

  localparam [2:0] ZERO_IDLE = 3'd0;
  localparam [2:0] ZERO_PLAN = 3'd1;
  localparam [2:0] ZERO_ADDR = 3'd2;
  localparam [2:0] ZERO_DATA = 3'd3;
  localparam [2:0] ZERO_DRAIN = 3'd4;
  localparam [2:0] ZERO_DONE = 3'd5;

  // address and data channel registers
  reg                       mem_ar_valid_q;
  reg     [  JL_AXI_AW-1:0] mem_ar_addr_q;
  reg                       mem_aw_valid_q;
  reg     [  JL_AXI_AW-1:0] mem_aw_addr_q;
  reg     [    BURST_W-1:0] mem_aw_len_q;
  reg                       mem_w_valid_q;
  reg     [  JL_AXI_DW-1:0] mem_w_data_q;
  reg     [           31:0] mem_w_strb_q;
  reg                       mem_w_last_q;

  // outstanding transactions, oldest first
  reg     [     BEAT_W-1:0] mem_rd_beat_q                                [0:OUTSTANDING-1];
  reg     [  OUT_PTR_W-1:0] mem_rd_head_q;
  reg     [  OUT_PTR_W-1:0] mem_rd_tail_q;
  reg     [    OUT_PTR_W:0] mem_rd_count_q;
  reg     [     BEAT_W-1:0] mem_wr_beat_q                                [0:OUTSTANDING-1];
  reg     [OUTSTANDING-1:0] mem_wr_live_q;
  reg     [OUTSTANDING-1:0] mem_wr_burst_q;
  reg     [  OUT_PTR_W-1:0] mem_wr_head_q;
  reg     [  OUT_PTR_W-1:0] mem_wr_tail_q;
  reg     [    OUT_PTR_W:0] mem_wr_count_q;

  // zeroing
  reg     [            2:0] mem_zero_state_q;
  reg                       mem_zero_region_q;
  reg     [  JL_AXI_AW-1:0] mem_zero_addr_q;
  reg     [   REGION_W-1:0] mem_zero_left_q;
  reg     [      BURST_W:0] mem_zero_beats_q;
  reg     [      BURST_W:0] mem_zero_sent_q;

  wire                      mem_ar_fire = m_axi_arvalid && m_axi_arready;
  wire                      mem_aw_fire = m_axi_awvalid && m_axi_awready;
  wire                      mem_w_fire = m_axi_wvalid && m_axi_wready;
  wire                      mem_r_fire = m_axi_rvalid && m_axi_rready;
  wire                      mem_b_fire = m_axi_bvalid && m_axi_bready;
  wire                      mem_rd_fire = mem_rd_valid && mem_rd_ready;
  wire                      mem_wr_fire = mem_wr_valid && mem_wr_ready;
  wire                      mem_r_error = (m_axi_rresp != AXI_OKAY);
  wire                      mem_b_error = (m_axi_bresp != AXI_OKAY);
  wire                      mem_zero_aw_fire;
  reg                       mem_hazard;
  integer                   entry;

  // read-after-write hazard
  always @(*) begin
    mem_hazard = 1'b0;
    for (entry = 0; entry < OUTSTANDING; entry = entry + 1) begin
      if (mem_wr_live_q[entry] &&
          (mem_wr_burst_q[entry] || mem_wr_beat_q[entry] == mem_rd_addr[JL_AXI_AW-1:BEAT_LSB])) begin
        mem_hazard = 1'b1;
      end
    end
  end

  assign mem_rd_ready = !mem_ar_valid_q && (mem_rd_count_q != OUTSTANDING[OUT_PTR_W:0]) &&
      !mem_hazard && !mem_wr_valid && (mem_zero_state_q == ZERO_IDLE);
  assign mem_wr_ready = !mem_aw_valid_q && !mem_w_valid_q &&
      (mem_wr_count_q != OUTSTANDING[OUT_PTR_W:0]) && (mem_zero_state_q == ZERO_IDLE);

  // read channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_ar_valid_q <= 1'b0;
    end else if (mem_rd_fire) begin
      mem_ar_valid_q <= 1'b1;
    end else if (mem_ar_fire) begin
      mem_ar_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mem_rd_fire) begin
      mem_ar_addr_q <= {mem_rd_addr[JL_AXI_AW-1:BEAT_LSB], {BEAT_LSB{1'b0}}};
    end
  end

  // outstanding reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd_head_q  <= {OUT_PTR_W{1'b0}};
      mem_rd_tail_q  <= {OUT_PTR_W{1'b0}};
      mem_rd_count_q <= {(OUT_PTR_W + 1) {1'b0}};
    end else begin
      if (mem_rd_fire) begin
        mem_rd_tail_q <= mem_rd_tail_q + 1'b1;
      end
      if (mem_r_fire) begin
        mem_rd_head_q <= mem_rd_head_q + 1'b1;
      end
      if (mem_rd_fire && !mem_r_fire) begin
        mem_rd_count_q <= mem_rd_count_q + 1'b1;
      end else if (mem_r_fire && !mem_rd_fire) begin
        mem_rd_count_q <= mem_rd_count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (mem_rd_fire) begin
      mem_rd_beat_q[mem_rd_tail_q] <= mem_rd_addr[JL_AXI_AW-1:BEAT_LSB];
    end
  end

  // write address and data channels
  assign mem_zero_aw_fire = (mem_zero_state_q == ZERO_ADDR) && !mem_aw_valid_q &&
      (mem_wr_count_q != OUTSTANDING[OUT_PTR_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_aw_valid_q <= 1'b0;
      mem_w_valid_q  <= 1'b0;
      mem_w_last_q   <= 1'b0;
    end else begin
      if (mem_wr_fire || mem_zero_aw_fire) begin
        mem_aw_valid_q <= 1'b1;
      end else if (mem_aw_fire) begin
        mem_aw_valid_q <= 1'b0;
      end

      if (mem_wr_fire) begin
        mem_w_valid_q <= 1'b1;
        mem_w_last_q  <= 1'b1;
      end else if (mem_zero_state_q == ZERO_DATA && (!mem_w_valid_q || mem_w_fire) &&
                   mem_zero_sent_q != mem_zero_beats_q) begin
        mem_w_valid_q <= 1'b1;
        mem_w_last_q  <= (mem_zero_sent_q + 1'b1 == mem_zero_beats_q);
      end else if (mem_w_fire) begin
        mem_w_valid_q <= 1'b0;
        mem_w_last_q  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mem_wr_fire) begin
      mem_aw_addr_q <= {mem_wr_addr[JL_AXI_AW-1:BEAT_LSB], {BEAT_LSB{1'b0}}};
      mem_aw_len_q  <= {BURST_W{1'b0}};
      mem_w_data_q  <= mem_wr_data;
      mem_w_strb_q  <= mem_wr_strb;
    end else if (mem_zero_aw_fire) begin
      mem_aw_addr_q <= mem_zero_addr_q;
      mem_aw_len_q  <= mem_zero_beats_q[BURST_W-1:0] - 1'b1;
      mem_w_data_q  <= {JL_AXI_DW{1'b0}};
      mem_w_strb_q  <= {32{1'b1}};
    end
  end

  // outstanding writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_wr_head_q  <= {OUT_PTR_W{1'b0}};
      mem_wr_tail_q  <= {OUT_PTR_W{1'b0}};
      mem_wr_count_q <= {(OUT_PTR_W + 1) {1'b0}};
      mem_wr_live_q  <= {OUTSTANDING{1'b0}};
      mem_wr_burst_q <= {OUTSTANDING{1'b0}};
    end else begin
      if (mem_wr_fire || mem_zero_aw_fire) begin
        mem_wr_tail_q                 <= mem_wr_tail_q + 1'b1;
        mem_wr_live_q[mem_wr_tail_q]  <= 1'b1;
        mem_wr_burst_q[mem_wr_tail_q] <= mem_zero_aw_fire;
      end
      if (mem_b_fire) begin
        mem_wr_head_q                <= mem_wr_head_q + 1'b1;
        mem_wr_live_q[mem_wr_head_q] <= 1'b0;
      end
      if ((mem_wr_fire || mem_zero_aw_fire) && !mem_b_fire) begin
        mem_wr_count_q <= mem_wr_count_q + 1'b1;
      end else if (mem_b_fire && !(mem_wr_fire || mem_zero_aw_fire)) begin
        mem_wr_count_q <= mem_wr_count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (mem_wr_fire) begin
      mem_wr_beat_q[mem_wr_tail_q] <= mem_wr_addr[JL_AXI_AW-1:BEAT_LSB];
    end else if (mem_zero_aw_fire) begin
      mem_wr_beat_q[mem_wr_tail_q] <= mem_zero_addr_q[JL_AXI_AW-1:BEAT_LSB];
    end
  end

  // zeroing bursts, never across a 4 KiB boundary
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_zero_state_q  <= ZERO_IDLE;
      mem_zero_region_q <= 1'b0;
      mem_zero_done     <= 1'b0;
      mem_zero_addr_q   <= {JL_AXI_AW{1'b0}};
      mem_zero_left_q   <= {REGION_W{1'b0}};
      mem_zero_beats_q  <= {(BURST_W + 1) {1'b0}};
      mem_zero_sent_q   <= {(BURST_W + 1) {1'b0}};
    end else begin
      mem_zero_done <= 1'b0;
      case (mem_zero_state_q)
        ZERO_IDLE: begin
          if (mem_zero_req && !mem_zero_done) begin
            mem_zero_state_q  <= ZERO_PLAN;
            mem_zero_region_q <= 1'b0;
            mem_zero_addr_q   <= {mem_fcnt_base[JL_AXI_AW-1:BEAT_LSB], {BEAT_LSB{1'b0}}};
            mem_zero_left_q   <= FCNT_BEATS;
          end
        end
        ZERO_PLAN: begin
          if (mem_zero_left_q < BURST_MAX[REGION_W-1:0] - {{(REGION_W - 7) {1'b0}}, mem_zero_addr_q[11:BEAT_LSB]}) begin
            mem_zero_beats_q <= mem_zero_left_q[BURST_W:0];
          end else begin
            mem_zero_beats_q <= BURST_MAX[BURST_W:0] - {2'b00, mem_zero_addr_q[11:BEAT_LSB]};
          end
          mem_zero_sent_q  <= {(BURST_W + 1) {1'b0}};
          mem_zero_state_q <= ZERO_ADDR;
        end
        ZERO_ADDR: begin
          if (mem_zero_aw_fire) begin
            mem_zero_state_q <= ZERO_DATA;
          end
        end
        ZERO_DATA: begin
          if ((!mem_w_valid_q || mem_w_fire) && mem_zero_sent_q != mem_zero_beats_q) begin
            mem_zero_sent_q <= mem_zero_sent_q + 1'b1;
          end
          if (mem_w_fire && mem_w_last_q) begin
            mem_zero_addr_q <= mem_zero_addr_q + {{(JL_AXI_AW - BURST_W - 1 - BEAT_LSB) {1'b0}}, mem_zero_beats_q, {BEAT_LSB{1'b0}}};
            mem_zero_left_q <= mem_zero_left_q - {{(REGION_W - BURST_W - 1) {1'b0}}, mem_zero_beats_q};
            mem_zero_state_q <= ZERO_PLAN;
            if (mem_zero_left_q == {{(REGION_W - BURST_W - 1) {1'b0}}, mem_zero_beats_q}) begin
              if (mem_zero_region_q) begin
                mem_zero_state_q <= ZERO_DRAIN;
              end else begin
                mem_zero_region_q <= 1'b1;
                mem_zero_addr_q   <= {mem_lcnt_base[JL_AXI_AW-1:BEAT_LSB], {BEAT_LSB{1'b0}}};
                mem_zero_left_q   <= LCNT_BEATS;
              end
            end
          end
        end
        ZERO_DRAIN: begin
          if (mem_wr_count_q == {(OUT_PTR_W + 1) {1'b0}}) begin
            mem_zero_state_q <= ZERO_DONE;
          end
        end
        default: begin
          mem_zero_done    <= 1'b1;
          mem_zero_state_q <= ZERO_IDLE;
        end
      endcase
    end
  end

  // error records, a read error holds the write response back a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_err_valid <= 1'b0;
    end else begin
      mem_err_valid <= (mem_r_fire && mem_r_error) || (mem_b_fire && mem_b_error);
    end
  end

  always @(posedge clk) begin
    if (mem_r_fire && mem_r_error) begin
      mem_err_rec <= {
        mem_rd_beat_q[mem_rd_head_q],
        {BEAT_LSB{1'b0}},
        4'd0,
        JL_AGENT_ENGINE,
        JL_EK_AXI_READ,
        JL_RAM_CNTMEM,
        14'd0,
        m_axi_rresp
      };
    end else begin
      mem_err_rec <= {
        mem_wr_beat_q[mem_wr_head_q],
        {BEAT_LSB{1'b0}},
        4'd0,
        JL_AGENT_ENGINE,
        JL_EK_AXI_WRITE,
        JL_RAM_CNTMEM,
        14'd0,
        m_axi_bresp
      };
    end
  end

  // responses
  assign m_axi_rready     = 1'b1;
  assign m_axi_bready     = !(m_axi_rvalid && mem_r_error);
  assign mem_rd_rsp_valid = mem_r_fire;
  assign mem_rd_rsp_data  = m_axi_rdata;
  assign mem_rd_rsp_error = mem_r_error;
  assign mem_wr_rsp_valid = mem_b_fire && !mem_wr_burst_q[mem_wr_head_q];
  assign mem_wr_rsp_error = mem_b_error;

  // bus outputs
  assign m_axi_arvalid    = mem_ar_valid_q;
  assign m_axi_arid       = {JL_AXI_IDW{1'b0}};
  assign m_axi_araddr     = mem_ar_addr_q;
  assign m_axi_arlen      = {BURST_W{1'b0}};
  assign m_axi_arsize     = AXI_SIZE_BEAT;
  assign m_axi_arburst    = AXI_BURST_INCR;
  assign m_axi_awvalid    = mem_aw_valid_q;
  assign m_axi_awid       = {JL_AXI_IDW{1'b0}};
  assign m_axi_awaddr     = mem_aw_addr_q;
  assign m_axi_awlen      = mem_aw_len_q;
  assign m_axi_awsize     = AXI_SIZE_BEAT;
  assign m_axi_awburst    = AXI_BURST_INCR;
  assign m_axi_wvalid     = mem_w_valid_q;
  assign m_axi_wdata      = mem_w_data_q;
  assign m_axi_wstrb      = mem_w_strb_q;
  assign m_axi_wlast      = mem_w_last_q;

endmodule

// One parity lane of the index walk. The lane reads its share of the walk's
// entries from one RAM, corrects and modifies each one, and queues the
// entries that change for writing. Writes go ahead of reads, and at most four
// entries are between their read and their retirement, so the queue of four
// never overflows. The RAM request is given a cycle ahead, because the RAM
// wrapper registers it, and the write data in the cycle of the write.
module jl_idx_lane #(
    parameter AW = 15,
    parameter PARITY = 0
) (
    input wire clk,
    input wire rst_n,

    input wire          start,
    input wire [AW-1:0] start_addr,
    input wire [  15:0] start_entries,

    input wire [ 2:0] op_code,
    input wire        op_family,
    input wire [ 4:0] op_len,
    input wire [19:0] op_nh,
    input wire        op_cover_valid,
    input wire [ 4:0] op_cover_len,
    input wire [19:0] op_cover_nh,
    input wire [ 5:0] op_mask_idx,
    input wire [47:0] op_mask,

    input  wire          ram_free,
    output wire          ram_want_d,
    output wire          ram_we_d,
    output wire [AW-1:0] ram_addr_d,
    output wire [  81:0] ram_wdata,
    input  wire [  81:0] ram_rdata,

    output wire        busy,
    output wire        hold_req,
    output wire        err_valid,
    output wire        err_uncorrectable,
    output wire [ 7:0] err_syndrome,
    output wire [15:0] err_top16
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = JL_IE_V6_DATA_W + JL_IE_V6_CHECK_W;
  localparam V4_WORD_W = JL_IE_V4_DATA_W + JL_IE_V4_CHECK_W;
  localparam DATA_W = JL_IE_V6_DATA_W;
  localparam V4_DATA_W = JL_IE_V4_DATA_W;
  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam CNT_W = 3;
  localparam WAIT_W = 5;
  localparam [WAIT_W-1:0] WAIT_LIMIT = JL_HOLD_WAIT;
  localparam [CNT_W-1:0] INFLIGHT_MAX = DEPTH;
  localparam [0:0] PARITY_BIT = PARITY;

  // queued writes
  reg [AW-1:0] lane_queue_addr_q[0:DEPTH-1];
  reg [WORD_W-1:0] lane_queue_word_q[0:DEPTH-1];
  reg [PTR_W-1:0] lane_queue_head_q;
  reg [PTR_W-1:0] lane_queue_tail_q;
  reg [CNT_W-1:0] lane_queue_count_q;
  reg [WORD_W-1:0] lane_wdata_q;

  // walk position
  reg [AW-1:0] lane_rd_addr_q;
  reg [15:0] lane_rd_left_q;
  reg [CNT_W-1:0] lane_inflight_q;
  reg [WAIT_W-1:0] lane_wait_q;
  reg lane_hold_q;

  wire lane_want_write = (lane_queue_count_q != {CNT_W{1'b0}});
  wire lane_want_read = (lane_rd_left_q != 16'd0) && (lane_inflight_q != INFLIGHT_MAX);
  wire lane_want = lane_want_write || lane_want_read;

  assign ram_wdata = lane_wdata_q;
  wire lane_write = ram_free && lane_want_write;
  wire lane_read = ram_free && !lane_want_write && lane_want_read;

  // read pipeline, p1 rdata valid, p2 raw word held, p3 corrected entry
  reg              lane_valid_p1;
  reg              lane_valid_p2;
  reg              lane_valid_p3;
  reg [    AW-1:0] lane_addr_p1;
  reg [    AW-1:0] lane_addr_p2;
  reg [    AW-1:0] lane_addr_p3;
  reg [WORD_W-1:0] lane_raw_p2;
  reg [DATA_W-1:0] lane_old_p3;
  reg              lane_corrected_p3;
  reg              lane_uncorrectable_p3;
  reg [       7:0] lane_syndrome_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_p1 <= 1'b0;
      lane_valid_p2 <= 1'b0;
      lane_valid_p3 <= 1'b0;
    end else begin
      lane_valid_p1 <= lane_read;
      lane_valid_p2 <= lane_valid_p1;
      lane_valid_p3 <= lane_valid_p2;
    end
  end

  // decode
  wire [V4_DATA_W-1:0] lane_v4_data;
  wire                 lane_v4_corrected;
  wire                 lane_v4_uncorrectable;
  wire [          7:0] lane_v4_syndrome;
  wire [   DATA_W-1:0] lane_v6_data;
  wire                 lane_v6_corrected;
  wire                 lane_v6_uncorrectable;
  wire [          7:0] lane_v6_syndrome;

  jl_secded_dec #(
      .K (JL_IE_V4_DATA_W),
      .CW(JL_IE_V4_CHECK_W)
  ) u_dec_v4 (
      .data_in      (lane_raw_p2[0+:JL_IE_V4_DATA_W]),
      .check_in     (lane_raw_p2[JL_IE_V4_DATA_W+:JL_IE_V4_CHECK_W]),
      .data_out     (lane_v4_data),
      .corrected    (lane_v4_corrected),
      .uncorrectable(lane_v4_uncorrectable),
      .syndrome     (lane_v4_syndrome)
  );

  jl_secded_dec #(
      .K (JL_IE_V6_DATA_W),
      .CW(JL_IE_V6_CHECK_W)
  ) u_dec_v6 (
      .data_in      (lane_raw_p2[0+:JL_IE_V6_DATA_W]),
      .check_in     (lane_raw_p2[JL_IE_V6_DATA_W+:JL_IE_V6_CHECK_W]),
      .data_out     (lane_v6_data),
      .corrected    (lane_v6_corrected),
      .uncorrectable(lane_v6_uncorrectable),
      .syndrome     (lane_v6_syndrome)
  );

  wire [DATA_W-1:0] lane_decoded = op_family ? lane_v6_data :
      {{(DATA_W - V4_DATA_W) {1'b0}}, lane_v4_data};
  wire lane_corrected = op_family ? lane_v6_corrected : lane_v4_corrected;
  wire lane_uncorrectable = op_family ? lane_v6_uncorrectable : lane_v4_uncorrectable;
  wire [7:0] lane_syndrome = op_family ? lane_v6_syndrome : lane_v4_syndrome;

  always @(posedge clk) begin
    lane_addr_p1          <= lane_rd_addr_q;
    lane_addr_p2          <= lane_addr_p1;
    lane_raw_p2           <= ram_rdata;
    lane_addr_p3          <= lane_addr_p2;
    lane_old_p3           <= lane_decoded;
    lane_corrected_p3     <= lane_corrected;
    lane_uncorrectable_p3 <= lane_uncorrectable;
    lane_syndrome_p3      <= lane_syndrome;
  end

  // modify
  wire lane_old_valid = lane_old_p3[JL_IE_VALID_BIT];
  wire [JL_SLEN_W-1:0] lane_old_len = lane_old_p3[JL_IE_LEN_LSB+:JL_SLEN_W];
  wire [JL_NLONG-1:0] lane_old_mask = lane_old_p3[JL_IE_MASK_LSB+:JL_NLONG];
  // The op fields hold still from the request to done, and the first entry
  // reaches p3 several cycles after the request, so the op code and the mask
  // bit are taken from registers, out of the path to the next RAM request.
  reg [JL_NLONG-1:0] lane_mask_bit;
  reg lane_mask_idx_ok;
  reg [JL_IOP_W-1:0] lane_op_code;

  always @(posedge clk) begin
    lane_op_code     <= op_code;
    lane_mask_bit    <= {{(JL_NLONG - 1) {1'b0}}, 1'b1} << op_mask_idx;
    lane_mask_idx_ok <= op_family ? (op_mask_idx < JL_NLONG) : (op_mask_idx < JL_NLONG_V4);
  end
  wire lane_mask_on = |(lane_old_mask & lane_mask_bit);
  wire lane_len_match = lane_old_valid && (lane_old_len == op_len);

  reg lane_change;
  reg [DATA_W-1:0] lane_new;

  always @(*) begin
    lane_change = 1'b0;
    lane_new    = lane_old_p3;
    case (lane_op_code)
      JL_IOP_SHORT_INS: begin
        lane_change = !lane_old_valid || (lane_old_len <= op_len);
        lane_new[JL_IE_VALID_BIT] = 1'b1;
        lane_new[JL_IE_LEN_LSB+:JL_SLEN_W] = op_len;
        lane_new[JL_IE_NH_LSB+:JL_NH_W] = op_nh;
      end
      // without a cover the short part goes back to empty, whatever the cover fields hold
      JL_IOP_SHORT_DEL: begin
        lane_change = lane_len_match;
        lane_new[JL_IE_VALID_BIT] = op_cover_valid;
        lane_new[JL_IE_LEN_LSB+:JL_SLEN_W] = op_cover_len & {JL_SLEN_W{op_cover_valid}};
        lane_new[JL_IE_NH_LSB+:JL_NH_W] = op_cover_nh & {JL_NH_W{op_cover_valid}};
      end
      JL_IOP_SHORT_MOD: begin
        lane_change = lane_len_match;
        lane_new[JL_IE_NH_LSB+:JL_NH_W] = op_nh;
      end
      JL_IOP_MASK_SET: begin
        lane_change = lane_mask_idx_ok && !lane_mask_on;
        lane_new[JL_IE_MASK_LSB+:JL_NLONG] = lane_old_mask | lane_mask_bit;
      end
      JL_IOP_MASK_CLR: begin
        lane_change = lane_mask_idx_ok && lane_mask_on;
        lane_new[JL_IE_MASK_LSB+:JL_NLONG] = lane_old_mask & ~lane_mask_bit;
      end
      // a rebuilt entry replaces whatever was read
      JL_IOP_WRITE: begin
        lane_change = 1'b1;
        lane_new[JL_IE_VALID_BIT] = op_cover_valid;
        lane_new[JL_IE_LEN_LSB+:JL_SLEN_W] = op_cover_len & {JL_SLEN_W{op_cover_valid}};
        lane_new[JL_IE_NH_LSB+:JL_NH_W] = op_cover_nh & {JL_NH_W{op_cover_valid}};
        lane_new[JL_IE_MASK_LSB+:JL_NLONG] = op_family ? op_mask :
            {{(JL_NLONG - JL_NLONG_V4) {1'b0}}, op_mask[JL_NLONG_V4-1:0]};
      end
      default: begin
        lane_change = 1'b0;
      end
    endcase
  end

  // encode
  wire [JL_IE_V4_CHECK_W-1:0] lane_v4_check;
  wire [JL_IE_V6_CHECK_W-1:0] lane_v6_check;

  jl_secded_enc #(
      .K (JL_IE_V4_DATA_W),
      .CW(JL_IE_V4_CHECK_W)
  ) u_enc_v4 (
      .data (lane_new[0+:JL_IE_V4_DATA_W]),
      .check(lane_v4_check)
  );

  jl_secded_enc #(
      .K (JL_IE_V6_DATA_W),
      .CW(JL_IE_V6_CHECK_W)
  ) u_enc_v6 (
      .data (lane_new),
      .check(lane_v6_check)
  );

  wire [WORD_W-1:0] lane_word = op_family ? {lane_v6_check, lane_new} :
      {{(WORD_W - V4_WORD_W) {1'b0}}, lane_v4_check, lane_new[0+:JL_IE_V4_DATA_W]};

  // queue and counters
  wire lane_write_p3 = lane_change && (!lane_uncorrectable_p3 || (lane_op_code == JL_IOP_WRITE));
  wire lane_push = lane_valid_p3 && lane_write_p3;
  wire lane_skip = lane_valid_p3 && !lane_write_p3;

  always @(posedge clk) begin
    if (lane_push) begin
      lane_queue_addr_q[lane_queue_tail_q] <= lane_addr_p3;
      lane_queue_word_q[lane_queue_tail_q] <= lane_word;
    end
  end

  // next state
  wire [PTR_W-1:0] lane_queue_head_d = lane_queue_head_q + {{(PTR_W - 1) {1'b0}}, lane_write};
  wire [PTR_W-1:0] lane_queue_tail_d = lane_queue_tail_q + {{(PTR_W - 1) {1'b0}}, lane_push};
  wire [CNT_W-1:0] lane_queue_count_d = lane_queue_count_q + {{(CNT_W - 1) {1'b0}}, lane_push} -
      {{(CNT_W - 1) {1'b0}}, lane_write};
  wire [CNT_W-1:0] lane_inflight_d = lane_inflight_q + {{(CNT_W - 1) {1'b0}}, lane_read} -
      {{(CNT_W - 1) {1'b0}}, lane_write} - {{(CNT_W - 1) {1'b0}}, lane_skip};
  reg [AW-1:0] lane_rd_addr_d;
  reg [15:0] lane_rd_left_d;

  always @(*) begin
    lane_rd_addr_d = lane_rd_addr_q;
    lane_rd_left_d = lane_rd_left_q;
    if (start) begin
      lane_rd_addr_d = start_addr;
      lane_rd_left_d = start_entries;
    end else if (lane_read) begin
      lane_rd_addr_d = lane_rd_addr_q + 1'b1;
      lane_rd_left_d = lane_rd_left_q - 16'd1;
    end
  end

  // next cycle's RAM request, registered in jl_idx
  // A push into the slot that becomes the head is forwarded to the address.
  wire lane_want_write_d = (lane_queue_count_d != {CNT_W{1'b0}});
  wire lane_want_read_d = (lane_rd_left_d != 16'd0) && (lane_inflight_d != INFLIGHT_MAX);
  wire [AW-1:0] lane_head_addr_d = (lane_push && (lane_queue_tail_q == lane_queue_head_d)) ?
      lane_addr_p3 : lane_queue_addr_q[lane_queue_head_d];

  // The head word is copied into a register a cycle ahead, like the address,
  // so the write data reaches the RAM with no pointer decode in its path.
  wire [WORD_W-1:0] lane_head_word_d = (lane_push && (lane_queue_tail_q == lane_queue_head_d)) ?
      lane_word : lane_queue_word_q[lane_queue_head_d];

  always @(posedge clk) begin
    lane_wdata_q <= lane_head_word_d;
  end

  assign ram_want_d = lane_want_write_d || lane_want_read_d;
  assign ram_we_d   = lane_want_write_d;
  assign ram_addr_d = lane_want_write_d ? lane_head_addr_d : lane_rd_addr_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_queue_head_q  <= {PTR_W{1'b0}};
      lane_queue_tail_q  <= {PTR_W{1'b0}};
      lane_queue_count_q <= {CNT_W{1'b0}};
      lane_inflight_q    <= {CNT_W{1'b0}};
      lane_rd_addr_q     <= {AW{1'b0}};
      lane_rd_left_q     <= 16'd0;
      lane_wait_q        <= {WAIT_W{1'b0}};
      lane_hold_q        <= 1'b0;
    end else begin
      lane_queue_tail_q  <= lane_queue_tail_d;
      lane_queue_head_q  <= lane_queue_head_d;
      lane_queue_count_q <= lane_queue_count_d;
      lane_inflight_q    <= lane_inflight_d;
      lane_rd_addr_q     <= lane_rd_addr_d;
      lane_rd_left_q     <= lane_rd_left_d;

      // cycles waited for a free RAM cycle
      if (lane_want && !ram_free) begin
        if (lane_wait_q != WAIT_LIMIT) begin
          lane_wait_q <= lane_wait_q + 1'b1;
        end
        lane_hold_q <= (lane_wait_q >= WAIT_LIMIT - 1'b1);
      end else begin
        lane_wait_q <= {WAIT_W{1'b0}};
        lane_hold_q <= 1'b0;
      end
    end
  end

  assign busy = (lane_rd_left_q != 16'd0) || (lane_inflight_q != {CNT_W{1'b0}});
  assign hold_req = lane_hold_q;

  // error report from the decoded entry
  reg [15:0] lane_top16;

  always @(*) begin
    lane_top16 = 16'd0;
    lane_top16[AW:0] = {lane_addr_p3, PARITY_BIT};
  end

  assign err_valid         = lane_valid_p3 && (lane_corrected_p3 || lane_uncorrectable_p3);
  assign err_uncorrectable = lane_uncorrectable_p3;
  assign err_syndrome      = lane_syndrome_p3;
  assign err_top16         = lane_top16;

endmodule

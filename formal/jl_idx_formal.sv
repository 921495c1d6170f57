// Formal harness for jl_idx
module jl_idx_formal #(
    parameter IDX_AW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic        rd_valid,
    input logic        rd_family,
    input logic [15:0] rd_top16,

    input logic        op_req,
    input logic [ 2:0] op_code,
    input logic        op_family,
    input logic [15:0] op_top16,
    input logic [16:0] op_count,
    input logic [ 4:0] op_len,
    input logic [19:0] op_nh,
    input logic        op_cover_valid,
    input logic [ 4:0] op_cover_len,
    input logic [19:0] op_cover_nh,
    input logic [ 5:0] op_mask_idx,

    input logic        watch_family,
    input logic [15:0] watch_top16
);

  `include "jl_defs.vh"

  localparam AW = IDX_AW - 1;
  localparam V4_WORD_W = JL_IE_V4_DATA_W + JL_IE_V4_CHECK_W;
  localparam V6_WORD_W = JL_IE_V6_DATA_W + JL_IE_V6_CHECK_W;
  localparam RD_LAT = 3;

  logic        hold_req;
  logic        bf_valid;
  logic        short_valid;
  logic [ 4:0] short_len;
  logic [19:0] short_nh;
  logic [47:0] mask;
  logic        uncorrectable;
  logic        op_done;
  logic        err_valid;
  logic [63:0] err_rec;
  logic [ 1:0] err_drop_corr;
  logic [ 1:0] err_drop_uncorr;

  jl_idx #(
      .IDX_AW(IDX_AW)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .req_idx_rd_valid      (rd_valid),
      .req_idx_rd_family     (rd_family),
      .req_idx_rd_top16      (rd_top16),
      .idx_req_hold_req      (hold_req),
      .idx_bf_valid          (bf_valid),
      .idx_bf_short_valid    (short_valid),
      .idx_bf_short_len      (short_len),
      .idx_bf_short_nh       (short_nh),
      .idx_bf_mask           (mask),
      .idx_bf_uncorrectable  (uncorrectable),
      .upd_idx_op_req        (op_req),
      .upd_idx_op_code       (op_code),
      .upd_idx_op_family     (op_family),
      .upd_idx_op_top16      (op_top16),
      .upd_idx_op_count      (op_count),
      .upd_idx_op_len        (op_len),
      .upd_idx_op_nh         (op_nh),
      .upd_idx_op_cover_valid(op_cover_valid),
      .upd_idx_op_cover_len  (op_cover_len),
      .upd_idx_op_cover_nh   (op_cover_nh),
      .upd_idx_op_mask_idx   (op_mask_idx),
      .idx_upd_op_done       (op_done),
      .idx_err_valid         (err_valid),
      .idx_err_rec           (err_rec),
      .idx_err_drop_corr     (err_drop_corr),
      .idx_err_drop_uncorr   (err_drop_uncorr)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // Engine port contract: a request holds its fields until done, and the
  // walk stays inside the reduced table.
  logic        op_req_q;
  logic        op_done_q;
  logic [89:0] op_fields_q;
  wire  [89:0] op_fields = {
    op_code,
    op_family,
    op_top16,
    op_count,
    op_len,
    op_nh,
    op_cover_valid,
    op_cover_len,
    op_cover_nh,
    op_mask_idx
  };

  logic        watch_family_q;
  logic [15:0] watch_top16_q;

  always @(posedge clk) begin
    op_req_q       <= op_req && rst_n;
    op_done_q      <= op_done;
    op_fields_q    <= op_fields;
    watch_family_q <= watch_family;
    watch_top16_q  <= watch_top16;
  end

  always @(*) begin
    if (started_q && op_req_q && !op_done_q) assume (op_req && op_fields == op_fields_q);
    assume (op_count <= 17'(1 << IDX_AW));
    if (started_q) assume (watch_family == watch_family_q && watch_top16 == watch_top16_q);
  end

  // The watched entry. Its model is changed by the writes the engine
  // retires: a lane's queue head when the lane writes, and zero for init.
  wire [AW-1:0] watch_addr = watch_top16[AW:1];
  wire watch_odd = watch_top16[0];
  wire lane0_write = dut.u_lane0.lane_write;
  wire lane1_write = dut.u_lane1.lane_write;
  wire [AW-1:0] lane0_head_addr = dut.u_lane0.lane_queue_addr_q[dut.u_lane0.lane_queue_head_q];
  wire [AW-1:0] lane1_head_addr = dut.u_lane1.lane_queue_addr_q[dut.u_lane1.lane_queue_head_q];
  wire [V6_WORD_W-1:0] lane0_head_word = dut.u_lane0.lane_queue_word_q[dut.u_lane0.lane_queue_head_q];
  wire [V6_WORD_W-1:0] lane1_head_word = dut.u_lane1.lane_queue_word_q[dut.u_lane1.lane_queue_head_q];
  wire walk_family = dut.idx_walk_family_q;
  wire init_write = dut.idx_init_write;

  wire watch_lane_write = (watch_family == walk_family) &&
      (watch_odd ? lane1_write && lane1_head_addr == watch_addr : lane0_write && lane0_head_addr == watch_addr);
  wire [V6_WORD_W-1:0] watch_lane_word = watch_odd ? lane1_head_word : lane0_head_word;
  wire [V6_WORD_W-1:0] watch_new_word = watch_family ? watch_lane_word :
      {{(V6_WORD_W - V4_WORD_W) {1'b0}}, watch_lane_word[V4_WORD_W-1:0]};

  logic                 known_q;
  logic [V6_WORD_W-1:0] model_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= 1'b0;
    end else if (init_write && dut.idx_init_addr_q == watch_addr) begin
      known_q <= 1'b1;
      model_q <= '0;
    end else if (watch_lane_write) begin
      known_q <= 1'b1;
      model_q <= watch_new_word;
    end
  end

  // lookups of the watched entry, with the model as it was in the read cycle
  wire watch_read = rd_valid && rd_family == watch_family && rd_top16[AW:0] == watch_top16[AW:0];
  logic [RD_LAT-1:0] check_line_q;
  logic [V6_WORD_W-1:0] expect_q[0:RD_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_line_q <= '0;
    end else begin
      check_line_q <= {check_line_q[RD_LAT-2:0], watch_read && known_q};
    end
  end

  // The RAM wrapper performs the read a cycle after the request, so the
  // model is taken in that cycle.
  always @(posedge clk) begin
    expect_q[1] <= model_q;
    for (int s = 2; s < RD_LAT; s++) expect_q[s] <= expect_q[s-1];
  end

  // expected lookup result from the model word
  wire [V6_WORD_W-1:0] expect_word = expect_q[RD_LAT-1];
  logic [JL_IE_V4_DATA_W-1:0] expect_v4_data;
  logic expect_v4_corrected;
  logic expect_v4_uncorrectable;
  logic [7:0] expect_v4_syndrome;
  logic [JL_IE_V6_DATA_W-1:0] expect_v6_data;
  logic expect_v6_corrected;
  logic expect_v6_uncorrectable;
  logic [7:0] expect_v6_syndrome;

  jl_secded_dec #(
      .K (JL_IE_V4_DATA_W),
      .CW(JL_IE_V4_CHECK_W)
  ) u_expect_v4 (
      .data_in      (expect_word[0+:JL_IE_V4_DATA_W]),
      .check_in     (expect_word[JL_IE_V4_DATA_W+:JL_IE_V4_CHECK_W]),
      .data_out     (expect_v4_data),
      .corrected    (expect_v4_corrected),
      .uncorrectable(expect_v4_uncorrectable),
      .syndrome     (expect_v4_syndrome)
  );

  jl_secded_dec #(
      .K (JL_IE_V6_DATA_W),
      .CW(JL_IE_V6_CHECK_W)
  ) u_expect_v6 (
      .data_in      (expect_word[0+:JL_IE_V6_DATA_W]),
      .check_in     (expect_word[JL_IE_V6_DATA_W+:JL_IE_V6_CHECK_W]),
      .data_out     (expect_v6_data),
      .corrected    (expect_v6_corrected),
      .uncorrectable(expect_v6_uncorrectable),
      .syndrome     (expect_v6_syndrome)
  );

  wire [JL_IE_V6_DATA_W-1:0] expect_data = watch_family ? expect_v6_data :
      {{(JL_IE_V6_DATA_W - JL_IE_V4_DATA_W) {1'b0}}, expect_v4_data};
  wire expect_bad = watch_family ? expect_v6_uncorrectable : expect_v4_uncorrectable;

  // RAM cycles of the four index RAMs
  wire [3:0] ram_hit = {dut.idx_hit_v6_1, dut.idx_hit_v6_0, dut.idx_hit_v4_1, dut.idx_hit_v4_0};
  wire [3:0] ram_en = {dut.idx_v6_1_en, dut.idx_v6_0_en, dut.idx_v4_1_en, dut.idx_v4_0_en};
  wire [3:0] ram_we = {dut.idx_v6_1_we, dut.idx_v6_0_we, dut.idx_v4_1_we, dut.idx_v4_0_we};
  wire [AW-1:0] ram_addr[0:3];
  assign ram_addr[0] = dut.idx_v4_0_addr;
  assign ram_addr[1] = dut.idx_v4_1_addr;
  assign ram_addr[2] = dut.idx_v6_0_addr;
  assign ram_addr[3] = dut.idx_v6_1_addr;
  // the wrappers perform a request in the next cycle
  logic [3:0] ram_write_q;
  logic [AW-1:0] ram_addr_q[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_write_q <= '0;
    else ram_write_q <= ram_en & ram_we;
  end

  always @(posedge clk) begin
    for (int r = 0; r < 4; r++) ram_addr_q[r] <= ram_addr[r];
  end

  logic [3:0] ram_hit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_hit_q <= '0;
    else ram_hit_q <= ram_hit;
  end

  wire [3:0] lane_ram_write = {
    walk_family && lane1_write, walk_family && lane0_write, !walk_family && lane1_write, !walk_family && lane0_write
  };

  logic [3:0] ram_owned;

  always @(*) begin
    for (int r = 0; r < 4; r++) ram_owned[r] = ram_en[r] && !ram_we[r] && ram_addr[r] == rd_top16[AW:1];
  end

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      // the lookup result is the whole entry of the read cycle
      a_entry_valid : assert (!check_line_q[RD_LAT-1] || short_valid == (expect_data[JL_IE_VALID_BIT] && !expect_bad));
      a_entry_len : assert (!check_line_q[RD_LAT-1] || short_len == expect_data[JL_IE_LEN_LSB+:JL_SLEN_W]);
      a_entry_nh : assert (!check_line_q[RD_LAT-1] || short_nh == expect_data[JL_IE_NH_LSB+:JL_NH_W]);
      a_entry_mask : assert (!check_line_q[RD_LAT-1] ||
                             mask == (expect_bad ? 48'd0 : 48'(expect_data[JL_IE_MASK_LSB+:JL_NLONG])));
      a_entry_error : assert (!check_line_q[RD_LAT-1] || uncorrectable == expect_bad);

      // a lookup owns its RAM cycle, and every other write is one the walk
      // retires or init
      a_lookup_owns : assert ((~ram_hit | ram_owned) == 4'hF);
      a_walk_not_in_lookup : assert ((ram_hit_q & lane_ram_write) == 4'h0);
      a_write_retired : assert ((ram_write_q & ~lane_ram_write & {4{!init_write}}) == 4'h0);
      a_retired_written : assert ((lane_ram_write & ~ram_write_q) == 4'h0);
      a_retired_address0 : assert (!lane0_write || ram_addr_q[{walk_family, 1'b0}] == lane0_head_addr);
      a_retired_address1 : assert (!lane1_write || ram_addr_q[{walk_family, 1'b1}] == lane1_head_addr);
    end
  end

  // Induction helpers: the RAM word of the watched entry equals the model
  // once known, and the words read for the watched lookups move down the
  // pipe unchanged.
  logic [V6_WORD_W-1:0] ram_word;
  logic [V6_WORD_W-1:0] ram_rdata;

  always @(*) begin
    case ({watch_family, watch_odd})
      2'b00: begin
        ram_word  = V6_WORD_W'(dut.u_ram_v4_0.g_model.mem[watch_addr]);
        ram_rdata = V6_WORD_W'(dut.idx_v4_0_rdata);
      end
      2'b01: begin
        ram_word  = V6_WORD_W'(dut.u_ram_v4_1.g_model.mem[watch_addr]);
        ram_rdata = V6_WORD_W'(dut.idx_v4_1_rdata);
      end
      2'b10: begin
        ram_word  = dut.u_ram_v6_0.g_model.mem[watch_addr];
        ram_rdata = dut.idx_v6_0_rdata;
      end
      default: begin
        ram_word  = dut.u_ram_v6_1.g_model.mem[watch_addr];
        ram_rdata = dut.idx_v6_1_rdata;
      end
    endcase
  end

  always @(*) begin
    if (rst_n && started_q) begin
      h_init_state : assert (dut.idx_init_q == (dut.idx_state_q == 3'd1));
      h_lanes_in_walk : assert (!(dut.lane0_busy || dut.lane1_busy || dut.idx_start_q) || dut.idx_state_q == 3'd2);
      h_queue0 : assert (dut.u_lane0.lane_queue_count_q <= dut.u_lane0.lane_inflight_q && dut.u_lane0.lane_inflight_q <= 3'd4);
      h_queue1 : assert (dut.u_lane1.lane_queue_count_q <= dut.u_lane1.lane_inflight_q && dut.u_lane1.lane_inflight_q <= 3'd4);
      h_queue_ptr0 : assert (2'(dut.u_lane0.lane_queue_tail_q - dut.u_lane0.lane_queue_head_q) == dut.u_lane0.lane_queue_count_q[1:0]);
      h_queue_ptr1 : assert (2'(dut.u_lane1.lane_queue_tail_q - dut.u_lane1.lane_queue_head_q) == dut.u_lane1.lane_queue_count_q[1:0]);
      h_inflight0 : assert (dut.u_lane0.lane_inflight_q == dut.u_lane0.lane_queue_count_q + 3'(dut.u_lane0.lane_valid_p1) +
                            3'(dut.u_lane0.lane_valid_p2) + 3'(dut.u_lane0.lane_valid_p3));
      h_inflight1 : assert (dut.u_lane1.lane_inflight_q == dut.u_lane1.lane_queue_count_q + 3'(dut.u_lane1.lane_valid_p1) +
                            3'(dut.u_lane1.lane_valid_p2) + 3'(dut.u_lane1.lane_valid_p3));
      h_left : assert (dut.u_lane0.lane_rd_left_q <= 16'(1 << AW) && dut.u_lane1.lane_rd_left_q <= 16'(1 << AW));
      h_model : assert (!known_q || ram_word == model_q);
      h_read : assert (!check_line_q[1] || ram_rdata == expect_q[1]);
      h_raw : assert (!check_line_q[1] || dut.idx_lk_raw_2 == expect_q[1]);
      h_read_family : assert (!check_line_q[0] || (dut.idx_lk_family_1 == watch_family && dut.idx_lk_odd_1 == watch_odd));
      h_raw_family : assert (!check_line_q[1] || (dut.idx_lk_family_2 == watch_family && dut.idx_lk_odd_2 == watch_odd));
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_checked_write : cover (check_line_q[RD_LAT-1] && known_q && !expect_bad && expect_data[JL_IE_VALID_BIT]);
      c_lookup_beside_write : cover (watch_read && known_q && (lane0_write || lane1_write));
      c_hold : cover (hold_req && rd_valid);
    end
  end

endmodule

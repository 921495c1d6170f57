// The index of the top 16 address bits sits in four single-port RAMs by
// family and /16 parity, with SECDED on every read. A lookup always owns its
// RAM in the cycle it reads, and its corrected entry leaves JL_IDX_RD_LAT
// cycles later. The engine's walks run in two parity lanes that take every
// RAM cycle no lookup needs, and ask jl_req for a held intake cycle when a
// lane has waited JL_HOLD_WAIT cycles. Entries that read with an
// uncorrectable error are queued for the engine to rebuild.
module jl_idx #(
    parameter IDX_AW = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire        req_idx_rd_valid,
    input  wire        req_idx_rd_family,
    input  wire [15:0] req_idx_rd_top16,
    output wire        idx_req_hold_req,

    output wire        idx_bf_valid,
    output wire        idx_bf_short_valid,
    output wire [ 4:0] idx_bf_short_len,
    output wire [19:0] idx_bf_short_nh,
    output wire [47:0] idx_bf_mask,
    output wire        idx_bf_uncorrectable,

    input  wire        upd_idx_op_req,
    input  wire [ 2:0] upd_idx_op_code,
    input  wire        upd_idx_op_family,
    input  wire [15:0] upd_idx_op_top16,
    input  wire [16:0] upd_idx_op_count,
    input  wire [ 4:0] upd_idx_op_len,
    input  wire [19:0] upd_idx_op_nh,
    input  wire        upd_idx_op_cover_valid,
    input  wire [ 4:0] upd_idx_op_cover_len,
    input  wire [19:0] upd_idx_op_cover_nh,
    input  wire [ 5:0] upd_idx_op_mask_idx,
    input  wire [47:0] upd_idx_op_mask,
    output wire        idx_upd_op_done,
    output wire        idx_upd_op_bad,

    output wire        idx_upd_bad_valid,
    input  wire        upd_idx_bad_ready,
    output wire        idx_upd_bad_family,
    output wire [15:0] idx_upd_bad_top16,

    output wire        idx_err_valid,
    output wire [63:0] idx_err_rec,
    output wire [ 1:0] idx_err_drop_corr,
    output wire [ 1:0] idx_err_drop_uncorr
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = IDX_AW - 1;
  localparam DEPTH = 1 << AW;
  localparam V4_WORD_W = JL_IE_V4_DATA_W + JL_IE_V4_CHECK_W;
  localparam V6_WORD_W = JL_IE_V6_DATA_W + JL_IE_V6_CHECK_W;
  localparam DATA_W = JL_IE_V6_DATA_W;
  localparam WAIT_W = 5;
  localparam [WAIT_W-1:0] WAIT_LIMIT = JL_HOLD_WAIT;
  localparam [AW-1:0] LAST_ADDR = DEPTH - 1;

  // op states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_INIT = 3'd1;
  localparam [STATE_W-1:0] ST_WALK = 3'd2;
  localparam [STATE_W-1:0] ST_DONE = 3'd3;
  localparam [STATE_W-1:0] ST_GAP = 3'd4;

  // lookup address and the RAM each lookup reads next cycle
  // The RAM wrappers register every request, so a lookup from jl_req reads
  // its RAM a cycle later and the decode of the read word takes one stage.
  wire [AW-1:0] idx_rd_addr = req_idx_rd_top16[AW:1];
  wire idx_rd_odd = req_idx_rd_top16[0];
  wire idx_hit_v4_0 = req_idx_rd_valid && !req_idx_rd_family && !idx_rd_odd;
  wire idx_hit_v4_1 = req_idx_rd_valid && !req_idx_rd_family && idx_rd_odd;
  wire idx_hit_v6_0 = req_idx_rd_valid && req_idx_rd_family && !idx_rd_odd;
  wire idx_hit_v6_1 = req_idx_rd_valid && req_idx_rd_family && idx_rd_odd;

  // lookup in the RAM cycle
  reg idx_lk_valid_1;
  reg idx_lk_family_1;
  reg idx_lk_odd_1;
  reg [JL_TOP_W-1:0] idx_lk_top16_1;

  // the upper top16 bits only matter at full size
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_top16 = ^{req_idx_rd_top16, upd_idx_op_top16};
  /* verilator lint_on UNUSEDSIGNAL */

  // op control
  reg [STATE_W-1:0] idx_state_q;
  reg idx_start_q;
  reg idx_walk_family_q;
  reg [AW-1:0] idx_start_addr0_q;
  reg [AW-1:0] idx_start_addr1_q;
  reg [15:0] idx_start_entries0_q;
  reg [15:0] idx_start_entries1_q;
  reg [AW-1:0] idx_init_addr_q;
  reg [WAIT_W-1:0] idx_init_wait_q;
  reg idx_init_hold_q;
  reg idx_init_q;

  wire lane0_busy;
  wire lane1_busy;

  wire idx_op_mask = (upd_idx_op_code == JL_IOP_MASK_SET) || (upd_idx_op_code == JL_IOP_MASK_CLR);
  wire idx_op_repair = (upd_idx_op_code == JL_IOP_CHECK) || (upd_idx_op_code == JL_IOP_WRITE);
  wire idx_op_walk = (upd_idx_op_code == JL_IOP_SHORT_INS) ||
      (upd_idx_op_code == JL_IOP_SHORT_DEL) || (upd_idx_op_code == JL_IOP_SHORT_MOD) ||
      idx_op_mask || idx_op_repair;
  wire idx_init_write = idx_init_q && !idx_lk_valid_1;
  wire idx_init_last = (idx_init_addr_q == LAST_ADDR);
  wire idx_walk_idle = !idx_start_q && !lane0_busy && !lane1_busy;

  // split the walk range by parity
  wire [16:0] idx_count = (idx_op_mask || idx_op_repair) ? 17'd1 : upd_idx_op_count;
  wire idx_first_odd = upd_idx_op_top16[0];
  wire [15:0] idx_entries0 = idx_count[16:1] + {15'd0, idx_count[0] && !idx_first_odd};
  wire [15:0] idx_entries1 = idx_count[16:1] + {15'd0, idx_count[0] && idx_first_odd};
  wire [AW-1:0] idx_first0 = upd_idx_op_top16[AW:1] + {{(AW - 1) {1'b0}}, idx_first_odd};
  wire [AW-1:0] idx_first1 = upd_idx_op_top16[AW:1];

  // next walk family and init state, for the RAM port registers
  wire idx_op_begin = (idx_state_q == ST_IDLE) && upd_idx_op_req;
  wire idx_init_begin = idx_op_begin && (upd_idx_op_code == JL_IOP_INIT);
  wire idx_walk_begin = idx_op_begin && (upd_idx_op_code != JL_IOP_INIT) && idx_op_walk;
  wire idx_walk_family_d = idx_walk_begin ? upd_idx_op_family : idx_walk_family_q;
  wire idx_init_d = idx_init_begin || ((idx_state_q == ST_INIT) && !(idx_init_write && idx_init_last));
  wire idx_init_write_d = idx_init_d && !req_idx_rd_valid;
  reg [AW-1:0] idx_init_addr_d;

  always @(*) begin
    idx_init_addr_d = idx_init_addr_q;
    if (idx_init_begin) begin
      idx_init_addr_d = {AW{1'b0}};
    end else if (idx_init_write) begin
      idx_init_addr_d = idx_init_addr_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_state_q          <= ST_IDLE;
      idx_start_q          <= 1'b0;
      idx_walk_family_q    <= 1'b0;
      idx_start_addr0_q    <= {AW{1'b0}};
      idx_start_addr1_q    <= {AW{1'b0}};
      idx_start_entries0_q <= 16'd0;
      idx_start_entries1_q <= 16'd0;
      idx_init_addr_q      <= {AW{1'b0}};
      idx_init_wait_q      <= {WAIT_W{1'b0}};
      idx_init_hold_q      <= 1'b0;
    end else begin
      idx_start_q       <= 1'b0;
      idx_walk_family_q <= idx_walk_family_d;
      idx_init_addr_q   <= idx_init_addr_d;
      case (idx_state_q)
        ST_IDLE: begin
          if (upd_idx_op_req) begin
            if (upd_idx_op_code == JL_IOP_INIT) begin
              idx_state_q <= ST_INIT;
            end else if (idx_op_walk) begin
              idx_state_q          <= ST_WALK;
              idx_start_q          <= 1'b1;
              idx_start_addr0_q    <= idx_first0;
              idx_start_addr1_q    <= idx_first1;
              idx_start_entries0_q <= idx_entries0;
              idx_start_entries1_q <= idx_entries1;
            end else begin
              idx_state_q <= ST_DONE;
            end
          end
        end
        ST_INIT: begin
          if (idx_init_write && idx_init_last) begin
            idx_state_q <= ST_DONE;
          end
        end
        ST_WALK: begin
          if (idx_walk_idle) begin
            idx_state_q <= ST_DONE;
          end
        end
        ST_DONE: begin
          idx_state_q <= ST_GAP;
        end
        // the request may still be high in the cycle after done, so it is ignored here
        ST_GAP: begin
          idx_state_q <= ST_IDLE;
        end
        default: begin
          idx_state_q <= ST_IDLE;
        end
      endcase

      // lookups should not run during init, but if they do we ask for room
      if ((idx_state_q == ST_INIT) && idx_lk_valid_1) begin
        if (idx_init_wait_q != WAIT_LIMIT) begin
          idx_init_wait_q <= idx_init_wait_q + 1'b1;
        end
        idx_init_hold_q <= (idx_init_wait_q >= WAIT_LIMIT - 1'b1);
      end else begin
        idx_init_wait_q <= {WAIT_W{1'b0}};
        idx_init_hold_q <= 1'b0;
      end
    end
  end

  assign idx_upd_op_done = (idx_state_q == ST_DONE);

  // RAM words seen by the lanes and the lookups
  wire [V4_WORD_W-1:0] idx_v4_0_rdata;
  wire [V4_WORD_W-1:0] idx_v4_1_rdata;
  wire [V6_WORD_W-1:0] idx_v6_0_rdata;
  wire [V6_WORD_W-1:0] idx_v6_1_rdata;

  // walk lanes
  wire lane0_free = !(idx_lk_valid_1 && (idx_lk_family_1 == idx_walk_family_q) && !idx_lk_odd_1);
  wire lane1_free = !(idx_lk_valid_1 && (idx_lk_family_1 == idx_walk_family_q) && idx_lk_odd_1);
  wire lane0_want_d;
  wire lane0_we_d;
  wire [AW-1:0] lane0_addr_d;
  wire [V6_WORD_W-1:0] lane0_wdata;
  wire lane1_want_d;
  wire lane1_we_d;
  wire [AW-1:0] lane1_addr_d;
  wire [V6_WORD_W-1:0] lane1_wdata;
  wire [V6_WORD_W-1:0] lane0_rdata = idx_walk_family_q ? idx_v6_0_rdata :
      {{(V6_WORD_W - V4_WORD_W) {1'b0}}, idx_v4_0_rdata};
  wire [V6_WORD_W-1:0] lane1_rdata = idx_walk_family_q ? idx_v6_1_rdata :
      {{(V6_WORD_W - V4_WORD_W) {1'b0}}, idx_v4_1_rdata};
  wire lane0_hold;
  wire lane1_hold;
  wire lane0_err_valid;
  wire lane0_err_uncorrectable;
  wire [7:0] lane0_err_syndrome;
  wire [15:0] lane0_err_top16;
  wire lane1_err_valid;
  wire lane1_err_uncorrectable;
  wire [7:0] lane1_err_syndrome;
  wire [15:0] lane1_err_top16;

  jl_idx_lane #(
      .AW    (AW),
      .PARITY(0)
  ) u_lane0 (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (idx_start_q),
      .start_addr       (idx_start_addr0_q),
      .start_entries    (idx_start_entries0_q),
      .op_code          (upd_idx_op_code),
      .op_family        (idx_walk_family_q),
      .op_len           (upd_idx_op_len),
      .op_nh            (upd_idx_op_nh),
      .op_cover_valid   (upd_idx_op_cover_valid),
      .op_cover_len     (upd_idx_op_cover_len),
      .op_cover_nh      (upd_idx_op_cover_nh),
      .op_mask_idx      (upd_idx_op_mask_idx),
      .op_mask          (upd_idx_op_mask),
      .ram_free         (lane0_free),
      .ram_want_d       (lane0_want_d),
      .ram_we_d         (lane0_we_d),
      .ram_addr_d       (lane0_addr_d),
      .ram_wdata        (lane0_wdata),
      .ram_rdata        (lane0_rdata),
      .busy             (lane0_busy),
      .hold_req         (lane0_hold),
      .err_valid        (lane0_err_valid),
      .err_uncorrectable(lane0_err_uncorrectable),
      .err_syndrome     (lane0_err_syndrome),
      .err_top16        (lane0_err_top16)
  );

  jl_idx_lane #(
      .AW    (AW),
      .PARITY(1)
  ) u_lane1 (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (idx_start_q),
      .start_addr       (idx_start_addr1_q),
      .start_entries    (idx_start_entries1_q),
      .op_code          (upd_idx_op_code),
      .op_family        (idx_walk_family_q),
      .op_len           (upd_idx_op_len),
      .op_nh            (upd_idx_op_nh),
      .op_cover_valid   (upd_idx_op_cover_valid),
      .op_cover_len     (upd_idx_op_cover_len),
      .op_cover_nh      (upd_idx_op_cover_nh),
      .op_mask_idx      (upd_idx_op_mask_idx),
      .op_mask          (upd_idx_op_mask),
      .ram_free         (lane1_free),
      .ram_want_d       (lane1_want_d),
      .ram_we_d         (lane1_we_d),
      .ram_addr_d       (lane1_addr_d),
      .ram_wdata        (lane1_wdata),
      .ram_rdata        (lane1_rdata),
      .busy             (lane1_busy),
      .hold_req         (lane1_hold),
      .err_valid        (lane1_err_valid),
      .err_uncorrectable(lane1_err_uncorrectable),
      .err_syndrome     (lane1_err_syndrome),
      .err_top16        (lane1_err_top16)
  );

  assign idx_req_hold_req = lane0_hold || lane1_hold || idx_init_hold_q;

  // RAM requests for the next cycle, the lookup first, then init or the
  // lane of that parity. The wrappers register them, one copy per macro row,
  // so no logic sits between a flop and the enable and address pins. Write
  // data is given in the cycle of the write.
  wire idx_walk_v4_0_en_d = !idx_walk_family_d && lane0_want_d;
  wire idx_walk_v4_1_en_d = !idx_walk_family_d && lane1_want_d;
  wire idx_walk_v6_0_en_d = idx_walk_family_d && lane0_want_d;
  wire idx_walk_v6_1_en_d = idx_walk_family_d && lane1_want_d;
  wire idx_walk_v4_0_we_d = !idx_walk_family_d && lane0_we_d;
  wire idx_walk_v4_1_we_d = !idx_walk_family_d && lane1_we_d;
  wire idx_walk_v6_0_we_d = idx_walk_family_d && lane0_we_d;
  wire idx_walk_v6_1_we_d = idx_walk_family_d && lane1_we_d;
  wire [AW-1:0] idx_port0_addr_d = idx_init_d ? idx_init_addr_d : lane0_addr_d;
  wire [AW-1:0] idx_port1_addr_d = idx_init_d ? idx_init_addr_d : lane1_addr_d;

  wire idx_v4_0_en = idx_hit_v4_0 || idx_walk_v4_0_en_d || idx_init_write_d;
  wire idx_v4_1_en = idx_hit_v4_1 || idx_walk_v4_1_en_d || idx_init_write_d;
  wire idx_v6_0_en = idx_hit_v6_0 || idx_walk_v6_0_en_d || idx_init_write_d;
  wire idx_v6_1_en = idx_hit_v6_1 || idx_walk_v6_1_en_d || idx_init_write_d;
  wire idx_v4_0_we = idx_init_write_d || (idx_walk_v4_0_we_d && !idx_hit_v4_0);
  wire idx_v4_1_we = idx_init_write_d || (idx_walk_v4_1_we_d && !idx_hit_v4_1);
  wire idx_v6_0_we = idx_init_write_d || (idx_walk_v6_0_we_d && !idx_hit_v6_0);
  wire idx_v6_1_we = idx_init_write_d || (idx_walk_v6_1_we_d && !idx_hit_v6_1);
  wire [AW-1:0] idx_v4_0_addr = idx_hit_v4_0 ? idx_rd_addr : idx_port0_addr_d;
  wire [AW-1:0] idx_v4_1_addr = idx_hit_v4_1 ? idx_rd_addr : idx_port1_addr_d;
  wire [AW-1:0] idx_v6_0_addr = idx_hit_v6_0 ? idx_rd_addr : idx_port0_addr_d;
  wire [AW-1:0] idx_v6_1_addr = idx_hit_v6_1 ? idx_rd_addr : idx_port1_addr_d;
  wire [V6_WORD_W-1:0] idx_lane0_port_wdata = idx_init_q ? {V6_WORD_W{1'b0}} : lane0_wdata;
  wire [V6_WORD_W-1:0] idx_lane1_port_wdata = idx_init_q ? {V6_WORD_W{1'b0}} : lane1_wdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_init_q     <= 1'b0;
      idx_lk_valid_1 <= 1'b0;
    end else begin
      idx_init_q     <= idx_init_d;
      idx_lk_valid_1 <= req_idx_rd_valid;
    end
  end

  jl_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (V4_WORD_W),
      .AW    (AW),
      .IN_REG(1)
  ) u_ram_v4_0 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (idx_v4_0_en),
      .we   (idx_v4_0_we),
      .addr (idx_v4_0_addr),
      .wdata(idx_lane0_port_wdata[V4_WORD_W-1:0]),
      .rdata(idx_v4_0_rdata)
  );

  jl_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (V4_WORD_W),
      .AW    (AW),
      .IN_REG(1)
  ) u_ram_v4_1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (idx_v4_1_en),
      .we   (idx_v4_1_we),
      .addr (idx_v4_1_addr),
      .wdata(idx_lane1_port_wdata[V4_WORD_W-1:0]),
      .rdata(idx_v4_1_rdata)
  );

  jl_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (V6_WORD_W),
      .AW    (AW),
      .IN_REG(1)
  ) u_ram_v6_0 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (idx_v6_0_en),
      .we   (idx_v6_0_we),
      .addr (idx_v6_0_addr),
      .wdata(idx_lane0_port_wdata),
      .rdata(idx_v6_0_rdata)
  );

  jl_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (V6_WORD_W),
      .AW    (AW),
      .IN_REG(1)
  ) u_ram_v6_1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (idx_v6_1_en),
      .we   (idx_v6_1_we),
      .addr (idx_v6_1_addr),
      .wdata(idx_lane1_port_wdata),
      .rdata(idx_v6_1_rdata)
  );

  // lookup pipeline valids
  reg idx_lk_valid_2;
  reg idx_lk_valid_3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_lk_valid_2 <= 1'b0;
      idx_lk_valid_3 <= 1'b0;
    end else begin
      idx_lk_valid_2 <= idx_lk_valid_1;
      idx_lk_valid_3 <= idx_lk_valid_2;
    end
  end

  // lookup fields beside the RAM read
  reg                idx_lk_family_2;
  reg                idx_lk_odd_2;
  reg [JL_TOP_W-1:0] idx_lk_top16_2;

  always @(posedge clk) begin
    idx_lk_family_1 <= req_idx_rd_family;
    idx_lk_odd_1    <= idx_rd_odd;
    idx_lk_top16_1  <= req_idx_rd_top16;
    idx_lk_family_2 <= idx_lk_family_1;
    idx_lk_odd_2    <= idx_lk_odd_1;
    idx_lk_top16_2  <= idx_lk_top16_1;
  end

  wire [V4_WORD_W-1:0] idx_lk_v4_word = idx_lk_odd_2 ? idx_v4_1_rdata : idx_v4_0_rdata;
  wire [V6_WORD_W-1:0] idx_lk_v6_word = idx_lk_odd_2 ? idx_v6_1_rdata : idx_v6_0_rdata;
  wire [V6_WORD_W-1:0] idx_lk_raw_2 = idx_lk_family_2 ? idx_lk_v6_word :
      {{(V6_WORD_W - V4_WORD_W) {1'b0}}, idx_lk_v4_word};

  // lookup decode
  wire [JL_IE_V4_DATA_W-1:0] idx_lk_v4_data;
  wire idx_lk_v4_corrected;
  wire idx_lk_v4_uncorrectable;
  wire [7:0] idx_lk_v4_syndrome;
  wire [JL_IE_V6_DATA_W-1:0] idx_lk_v6_data;
  wire idx_lk_v6_corrected;
  wire idx_lk_v6_uncorrectable;
  wire [7:0] idx_lk_v6_syndrome;

  jl_secded_dec #(
      .K (JL_IE_V4_DATA_W),
      .CW(JL_IE_V4_CHECK_W)
  ) u_dec_v4 (
      .data_in      (idx_lk_raw_2[0+:JL_IE_V4_DATA_W]),
      .check_in     (idx_lk_raw_2[JL_IE_V4_DATA_W+:JL_IE_V4_CHECK_W]),
      .data_out     (idx_lk_v4_data),
      .corrected    (idx_lk_v4_corrected),
      .uncorrectable(idx_lk_v4_uncorrectable),
      .syndrome     (idx_lk_v4_syndrome)
  );

  jl_secded_dec #(
      .K (JL_IE_V6_DATA_W),
      .CW(JL_IE_V6_CHECK_W)
  ) u_dec_v6 (
      .data_in      (idx_lk_raw_2[0+:JL_IE_V6_DATA_W]),
      .check_in     (idx_lk_raw_2[JL_IE_V6_DATA_W+:JL_IE_V6_CHECK_W]),
      .data_out     (idx_lk_v6_data),
      .corrected    (idx_lk_v6_corrected),
      .uncorrectable(idx_lk_v6_uncorrectable),
      .syndrome     (idx_lk_v6_syndrome)
  );

  wire [DATA_W-1:0] idx_lk_data = idx_lk_family_2 ? idx_lk_v6_data :
      {{(DATA_W - JL_IE_V4_DATA_W) {1'b0}}, idx_lk_v4_data};
  wire idx_lk_corrected = idx_lk_family_2 ? idx_lk_v6_corrected : idx_lk_v4_corrected;
  wire idx_lk_uncorrectable = idx_lk_family_2 ? idx_lk_v6_uncorrectable : idx_lk_v4_uncorrectable;
  wire [7:0] idx_lk_syndrome = idx_lk_family_2 ? idx_lk_v6_syndrome : idx_lk_v4_syndrome;

  // lookup result, fields cleared when the entry is lost
  reg idx_short_valid_3;
  reg [JL_SLEN_W-1:0] idx_short_len_3;
  reg [JL_NH_W-1:0] idx_short_nh_3;
  reg [JL_NLONG-1:0] idx_mask_3;
  reg idx_uncorrectable_3;

  always @(posedge clk) begin
    idx_short_valid_3 <= idx_lk_data[JL_IE_VALID_BIT] && !idx_lk_uncorrectable;
    idx_short_len_3 <= idx_lk_data[JL_IE_LEN_LSB+:JL_SLEN_W];
    idx_short_nh_3 <= idx_lk_data[JL_IE_NH_LSB+:JL_NH_W];
    idx_mask_3 <= idx_lk_uncorrectable ? {JL_NLONG{1'b0}} : idx_lk_data[JL_IE_MASK_LSB+:JL_NLONG];
    idx_uncorrectable_3 <= idx_lk_uncorrectable;
  end

  assign idx_bf_valid         = idx_lk_valid_3;
  assign idx_bf_short_valid   = idx_short_valid_3;
  assign idx_bf_short_len     = idx_short_len_3;
  assign idx_bf_short_nh      = idx_short_nh_3;
  assign idx_bf_mask          = idx_mask_3;
  assign idx_bf_uncorrectable = idx_uncorrectable_3;

  // lookup errors, registered before the merge
  reg                idx_lk_err_3;
  reg                idx_lk_err_family_3;
  reg                idx_lk_err_uncorrectable_3;
  reg [         7:0] idx_lk_err_syndrome_3;
  reg [JL_TOP_W-1:0] idx_lk_err_top16_3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_lk_err_3 <= 1'b0;
    end else begin
      idx_lk_err_3 <= idx_lk_valid_2 && (idx_lk_corrected || idx_lk_uncorrectable);
    end
  end

  always @(posedge clk) begin
    idx_lk_err_family_3        <= idx_lk_family_2;
    idx_lk_err_uncorrectable_3 <= idx_lk_uncorrectable;
    idx_lk_err_syndrome_3      <= idx_lk_syndrome;
    idx_lk_err_top16_3         <= idx_lk_top16_2;
  end

  // The engine's CHECK and WRITE read an entry already known bad, so their
  // reads are neither logged nor reported again.
  wire idx_lane0_err = lane0_err_valid && !idx_op_repair;
  wire idx_lane1_err = lane1_err_valid && !idx_op_repair;

  // error records, lookup first, then lane 0, then lane 1
  wire idx_err_any = idx_lk_err_3 || idx_lane0_err || idx_lane1_err;

  // errors left out of the record, by kind
  wire idx_lane0_unlogged = idx_lane0_err && idx_lk_err_3;
  wire idx_lane1_unlogged = idx_lane1_err && (idx_lk_err_3 || idx_lane0_err);
  wire [1:0] idx_drop_corr = {1'b0, idx_lane0_unlogged && !lane0_err_uncorrectable} +
      {1'b0, idx_lane1_unlogged && !lane1_err_uncorrectable};
  wire [1:0] idx_drop_uncorr = {1'b0, idx_lane0_unlogged && lane0_err_uncorrectable} +
      {1'b0, idx_lane1_unlogged && lane1_err_uncorrectable};

  reg idx_err_uncorrectable;
  reg idx_err_agent_engine;
  reg idx_err_family;
  reg [7:0] idx_err_syndrome;
  reg [15:0] idx_err_top16;

  always @(*) begin
    idx_err_family = idx_walk_family_q;
    idx_err_agent_engine = 1'b1;
    if (idx_lk_err_3) begin
      idx_err_uncorrectable = idx_lk_err_uncorrectable_3;
      idx_err_agent_engine  = 1'b0;
      idx_err_family        = idx_lk_err_family_3;
      idx_err_syndrome      = idx_lk_err_syndrome_3;
      idx_err_top16         = idx_lk_err_top16_3;
    end else if (idx_lane0_err) begin
      idx_err_uncorrectable = lane0_err_uncorrectable;
      idx_err_syndrome      = lane0_err_syndrome;
      idx_err_top16         = lane0_err_top16;
    end else begin
      idx_err_uncorrectable = lane1_err_uncorrectable;
      idx_err_syndrome      = lane1_err_syndrome;
      idx_err_top16         = lane1_err_top16;
    end
  end

  reg        idx_err_valid_q;
  reg [ 1:0] idx_err_drop_corr_q;
  reg [ 1:0] idx_err_drop_uncorr_q;
  reg [63:0] idx_err_rec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_err_valid_q       <= 1'b0;
      idx_err_drop_corr_q   <= 2'd0;
      idx_err_drop_uncorr_q <= 2'd0;
    end else begin
      idx_err_valid_q       <= idx_err_any;
      idx_err_drop_corr_q   <= idx_drop_corr;
      idx_err_drop_uncorr_q <= idx_drop_uncorr;
    end
  end

  always @(posedge clk) begin
    idx_err_rec_q <= 64'd0;
    idx_err_rec_q[32+:JL_TOP_W] <= idx_err_top16;
    idx_err_rec_q[JL_ER_SYN_LSB+:8] <= idx_err_syndrome;
    idx_err_rec_q[JL_ER_RAM_LSB+:4] <= idx_err_family ? JL_RAM_IDX_V6 : JL_RAM_IDX_V4;
    idx_err_rec_q[JL_ER_KIND_LSB+:4] <= idx_err_uncorrectable ? JL_EK_UNCORRECTABLE :
        JL_EK_CORRECTED;
    idx_err_rec_q[JL_ER_AGENT_LSB+:4] <= idx_err_agent_engine ? JL_AGENT_ENGINE : JL_AGENT_LOOKUP;
  end

  assign idx_err_valid = idx_err_valid_q;
  assign idx_err_rec = idx_err_rec_q;
  assign idx_err_drop_corr = idx_err_drop_corr_q;
  assign idx_err_drop_uncorr = idx_err_drop_uncorr_q;

  // result of CHECK, held from the lane's read until done
  reg idx_check_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_check_bad_q <= 1'b0;
    end else if (idx_op_begin) begin
      idx_check_bad_q <= 1'b0;
    end else if ((idx_state_q == ST_WALK) && (upd_idx_op_code == JL_IOP_CHECK) &&
                 ((lane0_err_valid && lane0_err_uncorrectable) ||
                  (lane1_err_valid && lane1_err_uncorrectable))) begin
      idx_check_bad_q <= 1'b1;
    end
  end

  assign idx_upd_op_bad = idx_check_bad_q;

  // reports for repair
  jl_idx_bad u_bad (
      .clk(clk),
      .rst_n(rst_n),
      .flush(idx_init_begin),
      .in_valid({
        idx_lane1_err && lane1_err_uncorrectable,
        idx_lane0_err && lane0_err_uncorrectable,
        idx_lk_err_3 && idx_lk_err_uncorrectable_3
      }),
      .in_family({idx_walk_family_q, idx_walk_family_q, idx_lk_err_family_3}),
      .in_top16({lane1_err_top16, lane0_err_top16, idx_lk_err_top16_3}),
      .out_valid(idx_upd_bad_valid),
      .out_ready(upd_idx_bad_ready),
      .out_family(idx_upd_bad_family),
      .out_top16(idx_upd_bad_top16)
  );

endmodule

// Formal harness for the jl_upd sequencer (fence and status order)
module jl_upd_formal #(
    parameter BF_WORD_AW   = 4,
    parameter HT_BUCKET_AW = 1
) (
    input logic clk,
    input logic rst_n,

    input logic         cmd_valid,
    input logic [127:0] cmd_data,
    input logic         sts_ready,

    input logic         upd_enable,
    input logic         init_start,
    input logic         init_skip_cnt,
    input logic [  5:0] kick_limit,
    input logic [127:0] pending_in,

    input logic                  idx_done,
    input logic                  bf_init_done,
    input logic                  bf_wr_done,
    input logic                  perr_valid,
    input logic [           4:0] perr_bank,
    input logic [BF_WORD_AW-1:0] perr_word,
    input logic                  prb_init_done,
    input logic                  prb_done,
    input logic [         351:0] prb_rdata,
    input logic [           3:0] prb_rerr,

    input logic [6:0] watch_slot,
    input logic       pick_lookup,
    input logic       lookup_done,
    input logic       pick_cmd
);

  `include "jl_defs.vh"

  localparam [4:0] ST_IDLE = 5'd0;

  logic                    cmd_ready;
  logic                    sts_valid;
  logic [            31:0] sts_data;
  logic [           127:0] rob_pending;
  logic                    idx_req;
  logic [             2:0] idx_code;
  logic                    bf_init_req;
  logic                    bf_wr_req;
  logic                    prb_init_req;
  logic                    prb_req;
  logic                    prb_write;
  logic                    init_busy;
  logic                    init_done;
  logic                    busy;

  // The counter memory sits behind jl_upd_mem, which the proof cuts, so its
  // AXI pins are left open.
  jl_upd #(
      .BF_WORD_AW  (BF_WORD_AW),
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_cmd_tvalid          (cmd_valid),
      .s_cmd_tready          (cmd_ready),
      .s_cmd_tdata           (cmd_data),
      .m_sts_tvalid          (sts_valid),
      .m_sts_tready          (sts_ready),
      .m_sts_tdata           (sts_data),
      .m_axi_awvalid         (),
      .m_axi_awready         (1'b0),
      .m_axi_awid            (),
      .m_axi_awaddr          (),
      .m_axi_awlen           (),
      .m_axi_awsize          (),
      .m_axi_awburst         (),
      .m_axi_wvalid          (),
      .m_axi_wready          (1'b0),
      .m_axi_wdata           (),
      .m_axi_wstrb           (),
      .m_axi_wlast           (),
      .m_axi_bvalid          (1'b0),
      .m_axi_bready          (),
      .m_axi_bid             (4'd0),
      .m_axi_bresp           (2'd0),
      .m_axi_arvalid         (),
      .m_axi_arready         (1'b0),
      .m_axi_arid            (),
      .m_axi_araddr          (),
      .m_axi_arlen           (),
      .m_axi_arsize          (),
      .m_axi_arburst         (),
      .m_axi_rvalid          (1'b0),
      .m_axi_rready          (),
      .m_axi_rid             (4'd0),
      .m_axi_rdata           (256'd0),
      .m_axi_rresp           (2'd0),
      .m_axi_rlast           (1'b0),
      .csr_upd_enable        (upd_enable),
      .csr_init_start        (init_start),
      .csr_init_skip_cnt     (init_skip_cnt),
      .csr_kick_limit        (kick_limit),
      .csr_fcnt_base         (32'd0),
      .csr_lcnt_base         (32'h0001_0000),
      .csr_seed              ('0),
      .upd_csr_init_busy     (init_busy),
      .upd_csr_init_done     (init_done),
      .upd_csr_busy          (busy),
      .upd_csr_cnt_stale     (),
      .rob_upd_pending       (rob_pending),
      .upd_idx_op_req        (idx_req),
      .upd_idx_op_code       (idx_code),
      .upd_idx_op_family     (),
      .upd_idx_op_top16      (),
      .upd_idx_op_count      (),
      .upd_idx_op_len        (),
      .upd_idx_op_nh         (),
      .upd_idx_op_cover_valid(),
      .upd_idx_op_cover_len  (),
      .upd_idx_op_cover_nh   (),
      .upd_idx_op_mask_idx   (),
      .idx_upd_op_done       (idx_done),
      .upd_bf_init_req       (bf_init_req),
      .bf_upd_init_done      (bf_init_done),
      .upd_bf_wr_req         (bf_wr_req),
      .upd_bf_wr_bank        (),
      .upd_bf_wr_word        (),
      .upd_bf_wr_data        (),
      .bf_upd_wr_done        (bf_wr_done),
      .bf_upd_perr_valid     (perr_valid),
      .upd_bf_perr_ready     (),
      .bf_upd_perr_bank      (perr_bank),
      .bf_upd_perr_word      (perr_word),
      .upd_prb_init_req      (prb_init_req),
      .prb_upd_init_done     (prb_init_done),
      .upd_prb_req           (prb_req),
      .upd_prb_write         (prb_write),
      .upd_prb_bank          (),
      .upd_prb_bucket        (),
      .upd_prb_way           (),
      .upd_prb_wdata         (),
      .prb_upd_done          (prb_done),
      .prb_upd_rdata         (prb_rdata),
      .prb_upd_rerr          (prb_rerr),
      .upd_err_valid         (),
      .upd_err_rec           (),
      .upd_stat_cmd          (),
      .upd_stat_opcode       (),
      .upd_stat_code         (),
      .upd_stat_moves        (),
      .upd_stat_sat          ()
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // Engine ports: done is a single pulse for a raised request. jl_idx
  // ignores the cycle after its done, so it never answers twice in a row.
  logic idx_done_q;
  logic bf_wr_done_q;
  logic prb_done_q;
  logic bf_init_done_q;
  logic prb_init_done_q;

  always @(posedge clk) begin
    idx_done_q      <= idx_done;
    bf_wr_done_q    <= bf_wr_done;
    prb_done_q      <= prb_done;
    bf_init_done_q  <= bf_init_done;
    prb_init_done_q <= prb_init_done;
  end

  always @(*) begin
    if (idx_done) assume (idx_req && !(started_q && idx_done_q));
    if (bf_wr_done) assume (bf_wr_req && !(started_q && bf_wr_done_q));
    if (prb_done) assume (prb_req && !(started_q && prb_done_q));
    if (bf_init_done) assume (bf_init_req && !(started_q && bf_init_done_q));
    if (prb_init_done) assume (prb_init_req && !(started_q && prb_init_done_q));
  end

  // The relocation unit, cut from this proof, writes buckets only between
  // the start of its execution and its end, and ends only an execution it
  // was given, as jl_upd_reloc.sby proves.
  logic reloc_exec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reloc_exec_q <= 1'b0;
    else if (dut.upd_reloc_exec_q) reloc_exec_q <= 1'b1;
    else if (dut.upd_reloc_exec_done) reloc_exec_q <= 1'b0;
  end

  always @(*) begin
    if (dut.upd_reloc_prb_req && dut.upd_reloc_prb_write) assume (reloc_exec_q);
    if (dut.upd_reloc_exec_done) assume (reloc_exec_q);
  end

  // One lookup, chosen by pick_lookup, is accepted by jl_req in slot
  // watch_slot, which happens only after initialisation. Its pending bit rises two cycles later and falls when its
  // result is written (lookup_done). Every other bit is free.
  localparam [1:0] LK_NONE = 2'd0;
  localparam [1:0] LK_FRESH = 2'd1;
  localparam [1:0] LK_PENDING = 2'd2;
  localparam [1:0] LK_DONE = 2'd3;

  logic [1:0] lookup_q;
  logic [6:0] watch_slot_q;

  always @(posedge clk) watch_slot_q <= watch_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= LK_NONE;
    end else begin
      case (lookup_q)
        LK_NONE: begin
          if (pick_lookup) lookup_q <= LK_FRESH;
        end
        LK_FRESH: begin
          lookup_q <= LK_PENDING;
        end
        LK_PENDING: begin
          if (lookup_done) lookup_q <= LK_DONE;
        end
        default: lookup_q <= LK_DONE;
      endcase
    end
  end

  wire lookup_live = (lookup_q == LK_FRESH) || (lookup_q == LK_PENDING && !lookup_done);

  always @(*) begin
    if (started_q) assume (watch_slot == watch_slot_q);
    // lookup intake is closed until initialisation has ended
    if (lookup_q == LK_NONE && pick_lookup) assume (init_done && !init_busy);
    rob_pending = pending_in;
    if (lookup_q == LK_NONE && pick_lookup || lookup_q == LK_FRESH) rob_pending[watch_slot] = 1'b0;
    if (lookup_q == LK_PENDING) rob_pending[watch_slot] = !lookup_done;
  end

  // On-chip writes. The chosen lookup is owed by the current command once
  // a write of it completes at or after the lookup's acceptance, and by the
  // previous command once the engine has gone back to idle since then.
  // an index CHECK operation only reads
  wire idx_write = idx_req && idx_code != JL_IOP_CHECK;
  wire write_done = (prb_done && prb_write) || bf_wr_done || (idx_done && idx_write) || bf_init_done || prb_init_done;
  logic prb_write_q;
  logic bf_wr_req_q;
  logic idx_req_q;
  logic bf_init_req_q;
  logic prb_init_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_write_q    <= 1'b0;
      bf_wr_req_q    <= 1'b0;
      idx_req_q      <= 1'b0;
      bf_init_req_q  <= 1'b0;
      prb_init_req_q <= 1'b0;
    end else begin
      prb_write_q    <= prb_req && prb_write;
      bf_wr_req_q    <= bf_wr_req;
      idx_req_q      <= idx_write;
      bf_init_req_q  <= bf_init_req;
      prb_init_req_q <= prb_init_req;
    end
  end

  wire write_start = (prb_req && prb_write && !prb_write_q) || (bf_wr_req && !bf_wr_req_q) ||
      (idx_write && !idx_req_q) || (bf_init_req && !bf_init_req_q) || (prb_init_req && !prb_init_req_q);
  wire engine_idle = (dut.upd_state_q == ST_IDLE);

  logic current_q;
  logic owed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= 1'b0;
      owed_q    <= 1'b0;
    end else if (!lookup_live) begin
      current_q <= 1'b0;
      owed_q    <= 1'b0;
    end else begin
      if (write_done) current_q <= 1'b1;
      if (engine_idle) begin
        owed_q    <= owed_q || current_q;
        current_q <= 1'b0;
      end
    end
  end

  // Commands and statuses. One command, chosen by pick_cmd, is followed
  // from acceptance: the status that answers it must carry its tag and
  // opcode, and come once every command ahead of it is answered.
  wire       cmd_fire = cmd_valid && cmd_ready;
  wire       sts_fire = sts_valid && sts_ready;
  logic [3:0] open_q;
  logic       track_q;
  logic [3:0] ahead_q;
  logic [15:0] track_tag_q;
  logic [3:0] track_op_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= '0;
      track_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      open_q <= open_q + 4'(cmd_fire) - 4'(sts_fire);
      if (cmd_fire && pick_cmd && !track_q) begin
        track_q     <= 1'b1;
        ahead_q     <= open_q - 4'(sts_fire);
        track_tag_q <= cmd_data[JL_CMD_TAG_LSB+:16];
        track_op_q  <= cmd_data[JL_CMD_OP_LSB+:JL_CMD_OP_W];
      end else if (track_q && sts_fire) begin
        if (ahead_q == 4'd0) track_q <= 1'b0;
        else ahead_q <= ahead_q - 4'd1;
      end
    end
  end

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      a_fence : assert (!(write_start && owed_q && lookup_live));
      a_status_owed : assert (!sts_valid || open_q != 4'd0);
      a_open_bounded : assert (open_q <= 4'd1);
      a_status_tag : assert (!(track_q && ahead_q == 4'd0 && sts_valid) || sts_data[JL_STS_TAG_LSB+:16] == track_tag_q);
      a_status_op : assert (!(track_q && ahead_q == 4'd0 && sts_valid) ||
                            sts_data[JL_STS_OP_LSB+:JL_CMD_OP_W] == track_op_q);
      a_track_open : assert (!track_q || ahead_q < open_q);
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_owed_write : cover (owed_q && lookup_q == LK_PENDING && lookup_done && dut.upd_state_q == 5'd12);
      c_fenced_then_write : cover (write_start && lookup_q == LK_DONE && !engine_idle);
      c_status : cover (track_q && sts_fire);
      c_reloc_write : cover (prb_req && prb_write && reloc_exec_q);
    end
  end

endmodule

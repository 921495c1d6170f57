// Update engine assertions
module jl_upd_chk #(
    parameter BF_WORD_AW   = 12,
    parameter HT_BUCKET_AW = 14
) (
    input logic clk,
    input logic rst_n,

    input logic         s_cmd_tvalid,
    input logic         s_cmd_tready,
    input logic [127:0] s_cmd_tdata,
    input logic         m_sts_tvalid,
    input logic         m_sts_tready,
    input logic [ 31:0] m_sts_tdata,

    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,

    input logic csr_upd_enable,
    input logic upd_csr_init_busy,
    input logic upd_csr_init_done,

    input logic        upd_idx_op_req,
    input logic [ 2:0] upd_idx_op_code,
    input logic        upd_idx_op_family,
    input logic [15:0] upd_idx_op_top16,
    input logic [16:0] upd_idx_op_count,
    input logic [ 4:0] upd_idx_op_len,
    input logic [19:0] upd_idx_op_nh,
    input logic        upd_idx_op_cover_valid,
    input logic [ 4:0] upd_idx_op_cover_len,
    input logic [19:0] upd_idx_op_cover_nh,
    input logic [ 5:0] upd_idx_op_mask_idx,
    input logic [47:0] upd_idx_op_mask,
    input logic        idx_upd_op_done,
    input logic        idx_upd_op_bad,

    input logic        idx_upd_bad_valid,
    input logic        upd_idx_bad_ready,
    input logic        upd_stat_rebuild,
    input logic [ 4:0] upd_state_q,
    input logic        upd_fix_q,
    input logic        upd_fix_end_ok,
    input logic        upd_fix_end_fail,

    input logic                  upd_bf_init_req,
    input logic                  bf_upd_init_done,
    input logic                  upd_bf_wr_req,
    input logic [           4:0] upd_bf_wr_bank,
    input logic [BF_WORD_AW-1:0] upd_bf_wr_word,
    input logic [          63:0] upd_bf_wr_data,
    input logic                  bf_upd_wr_done,

    input logic                    upd_prb_init_req,
    input logic                    prb_upd_init_done,
    input logic                    upd_prb_req,
    input logic                    upd_prb_write,
    input logic [             2:0] upd_prb_bank,
    input logic [HT_BUCKET_AW-1:0] upd_prb_bucket,
    input logic [             1:0] upd_prb_way,
    input logic [            87:0] upd_prb_wdata,
    input logic                    prb_upd_done,

    input logic upd_prb_req_q,

    input logic [127:0] rob_upd_pending,
    input logic [6263:0] csr_seed
);

  localparam OUTSTANDING = 8;

  // commands accepted and statuses sent
  logic [1:0] chk_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_open_q <= 2'd0;
    else chk_open_q <= chk_open_q + (s_cmd_tvalid && s_cmd_tready) - (m_sts_tvalid && m_sts_tready);
  end

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) chk_open_q <= 2'd1);
  a_status_owed :
  assert property (@(posedge clk) disable iff (!rst_n) m_sts_tvalid |-> chk_open_q == 2'd1);
  a_no_intake_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_tready |-> chk_open_q == 2'd0);
  a_intake_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_tready |-> csr_upd_enable && upd_csr_init_done && !upd_csr_init_busy);
  a_status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sts_tvalid && !m_sts_tready |=> m_sts_tvalid && $stable(
      m_sts_tdata
  ));
  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n) m_sts_tvalid |-> m_sts_tdata[19:16] <= 4'd6);
  a_status_moves :
  assert property (@(posedge clk) disable iff (!rst_n) m_sts_tvalid |-> m_sts_tdata[31:26] == 6'd0);
  a_initialised_stays :
  assert property (@(posedge clk) disable iff (!rst_n) upd_csr_init_done |=> upd_csr_init_done);

  // AXI channels
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));
  a_ar_single :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen == 8'd0);
  a_aw_size :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awsize == 3'd5);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:5]} + {1'b0, m_axi_awlen} <= 9'd127);

  // writes waiting for their response, in order; a read must not touch one
  logic [26:0] chk_wr_beat_q  [OUTSTANDING];
  logic [ 8:0] chk_wr_len_q   [OUTSTANDING];
  logic [ 3:0] chk_wr_count_q;
  logic [ 2:0] chk_wr_head_q;
  logic [ 2:0] chk_wr_tail_q;
  logic        chk_rd_hit;
  logic [ 3:0] chk_rd_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wr_count_q <= '0;
      chk_wr_head_q  <= '0;
      chk_wr_tail_q  <= '0;
      chk_rd_count_q <= '0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        chk_wr_beat_q[chk_wr_tail_q] <= m_axi_awaddr[31:5];
        chk_wr_len_q[chk_wr_tail_q]  <= {1'b0, m_axi_awlen} + 9'd1;
        chk_wr_tail_q                <= chk_wr_tail_q + 1'b1;
      end
      if (m_axi_bvalid && m_axi_bready) chk_wr_head_q <= chk_wr_head_q + 1'b1;
      chk_wr_count_q <= chk_wr_count_q + (m_axi_awvalid && m_axi_awready) - (m_axi_bvalid && m_axi_bready);
      chk_rd_count_q <= chk_rd_count_q + (m_axi_arvalid && m_axi_arready) - (m_axi_rvalid && m_axi_rready);
    end
  end

  always_comb begin
    chk_rd_hit = 1'b0;
    for (int i = 0; i < OUTSTANDING; i++) begin
      if (3'(i - chk_wr_head_q) < chk_wr_count_q[2:0] || (chk_wr_count_q == 4'd8)) begin
        if (m_axi_araddr[31:5] >= chk_wr_beat_q[i] && m_axi_araddr[31:5] < chk_wr_beat_q[i] + chk_wr_len_q[i])
          chk_rd_hit = 1'b1;
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && m_axi_arready |-> !chk_rd_hit);
  a_writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) chk_wr_count_q <= 4'd4);
  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) chk_rd_count_q <= 4'd4);
  a_no_stray_b :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> chk_wr_count_q != 4'd0);
  a_no_stray_r :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> chk_rd_count_q != 4'd0);

  // engine ports: level request, fields held until done
  a_prb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_prb_req && !prb_upd_done |=> upd_prb_req && $stable(
      upd_prb_write
  ) && $stable(
      upd_prb_bank
  ) && $stable(
      upd_prb_bucket
  ) && (!upd_prb_write || $stable(
      upd_prb_way
  ) && $stable(
      upd_prb_wdata
  )));
  a_bf_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_bf_wr_req && !bf_upd_wr_done |=> upd_bf_wr_req && $stable(
      upd_bf_wr_bank
  ) && $stable(
      upd_bf_wr_word
  ) && $stable(
      upd_bf_wr_data
  ));
  a_idx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_idx_op_req && !idx_upd_op_done |=> upd_idx_op_req && $stable(
      upd_idx_op_code
  ) && $stable(
      upd_idx_op_family
  ) && $stable(
      upd_idx_op_top16
  ) && $stable(
      upd_idx_op_count
  ) && $stable(
      upd_idx_op_len
  ) && $stable(
      upd_idx_op_nh
  ) && $stable(
      upd_idx_op_cover_valid
  ) && $stable(
      upd_idx_op_cover_len
  ) && $stable(
      upd_idx_op_cover_nh
  ) && $stable(
      upd_idx_op_mask_idx
  ) && $stable(
      upd_idx_op_mask
  ));
  a_bf_init_held :
  assert property (@(posedge clk) disable iff (!rst_n) upd_bf_init_req && !bf_upd_init_done |=> upd_bf_init_req);
  a_prb_init_held :
  assert property (@(posedge clk) disable iff (!rst_n) upd_prb_init_req && !prb_upd_init_done |=> upd_prb_init_req);
  a_prb_drops :
  assert property (@(posedge clk) disable iff (!rst_n) prb_upd_done |=> !upd_prb_req);
  a_bf_drops :
  assert property (@(posedge clk) disable iff (!rst_n) bf_upd_wr_done |=> !upd_bf_wr_req);
  a_idx_drops :
  assert property (@(posedge clk) disable iff (!rst_n) idx_upd_op_done |=> !upd_idx_op_req);

  // internal queues and tables
  a_mem_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) u_cnt_mem.mem_rd_count_q <= 3'd4);
  a_mem_writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) u_cnt_mem.mem_wr_count_q <= 3'd4);
  a_reloc_nodes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) u_reloc.reloc_count_q <= 8'd170);
  a_reloc_head_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_reloc.reloc_state_q != 5'd0 && u_reloc.reloc_count_q != 8'd0 |-> u_reloc.reloc_head_q < u_reloc.reloc_count_q);
  a_reloc_read_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_reloc.reloc_state_q == 5'd1 |-> u_reloc.reloc_read_node_q == u_reloc.reloc_head_q);
  a_reloc_read_at_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_reloc.reloc_state_q == 5'd13 && u_reloc.reloc_cur_depth_q != 2'd0 |->
      u_reloc.reloc_read_node_q == u_reloc.reloc_cur_parent_q);
  a_one_bucket_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(upd_prb_req_q && u_reloc.reloc_prb_req));
  a_zeroing_only_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) u_cnt_mem.mem_zero_state_q != 3'd0 |-> upd_csr_init_busy);

  // fence: no on-chip write starts while older lookups are in flight
  logic chk_fence_clear;
  assign chk_fence_clear = (u_cmd.upd_snap_q == '0) && (u_cmd.upd_settle_q == 2'd0);

  a_fence_prb :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      upd_prb_req && upd_prb_write
  ) |-> chk_fence_clear);
  a_fence_bf :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(upd_bf_wr_req) |-> chk_fence_clear);
  // CHECK only reads, every other index op may write
  a_fence_idx :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(upd_idx_op_req) && upd_idx_op_code != 3'd6 |-> chk_fence_clear);

  // index repair runs between commands and writes only what it rebuilt
  localparam logic [4:0] ST_IDLE = 5'd0;
  a_fix_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) upd_idx_bad_ready |-> upd_state_q == ST_IDLE);
  a_fix_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_idx_op_req && upd_idx_op_code inside {3'd6, 3'd7} |-> upd_fix_q);
  a_fix_no_bucket_write :
  assert property (@(posedge clk) disable iff (!rst_n) upd_fix_q |-> !(upd_prb_req && upd_prb_write));
  a_fix_no_counter_write :
  assert property (@(posedge clk) disable iff (!rst_n) upd_fix_q |-> !m_axi_awvalid);
  a_fix_no_filter_write :
  assert property (@(posedge clk) disable iff (!rst_n) upd_fix_q |-> !upd_bf_wr_req);
  a_fix_holds_commands :
  assert property (@(posedge clk) disable iff (!rst_n) upd_fix_q && upd_state_q != ST_IDLE |-> !s_cmd_tready);
  a_fix_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(upd_fix_end_ok && upd_fix_end_fail));
  a_fix_stat :
  assert property (@(posedge clk) disable iff (!rst_n) upd_stat_rebuild |-> $past(upd_fix_end_ok));
  c_fix_ok :
  cover property (@(posedge clk) upd_fix_end_ok);
  c_fix_fail :
  cover property (@(posedge clk) upd_fix_end_fail);
  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      upd_bf_init_req
  ) |-> upd_csr_init_busy && !upd_prb_req && !upd_bf_wr_req);

  // every accepted command is answered once, in order, with its tag and opcode
  logic [15:0] chk_tag_q;
  logic [ 3:0] chk_op_q;

  always_ff @(posedge clk) begin
    if (s_cmd_tvalid && s_cmd_tready) begin
      chk_tag_q <= s_cmd_tdata[31:16];
      chk_op_q  <= s_cmd_tdata[3:0];
    end
  end

  a_status_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sts_tvalid |-> m_sts_tdata[15:0] == chk_tag_q && m_sts_tdata[23:20] == chk_op_q);

  // Fence, seen from the ports. A lookup shows in rob_upd_pending two cycles
  // after acceptance, so the bits seen in the two cycles after an on-chip
  // write completes include every lookup accepted before it. Once the engine
  // is idle again they are owed, and no write may start while one is pending.
  localparam logic [4:0] CHK_ST_IDLE = 5'd0;
  localparam logic [4:0] CHK_ST_RELOC_EXEC = 5'd15;
  localparam logic [4:0] CHK_ST_ENTRY = 5'd16;
  logic         chk_write_done;
  logic [  1:0] chk_wrote_q;
  logic [127:0] chk_current_q;
  logic [127:0] chk_owed_q;
  logic [127:0] chk_current_d;

  // an index CHECK operation only reads
  localparam logic [2:0] CHK_IOP_CHECK = 3'd6;
  wire chk_idx_write = upd_idx_op_req && upd_idx_op_code != CHK_IOP_CHECK;

  assign chk_write_done = (prb_upd_done && upd_prb_write) || bf_upd_wr_done || (idx_upd_op_done && chk_idx_write) ||
      bf_upd_init_done || prb_upd_init_done;
  assign chk_current_d = (chk_current_q | ((chk_write_done || chk_wrote_q != 2'd0) ? rob_upd_pending : '0)) &
      rob_upd_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wrote_q   <= '0;
      chk_current_q <= '0;
      chk_owed_q    <= '0;
    end else begin
      chk_wrote_q <= {chk_wrote_q[0], chk_write_done};
      if (upd_state_q == CHK_ST_IDLE) begin
        chk_owed_q    <= (chk_owed_q | chk_current_d) & rob_upd_pending;
        chk_current_q <= '0;
      end else begin
        chk_owed_q    <= chk_owed_q & rob_upd_pending;
        chk_current_q <= chk_current_d;
      end
    end
  end

  a_fence_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(upd_prb_req && upd_prb_write) || $rose(upd_bf_wr_req) || $rose(chk_idx_write) ||
      $rose(upd_bf_init_req) || $rose(upd_prb_init_req) |-> (chk_owed_q & rob_upd_pending) == '0);

  // Relocation copies an entry before its old way is written: each write of
  // the chain after the first, and the new route's write at the end, lands
  // in the way whose entry the write before it copied.
  logic                    chk_chain_q;
  logic [             2:0] chk_read_bank_q;
  logic [HT_BUCKET_AW-1:0] chk_read_bucket_q;
  logic [             1:0] chk_read_way_q;
  logic [             2:0] chk_src_bank_q;
  logic [HT_BUCKET_AW-1:0] chk_src_bucket_q;
  logic [             1:0] chk_src_way_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_chain_q <= 1'b0;
    end else if (upd_state_q == CHK_ST_IDLE) begin
      chk_chain_q <= 1'b0;
    end else if (upd_state_q == CHK_ST_RELOC_EXEC && prb_upd_done) begin
      if (!upd_prb_write) begin
        chk_read_bank_q   <= upd_prb_bank;
        chk_read_bucket_q <= upd_prb_bucket;
        chk_read_way_q    <= u_reloc.reloc_cur_way_q;
      end else begin
        chk_chain_q      <= 1'b1;
        chk_src_bank_q   <= chk_read_bank_q;
        chk_src_bucket_q <= chk_read_bucket_q;
        chk_src_way_q    <= chk_read_way_q;
      end
    end
  end

  a_reloc_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_prb_req && upd_prb_write && chk_chain_q &&
      (upd_state_q == CHK_ST_RELOC_EXEC || upd_state_q == CHK_ST_ENTRY && u_seq.upd_reloc_q) |->
      upd_prb_bank == chk_src_bank_q && upd_prb_bucket == chk_src_bucket_q && upd_prb_way == chk_src_way_q);
  c_reloc_chain :
  cover property (@(posedge clk) disable iff (!rst_n)
      upd_prb_req && upd_prb_write && chk_chain_q && upd_state_q == CHK_ST_ENTRY);

  // Relocation engine state. These mirror the helper invariants of the
  // relocation proof, which hold at every size. The roots have no parent or
  // way (they read unknown in simulation), so those checks skip depth 0.
  localparam logic [4:0] REL_READ = 5'd2;
  localparam logic [4:0] REL_DECODE = 5'd4;
  localparam logic [4:0] REL_APPEND = 5'd9;
  localparam logic [4:0] REL_NEXT = 5'd10;
  localparam logic [4:0] REL_STEP_LOAD = 5'd12;
  localparam logic [4:0] REL_STEP = 5'd13;
  localparam logic [4:0] REL_MOVE_READ = 5'd14;
  localparam logic [4:0] REL_MOVE_WRITE = 5'd15;
  localparam logic [4:0] REL_EXEC_END = 5'd16;
  localparam REL_NODES = 170;
  localparam REL_LOC_W = 3 + HT_BUCKET_AW;

  wire [4:0] rel_state = u_reloc.reloc_state_q;
  wire [7:0] rel_count = u_reloc.reloc_count_q;
  wire rel_move = rel_state == REL_STEP || rel_state == REL_MOVE_READ || rel_state == REL_MOVE_WRITE;
  logic [7:0] chk_move_node_q;
  logic chk_tree_ok;
  logic chk_newest_ok;

  always_ff @(posedge clk) begin
    if (rel_state == REL_STEP_LOAD) chk_move_node_q <= u_reloc.reloc_read_node_q;
  end

  always_comb begin
    chk_tree_ok = rel_count < 8'd2 ||
        (u_reloc.reloc_node_depth_q[0] == 2'd0 && u_reloc.reloc_node_depth_q[1] == 2'd0);
    for (int n = 2; n < REL_NODES; n++) begin
      if (8'(n) < rel_count) begin
        if (u_reloc.reloc_node_parent_q[n] >= 8'(n) || u_reloc.reloc_node_depth_q[n] == 2'd0 ||
            u_reloc.reloc_node_depth_q[n] > u_reloc.reloc_limit_q)
          chk_tree_ok = 1'b0;
      end
    end
  end

  // nodes are only appended, so checking the newest keeps them all distinct
  always_comb begin
    chk_newest_ok = 1'b1;
    for (int n = 0; n < REL_NODES; n++) begin
      if (rel_count >= 8'd2 && 8'(n) < rel_count - 8'd1 &&
          u_reloc.reloc_node_loc_q[n] == u_reloc.reloc_node_loc_q[rel_count-8'd1])
        chk_newest_ok = 1'b0;
    end
  end

  a_reloc_state_range :
  assert property (@(posedge clk) disable iff (!rst_n) rel_state <= REL_EXEC_END);
  a_reloc_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_reloc.reloc_node_valid_q == ~({REL_NODES{1'b1}} << rel_count));
  a_reloc_tree :
  assert property (@(posedge clk) disable iff (!rst_n) chk_tree_ok);
  a_reloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) chk_newest_ok);
  a_reloc_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_state >= REL_READ && rel_state <= REL_NEXT |->
      u_reloc.reloc_cur_loc_q == u_reloc.reloc_node_loc_q[u_reloc.reloc_head_q] &&
      u_reloc.reloc_cur_depth_q == u_reloc.reloc_node_depth_q[u_reloc.reloc_head_q] &&
      u_reloc.reloc_port_loc_q == u_reloc.reloc_cur_loc_q);
  a_reloc_expand :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_state >= REL_DECODE && rel_state <= REL_APPEND |-> u_reloc.reloc_cur_depth_q < u_reloc.reloc_limit_q);
  a_reloc_found_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_reloc.reloc_found |-> u_reloc.reloc_free_node_q < rel_count &&
      u_reloc.reloc_node_depth_q[u_reloc.reloc_free_node_q] != 2'd0);
  a_reloc_step_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_state == REL_STEP_LOAD |-> u_reloc.reloc_read_node_q < rel_count);
  a_reloc_move_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_move |-> chk_move_node_q < rel_count &&
      u_reloc.reloc_cur_loc_q == u_reloc.reloc_node_loc_q[chk_move_node_q] &&
      u_reloc.reloc_cur_depth_q == u_reloc.reloc_node_depth_q[chk_move_node_q] &&
      (u_reloc.reloc_cur_depth_q == 2'd0 ||
       u_reloc.reloc_cur_way_q == u_reloc.reloc_node_way_q[chk_move_node_q] &&
       u_reloc.reloc_cur_parent_q == u_reloc.reloc_node_parent_q[chk_move_node_q] &&
       u_reloc.reloc_read_node_q == u_reloc.reloc_cur_parent_q));
  a_reloc_move_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_state == REL_MOVE_READ || rel_state == REL_MOVE_WRITE |-> u_reloc.reloc_cur_depth_q != 2'd0);
  a_reloc_move_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_state == REL_MOVE_READ |->
      u_reloc.reloc_port_loc_q == u_reloc.reloc_node_loc_q[u_reloc.reloc_cur_parent_q]);
  a_reloc_move_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_state == REL_MOVE_WRITE && u_reloc.reloc_prb_req |->
      u_reloc.reloc_port_loc_q == u_reloc.reloc_cur_loc_q && u_reloc.reloc_prb_way == u_reloc.reloc_step_way_q &&
      u_reloc.reloc_prb_wdata == u_reloc.reloc_bucket_q[u_reloc.reloc_cur_way_q*88+:88]);
  a_reloc_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rel_state == REL_READ || rel_state == REL_MOVE_READ) && u_reloc.reloc_prb_req && !u_reloc.reloc_prb_write ||
      rel_state == REL_MOVE_WRITE && u_reloc.reloc_prb_write == u_reloc.reloc_prb_req ||
      !u_reloc.reloc_prb_req && !u_reloc.reloc_prb_write);

  // Every entry the chain copies is written into one of its own two buckets.
  // An entry read with an uncorrectable error may decode anywhere, so it is
  // not checked.
  wire [87:0] rel_entry = u_reloc.reloc_prb_wdata;
  wire [64:0] rel_marker = rel_entry[2+:65];
  logic [6:0] rel_stop;
  logic [63:0] rel_prefix;
  logic [86:0] rel_hash;

  always_comb begin
    rel_stop = 7'd0;
    for (int i = 64; i >= 0; i--) begin
      if (rel_marker[i]) rel_stop = 7'(i);
    end
    for (int i = 0; i < 64; i++) rel_prefix[i] = rel_marker[i+1] && (7'(i + 1) > rel_stop);
  end

  jl_h3 #(
      .KEY_W(72),
      .OUT_W(87)
  ) u_rel_hash (
      .key ({rel_entry[1], 7'd64 - rel_stop, rel_prefix}),
      .seed(csr_seed),
      .hash(rel_hash)
  );

  wire [2:0] rel_offset = (rel_hash[70+:3] == 3'd0) ? 3'd1 : rel_hash[70+:3];
  wire [REL_LOC_W-1:0] rel_home_a = {rel_hash[53+:3], rel_hash[56+:HT_BUCKET_AW]};
  wire [REL_LOC_W-1:0] rel_home_b = {rel_hash[53+:3] ^ rel_offset, rel_hash[73+:HT_BUCKET_AW]};

  a_reloc_home :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_state == REL_MOVE_WRITE && u_reloc.reloc_prb_req && rel_entry[0] &&
      !u_reloc.reloc_bucket_err_q[u_reloc.reloc_cur_way_q] |->
      u_reloc.reloc_port_loc_q == rel_home_a || u_reloc.reloc_port_loc_q == rel_home_b);
  c_reloc_home :
  cover property (@(posedge clk) disable iff (!rst_n)
      rel_state == REL_MOVE_WRITE && u_reloc.reloc_prb_req && u_reloc.reloc_prb_write && prb_upd_done);

endmodule

bind jl_upd jl_upd_chk #(
    .BF_WORD_AW  (BF_WORD_AW),
    .HT_BUCKET_AW(HT_BUCKET_AW)
) u_upd_chk (.*);

// Formal harness for jl_bf_bank
module jl_bf_bank_formal #(
    parameter BF_WORD_AW = 1,
    parameter TAG_W = 2,
    parameter DEPTH = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [               1:0] in_valid,
    input logic [(2*BF_WORD_AW)-1:0] in_word,
    input logic [            (2*36)-1:0] in_bits,
    input logic [     (2*TAG_W)-1:0] in_tag,
    input logic                      wr_req,
    input logic                      wr_urgent,
    input logic [    BF_WORD_AW-1:0] wr_word,
    input logic [              63:0] wr_data,
    input logic                      init_go,
    input logic [    BF_WORD_AW-1:0] init_addr,
    input logic                      pick,
    input logic                      pick_port,
    input logic                      ans_take,
    input logic [              64:0] ram_any
);

  localparam RAM_W = 65;
  localparam WORDS = 1 << BF_WORD_AW;
  localparam IDX_W = $clog2(DEPTH);

  logic                  wr_claim;
  logic                  ram_en;
  logic                  ram_we;
  logic [BF_WORD_AW-1:0] ram_addr;
  logic [     RAM_W-1:0] ram_wdata;
  logic [     RAM_W-1:0] ram_rdata;
  logic                  ans_valid_q;
  logic                  ans_pos_q;
  logic [     TAG_W-1:0] ans_tag_q;
  logic                  freed_q;
  logic                  perr_q;
  logic [BF_WORD_AW-1:0] perr_word_q;
  logic [     DEPTH-1:0] occupied;
  logic [     DEPTH-1:0] read_state;

  jl_bf_bank #(
      .BF_WORD_AW(BF_WORD_AW),
      .TAG_W     (TAG_W),
      .DEPTH     (DEPTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_word    (in_word),
      .in_bits    (in_bits),
      .in_tag     (in_tag),
      .wr_req     (wr_req),
      .wr_urgent  (wr_urgent),
      .wr_word    (wr_word),
      .wr_data    (wr_data),
      .wr_claim   (wr_claim),
      .init_go    (init_go),
      .init_addr  (init_addr),
      .ram_en     (ram_en),
      .ram_we     (ram_we),
      .ram_addr   (ram_addr),
      .ram_wdata  (ram_wdata),
      .ram_rdata  (ram_rdata),
      .ans_valid_q(ans_valid_q),
      .ans_pos_q  (ans_pos_q),
      .ans_tag_q  (ans_tag_q),
      .ans_take   (ans_take),
      .freed_q    (freed_q),
      .perr_q     (perr_q),
      .perr_word_q(perr_word_q),
      .occupied   (occupied),
      .read_state (read_state)
  );

  // The RAM returns any value on a read, so every word content, parity
  // errors included, is covered.
  always @(posedge clk) begin
    if (ram_en && !ram_we) ram_rdata <= ram_any;
  end

  // reset in the first cycle
  logic started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // the issue stage's contract: never past the depth; either port may come
  // alone
  always @(*) begin
    assume ($countones(occupied) + $countones(in_valid) <= DEPTH);
  end

  // One incoming query, chosen by pick, is followed until it is answered.
  logic                  track_q;
  logic [     IDX_W-1:0] track_idx_q;
  logic [BF_WORD_AW-1:0] track_word_q;
  logic [          35:0] track_bits_q;
  logic [     TAG_W-1:0] track_tag_q;
  logic                  track_read_q;
  logic [           2:0] track_age_q;
  logic                  track_data_ok_q;
  logic [     RAM_W-1:0] track_data_q;
  logic                  answered_q;
  logic                  answer_pos_q;
  logic                  answer_due_q;
  logic [     RAM_W-1:0] answer_data_q;
  logic                  answer_late_q;
  logic                  hold_q;
  logic [     TAG_W-1:0] hold_tag_q;

  wire [DEPTH-1:0] slot0 = dut.bk_slot0;
  wire [DEPTH-1:0] slot1 = dut.bk_slot1;
  wire [DEPTH-1:0] give = dut.bk_give0;
  wire             take = pick && !track_q && !answered_q && in_valid[pick_port];
  wire [DEPTH-1:0] take_slot = pick_port ? slot1 : slot0;
  logic [IDX_W-1:0] take_idx;
  always @(*) begin
    take_idx = '0;
    for (int i = 0; i < DEPTH; i++) if (take_slot[i]) take_idx = IDX_W'(i);
  end
  wire       tracked_given = track_q && give[track_idx_q];

  // expected answer from the word the tracked query's read returned
  function automatic logic positive(logic [RAM_W-1:0] w, logic [35:0] bits);
    logic all_set = 1'b1;
    for (int k = 0; k < 6; k++) if (!w[bits[k*6+:6]]) all_set = 1'b0;
    return (^w) || all_set;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q         <= 1'b0;
      track_read_q    <= 1'b0;
      track_age_q     <= 3'd0;
      track_data_ok_q <= 1'b0;
      answered_q      <= 1'b0;
      answer_due_q    <= 1'b0;
      hold_q          <= 1'b0;
    end else begin
      answer_due_q <= tracked_given;
      if (take) begin
        track_q      <= 1'b1;
        track_idx_q  <= take_idx;
        track_word_q <= in_word[pick_port*BF_WORD_AW+:BF_WORD_AW];
        track_bits_q <= in_bits[pick_port*36+:36];
        track_tag_q  <= in_tag[pick_port*TAG_W+:TAG_W];
      end else if (tracked_given) begin
        track_q       <= 1'b0;
        answered_q    <= 1'b1;
        answer_pos_q  <= positive(track_data_ok_q ? track_data_q : ram_rdata, track_bits_q);
        answer_data_q <= track_data_ok_q ? track_data_q : ram_rdata;
        answer_late_q <= track_data_ok_q;
      end
      hold_q     <= ans_valid_q && ans_pos_q && !ans_take;
      hold_tag_q <= ans_tag_q;
      if (take || tracked_given) begin
        track_read_q    <= take && dut.bk_read &&
            (pick_port ? dut.bk_in_cover[1] : dut.bk_in_cover[0]);
        track_age_q     <= 3'd0;
        track_data_ok_q <= 1'b0;
      end else if (track_q) begin
        if (dut.bk_read_q[track_idx_q]) begin
          track_read_q <= 1'b1;
          if (dut.bk_ans_free) track_age_q <= track_age_q + 3'd1;
        end else if (dut.bk_cover[track_idx_q]) begin
          track_read_q <= 1'b1;
        end
        if (track_read_q && dut.bk_rd_b_q && !track_data_ok_q) begin
          track_data_ok_q <= 1'b1;
          track_data_q    <= ram_rdata;
        end
      end
    end
  end

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      // the query stays in its entry, unchanged, until it is answered
      a_kept : assert (!track_q || (dut.bk_valid_q[track_idx_q] &&
          dut.bk_word_q[track_idx_q*BF_WORD_AW+:BF_WORD_AW] == track_word_q &&
          dut.bk_bits_q[track_idx_q*36+:36] == track_bits_q &&
          dut.bk_tag_q[track_idx_q*TAG_W+:TAG_W] == track_tag_q));
      a_not_reused : assert (!track_q || (!slot0[track_idx_q] && !slot1[track_idx_q]));
      // answered once, with its tag, from a read of its own word
      a_once : assert (!(answered_q && !track_q && answer_due_q) ||
          (ans_valid_q && ans_tag_q == track_tag_q));
      a_read_word : assert (!(track_q && !dut.bk_read_q[track_idx_q] && dut.bk_cover[track_idx_q]) ||
          (ram_en && !ram_we && ram_addr == track_word_q));
      a_read_in_word : assert (!(take && dut.bk_read &&
          (pick_port ? dut.bk_in_cover[1] : dut.bk_in_cover[0])) ||
          (ram_en && !ram_we && ram_addr == in_word[pick_port*BF_WORD_AW+:BF_WORD_AW]));
      a_given_read : assert (!tracked_given || dut.bk_read_q[track_idx_q]);
      a_given_data : assert (!tracked_given || (track_data_ok_q ? dut.bk_data == track_data_q :
          (dut.bk_rd_b_q && dut.bk_data == ram_rdata)));
      a_value : assert (!(answered_q && answer_due_q) || ans_pos_q == answer_pos_q);
      a_parity : assert (!(answered_q && answer_due_q && ^answer_data_q) || ans_pos_q);
      // a positive answer stays until it is taken, and a word is read only
      // when the group before it is answered by then
      a_hold : assert (!hold_q || (ans_valid_q && ans_pos_q && ans_tag_q == hold_tag_q));
      a_read_group : assert (!dut.bk_read || (dut.bk_read_q & ~give) == '0);
      // once read it is answered within DEPTH cycles of a free answer register
      a_freed : assert (!answer_due_q || !dut.bk_valid_q[track_idx_q]);
      a_rate : assert (!track_q || track_age_q <= 3'(DEPTH - 1));
      a_read_subset : assert ((dut.bk_read_q & ~dut.bk_valid_q) == '0);
    end
  end

  // Helper invariants for k-induction, proved with the rest. A tracked
  // query's harness flags follow its entry, its word stays in the held copy
  // once it arrived, and the read queries below it bound its wait.
  logic [2:0] read_below;

  always @(*) begin
    read_below = 3'd0;
    for (int i = 0; i < DEPTH; i++) begin
      if (IDX_W'(i) < track_idx_q && dut.bk_read_q[i]) read_below = read_below + 3'd1;
    end
  end

  always @(*) begin
    if (rst_n && started_q && track_q) begin
      h_index : assert (32'(track_idx_q) < DEPTH);
      h_read : assert (track_read_q == dut.bk_read_q[track_idx_q]);
      h_arriving : assert (!track_read_q || track_data_ok_q || dut.bk_rd_b_q);
      h_held : assert (!track_data_ok_q || (track_read_q && !dut.bk_rd_b_q && dut.bk_held_q == track_data_q));
      h_wait : assert (!track_read_q || 4'(track_age_q) + 4'(read_below) <= 4'(DEPTH - 1));
      h_fresh : assert (track_read_q || track_age_q == 3'd0);
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_group : cover ($countones(dut.bk_read_q) >= 3);
      c_late : cover (answered_q && answer_due_q && answer_late_q);
      c_bad : cover (answered_q && answer_due_q && ^answer_data_q);
      c_port1_last : cover (in_valid == 2'b10 && $countones(occupied) == DEPTH - 1 && take);
      c_swap : cover (dut.bk_in_swap && dut.bk_read);
      c_held_read : cover (hold_q && track_q && track_read_q);
    end
  end

endmodule

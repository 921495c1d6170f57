// Choice of the engine's next job between commands, and the bookkeeping of
// index repairs. Background jobs (filter parity rewrites and index repairs)
// take turns with each other, and a waiting command goes ahead of the next
// one once a background job has run since the last command. Index repairs
// come from the report queue or from the retry slot of a repair that failed,
// and the mask is built from the length-count beats as they arrive.
module jl_upd_fix #(
    parameter BF_WORD_AW = 12
) (
    input wire clk,
    input wire rst_n,

    // filter parity reports
    input  wire                  bf_upd_perr_valid,
    output wire                  upd_bf_perr_ready,
    input  wire [           4:0] bf_upd_perr_bank,
    input  wire [BF_WORD_AW-1:0] bf_upd_perr_word,

    // index reports
    input  wire        idx_upd_bad_valid,
    output wire        upd_idx_bad_ready,
    input  wire        idx_upd_bad_family,
    input  wire [15:0] idx_upd_bad_top16,

    // sequencer
    input  wire        job_idle,
    input  wire        job_cmd_waiting,
    input  wire        job_cmd_accept,
    input  wire        job_init,
    output wire        job_block_cmd,
    output wire        job_parity_start,
    input  wire        job_parity_end,
    output wire        fix_start,
    output wire        fix_family,
    output wire [15:0] fix_top16,
    input  wire        fix_end_fail,

    // length-count beats
    input  wire         fix_beat_valid,
    input  wire [  2:0] fix_beat_index,
    input  wire [255:0] fix_beat_data,
    output wire [ 47:0] fix_mask
);

  // the shared include carries every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = 1 + JL_TOP_W;
  localparam WORD_W = JL_BF_BANK_W + BF_WORD_AW;
  localparam WAIT_W = 10;
  localparam integer WAIT_LAST_N = JL_FIX_RETRY_WAIT - 1;
  localparam [WAIT_W-1:0] WAIT_LAST = WAIT_LAST_N[WAIT_W-1:0];
  localparam COUNTS = 8;
  localparam COUNT_W = 32;
  localparam BEATS = JL_NLONG / COUNTS;

  reg                  job_yield_q;
  reg                  job_turn_fix_q;
  reg                  par_last_valid_q;
  reg  [   WORD_W-1:0] par_last_word_q;
  reg  [   WAIT_W-1:0] par_last_wait_q;
  reg                  fix_retry_valid_q;
  reg  [  ENTRY_W-1:0] fix_retry_entry_q;
  reg  [   WAIT_W-1:0] fix_retry_wait_q;
  reg  [  ENTRY_W-1:0] fix_entry_q;
  reg  [ JL_NLONG-1:0] fix_mask_q;

  // A report of the word rewritten last, within JL_FIX_RETRY_WAIT cycles of
  // the rewrite, is discarded. It was most likely read before the rewrite,
  // and a word that really went bad again only makes queries positive.
  wire [   WORD_W-1:0] par_word = {bf_upd_perr_bank, bf_upd_perr_word};
  wire par_dup = bf_upd_perr_valid && par_last_valid_q && (par_word == par_last_word_q);
  wire                 par_avail = bf_upd_perr_valid && !par_dup;

  // index repairs, from the retry slot when its wait is over
  wire [  ENTRY_W-1:0] fix_head = {idx_upd_bad_family, idx_upd_bad_top16};
  wire                 fix_retry_due = fix_retry_valid_q && (fix_retry_wait_q == {WAIT_W{1'b0}});
  wire fix_head_dup = idx_upd_bad_valid && fix_retry_valid_q && (fix_head == fix_retry_entry_q);
  wire fix_avail = fix_retry_due || (idx_upd_bad_valid && !fix_head_dup);
  wire [ENTRY_W-1:0] fix_next = fix_retry_due ? fix_retry_entry_q : fix_head;

  // job choice
  wire job_avail = par_avail || fix_avail;
  wire job_go = job_idle && job_avail && !(job_cmd_waiting && job_yield_q);
  wire job_pick_fix = fix_avail && (!par_avail || job_turn_fix_q);

  assign job_block_cmd     = job_avail && !job_yield_q;
  assign job_parity_start  = job_go && !job_pick_fix;
  assign fix_start         = job_go && job_pick_fix;
  assign upd_bf_perr_ready = job_idle && (par_dup || job_parity_start);
  assign upd_idx_bad_ready = job_idle && (fix_head_dup || (fix_start && !fix_retry_due));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_yield_q       <= 1'b0;
      job_turn_fix_q    <= 1'b0;
      par_last_valid_q  <= 1'b0;
      par_last_wait_q   <= {WAIT_W{1'b0}};
      fix_retry_valid_q <= 1'b0;
      fix_retry_wait_q  <= {WAIT_W{1'b0}};
    end else if (job_init) begin
      job_yield_q       <= 1'b0;
      job_turn_fix_q    <= 1'b0;
      par_last_valid_q  <= 1'b0;
      par_last_wait_q   <= {WAIT_W{1'b0}};
      fix_retry_valid_q <= 1'b0;
      fix_retry_wait_q  <= {WAIT_W{1'b0}};
    end else begin
      if (job_go) begin
        job_yield_q    <= 1'b1;
        job_turn_fix_q <= !job_pick_fix;
      end
      if (job_cmd_accept) begin
        job_yield_q <= 1'b0;
      end

      // discard window of the word rewritten last
      if (job_parity_end) begin
        par_last_valid_q <= 1'b1;
        par_last_wait_q  <= WAIT_LAST;
      end else if (par_last_wait_q != {WAIT_W{1'b0}}) begin
        par_last_wait_q <= par_last_wait_q - 1'b1;
      end else begin
        par_last_valid_q <= 1'b0;
      end

      // a failed repair waits in the slot if it is free, or is dropped
      if (fix_retry_wait_q != {WAIT_W{1'b0}}) begin
        fix_retry_wait_q <= fix_retry_wait_q - 1'b1;
      end
      if (fix_start && fix_retry_due) begin
        fix_retry_valid_q <= 1'b0;
      end
      if (fix_end_fail && !fix_retry_valid_q) begin
        fix_retry_valid_q <= 1'b1;
        fix_retry_wait_q  <= WAIT_LAST;
      end
    end
  end

  always @(posedge clk) begin
    if (job_parity_start) begin
      par_last_word_q <= par_word;
    end
    if (fix_start) begin
      fix_entry_q <= fix_next;
    end
    if (fix_end_fail && !fix_retry_valid_q) begin
      fix_retry_entry_q <= fix_entry_q;
    end
  end

  // mask bit 8k + j is set when count j of beat k is nonzero
  integer count;
  integer beat;

  always @(posedge clk) begin
    if (fix_start) begin
      fix_mask_q <= {JL_NLONG{1'b0}};
    end else if (fix_beat_valid) begin
      for (beat = 0; beat < BEATS; beat = beat + 1) begin
        if (fix_beat_index == beat[2:0]) begin
          for (count = 0; count < COUNTS; count = count + 1) begin
            fix_mask_q[beat*COUNTS+count] <= (fix_beat_data[count*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}});
          end
        end
      end
    end
  end

  // the entry taken, valid with fix_start
  assign fix_family = fix_next[JL_TOP_W];
  assign fix_top16  = fix_next[0+:JL_TOP_W];
  assign fix_mask   = fix_mask_q;

endmodule

// Bookkeeping of index repairs for the engine's sequencer: which entry to
// rebuild next, the retry slot for a repair that failed, the turn that lets a
// waiting command go ahead of the next repair, and the mask built from the
// length-count beats as they arrive.
module jl_upd_fix (
    input wire clk,
    input wire rst_n,

    // reports from jl_idx
    input  wire        idx_upd_bad_valid,
    output wire        upd_idx_bad_ready,
    input  wire        idx_upd_bad_family,
    input  wire [15:0] idx_upd_bad_top16,

    // sequencer
    input  wire        fix_idle,
    input  wire        fix_cmd_waiting,
    input  wire        fix_cmd_accept,
    input  wire        fix_init,
    output wire        fix_block_cmd,
    output wire        fix_start,
    output wire        fix_family,
    output wire [15:0] fix_top16,
    input  wire        fix_end_ok,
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
  localparam RETRY_W = 10;
  localparam integer RETRY_LAST_N = JL_FIX_RETRY_WAIT - 1;
  localparam [RETRY_W-1:0] RETRY_LAST = RETRY_LAST_N[RETRY_W-1:0];
  localparam COUNTS = 8;
  localparam COUNT_W = 32;
  localparam BEATS = JL_NLONG / COUNTS;

  reg                  fix_retry_valid_q;
  reg  [  ENTRY_W-1:0] fix_retry_entry_q;
  reg  [  RETRY_W-1:0] fix_retry_wait_q;
  reg                  fix_yield_q;
  reg  [  ENTRY_W-1:0] fix_entry_q;
  reg  [ JL_NLONG-1:0] fix_mask_q;

  wire [  ENTRY_W-1:0] fix_head = {idx_upd_bad_family, idx_upd_bad_top16};
  wire                 fix_retry_due = fix_retry_valid_q && (fix_retry_wait_q == {RETRY_W{1'b0}});
  wire fix_head_dup = idx_upd_bad_valid && fix_retry_valid_q && (fix_head == fix_retry_entry_q);
  wire fix_avail = fix_retry_due || (idx_upd_bad_valid && !fix_head_dup);

  // a waiting command gets every other turn while reports keep coming
  assign fix_block_cmd     = fix_avail && !fix_yield_q;
  assign fix_start         = fix_idle && fix_avail && !(fix_cmd_waiting && fix_yield_q);
  assign upd_idx_bad_ready = fix_idle && (fix_head_dup || (fix_start && !fix_retry_due));

  wire [ENTRY_W-1:0] fix_next = fix_retry_due ? fix_retry_entry_q : fix_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_retry_valid_q <= 1'b0;
      fix_retry_wait_q  <= {RETRY_W{1'b0}};
      fix_yield_q       <= 1'b0;
    end else if (fix_init) begin
      fix_retry_valid_q <= 1'b0;
      fix_retry_wait_q  <= {RETRY_W{1'b0}};
      fix_yield_q       <= 1'b0;
    end else begin
      if (fix_retry_wait_q != {RETRY_W{1'b0}}) begin
        fix_retry_wait_q <= fix_retry_wait_q - 1'b1;
      end
      if (fix_start && fix_retry_due) begin
        fix_retry_valid_q <= 1'b0;
      end
      // a failed repair waits in the slot if it is free, or is dropped
      if (fix_end_ok || fix_end_fail) begin
        fix_yield_q <= 1'b1;
      end
      if (fix_end_fail && !fix_retry_valid_q) begin
        fix_retry_valid_q <= 1'b1;
        fix_retry_wait_q  <= RETRY_LAST;
      end
      if (fix_cmd_accept) begin
        fix_yield_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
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

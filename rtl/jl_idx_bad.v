// Queue of index entries that read with an uncorrectable error, for the
// engine to rebuild. Up to three reports arrive per cycle (the lookup and the
// two walk lanes). The first one that is not already queued is taken and the
// others are dropped; the entry stays bad and is reported again when read.
module jl_idx_bad (
    input wire clk,
    input wire rst_n,

    input wire flush,

    input wire [ 2:0] in_valid,
    input wire [ 2:0] in_family,
    input wire [47:0] in_top16,

    output wire        out_valid,
    input  wire        out_ready,
    output wire        out_family,
    output wire [15:0] out_top16
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = JL_BAD_DEPTH;
  localparam PTR_W = 2;
  localparam ENTRY_W = 1 + JL_TOP_W;
  localparam SOURCES = 3;

  reg     [ ENTRY_W-1:0] bad_entry_q[0:DEPTH-1];
  reg     [   DEPTH-1:0] bad_live_q;
  reg     [   PTR_W-1:0] bad_head_q;
  reg     [   PTR_W-1:0] bad_tail_q;

  // candidates not already queued
  reg     [ SOURCES-1:0] bad_fresh;
  reg     [ ENTRY_W-1:0] bad_in_entry[0:SOURCES-1];
  integer                source;
  integer                slot;

  always @(*) begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      bad_in_entry[source] = {in_family[source], in_top16[source*JL_TOP_W+:JL_TOP_W]};
      bad_fresh[source] = in_valid[source];
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (bad_live_q[slot] && (bad_entry_q[slot] == bad_in_entry[source])) begin
          bad_fresh[source] = 1'b0;
        end
      end
    end
  end

  // first fresh candidate
  wire [ENTRY_W-1:0] bad_pick = bad_fresh[0] ? bad_in_entry[0] :
      (bad_fresh[1] ? bad_in_entry[1] : bad_in_entry[2]);
  wire bad_full = bad_live_q[bad_tail_q];
  wire bad_push = (bad_fresh != {SOURCES{1'b0}}) && !bad_full && !flush;
  wire bad_pop = out_valid && out_ready && !flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_live_q <= {DEPTH{1'b0}};
      bad_head_q <= {PTR_W{1'b0}};
      bad_tail_q <= {PTR_W{1'b0}};
    end else if (flush) begin
      bad_live_q <= {DEPTH{1'b0}};
      bad_head_q <= {PTR_W{1'b0}};
      bad_tail_q <= {PTR_W{1'b0}};
    end else begin
      if (bad_push) begin
        bad_live_q[bad_tail_q] <= 1'b1;
        bad_tail_q <= bad_tail_q + 1'b1;
      end
      if (bad_pop) begin
        bad_live_q[bad_head_q] <= 1'b0;
        bad_head_q <= bad_head_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (bad_push) begin
      bad_entry_q[bad_tail_q] <= bad_pick;
    end
  end

  assign out_valid  = bad_live_q[bad_head_q];
  assign out_family = bad_entry_q[bad_head_q][JL_TOP_W];
  assign out_top16  = bad_entry_q[bad_head_q][0+:JL_TOP_W];

endmodule

// Formal harness for jl_upd_reloc
module jl_upd_reloc_formal #(
    parameter HT_BUCKET_AW = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input logic [             2:0] root_a_bank,
    input logic [HT_BUCKET_AW-1:0] root_a_bucket,
    input logic [             2:0] root_b_bank,
    input logic [HT_BUCKET_AW-1:0] root_b_bucket,
    input logic [             1:0] limit,
    input logic                    exec,

    input logic         prb_done,
    input logic [351:0] prb_rdata,
    input logic [  3:0] prb_rerr,

    input logic [ 87:0] watch_entry,
    input logic [255:0] holds_start
);

  `include "jl_defs.vh"
  `include "jl_seed_default.vh"

  localparam LOC_W = JL_HT_BANK_W + HT_BUCKET_AW;

  // A small seed: the default rows of the two lowest prefix bits, the
  // lowest length bit and the family, and zero rows elsewhere.
  localparam [JL_SEED_W-1:0] SEED_ROWS = {
    {87{1'b1}}, {6{87'd0}}, {87{1'b1}}, {62{87'd0}}, {87{1'b1}}, {87{1'b1}}
  };
  localparam [JL_SEED_W-1:0] SEED = JL_SEED_DEFAULT & SEED_ROWS;
  localparam POSITIONS = (1 << LOC_W) * JL_HT_WAYS;

  logic                    search_done;
  logic                    found;
  logic [             1:0] moves;
  logic                    exec_done;
  logic [             2:0] final_bank;
  logic [HT_BUCKET_AW-1:0] final_bucket;
  logic [             1:0] final_way;
  logic                    prb_req;
  logic                    prb_write;
  logic [             2:0] prb_bank;
  logic [HT_BUCKET_AW-1:0] prb_bucket;
  logic [             1:0] prb_way;
  logic [            87:0] prb_wdata;

  jl_upd_reloc #(
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .reloc_start        (start),
      .reloc_root_a_bank  (root_a_bank),
      .reloc_root_a_bucket(root_a_bucket),
      .reloc_root_b_bank  (root_b_bank),
      .reloc_root_b_bucket(root_b_bucket),
      .reloc_limit        (limit),
      .reloc_seed         (SEED),
      .reloc_search_done  (search_done),
      .reloc_found        (found),
      .reloc_moves        (moves),
      .reloc_exec         (exec),
      .reloc_exec_done    (exec_done),
      .reloc_final_bank   (final_bank),
      .reloc_final_bucket (final_bucket),
      .reloc_final_way    (final_way),
      .reloc_prb_req      (prb_req),
      .reloc_prb_write    (prb_write),
      .reloc_prb_bank     (prb_bank),
      .reloc_prb_bucket   (prb_bucket),
      .reloc_prb_way      (prb_way),
      .reloc_prb_wdata    (prb_wdata),
      .prb_upd_done       (prb_done),
      .prb_upd_rdata      (prb_rdata),
      .prb_upd_rerr       (prb_rerr)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // The engine's side, as jl_upd drives it: a search starts when none runs,
  // and a chain is executed only after a search that found a free way, with
  // no other bucket write in between. The bucket port answers a raised
  // request once.
  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_SEARCH = 2'd1;
  localparam [1:0] PH_FOUND = 2'd2;
  localparam [1:0] PH_EXEC = 2'd3;

  logic [1:0] phase_q;
  logic       prb_done_q;
  logic [87:0] watch_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
    end else begin
      case (phase_q)
        PH_IDLE: if (start) phase_q <= PH_SEARCH;
        PH_SEARCH: if (search_done) phase_q <= found ? PH_FOUND : PH_IDLE;
        PH_FOUND: if (exec) phase_q <= PH_EXEC;
        default: if (exec_done) phase_q <= PH_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    prb_done_q    <= prb_done;
    watch_entry_q <= watch_entry;
  end

  always @(*) begin
    if (start) assume (phase_q == PH_IDLE && root_a_bank != root_b_bank);
    if (exec) assume (phase_q == PH_FOUND);
    if (prb_done) assume (prb_req && !(started_q && prb_done_q));
    if (started_q) assume (watch_entry == watch_entry_q);
    assume (watch_entry[JL_HE_VALID_BIT]);
  end

  // The watched entry: its home buckets from its own key, found the way the
  // table defines it (the lowest set marker bit stands 64 - L above bit 0,
  // and the prefix bits sit above it).
  wire [JL_HE_MARK_W-1:0] watch_marker = watch_entry[JL_HE_MARK_LSB+:JL_HE_MARK_W];
  logic [6:0] watch_stop;
  logic [JL_PFX_W-1:0] watch_prefix;

  always @(*) begin
    watch_stop = 7'd0;
    for (int i = JL_HE_MARK_W - 1; i >= 0; i--) begin
      if (watch_marker[i]) watch_stop = 7'(i);
    end
    for (int i = 0; i < JL_PFX_W; i++) begin
      watch_prefix[i] = watch_marker[i+1] && (7'(i + 1) > watch_stop);
    end
  end

  wire [JL_KEY_W-1:0] watch_key = {watch_entry[JL_HE_FAM_BIT], 7'd64 - watch_stop, watch_prefix};
  wire [JL_HASH_W-1:0] watch_hash;

  jl_h3 #(
      .KEY_W(JL_KEY_W),
      .OUT_W(JL_HASH_W)
  ) u_watch_hash (
      .key (watch_key),
      .seed(SEED),
      .hash(watch_hash)
  );

  wire [JL_HT_BANK_W-1:0] watch_offset_raw = watch_hash[JL_H_HT_OFFSET_LSB+:JL_HT_BANK_W];
  wire [JL_HT_BANK_W-1:0] watch_offset = (watch_offset_raw == '0) ? 3'd1 : watch_offset_raw;
  wire [LOC_W-1:0] home_a = {watch_hash[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W], watch_hash[JL_H_HT_BUCKET_A_LSB+:HT_BUCKET_AW]};
  wire [LOC_W-1:0] home_b = {
    watch_hash[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W] ^ watch_offset, watch_hash[JL_H_HT_BUCKET_B_LSB+:HT_BUCKET_AW]
  };

  // Where the table holds the watched entry. A read returns it exactly in
  // those ways, and every completed write updates the map. After the chain
  // the engine writes the new route, which is not the watched entry, into
  // the final way.
  logic [POSITIONS-1:0] holds_q;
  wire [LOC_W-1:0] port_loc = {prb_bank, prb_bucket};
  wire [LOC_W-1:0] final_loc = {final_bank, final_bucket};

  always @(posedge clk) begin
    if (!rst_n) begin
      holds_q <= holds_start[POSITIONS-1:0];
    end else begin
      if (prb_done && prb_write) holds_q[{port_loc, prb_way}] <= (prb_wdata == watch_entry);
      if (exec_done) holds_q[{final_loc, final_way}] <= 1'b0;
    end
  end

  always @(*) begin
    if (rst_n && prb_done && !prb_write) begin
      for (int w = 0; w < JL_HT_WAYS; w++) begin
        if (holds_q[{port_loc, 2'(w)}]) assume (!prb_rerr[w] && prb_rdata[w*JL_HT_DATA_W+:JL_HT_DATA_W] == watch_entry);
        else assume (prb_rerr[w] || prb_rdata[w*JL_HT_DATA_W+:JL_HT_DATA_W] != watch_entry);
      end
    end
  end

  wire at_home = (holds_q[{home_a, 2'd0}+:JL_HT_WAYS] != '0) || (holds_q[{home_b, 2'd0}+:JL_HT_WAYS] != '0);

  // at home when the search started
  logic home_at_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) home_at_start_q <= 1'b0;
    else if (phase_q == PH_IDLE && start) home_at_start_q <= at_home;
  end

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
`ifndef HANDSHAKE_ONLY
      a_home_kept : assert (!home_at_start_q || at_home);
`endif
      a_write_in_exec : assert (!(prb_req && prb_write) || phase_q == PH_EXEC);
      a_exec_done_in_exec : assert (!exec_done || phase_q == PH_EXEC);
      a_search_done_in_search : assert (!search_done || phase_q == PH_SEARCH);
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_root_read : cover (phase_q == PH_SEARCH && prb_done && home_at_start_q);
      c_appended : cover (phase_q == PH_SEARCH && dut.reloc_count_q == 8'd3);
    end
  end

endmodule

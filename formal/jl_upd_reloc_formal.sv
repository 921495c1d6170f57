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

  // In the cover_exec task the port answers in the first cycle it may, and
  // the ways that do not hold the watched entry read empty. The witness is
  // then the shortest execution (the watched entry moves from a root to its
  // other bucket), and the solver has little data left to choose.
`ifdef EXEC_COVER
  always @(*) begin
    if (rst_n && started_q) assume (prb_done == (prb_req && !prb_done_q));
    if (rst_n && prb_done && !prb_write) begin
      for (int w = 0; w < JL_HT_WAYS; w++) begin
        if (!holds_q[{port_loc, 2'(w)}])
          assume (!prb_rerr[w] && !prb_rdata[w*JL_HT_DATA_W+JL_HE_VALID_BIT]);
      end
    end
  end
`endif

  wire at_home = (holds_q[{home_a, 2'd0}+:JL_HT_WAYS] != '0) || (holds_q[{home_b, 2'd0}+:JL_HT_WAYS] != '0);

  // at home when the search started
  logic home_at_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) home_at_start_q <= 1'b0;
    else if (phase_q == PH_IDLE && start) home_at_start_q <= at_home;
  end

  // Helper invariants for k-induction, proved with the rest. With 16 buckets
  // the search can visit at most 16 nodes, so node invariants cover the
  // first NODES entries and the count is bounded by the set of visited
  // buckets. A bound through distinct locations alone would need a
  // pigeonhole argument, which SAT-based solvers handle badly.
`ifdef HELPERS
  localparam NODES = 1 << LOC_W;
  localparam NODE_MAX = 170;

  localparam [4:0] REL_IDLE = 5'd0;
  localparam [4:0] REL_LOAD = 5'd1;
  localparam [4:0] REL_READ = 5'd2;
  localparam [4:0] REL_CHECK = 5'd3;
  localparam [4:0] REL_NEXT = 5'd10;
  localparam [4:0] REL_SEARCH_END = 5'd11;
  localparam [4:0] REL_STEP_LOAD = 5'd12;
  localparam [4:0] REL_STEP = 5'd13;
  localparam [4:0] REL_MOVE_READ = 5'd14;
  localparam [4:0] REL_MOVE_WRITE = 5'd15;
  localparam [4:0] REL_EXEC_END = 5'd16;

  wire [4:0] state = dut.reloc_state_q;
  wire [7:0] count = dut.reloc_count_q;
  wire [7:0] head = dut.reloc_head_q;
  wire [7:0] read_node = dut.reloc_read_node_q;
  wire [7:0] free_node = dut.reloc_free_node_q;
  wire [1:0] free_way = dut.reloc_free_way_q;
  wire [1:0] step_way = dut.reloc_step_way_q;
  wire [LOC_W-1:0] cur_loc = dut.reloc_cur_loc_q;
  wire [1:0] cur_depth = dut.reloc_cur_depth_q;
  wire [7:0] cur_parent = dut.reloc_cur_parent_q;
  wire [1:0] cur_way = dut.reloc_cur_way_q;
  wire [LOC_W-1:0] port_reg = dut.reloc_port_loc_q;
  wire [351:0] bucket = dut.reloc_bucket_q;
  wire [3:0] bucket_err = dut.reloc_bucket_err_q;

  logic [LOC_W-1:0] node_loc[NODES];
  logic [7:0] node_parent[NODES];
  logic [1:0] node_way[NODES];
  logic [1:0] node_depth[NODES];

  for (genvar n = 0; n < NODES; n++) begin : g_node
    assign node_loc[n] = dut.reloc_node_loc_q[n];
    assign node_parent[n] = dut.reloc_node_parent_q[n];
    assign node_way[n] = dut.reloc_node_way_q[n];
    assign node_depth[n] = dut.reloc_node_depth_q[n];
  end

  // node being moved, which the unit does not keep
  logic [7:0] move_node_q;

  always @(posedge clk) begin
    if (state == REL_STEP_LOAD) move_node_q <= read_node;
  end

  wire search_state = state >= REL_LOAD && state <= REL_SEARCH_END;
  wire exec_state = state >= REL_STEP_LOAD && state <= REL_EXEC_END;
  wire move_state = state == REL_STEP || state == REL_MOVE_READ || state == REL_MOVE_WRITE;
  wire found_held = phase_q == PH_FOUND || (phase_q == PH_SEARCH && dut.reloc_found);

  wire [LOC_W-1:0] head_loc = node_loc[head[LOC_W-1:0]];
  wire [LOC_W-1:0] free_loc = node_loc[free_node[LOC_W-1:0]];
  wire [LOC_W-1:0] read_loc = node_loc[read_node[LOC_W-1:0]];
  wire [LOC_W-1:0] parent_loc = node_loc[cur_parent[LOC_W-1:0]];
  wire [LOC_W-1:0] move_loc = node_loc[move_node_q[LOC_W-1:0]];

  // Way whose content the unit may overwrite next. Until then the watched
  // entry must also be at home somewhere else.
  logic [LOC_W+1:0] pending;

  always @(*) begin
    if (state == REL_STEP_LOAD) pending = {read_loc, step_way};
    else if (move_state) pending = {cur_loc, step_way};
    else pending = {final_loc, final_way};
  end

  wire [POSITIONS-1:0] holds_rest = holds_q & ~(POSITIONS'(1) << pending);
  wire home_rest = (holds_rest[{home_a, 2'd0}+:JL_HT_WAYS] != '0) || (holds_rest[{home_b, 2'd0}+:JL_HT_WAYS] != '0);

  // nodes at or below this index have their source way untouched
  wire [7:0] untouched = (phase_q != PH_EXEC) ? 8'hff : (state == REL_STEP_LOAD) ? read_node : move_node_q;
  wire moves_checked = phase_q == PH_SEARCH || phase_q == PH_FOUND || (phase_q == PH_EXEC && (state == REL_STEP_LOAD || move_state));

  // buckets of the valid nodes
  logic [NODES-1:0] visited;
  logic [7:0] visited_count;

  always @(*) begin
    visited = '0;
    visited_count = '0;
    for (int n = 0; n < NODES; n++) begin
      if (8'(n) < count) visited[node_loc[n]] = 1'b1;
    end
    for (int b = 0; b < NODES; b++) visited_count = visited_count + 8'(visited[b]);
  end

  function automatic logic bucket_matches(input logic [LOC_W-1:0] loc);
    bucket_matches = 1'b1;
    for (int w = 0; w < JL_HT_WAYS; w++) begin
      if (holds_q[{loc, 2'(w)}]) begin
        if (bucket_err[w] || bucket[w*JL_HT_DATA_W+:JL_HT_DATA_W] != watch_entry) bucket_matches = 1'b0;
      end else begin
        if (!bucket_err[w] && bucket[w*JL_HT_DATA_W+:JL_HT_DATA_W] == watch_entry) bucket_matches = 1'b0;
      end
    end
  endfunction

  // phase and unit state
  always @(*) begin
    if (rst_n && started_q) begin
      h_state_range : assert (state <= REL_EXEC_END);
      h_idle : assert (phase_q != PH_IDLE || (state == REL_IDLE && !search_done && !exec_done));
      h_search : assert (phase_q != PH_SEARCH || (search_state || (state == REL_IDLE && search_done)) && !exec_done);
      h_found : assert (phase_q != PH_FOUND || (state == REL_IDLE && dut.reloc_found && !search_done && !exec_done));
      h_exec : assert (phase_q != PH_EXEC || (exec_state || (state == REL_IDLE && exec_done)) && !search_done);
      h_found_late : assert (!(phase_q == PH_SEARCH && dut.reloc_found) || state == REL_SEARCH_END || state == REL_IDLE);
      h_port_read : assert (!(state == REL_READ || state == REL_MOVE_READ) || (prb_req && !prb_write));
      h_port_write : assert (state != REL_MOVE_WRITE || prb_write == prb_req);
      h_port_quiet : assert (state == REL_READ || state == REL_MOVE_READ || state == REL_MOVE_WRITE || (!prb_req && !prb_write));
    end
  end

  // node table
  for (genvar i = 0; i < NODE_MAX; i++) begin : g_valid
    always @(*) begin
      if (rst_n && started_q) h_valid : assert (dut.reloc_node_valid_q[i] == (8'(i) < count));
    end
  end

  always @(*) begin
    if (rst_n && started_q) begin
      h_count : assert (count <= 8'(NODES) && count != 8'd1 && visited_count == count);
      h_count_busy : assert (phase_q == PH_IDLE || count >= 8'd2);
      h_roots : assert (count < 8'd2 || (node_depth[0] == 2'd0 && node_depth[1] == 2'd0));
    end
  end

  for (genvar n = 2; n < NODES; n++) begin : g_tree
    always @(*) begin
      if (rst_n && started_q && 8'(n) < count) begin
        h_parent : assert (node_parent[n] < 8'(n) && node_depth[n] != 2'd0 && node_depth[n] <= dut.reloc_limit_q);
      end
    end

    for (genvar m = 0; m < n; m++) begin : g_pair
      always @(*) begin
        if (rst_n && started_q && 8'(n) < count) begin
          h_distinct : assert (node_loc[m] != node_loc[n]);
          if (moves_checked && node_parent[n] == 8'(m) && 8'(n) <= untouched && holds_q[{node_loc[m], node_way[n]}])
            h_moved_home : assert (node_loc[n] == home_a || node_loc[n] == home_b);
        end
      end
    end
  end

  // search
  always @(*) begin
    if (rst_n && started_q) begin
      if (state >= REL_LOAD && state <= REL_NEXT) h_head : assert (head < count);
      if (state == REL_LOAD) h_load : assert (read_node == head);
      if (state >= REL_READ && state <= REL_NEXT) begin
        h_current : assert (cur_loc == head_loc && cur_depth == node_depth[head[LOC_W-1:0]] && port_reg == cur_loc);
      end
      if (state > REL_CHECK && state < REL_NEXT) h_expand : assert (cur_depth < dut.reloc_limit_q);
      if (state >= REL_CHECK && state <= REL_NEXT) h_bucket_search : assert (bucket_matches(cur_loc));
      if (found_held) begin
        h_free : assert (free_node < count && node_depth[free_node[LOC_W-1:0]] != 2'd0 && !holds_q[{free_loc, free_way}]);
      end
    end
  end

  // execution
  always @(*) begin
    if (rst_n && started_q) begin
      if (state == REL_STEP_LOAD) h_step_node : assert (read_node < count);
      if (move_state) begin
        h_move_node : assert (move_node_q < count && cur_loc == move_loc &&
                              cur_depth == node_depth[move_node_q[LOC_W-1:0]] &&
                              (cur_depth == 2'd0 ||
                               cur_way == node_way[move_node_q[LOC_W-1:0]] &&
                               cur_parent == dut.reloc_node_parent_q[move_node_q] && read_node == cur_parent));
      end
      if (state == REL_MOVE_READ || state == REL_MOVE_WRITE) h_move_depth : assert (cur_depth != 2'd0);
      if (state == REL_MOVE_READ) h_move_read : assert (port_reg == parent_loc);
      if (state == REL_MOVE_WRITE) h_bucket_move : assert (bucket_matches(parent_loc));
      if (state == REL_MOVE_WRITE && prb_req) begin
        h_move_write : assert (port_reg == cur_loc && prb_way == step_way &&
                               prb_wdata == bucket[cur_way*JL_HT_DATA_W+:JL_HT_DATA_W]);
      end
      if (phase_q == PH_EXEC && home_at_start_q) h_pending : assert (home_rest);
    end
  end
`endif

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
`ifdef EXEC_COVER
      c_moved : cover (phase_q == PH_EXEC && prb_done && prb_write && prb_wdata == watch_entry && home_at_start_q);
      c_exec_done : cover (exec_done && home_at_start_q);
`endif
    end
  end

endmodule

// Node table invariants for the jl_upd_reloc miters, bound into the golden copy

// jl_upd starts a search only when none runs, and executes a chain only after
// a search that found a free way. These two are assumed, as in the unit's
// formal harness. Everything else here is asserted and proved with the miter.
module jl_upd_reloc_hold (
    input logic       clk,
    input logic       rst_n,
    input logic       reloc_start,
    input logic       reloc_exec,
    input logic       reloc_search_done,
    input logic       reloc_found,
    input logic       reloc_exec_done,
    input logic       reloc_prb_req,
    input logic [4:0] reloc_state_q,
    input logic [1:0] reloc_limit_q,
    input logic [7:0] reloc_count_q,
    input logic [7:0] reloc_head_q,
    input logic [7:0] reloc_free_node_q,
    input logic [7:0] reloc_read_node_q,
    input logic [1:0] reloc_cur_depth_q,
    input logic [7:0] reloc_cur_parent_q,
    input logic [7:0] reloc_node_parent_q[0:169],
    input logic [1:0] reloc_node_depth_q [0:169]
);

  localparam NODE_MAX = 170;

  localparam [4:0] REL_IDLE = 5'd0;
  localparam [4:0] REL_LOAD = 5'd1;
  localparam [4:0] REL_READ = 5'd2;
  localparam [4:0] REL_CHECK = 5'd3;
  localparam [4:0] REL_DECODE = 5'd4;
  localparam [4:0] REL_APPEND = 5'd9;
  localparam [4:0] REL_NEXT = 5'd10;
  localparam [4:0] REL_SEARCH_END = 5'd11;
  localparam [4:0] REL_STEP_LOAD = 5'd12;
  localparam [4:0] REL_STEP = 5'd13;
  localparam [4:0] REL_MOVE_READ = 5'd14;
  localparam [4:0] REL_MOVE_WRITE = 5'd15;
  localparam [4:0] REL_EXEC_END = 5'd16;

  // caller's phase
  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_SEARCH = 2'd1;
  localparam [1:0] PH_FOUND = 2'd2;
  localparam [1:0] PH_EXEC = 2'd3;

  logic [1:0] hold_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_phase_q <= PH_IDLE;
    end else begin
      case (hold_phase_q)
        PH_IDLE:   if (reloc_start) hold_phase_q <= PH_SEARCH;
        PH_SEARCH: if (reloc_search_done) hold_phase_q <= reloc_found ? PH_FOUND : PH_IDLE;
        PH_FOUND:  if (reloc_exec) hold_phase_q <= PH_EXEC;
        default:   if (reloc_exec_done) hold_phase_q <= PH_IDLE;
      endcase
    end
  end

  always @(*) begin
    if (rst_n && reloc_start) assume (hold_phase_q == PH_IDLE);
    if (rst_n && reloc_exec) assume (hold_phase_q == PH_FOUND);
  end

  // state groups
  wire hold_search = reloc_state_q >= REL_LOAD && reloc_state_q <= REL_NEXT;
  wire hold_loaded = reloc_state_q >= REL_READ && reloc_state_q <= REL_APPEND;
  wire hold_expand = reloc_state_q >= REL_DECODE && reloc_state_q <= REL_APPEND;
  wire hold_exec = reloc_state_q >= REL_STEP_LOAD && reloc_state_q <= REL_EXEC_END;
  wire hold_moving = reloc_state_q == REL_MOVE_READ || reloc_state_q == REL_MOVE_WRITE;

  wire [1:0] hold_head_depth = reloc_node_depth_q[reloc_head_q];

  // engine and caller agree
  always @(*) begin
    if (rst_n) begin
      h_state_known : assert (reloc_state_q <= REL_EXEC_END);
      h_search_phase :
      assert (!(hold_search || reloc_state_q == REL_SEARCH_END) || hold_phase_q == PH_SEARCH);
      h_exec_phase : assert (!hold_exec || hold_phase_q == PH_EXEC);
      h_done_idle :
      assert (!reloc_search_done || (reloc_state_q == REL_IDLE && hold_phase_q == PH_SEARCH));
      h_found_idle :
      assert (hold_phase_q != PH_FOUND || (reloc_state_q == REL_IDLE && reloc_found));
      h_exec_done :
      assert (!reloc_exec_done || (reloc_state_q == REL_IDLE && hold_phase_q == PH_EXEC));
    end
  end

  // search
  always @(*) begin
    if (rst_n) begin
      h_count_max : assert (reloc_count_q <= NODE_MAX && reloc_count_q != 8'd1);
      h_head : assert (!hold_search || (reloc_head_q < reloc_count_q && reloc_count_q >= 2));
      h_load_node : assert (reloc_state_q != REL_LOAD || reloc_read_node_q == reloc_head_q);
      h_head_depth : assert (!hold_loaded || reloc_cur_depth_q == hold_head_depth);
      h_expand_depth : assert (!hold_expand || reloc_cur_depth_q != reloc_limit_q);
      h_roots :
      assert (reloc_count_q < 2 || (reloc_node_depth_q[0] == 2'd0 && reloc_node_depth_q[1] == 2'd0));
      h_found_node :
      assert (!reloc_found || (reloc_free_node_q >= 2 && reloc_free_node_q < reloc_count_q));
    end
  end

  // Every node past the roots points back to an earlier node and lies within
  // the depth limit.
  genvar node_g;
  generate
    for (node_g = 2; node_g < NODE_MAX; node_g = node_g + 1) begin : g_node
      always @(*) begin
        if (rst_n && node_g < reloc_count_q) begin
          h_parent : assert (reloc_node_parent_q[node_g] < node_g);
          h_depth :
          assert (reloc_node_depth_q[node_g] != 2'd0 && reloc_node_depth_q[node_g] <= reloc_limit_q);
        end
      end
    end
  endgenerate

  // execution
  always @(*) begin
    if (rst_n) begin
      h_step_load : assert (reloc_state_q != REL_STEP_LOAD || reloc_read_node_q < reloc_count_q);
      h_step_node : assert (reloc_state_q != REL_STEP || reloc_read_node_q == reloc_cur_parent_q);
      h_step_parent :
      assert (!(reloc_state_q == REL_STEP || hold_moving) || reloc_cur_depth_q == 2'd0 ||
                              reloc_cur_parent_q < reloc_count_q);
      h_moving : assert (!hold_moving || reloc_cur_depth_q != 2'd0);
      h_request : assert (!reloc_prb_req || reloc_state_q == REL_READ || hold_moving);
    end
  end

endmodule

bind jl_upd_reloc jl_upd_reloc_hold u_reloc_hold (.*);

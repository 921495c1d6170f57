// Cuckoo relocation for an insert whose two buckets are full. The search reads
// buckets breadth first from the two roots, follows every clean entry to its
// other bucket, and keeps each visited bucket once in a small node table with
// its parent, until a bucket with a free way turns up. Execution then walks
// the parent pointers back from that bucket, copying each entry into the way
// freed before it, so an entry is in one of its buckets at every write.
module jl_upd_reloc #(
    parameter HT_BUCKET_AW = 14
) (
    input wire clk,
    input wire rst_n,

    // search
    input  wire                    reloc_start,
    input  wire [             2:0] reloc_root_a_bank,
    input  wire [HT_BUCKET_AW-1:0] reloc_root_a_bucket,
    input  wire [             2:0] reloc_root_b_bank,
    input  wire [HT_BUCKET_AW-1:0] reloc_root_b_bucket,
    input  wire [             1:0] reloc_limit,
    input  wire [          6263:0] reloc_seed,
    output reg                     reloc_search_done,
    output reg                     reloc_found,
    output reg  [             1:0] reloc_moves,

    // chain execution
    input  wire                    reloc_exec,
    output reg                     reloc_exec_done,
    output wire [             2:0] reloc_final_bank,
    output wire [HT_BUCKET_AW-1:0] reloc_final_bucket,
    output reg  [             1:0] reloc_final_way,

    // bucket port
    output reg                     reloc_prb_req,
    output reg                     reloc_prb_write,
    output wire [             2:0] reloc_prb_bank,
    output wire [HT_BUCKET_AW-1:0] reloc_prb_bucket,
    output reg  [             1:0] reloc_prb_way,
    output reg  [            87:0] reloc_prb_wdata,
    input  wire                    prb_upd_done,
    input  wire [           351:0] prb_upd_rdata,
    input  wire [             3:0] prb_upd_rerr
);

  // verilator lint_off UNUSEDPARAM
  // the shared include carries every unit's constants
  `include "jl_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam LOC_W = JL_HT_BANK_W + HT_BUCKET_AW;
  localparam NODE_MAX = 170;
  localparam NODE_W = 8;
  localparam DEPTH_W = 2;
  localparam [NODE_W-1:0] NODE_FULL = NODE_MAX;
  localparam MARK_GROUP = 8;

  localparam [4:0] REL_IDLE = 5'd0;
  localparam [4:0] REL_LOAD = 5'd1;
  localparam [4:0] REL_READ = 5'd2;
  localparam [4:0] REL_CHECK = 5'd3;
  localparam [4:0] REL_DECODE = 5'd4;
  localparam [4:0] REL_KEY = 5'd5;
  localparam [4:0] REL_HASH = 5'd6;
  localparam [4:0] REL_OTHER = 5'd7;
  localparam [4:0] REL_DUP = 5'd8;
  localparam [4:0] REL_APPEND = 5'd9;
  localparam [4:0] REL_NEXT = 5'd10;
  localparam [4:0] REL_SEARCH_END = 5'd11;
  localparam [4:0] REL_STEP_LOAD = 5'd12;
  localparam [4:0] REL_STEP = 5'd13;
  localparam [4:0] REL_MOVE_READ = 5'd14;
  localparam [4:0] REL_MOVE_WRITE = 5'd15;
  localparam [4:0] REL_EXEC_END = 5'd16;

  // node table
  reg     [                  LOC_W-1:0] reloc_node_loc_q   [0:NODE_MAX-1];
  reg     [                 NODE_W-1:0] reloc_node_parent_q[0:NODE_MAX-1];
  reg     [            JL_HT_WAY_W-1:0] reloc_node_way_q   [0:NODE_MAX-1];
  reg     [                DEPTH_W-1:0] reloc_node_depth_q [0:NODE_MAX-1];
  reg     [               NODE_MAX-1:0] reloc_node_valid_q;
  reg     [                 NODE_W-1:0] reloc_count_q;
  reg     [                 NODE_W-1:0] reloc_head_q;

  reg     [                        4:0] reloc_state_q;
  reg     [                DEPTH_W-1:0] reloc_limit_q;
  reg     [                  LOC_W-1:0] reloc_cur_loc_q;
  reg     [                DEPTH_W-1:0] reloc_cur_depth_q;
  reg     [                 NODE_W-1:0] reloc_cur_parent_q;
  reg     [            JL_HT_WAY_W-1:0] reloc_cur_way_q;
  reg     [                  LOC_W-1:0] reloc_port_loc_q;
  reg     [JL_HT_WAYS*JL_HT_DATA_W-1:0] reloc_bucket_q;
  reg     [             JL_HT_WAYS-1:0] reloc_bucket_err_q;
  reg     [            JL_HT_WAY_W-1:0] reloc_way_q;
  reg     [            JL_HT_WAY_W-1:0] reloc_way_d;
  reg     [                 NODE_W-1:0] reloc_free_node_q;
  reg     [            JL_HT_WAY_W-1:0] reloc_free_way_q;
  reg     [                 NODE_W-1:0] reloc_read_node_q;
  reg     [                  LOC_W-1:0] reloc_read_loc;
  reg     [                 NODE_W-1:0] reloc_read_parent;
  reg     [            JL_HT_WAY_W-1:0] reloc_read_way;
  reg     [                DEPTH_W-1:0] reloc_read_depth;
  reg     [            JL_HT_WAY_W-1:0] reloc_step_way_q;
  reg     [                  LOC_W-1:0] reloc_final_loc_q;

  // entry decode pipeline
  reg     [JL_HT_WAYS*JL_HE_MARK_W-1:0] reloc_group_or;
  reg                                   reloc_group_acc;
  reg     [           JL_HE_MARK_W-1:0] reloc_marker_q;
  reg     [           JL_HE_MARK_W-1:0] reloc_group_or_q;
  reg     [           JL_HE_MARK_W-1:0] reloc_marker_or;
  reg                                   reloc_below;
  reg     [               JL_PFX_W-1:0] reloc_prefix_s1;
  reg     [           JL_HE_MARK_W-1:0] reloc_stop_s1;
  reg                                   reloc_family_s1;
  reg     [               JL_LEN_W-1:0] reloc_stop_pos;
  reg     [               JL_KEY_W-1:0] reloc_key_s2;
  wire    [              JL_HASH_W-1:0] reloc_hash;
  // verilator lint_off UNUSEDSIGNAL
  // the filter part of the hash is not needed here
  reg     [              JL_HASH_W-1:0] reloc_hash_s3;
  // verilator lint_on UNUSEDSIGNAL
  reg     [                  LOC_W-1:0] reloc_loc_a;
  reg     [                  LOC_W-1:0] reloc_loc_b;
  reg     [           JL_HT_BANK_W-1:0] reloc_offset;
  reg     [                  LOC_W-1:0] reloc_cand_s4;
  reg                                   reloc_cand_ok_s4;
  reg     [               NODE_MAX-1:0] reloc_dup_s5;
  reg     [             JL_HT_WAYS-1:0] reloc_free;
  reg     [            JL_HT_WAY_W-1:0] reloc_free_way;
  integer                               index;

  // free ways: empty and readable
  always @(*) begin
    reloc_free     = {JL_HT_WAYS{1'b0}};
    reloc_free_way = {JL_HT_WAY_W{1'b0}};
    for (index = 0; index < JL_HT_WAYS; index = index + 1) begin
      reloc_free[index] = !reloc_bucket_q[index*JL_HT_DATA_W+JL_HE_VALID_BIT] && !reloc_bucket_err_q[index];
    end
    for (index = JL_HT_WAYS - 1; index >= 0; index = index - 1) begin
      if (reloc_free[index]) begin
        reloc_free_way = index[JL_HT_WAY_W-1:0];
      end
    end
  end

  // way of the next cycle
  always @(*) begin
    case (reloc_state_q)
      REL_CHECK:  reloc_way_d = {JL_HT_WAY_W{1'b0}};
      REL_APPEND: reloc_way_d = reloc_way_q + 1'b1;
      default:    reloc_way_d = reloc_way_q;
    endcase
  end

  // Key from the marker: the lowest set bit is the stop bit at 64 - L. The
  // running OR of the marker bits is split in two. The OR inside each group
  // of MARK_GROUP bits is taken from the bucket, which holds still from
  // REL_CHECK to the last REL_APPEND, and registered with the marker for the
  // way of the next REL_DECODE. REL_DECODE then adds the groups below.
  always @(*) begin
    reloc_group_acc = 1'b0;
    for (index = 0; index < JL_HT_WAYS * JL_HE_MARK_W; index = index + 1) begin
      if (index % JL_HE_MARK_W % MARK_GROUP == 0) begin
        reloc_group_acc = 1'b0;
      end
      reloc_group_acc = reloc_group_acc |
          reloc_bucket_q[(index/JL_HE_MARK_W)*JL_HT_DATA_W+JL_HE_MARK_LSB+index%JL_HE_MARK_W];
      reloc_group_or[index] = reloc_group_acc;
    end
  end

  always @(posedge clk) begin
    reloc_marker_q   <= reloc_bucket_q[reloc_way_d*JL_HT_DATA_W+JL_HE_MARK_LSB+:JL_HE_MARK_W];
    reloc_group_or_q <= reloc_group_or[reloc_way_d*JL_HE_MARK_W+:JL_HE_MARK_W];
  end

  always @(*) begin
    reloc_below = 1'b0;
    for (index = 0; index < JL_HE_MARK_W; index = index + 1) begin
      if (index % MARK_GROUP == 0 && index != 0) begin
        reloc_below = reloc_below | reloc_group_or_q[index-1];
      end
      reloc_marker_or[index] = reloc_group_or_q[index] | reloc_below;
    end
  end

  always @(posedge clk) begin
    reloc_prefix_s1 <= reloc_marker_q[JL_HE_MARK_W-1:1] & reloc_marker_or[JL_HE_MARK_W-2:0];
    reloc_stop_s1   <= reloc_marker_q & ~(reloc_marker_or << 1);
    reloc_family_s1 <= reloc_bucket_q[reloc_way_q*JL_HT_DATA_W+JL_HE_FAM_BIT];
  end

  always @(*) begin
    reloc_stop_pos = {JL_LEN_W{1'b0}};
    for (index = 0; index < JL_HE_MARK_W; index = index + 1) begin
      reloc_stop_pos = reloc_stop_pos | ({JL_LEN_W{reloc_stop_s1[index]}} & index[JL_LEN_W-1:0]);
    end
  end

  always @(posedge clk) begin
    reloc_key_s2 <= {reloc_family_s1, 7'd64 - reloc_stop_pos, reloc_prefix_s1};
  end

  jl_h3 #(
      .KEY_W(JL_KEY_W),
      .OUT_W(JL_HASH_W)
  ) u_h3 (
      .key (reloc_key_s2),
      .seed(reloc_seed),
      .hash(reloc_hash)
  );

  always @(posedge clk) begin
    reloc_hash_s3 <= reloc_hash;
  end

  // the other bucket of the entry
  always @(*) begin
    reloc_offset = reloc_hash_s3[JL_H_HT_OFFSET_LSB+:JL_HT_BANK_W];
    if (reloc_offset == {JL_HT_BANK_W{1'b0}}) begin
      reloc_offset = {{(JL_HT_BANK_W - 1) {1'b0}}, 1'b1};
    end
    reloc_loc_a = {
      reloc_hash_s3[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W],
      reloc_hash_s3[JL_H_HT_BUCKET_A_LSB+:HT_BUCKET_AW]
    };
    reloc_loc_b = {
      reloc_hash_s3[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W] ^ reloc_offset,
      reloc_hash_s3[JL_H_HT_BUCKET_B_LSB+:HT_BUCKET_AW]
    };
  end

  // an entry that sits in neither of its buckets is left where it is
  always @(posedge clk) begin
    if (reloc_loc_a == reloc_cur_loc_q) begin
      reloc_cand_s4    <= reloc_loc_b;
      reloc_cand_ok_s4 <= 1'b1;
    end else begin
      reloc_cand_s4    <= reloc_loc_a;
      reloc_cand_ok_s4 <= (reloc_loc_b == reloc_cur_loc_q);
    end
  end

  // visited check against every node, reduced the next cycle
  always @(posedge clk) begin
    for (index = 0; index < NODE_MAX; index = index + 1) begin
      reloc_dup_s5[index] <= reloc_node_valid_q[index] && (reloc_node_loc_q[index] == reloc_cand_s4);
    end
  end

  // search and execution
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reloc_state_q      <= REL_IDLE;
      reloc_node_valid_q <= {NODE_MAX{1'b0}};
      reloc_count_q      <= {NODE_W{1'b0}};
      reloc_head_q       <= {NODE_W{1'b0}};
      reloc_limit_q      <= {DEPTH_W{1'b0}};
      reloc_way_q        <= {JL_HT_WAY_W{1'b0}};
      reloc_search_done  <= 1'b0;
      reloc_exec_done    <= 1'b0;
      reloc_found        <= 1'b0;
      reloc_moves        <= {DEPTH_W{1'b0}};
      reloc_prb_req      <= 1'b0;
      reloc_prb_write    <= 1'b0;
      reloc_free_node_q  <= {NODE_W{1'b0}};
      reloc_free_way_q   <= {JL_HT_WAY_W{1'b0}};
      reloc_step_way_q   <= {JL_HT_WAY_W{1'b0}};
      reloc_read_node_q  <= {NODE_W{1'b0}};
    end else begin
      reloc_search_done <= 1'b0;
      reloc_exec_done   <= 1'b0;
      reloc_way_q       <= reloc_way_d;
      case (reloc_state_q)
        REL_IDLE: begin
          if (reloc_start) begin
            reloc_node_valid_q <= {{(NODE_MAX - 2) {1'b0}}, 2'b11};
            reloc_count_q      <= 8'd2;
            reloc_head_q       <= {NODE_W{1'b0}};
            reloc_read_node_q  <= {NODE_W{1'b0}};
            reloc_limit_q      <= reloc_limit;
            reloc_found        <= 1'b0;
            reloc_moves        <= {DEPTH_W{1'b0}};
            reloc_state_q      <= REL_LOAD;
          end else if (reloc_exec) begin
            reloc_step_way_q  <= reloc_free_way_q;
            reloc_read_node_q <= reloc_free_node_q;
            reloc_state_q     <= REL_STEP_LOAD;
          end
        end

        REL_LOAD: begin
          reloc_prb_req   <= 1'b1;
          reloc_prb_write <= 1'b0;
          reloc_state_q   <= REL_READ;
        end

        REL_READ: begin
          if (prb_upd_done) begin
            reloc_prb_req <= 1'b0;
            reloc_state_q <= REL_CHECK;
          end
        end

        REL_CHECK: begin
          if (reloc_cur_depth_q != {DEPTH_W{1'b0}} && reloc_free != {JL_HT_WAYS{1'b0}}) begin
            reloc_found       <= 1'b1;
            reloc_moves       <= reloc_cur_depth_q;
            reloc_free_node_q <= reloc_head_q;
            reloc_free_way_q  <= reloc_free_way;
            reloc_state_q     <= REL_SEARCH_END;
          end else if (reloc_cur_depth_q == reloc_limit_q) begin
            reloc_state_q <= REL_NEXT;
          end else begin
            reloc_state_q <= REL_DECODE;
          end
        end

        REL_DECODE: begin
          reloc_state_q <= REL_KEY;
        end

        REL_KEY: begin
          reloc_state_q <= REL_HASH;
        end

        REL_HASH: begin
          reloc_state_q <= REL_OTHER;
        end

        REL_OTHER: begin
          reloc_state_q <= REL_DUP;
        end

        REL_DUP: begin
          reloc_state_q <= REL_APPEND;
        end

        REL_APPEND: begin
          if (reloc_bucket_q[reloc_way_q*JL_HT_DATA_W+JL_HE_VALID_BIT] &&
              !reloc_bucket_err_q[reloc_way_q] && reloc_cand_ok_s4 &&
              reloc_dup_s5 == {NODE_MAX{1'b0}} && reloc_count_q != NODE_FULL) begin
            reloc_node_valid_q[reloc_count_q] <= 1'b1;
            reloc_count_q                     <= reloc_count_q + 1'b1;
          end
          if (reloc_way_q == JL_HT_WAYS[JL_HT_WAY_W-1:0] - 1'b1) begin
            reloc_state_q <= REL_NEXT;
          end else begin
            reloc_state_q <= REL_DECODE;
          end
        end

        REL_NEXT: begin
          if (reloc_head_q + 1'b1 == reloc_count_q) begin
            reloc_state_q <= REL_SEARCH_END;
          end else begin
            reloc_head_q      <= reloc_head_q + 1'b1;
            reloc_read_node_q <= reloc_head_q + 1'b1;
            reloc_state_q     <= REL_LOAD;
          end
        end

        REL_SEARCH_END: begin
          reloc_search_done <= 1'b1;
          reloc_state_q     <= REL_IDLE;
        end

        REL_STEP_LOAD: begin
          reloc_read_node_q <= reloc_read_parent;
          reloc_state_q     <= REL_STEP;
        end

        REL_STEP: begin
          if (reloc_cur_depth_q == {DEPTH_W{1'b0}}) begin
            reloc_state_q <= REL_EXEC_END;
          end else begin
            reloc_prb_req   <= 1'b1;
            reloc_prb_write <= 1'b0;
            reloc_state_q   <= REL_MOVE_READ;
          end
        end

        REL_MOVE_READ: begin
          if (prb_upd_done) begin
            reloc_prb_req <= 1'b0;
            reloc_state_q <= REL_MOVE_WRITE;
          end
        end

        REL_MOVE_WRITE: begin
          if (!reloc_prb_req) begin
            reloc_prb_req   <= 1'b1;
            reloc_prb_write <= 1'b1;
          end else if (prb_upd_done) begin
            reloc_prb_req     <= 1'b0;
            reloc_prb_write   <= 1'b0;
            reloc_step_way_q  <= reloc_cur_way_q;
            reloc_read_node_q <= reloc_cur_parent_q;
            reloc_state_q     <= REL_STEP_LOAD;
          end
        end

        default: begin
          reloc_exec_done <= 1'b1;
          reloc_state_q   <= REL_IDLE;
        end
      endcase
    end
  end

  // node table contents
  always @(posedge clk) begin
    if (reloc_state_q == REL_IDLE && reloc_start) begin
      reloc_node_loc_q[0]   <= {reloc_root_a_bank, reloc_root_a_bucket};
      reloc_node_depth_q[0] <= {DEPTH_W{1'b0}};
      reloc_node_loc_q[1]   <= {reloc_root_b_bank, reloc_root_b_bucket};
      reloc_node_depth_q[1] <= {DEPTH_W{1'b0}};
    end else if (reloc_state_q == REL_APPEND && reloc_count_q != NODE_FULL) begin
      reloc_node_loc_q[reloc_count_q]    <= reloc_cand_s4;
      reloc_node_parent_q[reloc_count_q] <= reloc_head_q;
      reloc_node_way_q[reloc_count_q]    <= reloc_way_q;
      reloc_node_depth_q[reloc_count_q]  <= reloc_cur_depth_q + 1'b1;
    end
  end

  // One table read port. The index is registered by every transition into
  // REL_LOAD (head), REL_STEP_LOAD (step node) and REL_STEP (parent), so no
  // state decode sits ahead of the read. The read is an indexed select rather
  // than a compare per node, which gives a shallower tree from the index
  // register back to itself. The select covers every index value, and the
  // entries past the table are tied to zero, so no read leaves the arrays.
  localparam NODE_SPAN = 1 << NODE_W;
  localparam ENTRY_W = LOC_W + NODE_W + JL_HT_WAY_W + DEPTH_W;

  wire [ENTRY_W-1:0] reloc_node_entry[0:NODE_SPAN-1];

  genvar node_g;
  generate
    for (node_g = 0; node_g < NODE_SPAN; node_g = node_g + 1) begin : g_node_entry
      if (node_g < NODE_MAX) begin : g_table
        assign reloc_node_entry[node_g] = {
          reloc_node_loc_q[node_g],
          reloc_node_parent_q[node_g],
          reloc_node_way_q[node_g],
          reloc_node_depth_q[node_g]
        };
      end else begin : g_past
        assign reloc_node_entry[node_g] = {ENTRY_W{1'b0}};
      end
    end
  endgenerate

  always @(*) begin
    {reloc_read_loc, reloc_read_parent, reloc_read_way, reloc_read_depth} = reloc_node_entry[reloc_read_node_q];
  end

  // node and bucket registers
  always @(posedge clk) begin
    if (reloc_state_q == REL_LOAD) begin
      reloc_cur_loc_q   <= reloc_read_loc;
      reloc_cur_depth_q <= reloc_read_depth;
      reloc_port_loc_q  <= reloc_read_loc;
    end else if (reloc_state_q == REL_STEP_LOAD) begin
      reloc_cur_loc_q    <= reloc_read_loc;
      reloc_cur_depth_q  <= reloc_read_depth;
      reloc_cur_parent_q <= reloc_read_parent;
      reloc_cur_way_q    <= reloc_read_way;
    end
    if (reloc_state_q == REL_STEP) begin
      reloc_port_loc_q <= reloc_read_loc;
    end
    if ((reloc_state_q == REL_READ || reloc_state_q == REL_MOVE_READ) && prb_upd_done) begin
      reloc_bucket_q     <= prb_upd_rdata;
      reloc_bucket_err_q <= prb_upd_rerr;
    end
    if (reloc_state_q == REL_MOVE_WRITE && !reloc_prb_req) begin
      reloc_port_loc_q <= reloc_cur_loc_q;
      reloc_prb_way    <= reloc_step_way_q;
      reloc_prb_wdata  <= reloc_bucket_q[reloc_cur_way_q*JL_HT_DATA_W+:JL_HT_DATA_W];
    end
    if (reloc_state_q == REL_STEP && reloc_cur_depth_q == {DEPTH_W{1'b0}}) begin
      reloc_final_loc_q <= reloc_cur_loc_q;
      reloc_final_way   <= reloc_step_way_q;
    end
  end

  assign reloc_prb_bank     = reloc_port_loc_q[LOC_W-1:HT_BUCKET_AW];
  assign reloc_prb_bucket   = reloc_port_loc_q[HT_BUCKET_AW-1:0];
  assign reloc_final_bank   = reloc_final_loc_q[LOC_W-1:HT_BUCKET_AW];
  assign reloc_final_bucket = reloc_final_loc_q[HT_BUCKET_AW-1:0];

endmodule

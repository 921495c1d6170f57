// Request fields of the engine's three ports. Each field register loads
// while its request is low and holds while it is high, so a request keeps
// its fields until its done. The relocation unit drives the bucket port
// itself during its search and its moves.
module jl_upd_port #(
    parameter BF_WORD_AW   = 12,
    parameter HT_BUCKET_AW = 14
) (
    input wire clk,

    // sequencer
    input wire [4:0] upd_state_q,
    input wire       upd_prb_req_q,
    input wire       upd_prb_write_q,
    input wire       upd_bf_wr_req,
    input wire       upd_idx_op_req,
    input wire       upd_cover_valid_q,

    // command
    input wire                    upd_insert,
    input wire                    upd_delete,
    input wire                    upd_modify,
    input wire                    upd_family_q,
    input wire [             4:0] upd_short_len,
    input wire [            19:0] upd_nh_q,
    input wire [            15:0] upd_top16,
    input wire [             5:0] upd_lidx_q,
    input wire [            16:0] upd_walk_count_q,
    input wire [             2:0] upd_loc_bank_q,
    input wire [HT_BUCKET_AW-1:0] upd_loc_bucket,

    // locations and data
    input wire [             2:0] upd_bank_a_q,
    input wire [HT_BUCKET_AW-1:0] upd_bucket_a_q,
    input wire [             2:0] upd_bank_b_q,
    input wire [HT_BUCKET_AW-1:0] upd_bucket_b_q,
    input wire [             2:0] upd_target_bank_q,
    input wire [HT_BUCKET_AW-1:0] upd_target_bucket_q,
    input wire [             1:0] upd_target_way_q,
    input wire [            64:0] upd_marker_q,
    input wire [             4:0] upd_cover_found_len_q,
    input wire [            19:0] upd_cover_nh_q,
    input wire [             4:0] upd_bf_bank_q,
    input wire [  BF_WORD_AW-1:0] upd_bf_word_q,
    input wire [            63:0] upd_word_s3,
    input wire [            47:0] upd_fix_mask,

    // relocation
    input wire                    upd_reloc_prb_req,
    input wire                    upd_reloc_prb_write,
    input wire [             2:0] upd_reloc_prb_bank,
    input wire [HT_BUCKET_AW-1:0] upd_reloc_prb_bucket,
    input wire [             1:0] upd_reloc_prb_way,
    input wire [            87:0] upd_reloc_prb_wdata,

    // bucket port
    output wire                    upd_prb_req,
    output wire                    upd_prb_write,
    output wire [             2:0] upd_prb_bank,
    output wire [HT_BUCKET_AW-1:0] upd_prb_bucket,
    output wire [             1:0] upd_prb_way,
    output wire [            87:0] upd_prb_wdata,

    // filter port
    output reg [           4:0] upd_bf_wr_bank,
    output reg [BF_WORD_AW-1:0] upd_bf_wr_word,
    output reg [          63:0] upd_bf_wr_data,

    // index port
    output reg [ 2:0] upd_idx_op_code,
    output reg        upd_idx_op_family,
    output reg [15:0] upd_idx_op_top16,
    output reg [16:0] upd_idx_op_count,
    output reg [ 4:0] upd_idx_op_len,
    output reg [19:0] upd_idx_op_nh,
    output reg        upd_idx_op_cover_valid,
    output reg [ 4:0] upd_idx_op_cover_len,
    output reg [19:0] upd_idx_op_cover_nh,
    output reg [ 5:0] upd_idx_op_mask_idx,
    output reg [47:0] upd_idx_op_mask
);

  // verilator lint_off UNUSEDPARAM
  // the shared includes carry every unit's constants and every state
  `include "jl_defs.vh"
  `include "jl_upd_states.vh"
  // verilator lint_on UNUSEDPARAM

  reg  [JL_HT_BANK_W-1:0] upd_prb_bank_q;
  reg  [HT_BUCKET_AW-1:0] upd_prb_bucket_q;
  reg  [ JL_HT_WAY_W-1:0] upd_prb_way_q;
  reg  [JL_HT_DATA_W-1:0] upd_prb_wdata_q;
  wire                    upd_reloc_owner;

  // bucket port fields, loaded while the request is down
  always @(posedge clk) begin
    if (!upd_prb_req_q) begin
      case (upd_state_q)
        ST_READ_A: begin
          upd_prb_bank_q   <= upd_bank_a_q;
          upd_prb_bucket_q <= upd_bucket_a_q;
        end
        ST_READ_B: begin
          upd_prb_bank_q   <= upd_bank_b_q;
          upd_prb_bucket_q <= upd_bucket_b_q;
        end
        ST_CLEAR_READ: begin
          upd_prb_bank_q   <= upd_loc_bank_q;
          upd_prb_bucket_q <= upd_loc_bucket;
        end
        default: begin
          upd_prb_bank_q   <= upd_target_bank_q;
          upd_prb_bucket_q <= upd_target_bucket_q;
        end
      endcase
      upd_prb_way_q <= upd_target_way_q;
      if (upd_insert || upd_modify) begin
        upd_prb_wdata_q <= {1'b0, upd_nh_q, upd_marker_q, upd_family_q, 1'b1};
      end else begin
        upd_prb_wdata_q <= {JL_HT_DATA_W{1'b0}};
      end
    end
  end

  // filter port fields
  always @(posedge clk) begin
    if (!upd_bf_wr_req) begin
      upd_bf_wr_bank <= upd_bf_bank_q;
      upd_bf_wr_word <= upd_bf_word_q;
      upd_bf_wr_data <= upd_word_s3;
    end
  end

  // index port fields
  always @(posedge clk) begin
    if (!upd_idx_op_req) begin
      case (upd_state_q)
        ST_FIX_CHECK: upd_idx_op_code <= JL_IOP_CHECK;
        ST_FIX_WRITE: upd_idx_op_code <= JL_IOP_WRITE;
        ST_MASK: upd_idx_op_code <= upd_insert ? JL_IOP_MASK_SET : JL_IOP_MASK_CLR;
        ST_WALK: upd_idx_op_code <= upd_insert ? JL_IOP_SHORT_INS : (upd_delete ? JL_IOP_SHORT_DEL : JL_IOP_SHORT_MOD);
        default: upd_idx_op_code <= JL_IOP_INIT;
      endcase
      upd_idx_op_family      <= upd_family_q;
      upd_idx_op_top16       <= upd_top16;
      upd_idx_op_count       <= upd_walk_count_q;
      upd_idx_op_len         <= upd_short_len;
      upd_idx_op_nh          <= upd_nh_q;
      upd_idx_op_cover_valid <= upd_cover_valid_q;
      upd_idx_op_cover_len   <= upd_cover_found_len_q;
      upd_idx_op_cover_nh    <= upd_cover_nh_q;
      upd_idx_op_mask_idx    <= upd_lidx_q;
      upd_idx_op_mask        <= upd_fix_mask;
    end
  end

  // the relocation unit owns the bucket port while it runs
  assign upd_reloc_owner = (upd_state_q == ST_RELOC_SEARCH) || (upd_state_q == ST_RELOC_EXEC);
  assign upd_prb_req     = upd_reloc_owner ? upd_reloc_prb_req : upd_prb_req_q;
  assign upd_prb_write   = upd_reloc_owner ? upd_reloc_prb_write : upd_prb_write_q;
  assign upd_prb_bank    = upd_reloc_owner ? upd_reloc_prb_bank : upd_prb_bank_q;
  assign upd_prb_bucket  = upd_reloc_owner ? upd_reloc_prb_bucket : upd_prb_bucket_q;
  assign upd_prb_way     = upd_reloc_owner ? upd_reloc_prb_way : upd_prb_way_q;
  assign upd_prb_wdata   = upd_reloc_owner ? upd_reloc_prb_wdata : upd_prb_wdata_q;

endmodule

// Lookup intake. A request is accepted when fewer than LKP_LIMIT lookups
// are in flight, enough probe-work credits and enough jl_bf query and entry
// credits are free, and the cycle is not held for the index engine. In the
// cycle after acceptance (s1) we allocate the slot in jl_rob and read the
// index, and over s2 to s4 one prefix-XOR network over the seed rows gives
// the filter hash of every candidate length, so the descriptor reaches jl_bf
// together with the index result. Beside it we tell jl_bf at which lengths
// the lookup repeats the one accepted before it, with no engine write
// request in between.
module jl_req (
    input wire clk,
    input wire rst_n,

    input  wire         s_lkp_tvalid,
    output wire         s_lkp_tready,
    input  wire [159:0] s_lkp_tdata,

    input wire               csr_lkp_enable,
    input wire [(72*87)-1:0] csr_seed,
    input wire [        7:0] csr_write_share,
    input wire [       10:0] csr_probe_pool,
    input wire [        7:0] csr_lkp_limit,

    output wire        req_rob_alloc_valid,
    output wire [ 6:0] req_rob_alloc_slot,
    output wire [15:0] req_rob_alloc_tag,
    output wire        req_rob_alloc_family,
    input  wire        rob_req_free_valid,

    input wire [6:0] bf_req_pcredit_ret,
    input wire [7:0] prb_req_pcredit_ret,
    input wire [8:0] bf_req_qcredit_ret,
    input wire [3:0] bf_req_ecredit_ret,

    output wire        req_idx_rd_valid,
    output wire        req_idx_rd_family,
    output wire [15:0] req_idx_rd_top16,
    input  wire        idx_req_hold_req,

    input wire upd_idx_op_req,
    input wire upd_bf_wr_req,
    input wire upd_bf_init_req,
    input wire upd_prb_req,
    input wire upd_prb_write,
    input wire upd_prb_init_req,

    output wire               req_bf_valid,
    output wire [        6:0] req_bf_slot,
    output wire               req_bf_family,
    output wire [       63:0] req_bf_prefix,
    output wire [(48*53)-1:0] req_bf_hash,
    output wire [       47:0] req_bf_same,

    output wire req_stat_accept,
    output wire req_stat_hold,
    output wire req_stat_stall_slot,
    output wire req_stat_stall_credit,
    output wire req_stat_stall_buf
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HW = JL_H_BF_W;
  localparam GROUP = 16;
  localparam CNT_W = 8;
  localparam QFREE_W = 10;
  localparam QRET_W = 9;
  localparam EFREE_W = JL_BF_RA_AW + 1;
  localparam ERET_W = 4;
  localparam [QFREE_W-1:0] QCREDITS = JL_BF_QCREDITS;
  localparam [QFREE_W-1:0] QCREDIT_MIN = JL_BF_QCREDIT_MIN;
  localparam [QFREE_W-1:0] QRESERVE_V4 = JL_BF_QRESERVE_V4;
  localparam [QFREE_W-1:0] QRESERVE_V6 = JL_BF_QRESERVE_V6;
  localparam [EFREE_W-1:0] ECREDITS = JL_BF_ECREDITS;
  localparam [EFREE_W-1:0] ECREDIT_MIN = JL_BF_ECREDIT_MIN;
  localparam [EFREE_W-1:0] ERESERVE_V4 = JL_BF_ERESERVE_V4;
  localparam [EFREE_W-1:0] ERESERVE_V6 = JL_BF_ERESERVE_V6;
  localparam OUT_W = JL_POOL_W + 1;
  localparam HEAD_W = OUT_W + 2;
  localparam RET_W = 9;
  localparam [OUT_W-1:0] RESERVE_V4 = JL_NLONG_V4;
  localparam [OUT_W-1:0] RESERVE_V6 = JL_NLONG;
  localparam [7:0] SHARE_MIN = 8'd2;
  localparam [7:0] SINCE_MAX = 8'd255;

  // request fields
  wire                in_family = s_lkp_tdata[JL_REQ_FAM_BIT];
  wire [JL_TAG_W-1:0] in_tag = s_lkp_tdata[JL_REQ_TAG_LSB+:JL_TAG_W];
  wire [JL_PFX_W-1:0] in_prefix;

  assign in_prefix = in_family ? s_lkp_tdata[JL_REQ_ADDR_LSB+64+:JL_PFX_W]
                               : {s_lkp_tdata[JL_REQ_ADDR_LSB+:32], 32'd0};

  // the address bits below the key and the top tdata bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 unused_tdata = ^{s_lkp_tdata[159:145], s_lkp_tdata[63:32]};
  /* verilator lint_on UNUSEDSIGNAL */

  // credit and hold state
  reg  [    CNT_W-1:0] req_inflight_q;
  reg  [  QFREE_W-1:0] req_qfree_q;
  reg  [  EFREE_W-1:0] req_efree_q;
  reg  [    OUT_W-1:0] req_outstanding_q;
  reg  [    RET_W-1:0] req_ret_q;
  reg  [    OUT_W-1:0] req_limit_q;
  reg                  req_credit_ok_q;
  reg  [          7:0] req_since_q;
  reg  [JL_SLOT_W-1:0] req_slot_q;

  wire                 req_slot_ok = (req_inflight_q < csr_lkp_limit);
  wire                 req_filter_ok = (req_qfree_q >= QCREDIT_MIN) && (req_efree_q >= ECREDIT_MIN);
  wire [          7:0] req_share = (csr_write_share < SHARE_MIN) ? SHARE_MIN : csr_write_share;
  wire                 req_hold_ok = (req_since_q >= req_share);
  wire                 req_held = idx_req_hold_req && req_hold_ok;
  wire                 req_ready;
  wire                 req_accept;

  assign req_ready = csr_lkp_enable && req_slot_ok && req_filter_ok && req_credit_ok_q && !req_held;
  assign req_accept = s_lkp_tvalid && req_ready;
  assign s_lkp_tready = req_ready;

  // Probe-work headroom after this cycle's returns. The returns on the ports
  // count at once, a cycle before req_ret_q takes them out of
  // req_outstanding_q, because every register on this loop holds each
  // reservation a cycle longer.
  wire [    RET_W-1:0] req_ret_now;
  wire [   HEAD_W-1:0] req_headroom;
  wire                 req_head_neg;
  wire                 req_head_ge_v4;
  wire                 req_head_ge_v6;
  wire [    OUT_W-1:0] req_reserve;
  wire [    OUT_W-1:0] req_outstanding_next;
  wire [JL_POOL_W-1:0] req_pool_limit;

  assign req_ret_now = {2'b00, bf_req_pcredit_ret} + {1'b0, prb_req_pcredit_ret};
  assign req_headroom = {2'b00, req_limit_q} - {2'b00, req_outstanding_q} +
      {{(HEAD_W - RET_W) {1'b0}}, req_ret_q} + {{(HEAD_W - RET_W) {1'b0}}, req_ret_now};
  assign req_head_neg = req_headroom[HEAD_W-1];
  assign req_head_ge_v4 = !req_head_neg && (req_headroom >= {{(HEAD_W - OUT_W) {1'b0}}, RESERVE_V4});
  assign req_head_ge_v6 = !req_head_neg && (req_headroom >= {{(HEAD_W - OUT_W) {1'b0}}, RESERVE_V6});
  assign req_reserve = !req_accept ? {OUT_W{1'b0}} : (in_family ? RESERVE_V6 : RESERVE_V4);
  assign req_outstanding_next = req_outstanding_q - {{(OUT_W - RET_W) {1'b0}}, req_ret_q} +
      req_reserve;
  assign req_pool_limit = (csr_probe_pool < RESERVE_V6[JL_POOL_W-1:0]) ? {JL_POOL_W{1'b0}} :
      csr_probe_pool - RESERVE_V6[JL_POOL_W-1:0];

  wire req_limit_same = ({1'b0, req_pool_limit} == req_limit_q);

  // Filter credits taken by this cycle's acceptance. The returns go
  // straight into the free counts, which are the registers the intake
  // compares. Holding them in a return register first, as the probe-work
  // returns are, would keep every reservation a cycle longer, and a stream
  // of half IPv6 lookups would then stall on query credits.
  wire [QFREE_W-1:0] req_qtake = !req_accept ? {QFREE_W{1'b0}} : (in_family ? QRESERVE_V6 : QRESERVE_V4);
  wire [EFREE_W-1:0] req_etake = !req_accept ? {EFREE_W{1'b0}} : (in_family ? ERESERVE_V6 : ERESERVE_V4);

  // credits, slot and hold spacing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_inflight_q    <= {CNT_W{1'b0}};
      req_qfree_q       <= QCREDITS;
      req_efree_q       <= ECREDITS;
      req_outstanding_q <= {OUT_W{1'b0}};
      req_ret_q         <= {RET_W{1'b0}};
      req_limit_q       <= {1'b0, JL_DEF_PROBE_POOL - RESERVE_V6[JL_POOL_W-1:0]};
      req_credit_ok_q   <= 1'b1;
      req_since_q       <= SINCE_MAX;
      req_slot_q        <= {JL_SLOT_W{1'b0}};
    end else begin
      req_inflight_q <= req_inflight_q + {{(CNT_W - 1) {1'b0}}, req_accept} -
          {{(CNT_W - 1) {1'b0}}, rob_req_free_valid};
      req_qfree_q <= req_qfree_q - req_qtake + {{(QFREE_W - QRET_W) {1'b0}}, bf_req_qcredit_ret};
      req_efree_q <= req_efree_q - req_etake + {{(EFREE_W - ERET_W) {1'b0}}, bf_req_ecredit_ret};
      req_outstanding_q <= req_outstanding_next;
      req_ret_q <= req_ret_now;
      req_limit_q <= {1'b0, req_pool_limit};
      // a new pool takes effect one cycle late, so we refuse that cycle
      if (!req_limit_same) begin
        req_credit_ok_q <= 1'b0;
      end else if (req_accept) begin
        req_credit_ok_q <= in_family ? req_head_ge_v6 : req_head_ge_v4;
      end else begin
        req_credit_ok_q <= !req_head_neg;
      end
      if (req_held) begin
        req_since_q <= 8'd1;
      end else if (req_since_q != SINCE_MAX) begin
        req_since_q <= req_since_q + 8'd1;
      end
      if (req_accept) begin
        req_slot_q <= req_slot_q + 1'b1;
      end
    end
  end

  // statistics
  reg req_stat_accept_q;
  reg req_stat_hold_q;
  reg req_stat_slot_q;
  reg req_stat_credit_q;
  reg req_stat_buf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_stat_accept_q <= 1'b0;
      req_stat_hold_q   <= 1'b0;
      req_stat_slot_q   <= 1'b0;
      req_stat_credit_q <= 1'b0;
      req_stat_buf_q    <= 1'b0;
    end else begin
      req_stat_accept_q <= req_accept;
      req_stat_hold_q   <= req_held;
      req_stat_slot_q   <= s_lkp_tvalid && !req_slot_ok;
      req_stat_credit_q <= s_lkp_tvalid && req_slot_ok && !req_credit_ok_q;
      req_stat_buf_q    <= s_lkp_tvalid && req_slot_ok && req_credit_ok_q && !req_filter_ok;
    end
  end

  assign req_stat_accept       = req_stat_accept_q;
  assign req_stat_hold         = req_stat_hold_q;
  assign req_stat_stall_slot   = req_stat_slot_q;
  assign req_stat_stall_credit = req_stat_credit_q;
  assign req_stat_stall_buf    = req_stat_buf_q;

  // No engine write request since the previous acceptance. A request level
  // covers its unit's RAM write, so a quiet interval has no on-chip write.
  reg  req_quiet_q;
  wire req_write_busy;
  wire req_clean;

  assign req_write_busy = upd_idx_op_req || upd_bf_wr_req || upd_bf_init_req ||
      (upd_prb_req && upd_prb_write) || upd_prb_init_req;
  assign req_clean = req_quiet_q && !req_write_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_quiet_q <= 1'b0;
    end else if (req_accept) begin
      req_quiet_q <= !req_write_busy;
    end else begin
      req_quiet_q <= req_clean;
    end
  end

  // pipeline valids
  reg req_valid_s1;
  reg req_valid_s2;
  reg req_valid_s3;
  reg req_valid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1 <= 1'b0;
      req_valid_s2 <= 1'b0;
      req_valid_s3 <= 1'b0;
      req_valid_s4 <= 1'b0;
    end else begin
      req_valid_s1 <= req_accept;
      req_valid_s2 <= req_valid_s1;
      req_valid_s3 <= req_valid_s2;
      req_valid_s4 <= req_valid_s3;
    end
  end

  // pipeline data
  reg [JL_SLOT_W-1:0] req_slot_s1;
  reg [ JL_TAG_W-1:0] req_tag_s1;
  reg                 req_family_s1;
  reg [ JL_PFX_W-1:0] req_prefix_s1;
  reg [JL_SLOT_W-1:0] req_slot_s2;
  reg                 req_family_s2;
  reg [ JL_PFX_W-1:0] req_prefix_s2;
  reg [JL_SLOT_W-1:0] req_slot_s3;
  reg                 req_family_s3;
  reg [ JL_PFX_W-1:0] req_prefix_s3;
  reg [JL_SLOT_W-1:0] req_slot_s4;
  reg                 req_family_s4;
  reg [ JL_PFX_W-1:0] req_prefix_s4;
  reg                 req_clean_s1;
  reg                 req_clean_s2;
  reg                 req_clean_s3;

  always @(posedge clk) begin
    if (req_accept) begin
      req_slot_s1   <= req_slot_q;
      req_tag_s1    <= in_tag;
      req_family_s1 <= in_family;
      req_prefix_s1 <= in_prefix;
      req_clean_s1  <= req_clean;
    end
    if (req_valid_s1) begin
      req_slot_s2   <= req_slot_s1;
      req_family_s2 <= req_family_s1;
      req_prefix_s2 <= req_prefix_s1;
      req_clean_s2  <= req_clean_s1;
    end
    if (req_valid_s2) begin
      req_slot_s3   <= req_slot_s2;
      req_family_s3 <= req_family_s2;
      req_prefix_s3 <= req_prefix_s2;
      req_clean_s3  <= req_clean_s2;
    end
    if (req_valid_s3) begin
      req_slot_s4   <= req_slot_s3;
      req_family_s4 <= req_family_s3;
      req_prefix_s4 <= req_prefix_s3;
    end
  end

  assign req_rob_alloc_valid  = req_valid_s1;
  assign req_rob_alloc_slot   = req_slot_s1;
  assign req_rob_alloc_tag    = req_tag_s1;
  assign req_rob_alloc_family = req_family_s1;

  assign req_idx_rd_valid     = req_valid_s1;
  assign req_idx_rd_family    = req_family_s1;
  assign req_idx_rd_top16     = req_prefix_s1[JL_PFX_W-1-:JL_TOP_W];

  // Hash network. The filter hash at length L is the family row, the rows of
  // the set bits of L and the running XOR of the selected prefix rows up to
  // prefix bit L-1. Prefix bit k (key bit 63-k) selects seed row 63-k. The
  // 64 terms form four groups of 16. From s2 to s3 we scan groups 1 to 3 and
  // sum group 0, and from s3 to s4 we add the group carries and length rows.

  // seed rows used, filter part only
  wire [JL_PFX_W*HW-1:0] req_prefix_rows;
  wire [         HW-1:0] req_family_row;
  wire [         HW-1:0] req_length_row          [0:JL_LEN_W-1];

  // only the filter part of each row is hashed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   unused_seed = ^csr_seed;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar k;
  genvar b;
  genvar level;
  genvar j;
  genvar g;
  genvar i;

  generate
    for (k = 0; k < JL_PFX_W; k = k + 1) begin : g_prefix_row
      assign req_prefix_rows[k*HW+:HW] = csr_seed[(JL_PFX_W-1-k)*JL_HASH_W+:HW];
    end
    for (b = 0; b < JL_LEN_W; b = b + 1) begin : g_length_row
      assign req_length_row[b] = csr_seed[(JL_KEY_LEN_LSB+b)*JL_HASH_W+:HW];
    end
  endgenerate

  assign req_family_row = csr_seed[JL_KEY_FAM_BIT*JL_HASH_W+:HW];

  // masked terms, prefix bit k at [k*HW +: HW]
  wire [JL_PFX_W*HW-1:0] req_terms;

  generate
    for (k = 0; k < JL_PFX_W; k = k + 1) begin : g_term
      assign req_terms[k*HW+:HW] = req_prefix_rows[k*HW+:HW] & {HW{req_prefix_s2[JL_PFX_W-1-k]}};
    end
  endgenerate

  // group 0 total, balanced tree
  localparam TREE_LEVELS = 4;
  wire [(2*GROUP-1)*HW-1:0] req_tree;

  generate
    for (j = 0; j < GROUP; j = j + 1) begin : g_tree_leaf
      assign req_tree[j*HW+:HW] = req_terms[j*HW+:HW];
    end
    for (j = 0; j < GROUP - 1; j = j + 1) begin : g_tree_node
      assign req_tree[(GROUP+j)*HW+:HW] = req_tree[(2*j)*HW+:HW] ^ req_tree[(2*j+1)*HW+:HW];
    end
  endgenerate

  wire [HW-1:0] req_base = req_tree[(2*GROUP-2)*HW+:HW] ^ (req_family_row & {HW{req_family_s2}});

  // groups 1 to 3, Sklansky scan within each group
  wire [JL_NLONG*HW-1:0] req_scan;

  generate
    for (g = 1; g < 4; g = g + 1) begin : g_group
      wire [(TREE_LEVELS+1)*GROUP*HW-1:0] stage;
      for (j = 0; j < GROUP; j = j + 1) begin : g_load
        assign stage[j*HW+:HW] = req_terms[(GROUP*g+j)*HW+:HW];
      end
      for (level = 0; level < TREE_LEVELS; level = level + 1) begin : g_level
        for (j = 0; j < GROUP; j = j + 1) begin : g_elem
          if (((j >> level) & 1) == 1) begin : g_add
            assign stage[((level+1)*GROUP+j)*HW+:HW] =
                stage[(level*GROUP+j)*HW+:HW] ^
                stage[(level*GROUP+((j>>level)<<level)-1)*HW+:HW];
          end else begin : g_pass
            assign stage[((level+1)*GROUP+j)*HW+:HW] = stage[(level*GROUP+j)*HW+:HW];
          end
        end
      end
      for (j = 0; j < GROUP; j = j + 1) begin : g_out
        assign req_scan[(GROUP*(g-1)+j)*HW+:HW] = stage[(TREE_LEVELS*GROUP+j)*HW+:HW];
      end
    end
  endgenerate

  reg [         HW-1:0] req_base_s3;
  reg [JL_NLONG*HW-1:0] req_scan_s3;

  // The key registers ahead of the network load only with a lookup, which
  // keeps the network still when idle without enables on these wide stages.
  always @(posedge clk) begin
    req_base_s3 <= req_base;
    req_scan_s3 <= req_scan;
  end

  // group carries
  wire [HW-1:0] req_carry1 = req_base_s3;
  wire [HW-1:0] req_carry2 = req_base_s3 ^ req_scan_s3[(GROUP-1)*HW+:HW];
  wire [HW-1:0] req_carry3 = req_carry2 ^ req_scan_s3[(2*GROUP-1)*HW+:HW];

  // Length rows for length 17+i. The seed only changes while lookups are
  // disabled, so this XOR of up to six rows is effectively static.
  wire [JL_NLONG*HW-1:0] req_length_term;

  generate
    for (i = 0; i < JL_NLONG; i = i + 1) begin : g_length
      localparam [JL_LEN_W-1:0] LEN = JL_SHORT_MAX + 1 + i;
      wire [(JL_LEN_W+1)*HW-1:0] acc;
      assign acc[0+:HW] = {HW{1'b0}};
      for (b = 0; b < JL_LEN_W; b = b + 1) begin : g_bit
        if (LEN[b]) begin : g_on
          assign acc[(b+1)*HW+:HW] = acc[b*HW+:HW] ^ req_length_row[b];
        end else begin : g_off
          assign acc[(b+1)*HW+:HW] = acc[b*HW+:HW];
        end
      end
      assign req_length_term[i*HW+:HW] = acc[JL_LEN_W*HW+:HW];
    end
  endgenerate

  // hash per length, IPv4 lengths above 32 driven to zero
  wire [JL_NLONG*HW-1:0] req_hash;

  generate
    for (i = 0; i < JL_NLONG; i = i + 1) begin : g_hash
      wire [HW-1:0] carry = (i < GROUP) ? req_carry1 : ((i < 2 * GROUP) ? req_carry2 : req_carry3);
      wire          keep = (i < JL_NLONG_V4) || req_family_s3;
      assign req_hash[i*HW+:HW] =
          (req_scan_s3[i*HW+:HW] ^ req_length_term[i*HW+:HW] ^ carry) & {HW{keep}};
    end
  endgenerate

  reg [JL_NLONG*HW-1:0] req_hash_s4;

  always @(posedge clk) begin
    req_hash_s4 <= req_hash;
  end

  // Same-lookup compare at s3 against the lookup that passed s3 before.
  // Bit i is set when the prefixes agree on their top 17 + i bits.
  reg                    req_last_valid_q;
  reg                    req_last_family_q;
  reg     [JL_PFX_W-1:0] req_last_prefix_q;
  reg     [JL_NLONG-1:0] req_same;
  reg     [JL_NLONG-1:0] req_same_s4;
  reg     [JL_PFX_W-1:0] req_differ;
  reg                    req_agree;
  integer                n;

  always @* begin
    req_differ = req_prefix_s3 ^ req_last_prefix_q;
    req_agree  = req_last_valid_q && req_clean_s3 && (req_family_s3 == req_last_family_q);
    for (n = 0; n < JL_SHORT_MAX; n = n + 1) begin
      req_agree = req_agree && !req_differ[JL_PFX_W-1-n];
    end
    for (n = 0; n < JL_NLONG; n = n + 1) begin
      req_agree   = req_agree && !req_differ[JL_PFX_W-1-JL_SHORT_MAX-n];
      req_same[n] = req_agree;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_last_valid_q <= 1'b0;
    end else if (req_valid_s3) begin
      req_last_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (req_valid_s3) begin
      req_last_family_q <= req_family_s3;
      req_last_prefix_q <= req_prefix_s3;
    end
    req_same_s4 <= req_same;
  end

  assign req_bf_valid  = req_valid_s4;
  assign req_bf_same   = req_same_s4;
  assign req_bf_slot   = req_slot_s4;
  assign req_bf_family = req_family_s4;
  assign req_bf_prefix = req_prefix_s4;
  assign req_bf_hash   = req_hash_s4;

endmodule

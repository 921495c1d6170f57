// Candidate buckets of one key: holds both bucket reads and compares their
// eight entries with the key, giving the matching, free and unreadable ways
module jl_upd_match (
    input  wire         clk,
    input  wire         match_load_a,
    input  wire         match_load_b,
    input  wire         match_compare,
    input  wire [351:0] prb_upd_rdata,
    input  wire [  3:0] prb_upd_rerr,
    input  wire         match_family,
    input  wire [ 64:0] match_marker,
    output reg  [  3:0] match_hit_a_q,
    output reg  [  3:0] match_hit_b_q,
    output reg  [  3:0] match_free_a_q,
    output reg  [  3:0] match_free_b_q,
    output reg          match_any_err_q,
    output reg  [  1:0] match_hit_way,
    output reg  [  1:0] match_free_way,
    output reg  [ 19:0] match_hit_nh
);

  // verilator lint_off UNUSEDPARAM
  // the shared include carries every unit's constants
  `include "jl_defs.vh"
  // verilator lint_on UNUSEDPARAM

  reg     [JL_HT_WAYS*JL_HT_DATA_W-1:0] match_bucket_a_q;
  reg     [             JL_HT_WAYS-1:0] match_err_a_q;
  reg     [JL_HT_WAYS*JL_HT_DATA_W-1:0] match_bucket_b_q;
  reg     [             JL_HT_WAYS-1:0] match_err_b_q;
  reg     [             JL_HT_WAYS-1:0] match_hit_a;
  reg     [             JL_HT_WAYS-1:0] match_hit_b;
  reg     [            JL_HT_WAY_W-1:0] match_hit_a_way;
  reg     [            JL_HT_WAY_W-1:0] match_hit_b_way;
  reg     [            JL_HT_WAY_W-1:0] match_free_a_way;
  reg     [            JL_HT_WAY_W-1:0] match_free_b_way;
  integer                               way;

  always @(posedge clk) begin
    if (match_load_a) begin
      match_bucket_a_q <= prb_upd_rdata;
      match_err_a_q    <= prb_upd_rerr;
    end
    if (match_load_b) begin
      match_bucket_b_q <= prb_upd_rdata;
      match_err_b_q    <= prb_upd_rerr;
    end
  end

  // clean entries of the same family and marker
  always @(*) begin
    for (way = 0; way < JL_HT_WAYS; way = way + 1) begin
      match_hit_a[way] = match_bucket_a_q[way*JL_HT_DATA_W+JL_HE_VALID_BIT] && !match_err_a_q[way] &&
          (match_bucket_a_q[way*JL_HT_DATA_W+JL_HE_FAM_BIT] == match_family) &&
          (match_bucket_a_q[way*JL_HT_DATA_W+JL_HE_MARK_LSB+:JL_HE_MARK_W] == match_marker);
      match_hit_b[way] = match_bucket_b_q[way*JL_HT_DATA_W+JL_HE_VALID_BIT] && !match_err_b_q[way] &&
          (match_bucket_b_q[way*JL_HT_DATA_W+JL_HE_FAM_BIT] == match_family) &&
          (match_bucket_b_q[way*JL_HT_DATA_W+JL_HE_MARK_LSB+:JL_HE_MARK_W] == match_marker);
    end
  end

  always @(posedge clk) begin
    if (match_compare) begin
      match_hit_a_q <= match_hit_a;
      match_hit_b_q <= match_hit_b;
      match_any_err_q <= (match_err_a_q != {JL_HT_WAYS{1'b0}}) || (match_err_b_q != {JL_HT_WAYS{1'b0}});
      for (way = 0; way < JL_HT_WAYS; way = way + 1) begin
        match_free_a_q[way] <= !match_bucket_a_q[way*JL_HT_DATA_W+JL_HE_VALID_BIT] && !match_err_a_q[way];
        match_free_b_q[way] <= !match_bucket_b_q[way*JL_HT_DATA_W+JL_HE_VALID_BIT] && !match_err_b_q[way];
      end
    end
  end

  // lowest way first, bucket A ahead of B
  always @(*) begin
    match_hit_a_way  = {JL_HT_WAY_W{1'b0}};
    match_hit_b_way  = {JL_HT_WAY_W{1'b0}};
    match_free_a_way = {JL_HT_WAY_W{1'b0}};
    match_free_b_way = {JL_HT_WAY_W{1'b0}};
    for (way = JL_HT_WAYS - 1; way >= 0; way = way - 1) begin
      if (match_hit_a_q[way]) begin
        match_hit_a_way = way[JL_HT_WAY_W-1:0];
      end
      if (match_hit_b_q[way]) begin
        match_hit_b_way = way[JL_HT_WAY_W-1:0];
      end
      if (match_free_a_q[way]) begin
        match_free_a_way = way[JL_HT_WAY_W-1:0];
      end
      if (match_free_b_q[way]) begin
        match_free_b_way = way[JL_HT_WAY_W-1:0];
      end
    end
    if (match_hit_a_q != {JL_HT_WAYS{1'b0}}) begin
      match_hit_way = match_hit_a_way;
      match_hit_nh  = match_bucket_a_q[match_hit_a_way*JL_HT_DATA_W+JL_HE_NH_LSB+:JL_NH_W];
    end else begin
      match_hit_way = match_hit_b_way;
      match_hit_nh  = match_bucket_b_q[match_hit_b_way*JL_HT_DATA_W+JL_HE_NH_LSB+:JL_NH_W];
    end
    match_free_way = (match_free_a_q != {JL_HT_WAYS{1'b0}}) ? match_free_a_way : match_free_b_way;
  end

endmodule

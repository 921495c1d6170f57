// Route key, marker and H3 hash for one (family, length, prefix), three stages
module jl_upd_key (
    input  wire          clk,
    input  wire [   6:0] key_len,
    input  wire          key_family,
    input  wire [  63:0] key_prefix,
    input  wire [6263:0] key_seed,
    output reg  [  64:0] key_marker_s2,
    output reg  [  86:0] key_hash_s3
);

  // verilator lint_off UNUSEDPARAM
  // the shared include carries every unit's constants
  `include "jl_defs.vh"
  // verilator lint_on UNUSEDPARAM

  reg     [    JL_LEN_W-1:0] key_len_s1;
  reg                        key_family_s1;
  reg     [    JL_PFX_W-1:0] key_prefix_s1;
  reg     [    JL_PFX_W-1:0] key_keep_s1;
  reg     [JL_HE_MARK_W-1:0] key_tail_s1;
  reg     [    JL_KEY_W-1:0] key_s2;
  wire    [   JL_HASH_W-1:0] key_hash;
  wire    [JL_HE_MARK_W-1:0] key_onehot;
  integer                    bit_index;
  reg     [JL_HE_MARK_W-1:0] key_tail;

  assign key_onehot = {{(JL_HE_MARK_W - 1) {1'b0}}, 1'b1} << key_len;

  // marker stop bit sits at 64 - L, the mirror of bit L
  always @(*) begin
    for (bit_index = 0; bit_index < JL_HE_MARK_W; bit_index = bit_index + 1) begin
      key_tail[bit_index] = key_onehot[JL_HE_MARK_W-1-bit_index];
    end
  end

  // length masks
  always @(posedge clk) begin
    key_len_s1    <= key_len;
    key_family_s1 <= key_family;
    key_prefix_s1 <= key_prefix;
    key_keep_s1   <= ~({JL_PFX_W{1'b1}} >> key_len);
    key_tail_s1   <= key_tail;
  end

  // key and marker
  always @(posedge clk) begin
    key_s2        <= {key_family_s1, key_len_s1, key_prefix_s1 & key_keep_s1};
    key_marker_s2 <= {key_prefix_s1 & key_keep_s1, 1'b0} | key_tail_s1;
  end

  jl_h3 #(
      .KEY_W(JL_KEY_W),
      .OUT_W(JL_HASH_W)
  ) u_h3 (
      .key (key_s2),
      .seed(key_seed),
      .hash(key_hash)
  );

  always @(posedge clk) begin
    key_hash_s3 <= key_hash;
  end

endmodule

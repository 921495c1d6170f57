// Bank request of one probe key: the length code, the stored marker, the H3
// table hash and from it both candidate banks and buckets. Purely
// combinational; a lane uses one for the key stage and one for the next
// length of a probe in flight.
module jl_prb_hash #(
    parameter HT_BUCKET_AW = 14
) (
    input wire [2447:0] seed_hi,

    input wire        fam,
    input wire [47:0] first,
    input wire [63:0] pfx,

    output wire [             6:0] len,
    output wire [            64:0] marker,
    output wire [             2:0] bank_a,
    output wire [             2:0] bank_b,
    output wire [             7:0] banks,
    output wire [             7:0] banks_a,
    output wire [HT_BUCKET_AW-1:0] bucket_a,
    output wire [HT_BUCKET_AW-1:0] bucket_b
);

  // shared constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HT_BUCKET_AW;
  localparam HASH_W = JL_HASH_W - JL_H_HT_BANK_A_LSB;
  localparam H_BANK_A = 0;
  localparam H_BUCKET_A = JL_H_HT_BUCKET_A_LSB - JL_H_HT_BANK_A_LSB;
  localparam H_OFFSET = JL_H_HT_OFFSET_LSB - JL_H_HT_BANK_A_LSB;
  localparam H_BUCKET_B = JL_H_HT_BUCKET_B_LSB - JL_H_HT_BANK_A_LSB;

  // length of a one-hot length vector
  function [JL_LEN_W-1:0] f_len;
    input [JL_NLONG-1:0] onehot;
    integer i;
    integer b;
    begin
      f_len = {JL_LEN_W{1'b0}};
      for (b = 0; b < JL_LEN_W; b = b + 1) begin
        for (i = 0; i < JL_NLONG; i = i + 1) begin
          if ((((i + JL_SHORT_MAX + 1) >> b) & 1) != 0) f_len[b] = f_len[b] | onehot[i];
        end
      end
    end
  endfunction

  // marker bit of each length, length 17 at bit 47
  function [JL_NLONG-1:0] f_reverse;
    input [JL_NLONG-1:0] onehot;
    integer i;
    begin
      f_reverse = {JL_NLONG{1'b0}};
      for (i = 0; i < JL_NLONG; i = i + 1) begin
        f_reverse[JL_NLONG-1-i] = onehot[i];
      end
    end
  endfunction

  function [JL_HT_BANKS-1:0] f_bank;
    input [JL_HT_BANK_W-1:0] bank;
    integer i;
    begin
      f_bank = {JL_HT_BANKS{1'b0}};
      for (i = 0; i < JL_HT_BANKS; i = i + 1) begin
        f_bank[i] = (bank == i[JL_HT_BANK_W-1:0]);
      end
    end
  endfunction

  // key and hash
  wire [JL_LEN_W-1:0] prb_len = f_len(first);
  wire [JL_KEY_W-1:0] prb_key = {fam, prb_len, pfx};
  wire [  HASH_W-1:0] prb_hash;

  jl_h3 #(
      .KEY_W(JL_KEY_W),
      .OUT_W(HASH_W)
  ) u_h3 (
      .key (prb_key),
      .seed(seed_hi),
      .hash(prb_hash)
  );

  // banks, bank B never equal to bank A
  wire [JL_HT_BANK_W-1:0] prb_bank_a = prb_hash[H_BANK_A+:JL_HT_BANK_W];
  wire [JL_HT_BANK_W-1:0] prb_offset = prb_hash[H_OFFSET+:JL_HT_BANK_W];
  wire [JL_HT_BANK_W-1:0] prb_bank_b = prb_bank_a ^ ((prb_offset == {JL_HT_BANK_W{1'b0}}) ?
      {{(JL_HT_BANK_W - 1) {1'b0}}, 1'b1} : prb_offset);

  assign len      = prb_len;
  assign marker   = {pfx, 1'b0} | {{(JL_HE_MARK_W - JL_NLONG) {1'b0}}, f_reverse(first)};
  assign bank_a   = prb_bank_a;
  assign bank_b   = prb_bank_b;
  assign banks    = f_bank(prb_bank_a) | f_bank(prb_bank_b);
  assign banks_a  = f_bank(prb_bank_a);
  assign bucket_a = prb_hash[H_BUCKET_A+:AW];
  assign bucket_b = prb_hash[H_BUCKET_B+:AW];

endmodule

// Filter input stages. For every candidate length we count the earlier
// lengths of the same lookup that go to the same bank, which is the query's
// rank in that bank, and we count each bank's queries. Both counts are split
// over two stages: groups of eight at arrival (s1), group sums in s2.
module jl_bf_rank (
    input wire clk,
    input wire rst_n,

    input wire               in_valid,
    input wire [        6:0] in_slot,
    input wire               in_family,
    input wire [       63:0] in_prefix,
    input wire [(48*53)-1:0] in_hash,
    input wire               in_short_valid,
    input wire [        4:0] in_short_len,
    input wire [       19:0] in_short_nh,
    input wire [       47:0] in_mask,
    input wire               in_uncorrectable,

    output reg               out_valid_s2,
    output reg [        6:0] out_slot_s2,
    output reg               out_family_s2,
    output reg [       63:0] out_prefix_s2,
    output reg [(48*53)-1:0] out_hash_s2,
    output reg               out_short_valid_s2,
    output reg [        4:0] out_short_len_s2,
    output reg [       19:0] out_short_nh_s2,
    output reg [       47:0] out_mask_s2,
    output reg               out_uncorrectable_s2,
    output reg [ (48*6)-1:0] out_rank_s2,
    output reg [ (32*6)-1:0] out_count_s2,
    output reg [        5:0] out_mask_count_s2
);

  // the shared list holds every unit's constants
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GROUP = 8;
  localparam NGROUP = JL_NLONG / GROUP;
  localparam GC_W = 4;
  localparam RANK_W = 6;
  localparam [JL_NLONG-1:0] V4_LENGTHS = {{(JL_NLONG - JL_NLONG_V4) {1'b0}}, {JL_NLONG_V4{1'b1}}};

  integer                               i;
  integer                               j;
  integer                               g;
  integer                               k;

  reg     [               JL_NLONG-1:0] rk_eff;
  reg     [  JL_NLONG*JL_BF_BANK_W-1:0] rk_bank;
  reg     [   JL_NLONG*NGROUP*GC_W-1:0] rk_rank_grp;
  reg     [JL_BF_BANKS*NGROUP*GC_W-1:0] rk_count_grp;
  reg     [            NGROUP*GC_W-1:0] rk_mask_grp;
  reg     [                   GC_W-1:0] rk_acc;
  reg     [                 RANK_W-1:0] rk_sum;

  reg                                   rk_valid_s1;
  reg     [                        6:0] rk_slot_s1;
  reg                                   rk_family_s1;
  reg     [                       63:0] rk_prefix_s1;
  reg     [                (48*53)-1:0] rk_hash_s1;
  reg                                   rk_short_valid_s1;
  reg     [                        4:0] rk_short_len_s1;
  reg     [                       19:0] rk_short_nh_s1;
  reg     [                       47:0] rk_mask_s1;
  reg                                   rk_uncorrectable_s1;
  reg     [   JL_NLONG*NGROUP*GC_W-1:0] rk_rank_grp_s1;
  reg     [JL_BF_BANKS*NGROUP*GC_W-1:0] rk_count_grp_s1;
  reg     [            NGROUP*GC_W-1:0] rk_mask_grp_s1;

  reg     [        JL_NLONG*RANK_W-1:0] rk_rank;
  reg     [     JL_BF_BANKS*RANK_W-1:0] rk_count;
  reg     [                 RANK_W-1:0] rk_mask_count;

  // queried lengths and their banks
  always @* begin
    rk_eff = in_mask & (in_family ? {JL_NLONG{1'b1}} : V4_LENGTHS) & {JL_NLONG{!in_uncorrectable}};
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      rk_bank[i*JL_BF_BANK_W+:JL_BF_BANK_W] = in_hash[i*JL_H_BF_W+JL_H_BF_BANK_LSB+:JL_BF_BANK_W];
    end
  end

  // group counts at arrival
  always @* begin
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      for (g = 0; g < NGROUP; g = g + 1) begin
        rk_acc = {GC_W{1'b0}};
        for (k = 0; k < GROUP; k = k + 1) begin
          j = g * GROUP + k;
          if (j < i && rk_eff[j] &&
              rk_bank[j*JL_BF_BANK_W+:JL_BF_BANK_W] == rk_bank[i*JL_BF_BANK_W+:JL_BF_BANK_W]) begin
            rk_acc = rk_acc + 1'b1;
          end
        end
        rk_rank_grp[(i*NGROUP+g)*GC_W+:GC_W] = rk_acc;
      end
    end
    for (i = 0; i < JL_BF_BANKS; i = i + 1) begin
      for (g = 0; g < NGROUP; g = g + 1) begin
        rk_acc = {GC_W{1'b0}};
        for (k = 0; k < GROUP; k = k + 1) begin
          j = g * GROUP + k;
          if (rk_eff[j] && rk_bank[j*JL_BF_BANK_W+:JL_BF_BANK_W] == i[JL_BF_BANK_W-1:0]) begin
            rk_acc = rk_acc + 1'b1;
          end
        end
        rk_count_grp[(i*NGROUP+g)*GC_W+:GC_W] = rk_acc;
      end
    end
    for (g = 0; g < NGROUP; g = g + 1) begin
      rk_acc = {GC_W{1'b0}};
      for (k = 0; k < GROUP; k = k + 1) begin
        if (rk_eff[g*GROUP+k]) begin
          rk_acc = rk_acc + 1'b1;
        end
      end
      rk_mask_grp[g*GC_W+:GC_W] = rk_acc;
    end
  end

  // s1 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rk_valid_s1 <= 1'b0;
    end else begin
      rk_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    rk_slot_s1          <= in_slot;
    rk_family_s1        <= in_family;
    rk_prefix_s1        <= in_prefix;
    rk_hash_s1          <= in_hash;
    rk_short_valid_s1   <= in_short_valid;
    rk_short_len_s1     <= in_short_len;
    rk_short_nh_s1      <= in_short_nh;
    rk_mask_s1          <= rk_eff;
    rk_uncorrectable_s1 <= in_uncorrectable;
    rk_rank_grp_s1      <= rk_rank_grp;
    rk_count_grp_s1     <= rk_count_grp;
    rk_mask_grp_s1      <= rk_mask_grp;
  end

  // group sums
  always @* begin
    for (i = 0; i < JL_NLONG; i = i + 1) begin
      rk_sum = {RANK_W{1'b0}};
      for (g = 0; g < NGROUP; g = g + 1) begin
        rk_sum = rk_sum + {2'b00, rk_rank_grp_s1[(i*NGROUP+g)*GC_W+:GC_W]};
      end
      rk_rank[i*RANK_W+:RANK_W] = rk_sum;
    end
    for (i = 0; i < JL_BF_BANKS; i = i + 1) begin
      rk_sum = {RANK_W{1'b0}};
      for (g = 0; g < NGROUP; g = g + 1) begin
        rk_sum = rk_sum + {2'b00, rk_count_grp_s1[(i*NGROUP+g)*GC_W+:GC_W]};
      end
      rk_count[i*RANK_W+:RANK_W] = rk_sum;
    end
    rk_sum = {RANK_W{1'b0}};
    for (g = 0; g < NGROUP; g = g + 1) begin
      rk_sum = rk_sum + {2'b00, rk_mask_grp_s1[g*GC_W+:GC_W]};
    end
    rk_mask_count = rk_sum;
  end

  // s2 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s2 <= 1'b0;
    end else begin
      out_valid_s2 <= rk_valid_s1;
    end
  end

  always @(posedge clk) begin
    out_slot_s2          <= rk_slot_s1;
    out_family_s2        <= rk_family_s1;
    out_prefix_s2        <= rk_prefix_s1;
    out_hash_s2          <= rk_hash_s1;
    out_short_valid_s2   <= rk_short_valid_s1;
    out_short_len_s2     <= rk_short_len_s1;
    out_short_nh_s2      <= rk_short_nh_s1;
    out_mask_s2          <= rk_mask_s1;
    out_uncorrectable_s2 <= rk_uncorrectable_s1;
    out_rank_s2          <= rk_rank;
    out_count_s2         <= rk_count;
    out_mask_count_s2    <= rk_mask_count;
  end

endmodule

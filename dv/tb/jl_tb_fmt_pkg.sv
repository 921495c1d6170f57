// Hashing, ECC and RAM word formats as the testbench sees them
package jl_tb_fmt_pkg;

`include "jl_defs.vh"
`include "jl_seed_default.vh"

  typedef bit [JL_KEY_W-1:0] key_t;
  typedef bit [JL_HASH_W-1:0] hash_t;

  // one route with its two buckets
  typedef struct {
    bit family;
    int length;
    bit [63:0] prefix;
    bit [19:0] next_hop;
    int bank[2];
    int bucket[2];
  } route_t;

  // decoded entries
  typedef struct {
    bit valid;
    bit family;
    int length;
    bit [63:0] prefix;
    bit [19:0] next_hop;
    bit spare;
    bit marker_ok;
  } ht_entry_t;

  typedef struct {
    bit short_valid;
    int short_length;
    bit [19:0] short_next_hop;
    bit [47:0] mask;
  } idx_entry_t;

  // outcome of a SECDED check
  typedef enum int {
    ECC_CLEAN = 0,
    ECC_CORRECTED = 1,
    ECC_UNCORRECTABLE = 2
  } ecc_result_e;

  typedef struct {
    ecc_result_e result;
    bit [127:0] data;
    bit [7:0] syndrome;
  } ecc_check_t;

  // seed matrix, row i belongs to key bit i
  typedef hash_t seed_rows_t[JL_KEY_W];

  // bits 4:0 of a seed row where they are fixed, -1 where they are programmed
  function automatic int seed_bank_fixed(int row);
    if (row < 43) return 0;  // prefix bits 21 to 63
    if (row < 64) return -1;  // prefix bits 0 to 20
    if (row < 69) return 1 << (row - 64);  // length bits 0 to 4
    if (row == 69) return 16;  // length bit 5
    if (row == 70) return 5;  // length bit 6
    return -1;  // family
  endfunction

  // a row as the block holds it: a commit drops the written bits 4:0 of a fixed row
  function automatic hash_t seed_in_force(int row, hash_t value);
    int fixed = seed_bank_fixed(row);
    if (fixed >= 0) value[JL_H_BF_BANK_LSB+:JL_BF_BANK_W] = JL_BF_BANK_W'(fixed);
    return value;
  endfunction

  function automatic seed_rows_t seed_default_rows();
    seed_rows_t rows;
    for (int i = 0; i < JL_KEY_W; i++) rows[i] = seed_in_force(i, JL_SEED_DEFAULT[i*JL_HASH_W+:JL_HASH_W]);
    return rows;
  endfunction

  seed_rows_t seed_row = seed_default_rows();

  function automatic void seed_reset();
    seed_row = seed_default_rows();
  endfunction

  function automatic void seed_set_row(int row, hash_t value);
    seed_row[row] = seed_in_force(row, value);
  endfunction

  // prefixes and keys
  function automatic bit [63:0] prefix_mask(int length);
    if (length <= 0) return 64'd0;
    if (length >= 64) return '1;
    return ~(64'hFFFF_FFFF_FFFF_FFFF >> length);
  endfunction

  function automatic bit [63:0] key_form(bit family, bit [127:0] address);
    return family ? address[127:64] : {address[31:0], 32'd0};
  endfunction

  function automatic bit [15:0] top16(bit [63:0] prefix);
    return prefix[63:48];
  endfunction

  function automatic key_t make_key(bit family, int length, bit [63:0] prefix);
    key_t key;
    key[JL_KEY_FAM_BIT] = family;
    key[JL_KEY_LEN_LSB+:JL_LEN_W] = length[JL_LEN_W-1:0];
    key[63:0] = prefix & prefix_mask(length);
    return key;
  endfunction

  function automatic int max_length(bit family);
    return family ? 64 : 32;
  endfunction

  // H3
  function automatic hash_t h3(key_t key);
    hash_t hash = '0;
    for (int i = 0; i < JL_KEY_W; i++) if (key[i]) hash ^= seed_row[i];
    return hash;
  endfunction

  function automatic hash_t route_hash(bit family, int length, bit [63:0] prefix);
    return h3(make_key(family, length, prefix));
  endfunction

  // hash fields
  function automatic int bf_bank(hash_t hash);
    return int'(hash[JL_H_BF_BANK_LSB+:JL_BF_BANK_W]);
  endfunction

  function automatic int bf_word(hash_t hash, int word_aw);
    return int'(hash[JL_H_BF_WORD_LSB+:JL_BF_WORD_AW_MAX]) & ((1 << word_aw) - 1);
  endfunction

  function automatic int bf_bit(hash_t hash, int index);
    return int'(hash[JL_H_BF_BIT_LSB+JL_BF_BIT_W*index+:JL_BF_BIT_W]);
  endfunction

  function automatic bit [63:0] bf_bits(hash_t hash);
    bit [63:0] bits = '0;
    for (int j = 0; j < JL_BF_K; j++) bits[bf_bit(hash, j)] = 1'b1;
    return bits;
  endfunction

  function automatic int ht_bank_a(hash_t hash);
    return int'(hash[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W]);
  endfunction

  function automatic int ht_bucket_a(hash_t hash, int bucket_aw);
    return int'(hash[JL_H_HT_BUCKET_A_LSB+:JL_HT_BUCKET_AW_MAX]) & ((1 << bucket_aw) - 1);
  endfunction

  function automatic int ht_bank_b(hash_t hash);
    bit [2:0] offset = hash[JL_H_HT_OFFSET_LSB+:JL_HT_BANK_W];
    if (offset == 0) offset = 3'd1;
    return int'(hash[JL_H_HT_BANK_A_LSB+:JL_HT_BANK_W] ^ offset);
  endfunction

  function automatic int ht_bucket_b(hash_t hash, int bucket_aw);
    return int'(hash[JL_H_HT_BUCKET_B_LSB+:JL_HT_BUCKET_AW_MAX]) & ((1 << bucket_aw) - 1);
  endfunction

  // SECDED, extended Hamming over k data bits
  function automatic int secded_r(int k);
    int r = 1;
    while ((1 << r) < k + r + 1) r++;
    return r;
  endfunction

  function automatic bit [7:0] secded_hamming(bit [127:0] data, int k);
    int r = secded_r(k);
    int index = 0;
    bit [7:0] hamming = '0;
    for (int position = 1; position <= k + r; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (data[index]) hamming ^= position[7:0];
        index++;
      end
    end
    return hamming & ((8'd1 << r) - 8'd1);
  endfunction

  // check field {p, c[r-1:0]}
  function automatic bit [7:0] secded_check(bit [127:0] data, int k);
    int r = secded_r(k);
    bit [7:0] hamming = secded_hamming(data, k);
    bit [127:0] used = data & ((128'd1 << k) - 128'd1);
    bit parity = (^used) ^ (^hamming);
    return hamming | (8'(parity) << r);
  endfunction

  // data index of a codeword position, -1 for a check position or out of range
  function automatic int secded_data_index(int position, int k);
    int r = secded_r(k);
    int index = 0;
    if (position < 1 || position > k + r || (position & (position - 1)) == 0) return -1;
    for (int p = 1; p < position; p++) if ((p & (p - 1)) != 0) index++;
    return index;
  endfunction

  function automatic ecc_check_t secded_decode(bit [127:0] data, bit [7:0] check, int k);
    ecc_check_t outcome;
    int r = secded_r(k);
    bit [7:0] cmask = (8'd1 << r) - 8'd1;
    bit [7:0] syndrome = (secded_hamming(data, k) ^ check) & cmask;
    bit [127:0] used = data & ((128'd1 << k) - 128'd1);
    bit overall = (^used) ^ (^(check & ((8'd1 << (r + 1)) - 8'd1)));
    outcome.data = used;
    outcome.syndrome = {overall, syndrome[6:0]};
    if (!overall && syndrome == 0) outcome.result = ECC_CLEAN;
    else if (!overall) outcome.result = ECC_UNCORRECTABLE;
    else if (syndrome == 0 || (syndrome & (syndrome - 1)) == 0) outcome.result = ECC_CORRECTED;
    else if (int'(syndrome) <= k + r) begin
      outcome.result = ECC_CORRECTED;
      outcome.data[secded_data_index(int'(syndrome), k)] ^= 1'b1;
    end else outcome.result = ECC_UNCORRECTABLE;
    return outcome;
  endfunction

  // marker: prefix bits from bit 64 down, then a one
  function automatic bit [64:0] marker(int length, bit [63:0] prefix);
    bit [64:0] value = {prefix & prefix_mask(length), 1'b0};
    value[64-length] = 1'b1;
    return value;
  endfunction

  // length from the lowest set bit, -1 for a malformed marker
  function automatic int marker_length(bit [64:0] value);
    for (int i = 0; i <= 64; i++) if (value[i]) return 64 - i;
    return -1;
  endfunction

  function automatic bit [63:0] marker_prefix(bit [64:0] value);
    int length = marker_length(value);
    if (length < 0) return '0;
    return value[64:1] & prefix_mask(length);
  endfunction

  // hash-table entry
  function automatic bit [JL_HT_DATA_W-1:0] ht_data(bit valid, bit family, int length,
                                                   bit [63:0] prefix, bit [19:0] next_hop);
    bit [JL_HT_DATA_W-1:0] data = '0;
    if (!valid) return data;
    data[JL_HE_VALID_BIT] = 1'b1;
    data[JL_HE_FAM_BIT] = family;
    data[JL_HE_MARK_LSB+:JL_HE_MARK_W] = marker(length, prefix);
    data[JL_HE_NH_LSB+:JL_NH_W] = next_hop;
    return data;
  endfunction

  function automatic bit [JL_HT_ENTRY_W-1:0] ht_word(bit [JL_HT_DATA_W-1:0] data);
    return {secded_check(128'(data), JL_HT_DATA_W), data};
  endfunction

  function automatic bit [JL_HT_ENTRY_W-1:0] ht_encode(bit family, int length, bit [63:0] prefix,
                                                      bit [19:0] next_hop);
    return ht_word(ht_data(1'b1, family, length, prefix, next_hop));
  endfunction

  function automatic bit [JL_HT_ENTRY_W-1:0] ht_empty();
    return ht_word('0);
  endfunction

  function automatic ht_entry_t ht_unpack(bit [JL_HT_DATA_W-1:0] data);
    ht_entry_t entry;
    bit [64:0] mark = data[JL_HE_MARK_LSB+:JL_HE_MARK_W];
    entry.valid = data[JL_HE_VALID_BIT];
    entry.family = data[JL_HE_FAM_BIT];
    entry.length = marker_length(mark);
    entry.marker_ok = entry.length >= 0;
    entry.prefix = marker_prefix(mark);
    entry.next_hop = data[JL_HE_NH_LSB+:JL_NH_W];
    entry.spare = data[JL_HE_SPARE_BIT];
    return entry;
  endfunction

  function automatic ecc_check_t ht_check(bit [JL_HT_ENTRY_W-1:0] word);
    return secded_decode(128'(word[JL_HT_DATA_W-1:0]), word[JL_HT_ENTRY_W-1:JL_HT_DATA_W],
                         JL_HT_DATA_W);
  endfunction

  // index entry, family 0 has 16 mask bits and family 1 has 48
  function automatic int idx_data_w(bit family);
    return family ? JL_IE_V6_DATA_W : JL_IE_V4_DATA_W;
  endfunction

  function automatic int idx_word_w(bit family);
    return family ? JL_IE_V6_DATA_W + JL_IE_V6_CHECK_W : JL_IE_V4_DATA_W + JL_IE_V4_CHECK_W;
  endfunction

  function automatic bit [127:0] idx_data(bit family, idx_entry_t entry);
    bit [127:0] data = '0;
    data[JL_IE_VALID_BIT] = entry.short_valid;
    data[JL_IE_LEN_LSB+:JL_SLEN_W] = entry.short_length[JL_SLEN_W-1:0];
    data[JL_IE_NH_LSB+:JL_NH_W] = entry.short_next_hop;
    if (family) data[JL_IE_MASK_LSB+:48] = entry.mask;
    else data[JL_IE_MASK_LSB+:16] = entry.mask[15:0];
    return data;
  endfunction

  // RAM word {check, data}, right aligned
  function automatic bit [127:0] idx_word(bit family, bit [127:0] data);
    int k = idx_data_w(family);
    bit [127:0] word = data & ((128'd1 << k) - 128'd1);
    word |= 128'(secded_check(data, k)) << k;
    return word;
  endfunction

  function automatic bit [127:0] idx_encode(bit family, idx_entry_t entry);
    return idx_word(family, idx_data(family, entry));
  endfunction

  function automatic idx_entry_t idx_unpack(bit family, bit [127:0] data);
    idx_entry_t entry;
    entry.short_valid = data[JL_IE_VALID_BIT];
    entry.short_length = int'(data[JL_IE_LEN_LSB+:JL_SLEN_W]);
    entry.short_next_hop = data[JL_IE_NH_LSB+:JL_NH_W];
    entry.mask = family ? data[JL_IE_MASK_LSB+:48] : {32'd0, data[JL_IE_MASK_LSB+:16]};
    return entry;
  endfunction

  function automatic ecc_check_t idx_check(bit family, bit [127:0] word);
    int k = idx_data_w(family);
    return secded_decode(word & ((128'd1 << k) - 128'd1), 8'(word >> k), k);
  endfunction

  // filter word with even parity in bit 64
  function automatic bit [64:0] bf_encode(bit [63:0] bits);
    return {^bits, bits};
  endfunction

  // counter memory addresses
  function automatic bit [31:0] fcnt_addr(bit [31:0] base, int bank, int word, int words);
    return base + 32'(32 * (bank * words + word));
  endfunction

  function automatic bit [31:0] lcnt_addr(bit [31:0] base, bit family, bit [15:0] top, int length);
    longint index = (longint'(family) * 65536 + longint'(top)) * 64 + longint'(length - 17);
    return base + 32'(4 * index);
  endfunction

  // error log record word 0
  function automatic bit [31:0] log_word0(bit [3:0] ram, bit [3:0] kind, bit [3:0] agent,
                                          bit [7:0] code);
    bit [31:0] word = '0;
    word[JL_ER_SYN_LSB+:8] = code;
    word[JL_ER_RAM_LSB+:4] = ram;
    word[JL_ER_KIND_LSB+:4] = kind;
    word[JL_ER_AGENT_LSB+:4] = agent;
    return word;
  endfunction

  function automatic bit [31:0] log_ht_location(int bank, int bucket, int way);
    return 32'(bank) | (32'(bucket) << 3) | (32'(way) << 17);
  endfunction

  function automatic bit [31:0] log_bf_location(int bank, int word);
    return 32'(bank) | (32'(word) << 5);
  endfunction

endpackage

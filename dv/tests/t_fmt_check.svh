// the testbench's hash and ECC against the shared modules and the seed window

logic [71:0] fmt_key;
wire [86:0] fmt_hash;
logic [87:0] fmt_ht_data;
logic [7:0] fmt_ht_check_in;
wire [7:0] fmt_ht_check;
wire [87:0] fmt_ht_fixed;
wire fmt_ht_corrected, fmt_ht_uncorrectable;
wire [7:0] fmt_ht_syndrome;
logic [41:0] fmt_v4_data;
wire [6:0] fmt_v4_check;
logic [73:0] fmt_v6_data;
wire [7:0] fmt_v6_check;

jl_h3 u_fmt_h3 (
    .key(fmt_key),
    .seed(jl_tb_fmt_pkg::JL_SEED_DEFAULT),
    .hash(fmt_hash)
);

jl_secded_enc #(
    .K (88),
    .CW(8)
) u_fmt_ht_enc (
    .data (fmt_ht_data),
    .check(fmt_ht_check)
);

jl_secded_dec #(
    .K (88),
    .CW(8)
) u_fmt_ht_dec (
    .data_in(fmt_ht_data),
    .check_in(fmt_ht_check_in),
    .data_out(fmt_ht_fixed),
    .corrected(fmt_ht_corrected),
    .uncorrectable(fmt_ht_uncorrectable),
    .syndrome(fmt_ht_syndrome)
);

jl_secded_enc #(
    .K (42),
    .CW(7)
) u_fmt_v4_enc (
    .data (fmt_v4_data),
    .check(fmt_v4_check)
);

jl_secded_enc #(
    .K (74),
    .CW(8)
) u_fmt_v6_enc (
    .data (fmt_v6_data),
    .check(fmt_v6_check)
);

task automatic t_fmt_check();
  int errors = 0;
  bit [31:0] word0, word1, word2;

  // seed window reads the reset matrix
  for (int row = 0; row < 72; row++) begin
    bit [86:0] value;
    csr_write(R_SEED_ROW, row);
    csr_read(R_SEED_DATA0, word0);
    csr_read(R_SEED_DATA1, word1);
    csr_read(R_SEED_DATA2, word2);
    value = {word2[22:0], word1, word0};
    if (value !== jl_tb_fmt_pkg::seed_row[row]) begin
      errors++;
      tb_fail($sformatf("seed row %0d reads %h, expected %h", row, value, jl_tb_fmt_pkg::seed_row[row]));
    end
  end

  // random keys and words, with zero, one and two bit errors
  for (int n = 0; n < 4000; n++) begin
    bit [95:0] word;
    int flips = n % 3;
    int first = $urandom_range(95);
    int second = (first + 1 + $urandom_range(94)) % 96;
    jl_tb_fmt_pkg::ecc_check_t check;
    fmt_key = {$urandom, $urandom, $urandom};
    fmt_ht_data = {$urandom, $urandom, $urandom};
    fmt_v4_data = {$urandom, $urandom};
    fmt_v6_data = {$urandom, $urandom, $urandom};
    #0.1;
    word = {fmt_ht_check, fmt_ht_data};
    if (flips > 0) word[first] ^= 1'b1;
    if (flips > 1) word[second] ^= 1'b1;
    fmt_ht_data = word[87:0];
    fmt_ht_check_in = word[95:88];
    #0.1;
    check = jl_tb_fmt_pkg::ht_check(word);
    if (fmt_hash !== jl_tb_fmt_pkg::h3(fmt_key)) begin
      errors++;
      tb_fail($sformatf("H3 of %h: module %h, testbench %h", fmt_key, fmt_hash, jl_tb_fmt_pkg::h3(fmt_key)));
    end
    if (fmt_v4_check !== jl_tb_fmt_pkg::secded_check(128'(fmt_v4_data), 42) ||
        fmt_v6_check !== jl_tb_fmt_pkg::secded_check(128'(fmt_v6_data), 74)) begin
      errors++;
      tb_fail("index check bits differ from the encoder");
    end
    if ((check.result == jl_tb_fmt_pkg::ECC_CORRECTED) !== fmt_ht_corrected ||
        (check.result == jl_tb_fmt_pkg::ECC_UNCORRECTABLE) !== fmt_ht_uncorrectable ||
        check.syndrome !== fmt_ht_syndrome ||
        (check.result != jl_tb_fmt_pkg::ECC_UNCORRECTABLE && check.data[87:0] !== fmt_ht_fixed)) begin
      errors++;
      tb_fail($sformatf("SECDED of %h with %0d flips: decoder %b%b %h, testbench %0d %h", word, flips,
                        fmt_ht_corrected, fmt_ht_uncorrectable, fmt_ht_syndrome, check.result, check.syndrome));
    end
    if (errors > 10) break;
  end
  $display("fmt check: seed window, H3 and SECDED compared, %0d differences", errors);
endtask

// Cover points of the error log inputs: every error kind from any agent
module jl_cov_log (
    input wire        clk,
    input wire        rst_n,
    input wire        idx_err_valid,
    input wire [63:0] idx_err_rec,
    input wire        bf_err_valid,
    input wire [63:0] bf_err_rec,
    input wire        prb_err_valid,
    input wire [63:0] prb_err_rec,
    input wire        upd_err_valid,
    input wire [63:0] upd_err_rec
);

  // kinds: 1 corrected, 2 uncorrectable, 3 parity, 4 AXI read, 5 AXI write
  function automatic bit kind_is(input bit valid, input bit [63:0] rec, input int code);
    return valid && rec[23:20] == code;
  endfunction

  genvar kind;
  generate
    for (kind = 1; kind < 6; kind = kind + 1) begin : g_kind
      c_error_kind :
      cover property (@(posedge clk) disable iff (!rst_n)
          kind_is(idx_err_valid, idx_err_rec, kind) || kind_is(bf_err_valid, bf_err_rec, kind) ||
          kind_is(prb_err_valid, prb_err_rec, kind) || kind_is(upd_err_valid, upd_err_rec, kind));
    end
  endgenerate

endmodule

bind jl_csr_log jl_cov_log u_cov_log (
    .clk          (clk),
    .rst_n        (rst_n),
    .idx_err_valid(idx_err_valid),
    .idx_err_rec  (idx_err_rec),
    .bf_err_valid (bf_err_valid),
    .bf_err_rec   (bf_err_rec),
    .prb_err_valid(prb_err_valid),
    .prb_err_rec  (prb_err_rec),
    .upd_err_valid(upd_err_valid),
    .upd_err_rec  (upd_err_rec)
);

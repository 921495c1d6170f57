// Cover points of the relocation search: a free way found at each depth
module jl_cov_reloc (
    input wire       clk,
    input wire       rst_n,
    input wire       reloc_search_done,
    input wire       reloc_found,
    input wire [1:0] reloc_moves
);

  genvar depth;
  generate
    for (depth = 1; depth < 4; depth = depth + 1) begin : g_depth
      c_found :
      cover property (@(posedge clk) disable iff (!rst_n)
          reloc_search_done && reloc_found && reloc_moves == depth);
    end
  endgenerate

endmodule

bind jl_upd_reloc jl_cov_reloc u_cov_reloc (
    .clk              (clk),
    .rst_n            (rst_n),
    .reloc_search_done(reloc_search_done),
    .reloc_found      (reloc_found),
    .reloc_moves      (reloc_moves)
);

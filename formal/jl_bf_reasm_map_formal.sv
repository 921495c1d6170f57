// Formal harness for jl_bf_poslen: for any queried mask,
// length i is positive exactly when it is queried and the slot of
// its rank is positive.
module jl_bf_reasm_map_formal (
    input logic [47:0] queried,
    input logic [47:0] by_rank
);

  logic [47:0] pos;

  // the rank of a length counts the queried lengths above it
  function automatic logic [47:0] lengths_of(logic [47:0] mask, logic [47:0] ranked);
    logic [47:0] result = '0;
    logic [5:0] rank = '0;
    for (int i = 47; i >= 0; i--) begin
      if (mask[i]) begin
        result[i] = ranked[rank];
        rank = rank + 6'd1;
      end
    end
    return result;
  endfunction

  jl_bf_poslen dut (
      .queried(queried),
      .by_rank(by_rank),
      .pos    (pos)
  );

  always @(*) begin
    a_map : assert (pos == lengths_of(queried, by_rank));
  end

endmodule

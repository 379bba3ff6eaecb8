module imc_host_select #(
    parameter int unsigned N = 64,
    parameter int unsigned W = 8
) (
    input  logic [N-1:0] onehot,
    input  logic [W-1:0] words [N],
    output logic [W-1:0] word
);

  // the select is one-hot, so the word is an AND-OR of all words
  always_comb begin
    word = '0;
    for (int i = 0; i < N; i++) begin
      word = word | (words[i] & {W{onehot[i]}});
    end
  end

  // checks
  a_onehot :
  assert final ($onehot0(onehot));

endmodule

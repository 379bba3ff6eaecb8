module imc_host_pick #(
    parameter  int unsigned N      = 64,
    parameter  bit          ONEHOT = 1'b0,
    localparam int unsigned IDX_W  = $clog2(N)
) (
    input  logic [    N-1:0] bits,
    output logic             found,
    output logic [IDX_W-1:0] idx
);

  localparam int unsigned LEAVES = 1 << IDX_W;

  assign found = |bits;

  if (ONEHOT) begin : g_encode
    // at most one bit set: the index is the OR of the set positions
    always_comb begin
      idx = '0;
      for (int i = 0; i < N; i++) begin
        if (bits[i]) begin
          idx = idx | IDX_W'(i);
        end
      end
    end
  end else begin : g_lowest
    // lowest set bit as a tree of 2:1 picks
    logic [LEAVES-1:0]            level_found;
    logic [LEAVES-1:0][IDX_W-1:0] level_idx;

    always_comb begin
      level_found = LEAVES'(bits);
      for (int i = 0; i < LEAVES; i++) begin
        level_idx[i] = IDX_W'(i);
      end
      for (int level = 0; level < IDX_W; level++) begin
        for (int i = 0; i < (LEAVES >> (level + 1)); i++) begin
          level_idx[i]   = level_found[2*i] ? level_idx[2*i] : level_idx[2*i+1];
          level_found[i] = level_found[2*i] || level_found[2*i+1];
        end
      end
      idx = level_idx[0];
    end
  end

  // checks
  if (ONEHOT) begin : g_chk
    a_onehot :
    assert final ($onehot0(bits));
  end

endmodule

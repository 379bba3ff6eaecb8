module imc_host_free #(
    parameter  int unsigned N     = 64,
    localparam int unsigned IDX_W = $clog2(N)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] busy,
    input  logic             take,
    output logic             ready,
    output logic [IDX_W-1:0] idx
);

  logic [N-1:0]     free_next;
  logic             next_found;
  logic [IDX_W-1:0] next_idx;

  // next free tracker, found a cycle ahead; a tracker freed now is seen a cycle later
  always_comb begin
    free_next = ~busy;
    if (take) begin
      free_next[idx] = 1'b0;
    end
  end

  imc_host_pick #(
      .N(N)
  ) u_pick (
      .bits (free_next),
      .found(next_found),
      .idx  (next_idx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
      idx   <= '0;
    end else begin
      ready <= next_found;
      idx   <= next_idx;
    end
  end

  // checks
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ready && !busy[idx]);

endmodule

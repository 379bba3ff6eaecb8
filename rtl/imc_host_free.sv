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

  logic [    N-1:0] offered;
  logic             any_found;
  logic [IDX_W-1:0] any_idx;
  logic             other_found;
  logic [IDX_W-1:0] other_idx;

  // next free tracker, found a cycle ahead from registered state only: the lowest
  // free one, and the lowest but the one offered now in case that is taken
  always_comb begin
    offered = '0;
    offered[idx] = ready;
  end

  imc_host_pick #(
      .N(N)
  ) u_any (
      .bits (~busy),
      .found(any_found),
      .idx  (any_idx)
  );

  imc_host_pick #(
      .N(N)
  ) u_other (
      .bits (~busy & ~offered),
      .found(other_found),
      .idx  (other_idx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
      idx   <= '0;
    end else if (take) begin
      ready <= other_found;
      idx   <= other_idx;
    end else begin
      ready <= any_found;
      idx   <= any_idx;
    end
  end

  // checks
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ready && !busy[idx]);

endmodule

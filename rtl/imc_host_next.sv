module imc_host_next #(
    parameter  int unsigned N       = 64,
    parameter  bit          REOFFER = 1'b1,
    localparam int unsigned IDX_W   = $clog2(N)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] bits,
    input  logic             take,
    output logic             valid,
    output logic [IDX_W-1:0] idx,
    output logic [    N-1:0] offered,
    output logic [IDX_W-1:0] next_idx
);

  logic             any_found;
  logic [IDX_W-1:0] any_idx;
  logic             other_found;
  logic [IDX_W-1:0] other_idx;

  // the lowest set bit is offered a cycle after it is found, from registered
  // state only
  always_comb begin
    offered = '0;
    offered[idx] = valid;
  end

  imc_host_pick #(
      .N(N)
  ) u_any (
      .bits (bits),
      .found(any_found),
      .idx  (any_idx)
  );

  if (REOFFER) begin : g_reoffer
    // the lowest but the one offered now is found as well, and offered
    // instead when the current offer is taken
    imc_host_pick #(
        .N(N)
    ) u_other (
        .bits (bits & ~offered),
        .found(other_found),
        .idx  (other_idx)
    );
  end else begin : g_pause
    // nothing is offered in the cycle after a take, so the take stays off the
    // index and whatever the user reads by it
    assign other_found = 1'b0;
    assign other_idx   = any_idx;
  end

  assign next_idx = take ? other_idx : any_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 1'b0;
      idx   <= '0;
    end else begin
      valid <= take ? other_found : any_found;
      idx   <= next_idx;
    end
  end

  // checks
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> valid);

endmodule

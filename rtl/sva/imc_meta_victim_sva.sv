module imc_meta_victim_sva #(
    parameter int unsigned WAYS = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [        WAYS-1:0] valid,
    input logic [        WAYS-1:0] busy,
    input logic [        WAYS-1:0] recent,
    input logic                    found,
    input logic [$clog2(WAYS)-1:0] way
);

  logic [WAYS-1:0] eligible;
  logic [WAYS-1:0] cold;

  assign eligible = valid & ~busy;
  assign cold     = eligible & ~recent;

  // an empty way first, then a cold one, and never a busy one
  a_found :
  assert property (@(posedge clk) disable iff (!rst_n) (|(~valid | eligible)) |-> found);
  a_empty_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(&valid) |-> !valid[way]);
  a_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (found && valid[way]) |-> !busy[way]);
  a_cold_first :
  assert property (@(posedge clk) disable iff (!rst_n) ((&valid) && (|cold)) |-> cold[way]);

endmodule

// the victim choice has no clock, so it is checked from the way state
bind imc_meta_ways imc_meta_victim_sva #(
    .WAYS(WAYS)
) u_victim_sva (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (u_victim.valid),
    .busy  (u_victim.busy),
    .recent(u_victim.recent),
    .found (u_victim.found),
    .way   (u_victim.way)
);

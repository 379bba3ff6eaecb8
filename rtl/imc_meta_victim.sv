module imc_meta_victim #(
  parameter int unsigned WAYS = 8
) (
  input  logic [WAYS-1:0]         valid,
  input  logic [WAYS-1:0]         busy,
  input  logic [WAYS-1:0]         recent,
  output logic                    found,
  output logic [$clog2(WAYS)-1:0] way
);

  localparam int unsigned WAY_W = $clog2(WAYS);

  logic [WAYS-1:0] eligible;
  logic [WAYS-1:0] cold;
  logic [WAY_W-1:0] free_way;
  logic [WAY_W-1:0] cold_way;
  logic [WAY_W-1:0] any_way;

  assign eligible = valid & ~busy;
  assign cold     = eligible & ~recent;

  // an empty way first, then one not used since the last sweep, then any
  always_comb begin
    free_way = '0;
    cold_way = '0;
    any_way  = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!valid[w]) begin
        free_way = WAY_W'(w);
      end
      if (cold[w]) begin
        cold_way = WAY_W'(w);
      end
      if (eligible[w]) begin
        any_way = WAY_W'(w);
      end
    end
  end

  assign found = !(&valid) || (|eligible);
  assign way   = !(&valid) ? free_way : (|cold) ? cold_way : any_way;

endmodule

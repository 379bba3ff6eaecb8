module imc_host_age #(
    parameter imc_pkg::imc_cfg_t CFG   = imc_pkg::IMC_CFG,
    parameter int unsigned       N     = 64,
    parameter int unsigned       PORTS = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        alloc,
    input  logic [$clog2(N)-1:0]        alloc_idx,
    input  logic [    PORTS-1:0][N-1:0] req,
    output logic [    PORTS-1:0][N-1:0] gnt
);

  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned ROWS_PAD = 1 << IDX_W;

  // low_first_q[i][j], kept for j > i only: entry i was allocated before entry j
  logic [N-1:0] low_first_q  [N];
  logic [N-1:0] alloc_onehot;

  // written by compare, so an index past N writes nothing
  always_comb begin
    for (int j = 0; j < N; j++) begin
      alloc_onehot[j] = (IDX_W'(j) == alloc_idx);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        low_first_q[i] <= '0;
      end
    end else if (alloc) begin
      for (int i = 0; i < N; i++) begin
        if (alloc_onehot[i]) begin
          low_first_q[i] <= '0;
        end else begin
          low_first_q[i] <= low_first_q[i] | (alloc_onehot & ({N{1'b1}} << (i + 1)));
        end
      end
    end
  end

  // Entry i waits for the requesters above it that it was not allocated
  // before, a part of its own row, and for those below it that were allocated
  // before it, a part of its column. The columns of all entries are gathered at
  // once as the OR of the requesting rows, in a balanced tree of whole rows.
  function automatic logic [N-1:0] or_rows(input logic [N-1:0] rows[N]);
    logic [N-1:0] level[ROWS_PAD];
    for (int r = 0; r < ROWS_PAD; r++) begin
      level[r] = '0;
    end
    for (int r = 0; r < N; r++) begin
      level[r] = rows[r];
    end
    for (int span = ROWS_PAD / 2; span >= 1; span = span / 2) begin
      for (int r = 0; r < span; r++) begin
        level[r] = level[r] | level[r+span];
      end
    end
    return level[0];
  endfunction

  // oldest requester per port
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [N-1:0] req_rows[N];
    logic [N-1:0] below_older;

    always_comb begin
      for (int r = 0; r < N; r++) begin
        req_rows[r] = req[p][r] ? low_first_q[r] : '0;
      end
    end

    assign below_older = or_rows(req_rows);

    for (genvar i = 0; i < N; i++) begin : g_gnt
      assign gnt[p][i] = req[p][i] && !below_older[i] && !(|(req[p] & ~low_first_q[i] & ~({N{1'b1}} >> (N - 1 - i))));
    end
  end

  // checks
  for (genvar p = 0; p < PORTS; p++) begin : g_chk
    a_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt[p]));
    a_grant :
    assert property (@(posedge clk) disable iff (!rst_n) (|req[p]) |-> (|gnt[p]));
  end

endmodule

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

  // low_first_q[i][j], kept for j > i only: entry i was allocated before entry j
  logic [N-1:0] low_first_q[N];
  logic [N-1:0] older[N];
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

  // older[i][j]: entry j was allocated before entry i
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (j < i) begin
          older[i][j] = low_first_q[j][i];
        end else if (j > i) begin
          older[i][j] = !low_first_q[i][j];
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

  // oldest requester per port
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    for (genvar i = 0; i < N; i++) begin : g_gnt
      assign gnt[p][i] = req[p][i] && !(|(req[p] & older[i]));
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

module imc_meta_pick
  import imc_pkg::*;
#(
  parameter int unsigned SOURCES = 4
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic [SOURCES-1:0]               in_valid,
  input  logic [SOURCES-1:0][PAGE_W-1:0]   in_page,
  output logic                             out_valid,
  output logic [PAGE_W-1:0]                out_page
);

  // one page a cycle, round robin from the source after the last one taken;
  // the others are dropped, as every reader takes the pages as hints
  localparam int unsigned SRC_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  logic [SRC_W-1:0] next_q;
  logic             pick_valid;
  logic [SRC_W-1:0] pick;

  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int unsigned k = SOURCES; k > 0; k--) begin
      logic [SRC_W-1:0] s;
      s = SRC_W'((32'(next_q) + k - 1) % SOURCES);
      if (in_valid[s]) begin
        pick_valid = 1'b1;
        pick       = s;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q    <= '0;
      out_valid <= 1'b0;
      out_page  <= '0;
    end else begin
      out_valid <= pick_valid;
      if (pick_valid) begin
        next_q   <= SRC_W'((32'(pick) + 1) % SOURCES);
        out_page <= in_page[pick];
      end
    end
  end

endmodule

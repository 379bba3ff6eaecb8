module imc_meta_pick_sva
  import imc_pkg::*;
#(
    parameter  int unsigned SOURCES = 4,
    localparam int unsigned SRC_W   = (SOURCES > 1) ? $clog2(SOURCES) : 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [SOURCES-1:0]             in_valid,
    input logic [SOURCES-1:0][PAGE_W-1:0] in_page,
    input logic                           out_valid,
    input logic [ PAGE_W-1:0]             out_page,
    input logic                           pick_valid,
    input logic [  SRC_W-1:0]             pick
);

  logic [SOURCES-1:0]             in_valid_q;
  logic [SOURCES-1:0][PAGE_W-1:0] in_page_q;
  logic [SOURCES-1:0]             page_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
      in_page_q  <= '0;
    end else begin
      in_valid_q <= in_valid;
      in_page_q  <= in_page;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      page_seen[s] = in_valid_q[s] && (in_page_q[s] == out_page);
    end
  end

  a_pick_offered :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> in_valid[pick]);
  a_out_each_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (|in_valid_q));
  a_out_page :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (|page_seen));

endmodule

bind imc_meta_pick imc_meta_pick_sva #(
    .SOURCES(SOURCES)
) u_pick_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_page   (in_page),
    .out_valid (out_valid),
    .out_page  (out_page),
    .pick_valid(pick_valid),
    .pick      (pick)
);

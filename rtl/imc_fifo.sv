module imc_fifo #(
  parameter int unsigned DEPTH = 4,
  parameter type         T     = logic [31:0]
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     push,
  input  T                         push_data,
  output logic                     full,
  input  logic                     pop,
  output T                         pop_data,
  output logic                     empty,
  output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  T mem [DEPTH];
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (push && !full) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (pop && !empty) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      count <= count + CNT_W'(push && !full) - CNT_W'(pop && !empty);
    end
  end

  always_ff @(posedge clk) begin
    if (push && !full) begin
      mem[wr_ptr] <= push_data;
    end
  end

  assign full     = (count == CNT_W'(DEPTH));
  assign empty    = (count == 0);
  assign pop_data = mem[rd_ptr];

  // checks
  property no_overflow;
    @(posedge clk) disable iff (!rst_n) push |-> !full;
  endproperty
  property no_underflow;
    @(posedge clk) disable iff (!rst_n) pop |-> !empty;
  endproperty
  a_no_overflow:  assert property (no_overflow);
  a_no_underflow: assert property (no_underflow);

endmodule

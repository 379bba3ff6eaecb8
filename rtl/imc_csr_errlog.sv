module imc_csr_errlog
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG,
  parameter int unsigned KINDS = 14,
  parameter int unsigned KIND_W = 4,
  parameter int unsigned ADDR_W = MEM_ADDR_W,
  parameter int unsigned COUNT_W = 16
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic [KINDS:1]              error,
  input  logic [KINDS:1][ADDR_W-1:0]  error_addr,
  input  logic                        clear,
  output logic                        valid,
  output logic [KIND_W-1:0]           kind,
  output logic                        overflow,
  output logic [COUNT_W-1:0]          count,
  output logic [ADDR_W-1:0]           addr
);

  localparam int unsigned SUM_W = $clog2(KINDS + 1);

  logic [KINDS:1]    first;
  logic              first_hit;
  logic [KIND_W-1:0] first_kind;
  logic [ADDR_W-1:0] first_addr;
  logic [SUM_W-1:0]  errors;

  logic              hit_q;
  logic [KIND_W-1:0] kind_q;
  logic [ADDR_W-1:0] addr_q;
  logic [SUM_W-1:0]  errors_q;

  logic [COUNT_W:0]  count_sum;
  logic [COUNT_W-1:0] count_base;

  // lowest kind of the cycle and the number of errors
  assign first = error & ~(error - 1'b1);

  always_comb begin
    first_kind = '0;
    first_addr = '0;
    errors     = '0;
    for (int k = 1; k <= KINDS; k++) begin
      first_kind = first_kind | (first[k] ? KIND_W'(k) : '0);
      first_addr = first_addr | (first[k] ? error_addr[k] : '0);
      errors     = errors + SUM_W'(error[k]);
    end
  end

  assign first_hit = |error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q    <= 1'b0;
      kind_q   <= '0;
      errors_q <= '0;
    end else begin
      hit_q    <= first_hit;
      kind_q   <= first_kind;
      errors_q <= errors;
    end
  end

  always_ff @(posedge clk) begin
    addr_q <= first_addr;
  end

  // log; a clear in the cycle of a new error starts the new log with it
  assign count_base = clear ? '0 : count;
  assign count_sum  = (COUNT_W + 1)'(count_base) + (COUNT_W + 1)'(errors_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid    <= 1'b0;
      kind     <= '0;
      overflow <= 1'b0;
      count    <= '0;
      addr     <= '0;
    end else begin
      if (clear) begin
        valid    <= 1'b0;
        kind     <= '0;
        overflow <= 1'b0;
        addr     <= '0;
      end
      if (hit_q) begin
        if (!valid || clear) begin
          valid <= 1'b1;
          kind  <= kind_q;
          addr  <= addr_q;
        end
        overflow <= (overflow && !clear) || (valid && !clear) || (errors_q > SUM_W'(1));
      end
      count <= count_sum[COUNT_W] ? '1 : count_sum[COUNT_W-1:0];
    end
  end

  // checks
  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past((count == '1) && !clear) |-> (count == '1));

  a_valid_with_count :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> count != '0);

  a_kind_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid |-> (kind != '0) && (kind <= KIND_W'(KINDS)));

  a_one_first :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first));

  a_overflow_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> valid);

endmodule

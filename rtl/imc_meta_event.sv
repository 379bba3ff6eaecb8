module imc_meta_event #(
  parameter int unsigned SOURCES = 4,
  parameter int unsigned COUNT_W = 4
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic [SOURCES-1:0] in,
  output logic               pulse
);

  // several sources may fire in one cycle, and the pulses are spread over
  // the next cycles; the count saturates, which can only happen if the
  // sources fire above one per cycle for long
  localparam int unsigned SUM_W = $clog2(SOURCES + 1);

  logic [COUNT_W-1:0] pending_q;
  logic [SUM_W-1:0]   sum;
  logic [COUNT_W:0]   next;

  always_comb begin
    sum = '0;
    for (int unsigned i = 0; i < SOURCES; i++) begin
      sum = sum + SUM_W'(in[i]);
    end
  end

  assign pulse = (pending_q != '0);
  assign next  = (COUNT_W + 1)'(pending_q) + (COUNT_W + 1)'(sum) - (COUNT_W + 1)'(pulse);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (next[COUNT_W]) begin
      pending_q <= '1;
    end else begin
      pending_q <= next[COUNT_W-1:0];
    end
  end

  // checks
  property no_pulse_from_nothing;
    @(posedge clk) disable iff (!rst_n) pulse |-> ($past(pulse) || $past(|in));
  endproperty
  a_no_pulse_from_nothing: assert property (no_pulse_from_nothing);

endmodule

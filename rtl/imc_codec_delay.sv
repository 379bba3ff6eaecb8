module imc_codec_delay #(
    parameter int unsigned STAGES = 1,
    parameter type         data_t = logic
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  data_t in,
    output logic  out_valid,
    output data_t out
);

  if (STAGES == 0) begin : g_direct
    assign out_valid = in_valid;
    assign out = in;
  end else begin : g_delay
    logic [STAGES-1:0] valid_q;
    data_t data_q[STAGES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q[0] <= in_valid;
        for (int s = 1; s < STAGES; s++) begin
          valid_q[s] <= valid_q[s-1];
        end
      end
    end

    // data moves only with its valid
    always_ff @(posedge clk) begin
      if (in_valid) begin
        data_q[0] <= in;
      end
      for (int s = 1; s < STAGES; s++) begin
        if (valid_q[s-1]) begin
          data_q[s] <= data_q[s-1];
        end
      end
    end

    assign out_valid = valid_q[STAGES-1];
    assign out = data_q[STAGES-1];
  end

  // checks
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##(STAGES) out_valid);

endmodule

module imc_reset_sync (
  input  logic clk,
  input  logic rst_n_in,
  output logic rst_n_out
);

  logic [1:0] sync;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync <= '0;
    end else begin
      sync <= {sync[0], 1'b1};
    end
  end

  assign rst_n_out = sync[1];

endmodule

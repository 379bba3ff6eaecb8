// behavioural stand-in for the group cursor scan, for this testbench only
module imc_layout_scan
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG
) (
  input  logic         clk,
  input  logic         rst_n,
  input  logic         in_valid,
  input  imc_entry_t   in,
  output logic         out_valid,
  output imc_cursors_t out
);

  localparam int unsigned SS = CFG.scan_stages;

  logic         v_q [SS];
  imc_cursors_t c_q [SS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < SS; j++) begin
        v_q[j] <= 1'b0;
      end
    end else begin
      v_q[0] <= in_valid;
      c_q[0] <= tb_meta_pkg::scan(in);
      for (int j = 1; j < SS; j++) begin
        v_q[j] <= v_q[j-1];
        c_q[j] <= c_q[j-1];
      end
    end
  end

  assign out_valid = v_q[SS-1];
  assign out       = c_q[SS-1];

endmodule

module imc_meta_flip #(
  parameter int unsigned WIDTH    = 72,
  parameter type         inject_t = imc_pkg::ecc_inject_t
) (
  input  inject_t          inject,
  input  logic             enable,
  output logic [WIDTH-1:0] mask
);

  always_comb begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      mask[i] = enable && ((32'(inject.bit0) == i) || (inject.two_bits && (32'(inject.bit1) == i)));
    end
  end

endmodule

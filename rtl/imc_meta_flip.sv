module imc_meta_flip #(
  parameter int unsigned WIDTH    = 72,
  parameter type         inject_t = imc_pkg::ecc_inject_t
) (
  input  inject_t          inject,
  input  logic             enable,
  output logic [WIDTH-1:0] mask
);

  // a bit index past the width flips nothing
  logic [WIDTH-1:0] first;
  logic [WIDTH-1:0] second;

  assign first  = WIDTH'(1) << inject.bit0;
  assign second = inject.two_bits ? (WIDTH'(1) << inject.bit1) : '0;
  assign mask   = enable ? (first | second) : '0;

endmodule

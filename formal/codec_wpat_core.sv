module codec_wpat_core (
  input  logic                       clk,
  input  logic [imc_pkg::DATA_W-1:0] line,
  output logic [imc_pkg::DATA_W-1:0] enc,
  output logic [imc_pkg::ENC_BITS_W-1:0] bits,
  output logic [3:0]                 buckets,
  output logic [imc_pkg::DATA_W-1:0] data
);

  import imc_pkg::*;

  logic [DATA_W-1:0] enc_q;

  always_ff @(posedge clk) begin
    enc_q <= enc;
  end

  imc_comp_wpat #(
    .LINE_W (DATA_W),
    .BITS_W (ENC_BITS_W),
    .COUNT_W(4)
  ) u_comp (
    .clk    (clk),
    .advance(3'b111),
    .line   (line),
    .enc    (enc),
    .bits   (bits),
    .buckets(buckets)
  );

  imc_decomp_wpat #(
    .LINE_W(DATA_W)
  ) u_decomp (
    .clk    (clk),
    .advance(2'b11),
    .slot   (enc),
    .slot_q2(enc_q),
    .data   (data)
  );

endmodule

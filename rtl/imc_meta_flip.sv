module imc_meta_flip #(
  parameter int unsigned DATA_BITS = 64,
  parameter int unsigned CODE_BITS = 72,
  parameter int unsigned WORDS     = 1,
  parameter type         inject_t  = imc_pkg::ecc_inject_t
) (
  input  inject_t                      inject,
  input  logic                         enable,
  output logic [WORDS*CODE_BITS-1:0]   mask
);

  // The injected positions count the data bits of all words first and then
  // the check bits of each word in code order (overall parity first), while
  // the coders interleave data and check bits. Each code bit is therefore
  // matched against its own position. A position past the last flips nothing.
  localparam int unsigned CHECK_BITS = CODE_BITS - DATA_BITS;

  function automatic int unsigned log2_floor(input int unsigned value);
    int unsigned result;
    result = 0;
    while ((value >> (result + 1)) != 0) begin
      result++;
    end
    return result;
  endfunction

  function automatic int unsigned position(input int unsigned index);
    int unsigned word;
    int unsigned place;
    word  = index / CODE_BITS;
    place = index % CODE_BITS;
    if (place == 0) begin
      return WORDS * DATA_BITS + word * CHECK_BITS;
    end
    if ((place & (place - 1)) == 0) begin
      return WORDS * DATA_BITS + word * CHECK_BITS + log2_floor(place) + 1;
    end
    return word * DATA_BITS + place - log2_floor(place) - 2;
  endfunction

  for (genvar i = 0; i < WORDS * CODE_BITS; i++) begin : g_bit
    localparam int unsigned POSITION = position(i);

    assign mask[i] = enable && ((32'(inject.bit0) == POSITION)
                                || (inject.two_bits && 32'(inject.bit1) == POSITION));
  end

endmodule

module imc_meta_secded_enc #(
  parameter int unsigned DATA_BITS = 64,
  parameter int unsigned CODE_BITS = 72
) (
  input  logic [DATA_BITS-1:0] data,
  output logic [CODE_BITS-1:0] code
);

  // extended hamming code: bit 0 is the overall parity, bits 1 and up are
  // hamming positions with check bits at the powers of two
  localparam int unsigned HAM_BITS = CODE_BITS - 1;
  localparam int unsigned CHECK_BITS = HAM_BITS - DATA_BITS;

  function automatic int unsigned data_pos(input int unsigned index);
    int unsigned count;
    count = 0;
    for (int unsigned p = 1; p <= HAM_BITS; p++) begin
      if ((p & (p - 1)) != 0) begin
        if (count == index) begin
          return p;
        end
        count++;
      end
    end
    return 0;
  endfunction

  logic [HAM_BITS:0] word;

  always_comb begin
    word = '0;
    for (int unsigned i = 0; i < DATA_BITS; i++) begin
      word[data_pos(i)] = data[i];
    end
    for (int unsigned j = 0; j < CHECK_BITS; j++) begin
      for (int unsigned p = 1; p <= HAM_BITS; p++) begin
        if (((p >> j) & 1) == 1 && p != (1 << j)) begin
          word[1 << j] = word[1 << j] ^ word[p];
        end
      end
    end
    word[0] = ^word[HAM_BITS:1];
  end

  assign code = word;

  // checks
  if ((1 << CHECK_BITS) < HAM_BITS + 1) begin : g_bad_width
    $error("too few check bits for the data width");
  end

endmodule

module imc_meta_secded_dec #(
  parameter int unsigned DATA_BITS = 64,
  parameter int unsigned CODE_BITS = 72
) (
  input  logic [CODE_BITS-1:0] code,
  output logic [DATA_BITS-1:0] raw,
  output logic [DATA_BITS-1:0] data,
  output logic [CODE_BITS-1:0] fixed,
  output logic                 err_single,
  output logic                 err_double
);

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

  logic [CHECK_BITS-1:0] syndrome;
  logic                  parity;
  logic                  in_range;

  // syndrome and overall parity
  always_comb begin
    syndrome = '0;
    for (int unsigned j = 0; j < CHECK_BITS; j++) begin
      for (int unsigned p = 1; p <= HAM_BITS; p++) begin
        if (((p >> j) & 1) == 1) begin
          syndrome[j] = syndrome[j] ^ code[p];
        end
      end
    end
  end

  assign parity   = ^code;
  assign in_range = (int'(syndrome) <= HAM_BITS);

  // a parity error with a syndrome past the last position is at least three
  // flips, so it is reported as uncorrectable
  assign err_single = parity && in_range;
  assign err_double = (!parity && (syndrome != '0)) || (parity && !in_range);

  always_comb begin
    for (int unsigned p = 0; p <= HAM_BITS; p++) begin
      fixed[p] = code[p] ^ (err_single && (int'(syndrome) == p));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DATA_BITS; i++) begin
      raw[i]  = code[data_pos(i)];
      data[i] = fixed[data_pos(i)];
    end
  end

endmodule

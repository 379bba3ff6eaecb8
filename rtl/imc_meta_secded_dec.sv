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

  localparam int unsigned HAM_BITS   = CODE_BITS - 1;
  localparam int unsigned CHECK_BITS = HAM_BITS - DATA_BITS;

  typedef logic [CHECK_BITS-1:0][CODE_BITS-1:0] masks_t;

  // data runs between the check positions, as in the encoder
  function automatic int unsigned run_first(input int unsigned j);
    return (1 << j) + 1;
  endfunction

  function automatic int unsigned run_length(input int unsigned j);
    int unsigned last;
    last = (1 << (j + 1)) - 1;
    if (last > HAM_BITS) begin
      last = HAM_BITS;
    end
    return (last >= run_first(j)) ? last - run_first(j) + 1 : 0;
  endfunction

  function automatic int unsigned run_data(input int unsigned j);
    return run_first(j) - j - 2;
  endfunction

  // code positions that each syndrome bit covers
  function automatic masks_t syndrome_masks();
    masks_t masks;
    masks = '0;
    for (int unsigned p = 1; p <= HAM_BITS; p++) begin
      for (int unsigned j = 0; j < CHECK_BITS; j++) begin
        masks[j][p] = 1'(p >> j);
      end
    end
    return masks;
  endfunction

  localparam masks_t SYNDROME_MASK = syndrome_masks();

  logic [CHECK_BITS-1:0] syndrome;
  logic                  parity;
  logic                  in_range;
  logic [CODE_BITS-1:0]  flip;

  // syndrome and overall parity
  for (genvar j = 0; j < CHECK_BITS; j++) begin : g_syndrome
    assign syndrome[j] = ^(code & SYNDROME_MASK[j]);
  end

  assign parity   = ^code;
  assign in_range = (int'(syndrome) <= HAM_BITS);

  // a parity error with a syndrome past the last position is at least three
  // flips, so it is reported as uncorrectable
  assign err_single = parity && in_range;
  assign err_double = (!parity && (syndrome != '0)) || (parity && !in_range);

  // a single error at syndrome 0 is the overall parity bit
  assign flip  = err_single ? (CODE_BITS'(1) << syndrome) : '0;
  assign fixed = code ^ flip;

  // data runs
  for (genvar j = 1; j < CHECK_BITS; j++) begin : g_run
    if (run_length(j) > 0) begin : g_take
      assign raw[run_data(j) +: run_length(j)]  = code[run_first(j) +: run_length(j)];
      assign data[run_data(j) +: run_length(j)] = fixed[run_first(j) +: run_length(j)];
    end
  end

endmodule

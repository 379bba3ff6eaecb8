module imc_meta_secded_enc #(
  parameter int unsigned DATA_BITS = 64,
  parameter int unsigned CODE_BITS = 72
) (
  input  logic [DATA_BITS-1:0] data,
  output logic [CODE_BITS-1:0] code
);

  // extended hamming code: bit 0 is the overall parity, bits 1 and up are
  // hamming positions with check bits at the powers of two
  localparam int unsigned HAM_BITS   = CODE_BITS - 1;
  localparam int unsigned CHECK_BITS = HAM_BITS - DATA_BITS;

  typedef logic [CHECK_BITS-1:0][DATA_BITS-1:0] masks_t;

  // the data bits between two check positions are a contiguous run, so the
  // data is placed by slices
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

  // data bits that each check bit covers, and those of odd weight in the
  // overall parity (a position with an even count of set bits)
  function automatic masks_t check_masks();
    masks_t masks;
    int unsigned p;
    int unsigned i;
    masks = '0;
    i = 0;
    for (p = 1; p <= HAM_BITS; p++) begin
      if ((p & (p - 1)) != 0) begin
        for (int unsigned j = 0; j < CHECK_BITS; j++) begin
          masks[j][i] = 1'(p >> j);
        end
        i++;
      end
    end
    return masks;
  endfunction

  function automatic logic [DATA_BITS-1:0] parity_mask();
    logic [DATA_BITS-1:0] mask;
    int unsigned p;
    int unsigned i;
    mask = '0;
    i = 0;
    for (p = 1; p <= HAM_BITS; p++) begin
      if ((p & (p - 1)) != 0) begin
        mask[i] = !(1'($countones(p)));
        i++;
      end
    end
    return mask;
  endfunction

  localparam masks_t               CHECK_MASK  = check_masks();
  localparam logic [DATA_BITS-1:0] PARITY_MASK = parity_mask();

  // data runs
  for (genvar j = 1; j < CHECK_BITS; j++) begin : g_run
    if (run_length(j) > 0) begin : g_place
      assign code[run_first(j) +: run_length(j)] = data[run_data(j) +: run_length(j)];
    end
  end

  // check bits and overall parity
  for (genvar j = 0; j < CHECK_BITS; j++) begin : g_check
    assign code[1 << j] = ^(data & CHECK_MASK[j]);
  end

  assign code[0] = ^(data & PARITY_MASK);

  // checks
  if ((1 << CHECK_BITS) < HAM_BITS + 1) begin : g_bad_width
    $error("too few check bits for the data width");
  end

endmodule

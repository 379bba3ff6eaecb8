module imc_meta_data
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG       = IMC_CFG,
  parameter type      entry_t   = imc_entry_t,
  parameter type      cursors_t = imc_cursors_t,
  parameter type      inject_t  = ecc_inject_t
) (
  input  logic                                                    clk,
  input  logic                                                    en,
  input  logic                                                    we,
  input  logic [$clog2(CFG.meta_sets)+$clog2(CFG.meta_ways)-1:0]  addr,
  input  entry_t                                                  wentry,
  input  cursors_t                                                wcursors,
  input  inject_t                                                 inject,
  input  logic                                                    inject_grant,

  // read result, one cycle after the read
  output entry_t                                                  rd_raw,
  output entry_t                                                  rd_fixed,
  output logic [$bits(entry_t)/64-1:0]                            rd_single,
  output logic [$bits(entry_t)/64-1:0]                            rd_double,
  output cursors_t                                                rd_cursors
);

  localparam int unsigned LINES     = CFG.meta_sets * CFG.meta_ways;
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned CODE_BITS = 72;
  localparam int unsigned WORDS     = $bits(entry_t) / WORD_BITS;
  localparam int unsigned STORED_W    = WORDS * CODE_BITS;

  logic [STORED_W-1:0] wcode;
  logic [STORED_W-1:0] flip;
  logic [STORED_W-1:0] rcode;
  logic [STORED_W-1:0] stored;

  // encode, with the injected flips
  for (genvar i = 0; i < WORDS; i++) begin : g_enc
    imc_meta_secded_enc #(
      .DATA_BITS(WORD_BITS),
      .CODE_BITS(CODE_BITS)
    ) u_enc (
      .data(wentry[i*WORD_BITS +: WORD_BITS]),
      .code(wcode[i*CODE_BITS +: CODE_BITS])
    );
  end

  imc_meta_flip #(
    .WIDTH   (STORED_W),
    .inject_t(inject_t)
  ) u_flip (
    .inject(inject),
    .enable(inject_grant),
    .mask  (flip)
  );

  assign stored = wcode ^ flip;

  imc_ram_1p #(
    .DEPTH(LINES),
    .WIDTH(STORED_W)
  ) u_data (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(stored),
    .rdata(rcode)
  );

  imc_ram_1p #(
    .DEPTH(LINES),
    .WIDTH($bits(cursors_t))
  ) u_cursors (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wcursors),
    .rdata(rd_cursors)
  );

  // check and correct
  for (genvar i = 0; i < WORDS; i++) begin : g_dec
    logic [CODE_BITS-1:0] fixed_code;
    logic                 unused_fixed;

    imc_meta_secded_dec #(
      .DATA_BITS(WORD_BITS),
      .CODE_BITS(CODE_BITS)
    ) u_dec (
      .code      (rcode[i*CODE_BITS +: CODE_BITS]),
      .raw       (rd_raw[i*WORD_BITS +: WORD_BITS]),
      .data      (rd_fixed[i*WORD_BITS +: WORD_BITS]),
      .fixed     (fixed_code),
      .err_single(rd_single[i]),
      .err_double(rd_double[i])
    );

    assign unused_fixed = ^fixed_code;
  end

endmodule

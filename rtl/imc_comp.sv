module imc_comp #(
    parameter imc_pkg::imc_cfg_t CFG   = imc_pkg::IMC_CFG,
    parameter type               in_t  = imc_pkg::comp_in_t,
    parameter type               out_t = imc_pkg::comp_out_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    input  in_t  in,
    output logic out_valid,
    output out_t out
);

  import imc_pkg::*;

  localparam int unsigned CORE_STAGES = 4;
  localparam int unsigned EXTRA_STAGES =
      (CFG.comp_stages > CORE_STAGES) ? CFG.comp_stages - CORE_STAGES : 0;
  localparam int unsigned ENCODINGS = 6;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BUCKET_SHIFT = 6;
  localparam logic [COUNT_W-1:0] RAW_BUCKETS = COUNT_W'(BUCKETS_PER_BLOCK);
  localparam logic [ENC_BITS_W-1:0] RAW_BITS = ENC_BITS_W'(DATA_W);
  localparam logic [ENC_BITS_W-1:0] ZERO_BITS = ENC_BITS_W'(51);

  // base-delta encodings by tag: word width, delta bytes and length; tag 3
  // keeps the base's high half instead of deltas
  localparam int unsigned TAG_HIGH_HALF = 3;
  localparam int unsigned BD_WORD_W[ENCODINGS] = '{0, 64, 64, 64, 32, 32};
  localparam int unsigned BD_DELTA_BYTES[ENCODINGS] = '{0, 1, 2, 4, 1, 2};
  localparam int unsigned BD_BITS[ENCODINGS] = '{0, 139, 203, 299, 179, 307};

  function automatic logic [COUNT_W-1:0] buckets_of(input int unsigned bits);
    return COUNT_W'((bits + (1 << BUCKET_SHIFT) - 1) >> BUCKET_SHIFT);
  endfunction

  if (CFG.comp_stages < CORE_STAGES) begin : g_stages_check
    $error("comp_stages below the pipeline depth");
  end

  // stage valids
  logic [CORE_STAGES:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CORE_STAGES-1:1], in_valid};
    end
  end

  // Stages 2 and 3 load in every cycle. Their contents are read only through
  // a valid stage, and an enable on their thousands of bits would make the
  // stage valids the widest nets of the block.
  in_t  line_q1;
  in_t  line_q2;
  in_t  line_q3;
  logic zero_q1;
  logic zero_q2;
  logic zero_q3;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      line_q1 <= in;
      zero_q1 <= (in.data == '0);
    end
    line_q2 <= line_q1;
    zero_q2 <= zero_q1;
    line_q3 <= line_q2;
    zero_q3 <= zero_q2;
  end

  // encoders
  logic [2:0] advance;
  logic [DATA_W-1:0] wpat_enc;
  logic [ENC_BITS_W-1:0] wpat_bits;
  logic [COUNT_W-1:0] wpat_buckets;
  logic [ENCODINGS-1:1] bd_valid;
  logic [ENCODINGS-1:1][DATA_W-1:0] bd_enc;

  assign advance = {2'b11, in_valid};

  imc_comp_wpat #(
      .LINE_W (DATA_W),
      .BITS_W (ENC_BITS_W),
      .COUNT_W(COUNT_W)
  ) u_wpat (
      .clk    (clk),
      .advance(advance),
      .line   (in.data),
      .enc    (wpat_enc),
      .bits   (wpat_bits),
      .buckets(wpat_buckets)
  );

  for (genvar t = 1; t < ENCODINGS; t++) begin : g_bdelta
    imc_comp_bdelta #(
        .LINE_W     (DATA_W),
        .WORD_W     (BD_WORD_W[t]),
        .DELTA_BYTES(BD_DELTA_BYTES[t]),
        .SHARED_HIGH(t == TAG_HIGH_HALF),
        .TAG        (3'(t))
    ) u_bdelta (
        .clk    (clk),
        .advance(advance),
        .line   (in.data),
        .line_q1(line_q1.data),
        .line_q2(line_q2.data),
        .valid  (bd_valid[t]),
        .enc    (bd_enc[t])
    );
  end

  // stage 4: fewest buckets, lowest tag on a tie
  logic [ENCODINGS-1:0] pick;
  logic [COUNT_W-1:0] best_buckets;
  logic [DATA_W-1:0] best_enc;
  logic [ENC_BITS_W-1:0] best_bits;
  logic raw;
  out_t result;

  always_comb begin
    pick = ENCODINGS'(1);
    best_buckets = wpat_buckets;
    for (int t = 1; t < ENCODINGS; t++) begin
      if (bd_valid[t] && (buckets_of(BD_BITS[t]) < best_buckets)) begin
        pick = '0;
        pick[t] = 1'b1;
        best_buckets = buckets_of(BD_BITS[t]);
      end
    end

    best_enc  = wpat_enc & {DATA_W{pick[0]}};
    best_bits = wpat_bits & {ENC_BITS_W{pick[0]}};
    for (int t = 1; t < ENCODINGS; t++) begin
      best_enc |= bd_enc[t] & {DATA_W{pick[t]}};
      best_bits |= ENC_BITS_W'(BD_BITS[t]) & {ENC_BITS_W{pick[t]}};
    end

    raw = (best_buckets > COUNT_W'(MAX_COMP_BUCKETS));

    result = '0;
    result.tag = line_q3.tag;
    result.zero = zero_q3;
    result.raw = raw;
    if (raw) begin
      result.enc  = line_q3.data;
      result.bits = RAW_BITS;
      result.size = SIZE_W'(RAW_BUCKETS);
    end else begin
      result.enc  = best_enc;
      result.bits = best_bits;
      result.size = zero_q3 ? '0 : SIZE_W'(best_buckets);
    end
  end

  out_t out_q4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      out_q4 <= result;
    end
  end

  // output delay beyond the core pipeline
  imc_codec_delay #(
      .STAGES(EXTRA_STAGES),
      .data_t(out_t)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[CORE_STAGES]),
      .in       (out_q4),
      .out_valid(out_valid),
      .out      (out)
  );

  // checks
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##(CFG.comp_stages) out_valid);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
      in_valid, CFG.comp_stages
  ));

  a_size_range :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid |-> (out.size <= SIZE_W'(RAW_BUCKETS))
  );

  a_raw :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid && out.raw |-> (out.size == SIZE_W'(RAW_BUCKETS)) && (out.bits == RAW_BITS) && !out.zero
  );

  a_zero :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid && out.zero |-> (out.size == '0) && (out.bits == ZERO_BITS) && (out.enc == '0)
  );

  a_compressed :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid && !out.raw && !out.zero |->
        (out.size >= SIZE_W'(1)) && (out.size <= SIZE_W'(MAX_COMP_BUCKETS))
        && (out.size == SIZE_W'(buckets_of(
      int'(out.bits)
  ))));

  a_clear_above :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    out_valid && !out.raw |-> ((out.enc >> out.bits) == '0)
  );

endmodule

module imc_decomp #(
    parameter imc_pkg::imc_cfg_t CFG   = imc_pkg::IMC_CFG,
    parameter type               in_t  = imc_pkg::dec_in_t,
    parameter type               out_t = imc_pkg::dec_out_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic mem_in_valid,
    input  in_t  mem_in,
    input  logic local_in_valid,
    input  in_t  local_in,
    output logic local_in_ready,
    output logic out_valid,
    output out_t out
);

  import imc_pkg::*;

  localparam int unsigned CORE_STAGES = 4;
  localparam int unsigned EXTRA_STAGES =
      (CFG.decomp_stages > CORE_STAGES) ? CFG.decomp_stages - CORE_STAGES : 0;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned BUCKET_SHIFT = 6;
  localparam logic [TAG_W-1:0] TAG_WPAT = 3'd0;
  localparam logic [TAG_W-1:0] TAG_WIDE_LAST = 3'd2;
  localparam logic [TAG_W-1:0] TAG_HIGH_HALF = 3'd3;
  localparam logic [TAG_W-1:0] TAG_NARROW_LAST = 3'd5;

  if (CFG.decomp_stages < CORE_STAGES) begin : g_stages_check
    $error("decomp_stages below the pipeline depth");
  end

  // source select, memory first
  logic accept;
  in_t source;
  in_t staged;
  logic [BUCKET_W-1:0] shift;

  assign local_in_ready = !mem_in_valid;
  assign accept = mem_in_valid || local_in_valid;

  always_comb begin
    source = mem_in_valid ? mem_in : local_in;
    shift = (source.tag.enc == DEC_COMP) ? source.tag.offset : '0;
    staged = source;
    staged.beat = source.beat >> {shift, BUCKET_SHIFT'(0)};
  end

  // stage valids
  logic [CORE_STAGES:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CORE_STAGES-1:1], accept};
    end
  end

  // slot and tag
  in_t line_q1;
  in_t line_q2;
  in_t line_q3;

  always_ff @(posedge clk) begin
    if (accept) begin
      line_q1 <= staged;
    end
    if (valid_q[1]) begin
      line_q2 <= line_q1;
    end
    if (valid_q[2]) begin
      line_q3 <= line_q2;
    end
  end

  // decoders
  logic [1:0] advance;
  logic [DATA_W-1:0] wpat_data;
  logic [DATA_W-1:0] wide_data;
  logic [DATA_W-1:0] high_data;
  logic [DATA_W-1:0] narrow_data;

  assign advance = valid_q[2:1];

  imc_decomp_wpat #(
      .LINE_W(DATA_W)
  ) u_wpat (
      .clk    (clk),
      .advance(advance),
      .slot   (line_q1.beat),
      .slot_q2(line_q2.beat),
      .data   (wpat_data)
  );

  imc_decomp_bdelta #(
      .LINE_W     (DATA_W),
      .WORD_W     (64),
      .FIRST_TAG  (3'd1),
      .DELTA_KINDS(2)
  ) u_wide (
      .clk    (clk),
      .advance(advance),
      .slot   (line_q1.beat),
      .data   (wide_data)
  );

  // no adder, so one register stage from the second copy of the slot
  imc_decomp_high_half #(
      .LINE_W(DATA_W)
  ) u_high_half (
      .clk    (clk),
      .advance(valid_q[2]),
      .slot   (line_q2.beat),
      .data   (high_data)
  );

  imc_decomp_bdelta #(
      .LINE_W     (DATA_W),
      .WORD_W     (32),
      .FIRST_TAG  (3'd4),
      .DELTA_KINDS(2)
  ) u_narrow (
      .clk    (clk),
      .advance(advance),
      .slot   (line_q1.beat),
      .data   (narrow_data)
  );

  // stage 4: pick the result
  logic [TAG_W-1:0] line_tag;
  logic unreadable;
  logic lost;
  logic err;
  out_t result;

  assign line_tag = line_q3.beat[TAG_W-1:0];
  assign lost = (line_q3.tag.enc == DEC_COMP) && (line_tag > TAG_NARROW_LAST) && !line_q3.err
                && !line_q3.poison;
  assign unreadable = (line_q3.tag.enc == DEC_ERR) || lost;
  assign err = line_q3.err || line_q3.poison || unreadable;

  always_comb begin
    result = '0;
    result.tag = line_q3.tag;
    result.err = err;
    // a line stored as unreadable is known to be corrupt
    result.poison = line_q3.poison || lost;
    if (!err) begin
      case (line_q3.tag.enc)
        DEC_RAW: begin
          result.data = line_q3.beat;
        end
        DEC_COMP: begin
          if (line_tag == TAG_WPAT) begin
            result.data = wpat_data;
          end else if (line_tag <= TAG_WIDE_LAST) begin
            result.data = wide_data;
          end else if (line_tag == TAG_HIGH_HALF) begin
            result.data = high_data;
          end else begin
            result.data = narrow_data;
          end
        end
        default: begin
          result.data = '0;
        end
      endcase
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
  a_local_blocked :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    local_in_valid && local_in_ready |-> !mem_in_valid
  );

  a_local_stable :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    local_in_valid && !local_in_ready |=> local_in_valid && $stable(
      local_in
  ));

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##(CFG.decomp_stages) out_valid);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
      accept, CFG.decomp_stages
  ));

  a_err_clears :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out.err |-> (out.data == '0));

  a_poison_err :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out.poison |-> out.err);

endmodule

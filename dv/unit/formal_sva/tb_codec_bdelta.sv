module tb_codec_bdelta;

  import imc_pkg::*;
  import imc_tb_pkg::u64_t;
  import imc_tb_pkg::tb_rand_start;
  import imc_tb_pkg::tb_rand_next;
  import imc_tb_pkg::tb_rand_next_range;
  import imc_tb_pkg::STREAM_TEST;

  localparam int unsigned KINDS = 5;
  localparam int unsigned LATENCY = 5;
  localparam int unsigned LINES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [DATA_W-1:0] line;
  logic [KINDS:1] fits;
  logic [KINDS:1][DATA_W-1:0] data;

  // The first rising edge comes at time 2 and reset falls at time 1, so a run from
  // random state sees the falling edge of reset on its own.
  initial begin
    #1;
    forever #1 clk = ~clk;
  end

  // stimulus from the testbench generator, seeded by +SEED, so that every
  // simulator draws the same values
  u64_t stim_rand;

  initial stim_rand = tb_rand_start(STREAM_TEST);

  function automatic int unsigned draw();
    return tb_rand_next(stim_rand);
  endfunction

  function automatic int unsigned draw_range(input int unsigned low, input int unsigned high);
    return tb_rand_next_range(stim_rand, high, low);
  endfunction

  function automatic logic [63:0] draw64();
    logic [31:0] high;
    high = draw();
    return {high, 32'(draw())};
  endfunction

  for (genvar k = 1; k <= KINDS; k++) begin : g_kind
    codec_bdelta_core #(
      .KIND(k)
    ) u_core (
      .clk (clk),
      .line(line),
      .fits(fits[k]),
      .data(data[k])
    );
  end

  // a base with small deltas, mixed with small plain words, in 64- or 32-bit words
  function automatic logic [DATA_W-1:0] random_line();
    logic [DATA_W-1:0] value;
    logic [63:0] base;
    int unsigned word_w;
    int unsigned delta_w;
    base = draw64();
    word_w = (draw_range(0, 1) == 0) ? 64 : 32;
    delta_w = 8 << draw_range(0, 2);
    for (int i = 0; i < DATA_W / word_w; i++) begin
      logic [63:0] delta;
      logic [63:0] word;
      delta = draw64();
      delta = 64'($signed(delta << (64 - delta_w)) >>> (64 - delta_w));
      case (draw_range(0, 6))
        0: word = delta;
        1: word = draw64();
        2: word = {base[63:32], delta[31:0]};
        default: word = base + delta;
      endcase
      if (word_w == 64) begin
        value[i*64+:64] = word;
      end else begin
        value[i*32+:32] = word[31:0];
      end
    end
    if (draw_range(0, 7) == 0) begin
      value = '0;
    end
    return value;
  endfunction

  int unsigned cycle;
  int unsigned checks [KINDS+1];
  int unsigned failed;

  always @(posedge clk) begin
    line <= random_line();
    cycle <= cycle + 1;
    if (rst_n && (cycle >= LATENCY)) begin
      for (int k = 1; k <= KINDS; k++) begin
        if (fits[k]) begin
          checks[k] <= checks[k] + 1;
        end
      end
    end
  end

  for (genvar k = 1; k <= KINDS; k++) begin : g_check
    a_round_trip: assert property (@(posedge clk) disable iff (!rst_n)
      (cycle >= LATENCY) && fits[k] |-> ##2 (data[k] == $past(line, LATENCY)))
    else begin
      failed++;
      $error("kind %0d: line %h decoded as %h", k, $past(line, LATENCY), data[k]);
    end
  end

  initial begin
    int unsigned total;
    cycle = 0;
    foreach (checks[k]) checks[k] = 0;
    failed = 0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (LINES) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    total = 0;
    for (int k = 1; k <= KINDS; k++) begin
      $display("kind %0d: round trips checked %0d", k, checks[k]);
      total += checks[k];
      if (checks[k] < LINES / 20) begin
        failed++;
        $error("kind %0d: too few lines fit", k);
      end
    end
    $display("%0d passed, %0d failed", total - failed, failed);
    if (failed != 0) begin
      $fatal(1, "formal_sva codec_bdelta failed");
    end
    $finish;
  end

endmodule

module tb_codec_wpat;

  import imc_pkg::*;
  import imc_tb_pkg::u64_t;
  import imc_tb_pkg::tb_rand_start;
  import imc_tb_pkg::tb_rand_next;
  import imc_tb_pkg::tb_rand_next_range;
  import imc_tb_pkg::STREAM_TEST;

  localparam int unsigned WORDS = DATA_W / 32;
  localparam int unsigned LATENCY = 5;
  localparam int unsigned LINES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [DATA_W-1:0] line;
  // the encoded line is checked only through its decode
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DATA_W-1:0] enc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENC_BITS_W-1:0] bits;
  logic [3:0] buckets;
  logic [DATA_W-1:0] data;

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

  codec_wpat_core u_core (
    .clk    (clk),
    .line   (line),
    .enc    (enc),
    .bits   (bits),
    .buckets(buckets),
    .data   (data)
  );

  // words drawn from every pattern class, with few plain words so most lines fit
  function automatic logic [31:0] random_word();
    logic [31:0] value;
    value = draw();
    case (draw_range(0, 9))
      0: return '0;
      1: return {{28{value[3]}}, value[3:0]};
      2: return {{24{value[7]}}, value[7:0]};
      3: return {4{value[7:0]}};
      4: return {{16{value[15]}}, value[15:0]};
      5: return {value[31:16], 16'h0};
      6: return {{8{value[15]}}, value[15:8], {8{value[7]}}, value[7:0]};
      7: return {value[31:1], 1'b1};
      default: return (draw_range(0, 3) == 0) ? value : '0;
    endcase
  endfunction

  int unsigned cycle;
  int unsigned checks;
  int unsigned failed;
  int unsigned too_long;

  always @(posedge clk) begin
    logic [DATA_W-1:0] next;
    for (int i = 0; i < WORDS; i++) begin
      next[i*32+:32] = random_word();
    end
    line <= next;
    cycle <= cycle + 1;
    if (rst_n && (cycle >= LATENCY)) begin
      if (bits <= ENC_BITS_W'(DATA_W)) begin
        checks <= checks + 1;
      end else begin
        too_long <= too_long + 1;
      end
    end
  end

  // a line whose encoding fits decodes back to itself two cycles after its length is known
  a_round_trip: assert property (@(posedge clk) disable iff (!rst_n)
    (cycle >= LATENCY) && (bits <= ENC_BITS_W'(DATA_W)) |-> ##2 (data == $past(line, LATENCY)))
  else begin
    failed++;
    $error("round trip: line %h decoded as %h", $past(line, LATENCY), data);
  end

  a_buckets: assert property (@(posedge clk) disable iff (!rst_n)
    (cycle >= LATENCY) |-> (buckets == 4'((11'(bits) + 11'd63) >> 6)))
  else begin
    failed++;
    $error("bucket count %0d for %0d bits", buckets, bits);
  end

  initial begin
    cycle = 0;
    checks = 0;
    failed = 0;
    too_long = 0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (LINES) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    $display("round trips checked %0d, lines too long %0d", checks, too_long);
    if (checks < LINES / 2) begin
      failed++;
      $error("too few lines fit: %0d", checks);
    end
    $display("%0d passed, %0d failed", checks - failed, failed);
    if (failed != 0) begin
      $fatal(1, "formal_sva codec_wpat failed");
    end
    $finish;
  end

endmodule

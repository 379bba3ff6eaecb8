module imc_repack_decide
  import imc_pkg::*;
(
  input  logic [SIZE_W-1:0]   max_size,
  input  logic [CURSOR_W-1:0] tail,
  input  logic                any_zero,
  input  logic                any_unread,
  input  logic                tight,
  input  logic                repeat_hit,
  input  logic                pool_low,
  input  logic [3:0]          mode_slack,
  output logic [SIZE_W-1:0]   uni_b,
  output logic [MODE_W-1:0]   uni_mode,
  output logic                force_raw,
  output logic                pick_uniform,
  output logic [SIZE_W-1:0]   chosen_chunks
);

  logic [SIZE_W-1:0] pk_chunks;

  always_comb begin
    if (max_size <= SIZE_W'(1)) begin
      uni_b    = SIZE_W'(1);
      uni_mode = MODE_U1;
    end else if (max_size == SIZE_W'(2)) begin
      uni_b    = SIZE_W'(2);
      uni_mode = MODE_U2;
    end else if (max_size <= SIZE_W'(4)) begin
      uni_b    = SIZE_W'(4);
      uni_mode = MODE_U4;
    end else begin
      uni_b    = SIZE_W'(8);
      uni_mode = MODE_U8;
    end
  end

  // a chunk holds 64 buckets
  assign pk_chunks = SIZE_W'((tail + CURSOR_W'(63)) >> 6);

  // a page that keeps running out of inflation blocks gets raw slots
  assign force_raw = repeat_hit && !pool_low && !any_unread && !tight;

  always_comb begin
    if (force_raw) begin
      pick_uniform = 1'b1;
    end else if (any_unread && uni_b == SIZE_W'(BUCKETS_PER_BLOCK)) begin
      pick_uniform = 1'b0;
    end else if (tight) begin
      pick_uniform = uni_b < pk_chunks;
    end else if (any_zero) begin
      pick_uniform = !((5'(pk_chunks) + 5'(mode_slack)) <= 5'(uni_b));
    end else begin
      pick_uniform = !(pk_chunks < uni_b);
    end
    chosen_chunks = pick_uniform ? uni_b : pk_chunks;
    if (force_raw) begin
      chosen_chunks = SIZE_W'(CHUNKS_PER_PAGE);
    end
  end

endmodule

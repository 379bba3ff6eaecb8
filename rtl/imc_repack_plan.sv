module imc_repack_plan
  import imc_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,

  // present size of every line, and the repack's kind
  input  logic [LINES_PER_PAGE-1:0][SIZE_W-1:0] size,
  input  logic [LINES_PER_PAGE-1:0]             unread,
  input  logic                                  tight,
  input  logic                                  repeat_hit,
  input  logic                                  pool_low,
  input  logic [3:0]                            mode_slack,

  // packed walk, one line a cycle, then the mode choice
  input  logic                                  start,
  input  logic                                  walk,
  output logic                                  walk_done,
  input  logic                                  apply,
  output logic [SIZE_W-1:0]                     chosen_chunks,

  // layout of the new entry
  output logic [LINES_PER_PAGE-1:0][CODE_W-1:0] code,
  output logic [MODE_W-1:0]                     mode,
  output logic [SIZE_W-1:0]                     bsize,
  output logic [SIZE_W-1:0]                     need_chunks
);

  localparam int unsigned LINES = LINES_PER_PAGE;

  logic [LINE_IDX_W:0]   line_q;
  logic [CURSOR_W-1:0]   cursor_q;
  logic                  have_last_q;
  logic [LINE_IDX_W-1:0] last_q;
  logic [BUCKET_W-1:0]   last_off_q;
  logic [SIZE_W-1:0]     max_q;
  logic                  any_zero_q;
  logic                  any_unread_q;

  // The walk fetches one line's size and unread flag a cycle and places the
  // line fetched in the cycle before, so the size select and the placement
  // lie in different cycles.
  logic                  fetch;
  logic                  step_q;
  logic [LINE_IDX_W-1:0] step_line_q;
  logic [SIZE_W-1:0]     line_size;
  logic                  step_unread;
  logic                  line_fits;
  logic [CURSOR_W-1:0]   line_at;

  assign fetch     = walk && !line_q[LINE_IDX_W];
  assign line_fits = (SIZE_W'(cursor_q[BUCKET_W-1:0]) + line_size) <= SIZE_W'(BUCKETS_PER_BLOCK);
  assign line_at   = line_fits ? cursor_q : {cursor_q[CURSOR_W-1:BUCKET_W] + 1'b1, BUCKET_W'(0)};
  assign walk_done = walk && line_q[LINE_IDX_W] && !step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 1'b0;
    end else begin
      step_q <= fetch && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      step_line_q <= line_q[LINE_IDX_W-1:0];
      line_size   <= size[line_q[LINE_IDX_W-1:0]];
      step_unread <= unread[line_q[LINE_IDX_W-1:0]];
    end
  end

  // the last line of a block takes the rest of it, but an unreadable line stays compressed
  function automatic logic [CODE_W-1:0] stretch(input logic [BUCKET_W-1:0] off, input logic line_unread);
    logic [CODE_W-1:0] rest;
    rest = CODE_W'(BUCKETS_PER_BLOCK) - CODE_W'(off);
    if (line_unread && rest == CODE_W'(BUCKETS_PER_BLOCK)) begin
      return CODE_W'(MAX_COMP_BUCKETS);
    end
    return rest;
  endfunction

  // mode choice
  logic [SIZE_W-1:0] uni_b;
  logic [MODE_W-1:0] uni_mode;
  logic              force_raw;
  logic              pick_uniform;

  imc_repack_decide u_decide (
    .max_size     (max_q),
    .tail         (cursor_q),
    .any_zero     (any_zero_q),
    .any_unread   (any_unread_q),
    .tight        (tight),
    .repeat_hit   (repeat_hit),
    .pool_low     (pool_low),
    .mode_slack   (mode_slack),
    .uni_b        (uni_b),
    .uni_mode     (uni_mode),
    .force_raw    (force_raw),
    .pick_uniform (pick_uniform),
    .chosen_chunks(chosen_chunks)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q       <= '0;
      cursor_q     <= '0;
      have_last_q  <= 1'b0;
      last_q       <= '0;
      last_off_q   <= '0;
      max_q        <= '0;
      any_zero_q   <= 1'b0;
      any_unread_q <= 1'b0;
      code         <= '0;
      mode         <= MODE_PACKED;
      bsize        <= '0;
      need_chunks  <= '0;
    end else if (start) begin
      line_q       <= '0;
      cursor_q     <= '0;
      have_last_q  <= 1'b0;
      max_q        <= '0;
      any_zero_q   <= 1'b0;
      any_unread_q <= 1'b0;
    end else if (walk_done) begin
      if (have_last_q && !tight) begin
        code[last_q] <= stretch(last_off_q, unread[last_q]);
      end
    end else if (walk) begin
      if (fetch) begin
        line_q <= line_q + 1'b1;
      end
      if (step_q) begin
        if (line_size > max_q) begin
          max_q <= line_size;
        end
        if (line_size == '0) begin
          any_zero_q        <= 1'b1;
          code[step_line_q] <= CODE_ZERO;
        end else begin
          if (!line_fits && have_last_q && !tight) begin
            code[last_q] <= stretch(last_off_q, unread[last_q]);
          end
          code[step_line_q] <= CODE_W'(line_size);
          have_last_q <= 1'b1;
          last_q      <= step_line_q;
          last_off_q  <= line_at[BUCKET_W-1:0];
          cursor_q    <= line_at + CURSOR_W'(line_size);
        end
        if (step_unread) begin
          any_unread_q <= 1'b1;
        end
      end
    end else if (apply) begin
      need_chunks <= chosen_chunks;
      if (pick_uniform) begin
        mode  <= force_raw ? MODE_U8 : uni_mode;
        bsize <= force_raw ? SIZE_W'(BUCKETS_PER_BLOCK) : uni_b;
        for (int i = 0; i < LINES; i++) begin
          code[i] <= (size[i] == '0) ? CODE_ZERO : (force_raw ? CODE_RAW : CODE_W'(uni_b));
        end
      end else begin
        mode  <= MODE_PACKED;
        bsize <= '0;
      end
    end
  end

  // checks
  property step_in_walk;
    @(posedge clk) disable iff (!rst_n) step_q |-> walk;
  endproperty
  property walk_alone;
    @(posedge clk) disable iff (!rst_n) !(walk && (start || apply));
  endproperty
  property chunks_fit;
    @(posedge clk) disable iff (!rst_n) apply |-> chosen_chunks <= SIZE_W'(CHUNKS_PER_PAGE);
  endproperty

  a_walk_alone: assert property (walk_alone);
  a_step_in_walk: assert property (step_in_walk);
  a_chunks_fit: assert property (chunks_fit);

endmodule

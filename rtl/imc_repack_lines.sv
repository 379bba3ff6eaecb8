module imc_repack_lines
  import imc_pkg::*;
#(
  parameter type ans_t   = meta_ans_t,
  parameter type freed_t = page_freed_t,
  parameter type dec_t   = dec_out_t,
  parameter type comp_t  = comp_out_t
) (
  input  logic                                  clk,
  input  logic                                  rst_n,

  // read issue: every line needed after a clear, lowest first
  input  logic                                  clear,
  input  logic                                  take,
  output logic                                  next_valid,
  output logic [LINE_IDX_W-1:0]                 next_line,
  output logic                                  got_all,

  // answers, line data and encodings of this engine
  input  logic                                  ans_valid,
  input  ans_t                                  ans,
  input  freed_t                                freed,
  input  logic                                  dec_valid,
  input  dec_t                                  dec,
  input  logic                                  comp_valid,
  input  comp_t                                 comp,
  output logic                                  dec_fail,
  output logic                                  dec_give_up,

  // what the layout needs of each line
  output logic [LINES_PER_PAGE-1:0][SIZE_W-1:0] size,
  output logic [LINES_PER_PAGE-1:0]             unread,
  output logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] old_chunk,
  output logic [LINES_PER_PAGE-1:0][CURSOR_W-2:0] old_at,
  output logic [LINES_PER_PAGE-1:0]             old_raw,
  output logic [LINES_PER_PAGE-1:0]             old_mem
);

  localparam int unsigned LINES       = LINES_PER_PAGE;
  localparam int unsigned CHUNK_IDX_W = 3;

  logic [LINES-1:0] need_q;
  logic [LINES-1:0] got_q;
  logic [LINES-1:0] tried_q;

  logic [LINE_IDX_W-1:0] ans_line;
  logic [LINE_IDX_W-1:0] dec_line;
  logic [LINE_IDX_W-1:0] comp_line;
  logic                  ans_read;
  logic                  ans_retry;

  assign ans_line  = ans.trk[LINE_IDX_W-1:0];
  assign dec_line  = dec.tag.trk[LINE_IDX_W-1:0];
  assign comp_line = comp.tag[LINE_IDX_W-1:0];
  assign ans_read  = ans_valid && (ans.kind == OP_RP_READ);
  assign ans_retry = ans_read && (ans.status != ANS_DONE) && (ans.status != ANS_ERROR);

  always_comb begin
    next_valid = |need_q;
    next_line  = '0;
    for (int i = LINES - 1; i >= 0; i--) begin
      if (need_q[i]) begin
        next_line = LINE_IDX_W'(i);
      end
    end
  end

  assign got_all = &got_q;

  // Data that failed once is read again, and a second failure leaves the line
  // unreadable. The failure is registered first to keep the decompressor's
  // output off the line decode.
  logic                  fail_q;
  logic [LINE_IDX_W-1:0] fail_line_q;

  assign dec_fail    = fail_q;
  assign dec_give_up = fail_q && tried_q[fail_line_q];

  // page block of the slot a line was read from
  logic                   ans_in_page;
  logic [CHUNK_IDX_W-1:0] ans_chunk;

  always_comb begin
    ans_in_page = 1'b0;
    ans_chunk   = '0;
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
      if (freed.chunk[c] != '0 && freed.chunk[c] == ans.block[BLOCK_W-1:BUCKET_W]) begin
        ans_in_page = 1'b1;
        ans_chunk   = CHUNK_IDX_W'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q      <= 1'b0;
      fail_line_q <= '0;
      need_q    <= '0;
      got_q     <= '0;
      tried_q   <= '0;
      unread    <= '0;
      size      <= '0;
      old_chunk <= '0;
      old_at    <= '0;
      old_raw   <= '0;
      old_mem   <= '0;
    end else if (clear) begin
      fail_q  <= 1'b0;
      need_q  <= '1;
      got_q   <= '0;
      tried_q <= '0;
      unread  <= '0;
    end else begin
      if (take) begin
        need_q[next_line] <= 1'b0;
      end
      if (ans_retry) begin
        need_q[ans_line] <= 1'b1;
      end
      if (ans_read && ans.status == ANS_DONE) begin
        old_chunk          <= freed.chunk;
        old_at[ans_line]   <= {ans_chunk, ans.block[BUCKET_W-1:0], ans.offset};
        old_raw[ans_line]  <= ans.raw;
        old_mem[ans_line]  <= ans_in_page;
      end
      fail_q      <= dec_valid && (dec.err || dec.poison);
      fail_line_q <= dec_line;
      if (fail_q) begin
        if (tried_q[fail_line_q]) begin
          got_q[fail_line_q]  <= 1'b1;
          unread[fail_line_q] <= 1'b1;
          size[fail_line_q]   <= SIZE_W'(1);
        end else begin
          tried_q[fail_line_q] <= 1'b1;
          need_q[fail_line_q]  <= 1'b1;
        end
      end
      if (comp_valid) begin
        got_q[comp_line] <= 1'b1;
        size[comp_line]  <= comp.size;
      end
    end
  end

  // checks
  property taken_was_needed;
    @(posedge clk) disable iff (!rst_n) take |-> next_valid;
  endproperty
  a_taken_was_needed: assert property (taken_was_needed);

endmodule

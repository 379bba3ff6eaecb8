module imc_repack_engine
  import imc_pkg::*;
#(
  parameter imc_cfg_t    CFG       = IMC_CFG,
  parameter int unsigned ENGINE    = 0,
  parameter type         op_t      = meta_op_t,
  parameter type         ans_t     = meta_ans_t,
  parameter type         entry_t   = imc_entry_t,
  parameter type         cursors_t = imc_cursors_t,
  parameter type         freed_t   = page_freed_t,
  parameter type         dec_t     = dec_out_t,
  parameter type         comp_t    = comp_out_t,
  parameter type         wr_req_t  = mem_wr_req_t
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [3:0]            mode_slack,
  input  logic                  repeat_hit,
  input  logic                  pool_low,

  // page to repack
  input  logic                  start_valid,
  input  logic [PAGE_W-1:0]     start_page,
  input  logic                  start_tight,
  output logic                  start_ready,
  output logic                  busy,
  output logic [PAGE_W-1:0]     busy_page,

  // page lock
  output logic                  lock_take,
  output logic [PAGE_W-1:0]     lock_page,
  output logic                  lock_release,

  // metadata ops
  output logic                  op_valid,
  output op_t                   op,
  input  logic                  op_ready,
  output entry_t                swap_entry,
  output cursors_t              swap_cursors,
  input  logic                  ans_valid,
  input  ans_t                  ans,
  input  freed_t                freed,
  input  logic                  wake_fill,
  input  logic                  rd_credit,
  input  logic [LINES_PER_PAGE-1:0] buffered,

  // line data
  input  logic                  dec_valid,
  input  dec_t                  dec,
  input  logic                  comp_valid,
  input  comp_t                 comp,

  // host writes still on their way to the memory port
  input  logic [7:0]            host_pending,
  input  logic                  host_pop,

  // chunks
  output logic                  alloc_req,
  input  logic                  alloc_gnt,
  input  logic [PTR_W-1:0]      alloc_ptr,
  input  logic                  alloc_valid,
  input  logic                  alloc_crit,
  input  logic [PTR_W:0]        free_count,
  output logic                  free_valid,
  output logic [PTR_W-1:0]      free_ptr,
  input  logic                  free_ready,

  // block writes
  output logic                  wr_valid,
  output wr_req_t               wr,
  input  logic                  wr_ready,
  input  logic                  wr_done,
  input  logic                  wr_err,
  input  logic                  wr_merged,

  // events
  output logic                  ev_done,
  output logic                  ev_abort,
  output logic                  ev_finish,
  output logic                  ev_fail,
  output logic                  ev_rd_err,
  output logic                  ev_wr_err,
  output logic                  ev_unreadable
);

  localparam int unsigned LINES      = LINES_PER_PAGE;
  localparam int unsigned BLOCK_W6   = LINE_IDX_W;
  localparam int unsigned SETTLE     = 4;
  localparam int unsigned SETTLE_W   = 3;
  localparam int unsigned COUNT_W    = 8;
  localparam int unsigned CHUNK_IDX_W = 3;
  localparam logic [DATA_W-1:0] UNREADABLE_ENC = DATA_W'(6);

  typedef enum logic [3:0] {
    S_IDLE,
    S_LOCK,
    S_SETTLE,
    S_DRAIN,
    S_READ,
    S_PLAN,
    S_DECIDE,
    S_KEEP,
    S_ALLOC,
    S_EMIT_RD,
    S_EMIT_PL,
    S_WAITB,
    S_SWAP,
    S_FREE
  } state_e;

  typedef enum logic [1:0] {
    RESTART_NONE,
    RESTART_NOW,
    RESTART_POOL
  } restart_e;

  state_e   state;
  restart_e restart;
  logic [PAGE_W-1:0] page_q;
  logic              tight_q;
  logic              fail_q;

  // line state
  logic [LINES-1:0]             need_q;
  logic [LINES-1:0]             got_q;
  logic [LINES-1:0]             tried_q;
  logic [LINES-1:0]             unread_q;
  logic [LINES-1:0][SIZE_W-1:0] size_q;
  logic [LINES-1:0][CODE_W-1:0] code_q;

  // op register
  logic                   op_q;
  op_kind_e               op_kind_q;
  logic [LINE_IDX_W-1:0]  op_line_q;
  logic                   op_fire;
  logic                   sleep_q;
  logic                   poisoned_q;
  logic [COUNT_W-1:0]     pend_ops_q;
  logic [COUNT_W-1:0]     pend_data_q;
  logic [COUNT_W-1:0]     pend_comp_q;
  logic [RB_W-1:0]        held_q;

  // settle and drain
  logic [SETTLE_W-1:0]    settle_q;
  logic [COUNT_W-1:0]     drain_q;

  // plan
  logic [LINE_IDX_W:0]    pi_q;
  logic [CURSOR_W-1:0]    pq_q;
  logic                   have_last_q;
  logic [LINE_IDX_W-1:0]  last_q;
  logic [BUCKET_W-1:0]    last_off_q;
  logic [SIZE_W-1:0]      max_q;
  logic                   any_zero_q;
  logic                   any_unread_q;

  // layout
  logic [MODE_W-1:0]      mode_q;
  logic [SIZE_W-1:0]      bsize_q;
  logic [SIZE_W-1:0]      need_chunks_q;
  logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] new_chunk_q;
  logic [CHUNKS_PER_PAGE-1:0]            taken_q;
  logic [CHUNKS_PER_PAGE-1:0]            keep_q;

  // where each line stood before the repack
  logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] old_chunk_q;
  logic [LINES-1:0][CURSOR_W-2:0]        old_at_q;
  logic [LINES-1:0]                      old_raw_q;
  logic [LINES-1:0]                      old_mem_q;
  logic [LINES-1:0]                      buffered_q;
  cursors_t               cursors_q;

  // emit
  logic [LINE_IDX_W:0]    ei_q;
  logic [CURSOR_W-1:0]    eq_q;
  logic [CURSOR_W-1:0]    pos_q;
  logic [CODE_W-1:0]      ecode_q;
  logic                   eunread_q;

  logic                   have_blk_q;
  logic [BLOCK_W6-1:0]    cur_blk_q;
  logic [DATA_W-1:0]      blk_data_q;
  logic [COUNT_W-1:0]     written_q;
  logic [COUNT_W-1:0]     acked_q;
  logic                   wr_fail_q;

  // chunks to free
  logic [CHUNKS_PER_PAGE-1:0]            flist_valid_q;
  logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] flist_q;
  logic [CHUNK_IDX_W-1:0]                flist_idx;
  logic                                  free_last;

  // ---------------------------------------------------------------------
  // line buffers
  logic [LINE_IDX_W-1:0] rd_line;
  logic                  rd_en;
  logic [DATA_W-1:0]     data_rdata;
  logic [DATA_W-1:0]     enc_rdata;
  logic                  dec_ok;
  logic [LINE_IDX_W-1:0] dec_line;
  logic [LINE_IDX_W-1:0] comp_line;

  assign dec_line  = dec.tag.trk[LINE_IDX_W-1:0];
  assign comp_line = comp.tag[LINE_IDX_W-1:0];
  assign dec_ok    = dec_valid && !dec.err && !dec.poison;

  imc_ram_1r1w #(
    .DEPTH(LINES),
    .WIDTH(DATA_W)
  ) u_data (
    .clk  (clk),
    .we   (dec_ok),
    .waddr(dec_line),
    .wdata(dec.data),
    .re   (rd_en),
    .raddr(rd_line),
    .rdata(data_rdata)
  );

  imc_ram_1r1w #(
    .DEPTH(LINES),
    .WIDTH(DATA_W)
  ) u_enc (
    .clk  (clk),
    .we   (comp_valid),
    .waddr(comp_line),
    .wdata(comp.enc),
    .re   (rd_en),
    .raddr(rd_line),
    .rdata(enc_rdata)
  );

  // ---------------------------------------------------------------------
  // read issue: lowest line still needed
  logic                  next_valid;
  logic [LINE_IDX_W-1:0] next_line;
  logic                  load_read;
  logic                  reads_done;
  logic                  reads_idle;

  always_comb begin
    next_valid = |need_q;
    next_line  = '0;
    for (int i = LINES - 1; i >= 0; i--) begin
      if (need_q[i]) begin
        next_line = LINE_IDX_W'(i);
      end
    end
  end

  assign op_fire    = op_valid && op_ready;
  assign load_read  = (state == S_READ) && next_valid && !sleep_q && !poisoned_q
                      && (!op_q || op_fire);
  assign reads_idle = !op_q && (pend_ops_q == '0) && (pend_data_q == '0) && (pend_comp_q == '0);
  assign reads_done = (&got_q) && reads_idle;

  assign op_valid  = op_q && ((op_kind_q != OP_RP_READ) || rd_credit);
  assign op.kind   = op_kind_q;
  assign op.page   = page_q;
  assign op.line   = op_line_q;
  assign op.trk    = TRK_W'({ENGINE_W'(ENGINE), op_line_q});
  assign op.size   = '0;

  // answers
  logic ans_retry;
  logic ans_miss;
  logic ans_error;
  logic [LINE_IDX_W-1:0] ans_line;

  assign ans_line  = ans.trk[LINE_IDX_W-1:0];
  assign ans_miss  = ans_valid && (ans.status == ANS_MISS);
  assign ans_error = ans_valid && (ans.status == ANS_ERROR);
  assign ans_retry = ans_valid && (ans.status != ANS_DONE) && (ans.status != ANS_ERROR);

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

  // data that failed once is read again; a second failure leaves the line unreadable
  logic dec_fail;
  logic dec_give_up;

  assign dec_fail    = dec_valid && (dec.err || dec.poison);
  assign dec_give_up = dec_fail && tried_q[dec_line];

  // ---------------------------------------------------------------------
  // plan: packed walk over the present sizes
  logic [SIZE_W-1:0]   plan_size;
  logic                plan_fits;
  logic [CURSOR_W-1:0] plan_at;

  assign plan_size = size_q[pi_q[LINE_IDX_W-1:0]];
  assign plan_fits = (SIZE_W'(pq_q[BUCKET_W-1:0]) + plan_size) <= SIZE_W'(BUCKETS_PER_BLOCK);
  assign plan_at   = plan_fits ? pq_q : {pq_q[CURSOR_W-1:BUCKET_W] + 1'b1, BUCKET_W'(0)};

  // the last line of a block takes the rest of it, but an unreadable line stays compressed
  function automatic logic [CODE_W-1:0] stretch(input logic [BUCKET_W-1:0] off, input logic unread);
    logic [CODE_W-1:0] rest;
    rest = CODE_W'(BUCKETS_PER_BLOCK) - CODE_W'(off);
    if (unread && rest == CODE_W'(BUCKETS_PER_BLOCK)) begin
      return CODE_W'(MAX_COMP_BUCKETS);
    end
    return rest;
  endfunction

  // ---------------------------------------------------------------------
  // decision
  logic [SIZE_W-1:0]   uni_b;
  logic [MODE_W-1:0]   uni_mode;
  logic [SIZE_W-1:0]   pk_chunks;
  logic                pick_uniform;
  logic [SIZE_W-1:0]   chosen_chunks;

  always_comb begin
    if (max_q <= SIZE_W'(1)) begin
      uni_b    = SIZE_W'(1);
      uni_mode = MODE_U1;
    end else if (max_q == SIZE_W'(2)) begin
      uni_b    = SIZE_W'(2);
      uni_mode = MODE_U2;
    end else if (max_q <= SIZE_W'(4)) begin
      uni_b    = SIZE_W'(4);
      uni_mode = MODE_U4;
    end else begin
      uni_b    = SIZE_W'(8);
      uni_mode = MODE_U8;
    end
  end

  // a chunk holds 64 buckets
  assign pk_chunks = SIZE_W'((pq_q + CURSOR_W'(63)) >> 6);

  // a page that keeps running out of inflation blocks gets raw slots
  logic force_raw;

  assign force_raw = repeat_hit && !pool_low && !any_unread_q && !tight_q;

  always_comb begin
    if (force_raw) begin
      pick_uniform = 1'b1;
    end else if (any_unread_q && uni_b == SIZE_W'(BUCKETS_PER_BLOCK)) begin
      pick_uniform = 1'b0;
    end else if (tight_q) begin
      pick_uniform = uni_b < pk_chunks;
    end else if (any_zero_q) begin
      pick_uniform = !((5'(pk_chunks) + 5'(mode_slack)) <= 5'(uni_b));
    end else begin
      pick_uniform = !(pk_chunks < uni_b);
    end
    chosen_chunks = pick_uniform ? uni_b : pk_chunks;
    if (force_raw) begin
      chosen_chunks = SIZE_W'(CHUNKS_PER_PAGE);
    end
  end

  // ---------------------------------------------------------------------
  // emit: one line every two cycles, blocks in order
  logic [CODE_W-1:0]   emit_code;
  logic                emit_skip;
  logic [CURSOR_W-1:0] emit_at;
  logic                emit_end;
  logic [DATA_W-1:0]   slot_data;
  logic [DATA_W-1:0]   slot_mask;
  logic [DATA_W-1:0]   placed;
  logic [BLOCK_W6-1:0] pos_blk;
  logic                flush_now;
  logic                wr_q;
  wr_req_t             wr_data_q;
  logic                wr_free;
  logic                blk_kept;

  assign emit_end  = ei_q[LINE_IDX_W];
  assign emit_code = code_q[ei_q[LINE_IDX_W-1:0]];
  assign emit_skip = !emit_end && (mode_q == MODE_PACKED) && (emit_code == CODE_ZERO);

  always_comb begin
    if (mode_q != MODE_PACKED) begin
      emit_at = CURSOR_W'(ei_q[LINE_IDX_W-1:0]) * CURSOR_W'(bsize_q);
    end else if ((SIZE_W'(eq_q[BUCKET_W-1:0]) + SIZE_W'(emit_code)) > SIZE_W'(BUCKETS_PER_BLOCK)) begin
      emit_at = {eq_q[CURSOR_W-1:BUCKET_W] + 1'b1, BUCKET_W'(0)};
    end else begin
      emit_at = eq_q;
    end
  end

  // a chunk is kept when every line placed in it stays where it was, in the same form
  logic keep_line;
  logic keep_same;

  assign keep_line = !emit_end && !emit_skip && (emit_code != CODE_ZERO);
  assign keep_same = old_mem_q[ei_q[LINE_IDX_W-1:0]] && !buffered_q[ei_q[LINE_IDX_W-1:0]]
                     && !unread_q[ei_q[LINE_IDX_W-1:0]]
                     && (old_at_q[ei_q[LINE_IDX_W-1:0]] == emit_at[CURSOR_W-2:0])
                     && (old_raw_q[ei_q[LINE_IDX_W-1:0]] == (emit_code == CODE_RAW));

  assign rd_en   = (state == S_EMIT_RD) && !emit_end && !emit_skip;
  assign rd_line = ei_q[LINE_IDX_W-1:0];

  always_comb begin
    slot_mask = '0;
    for (int k = 0; k < BUCKETS_PER_BLOCK; k++) begin
      if (CODE_W'(k) < ecode_q) begin
        slot_mask[k*64+:64] = '1;
      end
    end
    if (eunread_q) begin
      slot_data = UNREADABLE_ENC;
    end else if (ecode_q == CODE_RAW) begin
      slot_data = data_rdata;
    end else begin
      slot_data = enc_rdata & slot_mask;
    end
  end

  assign placed     = slot_data << {pos_q[BUCKET_W-1:0], 6'b0};
  assign pos_blk    = pos_q[CURSOR_W-2:BUCKET_W];
  assign wr_free    = !wr_q || (wr_valid && wr_ready);
  assign flush_now  = (state == S_EMIT_PL) && have_blk_q && (pos_blk != cur_blk_q);
  assign blk_kept   = keep_q[cur_blk_q[BLOCK_W6-1:BUCKET_W]];

  assign wr_valid = wr_q;
  assign wr       = wr_data_q;

  // ---------------------------------------------------------------------
  // chunk lists
  // chunks of the new layout that are neither kept nor taken yet, lowest first
  logic [CHUNKS_PER_PAGE-1:0] need_mask;
  logic [CHUNKS_PER_PAGE-1:0] todo;
  logic [CHUNK_IDX_W-1:0]     todo_idx;

  always_comb begin
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
      need_mask[c] = SIZE_W'(c) < need_chunks_q;
    end
    todo     = need_mask & ~keep_q & ~taken_q;
    todo_idx = '0;
    for (int c = CHUNKS_PER_PAGE - 1; c >= 0; c--) begin
      if (todo[c]) begin
        todo_idx = CHUNK_IDX_W'(c);
      end
    end
  end

  assign alloc_req = (state == S_ALLOC) && (|todo);

  always_comb begin
    flist_idx = '0;
    for (int c = CHUNKS_PER_PAGE - 1; c >= 0; c--) begin
      if (flist_valid_q[c]) begin
        flist_idx = CHUNK_IDX_W'(c);
      end
    end
  end

  assign free_valid = (state == S_FREE) && (|flist_valid_q);
  assign free_last  = !(|flist_valid_q) || (free_ready && $onehot(flist_valid_q));
  assign free_ptr   = flist_q[flist_idx];

  // ---------------------------------------------------------------------
  // new entry
  always_comb begin
    swap_entry      = '0;
    swap_entry.mode = mode_q;
    swap_entry.code = code_q;
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
      if (need_mask[c]) begin
        swap_entry.chunk[c] = new_chunk_q[c];
      end
    end
  end

  assign swap_cursors = cursors_q;

  // ---------------------------------------------------------------------
  // outputs to the queue and the lock
  assign start_ready  = (state == S_IDLE) && (restart == RESTART_NONE);
  assign busy         = (state != S_IDLE) || (restart != RESTART_NONE);
  assign busy_page    = page_q;
  assign lock_take    = (state == S_LOCK);
  assign lock_page    = page_q;

  // abort conditions
  logic abort_read;
  logic abort_pool;
  logic abort_write;
  logic swap_done;
  logic swap_poisoned;

  assign abort_read    = (state == S_READ) && poisoned_q && reads_idle;
  assign abort_pool    = ((state == S_DECIDE) && alloc_crit && (chosen_chunks > SIZE_W'(held_q)))
                         || ((state == S_ALLOC) && alloc_req && !alloc_valid && (free_count == '0));
  assign abort_write   = (state == S_WAITB) && (acked_q == written_q) && wr_fail_q;
  assign swap_done     = (state == S_SWAP) && ans_valid && (ans.kind == OP_RP_SWAP)
                         && (ans.status == ANS_DONE);
  assign swap_poisoned = (state == S_SWAP) && ans_error;

  assign lock_release  = abort_read || abort_pool || abort_write || swap_done || swap_poisoned;

  assign ev_done       = swap_done;
  assign ev_finish     = abort_read || ((state == S_DECIDE) && abort_pool)
                         || ((state == S_FREE) && free_last);
  assign ev_fail       = fail_q || abort_read;
  assign ev_abort      = abort_read || abort_pool || abort_write || swap_poisoned;
  assign ev_rd_err     = dec_fail;
  assign ev_wr_err     = wr_done && wr_err;
  assign ev_unreadable = dec_give_up;

  // ---------------------------------------------------------------------
  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= S_IDLE;
      restart       <= RESTART_NONE;
      page_q        <= '0;
      tight_q       <= 1'b0;
      fail_q        <= 1'b0;
      need_q        <= '0;
      got_q         <= '0;
      tried_q       <= '0;
      unread_q      <= '0;
      size_q        <= '0;
      code_q        <= '0;
      op_q          <= 1'b0;
      op_kind_q     <= OP_RP_READ;
      op_line_q     <= '0;
      sleep_q       <= 1'b0;
      poisoned_q    <= 1'b0;
      pend_ops_q    <= '0;
      pend_data_q   <= '0;
      pend_comp_q   <= '0;
      held_q        <= '0;
      settle_q      <= '0;
      drain_q       <= '0;
      pi_q          <= '0;
      pq_q          <= '0;
      have_last_q   <= 1'b0;
      last_q        <= '0;
      last_off_q    <= '0;
      max_q         <= '0;
      any_zero_q    <= 1'b0;
      any_unread_q  <= 1'b0;
      mode_q        <= MODE_PACKED;
      bsize_q       <= '0;
      need_chunks_q <= '0;
      taken_q       <= '0;
      keep_q        <= '0;
      new_chunk_q   <= '0;
      old_chunk_q   <= '0;
      old_at_q      <= '0;
      old_raw_q     <= '0;
      old_mem_q     <= '0;
      buffered_q    <= '0;
      cursors_q     <= '0;
      ei_q          <= '0;
      eq_q          <= '0;
      pos_q         <= '0;
      ecode_q       <= '0;
      eunread_q     <= 1'b0;
      have_blk_q    <= 1'b0;
      cur_blk_q     <= '0;
      written_q     <= '0;
      acked_q       <= '0;
      wr_fail_q     <= 1'b0;
      wr_q          <= 1'b0;
      wr_data_q     <= '0;
      blk_data_q    <= '0;
      flist_valid_q <= '0;
      flist_q       <= '0;
    end else begin
      // op register
      if (op_fire) begin
        op_q <= 1'b0;
      end
      if (load_read) begin
        op_q              <= 1'b1;
        op_kind_q         <= OP_RP_READ;
        op_line_q         <= next_line;
        need_q[next_line] <= 1'b0;
      end

      // read bookkeeping
      pend_ops_q  <= pend_ops_q + COUNT_W'(op_fire) - COUNT_W'(ans_valid);
      pend_data_q <= pend_data_q + COUNT_W'(ans_valid && ans.status == ANS_DONE
                                             && ans.kind == OP_RP_READ)
                     - COUNT_W'(dec_valid);
      pend_comp_q <= pend_comp_q + COUNT_W'(dec_ok) - COUNT_W'(comp_valid);

      if (ans_valid && ans.kind == OP_RP_READ) begin
        if (ans.status == ANS_DONE) begin
          held_q                <= ans.slot;
          old_chunk_q           <= freed.chunk;
          old_at_q[ans_line]    <= {ans_chunk, ans.block[BUCKET_W-1:0], ans.offset};
          old_raw_q[ans_line]   <= ans.raw;
          old_mem_q[ans_line]   <= ans_in_page;
        end else if (ans_retry) begin
          need_q[ans_line] <= 1'b1;
        end
      end
      if (ans_error && ans.kind == OP_RP_READ) begin
        poisoned_q <= 1'b1;
      end
      if (ans_miss) begin
        sleep_q <= 1'b1;
      end else if (wake_fill) begin
        sleep_q <= 1'b0;
      end

      if (dec_fail) begin
        if (tried_q[dec_line]) begin
          got_q[dec_line]    <= 1'b1;
          unread_q[dec_line] <= 1'b1;
          size_q[dec_line]   <= SIZE_W'(1);
        end else begin
          tried_q[dec_line] <= 1'b1;
          need_q[dec_line]  <= 1'b1;
        end
      end
      if (comp_valid) begin
        got_q[comp_line]  <= 1'b1;
        size_q[comp_line] <= comp.size;
      end

      // block writes
      if (wr_valid && wr_ready) begin
        wr_q <= 1'b0;
      end
      if (wr_done || wr_merged) begin
        acked_q <= acked_q + COUNT_W'(wr_done) + COUNT_W'(wr_merged);
        if (wr_done && wr_err) begin
          wr_fail_q <= 1'b1;
        end
      end

      case (state)
        S_IDLE: begin
          if (restart == RESTART_NOW || (restart == RESTART_POOL && !alloc_crit)) begin
            restart <= RESTART_NONE;
            state   <= S_LOCK;
          end else if (restart == RESTART_NONE && start_valid) begin
            page_q  <= start_page;
            tight_q <= start_tight;
            state   <= S_LOCK;
          end
          fail_q  <= 1'b0;
        end

        S_LOCK: begin
          settle_q <= '0;
          state    <= S_SETTLE;
        end

        // ops that missed the lock are answered within the settle time
        S_SETTLE: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == SETTLE_W'(SETTLE - 1)) begin
            drain_q <= host_pending - COUNT_W'(host_pop);
            state   <= S_DRAIN;
          end
        end

        // host writes answered before the lock reach the memory port before any repack read
        S_DRAIN: begin
          if (drain_q == '0) begin
            need_q       <= '1;
            got_q        <= '0;
            tried_q      <= '0;
            unread_q     <= '0;
            sleep_q      <= 1'b0;
            poisoned_q   <= 1'b0;
            state        <= S_READ;
          end else if (host_pop) begin
            drain_q <= drain_q - 1'b1;
          end
        end

        S_READ: begin
          if (abort_read) begin
            restart <= RESTART_NONE;
            state   <= S_IDLE;
          end else if (reads_done) begin
            buffered_q   <= buffered;
            pi_q         <= '0;
            pq_q         <= '0;
            have_last_q  <= 1'b0;
            max_q        <= '0;
            any_zero_q   <= 1'b0;
            any_unread_q <= 1'b0;
            state        <= S_PLAN;
          end
        end

        S_PLAN: begin
          if (pi_q[LINE_IDX_W]) begin
            if (have_last_q && !tight_q) begin
              code_q[last_q] <= stretch(last_off_q, unread_q[last_q]);
            end
            state <= S_DECIDE;
          end else begin
            pi_q <= pi_q + 1'b1;
            if (plan_size > max_q) begin
              max_q <= plan_size;
            end
            if (plan_size == '0) begin
              any_zero_q                   <= 1'b1;
              code_q[pi_q[LINE_IDX_W-1:0]] <= CODE_ZERO;
            end else begin
              if (!plan_fits && have_last_q && !tight_q) begin
                code_q[last_q] <= stretch(last_off_q, unread_q[last_q]);
              end
              code_q[pi_q[LINE_IDX_W-1:0]] <= CODE_W'(plan_size);
              have_last_q <= 1'b1;
              last_q      <= pi_q[LINE_IDX_W-1:0];
              last_off_q  <= plan_at[BUCKET_W-1:0];
              pq_q        <= plan_at + CURSOR_W'(plan_size);
            end
            if (unread_q[pi_q[LINE_IDX_W-1:0]]) begin
              any_unread_q <= 1'b1;
            end
          end
        end

        S_DECIDE: begin
          need_chunks_q <= chosen_chunks;
          taken_q       <= '0;
          keep_q        <= '1;
          ei_q          <= '0;
          eq_q          <= '0;
          if (pick_uniform) begin
            mode_q  <= force_raw ? MODE_U8 : uni_mode;
            bsize_q <= force_raw ? SIZE_W'(BUCKETS_PER_BLOCK) : uni_b;
            for (int i = 0; i < LINES; i++) begin
              code_q[i] <= (size_q[i] == '0) ? CODE_ZERO
                                             : (force_raw ? CODE_RAW : CODE_W'(uni_b));
            end
            for (int g = 1; g < GROUPS; g++) begin
              cursors_q.start[g] <= CURSOR_W'(g * BUCKETS_PER_BLOCK)
                                    * (force_raw ? CURSOR_W'(BUCKETS_PER_BLOCK) : CURSOR_W'(uni_b));
            end
            cursors_q.tail <= CURSOR_W'(LINES)
                              * (force_raw ? CURSOR_W'(BUCKETS_PER_BLOCK) : CURSOR_W'(uni_b));
          end else begin
            mode_q  <= MODE_PACKED;
            bsize_q <= '0;
          end
          if (abort_pool) begin
            restart <= tight_q ? RESTART_NONE : RESTART_POOL;
            state   <= S_IDLE;
          end else begin
            state <= S_KEEP;
          end
        end

        S_KEEP: begin
          if (emit_end) begin
            for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
              if (!need_mask[c] || old_chunk_q[c] == '0) begin
                keep_q[c] <= 1'b0;
              end
            end
            new_chunk_q <= old_chunk_q;
            state       <= S_ALLOC;
          end else begin
            if (keep_line && !keep_same) begin
              keep_q[emit_at[CURSOR_W-2:BUCKET_W+BUCKET_W]] <= 1'b0;
            end
            if (mode_q == MODE_PACKED && !emit_skip) begin
              eq_q <= emit_at + CURSOR_W'(emit_code);
            end
            ei_q <= ei_q + 1'b1;
          end
        end

        S_ALLOC: begin
          if (alloc_gnt) begin
            new_chunk_q[todo_idx] <= alloc_ptr;
            taken_q[todo_idx]     <= 1'b1;
          end
          if (abort_pool) begin
            restart <= tight_q ? RESTART_NONE : RESTART_POOL;
            flist_valid_q <= taken_q;
            flist_q       <= new_chunk_q;
            state         <= S_FREE;
          end else if (!(|todo)) begin
            ei_q       <= '0;
            eq_q       <= '0;
            have_blk_q <= 1'b0;
            written_q  <= '0;
            acked_q    <= '0;
            wr_fail_q  <= 1'b0;
            state      <= S_EMIT_RD;
          end
        end

        S_EMIT_RD: begin
          if (emit_end) begin
            if (mode_q == MODE_PACKED) begin
              cursors_q.tail <= eq_q;
            end
            if (!have_blk_q || blk_kept) begin
              have_blk_q <= 1'b0;
              state      <= S_WAITB;
            end else if (wr_free) begin
              wr_q            <= 1'b1;
              wr_data_q.block <= {new_chunk_q[cur_blk_q[BLOCK_W6-1:BUCKET_W]], cur_blk_q[BUCKET_W-1:0]};
              wr_data_q.data  <= blk_data_q;
              wr_data_q.strb  <= '1;
              wr_data_q.tag   <= MEM_TAG_W'(ENGINE);
              written_q       <= written_q + 1'b1;
              have_blk_q      <= 1'b0;
              state           <= S_WAITB;
            end
          end else begin
            if (mode_q == MODE_PACKED && ei_q[BUCKET_W-1:0] == '0 && ei_q[LINE_IDX_W-1:BUCKET_W] != '0) begin
              cursors_q.start[ei_q[LINE_IDX_W-1:BUCKET_W]] <= eq_q;
            end
            if (emit_skip) begin
              ei_q <= ei_q + 1'b1;
            end else begin
              pos_q     <= emit_at;
              ecode_q   <= emit_code;
              eunread_q <= unread_q[ei_q[LINE_IDX_W-1:0]];
              if (mode_q == MODE_PACKED) begin
                eq_q <= emit_at + CURSOR_W'(emit_code);
              end
              state <= S_EMIT_PL;
            end
          end
        end

        S_EMIT_PL: begin
          if (!flush_now) begin
            blk_data_q <= have_blk_q ? (blk_data_q | placed) : placed;
            have_blk_q <= 1'b1;
            cur_blk_q  <= pos_blk;
            ei_q       <= ei_q + 1'b1;
            state      <= S_EMIT_RD;
          end else if (wr_free || blk_kept) begin
            if (!blk_kept) begin
              wr_q            <= 1'b1;
              wr_data_q.block <= {new_chunk_q[cur_blk_q[BLOCK_W6-1:BUCKET_W]], cur_blk_q[BUCKET_W-1:0]};
              wr_data_q.data  <= blk_data_q;
              wr_data_q.strb  <= '1;
              wr_data_q.tag   <= MEM_TAG_W'(ENGINE);
              written_q       <= written_q + 1'b1;
            end
            blk_data_q      <= placed;
            cur_blk_q       <= pos_blk;
            ei_q            <= ei_q + 1'b1;
            state           <= S_EMIT_RD;
          end
        end

        S_WAITB: begin
          if (!wr_q && acked_q == written_q) begin
            if (wr_fail_q) begin
              restart <= tight_q ? RESTART_NONE : RESTART_NOW;
              fail_q        <= 1'b1;
              flist_valid_q <= taken_q;
              flist_q       <= new_chunk_q;
              state   <= S_FREE;
            end else begin
              op_q      <= 1'b1;
              op_kind_q <= OP_RP_SWAP;
              op_line_q <= '0;
              sleep_q   <= 1'b0;
              state     <= S_SWAP;
            end
          end
        end

        S_SWAP: begin
          if (!op_q && sleep_q == 1'b0 && ans_valid == 1'b0 && pend_ops_q == '0) begin
            op_q <= 1'b1;
          end
          if (swap_done) begin
            for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
              flist_valid_q[c] <= (freed.chunk[c] != '0) && !keep_q[c];
            end
            flist_q <= freed.chunk;
            state   <= S_FREE;
          end else if (swap_poisoned) begin
            fail_q        <= 1'b1;
            flist_valid_q <= taken_q;
            flist_q       <= new_chunk_q;
            state   <= S_FREE;
          end
        end

        S_FREE: begin
          if (free_valid && free_ready) begin
            flist_valid_q[flist_idx] <= 1'b0;
          end
          if (free_last) begin
            state <= S_IDLE;
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  // checks
  property op_stable;
    @(posedge clk) disable iff (!rst_n) op_q && !op_fire |=> op_q && $stable(op_kind_q) && $stable(op_line_q);
  endproperty
  property wr_stable;
    @(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=> wr_valid && $stable(wr);
  endproperty
  property no_stray_answer;
    @(posedge clk) disable iff (!rst_n) ans_valid |-> pend_ops_q != '0;
  endproperty
  property no_stray_data;
    @(posedge clk) disable iff (!rst_n) dec_valid |-> pend_data_q != '0;
  endproperty
  property no_stray_ack;
    @(posedge clk) disable iff (!rst_n) wr_done || wr_merged |-> acked_q != written_q;
  endproperty
  property grant_when_asked;
    @(posedge clk) disable iff (!rst_n) alloc_gnt |-> alloc_req;
  endproperty
  property kept_not_taken;
    @(posedge clk) disable iff (!rst_n) state == S_ALLOC |-> (keep_q & taken_q) == '0;
  endproperty
  property kept_held;
    @(posedge clk) disable iff (!rst_n) state == S_ALLOC |-> (keep_q & ~need_mask) == '0;
  endproperty
  property chunks_fit;
    @(posedge clk) disable iff (!rst_n) state == S_ALLOC |-> need_chunks_q <= SIZE_W'(CHUNKS_PER_PAGE);
  endproperty

  a_op_stable:        assert property (op_stable);
  a_wr_stable:        assert property (wr_stable);
  a_no_stray_answer:  assert property (no_stray_answer);
  a_no_stray_data:    assert property (no_stray_data);
  a_no_stray_ack:     assert property (no_stray_ack);
  a_grant_when_asked: assert property (grant_when_asked);
  a_chunks_fit:       assert property (chunks_fit);
  a_kept_not_taken:   assert property (kept_not_taken);
  a_kept_held:        assert property (kept_held);

endmodule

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
  input  logic                  start_reclaim,
  input  logic                  yield_restart,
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
  input  meta_wake_t            wake,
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
  output logic                  ev_growth,
  output logic                  ev_abort,
  output logic                  ev_finish,
  output logic                  ev_short,
  output logic                  ev_gain,
  output logic                  ev_fail,
  output logic                  ev_skip,
  output logic                  ev_rd_err,
  output logic                  ev_wr_err,
  output logic                  ev_unreadable
);

  localparam int unsigned LINES      = LINES_PER_PAGE;
  localparam int unsigned SETTLE     = 4;
  localparam int unsigned SETTLE_W   = 3;
  localparam int unsigned COUNT_W    = 8;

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
    S_EMIT,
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
  logic              reclaim_q;
  logic              fail_q;
  logic              short_q;
  logic              gain_q;

  // line state
  logic [LINES-1:0][SIZE_W-1:0] size_q;
  logic [LINES-1:0]             unread_q;
  logic [LINES-1:0][CODE_W-1:0] code_q;

  // op register
  logic                   op_q;
  op_kind_e               op_kind_q;
  logic [LINE_IDX_W-1:0]  op_line_q;
  logic                   op_fire;
  logic                   sleep_q;
  logic                   full_q;
  logic                   poisoned_q;
  logic                   fill_failed_q;
  logic [MSHR_W-1:0]      mshr_q;
  logic [COUNT_W-1:0]     pend_ops_q;
  logic [COUNT_W-1:0]     pend_data_q;
  logic [COUNT_W-1:0]     pend_comp_q;
  logic [RB_W-1:0]        held_q;

  // settle and drain
  logic [SETTLE_W-1:0]    settle_q;
  logic [COUNT_W-1:0]     drain_q;

  // layout
  logic [MODE_W-1:0]      mode_q;
  logic [SIZE_W-1:0]      bsize_q;
  logic [SIZE_W-1:0]      need_chunks_q;
  logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] new_chunk;
  logic [CHUNKS_PER_PAGE-1:0]            keep_mask;
  logic [CHUNKS_PER_PAGE-1:0]            need_mask;

  // where each line stood before the repack
  logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] old_chunk_q;
  logic [LINES-1:0][CURSOR_W-2:0]        old_at_q;
  logic [LINES-1:0]                      old_raw_q;
  logic [LINES-1:0]                      old_mem_q;
  logic [LINES-1:0]                      buffered_q;
  logic                                  reads_clear;

  // block writes
  logic [COUNT_W-1:0]     written;
  logic [COUNT_W-1:0]     acked_q;
  logic                   wr_fail_q;

  // chunks to free
  logic                                  free_last;
  logic                                  swap_gain;

  // ends of a repack
  logic abort_read;
  logic abort_pool;
  logic skip_reclaim;
  logic skip_same;
  logic chunks_same;
  logic abort_write;
  logic swap_done;
  logic swap_poisoned;

  // ---------------------------------------------------------------------
  // line state and read issue
  logic                  next_valid;
  logic [LINE_IDX_W-1:0] next_line;
  logic                  got_all;
  logic                  load_read;
  logic                  reads_done;
  logic                  reads_idle;
  logic                  dec_ok;
  logic                  dec_fail;
  logic                  dec_give_up;

  imc_repack_lines #(
    .ans_t  (ans_t),
    .freed_t(freed_t),
    .dec_t  (dec_t),
    .comp_t (comp_t)
  ) u_lines (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (reads_clear),
    .take       (load_read),
    .next_valid (next_valid),
    .next_line  (next_line),
    .got_all    (got_all),
    .ans_valid  (ans_valid),
    .ans        (ans),
    .freed      (freed),
    .dec_valid  (dec_valid),
    .dec        (dec),
    .comp_valid (comp_valid),
    .comp       (comp),
    .dec_fail   (dec_fail),
    .dec_give_up(dec_give_up),
    .size       (size_q),
    .unread     (unread_q),
    .old_chunk  (old_chunk_q),
    .old_at     (old_at_q),
    .old_raw    (old_raw_q),
    .old_mem    (old_mem_q)
  );

  assign dec_ok      = dec_valid && !dec.err && !dec.poison;
  assign reads_clear = (state == S_DRAIN) && (drain_q == '0);
  assign op_fire    = op_valid && op_ready;
  assign load_read  = (state == S_READ) && next_valid && !sleep_q && !full_q && !poisoned_q
                      && !fill_failed_q && (!op_q || op_fire);
  assign reads_idle = !op_q && (pend_ops_q == '0) && (pend_data_q == '0) && (pend_comp_q == '0);
  assign reads_done = got_all && reads_idle;

  assign op_valid  = op_q && ((op_kind_q != OP_RP_READ) || rd_credit);
  assign op.kind   = op_kind_q;
  assign op.page   = page_q;
  assign op.line   = op_line_q;
  assign op.trk    = TRK_W'({ENGINE_W'(ENGINE), op_line_q});
  assign op.size   = '0;

  // answers
  logic ans_miss;
  logic ans_full;
  logic ans_error;
  logic fill_failed;
  logic named;

  assign ans_miss  = ans_valid && (ans.status == ANS_MISS);
  assign ans_error = ans_valid && (ans.status == ANS_ERROR);
  assign ans_full  = ans_valid && (ans.status == ANS_FULL);

  // a free MSHR kept for this engine, possibly in the cycle of the refusal
  assign named = wake.mshr_free && op_repack(wake.free_kind)
                 && (wake.free_trk[LINE_IDX_W+:ENGINE_W] == ENGINE_W'(ENGINE));

  // the fill this engine sleeps on failed, possibly in the cycle of the miss answer
  assign fill_failed = wake.fill && wake.fill_err
                       && ((sleep_q && wake.mshr == mshr_q) || (ans_miss && wake.mshr == ans.mshr));

  // ---------------------------------------------------------------------
  // plan and mode choice
  logic              plan_done;
  logic [SIZE_W-1:0] chosen_chunks;

  imc_repack_plan u_plan (
    .clk          (clk),
    .rst_n        (rst_n),
    .size         (size_q),
    .unread       (unread_q),
    .tight        (tight_q),
    .repeat_hit   (repeat_hit),
    .pool_low     (pool_low),
    .mode_slack   (mode_slack),
    .start        ((state == S_READ) && reads_done && !abort_read),
    .walk         (state == S_PLAN),
    .walk_done    (plan_done),
    .apply        (state == S_DECIDE),
    .chosen_chunks(chosen_chunks),
    .code         (code_q),
    .mode         (mode_q),
    .bsize        (bsize_q),
    .need_chunks  (need_chunks_q)
  );

  // ---------------------------------------------------------------------
  // keep walk and block emit
  logic                keep_start;
  logic                keep_drop;
  logic [2:0]          keep_drop_index;
  logic                keep_end;
  logic                walk_start;
  logic                emit_start;
  logic                emit_done;

  assign walk_start = (state == S_DECIDE) && !skip_reclaim && !abort_pool;
  assign emit_start = (state == S_ALLOC) && !alloc_req && !skip_same && !abort_pool;

  imc_repack_emit #(
    .ENGINE   (ENGINE),
    .cursors_t(cursors_t),
    .wr_req_t (wr_req_t)
  ) u_emit (
    .clk            (clk),
    .rst_n          (rst_n),
    .mode           (mode_q),
    .bsize          (bsize_q),
    .code           (code_q),
    .unread         (unread_q),
    .old_at         (old_at_q),
    .old_raw        (old_raw_q),
    .old_mem        (old_mem_q),
    .buffered       (buffered_q),
    .keep_start     (walk_start),
    .keep_drop      (keep_drop),
    .keep_drop_index(keep_drop_index),
    .keep_done      (keep_end),
    .emit_start     (emit_start),
    .new_chunk      (new_chunk),
    .keep_mask      (keep_mask),
    .emit_done      (emit_done),
    .written        (written),
    .cursors        (swap_cursors),
    .data_we        (dec_ok),
    .data_line      (dec.tag.trk[LINE_IDX_W-1:0]),
    .data           (dec.data),
    .enc_we         (comp_valid),
    .enc_line       (comp.tag[LINE_IDX_W-1:0]),
    .enc            (comp.enc),
    .wr_valid       (wr_valid),
    .wr             (wr),
    .wr_ready       (wr_ready)
  );

  // ---------------------------------------------------------------------
  // chunk ledger
  logic free_new;
  logic free_old;

  assign keep_start = (state == S_DECIDE);
  assign free_new   = ((state == S_ALLOC) && abort_pool)
                      || ((state == S_WAITB) && !wr_valid && (acked_q == written) && wr_fail_q)
                      || swap_poisoned;
  assign free_old   = swap_done;

  imc_repack_chunks u_chunks (
    .clk            (clk),
    .rst_n          (rst_n),
    .need_chunks    (need_chunks_q),
    .keep_start     (keep_start),
    .keep_drop      (keep_drop),
    .keep_drop_index(keep_drop_index),
    .keep_end       (keep_end),
    .old_chunk      (old_chunk_q),
    .keep           (keep_mask),
    .need_mask      (need_mask),
    .alloc_active   (state == S_ALLOC),
    .alloc_req      (alloc_req),
    .alloc_gnt      (alloc_gnt),
    .alloc_ptr      (alloc_ptr),
    .new_chunk      (new_chunk),
    .free_new       (free_new),
    .free_old       (free_old),
    .swapped_chunk  (freed.chunk),
    .chunks_same    (chunks_same),
    .swap_gain      (swap_gain),
    .free_active    (state == S_FREE),
    .free_valid     (free_valid),
    .free_ptr       (free_ptr),
    .free_ready     (free_ready),
    .free_last      (free_last)
  );

  // ---------------------------------------------------------------------
  // new entry
  always_comb begin
    swap_entry      = '0;
    swap_entry.mode = mode_q;
    swap_entry.code = code_q;
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
      if (need_mask[c]) begin
        swap_entry.chunk[c] = new_chunk[c];
      end
    end
  end

  // ---------------------------------------------------------------------
  // outputs to the queue and the lock
  assign start_ready  = (state == S_IDLE) && (restart == RESTART_NONE);
  assign busy         = (state != S_IDLE) || (restart != RESTART_NONE);
  assign busy_page    = page_q;
  assign lock_take    = (state == S_LOCK);
  assign lock_page    = page_q;

  // abort conditions

  assign abort_read    = (state == S_READ) && (poisoned_q || fill_failed_q) && reads_idle;
  assign abort_pool    = ((state == S_DECIDE) && alloc_crit && (chosen_chunks > SIZE_W'(held_q)))
                         || ((state == S_ALLOC) && alloc_req && !alloc_valid && (free_count == '0));
  assign abort_write   = (state == S_WAITB) && !wr_valid && (acked_q == written) && wr_fail_q;
  // a tight repack that cannot improve the page ends before it takes a chunk
  assign skip_reclaim  = (state == S_DECIDE) && reclaim_q && (chosen_chunks >= SIZE_W'(held_q));
  assign skip_same     = (state == S_ALLOC) && tight_q && chunks_same;
  assign swap_done     = (state == S_SWAP) && ans_valid && (ans.kind == OP_RP_SWAP)
                         && (ans.status == ANS_DONE);
  assign swap_poisoned = (state == S_SWAP) && ans_error;

  assign lock_release  = abort_read || abort_pool || abort_write || swap_done || swap_poisoned
                         || skip_reclaim || skip_same;

  assign ev_done       = swap_done;
  assign ev_growth     = swap_done && !tight_q;
  assign ev_finish     = abort_read || ((state == S_DECIDE) && abort_pool)
                         || ((state == S_FREE) && free_last) || skip_reclaim || skip_same;
  assign ev_skip       = skip_reclaim || skip_same;
  assign ev_fail       = fail_q || abort_read;
  assign ev_short      = short_q || ((state == S_DECIDE) && abort_pool);
  assign ev_gain       = gain_q;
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
      reclaim_q     <= 1'b0;
      fail_q        <= 1'b0;
      short_q       <= 1'b0;
      gain_q        <= 1'b0;
      op_q          <= 1'b0;
      op_kind_q     <= OP_RP_READ;
      op_line_q     <= '0;
      sleep_q       <= 1'b0;
      full_q        <= 1'b0;
      poisoned_q    <= 1'b0;
      fill_failed_q <= 1'b0;
      mshr_q        <= '0;
      pend_ops_q    <= '0;
      pend_data_q   <= '0;
      pend_comp_q   <= '0;
      held_q        <= '0;
      settle_q      <= '0;
      drain_q       <= '0;
      buffered_q    <= '0;
      acked_q       <= '0;
      wr_fail_q     <= 1'b0;
    end else begin
      // op register
      if (op_fire) begin
        op_q <= 1'b0;
      end
      if (load_read) begin
        op_q              <= 1'b1;
        op_kind_q         <= OP_RP_READ;
        op_line_q         <= next_line;
      end

      // read bookkeeping
      pend_ops_q  <= pend_ops_q + COUNT_W'(op_fire) - COUNT_W'(ans_valid);
      pend_data_q <= pend_data_q + COUNT_W'(ans_valid && ans.status == ANS_DONE
                                             && ans.kind == OP_RP_READ)
                     - COUNT_W'(dec_valid);
      pend_comp_q <= pend_comp_q + COUNT_W'(dec_ok) - COUNT_W'(comp_valid);

      if (ans_valid && ans.kind == OP_RP_READ && ans.status == ANS_DONE) begin
        held_q <= ans.slot;
      end
      if (ans_error && ans.kind == OP_RP_READ) begin
        poisoned_q <= 1'b1;
      end
      if (fill_failed) begin
        fill_failed_q <= 1'b1;
      end
      if (ans_miss && !(wake.fill && wake.mshr == ans.mshr)) begin
        sleep_q <= 1'b1;
        mshr_q  <= ans.mshr;
      end else if (wake.fill && wake.mshr == mshr_q) begin
        sleep_q <= 1'b0;
      end
      full_q <= (full_q || ans_full) && !named;

      // block acknowledgements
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
          end else if (restart == RESTART_POOL && yield_restart) begin
            // a waiting command or reclaim takes the engine; the page keeps
            // its buffered lines and is repacked again later
            restart <= RESTART_NONE;
          end else if (restart == RESTART_NONE && start_valid) begin
            page_q    <= start_page;
            tight_q   <= start_tight;
            reclaim_q <= start_tight && start_reclaim;
            state   <= S_LOCK;
          end
          fail_q  <= 1'b0;
          short_q <= 1'b0;
          gain_q  <= 1'b0;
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
            sleep_q       <= 1'b0;
            poisoned_q    <= 1'b0;
            fill_failed_q <= 1'b0;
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
            buffered_q <= buffered;
            state      <= S_PLAN;
          end
        end

        S_PLAN: begin
          if (plan_done) begin
            state <= S_DECIDE;
          end
        end

        S_DECIDE: begin
          if (skip_reclaim) begin
            state <= S_IDLE;
          end else if (abort_pool) begin
            restart <= tight_q ? RESTART_NONE : RESTART_POOL;
            state   <= S_IDLE;
          end else begin
            state <= S_KEEP;
          end
        end

        S_KEEP: begin
          if (keep_end) begin
            state <= S_ALLOC;
          end
        end

        S_ALLOC: begin
          if (skip_same) begin
            state <= S_IDLE;
          end else if (abort_pool) begin
            restart <= tight_q ? RESTART_NONE : RESTART_POOL;
            short_q <= 1'b1;
            state   <= S_FREE;
          end else if (!alloc_req) begin
            acked_q   <= '0;
            wr_fail_q <= 1'b0;
            state     <= S_EMIT;
          end
        end

        S_EMIT: begin
          if (emit_done) begin
            state <= S_WAITB;
          end
        end

        S_WAITB: begin
          if (!wr_valid && acked_q == written) begin
            if (wr_fail_q) begin
              restart <= tight_q ? RESTART_NONE : RESTART_NOW;
              fail_q        <= 1'b1;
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
          if (!op_q && !sleep_q && !full_q && !ans_valid && pend_ops_q == '0) begin
            op_q <= 1'b1;
          end
          if (swap_done) begin
            gain_q <= swap_gain;
            state  <= S_FREE;
          end else if (swap_poisoned) begin
            fail_q <= 1'b1;
            state  <= S_FREE;
          end
        end

        S_FREE: begin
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
  property no_stray_answer;
    @(posedge clk) disable iff (!rst_n) ans_valid |-> pend_ops_q != '0;
  endproperty
  property no_stray_data;
    @(posedge clk) disable iff (!rst_n) dec_valid |-> pend_data_q != '0;
  endproperty
  property no_stray_ack;
    @(posedge clk) disable iff (!rst_n) wr_done || wr_merged |-> acked_q != written;
  endproperty

  a_op_stable:        assert property (op_stable);
  a_no_stray_answer:  assert property (no_stray_answer);
  a_no_stray_data:    assert property (no_stray_data);
  a_no_stray_ack:     assert property (no_stray_ack);

endmodule

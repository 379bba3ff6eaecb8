module imc_alloc #(
  parameter imc_pkg::imc_cfg_t CFG       = imc_pkg::IMC_CFG,
  parameter type               rd_req_t  = imc_pkg::mem_rd_req_t,
  parameter type               wr_req_t  = imc_pkg::mem_wr_req_t,
  parameter type               rd_resp_t = imc_pkg::mem_rd_resp_t,
  parameter type               wr_resp_t = imc_pkg::mem_wr_resp_t,
  parameter type               regs_t    = imc_pkg::imc_regs_t
) (
  input  logic                        clk,
  // the checks' disable iff reads the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  regs_t                       regs,
  input  logic                        alloc_start,
  output logic                        alloc_ready,

  output logic                        alloc_valid,
  output logic [imc_pkg::PTR_W-1:0]   alloc_ptr,
  input  logic                        alloc_pop,
  output logic                        alloc_valid_next,
  output logic [imc_pkg::PTR_W-1:0]   alloc_ptr_next,
  input  logic                        free_valid,
  input  logic [imc_pkg::PTR_W-1:0]   free_ptr,
  output logic                        free_ready,
  output logic [imc_pkg::PTR_W:0]     free_count,
  output logic                        low_wm_hit,
  output logic                        crit_wm_hit,
  output logic                        crit_wm_next,

  output logic                        mem_rd_valid,
  output rd_req_t                     mem_rd,
  input  logic                        mem_rd_ready,
  input  logic                        mem_rd_resp_valid,
  input  rd_resp_t                    mem_rd_resp,
  output logic                        mem_wr_valid,
  output wr_req_t                     mem_wr,
  input  logic                        mem_wr_ready,
  input  logic                        mem_wr_resp_valid,
  input  wr_resp_t                    mem_wr_resp,

  output logic                        ev_alloc,
  output logic                        ev_free,
  output logic                        ev_spill_err,
  output logic                        ev_refill_err,
  output logic                        ev_lost,
  output logic [imc_pkg::PTR_W:0]     ev_lost_count
);

  import imc_pkg::*;

  localparam int unsigned BURST       = CFG.ptr_burst;
  localparam int unsigned BURST_W     = $clog2(BURST);
  localparam int unsigned ROWS        = CFG.ptr_cache / BURST;
  localparam int unsigned ROW_IDX_W   = $clog2(ROWS);
  localparam int unsigned ROW_CNT_W   = $clog2(ROWS + 1);
  localparam int unsigned FILL_W      = $clog2(BURST + 1);
  localparam int unsigned CACHE_W     = $clog2(CFG.ptr_cache + 4 * BURST + 1);
  localparam int unsigned SPILL_ABOVE = CFG.ptr_cache - 2 * BURST;
  localparam int unsigned REFILL_BELOW = (CFG.ptr_cache >= 5 * BURST) ? 2 * BURST : BURST;
  localparam int unsigned REFILLS     = 2;
  localparam int unsigned BEAT_W      = PTR_W - BURST_W + 1;
  localparam int unsigned WORD_W      = DATA_W / BURST;
  localparam int unsigned COUNT_W     = PTR_W + 1;

  typedef logic [BURST-1:0][PTR_W-1:0] row_t;

  typedef enum logic [1:0] {
    SPILL_IDLE = 2'd0,
    SPILL_READ = 2'd1,
    SPILL_SEND = 2'd2,
    SPILL_WAIT = 2'd3
  } spill_e;

  // state
  logic                      started;
  logic [ROW_CNT_W-1:0]      row_cnt;
  logic [ROW_CNT_W-1:0]      row_next;
  logic                      row_any_q;
  logic [ROWS:1]             row_level_q;
  logic [ROW_IDX_W-1:0]      row_top_q;
  logic [ROW_IDX_W-1:0]      row_read_q;
  logic [ROW_IDX_W-1:0]      row_free_q;
  logic                      row_up;
  logic                      row_down;
  logic [1:0]                rows_kept;
  logic                      rows_empty_next;
  row_t                      out_row;
  logic [FILL_W-1:0]         out_cnt;
  logic                      out_any_q;
  row_t                      in_row;
  logic [FILL_W-1:0]         in_cnt;
  logic                      in_any_q;
  logic                      in_full_q;
  logic                      load_pending;
  logic                      rbuf_valid;
  row_t                      rbuf;
  spill_e                    spill_state;
  row_t                      spill_buf;
  logic [BEAT_W-1:0]         stack_beats;
  logic [PTR_W-1:0]          bump_ptr;
  logic [COUNT_W-1:0]        bump_left;
  logic                      bump_any_q;
  logic [FILL_W-1:0]         out_next;
  logic [FILL_W-1:0]         in_next;
  logic [COUNT_W-1:0]        bump_next;
  logic [REFILLS-1:0]        rf_busy;
  logic [REFILLS-1:0]        rf_retry;
  logic [REFILLS-1:0]        rf_resend;
  logic [BLOCK_W-1:0]        rf_block [REFILLS];
  logic [BLOCK_W-1:0]        top_q;
  logic [BLOCK_W-1:0]        stack_base_q;
  logic [BLOCK_W-1:0]        top_less;
  logic [BLOCK_W-1:0]        top_more;
  logic                      rd_out_valid;

  // row RAM
  logic                      ram_we;
  logic [ROW_IDX_W-1:0]      ram_waddr;
  row_t                      ram_wdata;
  logic                      ram_re;
  logic [ROW_IDX_W-1:0]      ram_raddr;
  row_t                      ram_rdata;

  // decisions of this cycle
  logic                      pop_fire;
  logic                      pop_bump;
  logic                      free_fire;
  logic                      cache_empty;
  logic [CACHE_W-1:0]        cache_cnt;
  logic [CACHE_W-1:0]        refill_cnt;
  logic [1:0]                rf_inflight;
  logic                      do_move;
  logic                      do_load;
  logic                      do_spill;
  logic                      do_flush;
  logic                      flush_room;
  logic                      rd_slot_free;
  logic                      do_refill;
  logic                      do_resend;
  logic                      do_resend_fire;
  logic [$clog2(REFILLS)-1:0] new_slot;
  logic [$clog2(REFILLS)-1:0] resend_slot;
  logic                      resp_ok;
  logic                      resp_fail;
  logic                      resp_lost;
  logic [$clog2(REFILLS)-1:0] resp_slot;
  logic                      spill_ok;
  logic                      spill_fail;
  logic                      spill_high_q;
  logic                      refill_low_q;
  logic                      refill_sent_q;
  logic                      spill_done;
  logic [BEAT_W-1:0]         beats_less;
  logic [BEAT_W-1:0]         beats_more;

  // counts
  always_comb begin
    rf_inflight = '0;
    for (int s = 0; s < REFILLS; s++) begin
      rf_inflight = rf_inflight + 2'(rf_busy[s]);
    end
  end

  assign cache_cnt = CACHE_W'({row_cnt, BURST_W'(0)})
                     + CACHE_W'(in_cnt)
                     + CACHE_W'(out_cnt)
                     + (load_pending ? CACHE_W'(BURST) : '0)
                     + (rbuf_valid ? CACHE_W'(BURST) : '0);
  assign refill_cnt = cache_cnt + CACHE_W'({rf_inflight, BURST_W'(0)});
  // the handshakes and the free count's select read flags kept beside the
  // counts, so that no count compare lies ahead of the free count's adders
  assign cache_empty = !row_any_q && !in_any_q && !out_any_q && !load_pending && !rbuf_valid;

  // allocation side
  assign alloc_valid = started && (out_any_q || (cache_empty && bump_any_q));
  assign alloc_ptr   = out_any_q ? out_row[BURST_W'(out_cnt - 1'b1)] : bump_ptr;
  assign pop_fire    = alloc_valid && alloc_pop;
  assign pop_bump    = pop_fire && !out_any_q;

  // the free row moves straight to the allocation side when nothing else is cached
  assign do_move = started && !out_any_q && !load_pending && !row_any_q && !rbuf_valid && in_any_q;
  assign do_load = started && !out_any_q && !load_pending && row_any_q;

  assign free_ready = started && !in_full_q && !do_move;
  assign free_fire  = free_valid && free_ready;

  // refilled rows have rows kept free for them, so they never wait
  assign rows_kept  = rf_inflight + 2'(rbuf_valid);
  assign flush_room = !row_level_q[ROWS-32'(rows_kept)];
  assign do_flush   = in_full_q && !rbuf_valid && flush_room && !do_move;

  // the cache level is compared a cycle ahead to keep the adders off the RAM
  // and stack pointer paths; a refill is not sent in the cycle after another,
  // so that the level it compared counts the one in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_high_q  <= 1'b0;
      refill_low_q  <= 1'b0;
      refill_sent_q <= 1'b0;
    end else begin
      spill_high_q  <= cache_cnt > CACHE_W'(SPILL_ABOVE);
      refill_low_q  <= refill_cnt < CACHE_W'(REFILL_BELOW);
      refill_sent_q <= do_refill;
    end
  end

  assign do_spill = started && (spill_state == SPILL_IDLE) && (rf_busy == '0) && !rbuf_valid
                    && spill_high_q && row_any_q && !do_load;

  // rows held
  assign row_up   = ram_we && !ram_re;
  assign row_down = ram_re && !ram_we;
  assign row_next = row_cnt + ROW_CNT_W'(ram_we) - ROW_CNT_W'(ram_re);

  // The row decisions read a thermometer of the row count and the RAM takes
  // its addresses from registers kept beside it, because the binary count
  // drove all of them and its slew reached about a nanosecond. The read
  // address is a separate copy of the top row for the macros.
  assign rows_empty_next = !ram_we && (ram_re ? !row_level_q[2] : !row_level_q[1]);

  // row RAM ports: a read and a write in one cycle replace the top row
  assign ram_re    = do_load || do_spill;
  assign ram_raddr = row_read_q;
  assign ram_we    = rbuf_valid || do_flush;
  assign ram_waddr = ram_re ? row_top_q : row_free_q;
  assign ram_wdata = rbuf_valid ? rbuf : in_row;

  imc_ram_1r1w #(
    .DEPTH(ROWS),
    .WIDTH(BURST * PTR_W)
  ) u_rows (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (ram_we),
    .waddr(ram_waddr),
    .wdata(ram_wdata),
    .re   (ram_re),
    .raddr(ram_raddr),
    .rdata(ram_rdata)
  );

  // refill requests: a failed read is sent once more before its beat is given up
  always_comb begin
    new_slot     = '0;
    rd_slot_free = 1'b0;
    for (int s = REFILLS - 1; s >= 0; s--) begin
      if (!rf_busy[s]) begin
        rd_slot_free = 1'b1;
        new_slot     = $clog2(REFILLS)'(s);
      end
    end
    resend_slot = '0;
    do_resend   = 1'b0;
    for (int s = REFILLS - 1; s >= 0; s--) begin
      if (rf_resend[s]) begin
        do_resend   = 1'b1;
        resend_slot = $clog2(REFILLS)'(s);
      end
    end
  end

  // a request is loaded only into an empty output register, so the memory
  // port's ready never reaches the request's fields; refills are rare enough
  // that the bubble costs nothing
  assign do_resend_fire = do_resend && !rd_out_valid;

  // A refill never starts with a spill, which would write the beat it reads.
  // The two level flags are never set together, so the refill decision does
  // not wait for the spill decision.
  assign do_refill = started && !do_resend && !rd_out_valid && rd_slot_free
                     && (spill_state == SPILL_IDLE) && (stack_beats != '0)
                     && refill_low_q && !refill_sent_q;

  assign resp_slot = mem_rd_resp.tag[$clog2(REFILLS)-1:0];
  assign resp_ok   = mem_rd_resp_valid && !mem_rd_resp.err && !mem_rd_resp.poison;
  assign resp_fail = mem_rd_resp_valid && (mem_rd_resp.err || mem_rd_resp.poison);
  assign resp_lost = resp_fail && rf_retry[resp_slot];

  assign spill_ok   = mem_wr_resp_valid && !mem_wr_resp.err;
  assign spill_fail = mem_wr_resp_valid && mem_wr_resp.err;

  // both neighbours of the stack top are formed from the register, so the
  // refill decision only selects; a refill and a spill never meet
  assign spill_done = spill_ok && (spill_state == SPILL_WAIT);
  // The steps of the beat count and of the stack top's block are formed as
  // carry masks of the registers alone, so that the refill decision and the
  // spill answer only select. The block is kept beside the count, so a
  // request only selects a block and no add follows the refill decision.
  logic [BEAT_W-1:0]  beats_borrow;
  logic [BEAT_W-1:0]  beats_carry;
  logic [BLOCK_W-1:0] top_borrow;
  logic [BLOCK_W-1:0] top_carry;

  assign beats_borrow[0] = 1'b1;
  assign beats_carry[0]  = 1'b1;
  assign top_borrow[0]   = 1'b1;
  assign top_carry[0]    = 1'b1;

  for (genvar i = 1; i < BEAT_W; i++) begin : g_beats_step
    assign beats_borrow[i] = ~|stack_beats[i-1:0];
    assign beats_carry[i]  = &stack_beats[i-1:0];
  end

  for (genvar i = 1; i < BLOCK_W; i++) begin : g_top_step
    assign top_borrow[i] = ~|top_q[i-1:0];
    assign top_carry[i]  = &top_q[i-1:0];
  end

  assign beats_less = stack_beats ^ beats_borrow;
  assign beats_more = stack_beats ^ beats_carry;
  assign top_less   = top_q ^ top_borrow;
  assign top_more   = top_q ^ top_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_valid <= 1'b0;
      rf_busy      <= '0;
      rf_retry     <= '0;
      rf_resend    <= '0;
      stack_beats  <= '0;
      top_q        <= '0;
      for (int s = 0; s < REFILLS; s++) begin
        rf_block[s] <= '0;
      end
      mem_rd <= '0;
    end else if (alloc_start) begin
      rd_out_valid <= 1'b0;
      rf_busy      <= '0;
      rf_retry     <= '0;
      rf_resend    <= '0;
      stack_beats  <= '0;
      top_q        <= stack_base_q;
    end else begin
      if (mem_rd_ready) begin
        rd_out_valid <= 1'b0;
      end
      if (do_resend_fire) begin
        rd_out_valid         <= 1'b1;
        mem_rd               <= '0;
        mem_rd.block         <= rf_block[resend_slot];
        mem_rd.tag           <= MEM_TAG_W'(resend_slot);
        rf_resend[resend_slot] <= 1'b0;
      end else if (do_refill) begin
        rd_out_valid       <= 1'b1;
        mem_rd             <= '0;
        mem_rd.block       <= top_less;
        mem_rd.tag         <= MEM_TAG_W'(new_slot);
        rf_busy[new_slot]  <= 1'b1;
        rf_retry[new_slot] <= 1'b0;
        rf_block[new_slot] <= top_less;
      end
      if (resp_ok || resp_lost) begin
        rf_busy[resp_slot] <= 1'b0;
      end else if (resp_fail) begin
        rf_retry[resp_slot]  <= 1'b1;
        rf_resend[resp_slot] <= 1'b1;
      end
      if (do_refill) begin
        stack_beats <= beats_less;
        top_q       <= top_less;
      end else if (spill_done) begin
        stack_beats <= beats_more;
        top_q       <= top_more;
      end
    end
  end

  assign mem_rd_valid = rd_out_valid;

  // pool and stack registers, copied a cycle ahead of the start; they are
  // written before the initialization command, which starts the pool cycles
  // later
  logic               base_zero_q;
  logic               chunks_zero_q;
  logic [PTR_W-1:0]   base_q;
  logic [COUNT_W-1:0] chunks_q;
  logic [COUNT_W-1:0] start_left;

  always_ff @(posedge clk) begin
    base_zero_q   <= (regs.pool_base == '0);
    chunks_zero_q <= (regs.pool_chunks == '0);
    base_q        <= regs.pool_base;
    chunks_q      <= COUNT_W'(regs.pool_chunks);
    stack_base_q  <= regs.stack_base;
  end

  // pointer 0 means no chunk, so a pool that starts at 0 gives it up
  assign start_left = (base_zero_q && !chunks_zero_q) ? chunks_q - 1'b1 : chunks_q;

  // next counts of the cache rows
  always_comb begin
    out_next = out_cnt;
    if (load_pending) begin
      out_next = FILL_W'(BURST);
    end else if (do_move) begin
      out_next = in_cnt;
    end else if (pop_fire && !pop_bump) begin
      out_next = out_cnt - 1'b1;
    end
    in_next = in_cnt;
    if (do_move || do_flush) begin
      in_next = '0;
    end else if (free_fire) begin
      in_next = in_cnt + 1'b1;
    end
    bump_next = pop_bump ? bump_left - 1'b1 : bump_left;
  end

  // Offer of the next cycle, for the metadata cache to register. The offer
  // after each pair of handshakes is formed from the registers, and the
  // handshakes and a refill answer only select one, so that the paths from
  // those input ports to this output stay short.
  logic bump_start_any;
  logic out_last;
  logic bump_last;
  logic out_stays;
  logic out_stays_pop;
  logic rest_empty;
  logic in_empty;
  logic in_empty_free;
  logic bump_stays_pop;
  logic offer_idle;
  logic offer_free;
  logic offer_pop;
  logic offer_pop_free;

  assign bump_start_any = !chunks_zero_q && !(base_zero_q && (chunks_q == COUNT_W'(1)));
  assign out_last       = out_cnt == FILL_W'(1);
  assign bump_last      = bump_left == COUNT_W'(1);

  assign out_stays      = load_pending || do_move || out_any_q;
  assign out_stays_pop  = load_pending || do_move || (out_any_q && !out_last);
  assign rest_empty     = rows_empty_next && !do_load;
  assign in_empty       = do_move || do_flush || !in_any_q;
  assign in_empty_free  = do_move || do_flush;
  assign bump_stays_pop = out_any_q ? bump_any_q : !bump_last;

  assign offer_idle     = out_stays || (rest_empty && in_empty && bump_any_q);
  assign offer_free     = out_stays || (rest_empty && in_empty_free && bump_any_q);
  assign offer_pop      = out_stays_pop || (rest_empty && in_empty && bump_stays_pop);
  assign offer_pop_free = out_stays_pop || (rest_empty && in_empty_free && bump_stays_pop);

  always_comb begin
    if (alloc_start) begin
      alloc_valid_next = bump_start_any;
    end else if (!started) begin
      alloc_valid_next = 1'b0;
    end else if (resp_ok) begin
      alloc_valid_next = pop_fire ? out_stays_pop : out_stays;
    end else begin
      case ({pop_fire, free_fire})
        2'b00:   alloc_valid_next = offer_idle;
        2'b01:   alloc_valid_next = offer_free;
        2'b10:   alloc_valid_next = offer_pop;
        default: alloc_valid_next = offer_pop_free;
      endcase
    end
  end

  // Pointer of the next cycle, for the metadata cache to register. It is the
  // pointer after every change that a cycle can make (a row load, the move of
  // the free row, a pop by the cache or a repack engine, a start), and a pop
  // only selects between candidates formed from the registers.
  logic [PTR_W-1:0] ptr_stay;
  logic [PTR_W-1:0] ptr_pop;
  logic [PTR_W-1:0] ptr_start;

  assign ptr_stay  = load_pending ? ram_rdata[BURST-1]
                     : (do_move ? in_row[BURST_W'(in_cnt - 1'b1)] : alloc_ptr);
  assign ptr_pop   = !out_any_q ? bump_ptr + 1'b1
                     : (out_last ? bump_ptr : out_row[BURST_W'(out_cnt - FILL_W'(2))]);
  assign ptr_start = base_zero_q ? PTR_W'(1) : base_q;

  always_comb begin
    if (alloc_start) begin
      alloc_ptr_next = ptr_start;
    end else if (pop_fire) begin
      alloc_ptr_next = ptr_pop;
    end else begin
      alloc_ptr_next = ptr_stay;
    end
  end

  // cache rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started      <= 1'b0;
      row_cnt      <= '0;
      row_any_q    <= 1'b0;
      row_level_q  <= '0;
      row_top_q    <= '1;
      row_read_q   <= '1;
      row_free_q   <= '0;
      out_cnt      <= '0;
      out_any_q    <= 1'b0;
      in_cnt       <= '0;
      in_any_q     <= 1'b0;
      in_full_q    <= 1'b0;
      load_pending <= 1'b0;
      rbuf_valid   <= 1'b0;
      spill_state  <= SPILL_IDLE;
      bump_ptr     <= '0;
      bump_left    <= '0;
      bump_any_q   <= 1'b0;
    end else if (alloc_start) begin
      started      <= 1'b1;
      row_cnt      <= '0;
      row_any_q    <= 1'b0;
      row_level_q  <= '0;
      row_top_q    <= '1;
      row_read_q   <= '1;
      row_free_q   <= '0;
      out_cnt      <= '0;
      out_any_q    <= 1'b0;
      in_cnt       <= '0;
      in_any_q     <= 1'b0;
      in_full_q    <= 1'b0;
      load_pending <= 1'b0;
      rbuf_valid   <= 1'b0;
      spill_state  <= SPILL_IDLE;
      bump_ptr     <= ptr_start;
      bump_left    <= start_left;
      bump_any_q   <= bump_start_any;
    end else begin
      row_cnt   <= row_next;
      row_any_q <= !rows_empty_next;
      if (row_up) begin
        row_level_q <= {row_level_q[ROWS-1:1], 1'b1};
        row_top_q   <= row_free_q;
        row_read_q  <= row_free_q;
        row_free_q  <= row_free_q + 1'b1;
      end else if (row_down) begin
        row_level_q <= {1'b0, row_level_q[ROWS:2]};
        row_top_q   <= row_top_q - 1'b1;
        row_read_q  <= row_top_q - 1'b1;
        row_free_q  <= row_top_q;
      end

      load_pending <= do_load;
      out_cnt      <= out_next;
      out_any_q    <= (out_next != '0);
      in_cnt       <= in_next;
      in_any_q     <= (in_next != '0);
      in_full_q    <= (in_next == FILL_W'(BURST));
      bump_left    <= bump_next;
      bump_any_q   <= (bump_next != '0);
      if (pop_bump) begin
        bump_ptr <= bump_ptr + 1'b1;
      end

      rbuf_valid <= resp_ok;

      case (spill_state)
        SPILL_IDLE: begin
          if (do_spill) begin
            spill_state <= SPILL_READ;
          end
        end
        SPILL_READ: begin
          spill_state <= SPILL_SEND;
        end
        SPILL_SEND: begin
          if (mem_wr_ready) begin
            spill_state <= SPILL_WAIT;
          end
        end
        default: begin
          if (spill_ok) begin
            spill_state <= SPILL_IDLE;
          end else if (spill_fail) begin
            spill_state <= SPILL_SEND;
          end
        end
      endcase
    end
  end

  // row payloads
  always_ff @(posedge clk) begin
    if (load_pending) begin
      out_row <= ram_rdata;
    end else if (do_move) begin
      out_row <= in_row;
    end
    if (free_fire) begin
      in_row[BURST_W'(in_cnt)] <= free_ptr;
    end
    if (resp_ok) begin
      for (int k = 0; k < BURST; k++) begin
        rbuf[k] <= mem_rd_resp.data[WORD_W*k+:PTR_W];
      end
    end
    if (spill_state == SPILL_READ) begin
      spill_buf <= ram_rdata;
    end
  end

  // spill write to the stack top
  always_comb begin
    mem_wr       = '0;
    mem_wr.block = top_q;
    mem_wr.strb  = '1;
    for (int k = 0; k < BURST; k++) begin
      mem_wr.data[WORD_W*k+:WORD_W] = WORD_W'(spill_buf[k]);
    end
  end

  assign mem_wr_valid = (spill_state == SPILL_SEND);

  // free count and watermarks
  logic [COUNT_W-1:0] count_up;
  logic [COUNT_W-1:0] count_down;
  logic [COUNT_W-1:0] count_lost;
  logic [COUNT_W-1:0] count_lost_up;
  logic [COUNT_W-1:0] count_lost_down;

  // Every step is formed from the register and the events only select. The
  // single steps are carry masks, of the count and of the count less a lost
  // burst (the only add), because synthesis folds a select of adds of one
  // register into one adder behind the select.
  logic [COUNT_W-1:0] count_carry;
  logic [COUNT_W-1:0] count_borrow;
  logic [COUNT_W-1:0] lost_carry;
  logic [COUNT_W-1:0] lost_borrow;

  assign count_lost      = free_count - COUNT_W'(BURST);
  assign count_carry[0]  = 1'b1;
  assign count_borrow[0] = 1'b1;
  assign lost_carry[0]   = 1'b1;
  assign lost_borrow[0]  = 1'b1;

  for (genvar i = 1; i < COUNT_W; i++) begin : g_count_step
    assign count_carry[i]  = &free_count[i-1:0];
    assign count_borrow[i] = ~|free_count[i-1:0];
    assign lost_carry[i]   = &count_lost[i-1:0];
    assign lost_borrow[i]  = ~|count_lost[i-1:0];
  end

  assign count_up        = free_count ^ count_carry;
  assign count_down      = free_count ^ count_borrow;
  assign count_lost_up   = count_lost ^ lost_carry;
  assign count_lost_down = count_lost ^ lost_borrow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= '0;
    end else if (alloc_start) begin
      free_count <= start_left;
    end else begin
      case ({resp_lost, free_fire, pop_fire})
        3'b010:  free_count <= count_up;
        3'b001:  free_count <= count_down;
        3'b100:  free_count <= count_lost;
        3'b101:  free_count <= count_lost_down;
        3'b110:  free_count <= count_lost_up;
        3'b111:  free_count <= count_lost;
        default: free_count <= free_count;
      endcase
    end
  end

  assign low_wm_hit  = free_count < COUNT_W'(regs.low_wm);
  assign crit_wm_hit = free_count <= COUNT_W'(regs.crit_wm);

  // critical flag of the next cycle, for the metadata cache to register.
  // Every count that the free count can take next is compared from the
  // registers, and the events only select a result.
  logic [COUNT_W-1:0] crit_wm;
  logic               crit_up;
  logic               crit_down;
  logic               crit_lost;
  logic               crit_lost_up;
  logic               crit_lost_down;
  logic               crit_start;

  assign crit_wm        = COUNT_W'(regs.crit_wm);
  assign crit_up        = count_up <= crit_wm;
  assign crit_down      = count_down <= crit_wm;
  assign crit_lost      = count_lost <= crit_wm;
  assign crit_lost_up   = count_lost_up <= crit_wm;
  assign crit_lost_down = count_lost_down <= crit_wm;
  assign crit_start     = start_left <= crit_wm;

  // the lost burst selects last, as its slot is read through the answer tag
  logic crit_plain_pick;
  logic crit_lost_pick;

  assign crit_plain_pick = free_fire ? (pop_fire ? crit_wm_hit : crit_up)
                           : (pop_fire ? crit_down : crit_wm_hit);
  assign crit_lost_pick  = free_fire ? (pop_fire ? crit_lost : crit_lost_up)
                           : (pop_fire ? crit_lost_down : crit_lost);
  assign crit_wm_next    = alloc_start ? crit_start : (resp_lost ? crit_lost_pick : crit_plain_pick);
  assign alloc_ready = started;

  // events
  assign ev_alloc      = pop_fire;
  assign ev_free       = free_fire;
  assign ev_spill_err  = spill_fail && (spill_state == SPILL_WAIT);
  assign ev_refill_err = resp_fail;
  assign ev_lost       = resp_lost;
  assign ev_lost_count = resp_lost ? COUNT_W'(BURST) : '0;

  // only the stack and pool registers are used here
  /* verilator lint_off UNUSEDSIGNAL */
  regs_t    regs_unused;
  rd_resp_t rd_resp_unused;
  wr_resp_t wr_resp_unused;
  assign regs_unused    = regs;
  assign rd_resp_unused = mem_rd_resp;
  assign wr_resp_unused = mem_wr_resp;
  /* verilator lint_on UNUSEDSIGNAL */

  // checks

  // with levels less than a beat apart, a quiet block spills and refills the
  // same beat for ever
  if (CFG.ptr_cache < REFILL_BELOW + 3 * BURST) begin : g_level_check
    $error("imc_alloc: ptr_cache below four beats leaves no spill and refill levels a beat apart");
  end

  logic [COUNT_W+1:0] held_sum;
  logic [ROWS:1]      row_level;

  for (genvar j = 1; j <= ROWS; j++) begin : g_row_level
    assign row_level[j] = 32'(row_cnt) >= j;
  end

  always_comb begin
    held_sum = (COUNT_W + 2)'({stack_beats, BURST_W'(0)})
               + (COUNT_W + 2)'({rf_inflight, BURST_W'(0)})
               + (COUNT_W + 2)'(cache_cnt)
               + ((spill_state != SPILL_IDLE) ? (COUNT_W + 2)'(BURST) : '0)
               + (COUNT_W + 2)'(bump_left);
  end

  a_count_sum: assert property (@(posedge clk) disable iff (!rst_n || !started)
    (COUNT_W + 2)'(free_count) == held_sum);
  a_no_zero: assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> (alloc_ptr != '0));
  a_free_nonzero: assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> (free_ptr != '0));
  a_pop_valid: assert property (@(posedge clk) disable iff (!rst_n) alloc_pop |-> alloc_valid);
  a_valid_next: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> alloc_valid == $past(alloc_valid_next));
  a_ptr_next: assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && $past(rst_n) |-> alloc_ptr == $past(alloc_ptr_next));
  a_pop_no_load: assert property (@(posedge clk) disable iff (!rst_n)
    pop_fire |-> !load_pending && !do_move);
  a_crit_next: assert property (@(posedge clk) disable iff (!rst_n)
    $stable(regs.crit_wm) |-> crit_wm_hit == $past(crit_wm_next));
  a_row_flag: assert property (@(posedge clk) disable iff (!rst_n) row_any_q == (row_cnt != '0));
  a_row_level: assert property (@(posedge clk) disable iff (!rst_n) row_level_q == row_level);
  a_row_addr: assert property (@(posedge clk) disable iff (!rst_n)
    (row_top_q == ROW_IDX_W'(row_cnt - 1'b1)) && (row_read_q == row_top_q)
    && (row_free_q == ROW_IDX_W'(row_cnt)));
  a_count_flags: assert property (@(posedge clk) disable iff (!rst_n)
    (out_any_q == (out_cnt != '0)) && (in_any_q == (in_cnt != '0))
    && (in_full_q == (in_cnt == FILL_W'(BURST))) && (bump_any_q == (bump_left != '0)));
  a_rows_bound: assert property (@(posedge clk) disable iff (!rst_n) row_cnt <= ROW_CNT_W'(ROWS));
  a_row_room: assert property (@(posedge clk) disable iff (!rst_n)
    ram_we |-> ((row_cnt != ROW_CNT_W'(ROWS)) || ram_re));
  a_top_block: assert property (@(posedge clk) disable iff (!rst_n)
    started |-> (top_q == stack_base_q + BLOCK_W'(stack_beats)));
  a_row_read: assert property (@(posedge clk) disable iff (!rst_n) ram_re |-> (row_cnt != '0));
  a_level_flags: assert property (@(posedge clk) disable iff (!rst_n) !(spill_high_q && refill_low_q));
  a_one_read: assert property (@(posedge clk) disable iff (!rst_n) !(do_load && do_spill));
  a_resp_slot: assert property (@(posedge clk) disable iff (!rst_n)
    mem_rd_resp_valid |-> rf_busy[resp_slot]);
  a_spill_resp: assert property (@(posedge clk) disable iff (!rst_n)
    mem_wr_resp_valid |-> (spill_state == SPILL_WAIT));
  a_rd_held: assert property (@(posedge clk) disable iff (!rst_n)
    (mem_rd_valid && !mem_rd_ready) |=> (mem_rd_valid && $stable(mem_rd)));
  a_wr_held: assert property (@(posedge clk) disable iff (!rst_n)
    (mem_wr_valid && !mem_wr_ready) |=> (mem_wr_valid && $stable(mem_wr)));
  a_refill_not_spill: assert property (@(posedge clk) disable iff (!rst_n) !(do_refill && spill_done));
  a_start_idle: assert property (@(posedge clk) disable iff (!rst_n)
    alloc_start |-> ((rf_busy == '0) && (spill_state == SPILL_IDLE || !started)));

endmodule

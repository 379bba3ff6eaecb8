module imc_capacity
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG,
  parameter type wr_req_t = mem_wr_req_t,
  parameter type wr_resp_t = mem_wr_resp_t,
  parameter type cmd_t = page_cmd_t,
  parameter type freed_t = page_freed_t
) (
  input  logic                clk,
  input  logic                rst_n,
  input  imc_regs_t           regs,

  // initialization writes
  output logic                mem_wr_valid,
  output wr_req_t             mem_wr,
  input  logic                mem_wr_ready,
  input  logic                mem_wr_resp_valid,
  input  wr_resp_t            mem_wr_resp,

  // allocator
  output logic                alloc_start,
  input  logic                alloc_ready,
  output logic                free_valid,
  output logic [PTR_W-1:0]    free_ptr,
  input  logic                free_ready,

  // chunks returned by the repack engines
  input  logic                rp_free_valid,
  input  logic [PTR_W-1:0]    rp_free_ptr,
  output logic                rp_free_ready,

  // host port
  output logic                host_open,
  output logic                cmd_valid,
  output cmd_t                cmd,
  input  logic                cmd_ready,
  input  logic                cmd_done,
  input  logic                cmd_err,
  input  logic                cmd_poisoned,

  // tight repacks
  output logic                tight_valid,
  output logic [PAGE_W-1:0]   tight_page,
  input  logic                tight_ready,
  input  logic                tight_done,
  input  logic                tight_short,
  input  logic                tight_fail,
  input  logic                tight_gain,
  input  logic                tight_skip,
  input  logic                tight_poisoned,
  output logic                tight_low,

  // reclaim candidates from the bank pipelines, and entries replaced since
  input  logic                pool_low,
  input  logic [PTR_W:0]      free_count,
  input  logic                reclaim_valid,
  input  logic [PAGE_W-1:0]   reclaim_page,
  input  logic                swap_valid,
  input  logic [PAGE_W-1:0]   swap_page,

  // zeroed entries from the metadata cache
  input  logic                page_freed_valid,
  input  freed_t              page_freed,

  // page commands from the registers
  input  logic                cmd_go,
  input  cmd_kind_e           cmd_kind,
  input  logic [PAGE_W-1:0]   cmd_start,
  input  logic [PAGE_W:0]     cmd_count,

  // status
  output logic                init_busy,
  output logic                init_done,
  output logic                init_failed,
  output logic                cmd_busy,
  output logic                ev_cmd_done,
  output logic                ev_cmd_err,
  output logic                ev_cmd_skip,
  output logic                ev_poisoned,
  output logic [PAGE_W-1:0]   ev_poisoned_page,
  output logic                ev_init_err,
  output logic                ev_lost,
  output logic [3:0]          ev_lost_count,
  output logic                ev_reclaim
);

  localparam int unsigned OUTSTANDING_W = 9;
  localparam int unsigned CANDIDATES    = 8;
  localparam int unsigned CAND_CNT_W    = 4;
  localparam int unsigned NO_GAIN       = 8;
  // reclaim goes on until the pool is this many chunks above the low watermark
  localparam int unsigned MARGIN        = 16;

  typedef enum logic [2:0] {
    INIT_IDLE,
    INIT_WRITE,
    INIT_DRAIN,
    INIT_ALLOC,
    INIT_OPEN,
    INIT_FAILED
  } init_state_e;

  typedef enum logic [2:0] {
    CMD_IDLE,
    CMD_SEND,
    CMD_WAIT,
    CMD_TIGHT,
    CMD_TIGHT_WAIT,
    CMD_FREE
  } cmd_state_e;

  init_state_e init_state;
  logic [PAGE_W:0] init_page;
  logic [BLOCK_W-1:0] init_block;
  logic [OUTSTANDING_W-1:0] init_outstanding;
  logic init_error;
  logic enable_q;
  logic init_issue;

  cmd_state_e cmd_state;
  cmd_kind_e cmd_kind_q;
  logic [PAGE_W-1:0] cmd_page;
  logic [PAGE_W:0] cmd_left;
  logic cmd_error;

  logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] free_list;
  logic [CHUNKS_PER_PAGE-1:0] free_pending;
  logic [$clog2(CHUNKS_PER_PAGE)-1:0] free_index;
  logic freed_seen;
  logic cmd_free_valid;
  logic cmd_free_ready;
  logic cmd_turn;
  logic prefer_rp_q;


  // initialization sequence
  // The counts' carries and the last-page compare are formed from the
  // registers alone, so the memory port's ready only selects.
  logic [BLOCK_W-1:0] init_block_carry;
  logic [PAGE_W:0]    init_page_carry;
  logic               init_last;

  assign init_block_carry[0] = 1'b1;
  assign init_page_carry[0]  = 1'b1;

  for (genvar i = 1; i < BLOCK_W; i++) begin : g_block_carry
    assign init_block_carry[i] = &init_block[i-1:0];
  end

  for (genvar i = 1; i <= PAGE_W; i++) begin : g_page_carry
    assign init_page_carry[i] = &init_page[i-1:0];
  end

  assign init_last  = ((init_page ^ init_page_carry) == regs.host_pages);
  assign init_issue = (init_state == INIT_WRITE) && mem_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_state       <= INIT_IDLE;
      init_page        <= '0;
      init_block       <= '0;
      init_outstanding <= '0;
      init_error       <= 1'b0;
      enable_q         <= 1'b0;
    end else begin
      enable_q <= regs.enable;
      init_outstanding <= init_outstanding + OUTSTANDING_W'(init_issue)
                          - OUTSTANDING_W'(mem_wr_resp_valid);
      if (mem_wr_resp_valid && mem_wr_resp.err) begin
        init_error <= 1'b1;
      end

      case (init_state)
        INIT_IDLE: begin
          if (regs.enable && !enable_q) begin
            init_state <= (regs.host_pages == '0) ? INIT_DRAIN : INIT_WRITE;
            init_page  <= '0;
            init_block <= regs.meta_base;
            init_error <= 1'b0;
          end
        end
        INIT_WRITE: begin
          if (init_issue) begin
            init_page  <= init_page ^ init_page_carry;
            init_block <= init_block ^ init_block_carry;
            if (init_last) begin
              init_state <= INIT_DRAIN;
            end
          end
        end
        INIT_DRAIN: begin
          if (init_outstanding == '0 && !mem_wr_resp_valid) begin
            init_state <= init_error ? INIT_FAILED : INIT_ALLOC;
          end
        end
        INIT_ALLOC: begin
          init_state <= INIT_OPEN;
        end
        INIT_OPEN: begin
          if (!regs.enable) begin
            init_state <= INIT_IDLE;
          end
        end
        INIT_FAILED: begin
          if (!regs.enable) begin
            init_state <= INIT_IDLE;
          end
        end
        default: init_state <= INIT_IDLE;
      endcase
    end
  end

  always_comb begin
    mem_wr       = '0;
    mem_wr.block = init_block;
    mem_wr.strb  = '1;
    mem_wr.tag   = MEM_TAG_W'(init_page);
  end

  assign mem_wr_valid = (init_state == INIT_WRITE);
  assign alloc_start  = (init_state == INIT_ALLOC);
  assign host_open    = (init_state == INIT_OPEN) && alloc_ready;
  assign init_busy    = (init_state == INIT_WRITE) || (init_state == INIT_DRAIN)
                        || (init_state == INIT_ALLOC)
                        || ((init_state == INIT_OPEN) && !alloc_ready);
  assign init_done    = host_open;
  assign init_failed  = (init_state == INIT_FAILED);
  assign ev_init_err  = mem_wr_resp_valid && mem_wr_resp.err;

  // page commands, one page at a time
  // the page and count steps form their carries from the registers alone,
  // as the initialization counts do
  logic [PAGE_W-1:0] cmd_page_carry;
  logic [PAGE_W:0]   cmd_left_borrow;

  assign cmd_page_carry[0]  = 1'b1;
  assign cmd_left_borrow[0] = 1'b1;

  for (genvar i = 1; i < PAGE_W; i++) begin : g_cmd_carry
    assign cmd_page_carry[i] = &cmd_page[i-1:0];
  end

  for (genvar i = 1; i <= PAGE_W; i++) begin : g_cmd_borrow
    assign cmd_left_borrow[i] = ~|cmd_left[i-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state  <= CMD_IDLE;
      cmd_kind_q <= CMD_ZERO;
      cmd_page   <= '0;
      cmd_left   <= '0;
      cmd_error  <= 1'b0;
    end else begin
      case (cmd_state)
        CMD_IDLE: begin
          if (cmd_go && host_open && cmd_count != '0) begin
            cmd_state  <= CMD_SEND;
            cmd_kind_q <= cmd_kind;
            cmd_page   <= cmd_start;
            cmd_left   <= cmd_count;
            cmd_error  <= 1'b0;
          end
        end
        CMD_SEND: begin
          if (cmd_ready) begin
            cmd_state <= CMD_WAIT;
          end
        end
        // a repack command orders the page first, then repacks it
        CMD_WAIT: begin
          if (cmd_done) begin
            cmd_error <= cmd_error || cmd_err;
            cmd_state <= (cmd_kind_q == CMD_REPACK && !cmd_err) ? CMD_TIGHT : CMD_FREE;
          end
        end
        CMD_TIGHT: begin
          if (tight_ready) begin
            cmd_state <= CMD_TIGHT_WAIT;
          end
        end
        CMD_TIGHT_WAIT: begin
          if (tight_done) begin
            cmd_error <= cmd_error || tight_fail;
            cmd_state <= CMD_FREE;
          end
        end
        CMD_FREE: begin
          if (free_pending == '0 && !page_freed_valid) begin
            cmd_left <= cmd_left ^ cmd_left_borrow;
            cmd_page <= cmd_page ^ cmd_page_carry;
            cmd_state <= (cmd_left == (PAGE_W + 1)'(1)) ? CMD_IDLE : CMD_SEND;
          end
        end
        default: cmd_state <= CMD_IDLE;
      endcase
    end
  end

  assign cmd_valid   = (cmd_state == CMD_SEND);
  // ---------------------------------------------------------------------
  // reclaim candidates, oldest first; a new page pushes out the oldest when full
  logic [CANDIDATES-1:0][PAGE_W-1:0] cand_page_q;
  logic [CAND_CNT_W-1:0]             cand_count_q;
  logic                              cand_dup;
  logic                              cand_push;
  logic                              cand_full;
  logic                              cand_pop;
  logic                              reclaim_start;
  logic                              reclaim_active_q;
  logic                              cmd_tight;

  // pages whose last reclaim gave no chunk back, until their entry is replaced.
  // gain_older_q[i][j] is set when slot i was written before slot j.
  logic [NO_GAIN-1:0]              gain_none_q;
  logic [NO_GAIN-1:0][PAGE_W-1:0]  gain_page_q;
  logic [NO_GAIN-1:0][NO_GAIN-1:0] gain_older_q;
  logic [NO_GAIN-1:0]              gain_drop;
  logic [NO_GAIN-1:0]              gain_kept;
  logic [NO_GAIN-1:0]              gain_same;
  logic [NO_GAIN-1:0]              gain_oldest;
  logic [NO_GAIN-1:0]              gain_free_hot;
  logic [NO_GAIN-1:0]              gain_slot_hot;
  logic                            gain_push;
  logic                            gain_skip;
  logic [PAGE_W-1:0]               reclaim_page_q;

  // candidate pages are taken a cycle late, so that their compares start
  // from registers
  logic                            offer_valid_q;
  logic [PAGE_W-1:0]               offer_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_page_q  <= '0;
    end else begin
      offer_valid_q <= reclaim_valid;
      offer_page_q  <= reclaim_page;
    end
  end

  always_comb begin
    cand_dup  = 1'b0;
    gain_skip = 1'b0;
    for (int k = 0; k < CANDIDATES; k++) begin
      if (CAND_CNT_W'(k) < cand_count_q && cand_page_q[k] == offer_page_q) begin
        cand_dup = 1'b1;
      end
    end
    for (int k = 0; k < NO_GAIN; k++) begin
      if (gain_none_q[k] && gain_page_q[k] == offer_page_q) begin
        gain_skip = 1'b1;
      end
    end
  end

  // slot for a page that gave no gain
  always_comb begin
    for (int k = 0; k < NO_GAIN; k++) begin
      gain_drop[k] = (swap_valid && gain_page_q[k] == swap_page)
                     || (page_freed_valid && gain_page_q[k] == page_freed.page);
    end
    gain_kept = gain_none_q & ~gain_drop;

    for (int k = 0; k < NO_GAIN; k++) begin
      gain_same[k]   = gain_kept[k] && gain_page_q[k] == reclaim_page_q;
      gain_oldest[k] = &(gain_older_q[k] | (NO_GAIN'(1) << k));
    end
    gain_free_hot = ~gain_kept & (gain_kept + 1'b1);

    // a page offered again while its own reclaim ran can be reclaimed twice, so
    // a page already listed keeps its slot and only becomes the youngest
    if (gain_same != '0) begin
      gain_slot_hot = gain_same;
    end else if (gain_free_hot != '0) begin
      gain_slot_hot = gain_free_hot;
    end else begin
      gain_slot_hot = gain_oldest;
    end
  end

  // a written slot becomes younger than every other. The age matrix resets to
  // zero, which is safe because the list fills only after every slot is written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_none_q  <= '0;
      gain_page_q  <= '0;
      gain_older_q <= '0;
    end else begin
      gain_none_q <= gain_kept | ({NO_GAIN{gain_push}} & gain_slot_hot);
      for (int k = 0; k < NO_GAIN; k++) begin
        if (gain_push && gain_slot_hot[k]) begin
          gain_page_q[k] <= reclaim_page_q;
        end
        for (int j = 0; j < NO_GAIN; j++) begin
          if (gain_push && j != k && gain_slot_hot[k]) begin
            gain_older_q[k][j] <= 1'b0;
          end else if (gain_push && j != k && gain_slot_hot[j]) begin
            gain_older_q[k][j] <= 1'b1;
          end
        end
      end
    end
  end

  assign cand_full = (cand_count_q == CAND_CNT_W'(CANDIDATES));
  assign cand_push = offer_valid_q && !cand_dup && !gain_skip;
  assign cand_pop  = reclaim_start || (cand_push && cand_full);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_count_q <= '0;
      cand_page_q  <= '0;
    end else begin
      cand_count_q <= cand_count_q + CAND_CNT_W'(cand_push) - CAND_CNT_W'(cand_pop);
      for (int k = 0; k < CANDIDATES; k++) begin
        if (cand_pop && k < CANDIDATES - 1) begin
          cand_page_q[k] <= cand_page_q[k+1];
        end
        if (cand_push && CAND_CNT_W'(k) == cand_count_q - CAND_CNT_W'(cand_pop)) begin
          cand_page_q[k] <= offer_page_q;
        end
      end
    end
  end

  // reclaim runs from the low watermark until the margin above it is reached
  logic reclaim_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_on_q <= 1'b0;
    end else if (!host_open) begin
      reclaim_on_q <= 1'b0;
    end else if (pool_low) begin
      reclaim_on_q <= 1'b1;
    end else if (free_count >= (PTR_W + 1)'(regs.low_wm) + (PTR_W + 1)'(MARGIN)) begin
      reclaim_on_q <= 1'b0;
    end
  end

  // tight repacks: a page command first, then one reclaim at a time, which the
  // engines take only when no growth repack waits
  assign cmd_tight     = (cmd_state == CMD_TIGHT);
  assign tight_valid   = cmd_tight || (reclaim_on_q && !reclaim_active_q && cand_count_q != '0);
  assign tight_page    = cmd_tight ? cmd_page : cand_page_q[0];
  assign tight_low     = !cmd_tight;
  assign reclaim_start = tight_ready && !cmd_tight;
  assign gain_push     = tight_done && reclaim_active_q && !tight_gain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_active_q <= 1'b0;
      reclaim_page_q   <= '0;
    end else if (reclaim_start) begin
      reclaim_active_q <= 1'b1;
      reclaim_page_q   <= cand_page_q[0];
    end else if (tight_done && cmd_state != CMD_TIGHT_WAIT) begin
      reclaim_active_q <= 1'b0;
    end
  end

  assign ev_reclaim  = tight_done && reclaim_active_q && !tight_short && !tight_fail && !tight_skip;
  assign ev_cmd_skip = tight_done && (cmd_state == CMD_TIGHT_WAIT) && tight_skip;
  // a poisoned entry ends a repack command's page at its order, or at its
  // repack when the poison came later
  assign ev_poisoned      = (cmd_done && (cmd_state == CMD_WAIT) && (cmd_kind_q == CMD_REPACK)
                             && cmd_poisoned)
                            || (tight_done && (cmd_state == CMD_TIGHT_WAIT) && tight_poisoned);
  assign ev_poisoned_page = cmd_page;
  assign cmd.kind    = cmd_kind_q;
  assign cmd.page    = cmd_page;
  assign cmd_busy    = (cmd_state != CMD_IDLE);
  assign ev_cmd_done = (cmd_state == CMD_FREE) && (free_pending == '0) && !page_freed_valid
                       && (cmd_left == (PAGE_W + 1)'(1));
  assign ev_cmd_err  = ev_cmd_done && cmd_error;

  // freed chunks go back to the allocator one a cycle; a poisoned page's
  // pointers cannot be trusted, so they are counted as lost instead
  always_comb begin
    free_index = '0;
    for (int c = CHUNKS_PER_PAGE - 1; c >= 0; c--) begin
      if (free_pending[c]) begin
        free_index = c[$clog2(CHUNKS_PER_PAGE)-1:0];
      end
    end
  end

  assign freed_seen = page_freed_valid && !page_freed.poisoned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pending <= '0;
    end else if (freed_seen) begin
      for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
        free_pending[c] <= (page_freed.chunk[c] != '0);
      end
    end else if (cmd_free_valid && cmd_free_ready) begin
      free_pending[free_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (freed_seen) begin
      free_list <= page_freed.chunk;
    end
  end

  // commands and repacks take turns when both have a chunk to return
  assign cmd_free_valid = |free_pending;
  assign cmd_turn       = cmd_free_valid && !(rp_free_valid && prefer_rp_q);
  assign free_valid     = cmd_free_valid || rp_free_valid;
  assign free_ptr       = cmd_turn ? free_list[free_index] : rp_free_ptr;
  assign cmd_free_ready = cmd_turn && free_ready;
  assign rp_free_ready  = !cmd_turn && free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_rp_q <= 1'b0;
    end else if (free_valid && free_ready) begin
      prefer_rp_q <= cmd_turn;
    end
  end

  always_comb begin
    ev_lost_count = '0;
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
      ev_lost_count = ev_lost_count + 4'(page_freed.chunk[c] != '0);
    end
  end

  assign ev_lost = page_freed_valid && page_freed.poisoned && (ev_lost_count != '0);

  // checks
  property freed_only_while_waiting;
    @(posedge clk) disable iff (!rst_n)
      page_freed_valid |-> (cmd_state == CMD_WAIT) || (cmd_state == CMD_FREE);
  endproperty
  property no_freed_overrun;
    @(posedge clk) disable iff (!rst_n) page_freed_valid |-> free_pending == '0;
  endproperty
  property init_responses_bounded;
    @(posedge clk) disable iff (!rst_n) mem_wr_resp_valid |-> init_outstanding != '0;
  endproperty
  property cmd_stable;
    @(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd);
  endproperty
  a_freed_only_while_waiting: assert property (freed_only_while_waiting);
  a_no_freed_overrun:         assert property (no_freed_overrun);
  a_init_responses_bounded:   assert property (init_responses_bounded);
  a_cmd_stable:               assert property (cmd_stable);

  property one_tight_owner;
    @(posedge clk) disable iff (!rst_n) !(reclaim_active_q && cmd_state == CMD_TIGHT_WAIT);
  endproperty
  property candidates_bounded;
    @(posedge clk) disable iff (!rst_n) cand_count_q <= CAND_CNT_W'(CANDIDATES);
  endproperty
  a_one_tight_owner:    assert property (one_tight_owner);
  a_candidates_bounded: assert property (candidates_bounded);

  logic gain_twice;

  always_comb begin
    gain_twice = 1'b0;
    for (int i = 0; i < NO_GAIN; i++) begin
      for (int j = i + 1; j < NO_GAIN; j++) begin
        if (gain_none_q[i] && gain_none_q[j] && gain_page_q[i] == gain_page_q[j]) begin
          gain_twice = 1'b1;
        end
      end
    end
  end

  property no_gain_unique;
    @(posedge clk) disable iff (!rst_n) !gain_twice;
  endproperty
  property no_gain_one_oldest;
    @(posedge clk) disable iff (!rst_n) &gain_none_q |-> $onehot(gain_oldest);
  endproperty
  a_no_gain_unique:     assert property (no_gain_unique);
  a_no_gain_one_oldest: assert property (no_gain_one_oldest);

endmodule

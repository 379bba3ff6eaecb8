module imc_meta_mshr
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG       = IMC_CFG,
  parameter type      entry_t   = imc_entry_t,
  parameter type      cursors_t = imc_cursors_t,
  parameter type      rd_req_t  = mem_rd_req_t,
  parameter type      rd_rsp_t  = mem_rd_resp_t
) (
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  logic [BLOCK_W-1:0]                          meta_base,

  // table
  output logic [CFG.mshrs-1:0]                        busy,
  output logic [CFG.mshrs-1:0]                        closed,
  output logic [CFG.mshrs-1:0][PAGE_W-1:0]            page,
  output logic                                        spare,

  // free MSHRs set aside for each bank, the first of them its candidate
  input  logic [CFG.meta_banks-1:0]                   pool_deep,
  output logic [CFG.meta_banks-1:0][$clog2(MSHR_KEEP + 1)-1:0] pool_count,
  output logic [CFG.meta_banks-1:0]                   pool_add,
  output logic [CFG.meta_banks-1:0]                   cand_valid,
  output logic [CFG.meta_banks-1:0][$clog2(CFG.mshrs)-1:0]       cand,
  input  logic [CFG.meta_banks-1:0]                   alloc_valid,
  input  logic [CFG.meta_banks-1:0][PAGE_W-1:0]       alloc_page,
  input  logic [CFG.meta_banks-1:0]                   alloc_wb,
  input  logic [CFG.meta_banks-1:0][$clog2(CFG.writeback_buffer)-1:0] alloc_wb_idx,

  // installs
  input  logic [CFG.meta_banks-1:0]                   bank_fill_ok,
  input  logic [$clog2(CFG.writeback_buffer+1)-1:0]   wb_free_count,
  output logic [CFG.meta_banks-1:0]                   fill_waiting,
  output logic [CFG.meta_banks-1:0]                   fill_go,
  output logic [$clog2(CFG.mshrs)-1:0]                           fill_mshr,
  output logic [PAGE_W-1:0]                           fill_page,
  output logic                                        fill_err,
  output logic                                        fill_copy,
  output entry_t                                      fill_entry,
  output cursors_t                                    fill_cursors,
  input  logic [CFG.meta_banks-1:0]                   fill_abort,
  input  logic [CFG.meta_banks-1:0][$clog2(CFG.mshrs)-1:0]       fill_abort_mshr,
  input  logic [CFG.meta_banks-1:0]                   fill_release,
  input  logic [CFG.meta_banks-1:0]                   fill_done,
  input  logic [CFG.meta_banks-1:0][$clog2(CFG.mshrs)-1:0]       fill_done_mshr,

  // copies out of the writeback buffer
  output logic                                        copy_req,
  output logic [$clog2(CFG.writeback_buffer)-1:0]     copy_idx,
  input  logic                                        copy_gnt,
  input  logic                                        copy_valid,
  input  entry_t                                      copy_entry,
  output logic [CFG.writeback_buffer-1:0]             pin,

  // memory read client
  output logic                                        mem_rd_valid,
  output rd_req_t                                     mem_rd,
  input  logic                                        mem_rd_ready,
  input  logic                                        rd_resp_valid,
  input  rd_rsp_t                                     rd_resp
);

  localparam int unsigned MSHRS   = CFG.mshrs;
  localparam int unsigned IDX_W   = $clog2(MSHRS);
  localparam int unsigned BANKS   = CFG.meta_banks;
  localparam int unsigned WB_IDX_W = $clog2(CFG.writeback_buffer);
  localparam int unsigned FREE_W  = $clog2(MSHRS + 1);
  localparam int unsigned RES_W   = $clog2(CFG.writeback_buffer + 1) + 1;
  localparam int unsigned SCAN    = CFG.scan_stages;
  localparam int unsigned B_W     = (BANKS > 1) ? $clog2(BANKS) : 1;
  // prefetches leave this many MSHRs to demand misses
  localparam int unsigned PREFETCH_RESERVE = MSHRS / 4;

  typedef enum logic [2:0] {
    MS_FREE    = 3'd0,
    MS_REQ     = 3'd1,
    MS_WAIT    = 3'd2,
    MS_COPY    = 3'd3,
    MS_SCAN    = 3'd4,
    MS_READY   = 3'd5,
    MS_INSTALL = 3'd6
  } mshr_state_e;

  mshr_state_e [MSHRS-1:0]               state_q;
  logic        [MSHRS-1:0][PAGE_W-1:0]   page_q;
  logic        [MSHRS-1:0][WB_IDX_W-1:0] wb_idx_q;
  logic        [MSHRS-1:0]               err_q;
  logic        [MSHRS-1:0]               copy_q;

  // bank of each mshr
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [B_W-1:0] bank_of(input logic [PAGE_W-1:0] p);
    return B_W'(p);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned m = 0; m < MSHRS; m++) begin
      busy[m]   = (state_q[m] != MS_FREE);
      closed[m] = (state_q[m] == MS_INSTALL);
      page[m]   = page_q[m];
    end
  end

  // Pools: one free MSHR a cycle goes to a bank below its target, round robin
  // on the grant. The target is MSHR_KEEP while the bank has waiters or kept
  // MSHRs and one otherwise, and a bank above it gives its first MSHR back.
  localparam int unsigned KEEP = MSHR_KEEP;
  localparam int unsigned POOL_W = $clog2(KEEP + 1);

  logic [BANKS-1:0][KEEP-1:0][IDX_W-1:0] pool_q;
  logic [BANKS-1:0][POOL_W-1:0]          pool_count_q;
  logic [B_W-1:0]                        rr_q;
  logic [MSHRS-1:0]                      pooled;
  logic [MSHRS-1:0]                      free_vec;
  logic [IDX_W-1:0]                      free_pick;
  logic                                  free_any;
  logic [BANKS-1:0]                      want;
  logic [BANKS-1:0]                      give_back;
  logic [BANKS-1:0]                      take;
  logic                                  refill;
  logic [B_W-1:0]                        refill_bank;
  logic [FREE_W-1:0]                     free_now;
  logic                                  spare_q;

  always_comb begin
    pooled = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned k = 0; k < KEEP; k++) begin
        if (POOL_W'(k) < pool_count_q[b]) begin
          pooled[pool_q[b][k]] = 1'b1;
        end
      end
    end
    for (int unsigned m = 0; m < MSHRS; m++) begin
      free_vec[m] = (state_q[m] == MS_FREE) && !pooled[m];
    end
    free_pick = '0;
    free_any  = 1'b0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (free_vec[m]) begin
        free_pick = IDX_W'(m);
        free_any  = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      want[b]      = pool_count_q[b] < (pool_deep[b] ? POOL_W'(KEEP) : POOL_W'(1));
      give_back[b] = !pool_deep[b] && (pool_count_q[b] > POOL_W'(1));
      take[b]      = alloc_valid[b] || give_back[b];
    end
    refill      = 1'b0;
    refill_bank = rr_q;
    for (int k = BANKS - 1; k >= 0; k--) begin
      logic [B_W-1:0] b;
      b = B_W'(rr_q + B_W'(k));
      if (want[b] && free_any) begin
        refill      = 1'b1;
        refill_bank = b;
      end
    end
  end

  always_comb begin
    free_now = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      free_now = free_now + FREE_W'(state_q[m] == MS_FREE);
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      cand_valid[b] = (pool_count_q[b] != '0);
      cand[b]       = pool_q[b][0];
    end
  end

  assign pool_count = pool_count_q;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      pool_add[b] = refill && (refill_bank == B_W'(b));
    end
  end
  assign spare      = spare_q;

  // the first entry leaves late in the cycle, so it only selects between
  // the entries shifted and kept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_q       <= '0;
      pool_count_q <= '0;
      rr_q         <= '0;
      spare_q      <= 1'b0;
    end else begin
      spare_q <= (free_now > FREE_W'(PREFETCH_RESERVE));
      if (refill) begin
        rr_q <= refill_bank + 1'b1;
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        logic add;
        add = pool_add[b];
        pool_count_q[b] <= pool_count_q[b] + POOL_W'(add) - POOL_W'(take[b]);
        for (int unsigned k = 0; k < KEEP; k++) begin
          logic [IDX_W-1:0] shifted;
          shifted = (k + 1 < KEEP) ? pool_q[b][(k+1)%KEEP] : pool_q[b][k];
          if (take[b]) begin
            pool_q[b][k] <= (add && (POOL_W'(k + 1) == pool_count_q[b])) ? free_pick : shifted;
          end else if (add && (POOL_W'(k) == pool_count_q[b])) begin
            pool_q[b][k] <= free_pick;
          end
        end
      end
    end
  end

  // memory reads: pick, then add the table base; the base is taken from a
  // register, because the region registers are far away and cannot change
  // while the block is enabled. The carry out of the low half of the sum is
  // found when the page is written and kept with it, so the halves are added
  // side by side.
  localparam int unsigned LOW_W = BLOCK_W / 2;

  logic [BLOCK_W-1:0] meta_base_q;
  logic [MSHRS-1:0]   low_carry_q;
  logic               pick_carry_q;
  logic [BANKS-1:0]   alloc_carry;
  logic [MSHRS-1:0]   req_vec;
  logic [IDX_W-1:0]  req_pick;
  logic               req_any;
  logic               pick_valid_q;
  logic [IDX_W-1:0]  pick_idx_q;
  logic [PAGE_W-1:0]  pick_page_q;
  logic               out_valid_q;
  rd_req_t            out_q;
  logic               pick_advance;
  logic               pick_take;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [LOW_W:0] low_sum;
      low_sum        = (LOW_W + 1)'(meta_base_q[LOW_W-1:0]) + (LOW_W + 1)'(alloc_page[b][LOW_W-1:0]);
      alloc_carry[b] = low_sum[LOW_W];
    end
  end

  always_comb begin
    req_pick = '0;
    req_any  = 1'b0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      req_vec[m] = (state_q[m] == MS_REQ);
      if (req_vec[m]) begin
        req_pick = IDX_W'(m);
        req_any  = 1'b1;
      end
    end
  end

  assign pick_advance = pick_valid_q && (!out_valid_q || mem_rd_ready);
  assign pick_take    = req_any && (!pick_valid_q || pick_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
      pick_page_q  <= '0;
      pick_carry_q <= 1'b0;
      out_valid_q  <= 1'b0;
      out_q        <= '0;
      meta_base_q  <= '0;
    end else begin
      meta_base_q <= meta_base;
      if (pick_take) begin
        pick_valid_q <= 1'b1;
        pick_idx_q   <= req_pick;
        pick_page_q  <= page_q[req_pick];
        pick_carry_q <= low_carry_q[req_pick];
      end else if (pick_advance) begin
        pick_valid_q <= 1'b0;
      end
      if (pick_advance) begin
        out_valid_q <= 1'b1;
        out_q.block[BLOCK_W-1:LOW_W] <= meta_base_q[BLOCK_W-1:LOW_W]
                                        + (BLOCK_W - LOW_W)'(pick_page_q[PAGE_W-1:LOW_W])
                                        + (BLOCK_W - LOW_W)'(pick_carry_q);
        out_q.block[LOW_W-1:0]       <= meta_base_q[LOW_W-1:0] + pick_page_q[LOW_W-1:0];
        out_q.tag   <= MEM_TAG_W'(pick_idx_q);
      end else if (mem_rd_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign mem_rd_valid = out_valid_q;
  assign mem_rd       = out_q;

  // Responses enter through a plain register, so that each input bit reaches
  // exactly one flop with no select, and the hold repair pads a short path
  // rather than the fanout into the landing select. A fill lands a cycle later.
  logic    resp_valid_q;
  rd_rsp_t resp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= rd_resp_valid;
    end
  end

  always_ff @(posedge clk) begin
    resp_q <= rd_resp;
  end

  // responses are registered again before they land, so that the cursor
  // scan starts from flops
  logic    mem_rd_resp_valid;
  rd_rsp_t mem_rd_resp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd_resp_valid <= 1'b0;
    end else begin
      mem_rd_resp_valid <= resp_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_valid_q) begin
      mem_rd_resp <= resp_q;
    end
  end

  // copies out of the writeback buffer, one at a time
  logic [IDX_W-1:0]  copy_pick;
  logic               copy_any;
  logic               copy_wait_q;
  logic [IDX_W-1:0]  copy_mshr_q;
  logic               hold_valid_q;
  logic [IDX_W-1:0]  hold_mshr_q;
  entry_t             hold_entry_q;
  logic               hold_take;

  always_comb begin
    copy_pick = '0;
    copy_any  = 1'b0;
    pin       = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (state_q[m] == MS_COPY) begin
        copy_pick = IDX_W'(m);
        copy_any  = 1'b1;
        pin[wb_idx_q[m]] = 1'b1;
      end
    end
  end

  assign copy_req  = copy_any && !copy_wait_q && !hold_valid_q;
  assign copy_idx  = wb_idx_q[copy_pick];
  assign hold_take = hold_valid_q && !mem_rd_resp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wait_q  <= 1'b0;
      copy_mshr_q  <= '0;
      hold_valid_q <= 1'b0;
      hold_mshr_q  <= '0;
    end else begin
      if (copy_req && copy_gnt) begin
        copy_wait_q <= 1'b1;
        copy_mshr_q <= copy_pick;
      end else if (copy_valid) begin
        copy_wait_q <= 1'b0;
      end
      if (copy_valid) begin
        hold_valid_q <= 1'b1;
        hold_mshr_q  <= copy_mshr_q;
      end else if (hold_take) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid) begin
      hold_entry_q <= copy_entry;
    end
  end

  // the entry that lands next is selected ahead of its own register, so the
  // cursor scan starts from a flop and not behind a select of the whole
  // entry. A copy never arrives while another is held.
  entry_t land_entry_q;

  always_ff @(posedge clk) begin
    if (resp_valid_q) begin
      land_entry_q <= entry_t'(resp_q.data);
    end else if (copy_valid) begin
      land_entry_q <= copy_entry;
    end else begin
      land_entry_q <= hold_entry_q;
    end
  end

  // fill data: entries at arrival, cursors when the scan is done
  logic              land_valid;
  logic [IDX_W-1:0] land_mshr;
  entry_t            land_entry;
  logic              land_err;
  logic              scan_out_valid;
  cursors_t          scan_out;
  logic [SCAN-1:0]   scan_valid_q;
  logic [SCAN-1:0][IDX_W-1:0] scan_mshr_q;
  logic              pick_fill;
  logic [IDX_W-1:0] fill_pick;
  logic [MSHRS-1:0]  fill_vec;

  assign land_valid = mem_rd_resp_valid || hold_take;
  assign land_mshr  = mem_rd_resp_valid ? IDX_W'(mem_rd_resp.tag) : hold_mshr_q;
  assign land_entry = land_entry_q;
  assign land_err   = mem_rd_resp_valid && (mem_rd_resp.err || mem_rd_resp.poison);

  imc_layout_scan #(
    .CFG(CFG)
  ) u_scan (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (land_valid),
    .in       (land_entry),
    .out_valid(scan_out_valid),
    .out      (scan_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_q <= '0;
      scan_mshr_q  <= '0;
    end else begin
      scan_valid_q[0] <= land_valid;
      scan_mshr_q[0]  <= land_mshr;
      for (int unsigned s = 1; s < SCAN; s++) begin
        scan_valid_q[s] <= scan_valid_q[s-1];
        scan_mshr_q[s]  <= scan_mshr_q[s-1];
      end
    end
  end

  imc_ram_1r1w #(
    .DEPTH(MSHRS),
    .WIDTH($bits(entry_t))
  ) u_fill_entry (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (land_valid),
    .waddr(land_mshr),
    .wdata(land_entry),
    .re   (pick_fill),
    .raddr(fill_pick),
    .rdata(fill_entry)
  );

  imc_ram_1r1w #(
    .DEPTH(MSHRS),
    .WIDTH($bits(cursors_t))
  ) u_fill_cursors (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (scan_valid_q[SCAN-1]),
    .waddr(scan_mshr_q[SCAN-1]),
    .wdata(scan_out),
    .re   (pick_fill),
    .raddr(fill_pick),
    .rdata(fill_cursors)
  );

  // install picks: one a cycle, a bank at most every third cycle, and a
  // writeback buffer entry kept for every install in flight. Each bank's
  // lowest ready MSHR is found a cycle ahead, with its page, error flag and
  // one-hot select, so the pick only chooses among the banks. A choice a
  // cycle old can only be stale for a bank picked in that cycle, and the
  // spacing holds that bank back meanwhile.
  logic [BANKS-1:0][1:0]       bank_gap_q;
  logic [BANKS-1:0]            offer_q;
  logic [RES_W-1:0]            inflight_q;
  logic [RES_W-1:0]            released;
  logic                        wb_room_q;
  logic [BANKS-1:0]            fill_go_q;
  logic [IDX_W-1:0]           fill_mshr_q;
  logic [PAGE_W-1:0]           fill_page_q;
  logic                        fill_err_q;
  logic                        fill_copy_q;
  logic [BANKS-1:0]            waiting;
  logic [BANKS-1:0][IDX_W-1:0] ready_pick;
  logic [BANKS-1:0][IDX_W-1:0] ready_pick_q;
  logic [BANKS-1:0][PAGE_W-1:0] ready_page_q;
  logic [BANKS-1:0]            ready_err_q;
  logic [BANKS-1:0]            ready_copy_q;
  logic [BANKS-1:0][MSHRS-1:0] ready_onehot_q;
  logic [MSHRS-1:0]            fill_onehot;
  logic [B_W-1:0]              go_bank;

  // the room check is registered. It counts the installs picked in its
  // cycle but not the entries released, so it can hold an install back a
  // cycle but never lets one through without an entry kept for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_room_q <= 1'b0;
    end else begin
      wb_room_q <= RES_W'(wb_free_count) > inflight_q + RES_W'(pick_fill);
    end
  end

  always_comb begin
    waiting    = '0;
    ready_pick = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      fill_vec[m] = (state_q[m] == MS_READY);
      if (fill_vec[m]) begin
        waiting[bank_of(page_q[m])]    = 1'b1;
        ready_pick[bank_of(page_q[m])] = IDX_W'(m);
      end
    end
  end

  always_comb begin
    pick_fill = 1'b0;
    go_bank   = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (offer_q[b] && bank_fill_ok[b] && wb_room_q) begin
        pick_fill = 1'b1;
        go_bank   = B_W'(b);
      end
    end
  end

  assign fill_pick   = ready_pick_q[go_bank];
  assign fill_onehot = pick_fill ? ready_onehot_q[go_bank] : '0;

  always_comb begin
    released = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      released = released + RES_W'(fill_release[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_gap_q   <= '0;
      offer_q      <= '0;
      inflight_q   <= '0;
      fill_go_q    <= '0;
      fill_mshr_q  <= '0;
      fill_page_q  <= '0;
      fill_err_q   <= 1'b0;
      fill_copy_q  <= 1'b0;
      fill_waiting <= '0;
      ready_pick_q <= '0;
      ready_onehot_q <= '0;
    end else begin
      fill_waiting <= waiting;
      ready_pick_q <= ready_pick;
      for (int unsigned b = 0; b < BANKS; b++) begin
        ready_onehot_q[b] <= MSHRS'(1) << ready_pick[b];
      end
      inflight_q   <= inflight_q + RES_W'(pick_fill) - released;
      fill_go_q    <= '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_gap_q[b] != 2'd0) begin
          bank_gap_q[b] <= bank_gap_q[b] - 2'd1;
        end
      end
      // a bank is offered once its gap has run out, found a cycle ahead
      for (int unsigned b = 0; b < BANKS; b++) begin
        offer_q[b] <= waiting[b] && (bank_gap_q[b] <= 2'd1) && !(pick_fill && go_bank == B_W'(b));
      end
      if (pick_fill) begin
        bank_gap_q[go_bank] <= 2'd2;
        fill_go_q[go_bank]  <= 1'b1;
        fill_mshr_q         <= fill_pick;
        fill_page_q         <= ready_page_q[go_bank];
        fill_err_q          <= ready_err_q[go_bank];
        fill_copy_q         <= ready_copy_q[go_bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      ready_page_q[b] <= page_q[ready_pick[b]];
      ready_err_q[b]  <= err_q[ready_pick[b]];
      ready_copy_q[b] <= copy_q[ready_pick[b]];
    end
  end

  assign fill_go   = fill_go_q;
  assign fill_mshr = fill_mshr_q;
  assign fill_page = fill_page_q;
  assign fill_err  = fill_err_q;
  assign fill_copy = fill_copy_q;

  // mshr states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= {MSHRS{MS_FREE}};
      page_q      <= '0;
      low_carry_q <= '0;
      wb_idx_q    <= '0;
      err_q       <= '0;
      copy_q      <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (alloc_valid[b]) begin
          state_q[cand[b]]     <= alloc_wb[b] ? MS_COPY : MS_REQ;
          page_q[cand[b]]      <= alloc_page[b];
          low_carry_q[cand[b]] <= alloc_carry[b];
          wb_idx_q[cand[b]]    <= alloc_wb_idx[b];
          err_q[cand[b]]       <= 1'b0;
          copy_q[cand[b]]      <= alloc_wb[b];
        end
      end
      if (pick_take) begin
        state_q[req_pick] <= MS_WAIT;
      end
      if (copy_req && copy_gnt) begin
        state_q[copy_pick] <= MS_WAIT;
      end
      if (land_valid) begin
        state_q[land_mshr] <= MS_SCAN;
        err_q[land_mshr]   <= land_err;
      end
      if (scan_valid_q[SCAN-1]) begin
        state_q[scan_mshr_q[SCAN-1]] <= MS_READY;
      end
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (fill_onehot[m]) begin
          state_q[m] <= MS_INSTALL;
        end
      end
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (fill_abort[b]) begin
          state_q[fill_abort_mshr[b]] <= MS_READY;
        end
        if (fill_done[b]) begin
          state_q[fill_done_mshr[b]] <= MS_FREE;
        end
      end
    end
  end

  // checks
  property rd_stable;
    @(posedge clk) disable iff (!rst_n)
      mem_rd_valid && !mem_rd_ready |=> mem_rd_valid && $stable(mem_rd);
  endproperty
  property alloc_from_free;
    @(posedge clk) disable iff (!rst_n)
      alloc_valid[0] |-> cand_valid[0] && state_q[cand[0]] == MS_FREE;
  endproperty
  property response_to_waiting;
    @(posedge clk) disable iff (!rst_n)
      mem_rd_resp_valid |-> state_q[IDX_W'(mem_rd_resp.tag)] == MS_WAIT;
  endproperty
  property scan_in_step;
    @(posedge clk) disable iff (!rst_n) scan_out_valid == scan_valid_q[SCAN-1];
  endproperty
  property one_install_a_cycle;
    @(posedge clk) disable iff (!rst_n) $onehot0(fill_go_q) && $onehot0(fill_done);
  endproperty
  property pick_is_ready;
    @(posedge clk) disable iff (!rst_n)
      pick_fill |-> state_q[fill_pick] == MS_READY && bank_of(page_q[fill_pick]) == go_bank;
  endproperty
  logic [BANKS-1:0] gap_clear;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      gap_clear[b] = (bank_gap_q[b] == 2'd0);
    end
  end

  property offer_matches_gap;
    @(posedge clk) disable iff (!rst_n) offer_q == (fill_waiting & gap_clear);
  endproperty
  property read_address;
    @(posedge clk) disable iff (!rst_n)
      pick_advance |=> out_q.block == $past(meta_base_q + BLOCK_W'(pick_page_q));
  endproperty
  property reservations_bounded;
    @(posedge clk) disable iff (!rst_n) inflight_q <= RES_W'(CFG.writeback_buffer);
  endproperty
  a_rd_stable:            assert property (rd_stable);
  a_offer_matches_gap:    assert property (offer_matches_gap);
  a_read_address:         assert property (read_address);
  a_alloc_from_free:      assert property (alloc_from_free);
  a_response_to_waiting:  assert property (response_to_waiting);
  a_scan_in_step:         assert property (scan_in_step);
  a_one_install_a_cycle:  assert property (one_install_a_cycle);
  a_reservations_bounded: assert property (reservations_bounded);
  a_pick_is_ready:        assert property (pick_is_ready);

  // the choice registered a cycle ahead is the picked MSHR's own
  property pick_registers;
    @(posedge clk) disable iff (!rst_n)
      pick_fill |-> fill_onehot == (MSHRS'(1) << fill_pick) && ready_page_q[go_bank] == page_q[fill_pick]
                    && ready_err_q[go_bank] == err_q[fill_pick];
  endproperty
  a_pick_registers:       assert property (pick_registers);

  property room_kept;
    @(posedge clk) disable iff (!rst_n) wb_room_q |-> RES_W'(wb_free_count) > inflight_q;
  endproperty
  a_room_kept:            assert property (room_kept);

  property land_select;
    @(posedge clk) disable iff (!rst_n)
      land_valid |-> land_entry == (mem_rd_resp_valid ? entry_t'(mem_rd_resp.data) : hold_entry_q);
  endproperty
  property copy_after_hold;
    @(posedge clk) disable iff (!rst_n) copy_valid |-> !hold_valid_q;
  endproperty
  // a copy out of the writeback buffer never reads memory
  property copy_no_read;
    @(posedge clk) disable iff (!rst_n)
      (pick_take -> !copy_q[req_pick]) && (mem_rd_resp_valid -> !copy_q[IDX_W'(mem_rd_resp.tag)])
      && (hold_take -> copy_q[hold_mshr_q]);
  endproperty
  property pick_copy;
    @(posedge clk) disable iff (!rst_n) pick_fill |-> ready_copy_q[go_bank] == copy_q[fill_pick];
  endproperty
  a_land_select:          assert property (land_select);
  a_copy_no_read:         assert property (copy_no_read);
  a_pick_copy:            assert property (pick_copy);
  a_copy_after_hold:      assert property (copy_after_hold);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (alloc_valid[b]) begin
          assert (cand_valid[b] && state_q[cand[b]] == MS_FREE);
          assert (bank_of(alloc_page[b]) == B_W'(b));
        end
        if (fill_done[b]) begin
          assert (state_q[fill_done_mshr[b]] == MS_INSTALL);
        end
        if (fill_abort[b]) begin
          assert (state_q[fill_abort_mshr[b]] == MS_INSTALL);
        end
        assert (pool_count_q[b] <= POOL_W'(KEEP));
        for (int unsigned k = 0; k < KEEP; k++) begin
          if (POOL_W'(k) < pool_count_q[b]) begin
            assert (state_q[pool_q[b][k]] == MS_FREE);
            for (int unsigned c = 0; c < BANKS; c++) begin
              for (int unsigned l = 0; l < KEEP; l++) begin
                if (POOL_W'(l) < pool_count_q[c] && (c != b || l != k)) begin
                  assert (pool_q[b][k] != pool_q[c][l]);
                end
              end
            end
          end
        end
      end
      // no two open MSHRs for one page
      for (int unsigned m = 0; m < MSHRS; m++) begin
        for (int unsigned n = m + 1; n < MSHRS; n++) begin
          assert (!(busy[m] && busy[n] && !closed[m] && !closed[n] && page_q[m] == page_q[n]));
        end
      end
    end
  end

endmodule

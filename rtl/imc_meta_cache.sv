module imc_meta_cache
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG       = IMC_CFG,
  parameter type      op_t      = meta_op_t,
  parameter type      ans_t     = meta_ans_t,
  parameter type      wake_t    = meta_wake_t,
  parameter type      entry_t   = imc_entry_t,
  parameter type      cursors_t = imc_cursors_t,
  parameter type      rd_req_t  = mem_rd_req_t,
  parameter type      rd_rsp_t  = mem_rd_resp_t,
  parameter type      wr_req_t  = mem_wr_req_t,
  parameter type      wr_rsp_t  = mem_wr_resp_t
) (
  input  logic                                      clk,
  // the reset also disables the assertions, which is not a second reset domain
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                      rst_n,
  /* verilator lint_on SYNCASYNCNET */
  // only the table base and the host size are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  imc_regs_t                                 regs,
  /* verilator lint_on UNUSEDSIGNAL */
  input  ecc_inject_t                               ecc_inject,
  output logic                                      ecc_inject_done,

  // host ops and answers
  input  logic                                      rd_op_valid,
  input  op_t                                       rd_op,
  output logic                                      rd_op_ready,
  input  logic                                      wr_op_valid,
  input  op_t                                       wr_op,
  output logic                                      wr_op_ready,
  output logic                                      rd_ans_valid,
  output ans_t                                      rd_ans,
  output logic                                      wr_ans_valid,
  output ans_t                                      wr_ans,
  output wake_t                                     wake,

  // repack engine ops and answers
  input  logic                                      rp_op_valid,
  input  op_t                                       rp_op,
  output logic                                      rp_op_ready,
  input  entry_t [CFG.repack_engines-1:0]           swap_entry,
  input  cursors_t [CFG.repack_engines-1:0]         swap_cursors,
  output logic                                      rp_ans_valid,
  output ans_t                                      rp_ans,
  output page_freed_t                               rp_freed,
  output logic [CFG.mshrs-1:0]                      mshr_busy,
  output logic [CFG.mshrs-1:0][PAGE_W-1:0]          mshr_page,

  // fills and writebacks
  output logic                                      mem_rd_valid,
  output rd_req_t                                   mem_rd,
  input  logic                                      mem_rd_ready,
  input  logic                                      mem_rd_resp_valid,
  input  rd_rsp_t                                   mem_rd_resp,
  output logic                                      mem_wr_valid,
  output wr_req_t                                   mem_wr,
  input  logic                                      mem_wr_ready,
  input  logic                                      mem_wr_resp_valid,
  input  wr_rsp_t                                   mem_wr_resp,

  // host data reads and local reads
  output logic                                      hrd_valid,
  output rd_req_t                                   hrd,
  output logic                                      local_rd_valid,
  output local_rd_t                                 local_rd,

  // reallocation buffer
  input  logic [CFG.realloc_entries-1:0]            rb_valid,
  input  rb_key_t [CFG.realloc_entries-1:0]         rb_key,
  input  logic                                      rb_free_valid,
  input  logic [RB_W-1:0]                           rb_free_slot,
  input  logic [CFG.repack_engines-1:0]             lock_valid,
  input  logic [CFG.repack_engines-1:0][PAGE_W-1:0] lock_page,
  output logic                                      rb_claim,
  output rb_key_t                                   rb_claim_key,
  output logic                                      repack_req_valid,
  output logic [PAGE_W-1:0]                         repack_req_page,
  input  logic                                      rb_room,
  input  logic                                      rb_unlock,

  // allocator. The offer, the critical flag and the pointer come a cycle
  // early and are registered here, and their present values are read only
  // by the checks.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                                      alloc_valid,
  input  logic                                      alloc_crit,
  input  logic [PTR_W-1:0]                          alloc_ptr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                      alloc_valid_next,
  input  logic                                      alloc_crit_next,
  input  logic [PTR_W-1:0]                          alloc_ptr_next,
  output logic                                      alloc_pop,

  // capacity
  output logic                                      page_freed_valid,
  output page_freed_t                               page_freed,

  // events
  output logic [META_COUNT_W-1:0]                   ev_hit,
  output logic [META_COUNT_W-1:0]                   ev_miss,
  output logic                                      ev_fill,
  output logic                                      ev_ecc_corrected,
  output logic                                      ev_ecc_uncorrected,
  output logic                                      ev_wb_err,
  output logic                                      ev_fill_err,
  output logic                                      ev_fatal,
  output logic [$clog2(CFG.meta_banks)+$clog2(CFG.meta_sets)+$clog2(CFG.meta_ways)-1:0] ev_fatal_way,
  output logic                                      ev_poison_page,
  output logic [PAGE_W-1:0]                         ev_page,
  output logic                                      ev_page_mapped,
  output logic                                      ev_page_unmapped,
  output logic                                      ev_inflation,
  output logic                                      ev_deferral,

  // pages worth a tight repack, and pages for a background repack
  output logic                                      reclaim_valid,
  output logic [PAGE_W-1:0]                         reclaim_page,
  output logic                                      bg_repack_valid,
  output logic [PAGE_W-1:0]                         bg_repack_page
);

  localparam int unsigned BANKS     = CFG.meta_banks;
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  localparam int unsigned SET_BITS  = $clog2(CFG.meta_sets);
  localparam int unsigned WAY_BITS  = $clog2(CFG.meta_ways);
  localparam int unsigned FATAL_W   = BANK_BITS + SET_BITS + WAY_BITS;
  localparam int unsigned MSHRS     = CFG.mshrs;
  localparam int unsigned MSHR_IDX_W = $clog2(MSHRS);
  localparam int unsigned WBS       = CFG.writeback_buffer;
  localparam int unsigned WB_IDX_W  = $clog2(WBS);
  localparam int unsigned WB_CNT_W  = $clog2(WBS + 1);
  localparam int unsigned RECENT    = 4;

  // bank signals
  logic [BANKS-1:0]                   op_offer;
  logic [BANKS-1:0]                   op_valid;
  logic [BANKS-1:0]                   op_wr;
  op_t                                op_bank [BANKS];
  logic [MSHRS-1:0]                   rd_match;
  logic [MSHRS-1:0]                   wr_match;
  logic [MSHRS-1:0]                   rp_match;
  logic [MSHRS-1:0]                   op_match [BANKS];
  logic [BANKS-1:0]                   pf_in_valid;
  logic [BANKS-1:0][PAGE_W-1:0]       pf_in_page;
  logic [BANKS-1:0]                   pf_out_valid;
  logic [BANKS-1:0][PAGE_W-1:0]       pf_out_page;
  logic [BANKS-1:0]                   ans_valid;
  logic [BANKS-1:0]                   ans_wr;
  logic [BANKS-1:0]                   ans_rp;
  ans_t                               ans [BANKS];
  logic [BANKS-1:0]                   hrd_valid_b;
  rd_req_t                            hrd_b [BANKS];
  logic [BANKS-1:0]                   local_rd_valid_b;
  local_rd_t                          local_rd_b [BANKS];
  logic [BANKS-1:0]                   rb_claim_b;
  rb_key_t                            rb_claim_key_b [BANKS];
  logic [BANKS-1:0]                   repack_req_b;
  logic [BANKS-1:0][PAGE_W-1:0]       repack_page_b;
  logic [BANKS-1:0]                   page_freed_valid_b;
  page_freed_t                        page_freed_b [BANKS];
  logic [BANKS-1:0]                   alloc_pop_b;
  logic [BANKS-1:0]                   reclaim_b;
  logic [BANKS-1:0][PAGE_W-1:0]       reclaim_page_b;
  logic [BANKS-1:0]                   bg_repack_b;
  logic [BANKS-1:0][PAGE_W-1:0]       bg_repack_page_b;
  logic [BANKS-1:0]                   swapped_b;
  entry_t [BANKS-1:0]                 swapped_entry_b;
  cursors_t [BANKS-1:0]               swapped_cursors_b;
  logic [BANKS-1:0]                   bank_ready;

  logic [MSHRS-1:0]                   busy;
  logic [MSHRS-1:0]                   closed;
  logic [MSHRS-1:0][PAGE_W-1:0]       page;
  logic                               spare;
  logic [BANKS-1:0]                   cand_valid;
  logic [BANKS-1:0][MSHR_IDX_W-1:0]   cand;
  logic [BANKS-1:0]                   mshr_alloc;
  logic [BANKS-1:0][PAGE_W-1:0]       mshr_alloc_page;
  logic [BANKS-1:0]                   mshr_alloc_wb;
  logic [BANKS-1:0][WB_IDX_W-1:0]     mshr_alloc_wb_idx;
  logic [BANKS-1:0]                   look_valid;
  op_t                                look_op [BANKS];
  ans_e                               look_status [BANKS];
  logic [BANKS-1:0]                   may_alloc;
  logic [BANKS-1:0]                   alloc_open;
  logic [BANKS-1:0][$clog2(MSHR_KEEP + 1)-1:0] pool_count;
  logic [BANKS-1:0]                   pool_deep;
  logic [BANKS-1:0]                   pool_add;
  logic                               free_valid;
  op_kind_e                           free_kind;
  logic [TRK_W-1:0]                   free_trk;
  logic [BANKS-1:0][RECENT-1:0]       recent_valid;
  logic [BANKS-1:0][RECENT-1:0][PAGE_W-1:0] recent_page;
  logic [BANKS-1:0][RECENT-1:0]       recent_high;

  logic [BANKS-1:0]                   fill_go;
  logic [MSHR_IDX_W-1:0]              fill_mshr;
  logic [PAGE_W-1:0]                  fill_page;
  logic                               fill_err;
  logic                               fill_copy;
  entry_t                             fill_entry;
  cursors_t                           fill_cursors;
  logic [BANKS-1:0]                   fill_waiting;
  logic [BANKS-1:0]                   fill_ok;
  logic [BANKS-1:0]                   fill_abort;
  logic [BANKS-1:0][MSHR_IDX_W-1:0]   fill_abort_mshr;
  logic [BANKS-1:0]                   fill_release;
  logic [BANKS-1:0]                   fill_done;
  logic [BANKS-1:0][MSHR_IDX_W-1:0]   fill_done_mshr;
  logic [BANKS-1:0]                   fill_done_err;

  logic [WBS-1:0]                     wb_held;
  logic [WBS-1:0][PAGE_W-1:0]         wb_held_page;
  logic [BANKS-1:0][WBS-1:0]          wb_hit_b;
  logic [WBS-1:0]                     wb_hit_now;
  logic [WBS-1:0]                     wb_pin;
  logic [WB_CNT_W-1:0]                wb_free_count;
  logic [BANKS-1:0]                   wb_push_b;
  logic [BANKS-1:0][PAGE_W-1:0]       wb_push_page_b;
  entry_t                             wb_push_entry_b [BANKS];
  logic                               wb_push_valid;
  logic [PAGE_W-1:0]                  wb_push_page;
  entry_t                             wb_push_entry;
  logic                               copy_req;
  logic [WB_IDX_W-1:0]                copy_idx;
  logic                               copy_gnt;
  logic                               copy_valid;
  entry_t                             copy_entry;

  logic [BANKS-1:0]                   inject_data_grant;
  logic [BANKS-1:0]                   inject_tag_grant;
  logic [BANKS-1:0]                   data_write;
  logic [BANKS-1:0]                   tag_install;

  logic [BANKS-1:0]                   ev_hit_b;
  logic [BANKS-1:0]                   ev_miss_b;
  logic [BANKS-1:0]                   ev_fill_b;
  logic [BANKS-1:0]                   ev_fill_err_b;
  logic [BANKS-1:0][1:0]              ev_corr_b;
  logic [BANKS-1:0][1:0]              ev_uncorr_b;
  logic [BANKS-1:0]                   ev_fatal_b;
  logic [BANKS-1:0][SET_BITS-1:0]     ev_fatal_set_b;
  logic [BANKS-1:0][WAY_BITS-1:0]     ev_fatal_way_b;
  logic [BANKS-1:0]                   ev_mapped_b;
  logic [BANKS-1:0]                   ev_unmapped_b;
  logic [BANKS-1:0]                   ev_inflation_b;
  logic [BANKS-1:0]                   ev_deferral_b;
  logic [BANKS-1:0]                   ev_poison_b;
  logic [BANKS-1:0]                   ev_poison_victim_b;
  logic [BANKS-1:0][PAGE_W-1:0]       ev_victim_page_b;
  logic [BANKS-1:0][PAGE_W-1:0]       ev_op_page_b;
  logic [BANKS-1:0]                   poison_busy;

  // allocator state, registered where it enters, so that no path runs
  // from the allocator through a bank's layout back to alloc_pop or into
  // the layout stage's registers
  logic             chunk_rst_n;
  logic             chunk_valid_q;
  logic             chunk_crit_q;
  logic [PTR_W-1:0] chunk_ptr_q;

  // The offer and the critical flag are reset synchronously by a local stage
  // that leaves reset a cycle after rst_n. They drive all four layout stages,
  // and on the unit's reset tree they missed recovery. The stage only feeds
  // their data inputs, so no register of the unit drives a reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_rst_n <= 1'b0;
    end else begin
      chunk_rst_n <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!chunk_rst_n) begin
      chunk_valid_q <= 1'b0;
      chunk_crit_q  <= 1'b1;
    end else begin
      chunk_valid_q <= alloc_valid_next;
      chunk_crit_q  <= alloc_crit_next;
    end
  end

  always_ff @(posedge clk) begin
    chunk_ptr_q <= alloc_ptr_next;
  end

  // The repack engines' new entries are registered where they enter. An
  // engine holds its entry while its swap op is in flight, and the op needs
  // several cycles to reach a layout stage, so the copy a cycle late is the
  // one the stage reads.
  entry_t   [CFG.repack_engines-1:0] swap_entry_q;
  cursors_t [CFG.repack_engines-1:0] swap_cursors_q;

  always_ff @(posedge clk) begin
    swap_entry_q   <= swap_entry;
    swap_cursors_q <= swap_cursors;
  end

  // error injection settings, registered where they enter
  ecc_inject_t inject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_q <= '0;
    end else begin
      inject_q <= ecc_inject;
    end
  end

  // busy MSHRs on the page of each port's op, compared before the routing
  always_comb begin
    for (int unsigned m = 0; m < MSHRS; m++) begin
      rd_match[m] = busy[m] && (page[m] == rd_op.page);
      wr_match[m] = busy[m] && (page[m] == wr_op.page);
      rp_match[m] = busy[m] && (page[m] == rp_op.page);
    end
  end

  // op routing
  imc_meta_route #(
    .CFG (CFG),
    .op_t(op_t)
  ) u_route (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_op_valid(rd_op_valid),
    .rd_op      (rd_op),
    .rd_op_ready(rd_op_ready),
    .wr_op_valid(wr_op_valid),
    .wr_op      (wr_op),
    .wr_op_ready(wr_op_ready),
    .rp_op_valid(rp_op_valid),
    .rp_op      (rp_op),
    .rp_op_ready(rp_op_ready),
    .rd_match   (rd_match),
    .wr_match   (wr_match),
    .rp_match   (rp_match),
    .bank_ready (bank_ready),
    .bank_offer (op_offer),
    .bank_valid (op_valid),
    .bank_wr    (op_wr),
    .bank_op    (op_bank),
    .bank_match (op_match)
  );

  // next-page prefetch to the bank of that page; dropped if its slot is busy
  always_comb begin
    pf_in_valid = '0;
    pf_in_page  = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (pf_out_valid[b]) begin
        pf_in_valid[pf_out_page[b][BANK_BITS-1:0]] = 1'b1;
        pf_in_page[pf_out_page[b][BANK_BITS-1:0]]  = pf_out_page[b];
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    // the page before a bank's page lies in the bank below it
    localparam int unsigned PRED = (b + BANKS - 1) % BANKS;

    imc_meta_bank #(
      .CFG      (CFG),
      .BANK     (b),
      .RECENT   (RECENT),
      .op_t     (op_t),
      .ans_t    (ans_t),
      .entry_t  (entry_t),
      .cursors_t(cursors_t)
    ) u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs              (regs),
      .op_offer          (op_offer[b]),
      .op_valid          (op_valid[b]),
      .op_wr             (op_wr[b]),
      .op                (op_bank[b]),
      .op_match          (op_match[b]),
      .op_ready          (bank_ready[b]),
      .pf_in_valid       (pf_in_valid[b]),
      .pf_in_page        (pf_in_page[b]),
      .pf_out_valid      (pf_out_valid[b]),
      .pf_out_page       (pf_out_page[b]),
      .recent_valid      (recent_valid[b]),
      .recent_page       (recent_page[b]),
      .recent_high       (recent_high[b]),
      .pred_valid        (recent_valid[PRED]),
      .pred_page         (recent_page[PRED]),
      .pred_high         (recent_high[PRED]),
      .ans_valid         (ans_valid[b]),
      .ans_wr            (ans_wr[b]),
      .ans_repack        (ans_rp[b]),
      .ans               (ans[b]),
      .hrd_valid         (hrd_valid_b[b]),
      .hrd               (hrd_b[b]),
      .local_rd_valid    (local_rd_valid_b[b]),
      .local_rd          (local_rd_b[b]),
      .rb_claim          (rb_claim_b[b]),
      .rb_claim_key      (rb_claim_key_b[b]),
      .repack_req_valid  (repack_req_b[b]),
      .repack_req_page   (repack_page_b[b]),
      .page_freed_valid  (page_freed_valid_b[b]),
      .page_freed        (page_freed_b[b]),
      .alloc_pop         (alloc_pop_b[b]),
      .alloc_valid       (chunk_valid_q),
      .alloc_ptr         (chunk_ptr_q),
      .alloc_crit        (chunk_crit_q),
      .rb_valid          (rb_valid),
      .rb_key            (rb_key),
      .rb_free_valid     (rb_free_valid),
      .rb_free_slot      (rb_free_slot),
      .lock_valid        (lock_valid),
      .lock_page         (lock_page),
      .swap_entry        (swap_entry_q),
      .swap_cursors      (swap_cursors_q),
      .mshr_busy         (busy),
      .mshr_closed       (closed),
      .mshr_page         (page),
      .mshr_spare        (spare),
      .cand_valid        (cand_valid[b]),
      .cand              (cand[b]),
      .mshr_alloc        (mshr_alloc[b]),
      .mshr_alloc_page   (mshr_alloc_page[b]),
      .mshr_alloc_wb     (mshr_alloc_wb[b]),
      .mshr_alloc_wb_idx (mshr_alloc_wb_idx[b]),
      .look_valid        (look_valid[b]),
      .look_op           (look_op[b]),
      .look_status       (look_status[b]),
      .may_alloc         (may_alloc[b]),
      .alloc_open        (alloc_open[b]),
      .fill_go           (fill_go[b]),
      .fill_mshr         (fill_mshr),
      .fill_page         (fill_page),
      .fill_err          (fill_err),
      .fill_copy         (fill_copy),
      .fill_entry        (fill_entry),
      .fill_cursors      (fill_cursors),
      .fill_waiting      (fill_waiting[b]),
      .fill_ok           (fill_ok[b]),
      .fill_abort        (fill_abort[b]),
      .fill_abort_mshr   (fill_abort_mshr[b]),
      .fill_release      (fill_release[b]),
      .fill_done         (fill_done[b]),
      .fill_done_mshr    (fill_done_mshr[b]),
      .fill_done_err     (fill_done_err[b]),
      .wb_held           (wb_held),
      .wb_held_page      (wb_held_page),
      .wb_hit            (wb_hit_b[b]),
      .wb_push_valid     (wb_push_b[b]),
      .wb_push_page      (wb_push_page_b[b]),
      .wb_push_entry     (wb_push_entry_b[b]),
      .inject            (inject_q),
      .inject_data_grant (inject_data_grant[b]),
      .inject_tag_grant  (inject_tag_grant[b]),
      .data_write        (data_write[b]),
      .tag_install       (tag_install[b]),
      .ev_hit            (ev_hit_b[b]),
      .ev_miss           (ev_miss_b[b]),
      .ev_fill           (ev_fill_b[b]),
      .ev_fill_err       (ev_fill_err_b[b]),
      .ev_ecc_corrected  (ev_corr_b[b]),
      .ev_ecc_uncorrected(ev_uncorr_b[b]),
      .ev_fatal          (ev_fatal_b[b]),
      .ev_fatal_set      (ev_fatal_set_b[b]),
      .ev_fatal_way      (ev_fatal_way_b[b]),
      .ev_poison         (ev_poison_b[b]),
      .ev_poison_victim  (ev_poison_victim_b[b]),
      .ev_victim_page    (ev_victim_page_b[b]),
      .ev_op_page        (ev_op_page_b[b]),
      .poison_busy       (poison_busy[b]),
      .ev_mapped         (ev_mapped_b[b]),
      .ev_unmapped       (ev_unmapped_b[b]),
      .ev_inflation      (ev_inflation_b[b]),
      .ev_deferral       (ev_deferral_b[b]),
      .reclaim_valid     (reclaim_b[b]),
      .reclaim_page      (reclaim_page_b[b]),
      .bg_repack_valid   (bg_repack_b[b]),
      .bg_repack_page    (bg_repack_page_b[b]),
      .swapped_valid     (swapped_b[b]),
      .swapped_entry     (swapped_entry_b[b]),
      .swapped_cursors   (swapped_cursors_b[b])
    );
  end

  // the cursors of swaps are checked against a scan of the swapped entry.
  // Repack ops enter one a cycle, so at most one bank swaps in a cycle and
  // one checker serves the four; only its assertion reads it, so synthesis
  // builds none of it.
  entry_t   swapped_entry;
  cursors_t swapped_cursors;

  always_comb begin
    swapped_entry   = '0;
    swapped_cursors = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (swapped_b[b]) begin
        swapped_entry   = swapped_entry_b[b];
        swapped_cursors = swapped_cursors_b[b];
      end
    end
  end

  imc_meta_swap_check #(
    .CFG      (CFG),
    .entry_t  (entry_t),
    .cursors_t(cursors_t)
  ) u_swap_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .swap_valid  (|swapped_b),
    .swap_entry  (swapped_entry),
    .swap_cursors(swapped_cursors)
  );

  a_one_swap : assert property (@(posedge clk) disable iff (!rst_n) $onehot0(swapped_b));

  // a swap writes the entry that its engine still presents
  logic swap_live;

  always_comb begin
    swap_live = 1'b0;
    for (int unsigned e = 0; e < CFG.repack_engines; e++) begin
      if (swapped_entry == swap_entry[e] && swapped_cursors == swap_cursors[e]) begin
        swap_live = 1'b1;
      end
    end
  end

  a_swap_live : assert property (@(posedge clk) disable iff (!rst_n) |swapped_b |-> swap_live);

  // miss status holding registers
  imc_meta_mshr #(
    .CFG      (CFG),
    .entry_t  (entry_t),
    .cursors_t(cursors_t),
    .rd_req_t (rd_req_t),
    .rd_rsp_t (rd_rsp_t)
  ) u_mshr (
    .clk              (clk),
    .rst_n            (rst_n),
    .meta_base        (regs.meta_base),
    .busy             (busy),
    .closed           (closed),
    .page             (page),
    .spare            (spare),
    .pool_deep        (pool_deep),
    .pool_count       (pool_count),
    .pool_add         (pool_add),
    .cand_valid       (cand_valid),
    .cand             (cand),
    .alloc_valid      (mshr_alloc),
    .alloc_page       (mshr_alloc_page),
    .alloc_wb         (mshr_alloc_wb),
    .alloc_wb_idx     (mshr_alloc_wb_idx),
    .bank_fill_ok     (fill_ok),
    .wb_free_count    (wb_free_count),
    .fill_waiting     (fill_waiting),
    .fill_go          (fill_go),
    .fill_mshr        (fill_mshr),
    .fill_page        (fill_page),
    .fill_err         (fill_err),
    .fill_copy        (fill_copy),
    .fill_entry       (fill_entry),
    .fill_cursors     (fill_cursors),
    .fill_abort       (fill_abort),
    .fill_abort_mshr  (fill_abort_mshr),
    .fill_release     (fill_release),
    .fill_done        (fill_done),
    .fill_done_mshr   (fill_done_mshr),
    .copy_req         (copy_req),
    .copy_idx         (copy_idx),
    .copy_gnt         (copy_gnt),
    .copy_valid       (copy_valid),
    .copy_entry       (copy_entry),
    .pin              (wb_pin),
    .mem_rd_valid     (mem_rd_valid),
    .mem_rd           (mem_rd),
    .mem_rd_ready     (mem_rd_ready),
    .rd_resp_valid    (mem_rd_resp_valid),
    .rd_resp          (mem_rd_resp)
  );

  // writeback buffer; installs are one a cycle, so at most one bank pushes
  always_comb begin
    wb_push_valid = |wb_push_b;
    wb_push_page  = '0;
    wb_push_entry = wb_push_entry_b[0];
    wb_hit_now    = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (wb_push_b[b]) begin
        wb_push_page  = wb_push_page_b[b];
        wb_push_entry = wb_push_entry_b[b];
      end
      wb_hit_now = wb_hit_now | wb_hit_b[b];
    end
  end

  imc_meta_wb #(
    .CFG     (CFG),
    .entry_t (entry_t),
    .wr_req_t(wr_req_t),
    .wr_rsp_t(wr_rsp_t)
  ) u_wb (
    .clk              (clk),
    .rst_n            (rst_n),
    .meta_base        (regs.meta_base),
    .push_valid       (wb_push_valid),
    .push_page        (wb_push_page),
    .push_entry       (wb_push_entry),
    .held             (wb_held),
    .held_page        (wb_held_page),
    .hit_now          (wb_hit_now),
    .pin              (wb_pin),
    .free_entries     (wb_free_count),
    .copy_req         (copy_req),
    .copy_idx         (copy_idx),
    .copy_gnt         (copy_gnt),
    .copy_valid       (copy_valid),
    .copy_entry       (copy_entry),
    .mem_wr_valid     (mem_wr_valid),
    .mem_wr           (mem_wr),
    .mem_wr_ready     (mem_wr_ready),
    .mem_wr_resp_valid(mem_wr_resp_valid),
    .mem_wr_resp      (mem_wr_resp),
    .ev_wb_err        (ev_wb_err)
  );

  assign mshr_busy = busy & ~closed;
  assign mshr_page = page;

  // layout results and reclaim candidates
  imc_meta_merge #(
    .CFG     (CFG),
    .ans_t   (ans_t),
    .rd_req_t(rd_req_t)
  ) u_merge (
    .clk               (clk),
    .rst_n             (rst_n),
    .ans_valid         (ans_valid),
    .ans_wr            (ans_wr),
    .ans_rp            (ans_rp),
    .ans               (ans),
    .hrd_valid_b       (hrd_valid_b),
    .hrd_b             (hrd_b),
    .local_rd_valid_b  (local_rd_valid_b),
    .local_rd_b        (local_rd_b),
    .rb_claim_b        (rb_claim_b),
    .rb_claim_key_b    (rb_claim_key_b),
    .repack_req_b      (repack_req_b),
    .repack_page_b     (repack_page_b),
    .page_freed_valid_b(page_freed_valid_b),
    .page_freed_b      (page_freed_b),
    .alloc_pop_b       (alloc_pop_b),
    .reclaim_b         (reclaim_b),
    .reclaim_page_b    (reclaim_page_b),
    .bg_repack_b       (bg_repack_b),
    .bg_repack_page_b  (bg_repack_page_b),
    .rd_ans_valid      (rd_ans_valid),
    .rd_ans            (rd_ans),
    .wr_ans_valid      (wr_ans_valid),
    .wr_ans            (wr_ans),
    .rp_ans_valid      (rp_ans_valid),
    .rp_ans            (rp_ans),
    .rp_freed          (rp_freed),
    .hrd_valid         (hrd_valid),
    .hrd               (hrd),
    .local_rd_valid    (local_rd_valid),
    .local_rd          (local_rd),
    .rb_claim          (rb_claim),
    .rb_claim_key      (rb_claim_key),
    .repack_req_valid  (repack_req_valid),
    .repack_req_page   (repack_req_page),
    .page_freed_valid  (page_freed_valid),
    .page_freed        (page_freed),
    .alloc_pop         (alloc_pop),
    .reclaim_valid     (reclaim_valid),
    .reclaim_page      (reclaim_page),
    .bg_repack_valid   (bg_repack_valid),
    .bg_repack_page    (bg_repack_page)
  );

  // ops refused for want of an MSHR, served in the order of refusal in each bank
  imc_meta_wait #(
    .CFG (CFG),
    .op_t(op_t)
  ) u_wait (
    .clk        (clk),
    .rst_n      (rst_n),
    .look_valid (look_valid),
    .look_op    (look_op),
    .look_status(look_status),
    .may_alloc  (may_alloc),
    .open       (alloc_open),
    .pool_count (pool_count),
    .pool_add   (pool_add),
    .deep       (pool_deep),
    .free_valid (free_valid),
    .free_kind  (free_kind),
    .free_trk   (free_trk)
  );

  // wake-ups
  logic chunk_ok;
  logic chunk_ok_q;

  assign chunk_ok = chunk_valid_q && !chunk_crit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_ok_q <= 1'b0;
    end else begin
      chunk_ok_q <= chunk_ok;
    end
  end

  always_comb begin
    wake          = '0;
    wake.fill     = |fill_done;
    wake.unlock   = rb_unlock;
    wake.room     = rb_room;
    wake.chunk    = chunk_ok && !chunk_ok_q;
    wake.mshr_free = free_valid;
    wake.free_kind = free_kind;
    wake.free_trk  = free_trk;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (fill_done[b]) begin
        wake.mshr     = MSHR_W'(fill_done_mshr[b]);
        wake.fill_err = fill_done_err[b];
      end
    end
  end

  // error injection into the next array write, granted in the cycle of the
  // write. Done is registered, and the used flag keeps a second write from
  // taking the same injection meanwhile.
  logic inject_used_q;
  logic inject_armed;
  logic inject_taken;

  assign inject_armed = inject_q.arm && !inject_used_q;

  always_comb begin
    inject_data_grant = '0;
    inject_tag_grant  = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (inject_armed && !inject_q.tag_array && data_write[b]) begin
        inject_data_grant       = '0;
        inject_data_grant[b]    = 1'b1;
      end
      if (inject_armed && inject_q.tag_array && tag_install[b]) begin
        inject_tag_grant        = '0;
        inject_tag_grant[b]     = 1'b1;
      end
    end
  end

  assign inject_taken = |(inject_data_grant | inject_tag_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_used_q   <= 1'b0;
      ecc_inject_done <= 1'b0;
    end else begin
      ecc_inject_done <= inject_taken;
      if (inject_taken) begin
        inject_used_q <= 1'b1;
      end else if (!inject_q.arm && !ecc_inject_done) begin
        inject_used_q <= 1'b0;
      end
    end
  end

  // hits and misses are counted a cycle late rather than spread, because the
  // two op ports pass more than one a cycle for long
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_hit  <= '0;
      ev_miss <= '0;
    end else begin
      ev_hit  <= META_COUNT_W'($countones(ev_hit_b));
      ev_miss <= META_COUNT_W'($countones(ev_miss_b));
    end
  end

  // other events; the ECC outputs of the banks settle late, after the check of the
  // array read, so they are registered first
  logic [BANKS-1:0][1:0]        ev_corr_q;
  logic [BANKS-1:0][1:0]        ev_uncorr_q;
  logic [BANKS-1:0]             ev_fatal_q;
  logic [BANKS-1:0]             ev_poison_q;
  logic [BANKS-1:0]             ev_poison_victim_q;
  logic [BANKS-1:0][PAGE_W-1:0] ev_victim_page_q;
  logic [BANKS-1:0][PAGE_W-1:0] ev_op_page_q;
  logic [BANKS-1:0][PAGE_W-1:0] poisoned_page;
  logic [BANKS-1:0][FATAL_W-1:0] ev_fatal_way_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_corr_q   <= '0;
      ev_uncorr_q <= '0;
      ev_fatal_q  <= '0;
      ev_poison_q <= '0;
    end else begin
      ev_corr_q   <= ev_corr_b;
      ev_uncorr_q <= ev_uncorr_b;
      ev_fatal_q  <= ev_fatal_b;
      ev_poison_q <= ev_poison_b;
    end
  end

  // The victim's page, the op's page and the victim's double-error flag are
  // registered apart and the poisoned page is selected after them, because
  // the select behind the victim's check missed setup.
  always_ff @(posedge clk) begin
    ev_poison_victim_q <= ev_poison_victim_b;
    ev_victim_page_q   <= ev_victim_page_b;
    ev_op_page_q       <= ev_op_page_b;
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      poisoned_page[b] = ev_poison_victim_q[b] ? ev_victim_page_q[b] : ev_op_page_q[b];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      ev_fatal_way_q[b] <= {BANK_BITS'(b), ev_fatal_set_b[b], ev_fatal_way_b[b]};
    end
  end

  imc_meta_event #(.SOURCES(2 * BANKS)) u_ev_corr    (.clk(clk), .rst_n(rst_n), .in(ev_corr_q),     .pulse(ev_ecc_corrected));
  imc_meta_event #(.SOURCES(2 * BANKS)) u_ev_uncorr  (.clk(clk), .rst_n(rst_n), .in(ev_uncorr_q),   .pulse(ev_ecc_uncorrected));
  imc_meta_event #(.SOURCES(BANKS)) u_ev_map     (.clk(clk), .rst_n(rst_n), .in(ev_mapped_b),   .pulse(ev_page_mapped));
  imc_meta_event #(.SOURCES(BANKS)) u_ev_unmap   (.clk(clk), .rst_n(rst_n), .in(ev_unmapped_b), .pulse(ev_page_unmapped));
  imc_meta_event #(.SOURCES(BANKS)) u_ev_infl    (.clk(clk), .rst_n(rst_n), .in(ev_inflation_b), .pulse(ev_inflation));
  imc_meta_event #(.SOURCES(BANKS)) u_ev_defer   (.clk(clk), .rst_n(rst_n), .in(ev_deferral_b), .pulse(ev_deferral));

  // every fatal pulse carries the bank, set and way of its own error
  imc_meta_event_record #(
    .SOURCES(BANKS),
    .DATA_W (FATAL_W)
  ) u_ev_fatal (
    .clk       (clk),
    .rst_n     (rst_n),
    .in        (ev_fatal_q),
    .in_data   (ev_fatal_way_q),
    .pulse     (ev_fatal),
    .pulse_data(ev_fatal_way)
  );

  assign ev_fill     = |ev_fill_b;
  assign ev_fill_err = |ev_fill_err_b;

  // poisoned pages, one reported a cycle
  logic [BANKS-1:0]             poison_q;
  logic [BANKS-1:0][PAGE_W-1:0] poison_page_q;
  logic [BANKS-1:0]             poison_take;

  // a bank holds its next report while one is on its way
  assign poison_busy = ev_poison_q | poison_q;

  always_comb begin
    poison_take    = '0;
    ev_poison_page = 1'b0;
    ev_page        = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (poison_q[b]) begin
        poison_take    = '0;
        poison_take[b] = 1'b1;
        ev_poison_page = 1'b1;
        ev_page        = poison_page_q[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q      <= '0;
      poison_page_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (ev_poison_q[b] && (!poison_q[b] || poison_take[b])) begin
          poison_q[b]      <= 1'b1;
          poison_page_q[b] <= poisoned_page[b];
        end else if (poison_take[b]) begin
          poison_q[b] <= 1'b0;
        end
      end
    end
  end

  // checks
  property one_fill_done;
    @(posedge clk) disable iff (!rst_n) $onehot0(fill_done) && $onehot0(wb_push_b);
  endproperty
  property one_injection;
    @(posedge clk) disable iff (!rst_n) $onehot0(inject_data_grant | inject_tag_grant);
  endproperty
  property mem_rd_stable;
    @(posedge clk) disable iff (!rst_n)
      mem_rd_valid && !mem_rd_ready |=> mem_rd_valid && $stable(mem_rd);
  endproperty
  property mem_wr_stable;
    @(posedge clk) disable iff (!rst_n)
      mem_wr_valid && !mem_wr_ready |=> mem_wr_valid && $stable(mem_wr);
  endproperty
  // the registered allocator state equals the allocator's own. A write of
  // CRIT_WM reaches the registered flag a cycle later. rst_n disables them
  // too, because the local stage may hold any value until the first edge in
  // reset.
  property chunk_valid_exact;
    @(posedge clk) disable iff (!rst_n || !chunk_rst_n) $past(chunk_rst_n) |-> chunk_valid_q == alloc_valid;
  endproperty
  property chunk_crit_exact;
    @(posedge clk) disable iff (!rst_n || !chunk_rst_n)
      $past(chunk_rst_n) && $stable(regs.crit_wm) |-> chunk_crit_q == alloc_crit;
  endproperty
  property chunk_ptr_exact;
    @(posedge clk) disable iff (!rst_n || !chunk_rst_n) chunk_valid_q |-> chunk_ptr_q == alloc_ptr;
  endproperty
  property poison_not_lost;
    @(posedge clk) disable iff (!rst_n) (ev_poison_q & poison_q) == '0;
  endproperty
  a_chunk_valid_exact:    assert property (chunk_valid_exact);
  a_chunk_crit_exact:     assert property (chunk_crit_exact);
  a_chunk_ptr_exact:      assert property (chunk_ptr_exact);
  a_one_fill_done:        assert property (one_fill_done);
  a_one_injection:        assert property (one_injection);
  a_mem_rd_stable:        assert property (mem_rd_stable);
  a_mem_wr_stable:        assert property (mem_wr_stable);
  a_poison_not_lost:      assert property (poison_not_lost);

endmodule

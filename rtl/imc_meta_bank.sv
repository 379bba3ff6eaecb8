module imc_meta_bank
  import imc_pkg::*;
#(
  parameter imc_cfg_t    CFG       = IMC_CFG,
  parameter int unsigned BANK      = 0,
  parameter int unsigned RECENT    = 4,
  parameter type         op_t      = meta_op_t,
  parameter type         ans_t     = meta_ans_t,
  parameter type         entry_t   = imc_entry_t,
  parameter type         cursors_t = imc_cursors_t,
  parameter type         lin_t     = layout_in_t,
  parameter type         lout_t    = layout_out_t
) (
  input  logic                                           clk,
  input  logic                                           rst_n,
  input  imc_regs_t                                      regs,

  // host op, offered before the bank's ready is known, and valid only
  // while op_ready
  input  logic                                           op_offer,
  input  logic                                           op_valid,
  input  logic                                           op_wr,
  input  op_t                                            op,
  input  logic [CFG.mshrs-1:0]                           op_match,
  output logic                                           op_ready,

  // next-page prefetch
  input  logic                                           pf_in_valid,
  input  logic [PAGE_W-1:0]                              pf_in_page,
  output logic                                           pf_out_valid,
  output logic [PAGE_W-1:0]                              pf_out_page,
  output logic [RECENT-1:0]                              recent_valid,
  output logic [RECENT-1:0][PAGE_W-1:0]                  recent_page,
  output logic [RECENT-1:0]                              recent_high,
  input  logic [RECENT-1:0]                              pred_valid,
  input  logic [RECENT-1:0][PAGE_W-1:0]                  pred_page,
  input  logic [RECENT-1:0]                              pred_high,

  // layout results
  output logic                                           ans_valid,
  output logic                                           ans_wr,
  output logic                                           ans_repack,
  output ans_t                                           ans,
  output logic                                           hrd_valid,
  output mem_rd_req_t                                    hrd,
  output logic                                           local_rd_valid,
  output local_rd_t                                      local_rd,
  output logic                                           rb_claim,
  output rb_key_t                                        rb_claim_key,
  output logic                                           repack_req_valid,
  output logic [PAGE_W-1:0]                              repack_req_page,
  output logic                                           page_freed_valid,
  output page_freed_t                                    page_freed,
  output logic                                           alloc_pop,

  // shared state seen by the layout
  input  logic                                           alloc_valid,
  input  logic [PTR_W-1:0]                               alloc_ptr,
  input  logic                                           alloc_crit,
  input  logic [CFG.realloc_entries-1:0]                 rb_valid,
  input  rb_key_t [CFG.realloc_entries-1:0]              rb_key,
  input  logic                                           rb_free_valid,
  input  logic [RB_W-1:0]                                rb_free_slot,
  input  logic [CFG.repack_engines-1:0]                  lock_valid,
  input  logic [CFG.repack_engines-1:0][PAGE_W-1:0]      lock_page,
  input  entry_t [CFG.repack_engines-1:0]                swap_entry,
  input  cursors_t [CFG.repack_engines-1:0]              swap_cursors,

  // miss handling
  input  logic [CFG.mshrs-1:0]                           mshr_busy,
  input  logic [CFG.mshrs-1:0]                           mshr_closed,
  input  logic [CFG.mshrs-1:0][PAGE_W-1:0]               mshr_page,
  input  logic                                           mshr_spare,
  input  logic                                           cand_valid,
  input  logic [$clog2(CFG.mshrs)-1:0]                              cand,
  output logic                                           mshr_alloc,
  output logic [PAGE_W-1:0]                              mshr_alloc_page,
  output logic                                           mshr_alloc_wb,
  output logic [$clog2(CFG.writeback_buffer)-1:0]        mshr_alloc_wb_idx,

  // ops waiting for an MSHR
  output logic                                           look_valid,
  output op_t                                            look_op,
  output ans_e                                           look_status,
  input  logic                                           may_alloc,
  input  logic                                           alloc_open,

  // installs
  input  logic                                           fill_go,
  input  logic [$clog2(CFG.mshrs)-1:0]                              fill_mshr,
  input  logic [PAGE_W-1:0]                              fill_page,
  input  logic                                           fill_err,
  input  logic                                           fill_copy,
  input  entry_t                                         fill_entry,
  input  cursors_t                                       fill_cursors,
  input  logic                                           fill_waiting,
  output logic                                           fill_ok,
  output logic                                           fill_abort,
  output logic [$clog2(CFG.mshrs)-1:0]                              fill_abort_mshr,
  output logic                                           fill_release,
  output logic                                           fill_done,
  output logic [$clog2(CFG.mshrs)-1:0]                              fill_done_mshr,
  output logic                                           fill_done_err,

  // writeback buffer
  input  logic [CFG.writeback_buffer-1:0]                wb_held,
  input  logic [CFG.writeback_buffer-1:0][PAGE_W-1:0]    wb_held_page,
  output logic [CFG.writeback_buffer-1:0]                wb_hit,
  output logic                                           wb_push_valid,
  output logic [PAGE_W-1:0]                              wb_push_page,
  output entry_t                                         wb_push_entry,

  // error injection
  input  ecc_inject_t                                    inject,
  input  logic                                           inject_data_grant,
  input  logic                                           inject_tag_grant,
  output logic                                           data_write,
  output logic                                           tag_install,

  // events
  output logic                                           ev_hit,
  output logic                                           ev_miss,
  output logic                                           ev_fill,
  output logic                                           ev_fill_err,
  output logic [1:0]                                     ev_ecc_corrected,
  output logic [1:0]                                     ev_ecc_uncorrected,
  output logic                                           ev_fatal,
  output logic [$clog2(CFG.meta_sets)-1:0]               ev_fatal_set,
  output logic [$clog2(CFG.meta_ways)-1:0]               ev_fatal_way,
  output logic                                           ev_poison,
  output logic                                           ev_poison_victim,
  output logic [PAGE_W-1:0]                              ev_victim_page,
  output logic [PAGE_W-1:0]                              ev_op_page,
  input  logic                                           poison_busy,
  output logic                                           ev_mapped,
  output logic                                           ev_unmapped,
  output logic                                           ev_inflation,
  output logic                                           ev_deferral,

  // pages worth a tight repack, and pages for a background repack
  output logic                                           reclaim_valid,
  output logic [PAGE_W-1:0]                              reclaim_page,
  output logic                                           bg_repack_valid,
  output logic [PAGE_W-1:0]                              bg_repack_page,

  // entries written by repack swaps, for the cursor check
  output logic                                           swapped_valid,
  output entry_t                                         swapped_entry,
  output cursors_t                                       swapped_cursors
);

  // geometry
  localparam int unsigned SETS        = CFG.meta_sets;
  localparam int unsigned WAYS        = CFG.meta_ways;
  localparam int unsigned SET_W       = $clog2(SETS);
  localparam int unsigned WAY_W       = $clog2(WAYS);
  localparam int unsigned BANK_BITS   = $clog2(CFG.meta_banks);
  localparam int unsigned TAG_W       = PAGE_W - SET_W - BANK_BITS;
  localparam int unsigned LS          = CFG.layout_stages;
  localparam int unsigned MSHRS       = CFG.mshrs;
  localparam int unsigned MSHR_IDX_W  = $clog2(MSHRS);
  localparam int unsigned WBS         = CFG.writeback_buffer;
  localparam int unsigned WB_IDX_W    = $clog2(WBS);
  localparam int unsigned UPD         = CFG.update_buffer;
  localparam int unsigned UPD_W       = $clog2(UPD + 1);
  localparam int unsigned POSITIONS   = 3 + LS;

  typedef enum logic [1:0] {
    K_RD   = 2'd0,
    K_WR   = 2'd1,
    K_PF   = 2'd2,
    K_FILL = 2'd3
  } kind_e;

  typedef struct packed {
    logic              valid;
    kind_e             kind;
    logic [PAGE_W-1:0] page;
    logic              hit;
    logic [WAY_W-1:0]  way;
    logic              ecc_act;
    logic              live;
    logic              err;
    logic              copy;
    logic [MSHR_IDX_W-1:0] mshr;
  } slot_t;

  // field extractors read part of their argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(input logic [PAGE_W-1:0] p);
    return p[BANK_BITS +: SET_W];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(input logic [PAGE_W-1:0] p);
    return p[PAGE_W-1 -: TAG_W];
  endfunction

  function automatic logic is_host(input slot_t s);
    return s.valid && (s.kind == K_RD || s.kind == K_WR);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // pipeline slots
  slot_t s1_q;
  slot_t s2_q;
  slot_t s3_q;
  slot_t sh_q [LS];
  slot_t pos [POSITIONS + 1];

  always_comb begin
    pos[0] = '0;
    pos[1] = s1_q;
    pos[2] = s2_q;
    pos[3] = s3_q;
    for (int unsigned j = 0; j < LS; j++) begin
      pos[4 + j] = sh_q[j];
    end
  end

  // layout
  lout_t    lay_out;
  logic     lay_next_we;
  entry_t   lay_next_entry;
  cursors_t lay_next_cursors;
  slot_t    last;
  logic     out_host;
  logic     out_we;

  assign last = sh_q[LS-1];

  // stage results, some of them read by earlier stages
  op_t              op1_q;
  logic [2:0]       fwd1_q;
  logic [MSHRS-1:0] mshr_match1_q;
  logic             ahead_same1_q;

  logic [WAYS-1:0]       hit_vec1;
  logic                  hit1;
  logic [WAY_W-1:0]      hit_way1;
  logic                  host1;
  logic                  need_read1;
  logic                  read_lost1;
  logic                  fwd_out1;
  logic                  alloc1;
  logic                  alloc2_q;
  ans_e                  status1;
  logic [MSHR_IDX_W-1:0] mshr1;
  logic [WB_IDX_W-1:0]   wb_idx1;
  logic                  wb_any1;
  logic [WAY_W-1:0]      victim1;
  logic [TAG_W-1:0]      victim_tag1;
  logic                  victim_dirty1;
  logic                  abort1;
  logic [WAYS-1:0]       tag_kill1;
  logic                  tag_corrected1;
  logic                  tag_uncorrected1;
  logic                  tag_fatal1;
  logic [SET_W-1:0]      set1;
  logic                  do_install2;
  logic                  dirty3;
  logic                  drop3;
  logic                  leaving1;
  logic                  upd_look_hit;

  // c0: slot owner, prefetches, and the compares with the ops ahead
  logic [UPD_W-1:0]  upd_count;
  logic              c0_valid;
  logic              c0_fill;
  logic              c0_op;
  kind_e             c0_kind;
  logic [PAGE_W-1:0] c0_page;
  logic              terr1;
  logic [2:0]        later_host;
  logic [2:0][PAGE_W-1:0] later_page;
  logic [2:0]        fwd_c0;
  logic [MSHRS-1:0]  mshr_match_c0;
  logic              ahead_same_c0;
  logic [PAGE_W-1:0] page1_copy_q;

  always_comb begin
    for (int unsigned d = 0; d < 3; d++) begin
      later_host[d] = is_host(pos[POSITIONS - 1 - d]);
      later_page[d] = pos[POSITIONS - 1 - d].page;
    end
  end

  // prefetches are trained by host hits in c1 and the ops in c2
  op_t  op2_q;
  logic pf_hit1;
  logic pf_touch2;

  assign pf_hit1   = host1 && hit1
                     && (op1_q.kind == OP_READ || op1_q.kind == OP_RMW_READ || op1_q.kind == OP_WRITE);
  assign pf_touch2 = is_host(s2_q)
                     && (op2_q.kind == OP_READ || op2_q.kind == OP_RMW_READ || op2_q.kind == OP_WRITE);

  imc_meta_owner #(
    .CFG   (CFG),
    .RECENT(RECENT)
  ) u_owner (
    .clk          (clk),
    .rst_n        (rst_n),
    .host_pages   (regs.host_pages),
    .fill_go      (fill_go),
    .fill_page    (fill_page),
    .op_offer     (op_offer),
    .op_valid     (op_valid),
    .op_page      (op.page),
    .op_match     (op_match),
    .op_ready     (op_ready),
    .hit_valid    (pf_hit1),
    .hit_line     (op1_q.line),
    .hit_page     (s2_q.page),
    .touch_valid  (pf_touch2),
    .touch_line   (op2_q.line),
    .touch_page   (s2_q.page),
    .recent_valid (recent_valid),
    .recent_page  (recent_page),
    .recent_high  (recent_high),
    .pred_valid   (pred_valid),
    .pred_page    (pred_page),
    .pred_high    (pred_high),
    .pf_out_valid (pf_out_valid),
    .pf_out_page  (pf_out_page),
    .pf_in_valid  (pf_in_valid),
    .pf_in_page   (pf_in_page),
    .repair       (terr1),
    .fill_waiting (fill_waiting),
    .upd_count    (upd_count),
    .fill_abort   (fill_abort),
    .fill_ok      (fill_ok),
    .mshr_busy    (mshr_busy),
    .mshr_page    (mshr_page),
    .later_host   (later_host),
    .later_page   (later_page),
    .s1_valid     (s1_q.valid),
    .s1_fill      (s1_q.kind == K_FILL),
    .s1_page      (s1_q.page),
    .c0_valid     (c0_valid),
    .c0_fill      (c0_fill),
    .c0_op        (c0_op),
    .c0_page      (c0_page),
    .fwd_c0       (fwd_c0),
    .mshr_match_c0(mshr_match_c0),
    .ahead_same_c0(ahead_same_c0),
    .page1_copy_q (page1_copy_q)
  );

  assign c0_kind = c0_fill ? K_FILL : c0_op ? (op_wr ? K_WR : K_RD) : K_PF;

  // c1: compare, miss handling, victim choice, way state
  assign set1     = set_of(s1_q.page);
  assign host1    = is_host(s1_q);
  assign fwd_out1 = fwd1_q[0] && out_we;

  // host ops ahead that hit, whose ways the victim choice passes over
  logic [POSITIONS-2:0]             ahead_hit;
  logic [POSITIONS-2:0][SET_W-1:0]  ahead_set;
  logic [POSITIONS-2:0][WAY_W-1:0]  ahead_way;

  always_comb begin
    for (int unsigned k = 2; k <= POSITIONS; k++) begin
      ahead_hit[k-2] = is_host(pos[k]) && pos[k].hit;
      ahead_set[k-2] = set_of(pos[k].page);
      ahead_way[k-2] = pos[k].way;
    end
  end

  imc_meta_compare #(
    .CFG  (CFG),
    .BANK (BANK),
    .TAG_W(TAG_W),
    .AHEAD(POSITIONS - 1)
  ) u_compare (
    .clk            (clk),
    .rst_n          (rst_n),
    .c0_valid       (c0_valid),
    .c0_set         (set_of(c0_page)),
    .s1_valid       (s1_q.valid),
    .s1_host        (host1),
    .s1_fill        (s1_q.kind == K_FILL),
    .s1_prefetch    (s1_q.kind == K_PF),
    .s1_page        (s1_q.page),
    .s1_set         (set1),
    .s1_tag         (tag_of(s1_q.page)),
    .copy_set       (set_of(page1_copy_q)),
    .leaving        (leaving1),
    .upd_hit        (upd_look_hit),
    .fwd_out        (fwd_out1),
    .read_lost      (read_lost1),
    .wb_held        (wb_held),
    .wb_held_page   (wb_held_page),
    .mshr_match     (mshr_match1_q),
    .mshr_closed    (mshr_closed),
    .ahead_alloc    (ahead_same1_q && alloc2_q),
    .ahead_mshr     (s2_q.mshr),
    .cand_valid     (cand_valid),
    .cand           (cand),
    .mshr_spare     (mshr_spare),
    .may_alloc      (may_alloc),
    .pf_open        (alloc_open),
    .lock_valid     (lock_valid),
    .lock_page      (lock_page),
    .ahead_hit      (ahead_hit),
    .ahead_set      (ahead_set),
    .ahead_way      (ahead_way),
    .hit_vec        (hit_vec1),
    .hit_way        (hit_way1),
    .hit            (hit1),
    .terr           (terr1),
    .need_read      (need_read1),
    .wb_hit         (wb_hit),
    .wb_any         (wb_any1),
    .wb_idx         (wb_idx1),
    .alloc          (alloc1),
    .status         (status1),
    .mshr           (mshr1),
    .victim         (victim1),
    .victim_tag     (victim_tag1),
    .victim_dirty   (victim_dirty1),
    .abort          (abort1),
    .tag_kill       (tag_kill1),
    .tag_corrected  (tag_corrected1),
    .tag_uncorrected(tag_uncorrected1),
    .tag_fatal      (tag_fatal1),
    .tag_fatal_way  (ev_fatal_way),
    .install        (do_install2),
    .install_set    (set_of(s2_q.page)),
    .install_way    (s2_q.way),
    .install_tag    (tag_of(s2_q.page)),
    .inject         (inject),
    .inject_grant   (inject_tag_grant),
    .check_set      (set_of(s3_q.page)),
    .check_way      (s3_q.way),
    .check_dirty    (dirty3),
    .drop           (drop3),
    .change         (out_we),
    .change_set     (set_of(last.page)),
    .change_way     (last.way)
  );

  assign look_valid        = host1;
  assign look_op           = op1_q;
  assign look_status       = status1;
  assign mshr_alloc        = alloc1;
  assign mshr_alloc_page   = s1_q.page;
  assign mshr_alloc_wb     = wb_any1;
  assign mshr_alloc_wb_idx = wb_idx1;

  // c2 to c4: data read, check, install, the entry for the layout and its
  // error action, the victim for the writeback buffer
  ans_e              status2_q;
  logic              need_read2_q;
  logic [1:0]        fwd2_q;
  logic              fill2;
  logic              fwd_next2;

  op_t               op3_q;
  logic              fwd3_q;
  logic              fwd_taken3_q;
  ans_e              status3;
  entry_t            entry3;
  cursors_t          cursors3;
  logic              keep3;
  logic              entry_corrected3;
  logic              entry_uncorrected3;
  logic              entry_poison3;
  logic              vic_double3;
  logic [PAGE_W-1:0] vic_page3;
  logic [1:0]        acted;
  logic [1:0][PAGE_W-1:0] acted_page;

  assign fill2       = s2_q.valid && (s2_q.kind == K_FILL);
  assign tag_install = do_install2;

  // the op two ahead leaves its entry on the layout's next-entry output a
  // cycle before the output register holds it
  assign fwd_next2 = fwd2_q[1] && is_host(s2_q) && is_host(sh_q[LS-2]) && lay_next_we;

  // the ops that acted on an error of their page in the two cycles before
  always_comb begin
    for (int unsigned j = 0; j < 2; j++) begin
      acted[j]      = sh_q[j].valid && sh_q[j].ecc_act;
      acted_page[j] = sh_q[j].page;
    end
  end

  imc_meta_entry #(
    .CFG      (CFG),
    .entry_t  (entry_t),
    .cursors_t(cursors_t)
  ) u_entry (
    .clk              (clk),
    .rst_n            (rst_n),
    .read_next        (c0_valid && (c0_kind == K_RD || c0_kind == K_WR)),
    .read_next_set    (set_of(c0_page)),
    .look_page        (s1_q.page),
    .look_hit         (upd_look_hit),
    .leaving          (leaving1),
    .kill             (terr1),
    .kill_set         (set1),
    .kill_ways        (tag_kill1),
    .read_hit         (hit_vec1),
    .read_way         (hit_way1),
    .read_lost        (read_lost1),
    .fill1            (s1_q.kind == K_FILL),
    .fwd_out1         (fwd_out1),
    .fill_entry       (fill_entry),
    .fill_cursors     (fill_cursors),
    .fill_next        (s1_q.valid && s1_q.kind == K_FILL),
    .install1         (s1_q.valid && s1_q.kind == K_FILL && !s1_q.err && !abort1),
    .victim_dirty1    (victim_dirty1),
    .victim_page1     ({victim_tag1, set1, BANK_BITS'(BANK)}),
    .victim_set       (set1),
    .victim_way       (victim1),
    .host2            (is_host(s2_q)),
    .fill2            (fill2),
    .err2             (s2_q.err),
    .read2            (need_read2_q),
    .status2          (status2_q),
    .set2             (set_of(s2_q.page)),
    .way2             (s2_q.way),
    .fwd_out2         (fwd2_q[0] && out_we),
    .fwd_next2        (fwd_next2),
    .next_entry       (lay_next_entry),
    .next_cursors     (lay_next_cursors),
    .do_install2      (do_install2),
    .fill_abort       (fill_abort),
    .valid3           (s3_q.valid),
    .fwd3             (fwd3_q),
    .page3            (s3_q.page),
    .set3             (set_of(s3_q.page)),
    .way3             (s3_q.way),
    .dirty3           (dirty3),
    .acted            (acted),
    .acted_page       (acted_page),
    .fill3            (s3_q.valid && s3_q.kind == K_FILL),
    .poison_busy      (poison_busy),
    .status3          (status3),
    .entry3           (entry3),
    .cursors3         (cursors3),
    .keep3            (keep3),
    .drop3            (drop3),
    .entry_corrected  (entry_corrected3),
    .entry_uncorrected(entry_uncorrected3),
    .entry_poison     (entry_poison3),
    .victim_double3   (vic_double3),
    .victim_page3     (vic_page3),
    .wb_push_valid    (wb_push_valid),
    .wb_push_page     (wb_push_page),
    .wb_push_entry    (wb_push_entry),
    .fill_release     (fill_release),
    .update           (out_we),
    .update_set       (set_of(last.page)),
    .update_way       (last.way),
    .update_page      (last.page),
    .update_entry     (lay_out.entry),
    .update_cursors   (lay_out.cursors),
    .count            (upd_count),
    .inject           (inject),
    .inject_grant     (inject_data_grant),
    .array_write      (data_write)
  );

  assign fill_abort_mshr = s2_q.mshr;

  // layout stage
  imc_meta_layout #(
    .CFG      (CFG),
    .op_t     (op_t),
    .ans_t    (ans_t),
    .entry_t  (entry_t),
    .cursors_t(cursors_t),
    .lin_t    (lin_t),
    .lout_t   (lout_t)
  ) u_layout_stage (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs            (regs),
    .host3           (is_host(s3_q)),
    .op3             (op3_q),
    .status3         (status3),
    .entry3          (entry3),
    .cursors3        (cursors3),
    .kind3           (s3_q.kind),
    .hit3            (s3_q.hit),
    .way3            (s3_q.way),
    .set3            (set_of(s3_q.page)),
    .mshr3           (s3_q.mshr),
    .next_line       (op2_q.line),
    .last_host       (is_host(last)),
    .last_write      (last.kind == K_WR),
    .last_kind       (last.kind),
    .last_hit        (last.hit),
    .last_way        (last.way),
    .last_set        (set_of(last.page)),
    .last_page       (last.page),
    .lay_out         (lay_out),
    .lay_next_we     (lay_next_we),
    .lay_next_entry  (lay_next_entry),
    .lay_next_cursors(lay_next_cursors),
    .out_host        (out_host),
    .out_we          (out_we),
    .ans_valid       (ans_valid),
    .ans_wr          (ans_wr),
    .ans_repack      (ans_repack),
    .ans             (ans),
    .hrd_valid       (hrd_valid),
    .hrd             (hrd),
    .local_rd_valid  (local_rd_valid),
    .local_rd        (local_rd),
    .rb_claim        (rb_claim),
    .rb_claim_key    (rb_claim_key),
    .repack_req_valid(repack_req_valid),
    .repack_req_page (repack_req_page),
    .page_freed_valid(page_freed_valid),
    .page_freed      (page_freed),
    .alloc_pop       (alloc_pop),
    .alloc_valid     (alloc_valid),
    .alloc_ptr       (alloc_ptr),
    .alloc_crit      (alloc_crit),
    .rb_valid        (rb_valid),
    .rb_key          (rb_key),
    .rb_free_valid   (rb_free_valid),
    .rb_free_slot    (rb_free_slot),
    .lock_valid      (lock_valid),
    .lock_page       (lock_page),
    .swap_entry      (swap_entry),
    .swap_cursors    (swap_cursors),
    .reclaim_valid   (reclaim_valid),
    .reclaim_page    (reclaim_page),
    .bg_repack_valid (bg_repack_valid),
    .bg_repack_page  (bg_repack_page),
    .swapped_valid   (swapped_valid),
    .swapped_entry   (swapped_entry),
    .swapped_cursors (swapped_cursors)
  );

  assign fill_done      = last.valid && last.kind == K_FILL && last.live;
  assign fill_done_mshr = last.mshr;
  assign fill_done_err  = last.err;

  // pipeline registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q          <= '0;
      s2_q          <= '0;
      s3_q          <= '0;
      for (int unsigned j = 0; j < LS; j++) begin
        sh_q[j] <= '0;
      end
      fwd1_q        <= '0;
      fwd2_q        <= '0;
      fwd3_q        <= 1'b0;
      fwd_taken3_q  <= 1'b0;
      mshr_match1_q <= '0;
      ahead_same1_q <= 1'b0;
      alloc2_q      <= 1'b0;
      status2_q     <= ANS_RETRY;
      need_read2_q  <= 1'b0;
    end else begin
      // c0 -> c1
      s1_q          <= '0;
      s1_q.valid    <= c0_valid;
      s1_q.kind     <= c0_kind;
      s1_q.page     <= c0_page;
      s1_q.mshr     <= fill_mshr;
      s1_q.err      <= fill_go && fill_err;
      s1_q.copy     <= fill_go && fill_copy;
      fwd1_q        <= fwd_c0;
      mshr_match1_q <= mshr_match_c0;
      ahead_same1_q <= ahead_same_c0;

      // c1 -> c2
      s2_q          <= s1_q;
      s2_q.hit      <= hit1;
      s2_q.way      <= (s1_q.kind == K_FILL) ? victim1 : hit_way1;
      if (s1_q.kind != K_FILL) begin
        s2_q.mshr <= mshr1;
      end
      s2_q.live     <= (s1_q.kind == K_FILL);
      status2_q     <= status1;
      alloc2_q      <= alloc1;
      need_read2_q  <= need_read1 && !terr1 && !read_lost1;
      fwd2_q        <= fwd1_q[2:1];

      // c2 -> c3
      s3_q          <= s2_q;
      s3_q.live     <= fill2 && (do_install2 || s2_q.err);
      fwd3_q        <= fwd2_q[1];
      fwd_taken3_q  <= fwd_next2;

      // shadow of the layout
      sh_q[0]         <= s3_q;
      sh_q[0].ecc_act <= keep3;
      for (int unsigned j = 1; j < LS; j++) begin
        sh_q[j] <= sh_q[j-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    op1_q <= op;
    op2_q <= op1_q;
    op3_q <= op2_q;
  end

  // events
  always_comb begin
    ev_hit                = host1 && !op_repack(op1_q.kind) && hit1;
    // a page in the writeback buffer is a hit, counted when the op's replay finds the copy
    ev_miss               = host1 && !op_repack(op1_q.kind) && (status1 == ANS_MISS) && !wb_any1;
    ev_fill               = fill_done && !last.err && !last.copy;
    ev_fill_err           = fill_done && last.err;
    // entry check in c3 and tag check in c1, counted apart
    ev_ecc_corrected[0]   = entry_corrected3;
    ev_ecc_corrected[1]   = tag_corrected1;
    ev_ecc_uncorrected[0] = entry_uncorrected3;
    ev_ecc_uncorrected[1] = tag_uncorrected1;
    ev_fatal              = tag_fatal1;
    ev_fatal_set          = set1;
    ev_poison             = entry_poison3;
    // the cache registers these before it selects the poisoned page
    ev_poison_victim      = vic_double3;
    ev_victim_page        = vic_page3;
    ev_op_page            = s3_q.page;
    // a cycle after the op's output, so not gated by its valid
    ev_mapped             = lay_out.mapped;
    ev_unmapped           = lay_out.unmapped;
    ev_inflation          = out_host && lay_out.inflated;
    ev_deferral           = out_host && lay_out.deferred;
  end

  // checks
  property op_only_when_ready;
    @(posedge clk) disable iff (!rst_n) op_valid |-> op_ready;
  endproperty
  property op_in_bank;
    @(posedge clk) disable iff (!rst_n) op_valid |-> op.page[BANK_BITS-1:0] == BANK_BITS'(BANK);
  endproperty
  property prefetch_other_bank;
    @(posedge clk) disable iff (!rst_n) pf_in_valid |-> pf_in_page[BANK_BITS-1:0] == BANK_BITS'(BANK);
  endproperty
  property early_forward;
    @(posedge clk) disable iff (!rst_n)
      (is_host(s3_q) && fwd3_q && out_we) == fwd_taken3_q
      && (fwd_taken3_q -> entry3 == lay_out.entry && cursors3 == lay_out.cursors);
  endproperty
  a_early_forward:        assert property (early_forward);
  a_op_only_when_ready:   assert property (op_only_when_ready);
  a_op_in_bank:           assert property (op_in_bank);
  a_prefetch_other_bank:  assert property (prefetch_other_bank);

  // stage count the forwarding relies on
  if (LS < 2) begin : g_bad_stages
    $error("the layout must have at least two stages");
  end

endmodule

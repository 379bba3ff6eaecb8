module imc_top
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // host
  input  logic [AXI_ID_W-1:0]    s_axi_awid,
  input  logic [HOST_ADDR_W-1:0] s_axi_awaddr,
  input  logic [7:0]             s_axi_awlen,
  input  logic [2:0]             s_axi_awsize,
  input  logic [1:0]             s_axi_awburst,
  input  logic                   s_axi_awvalid,
  output logic                   s_axi_awready,
  input  logic [DATA_W-1:0]      s_axi_wdata,
  input  logic [STRB_W-1:0]      s_axi_wstrb,
  input  logic                   s_axi_wlast,
  input  logic                   s_axi_wvalid,
  output logic                   s_axi_wready,
  output logic [AXI_ID_W-1:0]    s_axi_bid,
  output logic [1:0]             s_axi_bresp,
  output logic                   s_axi_bvalid,
  input  logic                   s_axi_bready,
  input  logic [AXI_ID_W-1:0]    s_axi_arid,
  input  logic [HOST_ADDR_W-1:0] s_axi_araddr,
  input  logic [7:0]             s_axi_arlen,
  input  logic [2:0]             s_axi_arsize,
  input  logic [1:0]             s_axi_arburst,
  input  logic                   s_axi_arvalid,
  output logic                   s_axi_arready,
  output logic [AXI_ID_W-1:0]    s_axi_rid,
  output logic [DATA_W-1:0]      s_axi_rdata,
  output logic [1:0]             s_axi_rresp,
  output logic                   s_axi_ruser,
  output logic                   s_axi_rlast,
  output logic                   s_axi_rvalid,
  input  logic                   s_axi_rready,

  // dram controller
  output logic [AXI_ID_W-1:0]    m_axi_awid,
  output logic [MEM_ADDR_W-1:0]  m_axi_awaddr,
  output logic [7:0]             m_axi_awlen,
  output logic [2:0]             m_axi_awsize,
  output logic [1:0]             m_axi_awburst,
  output logic                   m_axi_awvalid,
  input  logic                   m_axi_awready,
  output logic [DATA_W-1:0]      m_axi_wdata,
  output logic [STRB_W-1:0]      m_axi_wstrb,
  output logic                   m_axi_wlast,
  output logic                   m_axi_wvalid,
  input  logic                   m_axi_wready,
  input  logic [AXI_ID_W-1:0]    m_axi_bid,
  input  logic [1:0]             m_axi_bresp,
  input  logic                   m_axi_bvalid,
  output logic                   m_axi_bready,
  output logic [AXI_ID_W-1:0]    m_axi_arid,
  output logic [MEM_ADDR_W-1:0]  m_axi_araddr,
  output logic [7:0]             m_axi_arlen,
  output logic [2:0]             m_axi_arsize,
  output logic [1:0]             m_axi_arburst,
  output logic                   m_axi_arvalid,
  input  logic                   m_axi_arready,
  input  logic [AXI_ID_W-1:0]    m_axi_rid,
  input  logic [DATA_W-1:0]      m_axi_rdata,
  input  logic [1:0]             m_axi_rresp,
  input  logic                   m_axi_rlast,
  input  logic                   m_axi_ruser,
  input  logic                   m_axi_rvalid,
  output logic                   m_axi_rready,

  // registers
  input  logic                   apb_psel,
  input  logic                   apb_penable,
  input  logic                   apb_pwrite,
  input  logic [11:0]            apb_paddr,
  input  logic [31:0]            apb_pwdata,
  input  logic [3:0]             apb_pstrb,
  input  logic [2:0]             apb_pprot,
  output logic [31:0]            apb_prdata,
  output logic                   apb_pready,
  output logic                   apb_pslverr,
  output logic                   irq
);

  localparam int unsigned ENGINES = CFG.repack_engines;
  localparam int unsigned RB_ENTRIES = CFG.realloc_entries;
  localparam int unsigned WR_TRK_BITS = $clog2(CFG.write_trackers);
  localparam int unsigned HIT_COUNT_W = $clog2(CFG.meta_banks + 1);
  localparam int unsigned FATAL_WAY_W = $clog2(CFG.meta_banks) + $clog2(CFG.meta_sets) + $clog2(CFG.meta_ways);
  localparam int unsigned RD_INFLIGHT = rd_ops_in_flight(CFG);

  logic rst_sync_n;

  // registers and status
  imc_regs_t regs;
  ecc_inject_t ecc_inject;
  logic ecc_inject_done;
  imc_events_t events;
  logic cap_cmd_go;
  cmd_kind_e cap_cmd_kind;
  logic [PAGE_W-1:0] cap_cmd_start;
  logic [PAGE_W:0] cap_cmd_count;
  logic cap_cmd_busy;
  logic init_busy;
  logic init_done;
  logic init_failed;
  logic host_open;

  // host port and metadata cache
  logic rd_op_valid;
  meta_op_t rd_op;
  logic rd_op_ready;
  logic wr_op_valid;
  meta_op_t wr_op;
  logic wr_op_ready;
  logic rd_ans_valid;
  meta_ans_t rd_ans;
  logic wr_ans_valid;
  meta_ans_t wr_ans;
  meta_wake_t wake;
  logic [CFG.mshrs-1:0] mshr_busy;
  logic [CFG.mshrs-1:0][PAGE_W-1:0] mshr_page;
  logic hostrd_credit;

  // codec
  logic comp_in_valid;
  comp_in_t comp_in;
  logic comp_out_valid;
  comp_out_t comp_out;
  logic dec_mem_valid;
  hrd_tag_t host_rd_tag;
  dec_in_t dec_mem_in;
  logic dec_local_valid;
  dec_in_t dec_local_in;
  logic dec_local_ready;
  logic dec_out_valid;
  dec_out_t dec_out;

  // partial writes
  logic wbuf_rd_valid;
  logic [WR_TRK_W-1:0] wbuf_rd_trk;
  logic [DATA_W-1:0] wbuf_rd_data;
  logic [STRB_W-1:0] wbuf_rd_strb;
  logic rmw_done_valid;
  rmw_done_t rmw_done;

  // reallocation buffer
  logic [RB_ENTRIES-1:0] rb_valid;
  rb_key_t [RB_ENTRIES-1:0] rb_key;
  logic rb_free_valid;
  logic [RB_W-1:0] rb_free_slot;
  logic [ENGINES-1:0] lock_valid;
  logic [ENGINES-1:0][PAGE_W-1:0] lock_page;
  logic rb_claim;
  rb_key_t rb_claim_key;
  logic rb_wr_valid;
  rb_write_t rb_wr;
  logic local_rd_valid;
  local_rd_t local_rd;
  logic local_credit;
  logic repack_req_valid;
  logic [PAGE_W-1:0] repack_req_page;
  logic repack_valid;
  logic [PAGE_W-1:0] repack_page;
  logic rb_room;
  logic rb_unlock;

  // repack engines
  logic repack_pop;
  logic [ENGINES-1:0] lock_take_valid;
  logic [ENGINES-1:0][PAGE_W-1:0] lock_take_page;
  logic [ENGINES-1:0] lock_release;
  logic swap_drop_valid;
  logic [PAGE_W-1:0] swap_drop_page;
  logic rp_op_valid;
  meta_op_t rp_op;
  logic rp_op_ready;
  imc_entry_t [ENGINES-1:0] swap_entry;
  imc_cursors_t [ENGINES-1:0] swap_cursors;
  logic rp_ans_valid;
  meta_ans_t rp_ans;
  page_freed_t rp_freed;
  logic meta_alloc_pop;
  logic rp_alloc_pop;
  logic rp_free_valid;
  logic [PTR_W-1:0] rp_free_ptr;
  logic rp_free_ready;
  logic [ENGINES-1:0] ev_repack_done;
  logic [ENGINES-1:0] ev_repack_abort;
  logic [ENGINES-1:0] ev_repack_rd_err;
  logic [ENGINES-1:0] ev_repack_wr_err;
  logic [ENGINES-1:0] ev_repack_unreadable;
  logic [ENGINES-1:0][PAGE_W-1:0] ev_repack_page;
  logic [PAGE_W-1:0] repack_err_page;
  logic tight_valid;
  logic [PAGE_W-1:0] tight_page;
  logic tight_ready;
  logic tight_done;
  logic tight_fail;
  logic hrd_valid;
  mem_rd_req_t hrd;
  hrd_tag_t hrd_tag;

  // allocator
  logic alloc_start;
  logic alloc_ready;
  logic alloc_valid;
  logic alloc_valid_next;
  logic [PTR_W-1:0] alloc_ptr;
  logic [PTR_W-1:0] alloc_ptr_next;
  logic alloc_pop;
  logic free_valid;
  logic [PTR_W-1:0] free_ptr;
  logic free_ready;
  logic [PTR_W:0] free_count;
  logic low_wm_hit;
  logic crit_wm_hit;
  logic crit_wm_next;

  // capacity and commands
  logic cmd_valid;
  page_cmd_t cmd;
  logic cmd_ready;
  logic cmd_done;
  logic cmd_err;
  logic cmd_poisoned;
  logic page_freed_valid;
  page_freed_t page_freed;

  // memory port clients
  logic [RD_CLIENTS-1:0] mem_rd_valid;
  mem_rd_req_t mem_rd [RD_CLIENTS];
  logic [RD_CLIENTS-1:0] mem_rd_ready;
  logic [WR_CLIENTS-1:0] mem_wr_valid;
  mem_wr_req_t mem_wr [WR_CLIENTS];
  logic [WR_CLIENTS-1:0] mem_wr_ready;
  logic [RD_CLIENTS-1:0] mem_rd_resp_valid;
  mem_rd_resp_t mem_rd_resp;
  logic [WR_CLIENTS-1:0] mem_wr_resp_valid;
  mem_wr_resp_t mem_wr_resp;
  logic [WR_CLIENTS-1:0] mem_wr_merged_valid;
  logic [MEM_TAG_W-1:0] mem_wr_merged_tag;

  // unit events
  logic ev_line_read;
  logic ev_line_write;
  logic ev_partial_write;
  logic ev_forward;
  logic ev_host_wr_err;
  logic [BLOCK_W-1:0] ev_host_wr_err_block;
  logic [HIT_COUNT_W-1:0] ev_hit;
  logic [HIT_COUNT_W-1:0] ev_miss;
  logic ev_fill;
  // writebacks are counted from their OKAY responses instead
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDSIGNAL */
  logic ev_ecc_corrected;
  logic ev_ecc_uncorrected;
  logic ev_wb_err;
  logic ev_fill_err;
  logic ev_fatal;
  logic [FATAL_WAY_W-1:0] ev_fatal_way;
  logic ev_poison_page;
  logic [PAGE_W-1:0] ev_page;
  logic ev_page_mapped;
  logic ev_page_unmapped;
  logic ev_inflation;
  logic ev_deferral;
  logic reclaim_valid;
  logic [PAGE_W-1:0] reclaim_page;
  logic bg_repack_valid;
  logic [PAGE_W-1:0] bg_repack_page;
  logic tight_short;
  logic tight_gain;
  logic tight_skip;
  logic tight_poisoned;
  logic tight_low;
  logic ev_reclaim;

  logic [RD_CLIENTS-1:0] ev_rd_beat;
  logic [WR_CLIENTS-1:0] ev_wr_beat;
  logic ev_mem_rd_err;
  logic ev_mem_wr_err;
  logic [BLOCK_W-1:0] ev_mem_rd_err_block;
  logic [BLOCK_W-1:0] ev_mem_wr_err_block;
  logic ev_alloc;
  logic ev_free;
  logic ev_spill_err;
  logic ev_refill_err;
  logic ev_alloc_lost;
  logic [PTR_W:0] ev_alloc_lost_count;
  logic ev_cmd_done;
  logic ev_cmd_err;
  logic ev_cmd_skip;
  logic ev_cmd_poisoned;
  logic [PAGE_W-1:0] ev_cmd_poisoned_page;
  logic ev_init_err;
  logic ev_cmd_lost;
  logic [3:0] ev_cmd_lost_count;

  imc_reset_sync u_reset_sync (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n_out(rst_sync_n)
  );

  imc_csr #(
    .CFG(CFG)
  ) u_csr (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pstrb      (apb_pstrb),
    .apb_pprot      (apb_pprot),
    .apb_prdata     (apb_prdata),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .irq            (irq),
    .regs           (regs),
    .ecc_inject     (ecc_inject),
    .ecc_inject_done(ecc_inject_done),
    .cmd_go         (cap_cmd_go),
    .cmd_kind       (cap_cmd_kind),
    .cmd_start      (cap_cmd_start),
    .cmd_count      (cap_cmd_count),
    .cmd_busy       (cap_cmd_busy),
    .init_busy      (init_busy),
    .init_done      (init_done),
    .init_failed    (init_failed),
    .host_open      (host_open),
    .free_count     (free_count),
    .low_wm_hit     (low_wm_hit),
    .crit_wm_hit    (crit_wm_hit),
    .events         (events),
    .poisoned       (ev_cmd_poisoned),
    .poisoned_page  (ev_cmd_poisoned_page)
  );

  imc_host_port #(
    .CFG       (CFG),
    .regs_t    (imc_regs_t),
    .op_t      (meta_op_t),
    .ans_t     (meta_ans_t),
    .wake_t    (meta_wake_t),
    .comp_in_t (comp_in_t),
    .comp_out_t(comp_out_t),
    .dec_out_t (dec_out_t),
    .rmw_done_t(rmw_done_t),
    .mem_wr_t  (mem_wr_req_t),
    .mem_resp_t(mem_wr_resp_t),
    .rb_write_t(rb_write_t),
    .cmd_t     (page_cmd_t)
  ) u_host_port (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .regs             (regs),
    .host_open        (host_open),
    .s_axi_awid       (s_axi_awid),
    .s_axi_awaddr     (s_axi_awaddr),
    .s_axi_awlen      (s_axi_awlen),
    .s_axi_awsize     (s_axi_awsize),
    .s_axi_awburst    (s_axi_awburst),
    .s_axi_awvalid    (s_axi_awvalid),
    .s_axi_awready    (s_axi_awready),
    .s_axi_wdata      (s_axi_wdata),
    .s_axi_wstrb      (s_axi_wstrb),
    .s_axi_wlast      (s_axi_wlast),
    .s_axi_wvalid     (s_axi_wvalid),
    .s_axi_wready     (s_axi_wready),
    .s_axi_bid        (s_axi_bid),
    .s_axi_bresp      (s_axi_bresp),
    .s_axi_bvalid     (s_axi_bvalid),
    .s_axi_bready     (s_axi_bready),
    .s_axi_arid       (s_axi_arid),
    .s_axi_araddr     (s_axi_araddr),
    .s_axi_arlen      (s_axi_arlen),
    .s_axi_arsize     (s_axi_arsize),
    .s_axi_arburst    (s_axi_arburst),
    .s_axi_arvalid    (s_axi_arvalid),
    .s_axi_arready    (s_axi_arready),
    .s_axi_rid        (s_axi_rid),
    .s_axi_rdata      (s_axi_rdata),
    .s_axi_rresp      (s_axi_rresp),
    .s_axi_ruser      (s_axi_ruser),
    .s_axi_rlast      (s_axi_rlast),
    .s_axi_rvalid     (s_axi_rvalid),
    .s_axi_rready     (s_axi_rready),
    .rd_op_valid      (rd_op_valid),
    .rd_op            (rd_op),
    .rd_op_ready      (rd_op_ready),
    .wr_op_valid      (wr_op_valid),
    .wr_op            (wr_op),
    .wr_op_ready      (wr_op_ready),
    .rd_ans_valid     (rd_ans_valid),
    .rd_ans           (rd_ans),
    .wr_ans_valid     (wr_ans_valid),
    .wr_ans           (wr_ans),
    .wake             (wake),
    .mshr_busy        (mshr_busy),
    .mshr_page        (mshr_page),
    .hostrd_credit    (hostrd_credit && local_credit),
    .comp_in_valid    (comp_in_valid),
    .comp_in          (comp_in),
    .comp_out_valid   (comp_out_valid),
    .comp_out         (comp_out),
    .dec_out_valid    (dec_out_valid),
    .dec_out          (dec_out),
    .wbuf_rd_valid    (wbuf_rd_valid),
    .wbuf_rd_trk      (wbuf_rd_trk[WR_TRK_BITS-1:0]),
    .wbuf_rd_data     (wbuf_rd_data),
    .wbuf_rd_strb     (wbuf_rd_strb),
    .rmw_done_valid   (rmw_done_valid),
    .rmw_done         (rmw_done),
    .mem_wr_valid     (mem_wr_valid[WRC_HOST]),
    .mem_wr           (mem_wr[WRC_HOST]),
    .mem_wr_ready     (mem_wr_ready[WRC_HOST]),
    .mem_wr_resp_valid(mem_wr_resp_valid[WRC_HOST]),
    .mem_wr_resp      (mem_wr_resp),
    .mem_wr_merged_valid(mem_wr_merged_valid[WRC_HOST]),
    .mem_wr_merged_tag(mem_wr_merged_tag),
    .rb_wr_valid      (rb_wr_valid),
    .rb_wr            (rb_wr),
    .cmd_valid        (cmd_valid),
    .cmd              (cmd),
    .cmd_ready        (cmd_ready),
    .cmd_done         (cmd_done),
    .cmd_err          (cmd_err),
    .cmd_poisoned     (cmd_poisoned),
    .ev_line_read     (ev_line_read),
    .ev_line_write    (ev_line_write),
    .ev_partial_write (ev_partial_write),
    .ev_forward       (ev_forward),
    .ev_wr_err        (ev_host_wr_err),
    .ev_wr_err_block  (ev_host_wr_err_block)
  );

  imc_comp #(
    .CFG(CFG)
  ) u_comp (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .in_valid (comp_in_valid),
    .in       (comp_in),
    .out_valid(comp_out_valid),
    .out      (comp_out)
  );

  // host-data read responses carry the decompressor's tag in their low bits
  assign host_rd_tag       = hrd_tag_t'(mem_rd_resp.tag[$bits(hrd_tag_t)-1:0]);
  assign dec_mem_valid     = mem_rd_resp_valid[RDC_HOST] || mem_rd_resp_valid[RDC_REPACK];
  assign dec_mem_in.tag    = host_rd_tag;
  assign dec_mem_in.beat   = mem_rd_resp.data;
  assign dec_mem_in.err    = mem_rd_resp.err;
  assign dec_mem_in.poison = mem_rd_resp.poison;

  imc_decomp #(
    .CFG(CFG)
  ) u_decomp (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .mem_in_valid  (dec_mem_valid),
    .mem_in        (dec_mem_in),
    .local_in_valid(dec_local_valid),
    .local_in      (dec_local_in),
    .local_in_ready(dec_local_ready),
    .out_valid     (dec_out_valid),
    .out           (dec_out)
  );

  imc_rmw #(
    .CFG(CFG)
  ) u_rmw (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .dec_out_valid (dec_out_valid),
    .dec_out       (dec_out),
    .wbuf_rd_valid (wbuf_rd_valid),
    .wbuf_rd_trk   (wbuf_rd_trk),
    .wbuf_rd_data  (wbuf_rd_data),
    .wbuf_rd_strb  (wbuf_rd_strb),
    .rmw_done_valid(rmw_done_valid),
    .rmw_done      (rmw_done)
  );

  imc_meta_cache #(
    .CFG(CFG)
  ) u_meta_cache (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .regs              (regs),
    .ecc_inject        (ecc_inject),
    .ecc_inject_done   (ecc_inject_done),
    .rd_op_valid       (rd_op_valid),
    .rd_op             (rd_op),
    .rd_op_ready       (rd_op_ready),
    .wr_op_valid       (wr_op_valid),
    .wr_op             (wr_op),
    .wr_op_ready       (wr_op_ready),
    .rd_ans_valid      (rd_ans_valid),
    .rd_ans            (rd_ans),
    .wr_ans_valid      (wr_ans_valid),
    .wr_ans            (wr_ans),
    .wake              (wake),
    .rp_op_valid       (rp_op_valid),
    .rp_op             (rp_op),
    .rp_op_ready       (rp_op_ready),
    .swap_entry        (swap_entry),
    .swap_cursors      (swap_cursors),
    .rp_ans_valid      (rp_ans_valid),
    .rp_ans            (rp_ans),
    .rp_freed          (rp_freed),
    .mshr_busy         (mshr_busy),
    .mshr_page         (mshr_page),
    .mem_rd_valid      (mem_rd_valid[RDC_META]),
    .mem_rd            (mem_rd[RDC_META]),
    .mem_rd_ready      (mem_rd_ready[RDC_META]),
    .mem_rd_resp_valid (mem_rd_resp_valid[RDC_META]),
    .mem_rd_resp       (mem_rd_resp),
    .mem_wr_valid      (mem_wr_valid[WRC_META]),
    .mem_wr            (mem_wr[WRC_META]),
    .mem_wr_ready      (mem_wr_ready[WRC_META]),
    .mem_wr_resp_valid (mem_wr_resp_valid[WRC_META]),
    .mem_wr_resp       (mem_wr_resp),
    .hrd_valid         (hrd_valid),
    .hrd               (hrd),
    .local_rd_valid    (local_rd_valid),
    .local_rd          (local_rd),
    .rb_valid          (rb_valid),
    .rb_key            (rb_key),
    .rb_free_valid     (rb_free_valid),
    .rb_free_slot      (rb_free_slot),
    .lock_valid        (lock_valid),
    .lock_page         (lock_page),
    .rb_claim          (rb_claim),
    .rb_claim_key      (rb_claim_key),
    .repack_req_valid  (repack_req_valid),
    .repack_req_page   (repack_req_page),
    .rb_room           (rb_room),
    .rb_unlock         (rb_unlock),
    .alloc_valid       (alloc_valid),
    .alloc_crit        (crit_wm_hit),
    .alloc_valid_next  (alloc_valid_next),
    .alloc_crit_next   (crit_wm_next),
    .alloc_ptr         (alloc_ptr),
    .alloc_ptr_next    (alloc_ptr_next),
    .alloc_pop         (meta_alloc_pop),
    .page_freed_valid  (page_freed_valid),
    .page_freed        (page_freed),
    .ev_hit            (ev_hit),
    .ev_miss           (ev_miss),
    .ev_fill           (ev_fill),
    .ev_ecc_corrected  (ev_ecc_corrected),
    .ev_ecc_uncorrected(ev_ecc_uncorrected),
    .ev_wb_err         (ev_wb_err),
    .ev_fill_err       (ev_fill_err),
    .ev_fatal          (ev_fatal),
    .ev_fatal_way      (ev_fatal_way),
    .ev_poison_page    (ev_poison_page),
    .ev_page           (ev_page),
    .ev_page_mapped    (ev_page_mapped),
    .ev_page_unmapped  (ev_page_unmapped),
    .ev_inflation      (ev_inflation),
    .ev_deferral       (ev_deferral),
    .reclaim_valid     (reclaim_valid),
    .reclaim_page      (reclaim_page),
    .bg_repack_valid   (bg_repack_valid),
    .bg_repack_page    (bg_repack_page)
  );

  imc_realloc #(
    .CFG           (CFG),
    .LOCAL_INFLIGHT(RD_INFLIGHT)
  ) u_realloc (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .rb_valid        (rb_valid),
    .rb_key          (rb_key),
    .rb_free_valid   (rb_free_valid),
    .rb_free_slot    (rb_free_slot),
    .lock_valid      (lock_valid),
    .lock_page       (lock_page),
    .lock_take_valid (lock_take_valid),
    .lock_take_page  (lock_take_page),
    .lock_release    (lock_release),
    .rb_claim        (rb_claim),
    .rb_claim_slot   (wr_ans.slot),
    .rb_claim_key    (rb_claim_key),
    .rb_wr_valid     (rb_wr_valid),
    .rb_wr           (rb_wr),
    .local_rd_valid  (local_rd_valid),
    .local_rd        (local_rd),
    .local_credit    (local_credit),
    .local_out_valid (dec_local_valid),
    .local_out       (dec_local_in),
    .local_out_ready (dec_local_ready),
    .drop_valid      (page_freed_valid),
    .drop_page       (page_freed.page),
    .swap_drop_valid (swap_drop_valid),
    .swap_drop_page  (swap_drop_page),
    .repack_req_valid(repack_req_valid),
    .repack_req_page (repack_req_page),
    .repack_pop      (repack_pop),
    .repack_valid    (repack_valid),
    .repack_page     (repack_page),
    .rb_room         (rb_room),
    .rb_unlock       (rb_unlock)
  );

  imc_alloc #(
    .CFG(CFG)
  ) u_alloc (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .regs             (regs),
    .alloc_start      (alloc_start),
    .alloc_ready      (alloc_ready),
    .alloc_valid      (alloc_valid),
    .alloc_ptr        (alloc_ptr),
    .alloc_pop        (alloc_pop),
    .alloc_valid_next (alloc_valid_next),
    .alloc_ptr_next   (alloc_ptr_next),
    .free_valid       (free_valid),
    .free_ptr         (free_ptr),
    .free_ready       (free_ready),
    .free_count       (free_count),
    .low_wm_hit       (low_wm_hit),
    .crit_wm_hit      (crit_wm_hit),
    .crit_wm_next     (crit_wm_next),
    .mem_rd_valid     (mem_rd_valid[RDC_ALLOC]),
    .mem_rd           (mem_rd[RDC_ALLOC]),
    .mem_rd_ready     (mem_rd_ready[RDC_ALLOC]),
    .mem_rd_resp_valid(mem_rd_resp_valid[RDC_ALLOC]),
    .mem_rd_resp      (mem_rd_resp),
    .mem_wr_valid     (mem_wr_valid[WRC_ALLOC]),
    .mem_wr           (mem_wr[WRC_ALLOC]),
    .mem_wr_ready     (mem_wr_ready[WRC_ALLOC]),
    .mem_wr_resp_valid(mem_wr_resp_valid[WRC_ALLOC]),
    .mem_wr_resp      (mem_wr_resp),
    .ev_alloc         (ev_alloc),
    .ev_free          (ev_free),
    .ev_spill_err     (ev_spill_err),
    .ev_refill_err    (ev_refill_err),
    .ev_lost          (ev_alloc_lost),
    .ev_lost_count    (ev_alloc_lost_count)
  );

  imc_capacity #(
    .CFG(CFG)
  ) u_capacity (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .regs             (regs),
    .mem_wr_valid     (mem_wr_valid[WRC_INIT]),
    .mem_wr           (mem_wr[WRC_INIT]),
    .mem_wr_ready     (mem_wr_ready[WRC_INIT]),
    .mem_wr_resp_valid(mem_wr_resp_valid[WRC_INIT]),
    .mem_wr_resp      (mem_wr_resp),
    .alloc_start      (alloc_start),
    .alloc_ready      (alloc_ready),
    .free_valid       (free_valid),
    .free_ptr         (free_ptr),
    .free_ready       (free_ready),
    .rp_free_valid    (rp_free_valid),
    .rp_free_ptr      (rp_free_ptr),
    .rp_free_ready    (rp_free_ready),
    .tight_valid      (tight_valid),
    .tight_page       (tight_page),
    .tight_ready      (tight_ready),
    .tight_done       (tight_done),
    .tight_short      (tight_short),
    .tight_fail       (tight_fail),
    .tight_gain       (tight_gain),
    .tight_skip       (tight_skip),
    .tight_poisoned   (tight_poisoned),
    .tight_low        (tight_low),
    .pool_low         (low_wm_hit),
    .free_count       (free_count),
    .reclaim_valid    (reclaim_valid),
    .reclaim_page     (reclaim_page),
    .swap_valid       (swap_drop_valid),
    .swap_page        (swap_drop_page),
    .host_open        (host_open),
    .cmd_valid        (cmd_valid),
    .cmd              (cmd),
    .cmd_ready        (cmd_ready),
    .cmd_done         (cmd_done),
    .cmd_err          (cmd_err),
    .cmd_poisoned     (cmd_poisoned),
    .page_freed_valid (page_freed_valid),
    .page_freed       (page_freed),
    .cmd_go           (cap_cmd_go),
    .cmd_kind         (cap_cmd_kind),
    .cmd_start        (cap_cmd_start),
    .cmd_count        (cap_cmd_count),
    .init_busy        (init_busy),
    .init_done        (init_done),
    .init_failed      (init_failed),
    .cmd_busy         (cap_cmd_busy),
    .ev_cmd_done      (ev_cmd_done),
    .ev_cmd_err       (ev_cmd_err),
    .ev_cmd_skip      (ev_cmd_skip),
    .ev_poisoned      (ev_cmd_poisoned),
    .ev_poisoned_page (ev_cmd_poisoned_page),
    .ev_init_err      (ev_init_err),
    .ev_lost          (ev_cmd_lost),
    .ev_lost_count    (ev_cmd_lost_count),
    .ev_reclaim       (ev_reclaim)
  );

  // repack reads leave the bank pipelines with host reads and go to their own client
  assign hrd_tag                  = hrd_tag_t'(hrd.tag[$bits(hrd_tag_t)-1:0]);
  assign mem_rd_valid[RDC_HOST]   = hrd_valid && !hrd_tag.repack;
  assign mem_rd[RDC_HOST]         = hrd;
  assign mem_rd_valid[RDC_REPACK] = hrd_valid && hrd_tag.repack;
  assign mem_rd[RDC_REPACK]       = hrd;

  // bank pipelines and repack engines take turns at the allocator
  assign alloc_pop = meta_alloc_pop || rp_alloc_pop;

  imc_repack #(
    .CFG(CFG)
  ) u_repack (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .regs               (regs),
    .repack_valid       (repack_valid),
    .repack_page        (repack_page),
    .rb_valid           (rb_valid),
    .rb_key             (rb_key),
    .repack_pop         (repack_pop),
    .lock_take_valid    (lock_take_valid),
    .lock_take_page     (lock_take_page),
    .lock_release       (lock_release),
    .swap_drop_valid    (swap_drop_valid),
    .swap_drop_page     (swap_drop_page),
    .rp_op_valid        (rp_op_valid),
    .rp_op              (rp_op),
    .rp_op_ready        (rp_op_ready),
    .swap_entry         (swap_entry),
    .swap_cursors       (swap_cursors),
    .rp_ans_valid       (rp_ans_valid),
    .rp_ans             (rp_ans),
    .rp_freed           (rp_freed),
    .wake               (wake),
    .local_credit       (local_credit),
    .rd_queue_push      (mem_rd_valid[RDC_REPACK]),
    .rd_queue_issue     (ev_rd_beat[RDC_REPACK]),
    .tight_valid        (tight_valid),
    .tight_page         (tight_page),
    .tight_ready        (tight_ready),
    .tight_done         (tight_done),
    .tight_fail         (tight_fail),
    .tight_short        (tight_short),
    .tight_gain         (tight_gain),
    .tight_skip         (tight_skip),
    .tight_poisoned     (tight_poisoned),
    .tight_low          (tight_low),
    .bg_valid           (bg_repack_valid),
    .bg_page            (bg_repack_page),
    .dec_out_valid      (dec_out_valid),
    .dec_out            (dec_out),
    .wr_ans_valid       (wr_ans_valid),
    .wr_ans             (wr_ans),
    .host_wr_fire       (mem_wr_valid[WRC_HOST] && mem_wr_ready[WRC_HOST]),
    .alloc_valid        (alloc_valid),
    .alloc_ptr          (alloc_ptr),
    .alloc_crit         (crit_wm_hit),
    .pool_low           (low_wm_hit),
    .free_count         (free_count),
    .meta_alloc_pop     (meta_alloc_pop),
    .alloc_pop          (rp_alloc_pop),
    .free_valid         (rp_free_valid),
    .free_ptr           (rp_free_ptr),
    .free_ready         (rp_free_ready),
    .mem_wr_valid       (mem_wr_valid[WRC_REPACK]),
    .mem_wr             (mem_wr[WRC_REPACK]),
    .mem_wr_ready       (mem_wr_ready[WRC_REPACK]),
    .mem_wr_resp_valid  (mem_wr_resp_valid[WRC_REPACK]),
    .mem_wr_resp        (mem_wr_resp),
    .mem_wr_merged_valid(mem_wr_merged_valid[WRC_REPACK]),
    .mem_wr_merged_tag  (mem_wr_merged_tag),
    .ev_done            (ev_repack_done),
    .ev_abort           (ev_repack_abort),
    .ev_rd_err          (ev_repack_rd_err),
    .ev_wr_err          (ev_repack_wr_err),
    .ev_unreadable      (ev_repack_unreadable),
    .ev_page            (ev_repack_page)
  );

  imc_mem_port #(
    .CFG          (CFG),
    .HOST_INFLIGHT(RD_INFLIGHT)
  ) u_mem_port (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .regs         (regs),
    .rd_req_valid (mem_rd_valid),
    .rd_req       (mem_rd),
    .rd_req_ready (mem_rd_ready),
    .wr_req_valid (mem_wr_valid),
    .wr_req       (mem_wr),
    .wr_req_ready (mem_wr_ready),
    .rd_resp_valid(mem_rd_resp_valid),
    .rd_resp      (mem_rd_resp),
    .wr_resp_valid(mem_wr_resp_valid),
    .wr_resp      (mem_wr_resp),
    .wr_merged_valid(mem_wr_merged_valid),
    .wr_merged_tag(mem_wr_merged_tag),
    .hostrd_credit(hostrd_credit),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_ruser  (m_axi_ruser),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .ev_rd_beat   (ev_rd_beat),
    .ev_wr_beat   (ev_wr_beat),
    .ev_rd_err    (ev_mem_rd_err),
    .ev_wr_err    (ev_mem_wr_err),
    .ev_rd_err_block(ev_mem_rd_err_block),
    .ev_wr_err_block(ev_mem_wr_err_block)
  );

  // machine block of the failed memory access of each client, for the error
  // log; a unit's event may come in the cycle of the response or later
  logic [BLOCK_W-1:0] fill_err_block_q;
  logic [BLOCK_W-1:0] wb_err_block_q;
  logic [BLOCK_W-1:0] spill_err_block_q;
  logic [BLOCK_W-1:0] refill_err_block_q;
  logic [BLOCK_W-1:0] init_err_block_q;
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      fill_err_block_q   <= '0;
      wb_err_block_q     <= '0;
      spill_err_block_q  <= '0;
      refill_err_block_q <= '0;
      init_err_block_q   <= '0;
    end else begin
      if (mem_rd_resp_valid[RDC_META] && mem_rd_resp.err) begin
        fill_err_block_q <= ev_mem_rd_err_block;
      end
      if (mem_rd_resp_valid[RDC_ALLOC] && mem_rd_resp.err) begin
        refill_err_block_q <= ev_mem_rd_err_block;
      end
      if (mem_wr_resp_valid[WRC_META] && mem_wr_resp.err) begin
        wb_err_block_q <= ev_mem_wr_err_block;
      end
      if (mem_wr_resp_valid[WRC_ALLOC] && mem_wr_resp.err) begin
        spill_err_block_q <= ev_mem_wr_err_block;
      end
      if (mem_wr_resp_valid[WRC_INIT] && mem_wr_resp.err) begin
        init_err_block_q <= ev_mem_wr_err_block;
      end
    end
  end

  // page of the lowest engine that reports a read or write error
  always_comb begin
    repack_err_page = '0;
    for (int e = ENGINES - 1; e >= 0; e--) begin
      if (ev_repack_rd_err[e] || ev_repack_wr_err[e] || ev_repack_unreadable[e]) begin
        repack_err_page = ev_repack_page[e];
      end
    end
  end

  // events for statistics, interrupts and the error log
  always_comb begin
    events                   = '0;
    events.page_mapped       = ev_page_mapped;
    events.page_unmapped     = ev_page_unmapped;
    events.inflation         = ev_inflation;
    events.deferral          = ev_deferral;
    events.repack_done       = (ENGINE_W + 1)'($countones(ev_repack_done));
    events.repack_abort      = (ENGINE_W + 1)'($countones(ev_repack_abort));
    events.repack_rd_err     = |ev_repack_rd_err;
    events.repack_rd_err_page = repack_err_page;
    events.repack_wr_err     = |ev_repack_wr_err;
    events.repack_wr_err_page = repack_err_page;
    events.unreadable        = |ev_repack_unreadable;
    events.unreadable_lines  = 4'($countones(ev_repack_unreadable));
    events.rd_txn            = s_axi_arvalid && s_axi_arready;
    events.wr_txn            = s_axi_awvalid && s_axi_awready;
    events.host_rd_err       = mem_rd_resp_valid[RDC_HOST] && mem_rd_resp.err && !host_rd_tag.rmw
                               && !host_rd_tag.repack;
    events.host_rd_err_block = ev_mem_rd_err_block;
    events.rmw_rd_err        = mem_rd_resp_valid[RDC_HOST] && mem_rd_resp.err && host_rd_tag.rmw
                               && !host_rd_tag.repack;
    events.rmw_rd_err_block  = ev_mem_rd_err_block;
    events.rmw_rd_beat       = mem_rd_resp_valid[RDC_HOST] && host_rd_tag.rmw && !host_rd_tag.repack;
    events.meta_fill_err_page = PAGE_W'(((mem_rd_resp_valid[RDC_META] && mem_rd_resp.err)
                                         ? ev_mem_rd_err_block : fill_err_block_q) - regs.meta_base);
    events.meta_wb_err_page  = PAGE_W'(((mem_wr_resp_valid[WRC_META] && mem_wr_resp.err)
                                         ? ev_mem_wr_err_block : wb_err_block_q) - regs.meta_base);
    events.spill_err_block   = (mem_wr_resp_valid[WRC_ALLOC] && mem_wr_resp.err)
                               ? ev_mem_wr_err_block : spill_err_block_q;
    events.refill_err_block  = (mem_rd_resp_valid[RDC_ALLOC] && mem_rd_resp.err)
                               ? ev_mem_rd_err_block : refill_err_block_q;
    events.init_err_block    = (mem_wr_resp_valid[WRC_INIT] && mem_wr_resp.err)
                               ? ev_mem_wr_err_block : init_err_block_q;
    events.cmd_lost_page     = page_freed.page;
    events.line_read         = ev_line_read;
    events.line_write        = ev_line_write;
    events.partial_write     = ev_partial_write;
    events.forward           = ev_forward;
    events.host_wr_err       = ev_host_wr_err;
    events.host_wr_err_block = ev_host_wr_err_block;
    events.comp_line         = comp_out_valid;
    events.comp_trk          = comp_out.tag[WR_TRK_W-1:0];
    events.comp_size         = comp_out.size;
    events.comp_bits         = comp_out.bits;
    events.line_placed       = wr_ans_valid && (wr_ans.kind == OP_WRITE) && (wr_ans.status == ANS_DONE);
    events.placed_trk        = wr_ans.trk[WR_TRK_W-1:0];
    events.meta_hit          = META_COUNT_W'(ev_hit);
    events.meta_miss         = META_COUNT_W'(ev_miss);
    events.meta_fill         = ev_fill;
    // a writeback counts once it has received OKAY, not when it is issued
    events.meta_writeback    = mem_wr_resp_valid[WRC_META] && !mem_wr_resp.err;
    events.ecc_corrected     = ev_ecc_corrected;
    events.ecc_uncorrected   = ev_ecc_uncorrected;
    events.meta_wb_err       = ev_wb_err;
    events.meta_fill_err     = ev_fill_err;
    events.meta_fatal        = ev_fatal;
    events.meta_fatal_way    = ev_fatal_way;
    events.poison_page       = ev_poison_page;
    events.poison_page_num   = ev_page;
    events.rd_beat           = ev_rd_beat;
    events.wr_beat           = ev_wr_beat;
    events.mem_rd_err        = ev_mem_rd_err;
    events.mem_wr_err        = ev_mem_wr_err;
    events.chunk_alloc       = ev_alloc;
    events.chunk_free        = ev_free;
    events.spill_err         = ev_spill_err;
    events.refill_err        = ev_refill_err;
    events.alloc_lost        = ev_alloc_lost;
    // a skipped refill beat holds at most 16 pointers
    events.alloc_lost_count  = 5'(ev_alloc_lost_count);
    events.cmd_done          = ev_cmd_done;
    events.cmd_err           = ev_cmd_err;
    events.cmd_skip          = ev_cmd_skip;
    events.init_err          = ev_init_err;
    events.cmd_lost          = ev_cmd_lost;
    events.cmd_lost_count    = ev_cmd_lost_count;
    events.reclaim_done      = ev_reclaim;
  end

  // checks
  property no_host_transfer_before_open;
    @(posedge clk) disable iff (!rst_sync_n)
      !host_open |-> !s_axi_awready && !s_axi_wready && !s_axi_arready;
  endproperty
  a_no_host_transfer_before_open: assert property (no_host_transfer_before_open);

endmodule

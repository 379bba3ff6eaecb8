module imc_host_port #(
    parameter  imc_pkg::imc_cfg_t CFG        = imc_pkg::IMC_CFG,
    parameter  type               regs_t     = imc_pkg::imc_regs_t,
    parameter  type               op_t       = imc_pkg::meta_op_t,
    parameter  type               ans_t      = imc_pkg::meta_ans_t,
    parameter  type               wake_t     = imc_pkg::meta_wake_t,
    parameter  type               comp_in_t  = imc_pkg::comp_in_t,
    parameter  type               comp_out_t = imc_pkg::comp_out_t,
    parameter  type               dec_out_t  = imc_pkg::dec_out_t,
    parameter  type               rmw_done_t = imc_pkg::rmw_done_t,
    parameter  type               mem_wr_t   = imc_pkg::mem_wr_req_t,
    parameter  type               mem_resp_t = imc_pkg::mem_wr_resp_t,
    parameter  type               rb_write_t = imc_pkg::rb_write_t,
    parameter  type               cmd_t      = imc_pkg::page_cmd_t,
    localparam int unsigned       NR_W       = $clog2(CFG.read_trackers),
    localparam int unsigned       NW         = CFG.write_trackers,
    localparam int unsigned       NW_W       = $clog2(CFG.write_trackers),
    localparam int unsigned       MS         = CFG.mshrs
) (
    input logic  clk,
    input logic  rst_n,
    input regs_t regs,
    input logic  host_open,

    // host AXI4 slave
    input  logic [   imc_pkg::AXI_ID_W-1:0] s_axi_awid,
    input  logic [imc_pkg::HOST_ADDR_W-1:0] s_axi_awaddr,
    input  logic [                     7:0] s_axi_awlen,
    input  logic [                     2:0] s_axi_awsize,
    input  logic [                     1:0] s_axi_awburst,
    input  logic                            s_axi_awvalid,
    output logic                            s_axi_awready,
    input  logic [     imc_pkg::DATA_W-1:0] s_axi_wdata,
    input  logic [     imc_pkg::STRB_W-1:0] s_axi_wstrb,
    input  logic                            s_axi_wlast,
    input  logic                            s_axi_wvalid,
    output logic                            s_axi_wready,
    output logic [   imc_pkg::AXI_ID_W-1:0] s_axi_bid,
    output logic [                     1:0] s_axi_bresp,
    output logic                            s_axi_bvalid,
    input  logic                            s_axi_bready,
    input  logic [   imc_pkg::AXI_ID_W-1:0] s_axi_arid,
    input  logic [imc_pkg::HOST_ADDR_W-1:0] s_axi_araddr,
    input  logic [                     7:0] s_axi_arlen,
    input  logic [                     2:0] s_axi_arsize,
    input  logic [                     1:0] s_axi_arburst,
    input  logic                            s_axi_arvalid,
    output logic                            s_axi_arready,
    output logic [   imc_pkg::AXI_ID_W-1:0] s_axi_rid,
    output logic [     imc_pkg::DATA_W-1:0] s_axi_rdata,
    output logic [                     1:0] s_axi_rresp,
    output logic                            s_axi_ruser,
    output logic                            s_axi_rlast,
    output logic                            s_axi_rvalid,
    input  logic                            s_axi_rready,

    // metadata cache
    output logic                                rd_op_valid,
    output op_t                                 rd_op,
    input  logic                                rd_op_ready,
    output logic                                wr_op_valid,
    output op_t                                 wr_op,
    input  logic                                wr_op_ready,
    input  logic                                rd_ans_valid,
    input  ans_t                                rd_ans,
    input  logic                                wr_ans_valid,
    input  ans_t                                wr_ans,
    input  wake_t                               wake,
    input  logic  [MS-1:0]                      mshr_busy,
    input  logic  [MS-1:0][imc_pkg::PAGE_W-1:0] mshr_page,
    input  logic                                hostrd_credit,

    // compressor
    output logic      comp_in_valid,
    output comp_in_t  comp_in,
    input  logic      comp_out_valid,
    input  comp_out_t comp_out,

    // decompressor
    input logic     dec_out_valid,
    input dec_out_t dec_out,

    // partial-write merge
    input  logic                            wbuf_rd_valid,
    input  logic      [           NW_W-1:0] wbuf_rd_trk,
    output logic      [imc_pkg::DATA_W-1:0] wbuf_rd_data,
    output logic      [imc_pkg::STRB_W-1:0] wbuf_rd_strb,
    input  logic                            rmw_done_valid,
    input  rmw_done_t                       rmw_done,

    // memory port, host write client
    output logic                               mem_wr_valid,
    output mem_wr_t                            mem_wr,
    input  logic                               mem_wr_ready,
    input  logic                               mem_wr_resp_valid,
    input  mem_resp_t                          mem_wr_resp,
    input  logic                               mem_wr_merged_valid,
    input  logic      [imc_pkg::MEM_TAG_W-1:0] mem_wr_merged_tag,

    // reallocation buffer
    output logic      rb_wr_valid,
    output rb_write_t rb_wr,

    // page commands
    input  logic cmd_valid,
    input  cmd_t cmd,
    output logic cmd_ready,
    output logic cmd_done,
    output logic cmd_err,
    output logic cmd_poisoned,

    // statistics
    output logic                        ev_line_read,
    output logic                        ev_line_write,
    output logic                        ev_partial_write,
    output logic                        ev_forward,
    output logic                        ev_wr_err,
    output logic [imc_pkg::BLOCK_W-1:0] ev_wr_err_block
);

  import imc_pkg::*;

  localparam int unsigned HOST_LINE = HOST_LINE_W;

  // AR front end
  logic ar_hold;
  logic ar_take;
  logic [1:0] ar_take_seq;
  logic burst_done;
  logic [1:0] burst_done_seq;
  logic ar_empty;
  logic ar_conflict;
  logic line_valid;
  logic line_ready;
  logic [HOST_LINE-1:0] line_addr;
  logic [1:0] line_resp;

  // W front end
  logic w_stall;
  logic w_trk_free;
  logic [NW_W-1:0] w_free_idx;
  logic [HOST_LINE-1:0] w_next_line;
  logic [HOST_LINE-1:0] w_check_line;
  logic w_alloc;
  logic w_line_take;
  logic w_alloc_full;
  logic [NW_W-1:0] w_alloc_burst;

  // write trackers
  logic [NW-1:0] wt_valid;
  logic [NW-1:0][HOST_LINE-1:0] wt_line;
  logic [NW-1:0] wt_youngest;
  logic [NW-1:0] wt_data_ok;
  logic [NW-1:0] wt_settled;
  logic [NW-1:0] wt_release;
  logic [NW-1:0] wt_wdep_valid;
  logic [NW-1:0][NW_W-1:0] wt_wdep;
  logic [NW-1:0] wt_pending;
  logic [NW-1:0][NW_W-1:0] wt_burst;
  logic [NW-1:0] wt_resolve;
  logic [NW-1:0][1:0] wt_resp;
  logic [NW-1:0][SIZE_W-1:0] wt_size;
  logic [NW-1:0] rd_wait;
  logic [NW-1:0] rd_hold;
  logic rmw_gnt_valid;
  logic [NW_W-1:0] rmw_gnt_trk;
  logic [HOST_LINE-1:0] rmw_gnt_line;
  logic wr_gnt_valid;
  logic [NW_W-1:0] wr_gnt_trk;
  logic [HOST_LINE-1:0] wr_gnt_line;
  logic [SIZE_W-1:0] wr_gnt_size;
  logic rmw_take;
  logic wr_take;
  logic lm_offer;
  logic lm_req;
  logic [NW_W-1:0] lm_dst;
  logic [NW_W-1:0] lm_src;
  logic lm_take;

  // read trackers
  logic rd_gnt_valid;
  logic [NR_W-1:0] rd_gnt_trk;
  logic [HOST_LINE-1:0] rd_gnt_line;
  logic rd_take;
  logic rd_any_req;
  logic rd_direct_ok;
  logic [NR_W-1:0] rd_direct_trk;
  logic rd_direct_take;
  logic fwd_busy;
  logic fwd_raw_req;
  logic [NW_W-1:0] fwd_raw_addr;
  logic fwd_raw_gnt;
  logic [DATA_W-1:0] raw_rdata;

  // buffers
  logic merge_busy;
  logic merge_valid;
  logic [NW_W-1:0] merge_trk;
  logic merge_err;
  logic comp_done;
  logic [NW_W-1:0] comp_done_trk;
  logic mem_done;
  logic [NW_W-1:0] mem_done_trk;
  logic rb_done;
  logic [NW_W-1:0] rb_done_trk;

  // commands
  logic cmd_accept;
  logic [PAGE_W-1:0] cmd_accept_page;
  logic cmd_active;
  logic [PAGE_W-1:0] cmd_page;
  logic cmd_finish;
  logic cmd_supersede;
  logic cmd_repack;
  logic cmd_wait_rd;
  logic cmd_wait_wr;
  logic cmd_gnt_valid;
  op_kind_e cmd_gnt_kind;
  logic cmd_take;

  // answers by kind
  logic read_ans_valid;
  logic rmw_ans_valid;
  logic write_ans_valid;
  logic cmd_ans_valid;

  // answers and wakes arrive late in the cycle, so every tracker sees them one
  // cycle later, both in the same cycle as they came; a tracker that starts to
  // sleep in the cycle of a wake still sees it the next cycle
  wake_t wake_q;
  logic rd_ans_valid_q;
  ans_t rd_ans_q;
  logic wr_ans_valid_q;
  ans_t wr_ans_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q <= '0;
      rd_ans_valid_q <= 1'b0;
      rd_ans_q <= '0;
      wr_ans_valid_q <= 1'b0;
      wr_ans_q <= '0;
    end else begin
      wake_q <= wake;
      rd_ans_valid_q <= rd_ans_valid;
      rd_ans_q <= rd_ans;
      wr_ans_valid_q <= wr_ans_valid;
      wr_ans_q <= wr_ans;
    end
  end

  // fills as they open; the MSHR state is registered at the port, because it
  // arrives late from the banks
  logic [MS-1:0] mshr_busy_q;
  logic [MS-1:0][PAGE_W-1:0] mshr_page_q;
  logic fill_new_seen;
  logic fill_new_valid;
  logic [$clog2(MS)-1:0] fill_new_mshr;
  logic [PAGE_W-1:0] fill_new_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_busy_q <= '0;
      mshr_page_q <= '0;
    end else begin
      mshr_busy_q <= mshr_busy;
      mshr_page_q <= mshr_page;
    end
  end

  imc_host_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk      (clk),
      .rst_n    (rst_n),
      .mshr_busy(mshr_busy_q),
      .mshr_page(mshr_page_q),
      .new_valid(fill_new_seen),
      .new_mshr (fill_new_mshr),
      .new_page (fill_new_page)
  );

  // a fill that closed in the meantime has no sleepers to take
  assign fill_new_valid = fill_new_seen && mshr_busy[fill_new_mshr];

  imc_host_rd #(
      .CFG      (CFG),
      .regs_t   (regs_t),
      .ans_t    (ans_t),
      .wake_t   (wake_t),
      .dec_out_t(dec_out_t)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs),
      .host_open      (host_open),
      .hold           (ar_hold),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_ruser    (s_axi_ruser),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .ar_take        (ar_take),
      .ar_take_seq    (ar_take_seq),
      .burst_done     (burst_done),
      .burst_done_seq (burst_done_seq),
      .empty          (ar_empty),
      .line_valid     (line_valid),
      .line_ready     (line_ready),
      .line_addr      (line_addr),
      .line_resp      (line_resp),
      .w_alloc        (w_alloc),
      .w_alloc_trk    (w_free_idx),
      .w_line_next    (w_next_line),
      .w_line_check   (w_check_line),
      .w_conflict     (ar_conflict),
      .w_valid        (wt_valid),
      .w_line         (wt_line),
      .w_youngest     (wt_youngest),
      .w_data_ok      (wt_data_ok),
      .w_settled      (wt_settled),
      .w_release      (wt_release),
      .w_wdep_valid   (wt_wdep_valid),
      .w_wdep         (wt_wdep),
      .rd_wait        (rd_wait),
      .rd_hold        (rd_hold),
      .cmd_accept     (cmd_accept),
      .cmd_accept_page(cmd_accept_page),
      .cmd_active     (cmd_active),
      .cmd_page       (cmd_page),
      .cmd_finish     (cmd_finish),
      .cmd_repack     (cmd_repack),
      .cmd_wait       (cmd_wait_rd),
      .mshr_busy      (mshr_busy_q),
      .mshr_page      (mshr_page_q),
      .wake           (wake_q),
      .fill_new_valid (fill_new_valid),
      .fill_new_mshr  (fill_new_mshr),
      .fill_new_page  (fill_new_page),
      .ans_valid      (read_ans_valid),
      .ans            (rd_ans_q),
      .take           (rd_take),
      .any_req        (rd_any_req),
      .direct_ok      (rd_direct_ok),
      .direct_trk     (rd_direct_trk),
      .direct_take    (rd_direct_take),
      .gnt_valid      (rd_gnt_valid),
      .gnt_trk        (rd_gnt_trk),
      .gnt_line       (rd_gnt_line),
      .dec_out_valid  (dec_out_valid && !dec_out.tag.repack),
      .dec_out        (dec_out),
      .fwd_busy       (fwd_busy),
      .raw_req        (fwd_raw_req),
      .raw_addr       (fwd_raw_addr),
      .raw_gnt        (fwd_raw_gnt),
      .raw_rdata      (raw_rdata),
      .ev_forward     (ev_forward)
  );

  imc_host_aw #(
      .CFG   (CFG),
      .regs_t(regs_t)
  ) u_aw (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .host_open    (host_open),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .stall        (w_stall),
      .trk_free     (w_trk_free),
      .ar_conflict  (ar_conflict),
      .next_line    (w_next_line),
      .check_line   (w_check_line),
      .alloc        (w_alloc),
      .line_take    (w_line_take),
      .alloc_full   (w_alloc_full),
      .alloc_burst  (w_alloc_burst),
      .trk_pending  (wt_pending),
      .trk_burst    (wt_burst),
      .trk_resolve  (wt_resolve),
      .trk_resp     (wt_resp)
  );

  assign w_stall = merge_busy;

  imc_host_wr_trk #(
      .CFG   (CFG),
      .ans_t (ans_t),
      .wake_t(wake_t)
  ) u_wr_trk (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc          (w_alloc),
      .alloc_line     (w_next_line),
      .alloc_full     (w_alloc_full),
      .alloc_burst    (w_alloc_burst),
      .free_valid     (w_trk_free),
      .free_idx       (w_free_idx),
      .ar_take        (ar_take),
      .ar_take_seq    (ar_take_seq),
      .burst_done     (burst_done),
      .burst_done_seq (burst_done_seq),
      .cmd_accept     (cmd_accept),
      .cmd_accept_page(cmd_accept_page),
      .cmd_active     (cmd_active),
      .cmd_page       (cmd_page),
      .cmd_finish     (cmd_finish),
      .cmd_supersede  (cmd_supersede),
      .cmd_repack     (cmd_repack),
      .cmd_wait       (cmd_wait_wr),
      .lm_offer       (lm_offer),
      .lm_req         (lm_req),
      .lm_dst         (lm_dst),
      .lm_src         (lm_src),
      .lm_take        (lm_take),
      .rd_wait        (rd_wait),
      .rd_hold        (rd_hold),
      .mshr_busy      (mshr_busy_q),
      .mshr_page      (mshr_page_q),
      .wake           (wake_q),
      .fill_new_valid (fill_new_valid),
      .fill_new_mshr  (fill_new_mshr),
      .fill_new_page  (fill_new_page),
      .comp_done      (comp_done),
      .comp_done_trk  (comp_done_trk),
      .merge_valid    (merge_valid),
      .merge_trk      (merge_trk),
      .merge_err      (merge_err),
      .rmw_ans_valid  (rmw_ans_valid),
      .rmw_ans        (rd_ans_q),
      .wr_ans_valid   (write_ans_valid),
      .wr_ans         (wr_ans_q),
      .mem_done       (mem_done),
      .mem_done_trk   (mem_done_trk),
      .rb_done        (rb_done),
      .rb_done_trk    (rb_done_trk),
      .rmw_take       (rmw_take),
      .wr_take        (wr_take),
      .rmw_gnt_valid  (rmw_gnt_valid),
      .rmw_gnt_trk    (rmw_gnt_trk),
      .rmw_gnt_line   (rmw_gnt_line),
      .wr_gnt_valid   (wr_gnt_valid),
      .wr_gnt_trk     (wr_gnt_trk),
      .wr_gnt_line    (wr_gnt_line),
      .wr_gnt_size    (wr_gnt_size),
      .trk_size       (wt_size),
      .trk_valid      (wt_valid),
      .trk_line       (wt_line),
      .trk_youngest   (wt_youngest),
      .trk_data_ok    (wt_data_ok),
      .trk_settled    (wt_settled),
      .trk_release    (wt_release),
      .trk_wdep_valid (wt_wdep_valid),
      .trk_wdep       (wt_wdep),
      .trk_pending    (wt_pending),
      .trk_burst      (wt_burst),
      .trk_resolve    (wt_resolve),
      .trk_resp       (wt_resp)
  );

  imc_host_wbuf #(
      .CFG       (CFG),
      .ans_t     (ans_t),
      .comp_in_t (comp_in_t),
      .comp_out_t(comp_out_t),
      .rmw_done_t(rmw_done_t),
      .mem_wr_t  (mem_wr_t),
      .mem_resp_t(mem_resp_t),
      .rb_write_t(rb_write_t)
  ) u_wbuf (
      .clk                (clk),
      .rst_n              (rst_n),
      .w_alloc            (w_alloc),
      .w_alloc_trk        (w_free_idx),
      .w_data             (s_axi_wdata),
      .w_strb             (s_axi_wstrb),
      .merge_busy         (merge_busy),
      .wbuf_rd_valid      (wbuf_rd_valid),
      .wbuf_rd_trk        (wbuf_rd_trk),
      .wbuf_rd_data       (wbuf_rd_data),
      .wbuf_rd_strb       (wbuf_rd_strb),
      .rmw_done_valid     (rmw_done_valid),
      .rmw_done           (rmw_done),
      .merge_valid        (merge_valid),
      .merge_trk          (merge_trk),
      .merge_err          (merge_err),
      .comp_in_valid      (comp_in_valid),
      .comp_in            (comp_in),
      .comp_out_valid     (comp_out_valid),
      .comp_out           (comp_out),
      .comp_done          (comp_done),
      .comp_done_trk      (comp_done_trk),
      .trk_size           (wt_size),
      .lm_offer           (lm_offer),
      .lm_req             (lm_req),
      .lm_dst             (lm_dst),
      .lm_src             (lm_src),
      .lm_take            (lm_take),
      .fwd_req            (fwd_raw_req),
      .fwd_addr           (fwd_raw_addr),
      .fwd_gnt            (fwd_raw_gnt),
      .raw_rdata          (raw_rdata),
      .wr_ans_valid       (write_ans_valid),
      .wr_ans             (wr_ans_q),
      .mem_wr_valid       (mem_wr_valid),
      .mem_wr             (mem_wr),
      .mem_wr_ready       (mem_wr_ready),
      .mem_wr_resp_valid  (mem_wr_resp_valid),
      .mem_wr_resp        (mem_wr_resp),
      .mem_wr_merged_valid(mem_wr_merged_valid),
      .mem_wr_merged_tag  (mem_wr_merged_tag),
      .rb_wr_valid        (rb_wr_valid),
      .rb_wr              (rb_wr),
      .mem_done           (mem_done),
      .mem_done_trk       (mem_done_trk),
      .rb_done            (rb_done),
      .rb_done_trk        (rb_done_trk),
      .ev_wr_err          (ev_wr_err),
      .ev_wr_err_block    (ev_wr_err_block)
  );

  imc_host_cmd #(
      .CFG   (CFG),
      .cmd_t (cmd_t),
      .ans_t (ans_t),
      .wake_t(wake_t)
  ) u_cmd (
      .clk        (clk),
      .rst_n      (rst_n),
      .host_open  (host_open),
      .cmd_valid  (cmd_valid),
      .cmd        (cmd),
      .cmd_ready  (cmd_ready),
      .cmd_done   (cmd_done),
      .cmd_err    (cmd_err),
      .ar_empty   (ar_empty),
      .ar_hold    (ar_hold),
      .accept     (cmd_accept),
      .accept_page(cmd_accept_page),
      .active     (cmd_active),
      .page       (cmd_page),
      .finish     (cmd_finish),
      .supersede  (cmd_supersede),
      .repack     (cmd_repack),
      .wait_rd    (cmd_wait_rd),
      .wait_wr    (cmd_wait_wr),
      .wake       (wake_q),
      .ans_valid  (cmd_ans_valid),
      .ans        (wr_ans_q),
      .gnt_valid  (cmd_gnt_valid),
      .gnt_kind   (cmd_gnt_kind),
      .take       (cmd_take)
  );

  imc_host_issue #(
      .CFG  (CFG),
      .op_t (op_t),
      .ans_t(ans_t)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .hostrd_credit  (hostrd_credit),
      .fwd_busy       (fwd_busy),
      .rd_any_req     (rd_any_req),
      .rd_gnt_trk     (rd_gnt_trk),
      .rd_gnt_line    (rd_gnt_line),
      .rd_take        (rd_take),
      .direct_ok      (rd_direct_ok),
      .direct_trk     (rd_direct_trk),
      .direct_line    (line_addr),
      .direct_take    (rd_direct_take),
      .rmw_gnt_valid  (rmw_gnt_valid),
      .rmw_gnt_trk    (rmw_gnt_trk),
      .rmw_gnt_line   (rmw_gnt_line),
      .rmw_take       (rmw_take),
      .wr_gnt_valid   (wr_gnt_valid),
      .wr_gnt_trk     (wr_gnt_trk),
      .wr_gnt_line    (wr_gnt_line),
      .wr_gnt_size    (wr_gnt_size),
      .wr_take        (wr_take),
      .cmd_gnt_valid  (cmd_gnt_valid),
      .cmd_gnt_kind   (cmd_gnt_kind),
      .cmd_page       (cmd_page),
      .cmd_take       (cmd_take),
      .rd_op_valid    (rd_op_valid),
      .rd_op          (rd_op),
      .rd_op_ready    (rd_op_ready),
      .wr_op_valid    (wr_op_valid),
      .wr_op          (wr_op),
      .wr_op_ready    (wr_op_ready),
      .rd_ans_valid   (rd_ans_valid_q),
      .rd_ans         (rd_ans_q),
      .wr_ans_valid   (wr_ans_valid_q),
      .wr_ans         (wr_ans_q),
      .read_ans_valid (read_ans_valid),
      .rmw_ans_valid  (rmw_ans_valid),
      .write_ans_valid(write_ans_valid),
      .cmd_ans_valid  (cmd_ans_valid)
  );

  // only a poisoned entry answers a command's op with an error, and that
  // answer ends the command's page in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_poisoned <= 1'b0;
    end else begin
      cmd_poisoned <= cmd_ans_valid && (wr_ans_q.status == ANS_ERROR);
    end
  end

  // lines that passed the burst and host-size checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_line_read <= 1'b0;
      ev_line_write <= 1'b0;
      ev_partial_write <= 1'b0;
    end else begin
      ev_line_read <= line_valid && line_ready && (line_resp == 2'd0);
      ev_line_write <= w_line_take;
      ev_partial_write <= w_line_take && !w_alloc_full;
    end
  end
  // checks
  a_w_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && !s_axi_wready |=> $stable(
      s_axi_wdata
  ));
  a_rd_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) rd_gnt_valid == rd_any_req);
  a_wbuf_trk :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_rd_valid |-> wt_valid[wbuf_rd_trk]);
  a_cmd_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_poisoned |-> cmd_done && cmd_err);

endmodule

module mem_order_core (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic [imc_pkg::RD_CLIENTS-1:0] rd_req_valid,
  input  logic [imc_pkg::RD_CLIENTS-1:0][imc_pkg::BLOCK_W-1:0] rd_req_block,
  input  logic [imc_pkg::RD_CLIENTS-1:0][3:0] rd_req_tag,
  output logic [imc_pkg::RD_CLIENTS-1:0] rd_req_ready,
  input  logic                          host_issue,
  input  logic [4:0]                    host_line_init,
  output logic                          host_arrive,
  output logic [4:0]                    host_line,
  output logic                          hostrd_credit,
  input  logic [imc_pkg::WR_CLIENTS-1:0] wr_req_valid,
  input  logic [imc_pkg::WR_CLIENTS-1:0][imc_pkg::BLOCK_W-1:0] wr_req_block,
  input  logic [imc_pkg::WR_CLIENTS-1:0][3:0] wr_req_tag,
  output logic [imc_pkg::WR_CLIENTS-1:0] wr_req_ready,
  output logic                          rd_done,
  output logic [3:0]                    rd_done_tag,
  output logic                          wr_done,
  output logic [3:0]                    wr_done_tag,
  output logic                          wr_absorbed,
  output logic [3:0]                    wr_absorbed_tag,
  output logic                          arvalid,
  input  logic                          arready,
  output logic [1:0]                    arid,
  output logic [imc_pkg::BLOCK_W-1:0]   ar_block,
  output logic                          awvalid,
  input  logic                          awready,
  output logic [1:0]                    awid,
  output logic [imc_pkg::BLOCK_W-1:0]   aw_block,
  output logic                          wvalid,
  input  logic                          wready,
  input  logic                          bvalid,
  input  logic [1:0]                    bid,
  output logic                          bready,
  input  logic                          rvalid,
  input  logic [1:0]                    rid,
  output logic                          rready,
  output logic [3:0]                    ids_busy,
  output logic [1:0]                    ids_rd_valid,
  output logic [1:0][1:0]               ids_rd_id,
  output logic [1:0]                    ids_wr_valid,
  output logic [1:0][1:0]               ids_wr_id,
  output logic [3:0]                    tab_rd_out,
  output logic [3:0]                    tab_wr_out,
  output logic                          tab_rd_pend,
  output logic [1:0]                    tab_rd_pend_id,
  output logic                          tab_wr_pend,
  output logic [1:0]                    tab_wr_pend_id,
  output logic                          send_valid,
  output logic [1:0]                    send_id,
  output logic                          r_taken,
  output logic [1:0]                    r_taken_id,
  output logic                          b_taken,
  output logic [1:0]                    b_taken_id,
  output logic [3:0]                    taken_onehot,
  output logic [3:0][imc_pkg::BLOCK_W-1:0] tab_block,
  output logic [imc_pkg::BLOCK_W-1:0]   tab_rd_pend_block,
  output logic [imc_pkg::BLOCK_W-1:0]   tab_wr_pend_block,
  output logic [imc_pkg::BLOCK_W-1:0]   send_block,
  output logic [3:0]                    wq_valid,
  output logic [3:0]                    wq_picked,
  output logic [2:0]                    wq_count,
  output logic                          wq_alloc_ready,
  output logic [1:0]                    wq_alloc_slot,
  output logic [3:0]                    wq_alloc_onehot,
  output logic [2:0]                    wq_count_up,
  output logic [2:0]                    wq_count_down,
  output logic [2:0]                    wr_stage_valid,
  output logic [2:0][1:0]               wr_stage_slot,
  output logic [imc_pkg::RD_CLIENTS-1:0][7:0] rq_valid,
  output logic [imc_pkg::RD_CLIENTS-1:0][7:0] rq_level,
  output logic [imc_pkg::RD_CLIENTS-1:0][7:0] rq_picked,
  output logic [2:0]                    rd_rr,
  output logic                          rc_valid,
  output logic [2:0]                    rc_client,
  output logic [2:0]                    rc_idx,
  output logic [3:0][imc_pkg::BLOCK_W-1:0] wq_block,
  output logic [1:0]                    wr_stage_block_valid,
  output logic [1:0][imc_pkg::BLOCK_W-1:0] wr_stage_block,
  output logic [3:0][imc_pkg::BLOCK_W-1:0] wr_owner_block,
  output logic [imc_pkg::BLOCK_W-1:0]   b_taken_block,
  output logic [3:0][3:0]               filter_count,
  output logic [3:0]                    filter_busy,
  output logic                          filter_add,
  output logic [1:0]                    filter_add_bucket,
  output logic                          filter_remove,
  output logic [1:0]                    filter_remove_bucket,
  output logic [3:0]                    wq_chained,
  output logic [3:0][1:0]               wq_prev,
  output logic [3:0]                    wq_last,
  output logic [3:0]                    wq_win_match,
  output logic                          win_valid,
  output logic [imc_pkg::BLOCK_W-1:0]   win_block,
  output logic                          check_hit,
  output logic [imc_pkg::WR_CLIENTS-1:0] load_pick
);

  import imc_pkg::*;

  localparam imc_cfg_t CFG = '{
    host_addr_w:      39,
    mem_addr_w:       38,
    axi_id_w:         2,
    read_trackers:    192,
    write_trackers:   64,
    meta_banks:       4,
    meta_sets:        128,
    meta_ways:        8,
    meta_entries:     1024,
    mshrs:            32,
    update_buffer:    4,
    writeback_buffer: 8,
    realloc_entries:  32,
    repack_engines:   2,
    ptr_cache:        256,
    ptr_burst:        16,
    mem_outstanding:  4,
    mem_read_queue:   8,
    mem_write_queue:  4,
    local_queue:      2,
    local_read_queue: 2,
    comp_stages:      4,
    decomp_stages:    4,
    layout_stages:    2,
    scan_stages:      3
  };

  localparam int unsigned BEAT_SHIFT = CFG.mem_addr_w - BLOCK_W;
  localparam int unsigned HOST_INFLIGHT = rd_ops_in_flight(CFG);

  if ((HOST_INFLIGHT != 6) || (CFG.mem_read_queue != 8)) begin : g_size_check
    $error("mem_order_core: the host line and queue ports are sized for 6 reads in flight and 8 entries");
  end

  imc_regs_t     regs;
  mem_rd_req_t   rd_req [RD_CLIENTS];
  mem_wr_req_t   wr_req [WR_CLIENTS];
  logic [RD_CLIENTS-1:0] rd_resp_valid;
  mem_rd_resp_t  rd_resp;
  logic [WR_CLIENTS-1:0] wr_resp_valid;
  mem_wr_resp_t  wr_resp;
  logic [CFG.mem_addr_w-1:0] araddr;
  logic [CFG.mem_addr_w-1:0] awaddr;
  logic [7:0]    arlen;
  logic [2:0]    arsize;
  logic [1:0]    arburst;
  logic [7:0]    awlen;
  logic [2:0]    awsize;
  logic [1:0]    awburst;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic          wlast;
  logic [RD_CLIENTS-1:0] ev_rd_beat;
  logic [WR_CLIENTS-1:0] ev_wr_beat;
  logic          ev_rd_err;
  logic          ev_wr_err;
  logic [WR_CLIENTS-1:0] wr_merged_valid;
  logic [MEM_TAG_W-1:0] wr_merged_tag;
  logic [BLOCK_W-1:0] ev_rd_err_block;
  logic [BLOCK_W-1:0] ev_wr_err_block;

  always_comb begin
    regs = '0;
    regs.wq_high = 8'd3;
    regs.wq_low = 8'd1;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_req[c] = '0;
      rd_req[c].block = rd_req_block[c];
      rd_req[c].tag = MEM_TAG_W'(rd_req_tag[c]);
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_req[c] = '0;
      wr_req[c].block = wr_req_block[c];
      wr_req[c].strb = '1;
      wr_req[c].tag = MEM_TAG_W'(wr_req_tag[c]);
    end
  end

  // Host read ops reach the port HOST_INFLIGHT - 1 cycles after the cycle
  // that saw the credit, as through the block's metadata path. The line is
  // loaded in reset with any ops, as if sent while the queue was empty, so
  // that host reads also arrive in the first cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_line <= host_line_init;
    end else begin
      host_line <= {host_line[3:0], host_issue};
    end
  end

  assign host_arrive = host_line[4];

  imc_mem_port #(
    .CFG          (CFG),
    .HOST_INFLIGHT(HOST_INFLIGHT)
  ) u_port (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs         (regs),
    .rd_req_valid (rd_req_valid),
    .rd_req       (rd_req),
    .rd_req_ready (rd_req_ready),
    .wr_req_valid (wr_req_valid),
    .wr_req       (wr_req),
    .wr_req_ready (wr_req_ready),
    .rd_resp_valid(rd_resp_valid),
    .rd_resp      (rd_resp),
    .wr_resp_valid(wr_resp_valid),
    .wr_resp      (wr_resp),
    .wr_merged_valid(wr_merged_valid),
    .wr_merged_tag(wr_merged_tag),
    .hostrd_credit(hostrd_credit),
    .m_axi_awid   (awid),
    .m_axi_awaddr (awaddr),
    .m_axi_awlen  (awlen),
    .m_axi_awsize (awsize),
    .m_axi_awburst(awburst),
    .m_axi_awvalid(awvalid),
    .m_axi_awready(awready),
    .m_axi_wdata  (wdata),
    .m_axi_wstrb  (wstrb),
    .m_axi_wlast  (wlast),
    .m_axi_wvalid (wvalid),
    .m_axi_wready (wready),
    .m_axi_bid    (bid),
    .m_axi_bresp  (2'b00),
    .m_axi_bvalid (bvalid),
    .m_axi_bready (bready),
    .m_axi_arid   (arid),
    .m_axi_araddr (araddr),
    .m_axi_arlen  (arlen),
    .m_axi_arsize (arsize),
    .m_axi_arburst(arburst),
    .m_axi_arvalid(arvalid),
    .m_axi_arready(arready),
    .m_axi_rid    (rid),
    .m_axi_rdata  ('0),
    .m_axi_rresp  (2'b00),
    .m_axi_rlast  (1'b1),
    .m_axi_ruser  (1'b0),
    .m_axi_rvalid (rvalid),
    .m_axi_rready (rready),
    .ev_rd_beat   (ev_rd_beat),
    .ev_wr_beat   (ev_wr_beat),
    .ev_rd_err    (ev_rd_err),
    .ev_wr_err    (ev_wr_err),
    .ev_rd_err_block(ev_rd_err_block),
    .ev_wr_err_block(ev_wr_err_block)
  );

  assign ar_block = araddr[CFG.mem_addr_w-1:BEAT_SHIFT];
  assign rd_done = |rd_resp_valid;
  assign rd_done_tag = rd_resp.tag[3:0];
  assign wr_done = |wr_resp_valid;
  assign wr_done_tag = wr_resp.tag[3:0];
  assign wr_absorbed = |wr_merged_valid;
  assign wr_absorbed_tag = wr_merged_tag[3:0];
  assign aw_block = awaddr[CFG.mem_addr_w-1:BEAT_SHIFT];

  // port state that the invariants are stated on
  assign ids_busy       = u_port.u_ids.busy;
  assign ids_rd_valid   = {u_port.u_ids.rd_spare_valid, u_port.u_ids.rd_valid};
  assign ids_rd_id      = {u_port.u_ids.rd_spare_id, u_port.u_ids.rd_id};
  assign ids_wr_valid   = {u_port.u_ids.wr_spare_valid, u_port.u_ids.wr_valid};
  assign ids_wr_id      = {u_port.u_ids.wr_spare_id, u_port.u_ids.wr_id};
  assign tab_rd_out     = u_port.u_otab.rd_out;
  assign tab_wr_out     = u_port.u_otab.wr_out;
  assign tab_rd_pend    = u_port.u_otab.rd_pend;
  assign tab_rd_pend_id = u_port.u_otab.rd_pend_id;
  assign tab_wr_pend    = u_port.u_otab.wr_pend;
  assign tab_wr_pend_id = u_port.u_otab.wr_pend_id;
  assign send_valid     = u_port.u_wr_issue.send_valid;
  assign send_id        = u_port.u_wr_issue.send_id;
  assign r_taken        = u_port.u_resp.r_valid;
  assign r_taken_id     = u_port.u_resp.r_id;
  assign b_taken        = u_port.u_resp.b_valid;
  assign b_taken_id     = u_port.u_resp.b_id;
  assign taken_onehot   = u_port.u_resp.taken_onehot;
  assign tab_block      = u_port.u_otab.block;
  assign tab_rd_pend_block = u_port.u_otab.rd_pend_block;
  assign tab_wr_pend_block = u_port.u_otab.wr_pend_block;
  assign send_block     = u_port.u_wr_issue.send_block;
  assign wq_valid       = u_port.u_wq.valid;
  assign wq_picked      = u_port.u_wq.picked;
  assign wq_count       = u_port.u_wq.count;
  assign wq_alloc_ready = u_port.u_wq.alloc_ready;
  assign wq_alloc_slot  = u_port.u_wq.alloc_slot;
  assign wq_alloc_onehot = u_port.u_wq.alloc_onehot;
  assign wq_count_up    = u_port.u_wq.count_up;
  assign wq_count_down  = u_port.u_wq.count_down;
  assign wr_stage_valid = {u_port.u_wr_issue.check_valid, u_port.u_wr_issue.probe_valid,
                           u_port.u_wr_issue.fetch_valid};
  assign wr_stage_slot  = {u_port.u_wr_issue.check_slot, u_port.u_wr_issue.probe_slot,
                           u_port.u_wr_issue.fetch_slot};
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rq_state
    assign rq_valid[c]  = 8'(u_port.u_rd_entry.g_rq[c].u_rdq.valid);
    assign rq_level[c]  = 8'(u_port.u_rd_entry.g_rq[c].u_rdq.level);
    assign rq_picked[c] = 8'(u_port.u_rd_entry.g_rq[c].u_rdq.picked);
  end
  assign rd_rr          = u_port.u_rd_issue.rd_rr;
  assign rc_valid       = u_port.rc_valid;
  assign rc_client      = u_port.u_rd_issue.rc_client;
  assign rc_idx         = 3'(u_port.rc_idx);
  assign wq_block[0]    = u_port.u_wq.block[0];
  assign wq_block[1]    = u_port.u_wq.block[1];
  assign wq_block[2]    = u_port.u_wq.block[2];
  assign wq_block[3]    = u_port.u_wq.block[3];
  assign wr_stage_block_valid = {u_port.u_wr_issue.check_valid, u_port.u_wr_issue.probe_valid};
  assign wr_stage_block = {u_port.u_wr_issue.check_block, u_port.u_wr_issue.probe_block};
  assign wr_owner_block[0] = u_port.u_resp.u_wr_owner.g_flops.mem[0][imc_pkg::BLOCK_W-1:0];
  assign wr_owner_block[1] = u_port.u_resp.u_wr_owner.g_flops.mem[1][imc_pkg::BLOCK_W-1:0];
  assign wr_owner_block[2] = u_port.u_resp.u_wr_owner.g_flops.mem[2][imc_pkg::BLOCK_W-1:0];
  assign wr_owner_block[3] = u_port.u_resp.u_wr_owner.g_flops.mem[3][imc_pkg::BLOCK_W-1:0];
  assign b_taken_block  = u_port.u_resp.b_block;
  assign filter_count   = {u_port.u_filter.count[3], u_port.u_filter.count[2], u_port.u_filter.count[1],
                           u_port.u_filter.count[0]};
  assign filter_busy    = u_port.u_filter.busy;
  assign filter_add     = u_port.u_filter.add_pend;
  assign filter_add_bucket = u_port.u_filter.add_bucket;
  assign filter_remove  = u_port.u_filter.remove_pend;
  assign filter_remove_bucket = u_port.u_filter.remove_bucket;
  assign wq_chained     = u_port.u_wq.chained;
  assign wq_prev        = {u_port.u_wq.prev[3], u_port.u_wq.prev[2], u_port.u_wq.prev[1], u_port.u_wq.prev[0]};
  assign wq_last        = u_port.u_wq.last;
  assign wq_win_match   = u_port.u_wq.win_match;
  assign win_valid      = u_port.win_valid;
  assign win_block      = u_port.win_req.block;
  assign check_hit      = u_port.u_wr_issue.check_hit;
  assign load_pick      = u_port.wr_pick;

  // data, sizes and error flags are outside these properties
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{rd_resp.data, rd_resp.tag[MEM_TAG_W-1:4], rd_resp.err, rd_resp.poison,
                    wr_resp.tag[MEM_TAG_W-1:4], wr_resp.err, wr_merged_tag[MEM_TAG_W-1:4], araddr, awaddr,
                    arlen, arsize, arburst, awlen, awsize, awburst, wdata, wstrb, wlast, ev_rd_beat,
                    ev_wr_beat, ev_rd_err, ev_wr_err, ev_rd_err_block,
                    ev_wr_err_block};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

module imc_mem_port #(
    parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG,
    parameter type rd_req_t = imc_pkg::mem_rd_req_t,
    parameter type wr_req_t = imc_pkg::mem_wr_req_t,
    parameter type rd_resp_t = imc_pkg::mem_rd_resp_t,
    parameter type wr_resp_t = imc_pkg::mem_wr_resp_t,
    parameter type regs_t = imc_pkg::imc_regs_t,
    parameter logic [imc_pkg::WR_CLIENTS-1:0]     MERGE_CLIENTS = imc_pkg::WR_CLIENTS'(1) << imc_pkg::WRC_HOST,
    // host read ops that can arrive after the credit falls, the one of that
    // cycle included: the bank pipelines' ops by default, as in imc_top
    parameter int unsigned HOST_INFLIGHT = imc_pkg::rd_ops_in_flight(CFG)
) (
    input logic  clk,
    // the checks' disable iff reads the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input regs_t regs,

    input  logic     [imc_pkg::RD_CLIENTS-1:0] rd_req_valid,
    input  rd_req_t                            rd_req         [imc_pkg::RD_CLIENTS],
    output logic     [imc_pkg::RD_CLIENTS-1:0] rd_req_ready,
    input  logic     [imc_pkg::WR_CLIENTS-1:0] wr_req_valid,
    input  wr_req_t                            wr_req         [imc_pkg::WR_CLIENTS],
    output logic     [imc_pkg::WR_CLIENTS-1:0] wr_req_ready,
    output logic     [imc_pkg::RD_CLIENTS-1:0] rd_resp_valid,
    output rd_resp_t                           rd_resp,
    output logic     [imc_pkg::WR_CLIENTS-1:0] wr_resp_valid,
    output wr_resp_t                           wr_resp,
    output logic     [imc_pkg::WR_CLIENTS-1:0] wr_merged_valid,
    output logic     [ imc_pkg::MEM_TAG_W-1:0] wr_merged_tag,
    output logic                               hostrd_credit,

    output logic [   CFG.axi_id_w-1:0] m_axi_awid,
    output logic [ CFG.mem_addr_w-1:0] m_axi_awaddr,
    output logic [                7:0] m_axi_awlen,
    output logic [                2:0] m_axi_awsize,
    output logic [                1:0] m_axi_awburst,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic [imc_pkg::DATA_W-1:0] m_axi_wdata,
    output logic [imc_pkg::STRB_W-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic [   CFG.axi_id_w-1:0] m_axi_bid,
    input  logic [                1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    output logic [   CFG.axi_id_w-1:0] m_axi_arid,
    output logic [ CFG.mem_addr_w-1:0] m_axi_araddr,
    output logic [                7:0] m_axi_arlen,
    output logic [                2:0] m_axi_arsize,
    output logic [                1:0] m_axi_arburst,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    input  logic [   CFG.axi_id_w-1:0] m_axi_rid,
    input  logic [imc_pkg::DATA_W-1:0] m_axi_rdata,
    input  logic [                1:0] m_axi_rresp,
    input  logic                       m_axi_rlast,
    input  logic                       m_axi_ruser,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,

    output logic [imc_pkg::RD_CLIENTS-1:0] ev_rd_beat,
    output logic [imc_pkg::WR_CLIENTS-1:0] ev_wr_beat,
    output logic                           ev_rd_err,
    output logic                           ev_wr_err,
    output logic [   imc_pkg::BLOCK_W-1:0] ev_rd_err_block,
    output logic [   imc_pkg::BLOCK_W-1:0] ev_wr_err_block
);

  import imc_pkg::*;

  localparam int unsigned SLOTS = CFG.mem_write_queue;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned WQ_CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned IDS = CFG.mem_outstanding;
  localparam int unsigned ID_W = CFG.axi_id_w;
  localparam int unsigned CLIENT_W = 3;
  localparam int unsigned RQ_MAX     = (CFG.mem_read_queue > CFG.local_queue) ? CFG.mem_read_queue
                                                                               : CFG.local_queue;
  localparam int unsigned RQ_IDX_W = $clog2(RQ_MAX);
  localparam int unsigned BEAT_SHIFT = CFG.mem_addr_w - BLOCK_W;
  localparam logic [2:0] AXSIZE_64 = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned BUCKETS = 1 << $clog2(IDS);

  // write entry stage
  logic                                   win_valid;
  wr_req_t                                win_req;
  logic    [  CLIENT_W-1:0]               win_client;
  logic    [    SLOT_W-1:0]               win_slot;
  logic                                   win_mergeable;
  logic                                   win_merge;
  logic                                   win_room;
  logic                                   wq_open;
  logic    [ MEM_TAG_W-1:0]               merge_old_tag;
  logic                                   win_alloc;
  logic                                   win_place;
  logic    [    SLOT_W-1:0]               place_slot;
  logic                                   place_urgent;

  // write queue
  logic                                   wq_alloc_ready;
  logic    [  WQ_CNT_W-1:0]               wq_count;
  logic    [    SLOT_W-1:0]               wq_alloc_slot;
  logic    [     SLOTS-1:0]               wq_held;
  logic                                   wq_offer_valid;
  logic    [    SLOT_W-1:0]               wq_offer_slot;
  logic                                   wc_urgent;
  logic    [  CLIENT_W-1:0]               wc_client;
  logic    [ MEM_TAG_W-1:0]               wc_tag;
  logic    [    DATA_W-1:0]               wq_issue_data;
  logic    [    STRB_W-1:0]               wq_issue_strb;
  logic                                   drain;
  logic                                   wq_ready_any;

  // read entry and queues
  logic    [RD_CLIENTS-1:0]               rd_accept;
  logic    [RD_CLIENTS-1:0]               rd_push;
  logic    [RD_CLIENTS-1:0]               rd_win_match;
  logic    [RD_CLIENTS-1:0]               rd_dep;
  logic    [RD_CLIENTS-1:0]               rd_dep_win;
  logic    [RD_CLIENTS-1:0][ BLOCK_W-1:0] probe_block;
  logic    [RD_CLIENTS-1:0]               probe_mark;
  logic    [RD_CLIENTS-1:0]               probe_hit;
  logic    [RD_CLIENTS-1:0][  SLOT_W-1:0] probe_slot;
  logic    [RD_CLIENTS-1:0]               rq_any_dep_win;
  logic    [RD_CLIENTS-1:0]               rq_offer_valid;
  logic    [RD_CLIENTS-1:0][RQ_IDX_W-1:0] rq_offer_idx;
  rd_req_t                                rq_offer_req   [RD_CLIENTS];
  logic    [RD_CLIENTS-1:0][RQ_IDX_W-1:0] rq_push_idx;
  logic    [RD_CLIENTS-1:0]               rq_take;
  logic    [RD_CLIENTS-1:0]               rq_done;
  logic    [RD_CLIENTS-1:0]               rq_back;
  logic    [RD_CLIENTS-1:0]               rq_release;
  logic    [RD_CLIENTS-1:0]               rq_check;

  // read pick, check stage and direct path
  logic                                   rd_offered;
  logic                                   rd_bypass;
  logic                                   rd_direct;
  logic                                   filter_clear;
  logic                                   rc_valid;
  logic    [  RQ_IDX_W-1:0]               rc_idx;
  logic    [   BLOCK_W-1:0]               rc_block;
  logic                                   rd_hit;
  logic    [      ID_W-1:0]               rd_hit_id;
  logic                                   rd_issue;
  logic                                   rd_take_id;
  logic    [  CLIENT_W-1:0]               rd_out_client;
  logic    [   BLOCK_W-1:0]               rd_out_block;
  logic    [ MEM_TAG_W-1:0]               rd_out_tag;

  // write issue stages
  logic    [    SLOT_W-1:0]               wf_slot;
  logic    [   BLOCK_W-1:0]               wf_block;
  logic    [   BLOCK_W-1:0]               wp_block;
  logic                                   wc_valid;
  logic    [      ID_W-1:0]               wc_hit_id;
  logic    [    SLOT_W-1:0]               wc_slot;
  logic    [     SLOTS-1:0]               wc_onehot;
  logic    [   BLOCK_W-1:0]               wc_block;
  logic                                   wc_yield;
  logic                                   wr_hit;
  logic    [      ID_W-1:0]               wr_hit_id;
  logic                                   wr_issue;
  logic                                   wr_back;
  logic                                   wr_release;
  logic                                   wr_starved;

  // write clients and IDs
  logic    [WR_CLIENTS-1:0]               wr_pick;
  logic    [WR_CLIENTS-1:0][ BLOCK_W-1:0] wr_blocks;
  logic                                   wr_load;
  logic                                   wr_load_merges;
  logic                                   id_rd_valid;
  logic    [      ID_W-1:0]               id_rd;
  logic                                   id_wr_valid;
  logic    [      ID_W-1:0]               id_wr;
  logic    [       IDS-1:0]               id_busy;

  // AXI request registers
  logic                                   ar_valid;
  logic    [      ID_W-1:0]               ar_id;
  logic    [   BLOCK_W-1:0]               ar_block;
  logic    [  CLIENT_W-1:0]               ar_client;
  logic                                   wo_aw;
  logic                                   wo_w;
  logic    [      ID_W-1:0]               wo_id;
  logic    [   BLOCK_W-1:0]               wo_block;
  logic    [  CLIENT_W-1:0]               wo_client;
  logic    [    DATA_W-1:0]               wo_data;
  logic    [    STRB_W-1:0]               wo_strb;

  // responses
  logic                                   r_valid;
  logic    [      ID_W-1:0]               r_id;
  logic                                   b_valid;
  logic    [      ID_W-1:0]               b_id;
  logic    [       IDS-1:0]               taken_onehot;
  logic    [   BLOCK_W-1:0]               b_block;

  imc_mem_wr_entry #(
      .CFG          (CFG),
      .CLIENT_W     (CLIENT_W),
      .wr_req_t     (wr_req_t),
      .MERGE_CLIENTS(MERGE_CLIENTS)
  ) u_wr_entry (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_req_valid   (wr_req_valid),
      .wr_req         (wr_req),
      .wr_req_ready   (wr_req_ready),
      .wq_count       (wq_count),
      .wq_alloc_ready (wq_alloc_ready),
      .wq_mergeable   (win_mergeable),
      .wq_merge_tag   (merge_old_tag),
      .load           (wr_load),
      .load_pick      (wr_pick),
      .load_blocks    (wr_blocks),
      .load_merges    (wr_load_merges),
      .open           (wq_open),
      .win_valid      (win_valid),
      .win_req        (win_req),
      .win_client     (win_client),
      .win_room       (win_room),
      .win_merge      (win_merge),
      .win_alloc      (win_alloc),
      .win_place      (win_place),
      .wr_merged_valid(wr_merged_valid),
      .wr_merged_tag  (wr_merged_tag)
  );

  assign place_slot = win_alloc ? wq_alloc_slot : win_slot;

  // A repack holds its page lock until every one of its writes is acknowledged,
  // and a metadata fill waits for its victim's writeback to free a buffer
  // entry, so both go ahead of reads rather than wait for a drain.
  assign place_urgent = (|rq_any_dep_win) || (|(rd_push & rd_win_match))
                        || (win_client == CLIENT_W'(WRC_REPACK)) || (win_client == CLIENT_W'(WRC_META));

  // read entry, its order against queued writes, and the read queues
  imc_mem_rd_entry #(
      .CFG          (CFG),
      .RQ_IDX_W     (RQ_IDX_W),
      .rd_req_t     (rd_req_t),
      .HOST_INFLIGHT(HOST_INFLIGHT)
  ) u_rd_entry (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_req_valid  (rd_req_valid),
      .rd_req        (rd_req),
      .rd_req_ready  (rd_req_ready),
      .hostrd_credit (hostrd_credit),
      .win_valid     (win_valid),
      .win_place     (win_place),
      .win_alloc     (win_alloc),
      .win_block     (win_req.block),
      .place_slot    (place_slot),
      .probe_block   (probe_block),
      .probe_mark    (probe_mark),
      .probe_hit     (probe_hit),
      .probe_slot    (probe_slot),
      .wq_held       (wq_held),
      .wr_issue      (wr_issue),
      .wr_issue_slot (wc_slot),
      .rd_accept     (rd_accept),
      .rd_push       (rd_push),
      .rd_win_match  (rd_win_match),
      .rd_dep        (rd_dep),
      .rd_dep_win    (rd_dep_win),
      .rq_any_dep_win(rq_any_dep_win),
      .rd_direct     (rd_direct),
      .rd_bypass     (rd_bypass),
      .rq_offer_valid(rq_offer_valid),
      .rq_offer_idx  (rq_offer_idx),
      .rq_offer_req  (rq_offer_req),
      .rq_push_idx   (rq_push_idx),
      .rq_take       (rq_take),
      .rq_done       (rq_done),
      .rq_back       (rq_back),
      .rq_release    (rq_release),
      .rq_check      (rq_check),
      .rc_idx        (rc_idx),
      .rd_hit_id     (rd_hit_id),
      .r_valid       (r_valid),
      .r_id          (r_id),
      .b_valid       (b_valid),
      .b_id          (b_id)
  );

  // Non-urgent writes are offered only after a cycle in which no read was
  // offered, while draining, or once starved, so that they stay open to merges.
  imc_mem_wq #(
      .CFG     (CFG),
      .PROBES  (RD_CLIENTS),
      .CLIENT_W(CLIENT_W),
      .CLIENTS (WR_CLIENTS),
      .wr_req_t(wr_req_t)
  ) u_wq (
      .clk          (clk),
      .rst_n        (rst_n),
      .probe_block  (probe_block),
      .probe_mark   (probe_mark),
      .probe_hit    (probe_hit),
      .probe_slot   (probe_slot),
      .win_block    (win_req.block),
      .load         (wr_load),
      .load_pick    (wr_pick),
      .load_blocks  (wr_blocks),
      .load_merges  (wr_load_merges),
      .win_client   (win_client),
      .win_slot     (win_slot),
      .win_mergeable(win_mergeable),
      .alloc        (win_alloc),
      .merge        (win_merge),
      .merge_tag    (merge_old_tag),
      .place_req    (win_req),
      .place_client (win_client),
      .place_urgent (place_urgent),
      .alloc_ready  (wq_alloc_ready),
      .count        (wq_count),
      .alloc_slot   (wq_alloc_slot),
      .held         (wq_held),
      .offer_all    (drain || wr_starved || !rd_offered),
      .offer_valid  (wq_offer_valid),
      .offer_slot   (wq_offer_slot),
      .fetch_slot   (wf_slot),
      .fetch_block  (wf_block),
      .take         (wq_offer_valid),
      .check_valid  (wc_valid),
      .check_yield  (wc_yield),
      .check_onehot (wc_onehot),
      .check_slot   (wc_slot),
      .check_urgent (wc_urgent),
      .check_client (wc_client),
      .check_tag    (wc_tag),
      .issue        (wr_issue),
      .back         (wr_back),
      .release_slot (wr_release),
      .back_id      (wc_hit_id),
      .r_seen       (r_valid),
      .r_seen_id    (r_id),
      .b_seen       (b_valid),
      .b_seen_id    (b_id),
      .issue_data   (wq_issue_data),
      .issue_strb   (wq_issue_strb),
      .ready_any    (wq_ready_any)
  );

  // read pick, check stage, direct path and AR register
  imc_mem_rd_issue #(
      .CFG     (CFG),
      .CLIENT_W(CLIENT_W),
      .RQ_IDX_W(RQ_IDX_W),
      .rd_req_t(rd_req_t)
  ) u_rd_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .rq_offer_valid(rq_offer_valid),
      .rq_offer_idx  (rq_offer_idx),
      .rq_offer_req  (rq_offer_req),
      .rq_push_idx   (rq_push_idx),
      .rq_take       (rq_take),
      .rq_done       (rq_done),
      .rq_back       (rq_back),
      .rq_release    (rq_release),
      .rq_check      (rq_check),
      .rd_offered    (rd_offered),
      .host_req      (rd_req[RDC_HOST]),
      .rd_accept     (rd_accept),
      .rd_push       (rd_push),
      .rd_win_match  (rd_win_match),
      .rd_dep        (rd_dep),
      .rd_dep_win    (rd_dep_win),
      .filter_clear  (filter_clear),
      .rd_direct     (rd_direct),
      .rd_bypass     (rd_bypass),
      .rc_valid      (rc_valid),
      .rc_idx        (rc_idx),
      .rc_block      (rc_block),
      .rd_hit        (rd_hit),
      .rd_issue      (rd_issue),
      .id_rd_valid   (id_rd_valid),
      .id_rd         (id_rd),
      .rd_take_id    (rd_take_id),
      .rd_out_client (rd_out_client),
      .rd_out_block  (rd_out_block),
      .rd_out_tag    (rd_out_tag),
      .ar_valid      (ar_valid),
      .ar_id         (ar_id),
      .ar_block      (ar_block),
      .ar_client     (ar_client),
      .ar_ready      (m_axi_arready)
  );

  // Both check stages compare their block with every outstanding transaction
  // and issue in the same cycle. A conflicting request goes back to its queue
  // to wait for the response of the ID it met, so it holds nothing else.
  imc_mem_otab #(
      .IDS (IDS),
      .ID_W(ID_W)
  ) u_otab (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_set        (rd_take_id),
      .rd_set_id     (id_rd),
      .rd_set_block  (rd_out_block),
      .wr_set        (wr_issue),
      .wr_set_id     (id_wr),
      .wr_set_block  (wc_block),
      .rd_clear      (r_valid),
      .rd_clear_id   (r_id),
      .wr_clear      (b_valid),
      .wr_clear_id   (b_id),
      .clear_onehot  (taken_onehot),
      .rd_probe_block(rc_block),
      .rd_probe_hit  (rd_hit),
      .rd_probe_id   (rd_hit_id),
      .wr_probe_block(wp_block),
      .wr_probe_hit  (wr_hit),
      .wr_probe_id   (wr_hit_id)
  );

  // Queued and outstanding writes are counted by a hash of their block, from
  // the slot's allocation to the B. A host read whose bucket is empty, that
  // meets no write in the entry stage and finds the check stage idle, goes to
  // AR in the cycle it arrives, because no earlier write to its block can be
  // in the port and reads of one block need no order among themselves.
  imc_mem_filter #(
      .BUCKETS(BUCKETS),
      .LIMIT  (SLOTS + IDS)
  ) u_filter (
      .clk         (clk),
      .rst_n       (rst_n),
      .add         (win_alloc),
      .add_block   (win_req.block),
      .remove      (b_valid),
      .remove_block(b_block),
      .probe_block (rd_req[RDC_HOST].block),
      .probe_clear (filter_clear)
  );

  // drain watermarks
  logic [7:0] wq_level;

  assign wq_level = 8'(wq_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain <= 1'b0;
    end else if (!wq_open || (win_valid && !win_room) || (wq_level >= regs.wq_high)) begin
      drain <= 1'b1;
    end else if (wq_level <= regs.wq_low) begin
      drain <= 1'b0;
    end
  end

  imc_mem_wr_issue #(
      .SLOTS   (SLOTS),
      .ID_W    (ID_W),
      .CLIENT_W(CLIENT_W)
  ) u_wr_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .offer_valid (wq_offer_valid),
      .offer_slot  (wq_offer_slot),
      .ready_any   (wq_ready_any),
      .starved     (wr_starved),
      .fetch_slot  (wf_slot),
      .fetch_block (wf_block),
      .probe_block (wp_block),
      .probe_hit   (wr_hit),
      .probe_id    (wr_hit_id),
      .check_valid (wc_valid),
      .check_slot  (wc_slot),
      .check_onehot(wc_onehot),
      .check_block (wc_block),
      .check_yield (wc_yield),
      .check_hit_id(wc_hit_id),
      .check_urgent(wc_urgent),
      .check_client(wc_client),
      .drain       (drain),
      .read_waits  (rc_valid),
      .win_merge   (win_merge),
      .win_slot    (win_slot),
      .id_valid    (id_wr_valid),
      .id          (id_wr),
      .r_seen      (r_valid),
      .r_seen_id   (r_id),
      .b_seen      (b_valid),
      .b_seen_id   (b_id),
      .issue       (wr_issue),
      .back        (wr_back),
      .release_slot(wr_release),
      .issue_data  (wq_issue_data),
      .issue_strb  (wq_issue_strb),
      .aw_valid    (wo_aw),
      .aw_ready    (m_axi_awready),
      .aw_id       (wo_id),
      .aw_block    (wo_block),
      .aw_client   (wo_client),
      .w_valid     (wo_w),
      .w_ready     (m_axi_wready),
      .w_data      (wo_data),
      .w_strb      (wo_strb)
  );

  imc_mem_ids #(
      .IDS (IDS),
      .ID_W(ID_W)
  ) u_ids (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_take  (rd_take_id),
      .rd_valid (id_rd_valid),
      .rd_id    (id_rd),
      .wr_take  (wr_issue),
      .wr_valid (id_wr_valid),
      .wr_id    (id_wr),
      .free_a   (r_valid),
      .free_a_id(r_id),
      .free_b   (b_valid),
      .free_b_id(b_id),
      .busy     (id_busy)
  );

  imc_mem_resp #(
      .IDS      (IDS),
      .ID_W     (ID_W),
      .CLIENT_W (CLIENT_W),
      .rd_resp_t(rd_resp_t),
      .wr_resp_t(wr_resp_t)
  ) u_resp (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_issue       (rd_take_id),
      .rd_issue_id    (id_rd),
      .rd_issue_client(rd_out_client),
      .rd_issue_tag   (rd_out_tag),
      .rd_issue_block (rd_out_block),
      .wr_issue       (wr_issue),
      .wr_issue_id    (id_wr),
      .wr_issue_client(wc_client),
      .wr_issue_tag   (wc_tag),
      .wr_issue_block (wc_block),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_ruser    (m_axi_ruser),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .r_valid        (r_valid),
      .r_id           (r_id),
      .b_valid        (b_valid),
      .b_id           (b_id),
      .taken_onehot   (taken_onehot),
      .b_block        (b_block),
      .rd_resp_valid  (rd_resp_valid),
      .rd_resp        (rd_resp),
      .wr_resp_valid  (wr_resp_valid),
      .wr_resp        (wr_resp),
      .ev_rd_err      (ev_rd_err),
      .ev_wr_err      (ev_wr_err),
      .ev_rd_err_block(ev_rd_err_block),
      .ev_wr_err_block(ev_wr_err_block)
  );

  // AXI master
  assign m_axi_arid    = ar_id;
  assign m_axi_araddr  = {ar_block, BEAT_SHIFT'(0)};
  assign m_axi_arlen   = 8'd0;
  assign m_axi_arsize  = AXSIZE_64;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arvalid = ar_valid;
  assign m_axi_awid    = wo_id;
  assign m_axi_awaddr  = {wo_block, BEAT_SHIFT'(0)};
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = AXSIZE_64;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awvalid = wo_aw;
  assign m_axi_wdata   = wo_data;
  assign m_axi_wstrb   = wo_strb;
  assign m_axi_wlast   = 1'b1;
  assign m_axi_wvalid  = wo_w;

  // events
  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      ev_rd_beat[c] = ar_valid && m_axi_arready && (ar_client == CLIENT_W'(c));
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      ev_wr_beat[c] = wo_w && m_axi_wready && (wo_client == CLIENT_W'(c));
    end
  end

  // only the watermarks are used here
  /* verilator lint_off UNUSEDSIGNAL */
  regs_t regs_unused;
  assign regs_unused = regs;
  /* verilator lint_on UNUSEDSIGNAL */

  // checks
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_arvalid && !m_axi_arready) |=> (m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  )));
  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rlast);
  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> id_busy[m_axi_rid]);
  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> id_busy[m_axi_bid]);
  a_no_rw_same_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_issue && wr_issue) |-> (rc_block != wc_block));
  a_direct_no_issuing_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_direct && wr_issue) |-> (rd_req[RDC_HOST].block != wc_block));

endmodule

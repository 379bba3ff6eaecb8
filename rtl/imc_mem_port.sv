module imc_mem_port #(
  parameter imc_pkg::imc_cfg_t                  CFG           = imc_pkg::IMC_CFG,
  parameter type                                rd_req_t      = imc_pkg::mem_rd_req_t,
  parameter type                                wr_req_t      = imc_pkg::mem_wr_req_t,
  parameter type                                rd_resp_t     = imc_pkg::mem_rd_resp_t,
  parameter type                                wr_resp_t     = imc_pkg::mem_wr_resp_t,
  parameter type                                regs_t        = imc_pkg::imc_regs_t,
  parameter logic [imc_pkg::WR_CLIENTS-1:0]     MERGE_CLIENTS = imc_pkg::WR_CLIENTS'(1) << imc_pkg::WRC_HOST
) (
  input  logic                          clk,
  // the checks' disable iff reads the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                          rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  regs_t                         regs,

  input  logic [imc_pkg::RD_CLIENTS-1:0] rd_req_valid,
  input  rd_req_t                       rd_req [imc_pkg::RD_CLIENTS],
  output logic [imc_pkg::RD_CLIENTS-1:0] rd_req_ready,
  input  logic [imc_pkg::WR_CLIENTS-1:0] wr_req_valid,
  input  wr_req_t                       wr_req [imc_pkg::WR_CLIENTS],
  output logic [imc_pkg::WR_CLIENTS-1:0] wr_req_ready,
  output logic [imc_pkg::RD_CLIENTS-1:0] rd_resp_valid,
  output rd_resp_t                      rd_resp,
  output logic [imc_pkg::WR_CLIENTS-1:0] wr_resp_valid,
  output wr_resp_t                      wr_resp,
  output logic [imc_pkg::WR_CLIENTS-1:0] wr_merged_valid,
  output logic [imc_pkg::MEM_TAG_W-1:0] wr_merged_tag,
  output logic                          hostrd_credit,

  output logic [CFG.axi_id_w-1:0]       m_axi_awid,
  output logic [CFG.mem_addr_w-1:0]     m_axi_awaddr,
  output logic [7:0]                    m_axi_awlen,
  output logic [2:0]                    m_axi_awsize,
  output logic [1:0]                    m_axi_awburst,
  output logic                          m_axi_awvalid,
  input  logic                          m_axi_awready,
  output logic [imc_pkg::DATA_W-1:0]    m_axi_wdata,
  output logic [imc_pkg::STRB_W-1:0]    m_axi_wstrb,
  output logic                          m_axi_wlast,
  output logic                          m_axi_wvalid,
  input  logic                          m_axi_wready,
  input  logic [CFG.axi_id_w-1:0]       m_axi_bid,
  input  logic [1:0]                    m_axi_bresp,
  input  logic                          m_axi_bvalid,
  output logic                          m_axi_bready,
  output logic [CFG.axi_id_w-1:0]       m_axi_arid,
  output logic [CFG.mem_addr_w-1:0]     m_axi_araddr,
  output logic [7:0]                    m_axi_arlen,
  output logic [2:0]                    m_axi_arsize,
  output logic [1:0]                    m_axi_arburst,
  output logic                          m_axi_arvalid,
  input  logic                          m_axi_arready,
  input  logic [CFG.axi_id_w-1:0]       m_axi_rid,
  input  logic [imc_pkg::DATA_W-1:0]    m_axi_rdata,
  input  logic [1:0]                    m_axi_rresp,
  input  logic                          m_axi_rlast,
  input  logic                          m_axi_ruser,
  input  logic                          m_axi_rvalid,
  output logic                          m_axi_rready,

  output logic [imc_pkg::RD_CLIENTS-1:0] ev_rd_beat,
  output logic [imc_pkg::WR_CLIENTS-1:0] ev_wr_beat,
  output logic                          ev_rd_err,
  output logic                          ev_wr_err,
  output logic [imc_pkg::BLOCK_W-1:0]   ev_rd_err_block,
  output logic [imc_pkg::BLOCK_W-1:0]   ev_wr_err_block
);

  import imc_pkg::*;

  localparam int unsigned SLOTS      = CFG.mem_write_queue;
  localparam int unsigned SLOT_W     = $clog2(SLOTS);
  localparam int unsigned WQ_CNT_W   = $clog2(SLOTS + 1);
  localparam int unsigned IDS        = CFG.mem_outstanding;
  localparam int unsigned ID_W       = CFG.axi_id_w;
  localparam int unsigned HASH_W     = 6;
  localparam int unsigned BUCKETS    = 1 << HASH_W;
  localparam int unsigned OUT_CNT_W  = $clog2(IDS + 1);
  localparam int unsigned CLIENT_W   = 3;
  localparam int unsigned RD_SEL_W   = $clog2(RD_CLIENTS);
  localparam int unsigned META_W     = CLIENT_W + MEM_TAG_W + HASH_W + BLOCK_W;
  localparam int unsigned BEAT_SHIFT = CFG.mem_addr_w - BLOCK_W;
  localparam logic [2:0]  AXSIZE_64  = 3'd6;
  localparam logic [1:0]  BURST_INCR = 2'b01;
  localparam int unsigned HOST_Q     = CFG.mem_read_queue;

  function automatic logic [CLIENT_W-1:0] rotate(input logic [CLIENT_W-1:0] base,
                                                 input logic [CLIENT_W:0]   k,
                                                 input logic [CLIENT_W:0]   clients);
    logic [CLIENT_W:0] sum;
    sum = {1'b0, base} + k;
    if (sum >= clients) begin
      sum = sum - clients;
    end
    return sum[CLIENT_W-1:0];
  endfunction

  function automatic logic [HASH_W-1:0] block_hash(input logic [BLOCK_W-1:0] block);
    logic [HASH_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < BLOCK_W; i++) begin
      folded[i%HASH_W] = folded[i%HASH_W] ^ block[i];
    end
    return folded;
  endfunction

  // write entry stage
  logic                 win_valid;
  wr_req_t              win_req;
  logic [CLIENT_W-1:0]  win_client;
  logic [HASH_W-1:0]    win_hash;
  logic                 win_hit;
  logic [SLOT_W-1:0]    win_slot;
  logic                 win_mergeable;
  logic                 win_merge;
  logic                 head_merge;
  logic                 head_yield;
  logic [MEM_TAG_W-1:0] merge_old_tag;
  logic                 resp_open;
  logic                 r_take;
  logic                 b_take;
  logic                 win_alloc;
  logic                 win_place;
  logic                 win_load;
  logic [SLOT_W-1:0]    place_slot;
  logic                 place_urgent;

  // write queue
  logic                 wq_full;
  logic [WQ_CNT_W-1:0]  wq_count;
  logic [SLOT_W-1:0]    wq_tail;
  logic                 wq_head_valid;
  logic [SLOT_W-1:0]    wq_head_slot;
  logic [BLOCK_W-1:0]   wq_head_block;
  logic [HASH_W-1:0]    wq_head_hash;
  logic [CLIENT_W-1:0]  wq_head_client;
  logic [MEM_TAG_W-1:0] wq_head_tag;
  logic                 wq_urgent_any;
  logic [DATA_W-1:0]    wq_issue_data;
  logic [STRB_W-1:0]    wq_issue_strb;
  logic                 drain;

  // read queues
  logic [RD_CLIENTS-1:0]              rd_push;
  logic [RD_CLIENTS-1:0]              rd_win_match;
  logic [RD_CLIENTS-1:0]              rd_dep;
  logic [RD_CLIENTS-1:0]              rd_dep_win;
  logic [RD_CLIENTS-1:0][SLOT_W-1:0]  rd_dep_slot;
  logic [RD_CLIENTS-1:0][BLOCK_W-1:0] probe_block;
  logic [RD_CLIENTS-1:0]              probe_mark;
  logic [RD_CLIENTS-1:0]              probe_hit;
  logic [RD_CLIENTS-1:0][SLOT_W-1:0]  probe_slot;
  logic [RD_CLIENTS-1:0]              rq_full;
  logic [RD_CLIENTS-1:0]              rq_head_valid;
  logic [RD_CLIENTS-1:0]              rq_head_dep;
  logic [RD_CLIENTS-1:0]              rq_any_dep_win;
  logic [RD_CLIENTS-1:0]              rq_war_hit;
  logic [RD_CLIENTS-1:0]              rq_pop;
  rd_req_t                            rq_head_req  [RD_CLIENTS];
  logic [HASH_W-1:0]                  rq_head_hash [RD_CLIENTS];

  // issue
  logic [RD_CLIENTS-1:0]   rd_elig;
  logic                    rd_can;
  logic                    rd_issue;
  logic [CLIENT_W-1:0]     rd_sel;
  logic [RD_SEL_W-1:0]     rd_idx;
  logic [CLIENT_W-1:0]     rd_rr;
  logic                    wr_issue;
  logic [WR_CLIENTS-1:0]   wr_from;
  logic [WR_CLIENTS-1:0]   wr_pick;
  logic [WR_CLIENTS-1:0]   wr_masked;
  logic [WR_CLIENTS-1:0]   wr_next;
  logic [WR_CLIENTS-1:0]   wr_from_next;
  logic [CLIENT_W-1:0]     wr_grant;
  logic [BLOCK_W-1:0]      wr_grant_block;
  logic [WR_CLIENTS-1:0][BLOCK_W-1:0] wr_blocks;
  logic                    wr_any;
  logic                    id_rd_valid;
  logic [ID_W-1:0]         id_rd;
  logic                    id_wr_valid;
  logic [ID_W-1:0]         id_wr;
  logic [IDS-1:0]          id_busy;

  // outstanding block table
  logic [OUT_CNT_W-1:0] rd_cnt [BUCKETS];
  logic [OUT_CNT_W-1:0] wr_cnt [BUCKETS];
  logic [BUCKETS-1:0]   rd_busy;
  logic [BUCKETS-1:0]   wr_busy;
  logic                 rd_note;
  logic [HASH_W-1:0]    rd_note_hash;
  logic                 wr_note;
  logic [HASH_W-1:0]    wr_note_hash;

  // AXI request registers
  logic                ar_valid;
  logic [ID_W-1:0]     ar_id;
  logic [BLOCK_W-1:0]  ar_block;
  logic [CLIENT_W-1:0] ar_client;
  logic                ws_valid;
  logic [ID_W-1:0]     ws_id;
  logic [BLOCK_W-1:0]  ws_block;
  logic [CLIENT_W-1:0] ws_client;
  logic                ws_move;
  logic                ws_free;
  logic                wo_aw;
  logic                wo_w;
  logic                wo_free;
  logic [ID_W-1:0]     wo_id;
  logic [BLOCK_W-1:0]  wo_block;
  logic [CLIENT_W-1:0] wo_client;
  logic [DATA_W-1:0]   wo_data;
  logic [STRB_W-1:0]   wo_strb;

  // responses
  logic                 r_valid;
  logic [ID_W-1:0]      r_id;
  logic [DATA_W-1:0]    r_data;
  logic                 r_err;
  logic                 r_poison;
  logic [META_W-1:0]    r_meta;
  logic [BLOCK_W-1:0]   r_block;
  logic [BLOCK_W-1:0]   b_block;
  logic [CLIENT_W-1:0]  r_client;
  logic [MEM_TAG_W-1:0] r_tag;
  logic [HASH_W-1:0]    r_hash;
  logic                 b_valid;
  logic [ID_W-1:0]      b_id;
  logic                 b_err;
  logic [META_W-1:0]    b_meta;
  logic [CLIENT_W-1:0]  b_client;
  logic [MEM_TAG_W-1:0] b_tag;
  logic [HASH_W-1:0]    b_hash;

  // Write clients are granted round robin, from the client after the last one
  // taken. The grant is registered and picked from the valids a cycle early, so
  // ready depends on no input. A client that drops its request after a take may
  // cost one idle cycle.
  function automatic logic [WR_CLIENTS-1:0] lowest_client(input logic [WR_CLIENTS-1:0] set);
    logic [WR_CLIENTS-1:0] pick;
    pick = '0;
    for (int c = WR_CLIENTS - 1; c >= 0; c--) begin
      if (set[c]) begin
        pick    = '0;
        pick[c] = 1'b1;
      end
    end
    return pick;
  endfunction

  always_comb begin
    wr_any    = |(wr_req_valid & wr_pick);
    wr_grant  = '0;
    wr_grant_block = '0;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_blocks[c] = wr_req[c].block;
      if (wr_pick[c]) begin
        wr_grant       = wr_grant | CLIENT_W'(c);
        wr_grant_block = wr_grant_block | wr_req[c].block;
      end
    end
    wr_from_next = wr_from;
    if (win_load && wr_any) begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        wr_from_next[c] = (CLIENT_W'(c) > wr_grant);
      end
    end
    wr_masked = wr_req_valid & wr_from_next;
    wr_next   = lowest_client((|wr_masked) ? wr_masked : wr_req_valid);
  end

  assign win_load = !win_valid || win_place;

  always_comb begin
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_req_ready[c] = win_load && wr_pick[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      wr_from   <= '1;
    end else begin
      wr_from <= wr_from_next;
      if (win_load) begin
        win_valid <= wr_any;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pick <= '0;
    end else begin
      wr_pick <= wr_next;
    end
  end

  always_ff @(posedge clk) begin
    if (win_load && wr_any) begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (wr_pick[c]) begin
          win_req <= wr_req[c];
        end
      end
      win_client <= wr_grant;
      win_hash   <= block_hash(wr_grant_block);
    end
  end

  // A write merges only into a queued write of its own client that no read of the
  // block has reached since it was queued; any other hit waits for that write to
  // issue, so a block never has two queued writes.
  assign win_merge = win_valid && win_mergeable;
  assign head_merge = win_merge && (win_slot == wq_head_slot);
  assign win_alloc = win_valid && !win_hit && !wq_full;
  assign win_place = win_merge || win_alloc;
  assign place_slot = win_alloc ? wq_tail : win_slot;
  // A repack holds its page lock until every one of its writes is acknowledged,
  // so its writes go ahead of reads rather than wait for a drain.
  assign place_urgent = (|rq_any_dep_win) || (|(rd_push & rd_win_match))
                        || (win_client == CLIENT_W'(WRC_REPACK));

  // read entry and its order against queued writes
  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_req_ready[c] = !rq_full[c];
      rd_push[c]      = rd_req_valid[c] && !rq_full[c];
      probe_block[c]  = rd_req[c].block;
      rd_win_match[c] = win_valid && (rd_req[c].block == win_req.block);
      rd_dep[c]       = 1'b0;
      rd_dep_win[c]   = 1'b0;
      rd_dep_slot[c]  = probe_slot[c];
      probe_mark[c]   = rd_push[c] && !rd_win_match[c];
      if (rd_win_match[c]) begin
        rd_dep[c]      = win_place;
        rd_dep_win[c]  = !win_place;
        rd_dep_slot[c] = place_slot;
      end else begin
        rd_dep[c] = probe_hit[c];
      end
    end
  end

  imc_mem_wq #(
    .CFG     (CFG),
    .PROBES  (RD_CLIENTS),
    .HASH_W  (HASH_W),
    .CLIENT_W(CLIENT_W),
    .CLIENTS (WR_CLIENTS),
    .wr_req_t(wr_req_t)
  ) u_wq (
    .clk           (clk),
    .rst_n         (rst_n),
    .probe_block   (probe_block),
    .probe_mark    (probe_mark),
    .probe_hit     (probe_hit),
    .probe_slot    (probe_slot),
    .win_block     (win_req.block),
    .load          (win_load && wr_any),
    .load_pick     (wr_pick),
    .load_blocks   (wr_blocks),
    .load_merges   (|(wr_pick & MERGE_CLIENTS)),
    .win_client    (win_client),
    .win_hit       (win_hit),
    .win_slot      (win_slot),
    .win_mergeable (win_mergeable),
    .head_hold     (head_yield),
    .alloc         (win_alloc),
    .merge         (win_merge),
    .merge_slot    (win_slot),
    .merge_tag     (merge_old_tag),
    .place_req     (win_req),
    .place_hash    (win_hash),
    .place_client  (win_client),
    .place_urgent  (place_urgent),
    .full          (wq_full),
    .count         (wq_count),
    .tail_slot     (wq_tail),
    .issue         (wr_issue),
    .head_valid    (wq_head_valid),
    .head_slot     (wq_head_slot),
    .head_block    (wq_head_block),
    .head_hash     (wq_head_hash),
    .head_client   (wq_head_client),
    .head_tag      (wq_head_tag),
    .urgent_any    (wq_urgent_any),
    .issue_data    (wq_issue_data),
    .issue_strb    (wq_issue_strb)
  );

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rq
    localparam int unsigned DEPTH = (c == RDC_HOST) ? CFG.mem_read_queue : CFG.local_queue;
    // only the host queue's count drives a credit
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(DEPTH+1)-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    imc_mem_rdq #(
      .DEPTH (DEPTH),
      .SLOT_W(SLOT_W),
      .HASH_W(HASH_W),
      .req_t (rd_req_t)
    ) u_rdq (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (rd_push[c]),
      .push_req     (rd_req[c]),
      .push_hash    (block_hash(rd_req[c].block)),
      .push_dep     (rd_dep[c]),
      .push_dep_slot(rd_dep_slot[c]),
      .push_dep_win (rd_dep_win[c]),
      .full         (rq_full[c]),
      .count        (count),
      .pop          (rq_pop[c]),
      .head_valid   (rq_head_valid[c]),
      .head_req     (rq_head_req[c]),
      .head_hash    (rq_head_hash[c]),
      .head_dep     (rq_head_dep[c]),
      .place        (win_place),
      .place_block  (win_req.block),
      .place_slot   (place_slot),
      .any_dep_win  (rq_any_dep_win[c]),
      .wq_issue     (wr_issue),
      .wq_issue_slot(wq_head_slot),
      .war_slot     (wq_head_slot),
      .war_hit      (rq_war_hit[c])
    );

    if (c == RDC_HOST) begin : g_credit
      assign hostrd_credit = (count <= $bits(count)'(HOST_Q - HOST_Q / 2));
    end
  end

  // read issue, round robin over the queue heads
  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_elig[c] = rq_head_valid[c] && !rq_head_dep[c] && !wr_busy[rq_head_hash[c]];
    end
  end

  always_comb begin
    rd_sel = '0;
    for (int k = RD_CLIENTS - 1; k >= 0; k--) begin
      if (rd_elig[RD_SEL_W'(rotate(rd_rr, (CLIENT_W + 1)'(k), (CLIENT_W + 1)'(RD_CLIENTS)))]) begin
        rd_sel = rotate(rd_rr, (CLIENT_W + 1)'(k), (CLIENT_W + 1)'(RD_CLIENTS));
      end
    end
  end

  assign rd_idx   = RD_SEL_W'(rd_sel);
  assign rd_can   = (!ar_valid || m_axi_arready) && id_rd_valid;
  assign rd_issue = rd_can && (|rd_elig);

  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rq_pop[c] = rd_issue && (rd_sel == CLIENT_W'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      rd_rr    <= '0;
    end else begin
      if (rd_issue) begin
        ar_valid <= 1'b1;
        rd_rr    <= (rd_sel == CLIENT_W'(RD_CLIENTS - 1)) ? '0 : rd_sel + 1'b1;
      end else if (m_axi_arready) begin
        ar_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      ar_id     <= id_rd;
      ar_block  <= rq_head_req[rd_idx].block;
      ar_client <= rd_sel;
    end
  end

  // write issue: in queue order, when draining, urgent or no read goes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain <= 1'b0;
    end else if (wq_full || ({1'b0, wq_count} >= regs.wq_high)) begin
      drain <= 1'b1;
    end else if ({1'b0, wq_count} <= regs.wq_low) begin
      drain <= 1'b0;
    end
  end

  // A merge into the head slot holds its issue for the cycle, and the next cycle
  // goes to the issue, so a stream of merges cannot hold the head forever.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_yield <= 1'b0;
    end else begin
      head_yield <= head_merge;
    end
  end

  assign wr_issue = wq_head_valid && !(|rq_war_hit) && !rd_busy[wq_head_hash]
                    && !wr_busy[wq_head_hash] && id_wr_valid && ws_free && !head_merge
                    && (drain || wq_urgent_any || !rd_issue);

  assign wo_free = (!wo_aw || m_axi_awready) && (!wo_w || m_axi_wready);
  assign ws_move = ws_valid && wo_free;
  assign ws_free = !ws_valid || ws_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_valid <= 1'b0;
      wo_aw    <= 1'b0;
      wo_w     <= 1'b0;
    end else begin
      if (ws_free) begin
        ws_valid <= wr_issue;
      end
      if (ws_move) begin
        wo_aw <= 1'b1;
        wo_w  <= 1'b1;
      end else begin
        if (m_axi_awready) begin
          wo_aw <= 1'b0;
        end
        if (m_axi_wready) begin
          wo_w <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_issue) begin
      ws_id     <= id_wr;
      ws_block  <= wq_head_block;
      ws_client <= wq_head_client;
    end
    if (ws_move) begin
      wo_id     <= ws_id;
      wo_block  <= ws_block;
      wo_client <= ws_client;
      wo_data   <= wq_issue_data;
      wo_strb   <= wq_issue_strb;
    end
  end

  imc_mem_ids #(
    .IDS (IDS),
    .ID_W(ID_W)
  ) u_ids (
    .clk      (clk),
    .rst_n    (rst_n),
    .rd_take  (rd_issue),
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

  // Outstanding blocks are counted per hash bucket, reads and writes apart. A
  // transaction counts from its issue decision until a cycle after its response,
  // so a bucket shared by two blocks only delays, and never reorders. The issue is
  // noted in a register and counted a cycle later to keep the counters off the
  // issue path, and the note itself marks its bucket busy meanwhile.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_note <= 1'b0;
      wr_note <= 1'b0;
    end else begin
      rd_note <= rd_issue;
      wr_note <= wr_issue;
    end
  end

  always_ff @(posedge clk) begin
    rd_note_hash <= rq_head_hash[rd_idx];
    wr_note_hash <= wq_head_hash;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < BUCKETS; h++) begin
        rd_cnt[h] <= '0;
        wr_cnt[h] <= '0;
      end
    end else begin
      for (int h = 0; h < BUCKETS; h++) begin
        case ({rd_note && (rd_note_hash == HASH_W'(h)), r_valid && (r_hash == HASH_W'(h))})
          2'b10:   rd_cnt[h] <= rd_cnt[h] + 1'b1;
          2'b01:   rd_cnt[h] <= rd_cnt[h] - 1'b1;
          default: rd_cnt[h] <= rd_cnt[h];
        endcase
        case ({wr_note && (wr_note_hash == HASH_W'(h)), b_valid && (b_hash == HASH_W'(h))})
          2'b10:   wr_cnt[h] <= wr_cnt[h] + 1'b1;
          2'b01:   wr_cnt[h] <= wr_cnt[h] - 1'b1;
          default: wr_cnt[h] <= wr_cnt[h];
        endcase
      end
    end
  end

  always_comb begin
    for (int h = 0; h < BUCKETS; h++) begin
      rd_busy[h] = (rd_cnt[h] != '0) || (rd_note && (rd_note_hash == HASH_W'(h)));
      wr_busy[h] = (wr_cnt[h] != '0) || (wr_note && (wr_note_hash == HASH_W'(h)));
    end
  end

  // owner of each ID
  imc_ram_1r1w #(
    .DEPTH(IDS),
    .WIDTH(META_W)
  ) u_rd_meta (
    .clk  (clk),
    .we   (rd_issue),
    .waddr(id_rd),
    .wdata({rd_sel, rq_head_req[rd_idx].tag, rq_head_hash[rd_idx], rq_head_req[rd_idx].block}),
    .re   (r_take),
    .raddr(m_axi_rid),
    .rdata(r_meta)
  );

  imc_ram_1r1w #(
    .DEPTH(IDS),
    .WIDTH(META_W)
  ) u_wr_meta (
    .clk  (clk),
    .we   (wr_issue),
    .waddr(id_wr),
    .wdata({wq_head_client, wq_head_tag, wq_head_hash, wq_head_block}),
    .re   (b_take),
    .raddr(m_axi_bid),
    .rdata(b_meta)
  );

  assign {r_client, r_tag, r_hash, r_block} = r_meta;
  assign {b_client, b_tag, b_hash, b_block} = b_meta;

  // A merged write takes the newer request's tag, so the absorbed request is
  // acknowledged here; its data reaches DRAM with the newer one's.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_merged_valid <= '0;
    end else begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        wr_merged_valid[c] <= win_merge && (win_client == CLIENT_W'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_merge) begin
      wr_merged_tag <= merge_old_tag;
    end
  end

  // response capture; the response channels open only once reset has ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_open <= 1'b0;
      r_valid   <= 1'b0;
      b_valid   <= 1'b0;
    end else begin
      resp_open <= 1'b1;
      r_valid   <= r_take;
      b_valid   <= b_take;
    end
  end

  assign r_take = m_axi_rvalid && resp_open;
  assign b_take = m_axi_bvalid && resp_open;

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_id     <= m_axi_rid;
      r_data   <= m_axi_rdata;
      r_err    <= (m_axi_rresp != 2'b00) || m_axi_ruser;
      r_poison <= m_axi_ruser;
    end
    if (b_take) begin
      b_id  <= m_axi_bid;
      b_err <= (m_axi_bresp != 2'b00);
    end
  end

  // responses to their own client
  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_resp_valid[c] = r_valid && (r_client == CLIENT_W'(c));
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_resp_valid[c] = b_valid && (b_client == CLIENT_W'(c));
    end
    rd_resp        = '0;
    rd_resp.tag    = r_tag;
    rd_resp.data   = r_data;
    rd_resp.err    = r_err;
    rd_resp.poison = r_poison;
    wr_resp        = '0;
    wr_resp.tag    = b_tag;
    wr_resp.err    = b_err;
  end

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
  assign m_axi_rready  = resp_open;
  assign m_axi_bready  = resp_open;

  // events
  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      ev_rd_beat[c] = ar_valid && m_axi_arready && (ar_client == CLIENT_W'(c));
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      ev_wr_beat[c] = wo_w && m_axi_wready && (wo_client == CLIENT_W'(c));
    end
  end

  assign ev_rd_err = r_valid && r_err;
  assign ev_wr_err = b_valid && b_err;
  assign ev_rd_err_block = r_block;
  assign ev_wr_err_block = b_block;

  // only the watermarks are used here
  /* verilator lint_off UNUSEDSIGNAL */
  regs_t regs_unused;
  assign regs_unused = regs;
  /* verilator lint_on UNUSEDSIGNAL */

  // checks
  a_host_never_full: assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid[RDC_HOST] |-> !rq_full[RDC_HOST]);
  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_arvalid && !m_axi_arready) |=> (m_axi_arvalid && $stable(m_axi_arid) && $stable(m_axi_araddr)));
  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_awvalid && !m_axi_awready) |=> (m_axi_awvalid && $stable(m_axi_awid) && $stable(m_axi_awaddr)));
  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
    (m_axi_wvalid && !m_axi_wready) |=> (m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wstrb)));
  a_rlast: assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rlast);
  a_rid_known: assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> id_busy[m_axi_rid]);
  a_bid_known: assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> id_busy[m_axi_bid]);
  a_rd_cnt_floor: assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> (rd_cnt[r_hash] != '0));
  a_wr_cnt_floor: assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> (wr_cnt[b_hash] != '0));
  a_rd_resp_one: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_resp_valid));
  a_wr_resp_one: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_resp_valid));
  a_rd_resp_owner: assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> (r_client < CLIENT_W'(RD_CLIENTS)));
  a_wr_resp_owner: assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> (b_client < CLIENT_W'(WR_CLIENTS)));
  a_no_rw_same_block: assert property (@(posedge clk) disable iff (!rst_n)
    (rd_issue && wr_issue) |-> (rq_head_req[rd_idx].block != wq_head_block));

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr_check
    a_wr_req_held: assert property (@(posedge clk) disable iff (!rst_n)
      (wr_req_valid[c] && !wr_req_ready[c]) |=> wr_req_valid[c]);
  end

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd_check
    if (c != RDC_HOST) begin : g_held
      a_rd_req_held: assert property (@(posedge clk) disable iff (!rst_n)
        (rd_req_valid[c] && !rd_req_ready[c]) |=> rd_req_valid[c]);
    end
  end

endmodule

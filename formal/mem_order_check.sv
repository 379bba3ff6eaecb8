// the proof starts from the declared values of the checker's registers
/* verilator lint_off PROCASSINIT */
module mem_order_check #(
  parameter int unsigned ACTIVE_RD = 2,
  parameter int unsigned ACTIVE_WR = 2
) (
  input logic       clk,
  input logic [3:0] rd_want,
  input logic [4:0] host_line_init,
  input logic [3:0] rd_pick,
  input logic [4:0] wr_want,
  input logic [4:0] wr_pick,
  input logic       arready,
  input logic       awready,
  input logic       wready,
  input logic       want_r,
  input logic [1:0] r_pick,
  input logic       want_b,
  input logic [1:0] b_pick,
  input logic       track_rd,
  input logic       tr_client,
  input logic       track_wr
);

  localparam int unsigned BLOCK_W = 32;
  localparam int unsigned RD_CLIENTS = 4;
  localparam int unsigned WR_CLIENTS = 5;
  localparam int unsigned IDS = 4;
  localparam int unsigned HOST = 0;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Two free blocks, which may be equal or share a hash bucket. Only their
  // four low bits are free: the port compares whole blocks and hashes the low
  // bits, so two 4-bit values take every relation that two blocks can have,
  // and the constant high bits keep the compares small for the solver.
  logic [3:0]         low_a;
  logic [3:0]         low_b;
  logic [BLOCK_W-1:0] block_a;
  logic [BLOCK_W-1:0] block_b;

  always_ff @(posedge clk) begin
    low_a <= low_a;
    low_b <= low_b;
  end

  assign block_a = BLOCK_W'(low_a);
  assign block_b = BLOCK_W'(low_b);

  // Clients hold a request until it is taken, except the host, which has no
  // ready and sends a read only in a cycle that sees the credit. Two read and
  // two write clients take part, which keeps the arbiters busy.
  logic [RD_CLIENTS-1:0] rd_held = '0;
  logic [RD_CLIENTS-1:0] rd_sel;
  logic [WR_CLIENTS-1:0] wr_held = '0;
  logic [WR_CLIENTS-1:0] wr_sel;
  logic [RD_CLIENTS-1:0] rd_req_valid;
  logic [RD_CLIENTS-1:0][BLOCK_W-1:0] rd_req_block;
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic                  host_issue;
  logic                  host_arrive;
  logic [4:0]            host_line;
  logic                  hostrd_credit;
  logic [WR_CLIENTS-1:0] wr_req_valid;
  logic [WR_CLIENTS-1:0][BLOCK_W-1:0] wr_req_block;
  logic [WR_CLIENTS-1:0] wr_req_ready;

  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_req_valid[c] = rst_n && (rd_held[c] || rd_want[c]) && (c < ACTIVE_RD);
      rd_req_block[c] = (rd_held[c] ? rd_sel[c] : rd_pick[c]) ? block_b : block_a;
    end
    host_issue = rst_n && rd_want[HOST] && hostrd_credit;
    rd_req_valid[HOST] = rst_n && host_arrive;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_req_valid[c] = rst_n && (wr_held[c] || wr_want[c]) && (c < ACTIVE_WR);
      wr_req_block[c] = (wr_held[c] ? wr_sel[c] : wr_pick[c]) ? block_b : block_a;
    end
  end

  // One read and one write, picked by free inputs, are tracked from their
  // request handshake. Every request carries in its tag its block and whether
  // it was accepted after the tracked ones (a read and a write accepted in one
  // cycle are ordered read first).
  localparam int unsigned SEL = 0;
  localparam int unsigned YOUNG = 1;
  localparam int unsigned MINE = 2;
  localparam int unsigned YOUNG_W = 3;
  localparam int unsigned CNT_W = 4;

  logic [1:0]             tr_state = '0;
  logic                   tr_sel;
  logic [1:0]             tw_state = '0;
  logic                   tw_sel;
  logic [RD_CLIENTS-1:0]  tr_fire;
  logic                   tw_fire;
  logic [RD_CLIENTS-1:0][3:0] rd_req_tag;
  logic [WR_CLIENTS-1:0][3:0] wr_req_tag;
  logic                   rd_done;
  logic [3:0]             rd_done_tag;
  logic                   wr_done;
  logic [3:0]             wr_done_tag;
  logic                   wr_absorbed;
  logic [3:0]             wr_absorbed_tag;

  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      tr_fire[c] = (tr_state == 2'd0) && track_rd && (c == int'(tr_client)) && rd_req_valid[c]
                   && rd_req_ready[c];
      rd_req_tag[c] = '0;
      rd_req_tag[c][SEL] = rd_held[c] ? rd_sel[c] : rd_pick[c];
      rd_req_tag[c][YOUNG] = (tw_state != 2'd0);
      rd_req_tag[c][MINE] = (tr_state == 2'd0) && track_rd && (c == int'(tr_client));
    end
    tw_fire = (tw_state == 2'd0) && track_wr && ((wr_req_valid & wr_req_ready) != '0);
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_req_tag[c] = '0;
      wr_req_tag[c][SEL] = wr_held[c] ? wr_sel[c] : wr_pick[c];
      wr_req_tag[c][YOUNG] = (tr_state != 2'd0) || (tr_fire != '0);
      wr_req_tag[c][MINE] = (tw_state == 2'd0) && track_wr;
      wr_req_tag[c][YOUNG_W] = (tw_state != 2'd0);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_held[c] <= rd_req_valid[c] && !rd_req_ready[c] && (c != HOST);
      if (!rd_held[c]) begin
        rd_sel[c] <= rd_pick[c];
      end
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_held[c] <= wr_req_valid[c] && !wr_req_ready[c];
      if (!wr_held[c]) begin
        wr_sel[c] <= wr_pick[c];
      end
    end
  end

  logic               arvalid;
  logic [1:0]         arid;
  logic [BLOCK_W-1:0] ar_block;
  logic               awvalid;
  logic [1:0]         awid;
  logic [BLOCK_W-1:0] aw_block;
  logic               wvalid;
  logic               bvalid;
  logic               bready;
  logic               rvalid;
  logic               rready;
  logic [IDS-1:0]     ids_busy;
  logic [1:0]         ids_rd_valid;
  logic [1:0][1:0]    ids_rd_id;
  logic [1:0]         ids_wr_valid;
  logic [1:0][1:0]    ids_wr_id;
  logic [IDS-1:0]     tab_rd_out;
  logic [IDS-1:0]     tab_wr_out;
  logic               tab_rd_pend;
  logic [1:0]         tab_rd_pend_id;
  logic               tab_wr_pend;
  logic [1:0]         tab_wr_pend_id;
  logic               send_valid;
  logic [1:0]         send_id;
  logic               r_taken;
  logic [1:0]         r_taken_id;
  logic               b_taken;
  logic [1:0]         b_taken_id;
  logic [IDS-1:0]     taken_onehot;
  logic [IDS-1:0][BLOCK_W-1:0] tab_block;
  logic [BLOCK_W-1:0] tab_rd_pend_block;
  logic [BLOCK_W-1:0] tab_wr_pend_block;
  logic [BLOCK_W-1:0] send_block;
  logic [3:0]         wq_valid;
  logic [3:0]         wq_picked;
  logic [2:0]         wq_count;
  logic               wq_alloc_ready;
  logic [1:0]         wq_alloc_slot;
  logic [3:0]         wq_alloc_onehot;
  logic [2:0]         wq_count_up;
  logic [2:0]         wq_count_down;
  logic [2:0]         wr_stage_valid;
  logic [2:0][1:0]    wr_stage_slot;
  logic [RD_CLIENTS-1:0][7:0] rq_valid;
  logic [RD_CLIENTS-1:0][7:0] rq_level;
  logic [RD_CLIENTS-1:0][7:0] rq_picked;
  logic [2:0]         rd_rr;
  logic               rc_valid;
  logic [2:0]         rc_client;
  logic [2:0]         rc_idx;
  logic [3:0][BLOCK_W-1:0] wq_block;
  logic [1:0]         wr_stage_block_valid;
  logic [1:0][BLOCK_W-1:0] wr_stage_block;
  logic [IDS-1:0][BLOCK_W-1:0] wr_owner_block;
  logic [BLOCK_W-1:0] b_taken_block;
  logic [3:0][3:0]    filter_count;
  logic [3:0]         filter_busy;
  logic               filter_add;
  logic [1:0]         filter_add_bucket;
  logic               filter_remove;
  logic [1:0]         filter_remove_bucket;
  logic [3:0]         wq_chained;
  logic [3:0][1:0]    wq_prev;
  logic [3:0]         wq_last;
  logic [3:0]         wq_win_match;
  logic               win_valid;
  logic [BLOCK_W-1:0] win_block;
  logic               check_hit;
  logic [WR_CLIENTS-1:0] load_pick;

  // memory: answers only what it holds
  logic [IDS-1:0]              rd_out = '0;
  logic [IDS-1:0][BLOCK_W-1:0] rd_blk;
  logic [IDS-1:0]              aw_seen = '0;
  logic [IDS-1:0]              w_seen = '0;
  logic [IDS-1:0][BLOCK_W-1:0] wr_blk;

  assign rvalid = rst_n && want_r && rd_out[r_pick] && rready;
  assign bvalid = rst_n && want_b && aw_seen[b_pick] && w_seen[b_pick] && bready;

  mem_order_core u_core (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_req_valid(rd_req_valid),
    .rd_req_block(rd_req_block),
    .rd_req_tag  (rd_req_tag),
    .rd_req_ready(rd_req_ready),
    .host_issue  (host_issue),
    .host_line_init(host_line_init),
    .host_arrive (host_arrive),
    .host_line   (host_line),
    .hostrd_credit(hostrd_credit),
    .wr_req_valid(wr_req_valid),
    .wr_req_block(wr_req_block),
    .wr_req_tag  (wr_req_tag),
    .wr_req_ready(wr_req_ready),
    .rd_done     (rd_done),
    .rd_done_tag (rd_done_tag),
    .wr_done     (wr_done),
    .wr_done_tag (wr_done_tag),
    .wr_absorbed (wr_absorbed),
    .wr_absorbed_tag(wr_absorbed_tag),
    .arvalid     (arvalid),
    .arready     (arready),
    .arid        (arid),
    .ar_block    (ar_block),
    .awvalid     (awvalid),
    .awready     (awready),
    .awid        (awid),
    .aw_block    (aw_block),
    .wvalid      (wvalid),
    .wready      (wready),
    .bvalid      (bvalid),
    .bid         (b_pick),
    .bready      (bready),
    .rvalid      (rvalid),
    .rid         (r_pick),
    .rready      (rready),
    .ids_busy    (ids_busy),
    .ids_rd_valid(ids_rd_valid),
    .ids_rd_id   (ids_rd_id),
    .ids_wr_valid(ids_wr_valid),
    .ids_wr_id   (ids_wr_id),
    .tab_rd_out  (tab_rd_out),
    .tab_wr_out  (tab_wr_out),
    .tab_rd_pend (tab_rd_pend),
    .tab_rd_pend_id(tab_rd_pend_id),
    .tab_wr_pend (tab_wr_pend),
    .tab_wr_pend_id(tab_wr_pend_id),
    .send_valid  (send_valid),
    .send_id     (send_id),
    .r_taken     (r_taken),
    .r_taken_id  (r_taken_id),
    .b_taken     (b_taken),
    .b_taken_id  (b_taken_id),
    .taken_onehot(taken_onehot),
    .tab_block   (tab_block),
    .tab_rd_pend_block(tab_rd_pend_block),
    .tab_wr_pend_block(tab_wr_pend_block),
    .send_block  (send_block),
    .wq_valid    (wq_valid),
    .wq_picked   (wq_picked),
    .wq_count    (wq_count),
    .wq_alloc_ready(wq_alloc_ready),
    .wq_alloc_slot(wq_alloc_slot),
    .wq_alloc_onehot(wq_alloc_onehot),
    .wq_count_up (wq_count_up),
    .wq_count_down(wq_count_down),
    .wr_stage_valid(wr_stage_valid),
    .wr_stage_slot(wr_stage_slot),
    .rq_valid    (rq_valid),
    .rq_level    (rq_level),
    .rq_picked   (rq_picked),
    .rd_rr       (rd_rr),
    .rc_valid    (rc_valid),
    .rc_client   (rc_client),
    .rc_idx      (rc_idx),
    .wq_block    (wq_block),
    .wr_stage_block_valid(wr_stage_block_valid),
    .wr_stage_block(wr_stage_block),
    .wr_owner_block(wr_owner_block),
    .b_taken_block(b_taken_block),
    .filter_count(filter_count),
    .filter_busy (filter_busy),
    .filter_add  (filter_add),
    .filter_add_bucket(filter_add_bucket),
    .filter_remove(filter_remove),
    .filter_remove_bucket(filter_remove_bucket),
    .wq_chained  (wq_chained),
    .wq_prev     (wq_prev),
    .wq_last     (wq_last),
    .wq_win_match(wq_win_match),
    .win_valid   (win_valid),
    .win_block   (win_block),
    .check_hit   (check_hit),
    .load_pick   (load_pick)
  );

  logic ar_fire;
  logic aw_fire;
  logic w_fire;

  assign ar_fire = arvalid && arready;
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_out <= '0;
      aw_seen <= '0;
      w_seen <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (ar_fire && (arid == 2'(i))) begin
          rd_out[i] <= 1'b1;
          rd_blk[i] <= ar_block;
        end else if (rvalid && (r_pick == 2'(i))) begin
          rd_out[i] <= 1'b0;
        end
        if (bvalid && (b_pick == 2'(i))) begin
          aw_seen[i] <= 1'b0;
          w_seen[i] <= 1'b0;
        end else begin
          if (aw_fire && (awid == 2'(i))) begin
            aw_seen[i] <= 1'b1;
          end
          if (w_fire && (awid == 2'(i))) begin
            w_seen[i] <= 1'b1;
          end
        end
        if ((aw_fire || w_fire) && (awid == 2'(i))) begin
          wr_blk[i] <= aw_block;
        end
      end
    end
  end

  // transactions in flight: shown on the channel or sent and not answered
  logic rd_conflict;
  logic wr_rd_conflict;
  logic wr_wr_conflict;
  logic ar_id_busy;
  logic aw_id_busy;

  always_comb begin
    rd_conflict = awvalid && (aw_block == ar_block);
    wr_rd_conflict = arvalid && (ar_block == aw_block);
    wr_wr_conflict = 1'b0;
    ar_id_busy = rd_out[arid] || aw_seen[arid] || w_seen[arid];
    aw_id_busy = rd_out[awid] || aw_seen[awid];
    for (int i = 0; i < IDS; i++) begin
      if ((aw_seen[i] || w_seen[i]) && (wr_blk[i] == ar_block)) begin
        rd_conflict = 1'b1;
      end
      if (rd_out[i] && (rd_blk[i] == aw_block)) begin
        wr_rd_conflict = 1'b1;
      end
      if ((aw_seen[i] || w_seen[i]) && (awid != 2'(i)) && (wr_blk[i] == aw_block)) begin
        wr_wr_conflict = 1'b1;
      end
    end
  end

  a_read_after_write: assert property (@(posedge clk) !rst_n || !ar_fire || !rd_conflict);

  a_write_after_read: assert property (@(posedge clk) !rst_n || !aw_fire || !wr_rd_conflict);

  a_write_after_write: assert property (@(posedge clk) !rst_n || !aw_fire || !wr_wr_conflict);

  a_ar_id_free: assert property (@(posedge clk) !rst_n || !ar_fire || !ar_id_busy);

  a_aw_id_free: assert property (@(posedge clk) !rst_n || !aw_fire || !aw_id_busy);

  // Where each ID is: ready in the ID unit (two per side), issued and in the
  // table, which it enters through the pending register, or free. An issued
  // read sits in the AR register, in memory or in the R capture register, and
  // an issued write in the send register, the AW and W registers (with memory
  // holding the half already taken), in memory or in the B capture register.
  logic [IDS-1:0] id_owner_ok;
  logic [IDS-1:0] id_read_ok;
  logic [IDS-1:0] id_write_ok;
  logic [IDS-1:0] id_block_ok;

  always_comb begin
    for (int i = 0; i < IDS; i++) begin
      logic [7:0] owner;
      logic       rd_fly;
      logic       wr_fly;
      logic       at_ar;
      logic       at_r;
      logic       at_send;
      logic       at_aw;
      logic       at_mem;
      logic       at_b;
      logic [BLOCK_W-1:0] blk;
      owner[0] = ids_rd_valid[0] && (ids_rd_id[0] == 2'(i));
      owner[1] = ids_rd_valid[1] && (ids_rd_id[1] == 2'(i));
      owner[2] = ids_wr_valid[0] && (ids_wr_id[0] == 2'(i));
      owner[3] = ids_wr_valid[1] && (ids_wr_id[1] == 2'(i));
      owner[4] = tab_rd_pend && (tab_rd_pend_id == 2'(i));
      owner[5] = tab_rd_out[i];
      owner[6] = tab_wr_pend && (tab_wr_pend_id == 2'(i));
      owner[7] = tab_wr_out[i];
      rd_fly = owner[4] || owner[5];
      wr_fly = owner[6] || owner[7];
      id_owner_ok[i] = ($countones(owner) <= 1) && (ids_busy[i] == (owner != '0));
      at_ar = arvalid && (arid == 2'(i));
      at_r = r_taken && (r_taken_id == 2'(i));
      id_read_ok[i] = (rd_fly == (at_ar || rd_out[i] || at_r)) && ($countones({at_ar, rd_out[i], at_r}) <= 1)
                      && (!owner[4] || at_ar) && (!(rd_out[i] || at_r) || owner[5]);
      at_send = send_valid && (send_id == 2'(i));
      at_aw = (awvalid || wvalid) && (awid == 2'(i));
      at_mem = aw_seen[i] || w_seen[i];
      at_b = b_taken && (b_taken_id == 2'(i));
      id_write_ok[i] = (wr_fly == (at_send || at_aw || at_mem || at_b))
                       && ($countones({at_send, at_aw || at_mem, at_b}) <= 1)
                       && (!at_aw || ((aw_seen[i] != awvalid) && (w_seen[i] != wvalid)))
                       && (at_aw || !at_mem || (aw_seen[i] && w_seen[i]))
                       && (!owner[6] || at_send) && (!(at_aw || at_mem || at_b) || owner[7]);
      blk = owner[4] ? tab_rd_pend_block : (owner[6] ? tab_wr_pend_block : tab_block[i]);
      id_block_ok[i] = (!at_ar || (blk == ar_block)) && (!rd_out[i] || (blk == rd_blk[i]))
                       && (!at_send || (blk == send_block)) && (!at_aw || (blk == aw_block))
                       && (!at_mem || (blk == wr_blk[i]))
                       && (!wr_fly || (wr_owner_block[i] == blk)) && (!at_b || (b_taken_block == blk));
    end
  end

  a_id_owner: assert property (@(posedge clk) !rst_n || (id_owner_ok == '1));

  a_id_spare: assert property (@(posedge clk) !rst_n || ((!ids_rd_valid[1] || ids_rd_valid[0])
                                                          && (!ids_wr_valid[1] || ids_wr_valid[0])));

  a_id_read: assert property (@(posedge clk) !rst_n || (id_read_ok == '1));

  a_id_write: assert property (@(posedge clk) !rst_n || (id_write_ok == '1));

  a_id_block: assert property (@(posedge clk) !rst_n || (id_block_ok == '1));

  a_id_taken: assert property (@(posedge clk) !rst_n
    || (taken_onehot == ((r_taken ? (IDS'(1) << r_taken_id) : '0) | (b_taken ? (IDS'(1) << b_taken_id) : '0))));

  // The write queue's count and its neighbours follow the valid slots, and
  // the slot kept for the next allocation is free.
  a_wq_count: assert property (@(posedge clk) !rst_n
    || ((wq_count == 3'($countones(wq_valid))) && (wq_count_up == wq_count + 3'd1)
        && (wq_count_down == wq_count - 3'd1)
        && (wq_alloc_onehot == ({3'b0, wq_alloc_ready} << wq_alloc_slot))
        && (!wq_alloc_ready || !wq_valid[wq_alloc_slot])));

  // a picked slot is valid and sits in exactly one of fetch, probe and check
  logic [3:0] wq_staged;

  always_comb begin
    wq_staged = '0;
    for (int k = 0; k < 3; k++) begin
      if (wr_stage_valid[k]) begin
        wq_staged[wr_stage_slot[k]] = 1'b1;
      end
    end
  end

  a_wq_picked: assert property (@(posedge clk) !rst_n
    || ((wq_picked == wq_staged) && ((wq_picked & ~wq_valid) == '0)
        && (3'($countones(wq_picked)) == 3'($countones(wr_stage_valid)))));

  // A write in the probe or check stage carries its slot's block. Each
  // filter bucket counts the queued and issued writes of its blocks, with the
  // allocation and the B still pending in its registers.
  logic [1:0]       wr_stage_ok;
  logic [3:0]       filter_ok;

  function automatic logic [1:0] bucket_of(input logic [BLOCK_W-1:0] block);
    return block[1:0] ^ block[3:2];
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      wr_stage_ok[k] = !wr_stage_block_valid[k] || (wr_stage_block[k] == wq_block[wr_stage_slot[k + 1]]);
    end
    for (int b = 0; b < 4; b++) begin
      logic [4:0] held;
      logic [4:0] counted;
      held = '0;
      for (int s = 0; s < 4; s++) begin
        held = held + 5'(wq_valid[s] && (bucket_of(wq_block[s]) == 2'(b)));
      end
      for (int i = 0; i < IDS; i++) begin
        logic [BLOCK_W-1:0] blk;
        blk = (tab_wr_pend && (tab_wr_pend_id == 2'(i))) ? tab_wr_pend_block : tab_block[i];
        held = held + 5'((tab_wr_out[i] || (tab_wr_pend && (tab_wr_pend_id == 2'(i))))
                         && (bucket_of(blk) == 2'(b)));
      end
      counted = 5'(filter_count[b]) + 5'(filter_add && (filter_add_bucket == 2'(b)))
                - 5'(filter_remove && (filter_remove_bucket == 2'(b)));
      filter_ok[b] = (counted == held) && (filter_busy[b] == (filter_count[b] != '0));
    end
  end

  a_wr_stage_block: assert property (@(posedge clk) !rst_n || (wr_stage_ok == '1));

  a_filter_count: assert property (@(posedge clk) !rst_n || (filter_ok == '1));

  // Write chains. The valid slots of one block form one chain: one slot heads
  // it unchained, every other slot is chained behind a valid slot of the
  // block that has no other follower, and the youngest carries the last
  // flag. The entry stage's match register finds the youngest slot of its
  // block. A picked slot heads its chain.
  logic [3:0] chain_ok;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      logic [2:0] heads;
      logic [2:0] lasts;
      logic [2:0] same;
      heads = '0;
      lasts = '0;
      same = '0;
      for (int t = 0; t < 4; t++) begin
        if (wq_valid[t] && (wq_block[t] == wq_block[s])) begin
          same = same + 3'd1;
          heads = heads + 3'(!wq_chained[t]);
          lasts = lasts + 3'(wq_last[t]);
        end
      end
      // three steps back along the chain reach its head, so it has no loop
      chain_ok[s] = !wq_valid[s] || !wq_chained[s] || !wq_chained[wq_prev[s]]
                    || !wq_chained[wq_prev[wq_prev[s]]] || !wq_chained[wq_prev[wq_prev[wq_prev[s]]]];
      chain_ok[s] = chain_ok[s] && (!wq_valid[s]
                    || ((heads == 3'd1) && (lasts == 3'd1)
                        && (!wq_chained[s] || (wq_valid[wq_prev[s]] && (wq_prev[s] != 2'(s))
                                               && (wq_block[wq_prev[s]] == wq_block[s])
                                               && !wq_last[wq_prev[s]]))
                        && (!wq_last[s] || wq_chained[s] || (same == 3'd1))
                        && (!wq_picked[s] || !wq_chained[s])
                        && (!win_valid || (wq_block[s] != win_block) || !wq_last[s] || wq_win_match[s])));
      for (int t = 0; t < 4; t++) begin
        if ((t != s) && wq_valid[s] && wq_valid[t] && wq_chained[s] && wq_chained[t] && (wq_prev[s] == wq_prev[t])) begin
          chain_ok[s] = 1'b0;
        end
      end
      if (!wq_valid[s] && wq_last[s]) begin
        chain_ok[s] = 1'b0;
      end
      if (win_valid && wq_win_match[s] && wq_valid[s] && (wq_block[s] != win_block)) begin
        chain_ok[s] = 1'b0;
      end
    end
  end

  a_wq_chain: assert property (@(posedge clk) !rst_n || ((chain_ok == '1) && ($countones(load_pick) <= 1)));

  // A write in the check stage that met no ID meets no issued write of its
  // block, and no two issued writes share a block.
  logic wr_fly_ok;

  always_comb begin
    wr_fly_ok = 1'b1;
    for (int i = 0; i < IDS; i++) begin
      logic               fly_i;
      logic [BLOCK_W-1:0] blk_i;
      fly_i = tab_wr_out[i] || (tab_wr_pend && (tab_wr_pend_id == 2'(i)));
      blk_i = (tab_wr_pend && (tab_wr_pend_id == 2'(i))) ? tab_wr_pend_block : tab_block[i];
      if (fly_i && wr_stage_block_valid[1] && !check_hit && (blk_i == wr_stage_block[1])
          && !(taken_onehot[i])) begin
        wr_fly_ok = 1'b0;
      end
      for (int j = 0; j < IDS; j++) begin
        logic               fly_j;
        logic [BLOCK_W-1:0] blk_j;
        fly_j = tab_wr_out[j] || (tab_wr_pend && (tab_wr_pend_id == 2'(j)));
        blk_j = (tab_wr_pend && (tab_wr_pend_id == 2'(j))) ? tab_wr_pend_block : tab_block[j];
        if ((i != j) && fly_i && fly_j && (blk_i == blk_j)) begin
          wr_fly_ok = 1'b0;
        end
      end
    end
  end

  a_wr_fly: assert property (@(posedge clk) !rst_n || wr_fly_ok);

  // Each read queue's fill level is a thermometer of its valid entries. The
  // one picked entry of all queues is the valid entry in the read check stage.
  logic [RD_CLIENTS-1:0] rq_level_ok;

  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rq_level_ok[c] = (rq_level[c] == ~(8'hff << $countones(rq_valid[c])))
                       && (rq_picked[c] == ((rc_valid && (rc_client == 3'(c))) ? (8'h01 << rc_idx) : 8'h00))
                       && ((rq_picked[c] & ~rq_valid[c]) == '0);
    end
  end

  a_rq_level: assert property (@(posedge clk) !rst_n || ((rq_level_ok == '1) && (rd_rr < 3'(RD_CLIENTS))
                                                   && (!rc_valid || (rc_client < 3'(RD_CLIENTS)))));

  // Every host read finds room in its queue of 8. The room is inductive only
  // with the second assertion, which counts the queue's entries and the reads
  // between the credit and the port.
  a_host_room: assert property (@(posedge clk) !rst_n || !rd_req_valid[HOST] || rd_req_ready[HOST]);

  a_host_credit: assert property (@(posedge clk) !rst_n
    || (4'($countones(rq_valid[HOST])) + 4'($countones(host_line)) <= 4'd8));


  // requests accepted before the tracked ones and not yet answered, per block;
  // a write merged into a younger one counts as answered then
  logic [1:0][CNT_W-1:0] old_wr_tr = '0;
  logic [1:0][CNT_W-1:0] old_rd_tw = '0;
  logic [1:0][CNT_W-1:0] old_wr_tw = '0;
  logic [IDS-1:0]        ar_early = '0;
  logic [IDS-1:0]        aw_early = '0;
  logic [1:0]            last_rid = '0;
  logic [1:0]            last_bid = '0;
  logic                  last_wr_young = 1'b0;
  logic                  win_young = 1'b0;
  logic [BLOCK_W-1:0]    tr_block;
  logic [BLOCK_W-1:0]    tw_block;
  logic [CNT_W:0]        tr_pending;
  logic [CNT_W:0]        tw_pending;

  function automatic logic [BLOCK_W-1:0] block_of(input logic sel, input logic [BLOCK_W-1:0] a,
                                                  input logic [BLOCK_W-1:0] b);
    return sel ? b : a;
  endfunction

  always_comb begin
    tr_block = block_of(tr_sel, block_a, block_b);
    tw_block = block_of(tw_sel, block_a, block_b);
    tr_pending = '0;
    tw_pending = '0;
    for (int k = 0; k < 2; k++) begin
      if (block_of(1'(k), block_a, block_b) == ar_block) begin
        tr_pending = tr_pending + (CNT_W + 1)'(old_wr_tr[k]);
      end
      if (block_of(1'(k), block_a, block_b) == aw_block) begin
        tw_pending = tw_pending + (CNT_W + 1)'(old_rd_tw[k]) + (CNT_W + 1)'(old_wr_tw[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (tr_fire[c]) begin
          tr_state <= 2'd1;
          tr_sel <= rd_req_tag[c][SEL];
        end
      end
      if (tw_fire) begin
        tw_state <= 2'd1;
        for (int c = 0; c < WR_CLIENTS; c++) begin
          if (wr_req_valid[c] && wr_req_ready[c]) begin
            tw_sel <= wr_req_tag[c][SEL];
          end
        end
      end
      if (rd_done && rd_done_tag[MINE]) begin
        tr_state <= 2'd2;
      end
      if ((wr_done && wr_done_tag[MINE]) || (wr_absorbed && wr_absorbed_tag[MINE])) begin
        tw_state <= 2'd2;
      end
      for (int k = 0; k < 2; k++) begin
        old_wr_tr[k] <= old_wr_tr[k]
          + CNT_W'($countones(wr_req_valid & wr_req_ready) != 0 && wr_in_sel(1'(k)) && !wr_in_tag(YOUNG))
          - CNT_W'(wr_done && (wr_done_tag[SEL] == 1'(k)) && !wr_done_tag[YOUNG])
          - CNT_W'(wr_absorbed && (wr_absorbed_tag[SEL] == 1'(k)) && !wr_absorbed_tag[YOUNG]);
        old_wr_tw[k] <= old_wr_tw[k]
          + CNT_W'($countones(wr_req_valid & wr_req_ready) != 0 && wr_in_sel(1'(k)) && !wr_in_tag(YOUNG_W)
                   && !wr_in_tag(MINE))
          - CNT_W'(wr_done && (wr_done_tag[SEL] == 1'(k)) && !wr_done_tag[YOUNG_W] && !wr_done_tag[MINE])
          - CNT_W'(wr_absorbed && (wr_absorbed_tag[SEL] == 1'(k)) && !wr_absorbed_tag[YOUNG_W]
                   && !wr_absorbed_tag[MINE]);
        old_rd_tw[k] <= old_rd_tw[k]
          + CNT_W'(rd_in_count(1'(k)))
          - CNT_W'(rd_done && (rd_done_tag[SEL] == 1'(k)) && !rd_done_tag[YOUNG]);
      end
      if (ar_fire) begin
        ar_early[arid] <= (tr_state == 2'd1) && (ar_block == tr_block) && (tr_pending != '0);
      end
      if (aw_fire) begin
        aw_early[awid] <= (tw_state == 2'd1) && (aw_block == tw_block) && (tw_pending != '0);
      end
      if ((wr_req_valid & wr_req_ready) != '0) begin
        last_wr_young <= wr_in_tag(YOUNG);
      end
      win_young <= last_wr_young;
      if (rvalid) begin
        last_rid <= r_pick;
      end
      if (bvalid) begin
        last_bid <= b_pick;
      end
    end
  end

  // the accepted write of this cycle, and the reads accepted per block
  function automatic logic wr_in_sel(input logic k);
    logic hit;
    hit = 1'b0;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (wr_req_valid[c] && wr_req_ready[c] && (wr_req_tag[c][SEL] == k)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic wr_in_tag(input int unsigned bit_index);
    logic hit;
    hit = 1'b0;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (wr_req_valid[c] && wr_req_ready[c] && wr_req_tag[c][bit_index]) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic [1:0] rd_in_count(input logic k);
    logic [1:0] n;
    n = '0;
    for (int c = 0; c < ACTIVE_RD; c++) begin
      if (rd_req_valid[c] && rd_req_ready[c] && (rd_req_tag[c][SEL] == k) && !rd_req_tag[c][YOUNG]) begin
        n = n + 1'b1;
      end
    end
    return n;
  endfunction

  // The tracked read was issued on AR only once every write of its block
  // accepted before it had its B, and the tracked write was issued on AW only
  // once every read and write of its block accepted before it was answered.
  a_read_after_queued_write: assert property (@(posedge clk)
    !rst_n || !(rd_done && rd_done_tag[MINE] && ar_early[last_rid]));

  a_write_after_queued_access: assert property (@(posedge clk)
    !rst_n || !(wr_done && wr_done_tag[MINE] && aw_early[last_bid]));

  // A write accepted before the tracked read is never merged into by one
  // accepted after it, if both are of its block. The merge is acknowledged a
  // cycle after the write in the entry stage, the latest accepted before it,
  // merged.
  a_no_merge_past_read: assert property (@(posedge clk)
    !rst_n || !(wr_absorbed && !wr_absorbed_tag[YOUNG] && win_young && (tr_state != 2'd0)
                && (block_of(wr_absorbed_tag[SEL], block_a, block_b) == tr_block)));

  // reach within the bound: a write to a block issued while a read of the
  // other block waits, two reads of one block outstanding together, a host
  // read shown on AR in the cycle after its request, a full host queue, and
  // the tracked write issued on AW after the tracked read of its block was
  // answered
  logic               host_last = 1'b0;
  logic [BLOCK_W-1:0] host_last_block;
  logic               ar_last = 1'b0;

  always_ff @(posedge clk) begin
    host_last       <= rd_req_valid[HOST] && rd_req_ready[HOST];
    host_last_block <= rd_req_block[HOST];
    ar_last         <= arvalid;
  end

  c_first_aw: cover property (@(posedge clk) rst_n && aw_fire);
  c_host_full: cover property (@(posedge clk) rst_n && (rq_valid[HOST] == 8'hff));
  c_direct_read: cover property (@(posedge clk) rst_n && host_last && arvalid && !ar_last
                                  && (ar_block == host_last_block));
  c_write_after_read: cover property (@(posedge clk) rst_n && aw_fire && (tw_state == 2'd1)
                                       && (aw_block == tw_block) && (tr_state == 2'd2)
                                       && (tr_block == tw_block));

endmodule

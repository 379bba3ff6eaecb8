module tb_mem_order;

  import imc_pkg::*;
  import imc_tb_pkg::u64_t;
  import imc_tb_pkg::tb_rand_start;
  import imc_tb_pkg::tb_rand_next;
  import imc_tb_pkg::tb_rand_next_range;
  import imc_tb_pkg::STREAM_TEST;

  localparam int unsigned IDS = 4;
  localparam int unsigned HOST = 0;
  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The first rising edge comes at time 2 and reset falls at time 1, so a run from
  // random state sees the falling edge of reset on its own.
  initial begin
    #1;
    forever #1 clk = ~clk;
  end

  // stimulus from the testbench generator, seeded by +SEED, so that every
  // simulator draws the same values
  u64_t stim_rand;

  function automatic int unsigned draw();
    return tb_rand_next(stim_rand);
  endfunction

  function automatic int unsigned draw_range(input int unsigned low, input int unsigned high);
    return tb_rand_next_range(stim_rand, high, low);
  endfunction

  // two blocks, drawn at the start, equal in their low bits on odd seeds
  logic [BLOCK_W-1:0] block_a;
  logic [BLOCK_W-1:0] block_b;

  // Clients hold a request until it is taken, except the host, which sends a
  // read only in a cycle that sees the credit. The host's reads in flight
  // start as a random pattern, loaded in reset.
  logic [RD_CLIENTS-1:0] rd_want;
  logic [RD_CLIENTS-1:0] rd_pick;
  logic [WR_CLIENTS-1:0] wr_want;
  logic [WR_CLIENTS-1:0] wr_pick;
  logic [RD_CLIENTS-1:0] rd_held;
  logic [RD_CLIENTS-1:0] rd_sel;
  logic [WR_CLIENTS-1:0] wr_held;
  logic [WR_CLIENTS-1:0] wr_sel;
  logic [RD_CLIENTS-1:0] rd_req_valid;
  logic [RD_CLIENTS-1:0][BLOCK_W-1:0] rd_req_block;
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic                  host_issue;
  logic [4:0]            host_line_init;
  logic                  host_arrive;
  logic [4:0]            host_line;
  logic                  hostrd_credit;
  logic [WR_CLIENTS-1:0] wr_req_valid;
  logic [WR_CLIENTS-1:0][BLOCK_W-1:0] wr_req_block;
  logic [WR_CLIENTS-1:0] wr_req_ready;

  // One read and one write are tracked from their request handshake, picked at
  // random and picked again after each quiet spell. Every request carries in its
  // tag its block and whether it was accepted after the tracked ones.
  localparam int unsigned SEL = 0;
  localparam int unsigned YOUNG = 1;
  localparam int unsigned MINE = 2;
  localparam int unsigned YOUNG_W = 3;

  bit                     quiet;
  logic [1:0]             tr_state;
  logic                   tr_sel;
  logic [1:0]             tw_state;
  logic                   tw_sel;
  logic                   track_rd;
  logic                   tr_client;
  logic                   track_wr;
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
  logic                   wr_in;
  logic                   wr_in_young;
  logic                   wr_in_young_w;
  logic                   wr_in_mine;
  logic                   wr_in_sel;

  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_req_valid[c] = rst_n && (rd_held[c] || rd_want[c]);
      rd_req_block[c] = (rd_held[c] ? rd_sel[c] : rd_pick[c]) ? block_b : block_a;
    end
    host_issue = rst_n && rd_want[HOST] && hostrd_credit;
    rd_req_valid[HOST] = rst_n && host_arrive;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_req_valid[c] = rst_n && (wr_held[c] || wr_want[c]);
      wr_req_block[c] = (wr_held[c] ? wr_sel[c] : wr_pick[c]) ? block_b : block_a;
    end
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
    wr_in = 1'b0;
    wr_in_young = 1'b0;
    wr_in_young_w = 1'b0;
    wr_in_mine = 1'b0;
    wr_in_sel = 1'b0;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      if (wr_req_valid[c] && wr_req_ready[c]) begin
        wr_in = 1'b1;
        wr_in_young = wr_req_tag[c][YOUNG];
        wr_in_young_w = wr_req_tag[c][YOUNG_W];
        wr_in_mine = wr_req_tag[c][MINE];
        wr_in_sel = wr_req_tag[c][SEL];
      end
    end
  end

  logic               arvalid;
  logic               arready;
  logic [1:0]         arid;
  logic [BLOCK_W-1:0] ar_block;
  logic               awvalid;
  logic               awready;
  logic [1:0]         awid;
  logic [BLOCK_W-1:0] aw_block;
  logic               wvalid;
  logic               wready;
  logic               bvalid;
  logic [1:0]         bid;
  logic               bready;
  logic               rvalid;
  logic [1:0]         rid;
  logic               rready;
  logic               want_r;
  logic               want_b;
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

  // memory state per ID
  logic [IDS-1:0]              rd_out;
  logic [IDS-1:0][BLOCK_W-1:0] rd_blk;
  logic [IDS-1:0]              aw_seen;
  logic [IDS-1:0]              w_seen;
  logic [IDS-1:0][BLOCK_W-1:0] wr_blk;

  assign rvalid = rst_n && want_r && rd_out[rid] && rready;
  assign bvalid = rst_n && want_b && aw_seen[bid] && w_seen[bid] && bready;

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
    .bid         (bid),
    .bready      (bready),
    .rvalid      (rvalid),
    .rid         (rid),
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

  int unsigned cycle;
  int unsigned reads;
  int unsigned writes;
  int unsigned same_block;
  int unsigned host_reads;
  int unsigned credit_low;
  int unsigned host_full;
  int unsigned failed;
  int unsigned busy_pct;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_out <= '0;
      aw_seen <= '0;
      w_seen <= '0;
      rd_held <= '0;
      wr_held <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (ar_fire && (arid == 2'(i))) begin
          rd_out[i] <= 1'b1;
          rd_blk[i] <= ar_block;
        end else if (rvalid && (rid == 2'(i))) begin
          rd_out[i] <= 1'b0;
        end
        if (bvalid && (bid == 2'(i))) begin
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
      reads <= reads + int'(ar_fire);
      writes <= writes + int'(aw_fire);
      same_block <= same_block + int'(ar_fire && (rd_out != '0) && (ar_block == rd_blk[0]));
      host_reads <= host_reads + int'(rd_req_valid[HOST]);
      credit_low <= credit_low + int'(!hostrd_credit);
      host_full <= host_full + int'(rq_valid[HOST] == 8'hff);
    end

    if ((cycle % 1000) == 0) begin
      busy_pct <= draw_range(10, 90);
    end
    quiet <= (cycle % 1000) >= 850;
    track_rd <= (draw_range(0, 19) == 0);
    tr_client <= 1'(draw_range(0, 1));
    track_wr <= (draw_range(0, 19) == 0);
    cycle <= cycle + 1;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_want[c] <= !quiet && (draw_range(0, 99) < busy_pct / 2);
      rd_pick[c] <= 1'(draw_range(0, 1));
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_want[c] <= !quiet && (draw_range(0, 99) < busy_pct / 3);
      wr_pick[c] <= 1'(draw_range(0, 1));
    end
    arready <= (draw_range(0, 3) != 0);
    awready <= (draw_range(0, 3) != 0);
    wready <= (draw_range(0, 3) != 0);
    want_r <= (draw_range(0, 2) == 0);
    rid <= 2'(draw());
    want_b <= (draw_range(0, 2) == 0);
    bid <= 2'(draw());
  end


  // requests accepted before the tracked ones and not yet answered, per block;
  // a write merged into a younger one counts as answered then
  int unsigned           old_wr_tr [2];
  int unsigned           old_rd_tw [2];
  int unsigned           old_wr_tw [2];
  logic [IDS-1:0]        ar_early;
  logic [IDS-1:0]        aw_early;
  logic [1:0]            last_rid;
  logic [1:0]            last_bid;
  logic                  last_wr_young;
  logic                  win_young;
  int unsigned           tr_waited;
  int unsigned           tw_waited;
  int unsigned           tracked_reads;
  int unsigned           tracked_writes;
  int unsigned           waited_reads;
  int unsigned           waited_writes;
  logic [BLOCK_W-1:0]    tr_block;
  logic [BLOCK_W-1:0]    tw_block;
  int unsigned           tr_pending;
  int unsigned           tw_pending;

  function automatic int unsigned rd_in_count(input logic k);
    int unsigned n;
    n = 0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      n += int'(rd_req_valid[c] && rd_req_ready[c] && (rd_req_tag[c][SEL] == k) && !rd_req_tag[c][YOUNG]);
    end
    return n;
  endfunction

  function automatic logic [BLOCK_W-1:0] block_of(input logic sel);
    return sel ? block_b : block_a;
  endfunction

  always_comb begin
    tr_block = block_of(tr_sel);
    tw_block = block_of(tw_sel);
    tr_pending = 0;
    tw_pending = 0;
    for (int k = 0; k < 2; k++) begin
      if (block_of(1'(k)) == ar_block) begin
        tr_pending += old_wr_tr[k];
      end
      if (block_of(1'(k)) == aw_block) begin
        tw_pending += old_rd_tw[k] + old_wr_tw[k];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || (quiet && (old_wr_tr[0] + old_wr_tr[1] + old_rd_tw[0] + old_rd_tw[1]
                              + old_wr_tw[0] + old_wr_tw[1] == 0) && (rd_out == '0) && (aw_seen == '0))) begin
      // every request before is answered, so tracking starts afresh
      tr_state <= 2'd0;
      tw_state <= 2'd0;
    end
    if (!rst_n) begin
      for (int k = 0; k < 2; k++) begin
        old_wr_tr[k] <= 0;
        old_rd_tw[k] <= 0;
        old_wr_tw[k] <= 0;
      end
      ar_early <= '0;
      aw_early <= '0;
      last_wr_young <= 1'b0;
      win_young <= 1'b0;
    end else begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (tr_fire[c]) begin
          tr_state <= 2'd1;
          tr_sel <= rd_req_tag[c][SEL];
          tr_waited <= old_wr_tr[rd_req_tag[c][SEL]];
        end
      end
      if (tw_fire) begin
        tw_state <= 2'd1;
        tw_sel <= wr_in_sel;
        tw_waited <= old_rd_tw[wr_in_sel];
      end
      if (rd_done && rd_done_tag[MINE]) begin
        tr_state <= 2'd2;
        tracked_reads++;
        waited_reads += int'(tr_waited != 0);
      end
      if ((wr_done && wr_done_tag[MINE]) || (wr_absorbed && wr_absorbed_tag[MINE])) begin
        tw_state <= 2'd2;
        tracked_writes += int'(wr_done);
        waited_writes += int'(wr_done && (tw_waited != 0));
      end
      for (int k = 0; k < 2; k++) begin
        old_wr_tr[k] <= old_wr_tr[k]
          + int'(wr_in && (wr_in_sel == 1'(k)) && !wr_in_young)
          - int'(wr_done && (wr_done_tag[SEL] == 1'(k)) && !wr_done_tag[YOUNG])
          - int'(wr_absorbed && (wr_absorbed_tag[SEL] == 1'(k)) && !wr_absorbed_tag[YOUNG]);
        old_wr_tw[k] <= old_wr_tw[k]
          + int'(wr_in && (wr_in_sel == 1'(k)) && !wr_in_young_w && !wr_in_mine)
          - int'(wr_done && (wr_done_tag[SEL] == 1'(k)) && !wr_done_tag[YOUNG_W] && !wr_done_tag[MINE])
          - int'(wr_absorbed && (wr_absorbed_tag[SEL] == 1'(k)) && !wr_absorbed_tag[YOUNG_W]
                 && !wr_absorbed_tag[MINE]);
        old_rd_tw[k] <= old_rd_tw[k] + rd_in_count(1'(k))
          - int'(rd_done && (rd_done_tag[SEL] == 1'(k)) && !rd_done_tag[YOUNG]);
      end
      if (ar_fire) begin
        ar_early[arid] <= (tr_state == 2'd1) && (ar_block == tr_block) && (tr_pending != 0);
      end
      if (aw_fire) begin
        aw_early[awid] <= (tw_state == 2'd1) && (aw_block == tw_block) && (tw_pending != 0);
      end
      if (wr_in) begin
        last_wr_young <= wr_in_young;
      end
      win_young <= last_wr_young;
      if (rvalid) begin
        last_rid <= rid;
      end
      if (bvalid) begin
        last_bid <= bid;
      end
    end
  end

  a_read_after_queued_write: assert property (@(posedge clk) disable iff (!rst_n)
    (rd_done && rd_done_tag[MINE]) |-> !ar_early[last_rid])
  else begin
    failed++;
    $error("tracked read of block %h issued before an older write was answered", $sampled(tr_block));
  end

  a_write_after_queued_access: assert property (@(posedge clk) disable iff (!rst_n)
    (wr_done && wr_done_tag[MINE]) |-> !aw_early[last_bid])
  else begin
    failed++;
    $error("tracked write of block %h issued before an older access was answered", $sampled(tw_block));
  end

  a_no_merge_past_read: assert property (@(posedge clk) disable iff (!rst_n)
    (wr_absorbed && !wr_absorbed_tag[YOUNG] && win_young && (tr_state != 2'd0))
    |-> (block_of(wr_absorbed_tag[SEL]) != tr_block))
  else begin
    failed++;
    $error("write of block %h merged past the tracked read", $sampled(tr_block));
  end

  a_read_after_write: assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !rd_conflict)
  else begin
    failed++;
    $error("read of block %h issued over a write in flight", $sampled(ar_block));
  end

  a_write_after_read: assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !wr_rd_conflict)
  else begin
    failed++;
    $error("write of block %h issued over a read in flight", $sampled(aw_block));
  end

  a_write_after_write: assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !wr_wr_conflict)
  else begin
    failed++;
    $error("write of block %h issued over another write in flight", $sampled(aw_block));
  end

  a_ar_id_free: assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_id_busy)
  else begin
    failed++;
    $error("read ID %0d issued while in use", $sampled(arid));
  end

  a_aw_id_free: assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_id_busy)
  else begin
    failed++;
    $error("write ID %0d issued while in use", $sampled(awid));
  end

  // Where each ID is: ready in the ID unit, issued and in the table (through
  // its pending register), or free. An issued read sits in the AR register, in
  // memory or in the R capture register, and an issued write in the send
  // register, the AW and W registers, in memory or in the B capture register.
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
      id_owner_ok[i] = $onehot0(owner) && (ids_busy[i] == (owner != '0));
      at_ar = arvalid && (arid == 2'(i));
      at_r = r_taken && (r_taken_id == 2'(i));
      id_read_ok[i] = (rd_fly == (at_ar || rd_out[i] || at_r)) && $onehot0({at_ar, rd_out[i], at_r})
                      && (!owner[4] || at_ar) && (!(rd_out[i] || at_r) || owner[5]);
      at_send = send_valid && (send_id == 2'(i));
      at_aw = (awvalid || wvalid) && (awid == 2'(i));
      at_mem = aw_seen[i] || w_seen[i];
      at_b = b_taken && (b_taken_id == 2'(i));
      id_write_ok[i] = (wr_fly == (at_send || at_aw || at_mem || at_b))
                       && $onehot0({at_send, at_aw || at_mem, at_b})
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

  a_id_owner: assert property (@(posedge clk) disable iff (!rst_n) id_owner_ok == '1)
  else begin
    failed++;
    $error("ID owners %b out of step with the busy set", $sampled(~id_owner_ok));
  end

  a_id_spare: assert property (@(posedge clk) disable iff (!rst_n)
    (ids_rd_valid[1] |-> ids_rd_valid[0]) and (ids_wr_valid[1] |-> ids_wr_valid[0]))
  else begin
    failed++;
    $error("spare ID held without a head ID");
  end

  a_id_read: assert property (@(posedge clk) disable iff (!rst_n) id_read_ok == '1)
  else begin
    failed++;
    $error("read IDs %b out of step with AR, memory and R", $sampled(~id_read_ok));
  end

  a_id_write: assert property (@(posedge clk) disable iff (!rst_n) id_write_ok == '1)
  else begin
    failed++;
    $error("write IDs %b out of step with AW, W, memory and B", $sampled(~id_write_ok));
  end

  a_id_block: assert property (@(posedge clk) disable iff (!rst_n) id_block_ok == '1)
  else begin
    failed++;
    $error("table blocks of IDs %b differ from their transactions", $sampled(~id_block_ok));
  end

  a_id_taken: assert property (@(posedge clk) disable iff (!rst_n)
    taken_onehot == ((r_taken ? (IDS'(1) << r_taken_id) : '0) | (b_taken ? (IDS'(1) << b_taken_id) : '0)))
  else begin
    failed++;
    $error("responses taken %b differ from the table's clear", $sampled(taken_onehot));
  end

  // the write queue's count, the slot kept for allocation, and the picked slots
  logic [3:0] wq_staged;

  always_comb begin
    wq_staged = '0;
    for (int k = 0; k < 3; k++) begin
      if (wr_stage_valid[k]) begin
        wq_staged[wr_stage_slot[k]] = 1'b1;
      end
    end
  end

  a_wq_count: assert property (@(posedge clk) disable iff (!rst_n)
    (wq_count == 3'($countones(wq_valid))) && (wq_count_up == wq_count + 3'd1)
    && (wq_count_down == wq_count - 3'd1) && (wq_alloc_onehot == ({3'b0, wq_alloc_ready} << wq_alloc_slot))
    && (!wq_alloc_ready || !wq_valid[wq_alloc_slot]))
  else begin
    failed++;
    $error("write queue count %0d or allocation slot out of step with the slots %b", $sampled(wq_count),
           $sampled(wq_valid));
  end

  a_wq_picked: assert property (@(posedge clk) disable iff (!rst_n)
    (wq_picked == wq_staged) && ((wq_picked & ~wq_valid) == '0)
    && ($countones(wq_picked) == $countones(wr_stage_valid)))
  else begin
    failed++;
    $error("picked slots %b differ from the write stages", $sampled(wq_picked));
  end

  // the blocks of the write stages, and the filter's count per bucket
  logic [1:0] wr_stage_ok;
  logic [3:0] filter_ok;

  function automatic logic [1:0] bucket_of(input logic [BLOCK_W-1:0] block);
    return block[1:0] ^ block[3:2];
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      wr_stage_ok[k] = !wr_stage_block_valid[k] || (wr_stage_block[k] == wq_block[wr_stage_slot[k + 1]]);
    end
    for (int b = 0; b < 4; b++) begin
      int unsigned held;
      int          counted;
      held = 0;
      for (int s = 0; s < 4; s++) begin
        held += int'(wq_valid[s] && (bucket_of(wq_block[s]) == 2'(b)));
      end
      for (int i = 0; i < IDS; i++) begin
        logic [BLOCK_W-1:0] blk;
        blk = (tab_wr_pend && (tab_wr_pend_id == 2'(i))) ? tab_wr_pend_block : tab_block[i];
        held += int'((tab_wr_out[i] || (tab_wr_pend && (tab_wr_pend_id == 2'(i)))) && (bucket_of(blk) == 2'(b)));
      end
      counted = int'(filter_count[b]) + int'(filter_add && (filter_add_bucket == 2'(b)))
                - int'(filter_remove && (filter_remove_bucket == 2'(b)));
      filter_ok[b] = (counted == int'(held)) && (filter_busy[b] == (filter_count[b] != '0));
    end
  end

  a_wr_stage_block: assert property (@(posedge clk) disable iff (!rst_n) wr_stage_ok == '1)
  else begin
    failed++;
    $error("write stages %b carry a block other than their slot's", $sampled(~wr_stage_ok));
  end

  a_filter_count: assert property (@(posedge clk) disable iff (!rst_n) filter_ok == '1)
  else begin
    failed++;
    $error("filter buckets %b differ from the queued and issued writes", $sampled(~filter_ok));
  end

  // write chains, one per block, and the writes issued
  logic [3:0] chain_ok;
  logic       wr_fly_ok;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      int unsigned heads;
      int unsigned lasts;
      int unsigned same;
      heads = 0;
      lasts = 0;
      same = 0;
      for (int t = 0; t < 4; t++) begin
        if (wq_valid[t] && (wq_block[t] == wq_block[s])) begin
          same++;
          heads += int'(!wq_chained[t]);
          lasts += int'(wq_last[t]);
        end
      end
      chain_ok[s] = !wq_valid[s] || !wq_chained[s] || !wq_chained[wq_prev[s]]
                    || !wq_chained[wq_prev[wq_prev[s]]] || !wq_chained[wq_prev[wq_prev[wq_prev[s]]]];
      chain_ok[s] = chain_ok[s] && (!wq_valid[s]
                    || ((heads == 1) && (lasts == 1)
                        && (!wq_chained[s] || (wq_valid[wq_prev[s]] && (wq_prev[s] != 2'(s))
                                               && (wq_block[wq_prev[s]] == wq_block[s])
                                               && !wq_last[wq_prev[s]]))
                        && (!wq_last[s] || wq_chained[s] || (same == 1))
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
    wr_fly_ok = 1'b1;
    for (int i = 0; i < IDS; i++) begin
      logic               fly_i;
      logic [BLOCK_W-1:0] blk_i;
      fly_i = tab_wr_out[i] || (tab_wr_pend && (tab_wr_pend_id == 2'(i)));
      blk_i = (tab_wr_pend && (tab_wr_pend_id == 2'(i))) ? tab_wr_pend_block : tab_block[i];
      if (fly_i && wr_stage_block_valid[1] && !check_hit && (blk_i == wr_stage_block[1]) && !taken_onehot[i]) begin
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

  a_wq_chain: assert property (@(posedge clk) disable iff (!rst_n) (chain_ok == '1) && $onehot0(load_pick))
  else begin
    failed++;
    $error("write chains of slots %b broken", $sampled(~chain_ok));
  end

  a_wr_fly: assert property (@(posedge clk) disable iff (!rst_n) wr_fly_ok)
  else begin
    failed++;
    $error("two writes of one block issued, or a checked write meets one");
  end

  // read queue levels, and the picked entry in the read check stage
  logic [RD_CLIENTS-1:0] rq_level_ok;

  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rq_level_ok[c] = (rq_level[c] == ~(8'hff << $countones(rq_valid[c])))
                       && (rq_picked[c] == ((rc_valid && (rc_client == 3'(c))) ? (8'h01 << rc_idx) : 8'h00))
                       && ((rq_picked[c] & ~rq_valid[c]) == '0);
    end
  end

  a_rq_level: assert property (@(posedge clk) disable iff (!rst_n)
    (rq_level_ok == '1) && (rd_rr < 3'(RD_CLIENTS)) && (!rc_valid || (rc_client < 3'(RD_CLIENTS))))
  else begin
    failed++;
    $error("read queues %b out of step with their levels or the check stage", $sampled(~rq_level_ok));
  end

  // host reads against the credit
  a_host_room: assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid[HOST] |-> rd_req_ready[HOST])
  else begin
    failed++;
    $error("host read met a full queue");
  end

  a_host_credit: assert property (@(posedge clk) disable iff (!rst_n)
    ($countones(rq_valid[HOST]) + $countones(host_line)) <= 8)
  else begin
    failed++;
    $error("%0d host reads queued and %0d in flight exceed the queue", $sampled($countones(rq_valid[HOST])),
           $sampled($countones(host_line)));
  end

  initial begin
    bit seed_bit;
    stim_rand = tb_rand_start(STREAM_TEST);
    seed_bit = 1'(draw_range(0, 1));
    block_a = BLOCK_W'({draw()});
    // with a bit set in each of two positions 6 apart, both blocks fold to one bucket
    block_b = seed_bit ? (block_a ^ BLOCK_W'(32'h41)) : BLOCK_W'({draw()});
    rd_want = '0;
    host_line_init = 5'(draw());
    wr_want = '0;
    quiet = 1'b0;
    track_rd = 1'b0;
    track_wr = 1'b0;
    tr_client = 1'b0;
    tracked_reads = 0;
    tracked_writes = 0;
    waited_reads = 0;
    waited_writes = 0;
    busy_pct = 50;
    cycle = 0;
    reads = 0;
    writes = 0;
    same_block = 0;
    host_reads = 0;
    credit_low = 0;
    host_full = 0;
    failed = 0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("blocks %h %h, reads %0d, writes %0d, reads beside a read of block a %0d",
             block_a, block_b, reads, writes, same_block);
    $display("host reads %0d, cycles with the credit low %0d, cycles with the host queue full %0d",
             host_reads, credit_low, host_full);
    $display("tracked reads %0d (%0d behind an older write), tracked writes %0d (%0d behind an older read)",
             tracked_reads, waited_reads, tracked_writes, waited_writes);
    if ((waited_reads == 0) || (waited_writes == 0)) begin
      failed++;
      $error("no tracked request waited on an older one");
    end
    if ((reads < CYCLES / 40) || (writes < CYCLES / 100)) begin
      failed++;
      $error("too little traffic");
    end
    $display("%0d passed, %0d failed", reads + writes - failed, failed);
    if (failed != 0) begin
      $fatal(1, "formal_sva mem_order failed");
    end
    $finish;
  end

endmodule

module tb_mem_order;

  import imc_pkg::*;

  localparam int unsigned IDS = 4;
  localparam int unsigned HOST = 0;
  localparam int unsigned CYCLES = 40000;

  logic clk;
  logic rst_n = 1'b0;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // two blocks, drawn at the start, in one hash bucket on odd seeds
  logic [BLOCK_W-1:0] block_a;
  logic [BLOCK_W-1:0] block_b;

  // clients hold a request until it is taken; the host reads only into room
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
  logic [WR_CLIENTS-1:0] wr_req_valid;
  logic [WR_CLIENTS-1:0][BLOCK_W-1:0] wr_req_block;
  logic [WR_CLIENTS-1:0] wr_req_ready;

  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_req_valid[c] = rst_n && (rd_held[c] || rd_want[c]);
      rd_req_block[c] = (rd_held[c] ? rd_sel[c] : rd_pick[c]) ? block_b : block_a;
    end
    rd_req_valid[HOST] = rst_n && rd_want[HOST] && rd_req_ready[HOST];
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_req_valid[c] = rst_n && (wr_held[c] || wr_want[c]);
      wr_req_block[c] = (wr_held[c] ? wr_sel[c] : wr_pick[c]) ? block_b : block_a;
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
    .rd_req_ready(rd_req_ready),
    .wr_req_valid(wr_req_valid),
    .wr_req_block(wr_req_block),
    .wr_req_ready(wr_req_ready),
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
    .rready      (rready)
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
    end

    if ((cycle % 1000) == 0) begin
      busy_pct <= $urandom_range(10, 90);
    end
    cycle <= cycle + 1;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_want[c] <= ($urandom_range(0, 99) < busy_pct / 2);
      rd_pick[c] <= 1'($urandom_range(0, 1));
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_want[c] <= ($urandom_range(0, 99) < busy_pct / 3);
      wr_pick[c] <= 1'($urandom_range(0, 1));
    end
    arready <= ($urandom_range(0, 3) != 0);
    awready <= ($urandom_range(0, 3) != 0);
    wready <= ($urandom_range(0, 3) != 0);
    want_r <= ($urandom_range(0, 2) == 0);
    rid <= 2'($urandom);
    want_b <= ($urandom_range(0, 2) == 0);
    bid <= 2'($urandom);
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

  initial begin
    bit seed_bit;
    seed_bit = 1'($urandom_range(0, 1));
    block_a = BLOCK_W'({$urandom});
    // with a bit set in each of two positions 6 apart, both blocks fold to one bucket
    block_b = seed_bit ? (block_a ^ BLOCK_W'(32'h41)) : BLOCK_W'({$urandom});
    rd_want = '0;
    wr_want = '0;
    busy_pct = 50;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("blocks %h %h, reads %0d, writes %0d, reads beside a read of block a %0d",
             block_a, block_b, reads, writes, same_block);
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

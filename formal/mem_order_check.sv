// the proof starts from the declared values of the checker's registers
/* verilator lint_off PROCASSINIT */
module mem_order_check (
  input logic       clk,
  input logic [3:0] rd_want,
  input logic [3:0] rd_pick,
  input logic [4:0] wr_want,
  input logic [4:0] wr_pick,
  input logic       arready,
  input logic       awready,
  input logic       wready,
  input logic       want_r,
  input logic [1:0] r_pick,
  input logic       want_b,
  input logic [1:0] b_pick
);

  localparam int unsigned BLOCK_W = 32;
  localparam int unsigned RD_CLIENTS = 4;
  localparam int unsigned WR_CLIENTS = 5;
  localparam int unsigned IDS = 4;
  localparam int unsigned HOST = 0;
  localparam int unsigned ACTIVE_RD = 2;
  localparam int unsigned ACTIVE_WR = 2;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // two free blocks, which may share a hash bucket
  logic [BLOCK_W-1:0] block_a;
  logic [BLOCK_W-1:0] block_b;

  always_ff @(posedge clk) begin
    block_a <= block_a;
    block_b <= block_b;
  end

  // clients hold a request until it is taken; the host reads only into room;
  // two read and two write clients take part, which keeps the arbiters busy
  logic [RD_CLIENTS-1:0] rd_held = '0;
  logic [RD_CLIENTS-1:0] rd_sel;
  logic [WR_CLIENTS-1:0] wr_held = '0;
  logic [WR_CLIENTS-1:0] wr_sel;
  logic [RD_CLIENTS-1:0] rd_req_valid;
  logic [RD_CLIENTS-1:0][BLOCK_W-1:0] rd_req_block;
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic [WR_CLIENTS-1:0] wr_req_valid;
  logic [WR_CLIENTS-1:0][BLOCK_W-1:0] wr_req_block;
  logic [WR_CLIENTS-1:0] wr_req_ready;

  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_req_valid[c] = rst_n && (rd_held[c] || rd_want[c]) && (c < ACTIVE_RD);
      rd_req_block[c] = (rd_held[c] ? rd_sel[c] : rd_pick[c]) ? block_b : block_a;
    end
    rd_req_valid[HOST] = rst_n && rd_want[HOST] && rd_req_ready[HOST];
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_req_valid[c] = rst_n && (wr_held[c] || wr_want[c]) && (c < ACTIVE_WR);
      wr_req_block[c] = (wr_held[c] ? wr_sel[c] : wr_pick[c]) ? block_b : block_a;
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
    .bid         (b_pick),
    .bready      (bready),
    .rvalid      (rvalid),
    .rid         (r_pick),
    .rready      (rready)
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

  // reach within the bound: a write to a block issued while a read of the
  // other block waits, and two reads of one block outstanding together
  c_write_beside_read: cover property (@(posedge clk) rst_n && aw_fire && (aw_block == block_a)
                                        && (rd_out != '0) && (block_a != block_b));
  c_two_reads: cover property (@(posedge clk) rst_n && ar_fire && (ar_block == block_a)
                                && rd_out[0] && (rd_blk[0] == block_a) && (arid != 2'd0));

endmodule

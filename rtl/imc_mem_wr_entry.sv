module imc_mem_wr_entry #(
  parameter imc_pkg::imc_cfg_t              CFG           = imc_pkg::IMC_CFG,
  parameter int unsigned                    CLIENT_W      = 3,
  parameter type                            wr_req_t      = imc_pkg::mem_wr_req_t,
  parameter logic [imc_pkg::WR_CLIENTS-1:0] MERGE_CLIENTS = imc_pkg::WR_CLIENTS'(1) << imc_pkg::WRC_HOST
) (
  input  logic                                            clk,
  // the checks' disable iff reads the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                            rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [imc_pkg::WR_CLIENTS-1:0]                  wr_req_valid,
  input  wr_req_t                                         wr_req [imc_pkg::WR_CLIENTS],
  output logic [imc_pkg::WR_CLIENTS-1:0]                  wr_req_ready,
  input  logic [$clog2(CFG.mem_write_queue+1)-1:0]        wq_count,
  input  logic                                            wq_alloc_ready,
  input  logic                                            wq_mergeable,
  input  logic [imc_pkg::MEM_TAG_W-1:0]                   wq_merge_tag,
  output logic                                            load,
  output logic [imc_pkg::WR_CLIENTS-1:0]                  load_pick,
  output logic [imc_pkg::WR_CLIENTS-1:0][imc_pkg::BLOCK_W-1:0] load_blocks,
  output logic                                            load_merges,
  output logic                                            open,
  output logic                                            win_valid,
  output wr_req_t                                         win_req,
  output logic [CLIENT_W-1:0]                             win_client,
  output logic                                            win_room,
  output logic                                            win_merge,
  output logic                                            win_alloc,
  output logic                                            win_place,
  output logic [imc_pkg::WR_CLIENTS-1:0]                  wr_merged_valid,
  output logic [imc_pkg::MEM_TAG_W-1:0]                   wr_merged_tag
);

  import imc_pkg::*;

  localparam int unsigned SLOTS      = CFG.mem_write_queue;
  localparam int unsigned WQ_CNT_W   = $clog2(SLOTS + 1);
  localparam int unsigned RESERVED   = (SLOTS >= 16) ? 2 : 0;
  localparam int unsigned OPEN_LIMIT = (RESERVED != 0) ? SLOTS - RESERVED - 2 : SLOTS;
  localparam logic [WR_CLIENTS-1:0] KEPT_CLIENTS = (WR_CLIENTS'(1) << WRC_META) | (WR_CLIENTS'(1) << WRC_REPACK);

  logic [WR_CLIENTS-1:0] wr_from;
  logic [WR_CLIENTS-1:0] wr_from_next;
  logic [WR_CLIENTS-1:0] wr_open;
  logic [WR_CLIENTS-1:0] wr_masked;
  logic [WR_CLIENTS-1:0] wr_next;
  logic [CLIENT_W-1:0]   wr_grant;
  logic                  wr_any;
  logic                  win_load;

  // Write clients are granted round robin, from the client after the last one
  // taken. The grant is registered and picked from the valids a cycle early, so
  // ready depends on no input. A client other than the host that drops its
  // request after a take may cost one idle cycle.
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
    wr_any   = |(wr_req_valid & load_pick);
    wr_grant = '0;
    for (int c = 0; c < WR_CLIENTS; c++) begin
      load_blocks[c] = wr_req[c].block;
      if (load_pick[c]) begin
        wr_grant = wr_grant | CLIENT_W'(c);
      end
    end
    wr_from_next = wr_from;
    if (win_load && wr_any) begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        wr_from_next[c] = (CLIENT_W'(c) > wr_grant);
      end
    end
    wr_open   = wr_req_valid & (open ? '1 : KEPT_CLIENTS);
    wr_masked = wr_open & wr_from_next;
    wr_next   = lowest_client((|wr_masked) ? wr_masked : wr_open);
    // an idle grant rests on the host client, whose writes come in bursts with gaps
    if (!(|wr_open) && open) begin
      wr_next = WR_CLIENTS'(1) << WRC_HOST;
    end
  end

  // The last RESERVED slots are kept for metadata writebacks and repack writes,
  // which are made in answer to memory responses. Other clients are not granted
  // once the queue is within two of them, the two covering the grant and the
  // entry stage, so their writes wait at the client and never in the entry stage.
  assign open = (RESERVED == 0) || ({1'b0, wq_count} < (WQ_CNT_W + 1)'(OPEN_LIMIT));

  assign win_load    = !win_valid || win_place;
  assign load        = win_load && wr_any;
  assign load_merges = |(load_pick & MERGE_CLIENTS);

  always_comb begin
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_req_ready[c] = win_load && load_pick[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      wr_from   <= '1;
      load_pick <= '0;
    end else begin
      wr_from   <= wr_from_next;
      load_pick <= wr_next;
      if (win_load) begin
        win_valid <= wr_any;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (load_pick[c]) begin
          win_req <= wr_req[c];
        end
      end
      win_client <= wr_grant;
    end
  end

  // A write merges only into the youngest queued write of its block, of its own
  // client, that no read of the block has reached since it was queued. Any other
  // hit takes a new slot chained behind that write.
  assign win_room  = wq_alloc_ready && ((win_client == CLIENT_W'(WRC_META)) || (win_client == CLIENT_W'(WRC_REPACK))
                                        || ({1'b0, wq_count} < (WQ_CNT_W + 1)'(SLOTS - RESERVED)));
  assign win_merge = win_valid && wq_mergeable;
  assign win_alloc = win_valid && !wq_mergeable && win_room;
  assign win_place = win_merge || win_alloc;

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
      wr_merged_tag <= wq_merge_tag;
    end
  end

  // checks
  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_check
    a_wr_req_held: assert property (@(posedge clk) disable iff (!rst_n)
      (wr_req_valid[c] && !wr_req_ready[c]) |=> wr_req_valid[c]);
  end

  a_one_pick: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(load_pick));

endmodule

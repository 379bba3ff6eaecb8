module imc_mem_wq #(
  parameter imc_pkg::imc_cfg_t CFG      = imc_pkg::IMC_CFG,
  parameter int unsigned       PROBES   = 4,
  parameter int unsigned       HASH_W   = 6,
  parameter int unsigned       CLIENT_W = 3,
  parameter int unsigned       CLIENTS  = 5,
  parameter type               wr_req_t = imc_pkg::mem_wr_req_t
) (
  input  logic                                        clk,
  // the checks' disable iff reads the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                        rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [PROBES-1:0][imc_pkg::BLOCK_W-1:0]     probe_block,
  input  logic [PROBES-1:0]                           probe_mark,
  output logic [PROBES-1:0]                           probe_hit,
  output logic [PROBES-1:0][$clog2(CFG.mem_write_queue)-1:0] probe_slot,
  input  logic [imc_pkg::BLOCK_W-1:0]                 win_block,
  input  logic                                        load,
  input  logic [CLIENTS-1:0]                          load_pick,
  input  logic [CLIENTS-1:0][imc_pkg::BLOCK_W-1:0]    load_blocks,
  input  logic                                        load_merges,
  input  logic [CLIENT_W-1:0]                         win_client,
  output logic                                        win_hit,
  output logic [$clog2(CFG.mem_write_queue)-1:0]      win_slot,
  output logic                                        win_mergeable,
  input  logic                                        head_hold,
  input  logic                                        alloc,
  input  logic                                        merge,
  input  logic [$clog2(CFG.mem_write_queue)-1:0]      merge_slot,
  output logic [imc_pkg::MEM_TAG_W-1:0]               merge_tag,
  input  wr_req_t                                     place_req,
  input  logic [HASH_W-1:0]                           place_hash,
  input  logic [CLIENT_W-1:0]                         place_client,
  input  logic                                        place_urgent,
  output logic                                        full,
  output logic [$clog2(CFG.mem_write_queue+1)-1:0]    count,
  output logic [$clog2(CFG.mem_write_queue)-1:0]      tail_slot,
  input  logic                                        issue,
  output logic                                        head_valid,
  output logic [$clog2(CFG.mem_write_queue)-1:0]      head_slot,
  output logic [imc_pkg::BLOCK_W-1:0]                 head_block,
  output logic [HASH_W-1:0]                           head_hash,
  output logic [CLIENT_W-1:0]                         head_client,
  output logic [imc_pkg::MEM_TAG_W-1:0]               head_tag,
  output logic                                        urgent_any,
  output logic [imc_pkg::DATA_W-1:0]                  issue_data,
  output logic [imc_pkg::STRB_W-1:0]                  issue_strb
);

  import imc_pkg::*;

  localparam int unsigned SLOTS  = CFG.mem_write_queue;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned Q_CNT_W  = $clog2(SLOTS + 1);
  localparam int unsigned LANE_W = 9;

  // slot state
  logic [SLOTS-1:0]          valid;
  logic [SLOTS-1:0]          urgent;
  logic [BLOCK_W-1:0]        block  [SLOTS];
  logic [HASH_W-1:0]         hash   [SLOTS];
  logic [CLIENT_W-1:0]       client [SLOTS];
  logic [MEM_TAG_W-1:0]      tag    [SLOTS];
  logic [SLOT_W-1:0]         head;
  logic [SLOT_W-1:0]         tail;
  logic                      do_issue;
  logic [SLOT_W-1:0]         place_slot;

  assign full       = (count == Q_CNT_W'(SLOTS));
  assign tail_slot  = tail;
  assign head_slot  = head;
  assign head_valid = valid[head];
  assign head_block = block[head];
  assign head_hash  = hash[head];
  assign head_client = client[head];
  assign head_tag   = tag[head];
  assign merge_tag  = tag[merge_slot];
  assign do_issue   = issue && valid[head];
  assign place_slot = alloc ? tail : merge_slot;

  function automatic logic [SLOT_W-1:0] encode(input logic [SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] idx;
    idx = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (onehot[s]) begin
        idx = idx | SLOT_W'(s);
      end
    end
    return idx;
  endfunction

  // slot occupancy after this cycle
  logic [SLOTS-1:0] valid_next;

  always_comb begin
    valid_next = valid;
    if (do_issue) begin
      valid_next[head] = 1'b0;
    end
    if (alloc) begin
      valid_next[tail] = 1'b1;
    end
  end

  // The entry stage's block match is kept in a register: it is compared as the
  // request is loaded and loses slots as they issue. A second mask keeps the
  // matches that the request may merge into (same client, a merging client). This
  // keeps the issue decision and the slot lookups out of the path to the clients'
  // ready.
  // Every client's block is compared before arbitration and the grant picks the
  // result, so the arbitration does not sit in front of the compare.
  logic [SLOTS-1:0] win_match;
  logic [SLOTS-1:0] win_merge_match;
  logic [SLOTS-1:0] load_match;
  logic [SLOTS-1:0] load_same;

  always_comb begin
    load_match = '0;
    load_same  = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (load_pick[c]) begin
          if (alloc && (tail == SLOT_W'(s))) begin
            load_match[s] = load_match[s] | (win_block == load_blocks[c]);
            load_same[s]  = load_same[s] | (win_client == CLIENT_W'(c));
          end else begin
            load_match[s] = load_match[s] | (block[s] == load_blocks[c]);
            load_same[s]  = load_same[s] | (client[s] == CLIENT_W'(c));
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_match       <= '0;
      win_merge_match <= '0;
    end else if (load) begin
      win_match       <= load_match & valid_next;
      win_merge_match <= load_match & load_same & valid_next & {SLOTS{load_merges}};
    end else begin
      win_match       <= win_match & valid_next;
      win_merge_match <= win_merge_match & valid_next;
    end
  end

  logic [SLOTS-1:0] head_mask;

  always_comb begin
    head_mask       = '0;
    head_mask[head] = head_hold;
    win_hit         = |win_match;
    win_slot        = encode(win_match);
    win_mergeable   = |(win_merge_match & ~urgent & ~head_mask);
  end

  // A read that matches the slot issuing this cycle still reports it, and the read
  // queue drops that dependency itself, so the issue decision stays off this path.
  logic [PROBES-1:0][SLOTS-1:0] probe_match;

  always_comb begin
    for (int p = 0; p < PROBES; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        probe_match[p][s] = valid[s] && (block[s] == probe_block[p]);
      end
      probe_hit[p]  = |probe_match[p];
      probe_slot[p] = encode(probe_match[p]);
    end
  end

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (alloc) begin
        tail <= next_slot(tail);
      end
      if (do_issue) begin
        head <= next_slot(head);
      end
      case ({alloc, do_issue})
        2'b10:   count <= count + 1'b1;
        2'b01:   count <= count - 1'b1;
        default: count <= count;
      endcase
    end
  end

  // control flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid  <= '0;
      urgent <= '0;
    end else begin
      valid <= valid_next;
      for (int s = 0; s < SLOTS; s++) begin
        for (int p = 0; p < PROBES; p++) begin
          if (probe_mark[p] && probe_match[p][s]) begin
            urgent[s] <= 1'b1;
          end
        end
        if (merge && (merge_slot == SLOT_W'(s)) && place_urgent) begin
          urgent[s] <= 1'b1;
        end
        if (do_issue && (head == SLOT_W'(s))) begin
          urgent[s] <= 1'b0;
        end
        if (alloc && (tail == SLOT_W'(s))) begin
          urgent[s] <= place_urgent;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      block[tail]  <= place_req.block;
      hash[tail]   <= place_hash;
      client[tail] <= place_client;
    end
    if (alloc || merge) begin
      tag[place_slot] <= place_req.tag;
    end
  end

  assign urgent_any = |(urgent & valid);

  // data and strobes, one byte lane per RAM so that a merge writes only its own bytes
  for (genvar k = 0; k < STRB_W; k++) begin : g_lane
    logic              lane_we;
    logic [LANE_W-1:0] lane_wdata;
    logic [LANE_W-1:0] lane_rdata;

    assign lane_we    = alloc || (merge && place_req.strb[k]);
    assign lane_wdata = {place_req.strb[k], place_req.data[8*k+:8]};

    imc_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LANE_W)
    ) u_lane (
      .clk  (clk),
      .we   (lane_we),
      .waddr(place_slot),
      .wdata(lane_wdata),
      .re   (do_issue),
      .raddr(head),
      .rdata(lane_rdata)
    );

    assign issue_strb[k]        = lane_rdata[8];
    assign issue_data[8*k+:8]   = lane_rdata[7:0];
  end

  // checks
  a_no_overflow: assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !full);
  a_place_one: assert property (@(posedge clk) disable iff (!rst_n) !(alloc && merge));
  a_alloc_free: assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !valid[tail]);
  a_alloc_unique: assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !win_hit);
  a_merge_live: assert property (@(posedge clk) disable iff (!rst_n) merge |-> valid[merge_slot]);
  a_merge_not_issued: assert property (@(posedge clk) disable iff (!rst_n)
    merge |-> !(do_issue && (merge_slot == head)));
  a_win_match_live: assert property (@(posedge clk) disable iff (!rst_n) (win_match & ~valid) == '0);
  a_win_merge_sub: assert property (@(posedge clk) disable iff (!rst_n) (win_merge_match & ~win_match) == '0);
  a_win_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(win_match));
  a_count_match: assert property (@(posedge clk) disable iff (!rst_n) count == Q_CNT_W'($countones(valid)));
  a_pick_one: assert property (@(posedge clk) disable iff (!rst_n) load |-> $onehot(load_pick));
  a_issue_valid: assert property (@(posedge clk) disable iff (!rst_n) issue |-> valid[head]);

endmodule

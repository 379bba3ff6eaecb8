module imc_mem_rd_entry #(
    parameter  imc_pkg::imc_cfg_t CFG      = imc_pkg::IMC_CFG,
    parameter  int unsigned       RQ_IDX_W = 5,
    parameter  type               rd_req_t = imc_pkg::mem_rd_req_t,
    parameter  int unsigned       HOST_INFLIGHT = imc_pkg::rd_ops_in_flight(CFG),
    localparam int unsigned       SLOTS    = CFG.mem_write_queue,
    localparam int unsigned       SLOT_W   = $clog2(CFG.mem_write_queue),
    localparam int unsigned       ID_W     = CFG.axi_id_w
) (
    input logic clk,
    // the checks' disable iff reads the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // read clients
    input  logic    [imc_pkg::RD_CLIENTS-1:0] rd_req_valid,
    input  rd_req_t                           rd_req       [imc_pkg::RD_CLIENTS],
    output logic    [imc_pkg::RD_CLIENTS-1:0] rd_req_ready,
    output logic                              hostrd_credit,

    // order against the write entry stage and the write queue
    input  logic                                                 win_valid,
    input  logic                                                 win_place,
    input  logic                                                 win_alloc,
    input  logic [   imc_pkg::BLOCK_W-1:0]                       win_block,
    input  logic [             SLOT_W-1:0]                       place_slot,
    output logic [imc_pkg::RD_CLIENTS-1:0][imc_pkg::BLOCK_W-1:0] probe_block,
    output logic [imc_pkg::RD_CLIENTS-1:0]                       probe_mark,
    input  logic [imc_pkg::RD_CLIENTS-1:0]                       probe_hit,
    input  logic [imc_pkg::RD_CLIENTS-1:0][          SLOT_W-1:0] probe_slot,
    output logic [              SLOTS-1:0]                       wq_held,
    input  logic                                                 wr_issue,
    input  logic [             SLOT_W-1:0]                       wr_issue_slot,

    // entry decisions
    output logic [imc_pkg::RD_CLIENTS-1:0] rd_accept,
    output logic [imc_pkg::RD_CLIENTS-1:0] rd_push,
    output logic [imc_pkg::RD_CLIENTS-1:0] rd_win_match,
    output logic [imc_pkg::RD_CLIENTS-1:0] rd_dep,
    output logic [imc_pkg::RD_CLIENTS-1:0] rd_dep_win,
    output logic [imc_pkg::RD_CLIENTS-1:0] rq_any_dep_win,
    input  logic                           rd_direct,
    input  logic                           rd_bypass,

    // queues toward the pick and the check stage
    output logic    [imc_pkg::RD_CLIENTS-1:0]               rq_offer_valid,
    output logic    [imc_pkg::RD_CLIENTS-1:0][RQ_IDX_W-1:0] rq_offer_idx,
    output rd_req_t                                         rq_offer_req  [imc_pkg::RD_CLIENTS],
    output logic    [imc_pkg::RD_CLIENTS-1:0][RQ_IDX_W-1:0] rq_push_idx,
    input  logic    [imc_pkg::RD_CLIENTS-1:0]               rq_take,
    input  logic    [imc_pkg::RD_CLIENTS-1:0]               rq_done,
    input  logic    [imc_pkg::RD_CLIENTS-1:0]               rq_back,
    input  logic    [imc_pkg::RD_CLIENTS-1:0]               rq_release,
    input  logic    [imc_pkg::RD_CLIENTS-1:0]               rq_check,
    input  logic    [           RQ_IDX_W-1:0]               rc_idx,
    input  logic    [               ID_W-1:0]               rd_hit_id,

    // responses taken
    input logic            r_valid,
    input logic [ID_W-1:0] r_id,
    input logic            b_valid,
    input logic [ID_W-1:0] b_id
);

  import imc_pkg::*;

  localparam int unsigned HOST_Q = CFG.mem_read_queue;

  logic [RD_CLIENTS-1:0][SLOT_W-1:0] rd_dep_slot;
  logic [RD_CLIENTS-1:0]             rq_full;
  logic [RD_CLIENTS-1:0][ SLOTS-1:0] rq_held;
  logic                              wr_issued;
  logic [    SLOT_W-1:0]             wr_issued_slot;

  // entry and its order against queued writes
  always_comb begin
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_req_ready[c] = !rq_full[c];
      rd_accept[c]    = rd_req_valid[c] && !rq_full[c];
      rd_push[c]      = rd_accept[c] && !(rd_direct && (c == RDC_HOST));
      probe_block[c]  = rd_req[c].block;
      rd_win_match[c] = win_valid && (rd_req[c].block == win_block);
      rd_dep[c]       = 1'b0;
      rd_dep_win[c]   = 1'b0;
      rd_dep_slot[c]  = probe_slot[c];
      // a direct read finds no queued write to mark, so the mark needs no push
      probe_mark[c]   = rd_accept[c] && !rd_win_match[c];
      if (rd_win_match[c]) begin
        rd_dep[c]      = win_place;
        rd_dep_win[c]  = !win_place;
        rd_dep_slot[c] = place_slot;
      end else begin
        rd_dep[c] = probe_hit[c];
      end
    end
  end

  always_comb begin
    wq_held = '0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      wq_held = wq_held | rq_held[c];
    end
  end

  // A read's dependency on a queued write is cleared in the cycle after the
  // write issues, from these registers, so that the late issue reaches no
  // read queue. A dependency taken in the issue cycle itself is cleared with
  // the others, and the slot is not allocated again before the cycle after.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_issued <= 1'b0;
    end else begin
      wr_issued <= wr_issue;
    end
  end

  always_ff @(posedge clk) begin
    wr_issued_slot <= wr_issue_slot;
  end

  // one queue per client
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rq
    localparam int unsigned DEPTH = (c == RDC_HOST) ? CFG.mem_read_queue : CFG.local_queue;
    localparam int unsigned IDX_W = $clog2(DEPTH);
    // only the host queue's level drives a credit
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DEPTH-1:0] level;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [IDX_W-1:0] offer_idx;
    logic [IDX_W-1:0] push_idx;

    imc_mem_rdq #(
        .DEPTH(DEPTH),
        .SLOTS(SLOTS),
        .ID_W (ID_W),
        .req_t(rd_req_t)
    ) u_rdq (
        .clk          (clk),
        .rst_n        (rst_n),
        .arrive       (rd_accept[c]),
        .push         (rd_push[c]),
        .push_req     (rd_req[c]),
        .push_dep     (rd_dep[c]),
        .push_dep_slot(rd_dep_slot[c]),
        .push_dep_win (rd_dep_win[c]),
        .push_take    (rd_bypass && (c == RDC_HOST)),
        .push_idx     (push_idx),
        .full         (rq_full[c]),
        .level        (level),
        .offer_valid  (rq_offer_valid[c]),
        .offer_idx    (offer_idx),
        .offer_req    (rq_offer_req[c]),
        .take         (rq_take[c]),
        .done         (rq_done[c]),
        .back         (rq_back[c]),
        .release_entry(rq_release[c]),
        .check        (rq_check[c]),
        .check_idx    (rc_idx[IDX_W-1:0]),
        .back_id      (rd_hit_id),
        .place        (win_place),
        .place_alloc  (win_alloc),
        .place_block  (win_block),
        .place_slot   (place_slot),
        .any_dep_win  (rq_any_dep_win[c]),
        .wq_issue     (wr_issued),
        .wq_issue_slot(wr_issued_slot),
        .r_seen       (r_valid),
        .r_seen_id    (r_id),
        .b_seen       (b_valid),
        .b_seen_id    (b_id),
        .held         (rq_held[c])
    );

    assign rq_offer_idx[c] = RQ_IDX_W'(offer_idx);
    assign rq_push_idx[c]  = RQ_IDX_W'(push_idx);

    if (c == RDC_HOST) begin : g_credit
      // room for every host read op that passed the credit and has not
      // reached the queue
      assign hostrd_credit = !level[HOST_Q-HOST_INFLIGHT];
    end
  end

  // checks

  // the host read client has no ready, so a read that meets a full queue is lost
  if (HOST_INFLIGHT >= HOST_Q) begin : g_credit_check
    $error("imc_mem_rd_entry: mem_read_queue must exceed the %0d host reads in flight", HOST_INFLIGHT);
  end

  a_host_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid[RDC_HOST] |-> !rq_full[RDC_HOST]);
  a_direct_no_queued_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_direct |-> !probe_hit[RDC_HOST]);

  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd_check
    if (c != RDC_HOST) begin : g_held
      a_rd_req_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        (rd_req_valid[c] && !rd_req_ready[c]) |=> rd_req_valid[c]);
    end
  end

endmodule

module imc_host_aw #(
    parameter imc_pkg::imc_cfg_t CFG    = imc_pkg::IMC_CFG,
    parameter type               regs_t = imc_pkg::imc_regs_t
) (
    input logic  clk,
    input logic  rst_n,
    input regs_t regs,
    input logic  host_open,

    input  logic [   imc_pkg::AXI_ID_W-1:0] s_axi_awid,
    input  logic [imc_pkg::HOST_ADDR_W-1:0] s_axi_awaddr,
    input  logic [                     7:0] s_axi_awlen,
    input  logic [                     2:0] s_axi_awsize,
    input  logic [                     1:0] s_axi_awburst,
    input  logic                            s_axi_awvalid,
    output logic                            s_axi_awready,

    input  logic [imc_pkg::STRB_W-1:0] s_axi_wstrb,
    input  logic                       s_axi_wlast,
    input  logic                       s_axi_wvalid,
    output logic                       s_axi_wready,

    output logic [imc_pkg::AXI_ID_W-1:0] s_axi_bid,
    output logic [                  1:0] s_axi_bresp,
    output logic                         s_axi_bvalid,
    input  logic                         s_axi_bready,

    // line allocation
    input  logic                                  stall,
    input  logic                                  trk_free,
    input  logic                                  ar_conflict,
    output logic [      imc_pkg::HOST_LINE_W-1:0] next_line,
    output logic [      imc_pkg::HOST_LINE_W-1:0] check_line,
    output logic                                  alloc,
    output logic                                  line_take,
    output logic                                  alloc_full,
    output logic [$clog2(CFG.write_trackers)-1:0] alloc_burst,

    // line outcomes
    input logic [CFG.write_trackers-1:0]                                 trk_pending,
    input logic [CFG.write_trackers-1:0][$clog2(CFG.write_trackers)-1:0] trk_burst,
    input logic [CFG.write_trackers-1:0]                                 trk_resolve,
    input logic [CFG.write_trackers-1:0][                           1:0] trk_resp
);

  import imc_pkg::*;

  localparam int unsigned NB = CFG.write_trackers;
  localparam int unsigned NB_W = $clog2(NB);
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [2:0] SIZE_LINE = 3'd6;
  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned NID = 1 << AXI_ID_W;
  localparam int unsigned ROWS_PAD = 1 << NB_W;

  typedef struct packed {
    logic [HOST_LINE_W-1:0] line;
    logic [7:0]             len;
    logic                   err;
    logic                   oob;
    logic [NB_W-1:0]        burst;
  } aw_entry_t;

  // burst table
  logic      [                NB-1:0]                 used_q;
  logic      [                NB-1:0]                 wdone_q;
  logic      [          AXI_ID_W-1:0]                 id_q           [ NB];
  logic      [                   1:0]                 resp_q         [ NB];
  logic      [                NB-1:0]                 pred_valid_q;
  logic      [              NB_W-1:0]                 pred_q         [ NB];
  logic                                               free_valid;
  logic      [              NB_W-1:0]                 free_idx;
  // the free pick is taken whole, so its offer and next index are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [                NB-1:0]                 free_offered;
  logic      [              NB_W-1:0]                 free_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // last burst of each AWID, and the bursts taken in the last cycle
  logic      [              NB_W-1:0]                 id_tail_q      [NID];
  logic                                               taken_q;
  logic      [              NB_W-1:0]                 taken_idx_q;
  logic      [          AXI_ID_W-1:0]                 taken_id_q;
  logic      [              NB_W-1:0]                 taken_pred_q;
  logic                                               taken_link;
  logic                                               sent_q;
  logic      [              NB_W-1:0]                 sent_idx_q;

  // B pick
  logic      [                NB-1:0]                 b_ready;
  logic      [                NB-1:0]                 b_above_q;
  logic                                               b_any;
  logic                                               b_any_above;
  logic      [              NB_W-1:0]                 b_low_idx;
  logic      [              NB_W-1:0]                 b_above_idx;
  logic      [              NB_W-1:0]                 b_idx;
  logic      [                NB-1:0][AXI_ID_W+1:0]   b_words;
  logic      [            AXI_ID_W+1:0]               b_low_word;
  logic      [            AXI_ID_W+1:0]               b_above_word;

  aw_entry_t                                          aw_in;
  aw_entry_t                                          aw_head;
  logic                                               aw_full;
  logic                                               aw_empty;
  logic                                               aw_take;
  logic                                               aw_pop;
  logic                                               aw_push;
  logic                                               aw_queue_pop;
  logic                                               cur_load;
  logic                                               cur_valid_q;
  aw_entry_t                                          cur_q;
  logic      [       HOST_LINE_W-1:0]                 cur_line_q;
  logic      [       HOST_LINE_W-1:0]                 check_line_q;
  // the queue is sized so that it never fills, and its count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(AW_DEPTH+1)-1:0]                 aw_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               burst_bad;
  logic      [                   6:0]                 span_end;

  logic      [                   7:0]                 beat_q;
  logic                                               line_decerr;
  logic                                               drop;
  logic                                               w_take;
  logic                                               w_last;

  logic      [                NB-1:0]                 pending;
  logic      [                NB-1:0]                 resolve_q;
  logic      [              NB_W-1:0]                 resolve_burst_q[ NB];
  logic      [                   1:0]                 resolve_resp_q [ NB];
  logic      [                NB-1:0][NB-1:0]         resolve_row;
  logic      [                NB-1:0][NB-1:0]         open_row;
  logic      [                   1:0][NB-1:0][NB-1:0] resp_row;
  logic      [                NB-1:0]                 open_q;
  logic      [                NB-1:0]                 alloc_row_q;
  logic      [                NB-1:0]                 open_now;
  logic      [                   1:0][NB-1:0]         resp_any;
  logic      [                NB-1:0][   1:0]         resolve_set;
  logic                                               beat_decerr;
  logic                                               b_load;
  logic                                               b_fire;

  // AW check and queue
  assign span_end = {1'b0, s_axi_awaddr[11:6]} + {4'b0, s_axi_awlen[2:0]};
  assign burst_bad = (s_axi_awsize != SIZE_LINE)
                  || (s_axi_awlen > 8'd3)
                  || ((s_axi_awburst != BURST_INCR) && (s_axi_awburst != BURST_FIXED))
                  || ((s_axi_awburst == BURST_FIXED) && (s_axi_awlen != 8'd0))
                  || span_end[6];

  assign aw_in.line = s_axi_awaddr[HOST_ADDR_W-1:6];
  assign aw_in.len = s_axi_awlen;
  assign aw_in.err = burst_bad;
  assign aw_in.oob = ({1'b0, aw_in.line[HOST_LINE_W-1:6]} >= regs.host_pages);
  assign aw_in.burst = free_idx;

  assign s_axi_awready = host_open && !aw_full && free_valid;
  assign aw_take = s_axi_awvalid && s_axi_awready;

  imc_host_next #(
      .N(NB)
  ) u_free (
      .clk     (clk),
      .rst_n   (rst_n),
      .bits    (~used_q),
      .take    (aw_take),
      .valid   (free_valid),
      .idx     (free_idx),
      .offered (free_offered),
      .next_idx(free_next)
  );

  imc_fifo #(
      .DEPTH(AW_DEPTH),
      .T    (aw_entry_t)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_push),
      .push_data(aw_in),
      .full     (aw_full),
      .pop      (aw_queue_pop),
      .pop_data (aw_head),
      .empty    (aw_empty),
      .count    (aw_count)
  );

  // current burst, loaded straight from AW when the queue is empty
  assign cur_load = !cur_valid_q || aw_pop;
  assign aw_queue_pop = cur_load && !aw_empty;
  assign aw_push = aw_take && !(cur_load && aw_empty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_q <= '0;
      cur_line_q <= '0;
      check_line_q <= '0;
    end else if (cur_load) begin
      cur_valid_q <= !aw_empty || aw_take;
      cur_q <= aw_empty ? aw_in : aw_head;
      cur_line_q <= aw_empty ? aw_in.line : aw_head.line;
      check_line_q <= aw_empty ? aw_in.line : aw_head.line;
    end else if (w_take) begin
      // a burst that passed its check stays in one page
      cur_line_q[5:0]   <= cur_line_q[5:0] + 6'd1;
      check_line_q[5:0] <= check_line_q[5:0] + 6'd1;
    end
  end

  // W beats
  // the conflict check with pending reads, which W ready waits for, reads its
  // own copy of the line, because the trackers load the other one heavily
  assign next_line = cur_line_q;
  assign check_line = check_line_q;
  assign line_decerr = cur_q.oob;
  assign drop = cur_q.err || line_decerr;
  assign s_axi_wready = host_open && cur_valid_q && !stall && (drop || (trk_free && !ar_conflict));
  assign w_take = s_axi_wvalid && s_axi_wready;
  assign w_last = (beat_q == cur_q.len);
  assign aw_pop = w_take && w_last;

  // a line with no strobe set changes nothing, so it takes no tracker and makes no access
  assign line_take = w_take && !drop;
  assign alloc = line_take && (|s_axi_wstrb);
  assign beat_decerr = w_take && line_decerr && !cur_q.err;
  assign alloc_full = &s_axi_wstrb;
  assign alloc_burst = cur_q.burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (w_take) begin
      beat_q <= w_last ? 8'd0 : beat_q + 8'd1;
    end
  end

  // line outcomes are registered once, and every burst merges its own with an OR tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_q <= '0;
    end else begin
      resolve_q <= trk_resolve;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < NB; w++) begin
      resolve_burst_q[w] <= trk_burst[w];
      resolve_resp_q[w]  <= trk_resp[w];
    end
  end

  // each line's burst as a one-hot row, and a burst's column as the OR of all
  // rows, taken whole rows at a time in a balanced tree
  function automatic logic [NB-1:0] or_rows(input logic [NB-1:0][NB-1:0] rows);
    logic [ROWS_PAD-1:0][NB-1:0] level;
    level = '0;
    for (int w = 0; w < NB; w++) begin
      level[w] = rows[w];
    end
    for (int span = ROWS_PAD / 2; span >= 1; span = span / 2) begin
      for (int i = 0; i < span; i++) begin
        level[i] = level[i] | level[i+span];
      end
    end
    return level[0];
  endfunction

  always_comb begin
    for (int w = 0; w < NB; w++) begin
      resolve_row[w] = resolve_q[w] ? (NB'(1) << resolve_burst_q[w]) : '0;
      open_row[w] = trk_pending[w] ? (NB'(1) << trk_burst[w]) : '0;
      for (int bit_idx = 0; bit_idx < 2; bit_idx++) begin
        resp_row[bit_idx][w] = resolve_resp_q[w][bit_idx] ? resolve_row[w] : '0;
      end
    end
  end

  assign resp_any[0] = or_rows(resp_row[0]);
  assign resp_any[1] = or_rows(resp_row[1]);

  // open lines by burst are registered, which keeps the write trackers off the
  // B pick; they count a line until the cycle after it resolves, as its outcome
  // is merged only then, and a line allocated in the last cycle counts apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      alloc_row_q <= '0;
    end else begin
      open_q <= or_rows(open_row);
      alloc_row_q <= alloc ? (NB'(1) << alloc_burst) : '0;
    end
  end

  assign pending  = open_q | alloc_row_q;

  // the bursts with a line open now, or resolved in the last cycle, for the check below
  assign open_now = or_rows(open_row) | or_rows(resolve_row);

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      resolve_set[b] = {resp_any[1][b], resp_any[0][b]};
    end
  end

  // AWID order: a burst waits for the B of the burst before it with the same
  // AWID. That burst is looked up at the AW take, and joined a cycle later, off
  // the AWID input. It is still in the table if its slot holds the same AWID
  // and is not the new burst's own, because a later burst of that AWID would
  // have become the tail instead. A new burst cannot be ready for B before the
  // join, as its last W beat comes later.
  assign taken_link = taken_q && (taken_pred_q != taken_idx_q) && used_q[taken_pred_q]
                   && (id_q[taken_pred_q] == taken_id_q);

  // B in round-robin order among the bursts that are done and first of their
  // AWID; the bursts above the last one sent are kept as a mask, so that the
  // pick starts from flops
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      b_ready[b] = used_q[b] && wdone_q[b] && !pending[b] && !pred_valid_q[b];
    end
  end

  imc_host_pick #(
      .N(NB)
  ) u_b_low (
      .bits (b_ready),
      .found(b_any),
      .idx  (b_low_idx)
  );

  imc_host_pick #(
      .N(NB)
  ) u_b_above (
      .bits (b_ready & b_above_q),
      .found(b_any_above),
      .idx  (b_above_idx)
  );

  assign b_idx  = b_any_above ? b_above_idx : b_low_idx;

  // The AWID and response of each pick are carried up a tree of their own
  // beside the found bits, so the B registers see no read by the picked index.
  function automatic logic [AXI_ID_W+1:0] lowest_word(input logic [NB-1:0] bits,
                                                    input logic [NB-1:0][AXI_ID_W+1:0] words);
    logic [ROWS_PAD-1:0]               found;
    logic [ROWS_PAD-1:0][AXI_ID_W+1:0] word;
    found = ROWS_PAD'(bits);
    word  = '0;
    for (int i = 0; i < NB; i++) begin
      word[i] = words[i];
    end
    for (int level = 0; level < NB_W; level++) begin
      for (int i = 0; i < (ROWS_PAD >> (level + 1)); i++) begin
        word[i]  = found[2*i] ? word[2*i] : word[2*i+1];
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return word[0];
  endfunction

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      b_words[b] = {id_q[b], resp_q[b]};
    end
  end

  assign b_low_word   = lowest_word(b_ready, b_words);
  assign b_above_word = lowest_word(b_ready & b_above_q, b_words);
  assign b_fire = s_axi_bvalid && s_axi_bready;
  assign b_load = b_any && (!s_axi_bvalid || s_axi_bready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      wdone_q <= '0;
      pred_valid_q <= '0;
      for (int b = 0; b < NB; b++) begin
        b_above_q[b] <= (b > 0);
      end
      taken_q <= 1'b0;
      taken_idx_q <= '0;
      taken_id_q <= '0;
      taken_pred_q <= '0;
      sent_q <= 1'b0;
      sent_idx_q <= '0;
      for (int b = 0; b < NB; b++) begin
        id_q[b]   <= '0;
        resp_q[b] <= '0;
        pred_q[b] <= '0;
      end
      for (int i = 0; i < NID; i++) begin
        id_tail_q[i] <= '0;
      end
    end else begin
      // responses only grow: OKAY, SLVERR, DECERR
      for (int b = 0; b < NB; b++) begin
        if ((resolve_set[b] != RESP_OKAY) || (beat_decerr && (cur_q.burst == NB_W'(b)))) begin
          resp_q[b] <= resp_q[b] | resolve_set[b] | ((beat_decerr && (cur_q.burst == NB_W'(b))) ? RESP_DECERR : RESP_OKAY);
        end
      end
      if (aw_pop) begin
        wdone_q[cur_q.burst] <= 1'b1;
      end
      if (aw_take) begin
        used_q[free_idx] <= 1'b1;
        wdone_q[free_idx] <= 1'b0;
        id_q[free_idx] <= s_axi_awid;
        resp_q[free_idx] <= burst_bad ? RESP_SLVERR : RESP_OKAY;
        id_tail_q[s_axi_awid] <= free_idx;
      end

      // AWID order
      taken_q <= aw_take;
      taken_idx_q <= free_idx;
      taken_id_q <= s_axi_awid;
      taken_pred_q <= id_tail_q[s_axi_awid];
      // a burst's B releases the next one of its AWID a cycle later, from
      // registers, which also catches a join in the cycle of that B
      sent_q <= b_load;
      sent_idx_q <= b_idx;
      for (int b = 0; b < NB; b++) begin
        if (sent_q && pred_valid_q[b] && (pred_q[b] == sent_idx_q)) begin
          pred_valid_q[b] <= 1'b0;
        end
      end
      if (taken_q) begin
        pred_valid_q[taken_idx_q] <= taken_link;
        pred_q[taken_idx_q] <= taken_pred_q;
      end

      if (b_load) begin
        used_q[b_idx] <= 1'b0;
        for (int b = 0; b < NB; b++) begin
          b_above_q[b] <= (NB_W'(b) > b_idx);
        end
      end
    end
  end

  // B output; the choice between the two picks comes last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_bvalid <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= '0;
    end else if (b_load) begin
      s_axi_bvalid <= 1'b1;
      {s_axi_bid, s_axi_bresp} <= b_any_above ? b_above_word : b_low_word;
    end else if (b_fire) begin
      s_axi_bvalid <= 1'b0;
    end
  end

  // checks
  a_check_line :
  assert property (@(posedge clk) disable iff (!rst_n) cur_valid_q |-> (check_line_q == cur_line_q));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wstrb, s_axi_wlast}
  ));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> (s_axi_wlast == w_last));
  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !host_open |-> !s_axi_awready && !s_axi_wready);
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (open_now & ~pending) == '0);
  a_pred :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_load |-> !pred_valid_q[b_idx] && !(taken_q && (taken_idx_q == b_idx)));
  a_beat_burst :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> used_q[cur_q.burst] && !wdone_q[cur_q.burst]);

endmodule

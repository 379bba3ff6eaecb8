module imc_realloc #(
  parameter imc_pkg::imc_cfg_t CFG            = imc_pkg::IMC_CFG,
  parameter type               key_t          = imc_pkg::rb_key_t,
  parameter type               wr_t           = imc_pkg::rb_write_t,
  parameter type               rd_t           = imc_pkg::local_rd_t,
  parameter type               dec_t          = imc_pkg::dec_in_t,
  parameter int unsigned       LOCAL_INFLIGHT = imc_pkg::rd_ops_in_flight(CFG),
  parameter int unsigned       REPACK_QUEUE   = 8
) (
  input  logic                                                clk,
  input  logic                                                rst_n,
  output logic [CFG.realloc_entries-1:0]                      rb_valid,
  output key_t [CFG.realloc_entries-1:0]                      rb_key,
  output logic                                                rb_free_valid,
  output logic [imc_pkg::RB_W-1:0]                            rb_free_slot,
  output logic [CFG.repack_engines-1:0]                       lock_valid,
  output logic [CFG.repack_engines-1:0][imc_pkg::PAGE_W-1:0]  lock_page,
  input  logic [CFG.repack_engines-1:0]                       lock_take_valid,
  input  logic [CFG.repack_engines-1:0][imc_pkg::PAGE_W-1:0]  lock_take_page,
  input  logic [CFG.repack_engines-1:0]                       lock_release,
  input  logic                                                rb_claim,
  input  logic [imc_pkg::RB_W-1:0]                            rb_claim_slot,
  input  key_t                                                rb_claim_key,
  input  logic                                                rb_wr_valid,
  input  wr_t                                                 rb_wr,
  input  logic                                                local_rd_valid,
  input  rd_t                                                 local_rd,
  output logic                                                local_credit,
  output logic                                                local_out_valid,
  output dec_t                                                local_out,
  input  logic                                                local_out_ready,
  input  logic                                                drop_valid,
  input  logic [imc_pkg::PAGE_W-1:0]                          drop_page,
  input  logic                                                swap_drop_valid,
  input  logic [imc_pkg::PAGE_W-1:0]                          swap_drop_page,
  input  logic                                                repack_req_valid,
  input  logic [imc_pkg::PAGE_W-1:0]                          repack_req_page,
  input  logic                                                repack_pop,
  output logic                                                repack_valid,
  output logic [imc_pkg::PAGE_W-1:0]                          repack_page,
  output logic                                                rb_room,
  output logic                                                rb_unlock
);

  import imc_pkg::*;

  localparam int unsigned SLOTS = CFG.realloc_entries;
  localparam int unsigned ENGINES = CFG.repack_engines;
  localparam int unsigned QUEUE = CFG.local_read_queue;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE + 1);
  localparam int unsigned PENDING_W = 2;
  localparam int unsigned READERS_W = $clog2(QUEUE + 2);
  localparam int unsigned REPACK_CNT_W = $clog2(REPACK_QUEUE + 1);
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  // slots

  logic [SLOTS-1:0]                slot_valid;
  key_t [SLOTS-1:0]                slot_key;
  logic [SLOTS-1:0][PENDING_W-1:0] pending;
  logic [SLOTS-1:0][READERS_W-1:0] readers;
  logic [SLOTS-1:0]                valid_next;
  logic [SLOTS-1:0][PENDING_W-1:0] pending_next;
  logic [SLOTS-1:0][READERS_W-1:0] readers_next;
  logic [SLOTS-1:0]                free_next;
  logic [SLOTS-1:0]                free;
  logic [SLOTS-1:0]                free_q;
  logic [SLOTS-1:0]                first_hot;
  logic [SLOTS-1:0]                rest;
  logic [SLOTS-1:0]                second_hot;
  logic [RB_W-1:0]                 first_slot;
  logic [RB_W-1:0]                 second_slot;
  logic                            first_taken;

  // A slot is reused only when its key is gone and no data or read of it is
  // outstanding. Free slots are registered from the next slot state, so the
  // offer is picked from flops.
  assign first_hot  = free & (~free + 1'b1);
  assign rest       = free & ~first_hot;
  assign second_hot = rest & (~rest + 1'b1);

  always_comb begin
    first_slot  = '0;
    second_slot = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (first_hot[k]) begin
        first_slot = first_slot | RB_W'(k);
      end
      if (second_hot[k]) begin
        second_slot = second_slot | RB_W'(k);
      end
    end
  end

  // the claim arriving now was decided on the slot offered last cycle
  assign first_taken   = rb_claim && (rb_claim_slot == first_slot);
  assign rb_free_valid = first_taken ? (|rest) : (|free);
  assign rb_free_slot  = first_taken ? second_slot : first_slot;

  assign rb_valid = slot_valid;
  assign rb_key   = slot_key;

  // local read queue, with its head in a register of its own
  logic                   queue_full;
  logic                   queue_empty;
  rd_t                    queue_front;
  logic                   queue_push;
  logic                   queue_take;
  logic [QUEUE_CNT_W-1:0] queue_count;
  logic                   head_valid_q;
  rd_t                    queue_head;
  logic                   head_raw_q;
  logic [SLOTS-1:0]       head_hot_q;
  logic                   head_load;
  logic                   head_bypass;
  rd_t                    head_next;
  logic                   queue_pop;
  logic                   head_ready;
  logic                   push_raw;
  logic [SLOTS-1:0]       pending_busy;
  logic [SLOTS-1:0]       readers_busy;

  assign push_raw = local_rd_valid && (local_rd.tag.enc == DEC_RAW);

  // slot numbers index the slots at their own width
  logic [SLOT_W-1:0] claim_index;
  logic [SLOT_W-1:0] write_index;
  logic [SLOT_W-1:0] push_index;
  logic [SLOT_W-1:0] head_index;

  assign claim_index = rb_claim_slot[SLOT_W-1:0];
  assign write_index = rb_wr.slot[SLOT_W-1:0];
  assign push_index  = local_rd.slot[SLOT_W-1:0];
  assign head_index  = queue_head.slot[SLOT_W-1:0];

  if (RB_W > SLOT_W) begin : g_slot_top
    logic unused_slot_top;
    assign unused_slot_top = ^{rb_claim_slot[RB_W-1:SLOT_W], rb_wr.slot[RB_W-1:SLOT_W],
                               local_rd.slot[RB_W-1:SLOT_W], queue_head.slot[RB_W-1:SLOT_W],
                               head_next.slot[RB_W-1:SLOT_W]};
  end

  // slot state
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      logic claim_here;
      logic write_here;
      logic push_here;
      logic pop_here;
      claim_here = rb_claim && (rb_claim_slot == RB_W'(k));
      write_here = rb_wr_valid && (rb_wr.slot == RB_W'(k));
      push_here  = push_raw && (local_rd.slot == RB_W'(k));
      pop_here   = queue_pop && head_hot_q[k];

      valid_next[k] = slot_valid[k];
      if (claim_here) begin
        valid_next[k] = 1'b1;
      end else if ((drop_valid && (slot_key[k].page == drop_page))
                   || (swap_drop_valid && (slot_key[k].page == swap_drop_page))) begin
        valid_next[k] = 1'b0;
      end

      // a read leaving the queue frees its slot a cycle later, which keeps
      // the decompressor's ready off the slot pick
      pending_next[k] = pending[k] + PENDING_W'(claim_here) - PENDING_W'(write_here);
      readers_next[k] = readers[k] + READERS_W'(push_here) - READERS_W'(pop_here);
      free_next[k]    = !valid_next[k] && (pending_next[k] == '0) && (readers[k] == '0)
                        && !push_here;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
      pending    <= '0;
      readers    <= '0;
      free       <= '1;
      free_q     <= '0;
    end else begin
      slot_valid <= valid_next;
      pending    <= pending_next;
      readers    <= readers_next;
      free       <= free_next;
      free_q     <= free;
    end
  end

  always_ff @(posedge clk) begin
    if (rb_claim) begin
      slot_key[claim_index] <= rb_claim_key;
    end
  end

  assign rb_room = |(free & ~free_q);

  // line data

  logic [DATA_W-1:0] ram_rdata;

  imc_ram_1r1w #(
    .DEPTH(SLOTS),
    .WIDTH(DATA_W)
  ) u_data (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (rb_wr_valid),
    .waddr(write_index),
    .wdata(rb_wr.data),
    .re   (queue_pop && head_raw_q),
    .raddr(head_index),
    .rdata(ram_rdata)
  );

  // local reads, in order
  // The head is registered with its slot decoded, so that the slot counts and
  // the pending check read flops instead of the queue's read mux. A read that
  // finds the queue and the head register free goes straight to the head, and
  // keeps the queue's latency.
  logic     advance;
  hrd_tag_t out_tag;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      pending_busy[k] = (pending[k] != '0);
      readers_busy[k] = (readers[k] != '0);
    end
  end

  assign head_ready  = !head_raw_q || !(|(head_hot_q & pending_busy));
  assign advance     = !local_out_valid || local_out_ready;
  assign queue_pop   = advance && head_valid_q && head_ready;
  assign head_load   = !head_valid_q || queue_pop;
  assign head_bypass = head_load && queue_empty && local_rd_valid;
  assign queue_take  = head_load && !queue_empty;
  assign queue_push  = local_rd_valid && !head_bypass;
  assign head_next   = queue_empty ? local_rd : queue_front;

  imc_fifo #(
    .DEPTH(QUEUE),
    .T    (rd_t)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (queue_push),
    .push_data(local_rd),
    .full     (queue_full),
    .pop      (queue_take),
    .pop_data (queue_front),
    .empty    (queue_empty),
    .count    (queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_raw_q   <= 1'b0;
      head_hot_q   <= '0;
    end else if (head_load) begin
      head_valid_q <= queue_take || head_bypass;
      head_raw_q   <= (queue_take || head_bypass) && (head_next.tag.enc == DEC_RAW);
      for (int k = 0; k < SLOTS; k++) begin
        head_hot_q[k] <= (queue_take || head_bypass) && (head_next.tag.enc == DEC_RAW)
                         && (head_next.slot[SLOT_W-1:0] == SLOT_W'(k));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      queue_head <= head_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_out_valid <= 1'b0;
    end else if (advance) begin
      local_out_valid <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      out_tag <= queue_head.tag;
    end
  end

  always_comb begin
    local_out        = '0;
    local_out.tag    = out_tag;
    local_out.beat   = (out_tag.enc == DEC_RAW) ? ram_rdata : '0;
    local_out.err    = 1'b0;
    local_out.poison = 1'b0;
  end

  // room for every read the bank pipelines can still deliver; the head
  // register is one entry beyond the queue and is not counted
  assign local_credit = (queue_count <= QUEUE_CNT_W'(QUEUE - LOCAL_INFLIGHT));

  // repack requests, one entry per page

  logic                     repack_full;
  logic                     repack_empty;
  logic [REPACK_CNT_W-1:0]  repack_count;
  logic [REPACK_QUEUE-1:0]  queued;
  logic [REPACK_QUEUE-1:0][PAGE_W-1:0] queued_page;
  logic                     repack_dup;
  logic                     repack_push;
  logic                     repack_take;
  logic [REPACK_QUEUE-1:0]  queued_free_hot;
  logic [REPACK_QUEUE-1:0]  queued_free;

  always_comb begin
    repack_dup = 1'b0;
    for (int k = 0; k < REPACK_QUEUE; k++) begin
      if (queued[k] && (queued_page[k] == repack_req_page)) begin
        repack_dup = 1'b1;
      end
    end
  end

  // a request that finds the queue full is dropped: the page still holds
  // buffered lines, which the engines also find from the slot keys
  assign repack_push     = repack_req_valid && !repack_dup && !repack_full;
  assign repack_take     = repack_pop && !repack_empty;
  assign queued_free     = ~queued;
  assign queued_free_hot = queued_free & (~queued_free + 1'b1);

  imc_fifo #(
    .DEPTH(REPACK_QUEUE),
    .T    (logic [PAGE_W-1:0])
  ) u_repack (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (repack_push),
    .push_data(repack_req_page),
    .full     (repack_full),
    .pop      (repack_take),
    .pop_data (repack_page),
    .empty    (repack_empty),
    .count    (repack_count)
  );

  assign repack_valid = !repack_empty;

  logic unused_count;
  assign unused_count = ^repack_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      for (int k = 0; k < REPACK_QUEUE; k++) begin
        if (repack_push && queued_free_hot[k]) begin
          queued[k] <= 1'b1;
        end else if (repack_take && queued[k] && (queued_page[k] == repack_page)) begin
          queued[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < REPACK_QUEUE; k++) begin
      if (repack_push && queued_free_hot[k]) begin
        queued_page[k] <= repack_req_page;
      end
    end
  end

  // page locks; the unlock wake comes with the last answer that saw the lock,
  // two cycles after the layout's lock compare, so no tracker sleeps past it
  logic unlock_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid <= '0;
      unlock_q   <= 1'b0;
      rb_unlock  <= 1'b0;
    end else begin
      unlock_q  <= |(lock_release & lock_valid);
      rb_unlock <= unlock_q;
      for (int e = 0; e < ENGINES; e++) begin
        if (lock_take_valid[e]) begin
          lock_valid[e] <= 1'b1;
        end else if (lock_release[e]) begin
          lock_valid[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (lock_take_valid[e]) begin
        lock_page[e] <= lock_take_page[e];
      end
    end
  end

  // checks

  if (SLOTS > (1 << RB_W)) begin : g_slots_check
    $error("imc_realloc: realloc_entries does not fit the slot field");
  end

  // the credit falls while up to LOCAL_INFLIGHT local reads are still in the
  // bank pipelines, and each of them must find room in the queue
  if (LOCAL_INFLIGHT >= QUEUE) begin : g_credit_check
    $error("imc_realloc: local_read_queue must exceed the %0d local reads in flight", LOCAL_INFLIGHT);
  end

  property claim_free_or_same;
    @(posedge clk) disable iff (!rst_n)
      rb_claim |-> free[claim_index]
                   || (slot_valid[claim_index] && slot_key[claim_index] == rb_claim_key);
  endproperty
  property claim_no_overflow;
    @(posedge clk) disable iff (!rst_n)
      rb_claim |-> pending[claim_index] != '1;
  endproperty
  property write_was_claimed;
    @(posedge clk) disable iff (!rst_n)
      rb_wr_valid |-> (pending[write_index] != '0) || (rb_claim && rb_claim_slot == rb_wr.slot);
  endproperty
  // the read tracker holds a younger write of the line until an older read's data is in
  property claim_unread;
    @(posedge clk) disable iff (!rst_n)
      rb_claim |-> readers[claim_index] == '0;
  endproperty
  property read_of_live_slot;
    @(posedge clk) disable iff (!rst_n)
      push_raw |-> slot_valid[push_index] && readers[push_index] != '1;
  endproperty
  property queue_room;
    @(posedge clk) disable iff (!rst_n) local_rd_valid |-> !queue_full;
  endproperty
  property free_is_free;
    @(posedge clk) disable iff (!rst_n)
      (free & (slot_valid | pending_busy | readers_busy)) == '0;
  endproperty
  property free_lags_once;
    @(posedge clk) disable iff (!rst_n)
      ((~slot_valid & ~pending_busy & ~readers_busy) & $past(~slot_valid & ~pending_busy & ~readers_busy)
       & ~free) == '0;
  endproperty
  property head_hot_matches;
    @(posedge clk) disable iff (!rst_n)
      head_valid_q && head_raw_q |-> head_hot_q == (SLOTS'(1) << head_index);
  endproperty
  property out_stable;
    @(posedge clk) disable iff (!rst_n)
      local_out_valid && !local_out_ready |=> local_out_valid && $stable(local_out);
  endproperty
  property take_unlocked;
    @(posedge clk) disable iff (!rst_n)
      (|lock_take_valid) |-> !(|(lock_take_valid & lock_valid));
  endproperty

  a_claim_free_or_same: assert property (claim_free_or_same);
  a_claim_no_overflow:  assert property (claim_no_overflow);
  a_write_was_claimed:  assert property (write_was_claimed);
  a_claim_unread:       assert property (claim_unread);
  a_read_of_live_slot:  assert property (read_of_live_slot);
  a_queue_room:         assert property (queue_room);
  a_head_hot_matches:   assert property (head_hot_matches);
  a_free_is_free:       assert property (free_is_free);
  a_free_lags_once:     assert property (free_lags_once);
  a_out_stable:         assert property (out_stable);
  a_take_unlocked:      assert property (take_unlocked);

endmodule

module tb_realloc_lock;

  import imc_pkg::*;
  import imc_tb_pkg::u64_t;
  import imc_tb_pkg::tb_rand_start;
  import imc_tb_pkg::tb_rand_next;
  import imc_tb_pkg::tb_rand_next_range;
  import imc_tb_pkg::STREAM_TEST;

  localparam int unsigned SLOTS = 4;
  localparam int unsigned ENGINES = 2;
  localparam int unsigned QUEUE = 8;
  localparam int unsigned MAX_READERS = 6;
  localparam int unsigned DRAIN_BOUND = 2;
  localparam logic [1:0] ENC_COMP = 2'd0;
  localparam logic [1:0] ENC_RAW = 2'd1;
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

  typedef struct packed {
    logic [TRK_W-1:0] trk;
    logic [1:0] enc;
    logic [BUCKET_W-1:0] offset;
    logic rmw;
    logic [1:0] slot;
  } read_t;

  // random wishes, registered; the handshakes below keep to the unit's input rules
  logic [ENGINES-1:0] take;
  logic [ENGINES-1:0][1:0] take_page;
  logic [ENGINES-1:0] release_req;
  logic [1:0] probe_page;
  logic want_claim;
  logic [1:0] claim_slot;
  logic [1:0] claim_page;
  logic want_write;
  logic [1:0] write_slot;
  logic want_drop;
  logic [1:0] drop_page;
  logic want_swap_drop;
  logic [1:0] swap_drop_page;
  logic want_read;
  read_t next_read;
  logic out_ready;

  // reference state
  logic [SLOTS-1:0] m_valid;
  logic [SLOTS-1:0][1:0] m_key;
  logic [SLOTS-1:0][1:0] m_pending;
  logic [SLOTS-1:0][2:0] m_readers;
  logic [SLOTS-1:0] m_free;
  logic [ENGINES-1:0] m_lock;
  logic [ENGINES-1:0][1:0] m_page;
  read_t expected [$];
  int unsigned depth;
  read_t head;
  logic [TRK_W-1:0] push_seq;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      m_free[k] = !m_valid[k] && (m_pending[k] == '0) && (m_readers[k] == '0);
    end
  end

  logic [ENGINES-1:0] lock_take_valid;
  logic [ENGINES-1:0] lock_release;
  logic rb_claim;
  logic rb_wr_valid;
  logic drop_valid;
  logic swap_drop_valid;
  logic local_rd_valid;
  logic local_issue;
  logic [4:0] local_line_init;
  logic local_arrive;
  logic [4:0] local_line;
  logic local_credit;
  logic [3:0] local_count;
  read_t arrive_read;

  assign lock_take_valid = rst_n ? (take & ~m_lock) : '0;
  assign lock_release = rst_n ? release_req : '0;
  assign rb_claim = rst_n && want_claim && m_free[claim_slot] && (m_pending[claim_slot] != 2'd3);
  assign rb_wr_valid = rst_n && want_write && (m_pending[write_slot] != '0);
  assign drop_valid = rst_n && want_drop;
  assign swap_drop_valid = rst_n && want_swap_drop;

  // A read is sent in a cycle that sees the credit and arrives five cycles
  // later with the fields drawn then. A raw read that then finds its slot dead
  // or at its reader limit arrives as a compressed read.
  assign local_issue = rst_n && want_read && local_credit;
  assign local_rd_valid = rst_n && local_arrive;

  always_comb begin
    arrive_read = next_read;
    if ((next_read.enc == ENC_RAW)
        && !(m_valid[next_read.slot] && (m_readers[next_read.slot] != 3'(MAX_READERS)))) begin
      arrive_read.enc = ENC_COMP;
    end
  end

  logic [3:0] rb_valid;
  logic [ENGINES-1:0] lock_valid;
  logic [ENGINES-1:0][PAGE_W-1:0] lock_page;
  logic local_out_valid;
  logic [TRK_W-1:0] local_out_trk;
  logic [1:0] local_out_enc;
  logic [BUCKET_W-1:0] local_out_offset;
  logic local_out_rmw;
  logic rb_unlock;

  // the block's read credit, 6 local reads in flight into a queue of 8, where
  // the formal job keeps the core's smaller defaults
  realloc_lock_core #(
    .LOCAL_READ_QUEUE(QUEUE),
    .LOCAL_INFLIGHT  (6)
  ) u_core (
    .clk             (clk),
    .rst_n           (rst_n),
    .rb_valid        (rb_valid),
    .lock_valid      (lock_valid),
    .lock_page       (lock_page),
    .lock_take_valid (lock_take_valid),
    .lock_take_page  ({PAGE_W'(take_page[1]), PAGE_W'(take_page[0])}),
    .lock_release    (lock_release),
    .rb_claim        (rb_claim),
    .rb_claim_slot   (RB_W'(claim_slot)),
    .rb_claim_page   (PAGE_W'(claim_page)),
    .rb_wr_valid     (rb_wr_valid),
    .rb_wr_slot      (RB_W'(write_slot)),
    .local_issue     (local_issue),
    .local_line_init (local_line_init),
    .local_arrive    (local_arrive),
    .local_line      (local_line),
    .local_credit    (local_credit),
    .local_count     (local_count),
    .local_rd_valid  (local_rd_valid),
    .local_rd_slot   (RB_W'(next_read.slot)),
    .local_rd_trk    (push_seq),
    .local_rd_enc    (arrive_read.enc),
    .local_rd_offset (next_read.offset),
    .local_rd_rmw    (next_read.rmw),
    .local_out_valid (local_out_valid),
    .local_out_trk   (local_out_trk),
    .local_out_enc   (local_out_enc),
    .local_out_offset(local_out_offset),
    .local_out_rmw   (local_out_rmw),
    .local_out_ready (out_ready),
    .drop_valid      (drop_valid),
    .drop_page       (PAGE_W'(drop_page)),
    .swap_drop_valid (swap_drop_valid),
    .swap_drop_page  (PAGE_W'(swap_drop_page)),
    .rb_unlock       (rb_unlock)
  );

  logic out_fire;
  logic head_match;
  logic model_hit;
  logic unit_hit;
  logic can_drain;

  assign out_fire = local_out_valid && out_ready;
  assign head_match = (depth != 0) && (local_out_trk == head.trk) && (local_out_enc == head.enc)
                      && (local_out_offset == head.offset) && (local_out_rmw == head.rmw);
  assign model_hit = (m_lock[0] && (m_page[0] == probe_page)) || (m_lock[1] && (m_page[1] == probe_page));
  assign unit_hit = (lock_valid[0] && (lock_page[0] == PAGE_W'(probe_page)))
                    || (lock_valid[1] && (lock_page[1] == PAGE_W'(probe_page)));
  assign can_drain = (depth != 0) && (m_pending == '0);

  int unsigned cycle;
  int unsigned reads;
  int unsigned delivered;
  int unsigned unlocks;
  int unsigned lookups;
  int unsigned credit_low;
  int unsigned local_full;
  int unsigned failed;
  int unsigned ready_pct;
  int unsigned claim_pct;
  int unsigned write_pct;

  // model first, on the values of the closing cycle, then the next wishes
  // the model updates in place so that later lines of the same edge see it
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid = '0;
      m_pending = '0;
      m_readers = '0;
      m_lock = '0;
      push_seq = '0;
      expected.delete();
      depth = 0;
      head = '0;
    end else begin
      read_t pushed;
      read_t left;
      bit push;
      bit pop;
      push = local_rd_valid;
      pop = out_fire;
      pushed = arrive_read;
      pushed.trk = push_seq;
      left = head;
      for (int k = 0; k < SLOTS; k++) begin
        if (rb_claim && (claim_slot == 2'(k))) begin
          m_valid[k] = 1'b1;
          m_key[k] = claim_page;
        end else if ((drop_valid && (m_key[k] == drop_page))
                     || (swap_drop_valid && (m_key[k] == swap_drop_page))) begin
          m_valid[k] = 1'b0;
        end
        m_pending[k] = m_pending[k] + 2'(rb_claim && (claim_slot == 2'(k)))
                       - 2'(rb_wr_valid && (write_slot == 2'(k)));
        m_readers[k] = m_readers[k] + 3'(push && (pushed.enc == ENC_RAW) && (pushed.slot == 2'(k)))
                       - 3'(pop && (left.enc == ENC_RAW) && (left.slot == 2'(k)));
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (lock_take_valid[e]) begin
          m_lock[e] = 1'b1;
          m_page[e] = take_page[e];
        end else if (lock_release[e]) begin
          m_lock[e] = 1'b0;
        end
      end
      if (pop) begin
        void'(expected.pop_front());
        delivered++;
      end
      if (push) begin
        expected.push_back(pushed);
        push_seq = push_seq + 1'b1;
        reads++;
      end
      depth = expected.size();
      head = (depth != 0) ? expected[0] : '0;
      if (rb_unlock) begin
        unlocks++;
      end
      if (model_hit) begin
        lookups++;
      end
      credit_low += int'(!local_credit);
      local_full += int'(local_count == 4'(QUEUE));
    end

    if ((cycle % 500) == 0) begin
      ready_pct = draw_range(20, 100);
      claim_pct = draw_range(5, 60);
      write_pct = draw_range(20, 90);
    end
    cycle <= cycle + 1;

    // one draw a statement, so both simulators draw in the same order
    for (int e = 0; e < ENGINES; e++) begin
      take[e] <= (draw_range(0, 9) == 0);
      take_page[e] <= 2'(draw());
      release_req[e] <= (draw_range(0, 5) == 0);
    end
    probe_page <= 2'(draw());
    want_claim <= (draw_range(0, 99) < claim_pct);
    claim_slot <= 2'(draw());
    claim_page <= 2'(draw());
    want_write <= (draw_range(0, 99) < write_pct);
    write_slot <= 2'(draw());
    want_drop <= (draw_range(0, 15) == 0);
    drop_page <= 2'(draw());
    want_swap_drop <= (draw_range(0, 23) == 0);
    swap_drop_page <= 2'(draw());
    want_read <= (draw_range(0, 1) == 0);
    next_read.trk <= '0;
    next_read.enc <= 2'(draw());
    next_read.offset <= 3'(draw());
    next_read.rmw <= 1'(draw());
    next_read.slot <= 2'(draw());
    out_ready <= (draw_range(1, 100) <= ready_pct);
  end
  /* verilator lint_on BLKSEQ */

  // page locks
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    a_release_bound: assert property (@(posedge clk) disable iff (!rst_n)
      lock_release[e] && lock_valid[e] && !lock_take_valid[e] |=> !lock_valid[e] ##1 rb_unlock)
    else begin
      failed++;
      $error("engine %0d: lock not clear a cycle after its release, or no unlock pulse a cycle later", e);
    end

    a_take: assert property (@(posedge clk) disable iff (!rst_n)
      lock_take_valid[e] |=> lock_valid[e] && (lock_page[e] == PAGE_W'($past(take_page[e]))))
    else begin
      failed++;
      $error("engine %0d: taken lock not held", e);
    end
  end

  a_lock_state: assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> (lock_valid == m_lock))
  else begin
    failed++;
    $error("lock state %b, model %b", $sampled(lock_valid), $sampled(m_lock));
  end

  a_lookup: assert property (@(posedge clk) disable iff (!rst_n) model_hit |-> unit_hit)
  else begin
    failed++;
    $error("locked page %0d not seen by a lookup", probe_page);
  end

  a_unlock_cause: assert property (@(posedge clk) disable iff (!rst_n)
    rb_unlock |-> $past(|(lock_release & lock_valid), 2))
  else begin
    failed++;
    $error("unlock pulse without a release");
  end

  a_slot_state: assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> (rb_valid == m_valid))
  else begin
    failed++;
    $error("slot state %b, model %b", $sampled(rb_valid), $sampled(m_valid));
  end

  // local read queue
  a_in_order: assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> head_match)
  else begin
    failed++;
    $error("local read out of order: trk %0d, expected %0d", $sampled(local_out_trk), $sampled(head.trk));
  end

  a_none_extra: assert property (@(posedge clk) disable iff (!rst_n)
    local_out_valid |-> (depth != 0))
  else begin
    failed++;
    $error("local read delivered that was never accepted");
  end

  logic stalled;

  assign stalled = can_drain && out_ready && !out_fire;

  a_local_room: assert property (@(posedge clk) disable iff (!rst_n)
    local_rd_valid |-> (local_count != 4'(QUEUE)))
  else begin
    failed++;
    $error("local read met a full queue");
  end

  a_local_credit: assert property (@(posedge clk) disable iff (!rst_n)
    (int'(local_count) + $countones(local_line)) <= QUEUE)
  else begin
    failed++;
    $error("%0d local reads queued and %0d in flight exceed the queue", $sampled(local_count),
           $sampled($countones(local_line)));
  end

  a_drain_bound: assert property (@(posedge clk) disable iff (!rst_n)
    stalled [* DRAIN_BOUND] |=> !stalled)
  else begin
    failed++;
    $error("ready local read held beyond %0d cycles", DRAIN_BOUND);
  end

  initial begin
    stim_rand = tb_rand_start(STREAM_TEST);
    cycle = 0;
    reads = 0;
    delivered = 0;
    unlocks = 0;
    lookups = 0;
    credit_low = 0;
    local_full = 0;
    local_line_init = 5'(draw());
    failed = 0;
    ready_pct = 100;
    claim_pct = 50;
    write_pct = 50;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("reads %0d, delivered %0d, unlock pulses %0d, lookups of locked pages %0d",
             reads, delivered, unlocks, lookups);
    $display("cycles with the credit low %0d, cycles with the local queue full %0d", credit_low, local_full);
    if ((delivered < CYCLES / 10) || (unlocks < 100) || (lookups < 100)) begin
      failed++;
      $error("too little traffic");
    end
    $display("%0d passed, %0d failed", delivered + unlocks + lookups - failed, failed);
    if (failed != 0) begin
      $fatal(1, "formal_sva realloc_lock failed");
    end
    $finish;
  end

endmodule

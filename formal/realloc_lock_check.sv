// the proof starts from the declared values of the checker's registers
/* verilator lint_off PROCASSINIT */
module realloc_lock_check (
  input logic       clk,
  input logic [1:0] take,
  input logic [1:0] take_page_0,
  input logic [1:0] take_page_1,
  input logic [1:0] release_req,
  input logic [1:0] probe_page,
  input logic       want_claim,
  input logic [1:0] claim_slot,
  input logic [1:0] claim_page,
  input logic       want_write,
  input logic [1:0] write_slot,
  input logic       want_drop,
  input logic [1:0] drop_page,
  input logic       want_swap_drop,
  input logic [1:0] swap_drop_page,
  input logic       want_read,
  input logic       line_init,
  input logic [1:0] read_slot,
  input logic [1:0] read_enc,
  input logic [2:0] read_offset,
  input logic       read_rmw,
  input logic       out_ready
);

  localparam int unsigned PAGE_W = 27;
  localparam int unsigned RB_W = 5;
  localparam int unsigned TRK_W = 8;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned ENGINES = 2;
  localparam int unsigned QUEUE = 4;
  localparam int unsigned SHADOW = 8;
  localparam int unsigned MAX_READERS = 6;
  localparam int unsigned DRAIN_BOUND = 2;
  localparam logic [1:0] ENC_COMP = 2'd0;
  localparam logic [1:0] ENC_RAW = 2'd1;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // stimulus that keeps to the unit's input rules
  logic [SLOTS-1:0]       m_valid = '0;
  logic [SLOTS-1:0][1:0]  m_key;
  logic [SLOTS-1:0][1:0]  m_pending = '0;
  logic [SLOTS-1:0][2:0]  m_readers = '0;
  logic [SLOTS-1:0]       m_free;
  logic [ENGINES-1:0]     m_lock = '0;
  logic [ENGINES-1:0][1:0] m_page;
  logic [2:0]             inflight = '0;
  logic [TRK_W-1:0]       push_seq = '0;
  logic [TRK_W-1:0]       out_seq = '0;
  logic [SHADOW-1:0][1:0] sh_enc;
  logic [SHADOW-1:0][2:0] sh_offset;
  logic [SHADOW-1:0]      sh_rmw;
  logic [SHADOW-1:0][1:0] sh_slot;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      m_free[k] = !m_valid[k] && (m_pending[k] == '0) && (m_readers[k] == '0);
    end
  end

  logic [ENGINES-1:0]   lock_take_valid;
  logic [ENGINES-1:0]   lock_release;
  logic                 rb_claim;
  logic                 rb_wr_valid;
  logic                 local_issue;
  logic                 local_arrive;
  logic                 local_line;
  logic                 local_credit;
  logic [2:0]           local_count;
  logic                 local_rd_valid;
  logic                 raw_ok;
  logic [1:0]           arrive_enc;
  logic                 drop_valid;
  logic                 swap_drop_valid;

  assign lock_take_valid = rst_n ? (take & ~m_lock) : '0;
  assign lock_release = rst_n ? release_req : '0;
  assign rb_claim = rst_n && want_claim && m_free[claim_slot] && (m_pending[claim_slot] != 2'd3);
  assign rb_wr_valid = rst_n && want_write && (m_pending[write_slot] != '0);
  assign drop_valid = rst_n && want_drop;
  assign swap_drop_valid = rst_n && want_swap_drop;

  // A read is sent in a cycle that sees the credit and arrives in the next
  // one. Its fields are drawn on arrival, and a raw read that then finds its
  // slot dead or at its reader limit arrives as a compressed read instead.
  assign local_issue = rst_n && want_read && local_credit;
  assign local_rd_valid = rst_n && local_arrive;
  assign raw_ok = m_valid[read_slot] && (m_readers[read_slot] != 3'(MAX_READERS));
  assign arrive_enc = ((read_enc == ENC_RAW) && !raw_ok) ? ENC_COMP : read_enc;

  logic [3:0]              rb_valid;
  logic [1:0]              lock_valid;
  logic [1:0][PAGE_W-1:0]  lock_page;
  logic                    local_out_valid;
  logic [TRK_W-1:0]        local_out_trk;
  logic [1:0]              local_out_enc;
  logic [2:0]              local_out_offset;
  logic                    local_out_rmw;
  logic                    rb_unlock;

  realloc_lock_core u_core (
    .clk             (clk),
    .rst_n           (rst_n),
    .rb_valid        (rb_valid),
    .lock_valid      (lock_valid),
    .lock_page       (lock_page),
    .lock_take_valid (lock_take_valid),
    .lock_take_page  ({PAGE_W'(take_page_1), PAGE_W'(take_page_0)}),
    .lock_release    (lock_release),
    .rb_claim        (rb_claim),
    .rb_claim_slot   (RB_W'(claim_slot)),
    .rb_claim_page   (PAGE_W'(claim_page)),
    .rb_wr_valid     (rb_wr_valid),
    .rb_wr_slot      (RB_W'(write_slot)),
    .local_issue     (local_issue),
    .local_line_init (line_init),
    .local_arrive    (local_arrive),
    .local_line      (local_line),
    .local_credit    (local_credit),
    .local_count     (local_count),
    .local_rd_valid  (local_rd_valid),
    .local_rd_slot   (RB_W'(read_slot)),
    .local_rd_trk    (push_seq),
    .local_rd_enc    (arrive_enc),
    .local_rd_offset (read_offset),
    .local_rd_rmw    (read_rmw),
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

  logic       out_fire;
  logic [2:0] out_index;
  logic [2:0] push_index;

  assign out_fire = local_out_valid && out_ready;
  assign out_index = out_seq[2:0];
  assign push_index = push_seq[2:0];

  // reference model
  always_ff @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (rb_claim && (claim_slot == 2'(k))) begin
        m_valid[k] <= 1'b1;
        m_key[k] <= claim_page;
      end else if ((drop_valid && (m_key[k] == drop_page))
                   || (swap_drop_valid && (m_key[k] == swap_drop_page))) begin
        m_valid[k] <= 1'b0;
      end
      m_pending[k] <= m_pending[k] + 2'(rb_claim && (claim_slot == 2'(k)))
                      - 2'(rb_wr_valid && (write_slot == 2'(k)));
      m_readers[k] <= m_readers[k]
                      + 3'(local_rd_valid && (arrive_enc == ENC_RAW) && (read_slot == 2'(k)))
                      - 3'(out_fire && (sh_enc[out_index] == ENC_RAW) && (sh_slot[out_index] == 2'(k)));
    end

    if (local_rd_valid) begin
      sh_enc[push_index] <= arrive_enc;
      sh_offset[push_index] <= read_offset;
      sh_rmw[push_index] <= read_rmw;
      sh_slot[push_index] <= read_slot;
      push_seq <= push_seq + 1'b1;
    end
    if (out_fire) begin
      out_seq <= out_seq + 1'b1;
    end
    inflight <= inflight + 3'(local_rd_valid) - 3'(out_fire);

    for (int e = 0; e < ENGINES; e++) begin
      if (lock_take_valid[e]) begin
        m_lock[e] <= 1'b1;
      end else if (lock_release[e]) begin
        m_lock[e] <= 1'b0;
      end
    end
    if (lock_take_valid[0]) begin
      m_page[0] <= take_page_0;
    end
    if (lock_take_valid[1]) begin
      m_page[1] <= take_page_1;
    end
  end

  // history for the lock bound and the drain bound
  logic [ENGINES-1:0] released_q = '0;
  logic [ENGINES-1:0] released_q2 = '0;
  logic               any_release_q = 1'b0;
  logic               any_release_q2 = 1'b0;
  logic [1:0]         stall = '0;
  logic               can_drain;

  assign can_drain = (inflight != '0) && (m_pending == '0) && out_ready && !out_fire;

  always_ff @(posedge clk) begin
    released_q <= lock_release & lock_valid & ~lock_take_valid;
    released_q2 <= released_q;
    any_release_q <= |(lock_release & lock_valid);
    any_release_q2 <= any_release_q;
    stall <= can_drain ? ((stall == 2'd3) ? stall : stall + 1'b1) : '0;
  end

  logic model_hit;
  logic unit_hit;

  assign model_hit = (m_lock[0] && (m_page[0] == probe_page)) || (m_lock[1] && (m_page[1] == probe_page));
  assign unit_hit = (lock_valid[0] && (lock_page[0] == PAGE_W'(probe_page)))
                    || (lock_valid[1] && (lock_page[1] == PAGE_W'(probe_page)));

  // page locks
  a_lock_state: assert property (@(posedge clk) !rst_n || (lock_valid == m_lock));

  a_lookup: assert property (@(posedge clk) !rst_n || !model_hit || unit_hit);

  a_release_bound: assert property (@(posedge clk)
    !rst_n || ((lock_valid & released_q) == '0));

  a_unlock_bound: assert property (@(posedge clk) !rst_n || (released_q2 == '0) || rb_unlock);

  a_unlock_cause: assert property (@(posedge clk) !rst_n || !rb_unlock || any_release_q2);

  a_slot_state: assert property (@(posedge clk) !rst_n || (rb_valid == m_valid));

  // local read queue: every read leaves once, in order, with its own tag
  a_in_order: assert property (@(posedge clk)
    !rst_n || !out_fire || ((local_out_trk == out_seq) && (local_out_enc == sh_enc[out_index])
                            && (local_out_offset == sh_offset[out_index])
                            && (local_out_rmw == sh_rmw[out_index])));

  a_none_extra: assert property (@(posedge clk) !rst_n || !local_out_valid || (inflight != '0));

  a_drain_bound: assert property (@(posedge clk) !rst_n || (stall <= 2'(DRAIN_BOUND)));

  // Every local read finds room in the queue of 4. The queue's count and the
  // read between the credit and the buffer never exceed it.
  a_local_room: assert property (@(posedge clk) !rst_n || !local_rd_valid || (local_count != 3'(QUEUE)));

  a_local_credit: assert property (@(posedge clk) !rst_n || ((local_count + 3'(local_line)) <= 3'(QUEUE)));

  c_full: cover property (@(posedge clk) rst_n && (local_count == 3'(QUEUE)) && out_fire);
  c_wait: cover property (@(posedge clk) rst_n && local_out_valid && (local_out_enc == ENC_RAW)
                          && (m_readers != '0) && (m_pending != '0));
  c_unlock: cover property (@(posedge clk) rb_unlock && (lock_valid == 2'b01));

endmodule

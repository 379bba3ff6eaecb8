module imc_mem_rdq #(
  parameter int unsigned DEPTH = 8,
  parameter int unsigned SLOTS = 64,
  parameter int unsigned ID_W  = 8,
  parameter type         req_t = imc_pkg::mem_rd_req_t
) (
  input  logic                        clk,
  // the checks' disable iff reads the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                        arrive,
  input  logic                        push,
  input  req_t                        push_req,
  input  logic                        push_dep,
  input  logic [$clog2(SLOTS)-1:0]    push_dep_slot,
  input  logic                        push_dep_win,
  input  logic                        push_take,
  output logic [$clog2(DEPTH)-1:0]    push_idx,
  output logic                        full,
  output logic [DEPTH-1:0]            level,
  output logic                        offer_valid,
  output logic [$clog2(DEPTH)-1:0]    offer_idx,
  output req_t                        offer_req,
  input  logic                        take,
  input  logic                        done,
  input  logic                        back,
  input  logic                        release_entry,
  input  logic                        check,
  input  logic [$clog2(DEPTH)-1:0]    check_idx,
  input  logic [ID_W-1:0]             back_id,
  input  logic                        place,
  input  logic                        place_alloc,
  input  logic [imc_pkg::BLOCK_W-1:0] place_block,
  input  logic [$clog2(SLOTS)-1:0]    place_slot,
  output logic                        any_dep_win,
  input  logic                        wq_issue,
  input  logic [$clog2(SLOTS)-1:0]    wq_issue_slot,
  input  logic                        r_seen,
  input  logic [ID_W-1:0]             r_seen_id,
  input  logic                        b_seen,
  input  logic [ID_W-1:0]             b_seen_id,
  output logic [SLOTS-1:0]            held
);

  localparam int unsigned IDX_W  = $clog2(DEPTH);
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  // entries
  req_t              req      [DEPTH];
  logic [DEPTH-1:0]  valid;
  logic [DEPTH-1:0]  picked;
  logic [DEPTH-1:0]  dep;
  logic [SLOT_W-1:0] dep_slot [DEPTH];
  logic [DEPTH-1:0]  dep_win;
  logic [DEPTH-1:0]  waiting;
  logic [ID_W-1:0]   wait_id  [DEPTH];
  logic [DEPTH-1:0]  marks;
  logic [SLOT_W-1:0] mark_slot [DEPTH];

  logic [IDX_W-1:0] free_idx;
  logic [IDX_W-1:0] last_take;
  logic [DEPTH-1:0] eligible;
  logic             do_push;

  function automatic logic [IDX_W-1:0] lowest(input logic [DEPTH-1:0] set);
    logic [IDX_W-1:0] idx;
    idx = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (set[i]) begin
        idx = IDX_W'(i);
      end
    end
    return idx;
  endfunction

  assign full     = &valid;
  assign push_idx = free_idx;
  assign do_push = push && !full;

  // Allocation and offer. The offer searches the entries after the last one
  // taken and all entries side by side, and reads the request through the
  // one-hot pick, so that no binary index lies between the search and the
  // request fields.
  function automatic logic [DEPTH-1:0] lowest_onehot(input logic [DEPTH-1:0] set);
    logic [DEPTH-1:0] pick;
    logic             seen;
    seen = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      pick[i] = set[i] && !seen;
      seen    = seen || set[i];
    end
    return pick;
  endfunction

  function automatic logic [IDX_W-1:0] encode(input logic [DEPTH-1:0] onehot);
    logic [IDX_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (onehot[i]) begin
        idx = idx | IDX_W'(i);
      end
    end
    return idx;
  endfunction

  localparam int unsigned REQ_W = $bits(req_t);

  logic [DEPTH-1:0] after_last;
  logic [DEPTH-1:0] pick_after;
  logic [DEPTH-1:0] pick_all;
  logic [DEPTH-1:0] offer_onehot;
  logic [REQ_W-1:0] offer_bits;

  always_comb begin
    free_idx = lowest(~valid);
    eligible = valid & ~picked & ~dep & ~dep_win & ~waiting;
    for (int i = 0; i < DEPTH; i++) begin
      after_last[i] = (IDX_W'(i) > last_take);
    end
    pick_after   = lowest_onehot(eligible & after_last);
    pick_all     = lowest_onehot(eligible);
    offer_valid  = |eligible;
    offer_onehot = (|(eligible & after_last)) ? pick_after : pick_all;
    offer_idx    = encode(offer_onehot);
    offer_bits   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      offer_bits = offer_bits | (REQ_W'(req[i]) & {REQ_W{offer_onehot[i]}});
    end
    offer_req = req_t'(offer_bits);
  end

  // The fill level is kept as a thermometer (bit k set while more than k
  // entries are in use), so that the late done only selects a shift.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level     <= '0;
      last_take <= '0;
    end else begin
      if (do_push && !done) begin
        level <= {level[DEPTH-2:0], 1'b1};
      end else if (done && !do_push) begin
        level <= {1'b0, level[DEPTH-1:1]};
      end
      if (take) begin
        last_take <= offer_idx;
      end
    end
  end

  // Fields that count only while their flag is set are written into a free
  // entry whenever a request arrives, pushed or not, so that neither the
  // issue of the check stage nor the direct-read decision reaches their enables.
  // The ID that a read goes back to wait for is written a cycle later, from
  // a register, to keep the table compare off the entries. In that cycle the
  // entry compares the responses with the register.
  logic              back_q;
  logic [IDX_W-1:0]  back_idx_q;
  logic [ID_W-1:0]   back_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_q <= 1'b0;
    end else begin
      back_q <= back;
    end
  end

  always_ff @(posedge clk) begin
    back_idx_q <= check_idx;
    back_id_q  <= back_id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        dep_slot[i]  <= '0;
        wait_id[i]   <= '0;
        mark_slot[i] <= '0;
      end
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (arrive && !full && (free_idx == IDX_W'(i))) begin
          dep_slot[i] <= push_dep_slot;
        end else if (place && dep_win[i]) begin
          dep_slot[i] <= place_slot;
        end
        if (back_q && (back_idx_q == IDX_W'(i))) begin
          wait_id[i] <= back_id_q;
        end
        if (place_alloc && !marks[i]) begin
          mark_slot[i] <= place_slot;
        end
      end
    end
  end

  logic [ID_W-1:0] wait_now [DEPTH];

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      wait_now[i] = (back_q && (back_idx_q == IDX_W'(i))) ? back_id_q : wait_id[i];
    end
  end

  // The entry in the check stage leaves it in every cycle, issued, put back
  // or released, so its pick is cleared by the stage alone and not by the
  // outcome, which comes late from the table compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (do_push && (free_idx == IDX_W'(i))) begin
          picked[i] <= push_take;
        end else if (check && (check_idx == IDX_W'(i))) begin
          picked[i] <= 1'b0;
        end else if (take && (offer_idx == IDX_W'(i))) begin
          picked[i] <= 1'b1;
        end
      end
    end
  end

  // Per-entry order state. The entry that leaves on done is picked, so it
  // holds no dependency and no wait, and only its valid and mark bits follow
  // the late done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid   <= '0;
      dep     <= '0;
      dep_win <= '0;
      waiting <= '0;
      marks   <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (do_push && (free_idx == IDX_W'(i))) begin
          valid[i]    <= 1'b1;
          dep[i]      <= push_dep;
          dep_win[i]  <= push_dep_win;
          waiting[i]  <= 1'b0;
          marks[i]    <= 1'b0;
        end else if (valid[i]) begin
          if (done && (check_idx == IDX_W'(i))) begin
            valid[i] <= 1'b0;
          end
          if (back && (check_idx == IDX_W'(i))) begin
            waiting[i] <= 1'b1;
          end else if ((r_seen && (wait_now[i] == r_seen_id)) || (b_seen && (wait_now[i] == b_seen_id))) begin
            waiting[i] <= 1'b0;
          end
          if (wq_issue && dep[i] && (dep_slot[i] == wq_issue_slot)) begin
            dep[i] <= 1'b0;
          end
          // A read that waits on the write in the entry stage takes its slot. Any
          // other read of the block holds back the first younger write given a
          // slot; a merge needs no mark, as its slot is closed to merges once a
          // read of the block has entered.
          if (place && dep_win[i]) begin
            dep[i]     <= 1'b1;
            dep_win[i] <= 1'b0;
          end else if (done && (check_idx == IDX_W'(i))) begin
            marks[i] <= 1'b0;
          end else if (place_alloc && !marks[i] && (req[i].block == place_block)) begin
            marks[i] <= 1'b1;
          end
        end
      end
    end
  end

  // request payload
  always_ff @(posedge clk) begin
    if (arrive && !full) begin
      req[free_idx] <= push_req;
    end
  end

  // write slots held back by a queued read
  always_comb begin
    held        = '0;
    any_dep_win = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid[i] && marks[i]) begin
        held[mark_slot[i]] = 1'b1;
      end
      if (valid[i] && dep_win[i]) begin
        any_dep_win = 1'b1;
      end
    end
  end

  // checks
  a_no_overflow: assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);
  a_push_arrived: assert property (@(posedge clk) disable iff (!rst_n) push |-> arrive);
  a_push_take_free: assert property (@(posedge clk) disable iff (!rst_n)
    push_take |-> (push && !push_dep && !push_dep_win && !take));
  a_take_offer: assert property (@(posedge clk) disable iff (!rst_n) take |-> offer_valid);
  a_done_picked: assert property (@(posedge clk) disable iff (!rst_n) done |-> (valid[check_idx] && picked[check_idx]));
  a_back_picked: assert property (@(posedge clk) disable iff (!rst_n) back |-> (valid[check_idx] && picked[check_idx]));
  a_done_back: assert property (@(posedge clk) disable iff (!rst_n) $onehot0({done, back, release_entry}));
  a_release_picked: assert property (@(posedge clk) disable iff (!rst_n)
    release_entry |-> (valid[check_idx] && picked[check_idx]));
  a_level_match: assert property (@(posedge clk) disable iff (!rst_n)
    level == ~({DEPTH{1'b1}} << $countones(valid)));
  a_dep_exclusive: assert property (@(posedge clk) disable iff (!rst_n) (dep & dep_win) == '0);
  a_free_clear: assert property (@(posedge clk) disable iff (!rst_n)
    (~valid & (picked | dep | dep_win | waiting | marks)) == '0);
  a_picked_clear: assert property (@(posedge clk) disable iff (!rst_n)
    (picked & (dep | dep_win | waiting)) == '0);
  a_check_outcome: assert property (@(posedge clk) disable iff (!rst_n)
    check |-> $onehot({done, back, release_entry}));
  a_one_picked: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(picked));

endmodule

module imc_meta_wait
  import imc_pkg::*;
#(
  parameter imc_cfg_t    CFG     = IMC_CFG,
  parameter type         op_t    = meta_op_t
) (
  input  logic                                  clk,
  input  logic                                  rst_n,

  // ops at the tag compare of each bank
  input  logic [CFG.meta_banks-1:0]             look_valid,
  input  op_t                                   look_op [CFG.meta_banks],
  input  ans_e                                  look_status [CFG.meta_banks],
  output logic [CFG.meta_banks-1:0]             may_alloc,
  output logic [CFG.meta_banks-1:0]             open,

  // free MSHRs, counted a cycle late, and the candidate of each bank
  input  logic [$clog2(CFG.mshrs + 1)-1:0]      free_count,
  input  logic [CFG.meta_banks-1:0]             cand_valid,

  // the oldest waiter, named once an MSHR is kept for it
  output logic                                  free_valid,
  output op_kind_e                              free_kind,
  output logic [TRK_W-1:0]                      free_trk
);

  localparam int unsigned BANKS    = CFG.meta_banks;
  localparam int unsigned B_W      = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned ENGINES  = CFG.repack_engines;
  // every tracker, the command and each engine can wait once
  localparam int unsigned DEPTH    = CFG.read_trackers + CFG.write_trackers + 1 + ENGINES;
  localparam int unsigned SLOT_W   = $clog2(DEPTH);
  localparam int unsigned PAD      = 1 << SLOT_W;
  localparam int unsigned COUNT_W  = $clog2(DEPTH + 1);
  localparam int unsigned FREE_W   = $clog2(CFG.mshrs + 1);
  localparam int unsigned KEPT_W   = $clog2(BANKS + 1);
  localparam int unsigned WHO_W    = 2 + TRK_W;
  // The wake leaves this many cycles after the pop. A refusal is queued two
  // cycles after the compare and answered layout_stages + 2 cycles after it,
  // so the wake never comes before the answer, and the later refusals of a
  // queued engine come with its wake at the latest.
  localparam int unsigned DELAY    = CFG.layout_stages + 1;
  localparam int unsigned HOLD     = 64;
  localparam int unsigned HOLD_W   = $clog2(HOLD);

  typedef struct packed {
    op_kind_e          kind;
    logic [TRK_W-1:0]  trk;
    logic [B_W-1:0]    bank;
  } waiter_t;

  // one name per waiter: read tracker, write tracker, command, engine; an
  // engine's name leaves out the line
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WHO_W-1:0] who_of(input op_kind_e kind, input logic [TRK_W-1:0] trk);
    case (kind)
      OP_READ:                return {2'd0, trk};
      OP_RMW_READ, OP_WRITE:  return {2'd1, trk};
      OP_RP_READ, OP_RP_SWAP: return {2'd3, TRK_W'(trk[LINE_IDX_W+:ENGINE_W])};
      default:                return {2'd2, trk};
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // queue slot a given number of places after the tail, wrapped at the depth
  function automatic logic [SLOT_W-1:0] slot_after(input logic [SLOT_W-1:0] tail,
                                                   input logic [COUNT_W-1:0] places);
    logic [SLOT_W:0] at;
    at = {1'b0, tail} + (SLOT_W + 1)'(places);
    return (at >= (SLOT_W + 1)'(DEPTH)) ? SLOT_W'(at - (SLOT_W + 1)'(DEPTH)) : SLOT_W'(at);
  endfunction

  waiter_t [DEPTH-1:0]               queue_q;
  logic    [SLOT_W-1:0]              head_q;
  logic    [SLOT_W-1:0]              tail_q;
  logic    [COUNT_W-1:0]             count_q;
  logic    [ENGINES-1:0]             engine_queued_q;
  logic    [BANKS-1:0]               held_q;
  waiter_t [BANKS-1:0]               holder_q;
  logic    [BANKS-1:0][HOLD_W-1:0]   timer_q;
  logic    [BANKS-1:0]               refused_q;
  waiter_t [BANKS-1:0]               refused_entry_q;
  logic    [DELAY-1:0]               wake_valid_q;
  waiter_t [DELAY-1:0]               wake_q;

  // the candidate MSHR of a bank is kept for the one op woken for that bank
  logic [KEPT_W-1:0] kept;

  always_comb begin
    kept = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      kept = kept + KEPT_W'(held_q[b]);
    end
  end

  // a woken waiter takes its bank's kept candidate; any other miss allocates
  // only while nobody waits, a free MSHR is left over and its bank keeps none
  logic             any_open;
  logic [BANKS-1:0] holder_here;
  logic [BANKS-1:0] served_q;

  assign any_open = (count_q == '0) && (refused_q == '0)
                    && ({1'b0, free_count} > (FREE_W + 1)'(kept));

  // a holder served last cycle no longer matches, because its candidate has
  // gone and a second read of the same engine must not take the slot
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      holder_here[b] = held_q[b] && !served_q[b] && look_valid[b]
                       && (who_of(look_op[b].kind, look_op[b].trk)
                           == who_of(holder_q[b].kind, holder_q[b].trk));
      open[b]        = any_open && !held_q[b];
      may_alloc[b]   = open[b] || holder_here[b];
    end
  end

  logic [BANKS-1:0] refused_now;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      refused_now[b] = look_valid[b] && (look_status[b] == ANS_FULL);
    end
  end

  // refusals are registered before they are written, and count as waiting
  // meanwhile; an engine waits once. The engine of each refusal is decoded as
  // it is registered, and the queue slots a place apart are formed from the tail
  // beside the pushes, so the tail update is a select by the pushes before it.
  logic    [BANKS-1:0]               refused_repack_q;
  logic    [BANKS-1:0][ENGINES-1:0]  refused_engine_q;
  logic    [BANKS-1:0]               push;
  logic    [BANKS-1:0][SLOT_W-1:0]   slot;
  logic    [ENGINES-1:0]             engine_push;
  logic    [COUNT_W-1:0]             pushed;
  logic    [BANKS:0][SLOT_W-1:0]     tail_after;
  logic    [BANKS:0]                 place_hot;

  always_comb begin
    for (int unsigned k = 0; k <= BANKS; k++) begin
      tail_after[k] = slot_after(tail_q, COUNT_W'(k));
    end
  end

  always_comb begin
    engine_push = '0;
    place_hot   = (BANKS + 1)'(1);
    for (int unsigned b = 0; b < BANKS; b++) begin
      push[b] = refused_q[b]
                && !(refused_repack_q[b] && (|(refused_engine_q[b] & (engine_queued_q | engine_push))));
      if (refused_repack_q[b] && push[b]) begin
        engine_push = engine_push | refused_engine_q[b];
      end
      slot[b] = '0;
      for (int unsigned k = 0; k <= BANKS; k++) begin
        slot[b] = slot[b] | (tail_after[k] & {SLOT_W{place_hot[k]}});
      end
      if (push[b]) begin
        place_hot = place_hot << 1;
      end
    end
  end

  always_comb begin
    pushed = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      pushed = pushed + COUNT_W'(push[b]);
    end
  end

  // the oldest waiter is woken once its bank has a candidate kept for no
  // other op, so that it allocates at its first lookup
  waiter_t           head;
  logic              pop;
  logic [SLOT_W-1:0] head_next;
  logic [SLOT_W-1:0] tail_next;

  // the head is read through a view padded to a power of two
  waiter_t [PAD-1:0] queue_pad;

  always_comb begin
    queue_pad = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      queue_pad[i] = queue_q[i];
    end
  end

  // the pop arrives late, so it only selects between two counts formed ahead
  logic [COUNT_W-1:0] count_stay;
  logic [COUNT_W-1:0] count_less;

  assign count_stay = count_q + pushed;
  assign count_less = count_stay - 1'b1;

  assign head      = queue_pad[head_q];
  assign pop       = (count_q != '0) && cand_valid[head.bank] && !held_q[head.bank];
  assign head_next = (head_q == SLOT_W'(DEPTH - 1)) ? '0 : head_q + 1'b1;

  always_comb begin
    tail_next = '0;
    for (int unsigned k = 0; k <= BANKS; k++) begin
      tail_next = tail_next | (tail_after[k] & {SLOT_W{place_hot[k]}});
    end
  end

  // a kept MSHR is released a cycle after its op passes the compare with an
  // answer other than a retry, or when the op has not come back in time
  logic [BANKS-1:0] served;
  logic [BANKS-1:0] release_now;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      served[b]      = holder_here[b] && (look_status[b] != ANS_RETRY);
      release_now[b] = held_q[b] && (served_q[b] || (timer_q[b] == HOLD_W'(HOLD - 1)));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (push[b]) begin
        queue_q[slot[b]] <= refused_entry_q[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q          <= '0;
      tail_q          <= '0;
      count_q         <= '0;
      engine_queued_q <= '0;
      held_q          <= '0;
      holder_q        <= '0;
      timer_q         <= '0;
      wake_valid_q    <= '0;
      wake_q          <= '0;
      refused_q       <= '0;
      refused_entry_q <= '0;
      refused_repack_q <= '0;
      refused_engine_q <= '0;
      served_q        <= '0;
    end else begin
      served_q <= served & held_q & ~release_now;
      for (int unsigned b = 0; b < BANKS; b++) begin
        refused_q[b]       <= refused_now[b];
        refused_entry_q[b] <= '{kind: look_op[b].kind, trk: look_op[b].trk, bank: B_W'(b)};
        refused_repack_q[b] <= op_repack(look_op[b].kind);
        refused_engine_q[b] <= ENGINES'(1) << look_op[b].trk[LINE_IDX_W+:ENGINE_W];
      end
      tail_q  <= tail_next;
      count_q <= pop ? count_less : count_stay;
      if (pop) begin
        head_q <= head_next;
      end

      for (int unsigned e = 0; e < ENGINES; e++) begin
        if (engine_push[e]) begin
          engine_queued_q[e] <= 1'b1;
        end else if (pop && op_repack(head.kind)
                     && head.trk[LINE_IDX_W+:ENGINE_W] == ENGINE_W'(e)) begin
          engine_queued_q[e] <= 1'b0;
        end
      end

      for (int unsigned b = 0; b < BANKS; b++) begin
        timer_q[b] <= timer_q[b] + HOLD_W'(held_q[b]);
        if (release_now[b]) begin
          held_q[b] <= 1'b0;
        end
      end
      if (pop) begin
        held_q[head.bank]   <= 1'b1;
        holder_q[head.bank] <= head;
        timer_q[head.bank]  <= '0;
      end

      wake_valid_q <= {wake_valid_q[DELAY-2:0], pop};
      wake_q       <= {wake_q[DELAY-2:0], head};
    end
  end

  assign free_valid = wake_valid_q[DELAY-1];
  assign free_kind  = wake_q[DELAY-1].kind;
  assign free_trk   = wake_q[DELAY-1].trk;

  // checks
  property queue_bounded;
    @(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(DEPTH);
  endproperty
  property no_overflow;
    @(posedge clk) disable iff (!rst_n)
      ({1'b0, count_q} + (COUNT_W + 1)'(pushed)) <= (COUNT_W + 1)'(DEPTH);
  endproperty
  property holder_never_refused;
    @(posedge clk) disable iff (!rst_n) (holder_here & refused_now) == '0;
  endproperty
  property kept_candidate;
    @(posedge clk) disable iff (!rst_n) (held_q & ~served_q & ~cand_valid) == '0;
  endproperty
  property tail_step;
    @(posedge clk) disable iff (!rst_n) ##1 tail_q == $past(slot_after(tail_q, pushed));
  endproperty
  // only a refusal that is pushed reads the decoded engine
  logic [BANKS-1:0] decode_wrong;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      decode_wrong[b] = refused_q[b]
                        && ((refused_repack_q[b] != op_repack(refused_entry_q[b].kind))
                            || (refused_repack_q[b] && (refused_engine_q[b]
                                != ENGINES'(ENGINES'(1) << refused_entry_q[b].trk[LINE_IDX_W+:ENGINE_W]))));
    end
  end

  property engine_decoded;
    @(posedge clk) disable iff (!rst_n) decode_wrong == '0;
  endproperty
  a_queue_bounded:        assert property (queue_bounded);
  a_tail_step:            assert property (tail_step);
  a_engine_decoded:       assert property (engine_decoded);
  a_no_overflow:          assert property (no_overflow);
  a_holder_never_refused: assert property (holder_never_refused);
  a_kept_candidate:       assert property (kept_candidate);

  if (DELAY < 2) begin : g_bad_delay
    $error("the wake delay needs at least two stages");
  end

endmodule

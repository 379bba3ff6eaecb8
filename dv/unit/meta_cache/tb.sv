module tb;
  import imc_pkg::*;
  import tb_meta_pkg::*;

  localparam int unsigned AGENTS   = 96;
  localparam int unsigned BANK_BITS = $clog2(IMC_CFG.meta_banks);
  // table base in blocks; +meta_base picks one whose low half carries into the page add
  logic [BLOCK_W-1:0] meta_base = BLOCK_W'(32'h0040_0000);

  // run settings
  int unsigned total_ops;
  int unsigned fill_err_pct;
  int unsigned wb_err_pct;
  int unsigned inject_every;
  int unsigned tags_in_pool;
  int unsigned tag_pct;
  int unsigned two_pct;
  int unsigned wr_hold;
  int unsigned banks_used;
  int unsigned issue_pct;
  int unsigned agents_used;
  int unsigned full_run;
  int unsigned streamers;
  int unsigned bound;
  int unsigned fatal_run;
  int unsigned copy_run;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  imc_regs_t    regs;
  ecc_inject_t  ecc_inject;
  logic         ecc_inject_done;
  logic         rd_op_valid;
  meta_op_t     rd_op;
  logic         rd_op_ready;
  logic         wr_op_valid;
  meta_op_t     wr_op;
  logic         wr_op_ready;
  logic         rd_ans_valid;
  meta_ans_t    rd_ans;
  logic         wr_ans_valid;
  meta_ans_t    wr_ans;
  meta_wake_t   wake;
  logic [IMC_CFG.mshrs-1:0]             mshr_busy;
  logic [IMC_CFG.mshrs-1:0][PAGE_W-1:0] mshr_page;
  logic         mem_rd_valid;
  mem_rd_req_t  mem_rd;
  logic         mem_rd_ready;
  logic         mem_rd_resp_valid;
  mem_rd_resp_t mem_rd_resp;
  logic         mem_wr_valid;
  mem_wr_req_t  mem_wr;
  logic         mem_wr_ready;
  logic         mem_wr_resp_valid;
  mem_wr_resp_t mem_wr_resp;
  logic         hrd_valid;
  mem_rd_req_t  hrd;
  logic         local_rd_valid;
  local_rd_t    local_rd;
  logic [IMC_CFG.realloc_entries-1:0]             rb_valid;
  rb_key_t [IMC_CFG.realloc_entries-1:0]          rb_key;
  logic         rb_free_valid;
  logic [RB_W-1:0] rb_free_slot;
  logic [IMC_CFG.repack_engines-1:0]              lock_valid;
  logic [IMC_CFG.repack_engines-1:0][PAGE_W-1:0]  lock_page;
  logic         rb_claim;
  rb_key_t      rb_claim_key;
  logic         repack_req_valid;
  logic [PAGE_W-1:0] repack_req_page;
  logic         rb_room;
  logic         rb_unlock;
  logic         alloc_valid;
  logic [PTR_W-1:0] alloc_ptr;
  logic         alloc_crit;
  logic         alloc_valid_next;
  logic         alloc_crit_next;
  logic [PTR_W-1:0] alloc_ptr_next;
  logic         alloc_pop;
  logic         page_freed_valid;
  page_freed_t  page_freed;
  logic [META_COUNT_W-1:0] ev_hit;
  logic [META_COUNT_W-1:0] ev_miss;
  logic         ev_fill;
  logic         ev_ecc_corrected;
  logic         ev_ecc_uncorrected;
  logic         ev_wb_err;
  logic         ev_fill_err;
  logic         ev_fatal;
  logic [BANK_BITS+$clog2(IMC_CFG.meta_sets)+$clog2(IMC_CFG.meta_ways)-1:0] ev_fatal_way;
  logic         ev_poison_page;
  logic [PAGE_W-1:0] ev_page;
  logic         reclaim_valid;
  logic [PAGE_W-1:0] reclaim_page;
  logic         bg_repack_valid;
  logic [PAGE_W-1:0] bg_repack_page;

  // the repack op port is idle in this testbench
  logic         rp_ans_valid;
  meta_ans_t    rp_ans;
  page_freed_t  rp_freed;
  logic         rp_op_ready;

  imc_meta_cache dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .rp_op_valid       (1'b0),
    .rp_op             ('0),
    .rp_op_ready       (rp_op_ready),
    .swap_entry        ('0),
    .swap_cursors      ('0),
    .rp_ans_valid      (rp_ans_valid),
    .rp_ans            (rp_ans),
    .rp_freed          (rp_freed),
    .regs              (regs),
    .ecc_inject        (ecc_inject),
    .ecc_inject_done   (ecc_inject_done),
    .rd_op_valid       (rd_op_valid),
    .rd_op             (rd_op),
    .rd_op_ready       (rd_op_ready),
    .wr_op_valid       (wr_op_valid),
    .wr_op             (wr_op),
    .wr_op_ready       (wr_op_ready),
    .rd_ans_valid      (rd_ans_valid),
    .rd_ans            (rd_ans),
    .wr_ans_valid      (wr_ans_valid),
    .wr_ans            (wr_ans),
    .wake              (wake),
    .mshr_busy         (mshr_busy),
    .mshr_page         (mshr_page),
    .mem_rd_valid      (mem_rd_valid),
    .mem_rd            (mem_rd),
    .mem_rd_ready      (mem_rd_ready),
    .mem_rd_resp_valid (mem_rd_resp_valid),
    .mem_rd_resp       (mem_rd_resp),
    .mem_wr_valid      (mem_wr_valid),
    .mem_wr            (mem_wr),
    .mem_wr_ready      (mem_wr_ready),
    .mem_wr_resp_valid (mem_wr_resp_valid),
    .mem_wr_resp       (mem_wr_resp),
    .hrd_valid         (hrd_valid),
    .hrd               (hrd),
    .local_rd_valid    (local_rd_valid),
    .local_rd          (local_rd),
    .rb_valid          (rb_valid),
    .rb_key            (rb_key),
    .rb_free_valid     (rb_free_valid),
    .rb_free_slot      (rb_free_slot),
    .lock_valid        (lock_valid),
    .lock_page         (lock_page),
    .rb_claim          (rb_claim),
    .rb_claim_key      (rb_claim_key),
    .repack_req_valid  (repack_req_valid),
    .repack_req_page   (repack_req_page),
    .rb_room           (rb_room),
    .rb_unlock         (rb_unlock),
    .alloc_valid       (alloc_valid),
    .alloc_crit        (alloc_crit),
    .alloc_valid_next  (alloc_valid_next),
    .alloc_crit_next   (alloc_crit_next),
    .alloc_ptr         (alloc_ptr),
    .alloc_ptr_next    (alloc_ptr_next),
    .alloc_pop         (alloc_pop),
    .page_freed_valid  (page_freed_valid),
    .page_freed        (page_freed),
    .ev_hit            (ev_hit),
    .ev_miss           (ev_miss),
    .ev_fill           (ev_fill),
    .ev_ecc_corrected  (ev_ecc_corrected),
    .ev_ecc_uncorrected(ev_ecc_uncorrected),
    .ev_wb_err         (ev_wb_err),
    .ev_fill_err       (ev_fill_err),
    .ev_fatal          (ev_fatal),
    .ev_fatal_way      (ev_fatal_way),
    .ev_poison_page    (ev_poison_page),
    .ev_page           (ev_page),
    .reclaim_valid     (reclaim_valid),
    .reclaim_page      (reclaim_page),
    .bg_repack_valid   (bg_repack_valid),
    .bg_repack_page    (bg_repack_page)
  );

  initial begin
    forever #5 clk = !clk;
  end

  // reference state
  typedef enum int {A_IDLE, A_QUEUED, A_ISSUED, A_SLEEP, A_FULL} agent_state_e;

  agent_state_e agent_state [AGENTS];
  meta_op_t     agent_op    [AGENTS];
  int unsigned  agent_mshr  [AGENTS];
  longint       agent_since [AGENTS];
  longint       agent_start [AGENTS];
  bit           agent_woken [AGENTS];

  // ops refused for want of an MSHR, in the order the cache must wake them
  // within each bank; the banks are woken in any order
  int unsigned  refused [IMC_CFG.meta_banks][$];
  int unsigned  refused_now [$];
  logic [PAGE_W-1:0]     stream_page;
  logic [LINE_IDX_W-1:0] stream_line;
  int unsigned  n_full;
  int unsigned  n_named;
  int unsigned  n_retry;
  int unsigned  n_woken_retry;
  int unsigned  n_woken_closing;
  // last cycle in which a fill of the page held an MSHR
  longint       last_busy [logic [PAGE_W-1:0]];
  longint       longest;

  imc_entry_t gold     [logic [PAGE_W-1:0]];
  bit         poisoned [logic [PAGE_W-1:0]];
  imc_entry_t memory   [logic [BLOCK_W-1:0]];
  int         wr_busy  [logic [BLOCK_W-1:0]];

  // entries made by ops since the page's last writeback, and a failed
  // writeback that may be sent again; any other writeback is of a clean entry
  imc_entry_t changes  [logic [PAGE_W-1:0]][$];
  bit         retry_ok [logic [PAGE_W-1:0]];
  imc_entry_t retry_of [logic [PAGE_W-1:0]];
  imc_entry_t last_written [logic [PAGE_W-1:0]];

  typedef struct {
    longint due;
    logic [MEM_TAG_W-1:0] tag;
    logic [BLOCK_W-1:0] block;
    bit err;
    imc_entry_t data;
  } pend_t;
  pend_t rd_pend [$];
  pend_t wr_pend [$];

  int unsigned passed;
  int unsigned failed;
  int unsigned started;
  int unsigned finished;
  int unsigned slverr;
  int unsigned errors_seen;
  longint      now;
  int unsigned n_hit, n_miss, n_fill, n_wb, n_pf, n_corr, n_uncorr, n_wb_err, n_fill_err, n_fatal, n_poison;
  int unsigned n_wb_full;
  int unsigned n_rd, n_rd_ok, n_rd_err, n_sleep;
  bit          b_hold;
  logic [PAGE_W-1:0] written_back [$];
  int unsigned n_rewrite;
  int unsigned n_inject;
  int unsigned ops_rd, ops_wr;
  int unsigned n_kept;

  function automatic imc_entry_t gold_of(input logic [PAGE_W-1:0] p);
    if (gold.exists(p)) begin
      return gold[p];
    end
    return initial_entry(p);
  endfunction

  function automatic bit is_poisoned(input logic [PAGE_W-1:0] p);
    return poisoned.exists(p) && poisoned[p];
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%0t: %s", $time, what);
    end
  endtask

  // the testbench's own generator (splitmix64) seeded by +SEED, so every
  // simulator draws the same numbers. Each draw is a statement of its own
  // on a path that both simulators take alike, never an operand that a
  // short-circuit or a conditional could skip.
  longint unsigned draw_state;
  int unsigned     seed;

  function automatic int unsigned draw(input int unsigned max_value);
    longint unsigned z;
    draw_state = draw_state + 64'h9e37_79b9_7f4a_7c15;
    z = draw_state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    z = z ^ (z >> 31);
    return 32'(z % (64'(max_value) + 64'd1));
  endfunction

  function automatic logic [PAGE_W-1:0] random_page();
    logic [PAGE_W-1:0] p;
    p = '0;
    p[BANK_BITS-1:0] = BANK_BITS'(draw(banks_used - 1));
    p[BANK_BITS +: 7] = 7'(draw(full_run != 0 ? 127 : 1));
    p[PAGE_W-1:BANK_BITS+7] = (PAGE_W-BANK_BITS-7)'(draw(tags_in_pool - 1));
    return p;
  endfunction

  function automatic meta_op_t random_op(input int unsigned agent);
    meta_op_t o;
    int unsigned r;
    int unsigned pick;
    int unsigned line;
    o      = '0;
    o.page = random_page();
    o.trk  = TRK_W'(agent);
    r      = draw(99);
    if (r < 45) begin
      o.kind = OP_READ;
    end else if (r < 55) begin
      o.kind = OP_RMW_READ;
    end else if (r < 96) begin
      o.kind = OP_WRITE;
    end else if (r < 98) begin
      o.kind = OP_ZERO;
    end else begin
      o.kind = OP_DISCARD;
    end
    pick   = draw(99);
    line   = draw(63);
    o.line = (pick < 25) ? LINE_IDX_W'(32) : LINE_IDX_W'(line);
    o.size = SIZE_W'(draw(8));
    return o;
  endfunction

  // every writeback buffer entry in use, read from the entries' states
  function automatic bit wb_full();
    for (int unsigned i = 0; i < IMC_CFG.writeback_buffer; i++) begin
      if (dut.u_wb.state_q[i] == 2'd0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // a fill of a page ahead of the stream that no agent's op asks for is a prefetch
  function automatic bit fill_ahead(input logic [PAGE_W-1:0] p);
    if (streamers == 0 || p <= stream_page || p > stream_page + 3) begin
      return 1'b0;
    end
    for (int unsigned i = 0; i < AGENTS; i++) begin
      if (agent_state[i] != A_IDLE && agent_op[i].page == p) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit on_write_port(input meta_op_t o);
    return !(o.kind == OP_READ || o.kind == OP_RMW_READ);
  endfunction

  // reclaim rule on the reference entry: an inflation code, a dead slot, or
  // a held chunk in which no line has a slot
  function automatic bit reclaim_rule(input imc_entry_t e, input imc_cursors_t c);
    bit          found;
    bit          used;
    int unsigned b;
    if (mode_poisoned(e.mode)) begin
      return 1'b0;
    end
    found = (e.dead != '0);
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      found |= (e.code[i] > 4'd8);
    end
    for (int k = 0; k < CHUNKS_PER_PAGE; k++) begin
      if (e.chunk[k] != '0) begin
        if (mode_uniform(e.mode)) begin
          b    = uniform_buckets(e.mode);
          used = 1'b0;
          for (int i = 0; i < LINES_PER_PAGE; i++) begin
            if ((i * b) / 64 == k && e.code[i] != '0) used = 1'b1;
          end
        end else begin
          used = (int'(c.tail) > 64 * k);
        end
        found |= !used;
      end
    end
    return found;
  endfunction

  typedef struct {
    longint            due;
    bit                valid;
    logic [PAGE_W-1:0] page;
  } reclaim_t;
  reclaim_t    reclaim_due [$];
  int unsigned n_reclaim;

  function automatic int unsigned bank_of_agent(input int unsigned i);
    return int'(agent_op[i].page[BANK_BITS-1:0]);
  endfunction

  // every op must end within the bound once memory answers
  task automatic done_op(input int unsigned i);
    longint took;
    took = now - agent_start[i];
    if (took > longest) longest = took;
    check(took <= bound, $sformatf("op of tracker %0d took %0d cycles, over the bound of %0d", i, took,
                                   bound));
  endtask

  // fatal tag errors
  localparam int unsigned SET_BITS = $clog2(IMC_CFG.meta_sets);
  localparam int unsigned WAY_BITS = $clog2(IMC_CFG.meta_ways);
  localparam int unsigned TAG_BITS = PAGE_W - BANK_BITS - SET_BITS;
  bit                directed;
  bit                watch_valid;
  logic [PAGE_W-1:0] watch_page;
  logic [PAGE_W-1:0] lost_pages [$];
  logic [PAGE_W-1:0] fatal_records [$];
  int unsigned       poison_in_watch;

  function automatic bit may_be_lost(input logic [PAGE_W-1:0] p);
    return watch_valid && p[BANK_BITS+SET_BITS-1:0] == watch_page[BANK_BITS+SET_BITS-1:0];
  endfunction

  function automatic imc_entry_t stored_entry(input logic [PAGE_W-1:0] p);
    logic [BLOCK_W-1:0] b;
    b = meta_base + BLOCK_W'(p);
    return memory.exists(b) ? memory[b] : initial_entry(p);
  endfunction

  // answers
  task automatic take_answer(input meta_ans_t a, input bit write_port);
    int unsigned i;
    meta_op_t o;
    imc_entry_t g;
    i = int'(a.trk);
    if (i >= AGENTS || agent_state[i] != A_ISSUED) begin
      check(1'b0, $sformatf("answer for tracker %0d with no op in flight", i));
      return;
    end

    // An MSHR of its bank's pool is kept for a woken op, so the op
    // allocates, joins or hits at its first lookup. It is retried only for
    // a tag error or a fill of its page that is closing, which shows as an
    // MSHR of the page held within the few cycles before the answer.
    if (agent_woken[i]) begin
      agent_woken[i] = 1'b0;
      check(a.status != ANS_FULL, $sformatf("woken tracker %0d refused again", i));
      if (a.status == ANS_RETRY) begin
        if (last_busy.exists(agent_op[i].page) && now - last_busy[agent_op[i].page] <= 8) begin
          n_woken_closing++;
        end else begin
          n_woken_retry++;
        end
      end
    end
    o = agent_op[i];
    check(on_write_port(o) == write_port && a.kind == o.kind, "answer on the wrong port or of the wrong kind");
    g = gold_of(o.page);
    case (a.status)
      ANS_DONE: begin
        check(!is_poisoned(o.page) || o.kind == OP_ZERO || o.kind == OP_DISCARD,
              $sformatf("poisoned page %0h answered done", o.page));
        if (o.kind == OP_READ || o.kind == OP_RMW_READ) begin
          if (may_be_lost(o.page) && hrd_valid && hrd.block != digest(g)
              && hrd.block == digest(stored_entry(o.page))) begin
            lost_pages.push_back(o.page);
            gold[o.page] = stored_entry(o.page);
            changes.delete(o.page);
          end
          check(hrd_valid && hrd.tag == MEM_TAG_W'(o.trk) && hrd.block == digest(gold_of(o.page)),
                $sformatf("read of page %0h saw a stale or wrong entry", o.page));
        end else if (o.kind == OP_WRITE) begin
          reclaim_t r;
          gold[o.page] = write_result(g, o.line, o.size);
          if (gold[o.page] != g) begin
            changes[o.page].push_back(gold[o.page]);
          end else begin
            n_kept++;
          end
          r.due   = now + 2;
          r.valid = reclaim_rule(gold[o.page], scan(gold[o.page]));
          r.page  = o.page;
          reclaim_due.push_back(r);
        end else if (o.kind == OP_ZERO || o.kind == OP_DISCARD) begin
          check(page_freed_valid && page_freed.page == o.page
                && page_freed.poisoned == is_poisoned(o.page)
                && (is_poisoned(o.page) || page_freed.chunk == g.chunk),
                $sformatf("zeroing page %0h freed the wrong chunks", o.page));
          // a poisoned entry becomes zero even when the data before it was zero
          if (g != '0 || is_poisoned(o.page)) begin
            changes[o.page].push_back('0);
          end
          gold[o.page]     = '0;
          poisoned[o.page] = 1'b0;
        end
        agent_state[i] = A_IDLE;
        finished++;
        done_op(i);
      end
      ANS_MISS: begin
        n_sleep++;
        agent_state[i] = A_SLEEP;
        agent_mshr[i]  = int'(a.mshr);
      end
      ANS_RETRY: begin
        agent_state[i] = A_QUEUED;
        n_retry++;
      end
      ANS_FULL: begin
        agent_state[i] = A_FULL;
        refused_now.push_back(i);
        n_full++;
      end
      ANS_ERROR: begin
        check(is_poisoned(o.page), $sformatf("error answer for page %0h that is not poisoned", o.page));
        errors_seen++;
        agent_state[i] = A_IDLE;
        finished++;
        done_op(i);
      end
      default: begin
        check(1'b0, $sformatf("unexpected answer %0d", a.status));
      end
    endcase
  endtask

  // a writeback carries an entry that an op made since the page's last
  // writeback, a poisoned entry, or the retry of a failed one. An entry
  // copied back from the writeback buffer before its write stays dirty, so
  // with no change since, the last written entry may be written again.
  task automatic check_writeback(input logic [PAGE_W-1:0] p, input imc_entry_t e);
    int found;
    if (retry_ok.exists(p) && retry_ok[p] && retry_of[p] == e) begin
      retry_ok[p] = 1'b0;
      last_written[p] = e;
      return;
    end
    retry_ok[p] = 1'b0;
    if (mode_poisoned(e.mode)) begin
      changes.delete(p);
      last_written[p] = e;
      return;
    end
    if ((!changes.exists(p) || changes[p].size() == 0) && last_written.exists(p)
        && last_written[p] == e) begin
      n_rewrite++;
      return;
    end
    last_written[p] = e;
    found = -1;
    if (changes.exists(p)) begin
      foreach (changes[p][k]) begin
        if (changes[p][k] == e) begin
          found = k;
        end
      end
    end
    check(found >= 0, $sformatf("writeback of page %0h with an entry that no op changed", p));
    for (int k = 0; k <= found; k++) begin
      void'(changes[p].pop_front());
    end
  endtask

  // driving and checking, once a cycle
  int unsigned rd_agent;
  int unsigned wr_agent;
  bit          rd_busy;
  bit          wr_busy_port;
  bit          inject_on;
  int unsigned inject_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy      = 1'b0;
      wr_busy_port = 1'b0;
    end else begin
      now++;
      for (int unsigned m = 0; m < IMC_CFG.mshrs; m++) begin
        if (mshr_busy[m]) last_busy[mshr_page[m]] = now;
      end

      // handshakes of the op ports
      if (rd_op_valid && rd_op_ready) begin
        agent_state[rd_agent] = A_ISSUED;
        agent_since[rd_agent] = now;
        rd_busy = 1'b0;
        ops_rd++;
      end
      if (wr_op_valid && wr_op_ready) begin
        agent_state[wr_agent] = A_ISSUED;
        agent_since[wr_agent] = now;
        wr_busy_port = 1'b0;
        ops_wr++;
      end

      check(!rp_ans_valid, "repack answer without a repack op");

      // answers, then wake-ups of the same cycle
      check(!(hrd_valid && !(rd_ans_valid && rd_ans.status == ANS_DONE)), "host read without a done read answer");
      check(!(page_freed_valid && !(wr_ans_valid && wr_ans.status == ANS_DONE)), "freed page without a done answer");
      if (rd_ans_valid) begin
        take_answer(rd_ans, 1'b0);
      end
      if (wr_ans_valid) begin
        take_answer(wr_ans, 1'b1);
      end
      foreach (refused_now[k]) begin
        refused[bank_of_agent(refused_now[k])].push_back(refused_now[k]);
      end
      refused_now.delete();
      if (wake.mshr_free) begin
        int unsigned named;
        int          head_bank;
        named = int'(wake.free_trk);
        n_named++;
        head_bank = -1;
        for (int unsigned b = 0; b < IMC_CFG.meta_banks; b++) begin
          if (refused[b].size() != 0 && refused[b][0] == named) head_bank = int'(b);
        end
        if (head_bank < 0) begin
          check(1'b0, $sformatf("wake names tracker %0d, which is not the oldest waiting op of any bank", named));
        end else begin
          check(wake.free_kind == agent_op[named].kind,
                $sformatf("wake names tracker %0d with the wrong kind", named));
          check(agent_state[named] == A_FULL,
                $sformatf("wake names tracker %0d before its refusal reached it", named));
          agent_state[named] = A_QUEUED;
          agent_woken[named] = 1'b1;
          void'(refused[head_bank].pop_front());
        end
      end
      if (wake.fill) begin
        for (int unsigned i = 0; i < agents_used; i++) begin
          if (agent_state[i] == A_SLEEP && agent_mshr[i] == int'(wake.mshr)) begin
            if (wake.fill_err) begin
              agent_state[i] = A_IDLE;
              slverr++;
              finished++;
              done_op(i);
            end else begin
              agent_state[i] = A_QUEUED;
            end
          end
        end
      end
      if (ev_poison_page) begin
        poisoned[ev_page] = 1'b1;
        poison_in_watch += may_be_lost(ev_page);
      end
      if (ev_fatal) begin
        fatal_records.push_back(PAGE_W'(ev_fatal_way));
      end

      // reclaim candidates, two cycles after the write's answer
      if (reclaim_due.size() > 0 && reclaim_due[0].due == now) begin
        check(reclaim_valid == reclaim_due[0].valid
              && (!reclaim_valid || reclaim_page == reclaim_due[0].page),
              $sformatf("reclaim report %0b for page %0h, expected %0b for page %0h", reclaim_valid,
                        reclaim_page, reclaim_due[0].valid, reclaim_due[0].page));
        void'(reclaim_due.pop_front());
      end else begin
        check(!reclaim_valid, "reclaim report without a write two cycles before");
      end
      n_reclaim += reclaim_valid;
      check(!bg_repack_valid, "background repack without an inflating write");

      // events
      n_hit      += ev_hit;
      n_miss     += ev_miss;
      n_fill     += ev_fill;
      n_wb       += (mem_wr_valid && mem_wr_ready);
      n_corr     += ev_ecc_corrected;
      n_uncorr   += ev_ecc_uncorrected;
      n_wb_err   += ev_wb_err;
      n_fill_err += ev_fill_err;
      n_fatal    += ev_fatal;
      n_poison   += ev_poison_page;

      // new ops; a line whose page has a pending fill sleeps on it
      for (int unsigned i = 0; i < agents_used; i++) begin
        int unsigned start_pick;
        start_pick = draw(99);
        if (agent_state[i] == A_IDLE && !directed && started < total_ops && start_pick < issue_pct) begin
          agent_op[i]    = random_op(i);
          // the first agents read one stream of lines in order, so that
          // the stream prefetch runs
          if (i < streamers) begin
            agent_op[i].kind = OP_READ;
            agent_op[i].page = stream_page;
            agent_op[i].line = stream_line;
            stream_line++;
            if (stream_line == '0) begin
              stream_page++;
            end
          end
          agent_state[i] = A_QUEUED;
          agent_since[i] = now;
          agent_start[i] = now;
          started++;
          for (int unsigned m = 0; m < IMC_CFG.mshrs; m++) begin
            if (mshr_busy[m] && mshr_page[m] == agent_op[i].page) begin
              agent_state[i] = A_SLEEP;
              agent_mshr[i]  = m;
            end
          end
        end
        if (agent_state[i] != A_IDLE && now - agent_since[i] > 20000) begin
          check(1'b0, $sformatf("tracker %0d stuck in state %0d", i, agent_state[i]));
          agent_since[i] = now;
        end
      end

      // op ports
      if (!rd_busy) begin
        int unsigned start;
        start = draw(agents_used - 1);
        for (int unsigned k = 0; k < agents_used; k++) begin
          int unsigned i;
          i = (start + k) % agents_used;
          if (!rd_busy && agent_state[i] == A_QUEUED && !on_write_port(agent_op[i])
              && !(wr_busy_port && wr_agent == i)) begin
            rd_agent = i;
            rd_busy  = 1'b1;
          end
        end
      end
      if (!wr_busy_port) begin
        int unsigned start;
        start = draw(agents_used - 1);
        for (int unsigned k = 0; k < agents_used; k++) begin
          int unsigned i;
          i = (start + k) % agents_used;
          if (!wr_busy_port && agent_state[i] == A_QUEUED && on_write_port(agent_op[i])) begin
            wr_agent     = i;
            wr_busy_port = 1'b1;
          end
        end
      end
      rd_op_valid <= rd_busy;
      rd_op       <= agent_op[rd_agent];
      wr_op_valid <= wr_busy_port;
      wr_op       <= agent_op[wr_agent];

      // memory reads
      mem_rd_resp_valid <= 1'b0;
      if (mem_rd_valid && mem_rd_ready) begin
        pend_t p;
        check(!(wr_busy.exists(mem_rd.block) && wr_busy[mem_rd.block] != 0),
              $sformatf("fill of block %0h while its writeback is in flight", mem_rd.block));
        p.due   = now + (full_run ? 100 : 20) + draw(60);
        p.tag   = mem_rd.tag;
        p.block = mem_rd.block;
        p.err   = (draw(99) < fill_err_pct);
        rd_pend.push_back(p);
        n_rd++;
        n_pf += fill_ahead(PAGE_W'(mem_rd.block - meta_base));
      end
      foreach (rd_pend[k]) begin
        if (rd_pend[k].due <= now) begin
          mem_rd_resp_t r;
          logic [PAGE_W-1:0] pg;
          pg         = PAGE_W'(rd_pend[k].block - meta_base);
          r          = '0;
          r.tag      = rd_pend[k].tag;
          r.data     = memory.exists(rd_pend[k].block) ? memory[rd_pend[k].block] : initial_entry(pg);
          r.err      = rd_pend[k].err;
          r.poison   = 1'b0;
          n_rd_ok  += !r.err;
          n_rd_err += r.err;
          mem_rd_resp       <= r;
          mem_rd_resp_valid <= 1'b1;
          rd_pend.delete(k);
          break;
        end
      end
      mem_rd_ready <= (draw(99) < 80);

      // memory writes
      mem_wr_resp_valid <= 1'b0;
      if (mem_wr_valid && mem_wr_ready) begin
        pend_t p;
        check(mem_wr.strb == '1, "partial writeback");
        check_writeback(PAGE_W'(mem_wr.block - meta_base), imc_entry_t'(mem_wr.data));
        check(!(wr_busy.exists(mem_wr.block) && wr_busy[mem_wr.block] != 0),
              $sformatf("second writeback of block %0h in flight", mem_wr.block));
        p.due   = now + 20 + draw(60);
        p.tag   = mem_wr.tag;
        p.block = mem_wr.block;
        p.err   = (draw(99) < wb_err_pct);
        p.data  = imc_entry_t'(mem_wr.data);
        if (!p.err) begin
          memory[mem_wr.block] = imc_entry_t'(mem_wr.data);
        end
        wr_busy[mem_wr.block] = 1;
        wr_pend.push_back(p);
        written_back.push_back(PAGE_W'(mem_wr.block - meta_base));
      end
      foreach (wr_pend[k]) begin
        if (wr_pend[k].due <= now && !b_hold) begin
          mem_wr_resp_t r;
          r.tag = wr_pend[k].tag;
          r.err = wr_pend[k].err;
          if (r.err) begin
            retry_ok[PAGE_W'(wr_pend[k].block - meta_base)] = 1'b1;
            retry_of[PAGE_W'(wr_pend[k].block - meta_base)] = wr_pend[k].data;
          end
          mem_wr_resp       <= r;
          mem_wr_resp_valid <= 1'b1;
          wr_busy[wr_pend[k].block] = 0;
          wr_pend.delete(k);
          break;
        end
      end
      // with wr_hold set, the random ops' metadata writes stall for three quarters
      // of each period, so evictions fill the writeback buffer and then wait
      if (wr_hold != 0 && !directed && (now % wr_hold) < wr_hold * 3 / 4) begin
        mem_wr_ready <= 1'b0;
      end else begin
        mem_wr_ready <= (draw(99) < 80);
      end
      n_wb_full += wb_full();

      // error injection, one armed at a time
      if (inject_on && ecc_inject_done) begin
        ecc_inject.arm <= 1'b0;
        inject_on = 1'b0;
        n_inject++;
      end else if (!inject_on && inject_every != 0 && started < total_ops) begin
        inject_wait++;
        if (inject_wait >= inject_every) begin
          ecc_inject_t e;
          int unsigned pick;
          inject_wait = 0;
          e.arm       = 1'b1;
          pick        = draw(99);
          e.tag_array = (tag_pct != 0) && (pick < tag_pct);
          pick        = draw(99);
          e.two_bits  = (pick < two_pct);
          if (e.tag_array) begin
            pick   = draw(23);
            e.bit0 = 10'(pick);
            pick   = draw(21);
            e.bit1 = 10'((e.bit0 + 1 + pick) % 24);
          end else begin
            pick   = draw(575);
            e.bit0 = 10'(pick);
            pick   = draw(573);
            e.bit1 = 10'((e.bit0 + 1 + pick) % 576);
          end
          ecc_inject <= e;
          inject_on = 1'b1;
        end
      end
    end
  end

  // directed ops, one at a time from agent 0, each waited for until it ends
  task automatic directed_op(input op_kind_e kind, input logic [PAGE_W-1:0] page, input int unsigned line,
                             input int unsigned size);
    meta_op_t o;
    @(negedge clk);
    o                  = '0;
    o.kind             = kind;
    o.page             = page;
    o.line             = LINE_IDX_W'(line);
    o.size             = SIZE_W'(size);
    agent_op[0]        = o;
    agent_state[0]     = A_QUEUED;
    agent_since[0]     = now;
    agent_start[0]     = now;
    started++;
    do @(posedge clk); while (agent_state[0] != A_IDLE);
    repeat (40) @(posedge clk);
  endtask

  function automatic logic [PAGE_W-1:0] set_page(input int unsigned bank, input int unsigned set,
                                                 input int unsigned tag);
    return {TAG_BITS'(tag), SET_BITS'(set), BANK_BITS'(bank)};
  endfunction

  // a raw write to a line with a smaller code, so the entry changes and its way turns dirty
  task automatic dirty_write(input logic [PAGE_W-1:0] page);
    imc_entry_t previous;
    int unsigned line;
    previous = gold_of(page);
    line   = 0;
    while (line < LINES_PER_PAGE - 1 && previous.code[line] >= CODE_RAW) line++;
    directed_op(OP_WRITE, page, line, CODE_RAW);
    check(gold_of(page) != previous, $sformatf("write to page %0h left its entry as it was", page));
  endtask

  // every way of the set holds a dirty page; no writeback shows that none was evicted
  task automatic fill_set_dirty(input int unsigned bank, input int unsigned set);
    int unsigned writebacks;
    writebacks = n_wb;
    for (int unsigned t = 0; t < IMC_CFG.meta_ways; t++) begin
      dirty_write(set_page(bank, set, t));
    end
    check(n_wb == writebacks, $sformatf("a way of bank %0d set %0d was evicted while the set was filled",
                                        bank, set));
  endtask

  // reads of the set after double flips in the tags of dirty ways: one fatal record naming the
  // lowest of them, no poisoned page, and exactly one page for each such way that lost its dirty entry.
  // One way counts one uncorrected error; several found by one lookup count at least one.
  task automatic check_fatal_way(input int unsigned bank, input int unsigned set, input int unsigned way,
                                 input int unsigned dropped);
    int unsigned records;
    int unsigned uncorrected;
    int unsigned corrected;
    int unsigned retries;
    int unsigned lost;
    int unsigned seen;
    records          = fatal_records.size();
    uncorrected      = n_uncorr;
    corrected        = n_corr;
    retries          = n_retry;
    lost             = lost_pages.size();
    poison_in_watch  = 0;
    watch_page       = set_page(bank, set, 0);
    watch_valid      = 1'b1;

    for (int unsigned t = 0; t < IMC_CFG.meta_ways; t++) begin
      directed_op(OP_READ, set_page(bank, set, t), 0, 0);
    end

    check(fatal_records.size() == records + 1,
          $sformatf("%0d fatal records for a double flip in a dirty tag", fatal_records.size() - records));
    if (fatal_records.size() > records) begin
      check(fatal_records[records] == PAGE_W'({BANK_BITS'(bank), SET_BITS'(set), WAY_BITS'(way)}),
            $sformatf("fatal record %0h, expected bank %0d set %0d way %0d", fatal_records[records], bank,
                      set, way));
    end
    $display("dirty ways with a double tag error in bank %0d set %0d: %0d, uncorrected %0d, corrected %0d",
             bank, set, dropped, n_uncorr - uncorrected, n_corr - corrected);
    check(n_corr == corrected && (dropped == 1 ? n_uncorr == uncorrected + 1
                                               : n_uncorr > uncorrected && n_uncorr <= uncorrected + dropped),
          $sformatf("%0d uncorrected and %0d corrected errors counted for a fatal tag error in %0d ways",
                    n_uncorr - uncorrected, n_corr - corrected, dropped));
    check(poison_in_watch == 0, "a fatal tag error poisoned a page");
    check(n_retry > retries, "no op that met the tag error was answered retry");
    check(lost_pages.size() == lost + dropped,
          $sformatf("%0d pages of the set came back from memory, expected the %0d in the dropped ways",
                    lost_pages.size() - lost, dropped));

    seen = fatal_records.size();

    // later ops on the dropped pages and the set
    for (int unsigned k = lost; k < lost_pages.size(); k++) begin
      dirty_write(lost_pages[k]);
      directed_op(OP_READ, lost_pages[k], 0, 0);
    end
    for (int unsigned t = 0; t < IMC_CFG.meta_ways; t++) begin
      directed_op(OP_READ, set_page(bank, set, t), 0, 0);
    end
    check(lost_pages.size() == lost + dropped, "a page of the set lost its entry again");
    check(fatal_records.size() == seen, "the fatal record was repeated by later ops");
    watch_valid = 1'b0;
  endtask

  // two flips go straight into the stored tag row, because ecc_inject flips only the word of the
  // way being written, and that way is clean at its install. bits 0 and 1 of the row lie in the
  // code word of way 0 whether the row is laid out way by way or with its data bits first.
  task automatic flip_stored_tag(input int unsigned bank, input int unsigned set);
    @(negedge clk);
    case (bank)
      0: dut.g_bank[0].u_bank.u_compare.u_tags.u_tags.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem[set][1:0] ^= 2'b11;
      1: dut.g_bank[1].u_bank.u_compare.u_tags.u_tags.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem[set][1:0] ^= 2'b11;
      2: dut.g_bank[2].u_bank.u_compare.u_tags.u_tags.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem[set][1:0] ^= 2'b11;
      default: dut.g_bank[3].u_bank.u_compare.u_tags.u_tags.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem[set][1:0] ^= 2'b11;
    endcase
  endtask

  task automatic fatal_dirty_way(input int unsigned bank, input int unsigned set);
    fill_set_dirty(bank, set);
    flip_stored_tag(bank, set);
    check_fatal_way(bank, set, 0, 1);
  endtask

  // two flips in the code word of one way of a stored tag row of bank 3. The row holds the ways'
  // code words one after another, and the macros hold it 64 bits a column.
  function automatic int unsigned tag_code_bits();
    int unsigned r;
    r = 1;
    while ((1 << r) < TAG_BITS + r + 1) r++;
    return TAG_BITS + r + 1;
  endfunction

  task automatic flip_stored_way(input int unsigned set, input int unsigned way);
    int unsigned position;
    position = way * tag_code_bits();
    check(position % 64 < 63, $sformatf("the code word of way %0d starts at the end of a column", way));
    @(negedge clk);
    case (position / 64)
      0: dut.g_bank[3].u_bank.u_compare.u_tags.u_tags.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem[set][position % 64 +: 2] ^= 2'b11;
      1: dut.g_bank[3].u_bank.u_compare.u_tags.u_tags.g_macros.g_row[0].g_col[1].g_128x64.u_macro.mem[set][position % 64 +: 2] ^= 2'b11;
      default: dut.g_bank[3].u_bank.u_compare.u_tags.u_tags.g_macros.g_row[0].g_col[2].g_128x64.u_macro.mem[set][position % 64 +: 2] ^= 2'b11;
    endcase
  endtask

  // double flips in the tags of two dirty ways of one set, found by one lookup: the record names
  // the lower way
  task automatic fatal_two_ways(input int unsigned set, input int unsigned low_way, input int unsigned high_way);
    fill_set_dirty(3, set);
    flip_stored_way(set, high_way);
    flip_stored_way(set, low_way);
    check_fatal_way(3, set, low_way, 2);
  endtask

  // the same flips in a set of clean ways: the way is dropped and filled again, with no fatal record
  task automatic double_clean_way(input int unsigned bank, input int unsigned set);
    int unsigned records;
    int unsigned uncorrected;
    int unsigned fills;
    int unsigned writebacks;
    writebacks = n_wb;
    for (int unsigned t = 0; t < IMC_CFG.meta_ways; t++) begin
      directed_op(OP_READ, set_page(bank, set, t), 0, 0);
    end
    check(n_wb == writebacks, $sformatf("a clean set of bank %0d was written back", bank));
    records     = fatal_records.size();
    uncorrected = n_uncorr;
    fills       = n_fill;
    flip_stored_tag(bank, set);
    for (int unsigned t = 0; t < IMC_CFG.meta_ways; t++) begin
      directed_op(OP_READ, set_page(bank, set, t), 0, 0);
    end
    check(fatal_records.size() == records, "fatal record for a double flip in the tag of a clean way");
    check(n_uncorr == uncorrected + 1 && n_fill == fills + 1,
          $sformatf("double flip in a clean tag: %0d uncorrected, %0d fills, expected 1 and 1",
                    n_uncorr - uncorrected, n_fill - fills));
  endtask

  // Dirty pages pushed out of a set while the B of their writebacks is held, then read again.
  // The writeback buffer answers each read: the op sleeps on the copy back into the set and counts
  // one hit, and no miss, fill or metadata read.
  task automatic copy_back(input int unsigned bank, input int unsigned set, input int unsigned pushed);
    int unsigned first;
    int unsigned last;
    int unsigned hits;
    int unsigned misses;
    int unsigned fills;
    int unsigned reads;
    int unsigned sleeps;
    logic [PAGE_W-1:0] page;
    fill_set_dirty(bank, set);
    first  = written_back.size();
    b_hold = 1'b1;
    for (int unsigned t = 0; t < pushed; t++) begin
      directed_op(OP_READ, set_page(bank, set, IMC_CFG.meta_ways + t), 0, 0);
    end
    check(written_back.size() == first + pushed,
          $sformatf("%0d reads of new pages pushed out %0d dirty pages of bank %0d set %0d", pushed,
                    written_back.size() - first, bank, set));
    // each copy may push out another dirty page, which is not read again
    last = written_back.size();
    for (int unsigned k = first; k < last; k++) begin
      page   = written_back[k];
      hits   = n_hit;
      misses = n_miss;
      fills  = n_fill;
      reads  = n_rd;
      sleeps = n_sleep;
      directed_op(OP_READ, page, 0, 0);
      $display("read of page %0h from the writeback buffer: hits %0d, misses %0d, fills %0d, metadata reads %0d",
               page, n_hit - hits, n_miss - misses, n_fill - fills, n_rd - reads);
      check(n_sleep == sleeps + 1, $sformatf("read of page %0h did not wait for its copy", page));
      check(n_hit == hits + 1 && n_miss == misses && n_fill == fills && n_rd == reads,
            $sformatf("read of page %0h from the writeback buffer counted %0d hits, %0d misses, %0d fills, %0d reads, expected 1, 0, 0, 0",
                      page, n_hit - hits, n_miss - misses, n_fill - fills, n_rd - reads));
    end
    b_hold = 1'b0;
    repeat (200) @(posedge clk);
  endtask

  // run
  initial begin
    bit all_idle;
    int unsigned waiting_left;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    draw_state = 64'(seed) * 64'hd1b5_4a32_d192_ed03;
    if (!$value$plusargs("ops=%d", total_ops)) total_ops = 20000;
    if (!$value$plusargs("fill_err=%d", fill_err_pct)) fill_err_pct = 2;
    if (!$value$plusargs("wb_err=%d", wb_err_pct)) wb_err_pct = 5;
    if (!$value$plusargs("inject=%d", inject_every)) inject_every = 0;
    void'($value$plusargs("meta_base=%h", meta_base));
    if (!$value$plusargs("tags=%d", tags_in_pool)) tags_in_pool = 24;
    if (!$value$plusargs("tag_pct=%d", tag_pct)) tag_pct = 25;
    if (!$value$plusargs("two_pct=%d", two_pct)) two_pct = 33;
    if (!$value$plusargs("wr_hold=%d", wr_hold)) wr_hold = 0;
    if (!$value$plusargs("banks=%d", banks_used)) banks_used = IMC_CFG.meta_banks;
    if (!$value$plusargs("issue=%d", issue_pct)) issue_pct = 25;
    if (!$value$plusargs("full=%d", full_run)) full_run = 0;
    if (!$value$plusargs("agents=%d", agents_used)) agents_used = full_run ? AGENTS : 24;
    if (!$value$plusargs("bound=%d", bound)) bound = 20000;
    if (!$value$plusargs("streamers=%d", streamers)) streamers = 0;
    if (!$value$plusargs("fatal=%d", fatal_run)) fatal_run = 0;
    if (!$value$plusargs("copy=%d", copy_run)) copy_run = 1;
    stream_page = PAGE_W'(32'h0000_1000);
    stream_line = '0;
    passed = 0;
    n_full = 0;
    n_named = 0;
    n_retry = 0;
    n_woken_retry = 0;
    n_woken_closing = 0;
    foreach (agent_woken[k]) agent_woken[k] = 1'b0;
    longest = 0;
    failed = 0;
    started = 0;
    finished = 0;
    now = 0;
    n_reclaim = 0;
    n_kept = 0;
    n_wb_full = 0;
    n_rd = 0;
    n_rd_ok = 0;
    n_rd_err = 0;
    n_sleep = 0;
    b_hold = 1'b0;
    n_rewrite = 0;
    inject_on = 1'b0;
    inject_wait = 0;
    directed = (fatal_run != 0);
    watch_valid = 1'b0;
    for (int unsigned i = 0; i < AGENTS; i++) begin
      agent_state[i] = A_IDLE;
      agent_since[i] = 0;
    end
    regs              = '0;
    regs.enable       = 1'b1;
    regs.meta_base    = meta_base;
    regs.host_pages   = (PAGE_W + 1)'(1) << PAGE_W;
    ecc_inject        = '0;
    rd_op_valid       = 1'b0;
    rd_op             = '0;
    wr_op_valid       = 1'b0;
    wr_op             = '0;
    mem_rd_ready      = 1'b0;
    mem_rd_resp_valid = 1'b0;
    mem_rd_resp       = '0;
    mem_wr_ready      = 1'b0;
    mem_wr_resp_valid = 1'b0;
    mem_wr_resp       = '0;
    rb_valid          = '0;
    rb_key            = '0;
    rb_free_valid     = 1'b0;
    rb_free_slot      = '0;
    lock_valid        = '0;
    lock_page         = '0;
    rb_room           = 1'b0;
    rb_unlock         = 1'b0;
    alloc_valid       = 1'b1;
    alloc_ptr         = PTR_W'(1);
    alloc_crit        = 1'b0;
    alloc_valid_next  = 1'b1;
    alloc_crit_next   = 1'b0;
    alloc_ptr_next    = PTR_W'(1);

    // reset falls at time 1, so a run from random state sees its falling edge
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // directed ops ahead of the random ops, with memory errors and ECC injection held off
    if (copy_run != 0 || fatal_run != 0) begin
      int unsigned fill_errors;
      int unsigned wb_errors;
      int unsigned injections;
      fill_errors  = fill_err_pct;
      wb_errors    = wb_err_pct;
      injections   = inject_every;
      fill_err_pct = 0;
      wb_err_pct   = 0;
      inject_every = 0;
      directed     = 1'b1;

      // reads served by the writeback buffer
      if (copy_run != 0) begin
        repeat (20) @(posedge clk);
        copy_back(0, 5, 4);
      end

      // fatal tag errors
      if (fatal_run != 0) begin
        repeat (20) @(posedge clk);
        if (fatal_run == 2) begin
          fatal_two_ways(2, 1, 3);
        end else begin
          double_clean_way(1, 1);
          fatal_dirty_way(2, 1);
        end
      end

      directed     = 1'b0;
      fill_err_pct = fill_errors;
      wb_err_pct   = wb_errors;
      inject_every = injections;
    end

    do begin
      @(posedge clk);
      all_idle = 1'b1;
      for (int unsigned i = 0; i < AGENTS; i++) begin
        if (agent_state[i] != A_IDLE) all_idle = 1'b0;
      end
    end while (!(started >= total_ops && all_idle) && now < 64'd5_000_000);
    repeat (500) @(posedge clk);
    while (mshr_busy != '0 && now < 64'd5_100_000) @(posedge clk);
    check(started >= total_ops && all_idle, "run did not finish");
    check(mshr_busy == '0, "an MSHR still busy at the end");
    // every metadata read is installed or fails once, and nothing else counts as a fill
    check(n_fill == n_rd_ok && n_fill_err == n_rd_err,
          $sformatf("%0d fills and %0d fill errors for %0d metadata reads answered OKAY and %0d with an error",
                    n_fill, n_fill_err, n_rd_ok, n_rd_err));
    check(finished == started, $sformatf("%0d ops started, %0d finished", started, finished));
    check(n_hit > 0 && n_miss > 0 && n_fill > 0 && n_wb > 0, "some cache path never ran");
    check(streamers == 0 || n_pf > 0, "no prefetch started");
    check(n_reclaim > 0, "no reclaim candidate reported");
    waiting_left = 0;
    foreach (refused[b]) waiting_left += refused[b].size();
    check(waiting_left == 0 && n_named == n_full,
          $sformatf("%0d ops refused, %0d woken, %0d still waiting", n_full, n_named, waiting_left));
    if (full_run) check(n_full > 1000, $sformatf("only %0d ops found every MSHR busy", n_full));
    // only an injected tag error may turn a woken op's first lookup into a retry
    if (inject_every == 0) check(n_woken_retry == 0, $sformatf("%0d woken ops answered retry", n_woken_retry));
    check(n_kept > 0, "no write left its entry unchanged");
    if (fill_err_pct > 0) check(n_fill_err > 0 && slverr > 0, "fill errors never reached a tracker");
    if (wb_err_pct > 0) check(n_wb_err > 0, "writeback errors never seen");
    if (inject_every > 0) check(n_inject > 0 && (n_corr + n_uncorr) > 0, "injected errors never found");
    if (wr_hold > 0) check(n_wb_full > 1000, $sformatf("writeback buffer full for %0d cycles only", n_wb_full));
    $display("ops %0d (read port %0d, write port %0d issues), hits %0d, misses %0d, fills %0d, fill errors %0d, slverr %0d",
             finished, ops_rd, ops_wr, n_hit, n_miss, n_fill, n_fill_err, slverr);
    $display("reclaim candidates %0d, writes that kept their entry %0d, cycles with the writeback buffer full %0d, unchanged entries written again %0d",
             n_reclaim, n_kept, n_wb_full, n_rewrite);
    $display("writebacks %0d, writeback errors %0d, prefetches %0d, injections %0d, corrected %0d, uncorrected %0d, fatal %0d, poisoned %0d, error answers %0d",
             n_wb, n_wb_err, n_pf, n_inject, n_corr, n_uncorr, n_fatal, n_poison, errors_seen);
    $display("ops refused with every MSHR busy %0d, woken in order %0d, retries %0d (%0d after a wake, %0d more on a closing fill), longest op %0d cycles (bound %0d)",
             n_full, n_named, n_retry, n_woken_retry, n_woken_closing, longest, bound);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "meta cache test failed");
    end
    $finish;
  end

endmodule

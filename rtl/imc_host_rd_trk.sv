module imc_host_rd_trk #(
    parameter  imc_pkg::imc_cfg_t CFG    = imc_pkg::IMC_CFG,
    parameter  type               ans_t  = imc_pkg::meta_ans_t,
    parameter  type               wake_t = imc_pkg::meta_wake_t,
    localparam int unsigned       NR     = CFG.read_trackers,
    localparam int unsigned       NR_W   = $clog2(CFG.read_trackers),
    localparam int unsigned       NW     = CFG.write_trackers,
    localparam int unsigned       NW_W   = $clog2(CFG.write_trackers),
    localparam int unsigned       MS     = CFG.mshrs,
    localparam int unsigned       MS_W   = $clog2(CFG.mshrs),
    localparam int unsigned       NID    = 1 << imc_pkg::AXI_ID_W,
    localparam int unsigned       NR_PAD = 1 << NR_W
) (
    input logic clk,
    input logic rst_n,

    // allocation, one line a cycle
    input  logic                            alloc_valid,
    output logic                            alloc_ready,
    input  logic [imc_pkg::HOST_LINE_W-1:0] alloc_line,
    input  logic [   imc_pkg::AXI_ID_W-1:0] alloc_id,
    input  logic [   imc_pkg::AXI_ID_W-1:0] alloc_id_other,
    input  logic                            alloc_id_switch,
    input  logic                            alloc_last,
    input  logic [                     1:0] alloc_resp,
    input  logic                            alloc_after_write,
    input  logic [                NW_W-1:0] alloc_after_trk,

    // write trackers
    input  logic                                                      w_alloc,
    input  logic [                NW_W-1:0]                           w_alloc_trk,
    input  logic [imc_pkg::HOST_LINE_W-1:0]                           w_alloc_line,
    input  logic [                  NW-1:0]                           w_valid,
    input  logic [                  NW-1:0][imc_pkg::HOST_LINE_W-1:0] w_line,
    input  logic [                  NW-1:0]                           w_youngest,
    input  logic [                  NW-1:0]                           w_data_ok,
    input  logic [                  NW-1:0]                           w_release,
    input  logic [                  NW-1:0]                           w_wdep_valid,
    input  logic [                  NW-1:0][                NW_W-1:0] w_wdep,
    output logic [                  NW-1:0]                           rd_wait,
    output logic [                  NW-1:0]                           rd_hold,

    // page commands
    input  logic                       cmd_accept,
    input  logic [imc_pkg::PAGE_W-1:0] cmd_accept_page,
    input  logic                       cmd_active,
    input  logic [imc_pkg::PAGE_W-1:0] cmd_page,
    input  logic                       cmd_finish,
    input  logic                       cmd_repack,
    output logic                       cmd_wait,

    // fills and wakes
    input logic  [             MS-1:0]                      mshr_busy,
    input logic  [             MS-1:0][imc_pkg::PAGE_W-1:0] mshr_page,
    input wake_t                                            wake,
    input logic                                             fill_new_valid,
    input logic  [           MS_W-1:0]                      fill_new_mshr,
    input logic  [imc_pkg::PAGE_W-1:0]                      fill_new_page,

    // answers and issue
    input  logic                            ans_valid,
    input  ans_t                            ans,
    input  logic                            take,
    output logic                            any_req,
    output logic                            direct_ok,
    output logic [                NR_W-1:0] direct_trk,
    input  logic                            direct_take,
    output logic                            gnt_valid,
    output logic [                NR_W-1:0] gnt_trk,
    output logic [imc_pkg::HOST_LINE_W-1:0] gnt_line,

    // forwarding
    output logic            fwd_valid,
    output logic [NR_W-1:0] fwd_trk,
    output logic [NW_W-1:0] fwd_wtrk,
    input  logic            fwd_take,

    // read buffer
    input  logic                         data_valid,
    input  logic [             NR_W-1:0] data_trk,
    input  logic [                  1:0] data_resp,
    input  logic                         data_user,
    output logic [               NR-1:0] r_ready,
    input  logic                         r_sel,
    input  logic [             NR_W-1:0] r_sel_trk,
    output logic [imc_pkg::AXI_ID_W-1:0] r_free_id,
    output logic                         r_free_last,
    output logic [                  1:0] r_free_resp,
    output logic                         r_free_user,
    input  logic [             NR_W-1:0] byp_trk,
    output logic                         byp_ok,
    output logic [imc_pkg::AXI_ID_W-1:0] byp_id,
    output logic                         byp_last,
    input  logic                         byp_take,
    input  logic                         r_free,
    input  logic [             NR_W-1:0] r_free_trk,
    output logic                         ev_forward
);

  import imc_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  // tracker state
  logic [         NR-1:0] valid_q;
  logic [HOST_LINE_W-1:0] line_q          [    NR];
  logic [   AXI_ID_W-1:0] id_q            [    NR];
  logic [         NR-1:0] last_q;
  logic [            1:0] resp_q          [    NR];
  logic [         NR-1:0] user_q;
  logic [         NR-1:0] chain_q;
  logic [         NR-1:0] dep_valid_q;
  logic [       NW_W-1:0] dep_q           [    NR];
  logic [         NR-1:0] blk_valid_q;
  logic [       NW_W-1:0] blk_q           [    NR];
  logic [         NR-1:0] cmd_hold_q;
  logic [         NR-1:0] cmd_older_q;
  logic [            2:0] sleep_q         [    NR];
  logic [       MS_W-1:0] mshr_q          [    NR];
  logic [         NR-1:0] op_q;
  logic [         NR-1:0] ordered_q;
  logic [         NR-1:0] buffered_q;
  logic [         NR-1:0] data_ok_q;
  logic [         NR-1:0] line_open;
  logic [         NR-1:0] head_q;
  logic [         NR-1:0] pred_valid_q;
  logic [       NR_W-1:0] pred_q          [    NR];
  logic [         NR-1:0] head_now;
  logic [         NR-1:0] rsel_q;

  // last tracker of each AXI ID, and whether it is still waiting for R
  logic [       NR_W-1:0] tail_q          [   NID];
  logic [        NID-1:0] open_q;
  logic [         NR-1:0] is_tail_q;
  logic [     NR_PAD-1:0] tail_pad;

  logic                   alloc_take;
  logic [       NR_W-1:0] free_idx;
  logic                   alloc_chain;
  logic [         NW-1:0] young_match;
  logic                   new_dep_valid;
  logic [       NW_W-1:0] new_dep;
  logic [       NW_W-1:0] young_dep;
  logic                   young_any;
  logic [         NW-1:0] line_match;
  logic                   line_write;
  logic                   new_blk_valid;
  logic [       NW_W-1:0] new_blk;
  logic                   new_cmd_hold;
  logic                   fill_sleep;
  logic                   new_sleep;
  logic [       MS_W-1:0] new_mshr;
  logic                   page_cmd_hold;
  logic [         NR-1:0] trk_named;
  logic [         NR-1:0] trk_woken;
  logic [         NR-1:0] trk_failed;
  logic                   ans_named;
  logic [            2:0] ans_sleep       [     1];
  logic [       MS_W-1:0] ans_mshr        [     1];
  logic                   ans_woken;
  logic                   ans_failed;
  logic                   link;
  logic [       NR_W-1:0] link_trk;
  logic [       NR_W-1:0] ans_trk;
  logic [         NR-1:0] req;
  logic [         NR-1:0] req_now;
  logic [         NR-1:0] req_q;
  logic [         NR-1:0] req_next;
  logic                   any_req_q;
  logic [         NR-1:0] gnt;
  logic [         NR-1:0] fwd_req;
  logic [       NR_W-1:0] fwd_next_trk;
  logic [         NR-1:0] fwd_req_q;
  logic [         NR-1:0] fwd_offered;
  logic                   byp_q;
  logic [       NR_W-1:0] byp_trk_q;
  logic                   sel_prev_q;
  logic [       NR_W-1:0] sel_prev_trk_q;
  logic [       NR_W-1:0] look_trk_q;
  logic                   look_open_q;
  logic                   left_now;
  logic [       NR_W-1:0] left_trk;
  logic [   AXI_ID_W-1:0] left_id;
  logic                   left_prev_q;
  logic [       NR_W-1:0] left_prev_trk_q;
  logic [       NR_W-1:0] look_trk_head;
  logic [       NR_W-1:0] look_trk_other;
  logic                   prev_alloc_q;
  logic [   AXI_ID_W-1:0] prev_id_q;
  logic [       NR_W-1:0] prev_idx_q;
  logic                   same_prev;
  logic [         NR-1:0] set_blk;
  logic [         NR-1:0] fill_err_now;
  logic [         NR-1:0] fill_join;
  logic [   AXI_ID_W-1:0] free_id;
  // the free pick's offer and next index and a command taken now, which a
  // read waits for like any other, are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         NR-1:0] free_offered;
  logic [       NR_W-1:0] free_next;
  logic                   page_cmd_new;
  /* verilator lint_on UNUSEDSIGNAL */

  // reads by a tracker index go through views padded to a power of two
  logic [   AXI_ID_W-1:0] id_pad          [NR_PAD];
  logic [            1:0] resp_pad        [NR_PAD];
  logic [       NW_W-1:0] dep_pad         [NR_PAD];
  logic [     NR_PAD-1:0] last_pad;
  logic [     NR_PAD-1:0] user_pad;
  logic [     NR_PAD-1:0] byp_pad;
  logic [         NR-1:0] byp_ready;

  assign byp_ready = valid_q & head_q & ordered_q & ~rsel_q & ~data_ok_q;

  always_comb begin
    for (int r = 0; r < NR_PAD; r++) begin
      id_pad[r]   = '0;
      resp_pad[r] = '0;
      dep_pad[r]  = '0;
    end
    for (int r = 0; r < NR; r++) begin
      id_pad[r]   = id_q[r];
      resp_pad[r] = resp_q[r];
      dep_pad[r]  = dep_q[r];
    end
    last_pad = NR_PAD'(last_q);
    tail_pad = NR_PAD'(is_tail_q);
    user_pad = NR_PAD'(user_q);
    byp_pad  = NR_PAD'(byp_ready);
  end

  imc_host_next #(
      .N(NR)
  ) u_free (
      .clk     (clk),
      .rst_n   (rst_n),
      .bits    (~valid_q),
      .take    (alloc_take),
      .valid   (alloc_ready),
      .idx     (free_idx),
      .offered (free_offered),
      .next_idx(free_next)
  );

  assign alloc_take  = alloc_valid && alloc_ready;
  assign alloc_chain = (alloc_resp == RESP_OKAY);

  // youngest older write of the line; a write taken with this read's AR is younger
  imc_host_pick #(
      .N     (NW),
      .ONEHOT(1'b1)
  ) u_young (
      .bits (young_match),
      .found(young_any),
      .idx  (young_dep)
  );

  always_comb begin
    for (int w = 0; w < NW; w++) begin
      line_match[w]  = w_valid[w] && w_youngest[w] && (w_line[w] == alloc_line);
      young_match[w] = line_match[w] && !w_release[w];
    end
    line_write = |line_match;
    if (alloc_after_write) begin
      new_dep_valid = w_wdep_valid[alloc_after_trk] && !w_release[w_wdep[alloc_after_trk]];
      new_dep = w_wdep[alloc_after_trk];
      new_blk_valid = 1'b1;
      new_blk = alloc_after_trk;
    end else begin
      new_dep_valid = young_any;
      new_dep = young_dep;
      new_blk_valid = w_alloc && (w_alloc_line == alloc_line);
      new_blk = w_alloc_trk;
    end
    new_dep_valid = new_dep_valid && alloc_chain;
    new_blk_valid = new_blk_valid && alloc_chain;
  end

  // open fills and the command on the new line's page
  imc_host_page_check #(
      .CFG   (CFG),
      .wake_t(wake_t)
  ) u_page (
      .page           (alloc_line[HOST_LINE_W-1:6]),
      .mshr_busy      (mshr_busy),
      .mshr_page      (mshr_page),
      .wake           (wake),
      .fill_sleep     (fill_sleep),
      .fill_mshr      (new_mshr),
      .cmd_accept     (cmd_accept),
      .cmd_accept_page(cmd_accept_page),
      .cmd_active     (cmd_active),
      .cmd_page       (cmd_page),
      .cmd_finish     (cmd_finish),
      .cmd_new        (page_cmd_new),
      .cmd_hold       (page_cmd_hold)
  );

  assign new_sleep = fill_sleep && alloc_chain;
  assign new_cmd_hold = page_cmd_hold && alloc_chain;

  // ID chain: a line becomes the head when the line before it is picked for R.
  // The tail of the next line's ID, and whether it still waits for R, are
  // looked up a cycle ahead for both IDs that the head may hold next, and the
  // late choice between them picks the result. A tail stops waiting two cycles
  // after its pick or bypass, because the registered pick has to find the ID
  // whose tail it is, so the picks of the last two cycles are compared here. A
  // line allocated in the last cycle with the same ID is the tail instead. A
  // tail picked or bypassed in this cycle still takes the new line, and the
  // registered pick or bypass makes it the head.
  assign free_id = id_pad[r_free_trk];
  assign look_trk_head = tail_q[alloc_id];
  assign look_trk_other = tail_q[alloc_id_other];
  assign same_prev = prev_alloc_q && (prev_id_q == alloc_id);
  assign link_trk = same_prev ? prev_idx_q : look_trk_q;
  assign link = same_prev || (look_open_q && !(left_now && (left_trk == look_trk_q))
             && !(left_prev_q && (left_prev_trk_q == look_trk_q)));

  // a line left its ID's wait for R in the last cycle; each tracker knows
  // whether it is its ID's tail, which keeps the tail lookup off this path
  assign left_now = sel_prev_q || byp_q;
  assign left_trk = sel_prev_q ? sel_prev_trk_q : byp_trk_q;
  assign left_id = id_pad[left_trk];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_trk_q <= '0;
      look_open_q <= 1'b0;
      left_prev_q <= 1'b0;
      left_prev_trk_q <= '0;
      prev_alloc_q <= 1'b0;
      prev_id_q <= '0;
      prev_idx_q <= '0;
      sel_prev_q <= 1'b0;
      sel_prev_trk_q <= '0;
    end else begin
      look_trk_q <= alloc_id_switch ? look_trk_other : look_trk_head;
      look_open_q <= alloc_id_switch ? open_q[alloc_id_other] : open_q[alloc_id];
      left_prev_q <= left_now;
      left_prev_trk_q <= left_trk;
      prev_alloc_q <= alloc_take;
      prev_id_q <= alloc_id;
      prev_idx_q <= free_idx;
      sel_prev_q <= r_sel;
      sel_prev_trk_q <= r_sel_trk;
    end
  end

  always_comb begin
    for (int r = 0; r < NR; r++) begin
      head_now[r] = pred_valid_q[r] && ((r_sel && (r_sel_trk == pred_q[r])) || (sel_prev_q && (sel_prev_trk_q == pred_q[r]))
                 || (byp_q && (byp_trk_q == pred_q[r])));
    end
  end

  // wakes of the trackers and of the answer
  always_comb begin
    for (int r = 0; r < NR; r++) begin
      trk_named[r] = wake.mshr_free && (wake.free_kind == OP_READ) && (wake.free_trk == TRK_W'(r));
    end
  end

  assign ans_named = wake.mshr_free && (wake.free_kind == ans.kind) && (wake.free_trk == ans.trk);

  imc_host_wake #(
      .CFG   (CFG),
      .wake_t(wake_t),
      .N     (NR)
  ) u_wake (
      .sleep (sleep_q),
      .mshr  (mshr_q),
      .wake  (wake),
      .named (trk_named),
      .woken (trk_woken),
      .failed(trk_failed)
  );

  assign ans_sleep[0] = sleep_of(ans.status);
  assign ans_mshr[0]  = MS_W'(ans.mshr);

  imc_host_wake #(
      .CFG   (CFG),
      .wake_t(wake_t),
      .N     (1)
  ) u_ans_wake (
      .sleep (ans_sleep),
      .mshr  (ans_mshr),
      .wake  (wake),
      .named (ans_named),
      .woken (ans_woken),
      .failed(ans_failed)
  );

  // reads that block a write allocated now
  // A read answered from the reallocation buffer reads its slot only when its
  // local read leaves the queue, and a younger write of the line claims the
  // same slot. Such a read holds the write until its data is in.
  always_comb begin
    for (int r = 0; r < NR; r++) begin
      line_open[r] = !ordered_q[r] || (buffered_q[r] && !data_ok_q[r]);
      set_blk[r] = w_alloc && valid_q[r] && chain_q[r] && line_open[r] && !blk_valid_q[r]
                && (line_q[r] == w_alloc_line);
      fwd_req[r] = valid_q[r] && dep_valid_q[r] && w_data_ok[dep_q[r]];
      req_now[r] = valid_q[r] && chain_q[r] && !ordered_q[r] && !dep_valid_q[r] && !cmd_hold_q[r]
            && (sleep_q[r] == SL_NONE) && !op_q[r];
      fill_err_now[r] = valid_q[r] && !ordered_q[r] && trk_failed[r];
      // lines that have not issued yet sleep on a fill that opened for their page
      fill_join[r] = fill_new_valid && valid_q[r] && chain_q[r] && !ordered_q[r] && (sleep_q[r] == SL_NONE)
                  && !op_q[r] && !(take && gnt[r]) && (line_q[r][HOST_LINE_W-1:6] == fill_new_page);
      r_ready[r] = valid_q[r] && head_q[r] && data_ok_q[r] && ordered_q[r] && !rsel_q[r];
    end
  end

  // forwarding, lowest index first
  // requests and the pick are registered ahead of the raw buffer read; only a
  // forward withdraws a request, so a waiting forward stays ready. The cycle
  // after a take offers no forward, which keeps the take, a late signal, off
  // the write tracker read by the next pick.
  imc_host_next #(
      .N      (NR),
      .REOFFER(1'b0)
  ) u_fwd_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .bits    (fwd_req_q),
      .take    (fwd_take),
      .valid   (fwd_valid),
      .idx     (fwd_trk),
      .offered (fwd_offered),
      .next_idx(fwd_next_trk)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_wtrk <= '0;
      fwd_req_q <= '0;
      byp_q <= 1'b0;
      byp_trk_q <= '0;
    end else begin
      // a bypassed line makes its successor the head a cycle later, off the input path
      byp_q <= byp_take;
      byp_trk_q <= byp_trk;
      fwd_wtrk <= dep_pad[fwd_next_trk];
      fwd_req_q <= fwd_req & ~(fwd_offered &{NR{fwd_take}});
    end
  end

  assign ev_forward = fwd_take;
  assign ans_trk = ans.trk[NR_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      last_q <= '0;
      user_q <= '0;
      chain_q <= '0;
      dep_valid_q <= '0;
      blk_valid_q <= '0;
      cmd_hold_q <= '0;
      cmd_older_q <= '0;
      op_q <= '0;
      ordered_q <= '0;
      buffered_q <= '0;
      data_ok_q <= '0;
      head_q <= '0;
      pred_valid_q <= '0;
      rsel_q <= '0;
      open_q <= '0;
      is_tail_q <= '0;
      for (int r = 0; r < NR; r++) begin
        line_q[r] <= '0;
        id_q[r] <= '0;
        resp_q[r] <= '0;
        dep_q[r] <= '0;
        blk_q[r] <= '0;
        sleep_q[r] <= SL_NONE;
        mshr_q[r] <= '0;
        pred_q[r] <= '0;
      end
      for (int i = 0; i < NID; i++) begin
        tail_q[i] <= '0;
      end
    end else begin
      for (int r = 0; r < NR; r++) begin
        // order chains
        if (dep_valid_q[r] && !w_data_ok[dep_q[r]] && w_release[dep_q[r]]) begin
          dep_valid_q[r] <= 1'b0;
        end
        if (set_blk[r]) begin
          blk_valid_q[r] <= 1'b1;
          blk_q[r] <= w_alloc_trk;
        end
        if (cmd_finish) begin
          cmd_hold_q[r]  <= 1'b0;
          cmd_older_q[r] <= 1'b0;
        end
        if (cmd_accept && valid_q[r] && chain_q[r] && (line_q[r][HOST_LINE_W-1:6] == cmd_accept_page)) begin
          cmd_older_q[r] <= 1'b1;
        end

        // wakes; a failed fill ends the line with SLVERR
        if (trk_woken[r]) begin
          sleep_q[r] <= SL_NONE;
        end
        if (fill_join[r]) begin
          sleep_q[r] <= SL_FILL;
          mshr_q[r]  <= fill_new_mshr;
        end
        if (fill_err_now[r]) begin
          ordered_q[r] <= 1'b1;
          data_ok_q[r] <= 1'b1;
          resp_q[r] <= RESP_SLVERR;
        end
      end

      // answer
      if (ans_valid) begin
        op_q[ans_trk] <= 1'b0;
        case (ans.status)
          ANS_DONE: begin
            ordered_q[ans_trk] <= 1'b1;
            buffered_q[ans_trk] <= (ans.action == WR_REALLOC);
          end
          // only a poisoned page answers an error, and its data is known to be corrupt
          ANS_ERROR: begin
            ordered_q[ans_trk] <= 1'b1;
            data_ok_q[ans_trk] <= 1'b1;
            resp_q[ans_trk] <= RESP_SLVERR;
            user_q[ans_trk] <= 1'b1;
          end
          ANS_RETRY: begin
          end
          default: begin
            if (ans_failed) begin
              ordered_q[ans_trk] <= 1'b1;
              data_ok_q[ans_trk] <= 1'b1;
              resp_q[ans_trk] <= RESP_SLVERR;
            end else begin
              sleep_q[ans_trk] <= ans_woken ? SL_NONE : ans_sleep[0];
              mshr_q[ans_trk]  <= ans_mshr[0];
            end
          end
        endcase
      end

      // issue and forward
      for (int r = 0; r < NR; r++) begin
        if (take && gnt[r]) begin
          op_q[r] <= 1'b1;
        end
      end
      if (fwd_take) begin
        dep_valid_q[fwd_trk] <= 1'b0;
        ordered_q[fwd_trk] <= 1'b1;
        sleep_q[fwd_trk] <= SL_NONE;
      end

      // data in the read buffer; an error taken before the data stays
      if (data_valid) begin
        data_ok_q[data_trk] <= 1'b1;
        user_q[data_trk] <= data_user;
      end
      for (int r = 0; r < NR; r++) begin
        if (data_valid && (data_trk == NR_W'(r)) && (resp_q[r] == RESP_OKAY)) begin
          resp_q[r] <= data_resp;
        end
      end

      // R: the next line of the ID becomes the head when this one is picked
      for (int r = 0; r < NR; r++) begin
        if (head_now[r]) begin
          head_q[r] <= 1'b1;
          pred_valid_q[r] <= 1'b0;
        end
      end
      if (r_sel) begin
        rsel_q[r_sel_trk] <= 1'b1;
      end
      if (byp_take) begin
        rsel_q[byp_trk] <= 1'b1;
      end

      if (left_now && tail_pad[left_trk]) begin
        open_q[left_id] <= 1'b0;
      end
      if (r_free) begin
        valid_q[r_free_trk] <= 1'b0;
        blk_valid_q[r_free_trk] <= 1'b0;
        dep_valid_q[r_free_trk] <= 1'b0;
        cmd_older_q[r_free_trk] <= 1'b0;
      end

      // new line
      if (alloc_take) begin
        valid_q[free_idx] <= 1'b1;
        line_q[free_idx] <= alloc_line;
        id_q[free_idx] <= alloc_id;
        last_q[free_idx] <= alloc_last;
        resp_q[free_idx] <= alloc_resp;
        user_q[free_idx] <= 1'b0;
        chain_q[free_idx] <= alloc_chain;
        dep_valid_q[free_idx] <= new_dep_valid;
        dep_q[free_idx] <= new_dep;
        blk_valid_q[free_idx] <= new_blk_valid;
        blk_q[free_idx] <= new_blk;
        cmd_hold_q[free_idx] <= new_cmd_hold;
        cmd_older_q[free_idx] <= 1'b0;
        sleep_q[free_idx] <= new_sleep ? SL_FILL : SL_NONE;
        mshr_q[free_idx] <= new_mshr;
        op_q[free_idx] <= direct_take;
        ordered_q[free_idx] <= !alloc_chain;
        buffered_q[free_idx] <= 1'b0;
        data_ok_q[free_idx] <= !alloc_chain;
        rsel_q[free_idx] <= 1'b0;
        head_q[free_idx] <= !link;
        pred_valid_q[free_idx] <= link;
        pred_q[free_idx] <= link_trk;
        // the old tail's tracker may have left and serve another ID by now
        if (same_prev || (id_pad[look_trk_q] == alloc_id)) begin
          is_tail_q[link_trk] <= 1'b0;
        end
        is_tail_q[free_idx] <= 1'b1;
        tail_q[alloc_id] <= free_idx;
        open_q[alloc_id] <= 1'b1;
      end
    end
  end

  // requests are registered to keep the age pick off the tracker state; only an
  // issue or a fill that opens withdraws a request. Whether any is set is
  // registered as well, because every request bit also feeds the age matrix.
  assign req_next = req_now & ~(gnt &{NR{take}}) & ~fill_join;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      any_req_q <= 1'b0;
    end else begin
      req_q <= req_next;
      any_req_q <= |req_next;
    end
  end

  assign req = req_q;

  // oldest ready tracker
  imc_host_age #(
      .CFG  (CFG),
      .N    (NR),
      .PORTS(1)
  ) u_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .alloc    (alloc_take),
      .alloc_idx(free_idx),
      .req      (req),
      .gnt      (gnt)
  );

  assign any_req = any_req_q;

  imc_host_pick #(
      .N     (NR),
      .ONEHOT(1'b1)
  ) u_gnt (
      .bits (gnt),
      .found(gnt_valid),
      .idx  (gnt_trk)
  );

  imc_host_select #(
      .N(NR),
      .W(HOST_LINE_W)
  ) u_gnt_line (
      .onehot(gnt),
      .words (line_q),
      .word  (gnt_line)
  );

  // a new line that could request at once may issue in its own allocation cycle;
  // any write to its line, even one that is releasing, sends it the registered
  // way, which keeps the write trackers' release off the issue path
  assign direct_ok = alloc_take && alloc_chain && !alloc_after_write && !line_write && !new_cmd_hold && !new_sleep;
  assign direct_trk = free_idx;

  // R beat fields
  assign r_free_id = free_id;
  assign r_free_last = last_pad[r_free_trk];
  assign r_free_resp = resp_pad[r_free_trk];
  assign r_free_user = user_pad[r_free_trk];

  // a line whose data arrives while it heads its ID may go straight to R
  assign byp_ok = byp_pad[byp_trk];
  assign byp_id = id_pad[byp_trk];
  assign byp_last = last_pad[byp_trk];

  // writes held by reads: blocked until ordered, or kept for a forward
  always_comb begin
    rd_wait  = '0;
    cmd_wait = 1'b0;
    for (int r = 0; r < NR; r++) begin
      if (valid_q[r] && blk_valid_q[r] && line_open[r]) begin
        rd_wait[blk_q[r]] = 1'b1;
      end
      // a repack command passes reads that wait on a write of their line, as that
      // write may wait for the chunks the repack frees
      if (valid_q[r] && cmd_older_q[r] && !ordered_q[r] && !(cmd_repack && dep_valid_q[r])) begin
        cmd_wait = 1'b1;
      end
    end
  end

  always_comb begin
    rd_hold = '0;
    for (int r = 0; r < NR; r++) begin
      if (valid_q[r] && dep_valid_q[r]) begin
        rd_hold[dep_q[r]] = 1'b1;
      end
    end
  end

  // checks
  a_ans :
  assert property (@(posedge clk) disable iff (!rst_n) ans_valid |-> valid_q[ans_trk] && op_q[ans_trk]);
  a_any_req :
  assert property (@(posedge clk) disable iff (!rst_n) any_req_q == gnt_valid);
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> gnt_valid);
  a_direct :
  assert property (@(posedge clk) disable iff (!rst_n) direct_take |-> direct_ok && !take && !new_dep_valid);
  a_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_valid |-> valid_q[data_trk] && !data_ok_q[data_trk]);
  a_sel :
  assert property (@(posedge clk) disable iff (!rst_n) r_sel |-> r_ready[r_sel_trk]);
  a_byp :
  assert property (@(posedge clk) disable iff (!rst_n) byp_take |-> byp_ok && !r_sel && data_valid && (data_trk == byp_trk));
  a_free :
  assert property (@(posedge clk) disable iff (!rst_n) r_free |-> valid_q[r_free_trk] && rsel_q[r_free_trk]);
  a_fwd :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_take |-> fwd_valid);
  a_fwd_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_valid |-> fwd_req[fwd_trk] && (fwd_wtrk == dep_q[fwd_trk]));
  a_byp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) byp_ok |-> (resp_pad[byp_trk] == RESP_OKAY));
  a_look_id :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> ($past(
      alloc_id_switch ? alloc_id_other : alloc_id
  ) == alloc_id));
  a_alloc_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !valid_q[free_idx]);
  for (genvar r = 0; r < NR; r++) begin : g_chk
    a_req_live :
    assert property (@(posedge clk) disable iff (!rst_n) req_q[r] |-> req_now[r]);
    a_op_awake :
    assert property (@(posedge clk) disable iff (!rst_n) op_q[r] |-> valid_q[r] && (sleep_q[r] == SL_NONE));
    a_is_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[r] |-> (is_tail_q[r] == (tail_q[id_q[r]] == NR_W'(r))));
    a_pred_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[r] && pred_valid_q[r] |-> !head_q[r] && valid_q[pred_q[r]] && (!rsel_q[pred_q[r]] || head_now[r]));
  end

endmodule

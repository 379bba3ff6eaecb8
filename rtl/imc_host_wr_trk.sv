module imc_host_wr_trk #(
    parameter  imc_pkg::imc_cfg_t CFG    = imc_pkg::IMC_CFG,
    parameter  type               ans_t  = imc_pkg::meta_ans_t,
    parameter  type               wake_t = imc_pkg::meta_wake_t,
    localparam int unsigned       NW     = CFG.write_trackers,
    localparam int unsigned       NW_W   = $clog2(CFG.write_trackers),
    localparam int unsigned       MS     = CFG.mshrs,
    localparam int unsigned       MS_W   = $clog2(CFG.mshrs)
) (
    input logic clk,
    input logic rst_n,

    // allocation at the W beat
    input  logic                            alloc,
    input  logic [imc_pkg::HOST_LINE_W-1:0] alloc_line,
    input  logic                            alloc_full,
    input  logic [                NW_W-1:0] alloc_burst,
    output logic                            free_valid,
    output logic [                NW_W-1:0] free_idx,

    // reads accepted in the same cycle go first
    input logic       ar_take,
    input logic [1:0] ar_take_seq,
    input logic       burst_done,
    input logic [1:0] burst_done_seq,

    // page commands
    input  logic                       cmd_accept,
    input  logic [imc_pkg::PAGE_W-1:0] cmd_accept_page,
    input  logic                       cmd_active,
    input  logic [imc_pkg::PAGE_W-1:0] cmd_page,
    input  logic                       cmd_finish,
    input  logic                       cmd_supersede,
    input  logic                       cmd_repack,
    output logic                       cmd_wait,

    // local merge onto a superseded write
    output logic            lm_offer,
    output logic            lm_req,
    output logic [NW_W-1:0] lm_dst,
    output logic [NW_W-1:0] lm_src,
    input  logic            lm_take,

    // read trackers
    input logic [NW-1:0] rd_wait,
    input logic [NW-1:0] rd_hold,

    // fills and wakes
    input logic  [             MS-1:0]                      mshr_busy,
    input logic  [             MS-1:0][imc_pkg::PAGE_W-1:0] mshr_page,
    input wake_t                                            wake,
    input logic                                             fill_new_valid,
    input logic  [           MS_W-1:0]                      fill_new_mshr,
    input logic  [imc_pkg::PAGE_W-1:0]                      fill_new_page,

    // compressor and merge
    input logic            comp_done,
    input logic [NW_W-1:0] comp_done_trk,
    input logic            merge_valid,
    input logic [NW_W-1:0] merge_trk,
    input logic            merge_err,

    // answers
    input logic            rmw_ans_valid,
    input ans_t            rmw_ans,
    input logic            wr_ans_valid,
    input ans_t            wr_ans,
    input logic            mem_done,
    input logic [NW_W-1:0] mem_done_trk,
    input logic            rb_done,
    input logic [NW_W-1:0] rb_done_trk,

    // issue
    input  logic                            rmw_take,
    input  logic                            wr_take,
    output logic                            rmw_gnt_valid,
    output logic [                NW_W-1:0] rmw_gnt_trk,
    output logic [imc_pkg::HOST_LINE_W-1:0] rmw_gnt_line,
    output logic                            wr_gnt_valid,
    output logic [                NW_W-1:0] wr_gnt_trk,
    output logic [imc_pkg::HOST_LINE_W-1:0] wr_gnt_line,
    output logic [     imc_pkg::SIZE_W-1:0] wr_gnt_size,

    // compressed sizes
    input logic [NW-1:0][imc_pkg::SIZE_W-1:0] trk_size,

    // state seen by the read trackers, the burst table and the buffers
    output logic [NW-1:0]                           trk_valid,
    output logic [NW-1:0][imc_pkg::HOST_LINE_W-1:0] trk_line,
    output logic [NW-1:0]                           trk_youngest,
    output logic [NW-1:0]                           trk_data_ok,
    output logic [NW-1:0]                           trk_settled,
    output logic [NW-1:0]                           trk_release,
    output logic [NW-1:0]                           trk_wdep_valid,
    output logic [NW-1:0][                NW_W-1:0] trk_wdep,
    output logic [NW-1:0]                           trk_pending,
    output logic [NW-1:0][                NW_W-1:0] trk_burst,
    output logic [NW-1:0]                           trk_resolve,
    output logic [NW-1:0][                     1:0] trk_resp
);

  import imc_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  // tracker state
  logic [         NW-1:0]         valid_q;
  logic [HOST_LINE_W-1:0]         line_q         [NW];
  logic [       NW_W-1:0]         burst_q        [NW];
  logic [         NW-1:0]         data_ok_q;
  logic [         NW-1:0]         settled_q;
  logic [         NW-1:0]         comp_ok_q;
  logic [         NW-1:0]         comp_busy_q;
  logic [         NW-1:0]         rmw_ok_q;
  logic [         NW-1:0]         youngest_q;
  logic [         NW-1:0]         wdep_valid_q;
  logic [       NW_W-1:0]         wdep_q         [NW];
  logic [         NW-1:0]         wait_ar_q;
  logic [            1:0]         wait_seq_q     [NW];
  logic [         NW-1:0]         cmd_hold_q;
  logic [         NW-1:0]         cmd_older_q;
  logic [            2:0]         sleep_q        [NW];
  logic [       MS_W-1:0]         mshr_q         [NW];
  logic [         NW-1:0]         op_q;
  logic [         NW-1:0]         refused_q;
  logic [         NW-1:0]         resolved_q;
  logic [         NW-1:0]         finished_q;
  logic [         NW-1:0]         superseded_q;
  logic [         NW-1:0]         lm_busy_q;
  logic [         NW-1:0]         lm_want;
  logic [       NW_W-1:0]         lm_next_dst;
  logic                           lm_pick_q;
  logic [         NW-1:0]         keep_dep;
  logic [         NW-1:0]         wr_ref;
  logic [       NW_W-1:0]         dep_idx;
  logic [         NW-1:0]         lm_want_q;
  logic [         NW-1:0]         lm_offered;
  logic                           dep_any;

  logic [         NW-1:0]         order_ok;
  logic [         NW-1:0]         rmw_now;
  logic [         NW-1:0]         wr_now;
  logic [         NW-1:0]         rmw_req_q;
  logic [         NW-1:0]         wr_req_q;
  logic [         NW-1:0]         releasing;
  logic [         NW-1:0]         freeing;
  logic [         NW-1:0]         same_line;
  logic [         NW-1:0]         dep_match;
  logic [         NW-1:0]         alloc_hold;
  logic [         NW-1:0]         drop_now;
  logic [         NW-1:0]         commit_now;
  logic [         NW-1:0]         supersede_now;
  logic [         NW-1:0]         parked;
  logic [            1:0][NW-1:0] age_req;
  logic [            1:0][NW-1:0] age_gnt;
  logic                           alloc_sleep;
  logic [       MS_W-1:0]         alloc_mshr;
  logic                           alloc_cmd_new;
  logic                           alloc_cmd_hold;
  logic [         NW-1:0]         trk_named;
  logic [         NW-1:0]         trk_woken;
  logic [         NW-1:0]         trk_failed;
  logic [            1:0]         ans_named;
  logic [            2:0]         ans_sleep      [ 2];
  logic [       MS_W-1:0]         ans_mshr       [ 2];
  logic [            1:0]         ans_woken;
  logic [            1:0]         ans_failed;
  logic                           rmw_ans_drop;
  logic                           rmw_gnt_any;
  logic [         NW-1:0]         rmw_req_next;
  logic [         NW-1:0]         wr_req_next;
  logic                           rmw_any_q;
  logic                           wr_any_q;
  logic [     SIZE_W-1:0]         size_words     [NW];
  logic                           wr_gnt_any;
  logic                           wr_ans_drop;
  // the free pick is taken whole, so its offer and next index are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         NW-1:0]         free_offered;
  logic [       NW_W-1:0]         free_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           rmw_ans_hit;
  logic                           wr_ans_hit;
  logic [       NW_W-1:0]         rmw_ans_trk;
  logic [       NW_W-1:0]         wr_ans_trk;
  logic [         NW-1:0]         fill_join;

  imc_host_next #(
      .N(NW)
  ) u_free (
      .clk     (clk),
      .rst_n   (rst_n),
      .bits    (~valid_q),
      .take    (alloc),
      .valid   (free_valid),
      .idx     (free_idx),
      .offered (free_offered),
      .next_idx(free_next)
  );

  // allocation: youngest older write of the line, pending fill, command
  always_comb begin
    for (int w = 0; w < NW; w++) begin
      same_line[w] = valid_q[w] && (line_q[w] == alloc_line);
      dep_match[w] = same_line[w] && youngest_q[w] && !(alloc_cmd_new && !cmd_repack);
    end
  end

  assign alloc_hold = alloc ? dep_match : '0;

  imc_host_pick #(
      .N     (NW),
      .ONEHOT(1'b1)
  ) u_dep (
      .bits (dep_match),
      .found(dep_any),
      .idx  (dep_idx)
  );

  imc_host_page_check #(
      .CFG   (CFG),
      .wake_t(wake_t)
  ) u_page (
      .page           (alloc_line[HOST_LINE_W-1:6]),
      .mshr_busy      (mshr_busy),
      .mshr_page      (mshr_page),
      .wake           (wake),
      .fill_sleep     (alloc_sleep),
      .fill_mshr      (alloc_mshr),
      .cmd_accept     (cmd_accept),
      .cmd_accept_page(cmd_accept_page),
      .cmd_active     (cmd_active),
      .cmd_page       (cmd_page),
      .cmd_finish     (cmd_finish),
      .cmd_new        (alloc_cmd_new),
      .cmd_hold       (alloc_cmd_hold)
  );

  // wakes of the trackers and of both answers
  always_comb begin
    for (int w = 0; w < NW; w++) begin
      trk_named[w] = wake.mshr_free && ((wake.free_kind == OP_WRITE) || (wake.free_kind == OP_RMW_READ))
                  && (wake.free_trk == TRK_W'(w));
    end
  end

  imc_host_wake #(
      .CFG   (CFG),
      .wake_t(wake_t),
      .N     (NW)
  ) u_wake (
      .sleep (sleep_q),
      .mshr  (mshr_q),
      .wake  (wake),
      .named (trk_named),
      .woken (trk_woken),
      .failed(trk_failed)
  );

  assign ans_sleep[0] = sleep_of(rmw_ans.status);
  assign ans_mshr[0] = MS_W'(rmw_ans.mshr);
  assign ans_sleep[1] = sleep_of(wr_ans.status);
  assign ans_mshr[1] = MS_W'(wr_ans.mshr);
  assign ans_named[0] = wake.mshr_free && (wake.free_kind == rmw_ans.kind) && (wake.free_trk == rmw_ans.trk);
  assign ans_named[1] = wake.mshr_free && (wake.free_kind == wr_ans.kind) && (wake.free_trk == wr_ans.trk);

  imc_host_wake #(
      .CFG   (CFG),
      .wake_t(wake_t),
      .N     (2)
  ) u_ans_wake (
      .sleep (ans_sleep),
      .mshr  (ans_mshr),
      .wake  (wake),
      .named (ans_named),
      .woken (ans_woken),
      .failed(ans_failed)
  );

  // answers; a tracker with an op in flight sleeps on nothing and has no merge
  // under way, so only its own answer can drop it
  assign rmw_ans_hit  = rmw_ans_valid;
  assign rmw_ans_trk  = rmw_ans.trk[NW_W-1:0];
  assign rmw_ans_drop = (rmw_ans.status == ANS_ERROR) || ans_failed[0];
  assign wr_ans_hit   = wr_ans_valid && (wr_ans.kind == OP_WRITE);
  assign wr_ans_trk   = wr_ans.trk[NW_W-1:0];
  assign wr_ans_drop  = (wr_ans.status == ANS_ERROR) || ans_failed[1];

  // readiness
  always_comb begin
    for (int w = 0; w < NW; w++) begin
      order_ok[w] = !wdep_valid_q[w] && !rd_wait[w] && !wait_ar_q[w] && !cmd_hold_q[w];
      rmw_now[w] = valid_q[w] && !data_ok_q[w] && !rmw_ok_q[w] && !lm_busy_q[w] && !resolved_q[w] && order_ok[w]
                && (sleep_q[w] == SL_NONE) && !op_q[w];
      wr_now[w] = valid_q[w] && data_ok_q[w] && comp_ok_q[w] && !resolved_q[w] && order_ok[w]
               && (sleep_q[w] == SL_NONE) && !op_q[w];
      releasing[w] = valid_q[w] && finished_q[w] && order_ok[w];
      // lines that have not issued yet sleep on a fill that opened for their page. A line
      // refused for an MSHR looks up again first, because only that lookup frees the keep
      // slot and MSHR set aside for it, and a failed fill would otherwise leave them kept.
      fill_join[w] = fill_new_valid && valid_q[w] && !resolved_q[w] && (sleep_q[w] == SL_NONE) && !op_q[w]
                  && !refused_q[w]
                  && !(rmw_take && age_gnt[0][w]) && !(wr_take && age_gnt[1][w])
                  && (line_q[w][HOST_LINE_W-1:6] == fill_new_page);
    end
  end

  // a partial write behind a superseded one takes that line as its old data
  always_comb begin
    for (int w = 0; w < NW; w++) begin
      keep_dep[w] = superseded_q[wdep_q[w]] && !data_ok_q[w] && !resolved_q[w];
      lm_want[w] = valid_q[w] && wdep_valid_q[w] && keep_dep[w] && !rmw_ok_q[w] && !op_q[w] && !lm_busy_q[w];
    end
  end

  // wants are registered like the requests, and only a merge withdraws one; the
  // merge pick is registered ahead of the raw buffer read, and checked again when used.
  // Nothing is offered in the cycle after a take, which keeps the take off the next
  // pick and costs nothing, as the write buffer is still capturing that merge then.
  imc_host_next #(
      .N      (NW),
      .REOFFER(1'b0)
  ) u_lm_pick (
      .clk     (clk),
      .rst_n   (rst_n),
      .bits    (lm_want_q),
      .take    (lm_take),
      .valid   (lm_pick_q),
      .idx     (lm_dst),
      .offered (lm_offered),
      .next_idx(lm_next_dst)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_src <= '0;
      lm_want_q <= '0;
    end else begin
      lm_src <= wdep_q[lm_next_dst];
      lm_want_q <= lm_want & ~(lm_offered &{NW{lm_take}});
    end
  end

  assign lm_offer = lm_pick_q;
  assign lm_req = lm_pick_q && valid_q[lm_dst] && wdep_valid_q[lm_dst] && superseded_q[lm_src]
              && !data_ok_q[lm_dst] && !resolved_q[lm_dst] && !rmw_ok_q[lm_dst] && !op_q[lm_dst]
              && !lm_busy_q[lm_dst];

  always_comb begin
    wr_ref = '0;
    for (int w = 0; w < NW; w++) begin
      if (valid_q[w] && wdep_valid_q[w]) begin
        wr_ref[wdep_q[w]] = 1'b1;
      end
    end
    for (int w = 0; w < NW; w++) begin
      freeing[w] = releasing[w] && !rd_hold[w] && !alloc_hold[w] && !wr_ref[w] && !comp_busy_q[w] && !op_q[w];
    end
  end

  // outcomes this cycle
  always_comb begin
    drop_now = '0;
    commit_now = '0;
    supersede_now = '0;
    for (int w = 0; w < NW; w++) begin
      if (valid_q[w] && !resolved_q[w]) begin
        if (trk_failed[w]) begin
          drop_now[w] = 1'b1;
        end
        if (cmd_supersede && cmd_older_q[w] && ((sleep_q[w] == SL_ROOM) || (sleep_q[w] == SL_CHUNK))) begin
          supersede_now[w] = 1'b1;
        end
      end
    end
    if (rmw_ans_hit && rmw_ans_drop) begin
      drop_now[rmw_ans_trk] = 1'b1;
    end
    if (wr_ans_hit && wr_ans_drop) begin
      drop_now[wr_ans_trk] = 1'b1;
    end
    if (merge_valid && merge_err) begin
      drop_now[merge_trk] = 1'b1;
    end
    if (wr_ans_hit && (wr_ans.status == ANS_DONE)) begin
      commit_now[wr_ans_trk] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      data_ok_q <= '0;
      settled_q <= '0;
      comp_ok_q <= '0;
      comp_busy_q <= '0;
      rmw_ok_q <= '0;
      youngest_q <= '0;
      wdep_valid_q <= '0;
      wait_ar_q <= '0;
      cmd_hold_q <= '0;
      cmd_older_q <= '0;
      op_q <= '0;
      refused_q <= '0;
      resolved_q <= '0;
      finished_q <= '0;
      superseded_q <= '0;
      lm_busy_q <= '0;
      for (int w = 0; w < NW; w++) begin
        line_q[w] <= '0;
        burst_q[w] <= '0;
        wdep_q[w] <= '0;
        wait_seq_q[w] <= '0;
        sleep_q[w] <= SL_NONE;
        mshr_q[w] <= '0;
      end
    end else begin
      for (int w = 0; w < NW; w++) begin
        // dependencies resolve
        if (wdep_valid_q[w] && releasing[wdep_q[w]] && !keep_dep[w]) begin
          wdep_valid_q[w] <= 1'b0;
        end
        if (wait_ar_q[w] && burst_done && (burst_done_seq == wait_seq_q[w])) begin
          wait_ar_q[w] <= 1'b0;
        end
        if (cmd_finish) begin
          cmd_hold_q[w]  <= 1'b0;
          cmd_older_q[w] <= 1'b0;
        end
        // a repack changes no data, so later requests of the line still order
        // behind the older writes
        if (cmd_accept && valid_q[w] && (line_q[w][HOST_LINE_W-1:6] == cmd_accept_page)) begin
          cmd_older_q[w] <= 1'b1;
          if (!cmd_repack) begin
            youngest_q[w] <= 1'b0;
          end
        end
        if (alloc && same_line[w]) begin
          youngest_q[w] <= 1'b0;
        end

        // wakes
        if (trk_woken[w]) begin
          sleep_q[w] <= SL_NONE;
        end
        if (fill_join[w]) begin
          sleep_q[w] <= SL_FILL;
          mshr_q[w]  <= fill_new_mshr;
        end

        // outcomes
        if (supersede_now[w]) begin
          superseded_q[w] <= 1'b1;
        end
        // reads may take the line only once the write is committed or a zero or
        // discard command supersedes it, as a failed write leaves the line unchanged
        if (commit_now[w] || supersede_now[w]) begin
          settled_q[w] <= 1'b1;
        end
        if (drop_now[w] || supersede_now[w]) begin
          resolved_q[w] <= 1'b1;
          finished_q[w] <= 1'b1;
          sleep_q[w] <= SL_NONE;
        end
        if (commit_now[w]) begin
          resolved_q[w] <= 1'b1;
          if (wr_ans.action == WR_NONE) begin
            finished_q[w] <= 1'b1;
          end
        end
        if ((mem_done && (mem_done_trk == NW_W'(w))) || (rb_done && (rb_done_trk == NW_W'(w)))) begin
          finished_q[w] <= 1'b1;
        end
        if (comp_done && (comp_done_trk == NW_W'(w))) begin
          comp_ok_q[w]   <= 1'b1;
          comp_busy_q[w] <= 1'b0;
        end
        if (merge_valid && !merge_err && (merge_trk == NW_W'(w))) begin
          data_ok_q[w]   <= 1'b1;
          comp_busy_q[w] <= 1'b1;
          lm_busy_q[w]   <= 1'b0;
        end

        if (freeing[w]) begin
          valid_q[w] <= 1'b0;
          youngest_q[w] <= 1'b0;
          cmd_older_q[w] <= 1'b0;
        end
      end

      // answers
      if (rmw_ans_hit) begin
        op_q[rmw_ans_trk] <= 1'b0;
        if (rmw_ans.status == ANS_FULL) begin
          refused_q[rmw_ans_trk] <= 1'b1;
        end else if (rmw_ans.status != ANS_RETRY) begin
          refused_q[rmw_ans_trk] <= 1'b0;
        end
        if (rmw_ans.status == ANS_DONE) begin
          rmw_ok_q[rmw_ans_trk] <= 1'b1;
        end else if (!rmw_ans_drop) begin
          sleep_q[rmw_ans_trk] <= ans_woken[0] ? SL_NONE : ans_sleep[0];
          mshr_q[rmw_ans_trk]  <= ans_mshr[0];
        end
      end
      if (wr_ans_hit) begin
        op_q[wr_ans_trk] <= 1'b0;
        if (wr_ans.status == ANS_FULL) begin
          refused_q[wr_ans_trk] <= 1'b1;
        end else if (wr_ans.status != ANS_RETRY) begin
          refused_q[wr_ans_trk] <= 1'b0;
        end
        if ((wr_ans.status != ANS_DONE) && !wr_ans_drop) begin
          sleep_q[wr_ans_trk] <= ans_woken[1] ? SL_NONE : ans_sleep[1];
          mshr_q[wr_ans_trk]  <= ans_mshr[1];
        end
      end

      // issue
      for (int w = 0; w < NW; w++) begin
        if ((rmw_take && age_gnt[0][w]) || (wr_take && age_gnt[1][w])) begin
          op_q[w] <= 1'b1;
        end
      end
      if (lm_take) begin
        lm_busy_q[lm_dst] <= 1'b1;
      end

      // new line; the line and its fill state are written into the free tracker
      // every cycle, because nothing reads them before it is taken, and so the
      // W strobes that decide the take stay off their enables
      if (free_valid) begin
        line_q[free_idx]  <= alloc_line;
        sleep_q[free_idx] <= alloc_sleep ? SL_FILL : SL_NONE;
        mshr_q[free_idx]  <= alloc_mshr;
      end
      if (alloc) begin
        valid_q[free_idx] <= 1'b1;
        burst_q[free_idx] <= alloc_burst;
        data_ok_q[free_idx] <= alloc_full;
        settled_q[free_idx] <= 1'b0;
        comp_ok_q[free_idx] <= 1'b0;
        comp_busy_q[free_idx] <= alloc_full;
        rmw_ok_q[free_idx] <= 1'b0;
        youngest_q[free_idx] <= 1'b1;
        wdep_valid_q[free_idx] <= dep_any;
        wdep_q[free_idx] <= dep_idx;
        wait_ar_q[free_idx] <= ar_take;
        wait_seq_q[free_idx] <= ar_take_seq;
        cmd_hold_q[free_idx] <= alloc_cmd_hold;
        cmd_older_q[free_idx] <= 1'b0;
        op_q[free_idx] <= 1'b0;
        refused_q[free_idx] <= 1'b0;
        resolved_q[free_idx] <= 1'b0;
        finished_q[free_idx] <= 1'b0;
        superseded_q[free_idx] <= 1'b0;
        lm_busy_q[free_idx] <= 1'b0;
      end
    end
  end

  // requests are registered to keep the age pick off the tracker state; only an
  // issue or a fill that opens withdraws a request
  assign rmw_req_next = rmw_now & ~(age_gnt[0] &{NW{rmw_take}}) & ~fill_join;
  assign wr_req_next  = wr_now & ~(age_gnt[1] &{NW{wr_take}}) & ~fill_join;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_req_q <= '0;
      wr_req_q  <= '0;
      rmw_any_q <= 1'b0;
      wr_any_q  <= 1'b0;
    end else begin
      rmw_req_q <= rmw_req_next;
      wr_req_q  <= wr_req_next;
      rmw_any_q <= |rmw_req_next;
      wr_any_q  <= |wr_req_next;
    end
  end

  // oldest ready tracker per op kind
  assign age_req[0] = rmw_req_q;
  assign age_req[1] = wr_req_q;

  imc_host_age #(
      .CFG  (CFG),
      .N    (NW),
      .PORTS(2)
  ) u_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .alloc    (alloc),
      .alloc_idx(free_idx),
      .req      (age_req),
      .gnt      (age_gnt)
  );

  imc_host_pick #(
      .N     (NW),
      .ONEHOT(1'b1)
  ) u_rmw_gnt (
      .bits (age_gnt[0]),
      .found(rmw_gnt_any),
      .idx  (rmw_gnt_trk)
  );

  imc_host_pick #(
      .N     (NW),
      .ONEHOT(1'b1)
  ) u_wr_gnt (
      .bits (age_gnt[1]),
      .found(wr_gnt_any),
      .idx  (wr_gnt_trk)
  );

  // any request gets a grant, so the request OR, registered, stands in for the
  // later grant OR
  assign rmw_gnt_valid = rmw_any_q;
  assign wr_gnt_valid  = wr_any_q;

  imc_host_select #(
      .N(NW),
      .W(HOST_LINE_W)
  ) u_rmw_gnt_line (
      .onehot(age_gnt[0]),
      .words (line_q),
      .word  (rmw_gnt_line)
  );

  imc_host_select #(
      .N(NW),
      .W(HOST_LINE_W)
  ) u_wr_gnt_line (
      .onehot(age_gnt[1]),
      .words (line_q),
      .word  (wr_gnt_line)
  );

  always_comb begin
    for (int w = 0; w < NW; w++) begin
      size_words[w] = trk_size[w];
    end
  end

  imc_host_select #(
      .N(NW),
      .W(SIZE_W)
  ) u_wr_gnt_size (
      .onehot(age_gnt[1]),
      .words (size_words),
      .word  (wr_gnt_size)
  );

  // a repack command passes older writes that wait for room or a chunk, and the
  // writes queued behind another write of their line, because those may wait on
  // chunks that only the repack frees
  always_comb begin
    for (int w = 0; w < NW; w++) begin
      parked[w] = cmd_repack && ((sleep_q[w] == SL_ROOM) || (sleep_q[w] == SL_CHUNK) || wdep_valid_q[w]);
    end
  end

  // exported state
  always_comb begin
    cmd_wait = 1'b0;
    for (int w = 0; w < NW; w++) begin
      trk_line[w]  = line_q[w];
      trk_wdep[w]  = wdep_q[w];
      trk_burst[w] = burst_q[w];
      trk_resp[w]  = drop_now[w] ? RESP_SLVERR : RESP_OKAY;
      if (cmd_older_q[w] && valid_q[w] && !releasing[w] && !parked[w]) begin
        cmd_wait = 1'b1;
      end
    end
  end

  assign trk_valid = valid_q;
  assign trk_youngest = youngest_q;
  assign trk_data_ok = data_ok_q;
  assign trk_settled = settled_q;
  assign trk_release = releasing;
  assign trk_wdep_valid = wdep_valid_q;
  assign trk_pending = valid_q & ~resolved_q;
  assign trk_resolve = (drop_now | commit_now | supersede_now) & valid_q & ~resolved_q;

  // checks
  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !valid_q[free_idx]);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_valid);
  a_rmw_ans :
  assert property (@(posedge clk) disable iff (!rst_n)
    rmw_ans_valid |-> valid_q[rmw_ans_trk] && op_q[rmw_ans_trk]);
  a_wr_ans :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_ans_hit |-> valid_q[wr_ans_trk] && op_q[wr_ans_trk] && !resolved_q[wr_ans_trk]);
  a_gnt_any :
  assert property (@(posedge clk) disable iff (!rst_n) (rmw_gnt_valid == rmw_gnt_any) && (wr_gnt_valid == wr_gnt_any));
  a_take_rmw :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_take |-> rmw_gnt_valid);
  a_take_wr :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> wr_gnt_valid);
  a_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
    comp_done |-> valid_q[comp_done_trk] && comp_busy_q[comp_done_trk]);
  a_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid |-> valid_q[merge_trk] && (rmw_ok_q[merge_trk] || lm_busy_q[merge_trk]) && !data_ok_q[merge_trk]);
  a_lm_take :
  assert property (@(posedge clk) disable iff (!rst_n) lm_take |-> lm_req);
  a_mem_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_done |-> valid_q[mem_done_trk] && resolved_q[mem_done_trk] && !finished_q[mem_done_trk]);
  a_rb_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    rb_done |-> valid_q[rb_done_trk] && resolved_q[rb_done_trk] && !finished_q[rb_done_trk]);
  for (genvar w = 0; w < NW; w++) begin : g_chk
    a_repack_keeps :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_repack |-> !supersede_now[w]);
    a_op_awake :
    assert property (@(posedge clk) disable iff (!rst_n) op_q[w] |-> valid_q[w] && (sleep_q[w] == SL_NONE));
    a_rmw_req_live :
    assert property (@(posedge clk) disable iff (!rst_n) rmw_req_q[w] |-> rmw_now[w]);
    a_wr_req_live :
    assert property (@(posedge clk) disable iff (!rst_n) wr_req_q[w] |-> wr_now[w]);
    a_free_idle :
    assert property (@(posedge clk) disable iff (!rst_n) freeing[w] |-> resolved_q[w] && finished_q[w]);
    a_settled :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q[w] && settled_q[w] |-> resolved_q[w] && data_ok_q[w]);
    a_named_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_named[w] |-> valid_q[w] && (op_q[w] || (sleep_q[w] == SL_FULL)));
  end

endmodule

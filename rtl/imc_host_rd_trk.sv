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
    input  logic [                  NW-1:0]                           w_settled,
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
  logic [HOST_LINE_W-1:0] line_q        [    NR];
  logic [   AXI_ID_W-1:0] id_q          [    NR];
  logic [         NR-1:0] last_q;
  logic [            1:0] resp_q        [    NR];
  logic [         NR-1:0] user_q;
  logic [         NR-1:0] chain_q;
  logic [         NR-1:0] dep_valid_q;
  logic [       NW_W-1:0] dep_q         [    NR];
  logic [         NR-1:0] blk_valid_q;
  logic [       NW_W-1:0] blk_q         [    NR];
  logic [         NR-1:0] cmd_hold_q;
  logic [         NR-1:0] cmd_older_q;
  logic [            2:0] sleep_q       [    NR];
  logic [       MS_W-1:0] mshr_q        [    NR];
  logic [         NR-1:0] op_q;
  logic [         NR-1:0] refused_q;
  logic [         NR-1:0] ordered_q;
  logic [         NR-1:0] buffered_q;
  logic [         NR-1:0] data_ok_q;
  logic [         NR-1:0] line_open;
  logic [         NR-1:0] head_q;
  logic [         NR-1:0] rsel_q;

  logic                   alloc_take;
  logic [       NR_W-1:0] free_idx;
  logic                   alloc_chain;
  logic                   new_dep_valid;
  logic [       NW_W-1:0] new_dep;
  logic                   new_blk_valid;
  logic [       NW_W-1:0] new_blk;
  logic                   new_cmd_hold;
  logic                   new_sleep;
  logic [       MS_W-1:0] new_mshr;
  logic [         NR-1:0] trk_named;
  logic [         NR-1:0] trk_woken;
  logic [         NR-1:0] trk_failed;
  logic                   ans_named;
  logic [            2:0] ans_sleep     [     1];
  logic [       MS_W-1:0] ans_mshr      [     1];
  logic                   ans_woken;
  logic                   ans_failed;
  logic [       NR_W-1:0] ans_trk;
  logic [         NR-1:0] req_now;
  logic [         NR-1:0] gnt;
  logic [         NR-1:0] set_blk;
  logic [         NR-1:0] fill_err_now;
  logic [         NR-1:0] fill_join;
  logic [         NR-1:0] dep_fwd_ok;
  logic [   AXI_ID_W-1:0] free_id;

  // reads by a tracker index go through views padded to a power of two
  logic [   AXI_ID_W-1:0] id_pad        [NR_PAD];
  logic [            1:0] resp_pad      [NR_PAD];
  logic [     NR_PAD-1:0] last_pad;
  logic [     NR_PAD-1:0] user_pad;
  logic [     NR_PAD-1:0] byp_pad;
  logic [         NR-1:0] byp_ready;

  assign byp_ready = valid_q & head_q & ordered_q & ~rsel_q & ~data_ok_q;

  always_comb begin
    for (int r = 0; r < NR_PAD; r++) begin
      id_pad[r]   = '0;
      resp_pad[r] = '0;
    end
    for (int r = 0; r < NR; r++) begin
      id_pad[r]   = id_q[r];
      resp_pad[r] = resp_q[r];
    end
    last_pad = NR_PAD'(last_q);
    user_pad = NR_PAD'(user_q);
    byp_pad  = NR_PAD'(byp_ready);
  end

  // free tracker and the order of the new line
  imc_host_rd_entry #(
      .CFG   (CFG),
      .wake_t(wake_t)
  ) u_entry (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (alloc_valid),
      .alloc_ready      (alloc_ready),
      .alloc_line       (alloc_line),
      .alloc_resp       (alloc_resp),
      .alloc_after_write(alloc_after_write),
      .alloc_after_trk  (alloc_after_trk),
      .trk_valid        (valid_q),
      .w_alloc          (w_alloc),
      .w_alloc_trk      (w_alloc_trk),
      .w_alloc_line     (w_alloc_line),
      .w_valid          (w_valid),
      .w_line           (w_line),
      .w_youngest       (w_youngest),
      .w_release        (w_release),
      .w_wdep_valid     (w_wdep_valid),
      .w_wdep           (w_wdep),
      .cmd_accept       (cmd_accept),
      .cmd_accept_page  (cmd_accept_page),
      .cmd_active       (cmd_active),
      .cmd_page         (cmd_page),
      .cmd_finish       (cmd_finish),
      .mshr_busy        (mshr_busy),
      .mshr_page        (mshr_page),
      .wake             (wake),
      .alloc_take       (alloc_take),
      .free_idx         (free_idx),
      .alloc_chain      (alloc_chain),
      .new_dep_valid    (new_dep_valid),
      .new_dep          (new_dep),
      .new_blk_valid    (new_blk_valid),
      .new_blk          (new_blk),
      .new_cmd_hold     (new_cmd_hold),
      .new_sleep        (new_sleep),
      .new_mshr         (new_mshr),
      .direct_ok        (direct_ok),
      .direct_trk       (direct_trk)
  );

  // ID chain
  imc_host_rd_chain #(
      .CFG(CFG)
  ) u_chain (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_take     (alloc_take),
      .free_idx       (free_idx),
      .alloc_id       (alloc_id),
      .alloc_id_other (alloc_id_other),
      .alloc_id_switch(alloc_id_switch),
      .trk_valid      (valid_q),
      .trk_id         (id_pad),
      .r_sel          (r_sel),
      .r_sel_trk      (r_sel_trk),
      .byp_take       (byp_take),
      .byp_trk        (byp_trk),
      .head           (head_q),
      .rsel           (rsel_q)
  );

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
      req_now[r] = valid_q[r] && chain_q[r] && !ordered_q[r] && !dep_valid_q[r] && !cmd_hold_q[r]
            && (sleep_q[r] == SL_NONE) && !op_q[r];
      // a line that waits on a write whose data it may take is answered by the
      // forward, so a failed fill it sleeps on does not end it
      dep_fwd_ok[r] = dep_valid_q[r] && w_data_ok[dep_q[r]] && w_settled[dep_q[r]];
      fill_err_now[r] = valid_q[r] && !ordered_q[r] && trk_failed[r] && !dep_fwd_ok[r];
      // lines that have not issued yet sleep on a fill that opened for their page. A line
      // refused for an MSHR looks up again first, because only that lookup frees the keep
      // slot and MSHR set aside for it, and a failed fill would otherwise leave them kept.
      fill_join[r] = fill_new_valid && valid_q[r] && chain_q[r] && !ordered_q[r] && (sleep_q[r] == SL_NONE)
                  && !op_q[r] && !refused_q[r] && !(take && gnt[r])
                  && (line_q[r][HOST_LINE_W-1:LINE_IDX_W] == fill_new_page);
      r_ready[r] = valid_q[r] && head_q[r] && data_ok_q[r] && ordered_q[r] && !rsel_q[r];
    end
  end

  // forwarding
  imc_host_rd_fwd #(
      .CFG(CFG)
  ) u_fwd (
      .clk          (clk),
      .rst_n        (rst_n),
      .trk_valid    (valid_q),
      .trk_dep_valid(dep_valid_q),
      .trk_dep      (dep_q),
      .trk_ordered  (ordered_q),
      .w_data_ok    (w_data_ok),
      .w_settled    (w_settled),
      .fwd_valid    (fwd_valid),
      .fwd_trk      (fwd_trk),
      .fwd_wtrk     (fwd_wtrk),
      .fwd_take     (fwd_take)
  );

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
      refused_q <= '0;
      ordered_q <= '0;
      buffered_q <= '0;
      data_ok_q <= '0;
      for (int r = 0; r < NR; r++) begin
        line_q[r] <= '0;
        id_q[r] <= '0;
        resp_q[r] <= '0;
        dep_q[r] <= '0;
        blk_q[r] <= '0;
        sleep_q[r] <= SL_NONE;
        mshr_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NR; r++) begin
        // order chains
        // A line whose write failed sees it released with no forward, and
        // looks the line up itself.
        if (dep_valid_q[r] && !dep_fwd_ok[r] && w_release[dep_q[r]]) begin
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
        if (cmd_accept && valid_q[r] && chain_q[r] && (line_q[r][HOST_LINE_W-1:LINE_IDX_W] == cmd_accept_page)) begin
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
        if (ans.status == ANS_FULL) begin
          refused_q[ans_trk] <= 1'b1;
        end else if (ans.status != ANS_RETRY) begin
          refused_q[ans_trk] <= 1'b0;
        end
        case (ans.status)
          ANS_DONE: begin
            ordered_q[ans_trk]  <= 1'b1;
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
        refused_q[free_idx] <= 1'b0;
        ordered_q[free_idx] <= !alloc_chain;
        buffered_q[free_idx] <= 1'b0;
        data_ok_q[free_idx] <= !alloc_chain;
      end
    end
  end

  // oldest ready tracker
  imc_host_rd_grant #(
      .CFG(CFG)
  ) u_grant (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_now   (req_now),
      .fill_join (fill_join),
      .take      (take),
      .alloc_take(alloc_take),
      .free_idx  (free_idx),
      .trk_line  (line_q),
      .gnt       (gnt),
      .any_req   (any_req),
      .gnt_valid (gnt_valid),
      .gnt_trk   (gnt_trk),
      .gnt_line  (gnt_line)
  );

  // R beat fields
  assign free_id = id_pad[r_free_trk];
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
  a_byp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) byp_ok |-> (resp_pad[byp_trk] == RESP_OKAY));
  for (genvar r = 0; r < NR; r++) begin : g_chk
    a_op_awake :
    assert property (@(posedge clk) disable iff (!rst_n) op_q[r] |-> valid_q[r] && (sleep_q[r] == SL_NONE));
    a_named_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_named[r] |-> valid_q[r] && (op_q[r] || (sleep_q[r] == SL_FULL)));
  end

endmodule

module imc_host_rd #(
    parameter  imc_pkg::imc_cfg_t CFG       = imc_pkg::IMC_CFG,
    parameter  type               regs_t    = imc_pkg::imc_regs_t,
    parameter  type               ans_t     = imc_pkg::meta_ans_t,
    parameter  type               wake_t    = imc_pkg::meta_wake_t,
    parameter  type               dec_out_t = imc_pkg::dec_out_t,
    localparam int unsigned       NR_W      = $clog2(CFG.read_trackers),
    localparam int unsigned       NW        = CFG.write_trackers,
    localparam int unsigned       NW_W      = $clog2(CFG.write_trackers),
    localparam int unsigned       MS        = CFG.mshrs
) (
    input logic  clk,
    input logic  rst_n,
    input regs_t regs,
    input logic  host_open,
    input logic  hold,

    // host AR and R
    input  logic [   imc_pkg::AXI_ID_W-1:0] s_axi_arid,
    input  logic [imc_pkg::HOST_ADDR_W-1:0] s_axi_araddr,
    input  logic [                     7:0] s_axi_arlen,
    input  logic [                     2:0] s_axi_arsize,
    input  logic [                     1:0] s_axi_arburst,
    input  logic                            s_axi_arvalid,
    output logic                            s_axi_arready,
    output logic [   imc_pkg::AXI_ID_W-1:0] s_axi_rid,
    output logic [     imc_pkg::DATA_W-1:0] s_axi_rdata,
    output logic [                     1:0] s_axi_rresp,
    output logic                            s_axi_ruser,
    output logic                            s_axi_rlast,
    output logic                            s_axi_rvalid,
    input  logic                            s_axi_rready,

    // read lines as they are allocated
    output logic                            ar_take,
    output logic [                     1:0] ar_take_seq,
    output logic                            burst_done,
    output logic [                     1:0] burst_done_seq,
    output logic                            empty,
    output logic                            line_valid,
    output logic                            line_ready,
    output logic [imc_pkg::HOST_LINE_W-1:0] line_addr,
    output logic [                     1:0] line_resp,

    // write trackers
    input  logic                                                      w_alloc,
    input  logic [                NW_W-1:0]                           w_alloc_trk,
    input  logic [imc_pkg::HOST_LINE_W-1:0]                           w_line_next,
    input  logic [imc_pkg::HOST_LINE_W-1:0]                           w_line_check,
    output logic                                                      w_conflict,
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

    // fills, answers and issue
    input  logic  [                  MS-1:0]                      mshr_busy,
    input  logic  [                  MS-1:0][imc_pkg::PAGE_W-1:0] mshr_page,
    input  wake_t                                                 wake,
    input  logic                                                  fill_new_valid,
    input  logic  [          $clog2(MS)-1:0]                      fill_new_mshr,
    input  logic  [     imc_pkg::PAGE_W-1:0]                      fill_new_page,
    input  logic                                                  ans_valid,
    input  ans_t                                                  ans,
    input  logic                                                  take,
    output logic                                                  any_req,
    output logic                                                  direct_ok,
    output logic  [                NR_W-1:0]                      direct_trk,
    input  logic                                                  direct_take,
    output logic                                                  gnt_valid,
    output logic  [                NR_W-1:0]                      gnt_trk,
    output logic  [imc_pkg::HOST_LINE_W-1:0]                      gnt_line,

    // decompressed lines and forwards from the raw write buffer
    input  logic                           dec_out_valid,
    input  dec_out_t                       dec_out,
    output logic                           fwd_busy,
    output logic                           raw_req,
    output logic     [           NW_W-1:0] raw_addr,
    input  logic                           raw_gnt,
    input  logic     [imc_pkg::DATA_W-1:0] raw_rdata,

    output logic ev_forward
);

  import imc_pkg::*;

  // AR front end to trackers
  logic                         line_last;
  logic [         AXI_ID_W-1:0] line_id;
  logic [         AXI_ID_W-1:0] line_id_other;
  logic                         line_id_switch;
  logic                         line_after_write;
  logic [             NW_W-1:0] line_after_trk;

  // trackers and read buffer
  logic                         fwd_valid;
  logic [             NR_W-1:0] fwd_trk;
  logic [             NW_W-1:0] fwd_wtrk;
  logic                         fwd_take;
  logic                         data_valid;
  logic [             NR_W-1:0] data_trk;
  logic [                  1:0] data_resp;
  logic                         data_user;
  logic [CFG.read_trackers-1:0] r_ready;
  logic                         r_sel;
  logic [             NR_W-1:0] r_sel_trk;
  logic [         AXI_ID_W-1:0] r_free_id;
  logic                         r_free_last;
  logic [                  1:0] r_free_resp;
  logic                         r_free_user;
  logic [             NR_W-1:0] byp_trk;
  logic                         byp_ok;
  logic [         AXI_ID_W-1:0] byp_id;
  logic                         byp_last;
  logic                         byp_take;
  logic                         r_free;
  logic [             NR_W-1:0] r_free_trk;

  imc_host_ar #(
      .CFG   (CFG),
      .regs_t(regs_t)
  ) u_ar (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .host_open       (host_open),
      .hold            (hold),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .w_alloc         (w_alloc),
      .w_alloc_trk     (w_alloc_trk),
      .w_alloc_line    (w_line_next),
      .w_next_line     (w_line_check),
      .w_conflict      (w_conflict),
      .ar_take         (ar_take),
      .ar_take_seq     (ar_take_seq),
      .burst_done      (burst_done),
      .burst_done_seq  (burst_done_seq),
      .empty           (empty),
      .line_valid      (line_valid),
      .line_ready      (line_ready),
      .line_addr       (line_addr),
      .line_id         (line_id),
      .line_id_other   (line_id_other),
      .line_id_switch  (line_id_switch),
      .line_last       (line_last),
      .line_resp       (line_resp),
      .line_after_write(line_after_write),
      .line_after_trk  (line_after_trk)
  );

  imc_host_rd_trk #(
      .CFG   (CFG),
      .ans_t (ans_t),
      .wake_t(wake_t)
  ) u_rd_trk (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (line_valid),
      .alloc_ready      (line_ready),
      .alloc_line       (line_addr),
      .alloc_id         (line_id),
      .alloc_id_other   (line_id_other),
      .alloc_id_switch  (line_id_switch),
      .alloc_last       (line_last),
      .alloc_resp       (line_resp),
      .alloc_after_write(line_after_write),
      .alloc_after_trk  (line_after_trk),
      .w_alloc          (w_alloc),
      .w_alloc_trk      (w_alloc_trk),
      .w_alloc_line     (w_line_next),
      .w_valid          (w_valid),
      .w_line           (w_line),
      .w_youngest       (w_youngest),
      .w_data_ok        (w_data_ok),
      .w_settled        (w_settled),
      .w_release        (w_release),
      .w_wdep_valid     (w_wdep_valid),
      .w_wdep           (w_wdep),
      .rd_wait          (rd_wait),
      .rd_hold          (rd_hold),
      .cmd_accept       (cmd_accept),
      .cmd_accept_page  (cmd_accept_page),
      .cmd_active       (cmd_active),
      .cmd_page         (cmd_page),
      .cmd_finish       (cmd_finish),
      .cmd_repack       (cmd_repack),
      .cmd_wait         (cmd_wait),
      .mshr_busy        (mshr_busy),
      .mshr_page        (mshr_page),
      .wake             (wake),
      .fill_new_valid   (fill_new_valid),
      .fill_new_mshr    (fill_new_mshr),
      .fill_new_page    (fill_new_page),
      .ans_valid        (ans_valid),
      .ans              (ans),
      .take             (take),
      .any_req          (any_req),
      .direct_ok        (direct_ok),
      .direct_trk       (direct_trk),
      .direct_take      (direct_take),
      .gnt_valid        (gnt_valid),
      .gnt_trk          (gnt_trk),
      .gnt_line         (gnt_line),
      .fwd_valid        (fwd_valid),
      .fwd_trk          (fwd_trk),
      .fwd_wtrk         (fwd_wtrk),
      .fwd_take         (fwd_take),
      .data_valid       (data_valid),
      .data_trk         (data_trk),
      .data_resp        (data_resp),
      .data_user        (data_user),
      .r_ready          (r_ready),
      .r_sel            (r_sel),
      .r_sel_trk        (r_sel_trk),
      .r_free_id        (r_free_id),
      .r_free_last      (r_free_last),
      .r_free_resp      (r_free_resp),
      .r_free_user      (r_free_user),
      .byp_trk          (byp_trk),
      .byp_ok           (byp_ok),
      .byp_id           (byp_id),
      .byp_last         (byp_last),
      .byp_take         (byp_take),
      .r_free           (r_free),
      .r_free_trk       (r_free_trk),
      .ev_forward       (ev_forward)
  );

  imc_host_rbuf #(
      .CFG      (CFG),
      .dec_out_t(dec_out_t)
  ) u_rbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_out_valid(dec_out_valid),
      .dec_out      (dec_out),
      .fwd_valid    (fwd_valid),
      .fwd_trk      (fwd_trk),
      .fwd_wtrk     (fwd_wtrk),
      .fwd_take     (fwd_take),
      .fwd_busy     (fwd_busy),
      .raw_req      (raw_req),
      .raw_addr     (raw_addr),
      .raw_gnt      (raw_gnt),
      .raw_rdata    (raw_rdata),
      .data_valid   (data_valid),
      .data_trk     (data_trk),
      .data_resp    (data_resp),
      .data_user    (data_user),
      .r_ready      (r_ready),
      .r_sel        (r_sel),
      .r_sel_trk    (r_sel_trk),
      .r_free_id    (r_free_id),
      .r_free_last  (r_free_last),
      .r_free_resp  (r_free_resp),
      .r_free_user  (r_free_user),
      .byp_trk      (byp_trk),
      .byp_ok       (byp_ok),
      .byp_id       (byp_id),
      .byp_last     (byp_last),
      .byp_take     (byp_take),
      .r_free       (r_free),
      .r_free_trk   (r_free_trk),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_ruser  (s_axi_ruser),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready)
  );

  // checks
  a_dec_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_out_valid && !dec_out.tag.rmw |-> dec_out.tag.trk < TRK_W'(CFG.read_trackers));

endmodule

module imc_host_rd_fwd #(
    parameter  imc_pkg::imc_cfg_t CFG    = imc_pkg::IMC_CFG,
    localparam int unsigned       NR     = CFG.read_trackers,
    localparam int unsigned       NR_W   = $clog2(CFG.read_trackers),
    localparam int unsigned       NW     = CFG.write_trackers,
    localparam int unsigned       NW_W   = $clog2(CFG.write_trackers),
    localparam int unsigned       NR_PAD = 1 << NR_W
) (
    input logic clk,
    input logic rst_n,

    input logic [  NR-1:0] trk_valid,
    input logic [  NR-1:0] trk_dep_valid,
    input logic [NW_W-1:0] trk_dep      [NR],
    input logic [  NR-1:0] trk_ordered,
    // a full line that is committed, or superseded by a command
    input logic [  NW-1:0] w_data_ok,
    input logic [  NW-1:0] w_settled,

    output logic            fwd_valid,
    output logic [NR_W-1:0] fwd_trk,
    output logic [NW_W-1:0] fwd_wtrk,
    input  logic            fwd_take
);

  logic [  NR-1:0] fwd_req;
  logic [NR_W-1:0] fwd_next_trk;
  logic [  NR-1:0] fwd_req_q;
  logic [  NR-1:0] fwd_offered;
  logic [NW_W-1:0] dep_pad      [NR_PAD];

  always_comb begin
    for (int r = 0; r < NR_PAD; r++) begin
      dep_pad[r] = '0;
    end
    for (int r = 0; r < NR; r++) begin
      dep_pad[r] = trk_dep[r];
      fwd_req[r] = trk_valid[r] && trk_dep_valid[r] && !trk_ordered[r] && w_data_ok[trk_dep[r]]
                && w_settled[trk_dep[r]];
    end
  end

  // lowest index first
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
      fwd_wtrk  <= '0;
      fwd_req_q <= '0;
    end else begin
      fwd_wtrk  <= dep_pad[fwd_next_trk];
      fwd_req_q <= fwd_req & ~(fwd_offered &{NR{fwd_take}});
    end
  end

  // checks
  a_fwd :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_take |-> fwd_valid);
  a_fwd_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_valid |-> fwd_req[fwd_trk] && (fwd_wtrk == trk_dep[fwd_trk]));

endmodule

module imc_host_page_check #(
    parameter  imc_pkg::imc_cfg_t CFG    = imc_pkg::IMC_CFG,
    parameter  type               wake_t = imc_pkg::meta_wake_t,
    localparam int unsigned       MS     = CFG.mshrs,
    localparam int unsigned       MS_W   = $clog2(CFG.mshrs)
) (
    input logic [imc_pkg::PAGE_W-1:0] page,

    // fills
    input  logic  [  MS-1:0]                      mshr_busy,
    input  logic  [  MS-1:0][imc_pkg::PAGE_W-1:0] mshr_page,
    input  wake_t                                 wake,
    output logic                                  fill_sleep,
    output logic  [MS_W-1:0]                      fill_mshr,

    // page commands
    input  logic                       cmd_accept,
    input  logic [imc_pkg::PAGE_W-1:0] cmd_accept_page,
    input  logic                       cmd_active,
    input  logic [imc_pkg::PAGE_W-1:0] cmd_page,
    input  logic                       cmd_finish,
    output logic                       cmd_new,
    output logic                       cmd_hold
);

  logic [MS-1:0] fill_hit;

  // a new line sleeps on an open fill of its page, unless that fill ends now
  always_comb begin
    for (int m = 0; m < MS; m++) begin
      fill_hit[m] = mshr_busy[m] && (mshr_page[m] == page) && !(wake.fill && (MS_W'(wake.mshr) == MS_W'(m)));
    end
  end

  imc_host_pick #(
      .N(MS)
  ) u_fill (
      .bits (fill_hit),
      .found(fill_sleep),
      .idx  (fill_mshr)
  );

  // and waits for a command on its page, taken now or still running
  assign cmd_new  = cmd_accept && (cmd_accept_page == page);
  assign cmd_hold = cmd_new || (cmd_active && !cmd_finish && (cmd_page == page));

endmodule

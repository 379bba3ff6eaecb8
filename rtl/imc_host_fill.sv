module imc_host_fill #(
    parameter  imc_pkg::imc_cfg_t CFG  = imc_pkg::IMC_CFG,
    localparam int unsigned       MS   = CFG.mshrs,
    localparam int unsigned       MS_W = $clog2(CFG.mshrs)
) (
    input logic clk,
    input logic rst_n,

    input logic [MS-1:0]                      mshr_busy,
    input logic [MS-1:0][imc_pkg::PAGE_W-1:0] mshr_page,

    output logic                       new_valid,
    output logic [           MS_W-1:0] new_mshr,
    output logic [imc_pkg::PAGE_W-1:0] new_page
);

  localparam int unsigned LEAVES = 1 << MS_W;

  // Every fill that opens is announced once, a cycle after it shows, so that
  // trackers allocated before it go to sleep on it instead of issuing ops that
  // would only join it. Two fills that open in one cycle are announced in turn.
  logic [  MS-1:0] seen_q;
  logic [  MS-1:0] fresh;
  logic            fresh_any;
  logic [MS_W-1:0] fresh_idx;
  logic [  MS-1:0] fresh_onehot;
  logic [imc_pkg::PAGE_W-1:0] fresh_page;

  assign fresh = mshr_busy & ~seen_q;

  imc_host_pick #(
      .N(MS)
  ) u_pick (
      .bits (fresh),
      .found(fresh_any),
      .idx  (fresh_idx)
  );

  always_comb begin
    fresh_onehot = '0;
    fresh_onehot[fresh_idx] = fresh_any;
  end

  // the page is carried up a tree of its own beside the found bits, so no read
  // by the picked index lies before the register
  always_comb begin
    logic [LEAVES-1:0]                      level_found;
    logic [LEAVES-1:0][imc_pkg::PAGE_W-1:0] level_page;
    level_found = LEAVES'(fresh);
    level_page  = '0;
    for (int m = 0; m < MS; m++) begin
      level_page[m] = mshr_page[m];
    end
    for (int level = 0; level < MS_W; level++) begin
      for (int i = 0; i < (LEAVES >> (level + 1)); i++) begin
        level_page[i]  = level_found[2*i] ? level_page[2*i] : level_page[2*i+1];
        level_found[i] = level_found[2*i] || level_found[2*i+1];
      end
    end
    fresh_page = level_page[0];
  end

  // a fill that closes before its turn is dropped with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q    <= '0;
      new_valid <= 1'b0;
      new_mshr  <= '0;
      new_page  <= '0;
    end else begin
      seen_q    <= (seen_q | fresh_onehot) & mshr_busy;
      new_valid <= fresh_any;
      new_mshr  <= fresh_idx;
      new_page  <= fresh_page;
    end
  end

  // checks
  a_new_busy :
  assert property (@(posedge clk) disable iff (!rst_n) new_valid |-> seen_q[new_mshr]);

endmodule

module imc_host_wake #(
    parameter  imc_pkg::imc_cfg_t CFG    = imc_pkg::IMC_CFG,
    parameter  type               wake_t = imc_pkg::meta_wake_t,
    parameter  int unsigned       N      = 1,
    localparam int unsigned       MS_W   = $clog2(CFG.mshrs)
) (
    input  logic  [     2:0] sleep [N],
    input  logic  [MS_W-1:0] mshr  [N],
    input  wake_t            wake,
    // the free MSHR is kept for this one
    input  logic  [   N-1:0] named,
    output logic  [   N-1:0] woken,
    output logic  [   N-1:0] failed
);

  import imc_pkg::*;

  logic [N-1:0] fill_match;

  // a failed fill wakes its sleepers too, and they end with an error
  always_comb begin
    for (int i = 0; i < N; i++) begin
      fill_match[i] = wake.fill && (MS_W'(wake.mshr) == mshr[i]);
      case (sleep[i])
        SL_FILL:  woken[i] = fill_match[i];
        SL_LOCK:  woken[i] = wake.unlock;
        SL_ROOM:  woken[i] = wake.room;
        SL_CHUNK: woken[i] = wake.chunk;
        SL_FULL:  woken[i] = named[i];
        default:  woken[i] = 1'b0;
      endcase
      failed[i] = (sleep[i] == SL_FILL) && fill_match[i] && wake.fill_err;
    end
  end

endmodule

module imc_meta_ways
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG
) (
  input  logic                                 clk,
  input  logic                                 rst_n,

  // row of the lookup stage
  input  logic [$clog2(CFG.meta_sets)-1:0]     look_set,
  output logic [CFG.meta_ways-1:0]             look_valid,
  output logic [CFG.meta_ways-1:0]             look_dirty,
  input  logic [CFG.meta_ways-1:0]             look_busy,
  output logic                                 victim_found,
  output logic [$clog2(CFG.meta_ways)-1:0]     victim,

  // a hit
  input  logic                                 use_valid,
  input  logic [$clog2(CFG.meta_ways)-1:0]     use_way,

  // ways of the lookup row whose tag cannot be read
  input  logic [CFG.meta_ways-1:0]             kill,

  // install
  input  logic                                 install,
  input  logic [$clog2(CFG.meta_sets)-1:0]     install_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]     install_way,

  // the way after the data check
  input  logic [$clog2(CFG.meta_sets)-1:0]     check_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]     check_way,
  output logic                                 check_dirty,
  input  logic                                 drop,

  // a changed entry
  input  logic                                 change,
  input  logic [$clog2(CFG.meta_sets)-1:0]     change_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]     change_way
);

  localparam int unsigned SETS    = CFG.meta_sets;
  localparam int unsigned WAYS    = CFG.meta_ways;
  localparam int unsigned SWEEP_W = 8;

  logic [SETS-1:0][WAYS-1:0] valid_q;
  logic [SETS-1:0][WAYS-1:0] dirty_q;
  logic [SETS-1:0][WAYS-1:0] recent_q;
  logic [SETS-1:0][WAYS-1:0] guard_new_q;
  logic [SETS-1:0][WAYS-1:0] guard_old_q;
  logic [SWEEP_W-1:0]        sweep_q;

  assign look_valid  = valid_q[look_set];
  assign look_dirty  = dirty_q[look_set];
  assign check_dirty = dirty_q[check_set][check_way];

  // ways installed in the last two sweeps are not taken again, so a filled
  // entry waits for the requests that slept on its fill
  imc_meta_victim #(
    .WAYS(WAYS)
  ) u_victim (
    .valid (look_valid),
    .busy  (look_busy | guard_new_q[look_set] | guard_old_q[look_set]),
    .recent(recent_q[look_set]),
    .found (victim_found),
    .way   (victim)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      dirty_q     <= '0;
      recent_q    <= '0;
      guard_new_q <= '0;
      guard_old_q <= '0;
      sweep_q     <= '0;
    end else begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == '1) begin
        guard_old_q <= guard_new_q;
        guard_new_q <= '0;
      end

      // use
      if (use_valid) begin
        if (&(recent_q[look_set] | (WAYS'(1) << use_way))) begin
          recent_q[look_set] <= WAYS'(1) << use_way;
        end else begin
          recent_q[look_set][use_way] <= 1'b1;
        end
      end

      // unreadable tags
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (kill[w]) begin
          valid_q[look_set][w] <= 1'b0;
          dirty_q[look_set][w] <= 1'b0;
        end
      end

      // install
      if (install) begin
        valid_q[install_set][install_way]     <= 1'b1;
        dirty_q[install_set][install_way]     <= 1'b0;
        guard_new_q[install_set][install_way] <= 1'b1;
        recent_q[install_set][install_way]    <= 1'b1;
      end

      // uncorrectable clean entry
      if (drop) begin
        valid_q[check_set][check_way] <= 1'b0;
      end

      // changed entry
      if (change) begin
        dirty_q[change_set][change_way] <= 1'b1;
      end
    end
  end

endmodule

module imc_meta_busy
  import imc_pkg::*;
#(
  parameter imc_cfg_t    CFG   = IMC_CFG,
  parameter int unsigned BANK  = 0,
  parameter int unsigned TAG_W = 18,
  parameter int unsigned AHEAD = 6
) (
  input  logic                                          clk,
  input  logic                                          rst_n,

  // repack locks, matched with the set entering c0
  input  logic [$clog2(CFG.meta_sets)-1:0]              c0_set,
  input  logic [CFG.repack_engines-1:0]                 lock_valid,
  input  logic [CFG.repack_engines-1:0][PAGE_W-1:0]     lock_page,

  // row of the compare stage
  input  logic [$clog2(CFG.meta_sets)-1:0]              set,
  input  logic [CFG.meta_ways-1:0][TAG_W-1:0]           way_tag,

  // host ops ahead in the pipeline that hit
  input  logic [AHEAD-1:0]                              ahead_hit,
  input  logic [AHEAD-1:0][$clog2(CFG.meta_sets)-1:0]   ahead_set,
  input  logic [AHEAD-1:0][$clog2(CFG.meta_ways)-1:0]   ahead_way,

  output logic [CFG.meta_ways-1:0]                      busy
);

  localparam int unsigned WAYS      = CFG.meta_ways;
  localparam int unsigned SET_W     = $clog2(CFG.meta_sets);
  localparam int unsigned BANK_BITS = $clog2(CFG.meta_banks);
  localparam int unsigned ENGINES   = CFG.repack_engines;

  // Locks are seen as they were at c0, because the lock pages arrive late in
  // the cycle. A victim taken just as its page is locked could as well have
  // gone a cycle earlier.
  logic [ENGINES-1:0]            lock_set_q;
  logic [ENGINES-1:0][TAG_W-1:0] lock_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_set_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENGINES; e++) begin
        lock_set_q[e] <= lock_valid[e] && (lock_page[e][BANK_BITS +: SET_W] == c0_set)
                         && (lock_page[e][BANK_BITS-1:0] == BANK_BITS'(BANK));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENGINES; e++) begin
      lock_tag_q[e] <= lock_page[e][PAGE_W-1 -: TAG_W];
    end
  end

  always_comb begin
    busy = '0;
    for (int unsigned k = 0; k < AHEAD; k++) begin
      if (ahead_hit[k] && ahead_set[k] == set) begin
        busy[ahead_way[k]] = 1'b1;
      end
    end
    for (int unsigned w = 0; w < WAYS; w++) begin
      for (int unsigned e = 0; e < ENGINES; e++) begin
        if (lock_set_q[e] && (lock_tag_q[e] == way_tag[w])) begin
          busy[w] = 1'b1;
        end
      end
    end
  end

endmodule

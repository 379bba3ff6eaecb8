`ifndef ALLOC_CACHE
`define ALLOC_CACHE 8
`endif

module alloc_own_core #(
  parameter int unsigned CACHE = `ALLOC_CACHE
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic [imc_pkg::PTR_W-1:0]   pool_base,
  input  logic [imc_pkg::PTR_W-1:0]   pool_chunks,
  input  logic                        alloc_start,
  output logic                        alloc_valid,
  output logic [imc_pkg::PTR_W-1:0]   alloc_ptr,
  input  logic                        alloc_pop,
  input  logic                        free_valid,
  input  logic [imc_pkg::PTR_W-1:0]   free_ptr,
  output logic                        free_ready,
  output logic [imc_pkg::PTR_W:0]     free_count,
  input  logic                        rd_ready,
  input  logic                        rd_answer,
  input  logic                        rd_answer_slot,
  input  logic                        wr_ready,
  input  logic                        wr_answer,
  output logic                        stack_in_range,
  output logic                        spilled,
  output logic                        refilled
);

  import imc_pkg::*;

  localparam imc_cfg_t CFG = '{
    host_addr_w:      39,
    mem_addr_w:       38,
    axi_id_w:         8,
    read_trackers:    192,
    write_trackers:   64,
    meta_banks:       4,
    meta_sets:        128,
    meta_ways:        8,
    meta_entries:     1024,
    mshrs:            32,
    update_buffer:    4,
    writeback_buffer: 8,
    realloc_entries:  32,
    repack_engines:   2,
    ptr_cache:        CACHE,
    ptr_burst:        2,
    mem_outstanding:  256,
    mem_read_queue:   32,
    mem_write_queue:  64,
    local_queue:      8,
    local_read_queue: 8,
    comp_stages:      4,
    decomp_stages:    4,
    layout_stages:    2,
    scan_stages:      3
  };

  localparam int unsigned BURST = CFG.ptr_burst;
  localparam int unsigned WORD_W = DATA_W / BURST;
  localparam int unsigned STACK_BEATS = 8;
  localparam int unsigned BEAT_IDX_W = 3;
  localparam logic [BLOCK_W-1:0] STACK_BASE = BLOCK_W'(64);

  imc_regs_t regs;

  always_comb begin
    regs = '0;
    regs.enable = 1'b1;
    regs.stack_base = STACK_BASE;
    regs.pool_base = pool_base;
    regs.pool_chunks = pool_chunks;
  end

  logic         mem_rd_valid;
  mem_rd_req_t  mem_rd;
  logic         mem_rd_resp_valid;
  mem_rd_resp_t mem_rd_resp;
  logic         mem_wr_valid;
  mem_wr_req_t  mem_wr;
  logic         mem_wr_resp_valid;
  mem_wr_resp_t mem_wr_resp;
  logic         alloc_ready;
  logic         low_wm_hit;
  logic         crit_wm_hit;
  logic         ev_alloc;
  logic         ev_free;
  logic         ev_spill_err;
  logic         ev_refill_err;
  logic         ev_lost;
  logic [PTR_W:0] ev_lost_count;

  imc_alloc #(
    .CFG(CFG)
  ) u_alloc (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs             (regs),
    .alloc_start      (alloc_start),
    .alloc_ready      (alloc_ready),
    .alloc_valid      (alloc_valid),
    .alloc_ptr        (alloc_ptr),
    .alloc_pop        (alloc_pop),
    .free_valid       (free_valid),
    .free_ptr         (free_ptr),
    .free_ready       (free_ready),
    .free_count       (free_count),
    .low_wm_hit       (low_wm_hit),
    .crit_wm_hit      (crit_wm_hit),
    .mem_rd_valid     (mem_rd_valid),
    .mem_rd           (mem_rd),
    .mem_rd_ready     (rd_ready),
    .mem_rd_resp_valid(mem_rd_resp_valid),
    .mem_rd_resp      (mem_rd_resp),
    .mem_wr_valid     (mem_wr_valid),
    .mem_wr           (mem_wr),
    .mem_wr_ready     (wr_ready),
    .mem_wr_resp_valid(mem_wr_resp_valid),
    .mem_wr_resp      (mem_wr_resp),
    .ev_alloc         (ev_alloc),
    .ev_free          (ev_free),
    .ev_spill_err     (ev_spill_err),
    .ev_refill_err    (ev_refill_err),
    .ev_lost          (ev_lost),
    .ev_lost_count    (ev_lost_count)
  );

  // stack memory: keeps the pointer field of each word, the only bits read back
  // a read returns the beat as it was when the read was taken, because the memory
  // port holds a later write to that block until the read is answered
  logic [STACK_BEATS-1:0][BURST-1:0][PTR_W-1:0] stack;
  logic [1:0]                  rd_busy;
  logic [1:0][BURST-1:0][PTR_W-1:0] rd_data;
  logic                        wr_busy;
  logic [BLOCK_W-1:0]          rd_offset;
  logic [BLOCK_W-1:0]          wr_offset;
  logic                        rd_take;
  logic                        wr_take;

  assign rd_offset = mem_rd.block - STACK_BASE;
  assign wr_offset = mem_wr.block - STACK_BASE;
  assign rd_take = mem_rd_valid && rd_ready;
  assign wr_take = mem_wr_valid && wr_ready;
  assign stack_in_range = (!rd_take || (rd_offset < BLOCK_W'(STACK_BEATS)))
                          && (!wr_take || (wr_offset < BLOCK_W'(STACK_BEATS)));

  assign mem_rd_resp_valid = rd_answer && rd_busy[rd_answer_slot];
  assign mem_wr_resp_valid = wr_answer && wr_busy;

  always_comb begin
    mem_rd_resp = '0;
    mem_rd_resp.tag = MEM_TAG_W'(rd_answer_slot);
    for (int k = 0; k < BURST; k++) begin
      mem_rd_resp.data[WORD_W*k+:PTR_W] = rd_data[rd_answer_slot][k];
    end
    mem_wr_resp = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy <= '0;
      wr_busy <= 1'b0;
      spilled <= 1'b0;
      refilled <= 1'b0;
    end else begin
      if (mem_rd_resp_valid) begin
        rd_busy[rd_answer_slot] <= 1'b0;
        refilled <= 1'b1;
      end
      if (rd_take) begin
        rd_busy[mem_rd.tag[0]] <= 1'b1;
      end
      if (mem_wr_resp_valid) begin
        wr_busy <= 1'b0;
        spilled <= 1'b1;
      end
      if (wr_take) begin
        wr_busy <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_take) begin
      rd_data[mem_rd.tag[0]] <= stack[BEAT_IDX_W'(rd_offset)];
    end
    if (wr_take) begin
      for (int k = 0; k < BURST; k++) begin
        stack[BEAT_IDX_W'(wr_offset)][k] <= mem_wr.data[WORD_W*k+:PTR_W];
      end
    end
  end

  // only the pointer bits of a spilled beat and the low tag bit are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{mem_wr.data, mem_wr.strb, mem_wr.tag, mem_rd.tag, alloc_ready, low_wm_hit,
                    crit_wm_hit, ev_alloc, ev_free, ev_spill_err, ev_refill_err, ev_lost,
                    ev_lost_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

module imc_csr_errlog
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG,
  parameter type events_t = imc_events_t,
  parameter int unsigned KINDS = 15,
  parameter int unsigned KIND_W = 4,
  parameter int unsigned ADDR_W = MEM_ADDR_W,
  parameter int unsigned COUNT_W = 16
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  events_t                     events,
  input  logic                        poisoned,
  input  logic [PAGE_W-1:0]           poisoned_page,
  input  logic                        clear,
  output logic                        valid,
  output logic [KIND_W-1:0]           kind,
  output logic                        overflow,
  output logic [COUNT_W-1:0]          count,
  output logic [ADDR_W-1:0]           addr
);

  localparam int unsigned SUM_W = $clog2(KINDS + 1);
  localparam int unsigned LINE_OFFSET_W = MEM_ADDR_W - BLOCK_W;

  // kinds
  localparam int unsigned HOST_RD = 1;
  localparam int unsigned HOST_WR = 2;
  localparam int unsigned RMW_RD = 3;
  localparam int unsigned META_FILL = 4;
  localparam int unsigned META_WB = 5;
  localparam int unsigned STACK_SPILL = 6;
  localparam int unsigned STACK_REFILL = 7;
  localparam int unsigned INIT_WR = 8;
  localparam int unsigned META_UNCORR = 9;
  localparam int unsigned FATAL_TAG = 10;
  localparam int unsigned REPACK_RD = 11;
  localparam int unsigned REPACK_WR = 12;
  localparam int unsigned CHUNKS_LOST = 13;
  localparam int unsigned UNREADABLE = 14;
  localparam int unsigned POISONED = 15;

  function automatic logic [ADDR_W-1:0] block_addr(input logic [BLOCK_W-1:0] block);
    return ADDR_W'({block, {LINE_OFFSET_W{1'b0}}});
  endfunction

  function automatic logic [ADDR_W-1:0] page_addr(input logic [PAGE_W-1:0] page);
    return ADDR_W'(page);
  endfunction

  logic [KINDS:1]             error;
  logic [KINDS:1][ADDR_W-1:0] error_addr;

  logic [KINDS:1]    first;
  logic              first_hit;
  logic [KIND_W-1:0] first_kind;
  logic [ADDR_W-1:0] first_addr;
  logic [SUM_W-1:0]  errors;

  logic              hit_q;
  logic [KIND_W-1:0] kind_q;
  logic [ADDR_W-1:0] addr_q;
  logic [SUM_W-1:0]  errors_q;

  logic [COUNT_W:0]  count_sum;
  logic [COUNT_W-1:0] count_next;

  // errors of this cycle by kind
  always_comb begin
    error      = '0;
    error_addr = '0;

    error[HOST_RD]      = events.host_rd_err;
    error_addr[HOST_RD] = block_addr(events.host_rd_err_block);

    error[HOST_WR]      = events.host_wr_err;
    error_addr[HOST_WR] = block_addr(events.host_wr_err_block);

    error[RMW_RD]      = events.rmw_rd_err;
    error_addr[RMW_RD] = block_addr(events.rmw_rd_err_block);

    error[META_FILL]      = events.meta_fill_err;
    error_addr[META_FILL] = page_addr(events.meta_fill_err_page);

    error[META_WB]      = events.meta_wb_err;
    error_addr[META_WB] = page_addr(events.meta_wb_err_page);

    error[STACK_SPILL]      = events.spill_err;
    error_addr[STACK_SPILL] = block_addr(events.spill_err_block);

    error[STACK_REFILL]      = events.refill_err;
    error_addr[STACK_REFILL] = block_addr(events.refill_err_block);

    error[INIT_WR]      = events.init_err;
    error_addr[INIT_WR] = block_addr(events.init_err_block);

    error[META_UNCORR]      = events.poison_page;
    error_addr[META_UNCORR] = page_addr(events.poison_page_num);

    error[FATAL_TAG]      = events.meta_fatal;
    error_addr[FATAL_TAG] = ADDR_W'(events.meta_fatal_way);

    error[REPACK_RD]      = events.repack_rd_err;
    error_addr[REPACK_RD] = page_addr(events.repack_rd_err_page);

    error[REPACK_WR]      = events.repack_wr_err;
    error_addr[REPACK_WR] = page_addr(events.repack_wr_err_page);

    error[CHUNKS_LOST]      = events.cmd_lost && (events.cmd_lost_count != '0);
    error_addr[CHUNKS_LOST] = page_addr(events.cmd_lost_page);

    error[UNREADABLE]      = events.unreadable;
    error_addr[UNREADABLE] = page_addr(events.repack_rd_err_page);

    error[POISONED]      = poisoned;
    error_addr[POISONED] = page_addr(poisoned_page);
  end

  // lowest kind of the cycle and the number of errors
  assign first = error & ~(error - 1'b1);

  always_comb begin
    first_kind = '0;
    first_addr = '0;
    errors     = '0;
    for (int k = 1; k <= KINDS; k++) begin
      first_kind = first_kind | (first[k] ? KIND_W'(k) : '0);
      first_addr = first_addr | (first[k] ? error_addr[k] : '0);
      errors     = errors + SUM_W'(error[k]);
    end
  end

  assign first_hit = |error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q    <= 1'b0;
      kind_q   <= '0;
      errors_q <= '0;
    end else begin
      hit_q    <= first_hit;
      kind_q   <= first_kind;
      errors_q <= errors;
    end
  end

  always_ff @(posedge clk) begin
    addr_q <= first_addr;
  end

  // log; a clear in the cycle of a new error starts the new log with it. The
  // clear picks the count after the add, so the write strobe stays off the carry chain.
  assign count_sum  = (COUNT_W + 1)'(count) + (COUNT_W + 1)'(errors_q);
  assign count_next = count_sum[COUNT_W] ? '1 : count_sum[COUNT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid    <= 1'b0;
      kind     <= '0;
      overflow <= 1'b0;
      count    <= '0;
      addr     <= '0;
    end else begin
      if (clear) begin
        valid    <= 1'b0;
        kind     <= '0;
        overflow <= 1'b0;
        addr     <= '0;
      end
      if (hit_q) begin
        if (!valid || clear) begin
          valid <= 1'b1;
          kind  <= kind_q;
          addr  <= addr_q;
        end
        overflow <= (overflow && !clear) || (valid && !clear) || (errors_q > SUM_W'(1));
      end
      count <= clear ? COUNT_W'(errors_q) : count_next;
    end
  end

  // checks
  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past((count == '1) && !clear) |-> (count == '1));

  a_valid_with_count :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> count != '0);

  if (KINDS >= (1 << KIND_W)) begin : g_kinds_check
    $error("imc_csr_errlog: the kinds do not fit the kind field");
  end

  a_kind_named :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> kind != '0);

  // with every code of the field in use the upper bound is a constant compare
  if (KINDS < (1 << KIND_W) - 1) begin : g_kind_range
    a_kind_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> kind <= KIND_W'(KINDS));
  end

  a_first_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_hit |-> error[first_kind] && ((error & ((KINDS'(1) << (first_kind - 1'b1)) - 1'b1)) == '0));

  a_overflow_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> valid);

endmodule

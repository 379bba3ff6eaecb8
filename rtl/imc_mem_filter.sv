module imc_mem_filter #(
  parameter int unsigned BUCKETS = 256,
  parameter int unsigned LIMIT   = 320,
  parameter int unsigned BLOCK_W = imc_pkg::BLOCK_W
) (
  input  logic               clk,
  // the checks' disable iff reads the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic               add,
  input  logic [BLOCK_W-1:0] add_block,
  input  logic               remove,
  input  logic [BLOCK_W-1:0] remove_block,
  input  logic [BLOCK_W-1:0] probe_block,
  output logic               probe_clear
);

  localparam int unsigned HASH_W  = $clog2(BUCKETS);
  localparam int unsigned COUNT_W = $clog2(LIMIT + 1);

  if ((BUCKETS != (1 << HASH_W)) || (2 * HASH_W > BLOCK_W)) begin : g_size_check
    $error("filter buckets must be a power of two of at most half the block width in bits");
  end

  // Two fields of the block are folded together, so that the eight blocks of
  // one chunk and the same block of neighbouring chunks fall in different buckets.
  // the high bits of the block are left out of the hash
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HASH_W-1:0] bucket_of(input logic [BLOCK_W-1:0] block);
    return block[HASH_W-1:0] ^ block[2*HASH_W-1:HASH_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [COUNT_W-1:0] count [BUCKETS];
  logic [BUCKETS-1:0] busy;
  logic               add_pend;
  logic [HASH_W-1:0]  add_bucket;
  logic               remove_pend;
  logic [HASH_W-1:0]  remove_bucket;

  // The counts are updated a cycle after the add or remove, from registers, so
  // that the late placement decision reaches no count. A probe in that cycle
  // also meets the pending add, and a pending remove keeps its bucket busy for
  // one more cycle, which only sends a read the queued way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_pend    <= 1'b0;
      remove_pend <= 1'b0;
    end else begin
      add_pend    <= add;
      remove_pend <= remove;
    end
  end

  always_ff @(posedge clk) begin
    add_bucket    <= bucket_of(add_block);
    remove_bucket <= bucket_of(remove_block);
  end

  // busy is kept beside each count, so a probe reads one bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      for (int b = 0; b < BUCKETS; b++) begin
        count[b] <= '0;
      end
    end else begin
      for (int b = 0; b < BUCKETS; b++) begin
        logic up;
        logic down;
        up   = add_pend && (add_bucket == HASH_W'(b));
        down = remove_pend && (remove_bucket == HASH_W'(b));
        if (up && !down) begin
          count[b] <= count[b] + 1'b1;
          busy[b]  <= 1'b1;
        end else if (down && !up) begin
          count[b] <= count[b] - 1'b1;
          busy[b]  <= (count[b] != COUNT_W'(1));
        end
      end
    end
  end

  logic [HASH_W-1:0] probe_bucket;

  assign probe_bucket = bucket_of(probe_block);
  assign probe_clear  = !busy[probe_bucket] && !(add_pend && (add_bucket == probe_bucket));

  // checks
  a_busy_count: assert property (@(posedge clk) disable iff (!rst_n)
    add_pend |-> (busy[add_bucket] == (count[add_bucket] != 0)));
  a_no_underflow: assert property (@(posedge clk) disable iff (!rst_n)
    (remove_pend && !(add_pend && (add_bucket == remove_bucket))) |-> (count[remove_bucket] != 0));
  a_no_overflow: assert property (@(posedge clk) disable iff (!rst_n)
    (add_pend && !(remove_pend && (add_bucket == remove_bucket))) |-> (count[add_bucket] != COUNT_W'(LIMIT)));

endmodule

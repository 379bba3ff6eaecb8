module imc_csr_stats
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG,
  parameter type events_t = imc_events_t,
  parameter int unsigned STATS = 31,
  parameter int unsigned INDEX_W = 5
) (
  input  logic               clk,
  input  logic               rst_n,
  input  events_t            events,
  input  logic [INDEX_W-1:0] rd_index,
  output logic [CNT_W-1:0]   rd_value
);

  // counter numbers
  localparam int unsigned HOST_RD_TXNS = 0;
  localparam int unsigned HOST_WR_TXNS = 1;
  localparam int unsigned HOST_RD_LINES = 2;
  localparam int unsigned HOST_WR_LINES = 3;
  localparam int unsigned PARTIAL_WRITES = 4;
  localparam int unsigned FWD_READS = 5;
  localparam int unsigned COMP_BYTES = 6;
  localparam int unsigned COMP_LINES = 7;
  localparam int unsigned CHUNKS_ALLOC = 8;
  localparam int unsigned CHUNKS_FREED = 9;
  localparam int unsigned MAPPED_PAGES = 10;
  localparam int unsigned INFLATIONS = 11;
  localparam int unsigned DEFERRALS = 12;
  localparam int unsigned REPACKS = 13;
  localparam int unsigned REPACK_ABORTS = 14;
  localparam int unsigned META_HITS = 15;
  localparam int unsigned META_MISSES = 16;
  localparam int unsigned META_FILLS = 17;
  localparam int unsigned META_WRITEBACKS = 18;
  localparam int unsigned XB_META_FILL = 19;
  localparam int unsigned XB_META_WB = 20;
  localparam int unsigned XB_RMW_READ = 21;
  localparam int unsigned XB_ALLOC = 22;
  localparam int unsigned XB_REPACK_RD = 23;
  localparam int unsigned XB_REPACK_WR = 24;
  localparam int unsigned XB_INIT = 25;
  localparam int unsigned ECC_CORRECTED = 26;
  localparam int unsigned ECC_UNCORRECTED = 27;
  localparam int unsigned DRAM_ERRORS = 28;
  localparam int unsigned UNREADABLE = 29;
  localparam int unsigned RECLAIMS = 30;

  // a step is a signed byte, so that the mapped-page level can also fall
  localparam int unsigned STEP_W = 8;
  localparam int unsigned TRACKERS = CFG.write_trackers;
  localparam int unsigned TRK_BITS = $clog2(TRACKERS);
  localparam int unsigned BYTE_SHIFT = 3;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = CNT_W - LOW_W;
  localparam logic [STEP_W-1:0] RAW_BYTES = STEP_W'(LINE_BYTES);
  localparam logic [SIZE_W-1:0] RAW_SIZE = SIZE_W'(BUCKETS_PER_BLOCK);

  logic [STATS-1:0][STEP_W-1:0] step;
  logic [STATS-1:0][STEP_W-1:0] step_q;
  logic [STATS-1:0][CNT_W-1:0]  count;
  logic [STEP_W-1:0]            comp_bytes;
  logic [ENC_BITS_W:0]          comp_round;
  logic                         comp_counted;
  logic [TRACKERS-1:0][STEP_W-1:0] line_bytes_q;
  logic [TRACKERS-1:0]          line_counted_q;
  logic [STEP_W-1:0]            placed_bytes;
  logic                         placed_counted;
  logic [TRK_BITS-1:0]          comp_trk;
  logic [TRK_BITS-1:0]          placed_trk;

  // tracker numbers of the configuration
  assign comp_trk   = TRK_BITS'(events.comp_trk);
  assign placed_trk = TRK_BITS'(events.placed_trk);

  // compressed size of each write tracker's line, counted when the line is placed
  assign comp_round   = (ENC_BITS_W + 1)'(events.comp_bits) + (ENC_BITS_W + 1)'(7);
  assign comp_counted = (events.comp_size != '0) && (events.comp_size < RAW_SIZE);

  always_comb begin
    if (events.comp_size == '0) begin
      comp_bytes = '0;
    end else if (events.comp_size >= RAW_SIZE) begin
      comp_bytes = RAW_BYTES;
    end else begin
      comp_bytes = STEP_W'(comp_round >> BYTE_SHIFT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_bytes_q   <= '0;
      line_counted_q <= '0;
    end else if (events.comp_line) begin
      line_bytes_q[comp_trk]   <= comp_bytes;
      line_counted_q[comp_trk] <= comp_counted;
    end
  end

  assign placed_bytes   = line_bytes_q[placed_trk];
  assign placed_counted = line_counted_q[placed_trk];

  // steps of this cycle
  always_comb begin
    step = '0;
    step[HOST_RD_TXNS]    = STEP_W'(events.rd_txn);
    step[HOST_WR_TXNS]    = STEP_W'(events.wr_txn);
    step[HOST_RD_LINES]   = STEP_W'(events.line_read);
    step[HOST_WR_LINES]   = STEP_W'(events.line_write);
    step[PARTIAL_WRITES]  = STEP_W'(events.partial_write);
    step[FWD_READS]       = STEP_W'(events.forward);
    step[COMP_BYTES]      = events.line_placed ? placed_bytes : '0;
    step[COMP_LINES]      = STEP_W'(events.line_placed && placed_counted);
    step[CHUNKS_ALLOC]    = STEP_W'(events.chunk_alloc);
    step[CHUNKS_FREED]    = STEP_W'(events.chunk_free);
    step[MAPPED_PAGES]    = STEP_W'(events.page_mapped) - STEP_W'(events.page_unmapped);
    step[INFLATIONS]      = STEP_W'(events.inflation);
    step[DEFERRALS]       = STEP_W'(events.deferral);
    step[REPACKS]         = STEP_W'(events.repack_done);
    step[REPACK_ABORTS]   = STEP_W'(events.repack_abort);
    step[META_HITS]       = STEP_W'(events.meta_hit);
    step[META_MISSES]     = STEP_W'(events.meta_miss);
    step[META_FILLS]      = STEP_W'(events.meta_fill);
    step[META_WRITEBACKS] = STEP_W'(events.meta_writeback);
    step[XB_META_FILL]    = STEP_W'(events.rd_beat[RDC_META]);
    step[XB_META_WB]      = STEP_W'(events.wr_beat[WRC_META]);
    step[XB_RMW_READ]     = STEP_W'(events.rmw_rd_beat);
    step[XB_ALLOC]        = STEP_W'(events.rd_beat[RDC_ALLOC]) + STEP_W'(events.wr_beat[WRC_ALLOC]);
    step[XB_REPACK_RD]    = STEP_W'(events.rd_beat[RDC_REPACK]);
    step[XB_REPACK_WR]    = STEP_W'(events.wr_beat[WRC_REPACK]);
    step[XB_INIT]         = STEP_W'(events.wr_beat[WRC_INIT]);
    step[ECC_CORRECTED]   = STEP_W'(events.ecc_corrected);
    step[ECC_UNCORRECTED] = STEP_W'(events.ecc_uncorrected);
    step[DRAM_ERRORS]     = STEP_W'(events.mem_rd_err) + STEP_W'(events.mem_wr_err);
    step[UNREADABLE]      = events.unreadable ? STEP_W'(events.unreadable_lines) : '0;
    step[RECLAIMS]        = STEP_W'(events.reclaim_done);
  end

  // steps are registered so that the 48-bit add has the whole cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= step;
    end
  end

  // The lower part's carry is registered and steps the upper part a cycle
  // later, which keeps every carry chain within 16 bits. A counter therefore
  // reads as its value of the cycle before, from the upper part and low_last_q.
  for (genvar n = 0; n < STATS; n++) begin : g_count
    logic [CNT_W-1:0]  count_q;
    logic [LOW_W-1:0]  low_last_q;
    logic [HIGH_W-1:0] high;
    logic [LOW_W:0]    low_sum;
    logic              up_q;
    logic              down_q;

    assign high = count_q[CNT_W-1:LOW_W];

    if (n == MAPPED_PAGES) begin : g_level
      logic down;

      assign down    = step_q[n][STEP_W-1];
      assign low_sum = (LOW_W + 1)'(count_q[LOW_W-1:0])
                       + (LOW_W + 1)'({{(LOW_W - STEP_W){down}}, step_q[n]});

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          up_q   <= 1'b0;
          down_q <= 1'b0;
        end else begin
          up_q   <= !down && low_sum[LOW_W];
          down_q <= down && !low_sum[LOW_W];
        end
      end
    end else begin : g_sum
      assign low_sum = (LOW_W + 1)'(count_q[LOW_W-1:0]) + (LOW_W + 1)'(step_q[n]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          up_q <= 1'b0;
        end else begin
          up_q <= low_sum[LOW_W];
        end
      end

      assign down_q = 1'b0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q    <= '0;
        low_last_q <= '0;
      end else begin
        count_q[LOW_W-1:0] <= low_sum[LOW_W-1:0];
        low_last_q         <= count_q[LOW_W-1:0];
        if (up_q) begin
          count_q[CNT_W-1:LOW_W] <= high + 1'b1;
        end else if (down_q) begin
          count_q[CNT_W-1:LOW_W] <= high - 1'b1;
        end
      end
    end

    assign count[n] = {high, low_last_q};

    // checks
    if (n == MAPPED_PAGES) begin : g_level_check
      a_level_step :
      assert property (@(posedge clk) disable iff (!rst_n)
        (count[n] == $past(count[n])) || (count[n] == $past(count[n]) + 1'b1)
        || (count[n] == $past(count[n]) - 1'b1));
    end else begin : g_sum_check
      a_never_decreases :
      assert property (@(posedge clk) disable iff (!rst_n)
        (CNT_W'(count[n] - $past(count[n])) <= CNT_W'(RAW_BYTES)));
    end
  end

  // read select
  assign rd_value = (rd_index < INDEX_W'(STATS)) ? count[rd_index] : '0;

  // checks
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.comp_line |-> (comp_bytes <= RAW_BYTES));

  a_placed_after_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.line_placed |-> !(events.comp_line && (events.comp_trk == events.placed_trk)));

  a_lines_per_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    events.unreadable |-> (events.unreadable_lines != '0)
    && (events.unreadable_lines <= 4'(BUCKETS_PER_BLOCK)));

endmodule

module imc_meta_prefetch
  import imc_pkg::*;
#(
  parameter imc_cfg_t    CFG    = IMC_CFG,
  parameter int unsigned RECENT = 4
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [PAGE_W:0]       host_pages,

  // host hit at the lookup stage, and its page one stage later
  input  logic                  hit_valid,
  input  logic [LINE_IDX_W-1:0] hit_line,
  input  logic [PAGE_W-1:0]     hit_page,

  // host ops one stage after the compare, and the pages they touched
  input  logic                  touch_valid,
  input  logic [LINE_IDX_W-1:0] touch_line,
  input  logic [PAGE_W-1:0]     touch_page,
  output logic [RECENT-1:0]     recent_valid,
  output logic [RECENT-1:0][PAGE_W-1:0] recent_page,
  output logic [RECENT-1:0]     recent_high,

  // the same table of the bank that holds the page before
  input  logic [RECENT-1:0]     pred_valid,
  input  logic [RECENT-1:0][PAGE_W-1:0] pred_page,
  input  logic [RECENT-1:0]     pred_high,

  // request toward the bank of the page ahead
  output logic                  out_valid,
  output logic [PAGE_W-1:0]     out_page,

  // request from a bank behind, held until a slot is free
  input  logic                  in_valid,
  input  logic [PAGE_W-1:0]     in_page,
  input  logic                  slot_free,
  output logic                  take,
  output logic [PAGE_W-1:0]     take_page
);

  // A hit on line 0 fetches the entry three pages ahead, which a stream at one
  // line a cycle reaches 192 cycles later, more than a fill at the longest
  // memory latency. The hit on line 32 asks for the pages two and three
  // ahead, a cycle apart, which are already there in a running stream and
  // cover the start of one, whose first page has no stream before it.
  localparam logic [LINE_IDX_W-1:0] FAR_LINE   = '0;
  localparam logic [LINE_IDX_W-1:0] NEAR_LINE  = LINE_IDX_W'(LINES_PER_PAGE / 2);
  localparam logic [PAGE_W:0]       FAR_PAGES  = (PAGE_W + 1)'(3);
  localparam logic [PAGE_W:0]       NEAR_PAGES = (PAGE_W + 1)'(2);

  logic              trig2_q;
  logic              far2_q;
  logic              trig3_q;
  logic              far3_q;
  logic              stream3_q;
  logic [PAGE_W:0]   beyond3_q;
  logic              again_q;
  logic [PAGE_W:0]   again_page_q;
  logic              send;
  logic [RECENT-1:0] recent_low;
  logic [PAGE_W:0]   next3_q;
  logic [PAGE_W:0]   host_pages_q;
  logic              pend_q;
  logic [PAGE_W-1:0] pend_page_q;

  // stream check: line 0 follows the upper half of the page before, line 32
  // the lower half of its own page, each among the pages touched last
  logic [PAGE_W-1:0] before_page;
  logic              stream_far;
  logic              stream_near;

  assign before_page = hit_page - 1'b1;

  always_comb begin
    stream_far  = 1'b0;
    stream_near = 1'b0;
    for (int unsigned i = 0; i < RECENT; i++) begin
      if (pred_valid[i] && pred_high[i] && pred_page[i] == before_page) begin
        stream_far = 1'b1;
      end
      if (recent_valid[i] && recent_low[i] && recent_page[i] == hit_page) begin
        stream_near = 1'b1;
      end
    end
  end

  // the page ahead is formed a cycle before its bound check, because the host
  // size comes from afar; a new request drops a second page still to be sent
  assign send = trig3_q && stream3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig2_q      <= 1'b0;
      far2_q       <= 1'b0;
      trig3_q      <= 1'b0;
      far3_q       <= 1'b0;
      stream3_q    <= 1'b0;
      again_q      <= 1'b0;
      host_pages_q <= '0;
      out_valid    <= 1'b0;
    end else begin
      trig2_q      <= hit_valid && (hit_line == FAR_LINE || hit_line == NEAR_LINE);
      far2_q       <= (hit_line == FAR_LINE);
      trig3_q      <= trig2_q;
      far3_q       <= far2_q;
      stream3_q    <= far2_q ? stream_far : stream_near;
      again_q      <= send && !far3_q;
      host_pages_q <= host_pages;
      out_valid    <= send ? (next3_q < host_pages_q) : (again_q && (again_page_q < host_pages_q));
    end
  end

  // recently touched pages, newest first; a touched page moves to the front
  // and the others keep their order behind it
  logic [RECENT-1:0] touch_match;
  logic [RECENT-1:0] shift;
  logic              touch_hit;
  logic              touch_low;
  logic              merged_low;
  logic              merged_high;

  assign touch_low = (touch_line < NEAR_LINE);

  always_comb begin
    touch_hit   = 1'b0;
    merged_low  = touch_low;
    merged_high = !touch_low;
    for (int unsigned i = 0; i < RECENT; i++) begin
      touch_match[i] = recent_valid[i] && (recent_page[i] == touch_page);
      if (touch_match[i]) begin
        merged_low  = recent_low[i] || touch_low;
        merged_high = recent_high[i] || !touch_low;
      end
    end

    // entries ahead of the match move back one place, or all of them on a miss
    for (int unsigned i = 0; i < RECENT; i++) begin
      shift[i]  = !touch_hit;
      touch_hit = touch_hit || touch_match[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid <= '0;
      recent_page  <= '0;
      recent_low   <= '0;
      recent_high  <= '0;
    end else if (touch_valid) begin
      for (int unsigned i = 1; i < RECENT; i++) begin
        if (shift[i]) begin
          recent_valid[i] <= recent_valid[i-1];
          recent_page[i]  <= recent_page[i-1];
          recent_low[i]   <= recent_low[i-1];
          recent_high[i]  <= recent_high[i-1];
        end
      end
      recent_valid[0] <= 1'b1;
      recent_page[0]  <= touch_page;
      recent_low[0]   <= merged_low;
      recent_high[0]  <= merged_high;
    end
  end

  always_ff @(posedge clk) begin
    next3_q      <= {1'b0, hit_page} + (far2_q ? FAR_PAGES : NEAR_PAGES);
    beyond3_q    <= {1'b0, hit_page} + FAR_PAGES;
    again_page_q <= beyond3_q;
    out_page     <= send ? next3_q[PAGE_W-1:0] : again_page_q[PAGE_W-1:0];
  end

  // incoming request; a second one while the first still waits is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q      <= 1'b0;
      pend_page_q <= '0;
    end else begin
      if (take) begin
        pend_q <= 1'b0;
      end else if (in_valid && !pend_q) begin
        pend_q      <= 1'b1;
        pend_page_q <= in_page;
      end
    end
  end

  assign take      = pend_q && slot_free;
  assign take_page = pend_page_q;

  // checks
  property one_entry_per_page;
    @(posedge clk) disable iff (!rst_n) touch_valid |-> $onehot0(touch_match);
  endproperty
  property touched_page_newest;
    @(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(touch_valid) |-> recent_valid[0] && (recent_page[0] == $past(touch_page));
  endproperty
  a_one_entry_per_page:  assert property (one_entry_per_page);
  a_touched_page_newest: assert property (touched_page_newest);

endmodule

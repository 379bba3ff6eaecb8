module imc_meta_prefetch
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [PAGE_W:0]       host_pages,

  // host hit at the lookup stage, and its page one stage later
  input  logic                  hit_valid,
  input  logic [LINE_IDX_W-1:0] hit_line,
  input  logic [PAGE_W-1:0]     hit_page,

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
  // memory latency. The hit on line 32 asks for the page two ahead, which is
  // already there in a running stream and covers the start of one.
  localparam logic [LINE_IDX_W-1:0] FAR_LINE   = '0;
  localparam logic [LINE_IDX_W-1:0] NEAR_LINE  = LINE_IDX_W'(LINES_PER_PAGE / 2);
  localparam logic [PAGE_W:0]       FAR_PAGES  = (PAGE_W + 1)'(3);
  localparam logic [PAGE_W:0]       NEAR_PAGES = (PAGE_W + 1)'(2);

  logic              trig2_q;
  logic              far2_q;
  logic              trig3_q;
  logic [PAGE_W:0]   next3_q;
  logic [PAGE_W:0]   host_pages_q;
  logic              pend_q;
  logic [PAGE_W-1:0] pend_page_q;

  // the page ahead is formed a cycle before its bound check, because the host
  // size comes from afar
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig2_q      <= 1'b0;
      far2_q       <= 1'b0;
      trig3_q      <= 1'b0;
      host_pages_q <= '0;
      out_valid    <= 1'b0;
    end else begin
      trig2_q      <= hit_valid && (hit_line == FAR_LINE || hit_line == NEAR_LINE);
      far2_q       <= (hit_line == FAR_LINE);
      trig3_q      <= trig2_q;
      host_pages_q <= host_pages;
      out_valid    <= trig3_q && (next3_q < host_pages_q);
    end
  end

  always_ff @(posedge clk) begin
    next3_q  <= {1'b0, hit_page} + (far2_q ? FAR_PAGES : NEAR_PAGES);
    out_page <= next3_q[PAGE_W-1:0];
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

endmodule

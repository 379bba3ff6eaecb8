module imc_meta_prefetch_sva
  import imc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [      PAGE_W:0] host_pages,
    input logic                  hit_valid,
    input logic [LINE_IDX_W-1:0] hit_line,
    input logic [    PAGE_W-1:0] hit_page,
    input logic                  out_valid,
    input logic [    PAGE_W-1:0] out_page,
    input logic                  in_valid,
    input logic [    PAGE_W-1:0] in_page,
    input logic                  slot_free,
    input logic                  take,
    input logic [    PAGE_W-1:0] take_page
);

  localparam logic [LINE_IDX_W-1:0] FAR_LINE = '0;
  localparam logic [LINE_IDX_W-1:0] NEAR_LINE = LINE_IDX_W'(LINES_PER_PAGE / 2);

  // hits on line 0 and line 32, aged to the cycle of the request they start
  logic [     3:0]             far_q;
  logic [     3:0]             near_q;
  logic [     2:0][PAGE_W-1:0] page_q;
  logic [PAGE_W:0]             host_pages_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_q        <= '0;
      near_q       <= '0;
      page_q       <= '0;
      host_pages_q <= '0;
    end else begin
      far_q        <= {far_q[2:0], hit_valid && (hit_line == FAR_LINE)};
      near_q       <= {near_q[2:0], hit_valid && (hit_line == NEAR_LINE)};
      page_q       <= {page_q[1:0], hit_page};
      host_pages_q <= host_pages;
    end
  end

  // request from a bank behind: the first is held until the slot is free
  logic              held_q;
  logic [PAGE_W-1:0] held_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      held_page_q <= '0;
    end else if (held_q) begin
      held_q <= !slot_free;
    end else if (in_valid) begin
      held_q      <= 1'b1;
      held_page_q <= in_page;
    end
  end

  a_take_held :
  assert property (@(posedge clk) disable iff (!rst_n) take == (held_q && slot_free));
  a_take_page :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (take_page == held_page_q));

  // requests toward the page ahead
  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> ({1'b0, out_page} < host_pages_q));
  a_out_cause :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> far_q[2] || near_q[2] || near_q[3]);

  // a second page waits a cycle, so a hit on line 32 just before leaves the source open
  a_far_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid && far_q[2] && !near_q[3]) |-> (out_page == page_q[1] + PAGE_W'(3)));
  a_near_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid && near_q[2] && !near_q[3]) |-> (out_page == page_q[1] + PAGE_W'(2)));
  a_near_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid && !far_q[2] && !near_q[2]) |-> (out_page == page_q[2] + PAGE_W'(3)));

endmodule

bind imc_meta_prefetch imc_meta_prefetch_sva u_prefetch_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .host_pages(host_pages),
    .hit_valid (hit_valid),
    .hit_line  (hit_line),
    .hit_page  (hit_page),
    .out_valid (out_valid),
    .out_page  (out_page),
    .in_valid  (in_valid),
    .in_page   (in_page),
    .slot_free (slot_free),
    .take      (take),
    .take_page (take_page)
);

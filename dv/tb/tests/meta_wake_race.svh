// A second request to a page whose fill is pending arrives at every offset across the memory
// latency, so its miss answer and the fill's wake meet in every order. A request that sleeps
// through its wake is caught by the completion bound.
task automatic test_meta_wake_race();
  longint unsigned page;
  host.bound = 3000;
  for (int i = 0; i < 128; i++) begin
    page = 2000 + i;
    rd(8'd0, line_addr(page, 0));
    repeat (30 + i) @(posedge clk);
    if (i % 2 == 0) begin
      rd(8'd1, line_addr(page, 1));
      rd(8'd2, line_addr(page, 2));
    end else begin
      wr(8'd3, line_addr(page, 1), gen_line(DC_SMALL));
      rd(8'd4, line_addr(page, 1));
    end
    wait_idle();
  end
  readback_at_end = 1;
endtask

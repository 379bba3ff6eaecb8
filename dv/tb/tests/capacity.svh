// the pool runs low, the OS agent discards pages the test has released, and writes go on
task automatic test_capacity();
  logic [31:0] value;
  longint unsigned page;
  apb_write("IRQ_ENABLE", rv("IRQ_LOW_WM"));
  os_agent_on = 1;
  for (int round = 0; round < 6; round++) begin
    for (int p = 0; p < 40; p++) begin
      page = 400 + round * 40 + p;
      fill_pages(page, 1, '{0, 0, 0, 0, 100, 0}, 16);
      if (round > 0) begin
        free_pages.push_back(400 + (round - 1) * 40 + p);
      end
    end
    wait_idle(400000);
  end
  os_agent_on = 0;
  wait_quiet(2000);
  check(os_discards > 0, $sformatf("the OS agent discarded %0d pages", os_discards));
  foreach (free_pages[i]) begin
    touched_pages.delete(free_pages[i]);
  end
  readback_at_end = 1;
endtask

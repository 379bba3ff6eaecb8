// the watermark status bits and causes from initialization on: a pool that starts below LOW_WM
// raises LOW_WM as the host port opens and not before, each cause is raised once per crossing,
// stays set until written 1, and drives irq only while enabled

task automatic expect_watermarks(input bit low, input bit critical, input logic [31:0] causes);
  logic [31:0] status;
  logic [31:0] pending;
  logic [31:0] free_count;
  apb_read("FREE_COUNT", free_count);
  apb_read("STATUS", status);
  apb_read("IRQ_STATUS", pending);
  check(free_count == imc_ref_model_pkg::free_chunks(),
        $sformatf("FREE_COUNT %0d, model %0d", free_count, imc_ref_model_pkg::free_chunks()));
  check(((status & rv("STATUS_LOW")) != 0) == low &&
        ((status & rv("STATUS_CRITICAL")) != 0) == critical,
        $sformatf("FREE_COUNT %0d: STATUS 0x%0h, expected LOW %0b CRITICAL %0b", free_count,
                  status, low, critical));
  check((pending & ~rv("IRQ_CMD_DONE")) == causes,
        $sformatf("FREE_COUNT %0d: IRQ_STATUS 0x%0h, expected 0x%0h", free_count, pending,
                  causes));
endtask

// one raw line on a fresh page takes one chunk
task automatic use_one_chunk();
  serial_wr(filler_page, 0, line_of_size(8));
  filler_page++;
endtask

task automatic free_one_chunk();
  filler_page--;
  page_command("CMD_KIND_DISCARD", filler_page, 1);
  touched_pages.delete(filler_page);
  apb_write("IRQ_STATUS", rv("IRQ_CMD_DONE"));
endtask

task automatic test_watermarks();
  logic [31:0] status;
  logic [31:0] pending;
  logic [31:0] value;
  longint unsigned start;
  int unsigned polls;
  logic line_irq;

  // the pool holds fewer chunks than LOW_WM; nothing is low while initialization runs
  assert_reset();
  release_reset();
  repeat (4) @(posedge clk);
  program_regions();
  apb_write("IRQ_ENABLE", rv("IRQ_LOW_WM") | rv("IRQ_CRIT_WM"));
  apb_read("IRQ_ENABLE", value);
  check(value == (rv("IRQ_LOW_WM") | rv("IRQ_CRIT_WM")), $sformatf("IRQ_ENABLE reads 0x%0h",
                                                                   value));
  apb_write("CTRL", rv("CTRL_ENABLE"));
  start = cycle;
  polls = 0;
  do begin
    // the causes are read first, so a port still closed at the STATUS read was closed then too
    repeat (32) @(posedge clk);
    apb_read("IRQ_STATUS", pending);
    line_irq = irq;
    apb_read("STATUS", status);
    if ((status & rv("STATUS_HOST_OPEN")) == 0) begin
      polls++;
      check((status & (rv("STATUS_LOW") | rv("STATUS_CRITICAL"))) == 0 && pending == 0 &&
            !line_irq,
            $sformatf("before the host port opens: STATUS 0x%0h, IRQ_STATUS 0x%0h, irq %0b",
                      status, pending, line_irq));

      // a write of 0 to CTRL while initialization runs has no effect
      apb_write("CTRL", 32'h0);
      apb_read("CTRL", value);
      check(value == rv("CTRL_ENABLE"), $sformatf("CTRL 0x%0h during initialization", value));
    end
  end while ((status & rv("STATUS_HOST_OPEN")) == 0 && cycle - start < 64 * host_pages + 100000);
  check(polls > 10, $sformatf("%0d polls while initialization ran", polls));
  placement_begin();
  expect_watermarks(1, 0, rv("IRQ_LOW_WM"));
  check(irq, "irq high with LOW_WM pending and enabled");

  // irq follows the enabled causes; writing 0 clears nothing, writing 1 clears the cause
  apb_write("IRQ_ENABLE", rv("IRQ_CRIT_WM"));
  repeat (2) @(posedge clk);
  check(!irq, "irq low with LOW_WM masked");
  apb_write("IRQ_ENABLE", rv("IRQ_LOW_WM") | rv("IRQ_CRIT_WM"));
  repeat (2) @(posedge clk);
  check(irq, "irq high once LOW_WM is enabled again");
  apb_write("IRQ_STATUS", 32'h0);
  expect_watermarks(1, 0, rv("IRQ_LOW_WM"));
  apb_write("IRQ_STATUS", rv("IRQ_LOW_WM"));
  repeat (2) @(posedge clk);
  check(!irq, "irq low once LOW_WM is cleared");
  expect_watermarks(1, 0, 0);

  // falling further while low raises nothing; reaching CRIT_WM raises CRIT_WM alone
  while (imc_ref_model_pkg::free_chunks() > crit_wm + 1) begin
    use_one_chunk();
    expect_watermarks(1, 0, 0);
  end
  use_one_chunk();
  expect_watermarks(1, 1, rv("IRQ_CRIT_WM"));
  check(irq, "irq high with CRIT_WM pending");

  // one chunk back ends the critical state but not the pending cause; the next chunk taken raises
  // it again
  free_one_chunk();
  expect_watermarks(1, 0, rv("IRQ_CRIT_WM"));
  apb_write("IRQ_STATUS", rv("IRQ_CRIT_WM"));
  expect_watermarks(1, 0, 0);
  use_one_chunk();
  expect_watermarks(1, 1, rv("IRQ_CRIT_WM"));
  apb_write("IRQ_STATUS", rv("IRQ_CRIT_WM"));

  // a pool above LOW_WM after a reset: reaching LOW_WM is not low, one chunk below it is, and
  // LOW_WM is raised again after the pool has been back at LOW_WM
  apb_write("IRQ_STATUS", rv("IRQ_ALL"));
  expect_placement_stats();
  pool_chunks = low_wm + 8;
  bring_up();
  apb_write("IRQ_ENABLE", rv("IRQ_LOW_WM") | rv("IRQ_CRIT_WM"));
  placement_begin();
  expect_watermarks(0, 0, 0);
  while (imc_ref_model_pkg::free_chunks() > low_wm) begin
    use_one_chunk();
    expect_watermarks(0, 0, 0);
  end
  check(!irq, "irq low at LOW_WM");
  use_one_chunk();
  expect_watermarks(1, 0, rv("IRQ_LOW_WM"));
  check(irq, "irq high below LOW_WM");
  apb_write("IRQ_STATUS", rv("IRQ_LOW_WM"));
  free_one_chunk();
  expect_watermarks(0, 0, 0);
  use_one_chunk();
  expect_watermarks(1, 0, rv("IRQ_LOW_WM"));
  apb_write("IRQ_STATUS", rv("IRQ_ALL"));
  expect_placement_stats();
  readback_at_end = 1;
  walk_at_end = 1;
endtask

// page commands at the edges of the host size and of their fields: ranges that end exactly at
// HOST_PAGES are taken, ranges one page past it, ranges whose sum overflows the count field, kind
// 3 and a count of 0 are rejected without touching a page, and GO while a command runs is refused
// and changes nothing

// CMD_STATUS after a command given now, waited for until DONE, then cleared
task automatic command_status(input logic [31:0] kind, input longint unsigned page,
                              input longint unsigned count, output logic [31:0] status);
  run_command(kind, page, count, status);
  check((status & rv("CMD_STATUS_BUSY")) == 0, $sformatf("BUSY clear with DONE, status %0h",
                                                         status));
endtask

task automatic expect_rejected(input logic [31:0] kind, input longint unsigned page,
                               input longint unsigned count);
  logic [31:0] status;
  logic [31:0] pending;
  longint unsigned freed;
  longint unsigned fills;
  read_stat("STAT_CHUNKS_FREED", freed);
  read_stat("STAT_XB_META_FILL", fills);
  apb_write("IRQ_STATUS", rv("IRQ_ALL"));
  command_status(kind, page, count, status);
  for (longint unsigned p = page; p < page + count && p < page + 4; p++) begin
    imc_ref_model_pkg::command_refused(p);
  end
  check((status & rv("CMD_STATUS_REJECTED")) != 0 &&
        (status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("kind %0d on %0d pages from 0x%0h rejected alone, status %0h", kind, count, page,
                  status));
  apb_read("IRQ_STATUS", pending);
  check(pending == rv("IRQ_CMD_DONE"),
        $sformatf("CMD_DONE alone after a rejected command, IRQ_STATUS %0h", pending));
  expect_stat("STAT_CHUNKS_FREED", freed);
  expect_stat("STAT_XB_META_FILL", fills);
endtask

task automatic test_command_edges();
  logic [31:0] status;
  logic [31:0] value;
  longint unsigned top;
  longint unsigned page;
  longint unsigned repacks;
  longint unsigned field_pages;
  longint unsigned field_count;
  top = host_pages;
  field_pages = 64'h800_0000;
  field_count = 64'h1000_0000;
  placement_begin();

  // the command fields keep only their own bits
  apb_write("CMD_PAGE", 32'hffff_ffff);
  apb_read("CMD_PAGE", value);
  check(value == 32'(field_pages - 1), $sformatf("CMD_PAGE reads 0x%0h", value));
  apb_write("CMD_COUNT", 32'hffff_ffff);
  apb_read("CMD_COUNT", value);
  check(value == 32'(field_count - 1), $sformatf("CMD_COUNT reads 0x%0h", value));
  apb_write("CMD", rv("CMD_KIND_REPACK"));
  apb_read("CMD", value);
  check(value == rv("CMD_KIND_REPACK"), $sformatf("CMD reads 0x%0h, GO reads 0", value));
  apb_read("CMD_STATUS", value);
  check(value == 0, $sformatf("CMD_STATUS 0x%0h before any command", value));

  // data on the first page and the last three pages of the host size, two of them inflated
  for (int l = 0; l < 64; l++) begin
    serial_wr(0, l, line_of_size(1 + tb_rand_range(6)));
  end
  for (page = top - 3; page < top; page++) begin
    for (int l = 0; l < 64; l++) begin
      serial_wr(page, l, line_of_size(1 + tb_rand_range(6)));
    end
  end
  for (int l = 0; l < 3; l++) begin
    serial_wr(top - 2, 7 * l + 1, line_of_size(8));
    serial_wr(top - 1, 7 * l + 60 - 14 * l, line_of_size(8));
  end
  serial_wr(top - 1, 63, line_of_size(8));
  expect_entries("written");

  // rejected: kind 3, a count of 0, one page past the host size, a first page at the host size,
  // and sums that overflow the 28-bit count
  expect_rejected(3, top - 1, 1);
  expect_rejected(rv("CMD_KIND_DISCARD"), top - 1, 0);
  expect_rejected(rv("CMD_KIND_DISCARD"), top - 2, 3);
  expect_rejected(rv("CMD_KIND_ZERO"), top, 1);
  expect_rejected(rv("CMD_KIND_REPACK"), top - 1, 2);
  expect_rejected(rv("CMD_KIND_REPACK"), field_pages - 1, field_count - field_pages + 2);
  expect_rejected(rv("CMD_KIND_REPACK"), field_pages - 1, field_count - 1);
  expect_rejected(rv("CMD_KIND_REPACK"), 1, field_count - 1);
  read_lines_of('{0, top - 3, top - 2, top - 1});
  expect_placement_stats();

  // the last line of the host size, and the line after it
  rd(8'd1, line_addr(top - 1, 63));
  rd(8'd2, line_addr(top, 0));
  wait_idle();

  // a repack of the last two pages ends exactly at the host size
  command_status(rv("CMD_KIND_REPACK"), top - 2, 2, status);
  check((status & (rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_ERROR") |
                   rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("repack of the last two pages, status %0h", status));
  check(imc_ref_model_pkg::command_repack(top - 2) && imc_ref_model_pkg::command_repack(top - 1),
        "model: both last pages are repacked");
  wait_quiet(500);
  expect_placement_stats();
  expect_entries("last pages repacked");
  read_lines_of('{top - 2, top - 1});

  // a discard running over 1024 pages refuses a second GO, whose parameters are not taken
  apb_write("CMD_PAGE", 32'(top - 1024));
  apb_write("CMD_COUNT", 32'd1024);
  apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_DISCARD"));
  apb_read("CMD_STATUS", value);
  check((value & rv("CMD_STATUS_BUSY")) != 0, $sformatf("BUSY while the discard runs, %0h",
                                                        value));
  apb_write("CMD_PAGE", 32'd0);
  apb_write("CMD_COUNT", 32'd1);
  apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_ZERO"), 1'b1);
  do begin
    repeat (8) @(posedge clk);
    apb_read("CMD_STATUS", status);
  end while ((status & rv("CMD_STATUS_DONE")) == 0);
  check((status & (rv("CMD_STATUS_BUSY") | rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_ERROR") |
                   rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("the discard ends alone, status %0h", status));
  for (page = top - 1024; page < top; page++) begin
    imc_ref_model_pkg::command_end(page);
  end

  // DONE is cleared by writing 1 only
  apb_write("CMD_STATUS", 32'h0);
  apb_read("CMD_STATUS", value);
  check((value & rv("CMD_STATUS_DONE")) != 0, "DONE stays after a write of 0");
  apb_write("CMD_STATUS", rv("CMD_STATUS_DONE"));
  apb_read("CMD_STATUS", value);
  check(value == 0, $sformatf("CMD_STATUS 0x%0h after DONE was cleared", value));

  // page 0 kept its data through the refused GO; the last pages read zero and hold no chunk
  read_lines_of('{0, top - 3, top - 2, top - 1});
  expect_placement_stats();

  // a zero-page command on page 0 alone
  command_status(rv("CMD_KIND_ZERO"), 0, 1, status);
  check((status & (rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_ERROR"))) == 0,
        $sformatf("zero of page 0, status %0h", status));
  imc_ref_model_pkg::command_end(0);
  read_lines_of('{0});
  expect_placement_stats();
  read_stat("STAT_REPACKS", repacks);
  check(repacks == imc_ref_model_pkg::repacks, $sformatf("REPACKS %0d", repacks));
  expect_entries("after the commands");
  readback_at_end = 1;
  walk_at_end = 1;
endtask

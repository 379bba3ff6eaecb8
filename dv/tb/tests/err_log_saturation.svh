// ERR_LOG.COUNT driven past 65,535 by host reads whose pool reads all fail, one error a line;
// the first error stays logged, COUNT stops at 65,535, and clearing starts the log afresh

localparam int unsigned COUNT_LIMIT = 65535;

longint unsigned saturation_base;

function automatic longint unsigned saturation_errors();
  return longint'(dram.rd_err_count) - saturation_base;
endfunction

// reads of lines 0 to 15 of the page, in bursts of four where the target leaves room, until the
// memory has answered that many errors since the log was cleared
task automatic errors_up_to(input longint unsigned page, input longint unsigned target);
  longint unsigned issued;
  int unsigned line;
  int unsigned n;
  issued = saturation_errors();
  line = 0;
  n = 0;
  while (issued < target) begin
    throttle(128);
    if (target - issued >= 4) begin
      rd(8'(n % 32), line_addr(page, line), 3);
      issued += 4;
      line = (line + 4) % 16;
    end else begin
      rd(8'(n % 32), line_addr(page, line));
      issued++;
      line = (line + 1) % 16;
    end
    n++;
  end
  wait_idle();
  repeat (16) @(posedge clk);
  check(saturation_errors() == target,
        $sformatf("memory answered %0d errors, %0d reads issued", saturation_errors(), target));
endtask

task automatic expect_count(input string kind, input longint unsigned addr,
                            input longint unsigned errors);
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  longint unsigned expected;
  expected = (errors > COUNT_LIMIT) ? COUNT_LIMIT : errors;
  apb_read("ERR_LOG", value);
  apb_read("ERR_ADDR_LO", low);
  apb_read("ERR_ADDR_HI", high);
  check((value & rv("ERR_LOG_VALID")) != 0 && (value & rv("ERR_LOG_KIND")) == rv(kind) &&
        {high[5:0], low} == 38'(addr),
        $sformatf("after %0d errors the log holds %s at 0x%0h: ERR_LOG 0x%0h, ERR_ADDR 0x%0h_%08h",
                  errors, kind, addr, value, high, low));
  check((value >> rv("ERR_LOG_COUNT_SHIFT")) == expected &&
        ((value & rv("ERR_LOG_OVERFLOW")) != 0) == (errors > 1),
        $sformatf("after %0d errors ERR_LOG 0x%0h, COUNT expected %0d", errors, value, expected));
endtask

task automatic test_err_log_saturation();
  longint unsigned page;
  longint unsigned cold_page;
  longint unsigned first_addr;
  longint unsigned counted;
  longint unsigned value;
  longint unsigned slverr_before;
  longint unsigned errors;
  logic [31:0] status;
  page = 600;
  cold_page = 3000;

  // sixteen raw lines, placed and out of the host port before any read
  write_serial(page, 0, 16, DC_RANDOM);
  wait_quiet(500);
  host.allow_mem_errors = 1;
  clear_errors();
  read_stat("STAT_DRAM_ERRORS", counted);
  saturation_base = dram.rd_err_count;
  slverr_before = host.slverr_beats;
  dram.inject_region(0, REG_POOL, -1, 1000);

  // the first error sets the address, the second sets OVERFLOW
  rd(8'd0, line_addr(page, 5));
  wait_idle();
  repeat (16) @(posedge clk);
  first_addr = dram.last_rd_block * 64;
  check(saturation_errors() == 1, "the first read met one error");
  expect_count("ERR_KIND_HOST_RD", first_addr, 1);
  errors_up_to(page, 2);
  expect_count("ERR_KIND_HOST_RD", first_addr, 2);
  errors_up_to(page, 1000);
  expect_count("ERR_KIND_HOST_RD", first_addr, 1000);

  // up to the limit one error at a time, then past it
  errors_up_to(page, COUNT_LIMIT - 1);
  expect_count("ERR_KIND_HOST_RD", first_addr, COUNT_LIMIT - 1);
  errors_up_to(page, COUNT_LIMIT);
  expect_count("ERR_KIND_HOST_RD", first_addr, COUNT_LIMIT);
  errors_up_to(page, COUNT_LIMIT + 1);
  expect_count("ERR_KIND_HOST_RD", first_addr, COUNT_LIMIT + 1);
  errors_up_to(page, COUNT_LIMIT + 1001);
  expect_count("ERR_KIND_HOST_RD", first_addr, COUNT_LIMIT + 1001);
  check(host.slverr_beats - slverr_before == COUNT_LIMIT + 1001,
        $sformatf("%0d SLVERR beats for %0d failed lines", host.slverr_beats - slverr_before,
                  COUNT_LIMIT + 1001));

  // a metadata fill error of another kind past the limit changes nothing in the log
  dram.inject(0, meta_block + cold_page, meta_block + cold_page + 1, 1, 1000);
  rd(8'd1, line_addr(cold_page, 0));
  wait_idle();
  repeat (16) @(posedge clk);
  errors = saturation_errors();
  check(errors == COUNT_LIMIT + 1002, $sformatf("%0d errors after the failed fill", errors));
  expect_count("ERR_KIND_HOST_RD", first_addr, errors);
  read_stat("STAT_DRAM_ERRORS", value);
  check(value == counted + errors,
        $sformatf("DRAM_ERRORS rose by %0d for %0d errors", value - counted, errors));
  expect_causes(0);

  // writing VALID clears the whole log, and the next error is logged as the first
  apb_write("ERR_LOG", rv("ERR_LOG_VALID"));
  apb_read("ERR_LOG", status);
  check(status == 0, $sformatf("ERR_LOG 0x%0h after it was cleared", status));
  saturation_base = dram.rd_err_count;
  rd(8'd2, line_addr(page, 9));
  wait_idle();
  repeat (16) @(posedge clk);
  expect_count("ERR_KIND_HOST_RD", dram.last_rd_block * 64, 1);
  check(dram.last_rd_block * 64 != first_addr, "the new error is logged at its own address");

  dram.clear_rules();
  host.allow_mem_errors = 0;
  readback_at_end = 1;
endtask

// two flips in the tag of an entry brought back from the writeback buffer: the dirty entry of a
// page is pushed out while the memory takes no write address, so its writeback cannot leave
// (with +HOLD_B=1 the writeback leaves and only its B is held), and the read that brings it
// back installs it with the flips armed for the next tag write; the way is dropped, and either
// FATAL is raised with the way logged, or the page still reads back whole

task automatic test_tag_flip_refill();
  longint unsigned page;
  longint unsigned meta;
  longint unsigned uncorrected;
  longint unsigned fills;
  longint unsigned value;
  logic [31:0] status;
  logic [31:0] log_value;
  logic [31:0] low;
  logic [31:0] high;
  bit hold_b;
  bit fatal;
  page = 1101;
  meta = meta_block + page;
  hold_b = $test$plusargs("HOLD_B=1");

  // the page dirty, then pushed out of its set with its writeback kept back
  for (int l = 0; l < 16; l++) begin
    wr(8'(l), line_addr(page, l), gen_line(DC_MIXED));
  end
  wait_quiet(500);
  dram.log_writes = 1;
  dram.block_writes.delete();
  if (hold_b) begin
    dram.b_hold_lo = meta;
    dram.b_hold_hi = meta + 1;
  end else begin
    dram.aw_ready_rate = 0;
  end
  victim_steps::push_out(page);
  repeat (200) @(posedge clk);
  if (hold_b) begin
    check(dram.block_writes.exists(meta) && dram.wr_out.exists(meta),
          "the entry was written back and its B is held");
  end else begin
    check(!dram.block_writes.exists(meta), "the writeback of the entry has not left");
  end
  apb_read("STATUS", status);
  check((status & rv("STATUS_FATAL")) == 0, $sformatf("STATUS 0x%0h before the flips", status));
  clear_errors();
  read_stat("STAT_ECC_UNCORRECTED", uncorrected);
  read_stat("STAT_META_FILLS", fills);

  // the read that brings the entry back is not checked, because it may meet the dropped way
  imc_ref_model_pkg::mark_uncertain(page * LINES_PER_PAGE);
  ecc_arm(1, 1, 0, 1);
  rd(8'd1, line_addr(page, 0));
  wait_idle();
  ecc_wait_applied();
  repeat (16) @(posedge clk);
  read_stat("STAT_META_FILLS", value);
  $display("tag_flip_refill: %0d fills after the flips were armed", value - fills);
  read_stat("STAT_ECC_UNCORRECTED", value);
  check(value > uncorrected, $sformatf("ECC_UNCORRECTED %0d after a dirty tag double flip, was %0d",
                                       value, uncorrected));
  apb_read("STATUS", status);
  fatal = (status & rv("STATUS_FATAL")) != 0;
  $display("tag_flip_refill: STATUS 0x%0h", status);

  // without FATAL the way was clean, so every line of the page still reads back
  if (!fatal) begin
    dram.aw_ready_rate = 100;
    dram.b_hold_lo = 0;
    dram.b_hold_hi = 0;
    wait_quiet(1000);
    for (int l = 1; l < 16; l++) begin
      rd(8'(l), line_addr(page, l));
    end
    wait_idle();
    expect_cause("IRQ_FATAL", 0);
    readback_at_end = 1;
    return;
  end

  // cause, counter and the log with the way's bank and set
  for (int l = 0; l < 64; l++) begin
    imc_ref_model_pkg::mark_uncertain(page * LINES_PER_PAGE + l);
  end
  expect_cause("IRQ_FATAL");
  apb_read("ERR_LOG", log_value);
  apb_read("ERR_ADDR_LO", low);
  apb_read("ERR_ADDR_HI", high);
  check((log_value & rv("ERR_LOG_VALID")) != 0 &&
        (log_value & rv("ERR_LOG_KIND")) == rv("ERR_KIND_FATAL_TAG"),
        $sformatf("error log holds FATAL_TAG, ERR_LOG 0x%0h", log_value));
  check(low[11:10] == page[1:0] && low[9:3] == page[8:2] && low[31:12] == 0 && high == 0,
        $sformatf("FATAL_TAG at bank %0d set %0d, ERR_ADDR 0x%0h_%08h (bank %0d set %0d way %0d)",
                  page[1:0], page[8:2], high, low, low[11:10], low[9:3], low[2:0]));

  // the status survives clearing the cause and the log, and only reset clears it
  dram.aw_ready_rate = 100;
  dram.b_hold_lo = 0;
  dram.b_hold_hi = 0;
  clear_errors();
  wait_quiet(1000);
  apb_read("STATUS", status);
  check((status & rv("STATUS_FATAL")) != 0,
        $sformatf("STATUS.FATAL stays set after IRQ_STATUS and ERR_LOG are cleared, STATUS 0x%0h",
                  status));
  bring_up();
  apb_read("STATUS", status);
  check((status & rv("STATUS_FATAL")) == 0, $sformatf("STATUS.FATAL clear after reset, 0x%0h",
                                                      status));
  for (int l = 0; l < 16; l++) begin
    wr(8'(l), line_addr(page, l), gen_line(DC_MIXED));
  end
  wait_idle();
  readback_at_end = 1;
endtask

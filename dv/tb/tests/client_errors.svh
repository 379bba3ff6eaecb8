// memory errors met by the host's own clients, one at a time on a quiet block: a data read (an
// error, a poison, one line of a burst), the merge read of a partial write, a data write, and
// the metadata fill under a read and a write; each with its host response, the line after it,
// DRAM_ERRORS, the interrupt causes and the error log with its address

// machine block of a line as the placement model stores it, once expect_entries has seen the
// pointers of its chunks
function automatic longint unsigned model_block(input longint unsigned page,
                                                input int unsigned line);
  imc_entry_t entry;
  imc_ref_model_pkg::slot_t slot;
  longint unsigned id;
  entry = imc_ref_model_pkg::page_state(page).entry;
  slot = imc_ref_model_pkg::line_slot(entry, line);
  id = longint'(entry.chunk[slot.block/8]);
  check(slot.stored && chunk_ptr.exists(id),
        $sformatf("model: page %0d line %0d is stored in a known chunk", page, line));
  return chunk_ptr[id] * 8 + slot.block % 8;
endfunction

// the whole error log: first kind, its address, the error count and the overflow flag
task automatic expect_log_state(input string kind, input longint unsigned addr,
                                input int unsigned count);
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  apb_read("ERR_LOG", value);
  apb_read("ERR_ADDR_LO", low);
  apb_read("ERR_ADDR_HI", high);
  check((value & rv("ERR_LOG_VALID")) != 0 && (value & rv("ERR_LOG_KIND")) == rv(kind) &&
        {high[5:0], low} == 38'(addr),
        $sformatf("error log holds %s at 0x%0h: ERR_LOG 0x%0h, ERR_ADDR 0x%0h_%08h", kind, addr,
                  value, high, low));
  check((value >> rv("ERR_LOG_COUNT_SHIFT")) == count &&
        ((value & rv("ERR_LOG_OVERFLOW")) != 0) == (count > 1),
        $sformatf("error log counts %0d errors: ERR_LOG 0x%0h", count, value));
endtask

task automatic expect_causes(input logic [31:0] expected);
  logic [31:0] value;
  apb_read("IRQ_STATUS", value);
  check(value == expected, $sformatf("IRQ_STATUS 0x%0h, expected 0x%0h", value, expected));
endtask

task automatic test_client_errors();
  longint unsigned raw_page;
  longint unsigned small_page;
  longint unsigned cold_page;
  longint unsigned block;
  longint unsigned first_block;
  longint unsigned line;
  longint unsigned counted;
  longint unsigned rmw_counted;
  longint unsigned checks_before;
  longint unsigned slverr_before;
  longint unsigned b_before;
  int unsigned rd_errors;
  int unsigned wr_errors;
  int unsigned errors;
  int unsigned poisons;
  int unsigned word;
  longint unsigned poison_before;
  logic [31:0] value;
  line_t old_data;
  line_t data;
  strb_t strb;
  raw_page = 380;
  small_page = 381;
  cold_page = 382;
  placement_begin();

  // raw lines, one to a block; two-bucket lines, four to a block; three-bucket lines
  for (int l = 0; l < 16; l++) begin
    serial_wr(raw_page, l, line_of_size(8));
    serial_wr(small_page, l, line_of_size(2));
  end
  for (int l = 0; l < 8; l++) begin
    serial_wr(cold_page, l, line_of_size(3));
  end
  expect_entries("written");
  host.allow_mem_errors = 1;

  // a data read gets SLVERR: that beat alone, RUSER clear, logged with its block's address
  clear_errors();
  read_stat("STAT_DRAM_ERRORS", counted);
  rd_errors = dram.rd_err_count;
  first_block = model_block(raw_page, 5);
  dram.inject(0, first_block, first_block + 1, 1, 1000);
  lone_read(raw_page, 5, errors, poisons);
  check(errors == 1 && poisons == 0,
        $sformatf("read error: %0d SLVERR, %0d RUSER beats", errors, poisons));
  expect_log_state("ERR_KIND_HOST_RD", first_block * 64, 1);
  expect_causes(0);
  lone_read(raw_page, 5, errors, poisons);
  check(errors == 0, "the next read of the line is answered OKAY");

  // a poisoned read sets RUSER; the log keeps the first error and counts the second
  block = model_block(raw_page, 6);
  dram.inject(1, block, block + 1, 1, 1000);
  lone_read(raw_page, 6, errors, poisons);
  check(errors == 1 && poisons == 1,
        $sformatf("poisoned read: %0d SLVERR, %0d RUSER beats", errors, poisons));
  expect_log_state("ERR_KIND_HOST_RD", first_block * 64, 2);

  // one failing line of a four-line burst fails only its own beat
  block = model_block(raw_page, 10);
  dram.inject(0, block, block + 1, 1, 1000);
  checks_before = host.data_checks;
  slverr_before = host.slverr_beats;
  rd(8'd3, line_addr(raw_page, 8), 3);
  wait_idle();
  check(host.slverr_beats == slverr_before + 1 && host.data_checks == checks_before + 3,
        $sformatf("burst with one failing line: %0d SLVERR beats, %0d lines checked",
                  host.slverr_beats - slverr_before, host.data_checks - checks_before));
  expect_log_state("ERR_KIND_HOST_RD", first_block * 64, 3);
  expect_stat("STAT_DRAM_ERRORS", counted + 3);
  check(dram.rd_err_count == rd_errors + 3, "memory gave three read errors");
  expect_causes(0);

  // a partial write whose merge read fails gets B SLVERR and leaves the line as it was
  clear_errors();
  read_stat("STAT_DRAM_ERRORS", counted);
  read_stat("STAT_XB_RMW_READ", rmw_counted);
  line = small_page * 64 + 5;
  old_data = imc_ref_model_pkg::read_line(line);
  word = 0;
  while (old_data[32*word+:32] == 0) begin
    word++;
  end
  strb = '0;
  strb[4*word+:4] = '1;
  data = '0;
  block = model_block(small_page, 5);
  dram.inject(0, block, block + 1, 1, 1000);
  imc_ref_model_pkg::refused[line] = imc_ref_model_pkg::REFUSE_MERGE_READ;
  b_before = host.b_slverr;
  wr(8'd4, line_addr(small_page, 5), data, strb);
  wait_idle();
  check(host.b_slverr == b_before + 1, "B SLVERR for the failed merge read");
  imc_ref_model_pkg::uncertain.delete(line);
  lone_read(small_page, 5, errors, poisons);
  check(errors == 0, "the line reads back after the failed merge read");
  expect_log_state("ERR_KIND_RMW_RD", block * 64, 1);
  expect_stat("STAT_DRAM_ERRORS", counted + 1);
  expect_stat("STAT_XB_RMW_READ", rmw_counted + 1);
  expect_causes(0);

  // the same partial write without an error zeroes that word in place
  serial_wr(small_page, 5, data, strb);
  lone_read(small_page, 5, errors, poisons);
  check(errors == 0, "the partial write lands once its merge read succeeds");

  // a data write that fails raises HOST_WR_ERR after its B; every line of that block is lost
  // until it is written again
  clear_errors();
  read_stat("STAT_DRAM_ERRORS", counted);
  wr_errors = dram.wr_err_count;
  block = model_block(small_page, 1);
  dram.inject(2, block, block + 1, 1, 1000);
  b_before = host.b_slverr;
  serial_wr(small_page, 1, line_of_size(2));
  wait_quiet(500);
  check(host.b_slverr == b_before && dram.wr_err_count == wr_errors + 1,
        "the failed data write was answered OKAY and met its error");
  expect_causes(rv("IRQ_HOST_WR_ERR"));
  expect_log_state("ERR_KIND_HOST_WR", block * 64, 1);
  expect_stat("STAT_DRAM_ERRORS", counted + 1);
  for (int l = 0; l < 16; l++) begin
    if (model_block(small_page, l) == block) begin
      imc_ref_model_pkg::mark_uncertain(small_page * 64 + l);
    end
  end
  for (int l = 0; l < 4; l++) begin
    rd(8'(l), line_addr(small_page, l));
  end
  wait_idle();
  for (int l = 0; l < 16; l++) begin
    if (model_block(small_page, l) == block) begin
      serial_wr(small_page, l, line_of_size(2));
    end
  end
  read_lines_of('{small_page}, 16);

  // a metadata fill that fails answers the read waiting on it SLVERR without RUSER and the
  // write waiting on it B SLVERR, and the written line keeps its data
  clear_errors();
  read_stat("STAT_DRAM_ERRORS", counted);
  dram.inject(0, meta_block + cold_page, meta_block + cold_page + 1, 1, 1000);
  line = cold_page * 64 + 2;
  imc_ref_model_pkg::refused[line] = imc_ref_model_pkg::REFUSE_FILL;
  slverr_before = host.slverr_beats;
  poison_before = host.poison_beats;
  b_before = host.b_slverr;
  rd(8'd5, line_addr(cold_page, 1));
  wr(8'd6, line_addr(cold_page, 2), line_of_size(3));
  wait_idle();
  check(host.slverr_beats == slverr_before + 1 && host.poison_beats == poison_before,
        $sformatf("the read waiting on the failed fill: %0d SLVERR beats, %0d RUSER beats",
                  host.slverr_beats - slverr_before, host.poison_beats - poison_before));
  check(host.b_slverr == b_before + 1, "B SLVERR for the write waiting on the failed fill");
  imc_ref_model_pkg::uncertain.delete(line);
  expect_log_state("ERR_KIND_META_FILL", cold_page, 1);
  expect_stat("STAT_DRAM_ERRORS", counted + 1);
  expect_causes(0);
  read_lines_of('{cold_page}, 8);

  // writing VALID clears the whole log
  apb_write("ERR_LOG", rv("ERR_LOG_VALID"));
  apb_read("ERR_LOG", value);
  check(value == 0, $sformatf("ERR_LOG 0x%0h after it was cleared", value));
  dram.clear_rules();
  expect_placement_stats();
  expect_entries("after the errors");
  readback_at_end = 1;
  walk_at_end = 1;
endtask

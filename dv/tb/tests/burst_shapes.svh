// memory beats of every region, to show that a refused burst made no access
function automatic longint unsigned memory_beats();
  longint unsigned total;
  total = 0;
  for (int r = 0; r <= REG_OTHER; r++) begin
    total += dram.rd_beats[r] + dram.wr_beats[r];
  end
  return total;
endfunction

// one read burst alone, with the response every beat must carry
task automatic shape_read(input longint unsigned page, input int unsigned line,
                          input int unsigned len, input int unsigned size, input logic [1:0] burst,
                          input logic [1:0] resp);
  longint unsigned beats;
  longint unsigned slverr;
  longint unsigned decerr;
  longint unsigned accesses;
  string shape;
  beats = host.r_beats;
  slverr = host.slverr_beats;
  decerr = host.decerr_beats;
  accesses = memory_beats();
  shape = $sformatf("read page 0x%0h line %0d len %0d size %0d burst %0d", page, line, len, size,
                    burst);
  host.push_read(8'd9, line_addr(page, line), len, size, burst);
  wait_idle();
  check(host.r_beats - beats == len + 1,
        $sformatf("%s: %0d R beats", shape, host.r_beats - beats));
  check(host.slverr_beats - slverr == ((resp == RESP_SLVERR) ? len + 1 : 0) &&
        host.decerr_beats - decerr == ((resp == RESP_DECERR) ? len + 1 : 0),
        $sformatf("%s: %0d SLVERR and %0d DECERR beats, expected RRESP %0d on every beat", shape,
                  host.slverr_beats - slverr, host.decerr_beats - decerr, resp));
  if (resp != RESP_OKAY) begin
    check(memory_beats() == accesses,
          $sformatf("%s: %0d memory beats", shape, memory_beats() - accesses));
  end
endtask

// one write burst of fresh data alone, with its B response
task automatic shape_write(input longint unsigned page, input int unsigned line,
                           input int unsigned len, input int unsigned size, input logic [1:0] burst,
                           input logic [1:0] resp,
                           input logic [MAX_BEATS-1:0][STRB_W-1:0] strbs = '1);
  logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
  longint unsigned w_beats;
  longint unsigned slverr;
  longint unsigned decerr;
  longint unsigned done;
  longint unsigned accesses;
  string shape;
  for (int b = 0; b < MAX_BEATS; b++) begin
    beats[b] = gen_line(DC_RANDOM);
  end
  w_beats = host.w_beats;
  slverr = host.b_slverr;
  decerr = host.b_decerr;
  done = host.wr_done;
  accesses = memory_beats();
  shape = $sformatf("write page 0x%0h line %0d len %0d size %0d burst %0d", page, line, len, size,
                    burst);
  host.push_write(8'd10, line_addr(page, line), len, beats, strbs, size, burst);
  wait_idle();
  check(host.w_beats - w_beats == len + 1 && host.wr_done - done == 1,
        $sformatf("%s: %0d W beats taken, %0d B", shape, host.w_beats - w_beats,
                  host.wr_done - done));
  check(host.b_slverr - slverr == ((resp == RESP_SLVERR) ? 1 : 0) &&
        host.b_decerr - decerr == ((resp == RESP_DECERR) ? 1 : 0),
        $sformatf("%s: B SLVERR %0d, DECERR %0d, expected BRESP %0d", shape,
                  host.b_slverr - slverr, host.b_decerr - decerr, resp));
  if (resp != RESP_OKAY) begin
    repeat (200) @(posedge clk);
    check(memory_beats() == accesses,
          $sformatf("%s: %0d memory beats", shape, memory_beats() - accesses));
  end
endtask

task automatic test_burst_shapes();
  logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
  longint unsigned last_page;
  longint unsigned top_page;
  longint unsigned lines_before[2];
  longint unsigned txns_before[2];
  longint unsigned lines_after[2];
  longint unsigned txns_after[2];
  int unsigned refused_txns;
  last_page = host_pages - 1;
  top_page = (64'd1 << (HOST_ADDR_W - 12)) - 1;
  check(host_pages < top_page, "the host size leaves room above it");

  // known data under every line a refused write aims at
  fill_pages(20, 2, '{0, 25, 15, 10, 40, 10}, 8);
  fill_pages(last_page, 1, '{0, 25, 15, 10, 40, 10}, 8);
  wait_quiet(500);

  // single lines, FIXED of one beat, and INCR bursts up to 256 bytes
  shape_write(20, 5, 0, 6, BURST_FIXED, RESP_OKAY);
  shape_read(20, 5, 0, 6, BURST_FIXED, RESP_OKAY);
  shape_read(20, 4, 1, 6, BURST_INCR, RESP_OKAY);
  shape_write(20, 10, 1, 6, BURST_INCR, RESP_OKAY);
  shape_write(20, 20, 2, 6, BURST_INCR, RESP_OKAY);
  shape_read(20, 10, 0, 6, BURST_INCR, RESP_OKAY);
  shape_read(20, 19, 3, 6, BURST_INCR, RESP_OKAY);
  shape_write(last_page, 60, 3, 6, BURST_INCR, RESP_OKAY);
  shape_read(last_page, 60, 3, 6, BURST_INCR, RESP_OKAY);

  // strobes of their own on each line of a burst: all, sparse, none, one word
  strbs[0] = '1;
  strbs[1] = gen_strb(1);
  strbs[2] = '0;
  strbs[3] = gen_strb(3);
  shape_write(20, 60, 3, 6, BURST_INCR, RESP_OKAY, strbs);
  shape_read(20, 60, 3, 6, BURST_INCR, RESP_OKAY);
  strbs[0] = '0;
  strbs[1] = gen_strb(2);
  strbs[2] = '1;
  strbs[3] = '0;
  shape_write(21, 0, 3, 6, BURST_INCR, RESP_OKAY, strbs);
  shape_read(21, 0, 3, 6, BURST_INCR, RESP_OKAY);
  wait_quiet(500);

  // refused shapes, each written over known lines and read back with the same shape
  read_stat("STAT_HOST_RD_LINES", lines_before[0]);
  read_stat("STAT_HOST_WR_LINES", lines_before[1]);
  read_stat("STAT_HOST_RD_TXNS", txns_before[0]);
  read_stat("STAT_HOST_WR_TXNS", txns_before[1]);
  refused_txns = 0;
  for (int size = 0; size < 8; size++) begin
    if (size != 6) begin
      shape_write(20, 8, 0, size, BURST_INCR, RESP_SLVERR);
      shape_read(20, 8, 0, size, BURST_INCR, RESP_SLVERR);
      refused_txns++;
    end
  end
  shape_write(20, 9, 0, 6, 2'd3, RESP_SLVERR);
  shape_read(20, 9, 0, 6, 2'd3, RESP_SLVERR);
  shape_write(20, 12, 1, 6, 2'd3, RESP_SLVERR);
  shape_read(20, 12, 1, 6, 2'd3, RESP_SLVERR);
  shape_write(20, 16, 4, 6, BURST_INCR, RESP_SLVERR);
  shape_read(20, 16, 4, 6, BURST_INCR, RESP_SLVERR);
  shape_write(20, 32, 7, 6, BURST_INCR, RESP_SLVERR);
  shape_read(20, 32, 7, 6, BURST_INCR, RESP_SLVERR);
  shape_write(20, 0, 255, 6, BURST_INCR, RESP_SLVERR);
  shape_read(20, 0, 255, 6, BURST_INCR, RESP_SLVERR);
  shape_write(20, 24, 1, 6, BURST_FIXED, RESP_SLVERR);
  shape_read(20, 24, 1, 6, BURST_FIXED, RESP_SLVERR);
  shape_write(20, 28, 3, 6, BURST_FIXED, RESP_SLVERR);
  shape_read(20, 28, 3, 6, BURST_FIXED, RESP_SLVERR);
  shape_write(20, 34, 1, 6, BURST_WRAP, RESP_SLVERR);
  shape_read(20, 34, 1, 6, BURST_WRAP, RESP_SLVERR);
  shape_write(20, 40, 3, 6, BURST_WRAP, RESP_SLVERR);
  shape_read(20, 40, 3, 6, BURST_WRAP, RESP_SLVERR);
  refused_txns += 9;

  // across 4 KiB, inside the host and from its last page into the first page above it
  shape_write(20, 63, 1, 6, BURST_INCR, RESP_SLVERR);
  shape_read(20, 63, 1, 6, BURST_INCR, RESP_SLVERR);
  shape_write(20, 61, 3, 6, BURST_INCR, RESP_SLVERR);
  shape_read(20, 61, 3, 6, BURST_INCR, RESP_SLVERR);
  shape_write(last_page, 62, 3, 6, BURST_INCR, RESP_SLVERR);
  shape_read(last_page, 62, 3, 6, BURST_INCR, RESP_SLVERR);
  refused_txns += 3;

  // at and above the host size, up to the last line of the address space
  shape_write(host_pages, 0, 0, 6, BURST_INCR, RESP_DECERR);
  shape_read(host_pages, 0, 0, 6, BURST_INCR, RESP_DECERR);
  shape_write(host_pages + 7, 12, 3, 6, BURST_INCR, RESP_DECERR);
  shape_read(host_pages + 7, 12, 3, 6, BURST_INCR, RESP_DECERR);
  shape_write(host_pages, 63, 0, 6, BURST_FIXED, RESP_DECERR);
  shape_read(host_pages, 63, 0, 6, BURST_FIXED, RESP_DECERR);
  shape_write(top_page, 63, 0, 6, BURST_INCR, RESP_DECERR);
  shape_read(top_page, 60, 3, 6, BURST_INCR, RESP_DECERR);
  refused_txns += 4;

  // transactions counted, no line counted
  read_stat("STAT_HOST_RD_LINES", lines_after[0]);
  read_stat("STAT_HOST_WR_LINES", lines_after[1]);
  read_stat("STAT_HOST_RD_TXNS", txns_after[0]);
  read_stat("STAT_HOST_WR_TXNS", txns_after[1]);
  check(lines_after[0] == lines_before[0] && lines_after[1] == lines_before[1],
        $sformatf("refused bursts counted %0d read and %0d write lines",
                  lines_after[0] - lines_before[0], lines_after[1] - lines_before[1]));
  check(txns_after[0] - txns_before[0] == refused_txns &&
        txns_after[1] - txns_before[1] == refused_txns,
        $sformatf("%0d read and %0d write transactions counted of %0d each",
                  txns_after[0] - txns_before[0], txns_after[1] - txns_before[1], refused_txns));
  expect_stat("STAT_HOST_RD_TXNS", imc_ref_model_pkg::rd_txns);
  expect_stat("STAT_HOST_WR_TXNS", imc_ref_model_pkg::wr_txns);
  expect_stat("STAT_HOST_RD_LINES", imc_ref_model_pkg::lines_read);
  expect_stat("STAT_HOST_WR_LINES", imc_ref_model_pkg::lines_written);
  expect_stat("STAT_PARTIAL_WRITES", imc_ref_model_pkg::partial_lines);
  readback_at_end = 1;
endtask

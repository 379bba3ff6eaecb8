// A write of ECC_INJECT in the cycle in which the block applies the armed flips arms them again.
// The second set must go to the next fill, and ARM must then clear.

// injection done and register writes, seen at the clock edge
bit rearm_watch;
bit rearm_done_seen;
bit rearm_write_hit;
logic [11:0] rearm_addr;

`ifndef IMC_GATE_NETLIST
// No port shows the cycle of an injection, so the done input of the register block is probed.
// A netlist has no such net, and there the test fails at its first check.
always @(posedge clk) begin
  if (rearm_watch && dut.ecc_inject_done) begin
    rearm_done_seen = 1;
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == rearm_addr) begin
      rearm_write_hit = 1;
    end
  end
end
`endif

task automatic test_ecc_inject_rearm();
  logic [31:0] setting;
  logic [31:0] value;
  longint unsigned count_start;
  longint unsigned count_end;
  longint unsigned first_page;
  longint unsigned next_page;
  int unsigned writes;
  bit hit;

  // fixed memory latency, so the phase of the writes against the fill repeats from trial to trial
  dram.lat_min = 80;
  dram.lat_max = 80;
  rearm_addr = ra("ECC_INJECT");
  setting = rv("ECC_INJECT_ARM") | rv("ECC_INJECT_TAG");
  hit = 0;

  // writes three cycles apart, started at each phase in turn until one meets the done
  for (int trial = 0; trial < 6 && !hit; trial++) begin
    first_page = 1024 + 64 * trial;
    next_page = 2049 + 64 * trial;

    // the fill of the first page takes the flip while ECC_INJECT is written back to back
    read_stat("STAT_ECC_CORRECTED", count_start);
    apb_write("ECC_INJECT", setting);
    rearm_done_seen = 0;
    rearm_write_hit = 0;
    rearm_watch = 1;
    rd(8'd1, line_addr(first_page, 0));
    repeat (trial % 3) @(posedge clk);
    writes = 0;
    do begin
      apb_write("ECC_INJECT", setting);
      @(negedge clk);
      writes++;
    end while (!rearm_done_seen && writes < 400);
    rearm_watch = 0;
    hit = rearm_write_hit;
    check(rearm_done_seen, $sformatf("trial %0d: injection applied within %0d writes", trial,
                                     writes));
    wait_idle();
    read_stat("STAT_ECC_CORRECTED", count_end);
    check(count_end > count_start, $sformatf("trial %0d: ECC_CORRECTED %0d after the first fill, was %0d",
                                    trial, count_end, count_start));

    // the last write came in or after the cycle of the injection, so ARM is set again
    apb_read("ECC_INJECT", value);
    check(value == setting, $sformatf("trial %0d (write %s the done): ECC_INJECT 0x%0h after the writes",
                                      trial, hit ? "in the cycle of" : "apart from", value));

    // the next fill takes the second flip
    read_stat("STAT_ECC_CORRECTED", count_start);
    rd(8'd2, line_addr(next_page, 0));
    wait_idle();
    ecc_wait_applied();
    for (int l = 0; l < 16; l++) begin
      rd(8'(l), line_addr(next_page, l));
    end
    wait_idle();
    read_stat("STAT_ECC_CORRECTED", count_end);
    check(count_end > count_start, $sformatf("trial %0d: ECC_CORRECTED %0d after the second fill, was %0d",
                                    trial, count_end, count_start));
  end
  check(hit, "a write of ECC_INJECT fell in the cycle of an injection");
endtask

// The read flood of read_flood_slow_mem, with the memory taking nothing for 2,500 to 4,000
// cycles at a time: from the start of the flood, then three more times, each after 500 to 2,000
// cycles of the slow memory. More reads are queued than the block has read trackers, so AR
// backs up behind the held trackers in every stall.
localparam int unsigned FLOOD_STALLS = 4;
localparam int unsigned FLOOD_STALL_SETTLE = 2000;

task automatic test_read_flood_stall();
  longint unsigned checks_before;
  longint unsigned slverr_before;
  longint unsigned decerr_before;
  longint unsigned start;
  int unsigned stall;
  int unsigned release_cycles;
  int unsigned held;
  slow_mem_check_config();
  slow_mem_fill(SLOW_MEM_FIRST_PAGE, SLOW_MEM_PAGES);

  slow_mem_on();
  slow_mem_stall();
  host.clear_stats();
  checks_before = host.data_checks;
  slverr_before = host.slverr_beats;
  decerr_before = host.decerr_beats;
  start = cycle;
  $display("read_flood_stall: flood from cycle %0d", start);
  slow_mem_reads(SLOW_MEM_FIRST_PAGE, SLOW_MEM_PAGES, txns);

  for (int n = 0; n < FLOOD_STALLS; n++) begin
    stall = 2500 + tb_rand_range(1500);
    release_cycles = 500 + tb_rand_range(1500);
    if (n != 0) begin
      slow_mem_stall();
    end
    repeat (FLOOD_STALL_SETTLE) @(posedge clk);

    // the block holds its trackers and takes no more reads
    held = slow_mem_held();
    $display("read_flood_stall: stall %0d at cycle %0d, %0d reads owed, %0d lines held, %0d reads answered",
             n, cycle - start, host.reads_out, held, host.rd_done);
    check(host.reads_out > IMC_CFG.read_trackers,
          $sformatf("stall %0d: %0d reads outstanding, more than the %0d read trackers", n,
                    host.reads_out, IMC_CFG.read_trackers));
    check(s_axi_arvalid && !s_axi_arready && held <= IMC_CFG.read_trackers,
          $sformatf("stall %0d: AR backed up with %0d lines held, at most %0d", n, held,
                    IMC_CFG.read_trackers));

    repeat (stall - FLOOD_STALL_SETTLE) @(posedge clk);
    slow_mem_on();
    repeat (release_cycles) @(posedge clk);
  end
  wait_idle(SLOW_MEM_LIMIT);

  slow_mem_reads_done("read_flood_stall", txns, checks_before, slverr_before, decerr_before);
  $display("read_flood_stall: %0d reads in %0d cycles, slowest %0d cycles", txns, cycle - start,
           host.latency_max);

  slow_mem_off();
  readback_at_end = 1;
endtask

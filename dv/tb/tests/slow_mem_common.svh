// shared by the host floods against a slow memory

localparam longint unsigned SLOW_MEM_FIRST_PAGE = 16;
localparam int unsigned SLOW_MEM_PAGES = 8;
localparam longint unsigned SLOW_MEM_LIMIT = 100000;

longint unsigned slow_mem_ar_gaps;
bit slow_mem_watch_on;

// every line of the pages holds 1 to 7 buckets
task automatic slow_mem_fill(input longint unsigned first, input int unsigned pages);
  for (longint unsigned p = first; p < first + pages; p++) begin
    for (int unsigned l = 0; l < LINES_PER_PAGE; l++) begin
      throttle(64);
      wr(8'(l), line_addr(p, l), line_of_size(1 + tb_rand_range(6)));
    end
  end
  wait_quiet(1000);
endtask

// AR, AW and W taken in 30% of cycles, reads and writes answered after 1 to 20 cycles
task automatic slow_mem_on();
  dram.ar_ready_rate = 30;
  dram.aw_ready_rate = 30;
  dram.w_ready_rate = 30;
  dram.lat_min = 1;
  dram.lat_max = 20;
  dram.wlat_min = 1;
  dram.wlat_max = 20;
endtask

// R and B of requests already taken still return
task automatic slow_mem_stall();
  dram.ar_ready_rate = 0;
  dram.aw_ready_rate = 0;
  dram.w_ready_rate = 0;
endtask

task automatic slow_mem_off();
  dram.ar_ready_rate = 100;
  dram.aw_ready_rate = 100;
  dram.w_ready_rate = 100;
  dram.lat_min = 60;
  dram.lat_max = 120;
  dram.wlat_min = 20;
  dram.wlat_max = 60;
endtask

task automatic slow_mem_check_config();
  check(DUT_CFG == imc_pkg::IMC_CFG, "the block is built with the reference configuration");
endtask

// single-line reads of the pages on every ID, queued at once so that AR is presented in every
// cycle until the last is taken
task automatic slow_mem_reads(input longint unsigned first, input int unsigned pages,
                              input int unsigned count);
  longint unsigned page;
  int unsigned line;
  for (int unsigned n = 0; n < count; n++) begin
    page = first + tb_rand_range(pages - 1);
    line = tb_rand_range(LINES_PER_PAGE - 1);
    rd(8'(tb_rand_range(IDS - 1)), line_addr(page, line));
  end
endtask

// cycles in which the host port was ready for AR while a read waited in the host model but
// none was presented
task automatic slow_mem_watch_start();
  slow_mem_ar_gaps = 0;
  slow_mem_watch_on = 1;
  fork
    while (slow_mem_watch_on) begin
      @(posedge clk);
      if (s_axi_arready && !s_axi_arvalid && host.rd_q.size() != 0) begin
        slow_mem_ar_gaps++;
      end
    end
  join_none
endtask

// lines of accepted reads not yet answered
function automatic int unsigned slow_mem_held();
  int unsigned lines;
  lines = 0;
  for (int id = 0; id < IDS; id++) begin
    for (int k = 0; k < host.rd_exp[id].size(); k++) begin
      lines += host.rd_exp[id][k].beats - host.rd_exp[id][k].next;
    end
  end
  return lines;
endfunction

// every read of the flood answered OKAY with the model's data
task automatic slow_mem_reads_done(input string name, input int unsigned count,
                                   input longint unsigned checks_before,
                                   input longint unsigned slverr_before,
                                   input longint unsigned decerr_before);
  check(host.rd_done == count, $sformatf("%s: %0d of %0d reads answered", name, host.rd_done,
                                         count));
  check(host.data_checks - checks_before == count,
        $sformatf("%s: %0d of %0d reads compared with the model", name,
                  host.data_checks - checks_before, count));
  check(host.slverr_beats == slverr_before && host.decerr_beats == decerr_before,
        $sformatf("%s: %0d SLVERR and %0d DECERR read beats", name,
                  host.slverr_beats - slverr_before, host.decerr_beats - decerr_before));
endtask

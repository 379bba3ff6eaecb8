// the pool falls below LOW_WM with reclaim candidates of every kind; reclaim tightens them,
// oldest first, until FREE_COUNT reaches LOW_WM + 16, and the chunks come back
task automatic test_reclaim();
  longint unsigned group[$];
  longint unsigned freed;
  logic [31:0] status;
  logic [31:0] free_count;
  placement_begin();
  clear_errors();

  // eight pages of inflated lines and dead slots, each giving back three of its four chunks
  group = '{500, 501, 502, 503, 504, 505, 506, 507};
  make_inflated(group, 24);
  expect_placement_stats();
  check(imc_ref_model_pkg::candidates.size() == 8, "eight candidates in the model's table");

  // one chunk below LOW_WM: six reclaims reach LOW_WM + 17 and two candidates are left, so a
  // reclaim that stopped once the pool was no longer low, or that ran out the table, fails here
  freed = imc_ref_model_pkg::chunks_freed;
  fill_pool_to(low_wm - 1);
  check(imc_ref_model_pkg::reclaims == 6 && imc_ref_model_pkg::free_chunks() == low_wm + 17,
        $sformatf("model: %0d reclaims to %0d free chunks", imc_ref_model_pkg::reclaims,
                  imc_ref_model_pkg::free_chunks()));
  expect_placement_stats();
  expect_cause("IRQ_LOW_WM");
  apb_read("STATUS", status);
  check((status & rv("STATUS_LOW")) == 0, $sformatf("pool no longer low, STATUS %0h", status));
  read_lines_of(group, 24);

  // reclaim is off above LOW_WM + 16, so a uniform page with two empty chunks waits in the
  // table with the two pages left until the pool is low again
  make_uniform(510);
  check(imc_ref_model_pkg::reclaims == 6, "no reclaim while the pool is above the margin");
  expect_placement_stats();
  fill_pool_to(low_wm - 1);
  check(imc_ref_model_pkg::reclaims == 9 && imc_ref_model_pkg::candidates.size() == 0,
        $sformatf("model: %0d reclaims, %0d candidates left", imc_ref_model_pkg::reclaims,
                  imc_ref_model_pkg::candidates.size()));
  expect_placement_stats();
  apb_read("FREE_COUNT", free_count);
  check(free_count >= low_wm, $sformatf("FREE_COUNT %0d at or above LOW_WM", free_count));
  group.push_back(510);
  read_lines_of(group);

  // every candidate tight, the chunks the entries name, and ownership
  expect_entries("after reclaim");
  meta_walk(1);
  expect_placement_stats();
  $display("reclaim: %0d reclaims, %0d chunks freed, FREE_COUNT %0d",
           imc_ref_model_pkg::reclaims, imc_ref_model_pkg::chunks_freed - freed, free_count);
  readback_at_end = 1;
endtask

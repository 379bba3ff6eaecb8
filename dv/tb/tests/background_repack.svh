// inflated lines reach REPACK.INFL_THRESHOLD (3 here) and the page is repacked in the background
task automatic test_background_repack();
  longint unsigned value;
  placement_begin();
  for (longint unsigned page = 310; page < 314; page++) begin
    for (int l = 0; l < 64; l++) begin
      serial_wr(page, l, line_of_size((page == 313 && l % 3 == 0) ? 0 : 1 + tb_rand_range(5)));
    end
  end
  expect_entries("written");

  // two inflations stay below the threshold
  serial_wr(310, 3, line_of_size(8));
  serial_wr(310, 9, line_of_size(8));
  serial_wr(311, 0, line_of_size(8));
  repeat (3000) @(posedge clk);
  read_stat("STAT_REPACKS", value);
  check(value == 0, $sformatf("no repack below the threshold, REPACKS %0d", value));
  expect_entries("below the threshold");

  // the third inflation queues the page; growth of an early line of a page with zero lines
  serial_wr(310, 20, line_of_size(8));
  for (int l = 1; l < 12; l += 3) begin
    serial_wr(313, l, line_of_size(8));
  end
  $display("model: %0d repacks, %0d inflations", imc_ref_model_pkg::repacks,
           imc_ref_model_pkg::inflations);
  expect_placement_stats();
  expect_entries("repacked");

  // lines that shrink keep their slots, then grow back into them
  serial_wr(310, 3, line_of_size(1));
  serial_wr(310, 3, line_of_size(6));
  serial_wr(313, 1, line_of_size(0));
  serial_wr(313, 1, line_of_size(3));
  for (longint unsigned page = 310; page < 314; page++) begin
    for (int l = 0; l < 64; l++) begin
      rd(8'(l % 32), line_addr(page, l));
    end
  end
  wait_idle();
  expect_placement_stats();
  expect_entries("after reuse of the slots");
  readback_at_end = 1;
  walk_at_end = 1;
endtask

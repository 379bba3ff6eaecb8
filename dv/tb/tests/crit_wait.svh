// writes that need a chunk wait at the critical watermark and resume once the pool recovers: the
// B of a waiting burst holds back later B responses of its AWID, other IDs and other placements go
// on, a read of the waiting line returns the waiting data, and an inflation into chunk 7 waits too
task automatic test_crit_wait();
  logic [31:0] status;
  longint unsigned append_page;
  longint unsigned inflate_page;
  longint unsigned other_page;
  longint unsigned first_filler;
  longint unsigned done_before;
  longint unsigned beats;
  append_page = 930;
  inflate_page = 931;
  other_page = 932;
  placement_begin();

  // a page whose next line appends into a new chunk, one with no inflation block in use, and one
  // with room for writes in place
  for (int l = 0; l < 8; l++) begin
    serial_wr(append_page, l, line_of_size(7));
  end
  for (int l = 0; l < 8; l++) begin
    serial_wr(inflate_page, l, line_of_size(2));
    serial_wr(other_page, l, line_of_size(4));
  end
  first_filler = filler_page;
  fill_pool_to(crit_wm);
  settle_repacks();
  apb_read("STATUS", status);
  check((status & rv("STATUS_CRITICAL")) != 0, $sformatf("pool critical, STATUS %0h", status));

  // the append into chunk 1 and the inflation into chunk 7 wait; writes in place go on, except
  // behind a waiting B of the same AWID
  done_before = host.wr_done;
  beats = host.w_beats;
  wr(8'd5, line_addr(append_page, 8), line_of_size(7));
  wr(8'd6, line_addr(inflate_page, 3), line_of_size(8));
  wait (host.w_beats == beats + 2);
  wr(8'd5, line_addr(other_page, 1), line_of_size(3));
  wr(8'd7, line_addr(other_page, 2), line_of_size(3));
  rd(8'd8, line_addr(append_page, 8));
  rd(8'd9, line_addr(other_page, 2));
  repeat (3000) @(posedge clk);
  check(host.wr_done == done_before + 1,
        $sformatf("%0d of four writes answered while the pool is critical, one expected",
                  host.wr_done - done_before));
  check(imc_ref_model_pkg::waiting.size() == 2, "model: the append and the inflation wait");
  apb_read("FREE_COUNT", status);
  check(status == imc_ref_model_pkg::free_chunks(),
        $sformatf("FREE_COUNT %0d while writes wait, model %0d", status,
                  imc_ref_model_pkg::free_chunks()));

  // a discard of two fillers ends the critical state, and the waiting writes take their chunks
  page_command("CMD_KIND_DISCARD", filler_page - 2, 2);
  touched_pages.delete(filler_page - 1);
  touched_pages.delete(filler_page - 2);
  wait_idle();
  count_ops(append_page, 1);
  count_ops(inflate_page, 1);
  count_ops(other_page, 2);
  settle_repacks();
  check(host.b_slverr == 0, "every write answered OKAY");
  expect_placement_stats();
  expect_entries("after the waits");
  read_lines_of('{append_page, inflate_page, other_page}, 9);

  // the fillers go, and the pool is neither critical nor low
  run_command(rv("CMD_KIND_DISCARD"), first_filler, filler_page - 2 - first_filler, status,
              200000);
  for (longint unsigned p = first_filler; p < filler_page - 2; p++) begin
    imc_ref_model_pkg::command_end(p);
    touched_pages.delete(p);
  end
  settle_repacks();
  expect_placement_stats();
  readback_at_end = 1;
  walk_at_end = 1;
endtask

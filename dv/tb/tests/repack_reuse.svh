// a growth repack keeps the chunks whose lines keep their slots, and writes none of them
task automatic test_repack_reuse();
  imc_ref_model_pkg::page_state_t old_state;
  imc_ref_model_pkg::page_state_t new_state;
  longint unsigned page;
  longint unsigned kept_ids[$];
  longint unsigned written;
  longint unsigned pool_writes;
  longint unsigned alloc_before;
  longint unsigned freed_before;
  int unsigned grown[4];
  placement_begin();
  page = 300;

  // four-bucket lines fill whole blocks, so packed and uniform slots coincide
  for (int l = 0; l < 64; l++) begin
    serial_wr(page, l, line_of_size(4));
  end
  expect_entries("written");
  expect_placement_stats();

  // four raw lines in the last chunk reach the inflation threshold, set to 4 for this test
  grown = '{56, 58, 60, 62};
  for (int k = 0; k < 3; k++) begin
    serial_wr(page, grown[k], line_of_size(8));
  end
  expect_entries("three inflated");
  old_state = imc_ref_model_pkg::page_state(page);
  alloc_before = imc_ref_model_pkg::chunks_alloc;
  freed_before = imc_ref_model_pkg::chunks_freed;
  dram.block_writes.delete();
  dram.log_writes = 1;
  pool_writes = dram.wr_beats[REG_POOL];
  serial_wr(page, grown[3], line_of_size(8));
  dram.log_writes = 0;
  new_state = imc_ref_model_pkg::page_state(page);
  check(imc_ref_model_pkg::repacks == 1 && imc_ref_model_pkg::last_kept == 3,
        $sformatf("model repacks %0d and keeps %0d chunks", imc_ref_model_pkg::repacks,
                  imc_ref_model_pkg::last_kept));

  // nothing written into a kept chunk, and one beat for each data block of a new chunk
  for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
    if (new_state.entry.chunk[c] != 0 && new_state.entry.chunk[c] == old_state.entry.chunk[c]) begin
      kept_ids.push_back(longint'(new_state.entry.chunk[c]));
    end
  end
  written = 0;
  foreach (dram.block_writes[block]) begin
    foreach (kept_ids[k]) begin
      if (block_in_chunk(block, kept_ids[k])) begin
        written++;
      end
    end
  end
  check(written == 0, $sformatf("%0d writes into the %0d kept chunks", written, kept_ids.size()));
  check(dram.wr_beats[REG_POOL] - pool_writes == 1 + imc_ref_model_pkg::last_writes,
        $sformatf("%0d pool writes for one host line and %0d data blocks in new chunks",
                  dram.wr_beats[REG_POOL] - pool_writes, imc_ref_model_pkg::last_writes));
  expect_placement_stats();
  $display("repack kept %0d chunks, allocated %0d, freed %0d", imc_ref_model_pkg::last_kept,
           imc_ref_model_pkg::chunks_alloc - alloc_before,
           imc_ref_model_pkg::chunks_freed - freed_before);
  expect_entries("repacked");
  for (int l = 0; l < 64; l++) begin
    rd(8'(l % 32), line_addr(page, l));
  end
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask

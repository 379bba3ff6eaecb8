// integer-heavy image: half small integers, a fifth zero lines, pointers, and a little noise
task automatic test_perf_ecr();
  longint unsigned alloc;
  longint unsigned freed;
  longint unsigned lines;
  longint unsigned comp_bytes;
  real ecr;
  real cr;
  perf_setup();
  fill_pages(0, 1024, '{20, 50, 15, 0, 5, 10}, 64);
  wait_quiet(2000);
  read_stat("STAT_CHUNKS_ALLOC", alloc);
  read_stat("STAT_CHUNKS_FREED", freed);
  read_stat("STAT_HOST_WR_LINES", lines);
  read_stat("STAT_COMP_BYTES", comp_bytes);
  check(lines == imc_ref_model_pkg::lines_written, "HOST_WR_LINES equals the model");
  check(comp_bytes == imc_ref_model_pkg::comp_bytes, "COMP_BYTES equals the model");
  cr = real'(comp_bytes) / real'(64 * lines);
  ecr = real'(512 * (alloc - freed)) / real'(64 * lines);
  $display("image: CR %0.3f ECR %0.3f IFR %0.3f MER %0.3f", cr, ecr, ecr - cr, 1.0 / ecr - 1.0);
  report_perf("ecr_integer_image", ecr, 0.55, 1);
  readback_at_end = 1;
endtask

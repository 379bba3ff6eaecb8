// an initialization write in mid-table fails: every entry is still written, the port stays shut
task automatic test_init_error();
  logic [31:0] value;
  longint unsigned failed_entry;
  int unsigned opened;
  assert_reset();
  release_reset();
  repeat (4) @(posedge clk);
  program_regions();
  failed_entry = 1000 + tb_rand_range(1000);
  dram.inject(2, meta_block + failed_entry, meta_block + failed_entry + 1, 1, 1000);
  apb_write("CTRL", rv("CTRL_ENABLE"));
  wait_init(1);
  check(dram.wr_beats[REG_META] == host_pages,
        $sformatf("%0d initialization writes issued for %0d pages", dram.wr_beats[REG_META],
                  host_pages));
  expect_cause("IRQ_INIT_FAILED");
  expect_log("ERR_KIND_INIT_WR", 1, (meta_block + failed_entry) * 64);
  rd(8'd1, line_addr(3, 3));
  wr(8'd2, line_addr(3, 4), gen_line(DC_SMALL));
  opened = 0;
  repeat (3000) begin
    @(posedge clk);
    if (s_axi_arready || s_axi_awready || s_axi_wready) begin
      opened++;
    end
  end
  check(opened == 0, $sformatf("host port ready in %0d cycles after a failed initialization",
                               opened));
  apb_read("STATUS", value);
  check((value & (rv("STATUS_HOST_OPEN") | rv("STATUS_INIT_DONE"))) == 0,
        $sformatf("STATUS %0h after a failed initialization", value));
  apb_write("CMD_PAGE", 0);
  apb_write("CMD_COUNT", 1);
  apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_DISCARD"), 1'b1);
  assert_reset();
  host.drop_all();
  dram.clear_rules();
  release_reset();
  repeat (4) @(posedge clk);
  program_regions();
  apb_write("CTRL", rv("CTRL_ENABLE"));
  wait_init();
  wr(8'd2, line_addr(3, 3), gen_line(DC_SMALL));
  rd(8'd2, line_addr(3, 3));
  wait_idle();
endtask

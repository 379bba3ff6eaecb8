// the APB registers from reset: reset values, the bits each field keeps, byte strobes, read-only
// and unused addresses, and the locks that CTRL.ENABLE sets

task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected, input string what);
  logic [31:0] value;
  logic slverr;
  apb.read(addr, value, slverr);
  check(value == expected && !slverr,
        $sformatf("%s at 0x%03h reads 0x%08h (PSLVERR %0b), expected 0x%08h", what, addr, value,
                  slverr, expected));
endtask

task automatic write_reg(input logic [11:0] addr, input logic [31:0] value,
                         input logic [3:0] strb = 4'hf, input bit expect_err = 0);
  logic [31:0] unused;
  logic slverr;
  apb.transfer(1'b1, addr, value, strb, unused, slverr);
  check(slverr == expect_err, $sformatf("write of 0x%08h to 0x%03h: PSLVERR %0b, expected %0b",
                                        value, addr, slverr, expect_err));
endtask

typedef struct {
  string name;
  logic [31:0] reset;
  logic [31:0] kept;
} reg_field_t;

task automatic test_registers();
  reg_field_t rw[$];
  string ro[$];
  logic [11:0] unused[$];
  logic [11:0] addr;
  logic [31:0] value;
  longint unsigned stat;
  rw = '{'{"META_BASE", 32'h0, 32'hffff_ffff}, '{"STACK_BASE", 32'h0, 32'hffff_ffff},
         '{"POOL_BASE", 32'h0, 32'h1fff_ffff}, '{"POOL_CHUNKS", 32'h0, 32'h1fff_ffff},
         '{"HOST_PAGES", 32'h0, 32'h0fff_ffff}, '{"LOW_WM", 32'h0, 32'h1fff_ffff},
         '{"CRIT_WM", 32'd16, 32'h1fff_ffff}, '{"REPACK", 32'h0000_0107, 32'h0000_0f7f},
         '{"WQ_WM", 32'h0000_1030, 32'h0000_ffff}, '{"CMD_PAGE", 32'h0, 32'h07ff_ffff},
         '{"CMD_COUNT", 32'h0, 32'h0fff_ffff}, '{"IRQ_ENABLE", 32'h0, 32'h0000_07ff}};
  ro = '{"STATUS", "FREE_COUNT", "LOST_CHUNKS", "CMD_STATUS", "IRQ_STATUS", "ERR_LOG",
         "ERR_ADDR_LO", "ERR_ADDR_HI"};
  unused = '{12'h00c, 12'h03c, 12'h058, 12'h05c, 12'h06c, 12'h074, 12'h080, 12'h0fc,
             12'h1f8, 12'h1fc, 12'h200, 12'h7fc, 12'hffc};

  // reset values
  assert_reset();
  release_reset();
  repeat (4) @(posedge clk);
  expect_reg(ra("ID"), 32'h494d_0101, "ID");
  check(rv("ID_VALUE") == 32'h494d_0101, "the header's ID matches the specification");
  check(rv("CRIT_WM_RESET") == 32'd16 && rv("REPACK_RESET") == 32'h107 &&
        rv("WQ_WM_RESET") == 32'h1030, "the header's reset values match the specification");
  expect_reg(ra("CTRL"), 0, "CTRL");
  expect_reg(ra("CMD"), 0, "CMD");
  expect_reg(ra("ECC_INJECT"), 0, "ECC_INJECT");
  foreach (rw[i]) begin
    expect_reg(ra(rw[i].name), rw[i].reset, rw[i].name);
  end
  foreach (ro[i]) begin
    expect_reg(ra(ro[i]), 0, ro[i]);
  end
  for (int n = 0; n < 32; n++) begin
    expect_reg(12'(rv("STAT_BASE") + rv("STAT_STRIDE") * n), 0, $sformatf("counter %0d LO", n));
    expect_reg(12'(rv("STAT_BASE") + rv("STAT_STRIDE") * n + 4), 0,
               $sformatf("counter %0d HI", n));
  end

  // every field keeps its own bits, and a write changes only the lanes whose strobe is set
  foreach (rw[i]) begin
    write_reg(ra(rw[i].name), 32'hffff_ffff);
    expect_reg(ra(rw[i].name), rw[i].kept, $sformatf("%s after all ones", rw[i].name));
    write_reg(ra(rw[i].name), 32'h0);
    expect_reg(ra(rw[i].name), 0, $sformatf("%s after zero", rw[i].name));
    write_reg(ra(rw[i].name), rw[i].reset);
  end
  write_reg(ra("META_BASE"), 32'ha1b2_c3d4, 4'b0101);
  expect_reg(ra("META_BASE"), 32'h00b2_00d4, "META_BASE after strobes 0101");
  write_reg(ra("META_BASE"), 32'h5566_7788, 4'b1000);
  expect_reg(ra("META_BASE"), 32'h55b2_00d4, "META_BASE after strobe 1000");
  write_reg(ra("META_BASE"), 32'hffff_ffff, 4'b0000);
  expect_reg(ra("META_BASE"), 32'h55b2_00d4, "META_BASE after no strobe");
  write_reg(ra("CMD"), 32'h7fff_fffe);
  expect_reg(ra("CMD"), 32'h2, "CMD keeps KIND alone");
  write_reg(ra("CMD"), 32'h0);
  write_reg(ra("ECC_INJECT"), 32'hffff_fffe);
  expect_reg(ra("ECC_INJECT"), 32'h03ff_3ff6, "ECC_INJECT without ARM");
  write_reg(ra("ECC_INJECT"), 32'h0);
  expect_reg(ra("ECC_INJECT"), 0, "ECC_INJECT cleared");

  // read-only registers and unused addresses ignore writes, which complete without PSLVERR
  write_reg(ra("ID"), 32'h0);
  expect_reg(ra("ID"), 32'h494d_0101, "ID after a write");
  foreach (ro[i]) begin
    write_reg(ra(ro[i]), 32'hffff_ffff);
    expect_reg(ra(ro[i]), 0, $sformatf("%s after a write", ro[i]));
  end
  write_reg(12'(rv("STAT_BASE")), 32'hffff_ffff);
  expect_reg(12'(rv("STAT_BASE")), 0, "counter 0 after a write");
  foreach (unused[i]) begin
    write_reg(unused[i], 32'hffff_ffff);
    expect_reg(unused[i], 0, "unused address");
  end
  write_reg(ra("CMD_STATUS"), 32'hffff_ffff);
  expect_reg(ra("CMD_STATUS"), 0, "CMD_STATUS after writing ones before any command");

  // GO is refused while the host port is closed
  write_reg(ra("CMD_COUNT"), 32'd1);
  write_reg(ra("CMD"), rv("CMD_GO") | rv("CMD_KIND_ZERO"), 4'hf, 1'b1);
  expect_reg(ra("CMD_STATUS"), 0, "CMD_STATUS after a refused GO");

  // bring-up; the region and policy registers are then locked, CTRL.ENABLE stays set
  program_regions();
  apb_write("CTRL", rv("CTRL_ENABLE"));
  wait_init();
  rw = '{'{"META_BASE", 32'(meta_block), 0}, '{"STACK_BASE", 32'(stack_block), 0},
         '{"POOL_BASE", 32'(pool_chunk), 0}, '{"POOL_CHUNKS", 32'(pool_chunks), 0},
         '{"HOST_PAGES", 32'(host_pages), 0}, '{"LOW_WM", 32'(low_wm), 0},
         '{"CRIT_WM", 32'(crit_wm), 0}, '{"REPACK", rv("REPACK_RESET"), 0},
         '{"WQ_WM", rv("WQ_WM_RESET"), 0}};
  foreach (rw[i]) begin
    write_reg(ra(rw[i].name), ~rw[i].reset, 4'hf, 1'b1);
    write_reg(ra(rw[i].name), 32'h0, 4'b0001, 1'b1);
    expect_reg(ra(rw[i].name), rw[i].reset, $sformatf("locked %s", rw[i].name));
  end
  write_reg(ra("CTRL"), 32'h0);
  expect_reg(ra("CTRL"), rv("CTRL_ENABLE"), "CTRL.ENABLE after a write of 0");
  write_reg(ra("IRQ_ENABLE"), rv("IRQ_ALL"));
  expect_reg(ra("IRQ_ENABLE"), rv("IRQ_ALL"), "IRQ_ENABLE while enabled");
  write_reg(ra("IRQ_ENABLE"), 32'h0);

  // the block works with the values it kept
  for (int l = 0; l < 16; l++) begin
    wr(8'(l), line_addr(7, l), gen_line(DC_SMALL));
  end
  wait_idle();
  read_stat("STAT_HOST_WR_LINES", stat);
  check(stat == 16, $sformatf("HOST_WR_LINES %0d after 16 writes", stat));
  readback_at_end = 1;
endtask

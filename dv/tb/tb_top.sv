
module tb_top;

  import imc_pkg::*;
  import imc_tb_pkg::*;

  import "DPI-C" function int imc_tb_reg(input string name, output int unsigned value);

  localparam int unsigned REG_META = 0;
  localparam int unsigned REG_STACK = 1;
  localparam int unsigned REG_POOL = 2;
  localparam int unsigned REG_OTHER = 3;

  // clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    #1;
    forever #1 clk = ~clk;
  end

  // host side
  logic [AXI_ID_W-1:0] s_axi_awid;
  logic [HOST_ADDR_W-1:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [DATA_W-1:0] s_axi_wdata;
  logic [STRB_W-1:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [AXI_ID_W-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [AXI_ID_W-1:0] s_axi_arid;
  logic [HOST_ADDR_W-1:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [AXI_ID_W-1:0] s_axi_rid;
  logic [DATA_W-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_ruser;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready;

  // memory side
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [MEM_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [MEM_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_ruser;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // registers
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  logic [31:0] mem_rd_errors;
  logic [31:0] mem_rd_poisons;
  logic [31:0] mem_wr_errors;
  logic cmd_fire;
  logic [63:0] cmd_page;
  logic [63:0] cmd_pages;
  logic ports_open;

  // configuration of the block, the small one with +define+IMC_SMALL
`ifdef IMC_SMALL
  localparam imc_cfg_t DUT_CFG = imc_small_pkg::SMALL_CFG;
`else
  localparam imc_cfg_t DUT_CFG = imc_pkg::IMC_CFG;
`endif

  // a synthesized netlist of imc_top takes no parameters
`ifdef IMC_GATE_NETLIST
  imc_top dut (
`else
  imc_top #(
    .CFG(DUT_CFG)
  ) dut (
`endif
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata(s_axi_wdata),
    .s_axi_wstrb(s_axi_wstrb),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_ruser(s_axi_ruser),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_ruser(m_axi_ruser),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pprot(apb_pprot),
    .apb_prdata(apb_prdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq(irq)
  );

  imc_tb_host host (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata(s_axi_wdata),
    .s_axi_wstrb(s_axi_wstrb),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_ruser(s_axi_ruser),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .cmd_fire(cmd_fire),
    .cmd_page(cmd_page),
    .cmd_pages(cmd_pages),
    .mem_rd_errors(mem_rd_errors),
    .mem_rd_poisons(mem_rd_poisons),
    .mem_wr_errors(mem_wr_errors),
    .ports_open(ports_open)
  );

  imc_tb_dram dram (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_ruser(m_axi_ruser),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .rd_errors(mem_rd_errors),
    .rd_poisons(mem_rd_poisons),
    .wr_errors(mem_wr_errors)
  );

  imc_tb_apb apb (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pprot(apb_pprot),
    .apb_prdata(apb_prdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr)
  );

  // configuration
  longint unsigned host_pages = 12288;
  longint unsigned pool_chunks = 65536;
  longint unsigned meta_block = 64'h4_0000;
  longint unsigned stack_block = 64'h8_0000;
  longint unsigned pool_chunk = 64'h2_0000;
  longint unsigned low_wm = 1024;
  longint unsigned crit_wm = 16;
  logic [31:0] repack_setting;
  string test_name;
  longint unsigned max_cycles = 400000;
  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned txns = 2000;

  // Register lookups and the check count are static methods of a class, so that the Verilator
  // build keeps one copy of each rather than one at every call. The functions after the class
  // only forward to them.
  class tb_checks;
    static function logic [11:0] ra(input string name);
      int unsigned value;
      if (imc_tb_reg(name, value) == 0) begin
        $fatal(1, "register %s is not in the header", name);
      end
      return 12'(value);
    endfunction

    static function logic [31:0] rv(input string name);
      int unsigned value;
      if (imc_tb_reg(name, value) == 0) begin
        $fatal(1, "value %s is not in the header", name);
      end
      return 32'(value);
    endfunction

    static function void check(input bit ok, input string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $error("check failed: %s", what);
      end
    endfunction
  endclass

  // register addresses and values from the header
  function automatic logic [11:0] ra(input string name);
    return tb_checks::ra(name);
  endfunction

  function automatic logic [31:0] rv(input string name);
    return tb_checks::rv(name);
  endfunction

  // command parameters as the block takes them at CMD.GO, with the addresses and fields
  // looked up once rather than on every clock edge
  logic [11:0] addr_cmd;
  logic [11:0] addr_cmd_page;
  logic [11:0] addr_cmd_count;
  logic [11:0] addr_ctrl;
  logic [31:0] cmd_go;
  logic [31:0] cmd_kind_zero;
  logic [31:0] cmd_kind_discard;
  logic [31:0] ctrl_enable;
  logic [63:0] cmd_page_reg;
  logic [63:0] cmd_count_reg;

  initial begin
    addr_cmd = ra("CMD");
    addr_cmd_page = ra("CMD_PAGE");
    addr_cmd_count = ra("CMD_COUNT");
    addr_ctrl = ra("CTRL");
    cmd_go = rv("CMD_GO");
    cmd_kind_zero = rv("CMD_KIND_ZERO");
    cmd_kind_discard = rv("CMD_KIND_DISCARD");
    ctrl_enable = rv("CTRL_ENABLE");
  end

  always @(posedge clk) begin
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr) begin
      if (apb_paddr == addr_cmd_page) begin
        cmd_page_reg <= 64'(apb_pwdata & 32'h07ff_ffff);
      end
      if (apb_paddr == addr_cmd_count) begin
        cmd_count_reg <= 64'(apb_pwdata & 32'h0fff_ffff);
      end
    end
  end

  assign cmd_fire = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
                    (apb_paddr == addr_cmd) && ((apb_pwdata & cmd_go) != 0) &&
                    ((apb_pwdata & 32'h3) == cmd_kind_zero ||
                     (apb_pwdata & 32'h3) == cmd_kind_discard);
  assign cmd_page = cmd_page_reg;
  assign cmd_pages = cmd_count_reg;

  // the host port may open only once every entry of the host size has been written
  assign ports_open = dram.meta_written >= host_pages;

  // outputs held low in reset, and memory idle until enabled
  logic [2:0] reset_edges;
  logic enabled_seen;
  int unsigned reset_violations;
  int unsigned idle_violations;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_edges <= '0;
      enabled_seen <= 1'b0;
    end else begin
      if (reset_edges != 3'd7) begin
        reset_edges <= reset_edges + 3'd1;
      end
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == addr_ctrl &&
          (apb_pwdata & ctrl_enable) != 0) begin
        enabled_seen <= 1'b1;
      end
    end
  end

  // the first clock edge in reset is not checked: a flop with an asynchronous reset is cleared
  // by the level of its reset, but a simulation clears it only on an edge of that reset, which a
  // design started from random state may not see until this clock edge
  logic reset_clocked;

  // cleared at time 0, because a random start of 1 would check the first edge after all
  initial begin
    reset_clocked = 1'b0;
  end

  always @(posedge clk) begin
    reset_clocked <= !rst_n;
  end

  // the design's own assertions wait for the same edge in a run from random state
  initial begin
    if ($test$plusargs("RANDOM_INIT=")) begin
      $assertoff(0, dut);
      @(posedge clk);
      @(negedge clk);
      $asserton(0, dut);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || reset_edges < 3'd2) begin
      if ((reset_clocked || rst_n) &&
          (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_rvalid || s_axi_bvalid ||
           m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rready || m_axi_bready ||
           apb_pready || irq)) begin
        reset_violations++;
        if (reset_violations < 4) begin
          $error("output high during the internal reset: awready %0b wready %0b arready %0b rvalid %0b bvalid %0b m_awvalid %0b m_wvalid %0b m_arvalid %0b m_rready %0b m_bready %0b pready %0b irq %0b",
                 s_axi_awready, s_axi_wready, s_axi_arready, s_axi_rvalid, s_axi_bvalid,
                 m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_rready, m_axi_bready,
                 apb_pready, irq);
        end
      end
    end else if (!enabled_seen && (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid)) begin
      idle_violations++;
      if (idle_violations < 4) begin
        $error("m_axi issued a transaction before CTRL.ENABLE was written");
      end
    end
  end

  // control outputs known from the first clocked edge in reset (+X_CHECK)
  // A netlist starts every flop at x, and the checks above treat x as low, so the gate-level
  // run asks for known values here with $isunknown.
  logic [11:0] control_outputs;
  bit x_check;
  bit x_released;
  int unsigned x_violations;

  assign control_outputs = {s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready,
                            s_axi_rvalid, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
                            m_axi_arvalid, m_axi_rready, apb_pready, irq};

  initial begin
    x_check = $test$plusargs("X_CHECK");
  end

  always @(posedge clk) begin
    if (x_check && (reset_clocked || rst_n)) begin
      if ($isunknown(control_outputs)) begin
        x_violations++;
        if (x_violations < 4) begin
          check(1'b0, $sformatf("control outputs unknown %s reset: %b",
                                rst_n ? "after" : "in", control_outputs));
        end
      end else if (rst_n && !x_released) begin
        check(1'b1, "control outputs known when reset is released");
      end
      x_released <= x_released || rst_n;
    end
  end

  final begin
    if (x_check) begin
      $display("x check: %0d edges with unknown control outputs", x_violations);
    end
  end

  // counting and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles || host.errors > 200) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      if (host.errors > 200)
        $fatal(1, "test %s stopped at cycle %0d after %0d host errors", test_name, cycle, host.errors);
      else
        $fatal(1, "test %s did not finish within %0d cycles", test_name, max_cycles);
    end
  end

  function automatic void check(input bit ok, input string what);
    tb_checks::check(ok, what);
  endfunction

  `include "tb_tasks.svh"

  // Tests register in tb_tests.svh, and every build holds all of them. Each test is started
  // through a class of its own, so that the Verilator build compiles every test as a function
  // of its own instead of one function that holds them all.
  `define TB_TEST_FILE(name) `include `"tests/name.svh`" \
    class tb_run_``name; \
      static task run(); \
        test_``name(); \
      endtask \
    endclass
  `define TB_TEST_CASE(name) `"name`": tb_run_``name::run();
  `include "tb_tests.svh"

  initial begin
    int unsigned value;
    cycle = 0;
    passed = 0;
    failed = 0;
    cmd_page_reg = 0;
    cmd_count_reg = 0;
    rst_n = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "smoke";
    end
    if ($value$plusargs("CYCLES=%d", value)) begin
      max_cycles = value;
    end
    if ($value$plusargs("TXNS=%d", value)) begin
      txns = value;
    end
    if ($value$plusargs("HOST_PAGES=%d", value)) begin
      host_pages = value;
    end
    if ($value$plusargs("POOL_CHUNKS=%d", value)) begin
      pool_chunks = value;
    end
    if ($value$plusargs("GARBAGE=%d", value)) begin
      dram.garbage_fill = (value != 0);
    end
    $display("test %s seed %0d", test_name, tb_seed());
`ifdef IMC_SMALL
    $display("small configuration: %0d read and %0d write trackers, %0d MSHRs, pointer cache %0d",
             DUT_CFG.read_trackers, DUT_CFG.write_trackers, DUT_CFG.mshrs, DUT_CFG.ptr_cache);
`endif
    run_test(test_name);
    finish_test();
  end

  // every handshake on the host, memory and register ports, printed with +TRACE for comparing
  // runs line by line
  bit trace;

  initial begin
    trace = $test$plusargs("TRACE");
  end

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (s_axi_arvalid && s_axi_arready) $display("trace %0d host ar %0h %0h %0d", cycle, s_axi_arid, s_axi_araddr, s_axi_arlen);
      if (s_axi_awvalid && s_axi_awready) $display("trace %0d host aw %0h %0h %0d", cycle, s_axi_awid, s_axi_awaddr, s_axi_awlen);
      if (s_axi_wvalid && s_axi_wready) $display("trace %0d host w %0h", cycle, s_axi_wdata[63:0]);
      if (s_axi_rvalid && s_axi_rready) $display("trace %0d host r %0h %0h %0d", cycle, s_axi_rid, s_axi_rdata[63:0], s_axi_rresp);
      if (s_axi_bvalid && s_axi_bready) $display("trace %0d host b %0h %0d", cycle, s_axi_bid, s_axi_bresp);
      if (m_axi_arvalid && m_axi_arready) $display("trace %0d mem ar %0h %0h", cycle, m_axi_arid, m_axi_araddr);
      if (m_axi_awvalid && m_axi_awready) $display("trace %0d mem aw %0h %0h", cycle, m_axi_awid, m_axi_awaddr);
      if (m_axi_wvalid && m_axi_wready) $display("trace %0d mem w %0h", cycle, m_axi_wdata[63:0]);
      if (m_axi_rvalid && m_axi_rready) $display("trace %0d mem r %0h %0h", cycle, m_axi_rid, m_axi_rdata[63:0]);
      if (m_axi_bvalid && m_axi_bready) $display("trace %0d mem b %0h", cycle, m_axi_bid);
      if (apb_psel && apb_penable && apb_pready) $display("trace %0d apb %0d %0h %0h %0h", cycle, apb_pwrite, apb_paddr, apb_pwdata, apb_prdata);
    end
  end

endmodule

`timescale 1ns / 1ps

module tb;

  import imc_pkg::*;
  import imc_tb_pkg::tb_rand;
  import imc_tb_pkg::tb_rand_range;

  // register map, written from the specification's tables
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_META_BASE = 12'h010;
  localparam logic [11:0] A_STACK_BASE = 12'h014;
  localparam logic [11:0] A_POOL_BASE = 12'h018;
  localparam logic [11:0] A_POOL_CHUNKS = 12'h01C;
  localparam logic [11:0] A_HOST_PAGES = 12'h020;
  localparam logic [11:0] A_LOW_WM = 12'h024;
  localparam logic [11:0] A_CRIT_WM = 12'h028;
  localparam logic [11:0] A_REPACK = 12'h02C;
  localparam logic [11:0] A_WQ_WM = 12'h030;
  localparam logic [11:0] A_FREE_COUNT = 12'h034;
  localparam logic [11:0] A_LOST_CHUNKS = 12'h038;
  localparam logic [11:0] A_CMD = 12'h040;
  localparam logic [11:0] A_CMD_PAGE = 12'h044;
  localparam logic [11:0] A_CMD_COUNT = 12'h048;
  localparam logic [11:0] A_CMD_STATUS = 12'h04C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h050;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h054;
  localparam logic [11:0] A_ERR_LOG = 12'h060;
  localparam logic [11:0] A_ERR_ADDR_LO = 12'h064;
  localparam logic [11:0] A_ERR_ADDR_HI = 12'h068;
  localparam logic [11:0] A_ECC_INJECT = 12'h070;
  localparam logic [11:0] A_STAT = 12'h100;
  localparam int NSTAT = 31;
  localparam longint unsigned CNT_MASK = 64'hFFFF_FFFF_FFFF;

  // the nine locked registers in address order, with their field masks and reset values
  localparam logic [11:0] LOCKED_ADDR [9] = '{
    12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030
  };
  localparam logic [31:0] LOCKED_MASK [9] = '{
    32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h1FFF_FFFF, 32'h1FFF_FFFF, 32'h0FFF_FFFF,
    32'h1FFF_FFFF, 32'h1FFF_FFFF, 32'h0000_0F7F, 32'h0000_FFFF
  };
  localparam logic [31:0] LOCKED_RESET [9] = '{
    32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'd16, 32'h0000_0107, 32'h0000_1030
  };

  // registers written at random before enable, read-only ones included
  localparam logic [11:0] WRITABLE [17] = '{
    A_META_BASE, A_STACK_BASE, A_POOL_BASE, A_POOL_CHUNKS, A_HOST_PAGES, A_LOW_WM, A_CRIT_WM,
    A_REPACK, A_WQ_WM, A_CMD_PAGE, A_CMD_COUNT, A_IRQ_ENABLE, A_ECC_INJECT, A_ID, A_STATUS,
    A_FREE_COUNT, A_LOST_CHUNKS
  };

  localparam logic [31:0] CMD_PAGE_MASK = 32'h07FF_FFFF;
  localparam logic [31:0] CMD_COUNT_MASK = 32'h0FFF_FFFF;
  localparam logic [31:0] IRQ_MASK = 32'h0000_07FF;
  localparam logic [31:0] INJECT_MASK = 32'h03FF_3FF7;

  // interrupt cause bits
  localparam int C_LOW = 0;
  localparam int C_CRIT = 1;
  localparam int C_CMD_DONE = 2;
  localparam int C_HOST_WR = 3;
  localparam int C_META_WB = 4;
  localparam int C_STACK = 5;
  localparam int C_INIT = 6;
  localparam int C_UNCORR = 7;
  localparam int C_FATAL = 8;
  localparam int C_LOST = 9;
  localparam int C_REPACK = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0]  apb_pstrb;
  logic [2:0]  apb_pprot;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        irq;

  imc_regs_t   regs;
  ecc_inject_t ecc_inject;
  logic        ecc_inject_done;
  logic        cmd_go;
  cmd_kind_e   cmd_kind;
  logic [PAGE_W-1:0] cmd_start;
  logic [PAGE_W:0]   cmd_count;
  logic        cmd_busy;
  logic        init_busy;
  logic        init_done;
  logic        init_failed;
  logic        host_open;
  logic [PTR_W:0] free_count;
  logic        low_wm_hit;
  logic        crit_wm_hit;
  imc_events_t ev;
  imc_events_t cap_ev;
  imc_events_t events;

  assign events = ev | cap_ev;

  imc_csr u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pstrb      (apb_pstrb),
    .apb_pprot      (apb_pprot),
    .apb_prdata     (apb_prdata),
    .apb_pready     (apb_pready),
    .apb_pslverr    (apb_pslverr),
    .irq            (irq),
    .regs           (regs),
    .ecc_inject     (ecc_inject),
    .ecc_inject_done(ecc_inject_done),
    .cmd_go         (cmd_go),
    .cmd_kind       (cmd_kind),
    .cmd_start      (cmd_start),
    .cmd_count      (cmd_count),
    .cmd_busy       (cmd_busy),
    .init_busy      (init_busy),
    .init_done      (init_done),
    .init_failed    (init_failed),
    .host_open      (host_open),
    .free_count     (free_count),
    .low_wm_hit     (low_wm_hit),
    .crit_wm_hit    (crit_wm_hit),
    .events         (events),
    .poisoned       (1'b0),
    .poisoned_page  ('0)
  );

  // The first rising edge comes at time 2 and reset falls at time 1, so a run from
  // random state sees the falling edge of reset on its own.
  initial begin
    #1;
    forever #1 clk = ~clk;
  end

  int unsigned passed;
  int unsigned failed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // model state
  logic [31:0]     m_locked [9];
  bit              m_enable;
  logic [1:0]      m_kind;
  logic [31:0]     m_cmd_page;
  logic [31:0]     m_cmd_count;
  bit              m_done;
  bit              m_error;
  bit              m_rejected;
  bit              m_skipped;
  logic [10:0]     m_irq;
  logic [10:0]     m_irq_en;
  bit              m_log_valid;
  int unsigned     m_log_kind;
  bit              m_log_over;
  int unsigned     m_log_count;
  longint unsigned m_log_addr;
  logic [31:0]     m_inject;
  longint unsigned m_lost;
  bit              m_fatal;
  longint unsigned m_cnt [NSTAT];
  int unsigned     m_line_bytes [IMC_CFG.write_trackers];
  bit              m_line_counted [IMC_CFG.write_trackers];
  longint unsigned m_snapshot;
  bit              m_low_prev;
  bit              m_crit_prev;
  bit              m_failed_prev;

  // page command expectations
  bit              cap_active;
  int unsigned     cap_hold;
  bit              cap_err;
  bit              cap_skip_early;
  bit              cap_skip_last;
  int unsigned     go_seen;
  int unsigned     go_expected;
  logic [1:0]      go_kind;
  logic [31:0]     go_page;
  logic [31:0]     go_count;

  function automatic void model_reset();
    for (int i = 0; i < 9; i++) m_locked[i] = LOCKED_RESET[i];
    m_enable = 0;
    m_kind = 0;
    m_cmd_page = 0;
    m_cmd_count = 0;
    m_done = 0;
    m_error = 0;
    m_rejected = 0;
    m_skipped = 0;
    m_irq = 0;
    m_irq_en = 0;
    m_log_valid = 0;
    m_log_kind = 0;
    m_log_over = 0;
    m_log_count = 0;
    m_log_addr = 0;
    m_inject = 0;
    m_lost = 0;
    m_fatal = 0;
    for (int n = 0; n < NSTAT; n++) m_cnt[n] = 0;
    for (int t = 0; t < IMC_CFG.write_trackers; t++) begin
      m_line_bytes[t] = 0;
      m_line_counted[t] = 0;
    end
    m_snapshot = 0;
    m_low_prev = 0;
    m_crit_prev = 0;
    m_failed_prev = 0;
    cap_active = 0;
  endfunction

  function automatic logic [31:0] lanes(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic logic [31:0] merged(input logic [31:0] old, input logic [31:0] data,
                                         input logic [3:0] strb, input logic [31:0] fields);
    return ((old & ~lanes(strb)) | (data & lanes(strb))) & fields;
  endfunction

  // error log: the lowest kind of a cycle is the one kept
  function automatic void model_errors(input int kinds[$], input longint unsigned addrs[$]);
    if (kinds.size() == 0) return;
    if (!m_log_valid) begin
      m_log_valid = 1;
      m_log_kind = kinds[0];
      m_log_addr = addrs[0];
      for (int i = 1; i < kinds.size(); i++) begin
        if (kinds[i] < m_log_kind) begin
          m_log_kind = kinds[i];
          m_log_addr = addrs[i];
        end
      end
      if (kinds.size() > 1) m_log_over = 1;
    end else begin
      m_log_over = 1;
    end
    m_log_count += kinds.size();
    if (m_log_count > 65535) m_log_count = 65535;
  endfunction

  function automatic void model_events(input imc_events_t e);
    int kinds[$];
    longint unsigned addrs[$];
    int unsigned bytes;

    // statistics, by the event definitions of the specification
    m_cnt[0] += e.rd_txn;
    m_cnt[1] += e.wr_txn;
    m_cnt[2] += e.line_read;
    m_cnt[3] += e.line_write;
    m_cnt[4] += e.partial_write;
    m_cnt[5] += e.forward;
    // a line counts when it is placed, with the size its tracker's compression gave
    if (e.line_placed) begin
      m_cnt[6] += m_line_bytes[e.placed_trk];
      if (m_line_counted[e.placed_trk]) m_cnt[7] += 1;
    end
    if (e.comp_line) begin
      if (e.comp_size == 0) bytes = 0;
      else if (e.comp_size == 8) bytes = 64;
      else bytes = (int'(e.comp_bits) + 7) / 8;
      m_line_bytes[e.comp_trk] = bytes;
      m_line_counted[e.comp_trk] = (e.comp_size >= 1 && e.comp_size <= 7);
    end
    m_cnt[8] += e.chunk_alloc;
    m_cnt[9] += e.chunk_free;
    m_cnt[10] = m_cnt[10] + e.page_mapped - e.page_unmapped;
    m_cnt[11] += e.inflation;
    m_cnt[12] += e.deferral;
    m_cnt[13] += e.repack_done;
    m_cnt[14] += e.repack_abort;
    m_cnt[15] += e.meta_hit;
    m_cnt[16] += e.meta_miss;
    m_cnt[17] += e.meta_fill;
    m_cnt[18] += e.meta_writeback;
    m_cnt[19] += e.rd_beat[RDC_META];
    m_cnt[20] += e.wr_beat[WRC_META];
    m_cnt[21] += e.rmw_rd_beat;
    m_cnt[22] += e.rd_beat[RDC_ALLOC] + e.wr_beat[WRC_ALLOC];
    m_cnt[23] += e.rd_beat[RDC_REPACK];
    m_cnt[24] += e.wr_beat[WRC_REPACK];
    m_cnt[25] += e.wr_beat[WRC_INIT];
    m_cnt[26] += e.ecc_corrected;
    m_cnt[27] += e.ecc_uncorrected;
    m_cnt[28] += e.mem_rd_err + e.mem_wr_err;
    if (e.unreadable) m_cnt[29] += e.unreadable_lines;
    m_cnt[30] += e.reclaim_done;
    for (int n = 0; n < NSTAT; n++) m_cnt[n] &= CNT_MASK;

    // interrupt causes
    if (e.cmd_done) m_irq[C_CMD_DONE] = 1;
    if (e.host_wr_err) m_irq[C_HOST_WR] = 1;
    if (e.meta_wb_err) m_irq[C_META_WB] = 1;
    if (e.spill_err || e.refill_err) m_irq[C_STACK] = 1;
    if (e.poison_page) m_irq[C_UNCORR] = 1;
    if (e.meta_fatal) m_irq[C_FATAL] = 1;
    if ((e.cmd_lost && e.cmd_lost_count != 0) || (e.alloc_lost && e.alloc_lost_count != 0)) begin
      m_irq[C_LOST] = 1;
    end
    if (e.repack_rd_err || e.repack_wr_err || e.unreadable) m_irq[C_REPACK] = 1;

    // status
    if (e.meta_fatal) m_fatal = 1;
    if (e.cmd_lost) m_lost += e.cmd_lost_count;
    if (e.alloc_lost) m_lost += e.alloc_lost_count;
    if (e.cmd_done) m_done = 1;
    if (e.cmd_err) m_error = 1;
    if (e.cmd_skip) m_skipped = 1;

    // error log, with the machine address of a block, a page, or the way
    if (e.host_rd_err) begin kinds.push_back(1); addrs.push_back(64 * longint'(e.host_rd_err_block)); end
    if (e.host_wr_err) begin kinds.push_back(2); addrs.push_back(64 * longint'(e.host_wr_err_block)); end
    if (e.rmw_rd_err) begin kinds.push_back(3); addrs.push_back(64 * longint'(e.rmw_rd_err_block)); end
    if (e.meta_fill_err) begin kinds.push_back(4); addrs.push_back(longint'(e.meta_fill_err_page)); end
    if (e.meta_wb_err) begin kinds.push_back(5); addrs.push_back(longint'(e.meta_wb_err_page)); end
    if (e.spill_err) begin kinds.push_back(6); addrs.push_back(64 * longint'(e.spill_err_block)); end
    if (e.refill_err) begin kinds.push_back(7); addrs.push_back(64 * longint'(e.refill_err_block)); end
    if (e.init_err) begin kinds.push_back(8); addrs.push_back(64 * longint'(e.init_err_block)); end
    if (e.poison_page) begin kinds.push_back(9); addrs.push_back(longint'(e.poison_page_num)); end
    if (e.meta_fatal) begin kinds.push_back(10); addrs.push_back(longint'(e.meta_fatal_way)); end
    if (e.repack_rd_err) begin kinds.push_back(11); addrs.push_back(longint'(e.repack_rd_err_page)); end
    if (e.repack_wr_err) begin kinds.push_back(12); addrs.push_back(longint'(e.repack_wr_err_page)); end
    if (e.cmd_lost && e.cmd_lost_count != 0) begin
      kinds.push_back(13);
      addrs.push_back(longint'(e.cmd_lost_page));
    end
    if (e.unreadable) begin kinds.push_back(14); addrs.push_back(longint'(e.repack_rd_err_page)); end
    model_errors(kinds, addrs);
  endfunction

  // status inputs and the watermark edges
  function automatic void model_status();
    bit low;
    bit crit;
    low = host_open && low_wm_hit;
    crit = host_open && crit_wm_hit;
    if (low && !m_low_prev) m_irq[C_LOW] = 1;
    if (crit && !m_crit_prev) m_irq[C_CRIT] = 1;
    if (init_failed && !m_failed_prev) m_irq[C_INIT] = 1;
    m_low_prev = low;
    m_crit_prev = crit;
    m_failed_prev = init_failed;
  endfunction

  function automatic logic [31:0] expect_read(input logic [11:0] addr);
    logic [11:0] word;
    int n;
    word = {addr[11:2], 2'b00};
    if (word >= A_STAT && word < A_STAT + 12'(8 * NSTAT)) begin
      n = int'(word - A_STAT) / 8;
      if (word[2] == 1'b0) begin
        m_snapshot = m_cnt[n] >> 32;
        return m_cnt[n][31:0];
      end
      return 32'(m_snapshot);
    end
    for (int i = 0; i < 9; i++) begin
      if (word == LOCKED_ADDR[i]) return m_locked[i];
    end
    case (word)
      A_ID:          return 32'h494D_0101;
      A_CTRL:        return {31'b0, m_enable};
      A_STATUS:      return {25'b0, host_open && crit_wm_hit, host_open && low_wm_hit, m_fatal,
                             host_open, init_failed, init_done,
                             init_busy || (m_enable && !init_done && !init_failed)};
      A_FREE_COUNT:  return 32'(free_count) & 32'h1FFF_FFFF;
      A_LOST_CHUNKS: return 32'(m_lost);
      A_CMD:         return {30'b0, m_kind};
      A_CMD_PAGE:    return m_cmd_page;
      A_CMD_COUNT:   return m_cmd_count;
      A_CMD_STATUS:  return {27'b0, m_skipped, m_rejected, m_error, m_done, cap_active};
      A_IRQ_STATUS:  return {21'b0, m_irq};
      A_IRQ_ENABLE:  return {21'b0, m_irq_en};
      A_ERR_LOG:     return {16'(m_log_count), 6'b0, m_log_over, m_log_valid, 4'b0,
                             4'(m_log_kind)};
      A_ERR_ADDR_LO: return m_log_addr[31:0];
      A_ERR_ADDR_HI: return {26'b0, m_log_addr[37:32]};
      A_ECC_INJECT:  return m_inject;
      default:       return 32'h0;
    endcase
  endfunction

  // returns the PSLVERR the specification calls for
  function automatic bit model_write(input logic [11:0] addr, input logic [31:0] data,
                                     input logic [3:0] strb);
    logic [11:0] word;
    bit go;
    logic [1:0] kind;
    word = {addr[11:2], 2'b00};
    for (int i = 0; i < 9; i++) begin
      if (word == LOCKED_ADDR[i]) begin
        if (m_enable) return 1;
        m_locked[i] = merged(m_locked[i], data, strb, LOCKED_MASK[i]);
        return 0;
      end
    end
    case (word)
      A_CTRL: if (strb[0] && data[0]) m_enable = 1;
      A_CMD: begin
        go = strb[3] && data[31];
        if (go && (cap_active || !host_open)) return 1;
        kind = strb[0] ? data[1:0] : m_kind;
        m_kind = kind;
        if (go) begin
          if (kind == 3 || m_cmd_count == 0 || m_cmd_page + m_cmd_count > m_locked[4]) begin
            m_done = 1;
            m_rejected = 1;
            m_irq[C_CMD_DONE] = 1;
          end else begin
            go_expected++;
            go_kind = kind;
            go_page = m_cmd_page;
            go_count = m_cmd_count;
            cap_active = 1;
          end
        end
      end
      A_CMD_PAGE:  m_cmd_page = merged(m_cmd_page, data, strb, CMD_PAGE_MASK);
      A_CMD_COUNT: m_cmd_count = merged(m_cmd_count, data, strb, CMD_COUNT_MASK);
      A_CMD_STATUS: begin
        if (strb[0]) begin
          if (data[1]) m_done = 0;
          if (data[2]) m_error = 0;
          if (data[3]) m_rejected = 0;
          if (data[4]) m_skipped = 0;
        end
      end
      A_IRQ_STATUS: m_irq = m_irq & ~11'(data & lanes(strb));
      A_IRQ_ENABLE: m_irq_en = 11'(merged(32'(m_irq_en), data, strb, IRQ_MASK));
      A_ERR_LOG: begin
        if (strb[1] && data[8]) begin
          m_log_valid = 0;
          m_log_kind = 0;
          m_log_over = 0;
          m_log_count = 0;
          m_log_addr = 0;
        end
      end
      A_ECC_INJECT: m_inject = merged(m_inject, data, strb, INJECT_MASK);
      default: begin
      end
    endcase
    return 0;
  endfunction

  // apb transfers, driven at the falling edge; the model is evaluated at the rising edges that
  // sample the setup and the access phase, and events may be given for the access cycle
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, input imc_events_t access_ev,
                          output logic [31:0] rdata, output logic slverr,
                          output logic [31:0] expected, output bit expect_err);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = write ? strb : 4'h0;
    apb_pprot = 3'(tb_rand());
    expected = '0;
    expect_err = 0;
    @(posedge clk);
    if (!write) expected = expect_read(addr);
    @(negedge clk);
    apb_penable = 1'b1;
    ev = access_ev;
    @(posedge clk);
    check(apb_pready === 1'b1, $sformatf("PREADY high in the access phase at %03h", addr));
    rdata = apb_prdata;
    slverr = apb_pslverr;
    if (write) expect_err = model_write(addr, data, strb);
    model_events(access_ev);
    @(negedge clk);
    ev = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwdata = 32'(tb_rand());
    apb_paddr = 12'(tb_rand());
    apb_pwrite = 1'(tb_rand());
  endtask

  task automatic check_irq();
    check(irq === |(m_irq & m_irq_en),
          $sformatf("irq %b, expected status %03h enable %03h", irq, m_irq, m_irq_en));
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input imc_events_t access_ev = '0);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic slverr;
    bit expect_err;
    transfer(1'b1, addr, data, strb, access_ev, rdata, slverr, expected, expect_err);
    check(slverr === expect_err,
          $sformatf("PSLVERR %b on write of %08h to %03h, expected %b", slverr, data, addr,
                    expect_err));
    check_irq();
  endtask

  task automatic reg_read(input logic [11:0] addr);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic slverr;
    bit expect_err;
    transfer(1'b0, addr, 32'h0, 4'h0, '0, rdata, slverr, expected, expect_err);
    check(rdata === expected, $sformatf("read %03h: %08h, expected %08h", addr, rdata, expected));
    check(slverr === 1'b0, $sformatf("PSLVERR on read of %03h", addr));
    check_irq();
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // one cycle of events
  task automatic pulse(input imc_events_t e);
    ev = e;
    model_events(e);
    @(negedge clk);
    ev = '0;
  endtask

  task automatic set_status(input bit busy, input bit done, input bit fail, input bit open,
                            input bit low, input bit crit);
    init_busy = busy;
    init_done = done;
    init_failed = fail;
    host_open = open;
    low_wm_hit = low;
    crit_wm_hit = crit;
    model_status();
    @(negedge clk);
  endtask

  task automatic check_outputs();
    check(regs.enable === m_enable, "regs.enable");
    check(32'(regs.meta_base) === m_locked[0], "regs.meta_base");
    check(32'(regs.stack_base) === m_locked[1], "regs.stack_base");
    check(32'(regs.pool_base) === m_locked[2], "regs.pool_base");
    check(32'(regs.pool_chunks) === m_locked[3], "regs.pool_chunks");
    check(32'(regs.host_pages) === m_locked[4], "regs.host_pages");
    check(32'(regs.low_wm) === m_locked[5], "regs.low_wm");
    check(32'(regs.crit_wm) === m_locked[6], "regs.crit_wm");
    check(32'(regs.infl_threshold) === (m_locked[7] & 32'h7F), "regs.infl_threshold");
    check(32'(regs.mode_slack) === ((m_locked[7] >> 8) & 32'hF), "regs.mode_slack");
    check(32'(regs.wq_high) === (m_locked[8] & 32'hFF), "regs.wq_high");
    check(32'(regs.wq_low) === ((m_locked[8] >> 8) & 32'hFF), "regs.wq_low");
    check(ecc_inject.arm === m_inject[0], "ecc_inject.arm");
    check(ecc_inject.tag_array === m_inject[1], "ecc_inject.tag_array");
    check(ecc_inject.two_bits === m_inject[2], "ecc_inject.two_bits");
    check(32'(ecc_inject.bit0) === ((m_inject >> 4) & 32'h3FF), "ecc_inject.bit0");
    check(32'(ecc_inject.bit1) === ((m_inject >> 16) & 32'h3FF), "ecc_inject.bit1");
  endtask

  task automatic read_all_regs();
    logic [11:0] map [24] = '{A_ID, A_CTRL, A_STATUS, A_META_BASE, A_STACK_BASE, A_POOL_BASE,
                              A_POOL_CHUNKS, A_HOST_PAGES, A_LOW_WM, A_CRIT_WM, A_REPACK,
                              A_WQ_WM, A_FREE_COUNT, A_LOST_CHUNKS, A_CMD, A_CMD_PAGE,
                              A_CMD_COUNT, A_CMD_STATUS, A_IRQ_STATUS, A_IRQ_ENABLE,
                              A_ERR_LOG, A_ERR_ADDR_LO, A_ERR_ADDR_HI, A_ECC_INJECT};
    foreach (map[i]) reg_read(map[i]);
    check_outputs();
  endtask

  task automatic read_all_stats();
    for (int n = 0; n < NSTAT; n++) begin
      reg_read(A_STAT + 12'(8 * n));
      reg_read(A_STAT + 12'(8 * n + 4));
    end
  endtask

  // random event mixes
  function automatic imc_events_t random_stat_events();
    imc_events_t e;
    e = '0;
    e.rd_txn = 1'(tb_rand());
    e.wr_txn = 1'(tb_rand());
    e.line_read = 1'(tb_rand());
    e.line_write = 1'(tb_rand());
    e.partial_write = 1'(tb_rand());
    e.forward = 1'(tb_rand());
    e.comp_line = 1'(tb_rand());
    e.comp_size = 4'(tb_rand_range(0, 8));
    e.comp_bits = (e.comp_size >= 1 && e.comp_size <= 7)
                  ? 10'(tb_rand_range(64 * int'(e.comp_size) - 63, 64 * int'(e.comp_size)))
                  : (e.comp_size == 8 ? 10'd512 : 10'd0);
    e.comp_trk = WR_TRK_W'(tb_rand());
    e.line_placed = 1'(tb_rand());
    e.placed_trk = WR_TRK_W'(tb_rand());
    if (e.comp_line && e.placed_trk == e.comp_trk) e.placed_trk = e.placed_trk + 1'b1;
    e.page_mapped = 1'(tb_rand());
    e.page_unmapped = 1'(tb_rand()) && 1'(tb_rand());
    e.inflation = 1'(tb_rand());
    e.deferral = 1'(tb_rand());
    e.repack_done = 2'(tb_rand_range(0, 2));
    e.repack_abort = 2'(tb_rand_range(0, 2));
    // up to one hit or miss a bank in a cycle, where the events carry a count
    e.meta_hit = $bits(e.meta_hit)'(tb_rand_range(0, IMC_CFG.meta_banks));
    e.meta_miss = $bits(e.meta_miss)'(tb_rand_range(0, IMC_CFG.meta_banks));
    e.meta_fill = 1'(tb_rand());
    e.meta_writeback = 1'(tb_rand());
    e.rd_beat = 4'(tb_rand());
    e.wr_beat = 5'(tb_rand());
    e.rmw_rd_beat = 1'(tb_rand());
    e.ecc_corrected = 1'(tb_rand());
    e.ecc_uncorrected = 1'(tb_rand());
    e.mem_rd_err = 1'(tb_rand());
    e.mem_wr_err = 1'(tb_rand());
    e.chunk_alloc = 1'(tb_rand());
    e.chunk_free = 1'(tb_rand());
    return e;
  endfunction

  function automatic imc_events_t random_error_events(input int rate);
    imc_events_t e;
    e = '0;
    e.host_rd_err = (tb_rand_range(0, 99) < rate);
    e.host_rd_err_block = 32'(tb_rand());
    e.host_wr_err = (tb_rand_range(0, 99) < rate);
    e.host_wr_err_block = 32'(tb_rand());
    e.rmw_rd_err = (tb_rand_range(0, 99) < rate);
    e.rmw_rd_err_block = 32'(tb_rand());
    e.meta_fill_err = (tb_rand_range(0, 99) < rate);
    e.meta_fill_err_page = 27'(tb_rand());
    e.meta_wb_err = (tb_rand_range(0, 99) < rate);
    e.meta_wb_err_page = 27'(tb_rand());
    e.spill_err = (tb_rand_range(0, 99) < rate);
    e.spill_err_block = 32'(tb_rand());
    e.refill_err = (tb_rand_range(0, 99) < rate);
    e.refill_err_block = 32'(tb_rand());
    e.init_err = (tb_rand_range(0, 99) < rate);
    e.init_err_block = 32'(tb_rand());
    e.poison_page = (tb_rand_range(0, 99) < rate);
    e.poison_page_num = 27'(tb_rand());
    e.meta_fatal = (tb_rand_range(0, 99) < rate);
    e.meta_fatal_way = 12'(tb_rand());
    e.repack_rd_err = (tb_rand_range(0, 99) < rate);
    e.repack_rd_err_page = 27'(tb_rand());
    e.repack_wr_err = (tb_rand_range(0, 99) < rate);
    e.repack_wr_err_page = 27'(tb_rand());
    e.unreadable = (tb_rand_range(0, 99) < rate);
    e.unreadable_lines = 4'(tb_rand_range(1, 8));
    e.reclaim_done = (tb_rand_range(0, 99) < rate);
    e.cmd_lost = (tb_rand_range(0, 99) < rate);
    e.cmd_lost_count = 4'(tb_rand_range(0, 8));
    e.cmd_lost_page = 27'(tb_rand());
    e.alloc_lost = (tb_rand_range(0, 99) < rate);
    e.alloc_lost_count = 5'd16;
    return e;
  endfunction

  // page command unit stand-in
  initial begin
    cap_ev = '0;
    cmd_busy = 1'b0;
    go_seen = 0;
    forever begin
      @(negedge clk);
      if (cmd_go === 1'b1) begin
        go_seen++;
        check(cmd_kind === cmd_kind_e'(go_kind) && 32'(cmd_start) === go_page
              && 32'(cmd_count) === go_count,
              $sformatf("command %0d page %0h count %0h, expected %0d %0h %0h", cmd_kind,
                        cmd_start, cmd_count, go_kind, go_page, go_count));
        @(negedge clk);
        cmd_busy = 1'b1;
        if (cap_skip_early) begin
          cap_ev.cmd_skip = 1'b1;
          @(negedge clk);
          model_events(cap_ev);
          cap_ev = '0;
        end
        repeat (cap_hold) @(negedge clk);
        cap_ev.cmd_done = 1'b1;
        cap_ev.cmd_err = cap_err;
        cap_ev.cmd_skip = cap_skip_last;
        @(negedge clk);
        model_events(cap_ev);
        cap_ev = '0;
        cmd_busy = 1'b0;
        cap_active = 0;
      end
    end
  end

  // preload of one counter, to reach its upper half without 2^32 events; the jump is not a
  // step of the counter, so its checks are held off over it
  logic [47:0] preload_value;

  task automatic preload(input int n, input longint unsigned value);
    $assertoff(0, u_dut.u_stats);
    preload_value = value[47:0];
    case (n)
      0: begin
        force u_dut.u_stats.g_count[0].count_q = preload_value;
        release u_dut.u_stats.g_count[0].count_q;
      end
      6: begin
        force u_dut.u_stats.g_count[6].count_q = preload_value;
        release u_dut.u_stats.g_count[6].count_q;
      end
      10: begin
        force u_dut.u_stats.g_count[10].count_q = preload_value;
        release u_dut.u_stats.g_count[10].count_q;
      end
      29: begin
        force u_dut.u_stats.g_count[29].count_q = preload_value;
        release u_dut.u_stats.g_count[29].count_q;
      end
      default: $fatal(1, "no preload for counter %0d", n);
    endcase
    m_cnt[n] = value;
    @(negedge clk);
    @(negedge clk);
    $asserton(0, u_dut.u_stats);
  endtask

  logic [31:0] rdata;
  logic slverr;
  imc_events_t e;

  initial begin
    passed = 0;
    failed = 0;
    go_expected = 0;
    cap_hold = 8;
    cap_err = 0;
    cap_skip_early = 0;
    cap_skip_last = 0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    ev = '0;
    ecc_inject_done = 1'b0;
    init_busy = 1'b0;
    init_done = 1'b0;
    init_failed = 1'b0;
    host_open = 1'b0;
    free_count = '0;
    low_wm_hit = 1'b0;
    crit_wm_hit = 1'b0;
    model_reset();
    #1 rst_n = 1'b0;

    // a transfer whose access phase starts in reset waits for its end
    repeat (3) @(negedge clk);
    check(apb_pready === 1'b0 && irq === 1'b0, "PREADY and irq low in reset");
    apb_psel = 1'b1;
    apb_paddr = A_CRIT_WM;
    apb_pwrite = 1'b0;
    @(negedge clk);
    apb_penable = 1'b1;
    repeat (2) begin
      @(negedge clk);
      check(apb_pready === 1'b0, "access phase waits in reset");
    end
    rst_n = 1'b1;
    @(posedge clk);
    check(apb_pready === 1'b1 && apb_prdata === 32'd16,
          $sformatf("first transfer after reset: ready %b data %08h", apb_pready, apb_prdata));
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    @(negedge clk);

    // reset values, the whole address space
    read_all_regs();
    read_all_stats();
    for (int a = 0; a < 4096; a += 4) begin
      if ((a >= 12'h074 && a < 12'h100) || a >= 12'h1F0 || a == 12'h00C || a == 12'h03C
          || a == 12'h058 || a == 12'h05C || a == 12'h06C) begin
        if (tb_rand_range(0, 7) == 0) reg_read(12'(a));
      end
    end
    reg_read(12'hFFC);
    reg_read(12'h1F0);
    reg_read(12'h1F4);

    // read and write with byte strobes while disabled
    repeat (400) begin
      logic [11:0] addr;
      addr = WRITABLE[tb_rand_range(0, 16)];
      reg_write(addr, tb_rand(), 4'(tb_rand()));
      reg_read(addr);
    end
    read_all_regs();
    reg_write(A_CMD, 32'h0000_0002, 4'h1);
    reg_read(A_CMD);
    reg_write(A_CMD, 32'h0000_0001, 4'h2);
    reg_read(A_CMD);

    // statistics under random events
    for (int round = 0; round < 6; round++) begin
      repeat (tb_rand_range(50, 400)) pulse(random_stat_events());
      idle(4);
      read_all_stats();
    end

    // counter upper half, snapshot and wrap
    preload(6, 48'h0000_FFFF_FFC0);
    preload(0, 48'h1234_FFFF_FFFE);
    preload(10, 48'h0000_0000_0001);
    preload(29, 48'hFFFF_FFFF_FFFC);
    idle(2);
    reg_read(A_STAT + 12'(8 * 6));
    e = '0;
    e.comp_line = 1'b1;
    e.comp_trk = 6'd5;
    e.comp_size = 4'd8;
    pulse(e);
    e = '0;
    e.line_placed = 1'b1;
    e.placed_trk = 6'd5;
    repeat (3) pulse(e);
    idle(4);
    reg_read(A_STAT + 12'(8 * 6 + 4));
    reg_read(A_STAT + 12'(8 * 0 + 4));
    reg_read(A_STAT + 12'(8 * 6));
    reg_read(A_STAT + 12'(8 * 6 + 4));
    e = '0;
    e.rd_txn = 1'b1;
    e.unreadable = 1'b1;
    e.unreadable_lines = 4'd8;
    e.page_unmapped = 1'b1;
    pulse(e);
    idle(4);
    m_irq = '0;
    reg_write(A_IRQ_STATUS, 32'h7FF);
    m_log_valid = 0;
    m_log_kind = 0;
    m_log_over = 0;
    m_log_count = 0;
    m_log_addr = 0;
    reg_write(A_ERR_LOG, 32'h100);
    repeat (2) pulse(e);
    idle(4);
    foreach (m_cnt[n]) begin
      if (n == 0 || n == 10 || n == 29) begin
        reg_read(A_STAT + 12'(8 * n));
        reg_read(A_STAT + 12'(8 * n + 4));
      end
    end
    reg_read(A_STAT + 12'(8 * 0 + 4));

    // interrupts while some causes are enabled
    reg_write(A_IRQ_ENABLE, 32'h7FF);
    m_irq = '0;
    reg_write(A_IRQ_STATUS, 32'hFFFF_FFFF);
    repeat (300) begin
      pulse(random_error_events(4));
      if (tb_rand_range(0, 9) == 0) begin
        idle(4);
        reg_read(A_IRQ_STATUS);
        reg_write(A_IRQ_STATUS, tb_rand(), 4'(tb_rand()));
        reg_write(A_IRQ_ENABLE, tb_rand(), 4'(tb_rand()));
      end
    end
    idle(4);
    read_all_regs();

    // set wins over clear
    e = '0;
    e.host_wr_err = 1'b1;
    e.meta_wb_err = 1'b1;
    reg_write(A_IRQ_ENABLE, 32'h7FF);
    reg_write(A_IRQ_STATUS, 32'h7FF, 4'hF, e);
    idle(4);
    reg_read(A_IRQ_STATUS);
    reg_write(A_IRQ_STATUS, 32'h7FF);
    reg_read(A_IRQ_STATUS);
    check(irq === 1'b0, "irq low with no cause pending");

    // error log kinds one by one, then overflow and saturation
    for (int k = 1; k <= 14; k++) begin
      reg_write(A_ERR_LOG, 32'h100);
      idle(2);
      e = random_error_events(0);
      e.host_rd_err_block = 32'(tb_rand());
      case (k)
        1: e.host_rd_err = 1;
        2: e.host_wr_err = 1;
        3: e.rmw_rd_err = 1;
        4: e.meta_fill_err = 1;
        5: e.meta_wb_err = 1;
        6: e.spill_err = 1;
        7: e.refill_err = 1;
        8: e.init_err = 1;
        9: e.poison_page = 1;
        10: e.meta_fatal = 1;
        11: e.repack_rd_err = 1;
        12: e.repack_wr_err = 1;
        13: begin e.cmd_lost = 1; e.cmd_lost_count = 4'd3; end
        default: e.unreadable = 1;
      endcase
      pulse(e);
      idle(4);
      reg_read(A_ERR_LOG);
      reg_read(A_ERR_ADDR_LO);
      reg_read(A_ERR_ADDR_HI);
      reg_read(A_LOST_CHUNKS);
      reg_read(A_STATUS);
    end
    reg_write(A_ERR_LOG, 32'h100);
    repeat (200) pulse(random_error_events(20));
    idle(4);
    read_all_regs();
    repeat (5000) pulse(random_error_events(100));
    idle(4);
    reg_read(A_ERR_LOG);
    reg_read(A_LOST_CHUNKS);
    reg_write(A_ERR_LOG, 32'h100, 4'h1);
    reg_read(A_ERR_LOG);
    reg_write(A_ERR_LOG, 32'h100, 4'h2);
    reg_read(A_ERR_LOG);
    reg_read(A_ERR_ADDR_LO);

    // a clear in the cycle of an error keeps the error
    e = '0;
    e.refill_err = 1'b1;
    e.refill_err_block = 32'hDEAD_BEEF;
    reg_write(A_ERR_LOG, 32'h100, 4'hF, e);
    idle(4);
    reg_read(A_ERR_LOG);
    reg_read(A_ERR_ADDR_LO);
    reg_read(A_ERR_ADDR_HI);

    // metadata error injection
    reg_write(A_ECC_INJECT, 32'h0125_0237);
    reg_read(A_ECC_INJECT);
    check_outputs();
    ecc_inject_done = 1'b1;
    m_inject[0] = 1'b0;
    @(negedge clk);
    ecc_inject_done = 1'b0;
    reg_read(A_ECC_INJECT);
    check_outputs();
    reg_write(A_ECC_INJECT, 32'h0000_0001, 4'h1);
    check_outputs();

    // watermarks and status
    free_count = 30'h2ABC_DEF1;
    set_status(0, 0, 0, 0, 1, 1);
    reg_read(A_STATUS);
    reg_read(A_IRQ_STATUS);
    reg_read(A_FREE_COUNT);
    set_status(0, 1, 0, 1, 1, 0);
    reg_read(A_STATUS);
    reg_read(A_IRQ_STATUS);
    m_irq[C_LOW] = 0;
    reg_write(A_IRQ_STATUS, 32'h1);
    set_status(0, 1, 0, 1, 1, 1);
    set_status(0, 1, 0, 1, 1, 1);
    reg_read(A_IRQ_STATUS);
    reg_read(A_STATUS);
    reg_write(A_IRQ_STATUS, 32'h3);
    set_status(0, 1, 0, 1, 0, 0);
    set_status(0, 1, 0, 1, 1, 0);
    reg_read(A_IRQ_STATUS);
    reg_read(A_STATUS);
    set_status(0, 0, 1, 0, 0, 0);
    reg_read(A_IRQ_STATUS);
    reg_read(A_STATUS);
    set_status(0, 0, 0, 0, 0, 0);

    // enable: initialization shows at once, and the locked registers refuse writes
    reg_write(A_HOST_PAGES, 32'd1000);
    reg_write(A_CTRL, 32'h1);
    reg_read(A_STATUS);
    init_busy = 1'b1;
    reg_read(A_STATUS);
    reg_read(A_CTRL);
    for (int i = 0; i < 9; i++) begin
      reg_write(LOCKED_ADDR[i], tb_rand(), 4'(tb_rand()));
      reg_read(LOCKED_ADDR[i]);
    end
    reg_write(A_CTRL, 32'h0);
    reg_read(A_CTRL);
    check_outputs();
    set_status(0, 1, 0, 1, 0, 0);

    // page commands
    reg_write(A_IRQ_STATUS, 32'h7FF);
    reg_write(A_CMD_PAGE, 32'd10);
    reg_write(A_CMD_COUNT, 32'd5);
    cap_hold = 12;
    reg_write(A_CMD, 32'h8000_0001);
    reg_read(A_CMD_STATUS);
    reg_write(A_CMD_PAGE, 32'd700);
    reg_write(A_CMD, 32'h8000_0002);
    reg_read(A_CMD);
    idle(20);
    reg_read(A_CMD_STATUS);
    reg_read(A_IRQ_STATUS);
    reg_write(A_CMD_STATUS, 32'hE);
    reg_read(A_CMD_STATUS);

    // rejected: reserved kind, no pages, beyond the host size
    reg_write(A_CMD, 32'h8000_0003);
    reg_read(A_CMD_STATUS);
    reg_write(A_CMD_STATUS, 32'hE);
    reg_write(A_CMD_COUNT, 32'd0);
    reg_write(A_CMD, 32'h8000_0000);
    reg_read(A_CMD_STATUS);
    reg_write(A_CMD_STATUS, 32'hE);
    reg_write(A_CMD_COUNT, 32'd301);
    reg_write(A_CMD, 32'h8000_0000);
    reg_read(A_CMD_STATUS);
    reg_write(A_CMD_STATUS, 32'hE);
    reg_write(A_CMD_COUNT, 32'd300);
    cap_err = 1;
    reg_write(A_CMD, 32'h8000_0000);
    idle(20);
    reg_read(A_CMD_STATUS);
    reg_read(A_IRQ_STATUS);
    reg_write(A_CMD_STATUS, 32'h4, 4'h1);
    reg_read(A_CMD_STATUS);
    reg_write(A_CMD_STATUS, 32'hE, 4'h2);
    reg_read(A_CMD_STATUS);
    cap_err = 0;

    // GO without the strobe of its lane, and GO while the host port is closed
    reg_write(A_CMD, 32'h8000_0001, 4'h1);
    reg_read(A_CMD_STATUS);
    set_status(0, 1, 0, 0, 0, 0);
    reg_write(A_CMD, 32'h8000_0002);
    reg_read(A_CMD);
    set_status(0, 1, 0, 1, 0, 0);

    // random commands and parameter writes
    repeat (60) begin
      cap_hold = tb_rand_range(1, 6);
      cap_err = 1'(tb_rand());
      cap_skip_early = 1'(tb_rand());
      cap_skip_last = 1'(tb_rand());
      reg_write(A_CMD_PAGE, tb_rand_range(0, 1100));
      reg_write(A_CMD_COUNT, tb_rand_range(0, 40));
      reg_write(A_CMD, {1'b1, 29'(tb_rand()), 2'(tb_rand())}, 4'(tb_rand()) | 4'h8);
      repeat (tb_rand_range(0, 3)) reg_write(A_CMD, {1'b1, 31'(tb_rand())});
      idle(12);
      reg_read(A_CMD_STATUS);
      reg_write(A_CMD_STATUS, tb_rand_range(0, 1) ? 32'h1E : 32'hE);
    end
    cap_skip_early = 0;
    cap_skip_last = 0;
    idle(4);
    check(go_seen == go_expected,
          $sformatf("%0d command starts, expected %0d", go_seen, go_expected));
    read_all_regs();
    read_all_stats();

    // a last random mix of everything
    repeat (2000) begin
      case (tb_rand_range(0, 5))
        0: pulse(random_stat_events());
        1: pulse(random_error_events(10));
        2: begin idle(4); reg_read(12'h100 + 12'(8 * tb_rand_range(0, 29))); end
        3: begin idle(4); reg_read(12'h104); end
        4: begin idle(4); reg_write(A_IRQ_STATUS, tb_rand()); end
        default: begin idle(4); reg_read(A_ERR_LOG); end
      endcase
    end
    idle(4);
    read_all_regs();
    read_all_stats();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "csr unit test failed");
    $finish;
  end

endmodule

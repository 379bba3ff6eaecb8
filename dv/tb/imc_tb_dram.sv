module imc_tb_dram
  import imc_pkg::*;
  import imc_tb_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  input  logic [AXI_ID_W-1:0]   m_axi_awid,
  input  logic [MEM_ADDR_W-1:0] m_axi_awaddr,
  input  logic [7:0]            m_axi_awlen,
  input  logic [2:0]            m_axi_awsize,
  input  logic [1:0]            m_axi_awburst,
  input  logic                  m_axi_awvalid,
  output logic                  m_axi_awready,
  input  logic [DATA_W-1:0]     m_axi_wdata,
  input  logic [STRB_W-1:0]     m_axi_wstrb,
  input  logic                  m_axi_wlast,
  input  logic                  m_axi_wvalid,
  output logic                  m_axi_wready,
  output logic [AXI_ID_W-1:0]   m_axi_bid,
  output logic [1:0]            m_axi_bresp,
  output logic                  m_axi_bvalid,
  input  logic                  m_axi_bready,
  input  logic [AXI_ID_W-1:0]   m_axi_arid,
  input  logic [MEM_ADDR_W-1:0] m_axi_araddr,
  input  logic [7:0]            m_axi_arlen,
  input  logic [2:0]            m_axi_arsize,
  input  logic [1:0]            m_axi_arburst,
  input  logic                  m_axi_arvalid,
  output logic                  m_axi_arready,
  output logic [AXI_ID_W-1:0]   m_axi_rid,
  output logic [DATA_W-1:0]     m_axi_rdata,
  output logic [1:0]            m_axi_rresp,
  output logic                  m_axi_rlast,
  output logic                  m_axi_ruser,
  output logic                  m_axi_rvalid,
  input  logic                  m_axi_rready,

  output logic [31:0]           rd_errors,
  output logic [31:0]           rd_poisons,
  output logic [31:0]           wr_errors
);

  // regions by block address
  localparam int unsigned REGIONS = 4;
  localparam int unsigned REG_META = 0;
  localparam int unsigned REG_STACK = 1;
  localparam int unsigned REG_POOL = 2;
  localparam int unsigned REG_OTHER = 3;

  // injection kinds
  localparam int unsigned INJ_RD_SLVERR = 0;
  localparam int unsigned INJ_RD_POISON = 1;
  localparam int unsigned INJ_WR_SLVERR = 2;

  typedef struct packed {
    logic [7:0] id;
    logic [63:0] block;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic poison;
    longint unsigned due;
    longint unsigned t_accept;
  } rd_pend_t;

  typedef struct packed {
    logic [7:0] id;
    logic [63:0] block;
  } aw_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [MEM_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } addr_beat_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic last;
  } w_t;

  typedef struct packed {
    logic [7:0] id;
    logic [63:0] block;
    logic [1:0] resp;
    longint unsigned due;
  } b_pend_t;

  typedef struct {
    int unsigned kind;
    u64_t lo;
    u64_t hi;
    int count;
    int unsigned per_mille;
  } rule_t;

  // settings
  int unsigned lat_min = 60;
  int unsigned lat_max = 120;
  int unsigned wlat_min = 20;
  int unsigned wlat_max = 60;
  int unsigned ar_ready_rate = 100;
  int unsigned aw_ready_rate = 100;
  int unsigned w_ready_rate = 100;
  int unsigned r_valid_rate = 100;
  int unsigned b_valid_rate = 100;
  int unsigned window = 32;
  bit order_check = 1;
  bit garbage_fill = 0;
  // B of a write to a block in [b_hold_lo, b_hold_hi) waits until the range is emptied
  u64_t b_hold_lo = 0;
  u64_t b_hold_hi = 0;
  // a read of a block listed here is due this many cycles after its AR, whatever lat_min and
  // lat_max say
  int unsigned block_latency[u64_t];
  u64_t region_lo[REGIONS];
  u64_t region_hi[REGIONS];

  // state
  line_t mem[u64_t];
  rd_pend_t rd_pend[$];
  aw_t aw_q[$];
  w_t w_q[$];
  b_pend_t b_pend[$];
  int rd_out[u64_t];
  int wr_out[u64_t];
  bit rd_id_busy[IDS];
  bit wr_id_busy[IDS];
  rule_t rules[$];
  bit meta_seen[u64_t];

  // latencies, response order, ready rates and injected errors draw from this stream alone
  u64_t rand_state;

  initial begin
    rand_state = tb_rand_start(STREAM_DRAM);
  end

  // write beats per block, counted while log_writes is set
  bit log_writes;
  int unsigned block_writes[u64_t];

  // counters
  longint unsigned cycle;
  int unsigned errors;
  longint unsigned rd_beats[REGIONS];
  longint unsigned wr_beats[REGIONS];
  longint unsigned meta_written;
  longint unsigned meta_entries;
  longint unsigned last_rd_latency;
  longint unsigned last_rd_block;
  longint unsigned reads_total;
  longint unsigned writes_total;
  longint unsigned cover_out_of_order;
  longint unsigned cover_stall[5];
  int unsigned rd_err_count;
  int unsigned rd_poison_count;
  int unsigned wr_err_count;

  assign rd_errors = rd_err_count;
  assign rd_poisons = rd_poison_count;
  assign wr_errors = wr_err_count;

  function automatic void fail(input string text);
    errors++;
    $error("dram: %s (cycle %0d)", text, cycle);
  endfunction

  function automatic void set_region(input int unsigned region, input u64_t lo_byte,
                                     input u64_t bytes);
    region_lo[region] = lo_byte >> 6;
    region_hi[region] = (lo_byte + bytes) >> 6;
  endfunction

  function automatic int unsigned region_of(input u64_t block);
    for (int unsigned r = 0; r < REG_OTHER; r++) begin
      if (block >= region_lo[r] && block < region_hi[r]) begin
        return r;
      end
    end
    return REG_OTHER;
  endfunction

  function automatic void clear_counters();
    for (int r = 0; r < REGIONS; r++) begin
      rd_beats[r] = 0;
      wr_beats[r] = 0;
    end
    reads_total = 0;
    writes_total = 0;
  endfunction

  // unwritten blocks read as zero, or as a fixed pattern of their address
  function automatic line_t read_block(input u64_t block);
    line_t data;
    if (mem.exists(block)) begin
      return mem[block];
    end
    if (!garbage_fill) begin
      return '0;
    end
    for (int w = 0; w < 8; w++) begin
      data[64*w+:64] = (block * 64'h9e3779b97f4a7c15) ^ (64'(w) * 64'hc2b2ae3d27d4eb4f);
    end
    return data;
  endfunction

  function automatic void write_block(input u64_t block, input line_t data, input strb_t strb);
    line_t old_data;
    old_data = read_block(block);
    for (int b = 0; b < STRB_W; b++) begin
      if (strb[b]) begin
        old_data[8*b+:8] = data[8*b+:8];
      end
    end
    mem[block] = old_data;
  endfunction

  function automatic line_t peek(input u64_t block);
    return read_block(block);
  endfunction

  function automatic void poke(input u64_t block, input line_t data);
    mem[block] = data;
  endfunction

  // error injection: kind, block range, count (negative for no limit), rate in 1/1000
  function automatic void inject(input int unsigned kind, input u64_t lo, input u64_t hi,
                                 input int count, input int unsigned per_mille);
    rule_t rule;
    rule.kind = kind;
    rule.lo = lo;
    rule.hi = hi;
    rule.count = count;
    rule.per_mille = per_mille;
    rules.push_back(rule);
  endfunction

  function automatic void inject_region(input int unsigned kind, input int unsigned region,
                                        input int count, input int unsigned per_mille);
    inject(kind, region_lo[region], region_hi[region], count, per_mille);
  endfunction

  function automatic void clear_rules();
    rules.delete();
  endfunction

  function automatic int unsigned injected(input int unsigned kind, input u64_t block);
    for (int i = 0; i < rules.size(); i++) begin
      if (rules[i].kind == kind && block >= rules[i].lo && block < rules[i].hi &&
          rules[i].count != 0 && tb_rand_next_range(rand_state, 999) < rules[i].per_mille) begin
        if (rules[i].count > 0) begin
          rules[i].count--;
        end
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void take_ar(input addr_beat_t ar);
    rd_pend_t entry;
    u64_t block;
    if (ar.len != 0 || ar.size != 3'd6 || ar.burst != BURST_INCR ||
        ar.addr[5:0] != 0) begin
      fail($sformatf("AR 0x%0h len %0d size %0d burst %0d is not one 64-byte beat",
                     ar.addr, ar.len, ar.size, ar.burst));
    end
    if (rd_id_busy[ar.id]) begin
      fail($sformatf("AR ID 0x%0h reused while outstanding", ar.id));
    end
    rd_id_busy[ar.id] = 1;
    block = u64_t'(ar.addr >> 6);
    if (order_check && wr_out.exists(block)) begin
      fail($sformatf("read of block 0x%0h while a write to it is outstanding", block));
    end
    entry = '0;
    entry.id = ar.id;
    entry.block = block;
    entry.data = read_block(block);
    entry.resp = RESP_OKAY;
    if (injected(INJ_RD_POISON, block) != 0) begin
      entry.poison = 1;
      entry.resp = RESP_SLVERR;
      entry.data = ~entry.data;
    end else if (injected(INJ_RD_SLVERR, block) != 0) begin
      entry.resp = RESP_SLVERR;
      entry.data = ~entry.data;
    end
    entry.t_accept = cycle;
    entry.due = cycle + tb_rand_next_range(rand_state, lat_max, lat_min);
    if (block_latency.exists(block)) begin
      entry.due = cycle + block_latency[block];
    end
    rd_pend.push_back(entry);
    if (rd_out.exists(block)) begin
      rd_out[block]++;
    end else begin
      rd_out[block] = 1;
    end
    rd_beats[region_of(block)]++;
    reads_total++;
  endfunction

  function automatic void take_aw(input addr_beat_t aw);
    aw_t entry;
    if (aw.len != 0 || aw.size != 3'd6 || aw.burst != BURST_INCR ||
        aw.addr[5:0] != 0) begin
      fail($sformatf("AW 0x%0h len %0d size %0d burst %0d is not one 64-byte beat",
                     aw.addr, aw.len, aw.size, aw.burst));
    end
    if (wr_id_busy[aw.id]) begin
      fail($sformatf("AW ID 0x%0h reused while outstanding", aw.id));
    end
    wr_id_busy[aw.id] = 1;
    entry.id = aw.id;
    entry.block = u64_t'(aw.addr >> 6);
    aw_q.push_back(entry);
  endfunction

  function automatic void pair_write();
    aw_t aw;
    w_t w;
    b_pend_t entry;
    aw = aw_q.pop_front();
    w = w_q.pop_front();
    if (!w.last) begin
      fail("WLAST clear on a single-beat write");
    end
    if (order_check && rd_out.exists(aw.block)) begin
      fail($sformatf("write of block 0x%0h while a read of it is outstanding", aw.block));
    end
    if (order_check && wr_out.exists(aw.block)) begin
      fail($sformatf("write of block 0x%0h while another write to it is outstanding", aw.block));
    end
    if (log_writes) begin
      block_writes[aw.block]++;
    end
    entry.id = aw.id;
    entry.block = aw.block;
    entry.resp = RESP_OKAY;
    entry.due = cycle + tb_rand_next_range(rand_state, wlat_max, wlat_min);
    if (injected(INJ_WR_SLVERR, aw.block) != 0) begin
      entry.resp = RESP_SLVERR;
    end else begin
      write_block(aw.block, w.data, w.strb);
    end
    b_pend.push_back(entry);
    if (wr_out.exists(aw.block)) begin
      wr_out[aw.block]++;
    end else begin
      wr_out[aw.block] = 1;
    end
    wr_beats[region_of(aw.block)]++;
    writes_total++;
  endfunction

  // a due response, at random among the oldest few, never passing an older one of its ID
  function automatic int pick_read();
    int chosen;
    int seen;
    bit blocked;
    chosen = -1;
    seen = 0;
    for (int i = 0; i < rd_pend.size() && i < window; i++) begin
      if (rd_pend[i].due <= cycle) begin
        blocked = 0;
        for (int j = 0; j < i; j++) begin
          if (rd_pend[j].id == rd_pend[i].id) begin
            blocked = 1;
          end
        end
        if (!blocked) begin
          seen++;
          if (tb_rand_next_range(rand_state, seen - 1) == 0) begin
            chosen = i;
          end
        end
      end
    end
    return chosen;
  endfunction

  function automatic int pick_write();
    int chosen;
    int seen;
    chosen = -1;
    seen = 0;
    for (int i = 0; i < b_pend.size() && i < window; i++) begin
      if (b_pend[i].due <= cycle &&
          !(b_pend[i].block >= b_hold_lo && b_pend[i].block < b_hold_hi)) begin
        seen++;
        if (tb_rand_next_range(rand_state, seen - 1) == 0) begin
          chosen = i;
        end
      end
    end
    return chosen;
  endfunction

  function automatic void drop_all();
    rd_pend.delete();
    aw_q.delete();
    w_q.delete();
    b_pend.delete();
    rd_out.delete();
    wr_out.delete();
    meta_seen.delete();
    meta_entries = 0;
    for (int i = 0; i < IDS; i++) begin
      rd_id_busy[i] = 0;
      wr_id_busy[i] = 0;
    end
  endfunction

  rd_pend_t r_cur;
  b_pend_t b_cur;
  bit r_busy;
  bit b_busy;
  int pick;

  // handshakes and stalls seen on the last rising edge
  bit running = 0;
  bit ar_taken = 0;
  bit aw_taken = 0;
  bit w_taken = 0;
  bit r_taken = 0;
  bit b_taken = 0;
  bit [4:0] stalled = '0;
  addr_beat_t ar_beat;
  addr_beat_t aw_beat;
  w_t w_beat;

  function automatic void take_handshakes();
    if (ar_taken) begin
      take_ar(ar_beat);
    end
    if (aw_taken) begin
      take_aw(aw_beat);
    end
    if (w_taken) begin
      w_q.push_back(w_beat);
    end
    while (aw_q.size() != 0 && w_q.size() != 0) begin
      pair_write();
    end

    // read data
    if (r_taken) begin
      last_rd_latency = cycle - r_cur.t_accept;
      last_rd_block = r_cur.block;
      rd_id_busy[r_cur.id] = 0;
      rd_out[r_cur.block]--;
      if (rd_out[r_cur.block] == 0) begin
        rd_out.delete(r_cur.block);
      end
      if (r_cur.resp != RESP_OKAY) begin
        rd_err_count++;
      end
      if (r_cur.poison) begin
        rd_poison_count++;
      end
      r_busy = 0;
    end

    // write responses
    if (b_taken) begin
      wr_id_busy[b_cur.id] = 0;
      wr_out[b_cur.block]--;
      if (wr_out[b_cur.block] == 0) begin
        wr_out.delete(b_cur.block);
      end
      if (b_cur.resp != RESP_OKAY) begin
        wr_err_count++;
      end else if (region_of(b_cur.block) == REG_META && !meta_seen.exists(b_cur.block)) begin
        meta_seen[b_cur.block] = 1;
        meta_entries++;
      end
      b_busy = 0;
    end

    for (int port = 0; port < 5; port++) begin
      if (stalled[port]) begin
        cover_stall[port]++;
      end
    end
    if (stalled[3]) begin
      fail("R beat held: the block keeps RREADY high once out of reset");
    end
    if (stalled[4]) begin
      fail("B beat held: the block keeps BREADY high once out of reset");
    end

    ar_taken = 0;
    aw_taken = 0;
    w_taken = 0;
    r_taken = 0;
    b_taken = 0;
    stalled = '0;
  endfunction

  // The test thread changes the settings, rules and memory and reads the counters at rising
  // edges, so the handshakes sampled there are applied, and the next responses and readies
  // drawn, on the falling edge. The simulators order the processes of one time step
  // differently, and work done on the rising edge would see or miss a change of that edge
  // depending on that order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // a reset asserted on a falling edge may come before or after that edge's work, so the
      // handshakes still pending are applied here and the stream starts again
      take_handshakes();
      drop_all();
      running = 0;
      r_busy = 0;
      b_busy = 0;
      r_cur = '0;
      b_cur = '0;
      rand_state = tb_rand_start(STREAM_DRAM);
      meta_written <= 0;
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_bvalid <= 1'b0;
    end else begin
      running = 1;
      cycle++;
      ar_taken = m_axi_arvalid && m_axi_arready;
      aw_taken = m_axi_awvalid && m_axi_awready;
      w_taken = m_axi_wvalid && m_axi_wready;
      r_taken = m_axi_rvalid && m_axi_rready;
      b_taken = m_axi_bvalid && m_axi_bready;
      ar_beat = '{id: m_axi_arid, addr: m_axi_araddr, len: m_axi_arlen, size: m_axi_arsize,
                  burst: m_axi_arburst};
      aw_beat = '{id: m_axi_awid, addr: m_axi_awaddr, len: m_axi_awlen, size: m_axi_awsize,
                  burst: m_axi_awburst};
      w_beat = '{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast};
      stalled = {m_axi_bvalid && !m_axi_bready, m_axi_rvalid && !m_axi_rready,
                 m_axi_wvalid && !m_axi_wready, m_axi_awvalid && !m_axi_awready,
                 m_axi_arvalid && !m_axi_arready};
    end
  end

  always @(negedge clk) begin
    if (running && rst_n) begin
      take_handshakes();

      // next responses
      if (!r_busy && tb_rand_next_range(rand_state, 99) < r_valid_rate) begin
        pick = pick_read();
        if (pick > 0) begin
          cover_out_of_order++;
        end
        if (pick >= 0) begin
          r_cur = rd_pend[pick];
          rd_pend.delete(pick);
          r_busy = 1;
        end
      end
      if (!b_busy && tb_rand_next_range(rand_state, 99) < b_valid_rate) begin
        pick = pick_write();
        if (pick >= 0) begin
          b_cur = b_pend[pick];
          b_pend.delete(pick);
          b_busy = 1;
        end
      end

      // a test may wait on this count and then push host requests, so it changes after the
      // host model has drawn on this edge
      meta_written <= meta_entries;
      m_axi_rvalid <= r_busy;
      m_axi_rid <= r_cur.id;
      m_axi_rdata <= r_cur.data;
      m_axi_rresp <= r_cur.resp;
      m_axi_ruser <= r_cur.poison;
      m_axi_rlast <= 1'b1;
      m_axi_bvalid <= b_busy;
      m_axi_bid <= b_cur.id;
      m_axi_bresp <= b_cur.resp;
      m_axi_arready <= (tb_rand_next_range(rand_state, 99) < ar_ready_rate);
      m_axi_awready <= (tb_rand_next_range(rand_state, 99) < aw_ready_rate);
      m_axi_wready <= (tb_rand_next_range(rand_state, 99) < w_ready_rate);
    end
  end

endmodule

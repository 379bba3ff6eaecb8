module imc_tb_host
  import imc_pkg::*;
  import imc_tb_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  output logic [AXI_ID_W-1:0]    s_axi_awid,
  output logic [HOST_ADDR_W-1:0] s_axi_awaddr,
  output logic [7:0]             s_axi_awlen,
  output logic [2:0]             s_axi_awsize,
  output logic [1:0]             s_axi_awburst,
  output logic                   s_axi_awvalid,
  input  logic                   s_axi_awready,
  output logic [DATA_W-1:0]      s_axi_wdata,
  output logic [STRB_W-1:0]      s_axi_wstrb,
  output logic                   s_axi_wlast,
  output logic                   s_axi_wvalid,
  input  logic                   s_axi_wready,
  input  logic [AXI_ID_W-1:0]    s_axi_bid,
  input  logic [1:0]             s_axi_bresp,
  input  logic                   s_axi_bvalid,
  output logic                   s_axi_bready,
  output logic [AXI_ID_W-1:0]    s_axi_arid,
  output logic [HOST_ADDR_W-1:0] s_axi_araddr,
  output logic [7:0]             s_axi_arlen,
  output logic [2:0]             s_axi_arsize,
  output logic [1:0]             s_axi_arburst,
  output logic                   s_axi_arvalid,
  input  logic                   s_axi_arready,
  input  logic [AXI_ID_W-1:0]    s_axi_rid,
  input  logic [DATA_W-1:0]      s_axi_rdata,
  input  logic [1:0]             s_axi_rresp,
  input  logic                   s_axi_ruser,
  input  logic                   s_axi_rlast,
  input  logic                   s_axi_rvalid,
  output logic                   s_axi_rready,

  // page commands accepted this cycle
  input  logic                   cmd_fire,
  input  logic [63:0]            cmd_page,
  input  logic [63:0]            cmd_pages,

  // read errors the memory model has delivered so far
  input  logic [31:0]            mem_rd_errors,
  input  logic [31:0]            mem_rd_poisons,
  input  logic [31:0]            mem_wr_errors,

  // host port may accept
  input  logic                   ports_open
);

  typedef struct packed {
    logic [MAX_BEATS-1:0][DATA_W-1:0] data;
    logic [MAX_BEATS-1:0] check;
    logic [MAX_BEATS-1:0] multi;
    logic [MAX_BEATS-1:0] settles;
    logic [MAX_BEATS-1:0][31:0] writes;
    longint unsigned key;
    logic [MAX_BEATS-1:0][1:0] resp;
    logic [MAX_BEATS-1:0][63:0] line;
    int unsigned beats;
    int unsigned next;
    longint unsigned t_accept;
    int unsigned errors_at_accept;
    int unsigned poisons_at_accept;
  } rd_exp_t;

  typedef struct packed {
    logic [1:0] resp;
    logic [MAX_BEATS-1:0][63:0] line;
    logic [MAX_BEATS-1:0] applied;
    longint unsigned seq;
    int unsigned beats;
    longint unsigned t_accept;
    int unsigned errors_at_accept;
  } wr_exp_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic last;
    logic apply;
    logic [63:0] line;
    logic [7:0] id;
    longint unsigned seq;
  } w_beat_t;

  // settings
  int unsigned ar_rate = 100;
  int unsigned aw_rate = 100;
  int unsigned w_rate = 100;
  int unsigned r_ready_rate = 100;
  int unsigned b_ready_rate = 100;
  int unsigned bound = 20000;
  bit allow_mem_errors = 0;
  bit verbose = 0;

  // poisoned pages: every read beat and every write burst of them gets SLVERR
  bit poisoned_pages[u64_t];

  // queues
  host_txn_t rd_q[$];
  host_txn_t wr_q[$];
  w_beat_t w_q[$];
  rd_exp_t rd_exp[IDS][$];
  imc_ref_model_pkg::line_set rd_alts[u64_t];
  longint unsigned rd_key;
  wr_exp_t wr_exp[IDS][$];

  host_txn_t ar_cur;
  host_txn_t aw_cur;
  w_beat_t w_cur;
  bit ar_busy;
  bit aw_busy;
  bit w_busy;

  // counters
  longint unsigned cycle;
  longint unsigned aw_seq;
  longint unsigned wlast_seq;
  int unsigned errors;
  int unsigned reads_out;
  int unsigned writes_out;
  int unsigned reads_finished;
  int unsigned writes_finished;
  longint unsigned r_beats;
  longint unsigned w_beats;
  longint unsigned ar_count;
  longint unsigned aw_count;
  longint unsigned rd_done;
  longint unsigned wr_done;
  longint unsigned data_checks;
  longint unsigned slverr_beats;
  longint unsigned decerr_beats;
  longint unsigned poison_beats;
  longint unsigned b_slverr;
  longint unsigned b_decerr;
  longint unsigned first_r_cycle;
  longint unsigned last_r_cycle;
  longint unsigned first_ar_cycle;
  longint unsigned last_ar_latency;
  longint unsigned last_w_cycle;
  longint unsigned first_w_cycle;
  longint unsigned latency_sum;
  longint unsigned latency_count;
  longint unsigned latency_max;

  // cover counts
  longint unsigned cover_size[9];
  longint unsigned cover_same_cycle;
  longint unsigned cover_partial;
  longint unsigned cover_burst[4];
  longint unsigned cover_refused;
  longint unsigned cover_multi;
  longint unsigned cover_r_stall;
  longint unsigned cover_b_stall;

  // issue

  task automatic push_read(input logic [7:0] id, input logic [HOST_ADDR_W-1:0] addr,
                           input int unsigned len, input int unsigned size = 6,
                           input logic [1:0] burst = BURST_INCR);
    host_txn_t txn;
    txn = '0;
    txn.write = 0;
    txn.id = id;
    txn.addr = addr;
    txn.len = 8'(len);
    txn.size = 3'(size);
    txn.burst = burst;
    rd_q.push_back(txn);
    reads_out++;
  endtask

  task automatic push_write(input logic [7:0] id, input logic [HOST_ADDR_W-1:0] addr,
                            input int unsigned len,
                            input logic [MAX_BEATS-1:0][DATA_W-1:0] data,
                            input logic [MAX_BEATS-1:0][STRB_W-1:0] strb,
                            input int unsigned size = 6, input logic [1:0] burst = BURST_INCR);
    host_txn_t txn;
    txn = '0;
    txn.write = 1;
    txn.id = id;
    txn.addr = addr;
    txn.len = 8'(len);
    txn.size = 3'(size);
    txn.burst = burst;
    txn.data = data;
    txn.strb = strb;
    wr_q.push_back(txn);
    writes_out++;
  endtask

  function automatic void fail(input string text);
    errors++;
    $error("host: %s (cycle %0d)", text, cycle);
  endfunction

  function automatic bit idle();
    return reads_out == 0 && writes_out == 0;
  endfunction

  function automatic void clear_stats();
    r_beats = 0;
    w_beats = 0;
    rd_done = 0;
    wr_done = 0;
    first_r_cycle = 0;
    last_r_cycle = 0;
    first_ar_cycle = 0;
    last_w_cycle = 0;
    first_w_cycle = 0;
    latency_sum = 0;
    latency_count = 0;
    latency_max = 0;
  endfunction

  // a burst is refused whole when its shape is illegal
  function automatic bit burst_error(input host_txn_t txn);
    int unsigned first_line;
    if (txn.size != 3'd6) begin
      return 1;
    end
    if (txn.len > 8'd3) begin
      return 1;
    end
    if (txn.burst == BURST_WRAP || txn.burst == 2'd3) begin
      return 1;
    end
    if (txn.burst == BURST_FIXED && txn.len != 0) begin
      return 1;
    end
    first_line = int'(txn.addr[11:6]);
    if (first_line + int'(txn.len) > 63) begin
      return 1;
    end
    return 0;
  endfunction

  // a read takes effect at its AR handshake
  function automatic void take_read(input host_txn_t txn);
    rd_exp_t expect_rd;
    u64_t line;
    bit refused;
    expect_rd = '0;
    refused = burst_error(txn);
    expect_rd.beats = int'(txn.len) + 1;
    rd_key++;
    expect_rd.key = rd_key;
    expect_rd.t_accept = cycle;
    expect_rd.errors_at_accept = mem_rd_errors;
    expect_rd.poisons_at_accept = mem_rd_poisons;
    for (int b = 0; b < expect_rd.beats && b < MAX_BEATS; b++) begin
      line = u64_t'(txn.addr >> 6) + u64_t'(b);
      expect_rd.line[b] = line;
      if (refused) begin
        expect_rd.resp[b] = RESP_SLVERR;
      end else if (!imc_ref_model_pkg::in_range(line)) begin
        expect_rd.resp[b] = RESP_DECERR;
      end else if (poisoned_pages.exists(line / LINES_PER_PAGE)) begin
        expect_rd.resp[b] = RESP_SLVERR;
      end else begin
        expect_rd.resp[b] = RESP_OKAY;
        expect_rd.check[b] = imc_ref_model_pkg::known(line);
        expect_rd.data[b] = imc_ref_model_pkg::read_line(line);
        expect_rd.writes[b] = imc_ref_model_pkg::writes_of(line);
        if (imc_ref_model_pkg::is_multi(line)) begin
          line_t values[$];
          imc_ref_model_pkg::line_set set;
          set = new();
          imc_ref_model_pkg::acceptable(line, values);
          foreach (values[v]) begin
            set.add(values[v], 0);
          end
          expect_rd.multi[b] = 1;
          expect_rd.settles[b] = !imc_ref_model_pkg::command_pending(line / LINES_PER_PAGE);
          rd_alts[rd_key * MAX_BEATS + b] = set;
        end
        imc_ref_model_pkg::lines_read++;
      end
    end
    rd_exp[txn.id].push_back(expect_rd);
    if (refused) begin
      cover_refused++;
    end else if (txn.len < 4) begin
      cover_burst[txn.len]++;
    end
    if (s_axi_wvalid && s_axi_wready && w_cur.line == u64_t'(txn.addr >> 6)) begin
      cover_same_cycle++;
    end
    if (expect_rd.multi != 0) begin
      cover_multi++;
    end
    imc_ref_model_pkg::rd_txns++;
    ar_count++;
    if (first_ar_cycle == 0) begin
      first_ar_cycle = cycle;
    end
  endfunction

  function automatic void take_aw(input host_txn_t txn);
    wr_exp_t expect_wr;
    w_beat_t beat;
    bit refused;
    u64_t line;
    expect_wr = '0;
    refused = burst_error(txn);
    expect_wr.beats = int'(txn.len) + 1;
    expect_wr.t_accept = cycle;
    expect_wr.errors_at_accept = mem_rd_errors;
    expect_wr.resp = RESP_OKAY;
    aw_seq++;
    expect_wr.seq = aw_seq;
    for (int b = 0; b < expect_wr.beats; b++) begin
      line = u64_t'(txn.addr >> 6) + u64_t'(b);
      beat = '0;
      beat.data = (b < MAX_BEATS) ? txn.data[b] : '0;
      beat.strb = (b < MAX_BEATS) ? txn.strb[b] : '0;
      beat.last = (b == expect_wr.beats - 1);
      beat.line = line;
      beat.id = txn.id;
      beat.seq = aw_seq;
      beat.apply = !refused && imc_ref_model_pkg::in_range(line) &&
                   !poisoned_pages.exists(line / LINES_PER_PAGE);
      if (refused) begin
        expect_wr.resp = RESP_SLVERR;
      end else if (!imc_ref_model_pkg::in_range(line)) begin
        expect_wr.resp = RESP_DECERR;
      end else if (poisoned_pages.exists(line / LINES_PER_PAGE)) begin
        expect_wr.resp = RESP_SLVERR;
      end
      if (b < MAX_BEATS) begin
        expect_wr.line[b] = line;
        expect_wr.applied[b] = beat.apply;
      end
      w_q.push_back(beat);
    end
    wr_exp[txn.id].push_back(expect_wr);
    imc_ref_model_pkg::wr_txns++;
    aw_count++;
  endfunction

  // a write line takes effect at its W handshake
  function automatic void take_w(input w_beat_t beat);
    int unsigned size;
    if (beat.apply && beat.strb != '0) begin
      size = imc_ref_model_pkg::size_of(
          imc_ref_model_pkg::merge(imc_ref_model_pkg::read_line(beat.line), beat.data,
                                   beat.strb));
      cover_size[size]++;
    end
    if (beat.strb != '1) begin
      cover_partial++;
    end
    if (beat.apply) begin
      imc_ref_model_pkg::write_line(beat.line, beat.data, beat.strb);
    end
    w_beats++;
    last_w_cycle = cycle;
    if (first_w_cycle == 0) begin
      first_w_cycle = cycle;
    end
    if (beat.last) begin
      wlast_seq = beat.seq;
    end
  endfunction

  function automatic void check_r();
    rd_exp_t head;
    int unsigned b;
    int unsigned beat;
    bit error_window;
    if (rd_exp[s_axi_rid].size() == 0) begin
      fail($sformatf("R beat with ID 0x%0h and no read outstanding", s_axi_rid));
      return;
    end
    head = rd_exp[s_axi_rid][0];
    beat = head.next;
    b = (beat < MAX_BEATS) ? beat : MAX_BEATS - 1;
    error_window = allow_mem_errors && (mem_rd_errors != head.errors_at_accept);
    if (s_axi_rlast != (beat == head.beats - 1)) begin
      fail($sformatf("ID 0x%0h beat %0d of %0d has RLAST %0b", s_axi_rid, beat, head.beats,
                     s_axi_rlast));
    end
    if (s_axi_rresp != head.resp[b]) begin
      if (!(head.resp[b] == RESP_OKAY && s_axi_rresp == RESP_SLVERR &&
            (error_window || !head.check[b]))) begin
        fail($sformatf("ID 0x%0h line 0x%0h RRESP %0d, expected %0d", s_axi_rid, head.line[b],
                       s_axi_rresp, head.resp[b]));
      end
    end
    if (s_axi_ruser) begin
      poison_beats++;
      if (s_axi_rresp != RESP_SLVERR) begin
        fail($sformatf("ID 0x%0h line 0x%0h RUSER set with RRESP %0d", s_axi_rid, head.line[b],
                       s_axi_rresp));
      end
      if (!(allow_mem_errors && mem_rd_poisons != head.poisons_at_accept) && head.check[b]) begin
        fail($sformatf("ID 0x%0h line 0x%0h RUSER set with no poison from memory", s_axi_rid,
                       head.line[b]));
      end
    end
    if (s_axi_rresp == RESP_SLVERR) begin
      slverr_beats++;
    end
    if (s_axi_rresp == RESP_DECERR) begin
      decerr_beats++;
    end
    if (s_axi_rresp == RESP_OKAY && head.resp[b] == RESP_OKAY && head.check[b] &&
        head.multi[b]) begin
      imc_ref_model_pkg::line_set set;
      set = rd_alts[head.key * MAX_BEATS + b];
      data_checks++;
      if (!set.holds(s_axi_rdata)) begin
        fail($sformatf("ID 0x%0h line 0x%0h read 0x%0h, which is none of its %0d possible values",
                       s_axi_rid, head.line[b], s_axi_rdata, set.value.size()));
      end else if (head.settles[b]) begin
        imc_ref_model_pkg::settle(head.line[b], s_axi_rdata, head.writes[b]);
      end
    end else if (s_axi_rresp == RESP_OKAY && head.resp[b] == RESP_OKAY && head.check[b]) begin
      data_checks++;
      if (s_axi_rdata != head.data[b]) begin
        fail($sformatf("ID 0x%0h line 0x%0h read\n  got      0x%0h\n  expected 0x%0h", s_axi_rid,
                       head.line[b], s_axi_rdata, head.data[b]));
      end
    end
    if (beat == 0) begin
      last_ar_latency = cycle - head.t_accept;
      latency_sum += last_ar_latency;
      latency_count++;
      if (last_ar_latency > latency_max) begin
        latency_max = last_ar_latency;
      end
    end
    r_beats++;
    if (first_r_cycle == 0) begin
      first_r_cycle = cycle;
    end
    last_r_cycle = cycle;
    if (head.multi[b]) begin
      rd_alts.delete(head.key * MAX_BEATS + b);
    end
    if (beat == head.beats - 1) begin
      void'(rd_exp[s_axi_rid].pop_front());
      reads_finished++;
      rd_done++;
    end else begin
      rd_exp[s_axi_rid][0].next = beat + 1;
    end
  endfunction

  function automatic void check_b();
    wr_exp_t head;
    bit error_window;
    if (wr_exp[s_axi_bid].size() == 0) begin
      fail($sformatf("B with ID 0x%0h and no write outstanding", s_axi_bid));
      return;
    end
    head = wr_exp[s_axi_bid][0];
    if (wlast_seq < head.seq) begin
      fail($sformatf("B for ID 0x%0h before its last W beat", s_axi_bid));
    end
    error_window = allow_mem_errors && (mem_rd_errors != head.errors_at_accept);
    if (s_axi_bresp != head.resp) begin
      if (head.resp == RESP_OKAY && s_axi_bresp == RESP_SLVERR && error_window) begin
        // a failed merge read leaves the line unchanged, which the model cannot tell apart
        for (int b = 0; b < head.beats && b < MAX_BEATS; b++) begin
          imc_ref_model_pkg::mark_uncertain(head.line[b]);
        end
      end else begin
        fail($sformatf("ID 0x%0h line 0x%0h BRESP %0d, expected %0d", s_axi_bid, head.line[0],
                       s_axi_bresp, head.resp));
      end
    end
    if (s_axi_bresp == RESP_SLVERR) begin
      b_slverr++;
    end
    if (s_axi_bresp == RESP_DECERR) begin
      b_decerr++;
    end
    void'(wr_exp[s_axi_bid].pop_front());
    writes_finished++;
    wr_done++;
  endfunction

  // every accepted request completes within the bound
  function automatic void check_bound();
    for (int id = 0; id < IDS; id++) begin
      if (rd_exp[id].size() != 0 && cycle - rd_exp[id][0].t_accept > bound) begin
        fail($sformatf("read ID 0x%0h line 0x%0h pending for over %0d cycles", id,
                       rd_exp[id][0].line[0], bound));
        rd_exp[id][0].t_accept = cycle;
      end
      if (wr_exp[id].size() != 0 && cycle - wr_exp[id][0].t_accept > bound) begin
        fail($sformatf("write ID 0x%0h line 0x%0h pending for over %0d cycles", id,
                       wr_exp[id][0].line[0], bound));
        wr_exp[id][0].t_accept = cycle;
      end
    end
  endfunction

  function automatic void drop_all();
    rd_q.delete();
    wr_q.delete();
    w_q.delete();
    for (int id = 0; id < IDS; id++) begin
      rd_exp[id].delete();
      wr_exp[id].delete();
    end
    rd_alts.delete();
    reads_out = 0;
    writes_out = 0;
    reads_finished = 0;
    writes_finished = 0;
    aw_seq = 0;
    wlast_seq = 0;
    ar_busy = 0;
    aw_busy = 0;
    w_busy = 0;
  endfunction

  // issue and ready rates draw from this stream alone
  u64_t rand_state;
  bit running;

  initial begin
    rand_state = tb_rand_start(STREAM_HOST);
    running = 0;
  end

  // held response payloads
  logic held_r;
  logic held_b;
  logic [AXI_ID_W-1:0] held_rid;
  logic [DATA_W-1:0] held_rdata;
  logic [1:0] held_rresp;
  logic held_rlast;
  logic held_ruser;
  logic [AXI_ID_W-1:0] held_bid;
  logic [1:0] held_bresp;

  // The test thread pushes requests and reads the counts at rising edges, so requests are
  // picked, counts settled and the ports driven on the falling edge. The simulators order the
  // processes of one time step differently, and a pick on the rising edge would see or miss a
  // push of the same edge depending on that order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_all();
      running = 0;
      // restart the stream, because a reset asserted on a falling edge may come before or
      // after the draws of that edge
      rand_state = tb_rand_start(STREAM_HOST);
      s_axi_arvalid <= 1'b0;
      s_axi_awvalid <= 1'b0;
      s_axi_wvalid <= 1'b0;
      s_axi_rready <= 1'b0;
      s_axi_bready <= 1'b0;
      held_r <= 1'b0;
      held_b <= 1'b0;
    end else begin
      running = 1;
      cycle++;

      // handshake stability of the responses
      if (held_r && (!s_axi_rvalid || s_axi_rid != held_rid || s_axi_rdata != held_rdata ||
                     s_axi_rresp != held_rresp || s_axi_rlast != held_rlast ||
                     s_axi_ruser != held_ruser)) begin
        fail("R changed while RVALID waited for RREADY");
      end
      if (held_b && (!s_axi_bvalid || s_axi_bid != held_bid || s_axi_bresp != held_bresp)) begin
        fail("B changed while BVALID waited for BREADY");
      end
      held_r <= s_axi_rvalid && !s_axi_rready;
      held_rid <= s_axi_rid;
      held_rdata <= s_axi_rdata;
      held_rresp <= s_axi_rresp;
      held_rlast <= s_axi_rlast;
      held_ruser <= s_axi_ruser;
      held_b <= s_axi_bvalid && !s_axi_bready;
      held_bid <= s_axi_bid;
      held_bresp <= s_axi_bresp;

      if (s_axi_wready && w_q.size() == 0 && !w_busy && !(s_axi_awvalid && s_axi_awready)) begin
        fail("WREADY high with no accepted AW waiting for data");
      end
      if (!ports_open && ((s_axi_arvalid && s_axi_arready) || (s_axi_awvalid && s_axi_awready) ||
                          (s_axi_wvalid && s_axi_wready))) begin
        fail("host port accepted a transfer before initialization completed");
      end

      // order point: reads, then write lines, then page commands
      if (s_axi_arvalid && s_axi_arready) begin
        take_read(ar_cur);
        ar_busy = 0;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        take_w(w_cur);
        w_busy = 0;
      end
      if (cmd_fire) begin
        for (longint unsigned p = 0; p < cmd_pages; p++) begin
          imc_ref_model_pkg::command_start(cmd_page + p);
        end
      end
      if (s_axi_awvalid && s_axi_awready) begin
        take_aw(aw_cur);
        aw_busy = 0;
      end
      if (s_axi_rvalid && s_axi_rready) begin
        check_r();
      end
      if (s_axi_rvalid && !s_axi_rready) begin
        cover_r_stall++;
      end
      if (s_axi_bvalid && !s_axi_bready) begin
        cover_b_stall++;
      end
      if (s_axi_bvalid && s_axi_bready) begin
        check_b();
      end
      if (cycle % 512 == 0) begin
        check_bound();
      end
    end
  end

  always @(negedge clk) begin
    if (running && rst_n) begin
      reads_out -= reads_finished;
      writes_out -= writes_finished;
      reads_finished = 0;
      writes_finished = 0;

      // next requests
      if (!ar_busy && rd_q.size() != 0 && tb_rand_next_range(rand_state, 99) < ar_rate) begin
        ar_cur = rd_q.pop_front();
        ar_busy = 1;
      end
      if (!aw_busy && wr_q.size() != 0 && tb_rand_next_range(rand_state, 99) < aw_rate) begin
        aw_cur = wr_q.pop_front();
        aw_busy = 1;
      end
      if (!w_busy && w_q.size() != 0 && tb_rand_next_range(rand_state, 99) < w_rate) begin
        w_cur = w_q.pop_front();
        w_busy = 1;
      end
      s_axi_arvalid <= ar_busy;
      s_axi_arid <= ar_cur.id;
      s_axi_araddr <= ar_cur.addr;
      s_axi_arlen <= ar_cur.len;
      s_axi_arsize <= ar_cur.size;
      s_axi_arburst <= ar_cur.burst;
      s_axi_awvalid <= aw_busy;
      s_axi_awid <= aw_cur.id;
      s_axi_awaddr <= aw_cur.addr;
      s_axi_awlen <= aw_cur.len;
      s_axi_awsize <= aw_cur.size;
      s_axi_awburst <= aw_cur.burst;
      s_axi_wvalid <= w_busy;
      s_axi_wdata <= w_cur.data;
      s_axi_wstrb <= w_cur.strb;
      s_axi_wlast <= w_cur.last;
      s_axi_rready <= (tb_rand_next_range(rand_state, 99) < r_ready_rate);
      s_axi_bready <= (tb_rand_next_range(rand_state, 99) < b_ready_rate);
    end
  end

endmodule

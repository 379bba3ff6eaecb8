module tb #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
);

  import imc_pkg::*;
  import imc_tb_pkg::u64_t;
  import imc_tb_pkg::tb_rand_start;
  import imc_tb_pkg::tb_rand_next;
  import imc_tb_pkg::STREAM_TEST;
  import imc_tb_pkg::STREAM_DRAM;

  localparam int unsigned ID_W = CFG.axi_id_w;
  localparam int unsigned ADDR_W = CFG.mem_addr_w;
  localparam int unsigned OUTSTANDING = CFG.mem_outstanding;
  localparam int unsigned HASH_W = $clog2(OUTSTANDING);
  localparam int unsigned MAX_JOBS = 1024;
  localparam int unsigned IDS = 1 << ID_W;
  // A host read op that sees the credit reaches the port five cycles later,
  // after bank stages c1 to c3 and the two layout stages.
  localparam int unsigned HOST_DELAY = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  imc_regs_t regs;

  logic [RD_CLIENTS-1:0] rd_req_valid;
  mem_rd_req_t           rd_req [RD_CLIENTS];
  logic [RD_CLIENTS-1:0] rd_req_ready;
  logic [WR_CLIENTS-1:0] wr_req_valid;
  mem_wr_req_t           wr_req [WR_CLIENTS];
  logic [WR_CLIENTS-1:0] wr_req_ready;
  logic [RD_CLIENTS-1:0] rd_resp_valid;
  mem_rd_resp_t          rd_resp;
  logic [WR_CLIENTS-1:0] wr_resp_valid;
  mem_wr_resp_t          wr_resp;
  logic [WR_CLIENTS-1:0] wr_merged_valid;
  logic [MEM_TAG_W-1:0]  wr_merged_tag;
  logic                  hostrd_credit;

  logic [ID_W-1:0]   m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [7:0]        m_axi_awlen;
  logic [2:0]        m_axi_awsize;
  logic [1:0]        m_axi_awburst;
  logic              m_axi_awvalid;
  logic              m_axi_awready;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic              m_axi_wlast;
  logic              m_axi_wvalid;
  logic              m_axi_wready;
  logic [ID_W-1:0]   m_axi_bid;
  logic [1:0]        m_axi_bresp;
  logic              m_axi_bvalid;
  logic              m_axi_bready;
  logic [ID_W-1:0]   m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [7:0]        m_axi_arlen;
  logic [2:0]        m_axi_arsize;
  logic [1:0]        m_axi_arburst;
  logic              m_axi_arvalid;
  logic              m_axi_arready;
  logic [ID_W-1:0]   m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [1:0]        m_axi_rresp;
  logic              m_axi_rlast;
  logic              m_axi_ruser;
  logic              m_axi_rvalid;
  logic              m_axi_rready;
  logic [RD_CLIENTS-1:0] ev_rd_beat;
  logic [WR_CLIENTS-1:0] ev_wr_beat;
  logic ev_rd_err;
  logic ev_wr_err;

  // the client's in-flight count follows the flood phase's delay line
  imc_mem_port #(
    .CFG          (CFG),
    .HOST_INFLIGHT(HOST_DELAY + 1)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs         (regs),
    .rd_req_valid (rd_req_valid),
    .rd_req       (rd_req),
    .rd_req_ready (rd_req_ready),
    .wr_req_valid (wr_req_valid),
    .wr_req       (wr_req),
    .wr_req_ready (wr_req_ready),
    .rd_resp_valid(rd_resp_valid),
    .rd_resp      (rd_resp),
    .wr_resp_valid(wr_resp_valid),
    .wr_resp      (wr_resp),
    .wr_merged_valid(wr_merged_valid),
    .wr_merged_tag(wr_merged_tag),
    .hostrd_credit(hostrd_credit),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_ruser  (m_axi_ruser),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .ev_rd_beat   (ev_rd_beat),
    .ev_wr_beat   (ev_wr_beat),
    .ev_rd_err    (ev_rd_err),
    .ev_wr_err    (ev_wr_err)
  );

  // The first rising edge comes at time 2 and reset falls at time 1, so a run from
  // random state sees the falling edge of reset on its own.
  initial begin
    #1;
    forever #1 clk = ~clk;
  end

  // Stimulus is drawn from the testbench generator seeded by +SEED, one stream
  // per process, so that every simulator draws the same values in the same order.
  localparam int unsigned STREAM_CLIENTS = 3;

  u64_t test_rand;
  u64_t dram_rand;
  u64_t drive_rand;

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%0d: %s", cycle, what);
      if (failed >= 20) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "imc_mem_port unit test stopped after %0d failures", failed);
      end
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // behavioral reference: blocks start from a known pattern, every write is applied
  // at its request handshake, and every read expects the block as it was then
  function automatic logic [DATA_W-1:0] init_value(input logic [BLOCK_W-1:0] block);
    logic [DATA_W-1:0] value;
    for (int w = 0; w < DATA_W / 32; w++) begin
      value[32*w+:32] = block * 32'h9E37_79B1 + 32'(w) * 32'h0101_0101;
    end
    return value;
  endfunction

  function automatic bit rd_slverr_block(input logic [BLOCK_W-1:0] block);
    return (block % 11) == 3;
  endfunction

  function automatic bit rd_poison_block(input logic [BLOCK_W-1:0] block);
    return (block % 13) == 7;
  endfunction

  function automatic bit wr_err_block(input logic [BLOCK_W-1:0] block);
    return (block % 7) == 2;
  endfunction

  function automatic logic [DATA_W-1:0] apply_strobes(input logic [DATA_W-1:0] old_value,
                                                      input logic [DATA_W-1:0] data,
                                                      input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] value;
    value = old_value;
    for (int k = 0; k < STRB_W; k++) begin
      if (strb[k]) begin
        value[8*k+:8] = data[8*k+:8];
      end
    end
    return value;
  endfunction

  logic [DATA_W-1:0] golden [logic [BLOCK_W-1:0]];

  function automatic logic [DATA_W-1:0] golden_value(input logic [BLOCK_W-1:0] block);
    if (golden.exists(block)) begin
      return golden[block];
    end
    return init_value(block);
  endfunction

  typedef struct {
    logic [DATA_W-1:0] data;
    logic              err;
    logic              poison;
    logic [BLOCK_W-1:0] block;
    longint unsigned   start;
  } rd_exp_t;

  rd_exp_t rd_exp [int unsigned];
  longint unsigned rd_answered [logic [BLOCK_W-1:0]];
  longint unsigned ar_seen [logic [BLOCK_W-1:0]];
  longint unsigned host_rd_seen [logic [BLOCK_W-1:0]];
  int unsigned direct_reads;
  int unsigned staged_reads;
  logic    wr_exp [int unsigned];
  int unsigned rd_done;
  int unsigned merges_seen;
  int unsigned wr_done;
  longint unsigned max_rd_latency;
  logic [BLOCK_W-1:0] watch_block;
  longint unsigned watch_latency;
  logic [DATA_W-1:0] watch_data;
  bit watch_seen;

  function automatic int unsigned key(input int unsigned client, input logic [MEM_TAG_W-1:0] tag);
    return client * 65536 + int'(tag);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          rd_exp_t e;
          e.data   = golden_value(rd_req[c].block);
          e.err    = rd_slverr_block(rd_req[c].block) || rd_poison_block(rd_req[c].block);
          e.poison = rd_poison_block(rd_req[c].block);
          e.block  = rd_req[c].block;
          e.start  = cycle;
          rd_exp[key(c, rd_req[c].tag)] = e;
        end
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          golden[wr_req[c].block] = apply_strobes(golden_value(wr_req[c].block), wr_req[c].data,
                                                  wr_req[c].strb);
          wr_exp[key(c, wr_req[c].tag)] = wr_err_block(wr_req[c].block);
        end
      end
      check($countones(wr_req_valid & wr_req_ready) <= 1, "more than one write accepted");
      if (rd_req_valid[RDC_HOST] && rd_req_ready[RDC_HOST]) begin
        host_rd_seen[rd_req[RDC_HOST].block] = cycle;
      end
      // which path host reads take, for the coverage checks at the end
      direct_reads += u_dut.rd_direct;
      staged_reads += u_dut.rd_bypass;
      if (rd_req_valid[RDC_HOST]) begin
        check(rd_req_ready[RDC_HOST], "host read met a full queue");
      end
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (rd_resp_valid[c]) begin
          int unsigned k;
          k = key(c, rd_resp.tag);
          if (!rd_exp.exists(k)) begin
            check(1'b0, $sformatf("read response to client %0d with unknown tag %0h", c, rd_resp.tag));
          end else begin
            check(rd_resp.err == rd_exp[k].err && rd_resp.poison == rd_exp[k].poison,
                  $sformatf("read error flags client %0d tag %0h", c, rd_resp.tag));
            if (!rd_exp[k].err) begin
              check(rd_resp.data == rd_exp[k].data,
                    $sformatf("read data client %0d tag %0h block %0h", c, rd_resp.tag, rd_exp[k].block));
            end
            if (cycle - rd_exp[k].start > max_rd_latency) begin
              max_rd_latency = cycle - rd_exp[k].start;
            end
            if (c == RDC_META && rd_exp[k].block == watch_block) begin
              watch_latency = cycle - rd_exp[k].start;
              watch_data    = rd_resp.data;
              watch_seen    = 1'b1;
            end
            rd_answered[rd_exp[k].block] = cycle;
            rd_exp.delete(k);
            rd_done++;
          end
        end
      end
      check($countones(wr_merged_valid) <= 1, "more than one merge acknowledged");
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (wr_merged_valid[c]) begin
          int unsigned k;
          k = key(c, wr_merged_tag);
          check(c == WRC_HOST, $sformatf("merge acknowledged to client %0d", c));
          if (!wr_exp.exists(k)) begin
            check(1'b0, $sformatf("merge acknowledged to client %0d with unknown tag %0h", c, wr_merged_tag));
          end else begin
            wr_exp.delete(k);
            merges_seen++;
          end
        end
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (wr_resp_valid[c]) begin
          int unsigned k;
          k = key(c, wr_resp.tag);
          if (!wr_exp.exists(k)) begin
            check(1'b0, $sformatf("write response to client %0d with unknown tag %0h", c, wr_resp.tag));
          end else begin
            check(wr_resp.err == wr_exp[k], $sformatf("write error flag client %0d tag %0h", c, wr_resp.tag));
            wr_exp.delete(k);
            wr_done++;
          end
        end
      end
    end
  end

  // DRAM model: out of order, latency, backpressure, order checks per block
  typedef struct {
    logic [ID_W-1:0]    id;
    logic [BLOCK_W-1:0] block;
    longint unsigned    due;
  } rd_job_t;

  typedef struct {
    logic [ID_W-1:0]    id;
    logic [BLOCK_W-1:0] block;
    logic [DATA_W-1:0]  data;
    logic [STRB_W-1:0]  strb;
    longint unsigned    due;
  } wr_job_t;

  logic [DATA_W-1:0] dram [logic [BLOCK_W-1:0]];
  rd_job_t rd_jobs [$];
  wr_job_t wr_jobs [$];
  rd_job_t aw_wait [$];
  wr_job_t w_wait [$];
  int unsigned rd_pending [logic [BLOCK_W-1:0]];
  int unsigned wr_pending [logic [BLOCK_W-1:0]];
  int unsigned wr_beats [logic [BLOCK_W-1:0]];
  int unsigned ready_pct;
  int unsigned lat_min;
  int unsigned lat_span;
  bit          r_hold;
  bit          id_out [IDS];
  int unsigned ids_out;
  int unsigned ids_peak;
  bit          ids_full;

  always @(posedge clk) begin
    if (rst_n && (&u_dut.id_busy)) begin
      ids_full <= 1'b1;
    end
  end

  // an ID is out from its AR or AW until its R or B is sent
  task automatic id_issue(input logic [ID_W-1:0] id, input string channel);
    check(!id_out[id], $sformatf("%s reuses ID %0d while it is outstanding", channel, id));
    check(int'(id) < OUTSTANDING, $sformatf("%s uses ID %0d past the configured %0d", channel, id, OUTSTANDING));
    // a reused ID leaves the DRAM model with two owners for one response
    if (id_out[id]) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "imc_mem_port unit test stopped at an ID reuse");
    end else begin
      id_out[id] = 1'b1;
      ids_out++;
      if (ids_out > ids_peak) begin
        ids_peak = ids_out;
      end
    end
  endtask

  task automatic id_return(input logic [ID_W-1:0] id);
    if (id_out[id]) begin
      id_out[id] = 1'b0;
      ids_out--;
    end
  endtask

  function automatic logic [DATA_W-1:0] dram_value(input logic [BLOCK_W-1:0] block);
    if (dram.exists(block)) begin
      return dram[block];
    end
    return init_value(block);
  endfunction

  function automatic int unsigned pending(ref int unsigned table_in [logic [BLOCK_W-1:0]],
                                          input logic [BLOCK_W-1:0] block);
    if (table_in.exists(block)) begin
      return table_in[block];
    end
    return 0;
  endfunction

  // one block whose responses the directed cases hold back
  logic [BLOCK_W-1:0] hold_block;
  bit                 hold_on;
  bit                 aw_hold;

  function automatic bit rd_due(input rd_job_t j);
    return (j.due <= cycle) && !(hold_on && (j.block == hold_block));
  endfunction

  function automatic bit wr_due(input wr_job_t j);
    return (j.due <= cycle) && !(hold_on && (j.block == hold_block));
  endfunction

  initial begin
    m_axi_arready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready  = 1'b0;
    m_axi_rvalid  = 1'b0;
    m_axi_bvalid  = 1'b0;
    m_axi_rid     = '0;
    m_axi_rdata   = '0;
    m_axi_rresp   = '0;
    m_axi_rlast   = 1'b1;
    m_axi_ruser   = 1'b0;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && m_axi_arready) begin
        rd_job_t j;
        j.id    = m_axi_arid;
        j.block = m_axi_araddr[ADDR_W-1:6];
        j.due   = cycle + lat_min + (tb_rand_next(dram_rand) % lat_span);
        id_issue(j.id, "AR");
        check(pending(wr_pending, j.block) == 0, $sformatf("read of block %0h overtakes a write", j.block));
        check(m_axi_arlen == 0 && m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 && m_axi_araddr[5:0] == 0,
              "AR attributes");
        rd_pending[j.block] = pending(rd_pending, j.block) + 1;
        ar_seen[j.block] = cycle;
        rd_jobs.push_back(j);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        rd_job_t j;
        j.id    = m_axi_awid;
        j.block = m_axi_awaddr[ADDR_W-1:6];
        id_issue(j.id, "AW");
        check(pending(wr_pending, j.block) == 0 && pending(rd_pending, j.block) == 0,
              $sformatf("write of block %0h overtakes an access", j.block));
        check(m_axi_awlen == 0 && m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01, "AW attributes");
        wr_pending[j.block] = pending(wr_pending, j.block) + 1;
        wr_beats[j.block] = pending(wr_beats, j.block) + 1;
        aw_wait.push_back(j);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        wr_job_t j;
        j.data = m_axi_wdata;
        j.strb = m_axi_wstrb;
        check(m_axi_wlast, "WLAST");
        w_wait.push_back(j);
      end
      while (aw_wait.size() > 0 && w_wait.size() > 0) begin
        wr_job_t j;
        j       = w_wait.pop_front();
        j.id    = aw_wait[0].id;
        j.block = aw_wait[0].block;
        j.due   = cycle + lat_min + (tb_rand_next(dram_rand) % lat_span);
        void'(aw_wait.pop_front());
        wr_jobs.push_back(j);
      end

      // one R and one B a cycle, picked at random among those due
      m_axi_rvalid <= 1'b0;
      if (rd_jobs.size() > 0 && !r_hold) begin
        int unsigned pick;
        int unsigned tries;
        pick  = tb_rand_next(dram_rand) % rd_jobs.size();
        tries = 0;
        while (!rd_due(rd_jobs[pick]) && tries < rd_jobs.size()) begin
          pick = (pick + 1) % rd_jobs.size();
          tries++;
        end
        if (rd_due(rd_jobs[pick])) begin
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= rd_jobs[pick].id;
          id_return(rd_jobs[pick].id);
          m_axi_rdata  <= dram_value(rd_jobs[pick].block);
          m_axi_rresp  <= rd_slverr_block(rd_jobs[pick].block) ? 2'b10 : 2'b00;
          m_axi_ruser  <= rd_poison_block(rd_jobs[pick].block);
          rd_pending[rd_jobs[pick].block] = rd_pending[rd_jobs[pick].block] - 1;
          rd_jobs.delete(pick);
        end
      end
      m_axi_bvalid <= 1'b0;
      if (wr_jobs.size() > 0) begin
        int unsigned pick;
        int unsigned tries;
        pick  = tb_rand_next(dram_rand) % wr_jobs.size();
        tries = 0;
        while (!wr_due(wr_jobs[pick]) && tries < wr_jobs.size()) begin
          pick = (pick + 1) % wr_jobs.size();
          tries++;
        end
        if (wr_due(wr_jobs[pick])) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= wr_jobs[pick].id;
          id_return(wr_jobs[pick].id);
          m_axi_bresp  <= wr_err_block(wr_jobs[pick].block) ? 2'b10 : 2'b00;
          dram[wr_jobs[pick].block] = apply_strobes(dram_value(wr_jobs[pick].block),
                                                    wr_jobs[pick].data, wr_jobs[pick].strb);
          wr_pending[wr_jobs[pick].block] = wr_pending[wr_jobs[pick].block] - 1;
          wr_jobs.delete(pick);
        end
      end
      m_axi_arready <= (tb_rand_next(dram_rand) % 100) < ready_pct;
      m_axi_awready <= !aw_hold && ((tb_rand_next(dram_rand) % 100) < ready_pct);
      m_axi_wready  <= (tb_rand_next(dram_rand) % 100) < ready_pct;
    end
  end

  // client drivers
  logic [MEM_TAG_W-1:0] rd_tag [RD_CLIENTS];
  logic [MEM_TAG_W-1:0] wr_tag [WR_CLIENTS];
  int unsigned rd_pct [RD_CLIENTS];
  int unsigned wr_pct [WR_CLIENTS];
  int unsigned block_span;
  logic [BLOCK_W-1:0] block_base;
  logic [BLOCK_W-1:0] wr_offset;
  bit random_on;
  bit background_on;
  logic [BLOCK_W-1:0] background_next;

  bit                    host_pipe_on;
  logic [HOST_DELAY-1:0] host_pipe_valid;
  logic [BLOCK_W-1:0]    host_pipe_block [HOST_DELAY];
  logic [BLOCK_W-1:0]    host_pipe_next;

  function automatic logic [STRB_W-1:0] random_strobes(inout u64_t state);
    logic [STRB_W-1:0] strb;
    logic [STRB_W-1:0] first;
    logic [STRB_W-1:0] second;
    for (int w = 0; w < STRB_W / 32; w++) begin
      first[32*w+:32]  = tb_rand_next(state);
      second[32*w+:32] = tb_rand_next(state);
    end
    case (tb_rand_next(state) % 4)
      0: strb = '1;
      1: strb = first;
      2: strb = STRB_W'(64'hFF) << (8 * (tb_rand_next(state) % 8));
      default: strb = first & second;
    endcase
    return strb;
  endfunction

  function automatic logic [DATA_W-1:0] random_data(inout u64_t state);
    logic [DATA_W-1:0] data;
    for (int w = 0; w < DATA_W / 32; w++) begin
      data[32*w+:32] = tb_rand_next(state);
    end
    return data;
  endfunction

  mem_rd_req_t rd_manual [RD_CLIENTS][$];
  mem_wr_req_t wr_manual [WR_CLIENTS][$];

  logic [RD_CLIENTS-1:0] rd_fire;
  logic [WR_CLIENTS-1:0] wr_fire;

  always @(posedge clk) begin
    rd_fire = rd_req_valid & rd_req_ready;
    wr_fire = wr_req_valid & wr_req_ready;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (c == RDC_HOST) begin
          rd_req_valid[c] <= 1'b0;
          host_pipe_valid <= {host_pipe_valid[HOST_DELAY-2:0], host_pipe_on && hostrd_credit};
          host_pipe_block[0] <= host_pipe_next;
          for (int i = 1; i < HOST_DELAY; i++) begin
            host_pipe_block[i] <= host_pipe_block[i-1];
          end
          if (host_pipe_on && hostrd_credit) begin
            host_pipe_next <= host_pipe_next + 1;
          end
          if (host_pipe_valid[HOST_DELAY-1]) begin
            rd_req_valid[c]    <= 1'b1;
            rd_req[c].block    <= host_pipe_block[HOST_DELAY-1];
            rd_req[c].tag      <= rd_tag[c];
            rd_tag[c]          <= rd_tag[c] + 1'b1;
          end else if (background_on && hostrd_credit) begin
            rd_req_valid[c]    <= 1'b1;
            rd_req[c].block    <= background_next;
            rd_req[c].tag      <= rd_tag[c];
            rd_tag[c]          <= rd_tag[c] + 1'b1;
            background_next    <= (background_next == 32'h3000_0fff) ? 32'h3000_0000 : background_next + 1;
          end else if (rd_manual[c].size() > 0) begin
            mem_rd_req_t r;
            r = rd_manual[c].pop_front();
            rd_req_valid[c] <= 1'b1;
            rd_req[c].block <= r.block;
            rd_req[c].tag   <= rd_tag[c];
            rd_tag[c]       <= rd_tag[c] + 1'b1;
          end else if (random_on && hostrd_credit && (tb_rand_next(drive_rand) % 100) < rd_pct[c]) begin
            rd_req_valid[c]    <= 1'b1;
            rd_req[c].block    <= block_base + (tb_rand_next(drive_rand) % block_span);
            rd_req[c].tag      <= rd_tag[c];
            rd_tag[c]          <= rd_tag[c] + 1'b1;
          end
        end else if (!rd_req_valid[c] || rd_fire[c]) begin
          rd_req_valid[c] <= 1'b0;
          if (rd_manual[c].size() > 0) begin
            mem_rd_req_t r;
            r = rd_manual[c].pop_front();
            rd_req_valid[c] <= 1'b1;
            rd_req[c].block <= r.block;
            rd_req[c].tag   <= rd_tag[c];
            rd_tag[c]       <= rd_tag[c] + 1'b1;
          end else if (random_on && (tb_rand_next(drive_rand) % 100) < rd_pct[c]) begin
            rd_req_valid[c] <= 1'b1;
            rd_req[c].block <= block_base + (tb_rand_next(drive_rand) % block_span);
            rd_req[c].tag   <= rd_tag[c];
            rd_tag[c]       <= rd_tag[c] + 1'b1;
          end
        end
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (!wr_req_valid[c] || wr_fire[c]) begin
          wr_req_valid[c] <= 1'b0;
          if (wr_manual[c].size() > 0) begin
            mem_wr_req_t w;
            w = wr_manual[c].pop_front();
            wr_req_valid[c] <= 1'b1;
            wr_req[c].block <= w.block;
            wr_req[c].data  <= w.data;
            wr_req[c].strb  <= w.strb;
            wr_req[c].tag   <= wr_tag[c];
            wr_tag[c]       <= wr_tag[c] + 1'b1;
          end else if (random_on && (tb_rand_next(drive_rand) % 100) < wr_pct[c]) begin
            wr_req_valid[c]    <= 1'b1;
            wr_req[c].block    <= block_base + wr_offset + (tb_rand_next(drive_rand) % block_span);
            wr_req[c].data     <= random_data(drive_rand);
            wr_req[c].strb     <= random_strobes(drive_rand);
            wr_req[c].tag      <= wr_tag[c];
            wr_tag[c]          <= wr_tag[c] + 1'b1;
          end
        end
      end
    end
  end

  task automatic wait_idle(input int unsigned limit);
    int unsigned n;
    n = 0;
    while ((rd_exp.size() > 0 || wr_jobs.size() > 0 || rd_jobs.size() > 0 ||
            u_dut.wq_count != 0 || u_dut.win_valid || (wr_req_valid != 0)) && n < limit) begin
      @(posedge clk);
      n++;
    end
    repeat (20) @(posedge clk);
    check(n < limit, "traffic drained");
  endtask

  // until a write of the block has reached DRAM, or the limit has passed
  task automatic wait_dram_write(input logic [BLOCK_W-1:0] block, input int unsigned limit);
    int unsigned n;
    n = 0;
    while (!wr_beats.exists(block) && n < limit) begin
      @(posedge clk);
      n++;
    end
  endtask

  // one request from a chosen client, returned once taken
  task automatic put_write(input int unsigned c, input logic [BLOCK_W-1:0] block,
                           input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] strb);
    mem_wr_req_t w;
    w.block = block;
    w.data  = data;
    w.strb  = strb;
    w.tag   = '0;
    wr_manual[c].push_back(w);
    do @(posedge clk); while (wr_manual[c].size() > 0 || (wr_req_valid[c] && !wr_fire[c]));
  endtask

  task automatic put_read(input int unsigned c, input logic [BLOCK_W-1:0] block);
    mem_rd_req_t r;
    r.block = block;
    r.tag   = '0;
    rd_manual[c].push_back(r);
    do @(posedge clk); while (rd_manual[c].size() > 0 || (rd_req_valid[c] && !rd_fire[c]));
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    rd_req_valid = '0;
    wr_req_valid = '0;
    for (int c = 0; c < RD_CLIENTS; c++) begin
      rd_req[c] = '0;
    end
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_req[c] = '0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // random traffic over a few blocks, ordering and data checked by the reference
  task automatic random_phase(input int unsigned cycles, input int unsigned span,
                              input int unsigned high, input int unsigned low);
    regs.wq_high = 8'(high);
    regs.wq_low  = 8'(low);
    block_span   = span;
    block_base   = 32'h0000_0100;
    for (int c = 0; c < RD_CLIENTS; c++) rd_pct[c] = 10 + tb_rand_next(test_rand) % 50;
    for (int c = 0; c < WR_CLIENTS; c++) wr_pct[c] = 5 + tb_rand_next(test_rand) % 40;
    random_on = 1'b1;
    repeat (cycles) @(posedge clk);
    random_on = 1'b0;
    wait_idle(20000);
  endtask

  int unsigned beats_before;
  int unsigned merge_saved;

  initial begin
    test_rand  = tb_rand_start(STREAM_TEST);
    dram_rand  = tb_rand_start(STREAM_DRAM);
    drive_rand = tb_rand_start(STREAM_CLIENTS);
    passed = 0;
    failed = 0;
    cycle = 0;
    rd_done = 0;
    merges_seen = 0;
    r_hold = 1'b0;
    wr_offset = 0;
    ids_full = 1'b0;
    ids_out = 0;
    ids_peak = 0;
    for (int i = 0; i < IDS; i++) id_out[i] = 1'b0;
    wr_done = 0;
    direct_reads = 0;
    staged_reads = 0;
    max_rd_latency = 0;
    random_on = 1'b0;
    background_on = 1'b0;
    background_next = 32'h3000_0000;
    host_pipe_on = 1'b0;
    host_pipe_valid = '0;
    host_pipe_next = 32'h0002_0000;
    watch_block = '1;
    watch_seen = 1'b0;
    hold_on = 1'b0;
    hold_block = '0;
    aw_hold = 1'b0;
    ready_pct = 70;
    lat_min = 10;
    lat_span = 40;
    regs = '0;
    regs.wq_high = 8'd48;
    regs.wq_low = 8'd16;
    for (int c = 0; c < RD_CLIENTS; c++) rd_tag[c] = '0;
    for (int c = 0; c < WR_CLIENTS; c++) wr_tag[c] = '0;
    #1;
    reset_dut();

    // random mixes: tight block sets for many conflicts, both drain regimes
    random_phase(4000, 6, 48, 16);
    random_phase(4000, 24, 8, 2);
    ready_pct = 100;
    random_phase(4000, 40, 60, 50);
    ready_pct = 40;
    lat_span = 120;
    random_phase(4000, 12, 20, 4);
    ready_pct = 100;
    lat_span = 40;

    // ID exhaustion: read responses are held until every ID is taken, while reads
    // of a few blocks and writes of other blocks keep coming, so a full ID set must
    // stall both issue paths rather than hand out an ID that is still out
    begin
      int unsigned n;
      regs.wq_high = 8'd8;
      regs.wq_low  = 8'd2;
      block_span   = 8;
      block_base   = 32'h0001_0000;
      wr_offset    = 32'h0001_0000;
      for (int c = 0; c < RD_CLIENTS; c++) rd_pct[c] = 90;
      for (int c = 0; c < WR_CLIENTS; c++) wr_pct[c] = 30;
      ids_peak  = ids_out;
      ids_full  = 1'b0;
      r_hold    = 1'b1;
      random_on = 1'b1;
      n = 0;
      while (!ids_full && n < 5000) begin
        @(posedge clk);
        n++;
      end
      repeat (500) @(posedge clk);
      check(ids_full, "every ID taken at once");
      check(ids_peak >= OUTSTANDING - 2, $sformatf("IDs out on the bus at once %0d", ids_peak));
      random_on = 1'b0;
      r_hold    = 1'b0;
      wait_idle(20000);
      wr_offset = 0;
    end

    // urgency: a read behind a queued write under continuous reads of other blocks
    regs.wq_high = 8'd62;
    regs.wq_low  = 8'd60;
    background_on = 1'b1;
    repeat (50) @(posedge clk);
    watch_block = 32'h0000_5000;
    watch_seen  = 1'b0;
    put_write(WRC_META, watch_block, random_data(test_rand), '1);
    repeat (5) @(posedge clk);
    put_read(RDC_META, watch_block);
    repeat (600) @(posedge clk);
    check(watch_seen, "read behind a queued write completed");
    check(watch_seen && watch_latency < 300, $sformatf("urgent read latency %0d", watch_latency));

    // no merge past a read: write, read, write to one block while writes are held
    watch_block = 32'h0000_6000;
    watch_seen  = 1'b0;
    begin
      logic [DATA_W-1:0] first;
      logic [DATA_W-1:0] second;
      logic [DATA_W-1:0] expect_first;
      first  = random_data(test_rand);
      second = random_data(test_rand);
      expect_first = apply_strobes(init_value(watch_block), first, {32'h0, 32'hFFFF_FFFF});
      put_write(WRC_HOST, watch_block, first, {32'h0, 32'hFFFF_FFFF});
      put_read(RDC_META, watch_block);
      put_write(WRC_HOST, watch_block, second, '1);
      repeat (600) @(posedge clk);
      check(watch_seen && watch_data == expect_first, "read between two writes sees the first only");
    end

    // merging: writes to one block with no read between reach DRAM as one beat
    begin
      logic [BLOCK_W-1:0] block;
      block = 32'h0000_7000;
      for (int i = 0; i < 4; i++) begin
        put_write(WRC_HOST, block, random_data(test_rand), STRB_W'(64'hFFFF) << (16 * i));
      end
      repeat (100) @(posedge clk);
      check(!wr_beats.exists(block), "merged writes still queued under continuous reads");
      background_on = 1'b0;
      wait_idle(5000);
      check(wr_beats.exists(block) && wr_beats[block] == 1, "four merged writes make one beat");
      // other clients never merge
      put_write(WRC_REPACK, block + 1, random_data(test_rand), '1);
      put_write(WRC_REPACK, block + 1, random_data(test_rand), '1);
      wait_idle(5000);
      check(wr_beats[block + 1] == 2, "writes of a non-merging client are kept apart");
    end


    // a read held by a true conflict lets the reads of other blocks of its client pass
    begin
      logic [BLOCK_W-1:0] block;
      block      = 32'h0000_8000;
      hold_block = block;
      hold_on    = 1'b1;
      put_write(WRC_META, block, random_data(test_rand), '1);
      wait_dram_write(block, 500);
      check(wr_beats.exists(block), "held write reached DRAM");
      put_read(RDC_META, block);
      for (int i = 1; i <= 6; i++) begin
        put_read(RDC_META, block + i);
      end
      repeat (300) @(posedge clk);
      for (int i = 1; i <= 6; i++) begin
        check(rd_answered.exists(block + i), $sformatf("read of block %0h passed the held read", block + i));
      end
      check(!rd_answered.exists(block), "read behind an unanswered write waits");
      hold_on = 1'b0;
      wait_idle(5000);
      check(rd_answered.exists(block), "held read answered after the write");
    end

    // write after read: the write waits for the read's data, writes of other blocks pass
    begin
      logic [BLOCK_W-1:0] block;
      int unsigned n;
      block      = 32'h0000_9000;
      hold_block = block;
      hold_on    = 1'b1;
      put_read(RDC_META, block);
      n = 0;
      while (pending(rd_pending, block) == 0 && n < 500) begin
        @(posedge clk);
        n++;
      end
      check(pending(rd_pending, block) != 0, "held read reached DRAM");
      put_write(WRC_META, block, random_data(test_rand), '1);
      put_write(WRC_META, block + 1, random_data(test_rand), '1);
      put_write(WRC_META, block + 2, random_data(test_rand), '1);
      repeat (300) @(posedge clk);
      check(!wr_beats.exists(block), "write behind an unanswered read waits");
      check(wr_beats.exists(block + 1) && wr_beats.exists(block + 2), "writes of other blocks pass the held write");
      hold_on = 1'b0;
      wait_idle(5000);
      check(wr_beats.exists(block) && wr_beats[block] == 1, "held write issued after the read");
    end

    // chain of writes to one block behind an unanswered write: the queued writes
    // combine into one beat, and a write of another block passes them
    begin
      logic [BLOCK_W-1:0] block;
      block      = 32'h0000_a000;
      hold_block = block;
      hold_on    = 1'b1;
      put_write(WRC_HOST, block, random_data(test_rand), STRB_W'(64'hFF));
      wait_dram_write(block, 500);
      check(wr_beats.exists(block), "first write of the chain reached DRAM");
      for (int i = 1; i < 8; i++) begin
        put_write(WRC_HOST, block, random_data(test_rand), STRB_W'(64'hFF) << (8 * i));
      end
      put_write(WRC_HOST, block + 1, random_data(test_rand), '1);
      repeat (300) @(posedge clk);
      check(wr_beats.exists(block + 1), "write of another block passes the chain");
      check(wr_beats[block] == 1, "chain waits for the unanswered write");
      hold_on = 1'b0;
      wait_idle(5000);
      check(wr_beats[block] == 2, $sformatf("chain of seven writes made %0d beats, expected 1", wr_beats[block] - 1));
    end

    // a lone write below the watermark under a continuous stream of reads
    begin
      logic [BLOCK_W-1:0] block;
      int unsigned n;
      block = 32'h0000_b000;
      regs.wq_high  = 8'd62;
      regs.wq_low   = 8'd60;
      background_on = 1'b1;
      repeat (50) @(posedge clk);
      put_write(WRC_META, block, random_data(test_rand), '1);
      n = 0;
      while (!wr_beats.exists(block) && n < 2000) begin
        @(posedge clk);
        n++;
      end
      check(wr_beats.exists(block), "write issued under continuous reads");
      check(n < 600, $sformatf("write under continuous reads waited %0d cycles", n));
      background_on = 1'b0;
      wait_idle(5000);
    end


    // host writes fill the write queue while AW is held; a metadata write still
    // finds one of the two slots kept for it
    begin
      logic [BLOCK_W-1:0] block;
      mem_wr_req_t w;
      int unsigned n;
      block   = 32'h0000_c000;
      aw_hold = 1'b1;
      for (int i = 0; i < 70; i++) begin
        w.block = block + i;
        w.data  = random_data(test_rand);
        w.strb  = '1;
        w.tag   = '0;
        wr_manual[WRC_HOST].push_back(w);
      end
      repeat (300) @(posedge clk);
      check(wr_manual[WRC_HOST].size() > 0 || wr_req_valid[WRC_HOST], "host writes wait for room");
      w.block = block + 100;
      wr_manual[WRC_META].push_back(w);
      n = 0;
      while ((wr_manual[WRC_META].size() > 0 || (wr_req_valid[WRC_META] && !wr_fire[WRC_META])) && n < 100) begin
        @(posedge clk);
        n++;
      end
      check(n < 100, "metadata write taken while host writes fill the queue");
      aw_hold = 1'b0;
      wait_idle(10000);
    end

    // A host read into an idle port reaches AR in the cycle after its request.
    // Reads of a block with a write queued, in the entry stage or unanswered
    // wait for it, and a read of another block in the same filter bucket (the
    // two low fields of the block folded, one bit per bucket number bit) still
    // passes the unanswered write.
    begin
      logic [BLOCK_W-1:0] block;
      logic [BLOCK_W-1:0] alias_block;
      background_on = 1'b0;
      ready_pct = 100;
      wait_idle(10000);
      for (int i = 0; i < 4; i++) begin
        block = 32'h0000_B000 + 32'(i * 9);
        put_read(RDC_HOST, block);
        repeat (4) @(posedge clk);
        check(ar_seen.exists(block) && host_rd_seen.exists(block) && ar_seen[block] == host_rd_seen[block] + 1,
              $sformatf("idle host read of block %0h reaches AR one cycle after its request", block));
      end
      wait_idle(5000);

      // write held in the queue while AW is held
      block   = 32'h0000_C000;
      aw_hold = 1'b1;
      put_write(WRC_HOST, block, random_data(test_rand), '1);
      repeat (3) @(posedge clk);
      put_read(RDC_HOST, block);
      repeat (50) @(posedge clk);
      check(!ar_seen.exists(block), "host read waits for a queued write of its block");
      aw_hold = 1'b0;
      wait_idle(5000);
      check(ar_seen.exists(block) && rd_answered.exists(block), "host read behind a queued write answered");

      // write unanswered in DRAM, and a read of another block of its bucket
      block       = 32'h0000_A000;
      alias_block = block ^ (32'd1 << HASH_W) ^ 32'd1;
      hold_block  = block;
      hold_on     = 1'b1;
      put_write(WRC_META, block, random_data(test_rand), '1);
      wait_dram_write(block, 500);
      check(wr_beats.exists(block), "held write reached DRAM");
      put_read(RDC_HOST, block);
      put_read(RDC_HOST, alias_block);
      repeat (200) @(posedge clk);
      check(rd_answered.exists(alias_block), "read of another block of the bucket passes the held write");
      check(ar_seen.exists(alias_block) && ar_seen[alias_block] > host_rd_seen[alias_block] + 1,
            "read of a busy bucket waits a cycle for the exact compare");
      check(!ar_seen.exists(block), "host read behind an unanswered write waits");
      hold_on = 1'b0;
      wait_idle(5000);
      check(rd_answered.exists(block), "held host read answered after the write");

      // a write and a host read of one block in the same cycle: the read goes first
      block = 32'h0000_D000;
      fork
        put_write(WRC_HOST, block, random_data(test_rand), '1);
        put_read(RDC_HOST, block);
      join
      wait_idle(5000);
    end

    // A flood of host reads through the delay of the bank pipelines, first
    // while AR is held and then while it is ready half of the time. Every read
    // in flight when the credit falls must find an entry.
    begin
      logic [MEM_TAG_W-1:0] first_tag;
      logic [MEM_TAG_W-1:0] sent;
      wait_idle(5000);
      first_tag    = rd_tag[RDC_HOST];
      ready_pct    = 0;
      host_pipe_on = 1'b1;
      repeat (200) @(posedge clk);
      sent = rd_tag[RDC_HOST] - first_tag;
      check(sent >= CFG.mem_read_queue, $sformatf("%0d host reads sent while AR was held", sent));
      ready_pct = 50;
      repeat (400) @(posedge clk);
      host_pipe_on = 1'b0;
      repeat (HOST_DELAY + 2) @(posedge clk);
      ready_pct = 100;
      wait_idle(5000);
    end

    // final memory image against the reference
    wait_idle(20000);
    check(wr_beats.exists(32'h0000_6000) && wr_beats[32'h0000_6000] == 2, "write past a read kept apart");
    foreach (golden[b]) begin
      check(dram_value(b) == golden[b], $sformatf("final image of block %0h", b));
    end
    foreach (wr_exp[k]) begin
      check(1'b0, $sformatf("write of client %0d tag %0h unanswered", k / 65536, k % 65536));
    end
    check(merges_seen > 0, "merges acknowledged");
    check(rd_exp.size() == 0, "every read answered");
    check(direct_reads > 50, $sformatf("%0d host reads went straight to AR", direct_reads));
    check(staged_reads > 50, $sformatf("%0d host reads went through the check stage", staged_reads));
    $display("reads %0d, writes answered %0d, merged %0d, longest read %0d cycles, most IDs out %0d, direct host reads %0d, staged %0d",
             rd_done, wr_done, merges_seen, max_rd_latency, ids_peak, direct_reads, staged_reads);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "imc_mem_port unit test failed");
    end
    $finish;
  end

endmodule

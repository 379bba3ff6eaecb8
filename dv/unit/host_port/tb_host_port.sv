module tb;

  import imc_pkg::*;
  import imc_tb_pkg::tb_rand;
  import imc_tb_pkg::tb_rand_range;

  localparam int unsigned NW_W = $clog2(IMC_CFG.write_trackers);
  localparam int unsigned MS = IMC_CFG.mshrs;
  localparam int unsigned IDS = 4;
  localparam int unsigned PAGES = 4;
  localparam int unsigned HOST_PAGES = 3;
  localparam int unsigned SLOTS = 32;
  localparam int unsigned MEM_Q = 6;

  // run length and traffic mix, from plusargs
  int unsigned cycles;
  int unsigned rd_rate;
  int unsigned wr_rate;
  int unsigned bad_rate;
  int unsigned cmd_rate;
  int unsigned hot_lines;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  imc_regs_t regs;
  logic host_open;

  logic [AXI_ID_W-1:0] awid;
  logic [HOST_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [HOST_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic ruser;
  logic rlast;
  logic rvalid;
  logic rready;

  logic rd_op_valid;
  meta_op_t rd_op;
  logic rd_op_ready;
  logic wr_op_valid;
  meta_op_t wr_op;
  logic wr_op_ready;
  logic rd_ans_valid;
  meta_ans_t rd_ans;
  logic wr_ans_valid;
  meta_ans_t wr_ans;
  meta_wake_t wake;
  logic [MS-1:0] mshr_busy;
  logic [MS-1:0][PAGE_W-1:0] mshr_page;
  logic hostrd_credit;
  logic comp_in_valid;
  comp_in_t comp_in;
  logic comp_out_valid;
  comp_out_t comp_out;
  logic dec_out_valid;
  dec_out_t dec_out;
  logic wbuf_rd_valid;
  logic [NW_W-1:0] wbuf_rd_trk;
  logic [DATA_W-1:0] wbuf_rd_data;
  logic [STRB_W-1:0] wbuf_rd_strb;
  logic rmw_done_valid;
  rmw_done_t rmw_done;
  logic mem_wr_valid;
  mem_wr_req_t mem_wr;
  logic mem_wr_ready;
  logic mem_wr_resp_valid;
  mem_wr_resp_t mem_wr_resp;
  logic rb_wr_valid;
  rb_write_t rb_wr;
  logic cmd_valid;
  page_cmd_t cmd;
  logic cmd_ready;
  logic cmd_done;
  logic cmd_err;
  logic ev_line_read;
  logic ev_line_write;
  logic ev_partial_write;
  logic ev_forward;
  logic ev_wr_err;
  logic [BLOCK_W-1:0] ev_wr_err_block;

  imc_host_port u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs             (regs),
      .host_open        (host_open),
      .s_axi_awid       (awid),
      .s_axi_awaddr     (awaddr),
      .s_axi_awlen      (awlen),
      .s_axi_awsize     (awsize),
      .s_axi_awburst    (awburst),
      .s_axi_awvalid    (awvalid),
      .s_axi_awready    (awready),
      .s_axi_wdata      (wdata),
      .s_axi_wstrb      (wstrb),
      .s_axi_wlast      (wlast),
      .s_axi_wvalid     (wvalid),
      .s_axi_wready     (wready),
      .s_axi_bid        (bid),
      .s_axi_bresp      (bresp),
      .s_axi_bvalid     (bvalid),
      .s_axi_bready     (bready),
      .s_axi_arid       (arid),
      .s_axi_araddr     (araddr),
      .s_axi_arlen      (arlen),
      .s_axi_arsize     (arsize),
      .s_axi_arburst    (arburst),
      .s_axi_arvalid    (arvalid),
      .s_axi_arready    (arready),
      .s_axi_rid        (rid),
      .s_axi_rdata      (rdata),
      .s_axi_rresp      (rresp),
      .s_axi_ruser      (ruser),
      .s_axi_rlast      (rlast),
      .s_axi_rvalid     (rvalid),
      .s_axi_rready     (rready),
      .rd_op_valid      (rd_op_valid),
      .rd_op            (rd_op),
      .rd_op_ready      (rd_op_ready),
      .wr_op_valid      (wr_op_valid),
      .wr_op            (wr_op),
      .wr_op_ready      (wr_op_ready),
      .rd_ans_valid     (rd_ans_valid),
      .rd_ans           (rd_ans),
      .wr_ans_valid     (wr_ans_valid),
      .wr_ans           (wr_ans),
      .wake             (wake),
      .mshr_busy        (mshr_busy),
      .mshr_page        (mshr_page),
      .hostrd_credit    (hostrd_credit),
      .comp_in_valid    (comp_in_valid),
      .comp_in          (comp_in),
      .comp_out_valid   (comp_out_valid),
      .comp_out         (comp_out),
      .dec_out_valid    (dec_out_valid),
      .dec_out          (dec_out),
      .wbuf_rd_valid    (wbuf_rd_valid),
      .wbuf_rd_trk      (wbuf_rd_trk),
      .wbuf_rd_data     (wbuf_rd_data),
      .wbuf_rd_strb     (wbuf_rd_strb),
      .rmw_done_valid   (rmw_done_valid),
      .rmw_done         (rmw_done),
      .mem_wr_valid     (mem_wr_valid),
      .mem_wr           (mem_wr),
      .mem_wr_ready     (mem_wr_ready),
      .mem_wr_resp_valid(mem_wr_resp_valid),
      .mem_wr_resp      (mem_wr_resp),
      // the memory model here merges no writes
      .mem_wr_merged_valid(1'b0),
      .mem_wr_merged_tag('0),
      .rb_wr_valid      (rb_wr_valid),
      .rb_wr            (rb_wr),
      .cmd_valid        (cmd_valid),
      .cmd              (cmd),
      .cmd_ready        (cmd_ready),
      .cmd_done         (cmd_done),
      .cmd_err          (cmd_err),
      .ev_line_read     (ev_line_read),
      .ev_line_write    (ev_line_write),
      .ev_partial_write (ev_partial_write),
      .ev_forward       (ev_forward),
      .ev_wr_err        (ev_wr_err),
      .ev_wr_err_block  (ev_wr_err_block)
  );

  // reference state

  // host view: every line as the host last wrote it, in acceptance order
  logic [DATA_W-1:0] golden[PAGES*64];

  // stored view: where the metadata model keeps each line
  typedef enum logic [1:0] {
    LOC_ZERO = 2'd0,
    LOC_MEM  = 2'd1,
    LOC_RB   = 2'd2
  } loc_e;

  loc_e line_loc[PAGES*64];
  logic [2:0] line_offset[PAGES*64];
  logic [3:0] line_size[PAGES*64];
  logic line_raw[PAGES*64];
  int unsigned line_slot[PAGES*64];
  logic [DATA_W-1:0] block_mem[PAGES*64];
  logic [DATA_W-1:0] rb_data[SLOTS];
  logic rb_pending[SLOTS];
  int rb_owner[SLOTS];

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic user;
    // SLVERR with RUSER 0 is accepted as well
    logic err_ok;
    logic last;
    logic [15:0] line;
  } exp_r_t;

  exp_r_t exp_r[IDS][$];
  logic [1:0] exp_b[IDS][$];

  int unsigned passed;
  int unsigned failed;
  int unsigned cyc;
  int unsigned forwards;
  int unsigned partials;
  int unsigned cmds_done;

  task automatic fail(input string what);
    failed++;
    $error("%0d: %s", cyc, what);
  endtask

  function automatic logic [DATA_W-1:0] merge_line(
      input logic [DATA_W-1:0] old, input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] result;
    result = old;
    for (int k = 0; k < STRB_W; k++) begin
      if (strb[k]) begin
        result[8*k+:8] = data[8*k+:8];
      end
    end
    return result;
  endfunction

  // stand-in codec, sized by the last nonzero 64-bit word
  function automatic logic [3:0] fake_size(input logic [DATA_W-1:0] data);
    logic [3:0] size;
    size = 0;
    for (int k = 0; k < 8; k++) begin
      if (data[64*k+:64] != '0) begin
        size = 4'(k + 1);
      end
    end
    return size;
  endfunction

  function automatic logic [DATA_W-1:0] stored_line(input int line);
    logic [DATA_W-1:0] block;
    logic [DATA_W-1:0] data;
    case (line_loc[line])
      LOC_MEM: begin
        block = block_mem[line];
        if (line_raw[line]) begin
          data = block;
        end else begin
          data = block >> (64 * line_offset[line]);
          for (int k = 0; k < 8; k++) begin
            if (k >= int'(line_size[line])) begin
              data[64*k+:64] = '0;
            end
          end
        end
      end
      LOC_RB:  data = rb_data[line_slot[line]];
      default: data = '0;
    endcase
    return data;
  endfunction

  function automatic logic [DATA_W-1:0] random_line();
    logic [DATA_W-1:0] data;
    int unsigned words;
    data  = '0;
    words = tb_rand_range(0, 8);
    for (int k = 0; k < 8; k++) begin
      if (k < int'(words)) begin
        data[64*k+:32] = tb_rand();
        data[64*k+32+:32] = tb_rand();
      end
    end
    return data;
  endfunction

  // clock, reset, registers

  initial begin
    forever #5 clk = !clk;
  end

  // host traffic

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int line;
    int len;
    logic bad;
    logic fails;
  } wburst_t;

  wburst_t w_bursts[$];
  int w_beat;
  logic traffic_on;

  // directed cases: fixed W beats, writes that fail, and what a read expects
  logic directed;
  logic [DATA_W-1:0] dir_wdata;
  logic [STRB_W-1:0] dir_wstrb;
  logic dir_aw_fails;
  logic dir_ar_err_ok;
  logic dir_ar_poison;

  task automatic new_ar();
    int page;
    int idx;
    arid <= AXI_ID_W'(tb_rand_range(0, IDS - 1));
    page = tb_rand_range(0, PAGES - 1);
    idx  = tb_rand_range(0, hot_lines - 1);
    arlen   <= 8'(tb_rand_range(0, 3));
    arsize  <= 3'd6;
    arburst <= 2'd1;
    if (tb_rand_range(0, 99) < bad_rate) begin
      case (tb_rand_range(
          0, 3
      ))
        0: arlen <= 8'(tb_rand_range(4, 9));
        1: arburst <= 2'd2;
        2: arsize <= 3'd5;
        default: idx = 62;
      endcase
    end
    araddr  <= HOST_ADDR_W'(((page * 64) + idx) * 64 + tb_rand_range(0, 63));
    arvalid <= 1'b1;
  endtask

  task automatic new_aw();
    int page;
    int idx;
    awid <= AXI_ID_W'(tb_rand_range(0, IDS - 1));
    page = tb_rand_range(0, PAGES - 1);
    idx  = tb_rand_range(0, hot_lines - 1);
    awlen   <= 8'(tb_rand_range(0, 3));
    awsize  <= 3'd6;
    awburst <= 2'd1;
    if (tb_rand_range(0, 99) < bad_rate) begin
      case (tb_rand_range(
          0, 3
      ))
        0: awlen <= 8'(tb_rand_range(4, 6));
        1: awburst <= 2'd2;
        2: awsize <= 3'd5;
        default: idx = 62;
      endcase
    end
    awaddr  <= HOST_ADDR_W'(((page * 64) + idx) * 64);
    awvalid <= 1'b1;
  endtask

  function automatic logic burst_bad(input logic [7:0] len, input logic [2:0] size,
                                     input logic [1:0] burst, input int line);
    return (size != 3'd6) || (len > 8'd3) || (burst != 2'd1) || (((line % 64) + int'(len)) > 63);
  endfunction

  task automatic new_w_beat();
    logic [STRB_W-1:0] strb;
    if (directed) begin
      wdata  <= dir_wdata;
      wstrb  <= dir_wstrb;
      wlast  <= (w_beat == w_bursts[0].len);
      wvalid <= 1'b1;
      return;
    end
    wdata <= random_line();
    case (tb_rand_range(
        0, 9
    ))
      0, 1: begin
        strb[31:0]  = tb_rand();
        strb[63:32] = tb_rand();
      end
      2: strb = 64'hff;
      default: strb = '1;
    endcase
    wstrb  <= strb;
    wlast  <= (w_beat == w_bursts[0].len);
    wvalid <= 1'b1;
  endtask

  // metadata cache, memory, codec and merge models

  typedef struct {
    meta_op_t op;
    int due;
  } op_job_t;

  typedef struct {
    hrd_tag_t tag;
    logic [DATA_W-1:0] data;
    int due;
  } dec_job_t;

  typedef struct {
    logic [NW_W-1:0] trk;
    logic [DATA_W-1:0] old;
    int due;
  } merge_job_t;

  typedef struct {
    logic [NW_W-1:0] trk;
    logic [DATA_W-1:0] data;
    int due;
  } done_job_t;

  typedef struct {
    comp_out_t out;
    int due;
  } comp_job_t;

  typedef struct {
    logic [MEM_TAG_W-1:0] tag;
    int due;
  } resp_job_t;

  op_job_t rd_jobs[$];
  op_job_t wr_jobs[$];
  dec_job_t dec_jobs[$];
  merge_job_t merge_jobs[$];
  merge_job_t merge_wait[$];
  done_job_t done_jobs[$];
  comp_job_t comp_jobs[$];
  resp_job_t resp_jobs[$];
  int fill_due[MS];
  logic [MS-1:0] model_err;
  logic [MS-1:0] model_busy;
  logic [MS-1:0][PAGE_W-1:0] model_page;
  int rd_last_due;
  int wr_last_due;
  // ops answered ANS_FULL, woken by name in the order of their answers
  meta_op_t full_wait[$];
  // every op of poison_page is answered ANS_ERROR; the first op of fail_page
  // (write ops only with fail_write_only) misses, and its fill fails after
  // fail_delay cycles, joined by the ops of the page that come meanwhile
  int poison_page;
  int fail_page;
  logic fail_write_only;
  int fail_delay;

  function automatic ans_e pick_status(input logic is_write);
    int unsigned roll;
    if (directed) return ANS_DONE;
    roll = tb_rand_range(0, 99);
    if (roll < 72) return ANS_DONE;
    if (roll < 80) return ANS_MISS;
    if (roll < 85) return ANS_LOCKED;
    if (roll < 88) return ANS_RETRY;
    if (roll < 90) return ANS_FULL;
    if (is_write && (roll < 95)) return ANS_NOROOM;
    if (is_write) return ANS_NOCHUNK;
    return ANS_DONE;
  endfunction

  function automatic int free_mshr();
    int start;
    start = tb_rand_range(0, MS - 1);
    for (int k = 0; k < MS; k++) begin
      if (!model_busy[(start+k)%MS]) begin
        return (start + k) % MS;
      end
    end
    return -1;
  endfunction

  function automatic int free_slot();
    for (int s = 0; s < SLOTS; s++) begin
      if (!rb_pending[s] && ((rb_owner[s] < 0) || (line_loc[rb_owner[s]] != LOC_RB)
          || (line_slot[rb_owner[s]] != s))) begin
        return s;
      end
    end
    return -1;
  endfunction

  // status for an op, with a fill taken on a miss
  task automatic answer_of(input meta_op_t op, input logic is_write, output meta_ans_t ans);
    int m;
    ans = '0;
    ans.kind = op.kind;
    ans.trk = op.trk;
    ans.status = pick_status(is_write);
    if (int'(op.page) == poison_page) begin
      ans.status = ANS_ERROR;
      return;
    end
    if ((int'(op.page) == fail_page) && (!fail_write_only || (op.kind == OP_WRITE))) begin
      for (int k = 0; k < MS; k++) begin
        if (model_busy[k] && model_err[k] && (int'(model_page[k]) == fail_page)) begin
          ans.status = ANS_MISS;
          ans.mshr = MSHR_W'(k);
          return;
        end
      end
      m = free_mshr();
      ans.status = ANS_MISS;
      ans.mshr = MSHR_W'(m);
      model_busy[m] = 1'b1;
      model_err[m] = 1'b1;
      model_page[m] = op.page;
      fill_due[m] = cyc + fail_delay;
      return;
    end
    if (ans.status == ANS_MISS) begin
      m = free_mshr();
      if (m < 0) begin
        ans.status = ANS_FULL;
      end else begin
        ans.mshr = MSHR_W'(m);
        model_busy[m] = 1'b1;
        model_page[m] = op.page;
        fill_due[m] = cyc + tb_rand_range(4, 40);
      end
    end
    if (ans.status == ANS_FULL) begin
      full_wait.push_back(op);
    end
  endtask

  task automatic answer_read(input meta_op_t op);
    meta_ans_t ans;
    int line;
    dec_job_t job;
    merge_job_t mjob;
    line = int'(op.page) * 64 + int'(op.line);
    answer_of(op, 1'b0, ans);
    if ((ans.status == ANS_DONE) && (line_loc[line] == LOC_RB) && rb_pending[line_slot[line]]) begin
      ans.status = ANS_RETRY;
    end
    if (ans.status == ANS_DONE) begin
      if (op.kind == OP_READ) begin
        if (line_loc[line] == LOC_RB) begin
          ans.action = WR_REALLOC;
        end
        job.tag = '0;
        job.tag.trk = op.trk;
        job.data = stored_line(line);
        job.due = cyc + tb_rand_range(3, 30);
        dec_jobs.push_back(job);
      end else begin
        mjob.trk = op.trk[NW_W-1:0];
        mjob.old = stored_line(line);
        mjob.due = cyc + tb_rand_range(3, 20);
        merge_jobs.push_back(mjob);
        job.tag = '0;
        job.tag.rmw = 1'b1;
        job.tag.trk = op.trk;
        job.data = {16{32'hdead_beef}};
        job.due = cyc + tb_rand_range(3, 30);
        dec_jobs.push_back(job);
      end
    end
    rd_ans_valid <= 1'b1;
    rd_ans <= ans;
  endtask

  task automatic answer_write(input meta_op_t op);
    meta_ans_t ans;
    int line;
    int slot;
    logic [3:0] size;
    logic keep_zero;
    logic realloc;
    logic raw_anyway;
    int unsigned offset_draw;
    line = int'(op.page) * 64 + int'(op.line);
    answer_of(op, op.kind == OP_WRITE, ans);
    if ((op.kind != OP_WRITE) && ((ans.status == ANS_NOROOM) || (ans.status == ANS_NOCHUNK))) begin
      ans.status = ANS_DONE;
    end
    if (ans.status == ANS_DONE) begin
      if (op.kind == OP_WRITE) begin
        size = op.size;
        slot = free_slot();
        keep_zero = (tb_rand_range(0, 1) == 0);
        realloc = (tb_rand_range(0, 9) == 0);
        raw_anyway = (tb_rand_range(0, 9) == 0);
        offset_draw = tb_rand_range(0, 8 - ((size == 0) ? 1 : size));
        if ((size == 0) && keep_zero) begin
          ans.action = WR_NONE;
          line_loc[line] = LOC_ZERO;
        end else if (realloc && (slot >= 0)) begin
          ans.action = WR_REALLOC;
          ans.slot = RB_W'(slot);
          rb_pending[slot] = 1'b1;
          rb_owner[slot] = line;
          line_loc[line] = LOC_RB;
          line_slot[line] = slot;
        end else begin
          ans.action = WR_MEM;
          ans.block = BLOCK_W'(line);
          ans.raw = (size == 8) || raw_anyway;
          ans.offset = ans.raw ? '0 : BUCKET_W'(offset_draw);
          line_loc[line] = LOC_MEM;
          line_offset[line] = ans.offset;
          line_size[line] = size;
          line_raw[line] = ans.raw;
        end
      end else begin
        for (int k = 0; k < 64; k++) begin
          line_loc[int'(op.page)*64+k] = LOC_ZERO;
        end
      end
    end
    wr_ans_valid <= 1'b1;
    wr_ans <= ans;
  endtask

  // one process per cycle: sample at the edge, drive for the next cycle

  int idle_cycles;
  int trace_line;

  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      // held in reset
    end else begin
      // host R
      if (rvalid && rready) begin
        if (exp_r[rid].size() == 0) begin
          fail($sformatf("R beat with no read outstanding on ID %0d", rid));
        end else begin
          exp_r_t e;
          e = exp_r[rid].pop_front();
          if (((rresp != e.resp) || (rlast != e.last) || (ruser != e.user)
              || ((e.resp == 2'd0) && (rdata != e.data)))
              && !(e.err_ok && (rresp == 2'd2) && (rlast == e.last) && (ruser == 1'b0))) begin
            fail($sformatf(
                 "R ID %0d line %0h: resp %0d user %0d last %0d, expected resp %0d user %0d last %0d, data %0h, expected %0h",
                 rid,
                 e.line,
                 rresp,
                 ruser,
                 rlast,
                 e.resp,
                 e.user,
                 e.last,
                 rdata[63:0],
                 e.data[63:0]
                 ));
          end else begin
            passed++;
          end
        end
      end

      // host B
      if (bvalid && bready) begin
        if (exp_b[bid].size() == 0) begin
          fail($sformatf("B with no write outstanding on ID %0d", bid));
        end else begin
          logic [1:0] e;
          e = exp_b[bid].pop_front();
          if (bresp != e) begin
            fail($sformatf("B ID %0d: resp %0d, expected %0d", bid, bresp, e));
          end else begin
            passed++;
          end
        end
      end

      // AR accepted: the read sees every write accepted before it
      if (arvalid && arready) begin
        int   line;
        logic bad;
        line = int'(araddr[HOST_ADDR_W-1:6]);
        bad  = burst_bad(arlen, arsize, arburst, line);
        for (int k = 0; k <= int'(arlen); k++) begin
          exp_r_t e;
          e.last = (k == int'(arlen));
          e.line = 16'(line + k);
          e.data = '0;
          e.user = 1'b0;
          e.err_ok = dir_ar_err_ok;
          if (dir_ar_poison) begin
            e.resp = 2'd2;
            e.user = 1'b1;
          end else if (bad) begin
            e.resp = 2'd2;
          end else if ((line + k) >= int'(HOST_PAGES * 64)) begin
            e.resp = 2'd3;
          end else begin
            e.resp = 2'd0;
            e.data = golden[line+k];
          end
          exp_r[arid].push_back(e);
        end
        arvalid <= 1'b0;
      end

      // command accepted: the page reads as zero from here on
      if (cmd_valid && cmd_ready) begin
        for (int k = 0; k < 64; k++) begin
          golden[int'(cmd.page)*64+k] = '0;
        end
        cmd_valid <= 1'b0;
      end
      if (cmd_done) begin
        cmds_done++;
        if (cmd_err) begin
          fail("command ended with an error");
        end
      end

      // AW accepted
      if (awvalid && awready) begin
        wburst_t b;
        logic [1:0] resp;
        b.id   = awid;
        b.line = int'(awaddr[HOST_ADDR_W-1:6]);
        b.len  = int'(awlen);
        b.bad  = burst_bad(awlen, awsize, awburst, b.line);
        b.fails = dir_aw_fails;
        resp   = (b.bad || b.fails) ? 2'd2 : 2'd0;
        if (!b.bad && ((b.line + b.len) >= int'(HOST_PAGES * 64))) begin
          resp = 2'd3;
        end
        exp_b[awid].push_back(resp);
        w_bursts.push_back(b);
        awvalid <= 1'b0;
      end

      // W accepted, after a read accepted in the same cycle
      if (wvalid && wready) begin
        int line;
        line = w_bursts[0].line + w_beat;
        if (!w_bursts[0].bad && !w_bursts[0].fails && (line < int'(HOST_PAGES * 64))) begin
          golden[line] = merge_line(golden[line], wdata, wstrb);
          if (!(&wstrb)) begin
            partials++;
          end
        end
        wvalid <= 1'b0;
        if (w_beat == w_bursts[0].len) begin
          void'(w_bursts.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // new host requests
      if (traffic_on) begin
        int unsigned ar_roll;
        int unsigned aw_roll;
        int unsigned cmd_roll;
        ar_roll  = tb_rand_range(0, 99);
        aw_roll  = tb_rand_range(0, 99);
        cmd_roll = tb_rand_range(0, 999);
        if ((!arvalid || arready) && (ar_roll < rd_rate)) begin
          new_ar();
        end
        if ((!awvalid || awready) && (aw_roll < wr_rate) && (w_bursts.size() < 8)) begin
          new_aw();
        end
        if (!cmd_valid && (cmd_roll < cmd_rate)) begin
          cmd_valid <= 1'b1;
          cmd.kind  <= (tb_rand_range(0, 1) == 0) ? CMD_ZERO : CMD_DISCARD;
          cmd.page  <= PAGE_W'(tb_rand_range(0, HOST_PAGES - 1));
        end
      end
      if ((!wvalid || wready) && (w_bursts.size() > 0) && !((wvalid && wready) && (w_bursts.size() == 0))) begin
        if (tb_rand_range(0, 9) < 8) begin
          new_w_beat();
        end
      end
      rready <= (tb_rand_range(0, 9) < 8);
      bready <= (tb_rand_range(0, 9) < 8);

      // metadata ops in
      if (rd_op_valid && rd_op_ready) begin
        op_job_t j;
        int unsigned delay;
        if (!hostrd_credit) begin
          fail("read op issued without credit");
        end
        delay = tb_rand_range(3, 6);
        j.op = rd_op;
        j.due = (rd_last_due > int'(cyc)) ? rd_last_due + 1 : int'(cyc) + int'(delay);
        rd_last_due = j.due;
        rd_jobs.push_back(j);
      end
      if (wr_op_valid && wr_op_ready) begin
        op_job_t j;
        int unsigned delay;
        delay = tb_rand_range(3, 6);
        j.op = wr_op;
        j.due = (wr_last_due > int'(cyc)) ? wr_last_due + 1 : int'(cyc) + int'(delay);
        wr_last_due = j.due;
        wr_jobs.push_back(j);
      end
      rd_op_ready <= (tb_rand_range(0, 9) < 8);
      wr_op_ready <= (tb_rand_range(0, 9) < 8);
      hostrd_credit <= (tb_rand_range(0, 19) != 0);

      // wakes
      wake <= '0;
      for (int m = 0; m < MS; m++) begin
        if (model_busy[m] && (fill_due[m] <= int'(cyc))) begin
          wake.fill <= 1'b1;
          wake.mshr <= MSHR_W'(m);
          wake.fill_err <= model_err[m];
          if (model_err[m]) begin
            fail_page = -1;
          end
          model_err[m] = 1'b0;
          model_busy[m] = 1'b0;
          fill_due[m]   = 32'h7fff_ffff;
          break;
        end
      end
      wake.unlock <= (tb_rand_range(0, 29) == 0);
      wake.room <= (tb_rand_range(0, 39) == 0);
      wake.chunk <= (tb_rand_range(0, 39) == 0);

      // answers out, in order per port
      rd_ans_valid <= 1'b0;
      if ((rd_jobs.size() > 0) && (rd_jobs[0].due <= int'(cyc))) begin
        op_job_t j;
        j = rd_jobs.pop_front();
        answer_read(j.op);
      end
      wr_ans_valid <= 1'b0;
      if ((wr_jobs.size() > 0) && (wr_jobs[0].due <= int'(cyc))) begin
        op_job_t j;
        j = wr_jobs.pop_front();
        answer_write(j.op);
      end

      // a free MSHR for the oldest refused op, at times in the cycle of its answer
      if ((full_wait.size() > 0) && (tb_rand_range(0, 3) == 0)) begin
        meta_op_t named;
        named = full_wait.pop_front();
        wake.mshr_free <= 1'b1;
        wake.free_kind <= named.kind;
        wake.free_trk  <= named.trk;
      end

      // decompressor
      dec_out_valid <= 1'b0;
      for (int k = 0; k < dec_jobs.size(); k++) begin
        if (dec_jobs[k].due <= int'(cyc)) begin
          dec_out_valid <= 1'b1;
          dec_out.tag <= dec_jobs[k].tag;
          dec_out.data <= dec_jobs[k].data;
          dec_out.err <= 1'b0;
          dec_out.poison <= 1'b0;
          dec_jobs.delete(k);
          break;
        end
      end

      // compressor, fixed latency
      if (comp_in_valid) begin
        comp_job_t c;
        c.out.tag = comp_in.tag;
        c.out.enc = comp_in.data;
        c.out.size = fake_size(comp_in.data);
        c.out.bits = ENC_BITS_W'(64 * fake_size(comp_in.data));
        c.out.zero = (comp_in.data == '0);
        c.out.raw = (fake_size(comp_in.data) == 8);
        c.due = cyc + IMC_CFG.comp_stages;
        comp_jobs.push_back(c);
      end
      comp_out_valid <= 1'b0;
      if ((comp_jobs.size() > 0) && (comp_jobs[0].due <= int'(cyc))) begin
        comp_job_t c;
        c = comp_jobs.pop_front();
        comp_out_valid <= 1'b1;
        comp_out <= c.out;
      end

      // merge unit: buffer read, two cycles, then the merged line
      wbuf_rd_valid <= 1'b0;
      if ((merge_wait.size() > 0) && (merge_wait[0].due <= int'(cyc))) begin
        merge_job_t mj;
        done_job_t  dj;
        mj = merge_wait.pop_front();
        dj.trk = mj.trk;
        dj.data = merge_line(mj.old, wbuf_rd_data, wbuf_rd_strb);
        dj.due = cyc + tb_rand_range(0, 5);
        done_jobs.push_back(dj);
      end
      if ((merge_jobs.size() > 0) && (merge_jobs[0].due <= int'(cyc))) begin
        merge_job_t mj;
        mj = merge_jobs.pop_front();
        wbuf_rd_valid <= 1'b1;
        wbuf_rd_trk   <= mj.trk;
        mj.due = cyc + 3;
        merge_wait.push_back(mj);
      end
      rmw_done_valid <= 1'b0;
      for (int k = 0; k < done_jobs.size(); k++) begin
        if (done_jobs[k].due <= int'(cyc)) begin
          rmw_done_valid <= 1'b1;
          rmw_done.trk   <= done_jobs[k].trk;
          rmw_done.data  <= done_jobs[k].data;
          rmw_done.err   <= 1'b0;
          done_jobs.delete(k);
          break;
        end
      end

      // memory writes and their responses
      if (mem_wr_valid && mem_wr_ready) begin
        resp_job_t rj;
        if (int'(mem_wr.block) >= PAGES * 64) begin
          fail("memory write outside the test range");
        end else begin
          block_mem[mem_wr.block] = merge_line(block_mem[mem_wr.block], mem_wr.data, mem_wr.strb);
        end
        rj.tag = mem_wr.tag;
        rj.due = cyc + tb_rand_range(2, 20);
        resp_jobs.push_back(rj);
      end
      mem_wr_ready <= (tb_rand_range(0, 9) < 8);
      mem_wr_resp_valid <= 1'b0;
      for (int k = 0; k < resp_jobs.size(); k++) begin
        if (resp_jobs[k].due <= int'(cyc)) begin
          mem_wr_resp_valid <= 1'b1;
          mem_wr_resp.tag   <= resp_jobs[k].tag;
          mem_wr_resp.err   <= 1'b0;
          resp_jobs.delete(k);
          break;
        end
      end
      if (ev_wr_err) begin
        fail("write error reported with no error injected");
      end

      // reallocation buffer
      if (rb_wr_valid) begin
        rb_data[rb_wr.slot] = rb_wr.data;
        rb_pending[rb_wr.slot] = 1'b0;
      end

      if (ev_forward) begin
        forwards++;
      end
      mshr_busy <= model_busy;
      mshr_page <= model_page;
    end
  end

  // run

  function automatic int outstanding();
    int total;
    total = 0;
    for (int i = 0; i < IDS; i++) begin
      total += exp_r[i].size() + exp_b[i].size();
    end
    return total;
  endfunction

  // directed cases, from a quiet port

  function automatic logic model_idle();
    return (outstanding() == 0) && (rd_jobs.size() == 0) && (wr_jobs.size() == 0) && (dec_jobs.size() == 0)
        && (merge_jobs.size() == 0) && (merge_wait.size() == 0) && (done_jobs.size() == 0)
        && (comp_jobs.size() == 0) && (resp_jobs.size() == 0) && (model_busy == '0) && (w_bursts.size() == 0)
        && !arvalid && !awvalid && !wvalid && !cmd_valid;
  endfunction

  task automatic wait_idle(input string name);
    int waited;
    waited = 0;
    while (!model_idle() && (waited < 5000)) begin
      @(posedge clk);
      waited++;
    end
    if (!model_idle()) begin
      fail($sformatf("%s: the port did not go quiet", name));
    end
    repeat (50) @(posedge clk);
  endtask

  // a one-line write of line, and a read of that line gap cycles after its W beat
  task automatic write_then_read(input string name, input int line, input logic [STRB_W-1:0] strb,
                                 input logic fails, input logic err_ok, input logic poison,
                                 input int unsigned gap, input int unsigned fwd_expect);
    int unsigned fwd_before;
    fwd_before = forwards;
    dir_wdata = {8{32'h5a5a_0000 + 32'(line), 32'hc3c3_0000 + 32'(line)}};
    dir_wstrb = strb;
    dir_aw_fails <= fails;
    awid <= AXI_ID_W'(1);
    awaddr <= HOST_ADDR_W'(line * 64);
    awlen <= '0;
    awsize <= 3'd6;
    awburst <= 2'd1;
    awvalid <= 1'b1;
    @(posedge clk);
    while (!(awvalid && awready)) @(posedge clk);
    dir_aw_fails <= 1'b0;
    while (!(wvalid && wready)) @(posedge clk);
    repeat (gap) @(posedge clk);
    dir_ar_err_ok <= err_ok;
    dir_ar_poison <= poison;
    arid <= AXI_ID_W'(2);
    araddr <= HOST_ADDR_W'(line * 64);
    arlen <= '0;
    arsize <= 3'd6;
    arburst <= 2'd1;
    arvalid <= 1'b1;
    @(posedge clk);
    while (!(arvalid && arready)) @(posedge clk);
    dir_ar_err_ok <= 1'b0;
    dir_ar_poison <= 1'b0;
    @(posedge clk);
    wait_idle(name);
    if ((forwards - fwd_before) != fwd_expect) begin
      fail($sformatf("%s: %0d forwards, expected %0d", name, forwards - fwd_before, fwd_expect));
    end else begin
      passed++;
    end
  endtask

  task automatic directed_cases();
    directed = 1'b1;
    wait_idle("start");

    // full write whose fill fails: the read returns the old line or SLVERR
    fail_page = 0;
    fail_write_only = 1'b0;
    fail_delay = 300;
    write_then_read("failed fill", 50, '1, 1'b1, 1'b1, 1'b0, 3, 0);

    // full write to a poisoned page: the read returns SLVERR with RUSER 1
    poison_page = 1;
    write_then_read("poisoned page", 64 + 51, '1, 1'b1, 1'b0, 1'b1, 2, 0);
    poison_page = -1;

    // partial write whose write op meets a failed fill after its merge
    fail_page = 2;
    fail_write_only = 1'b1;
    fail_delay = 120;
    write_then_read("failed fill after merge", 128 + 52, 64'hffff, 1'b1, 1'b1, 1'b0, 2, 0);

    // committed full write: the read takes its data by a forward
    write_then_read("committed write", 53, '1, 1'b0, 1'b0, 1'b0, 2, 1);
    directed = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("rd_rate=%d", rd_rate)) rd_rate = 40;
    if (!$value$plusargs("wr_rate=%d", wr_rate)) wr_rate = 30;
    if (!$value$plusargs("bad_rate=%d", bad_rate)) bad_rate = 3;
    if (!$value$plusargs("cmd_rate=%d", cmd_rate)) cmd_rate = 2;
    // +hot_lines=N keeps bursts to the first N lines of each page, so reads and writes meet
    if (!$value$plusargs("hot_lines=%d", hot_lines)) hot_lines = 64;
    passed = 0;
    failed = 0;
    cyc = 0;
    forwards = 0;
    partials = 0;
    cmds_done = 0;
    w_beat = 0;
    rd_last_due = 0;
    wr_last_due = 0;
    traffic_on = 1'b0;
    directed = 1'b0;
    dir_wdata = '0;
    dir_wstrb = '0;
    dir_aw_fails = 1'b0;
    dir_ar_err_ok = 1'b0;
    dir_ar_poison = 1'b0;
    poison_page = -1;
    fail_page = -1;
    fail_write_only = 1'b0;
    fail_delay = 0;
    model_err = '0;
    for (int l = 0; l < PAGES * 64; l++) begin
      golden[l] = '0;
      line_loc[l] = LOC_ZERO;
      line_offset[l] = '0;
      line_size[l] = '0;
      line_raw[l] = 1'b0;
      line_slot[l] = 0;
      block_mem[l] = '0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      rb_data[s] = '0;
      rb_pending[s] = 1'b0;
      rb_owner[s] = -1;
    end
    for (int m = 0; m < MS; m++) begin
      fill_due[m] = 32'h7fff_ffff;
    end
    regs = '0;
    regs.host_pages = (PAGE_W + 1)'(HOST_PAGES);
    host_open = 1'b0;
    awvalid = 1'b0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
    rready = 1'b0;
    rd_op_ready = 1'b0;
    wr_op_ready = 1'b0;
    rd_ans_valid = 1'b0;
    rd_ans = '0;
    wr_ans_valid = 1'b0;
    wr_ans = '0;
    wake = '0;
    mshr_busy = '0;
    mshr_page = '0;
    model_busy = '0;
    model_page = '0;
    hostrd_credit = 1'b0;
    comp_out_valid = 1'b0;
    comp_out = '0;
    dec_out_valid = 1'b0;
    dec_out = '0;
    wbuf_rd_valid = 1'b0;
    wbuf_rd_trk = '0;
    rmw_done_valid = 1'b0;
    rmw_done = '0;
    mem_wr_ready = 1'b0;
    mem_wr_resp_valid = 1'b0;
    mem_wr_resp = '0;
    cmd_valid = 1'b0;
    cmd = '0;

    // reset falls at time 1, so a run from random state sees its falling edge
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // closed port: nothing is accepted, and the requests held meanwhile go through once it opens
    arvalid <= 1'b1;
    araddr <= '0;
    arlen <= '0;
    arsize <= 3'd6;
    arburst <= 2'd1;
    awvalid <= 1'b1;
    awaddr <= '0;
    awlen <= '0;
    awsize <= 3'd6;
    awburst <= 2'd1;
    cmd_valid <= 1'b1;
    cmd.kind <= CMD_ZERO;
    cmd.page <= '0;
    repeat (20) begin
      @(posedge clk);
      if (arready || awready || wready || cmd_ready) begin
        fail("port ready before it is open");
      end
    end
    host_open <= 1'b1;

    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on  = 1'b0;
    idle_cycles = 0;
    while ((outstanding() > 0 || arvalid || awvalid || wvalid || cmd_valid) && (idle_cycles < 20000)) begin
      @(posedge clk);
      idle_cycles++;
    end
    repeat (50) @(posedge clk);
    if (outstanding() > 0) begin
      fail($sformatf("%0d responses never came", outstanding()));
    end
    directed_cases();
    $display("forwards %0d, partial lines %0d, commands %0d", forwards, partials, cmds_done);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "host port test failed");
    end
    $finish;
  end

endmodule

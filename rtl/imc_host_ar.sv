module imc_host_ar #(
    parameter imc_pkg::imc_cfg_t CFG    = imc_pkg::IMC_CFG,
    parameter type               regs_t = imc_pkg::imc_regs_t
) (
    input logic  clk,
    input logic  rst_n,
    input regs_t regs,
    input logic  host_open,
    input logic  hold,
    input logic  trk_free,

    input  logic [   imc_pkg::AXI_ID_W-1:0] s_axi_arid,
    input  logic [imc_pkg::HOST_ADDR_W-1:0] s_axi_araddr,
    input  logic [                     7:0] s_axi_arlen,
    input  logic [                     2:0] s_axi_arsize,
    input  logic [                     1:0] s_axi_arburst,
    input  logic                            s_axi_arvalid,
    output logic                            s_axi_arready,

    // write line allocated in this cycle, ordered after a read accepted with it
    input logic                                  w_alloc,
    input logic [$clog2(CFG.write_trackers)-1:0] w_alloc_trk,
    input logic [      imc_pkg::HOST_LINE_W-1:0] w_alloc_line,

    // next write line, checked against read lines not yet allocated
    input  logic [imc_pkg::HOST_LINE_W-1:0] w_next_line,
    output logic                            w_conflict,

    output logic       ar_take,
    output logic [1:0] ar_take_seq,
    output logic       burst_done,
    output logic [1:0] burst_done_seq,
    output logic       empty,

    // read lines in order
    output logic                                  line_valid,
    input  logic                                  line_ready,
    output logic [      imc_pkg::HOST_LINE_W-1:0] line_addr,
    output logic [         imc_pkg::AXI_ID_W-1:0] line_id,
    output logic [         imc_pkg::AXI_ID_W-1:0] line_id_other,
    output logic                                  line_id_switch,
    output logic                                  line_last,
    output logic [                           1:0] line_resp,
    output logic                                  line_after_write,
    output logic [$clog2(CFG.write_trackers)-1:0] line_after_trk
);

  import imc_pkg::*;

  localparam int unsigned WT_W = $clog2(CFG.write_trackers);
  localparam int unsigned ROOM_W = $clog2(CFG.read_trackers + 1);
  localparam logic [ROOM_W-1:0] BURST_LINES = ROOM_W'(4);
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [2:0] SIZE_LINE = 3'd6;

  typedef struct packed {
    logic                   valid;
    logic [AXI_ID_W-1:0]    id;
    logic [HOST_LINE_W-1:0] line;
    logic [7:0]             left;
    logic                   err;
    logic                   oob;
    logic [1:0]             seq;
    logic                   after_valid;
    logic [WT_W-1:0]        after_trk;
    logic [HOST_LINE_W-1:0] after_line;
  } ar_entry_t;

  ar_entry_t head_q;
  ar_entry_t next_q;
  ar_entry_t incoming;
  logic [HOST_LINE_W-1:0] check_line_q;
  logic [1:0] seq_q;
  logic pop;
  logic head_last;
  logic [6:0] span_end;
  logic burst_bad;
  logic [ROOM_W-1:0] room_q;
  logic [ROOM_W-1:0] claim;
  logic head_extra;
  logic extra_take;

  // burst check
  assign span_end = {1'b0, s_axi_araddr[11:6]} + {4'b0, s_axi_arlen[2:0]};
  assign burst_bad = (s_axi_arsize != SIZE_LINE)
                  || (s_axi_arlen > 8'd3)
                  || ((s_axi_arburst != BURST_INCR) && (s_axi_arburst != BURST_FIXED))
                  || ((s_axi_arburst == BURST_FIXED) && (s_axi_arlen != 8'd0))
                  || span_end[6];

  always_comb begin
    incoming = '0;
    incoming.valid = 1'b1;
    incoming.id = s_axi_arid;
    incoming.line = s_axi_araddr[HOST_ADDR_W-1:6];
    incoming.left = s_axi_arlen;
    incoming.err = burst_bad;
    incoming.oob = ({1'b0, s_axi_araddr[HOST_ADDR_W-1:12]} >= regs.host_pages);
    incoming.seq = seq_q;
    incoming.after_valid = w_alloc;
    incoming.after_trk = w_alloc_trk;
    incoming.after_line = w_alloc_line;
  end

  // tracker room
  // a burst is taken only while the trackers that are neither held nor
  // claimed can take the largest burst that passes its checks, and it claims
  // its last four lines, so reads that hold every tracker never keep the
  // stage from draining for a page command; the earlier lines of a longer,
  // failed burst take unclaimed room one at a time, and nothing is taken
  // behind them
  assign claim = (s_axi_arlen > 8'd3) ? BURST_LINES : ROOM_W'(s_axi_arlen) + ROOM_W'(1);
  assign head_extra = head_q.valid && (head_q.left > 8'd3);
  assign extra_take = head_extra && line_ready && (room_q != '0);

  assign s_axi_arready = host_open && !hold && !next_q.valid && !head_extra
                      && (room_q >= BURST_LINES);
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign ar_take_seq = seq_q;

  // line split
  assign head_last = (head_q.left == 8'd0);
  assign pop = head_q.valid && line_ready && head_last;

  assign line_valid = head_q.valid && (!head_extra || (room_q != '0));
  assign line_addr = head_q.line;
  assign line_id = head_q.id;
  // the ID at the head in the next cycle: this one, or the other one when the head moves on
  assign line_id_other = next_q.valid ? next_q.id : incoming.id;
  assign line_id_switch = pop || !head_q.valid;
  assign line_last = head_last;
  assign line_after_write = head_q.after_valid && (head_q.after_line == head_q.line) && !head_q.err;
  assign line_after_trk = head_q.after_trk;

  always_comb begin
    if (head_q.err) begin
      line_resp = RESP_SLVERR;
    end else if (head_q.oob) begin
      line_resp = RESP_DECERR;
    end else begin
      line_resp = RESP_OKAY;
    end
  end

  assign burst_done = pop;
  assign burst_done_seq = head_q.seq;
  // failed lines read nothing, so a command may pass them
  assign empty = !head_q.valid || (head_q.err && !next_q.valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      next_q <= '0;
      seq_q <= '0;
      check_line_q <= '0;
      room_q <= ROOM_W'(CFG.read_trackers);
    end else begin
      room_q <= room_q - (ar_take ? claim : '0) - ROOM_W'(extra_take) + ROOM_W'(trk_free);
      if (ar_take) begin
        seq_q <= seq_q + 2'd1;
      end
      if (pop || !head_q.valid) begin
        if (next_q.valid) begin
          head_q <= next_q;
          next_q <= ar_take ? incoming : '0;
          check_line_q <= next_q.line;
        end else begin
          head_q <= ar_take ? incoming : '0;
          check_line_q <= incoming.line;
        end
      end else begin
        // a burst that passed its check stays in one page, and the lines of
        // one that failed carry no address that anything reads
        if (line_valid && line_ready) begin
          head_q.line[5:0] <= head_q.line[5:0] + 6'd1;
          head_q.left <= head_q.left - 8'd1;
          check_line_q[5:0] <= check_line_q[5:0] + 6'd1;
        end
        if (ar_take) begin
          next_q <= incoming;
        end
      end
    end
  end

  // pending lines of both entries against the next write line; W ready waits
  // for this check, so it reads its own copy of the head line, because the
  // trackers load the other one heavily
  function automatic logic covers(input logic valid, input logic err,
                                  input logic [HOST_LINE_W-1:0] start, input logic [7:0] left,
                                  input logic [HOST_LINE_W-1:0] line);
    logic [5:0] distance;
    distance = line[5:0] - start[5:0];
    return valid && !err && (start[HOST_LINE_W-1:6] == line[HOST_LINE_W-1:6]) && ({2'b0, distance} <= left);
  endfunction

  assign w_conflict = covers(
      head_q.valid, head_q.err, check_line_q, head_q.left, w_next_line
  ) || covers(
      next_q.valid, next_q.err, next_q.line, next_q.left, w_next_line
  );

  // checks
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ));
  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !host_open |-> !s_axi_arready);
  a_check_line :
  assert property (@(posedge clk) disable iff (!rst_n) head_q.valid |-> (check_line_q == head_q.line));
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) next_q.valid |-> head_q.valid);
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) room_q <= ROOM_W'(CFG.read_trackers));
  a_claimed_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    not ((line_valid && !head_extra && !line_ready) [* 3]));

endmodule

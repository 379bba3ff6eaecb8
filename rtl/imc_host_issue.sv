module imc_host_issue #(
    parameter  imc_pkg::imc_cfg_t CFG   = imc_pkg::IMC_CFG,
    parameter  type               op_t  = imc_pkg::meta_op_t,
    parameter  type               ans_t = imc_pkg::meta_ans_t,
    localparam int unsigned       NR_W  = $clog2(CFG.read_trackers),
    localparam int unsigned       NW_W  = $clog2(CFG.write_trackers)
) (
    input logic clk,
    input logic rst_n,
    input logic hostrd_credit,
    input logic fwd_busy,

    // read trackers
    input  logic                            rd_any_req,
    input  logic [                NR_W-1:0] rd_gnt_trk,
    input  logic [imc_pkg::HOST_LINE_W-1:0] rd_gnt_line,
    output logic                            rd_take,
    input  logic                            direct_ok,
    input  logic [                NR_W-1:0] direct_trk,
    input  logic [imc_pkg::HOST_LINE_W-1:0] direct_line,
    output logic                            direct_take,

    // write trackers and commands
    input  logic                                         rmw_gnt_valid,
    input  logic              [                NW_W-1:0] rmw_gnt_trk,
    input  logic              [imc_pkg::HOST_LINE_W-1:0] rmw_gnt_line,
    output logic                                         rmw_take,
    input  logic                                         wr_gnt_valid,
    input  logic              [                NW_W-1:0] wr_gnt_trk,
    input  logic              [imc_pkg::HOST_LINE_W-1:0] wr_gnt_line,
    input  logic              [     imc_pkg::SIZE_W-1:0] wr_gnt_size,
    output logic                                         wr_take,
    input  logic                                         cmd_gnt_valid,
    input  imc_pkg::op_kind_e                            cmd_gnt_kind,
    input  logic              [     imc_pkg::PAGE_W-1:0] cmd_page,
    output logic                                         cmd_take,

    // op ports
    output logic rd_op_valid,
    output op_t  rd_op,
    input  logic rd_op_ready,
    output logic wr_op_valid,
    output op_t  wr_op,
    input  logic wr_op_ready,

    // answers by kind
    input  logic rd_ans_valid,
    input  ans_t rd_ans,
    input  logic wr_ans_valid,
    input  ans_t wr_ans,
    output logic read_ans_valid,
    output logic rmw_ans_valid,
    output logic write_ans_valid,
    output logic cmd_ans_valid
);

  import imc_pkg::*;

  localparam int unsigned HOST_LINE = HOST_LINE_W;

  assign read_ans_valid  = rd_ans_valid && (rd_ans.kind == OP_READ);
  assign rmw_ans_valid   = rd_ans_valid && (rd_ans.kind == OP_RMW_READ);
  assign write_ans_valid = wr_ans_valid && (wr_ans.kind == OP_WRITE);
  assign cmd_ans_valid   = wr_ans_valid && (wr_ans.kind != OP_WRITE);

  // read op port: read trackers and partial-write reads take turns
  logic rd_q;
  op_t  rd_op_q;
  op_t  rd_next;
  logic rd_load;
  logic rd_turn_q;
  logic pick_rmw;

  // a queued forward holds read issue, so that the read buffer write port frees up
  assign rd_load = (!rd_q || (rd_op_valid && rd_op_ready)) && hostrd_credit && !fwd_busy;
  // any request gets a grant, so the request OR stands in for the later grant OR
  assign pick_rmw = rmw_gnt_valid && (rd_turn_q || !rd_any_req);
  assign rd_take = rd_load && rd_any_req && !pick_rmw;
  assign rmw_take = rd_load && pick_rmw;
  assign direct_take = rd_load && direct_ok && !rd_any_req && !pick_rmw;
  assign rd_op_valid = rd_q && hostrd_credit;
  assign rd_op = rd_op_q;

  // The next op is chosen by the requests alone and loaded on every free
  // cycle, so the credit, which comes late, drives only the load.
  always_comb begin
    rd_next = '0;
    rd_next.kind = OP_READ;
    if (pick_rmw) begin
      rd_next.kind = OP_RMW_READ;
      rd_next.page = rmw_gnt_line[HOST_LINE-1:6];
      rd_next.line = rmw_gnt_line[5:0];
      rd_next.trk  = TRK_W'(rmw_gnt_trk);
    end else if (rd_any_req) begin
      rd_next.page = rd_gnt_line[HOST_LINE-1:6];
      rd_next.line = rd_gnt_line[5:0];
      rd_next.trk  = TRK_W'(rd_gnt_trk);
    end else begin
      rd_next.page = direct_line[HOST_LINE-1:6];
      rd_next.line = direct_line[5:0];
      rd_next.trk  = TRK_W'(direct_trk);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= 1'b0;
      rd_op_q <= '0;
      rd_turn_q <= 1'b0;
    end else begin
      if (rd_load) begin
        rd_q <= rd_take || rmw_take || direct_take;
        rd_op_q <= rd_next;
      end else if (rd_op_valid && rd_op_ready) begin
        rd_q <= 1'b0;
      end
      if (rd_take || rmw_take || direct_take) begin
        rd_turn_q <= !pick_rmw;
      end
    end
  end

  // write op port: commands first
  logic wr_q;
  op_t  wr_op_q;
  logic wr_load;

  assign wr_load = !wr_q || (wr_op_valid && wr_op_ready);
  assign cmd_take = wr_load && cmd_gnt_valid;
  assign wr_take = wr_load && wr_gnt_valid && !cmd_gnt_valid;
  assign wr_op_valid = wr_q;
  assign wr_op = wr_op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= 1'b0;
      wr_op_q <= '0;
    end else begin
      if (wr_load) begin
        wr_q <= cmd_take || wr_take;
      end
      if (cmd_take) begin
        wr_op_q.kind <= cmd_gnt_kind;
        wr_op_q.page <= cmd_page;
        wr_op_q.line <= '0;
        wr_op_q.trk  <= '0;
        wr_op_q.size <= '0;
      end else if (wr_take) begin
        wr_op_q.kind <= OP_WRITE;
        wr_op_q.page <= wr_gnt_line[HOST_LINE-1:6];
        wr_op_q.line <= wr_gnt_line[5:0];
        wr_op_q.trk  <= TRK_W'(wr_gnt_trk);
        wr_op_q.size <= wr_gnt_size;
      end
    end
  end

  // checks
  a_rd_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_q && !(rd_op_valid && rd_op_ready) |=> rd_q && $stable(
      rd_op_q
  ));
  a_wr_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_op_valid && !wr_op_ready |=> wr_op_valid && $stable(
      wr_op
  ));
  a_rd_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_q && !hostrd_credit |=> rd_q && $stable(rd_op_q));
  a_rd_ans_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_ans_valid |-> (rd_ans.kind == OP_READ) || (rd_ans.kind == OP_RMW_READ));
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rd_take, rmw_take, direct_take}));

endmodule

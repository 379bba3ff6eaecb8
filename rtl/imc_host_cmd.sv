module imc_host_cmd #(
    parameter  imc_pkg::imc_cfg_t CFG    = imc_pkg::IMC_CFG,
    parameter  type               cmd_t  = imc_pkg::page_cmd_t,
    parameter  type               ans_t  = imc_pkg::meta_ans_t,
    parameter  type               wake_t = imc_pkg::meta_wake_t,
    localparam int unsigned       MS_W   = $clog2(CFG.mshrs)
) (
    input logic clk,
    input logic rst_n,
    input logic host_open,

    input  logic cmd_valid,
    input  cmd_t cmd,
    output logic cmd_ready,
    output logic cmd_done,
    output logic cmd_err,

    // reads that passed their checks are split before a command is taken
    input  logic ar_empty,
    output logic ar_hold,

    output logic                       accept,
    output logic [imc_pkg::PAGE_W-1:0] accept_page,
    output logic                       active,
    output logic [imc_pkg::PAGE_W-1:0] page,
    output logic                       finish,
    output logic                       supersede,
    output logic                       repack,
    input  logic                       wait_rd,
    input  logic                       wait_wr,

    input  wake_t             wake,
    input  logic              ans_valid,
    input  ans_t              ans,
    output logic              gnt_valid,
    output imc_pkg::op_kind_e gnt_kind,
    input  logic              take
);

  import imc_pkg::*;

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_ORDER = 3'd1,
    ST_READY = 3'd2,
    ST_OP    = 3'd3,
    ST_SLEEP = 3'd4
  } state_e;

  state_e state_q;
  logic seen_q;
  cmd_kind_e kind_q;
  logic [PAGE_W-1:0] page_q;
  logic [2:0] sleep_q;
  logic [MS_W-1:0] mshr_q;
  logic [2:0] wake_sleep[2];
  logic [MS_W-1:0] wake_mshr[2];
  logic [1:0] woken;
  logic [1:0] failed;
  logic [1:0] named;

  // a command is taken a cycle after it is first seen, so its page and kind reach
  // the trackers from registers rather than from the input
  assign cmd_ready = host_open && (state_q == ST_IDLE) && ar_empty && seen_q;
  assign ar_hold = cmd_valid && (state_q == ST_IDLE);
  assign accept = cmd_valid && cmd_ready;
  assign accept_page = page_q;
  assign active = (state_q != ST_IDLE);
  assign page = page_q;
  assign repack = (kind_q == CMD_REPACK);
  assign supersede = (state_q == ST_ORDER) && !repack;
  assign gnt_valid = (state_q == ST_READY);

  always_comb begin
    case (kind_q)
      CMD_DISCARD: gnt_kind = OP_DISCARD;
      CMD_REPACK:  gnt_kind = OP_REPACK;
      default:     gnt_kind = OP_ZERO;
    endcase
  end

  // wakes of the answer and of the sleeping command
  assign wake_sleep[0] = sleep_of(ans.status);
  assign wake_mshr[0]  = MS_W'(ans.mshr);
  assign wake_sleep[1] = sleep_q;
  assign wake_mshr[1]  = mshr_q;
  assign named[0]      = wake.mshr_free && (wake.free_kind == gnt_kind);
  assign named[1]      = named[0];

  imc_host_wake #(
      .CFG   (CFG),
      .wake_t(wake_t),
      .N     (2)
  ) u_wake (
      .sleep (wake_sleep),
      .mshr  (wake_mshr),
      .wake  (wake),
      .named (named),
      .woken (woken),
      .failed(failed)
  );

  always_comb begin
    finish = 1'b0;
    if ((state_q == ST_OP) && ans_valid) begin
      finish = (ans.status == ANS_DONE) || (ans.status == ANS_ERROR) || failed[0];
    end
    if ((state_q == ST_SLEEP) && failed[1]) begin
      finish = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      seen_q   <= 1'b0;
      kind_q   <= CMD_ZERO;
      page_q   <= '0;
      sleep_q  <= SL_NONE;
      mshr_q   <= '0;
      cmd_done <= 1'b0;
      cmd_err  <= 1'b0;
    end else begin
      seen_q   <= cmd_valid && (state_q == ST_IDLE) && !accept;
      cmd_done <= finish;
      cmd_err  <= finish && !(ans_valid && (ans.status == ANS_DONE) && (state_q == ST_OP));
      case (state_q)
        ST_IDLE: begin
          if (cmd_valid) begin
            page_q <= cmd.page;
            kind_q <= cmd.kind;
          end
          if (accept) begin
            state_q <= ST_ORDER;
          end
        end
        ST_ORDER: begin
          if (!wait_rd && !wait_wr) begin
            state_q <= ST_READY;
          end
        end
        ST_READY: begin
          if (take) begin
            state_q <= ST_OP;
          end
        end
        ST_OP: begin
          if (ans_valid) begin
            if (finish) begin
              state_q <= ST_IDLE;
            end else if ((ans.status == ANS_RETRY) || woken[0]) begin
              state_q <= ST_READY;
            end else begin
              state_q <= ST_SLEEP;
              sleep_q <= wake_sleep[0];
              mshr_q  <= wake_mshr[0];
            end
          end
        end
        ST_SLEEP: begin
          if (finish) begin
            state_q <= ST_IDLE;
          end else if (woken[1]) begin
            state_q <= ST_READY;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // checks
  a_ans :
  assert property (@(posedge clk) disable iff (!rst_n) ans_valid |-> state_q == ST_OP);
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> gnt_valid);
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  a_one :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !active);
  a_accept_page :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (page_q == cmd.page));
  a_accept_kind :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (kind_q == cmd.kind));

endmodule

module imc_csr_cmd
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG,
  parameter int unsigned WORD_W = 32
) (
  input  logic                clk,
  input  logic                rst_n,

  // register writes, decoded
  input  logic                write_access,
  input  logic                cmd_sel,
  input  logic                page_sel,
  input  logic                count_sel,
  input  logic                status_sel,
  input  logic [WORD_W-1:0]   wdata,
  input  logic [WORD_W/8-1:0] wstrb,
  input  logic [PAGE_W:0]     host_pages,
  input  logic                host_open,

  // register images
  output logic [1:0]          kind,
  output logic [PAGE_W-1:0]   page,
  output logic [PAGE_W:0]     count,
  output logic                running,
  output logic                done,
  output logic                error,
  output logic                rejected,
  output logic                skipped,
  output logic                go_refused,
  output logic                go_rejected,

  // to the command engine
  output logic                cmd_go,
  output cmd_kind_e           cmd_kind,
  output logic [PAGE_W-1:0]   cmd_start,
  output logic [PAGE_W:0]     cmd_count,
  input  logic                cmd_busy,
  input  logic                cmd_done,
  input  logic                cmd_err,
  input  logic                cmd_skip
);

  localparam int unsigned GO_BIT = 31;
  localparam int unsigned DONE_BIT = 1;
  localparam int unsigned ERROR_BIT = 2;
  localparam int unsigned REJECTED_BIT = 3;
  localparam int unsigned SKIPPED_BIT = 4;
  localparam logic [1:0] KIND_RESERVED = 2'd3;

  logic       range_bad_q;
  logic       go_write;
  logic       go_taken;
  logic       go_reject;
  logic       go_start;
  logic [1:0] kind_next;

  // start
  assign running     = cmd_busy || cmd_go;
  assign go_write    = write_access && cmd_sel && wstrb[GO_BIT/8] && wdata[GO_BIT];
  assign go_refused  = go_write && (running || !host_open);
  assign go_taken    = go_write && !go_refused;
  assign kind_next   = wstrb[0] ? wdata[1:0] : kind;
  assign go_reject   = (kind_next == KIND_RESERVED) || (count == '0) || range_bad_q;
  assign go_start    = go_taken && !go_reject;
  assign go_rejected = go_taken && go_reject;

  // parameters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind        <= '0;
      page        <= '0;
      count       <= '0;
      range_bad_q <= 1'b0;
    end else begin
      if (write_access && !go_refused) begin
        if (cmd_sel) begin
          kind <= kind_next;
        end
        if (page_sel) begin
          page <= PAGE_W'(apb_merge(WORD_W'(page), wdata, wstrb));
        end
        if (count_sel) begin
          count <= (PAGE_W + 1)'(apb_merge(WORD_W'(count), wdata, wstrb));
        end
      end

      // a write of the parameters is always a whole transfer ahead of GO
      range_bad_q <= ((PAGE_W + 2)'(page) + (PAGE_W + 2)'(count)) > (PAGE_W + 2)'(host_pages);
    end
  end

  // command handed to the engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_go    <= 1'b0;
      cmd_kind  <= CMD_ZERO;
      cmd_start <= '0;
      cmd_count <= '0;
    end else begin
      cmd_go <= go_start;
      if (go_start) begin
        cmd_kind  <= cmd_kind_e'(kind_next);
        cmd_start <= page;
        cmd_count <= count;
      end
    end
  end

  // status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done     <= 1'b0;
      error    <= 1'b0;
      rejected <= 1'b0;
      skipped  <= 1'b0;
    end else begin
      if (write_access && status_sel && wstrb[0]) begin
        done     <= done && !wdata[DONE_BIT];
        error    <= error && !wdata[ERROR_BIT];
        rejected <= rejected && !wdata[REJECTED_BIT];
        skipped  <= skipped && !wdata[SKIPPED_BIT];
      end
      if (cmd_done || go_rejected) begin
        done <= 1'b1;
      end
      if (cmd_err) begin
        error <= 1'b1;
      end
      if (cmd_skip) begin
        skipped <= 1'b1;
      end
      if (go_rejected) begin
        rejected <= 1'b1;
      end
    end
  end

  // checks
  a_go_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_go |=> !cmd_go);

  a_go_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_go |-> !cmd_busy && host_open);

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_busy |-> $stable(cmd_kind) && $stable(cmd_start) && $stable(cmd_count));

  a_one_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({cmd_sel, page_sel, count_sel, status_sel}));

endmodule

module imc_capacity
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG,
  parameter type wr_req_t = mem_wr_req_t,
  parameter type wr_resp_t = mem_wr_resp_t,
  parameter type cmd_t = page_cmd_t,
  parameter type freed_t = page_freed_t
) (
  input  logic                clk,
  input  logic                rst_n,
  input  imc_regs_t           regs,

  // initialization writes
  output logic                mem_wr_valid,
  output wr_req_t             mem_wr,
  input  logic                mem_wr_ready,
  input  logic                mem_wr_resp_valid,
  input  wr_resp_t            mem_wr_resp,

  // allocator
  output logic                alloc_start,
  input  logic                alloc_ready,
  output logic                free_valid,
  output logic [PTR_W-1:0]    free_ptr,
  input  logic                free_ready,

  // chunks returned by the repack engines
  input  logic                rp_free_valid,
  input  logic [PTR_W-1:0]    rp_free_ptr,
  output logic                rp_free_ready,

  // host port
  output logic                host_open,
  output logic                cmd_valid,
  output cmd_t                cmd,
  input  logic                cmd_ready,
  input  logic                cmd_done,
  input  logic                cmd_err,

  // tight repacks
  output logic                tight_valid,
  output logic [PAGE_W-1:0]   tight_page,
  input  logic                tight_ready,
  input  logic                tight_done,
  input  logic                tight_fail,

  // zeroed entries from the metadata cache
  input  logic                page_freed_valid,
  input  freed_t              page_freed,

  // page commands from the registers
  input  logic                cmd_go,
  input  cmd_kind_e           cmd_kind,
  input  logic [PAGE_W-1:0]   cmd_start,
  input  logic [PAGE_W:0]     cmd_count,

  // status
  output logic                init_busy,
  output logic                init_done,
  output logic                init_failed,
  output logic                cmd_busy,
  output logic                ev_cmd_done,
  output logic                ev_cmd_err,
  output logic                ev_init_err,
  output logic                ev_lost,
  output logic [3:0]          ev_lost_count
);

  localparam int unsigned OUTSTANDING_W = 9;

  typedef enum logic [2:0] {
    INIT_IDLE,
    INIT_WRITE,
    INIT_DRAIN,
    INIT_ALLOC,
    INIT_OPEN,
    INIT_FAILED
  } init_state_e;

  typedef enum logic [2:0] {
    CMD_IDLE,
    CMD_SEND,
    CMD_WAIT,
    CMD_TIGHT,
    CMD_TIGHT_WAIT,
    CMD_FREE
  } cmd_state_e;

  init_state_e init_state;
  logic [PAGE_W:0] init_page;
  logic [OUTSTANDING_W-1:0] init_outstanding;
  logic init_error;
  logic enable_q;
  logic init_issue;

  cmd_state_e cmd_state;
  cmd_kind_e cmd_kind_q;
  logic [PAGE_W-1:0] cmd_page;
  logic [PAGE_W:0] cmd_left;
  logic cmd_error;

  logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] free_list;
  logic [CHUNKS_PER_PAGE-1:0] free_pending;
  logic [$clog2(CHUNKS_PER_PAGE)-1:0] free_index;
  logic freed_seen;
  logic cmd_free_valid;
  logic cmd_free_ready;
  logic cmd_turn;
  logic prefer_rp_q;


  // initialization sequence
  assign init_issue = (init_state == INIT_WRITE) && mem_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_state       <= INIT_IDLE;
      init_page        <= '0;
      init_outstanding <= '0;
      init_error       <= 1'b0;
      enable_q         <= 1'b0;
    end else begin
      enable_q <= regs.enable;
      init_outstanding <= init_outstanding + OUTSTANDING_W'(init_issue)
                          - OUTSTANDING_W'(mem_wr_resp_valid);
      if (mem_wr_resp_valid && mem_wr_resp.err) begin
        init_error <= 1'b1;
      end

      case (init_state)
        INIT_IDLE: begin
          if (regs.enable && !enable_q) begin
            init_state <= (regs.host_pages == '0) ? INIT_DRAIN : INIT_WRITE;
            init_page  <= '0;
            init_error <= 1'b0;
          end
        end
        INIT_WRITE: begin
          if (init_issue) begin
            init_page <= init_page + 1'b1;
            if (init_page + 1'b1 == regs.host_pages) begin
              init_state <= INIT_DRAIN;
            end
          end
        end
        INIT_DRAIN: begin
          if (init_outstanding == '0 && !mem_wr_resp_valid) begin
            init_state <= init_error ? INIT_FAILED : INIT_ALLOC;
          end
        end
        INIT_ALLOC: begin
          init_state <= INIT_OPEN;
        end
        INIT_OPEN: begin
          if (!regs.enable) begin
            init_state <= INIT_IDLE;
          end
        end
        INIT_FAILED: begin
          if (!regs.enable) begin
            init_state <= INIT_IDLE;
          end
        end
        default: init_state <= INIT_IDLE;
      endcase
    end
  end

  always_comb begin
    mem_wr       = '0;
    mem_wr.block = regs.meta_base + BLOCK_W'(init_page);
    mem_wr.strb  = '1;
    mem_wr.tag   = MEM_TAG_W'(init_page);
  end

  assign mem_wr_valid = (init_state == INIT_WRITE);
  assign alloc_start  = (init_state == INIT_ALLOC);
  assign host_open    = (init_state == INIT_OPEN) && alloc_ready;
  assign init_busy    = (init_state == INIT_WRITE) || (init_state == INIT_DRAIN)
                        || (init_state == INIT_ALLOC)
                        || ((init_state == INIT_OPEN) && !alloc_ready);
  assign init_done    = host_open;
  assign init_failed  = (init_state == INIT_FAILED);
  assign ev_init_err  = mem_wr_resp_valid && mem_wr_resp.err;

  // page commands, one page at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state  <= CMD_IDLE;
      cmd_kind_q <= CMD_ZERO;
      cmd_page   <= '0;
      cmd_left   <= '0;
      cmd_error  <= 1'b0;
    end else begin
      case (cmd_state)
        CMD_IDLE: begin
          if (cmd_go && host_open && cmd_count != '0) begin
            cmd_state  <= CMD_SEND;
            cmd_kind_q <= cmd_kind;
            cmd_page   <= cmd_start;
            cmd_left   <= cmd_count;
            cmd_error  <= 1'b0;
          end
        end
        CMD_SEND: begin
          if (cmd_ready) begin
            cmd_state <= CMD_WAIT;
          end
        end
        // a repack command orders the page first, then repacks it
        CMD_WAIT: begin
          if (cmd_done) begin
            cmd_error <= cmd_error || cmd_err;
            cmd_state <= (cmd_kind_q == CMD_REPACK && !cmd_err) ? CMD_TIGHT : CMD_FREE;
          end
        end
        CMD_TIGHT: begin
          if (tight_ready) begin
            cmd_state <= CMD_TIGHT_WAIT;
          end
        end
        CMD_TIGHT_WAIT: begin
          if (tight_done) begin
            cmd_error <= cmd_error || tight_fail;
            cmd_state <= CMD_FREE;
          end
        end
        CMD_FREE: begin
          if (free_pending == '0 && !page_freed_valid) begin
            cmd_left <= cmd_left - 1'b1;
            cmd_page <= cmd_page + 1'b1;
            cmd_state <= (cmd_left == (PAGE_W + 1)'(1)) ? CMD_IDLE : CMD_SEND;
          end
        end
        default: cmd_state <= CMD_IDLE;
      endcase
    end
  end

  assign cmd_valid   = (cmd_state == CMD_SEND);
  assign tight_valid = (cmd_state == CMD_TIGHT);
  assign tight_page  = cmd_page;
  assign cmd.kind    = cmd_kind_q;
  assign cmd.page    = cmd_page;
  assign cmd_busy    = (cmd_state != CMD_IDLE);
  assign ev_cmd_done = (cmd_state == CMD_FREE) && (free_pending == '0) && !page_freed_valid
                       && (cmd_left == (PAGE_W + 1)'(1));
  assign ev_cmd_err  = ev_cmd_done && cmd_error;

  // freed chunks go back to the allocator one a cycle; a poisoned page's
  // pointers cannot be trusted, so they are counted as lost instead
  always_comb begin
    free_index = '0;
    for (int c = CHUNKS_PER_PAGE - 1; c >= 0; c--) begin
      if (free_pending[c]) begin
        free_index = c[$clog2(CHUNKS_PER_PAGE)-1:0];
      end
    end
  end

  assign freed_seen = page_freed_valid && !page_freed.poisoned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pending <= '0;
    end else if (freed_seen) begin
      for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
        free_pending[c] <= (page_freed.chunk[c] != '0);
      end
    end else if (cmd_free_valid && cmd_free_ready) begin
      free_pending[free_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (freed_seen) begin
      free_list <= page_freed.chunk;
    end
  end

  // commands and repacks take turns when both have a chunk to return
  assign cmd_free_valid = |free_pending;
  assign cmd_turn       = cmd_free_valid && !(rp_free_valid && prefer_rp_q);
  assign free_valid     = cmd_free_valid || rp_free_valid;
  assign free_ptr       = cmd_turn ? free_list[free_index] : rp_free_ptr;
  assign cmd_free_ready = cmd_turn && free_ready;
  assign rp_free_ready  = !cmd_turn && free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_rp_q <= 1'b0;
    end else if (free_valid && free_ready) begin
      prefer_rp_q <= cmd_turn;
    end
  end

  always_comb begin
    ev_lost_count = '0;
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
      ev_lost_count = ev_lost_count + 4'(page_freed.chunk[c] != '0);
    end
  end

  assign ev_lost = page_freed_valid && page_freed.poisoned && (ev_lost_count != '0);

  // checks
  property freed_only_while_waiting;
    @(posedge clk) disable iff (!rst_n)
      page_freed_valid |-> (cmd_state == CMD_WAIT) || (cmd_state == CMD_FREE);
  endproperty
  property no_freed_overrun;
    @(posedge clk) disable iff (!rst_n) page_freed_valid |-> free_pending == '0;
  endproperty
  property init_responses_bounded;
    @(posedge clk) disable iff (!rst_n) mem_wr_resp_valid |-> init_outstanding != '0;
  endproperty
  property cmd_stable;
    @(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd);
  endproperty
  a_freed_only_while_waiting: assert property (freed_only_while_waiting);
  a_no_freed_overrun:         assert property (no_freed_overrun);
  a_init_responses_bounded:   assert property (init_responses_bounded);
  a_cmd_stable:               assert property (cmd_stable);

endmodule

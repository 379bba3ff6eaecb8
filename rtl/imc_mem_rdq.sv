module imc_mem_rdq #(
  parameter int unsigned DEPTH  = 8,
  parameter int unsigned SLOT_W = 6,
  parameter int unsigned HASH_W = 6,
  parameter type         req_t  = imc_pkg::mem_rd_req_t
) (
  input  logic                       clk,
  // the checks' disable iff reads the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                       rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                       push,
  input  req_t                       push_req,
  input  logic [HASH_W-1:0]          push_hash,
  input  logic                       push_dep,
  input  logic [SLOT_W-1:0]          push_dep_slot,
  input  logic                       push_dep_win,
  output logic                       full,
  output logic [$clog2(DEPTH+1)-1:0] count,
  input  logic                       pop,
  output logic                       head_valid,
  output req_t                       head_req,
  output logic [HASH_W-1:0]          head_hash,
  output logic                       head_dep,
  input  logic                       place,
  input  logic [imc_pkg::BLOCK_W-1:0] place_block,
  input  logic [SLOT_W-1:0]          place_slot,
  output logic                       any_dep_win,
  input  logic                       wq_issue,
  input  logic [SLOT_W-1:0]          wq_issue_slot,
  input  logic [SLOT_W-1:0]          war_slot,
  output logic                       war_hit
);

  localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // entries
  req_t              req       [DEPTH];
  logic [HASH_W-1:0] hash      [DEPTH];
  logic [DEPTH-1:0]  valid;
  logic [DEPTH-1:0]  dep;
  logic [SLOT_W-1:0] dep_slot  [DEPTH];
  logic [DEPTH-1:0]  dep_win;
  logic [DEPTH-1:0]  blocks;
  logic [SLOT_W-1:0] wslot     [DEPTH];

  logic [IDX_W-1:0] head;
  logic [IDX_W-1:0] tail;
  logic             do_push;
  logic             do_pop;

  function automatic logic [IDX_W-1:0] next_idx(input logic [IDX_W-1:0] idx);
    return (idx == IDX_W'(DEPTH - 1)) ? '0 : idx + 1'b1;
  endfunction

  assign full     = (count == CNT_W'(DEPTH));
  assign do_push  = push && !full;
  assign do_pop   = pop && valid[head];

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (do_push) begin
        tail <= next_idx(tail);
      end
      if (do_pop) begin
        head <= next_idx(head);
      end
      count <= count + CNT_W'(do_push) - CNT_W'(do_pop);
    end
  end

  // per-entry order state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid   <= '0;
      dep     <= '0;
      dep_win <= '0;
      blocks  <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        dep_slot[i] <= '0;
        wslot[i]    <= '0;
      end
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (do_push && (tail == IDX_W'(i))) begin
          valid[i]    <= 1'b1;
          dep[i]      <= push_dep && !(wq_issue && (push_dep_slot == wq_issue_slot));
          dep_slot[i] <= push_dep_slot;
          dep_win[i]  <= push_dep_win;
          blocks[i]   <= 1'b0;
        end else if (do_pop && (head == IDX_W'(i))) begin
          valid[i]   <= 1'b0;
          dep[i]     <= 1'b0;
          dep_win[i] <= 1'b0;
          blocks[i]  <= 1'b0;
        end else if (valid[i]) begin
          if (wq_issue && dep[i] && (dep_slot[i] == wq_issue_slot)) begin
            dep[i] <= 1'b0;
          end
          if (place && dep_win[i]) begin
            dep[i]      <= 1'b1;
            dep_slot[i] <= place_slot;
            dep_win[i]  <= 1'b0;
          end else if (place && (req[i].block == place_block)) begin
            blocks[i] <= 1'b1;
            wslot[i]  <= place_slot;
          end
        end
      end
    end
  end

  // request payload
  always_ff @(posedge clk) begin
    if (do_push) begin
      req[tail]  <= push_req;
      hash[tail] <= push_hash;
    end
  end

  // head and queries
  assign head_valid = valid[head];
  assign head_req   = req[head];
  assign head_hash  = hash[head];
  assign head_dep   = dep[head] || dep_win[head];

  always_comb begin
    war_hit     = 1'b0;
    any_dep_win = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid[i] && blocks[i] && (wslot[i] == war_slot)) begin
        war_hit = 1'b1;
      end
      if (valid[i] && dep_win[i]) begin
        any_dep_win = 1'b1;
      end
    end
  end

  // checks
  a_no_overflow: assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);
  a_pop_valid: assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);
  a_count_match: assert property (@(posedge clk) disable iff (!rst_n) count == CNT_W'($countones(valid)));
  a_dep_exclusive: assert property (@(posedge clk) disable iff (!rst_n) (dep & dep_win) == '0);

endmodule

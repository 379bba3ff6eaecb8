module imc_mem_otab #(
  parameter int unsigned IDS     = 256,
  parameter int unsigned ID_W    = 8,
  parameter int unsigned BLOCK_W = imc_pkg::BLOCK_W
) (
  input  logic               clk,
  // the checks' disable iff reads the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic               rd_set,
  input  logic [ID_W-1:0]    rd_set_id,
  input  logic [BLOCK_W-1:0] rd_set_block,
  input  logic               wr_set,
  input  logic [ID_W-1:0]    wr_set_id,
  input  logic [BLOCK_W-1:0] wr_set_block,
  input  logic               rd_clear,
  input  logic [ID_W-1:0]    rd_clear_id,
  input  logic               wr_clear,
  input  logic [ID_W-1:0]    wr_clear_id,
  input  logic [IDS-1:0]     clear_onehot,
  input  logic [BLOCK_W-1:0] rd_probe_block,
  output logic               rd_probe_hit,
  output logic [ID_W-1:0]    rd_probe_id,
  input  logic [BLOCK_W-1:0] wr_probe_block,
  output logic               wr_probe_hit,
  output logic [ID_W-1:0]    wr_probe_id
);

  logic [IDS-1:0]     rd_out;
  logic [IDS-1:0]     wr_out;
  // Every entry is compared in each cycle, so the blocks are kept in a packed
  // array of flops rather than a RAM.
  logic [IDS-1:0][BLOCK_W-1:0] block;

  // The IDs set in a cycle enter the table a cycle later and are compared from
  // these registers meanwhile, so the late issue decisions reach only them and
  // not the enables of every entry. A response never arrives in that cycle,
  // because it follows the AR or AW register by at least a cycle.
  logic               rd_pend;
  logic [ID_W-1:0]    rd_pend_id;
  logic [BLOCK_W-1:0] rd_pend_block;
  logic               wr_pend;
  logic [ID_W-1:0]    wr_pend_id;
  logic [BLOCK_W-1:0] wr_pend_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend <= 1'b0;
      wr_pend <= 1'b0;
    end else begin
      rd_pend <= rd_set;
      wr_pend <= wr_set;
    end
  end

  always_ff @(posedge clk) begin
    rd_pend_id    <= rd_set_id;
    rd_pend_block <= rd_set_block;
    wr_pend_id    <= wr_set_id;
    wr_pend_block <= wr_set_block;
  end

  // the entries freed this cycle, decoded as the responses were taken
  logic [IDS-1:0] leaving;

  assign leaving = clear_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out <= '0;
      wr_out <= '0;
    end else begin
      rd_out <= (rd_out & ~leaving) | (IDS'(rd_pend) << rd_pend_id);
      wr_out <= (wr_out & ~leaving) | (IDS'(wr_pend) << wr_pend_id);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pend) begin
      block[rd_pend_id] <= rd_pend_block;
    end
    if (wr_pend) begin
      block[wr_pend_id] <= wr_pend_block;
    end
  end

  // lowest matching ID in two levels, groups first; the last group is padded
  localparam int unsigned IDX_W  = $clog2(IDS);
  localparam int unsigned SUB_W  = IDX_W / 2;
  localparam int unsigned TOP_W  = IDX_W - SUB_W;
  localparam int unsigned GROUP  = 1 << SUB_W;
  localparam int unsigned GROUPS = (IDS + GROUP - 1) / GROUP;
  localparam int unsigned PADDED = GROUPS * GROUP;

  // the first group is picked one-hot, so that its offset is read by AND-OR
  function automatic logic [ID_W-1:0] lowest_id(input logic [IDS-1:0] set);
    logic [PADDED-1:0]            wide;
    logic [GROUPS-1:0]            any;
    logic [GROUPS-1:0]            first;
    logic [GROUPS-1:0][SUB_W-1:0] sub;
    logic [SUB_W-1:0]             sub_pick;
    logic [TOP_W-1:0]             top;
    logic                         seen;
    wide = '0;
    wide[IDS-1:0] = set;
    seen = 1'b0;
    sub_pick = '0;
    top = '0;
    for (int g = 0; g < GROUPS; g++) begin
      any[g] = |wide[g*GROUP+:GROUP];
      first[g] = any[g] && !seen;
      seen = seen || any[g];
      sub[g] = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (wide[g*GROUP+i]) begin
          sub[g] = SUB_W'(i);
        end
      end
      sub_pick = sub_pick | (sub[g] & {SUB_W{first[g]}});
      top = top | (TOP_W'(g) & {TOP_W{first[g]}});
    end
    return ID_W'({top, sub_pick});
  endfunction

  // block compares, the entry freed this cycle left out; the table's own
  // match goes first, and a pending ID is named only when it alone matches
  logic [IDS-1:0] rd_match;
  logic [IDS-1:0] wr_match;
  logic           rd_meets_pend;
  logic           wr_meets_pend_rd;
  logic           wr_meets_pend_wr;

  always_comb begin
    for (int i = 0; i < IDS; i++) begin
      rd_match[i] = wr_out[i] && !leaving[i] && (block[i] == rd_probe_block);
      wr_match[i] = (rd_out[i] || wr_out[i]) && !leaving[i] && (block[i] == wr_probe_block);
    end
    rd_meets_pend    = wr_pend && (wr_pend_block == rd_probe_block);
    wr_meets_pend_rd = rd_pend && (rd_pend_block == wr_probe_block);
    wr_meets_pend_wr = wr_pend && (wr_pend_block == wr_probe_block);
    rd_probe_hit = (|rd_match) || rd_meets_pend;
    wr_probe_hit = (|wr_match) || wr_meets_pend_rd || wr_meets_pend_wr;
    rd_probe_id  = (|rd_match) ? lowest_id(rd_match) : wr_pend_id;
    wr_probe_id  = (|wr_match) ? lowest_id(wr_match) : (wr_meets_pend_rd ? rd_pend_id : wr_pend_id);
  end

  // checks
  a_set_free: assert property (@(posedge clk) disable iff (!rst_n)
    (rd_set |-> !(rd_out[rd_set_id] || wr_out[rd_set_id])) and (wr_set |-> !(rd_out[wr_set_id] || wr_out[wr_set_id])));
  a_set_distinct: assert property (@(posedge clk) disable iff (!rst_n) (rd_set && wr_set) |-> (rd_set_id != wr_set_id));
  a_rd_clear_out: assert property (@(posedge clk) disable iff (!rst_n) rd_clear |-> rd_out[rd_clear_id]);
  a_wr_clear_out: assert property (@(posedge clk) disable iff (!rst_n) wr_clear |-> wr_out[wr_clear_id]);
  a_kind_one: assert property (@(posedge clk) disable iff (!rst_n) (rd_out & wr_out) == '0);
  a_leaving: assert property (@(posedge clk) disable iff (!rst_n)
    leaving == ((rd_clear ? (IDS'(1) << rd_clear_id) : '0) | (wr_clear ? (IDS'(1) << wr_clear_id) : '0)));
  a_one_writer: assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rd_match, rd_meets_pend}));
  a_pend_distinct: assert property (@(posedge clk) disable iff (!rst_n) (rd_pend && wr_pend) |-> (rd_pend_id != wr_pend_id));

  function automatic logic write_out_to(input logic [BLOCK_W-1:0] probe);
    logic found;
    found = 1'b0;
    for (int i = 0; i < IDS; i++) begin
      found = found | (wr_out[i] && !leaving[i] && (block[i] == probe));
    end
    return found || (wr_pend && (wr_pend_block == probe));
  endfunction

  a_rd_set_clear: assert property (@(posedge clk) disable iff (!rst_n) rd_set |-> !write_out_to(rd_set_block));

endmodule

module imc_mem_ids #(
  parameter int unsigned IDS  = 256,
  parameter int unsigned ID_W = 8
) (
  input  logic            clk,
  // the checks' disable iff reads the reset synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic            rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic            rd_take,
  output logic            rd_valid,
  output logic [ID_W-1:0] rd_id,
  input  logic            wr_take,
  output logic            wr_valid,
  output logic [ID_W-1:0] wr_id,
  input  logic            free_a,
  input  logic [ID_W-1:0] free_a_id,
  input  logic            free_b,
  input  logic [ID_W-1:0] free_b_id,
  output logic [IDS-1:0]  busy
);

  // Each side keeps two IDs ready, picked from opposite ends of the free set and
  // marked busy while they wait, so the sides never collide. A side refills
  // while it holds fewer than two, which it knows from its own registers, so
  // the late take reaches only the two ID registers and never the busy set.
  logic            low_found;
  logic [ID_W-1:0] low_id;
  logic            high_found;
  logic [ID_W-1:0] high_id;
  logic            rd_fill;
  logic            wr_fill;
  logic            wr_get;
  logic            rd_spare_valid;
  logic [ID_W-1:0] rd_spare_id;
  logic            wr_spare_valid;
  logic [ID_W-1:0] wr_spare_id;

  // Both searches run in two levels, groups of IDs first and then the ID inside
  // the chosen group, to keep the search off a long priority chain. IDs past
  // IDS, up to a whole number of groups, are padded as busy and never handed out.
  localparam int unsigned IDX_W  = $clog2(IDS);
  localparam int unsigned SUB_W  = IDX_W / 2;
  localparam int unsigned TOP_W  = IDX_W - SUB_W;
  localparam int unsigned GROUP  = 1 << SUB_W;
  localparam int unsigned GROUPS = (IDS + GROUP - 1) / GROUP;
  localparam int unsigned PADDED = GROUPS * GROUP;

  if ((IDS < 4) || (IDS > (1 << ID_W))) begin : g_size_check
    $error("the memory port needs 4 to 2^ID_W outstanding IDs");
  end

  function automatic logic [SUB_W-1:0] lowest_sub(input logic [GROUP-1:0] set);
    logic [SUB_W-1:0] idx;
    idx = '0;
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (set[i]) begin
        idx = SUB_W'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [SUB_W-1:0] highest_sub(input logic [GROUP-1:0] set);
    logic [SUB_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < GROUP; i++) begin
      if (set[i]) begin
        idx = SUB_W'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [TOP_W-1:0] lowest_top(input logic [GROUPS-1:0] set);
    logic [TOP_W-1:0] idx;
    idx = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (set[i]) begin
        idx = TOP_W'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [TOP_W-1:0] highest_top(input logic [GROUPS-1:0] set);
    logic [TOP_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < GROUPS; i++) begin
      if (set[i]) begin
        idx = TOP_W'(i);
      end
    end
    return idx;
  endfunction

  logic [PADDED-1:0]            free;
  logic [GROUPS-1:0]            group_free;
  logic [GROUPS-1:0][SUB_W-1:0] group_low;
  logic [GROUPS-1:0][SUB_W-1:0] group_high;
  logic [TOP_W-1:0]             low_group;
  logic [TOP_W-1:0]             high_group;

  always_comb begin
    free = '0;
    free[IDS-1:0] = ~busy;
    for (int g = 0; g < GROUPS; g++) begin
      group_free[g] = |free[g*GROUP+:GROUP];
      group_low[g]  = lowest_sub(free[g*GROUP+:GROUP]);
      group_high[g] = highest_sub(free[g*GROUP+:GROUP]);
    end
    low_group  = lowest_top(group_free);
    high_group = highest_top(group_free);
    low_found  = |group_free;
    high_found = |group_free;
    low_id     = ID_W'({low_group, group_low[low_group]});
    high_id    = ID_W'({high_group, group_high[high_group]});
  end

  assign rd_fill = !rd_spare_valid && low_found;
  assign wr_fill = !wr_spare_valid && high_found;
  assign wr_get  = wr_fill && !(rd_fill && (low_id == high_id));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      if (free_a) begin
        busy[free_a_id] <= 1'b0;
      end
      if (free_b) begin
        busy[free_b_id] <= 1'b0;
      end
      if (rd_fill) begin
        busy[low_id] <= 1'b1;
      end
      if (wr_get) begin
        busy[high_id] <= 1'b1;
      end
    end
  end

  // Two ready IDs per side, the head shown to the port. The spare ID is
  // written on every refill, taken or not, as it counts only while valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid       <= 1'b0;
      rd_id          <= '0;
      rd_spare_valid <= 1'b0;
      rd_spare_id    <= '0;
    end else begin
      if (rd_take || !rd_valid) begin
        rd_valid       <= rd_spare_valid || rd_fill;
        rd_id          <= rd_spare_valid ? rd_spare_id : low_id;
        rd_spare_valid <= 1'b0;
      end else if (rd_fill) begin
        rd_spare_valid <= 1'b1;
      end
      if (rd_fill) begin
        rd_spare_id <= low_id;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid       <= 1'b0;
      wr_id          <= '0;
      wr_spare_valid <= 1'b0;
      wr_spare_id    <= '0;
    end else begin
      if (wr_take || !wr_valid) begin
        wr_valid       <= wr_spare_valid || wr_get;
        wr_id          <= wr_spare_valid ? wr_spare_id : high_id;
        wr_spare_valid <= 1'b0;
      end else if (wr_get) begin
        wr_spare_valid <= 1'b1;
      end
      if (wr_get) begin
        wr_spare_id <= high_id;
      end
    end
  end

  // checks
  a_in_range: assert property (@(posedge clk) disable iff (!rst_n)
    (rd_valid |-> ({1'b0, rd_id} < (ID_W + 1)'(IDS))) and (wr_valid |-> ({1'b0, wr_id} < (ID_W + 1)'(IDS))));
  a_rd_take: assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> rd_valid);
  a_wr_take: assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> wr_valid);
  a_free_a_busy: assert property (@(posedge clk) disable iff (!rst_n) free_a |-> busy[free_a_id]);
  a_free_b_busy: assert property (@(posedge clk) disable iff (!rst_n) free_b |-> busy[free_b_id]);
  a_free_distinct: assert property (@(posedge clk) disable iff (!rst_n) (free_a && free_b) |-> (free_a_id != free_b_id));
  a_held_busy: assert property (@(posedge clk) disable iff (!rst_n) (rd_valid |-> busy[rd_id]) and (wr_valid |-> busy[wr_id]));
  a_spare_busy: assert property (@(posedge clk) disable iff (!rst_n)
    (rd_spare_valid |-> busy[rd_spare_id]) and (wr_spare_valid |-> busy[wr_spare_id]));
  a_spare_behind: assert property (@(posedge clk) disable iff (!rst_n)
    (rd_spare_valid |-> rd_valid) and (wr_spare_valid |-> wr_valid));
  a_held_distinct: assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_valid && wr_valid && (rd_id == wr_id))
    and !(rd_spare_valid && ((rd_spare_id == rd_id) || (wr_valid && (rd_spare_id == wr_id))
                             || (wr_spare_valid && (rd_spare_id == wr_spare_id))))
    and !(wr_spare_valid && ((wr_spare_id == wr_id) || (rd_valid && (wr_spare_id == rd_id)))));

endmodule

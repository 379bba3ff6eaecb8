module imc_meta_upd
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG       = IMC_CFG,
  parameter type      entry_t   = imc_entry_t,
  parameter type      cursors_t = imc_cursors_t
) (
  input  logic                                 clk,
  input  logic                                 rst_n,

  // lookup by page
  input  logic [PAGE_W-1:0]                    look_page,
  output logic                                 look_hit,
  output entry_t                               look_entry,
  output cursors_t                             look_cursors,

  // eviction of a way: newest data out, entry dropped
  input  logic                                 evict_valid,
  input  logic [$clog2(CFG.meta_sets)-1:0]     evict_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]     evict_way,
  output logic                                 evict_hit,
  output entry_t                               evict_entry,

  // ways dropped after an unreadable tag
  input  logic                                 kill_valid,
  input  logic [$clog2(CFG.meta_sets)-1:0]     kill_set,
  input  logic [CFG.meta_ways-1:0]             kill_ways,

  // push of a changed entry
  input  logic                                 push_valid,
  input  logic [$clog2(CFG.meta_sets)-1:0]     push_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]     push_way,
  input  logic [PAGE_W-1:0]                    push_page,
  input  entry_t                               push_entry,
  input  cursors_t                             push_cursors,
  output logic                                 push_room,

  // drain into the data array
  input  logic                                 drain_ready,
  output logic                                 drain_valid,
  output logic [$clog2(CFG.meta_sets)-1:0]     drain_set,
  output logic [$clog2(CFG.meta_ways)-1:0]     drain_way,
  output entry_t                               drain_entry,
  output cursors_t                             drain_cursors,

  output logic [$clog2(CFG.update_buffer+1)-1:0] count
);

  localparam int unsigned DEPTH = CFG.update_buffer;
  localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned SET_W = $clog2(CFG.meta_sets);
  localparam int unsigned WAY_W = $clog2(CFG.meta_ways);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [DEPTH-1:0]             valid_q;
  logic [DEPTH-1:0][SET_W-1:0]  set_q;
  logic [DEPTH-1:0][WAY_W-1:0]  way_q;
  logic [DEPTH-1:0][PAGE_W-1:0] page_q;
  entry_t                       entry_q   [DEPTH];
  cursors_t                     cursors_q [DEPTH];

  logic [DEPTH-1:0] look_match;
  logic [DEPTH-1:0] evict_match;
  logic [DEPTH-1:0] push_match;
  logic             push_hit;
  logic [IDX_W-1:0] push_hit_idx;
  logic [IDX_W-1:0] free_idx;
  logic             free_any;
  logic [IDX_W-1:0] push_idx;
  logic             push_take;
  logic [IDX_W-1:0] drain_idx;
  logic [IDX_W-1:0] look_idx;
  logic [IDX_W-1:0] evict_idx;

  // key matches
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      look_match[i]  = valid_q[i] && (page_q[i] == look_page);
      evict_match[i] = valid_q[i] && (set_q[i] == evict_set) && (way_q[i] == evict_way);
      push_match[i]  = valid_q[i] && (set_q[i] == push_set) && (way_q[i] == push_way);
    end
  end

  // index picks
  always_comb begin
    look_idx     = '0;
    evict_idx    = '0;
    push_hit_idx = '0;
    free_idx     = '0;
    drain_idx    = '0;
    free_any     = 1'b0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (look_match[i]) begin
        look_idx = IDX_W'(i);
      end
      if (evict_match[i]) begin
        evict_idx = IDX_W'(i);
      end
      if (push_match[i]) begin
        push_hit_idx = IDX_W'(i);
      end
      if (!valid_q[i]) begin
        free_idx = IDX_W'(i);
        free_any = 1'b1;
      end
      if (valid_q[i]) begin
        drain_idx = IDX_W'(i);
      end
    end
  end

  assign look_hit     = |look_match;
  assign look_entry   = entry_q[look_idx];
  assign look_cursors = cursors_q[look_idx];

  assign evict_hit    = |evict_match;
  assign evict_entry  = entry_q[evict_idx];

  assign push_hit     = |push_match;
  assign push_room    = push_hit || free_any;
  assign push_idx     = push_hit ? push_hit_idx : free_idx;
  assign push_take    = push_valid && push_room;

  assign drain_valid   = |valid_q;
  assign drain_set     = set_q[drain_idx];
  assign drain_way     = way_q[drain_idx];
  assign drain_entry   = entry_q[drain_idx];
  assign drain_cursors = cursors_q[drain_idx];

  // state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      set_q   <= '0;
      way_q   <= '0;
      page_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (push_take && (push_idx == IDX_W'(i))) begin
          valid_q[i] <= 1'b1;
          set_q[i]   <= push_set;
          way_q[i]   <= push_way;
          page_q[i]  <= push_page;
        end else if ((drain_valid && drain_ready && (drain_idx == IDX_W'(i)))
                     || (evict_valid && evict_match[i])
                     || (kill_valid && set_q[i] == kill_set && kill_ways[way_q[i]])) begin
          valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_take) begin
      entry_q[push_idx]   <= push_entry;
      cursors_q[push_idx] <= push_cursors;
    end
  end

  always_comb begin
    count = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      count = count + COUNT_W'(valid_q[i]);
    end
  end

  // checks
  property one_entry_per_way;
    @(posedge clk) disable iff (!rst_n) $onehot0(push_match);
  endproperty
  property one_entry_per_page;
    @(posedge clk) disable iff (!rst_n) $onehot0(look_match);
  endproperty
  property no_push_on_evicted_way;
    @(posedge clk) disable iff (!rst_n)
      !(push_valid && evict_valid && (push_set == evict_set) && (push_way == evict_way));
  endproperty
  a_one_entry_per_way:       assert property (one_entry_per_way);
  a_one_entry_per_page:      assert property (one_entry_per_page);
  a_no_push_on_evicted_way:  assert property (no_push_on_evicted_way);

endmodule

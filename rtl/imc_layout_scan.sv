module imc_layout_scan #(
  parameter imc_pkg::imc_cfg_t CFG     = imc_pkg::IMC_CFG,
  parameter type               entry_t = imc_pkg::imc_entry_t,
  parameter type               cur_t   = imc_pkg::imc_cursors_t
) (
  input  logic   clk,
  input  logic   rst_n,
  input  logic   in_valid,
  input  entry_t in,
  output logic   out_valid,
  output cur_t   out
);

  import imc_pkg::*;

  typedef logic [CURSOR_W-1:0] table_t[BUCKETS_PER_BLOCK];

  localparam int unsigned PAIRS = LINES_PER_PAGE / 2;
  localparam int unsigned QUADS = LINES_PER_PAGE / 4;

  // table applied to a cursor
  function automatic logic [CURSOR_W-1:0] apply(input table_t                fn,
                                                input logic [CURSOR_W-1:0] at);
    return {at[CURSOR_W-1:BUCKET_W], BUCKET_W'(0)} + fn[at[BUCKET_W-1:0]];
  endfunction

  // stage 1: leaves and tables of four lines

  table_t            leaf [LINES_PER_PAGE];
  logic [SIZE_W-1:0] size [LINES_PER_PAGE];
  table_t            pair [PAIRS];
  table_t            quad [QUADS];

  for (genvar k = 0; k < LINES_PER_PAGE; k++) begin : g_leaf
    imc_layout_size #(
      .CFG(CFG)
    ) u_size (
      .code(in.code[k]),
      .dead(in.dead),
      .size(size[k])
    );

    imc_layout_leaf #(
      .CFG(CFG)
    ) u_leaf (
      .size  (size[k]),
      .enable(1'b1),
      .place (leaf[k])
    );
  end

  for (genvar k = 0; k < PAIRS; k++) begin : g_pair
    imc_layout_compose #(
      .CFG(CFG)
    ) u_compose (
      .first (leaf[2*k]),
      .second(leaf[2*k+1]),
      .result(pair[k])
    );
  end

  for (genvar k = 0; k < QUADS; k++) begin : g_quad
    imc_layout_compose #(
      .CFG(CFG)
    ) u_compose (
      .first (pair[2*k]),
      .second(pair[2*k+1]),
      .result(quad[k])
    );
  end

  logic              s1_valid;
  table_t            s1_quad [QUADS];
  logic [MODE_W-1:0] s1_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_quad <= quad;
      s1_mode <= in.mode;
    end
  end

  // stage 2: group tables and the first prefix level

  table_t              group [GROUPS];
  table_t              span  [1:GROUPS/2-1];
  logic [CURSOR_W-1:0] first_start;
  logic [CURSOR_W-1:0] second_start;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    imc_layout_compose #(
      .CFG(CFG)
    ) u_compose (
      .first (s1_quad[2*g]),
      .second(s1_quad[2*g+1]),
      .result(group[g])
    );
  end

  // spans of groups 2-3, 4-5 and 6-7
  for (genvar g = 1; g < GROUPS / 2; g++) begin : g_span
    imc_layout_compose #(
      .CFG(CFG)
    ) u_compose (
      .first (group[2*g]),
      .second(group[2*g+1]),
      .result(span[g])
    );
  end

  assign first_start  = group[0][0];
  assign second_start = apply(group[1], first_start);

  logic                s2_valid;
  logic [MODE_W-1:0]   s2_mode;
  logic [CURSOR_W-1:0] s2_first;
  logic [CURSOR_W-1:0] s2_second;
  table_t              s2_lead  [1:GROUPS/2-1];
  table_t              s2_span  [1:GROUPS/2-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_mode   <= s1_mode;
      s2_first  <= first_start;
      s2_second <= second_start;
      for (int g = 1; g < GROUPS / 2; g++) begin
        s2_lead[g] <= group[2*g];
      end
      s2_span   <= span;
    end
  end

  // stage 3: remaining group starts

  cur_t                packed_cursors;
  cur_t                cursors;
  logic [CURSOR_W-1:0] uniform_size;

  always_comb begin
    packed_cursors.start[1] = s2_first;
    packed_cursors.start[2] = s2_second;
    packed_cursors.start[3] = apply(s2_lead[1], s2_second);
    packed_cursors.start[4] = apply(s2_span[1], s2_second);
    packed_cursors.start[5] = apply(s2_lead[2], packed_cursors.start[4]);
    packed_cursors.start[6] = apply(s2_span[2], packed_cursors.start[4]);
    packed_cursors.start[7] = apply(s2_lead[3], packed_cursors.start[6]);
    packed_cursors.tail     = apply(s2_span[3], packed_cursors.start[6]);
  end

  assign uniform_size = CURSOR_W'(uniform_buckets(s2_mode));

  always_comb begin
    if (mode_uniform(s2_mode)) begin
      for (int g = 1; g < GROUPS; g++) begin
        cursors.start[g] = CURSOR_W'(g * BUCKETS_PER_BLOCK) * uniform_size;
      end
      cursors.tail = CURSOR_W'(LINES_PER_PAGE) * uniform_size;
    end else if (mode_poisoned(s2_mode)) begin
      cursors = '0;
    end else begin
      cursors = packed_cursors;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      out <= cursors;
    end
  end

  logic unused;
  assign unused = ^in.chunk;

  // checks

  if (CFG.scan_stages != 3) begin : g_stages_check
    $error("imc_layout_scan: the scan has three stages");
  end

  property fixed_latency;
    @(posedge clk) disable iff (!rst_n) in_valid |-> ##3 out_valid;
  endproperty
  property no_extra_output;
    @(posedge clk) disable iff (!rst_n) !in_valid |-> ##3 !out_valid;
  endproperty
  property tail_in_page;
    @(posedge clk) disable iff (!rst_n)
      out_valid |-> out.tail <= CURSOR_W'(LINES_PER_PAGE * BUCKETS_PER_BLOCK);
  endproperty

  a_fixed_latency:   assert property (fixed_latency);
  a_no_extra_output: assert property (no_extra_output);
  a_tail_in_page:    assert property (tail_in_page);

endmodule

module imc_meta_swap_check
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG       = IMC_CFG,
  parameter type      entry_t   = imc_entry_t,
  parameter type      cursors_t = imc_cursors_t
) (
  input  logic     clk,
  input  logic     rst_n,
  input  logic     swap_valid,
  input  entry_t   swap_entry,
  input  cursors_t swap_cursors
);

  // the swapped entry is scanned as a fill would be, and the scan's cursors
  // are compared with those that the swap wrote; only the assertion reads
  // the scan, so synthesis builds none of this
  localparam int unsigned DELAY = CFG.scan_stages + 1;

  logic     held_valid_q;
  entry_t   held_entry_q;
  logic     scan_valid;
  cursors_t scan_cursors;
  logic     [DELAY-1:0] seen_q;
  cursors_t expect_q [DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      seen_q <= '0;
    end else begin
      held_valid_q <= swap_valid;
      seen_q <= {seen_q[DELAY-2:0], swap_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (swap_valid) begin
      held_entry_q <= swap_entry;
    end
    expect_q[0] <= swap_cursors;
    for (int unsigned j = 1; j < DELAY; j++) begin
      expect_q[j] <= expect_q[j-1];
    end
  end

  imc_layout_scan #(
    .CFG(CFG)
  ) u_scan (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (held_valid_q),
    .in       (held_entry_q),
    .out_valid(scan_valid),
    .out      (scan_cursors)
  );

  // checks
  property swap_cursors_scanned;
    @(posedge clk) disable iff (!rst_n) scan_valid |-> seen_q[DELAY-1] && scan_cursors == expect_q[DELAY-1];
  endproperty
  a_swap_cursors_scanned: assert property (swap_cursors_scanned);

endmodule

module imc_meta_check
  import imc_pkg::*;
#(
  parameter type entry_t   = imc_entry_t,
  parameter type cursors_t = imc_cursors_t
) (
  input  logic                         clk,
  input  logic                         rst_n,

  // c2: the entry of the op, from the array, the update buffer or the fill
  // payload, or from the layout's output register
  input  logic                         host,
  input  logic                         read,
  input  logic                         read_victim,
  input  ans_e                         status,
  input  entry_t                       pay_entry,
  input  cursors_t                     pay_cursors,
  input  entry_t                       rd_raw,
  input  entry_t                       rd_fixed,
  input  logic [$bits(entry_t)/64-1:0] rd_single,
  input  logic [$bits(entry_t)/64-1:0] rd_double,
  input  cursors_t                     rd_cursors,
  input  logic                         fwd_out,
  input  entry_t                       out_entry,
  input  cursors_t                     out_cursors,
  input  logic                         fwd_next,
  input  entry_t                       next_entry,
  input  cursors_t                     next_cursors,
  input  logic                         evict_hit,
  input  entry_t                       evict_entry,

  // the entry that c3 will hold, also written by an install
  output entry_t                       entry_next,
  output cursors_t                     cursors_next,

  // c3: layout input and the check's result
  output ans_e                         status3,
  output entry_t                       entry3,
  output cursors_t                     cursors3,
  output logic                         ecc3,
  output logic                         ecc_single3,
  output entry_t                       ecc_fixed3,

  // c3: victim of an install, read in c2
  input  logic                         victim3,
  output logic                         victim_single3,
  output logic                         victim_double3,
  output entry_t                       wb_entry4
);

  ans_e     status3_q;
  entry_t   entry3_q;
  cursors_t cursors3_q;
  logic     ecc3_q;
  logic     ecc_single3_q;
  entry_t   ecc_fixed3_q;
  logic     vic_from_upd3_q;
  entry_t   vic_upd3_q;
  entry_t   wb_entry4_q;

  // c2: pick and check
  logic     ecc_hit;
  logic     single_only;
  entry_t   entry2;
  cursors_t cursors2;
  ans_e     status2;

  assign single_only = !(|rd_double);
  assign ecc_hit     = host && read && !fwd_out && !read_victim && (|(rd_single | rd_double));

  always_comb begin
    entry2   = read ? rd_raw : pay_entry;
    cursors2 = read ? rd_cursors : pay_cursors;
    if (fwd_out) begin
      entry2   = out_entry;
      cursors2 = out_cursors;
    end
    status2 = (status == ANS_DONE && ecc_hit) ? ANS_RETRY : status;
  end

  // the entry that the op two ahead leaves is taken from the layout a cycle
  // before its output register holds it, so that the layout input comes
  // straight from registers in front of the group scan
  assign entry_next   = fwd_next ? next_entry : entry2;
  assign cursors_next = fwd_next ? next_cursors : cursors2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status3_q       <= ANS_RETRY;
      ecc3_q          <= 1'b0;
      ecc_single3_q   <= 1'b0;
      vic_from_upd3_q <= 1'b0;
    end else begin
      status3_q       <= status2;
      ecc3_q          <= ecc_hit;
      ecc_single3_q   <= single_only;
      vic_from_upd3_q <= evict_hit;
    end
  end

  always_ff @(posedge clk) begin
    entry3_q     <= entry_next;
    cursors3_q   <= cursors_next;
    ecc_fixed3_q <= rd_fixed;
    if (!single_only) begin
      ecc_fixed3_q.mode <= MODE_POISON;
    end
    vic_upd3_q <= evict_entry;
  end

  assign status3     = status3_q;
  assign entry3      = entry3_q;
  assign cursors3    = cursors3_q;
  assign ecc3        = ecc3_q;
  assign ecc_single3 = ecc_single3_q;
  assign ecc_fixed3  = ecc_fixed3_q;

  // c3: the victim, from the update buffer or the array, poisoned when it
  // cannot be corrected
  logic   vic_read3;
  entry_t vic_entry3;

  assign vic_read3      = victim3 && !vic_from_upd3_q;
  assign victim_single3 = vic_read3 && (|rd_single);
  assign victim_double3 = vic_read3 && (|rd_double);

  always_comb begin
    vic_entry3 = vic_from_upd3_q ? vic_upd3_q : rd_fixed;
    if (victim_double3) begin
      vic_entry3.mode = MODE_POISON;
    end
  end

  always_ff @(posedge clk) begin
    wb_entry4_q <= vic_entry3;
  end

  assign wb_entry4 = wb_entry4_q;

endmodule

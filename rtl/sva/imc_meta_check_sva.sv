module imc_meta_check_sva
  import imc_pkg::*;
#(
    parameter int unsigned ENTRY_W = 512
) (
    input logic               clk,
    input logic               rst_n,
    input ans_e               status,
    input logic               fwd_next,
    input logic [ENTRY_W-1:0] next_entry,
    input logic [ENTRY_W-1:0] entry3,
    input ans_e               status3,
    input logic               ecc3,
    input logic               ecc_single3,
    input logic [ MODE_W-1:0] ecc_fixed3_mode,
    input logic               victim_double3,
    input logic [ MODE_W-1:0] wb_entry4_mode
);

  // only the check of a host read changes the answer, and only to a retry
  a_ecc_retry :
  assert property (@(posedge clk) disable iff (!rst_n) ecc3 |-> (status3 != ANS_DONE));
  a_status_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !ecc3 |-> (status3 == $past(status)));

  // uncorrectable entries are poisoned
  a_fixed_poison :
  assert property (@(posedge clk) disable iff (!rst_n) (ecc3 && !ecc_single3) |-> (ecc_fixed3_mode == MODE_POISON));
  a_victim_poison :
  assert property (@(posedge clk) disable iff (!rst_n) victim_double3 |=> (wb_entry4_mode == MODE_POISON));

  // the layout's next entry wins over every other source
  a_forward_next :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_next |=> (entry3 == $past(next_entry)));

endmodule

// the entry types are parameters of the check, so entries pass as plain vectors
bind imc_meta_check imc_meta_check_sva #(
    .ENTRY_W($bits(next_entry))
) u_check_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .status         (status),
    .fwd_next       (fwd_next),
    .next_entry     (next_entry),
    .entry3         (entry3),
    .status3        (status3),
    .ecc3           (ecc3),
    .ecc_single3    (ecc_single3),
    .ecc_fixed3_mode(ecc_fixed3.mode),
    .victim_double3 (victim_double3),
    .wb_entry4_mode (wb_entry4.mode)
);

module imc_meta_ways_sva
  import imc_pkg::*;
#(
    parameter imc_cfg_t CFG = IMC_CFG,
    localparam int unsigned SETS = CFG.meta_sets,
    localparam int unsigned WAYS = CFG.meta_ways,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = $clog2(WAYS)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [ WAYS-1:0]           look_valid,
    input logic                       use_valid,
    input logic [WAY_W-1:0]           use_way,
    input logic                       install,
    input logic [SET_W-1:0]           install_set,
    input logic [WAY_W-1:0]           install_way,
    input logic                       change,
    input logic [SET_W-1:0]           change_set,
    input logic [WAY_W-1:0]           change_way,
    input logic [ SETS-1:0][WAYS-1:0] valid_q,
    input logic [ SETS-1:0][WAYS-1:0] dirty_q
);

  a_use_valid :
  assert property (@(posedge clk) disable iff (!rst_n) use_valid |-> look_valid[use_way]);
  a_dirty_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (dirty_q & ~valid_q) == '0);
  a_install_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (install && change) |-> !((install_set == change_set) && (install_way == change_way)));

endmodule

bind imc_meta_ways imc_meta_ways_sva #(
    .CFG(CFG)
) u_ways_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .look_valid (look_valid),
    .use_valid  (use_valid),
    .use_way    (use_way),
    .install    (install),
    .install_set(install_set),
    .install_way(install_way),
    .change     (change),
    .change_set (change_set),
    .change_way (change_way),
    .valid_q    (valid_q),
    .dirty_q    (dirty_q)
);

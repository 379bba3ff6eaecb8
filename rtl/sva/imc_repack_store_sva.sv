module imc_repack_store_sva
  import imc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                place,
    input logic [  CODE_W-1:0] code,
    input logic                unreadable,
    input logic [BUCKET_W-1:0] offset,
    input logic [  DATA_W-1:0] placed
);

  localparam int unsigned BUCKET_BITS = DATA_W / BUCKETS_PER_BLOCK;

  logic [DATA_W-1:0] window;

  always_comb begin
    window = '0;
    for (int unsigned k = 0; k < BUCKETS_PER_BLOCK; k++) begin
      if ((k >= offset) && (k < 32'(offset) + 32'(code))) begin
        window[k*BUCKET_BITS+:BUCKET_BITS] = '1;
      end
    end
  end

  // a placed line stays inside its block and its own buckets
  a_slot_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    (place && !unreadable) |-> ((32'(offset) + 32'(code)) <= BUCKETS_PER_BLOCK));
  a_placed_window :
  assert property (@(posedge clk) disable iff (!rst_n) (place && !unreadable) |-> ((placed & ~window) == '0));

endmodule

// the store has no reset, so it is checked from the emit walk around it
bind imc_repack_emit imc_repack_store_sva u_store_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .place     (phase == P_PLACE),
    .code      (u_store.code),
    .unreadable(u_store.unreadable),
    .offset    (u_store.offset),
    .placed    (u_store.placed)
);

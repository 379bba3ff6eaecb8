module imc_meta_route
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG  = IMC_CFG,
  parameter type      op_t = meta_op_t
) (
  input  logic                      clk,
  input  logic                      rst_n,

  // op ports
  input  logic                      rd_op_valid,
  input  op_t                       rd_op,
  output logic                      rd_op_ready,
  input  logic                      wr_op_valid,
  input  op_t                       wr_op,
  output logic                      wr_op_ready,
  input  logic                      rp_op_valid,
  input  op_t                       rp_op,
  output logic                      rp_op_ready,

  // busy MSHRs on the page of each port's op
  input  logic [CFG.mshrs-1:0]      rd_match,
  input  logic [CFG.mshrs-1:0]      wr_match,
  input  logic [CFG.mshrs-1:0]      rp_match,

  // banks
  input  logic [CFG.meta_banks-1:0] bank_ready,
  output logic [CFG.meta_banks-1:0] bank_offer,
  output logic [CFG.meta_banks-1:0] bank_valid,
  output logic [CFG.meta_banks-1:0] bank_wr,
  output op_t                       bank_op [CFG.meta_banks],
  output logic [CFG.mshrs-1:0]      bank_match [CFG.meta_banks]
);

  localparam int unsigned BANKS     = CFG.meta_banks;
  localparam int unsigned BANK_BITS = $clog2(BANKS);

  // each cycle one op per bank, host ports alternating on a clash; a repack
  // op that lost its bank once takes it next time. Repack reads and host
  // reads never enter in one cycle, because their answers would meet at the
  // single host read and local read outputs.
  logic [BANK_BITS-1:0] rd_bank;
  logic [BANK_BITS-1:0] wr_bank;
  logic [BANK_BITS-1:0] rp_bank;
  logic                 clash;
  logic                 prefer_wr_q;
  logic                 prefer_rp_q;
  logic                 rp_first;
  logic                 rp_blocked;
  logic                 rp_read;
  logic                 rd_fire;
  logic                 wr_fire;
  logic                 rp_fire;

  assign rd_bank     = rd_op.page[BANK_BITS-1:0];
  assign wr_bank     = wr_op.page[BANK_BITS-1:0];
  assign rp_bank     = rp_op.page[BANK_BITS-1:0];
  assign clash       = rd_op_valid && wr_op_valid && (rd_bank == wr_bank);
  assign rp_read     = (rp_op.kind == OP_RP_READ);
  assign rp_first    = rp_op_valid && prefer_rp_q;
  assign rp_blocked  = (rd_op_valid && (rp_read || (rd_bank == rp_bank)))
                       || (wr_op_valid && (wr_bank == rp_bank));
  assign rd_op_ready = bank_ready[rd_bank] && !(clash && prefer_wr_q)
                       && !(rp_first && (rp_read || (rd_bank == rp_bank)));
  assign wr_op_ready = bank_ready[wr_bank] && !(clash && !prefer_wr_q)
                       && !(rp_first && (wr_bank == rp_bank));
  assign rp_op_ready = bank_ready[rp_bank] && (prefer_rp_q || !rp_blocked);
  assign rd_fire     = rd_op_valid && rd_op_ready;
  assign wr_fire     = wr_op_valid && wr_op_ready;
  assign rp_fire     = rp_op_valid && rp_op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_wr_q <= 1'b0;
      prefer_rp_q <= 1'b0;
    end else begin
      if (clash && (rd_fire || wr_fire)) begin
        prefer_wr_q <= !prefer_wr_q;
      end
      if (rp_fire) begin
        prefer_rp_q <= 1'b0;
      end else if (rp_op_valid) begin
        prefer_rp_q <= 1'b1;
      end
    end
  end

  // The op offered to a bank is picked without the bank's ready, which is
  // late and gates only the handshake, so the bank can select its c0 page
  // before it knows whether the op enters.
  logic [BANKS-1:0] rd_offer;
  logic [BANKS-1:0] wr_offer;
  logic [BANKS-1:0] rp_offer;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      rd_offer[b] = rd_op_valid && (rd_bank == BANK_BITS'(b)) && !(clash && prefer_wr_q)
                    && !(rp_first && (rp_read || (rd_bank == rp_bank)));
      wr_offer[b] = wr_op_valid && (wr_bank == BANK_BITS'(b)) && !(clash && !prefer_wr_q)
                    && !(rp_first && (wr_bank == rp_bank));
      rp_offer[b] = rp_op_valid && (rp_bank == BANK_BITS'(b)) && (prefer_rp_q || !rp_blocked);
      bank_offer[b] = rd_offer[b] || wr_offer[b] || rp_offer[b];
      bank_valid[b] = bank_offer[b] && bank_ready[b];
      bank_wr[b]    = wr_offer[b] || (rp_offer[b] && rp_op.kind == OP_RP_SWAP);
      if (rp_offer[b]) begin
        bank_op[b]    = rp_op;
        bank_match[b] = rp_match;
      end else if (wr_offer[b]) begin
        bank_op[b]    = wr_op;
        bank_match[b] = wr_match;
      end else begin
        bank_op[b]    = rd_op;
        bank_match[b] = rd_match;
      end
    end
  end

  // checks
  // the host port may withdraw an op when its memory credit drops, but never
  // changes one that it still offers
  property rd_op_stable;
    @(posedge clk) disable iff (!rst_n)
      rd_op_valid && !rd_op_ready |=> !rd_op_valid || $stable(rd_op);
  endproperty
  property wr_op_stable;
    @(posedge clk) disable iff (!rst_n)
      wr_op_valid && !wr_op_ready |=> !wr_op_valid || $stable(wr_op);
  endproperty
  property rp_op_stable;
    @(posedge clk) disable iff (!rst_n)
      rp_op_valid && !rp_op_ready |=> !rp_op_valid || $stable(rp_op);
  endproperty
  property rp_op_kind;
    @(posedge clk) disable iff (!rst_n) rp_op_valid |-> op_repack(rp_op.kind);
  endproperty
  property different_banks;
    @(posedge clk) disable iff (!rst_n)
      !(rd_fire && wr_fire && rd_bank == wr_bank) && !(rd_fire && rp_fire && (rd_bank == rp_bank || rp_read))
      && !(wr_fire && rp_fire && wr_bank == rp_bank);
  endproperty
  a_rd_op_stable:    assert property (rd_op_stable);
  a_wr_op_stable:    assert property (wr_op_stable);
  a_rp_op_stable:    assert property (rp_op_stable);
  a_rp_op_kind:      assert property (rp_op_kind);
  a_different_banks: assert property (different_banks);

  // the offers give the same handshakes as the port readies
  property offers_fire;
    @(posedge clk) disable iff (!rst_n)
      bank_valid == ((rd_fire ? (BANKS'(1) << rd_bank) : '0) | (wr_fire ? (BANKS'(1) << wr_bank) : '0)
                     | (rp_fire ? (BANKS'(1) << rp_bank) : '0));
  endproperty
  a_offers_fire: assert property (offers_fire);

  for (genvar b = 0; b < BANKS; b++) begin : g_offer_check
    a_one_offer: assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({rd_offer[b], wr_offer[b], rp_offer[b]}));
  end

endmodule

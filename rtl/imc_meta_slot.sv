module imc_meta_slot
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG
) (
  input  logic                                   clk,
  input  logic                                   rst_n,

  // candidates, in priority order
  input  logic                                   fill_go,
  input  logic [PAGE_W-1:0]                      fill_page,
  input  logic                                   op_offer,
  input  logic                                   op_valid,
  input  logic [PAGE_W-1:0]                      op_page,
  output logic                                   op_ready,
  input  logic                                   pf_now,
  input  logic [PAGE_W-1:0]                      pf_page,
  output logic                                   pf_slot_free,

  // owner of c0
  output logic                                   c0_valid,
  output logic                                   c0_fill,
  output logic                                   c0_op,
  output logic                                   c0_pick_op,
  output logic [PAGE_W-1:0]                      c0_page,

  // holds and install pacing
  input  logic                                   repair,
  input  logic                                   fill_waiting,
  input  logic [$clog2(CFG.update_buffer+1)-1:0] upd_count,
  input  logic                                   fill_abort,
  output logic                                   fill_ok
);

  localparam int unsigned UPD       = CFG.update_buffer;
  localparam int unsigned UPD_W     = $clog2(UPD + 1);
  localparam int unsigned BACKOFF_W = 4;

  logic [1:0]           bubble_q;
  logic                 hold_q;
  logic                 fill_ok_q;
  logic [BACKOFF_W-1:0] backoff_q;
  logic                 upd_hold;
  logic                 op_pick;

  // a fill keeps ops out for the two cycles after it, a tag repair for one,
  // and a waiting fill holds them off while the update buffer is nearly full
  assign upd_hold     = fill_waiting && (upd_count > UPD_W'(UPD - 2));
  assign op_ready     = !fill_go && (bubble_q == 2'd0) && !hold_q && !upd_hold;
  assign pf_slot_free = !fill_go && !op_valid && (bubble_q == 2'd0) && !hold_q;

  // The page is picked by the offer rather than by the handshake, which
  // comes late. They differ only in cycles where the bubble or the repair
  // hold keeps both the op and a prefetch out, when c0 is empty.
  assign op_pick = op_offer && !upd_hold;

  assign c0_valid = fill_go || op_valid || pf_now;
  assign c0_fill  = fill_go;
  assign c0_op    = !fill_go && op_valid;
  assign c0_page  = fill_go ? fill_page : op_pick ? op_page : pf_page;

  assign c0_pick_op = !fill_go && op_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bubble_q <= '0;
      hold_q   <= 1'b0;
    end else begin
      hold_q <= repair;
      if (fill_go) begin
        bubble_q <= 2'd2;
      end else if (bubble_q != 2'd0) begin
        bubble_q <= bubble_q - 2'd1;
      end
    end
  end

  // install pacing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ok_q <= 1'b0;
      backoff_q <= '0;
    end else begin
      if (fill_abort) begin
        backoff_q <= '1;
      end else if (backoff_q != '0) begin
        backoff_q <= backoff_q - 1'b1;
      end
      fill_ok_q <= (upd_count <= UPD_W'(UPD - 2)) && (backoff_q == '0) && !fill_abort;
    end
  end

  assign fill_ok = fill_ok_q;

  // checks
  property page_of_owner;
    @(posedge clk) disable iff (!rst_n)
      c0_valid |-> c0_page == (fill_go ? fill_page : op_valid ? op_page : pf_page);
  endproperty
  property offer_before_valid;
    @(posedge clk) disable iff (!rst_n) op_valid |-> op_offer;
  endproperty
  a_page_of_owner:      assert property (page_of_owner);
  a_offer_before_valid: assert property (offer_before_valid);

endmodule

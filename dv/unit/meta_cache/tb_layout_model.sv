// behavioural stand-in for the layout unit, for this testbench only
module imc_layout
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG = IMC_CFG
) (
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic                                      in_valid,
  input  layout_in_t                                in,
  // the line of the next op, which only the real unit registers early
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [LINE_IDX_W-1:0]                     next_line,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                      out_valid,
  output layout_out_t                               out,
  output logic                                      next_entry_we,
  output imc_entry_t                                next_entry,
  output imc_cursors_t                              next_cursors,
  input  logic                                      alloc_valid,
  input  logic [PTR_W-1:0]                          alloc_ptr,
  input  logic                                      alloc_crit,
  output logic                                      alloc_pop,
  input  logic [CFG.realloc_entries-1:0]            rb_valid,
  input  rb_key_t [CFG.realloc_entries-1:0]         rb_key,
  input  logic                                      rb_free_valid,
  input  logic [RB_W-1:0]                           rb_free_slot,
  input  logic [CFG.repack_engines-1:0]             lock_valid,
  input  logic [CFG.repack_engines-1:0][PAGE_W-1:0] lock_page,
  // repack swaps are not issued by this testbench
  /* verilator lint_off UNUSEDSIGNAL */
  input  imc_entry_t [CFG.repack_engines-1:0]        swap_entry,
  input  imc_cursors_t [CFG.repack_engines-1:0]      swap_cursors
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned LS = CFG.layout_stages;

  logic        v_q [LS];
  layout_out_t o_q [LS];
  logic [PAGE_W-1:0] p_q [LS];

  layout_out_t res;
  imc_entry_t  base;
  imc_cursors_t base_cur;

  always_comb begin
    base     = in.entry;
    base_cur = in.cursors;
    // forward from ops still inside, youngest first
    for (int j = LS - 2; j >= 0; j--) begin
      if (v_q[j] && o_q[j].entry_we && p_q[j] == in.op.page) begin
        base     = o_q[j].entry;
        base_cur = o_q[j].cursors;
      end
    end
    if (LS >= 2 && v_q[0] && o_q[0].entry_we && p_q[0] == in.op.page) begin
      base     = o_q[0].entry;
      base_cur = o_q[0].cursors;
    end
    res            = '0;
    res.entry      = base;
    res.cursors    = base_cur;
    res.ctx        = in.ctx;
    res.ans.kind   = in.op.kind;
    res.ans.trk    = in.op.trk;
    res.ans.status = in.status;
    res.ans.mshr   = in.mshr;
    if (in.status == ANS_DONE) begin
      if (mode_poisoned(base.mode) && in.op.kind != OP_ZERO && in.op.kind != OP_DISCARD) begin
        res.ans.status = ANS_ERROR;
      end else begin
        case (in.op.kind)
          OP_READ, OP_RMW_READ: begin
            res.mem_rd_valid  = 1'b1;
            res.mem_rd.block  = tb_meta_pkg::digest(base);
            res.mem_rd.tag    = MEM_TAG_W'(in.op.trk);
          end
          OP_WRITE: begin
            res.entry_we = !tb_meta_pkg::write_keeps(base, in.op.line, in.op.size);
            res.entry    = tb_meta_pkg::write_result(base, in.op.line, in.op.size);
            res.cursors  = tb_meta_pkg::scan(res.entry);
          end
          OP_ZERO, OP_DISCARD: begin
            res.entry_we               = (base != '0);
            res.entry                  = '0;
            res.cursors                = tb_meta_pkg::scan('0);
            res.page_freed_valid       = 1'b1;
            res.page_freed.page        = in.op.page;
            res.page_freed.poisoned    = mode_poisoned(base.mode);
            res.page_freed.chunk       = base.chunk;
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && in_valid && in.status == ANS_DONE && !mode_poisoned(base.mode)) begin
      if (base_cur != tb_meta_pkg::scan(base)) begin
        $error("layout model: cursors of page %0h do not belong to its entry", in.op.page);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < LS; j++) begin
        v_q[j] <= 1'b0;
      end
    end else begin
      v_q[0] <= in_valid;
      o_q[0] <= res;
      p_q[0] <= in.op.page;
      for (int j = 1; j < LS; j++) begin
        v_q[j] <= v_q[j-1];
        o_q[j] <= o_q[j-1];
        p_q[j] <= p_q[j-1];
      end
    end
  end

  assign out_valid = v_q[LS-1];
  assign out       = o_q[LS-1];
  assign alloc_pop = 1'b0;
  assign next_entry_we = v_q[LS-2] && o_q[LS-2].entry_we;
  assign next_entry    = o_q[LS-2].entry;
  assign next_cursors  = o_q[LS-2].cursors;

  logic unused;
  assign unused = alloc_valid ^ (^alloc_ptr) ^ alloc_crit ^ (^rb_valid) ^ (^rb_key) ^ rb_free_valid
                  ^ (^rb_free_slot) ^ (^lock_valid) ^ (^lock_page);

endmodule

module imc_meta_merge
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG      = IMC_CFG,
  parameter type      ans_t    = meta_ans_t,
  parameter type      rd_req_t = mem_rd_req_t
) (
  input  logic                                    clk,
  input  logic                                    rst_n,

  // bank results
  input  logic [CFG.meta_banks-1:0]               ans_valid,
  input  logic [CFG.meta_banks-1:0]               ans_wr,
  input  logic [CFG.meta_banks-1:0]               ans_rp,
  input  ans_t                                    ans [CFG.meta_banks],
  input  logic [CFG.meta_banks-1:0]               hrd_valid_b,
  input  rd_req_t                                 hrd_b [CFG.meta_banks],
  input  logic [CFG.meta_banks-1:0]               local_rd_valid_b,
  input  local_rd_t                               local_rd_b [CFG.meta_banks],
  input  logic [CFG.meta_banks-1:0]               rb_claim_b,
  input  rb_key_t                                 rb_claim_key_b [CFG.meta_banks],
  input  logic [CFG.meta_banks-1:0]               repack_req_b,
  input  logic [CFG.meta_banks-1:0][PAGE_W-1:0]   repack_page_b,
  input  logic [CFG.meta_banks-1:0]               page_freed_valid_b,
  input  page_freed_t                             page_freed_b [CFG.meta_banks],
  input  logic [CFG.meta_banks-1:0]               alloc_pop_b,
  input  logic [CFG.meta_banks-1:0]               reclaim_b,
  input  logic [CFG.meta_banks-1:0][PAGE_W-1:0]   reclaim_page_b,
  input  logic [CFG.meta_banks-1:0]               bg_repack_b,
  input  logic [CFG.meta_banks-1:0][PAGE_W-1:0]   bg_repack_page_b,

  // merged
  output logic                                    rd_ans_valid,
  output ans_t                                    rd_ans,
  output logic                                    wr_ans_valid,
  output ans_t                                    wr_ans,
  output logic                                    rp_ans_valid,
  output ans_t                                    rp_ans,
  output page_freed_t                             rp_freed,
  output logic                                    hrd_valid,
  output rd_req_t                                 hrd,
  output logic                                    local_rd_valid,
  output local_rd_t                               local_rd,
  output logic                                    rb_claim,
  output rb_key_t                                 rb_claim_key,
  output logic                                    repack_req_valid,
  output logic [PAGE_W-1:0]                       repack_req_page,
  output logic                                    page_freed_valid,
  output page_freed_t                             page_freed,
  output logic                                    alloc_pop,
  output logic                                    reclaim_valid,
  output logic [PAGE_W-1:0]                       reclaim_page,
  output logic                                    bg_repack_valid,
  output logic [PAGE_W-1:0]                       bg_repack_page
);

  localparam int unsigned BANKS = CFG.meta_banks;

  // op acceptance keeps one read, one write and one repack answer a cycle
  always_comb begin
    rd_ans_valid     = 1'b0;
    rd_ans           = ans[0];
    wr_ans_valid     = 1'b0;
    wr_ans           = ans[0];
    rp_ans_valid     = 1'b0;
    rp_ans           = ans[0];
    rp_freed         = page_freed_b[0];
    hrd_valid        = |hrd_valid_b;
    hrd              = hrd_b[0];
    local_rd_valid   = |local_rd_valid_b;
    local_rd         = local_rd_b[0];
    rb_claim         = |rb_claim_b;
    rb_claim_key     = rb_claim_key_b[0];
    repack_req_valid = |repack_req_b;
    repack_req_page  = repack_page_b[0];
    page_freed_valid = |page_freed_valid_b;
    page_freed       = page_freed_b[0];
    alloc_pop        = |alloc_pop_b;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (ans_valid[b] && !ans_rp[b] && !ans_wr[b]) begin
        rd_ans_valid = 1'b1;
        rd_ans       = ans[b];
      end
      if (ans_valid[b] && !ans_rp[b] && ans_wr[b]) begin
        wr_ans_valid = 1'b1;
        wr_ans       = ans[b];
      end
      if (ans_valid[b] && ans_rp[b]) begin
        rp_ans_valid = 1'b1;
        rp_ans       = ans[b];
        rp_freed     = page_freed_b[b];
      end
      if (hrd_valid_b[b]) begin
        hrd = hrd_b[b];
      end
      if (local_rd_valid_b[b]) begin
        local_rd = local_rd_b[b];
      end
      if (rb_claim_b[b]) begin
        rb_claim_key = rb_claim_key_b[b];
      end
      if (repack_req_b[b]) begin
        repack_req_page = repack_page_b[b];
      end
      if (page_freed_valid_b[b]) begin
        page_freed = page_freed_b[b];
      end
    end
  end

  // reclaim candidates and background repacks, one of each a cycle
  imc_meta_pick #(
    .SOURCES(BANKS)
  ) u_reclaim (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (reclaim_b),
    .in_page  (reclaim_page_b),
    .out_valid(reclaim_valid),
    .out_page (reclaim_page)
  );

  imc_meta_pick #(
    .SOURCES(BANKS)
  ) u_bg_repack (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (bg_repack_b),
    .in_page  (bg_repack_page_b),
    .out_valid(bg_repack_valid),
    .out_page (bg_repack_page)
  );

  // checks
  property one_answer_each;
    @(posedge clk) disable iff (!rst_n)
      $onehot0(ans_valid & ~ans_wr & ~ans_rp) && $onehot0(ans_valid & ans_wr & ~ans_rp)
      && $onehot0(ans_valid & ans_rp);
  endproperty
  property one_side_effect_each;
    @(posedge clk) disable iff (!rst_n)
      $onehot0(hrd_valid_b) && $onehot0(local_rd_valid_b) && $onehot0(rb_claim_b)
      && $onehot0(repack_req_b) && $onehot0(page_freed_valid_b) && $onehot0(alloc_pop_b);
  endproperty
  a_one_answer_each:      assert property (one_answer_each);
  a_one_side_effect_each: assert property (one_side_effect_each);

endmodule

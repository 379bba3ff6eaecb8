module imc_meta_lookup
  import imc_pkg::*;
#(
  parameter imc_cfg_t    CFG   = IMC_CFG,
  parameter int unsigned TAG_W = 18
) (
  // the op at the compare stage
  input  logic                                        valid,
  input  logic                                        is_host,
  input  logic                                        is_fill,
  input  logic                                        is_prefetch,
  input  logic [PAGE_W-1:0]                           page,
  input  logic [TAG_W-1:0]                            tag,

  // tag row and way state
  input  logic [CFG.meta_ways-1:0][TAG_W-1:0]         way_tag,
  input  logic [CFG.meta_ways-1:0]                    way_single,
  input  logic [CFG.meta_ways-1:0]                    way_double,
  input  logic [CFG.meta_ways-1:0]                    way_valid,

  // newer copies of the entry
  input  logic                                        leaving,
  input  logic                                        upd_hit,
  input  logic                                        fwd_out,
  input  logic                                        read_lost,
  input  logic [CFG.writeback_buffer-1:0]             wb_held,
  input  logic [CFG.writeback_buffer-1:0][PAGE_W-1:0] wb_held_page,

  // fills of the page: open MSHRs seen at c0, and an allocation just ahead
  input  logic [CFG.mshrs-1:0]                        mshr_match,
  input  logic [CFG.mshrs-1:0]                        mshr_closed,
  input  logic                                        ahead_alloc,
  input  logic [$clog2(CFG.mshrs)-1:0]                ahead_mshr,
  input  logic                                        cand_valid,
  input  logic [$clog2(CFG.mshrs)-1:0]                cand,
  input  logic                                        mshr_spare,
  // nobody waits for an MSHR and one is left over, or one is kept for this op
  input  logic                                        may_alloc,
  input  logic                                        pf_open,

  output logic [CFG.meta_ways-1:0]                    hit_vec,
  output logic [$clog2(CFG.meta_ways)-1:0]            hit_way,
  output logic                                        hit,
  output logic                                        terr,
  output logic                                        need_read,
  output logic [CFG.writeback_buffer-1:0]             wb_hit,
  output logic                                        wb_any,
  output logic [$clog2(CFG.writeback_buffer)-1:0]     wb_idx,
  output logic                                        alloc,
  output ans_e                                        status,
  output logic [$clog2(CFG.mshrs)-1:0]                mshr
);

  localparam int unsigned WAYS     = CFG.meta_ways;
  localparam int unsigned WAY_W    = $clog2(WAYS);
  localparam int unsigned MSHRS    = CFG.mshrs;
  localparam int unsigned IDX_W    = $clog2(MSHRS);
  localparam int unsigned WBS      = CFG.writeback_buffer;
  localparam int unsigned WB_IDX_W = $clog2(WBS);

  logic             any_tag;
  logic             miss;
  logic             join_match;
  logic             join_closed;
  logic             join_ahead;
  logic [IDX_W-1:0] join_mshr;

  // tags compared as read; the check runs beside the compare
  always_comb begin
    hit_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      hit_vec[w] = way_valid[w] && (way_tag[w] == tag);
      if (hit_vec[w]) begin
        hit_way = WAY_W'(w);
      end
    end
  end

  assign any_tag = |hit_vec;
  assign terr    = valid && (|(way_valid & (way_single | way_double)));
  assign hit     = any_tag && !terr;

  // the data read starts on the raw match, because a tag error only turns the
  // answer into a retry
  assign need_read = is_host && any_tag && !upd_hit && !fwd_out;

  // writeback buffer and open MSHRs
  always_comb begin
    wb_idx = '0;
    for (int i = WBS - 1; i >= 0; i--) begin
      wb_hit[i] = valid && !is_fill && wb_held[i] && (wb_held_page[i] == page);
      if (wb_hit[i]) begin
        wb_idx = WB_IDX_W'(i);
      end
    end
    join_mshr = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (mshr_match[m]) begin
        join_mshr = IDX_W'(m);
      end
    end
  end

  assign wb_any      = |wb_hit;
  assign join_ahead  = ahead_alloc;
  assign join_match  = |mshr_match;
  assign join_closed = |(mshr_match & mshr_closed);
  assign miss        = valid && !is_fill && !terr && !any_tag && !leaving;
  assign alloc       = miss && !join_ahead && !join_match && cand_valid
                       && (is_prefetch ? (pf_open && (wb_any || mshr_spare)) : may_alloc);

  // answer
  always_comb begin
    status = ANS_RETRY;
    mshr   = '0;
    if (terr || (leaving && !any_tag)) begin
      status = ANS_RETRY;
    end else if (hit) begin
      status = (need_read && read_lost) ? ANS_RETRY : ANS_DONE;
    end else if (join_ahead) begin
      status = ANS_MISS;
      mshr   = ahead_mshr;
    end else if (join_match) begin
      status = join_closed ? ANS_RETRY : ANS_MISS;
      mshr   = join_mshr;
    end else if (alloc) begin
      status = ANS_MISS;
      mshr   = cand;
    end else if (miss) begin
      // only an open miss gets here with may_alloc, because a woken op finds
      // its kept candidate; a free MSHR reaches the candidate within a few cycles
      status = may_alloc ? ANS_RETRY : ANS_FULL;
    end
  end

endmodule

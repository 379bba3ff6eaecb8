module imc_repack_chunks
  import imc_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic [SIZE_W-1:0]                     need_chunks,

  // kept chunks: all marked at the decision, dropped line by line, then
  // trimmed to the chunks the old entry holds and the new layout uses
  input  logic                                  keep_start,
  input  logic                                  keep_drop,
  input  logic [2:0]                            keep_drop_index,
  input  logic                                  keep_end,
  input  logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] old_chunk,
  output logic [CHUNKS_PER_PAGE-1:0]            keep,
  output logic [CHUNKS_PER_PAGE-1:0]            need_mask,

  // new chunks, lowest index first
  input  logic                                  alloc_active,
  output logic                                  alloc_req,
  input  logic                                  alloc_gnt,
  input  logic [PTR_W-1:0]                      alloc_ptr,
  output logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] new_chunk,

  // chunks to free: the new ones after an abort, or the old ones not kept after the swap
  input  logic                                  free_new,
  input  logic                                  free_old,
  input  logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] swapped_chunk,
  output logic                                  chunks_same,
  output logic                                  swap_gain,
  input  logic                                  free_active,
  output logic                                  free_valid,
  output logic [PTR_W-1:0]                      free_ptr,
  input  logic                                  free_ready,
  output logic                                  free_last
);

  localparam int unsigned CHUNK_IDX_W = 3;

  logic [CHUNKS_PER_PAGE-1:0]            taken_q;
  logic [CHUNKS_PER_PAGE-1:0]            todo;
  logic [CHUNK_IDX_W-1:0]                todo_index;
  logic [CHUNKS_PER_PAGE-1:0]            flist_valid_q;
  logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] flist_q;
  logic [CHUNK_IDX_W-1:0]                flist_index;
  logic [CHUNKS_PER_PAGE-1:0]            old_free;
  logic [CHUNKS_PER_PAGE-1:0]            old_held;

  always_comb begin
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
      need_mask[c] = SIZE_W'(c) < need_chunks;
      old_free[c]  = (swapped_chunk[c] != '0) && !keep[c];
      old_held[c]  = (old_chunk[c] != '0);
    end
    todo       = need_mask & ~keep & ~taken_q;
    todo_index = '0;
    for (int c = CHUNKS_PER_PAGE - 1; c >= 0; c--) begin
      if (todo[c]) begin
        todo_index = CHUNK_IDX_W'(c);
      end
    end
    flist_index = '0;
    for (int c = CHUNKS_PER_PAGE - 1; c >= 0; c--) begin
      if (flist_valid_q[c]) begin
        flist_index = CHUNK_IDX_W'(c);
      end
    end
  end

  assign alloc_req  = alloc_active && (|todo);
  assign free_valid = free_active && (|flist_valid_q);
  assign free_ptr   = flist_q[flist_index];
  assign free_last  = !(|flist_valid_q) || (free_ready && $onehot(flist_valid_q));
  assign swap_gain  = $countones(old_free) > $countones(taken_q);

  // after the trim: the layout takes no new chunk and drops no old one
  assign chunks_same = ((need_mask & ~keep) == '0) && ((old_held & ~keep) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep          <= '0;
      taken_q       <= '0;
      new_chunk     <= '0;
      flist_valid_q <= '0;
      flist_q       <= '0;
    end else begin
      if (keep_start) begin
        keep    <= '1;
        taken_q <= '0;
      end
      if (keep_drop) begin
        keep[keep_drop_index] <= 1'b0;
      end
      if (keep_end) begin
        for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
          if (!need_mask[c] || old_chunk[c] == '0) begin
            keep[c] <= 1'b0;
          end
        end
        new_chunk <= old_chunk;
      end
      if (alloc_gnt) begin
        new_chunk[todo_index] <= alloc_ptr;
        taken_q[todo_index]   <= 1'b1;
      end

      if (free_new) begin
        flist_valid_q <= taken_q;
        flist_q       <= new_chunk;
      end else if (free_old) begin
        flist_valid_q <= old_free;
        flist_q       <= swapped_chunk;
      end else if (free_valid && free_ready) begin
        flist_valid_q[flist_index] <= 1'b0;
      end
    end
  end

  // checks
  property grant_when_asked;
    @(posedge clk) disable iff (!rst_n) alloc_gnt |-> alloc_req;
  endproperty
  property kept_not_taken;
    @(posedge clk) disable iff (!rst_n) alloc_active |-> (keep & taken_q) == '0;
  endproperty
  property kept_used;
    @(posedge clk) disable iff (!rst_n) alloc_active |-> (keep & ~need_mask) == '0;
  endproperty
  property one_free_list;
    @(posedge clk) disable iff (!rst_n) !(free_new && free_old);
  endproperty

  a_grant_when_asked: assert property (grant_when_asked);
  a_kept_not_taken:   assert property (kept_not_taken);
  a_kept_used:        assert property (kept_used);
  a_one_free_list:    assert property (one_free_list);

endmodule

module realloc_lock_core #(
  parameter int unsigned LOCAL_READ_QUEUE = 4,
  parameter int unsigned LOCAL_INFLIGHT = 2
) (
  input  logic                          clk,
  input  logic                          rst_n,
  output logic [3:0]                    rb_valid,
  output logic [1:0]                    lock_valid,
  output logic [1:0][imc_pkg::PAGE_W-1:0] lock_page,
  input  logic [1:0]                    lock_take_valid,
  input  logic [1:0][imc_pkg::PAGE_W-1:0] lock_take_page,
  input  logic [1:0]                    lock_release,
  input  logic                          rb_claim,
  input  logic [imc_pkg::RB_W-1:0]      rb_claim_slot,
  input  logic [imc_pkg::PAGE_W-1:0]    rb_claim_page,
  input  logic                          rb_wr_valid,
  input  logic [imc_pkg::RB_W-1:0]      rb_wr_slot,
  input  logic                          local_issue,
  input  logic [LOCAL_INFLIGHT-2:0]     local_line_init,
  output logic                          local_arrive,
  output logic [LOCAL_INFLIGHT-2:0]     local_line,
  output logic                          local_credit,
  output logic [$clog2(LOCAL_READ_QUEUE+1)-1:0] local_count,
  input  logic                          local_rd_valid,
  input  logic [imc_pkg::RB_W-1:0]      local_rd_slot,
  input  logic [imc_pkg::TRK_W-1:0]     local_rd_trk,
  input  logic [1:0]                    local_rd_enc,
  input  logic [imc_pkg::BUCKET_W-1:0]  local_rd_offset,
  input  logic                          local_rd_rmw,
  output logic                          local_out_valid,
  output logic [imc_pkg::TRK_W-1:0]     local_out_trk,
  output logic [1:0]                    local_out_enc,
  output logic [imc_pkg::BUCKET_W-1:0]  local_out_offset,
  output logic                          local_out_rmw,
  input  logic                          local_out_ready,
  input  logic                          drop_valid,
  input  logic [imc_pkg::PAGE_W-1:0]    drop_page,
  input  logic                          swap_drop_valid,
  input  logic [imc_pkg::PAGE_W-1:0]    swap_drop_page,
  output logic                          rb_unlock
);

  import imc_pkg::*;

  localparam imc_cfg_t CFG = '{
    host_addr_w:      39,
    mem_addr_w:       38,
    axi_id_w:         8,
    read_trackers:    192,
    write_trackers:   64,
    meta_banks:       4,
    meta_sets:        128,
    meta_ways:        8,
    meta_entries:     1024,
    mshrs:            32,
    update_buffer:    4,
    writeback_buffer: 8,
    realloc_entries:  4,
    repack_engines:   2,
    ptr_cache:        256,
    ptr_burst:        16,
    mem_outstanding:  256,
    mem_read_queue:   32,
    mem_write_queue:  64,
    local_queue:      4,
    local_read_queue: LOCAL_READ_QUEUE,
    comp_stages:      4,
    decomp_stages:    4,
    layout_stages:    2,
    scan_stages:      3
  };

  if (LOCAL_INFLIGHT < 2) begin : g_line_check
    $error("realloc_lock_core: the delay line needs at least 2 local reads in flight");
  end

  rb_key_t [3:0] rb_key;
  logic          rb_free_valid;
  logic [RB_W-1:0] rb_free_slot;
  rb_key_t       claim_key;
  rb_write_t     rb_wr;
  local_rd_t     local_rd;
  dec_in_t       local_out;
  logic          repack_valid;
  logic [PAGE_W-1:0] repack_page;
  logic          rb_room;

  always_comb begin
    claim_key = '0;
    claim_key.page = rb_claim_page;
    rb_wr = '0;
    rb_wr.slot = rb_wr_slot;
    local_rd = '0;
    local_rd.slot = local_rd_slot;
    local_rd.tag.trk = local_rd_trk;
    local_rd.tag.enc = dec_enc_e'(local_rd_enc);
    local_rd.tag.offset = local_rd_offset;
    local_rd.tag.rmw = local_rd_rmw;
  end

  // Local reads reach the buffer LOCAL_INFLIGHT - 1 cycles after the cycle
  // that saw the credit, as through the bank pipelines. The line is loaded in
  // reset with any reads, as if sent while the queue was empty.
  logic [LOCAL_INFLIGHT-1:0] line_next;

  assign line_next = {local_line, local_issue};
  assign local_arrive = line_next[LOCAL_INFLIGHT-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_line <= local_line_init;
    end else begin
      local_line <= line_next[LOCAL_INFLIGHT-2:0];
    end
  end

  imc_realloc #(
    .CFG           (CFG),
    .LOCAL_INFLIGHT(LOCAL_INFLIGHT),
    .REPACK_QUEUE  (2)
  ) u_realloc (
    .clk             (clk),
    .rst_n           (rst_n),
    .rb_valid        (rb_valid),
    .rb_key          (rb_key),
    .rb_free_valid   (rb_free_valid),
    .rb_free_slot    (rb_free_slot),
    .lock_valid      (lock_valid),
    .lock_page       (lock_page),
    .lock_take_valid (lock_take_valid),
    .lock_take_page  (lock_take_page),
    .lock_release    (lock_release),
    .rb_claim        (rb_claim),
    .rb_claim_slot   (rb_claim_slot),
    .rb_claim_key    (claim_key),
    .rb_wr_valid     (rb_wr_valid),
    .rb_wr           (rb_wr),
    .local_rd_valid  (local_rd_valid),
    .local_rd        (local_rd),
    .local_credit    (local_credit),
    .local_out_valid (local_out_valid),
    .local_out       (local_out),
    .local_out_ready (local_out_ready),
    .drop_valid      (drop_valid),
    .drop_page       (drop_page),
    .swap_drop_valid (swap_drop_valid),
    .swap_drop_page  (swap_drop_page),
    .repack_req_valid(1'b0),
    .repack_req_page ('0),
    .repack_pop      (1'b0),
    .repack_valid    (repack_valid),
    .repack_page     (repack_page),
    .rb_room         (rb_room),
    .rb_unlock       (rb_unlock)
  );

  assign local_out_trk = local_out.tag.trk;
  assign local_out_enc = local_out.tag.enc;
  assign local_out_offset = local_out.tag.offset;
  assign local_out_rmw = local_out.tag.rmw;
  assign local_count = u_realloc.queue_count;

  // line data, keys and the repack queue are outside these properties
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{rb_key, rb_free_valid, rb_free_slot, local_out.beat,
                    local_out.err, local_out.poison, repack_valid, repack_page, rb_room};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

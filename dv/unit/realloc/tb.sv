module tb;

  import imc_pkg::*;

  localparam int unsigned SLOTS   = IMC_CFG.realloc_entries;
  localparam int unsigned ENGINES = IMC_CFG.repack_engines;
  localparam int unsigned QUEUE   = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [SLOTS-1:0] rb_valid;
  rb_key_t [SLOTS-1:0] rb_key;
  logic rb_free_valid;
  logic [RB_W-1:0] rb_free_slot;
  logic [ENGINES-1:0] lock_valid;
  logic [ENGINES-1:0][PAGE_W-1:0] lock_page;
  logic [ENGINES-1:0] lock_take_valid;
  logic [ENGINES-1:0][PAGE_W-1:0] lock_take_page;
  logic [ENGINES-1:0] lock_release;
  logic rb_claim;
  logic [RB_W-1:0] rb_claim_slot;
  rb_key_t rb_claim_key;
  logic rb_wr_valid;
  rb_write_t rb_wr;
  logic local_rd_valid;
  local_rd_t local_rd;
  logic local_credit;
  logic local_out_valid;
  dec_in_t local_out;
  logic local_out_ready;
  logic drop_valid;
  logic [PAGE_W-1:0] drop_page;
  logic swap_drop_valid;
  logic [PAGE_W-1:0] swap_drop_page;
  logic repack_req_valid;
  logic [PAGE_W-1:0] repack_req_page;
  logic repack_pop;
  logic repack_valid;
  logic [PAGE_W-1:0] repack_page;
  logic rb_room;
  logic rb_unlock;

  imc_realloc u_dut (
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
    .rb_claim_key    (rb_claim_key),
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
    .repack_req_valid(repack_req_valid),
    .repack_req_page (repack_req_page),
    .repack_pop      (repack_pop),
    .repack_valid    (repack_valid),
    .repack_page     (repack_page),
    .rb_room         (rb_room),
    .rb_unlock       (rb_unlock)
  );

  always #5 clk = ~clk;

  int unsigned passed;
  int unsigned failed;

  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // reference of the repack queue: pages in arrival order, no duplicates, full drops
  logic [PAGE_W-1:0] model_q[$];
  // reference of the buffer: slots holding a key
  logic [SLOTS-1:0] model_used;

  task automatic idle_inputs();
    lock_take_valid  = '0;
    lock_take_page   = '0;
    lock_release     = '0;
    rb_claim         = 1'b0;
    rb_claim_slot    = '0;
    rb_claim_key     = '0;
    rb_wr_valid      = 1'b0;
    rb_wr            = '0;
    local_rd_valid   = 1'b0;
    local_rd         = '0;
    local_out_ready  = 1'b1;
    drop_valid       = 1'b0;
    drop_page        = '0;
    swap_drop_valid  = 1'b0;
    swap_drop_page   = '0;
    repack_req_valid = 1'b0;
    repack_req_page  = '0;
    repack_pop       = 1'b0;
  endtask

  // the queue head must match the model in every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      check(repack_valid == (model_q.size() != 0),
            $sformatf("repack_valid %0b with %0d pages queued", repack_valid, model_q.size()));
      if (repack_valid && model_q.size() != 0) begin
        check(repack_page == model_q[0],
              $sformatf("queue head %0d, expected %0d", repack_page, model_q[0]));
      end
    end
  end

  task automatic request(input logic [PAGE_W-1:0] page);
    logic dup;
    dup = 1'b0;
    foreach (model_q[k]) begin
      if (model_q[k] == page) begin
        dup = 1'b1;
      end
    end
    repack_req_valid = 1'b1;
    repack_req_page  = page;
    @(posedge clk);
    #1;
    repack_req_valid = 1'b0;
    if (!dup && model_q.size() < QUEUE) begin
      model_q.push_back(page);
    end
  endtask

  task automatic pop();
    repack_pop = 1'b1;
    @(posedge clk);
    #1;
    repack_pop = 1'b0;
    if (model_q.size() != 0) begin
      void'(model_q.pop_front());
    end
  endtask

  // claims take the slot offered in the cycle before, back to back, as the bank pipelines do
  task automatic claim_run(input int unsigned count, input logic [PAGE_W-1:0] page);
    logic              offer_valid;
    logic [RB_W-1:0]   offer;
    offer_valid = rb_free_valid;
    offer       = rb_free_slot;
    for (int unsigned n = 0; n < count; n++) begin
      check(offer_valid == (model_used != '1), "free slot offered while one is free");
      if (!offer_valid) begin
        break;
      end
      check(!model_used[offer], $sformatf("offered slot %0d is in use", offer));
      rb_claim      = 1'b1;
      rb_claim_slot = offer;
      rb_claim_key  = '{page: page, line: LINE_IDX_W'(n)};
      model_used[offer] = 1'b1;
      rb_wr_valid = 1'b1;
      rb_wr.slot  = offer;
      rb_wr.data  = DATA_W'(n);
      #1;
      offer_valid = rb_free_valid;
      offer       = rb_free_slot;
      @(posedge clk);
      #1;
      rb_claim    = 1'b0;
      rb_wr_valid = 1'b0;
    end
  endtask

  initial begin
    passed     = 0;
    failed     = 0;
    model_used = '0;
    idle_inputs();

    // reset falls at time 1, so a run from random state sees its falling edge
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    // a queued page stays until it is taken
    request(27'd100);
    repeat (6) @(posedge clk);
    #1;
    request(27'd101);
    request(27'd100);
    repeat (4) @(posedge clk);
    #1;
    pop();
    repeat (3) @(posedge clk);
    #1;
    pop();
    repeat (3) @(posedge clk);
    #1;

    // fill past the depth, then drain with gaps
    for (int k = 0; k < QUEUE + 3; k++) begin
      request(PAGE_W'(200 + k));
    end
    for (int k = 0; k < QUEUE + 1; k++) begin
      repeat (k % 3) @(posedge clk);
      #1;
      pop();
    end

    // a request and a pop in one cycle
    request(27'd300);
    repack_req_valid = 1'b1;
    repack_req_page  = 27'd301;
    repack_pop       = 1'b1;
    @(posedge clk);
    #1;
    repack_req_valid = 1'b0;
    repack_pop       = 1'b0;
    void'(model_q.pop_front());
    model_q.push_back(27'd301);
    repeat (2) @(posedge clk);
    #1;
    pop();

    // buffer slots: back-to-back claims never share a slot, and a swap frees the page's slots
    claim_run(12, 27'd400);
    claim_run(5, 27'd401);
    swap_drop_valid = 1'b1;
    swap_drop_page  = 27'd400;
    @(posedge clk);
    #1;
    swap_drop_valid = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (rb_valid[k] || model_used[k]) begin
        model_used[k] = rb_valid[k];
      end
    end
    check($countones(rb_valid) == 5, $sformatf("%0d slots left after the swap", $countones(rb_valid)));
    repeat (2) @(posedge clk);
    #1;
    claim_run(SLOTS, 27'd402);
    check(rb_valid == '1, "every slot claimed");

    repeat (4) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "realloc unit test failed");
    end
    $finish;
  end

endmodule

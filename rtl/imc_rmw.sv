module imc_rmw #(
  parameter imc_pkg::imc_cfg_t CFG   = imc_pkg::IMC_CFG,
  parameter type               dec_t = imc_pkg::dec_out_t,
  parameter type               done_t = imc_pkg::rmw_done_t
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                dec_out_valid,
  input  dec_t                                dec_out,
  output logic                                wbuf_rd_valid,
  output logic [imc_pkg::WR_TRK_W-1:0]        wbuf_rd_trk,
  input  logic [imc_pkg::DATA_W-1:0]          wbuf_rd_data,
  input  logic [imc_pkg::STRB_W-1:0]          wbuf_rd_strb,
  output logic                                rmw_done_valid,
  output done_t                               rmw_done
);

  import imc_pkg::*;

  localparam int unsigned WBUF_LATENCY = 2;

  typedef struct packed {
    logic [WR_TRK_W-1:0] trk;
    logic [DATA_W-1:0]   data;
    logic                err;
  } old_line_t;

  // write buffer read
  logic      take;
  old_line_t old_line;

  assign take          = dec_out_valid && dec_out.tag.rmw && !dec_out.tag.repack;
  assign wbuf_rd_valid = take;
  assign wbuf_rd_trk   = dec_out.tag.trk[WR_TRK_W-1:0];

  assign old_line.trk  = dec_out.tag.trk[WR_TRK_W-1:0];
  assign old_line.data = dec_out.data;
  assign old_line.err  = dec_out.err || dec_out.poison;

  // old line waits for the new bytes
  logic      wait_valid [WBUF_LATENCY];
  old_line_t wait_line  [WBUF_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < WBUF_LATENCY; k++) begin
        wait_valid[k] <= 1'b0;
      end
    end else begin
      wait_valid[0] <= take;
      for (int k = 1; k < WBUF_LATENCY; k++) begin
        wait_valid[k] <= wait_valid[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    wait_line[0] <= old_line;
    for (int k = 1; k < WBUF_LATENCY; k++) begin
      wait_line[k] <= wait_line[k-1];
    end
  end

  // merge under the strobes
  done_t merged;

  always_comb begin
    merged.trk = wait_line[WBUF_LATENCY-1].trk;
    merged.err = wait_line[WBUF_LATENCY-1].err;
    for (int b = 0; b < STRB_W; b++) begin
      merged.data[8*b+:8] = wbuf_rd_strb[b] ? wbuf_rd_data[8*b+:8]
                                            : wait_line[WBUF_LATENCY-1].data[8*b+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_done_valid <= 1'b0;
    end else begin
      rmw_done_valid <= wait_valid[WBUF_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    if (wait_valid[WBUF_LATENCY-1]) begin
      rmw_done <= merged;
    end
  end

  logic unused;
  assign unused = ^dec_out.tag.offset ^ (^dec_out.tag.enc) ^ (^CFG)
                ^ (^dec_out.tag.trk[TRK_W-1:WR_TRK_W]);

  // checks
  property read_answered;
    @(posedge clk) disable iff (!rst_n) wbuf_rd_valid |-> ##3 rmw_done_valid;
  endproperty
  property tracker_in_range;
    @(posedge clk) disable iff (!rst_n)
      take |-> dec_out.tag.trk < TRK_W'(CFG.write_trackers);
  endproperty

  a_read_answered:    assert property (read_answered);
  a_tracker_in_range: assert property (tracker_in_range);

endmodule

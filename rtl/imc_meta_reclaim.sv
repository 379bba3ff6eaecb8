module imc_meta_reclaim
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG       = IMC_CFG,
  parameter type      entry_t   = imc_entry_t,
  parameter type      cursors_t = imc_cursors_t,
  parameter type      regs_t    = imc_regs_t
) (
  input  logic              clk,
  input  logic              rst_n,
  // only the inflation threshold is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  regs_t             regs,
  /* verilator lint_on UNUSEDSIGNAL */

  // a write that left the layout done, and whether it inflated its line
  input  logic              in_valid,
  input  logic              in_inflated,
  input  logic [PAGE_W-1:0] in_page,
  input  entry_t            entry,
  input  cursors_t          cursors,

  // page worth a tight repack
  output logic              cand_valid,
  output logic [PAGE_W-1:0] cand_page,

  // page whose inflated lines just reached the repack threshold
  output logic              bg_repack_valid,
  output logic [PAGE_W-1:0] bg_repack_page
);

  localparam int unsigned LINES_PER_GROUP = LINES_PER_PAGE / GROUPS;
  localparam int unsigned CHUNK_BUCKETS   = BUCKETS_PER_BLOCK * LINES_PER_PAGE / CHUNKS_PER_PAGE;
  localparam int unsigned MODES           = 4;
  localparam int unsigned INFL_COUNT_W    = $clog2(INFL_BLOCKS + 1);

  logic                       inflated;
  logic [GROUPS-1:0]          group_coded;
  logic [CHUNKS_PER_PAGE-1:0] held;
  logic [CHUNKS_PER_PAGE-1:0] packed_used;
  logic [MODES-1:0][CHUNKS_PER_PAGE-1:0] uniform_used;
  logic [CHUNKS_PER_PAGE-1:0] used;
  logic                       idle_chunk;
  logic                       candidate;
  logic [INFL_BLOCKS-1:0]     infl_used;
  logic [INFL_COUNT_W-1:0]    infl_count;
  logic                       bg_candidate;

  // inflated lines and groups with a nonzero code
  always_comb begin
    inflated    = 1'b0;
    group_coded = '0;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      inflated = inflated || (entry.code[i] >= CODE_INFL0);
      if (entry.code[i] != CODE_ZERO) begin
        group_coded[i / LINES_PER_GROUP] = 1'b1;
      end
    end
  end

  // inflation blocks in use after the write
  always_comb begin
    infl_used  = '0;
    infl_count = '0;
    for (int k = 0; k < INFL_BLOCKS; k++) begin
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        if (entry.code[i] == CODE_INFL0 + CODE_W'(k)) begin
          infl_used[k] = 1'b1;
        end
      end
      infl_count = infl_count + INFL_COUNT_W'(infl_used[k]);
    end
  end

  assign bg_candidate = in_valid && in_inflated && (regs.infl_threshold != '0)
                        && ($bits(regs.infl_threshold)'(infl_count) == regs.infl_threshold);

  // chunks that hold a line with a slot: in a packed page the blocks below
  // the tail, in a uniform page the chunks of lines with a nonzero code
  always_comb begin
    uniform_used = '0;
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
      held[c]        = (entry.chunk[c] != '0);
      packed_used[c] = (cursors.tail > CURSOR_W'(c * CHUNK_BUCKETS));
      for (int m = 0; m < MODES; m++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (((g << m) / GROUPS) == c && group_coded[g]) begin
            uniform_used[m][c] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    case (entry.mode)
      MODE_U1: used = uniform_used[0];
      MODE_U2: used = uniform_used[1];
      MODE_U4: used = uniform_used[2];
      MODE_U8: used = uniform_used[3];
      default: used = packed_used;
    endcase
  end

  assign idle_chunk = |(held & ~used);
  assign candidate  = in_valid && !mode_poisoned(entry.mode)
                      && (inflated || (|entry.dead) || idle_chunk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid      <= 1'b0;
      cand_page       <= '0;
      bg_repack_valid <= 1'b0;
      bg_repack_page  <= '0;
    end else begin
      cand_valid      <= candidate;
      bg_repack_valid <= bg_candidate;
      if (candidate) begin
        cand_page <= in_page;
      end
      if (bg_candidate) begin
        bg_repack_page <= in_page;
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule

module imc_ram_1p #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 64
) (
  input  logic                     clk,
  input  logic                     en,
  input  logic                     we,
  input  logic [$clog2(DEPTH)-1:0] addr,
  input  logic [        WIDTH-1:0] wdata,
  output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_BITS = 4096;

  // macro kinds
  localparam int unsigned KIND_FLOPS = 0;
  localparam int unsigned KIND_256X256 = 1;
  localparam int unsigned KIND_256X128 = 2;
  localparam int unsigned KIND_256X64 = 3;
  localparam int unsigned KIND_128X64 = 4;
  localparam int unsigned KIND_256X32 = 5;
  localparam int unsigned KIND_512X8 = 6;
  localparam int unsigned KIND_2048X39 = 7;
  localparam int unsigned KIND_32X46 = 8;
  localparam int unsigned KINDS = 9;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_256X128: return 256;
      KIND_256X64:  return 256;
      KIND_128X64:  return 128;
      KIND_256X32:  return 256;
      KIND_512X8:   return 512;
      KIND_2048X39: return 2048;
      KIND_32X46:   return 32;
      default:      return 1;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_256X128: return 128;
      KIND_256X64:  return 64;
      KIND_128X64:  return 64;
      KIND_256X32:  return 32;
      KIND_512X8:   return 8;
      KIND_2048X39: return 39;
      KIND_32X46:   return 46;
      default:      return 1;
    endcase
  endfunction

  // outline with a 2 um halo on each side, in 10 nm steps
  function automatic longint unsigned kind_footprint(input int unsigned kind);
    case (kind)
      KIND_256X256: return longint'(3725) * 8800;
      KIND_256X128: return longint'(2072) * 8800;
      KIND_256X64:  return longint'(2072) * 4600;
      KIND_128X64:  return longint'(2072) * 2560;
      KIND_256X32:  return longint'(1236) * 4600;
      KIND_512X8:   return longint'(818) * 4600;
      KIND_2048X39: return longint'(2433) * 17060;
      KIND_32X46:   return longint'(1008) * 1520;
      default:      return 0;
    endcase
  endfunction

  function automatic int unsigned kind_tiles(input int unsigned kind, input int unsigned depth,
                                             input int unsigned width);
    int unsigned rows;
    int unsigned cols;
    rows = (depth + kind_depth(kind) - 1) / kind_depth(kind);
    cols = (width + kind_width(kind) - 1) / kind_width(kind);
    return rows * cols;
  endfunction

  // smallest footprint wins, and a tie goes to the larger macro
  function automatic int unsigned pick_kind(input int unsigned depth, input int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    longint unsigned cost;
    if (depth * width <= FLOP_BITS) begin
      return KIND_FLOPS;
    end
    best = KIND_256X256;
    best_cost = longint'(kind_tiles(KIND_256X256, depth, width)) * kind_footprint(KIND_256X256);
    for (int unsigned kind = KIND_256X256 + 1; kind < KINDS; kind++) begin
      cost = longint'(kind_tiles(kind, depth, width)) * kind_footprint(kind);
      if (cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = pick_kind(DEPTH, WIDTH);

  if (KIND == KIND_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros
    localparam int unsigned TILE_DEPTH = kind_depth(KIND);
    localparam int unsigned TILE_WIDTH = kind_width(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;

    logic                              read;
    logic [TILE_ADDR_W-1:0]            tile_addr;
    logic [      ROW_W-1:0]            row;
    logic [      PAD_W-1:0]            wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    // the columns past WIDTH in the last tile are never read
    logic [       ROWS-1:0][PAD_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [      WIDTH-1:0]            macro_rdata;
    logic                              read_q;
    logic [      WIDTH-1:0]            hold_q;

    assign read = en && !we;
    assign tile_addr = TILE_ADDR_W'(addr);
    assign row = ROW_W'(32'(addr) >> TILE_ADDR_W);
    assign wdata_pad = PAD_W'(wdata);

    // depth and width tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;

      assign select = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_512X8) begin : g_512x8
          fakeram_512x8 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_32x46
          fakeram_32x46 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // row select of the read
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row_q;

      always_ff @(posedge clk) begin
        if (read) begin
          row_q <= row;
        end
      end

      assign macro_rdata = row_rdata[row_q][WIDTH-1:0];
    end else begin : g_one_row
      assign macro_rdata = row_rdata[0][WIDTH-1:0];
    end

    // the macro output is only valid in the cycle after a read, so it is held here
    // until the next read; read_q needs no reset, as the read data is undefined
    // until the first read anyway
    always_ff @(posedge clk) begin
      read_q <= read;
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata = read_q ? macro_rdata : hold_q;

  end

  a_controls_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));

  a_address_in_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH);

endmodule

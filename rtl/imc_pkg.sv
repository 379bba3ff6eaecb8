package imc_pkg;

  // configuration
  typedef struct packed {
    int unsigned host_addr_w;
    int unsigned mem_addr_w;
    int unsigned axi_id_w;
    int unsigned read_trackers;
    int unsigned write_trackers;
    int unsigned meta_banks;
    int unsigned meta_sets;
    int unsigned meta_ways;
    int unsigned meta_entries;
    int unsigned mshrs;
    int unsigned update_buffer;
    int unsigned writeback_buffer;
    int unsigned realloc_entries;
    int unsigned repack_engines;
    int unsigned ptr_cache;
    int unsigned ptr_burst;
    int unsigned mem_outstanding;
    int unsigned mem_read_queue;
    int unsigned mem_write_queue;
    int unsigned local_queue;
    int unsigned local_read_queue;
    int unsigned comp_stages;
    int unsigned decomp_stages;
    int unsigned layout_stages;
    int unsigned scan_stages;
  } imc_cfg_t;

  localparam imc_cfg_t IMC_CFG = '{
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
    realloc_entries:  32,
    repack_engines:   2,
    ptr_cache:        256,
    ptr_burst:        16,
    mem_outstanding:  256,
    mem_read_queue:   32,
    mem_write_queue:  64,
    local_queue:      8,
    local_read_queue: 32,
    comp_stages:      4,
    decomp_stages:    4,
    layout_stages:    2,
    scan_stages:      3
  };

  // fixed geometry
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned HOST_ADDR_W = 39;
  localparam int unsigned MEM_ADDR_W = 38;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINES_PER_PAGE = 64;
  localparam int unsigned LINE_IDX_W = 6;
  localparam int unsigned PAGE_W = HOST_ADDR_W - 12;
  localparam int unsigned HOST_LINE_W = HOST_ADDR_W - 6;
  localparam int unsigned PTR_W = MEM_ADDR_W - 9;
  localparam int unsigned BLOCK_W = MEM_ADDR_W - 6;
  localparam int unsigned CHUNKS_PER_PAGE = 8;
  localparam int unsigned BUCKETS_PER_BLOCK = 8;
  localparam int unsigned BUCKET_W = 3;
  localparam int unsigned SIZE_W = 4;
  localparam int unsigned CODE_W = 4;
  localparam int unsigned DEAD_W = 3;
  localparam int unsigned MODE_W = 3;
  localparam int unsigned INFL_BLOCKS = 7;
  localparam int unsigned CURSOR_W = 10;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned ENC_BITS_W = 10;
  localparam int unsigned MAX_COMP_BUCKETS = 7;

  // derived widths of the reference configuration
  localparam int unsigned RD_TRK_W = $clog2(IMC_CFG.read_trackers);
  localparam int unsigned WR_TRK_W = $clog2(IMC_CFG.write_trackers);
  localparam int unsigned TRK_W = (RD_TRK_W > WR_TRK_W) ? RD_TRK_W : WR_TRK_W;
  localparam int unsigned MSHR_W = $clog2(IMC_CFG.mshrs);
  localparam int unsigned RB_W = $clog2(IMC_CFG.realloc_entries);
  localparam int unsigned BANK_W = $clog2(IMC_CFG.meta_banks);
  // metadata hits or misses of one cycle, at most one a bank
  localparam int unsigned META_COUNT_W = $clog2(IMC_CFG.meta_banks + 1);
  localparam int unsigned MEM_ID_W = $clog2(IMC_CFG.mem_outstanding);
  localparam int unsigned MEM_TAG_W = 16;
  localparam int unsigned ENGINE_W = (IMC_CFG.repack_engines > 1) ? $clog2(IMC_CFG.repack_engines) : 1;
  localparam int unsigned CNT_W = 48;
  // free MSHRs set aside for a bank with waiters, and its keep slots
  localparam int unsigned MSHR_KEEP = 4;

  // Read ops that can still reach the memory port's host read queue, or the
  // reallocation buffer's local read queue, after their credit has fallen:
  // the op in the credit's cycle, bank stages c1 to c3 and the layout stages.
  // Neither queue has a ready toward the bank pipelines.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned rd_ops_in_flight(input imc_cfg_t cfg);
    return 1 + 3 + cfg.layout_stages;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // page entry
  localparam logic [MODE_W-1:0] MODE_PACKED = 3'd0;
  localparam logic [MODE_W-1:0] MODE_U1 = 3'd1;
  localparam logic [MODE_W-1:0] MODE_U2 = 3'd2;
  localparam logic [MODE_W-1:0] MODE_U4 = 3'd3;
  localparam logic [MODE_W-1:0] MODE_U8 = 3'd4;
  localparam logic [MODE_W-1:0] MODE_POISON = 3'd7;

  localparam logic [CODE_W-1:0] CODE_ZERO = 4'd0;
  localparam logic [CODE_W-1:0] CODE_RAW = 4'd8;
  localparam logic [CODE_W-1:0] CODE_INFL0 = 4'd9;

  typedef struct packed {
    logic [MODE_W-1:0] mode;
    logic [INFL_BLOCKS-1:0][DEAD_W-1:0] dead;
    logic [LINES_PER_PAGE-1:0][CODE_W-1:0] code;
    logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] chunk;
  } imc_entry_t;

  // group start cursors kept beside a cached entry; start[0] is always 0
  typedef struct packed {
    logic [CURSOR_W-1:0] tail;
    logic [GROUPS-1:1][CURSOR_W-1:0] start;
  } imc_cursors_t;

  // line codec
  typedef enum logic [1:0] {
    DEC_COMP = 2'd0,
    DEC_RAW  = 2'd1,
    DEC_ZERO = 2'd2,
    DEC_ERR  = 2'd3
  } dec_enc_e;

  // tag of a host-data read, carried through the memory port and the decompressor
  typedef struct packed {
    logic repack;
    logic rmw;
    logic [TRK_W-1:0] trk;
    logic [BUCKET_W-1:0] offset;
    dec_enc_e enc;
  } hrd_tag_t;

  typedef struct packed {
    hrd_tag_t tag;
    logic [DATA_W-1:0] beat;
    logic err;
    logic poison;
  } dec_in_t;

  typedef struct packed {
    hrd_tag_t tag;
    logic [DATA_W-1:0] data;
    logic err;
    logic poison;
  } dec_out_t;

  typedef struct packed {
    logic [WR_TRK_W:0] tag;
    logic [DATA_W-1:0] data;
  } comp_in_t;

  typedef struct packed {
    logic [WR_TRK_W:0] tag;
    logic [DATA_W-1:0] enc;
    logic [ENC_BITS_W-1:0] bits;
    logic [SIZE_W-1:0] size;
    logic zero;
    logic raw;
  } comp_out_t;

  // metadata ops and answers
  // OP_RP_READ and OP_RP_SWAP come from the repack engines and pass the page lock
  typedef enum logic [3:0] {
    OP_READ     = 4'd0,
    OP_RMW_READ = 4'd1,
    OP_WRITE    = 4'd2,
    OP_ZERO     = 4'd3,
    OP_DISCARD  = 4'd4,
    OP_REPACK   = 4'd5,
    OP_PREFETCH = 4'd6,
    OP_RP_READ  = 4'd7,
    OP_RP_SWAP  = 4'd8
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [PAGE_W-1:0] page;
    logic [LINE_IDX_W-1:0] line;
    logic [TRK_W-1:0] trk;
    logic [SIZE_W-1:0] size;
  } meta_op_t;

  typedef enum logic [2:0] {
    ANS_DONE    = 3'd0,
    ANS_MISS    = 3'd1,
    ANS_LOCKED  = 3'd2,
    ANS_NOROOM  = 3'd3,
    ANS_NOCHUNK = 3'd4,
    ANS_ERROR   = 3'd5,
    ANS_RETRY   = 3'd6,
    ANS_FULL    = 3'd7
  } ans_e;

  typedef enum logic [1:0] {
    WR_NONE    = 2'd0,
    WR_MEM     = 2'd1,
    WR_REALLOC = 2'd2
  } wr_action_e;

  typedef struct packed {
    op_kind_e kind;
    logic [TRK_W-1:0] trk;
    ans_e status;
    logic [MSHR_W-1:0] mshr;
    wr_action_e action;
    logic [BLOCK_W-1:0] block;
    logic [BUCKET_W-1:0] offset;
    logic raw;
    // buffer slot of a deferral, or the held chunk count for OP_RP_READ
    logic [RB_W-1:0] slot;
  } meta_ans_t;

  typedef struct packed {
    logic fill;
    logic [MSHR_W-1:0] mshr;
    logic fill_err;
    logic unlock;
    logic room;
    logic chunk;
    // a free MSHR kept for the queued op named by kind and trk
    logic mshr_free;
    op_kind_e free_kind;
    logic [TRK_W-1:0] free_trk;
  } meta_wake_t;

  // memory port clients
  typedef enum logic [2:0] {
    CL_HOST_RD = 3'd0,
    CL_HOST_WR = 3'd1,
    CL_META    = 3'd2,
    CL_ALLOC   = 3'd3,
    CL_INIT    = 3'd4,
    CL_REPACK  = 3'd5
  } mem_client_e;

  localparam int unsigned RD_CLIENTS = 4;
  localparam int unsigned WR_CLIENTS = 5;
  localparam int unsigned RDC_HOST = 0;
  localparam int unsigned RDC_META = 1;
  localparam int unsigned RDC_ALLOC = 2;
  localparam int unsigned RDC_REPACK = 3;
  localparam int unsigned WRC_HOST = 0;
  localparam int unsigned WRC_META = 1;
  localparam int unsigned WRC_ALLOC = 2;
  localparam int unsigned WRC_INIT = 3;
  localparam int unsigned WRC_REPACK = 4;

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [MEM_TAG_W-1:0] tag;
  } mem_rd_req_t;

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic [MEM_TAG_W-1:0] tag;
  } mem_wr_req_t;

  typedef struct packed {
    logic [MEM_TAG_W-1:0] tag;
    logic [DATA_W-1:0] data;
    logic err;
    logic poison;
  } mem_rd_resp_t;

  typedef struct packed {
    logic [MEM_TAG_W-1:0] tag;
    logic err;
  } mem_wr_resp_t;

  // reallocation buffer
  typedef struct packed {
    hrd_tag_t tag;
    logic [RB_W-1:0] slot;
  } local_rd_t;

  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic [LINE_IDX_W-1:0] line;
  } rb_key_t;

  typedef struct packed {
    logic [RB_W-1:0] slot;
    logic [DATA_W-1:0] data;
  } rb_write_t;

  // partial-write merge
  typedef struct packed {
    logic [WR_TRK_W-1:0] trk;
    logic [DATA_W-1:0] data;
    logic err;
  } rmw_done_t;

  // page commands
  typedef enum logic [1:0] {
    CMD_ZERO    = 2'd0,
    CMD_DISCARD = 2'd1,
    CMD_REPACK  = 2'd2
  } cmd_kind_e;

  typedef struct packed {
    cmd_kind_e kind;
    logic [PAGE_W-1:0] page;
  } page_cmd_t;

  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic poisoned;
    logic [CHUNKS_PER_PAGE-1:0][PTR_W-1:0] chunk;
  } page_freed_t;

  // registers seen by the units
  typedef struct packed {
    logic enable;
    logic [BLOCK_W-1:0] meta_base;
    logic [BLOCK_W-1:0] stack_base;
    logic [PTR_W-1:0] pool_base;
    logic [PTR_W-1:0] pool_chunks;
    logic [PAGE_W:0] host_pages;
    logic [PTR_W-1:0] low_wm;
    logic [PTR_W-1:0] crit_wm;
    logic [7:0] wq_high;
    logic [7:0] wq_low;
    logic [6:0] infl_threshold;
    logic [3:0] mode_slack;
  } imc_regs_t;

  // metadata array error injection, armed by a register and applied to the next array write
  typedef struct packed {
    logic arm;
    logic tag_array;
    logic two_bits;
    logic [9:0] bit0;
    logic [9:0] bit1;
  } ecc_inject_t;

  // event pulses gathered at the top for statistics, interrupts and the error log
  typedef struct packed {
    logic rd_txn;
    logic wr_txn;
    logic line_read;
    logic line_write;
    logic partial_write;
    logic forward;
    logic host_rd_err;
    logic [BLOCK_W-1:0] host_rd_err_block;
    logic host_wr_err;
    logic [BLOCK_W-1:0] host_wr_err_block;
    logic rmw_rd_err;
    logic [BLOCK_W-1:0] rmw_rd_err_block;
    logic rmw_rd_beat;
    logic comp_line;
    logic [WR_TRK_W-1:0] comp_trk;
    logic [SIZE_W-1:0] comp_size;
    logic [ENC_BITS_W-1:0] comp_bits;
    logic line_placed;
    logic [WR_TRK_W-1:0] placed_trk;
    logic page_mapped;
    logic page_unmapped;
    logic inflation;
    logic deferral;
    logic [META_COUNT_W-1:0] meta_hit;
    logic [META_COUNT_W-1:0] meta_miss;
    logic meta_fill;
    logic meta_writeback;
    logic ecc_corrected;
    logic ecc_uncorrected;
    logic meta_wb_err;
    logic [PAGE_W-1:0] meta_wb_err_page;
    logic meta_fill_err;
    logic [PAGE_W-1:0] meta_fill_err_page;
    logic meta_fatal;
    logic [BANK_W+$clog2(IMC_CFG.meta_sets)+$clog2(IMC_CFG.meta_ways)-1:0] meta_fatal_way;
    logic poison_page;
    logic [PAGE_W-1:0] poison_page_num;
    logic [ENGINE_W:0] repack_done;
    logic [ENGINE_W:0] repack_abort;
    logic repack_rd_err;
    logic [PAGE_W-1:0] repack_rd_err_page;
    logic repack_wr_err;
    logic [PAGE_W-1:0] repack_wr_err_page;
    logic unreadable;
    logic [3:0] unreadable_lines;
    logic [RD_CLIENTS-1:0] rd_beat;
    logic [WR_CLIENTS-1:0] wr_beat;
    logic mem_rd_err;
    logic mem_wr_err;
    logic chunk_alloc;
    logic chunk_free;
    logic spill_err;
    logic [BLOCK_W-1:0] spill_err_block;
    logic refill_err;
    logic [BLOCK_W-1:0] refill_err_block;
    logic alloc_lost;
    logic [4:0] alloc_lost_count;
    logic cmd_done;
    logic cmd_err;
    logic cmd_skip;
    logic init_err;
    logic [BLOCK_W-1:0] init_err_block;
    logic cmd_lost;
    logic [3:0] cmd_lost_count;
    logic [PAGE_W-1:0] cmd_lost_page;
    logic reclaim_done;
  } imc_events_t;

  // layout unit
  typedef enum logic [2:0] {
    PL_NONE    = 3'd0,
    PL_INPLACE = 3'd1,
    PL_GROW    = 3'd2,
    PL_APPEND  = 3'd3,
    PL_INFLATE = 3'd4,
    PL_DEFER   = 3'd5
  } place_e;

  // bank pipeline: front half (tags, data, MSHRs) to back half (layout)
  localparam int unsigned CTX_W = 16;

  typedef struct packed {
    meta_op_t op;
    ans_e status;
    logic [MSHR_W-1:0] mshr;
    logic [CTX_W-1:0] ctx;
    imc_entry_t entry;
    imc_cursors_t cursors;
  } layout_in_t;

  typedef struct packed {
    meta_ans_t ans;
    logic [CTX_W-1:0] ctx;
    logic entry_we;
    imc_entry_t entry;
    imc_cursors_t cursors;
    logic mem_rd_valid;
    mem_rd_req_t mem_rd;
    logic local_rd_valid;
    local_rd_t local_rd;
    logic rb_claim;
    rb_key_t rb_claim_key;
    logic repack_req;
    logic page_freed_valid;
    page_freed_t page_freed;
    // valid a cycle after the op's output
    logic mapped;
    logic unmapped;
    logic inflated;
    logic deferred;
  } layout_out_t;

  // why a host tracker sleeps, and the wake event that ends each reason
  localparam logic [2:0] SL_NONE = 3'd0;
  localparam logic [2:0] SL_FILL = 3'd1;
  localparam logic [2:0] SL_LOCK = 3'd2;
  localparam logic [2:0] SL_ROOM = 3'd3;
  localparam logic [2:0] SL_CHUNK = 3'd4;
  localparam logic [2:0] SL_FULL = 3'd5;

  // register write of the bytes whose strobe is set
  localparam int unsigned APB_W = 32;

  function automatic logic [APB_W-1:0] apb_merge(input logic [APB_W-1:0] old,
                                                 input logic [APB_W-1:0] data,
                                                 input logic [APB_W/8-1:0] strb);
    logic [APB_W-1:0] result;
    for (int b = 0; b < APB_W / 8; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [2:0] sleep_of(input ans_e status);
    case (status)
      ANS_MISS:    return SL_FILL;
      ANS_LOCKED:  return SL_LOCK;
      ANS_NOROOM:  return SL_ROOM;
      ANS_NOCHUNK: return SL_CHUNK;
      ANS_FULL:    return SL_FULL;
      default:     return SL_NONE;
    endcase
  endfunction

  // helpers
  function automatic logic [3:0] uniform_buckets(input logic [MODE_W-1:0] mode);
    case (mode)
      MODE_U1: return 4'd1;
      MODE_U2: return 4'd2;
      MODE_U4: return 4'd4;
      default: return 4'd8;
    endcase
  endfunction

  function automatic logic mode_uniform(input logic [MODE_W-1:0] mode);
    return (mode >= MODE_U1) && (mode <= MODE_U8);
  endfunction

  function automatic logic op_repack(input op_kind_e kind);
    return (kind == OP_RP_READ) || (kind == OP_RP_SWAP);
  endfunction

  function automatic logic mode_poisoned(input logic [MODE_W-1:0] mode);
    return (mode != MODE_PACKED) && !mode_uniform(mode);
  endfunction

  // memory macros that imc_ram_1p (single port) and imc_ram_1r1w (register
  // files) tile; arrays up to RAM_FLOP_BITS stay in flops
  localparam int unsigned RAM_FLOP_BITS = 4096;

  localparam int unsigned RAM_FLOPS   = 0;
  localparam int unsigned RAM_256X256 = 1;
  localparam int unsigned RAM_256X128 = 2;
  localparam int unsigned RAM_256X64  = 3;
  localparam int unsigned RAM_128X64  = 4;
  localparam int unsigned RAM_256X32  = 5;
  localparam int unsigned RAM_512X8   = 6;
  localparam int unsigned RAM_2048X39 = 7;
  localparam int unsigned RAM_32X46   = 8;
  // fakeregfile_128x64 is not used, because its M4 supply stripes start 48 nm
  // from the pin column and the router cannot reach the pins beside them
  localparam int unsigned RF_64X64    = 9;
  localparam int unsigned RF_32X46    = 10;
  localparam int unsigned RAM_KINDS   = 11;

  function automatic int unsigned ram_depth(input int unsigned kind);
    case (kind)
      RAM_256X256, RAM_256X128, RAM_256X64, RAM_256X32: return 256;
      RAM_128X64: return 128;
      RAM_512X8: return 512;
      RAM_2048X39: return 2048;
      RF_64X64: return 64;
      RAM_32X46, RF_32X46: return 32;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned ram_width(input int unsigned kind);
    case (kind)
      RAM_256X256: return 256;
      RAM_256X128: return 128;
      RAM_256X64, RAM_128X64, RF_64X64: return 64;
      RAM_256X32: return 32;
      RAM_512X8: return 8;
      RAM_2048X39: return 39;
      RAM_32X46, RF_32X46: return 46;
      default: return 1;
    endcase
  endfunction

  // outline with a 2 um halo on each side, in 10 nm steps
  function automatic longint unsigned ram_footprint(input int unsigned kind);
    case (kind)
      RAM_256X256: return longint'(3725) * 8800;
      RAM_256X128: return longint'(2072) * 8800;
      RAM_256X64:  return longint'(2072) * 4600;
      RAM_128X64:  return longint'(2072) * 2560;
      RAM_256X32:  return longint'(1236) * 4600;
      RAM_512X8:   return longint'(818) * 4600;
      RAM_2048X39: return longint'(2433) * 17060;
      RAM_32X46:   return longint'(1008) * 1520;
      RF_64X64:    return longint'(1236) * 3200;
      RF_32X46:    return longint'(1008) * 2080;
      default:     return 0;
    endcase
  endfunction

  function automatic int unsigned ram_tiles(input int unsigned kind, input int unsigned depth,
                                            input int unsigned width);
    return ((depth + ram_depth(kind) - 1) / ram_depth(kind))
         * ((width + ram_width(kind) - 1) / ram_width(kind));
  endfunction

  // smallest footprint of the port type wins, and a tie goes to the kind listed first
  function automatic int unsigned ram_pick(input int unsigned depth, input int unsigned width,
                                           input logic two_port);
    int unsigned     first;
    int unsigned     last;
    int unsigned     best;
    longint unsigned best_cost;
    longint unsigned cost;
    if (depth * width <= RAM_FLOP_BITS) begin
      return RAM_FLOPS;
    end
    first = two_port ? RF_64X64 : RAM_256X256;
    last  = two_port ? RF_32X46 : RAM_32X46;
    best  = first;
    best_cost = longint'(ram_tiles(first, depth, width)) * ram_footprint(first);
    for (int unsigned kind = first + 1; kind <= last; kind++) begin
      cost = longint'(ram_tiles(kind, depth, width)) * ram_footprint(kind);
      if (cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage

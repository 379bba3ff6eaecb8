package imc_tb_pkg;

  import imc_pkg::*;

  typedef logic [DATA_W-1:0] line_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef longint unsigned u64_t;

  localparam int unsigned MAX_BEATS = 4;
  localparam int unsigned IDS = 256;

  // AXI response codes
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;

  // data classes
  typedef enum int {
    DC_ZERO    = 0,
    DC_SMALL   = 1,
    DC_POINTER = 2,
    DC_DOUBLE  = 3,
    DC_RANDOM  = 4,
    DC_MIXED   = 5
  } data_class_e;

  localparam int unsigned DATA_CLASSES = 6;

  // one host burst as the host model issues it
  typedef struct packed {
    logic write;
    logic [7:0] id;
    logic [HOST_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [MAX_BEATS-1:0][DATA_W-1:0] data;
    logic [MAX_BEATS-1:0][STRB_W-1:0] strb;
  } host_txn_t;

  // testbench random numbers
  // Draws come from the testbench's own generator (splitmix64) seeded by +SEED, because each
  // simulator's tb_rand() runs a generator of its own. Stream 0 serves the test thread through
  // tb_rand and tb_rand_range, and every model process keeps a stream of its own, so the order
  // in which a simulator runs the processes of one time step changes no draw. Branches of a
  // fork that run at the same time must not both draw from stream 0.
  localparam int unsigned STREAM_TEST = 0;
  localparam int unsigned STREAM_HOST = 1;
  localparam int unsigned STREAM_DRAM = 2;

  function automatic u64_t rand_mix(input u64_t value);
    /* verilator no_inline_task */
    value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
    return value ^ (value >> 31);
  endfunction

  function automatic u64_t tb_rand_next64(inout u64_t state);
    /* verilator no_inline_task */
    state += 64'h9e37_79b9_7f4a_7c15;
    return rand_mix(state);
  endfunction

  function automatic int unsigned tb_rand_next(inout u64_t state);
    return 32'(tb_rand_next64(state) >> 32);
  endfunction

  // inclusive, with the bounds swapped when max_value is the smaller, as $urandom_range does
  function automatic int unsigned tb_rand_next_range(inout u64_t state,
                                                     input int unsigned max_value,
                                                     input int unsigned min_value = 0);
    /* verilator no_inline_task */
    int unsigned low;
    u64_t span;
    low = (max_value < min_value) ? max_value : min_value;
    span = u64_t'((max_value < min_value) ? min_value : max_value) - u64_t'(low) + 1;
    return low + 32'(tb_rand_next64(state) % span);
  endfunction

  // The seed, stream 0 and the data generators are static methods of a class, because a
  // package function is copied into every call site by the Verilator build, while a class
  // method stays out of line. The package functions below only forward to them.
  class tb_draw;
    static bit seeded = 1'b0;
    static u64_t seed = 0;
    static bit started = 1'b0;
    static u64_t state = 0;

    static function u64_t seed_value();
      int unsigned value;
      if (!seeded) begin
        if (!$value$plusargs("SEED=%d", value)) begin
          value = 1;
        end
        seed = u64_t'(value);
        seeded = 1'b1;
      end
      return seed;
    endfunction

    // start state of one stream
    static function u64_t start(input int unsigned stream);
      return rand_mix(seed_value() + rand_mix(u64_t'(stream) + 64'h2545_f491_4f6c_dd1d));
    endfunction

    static function int unsigned next();
      if (!started) begin
        state = start(STREAM_TEST);
        started = 1'b1;
      end
      return tb_rand_next(state);
    endfunction

    static function int unsigned range(input int unsigned max_value,
                                       input int unsigned min_value);
      if (!started) begin
        state = start(STREAM_TEST);
        started = 1'b1;
      end
      return tb_rand_next_range(state, max_value, min_value);
    endfunction

    static function logic [31:0] small_word();
      int unsigned pick;
      pick = range(99, 0);
      if (pick < 50) begin
        return 32'($signed(range(15, 0)) - 8);
      end
      if (pick < 80) begin
        return 32'($signed(range(255, 0)) - 128);
      end
      if (pick < 95) begin
        return 32'($signed(range(65535, 0)) - 32768);
      end
      return 32'(0);
    endfunction

    static function logic [63:0] pointer(input logic [63:0] base);
      int unsigned pick;
      pick = range(99, 0);
      if (pick < 15) begin
        return 64'h0;
      end
      if (pick < 80) begin
        return base + 64'(range(255, 0) * 8);
      end
      return base + 64'(range(1 << 20, 0) * 16);
    endfunction

    static function logic [63:0] double_word();
      int unsigned pick;
      logic [63:0] value;
      pick = range(99, 0);
      if (pick < 40) begin
        // small integers and halves as doubles leave the low mantissa clear
        value = 64'h0;
        value[62:52] = 11'(1023 + range(20, 0));
        value[51:48] = 4'(range(15, 0));
      end else if (pick < 70) begin
        value = 64'h0;
        value[62:52] = 11'(1020 + range(10, 0));
        value[51:32] = 20'(next());
      end else if (pick < 80) begin
        value = 64'h0;
      end else begin
        value[63:32] = next();
        value[31:0] = next();
        value[62:52] = 11'(1000 + range(40, 0));
      end
      return value;
    endfunction

    static function line_t line(input data_class_e cls);
      line_t data;
      logic [63:0] base;
      data_class_e sub;
      data = '0;
      base = 64'h0;
      base[47:32] = 16'h7f00 | 16'(range(255, 0));
      base[31:0] = next() & 32'hfffff000;
      case (cls)
        DC_ZERO: data = '0;
        DC_SMALL: begin
          for (int w = 0; w < 16; w++) begin
            data[32*w+:32] = small_word();
          end
        end
        DC_POINTER: begin
          for (int w = 0; w < 8; w++) begin
            data[64*w+:64] = pointer(base);
          end
        end
        DC_DOUBLE: begin
          for (int w = 0; w < 8; w++) begin
            data[64*w+:64] = double_word();
          end
        end
        DC_RANDOM: begin
          for (int w = 0; w < 16; w++) begin
            data[32*w+:32] = next();
          end
        end
        default: begin
          for (int w = 0; w < 8; w++) begin
            sub = data_class_e'(range(4, 0));
            case (sub)
              DC_ZERO: data[64*w+:64] = 64'h0;
              DC_SMALL: begin
                data[64*w+32+:32] = small_word();
                data[64*w+:32] = small_word();
              end
              DC_POINTER: data[64*w+:64] = pointer(base);
              DC_DOUBLE: data[64*w+:64] = double_word();
              default: begin
                data[64*w+32+:32] = next();
                data[64*w+:32] = next();
              end
            endcase
          end
        end
      endcase
      return data;
    endfunction

    // class weights in percent: zero, small, pointer, double, random, mixed
    static function data_class_e pick(input int unsigned weights[DATA_CLASSES]);
      int unsigned total;
      int unsigned roll;
      total = 0;
      for (int c = 0; c < DATA_CLASSES; c++) begin
        total += weights[c];
      end
      roll = range(total - 1, 0);
      for (int c = 0; c < DATA_CLASSES; c++) begin
        if (roll < weights[c]) begin
          return data_class_e'(c);
        end
        roll -= weights[c];
      end
      return DC_RANDOM;
    endfunction

    static function strb_t strobe(input int unsigned kind);
      strb_t strb;
      int unsigned lo;
      int unsigned hi;
      case (kind)
        0: strb = '1;
        1: begin
          strb[63:32] = next();
          strb[31:0] = next();
        end
        2: begin
          lo = range(63, 0);
          hi = range(63, lo);
          strb = '0;
          for (int b = 0; b < 64; b++) begin
            if (b >= lo && b <= hi) begin
              strb[b] = 1'b1;
            end
          end
        end
        3: begin
          strb = '0;
          strb[8*range(7, 0)+:8] = 8'hff;
        end
        default: strb = '0;
      endcase
      return strb;
    endfunction
  endclass

  function automatic u64_t tb_seed();
    return tb_draw::seed_value();
  endfunction

  function automatic u64_t tb_rand_start(input int unsigned stream);
    return tb_draw::start(stream);
  endfunction

  function automatic int unsigned tb_rand();
    return tb_draw::next();
  endfunction

  function automatic int unsigned tb_rand_range(int unsigned max_value, int unsigned min_value = 0);
    return tb_draw::range(max_value, min_value);
  endfunction

  function automatic line_t gen_line(input data_class_e cls);
    return tb_draw::line(cls);
  endfunction

  function automatic data_class_e pick_class(input int unsigned weights[DATA_CLASSES]);
    return tb_draw::pick(weights);
  endfunction

  function automatic strb_t gen_strb(input int unsigned kind);
    return tb_draw::strobe(kind);
  endfunction

endpackage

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

  bit rand_seeded = 1'b0;
  u64_t rand_seed = 0;
  bit rand_started = 1'b0;
  u64_t rand_state = 0;

  function automatic u64_t rand_mix(input u64_t value);
    value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
    return value ^ (value >> 31);
  endfunction

  function automatic u64_t tb_seed();
    int unsigned value;
    if (!rand_seeded) begin
      if (!$value$plusargs("SEED=%d", value)) begin
        value = 1;
      end
      rand_seed = u64_t'(value);
      rand_seeded = 1'b1;
    end
    return rand_seed;
  endfunction

  // start state of one stream
  function automatic u64_t tb_rand_start(input int unsigned stream);
    return rand_mix(tb_seed() + rand_mix(u64_t'(stream) + 64'h2545_f491_4f6c_dd1d));
  endfunction

  function automatic u64_t tb_rand_next64(inout u64_t state);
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
    int unsigned low;
    u64_t span;
    low = (max_value < min_value) ? max_value : min_value;
    span = u64_t'((max_value < min_value) ? min_value : max_value) - u64_t'(low) + 1;
    return low + 32'(tb_rand_next64(state) % span);
  endfunction

  function automatic int unsigned tb_rand();
    if (!rand_started) begin
      rand_state = tb_rand_start(STREAM_TEST);
      rand_started = 1'b1;
    end
    return tb_rand_next(rand_state);
  endfunction

  function automatic int unsigned tb_rand_range(int unsigned max_value, int unsigned min_value = 0);
    if (!rand_started) begin
      rand_state = tb_rand_start(STREAM_TEST);
      rand_started = 1'b1;
    end
    return tb_rand_next_range(rand_state, max_value, min_value);
  endfunction

  function automatic logic [31:0] rand_small_word();
    int unsigned pick;
    pick = tb_rand_range(99);
    if (pick < 50) begin
      return 32'($signed(tb_rand_range(15)) - 8);
    end
    if (pick < 80) begin
      return 32'($signed(tb_rand_range(255)) - 128);
    end
    if (pick < 95) begin
      return 32'($signed(tb_rand_range(65535)) - 32768);
    end
    return 32'(0);
  endfunction

  function automatic logic [63:0] rand_pointer(input logic [63:0] base);
    int unsigned pick;
    pick = tb_rand_range(99);
    if (pick < 15) begin
      return 64'h0;
    end
    if (pick < 80) begin
      return base + 64'(tb_rand_range(255) * 8);
    end
    return base + 64'(tb_rand_range(1 << 20) * 16);
  endfunction

  function automatic logic [63:0] rand_double();
    int unsigned pick;
    logic [63:0] value;
    pick = tb_rand_range(99);
    if (pick < 40) begin
      // small integers and halves as doubles leave the low mantissa clear
      value = 64'h0;
      value[62:52] = 11'(1023 + tb_rand_range(20));
      value[51:48] = 4'(tb_rand_range(15));
    end else if (pick < 70) begin
      value = 64'h0;
      value[62:52] = 11'(1020 + tb_rand_range(10));
      value[51:32] = 20'(tb_rand());
    end else if (pick < 80) begin
      value = 64'h0;
    end else begin
      value[63:32] = tb_rand();
      value[31:0] = tb_rand();
      value[62:52] = 11'(1000 + tb_rand_range(40));
    end
    return value;
  endfunction

  function automatic line_t gen_line(input data_class_e cls);
    line_t line;
    logic [63:0] base;
    data_class_e sub;
    line = '0;
    base = 64'h0;
    base[47:32] = 16'h7f00 | 16'(tb_rand_range(255));
    base[31:0] = tb_rand() & 32'hfffff000;
    case (cls)
      DC_ZERO: line = '0;
      DC_SMALL: begin
        for (int w = 0; w < 16; w++) begin
          line[32*w+:32] = rand_small_word();
        end
      end
      DC_POINTER: begin
        for (int w = 0; w < 8; w++) begin
          line[64*w+:64] = rand_pointer(base);
        end
      end
      DC_DOUBLE: begin
        for (int w = 0; w < 8; w++) begin
          line[64*w+:64] = rand_double();
        end
      end
      DC_RANDOM: begin
        for (int w = 0; w < 16; w++) begin
          line[32*w+:32] = tb_rand();
        end
      end
      default: begin
        for (int w = 0; w < 8; w++) begin
          sub = data_class_e'(tb_rand_range(4));
          case (sub)
            DC_ZERO: line[64*w+:64] = 64'h0;
            DC_SMALL: begin
              line[64*w+32+:32] = rand_small_word();
              line[64*w+:32] = rand_small_word();
            end
            DC_POINTER: line[64*w+:64] = rand_pointer(base);
            DC_DOUBLE: line[64*w+:64] = rand_double();
            default: begin
              line[64*w+32+:32] = tb_rand();
              line[64*w+:32] = tb_rand();
            end
          endcase
        end
      end
    endcase
    return line;
  endfunction

  // class weights in percent: zero, small, pointer, double, random, mixed
  function automatic data_class_e pick_class(input int unsigned weights[DATA_CLASSES]);
    int unsigned total;
    int unsigned roll;
    total = 0;
    for (int c = 0; c < DATA_CLASSES; c++) begin
      total += weights[c];
    end
    roll = tb_rand_range(total - 1);
    for (int c = 0; c < DATA_CLASSES; c++) begin
      if (roll < weights[c]) begin
        return data_class_e'(c);
      end
      roll -= weights[c];
    end
    return DC_RANDOM;
  endfunction

  function automatic strb_t gen_strb(input int unsigned kind);
    strb_t strb;
    int unsigned lo;
    int unsigned hi;
    case (kind)
      0: strb = '1;
      1: begin
        strb[63:32] = tb_rand();
        strb[31:0] = tb_rand();
      end
      2: begin
        lo = tb_rand_range(63);
        hi = tb_rand_range(63, lo);
        strb = '0;
        for (int b = 0; b < 64; b++) begin
          if (b >= lo && b <= hi) begin
            strb[b] = 1'b1;
          end
        end
      end
      3: begin
        strb = '0;
        strb[8*tb_rand_range(7)+:8] = 8'hff;
      end
      default: strb = '0;
    endcase
    return strb;
  endfunction

endpackage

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

  function automatic logic [31:0] rand_small_word();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 50) begin
      return 32'($signed($urandom_range(15)) - 8);
    end
    if (pick < 80) begin
      return 32'($signed($urandom_range(255)) - 128);
    end
    if (pick < 95) begin
      return 32'($signed($urandom_range(65535)) - 32768);
    end
    return 32'(0);
  endfunction

  function automatic logic [63:0] rand_pointer(input logic [63:0] base);
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 15) begin
      return 64'h0;
    end
    if (pick < 80) begin
      return base + 64'($urandom_range(255) * 8);
    end
    return base + 64'($urandom_range(1 << 20) * 16);
  endfunction

  function automatic logic [63:0] rand_double();
    int unsigned pick;
    logic [63:0] value;
    pick = $urandom_range(99);
    if (pick < 40) begin
      // small integers and halves as doubles leave the low mantissa clear
      value = {1'b0, 11'(1023 + $urandom_range(20)), 4'($urandom_range(15)), 48'h0};
    end else if (pick < 70) begin
      value = {1'b0, 11'(1020 + $urandom_range(10)), 20'($urandom), 32'h0};
    end else if (pick < 80) begin
      value = 64'h0;
    end else begin
      value = {$urandom, $urandom};
      value[62:52] = 11'(1000 + $urandom_range(40));
    end
    return value;
  endfunction

  function automatic line_t gen_line(input data_class_e cls);
    line_t line;
    logic [63:0] base;
    data_class_e sub;
    line = '0;
    base = {16'h0000, 16'h7f00 | 16'($urandom_range(255)), $urandom & 32'hfffff000};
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
          line[32*w+:32] = $urandom;
        end
      end
      default: begin
        for (int w = 0; w < 8; w++) begin
          sub = data_class_e'($urandom_range(4));
          case (sub)
            DC_ZERO: line[64*w+:64] = 64'h0;
            DC_SMALL: line[64*w+:64] = {rand_small_word(), rand_small_word()};
            DC_POINTER: line[64*w+:64] = rand_pointer(base);
            DC_DOUBLE: line[64*w+:64] = rand_double();
            default: line[64*w+:64] = {$urandom, $urandom};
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
    roll = $urandom_range(total - 1);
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
        strb = {$urandom, $urandom};
      end
      2: begin
        lo = $urandom_range(63);
        hi = $urandom_range(63, lo);
        strb = '0;
        for (int b = 0; b < 64; b++) begin
          if (b >= lo && b <= hi) begin
            strb[b] = 1'b1;
          end
        end
      end
      3: begin
        strb = '0;
        strb[8*$urandom_range(7)+:8] = 8'hff;
      end
      default: strb = '0;
    endcase
    return strb;
  endfunction

endpackage

module tb_codec;

  import imc_pkg::*;
  import imc_ref_codec_pkg::*;
  import imc_tb_pkg::u64_t;
  import imc_tb_pkg::tb_rand_start;
  import imc_tb_pkg::tb_rand_next;
  import imc_tb_pkg::tb_rand_next_range;
  import imc_tb_pkg::STREAM_TEST;

  // the deepest pipelines that the specification allows, to run the output delay
  function automatic imc_cfg_t test_cfg();
    imc_cfg_t cfg;
    cfg = IMC_CFG;
`ifdef CODEC_DEEP
    cfg.comp_stages = 6;
    cfg.decomp_stages = 5;
`endif
    return cfg;
  endfunction

  localparam imc_cfg_t CFG = test_cfg();
  localparam int unsigned COMP_LATENCY = CFG.comp_stages;
  localparam int unsigned DEC_LATENCY = CFG.decomp_stages;
  localparam int unsigned MAX_REPORTS = 200;
  localparam int unsigned TIMEOUT_CYCLES = 2000000;
  localparam int unsigned CLASS_LINES = 300;
  localparam int unsigned MIXED_LINES = 3000;
  localparam int unsigned PATTERN_UNITS = 128;
  localparam int unsigned COMP_TAG_W = WR_TRK_W + 1;

  // data classes
  localparam int unsigned CLASS_ZERO = 0;
  localparam int unsigned CLASS_INT32 = 1;
  localparam int unsigned CLASS_INT64 = 2;
  localparam int unsigned CLASS_POINTER = 3;
  localparam int unsigned CLASS_DOUBLE = 4;
  localparam int unsigned CLASS_RANDOM = 5;
  localparam int unsigned CLASS_REPEAT = 6;
  localparam int unsigned CLASS_HALFWORD = 7;
  localparam int unsigned CLASS_PATTERN = 8;
  localparam int unsigned CLASS_BD64 = 9;
  localparam int unsigned CLASS_BD32 = 10;
  localparam int unsigned CLASS_MIXED = 11;
  localparam int unsigned CLASSES = 12;

  // decompressor item kinds
  localparam logic [3:0] KIND_SLOT = 4'd0;
  localparam logic [3:0] KIND_RAW = 4'd1;
  localparam logic [3:0] KIND_ZERO = 4'd2;
  localparam logic [3:0] KIND_ZERO_SLOT = 4'd3;
  localparam logic [3:0] KIND_ERR = 4'd4;
  localparam logic [3:0] KIND_LOST = 4'd5;
  localparam logic [3:0] KIND_TRIP = 4'd6;

  typedef struct packed {
    logic [31:0] due;
    comp_in_t in;
    ref_comp_t expect_out;
  } comp_expect_t;

  typedef struct packed {
    logic [3:0] kind;
    dec_in_t in;
    line_t line;
    logic err;
    logic poison;
  } dec_item_t;

  typedef struct packed {
    logic [31:0] due;
    logic from_local;
    dec_item_t item;
  } dec_expect_t;

  typedef struct packed {
    line_t line;
    comp_out_t out;
  } trip_t;

  logic clk;
  logic rst_n;

  logic comp_in_valid;
  comp_in_t comp_in;
  logic comp_out_valid;
  comp_out_t comp_out;

  logic mem_in_valid;
  dec_in_t mem_in;
  logic local_in_valid;
  dec_in_t local_in;
  logic local_in_ready;
  logic dec_out_valid;
  dec_out_t dec_out;

  // devices under test
  imc_comp #(
    .CFG(CFG)
  ) u_comp (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(comp_in_valid),
    .in(comp_in),
    .out_valid(comp_out_valid),
    .out(comp_out)
  );

  imc_decomp #(
    .CFG(CFG)
  ) u_decomp (
    .clk(clk),
    .rst_n(rst_n),
    .mem_in_valid(mem_in_valid),
    .mem_in(mem_in),
    .local_in_valid(local_in_valid),
    .local_in(local_in),
    .local_in_ready(local_in_ready),
    .out_valid(dec_out_valid),
    .out(dec_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reset falls at time 1 rather than 0. A simulator that starts rst_n at a random 0 sees no
  // falling edge at time 0, so the valid flops would keep their random values until the first
  // clock edge, where the reset check reads them.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // bookkeeping
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned local_accepts;
  int unsigned comp_outputs;
  int unsigned dec_outputs;
  int unsigned local_outputs;
  logic checking_trips;

  comp_expect_t comp_queue[$];
  dec_expect_t dec_queue[$];
  trip_t trips[$];
  line_t comp_lines[$];
  dec_item_t mem_items[$];
  dec_item_t local_items[$];
  dec_item_t mem_item;
  dec_item_t local_item;

  // coverage of the stimulus, checked at the end
  int unsigned hit_tag[ENCODINGS];
  int unsigned hit_size[BUCKETS_PER_BLOCK+1];
  int unsigned hit_code[PATTERNS];
  int unsigned hit_edge_low[MAX_COMP_BUCKETS+1];
  int unsigned hit_edge_high[MAX_COMP_BUCKETS+1];
  int unsigned hit_raw_edge;
  int unsigned hit_tie_pattern;
  int unsigned hit_tie_bd;
  int unsigned hit_bd_invalid;
  int unsigned hit_bd_larger;
  int unsigned hit_bd_any[ENCODINGS];
  int unsigned hit_offsets[BUCKETS_PER_BLOCK];
  int unsigned hit_local;
  int unsigned hit_back_to_back;
  int unsigned hit_unreadable;
  int unsigned hit_in_err;
  int unsigned hit_in_poison;

  bit feasible[WORDS32+1][PATTERN_UNITS+1];

  function automatic void pass_check();
    passed++;
  endfunction

  function automatic void fail_check(input string message);
    failed++;
    if (failed <= MAX_REPORTS) $error("%s", message);
  endfunction

  // Stimulus is drawn from the testbench generator seeded by +SEED. The test
  // thread draws from one stream and each driver that runs beside it from a
  // stream of its own, so that every simulator draws the same values.
  localparam int unsigned STREAM_COMP = 3;
  localparam int unsigned STREAM_MEM = 4;
  localparam int unsigned STREAM_LOCAL = 5;

  u64_t test_rand;
  u64_t comp_rand;
  u64_t mem_rand;
  u64_t local_rand;

  // random helpers of the test thread
  function automatic int unsigned draw();
    return tb_rand_next(test_rand);
  endfunction

  function automatic int unsigned draw_range(input int unsigned last);
    return tb_rand_next_range(test_rand, last);
  endfunction

  function automatic line_t line_from(inout u64_t state);
    line_t line;
    for (int i = 0; i < WORDS32; i++) line[32*i+:32] = tb_rand_next(state);
    return line;
  endfunction

  function automatic bit chance_from(inout u64_t state, input int unsigned percent);
    return tb_rand_next_range(state, 99) < percent;
  endfunction

  function automatic logic [63:0] random64();
    logic [31:0] high;
    logic [31:0] low;
    high = draw();
    low = draw();
    return {high, low};
  endfunction

  function automatic line_t random_line();
    return line_from(test_rand);
  endfunction

  function automatic int unsigned pick(input int unsigned last);
    return draw_range(last);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return chance_from(test_rand, percent);
  endfunction

  function automatic logic [63:0] small_value(input int unsigned bits, input int unsigned width);
    return sext(random64(), bits, width);
  endfunction

  // one word of a chosen pattern code
  function automatic logic [31:0] word_for_code(input int unsigned code);
    logic [31:0] word;
    logic [7:0] byte_value;
    for (int attempt = 0; attempt < 1000; attempt++) begin
      case (code)
        0: word = 32'h0;
        1: word = 32'(small_value(4, 32));
        2: word = 32'(small_value(8, 32));
        3: word = 32'(small_value(16, 32));
        4: word = {16'(draw()), 16'h0};
        5: begin
          word[31:16] = 16'(small_value(8, 16));
          word[15:0] = 16'(small_value(8, 16));
        end
        6: begin
          byte_value = 8'(draw());
          word = {4{byte_value}};
        end
        default: word = draw();
      endcase
      if (pattern_code(word) == code) return word;
    end
    $fatal(1, "no word found for pattern code %0d", code);
    return 32'h0;
  endfunction

  function automatic int unsigned code_units(input int unsigned code);
    return pattern_width(code) / 4;
  endfunction

  // payload sums reachable with a number of words
  function automatic void build_feasible();
    for (int m = 0; m <= WORDS32; m++) begin
      for (int u = 0; u <= PATTERN_UNITS; u++) begin
        if (m == 0) feasible[m][u] = (u == 0);
        else begin
          feasible[m][u] = 1'b0;
          for (int code = 0; code < PATTERNS; code++) begin
            if (u >= code_units(code) && feasible[m-1][u-code_units(code)])
              feasible[m][u] = 1'b1;
          end
        end
      end
    end
  endfunction

  // a line whose word-pattern size is exactly 51 + 4 * payload_units bits
  function automatic line_t pattern_size_line(input int unsigned payload_units);
    line_t line;
    int unsigned left;
    int unsigned code;
    int unsigned options[$];
    left = payload_units;
    for (int i = 0; i < WORDS32; i++) begin
      options.delete();
      for (int c = 0; c < PATTERNS; c++) begin
        if (left >= code_units(c) && feasible[WORDS32-1-i][left-code_units(c)]) options.push_back(c);
      end
      if (options.size() == 0) $fatal(1, "pattern payload of %0d units not reachable", payload_units);
      code = options[draw_range(options.size() - 1)];
      line[32*i+:32] = word_for_code(code);
      left -= code_units(code);
    end
    return line;
  endfunction

  // a line with every word drawn from a few pattern codes
  function automatic line_t pattern_line();
    line_t line;
    int unsigned codes[4];
    foreach (codes[k]) codes[k] = draw_range(PATTERNS - 1);
    for (int i = 0; i < WORDS32; i++) line[32*i+:32] = word_for_code(codes[draw_range(3)]);
    return line;
  endfunction

  // words at the edges of the pattern conditions
  function automatic logic [31:0] edge_word();
    case (pick(23))
      0: return 32'h0000_0007;
      1: return 32'hffff_fff8;
      2: return 32'h0000_0008;
      3: return 32'hffff_fff7;
      4: return 32'h0000_007f;
      5: return 32'hffff_ff80;
      6: return 32'h0000_0080;
      7: return 32'hffff_ff7f;
      8: return 32'h0000_7fff;
      9: return 32'hffff_8000;
      10: return 32'h0000_8000;
      11: return 32'hffff_7fff;
      12: return 32'hffff_ffff;
      13: return 32'h8080_8080;
      14: return 32'h7f7f_7f7f;
      15: return 32'h0012_0000;
      16: return 32'hff80_0000;
      17: return 32'hff80_ff80;
      18: return 32'h007f_ff80;
      19: return 32'h0080_0000;
      20: return 32'h0000_ff80;
      21: return 32'h0101_0101;
      22: return 32'h8000_0000;
      default: return 32'h0;
    endcase
  endfunction

  function automatic line_t edge_line();
    line_t line;
    for (int i = 0; i < WORDS32; i++) line[32*i+:32] = edge_word();
    return line;
  endfunction

  function automatic line_t int32_line();
    line_t line;
    int unsigned bits;
    for (int i = 0; i < WORDS32; i++) begin
      case (pick(5))
        0: bits = 3;
        1: bits = 4;
        2: bits = 8;
        3: bits = 12;
        4: bits = 16;
        default: bits = 1 + draw_range(31);
      endcase
      line[32*i+:32] = 32'(small_value(bits, 32));
    end
    return line;
  endfunction

  function automatic line_t int64_line();
    line_t line;
    int unsigned bits;
    bits = 1 + draw_range(40);
    for (int i = 0; i < WORDS64; i++) begin
      if (chance(30)) bits = 1 + draw_range(40);
      line[64*i+:64] = small_value(bits, 64);
    end
    return line;
  endfunction

  function automatic line_t pointer_line();
    line_t line;
    logic [63:0] base;
    int unsigned span;
    base[63:32] = {16'h0, 16'(16'h7f00 | 16'(draw_range(255)))};
    base[31:0] = draw() & ~32'h7;
    span = 4 + draw_range(36);
    for (int i = 0; i < WORDS64; i++) begin
      if (chance(10)) line[64*i+:64] = 64'h0;
      else line[64*i+:64] = (base + (random64() & ((64'd1 << span) - 1))) & ~64'h7;
    end
    return line;
  endfunction

  function automatic line_t double_line();
    line_t line;
    real value;
    int unsigned style;
    style = draw_range(3);
    for (int i = 0; i < WORDS64; i++) begin
      case (style)
        0: value = real'(draw_range(1000));
        1: value = real'(draw()) / 4294967296.0;
        2: value = 1.0 / real'(1 + draw_range(99));
        default: value = real'(int'(draw())) * 1.0e6;
      endcase
      if (chance(10)) value = 0.0;
      line[64*i+:64] = $realtobits(value);
    end
    return line;
  endfunction

  function automatic line_t repeat_line();
    line_t line;
    logic [7:0] value;
    value = 8'(draw());
    for (int i = 0; i < WORDS32; i++) begin
      if (chance(40)) value = 8'(draw());
      line[32*i+:32] = {4{value}};
    end
    return line;
  endfunction

  function automatic line_t halfword_line();
    line_t line;
    for (int i = 0; i < WORDS32; i++) begin
      case (pick(2))
        0: line[32*i+:32] = word_for_code(4);
        1: line[32*i+:32] = word_for_code(5);
        default: begin
          line[32*i+16+:16] = 16'(draw());
          line[32*i+:16] = 16'(small_value(8, 16));
        end
      endcase
    end
    return line;
  endfunction

  // base-delta of one tag, with words that fit zero and deltas up to the limit
  function automatic line_t base_delta_line(input logic [2:0] tag, input bit stretch);
    line_t line;
    int unsigned word_bits;
    int unsigned delta_bits;
    int unsigned words;
    int unsigned first;
    logic [63:0] word_mask;
    logic [63:0] base;
    logic [63:0] delta;
    logic [63:0] word;
    word_bits = bd_word_bits(tag);
    delta_bits = bd_delta_bits(tag);
    words = DATA_W / word_bits;
    word_mask = (word_bits >= 64) ? '1 : ((64'd1 << word_bits) - 1);
    first = chance(50) ? 0 : draw_range(words - 1);
    case (pick(3))
      0: base = word_mask;
      1: base = 64'd1 << (word_bits - 1);
      default: base = random64() & word_mask;
    endcase
    if (fits_sext(base, delta_bits, word_bits)) base = base ^ (64'd1 << (word_bits - 2));
    line = '0;
    for (int i = 0; i < words; i++) begin
      if (i < first || (i > first && chance(20))) begin
        word = small_value(chance(50) ? delta_bits : 1 + draw_range(delta_bits - 1),
                           word_bits);
      end else if (i == first) begin
        word = base;
      end else begin
        case (pick(4))
          0: delta = 64'd1 << (delta_bits - 1);
          1: delta = (64'd1 << (delta_bits - 1)) - 1;
          default: delta = random64();
        endcase
        delta = sext(delta, delta_bits, word_bits);
        word = (base - delta) & word_mask;
      end
      if (word_bits == 32) line[32*i+:32] = word[31:0];
      else line[64*i+:64] = word;
    end

    // one delta just past the limit
    if (stretch) begin
      for (int i = words - 1; i > int'(first); i--) begin
        if (!fits_sext(bd_word(line, i, word_bits), delta_bits, word_bits)) begin
          word = (base + (64'd1 << (delta_bits - 1))) & word_mask;
          if (!fits_sext(word, delta_bits, word_bits)) begin
            if (word_bits == 32) line[32*i+:32] = word[31:0];
            else line[64*i+:64] = word;
          end
          break;
        end
      end
    end
    return line;
  endfunction

  // 64-bit words sharing one high half, with words that fit zero
  function automatic line_t high_half_line(input bit stretch);
    line_t line;
    logic [31:0] high;
    int unsigned last;
    high = draw();
    if (chance(30)) high = chance(50) ? 32'h0000_7f00 | 32'(draw_range(255)) : 32'hffff_fffe;
    last = 0;
    for (int i = 0; i < 8; i++) begin
      if (chance(25)) begin
        line[64*i+:64] = small_value(1 + draw_range(31), 64);
      end else begin
        line[64*i+:64] = {high, 32'(draw())};
        last = i;
      end
    end

    // one masked word whose high half differs by one
    if (stretch) begin
      line[64*last+32+:32] = chance(50) ? high + 32'd1 : high - 32'd1;
    end
    return line;
  endfunction

  function automatic line_t class_line(input int unsigned data_class);
    logic [2:0] tag;
    case (data_class)
      CLASS_ZERO: return '0;
      CLASS_INT32: return int32_line();
      CLASS_INT64: return int64_line();
      CLASS_POINTER: return pointer_line();
      CLASS_DOUBLE: return double_line();
      CLASS_RANDOM: return random_line();
      CLASS_REPEAT: return repeat_line();
      CLASS_HALFWORD: return halfword_line();
      CLASS_PATTERN: return pattern_line();
      CLASS_BD64: begin
        if (chance(33)) return high_half_line(chance(10));
        tag = 3'(1 + draw_range(1));
        return base_delta_line(tag, chance(10));
      end
      CLASS_BD32: begin
        tag = 3'(4 + draw_range(1));
        return base_delta_line(tag, chance(10));
      end
      default: return random_line();
    endcase
  endfunction

  // words taken from lines of several classes
  function automatic line_t mixed_line();
    line_t line;
    line_t source;
    for (int i = 0; i < WORDS32; i += 2) begin
      if (i == 0 || chance(40)) source = class_line(draw_range(CLASS_MIXED - 1));
      line[32*i+:64] = source[32*i+:64];
      if (chance(20)) line[32*i+:32] = word_for_code(draw_range(PATTERNS - 1));
      if (chance(10)) line[32*i+:32] = edge_word();
    end
    return line;
  endfunction

  function automatic line_t any_line();
    int unsigned data_class;
    data_class = draw_range(CLASSES - 1);
    if (data_class == CLASS_MIXED) return mixed_line();
    if (data_class == CLASS_ZERO && chance(70)) return mixed_line();
    return class_line(data_class);
  endfunction

  // directed lines
  function automatic void add_directed_lines(ref line_t lines[$]);
    line_t line;
    int unsigned word;
    lines.push_back('0);
    lines.push_back('1);
    for (int code = 0; code < PATTERNS; code++) begin
      line = '0;
      for (int i = 0; i < WORDS32; i++) line[32*i+:32] = word_for_code(code);
      lines.push_back(line);
    end
    for (int code = 0; code < PATTERNS; code++) begin
      line = '0;
      word = draw_range(WORDS32 - 1);
      line[32*word+:32] = word_for_code(code);
      lines.push_back(line);
    end

    for (int repeat_index = 0; repeat_index < 40; repeat_index++) lines.push_back(edge_line());

    // word-pattern sizes on each side of every bucket edge
    for (int edge_index = 1; edge_index <= MAX_COMP_BUCKETS; edge_index++) begin
      for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
        lines.push_back(pattern_size_line((64 * edge_index - 1 - PATTERN_HEAD_BITS) / 4));
        lines.push_back(pattern_size_line((64 * edge_index + 3 - PATTERN_HEAD_BITS) / 4));
      end
    end
    for (int payload_units = 0; payload_units <= PATTERN_UNITS; payload_units++) begin
      if (feasible[WORDS32][payload_units]) lines.push_back(pattern_size_line(payload_units));
    end

    // base-delta limits for every tag
    for (int tag = 1; tag < ENCODINGS; tag++) begin
      for (int repeat_index = 0; repeat_index < 12; repeat_index++) begin
        lines.push_back(base_delta_line(3'(tag), repeat_index >= 9));
      end
    end

    // small integers fit several encodings at once
    for (int repeat_index = 0; repeat_index < 8; repeat_index++) begin
      line = '0;
      for (int i = 0; i < WORDS64; i++) line[64*i+:64] = small_value(7, 64);
      lines.push_back(line);
      line = '0;
      for (int i = 0; i < WORDS32; i++) line[32*i+:32] = 32'(small_value(8, 32));
      lines.push_back(line);
    end
  endfunction

  function automatic void record_coverage(input line_t line);
    ref_comp_t result;
    int unsigned tie_count;
    result = compress(line);
    hit_size[result.size]++;
    if (!result.raw && !result.zero) hit_tag[result.tag]++;
    for (int t = 1; t < ENCODINGS; t++) begin
      if (result.cand[t].valid) hit_bd_any[t]++;
      else hit_bd_invalid++;
      if (result.cand[t].valid && !result.raw && result.cand[t].buckets > result.size)
        hit_bd_larger++;
    end
    if (!result.raw && result.tag == TAG_PATTERN) begin
      for (int i = 0; i < WORDS32; i++) hit_code[pattern_code(word32(line, i))]++;
    end
    for (int edge_index = 1; edge_index <= MAX_COMP_BUCKETS; edge_index++) begin
      if (result.cand[0].bits == ENC_BITS_W'(64 * edge_index - 1) && !result.raw &&
          result.tag == TAG_PATTERN)
        hit_edge_low[edge_index]++;
      if (result.cand[0].bits == ENC_BITS_W'(64 * edge_index + 3)) hit_edge_high[edge_index]++;
    end
    if (result.raw && result.cand[0].bits == ENC_BITS_W'(64 * MAX_COMP_BUCKETS + 3))
      hit_raw_edge++;
    tie_count = 0;
    for (int t = 1; t < ENCODINGS; t++) begin
      if (result.cand[t].valid && result.cand[t].buckets == result.size && !result.raw &&
          !result.zero && TAG_W'(t) != result.tag)
        tie_count++;
    end
    if (tie_count > 0 && result.tag == TAG_PATTERN) hit_tie_pattern++;
    if (tie_count > 0 && result.tag != TAG_PATTERN) hit_tie_bd++;
  endfunction

  // checks of the reference against itself
  function automatic void check_reference(input line_t line);
    ref_comp_t result;
    ref_dec_t decoded;
    bit good;
    result = compress(line);
    good = 1'b1;
    for (int t = 0; t < ENCODINGS; t++) begin
      if (result.cand[t].valid && result.cand[t].bits <= ENC_BITS_W'(DATA_W)) begin
        decoded = decode(result.cand[t].enc, 0);
        if (decoded.data !== line || decoded.bits != result.cand[t].bits ||
            decoded.unreadable || (result.cand[t].enc & ~field_mask(int'(result.cand[t].bits))) != '0)
          good = 1'b0;
      end
    end
    if (result.raw && (result.enc !== line || result.size != 4'd8)) good = 1'b0;
    if (result.zero && (result.enc != '0 || result.size != 4'd0 || result.bits != 10'd51))
      good = 1'b0;
    if (good) pass_check();
    else fail_check($sformatf("reference round trip of line %h", line));
  endfunction

  // decompressor items
  function automatic dec_in_t dec_input(inout u64_t state, input dec_enc_e enc,
                                        input int unsigned offset, input line_t beat);
    dec_in_t in;
    in.tag.rmw = 1'(tb_rand_next(state));
    in.tag.trk = TRK_W'(tb_rand_next(state));
    in.tag.offset = BUCKET_W'(offset);
    in.tag.enc = enc;
    in.beat = beat;
    in.err = 1'b0;
    in.poison = 1'b0;
    return in;
  endfunction

  function automatic dec_item_t dec_make(input logic [3:0] kind, input dec_enc_e enc,
                                        input int unsigned offset, input line_t beat,
                                        input line_t line, input logic err);
    dec_item_t item;
    item.kind = kind;
    item.in = dec_input(test_rand, enc, offset, beat);
    item.line = line;
    item.err = err;
    // an unreadable line is known to be corrupt, so it also carries poison
    item.poison = (kind == KIND_LOST);
    return item;
  endfunction

  // every legal offset of a compressed line, with garbage around its slot
  function automatic void add_line_items(ref dec_item_t items[$], input line_t line,
                                         input bit all_offsets);
    ref_comp_t result;
    ref_dec_t decoded;
    line_t block;
    int unsigned offset;
    result = compress(line);
    if (result.raw) begin
      offset = chance(50) ? 0 : draw_range(BUCKETS_PER_BLOCK - 1);
      items.push_back(dec_make(KIND_RAW, DEC_RAW, offset, line, line, 1'b0));
    end else if (result.zero) begin
      items.push_back(dec_make(KIND_ZERO, DEC_ZERO, draw_range(BUCKETS_PER_BLOCK - 1),
                               random_line(), '0, 1'b0));
      offset = draw_range(BUCKETS_PER_BLOCK - 1);
      block = place_slot(random_line(), offset, 1, result.enc);
      items.push_back(dec_make(KIND_ZERO_SLOT, DEC_COMP, offset, block, '0, 1'b0));
    end else begin
      for (int o = 0; o <= BUCKETS_PER_BLOCK - int'(result.size); o++) begin
        if (!all_offsets && o != 0 && o != BUCKETS_PER_BLOCK - int'(result.size) && chance(60))
          continue;
        block = place_slot(random_line(), o, int'(result.size), result.enc);
        decoded = decode(block, o);
        if (decoded.data === line && !decoded.unreadable) pass_check();
        else fail_check($sformatf("reference decode of line %h at offset %0d", line, o));
        items.push_back(dec_make(KIND_SLOT, DEC_COMP, o, block, line, 1'b0));
      end
    end
  endfunction

  function automatic void add_special_items(ref dec_item_t items[$]);
    line_t block;
    line_t slot;
    int unsigned offset;
    for (int k = 0; k < 40; k++) begin
      items.push_back(dec_make(KIND_ERR, DEC_ERR, draw_range(BUCKETS_PER_BLOCK - 1),
                               random_line(), '0, 1'b1));
      offset = draw_range(BUCKETS_PER_BLOCK - 1);
      slot = chance(50) ? lost_line() : (random_line() & field_mask(64));
      slot[TAG_W-1:0] = chance(50) ? TAG_LOST : TAG_RESERVED;
      block = place_slot(random_line(), offset, 1, slot);
      items.push_back(dec_make(KIND_LOST, DEC_COMP, offset, block, '0, 1'b1));
    end
  endfunction

  // input error and poison on a share of the items
  function automatic void add_input_errors(ref dec_item_t items[$], input int unsigned percent);
    foreach (items[k]) begin
      if (chance(percent)) begin
        case (pick(2))
          0: items[k].in.err = 1'b1;
          1: items[k].in.poison = 1'b1;
          default: begin
            items[k].in.err = 1'b1;
            items[k].in.poison = 1'b1;
          end
        endcase
        items[k].err = 1'b1;
        items[k].poison = items[k].in.poison;
      end
    end
  endfunction

  // comp monitor
  function automatic void check_comp();
    comp_expect_t head;
    string fields;
    if (comp_queue.size() > 0 && comp_queue[0].due < cycle) begin
      fail_check($sformatf("comp: no output for tag %h at cycle %0d", comp_queue[0].in.tag,
                           comp_queue[0].due));
      void'(comp_queue.pop_front());
    end
    if (comp_queue.size() > 0 && comp_queue[0].due == cycle) begin
      head = comp_queue.pop_front();
      if (comp_out_valid !== 1'b1) begin
        fail_check($sformatf("comp: out_valid low at cycle %0d, line %h", cycle,
                             head.in.data));
      end else begin
        fields = "";
        if (comp_out.tag !== head.in.tag) fields = {fields, " tag"};
        if (comp_out.enc !== head.expect_out.enc) fields = {fields, " enc"};
        if (comp_out.bits !== head.expect_out.bits) fields = {fields, " bits"};
        if (comp_out.size !== head.expect_out.size) fields = {fields, " size"};
        if (comp_out.zero !== head.expect_out.zero) fields = {fields, " zero"};
        if (comp_out.raw !== head.expect_out.raw) fields = {fields, " raw"};
        comp_outputs++;
        if (fields == "") pass_check();
        else
          fail_check($sformatf(
              {"comp mismatch in%s\n  line %h\n  expected tag %h enc %h bits %0d size %0d",
               " zero %b raw %b (format tag %0d)\n  seen     tag %h enc %h bits %0d size %0d",
               " zero %b raw %b"},
              fields, head.in.data, head.in.tag, head.expect_out.enc, head.expect_out.bits,
              head.expect_out.size, head.expect_out.zero, head.expect_out.raw,
              head.expect_out.tag, comp_out.tag, comp_out.enc, comp_out.bits, comp_out.size,
              comp_out.zero, comp_out.raw));
        if (checking_trips) begin
          trips.push_back('{line: head.in.data, out: comp_out});
        end
      end
    end else if (comp_out_valid !== 1'b0) begin
      fail_check($sformatf("comp: out_valid %b with no line due at cycle %0d", comp_out_valid,
                           cycle));
    end
  endfunction

  // decomp monitor
  function automatic void check_dec();
    dec_expect_t head;
    logic [DATA_W-1:0] want_data;
    string fields;
    if (dec_queue.size() > 0 && dec_queue[0].due < cycle) begin
      fail_check($sformatf("decomp: no output for line due at cycle %0d", dec_queue[0].due));
      void'(dec_queue.pop_front());
    end
    if (dec_queue.size() > 0 && dec_queue[0].due == cycle) begin
      head = dec_queue.pop_front();
      want_data = head.item.err ? '0 : head.item.line;
      if (dec_out_valid !== 1'b1) begin
        fail_check($sformatf("decomp: out_valid low at cycle %0d, kind %0d, beat %h", cycle,
                             head.item.kind, head.item.in.beat));
      end else begin
        fields = "";
        if (dec_out.tag !== head.item.in.tag) fields = {fields, " tag"};
        if (dec_out.data !== want_data) fields = {fields, " data"};
        if (dec_out.err !== head.item.err) fields = {fields, " err"};
        if (dec_out.poison !== head.item.poison) fields = {fields, " poison"};
        dec_outputs++;
        if (head.from_local) local_outputs++;
        if (fields == "") pass_check();
        else
          fail_check($sformatf(
              {"decomp mismatch in%s (kind %0d, %s input)\n  in  tag %h enc %0d offset %0d",
               " err %b poison %b\n  beat %h\n  expected data %h err %b poison %b\n",
               "  seen     data %h err %b poison %b tag %h"},
              fields, head.item.kind, head.from_local ? "local" : "memory", head.item.in.tag,
              head.item.in.tag.enc, head.item.in.tag.offset, head.item.in.err,
              head.item.in.poison, head.item.in.beat, want_data, head.item.err,
              head.item.poison, dec_out.data, dec_out.err, dec_out.poison, dec_out.tag));
      end
    end else if (dec_out_valid !== 1'b0) begin
      fail_check($sformatf("decomp: out_valid %b with no line due at cycle %0d", dec_out_valid,
                           cycle));
    end
  endfunction

  logic comp_last_valid;
  logic mem_last_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      comp_queue.delete();
      dec_queue.delete();
      if (comp_out_valid !== 1'b0 || dec_out_valid !== 1'b0) begin
        fail_check($sformatf("out_valid %b/%b in reset at cycle %0d", comp_out_valid,
                             dec_out_valid, cycle));
      end
      comp_last_valid = 1'b0;
      mem_last_valid = 1'b0;
    end else begin
      check_comp();
      check_dec();

      // inputs taken at this edge
      if (comp_in_valid) begin
        comp_queue.push_back('{due: cycle + COMP_LATENCY, in: comp_in,
                               expect_out: compress(comp_in.data)});
        if (comp_last_valid) hit_back_to_back++;
      end
      comp_last_valid = comp_in_valid;

      if (local_in_ready !== !mem_in_valid) begin
        fail_check($sformatf("decomp: local_in_ready %b with mem_in_valid %b at cycle %0d",
                             local_in_ready, mem_in_valid, cycle));
      end
      if (mem_in_valid) begin
        dec_queue.push_back('{due: cycle + DEC_LATENCY, from_local: 1'b0, item: mem_item});
        if (mem_last_valid) hit_back_to_back++;
      end else if (local_in_valid && local_in_ready) begin
        dec_queue.push_back('{due: cycle + DEC_LATENCY, from_local: 1'b1, item: local_item});
        local_accepts++;
        hit_local++;
      end
      mem_last_valid = mem_in_valid;
    end
    cycle++;
    if (cycle > TIMEOUT_CYCLES) $fatal(1, "timeout at cycle %0d", cycle);
  end

  // drivers
  function automatic comp_in_t comp_idle(inout u64_t state);
    comp_in_t in;
    in.tag = COMP_TAG_W'(tb_rand_next(state));
    in.data = line_from(state);
    return in;
  endfunction

  task automatic drive_comp(input int unsigned first, input int unsigned last,
                            input int unsigned gap_percent);
    int unsigned index;
    index = first;
    while (index < last) begin
      @(negedge clk);
      if (chance_from(comp_rand, gap_percent)) begin
        comp_in_valid = 1'b0;
        comp_in = comp_idle(comp_rand);
      end else begin
        comp_in_valid = 1'b1;
        comp_in.tag = COMP_TAG_W'(tb_rand_next(comp_rand));
        comp_in.data = comp_lines[index];
        index++;
      end
    end
    @(negedge clk);
    comp_in_valid = 1'b0;
    comp_in = comp_idle(comp_rand);
  endtask

  task automatic drive_mem(input int unsigned gap_percent);
    int unsigned index;
    index = 0;
    while (index < mem_items.size()) begin
      @(negedge clk);
      if (chance_from(mem_rand, gap_percent)) begin
        mem_in_valid = 1'b0;
        mem_in = dec_input(mem_rand, DEC_COMP, 0, line_from(mem_rand));
      end else begin
        mem_in_valid = 1'b1;
        mem_item = mem_items[index];
        mem_in = mem_item.in;
        index++;
      end
    end
    @(negedge clk);
    mem_in_valid = 1'b0;
  endtask

  task automatic drive_local(input int unsigned gap_percent);
    int unsigned index;
    int unsigned seen;
    index = 0;
    seen = local_accepts;
    while (index < local_items.size()) begin
      @(negedge clk);
      if (local_in_valid && local_accepts != seen) begin
        seen = local_accepts;
        index++;
        local_in_valid = 1'b0;
        local_in = dec_input(local_rand, DEC_COMP, 0, line_from(local_rand));
      end
      if (!local_in_valid && index < local_items.size() && !chance_from(local_rand, gap_percent)) begin
        local_in_valid = 1'b1;
        local_item = local_items[index];
        local_in = local_item.in;
      end
    end
    local_in_valid = 1'b0;
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((comp_queue.size() > 0 || dec_queue.size() > 0) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic run_decomp(input int unsigned mem_gap, input int unsigned local_gap);
    fork
      drive_mem(mem_gap);
      drive_local(local_gap);
    join
  endtask

  // comp outputs placed back into blocks
  function automatic void build_trip_items();
    line_t block;
    int unsigned offset;
    int unsigned size;
    mem_items.delete();
    local_items.delete();
    foreach (trips[k]) begin
      size = int'(trips[k].out.size);
      if (trips[k].out.raw) begin
        mem_items.push_back(dec_make(KIND_TRIP, DEC_RAW, 0, trips[k].out.enc, trips[k].line,
                                     1'b0));
      end else if (trips[k].out.zero && chance(50)) begin
        mem_items.push_back(dec_make(KIND_TRIP, DEC_ZERO, 0, random_line(), trips[k].line,
                                     1'b0));
      end else begin
        if (size == 0 || size > MAX_COMP_BUCKETS) size = 1;
        offset = draw_range(BUCKETS_PER_BLOCK - size);
        block = place_slot(random_line(), offset, size, trips[k].out.enc);
        if (chance(25))
          local_items.push_back(dec_make(KIND_TRIP, DEC_COMP, offset, block, trips[k].line,
                                         1'b0));
        else
          mem_items.push_back(dec_make(KIND_TRIP, DEC_COMP, offset, block, trips[k].line,
                                       1'b0));
      end
    end
  endfunction

  task automatic reset_in_flight();
    comp_lines.delete();
    mem_items.delete();
    local_items.delete();
    for (int k = 0; k < 6; k++) begin
      comp_lines.push_back(any_line());
      add_line_items(mem_items, any_line(), 1'b0);
    end
    fork
      drive_comp(0, 3, 0);
      begin
        @(negedge clk);
        mem_in_valid = 1'b1;
        mem_item = mem_items[0];
        mem_in = mem_item.in;
        @(negedge clk);
        mem_in_valid = 1'b0;
      end
    join
    #2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    mem_items = mem_items[1:$];
    fork
      drive_comp(3, comp_lines.size(), 0);
      run_decomp(0, 0);
    join
    drain();
  endtask

  function automatic void check_coverage();
    string missing;
    missing = "";
    for (int t = 0; t < ENCODINGS; t++) begin
      if (hit_tag[t] == 0) missing = {missing, $sformatf(" tag%0d", t)};
      if (t > 0 && hit_bd_any[t] == 0) missing = {missing, $sformatf(" valid_bd%0d", t)};
    end
    for (int s = 0; s <= BUCKETS_PER_BLOCK; s++) begin
      if (hit_size[s] == 0) missing = {missing, $sformatf(" size%0d", s)};
    end
    for (int c = 0; c < PATTERNS; c++) begin
      if (hit_code[c] == 0) missing = {missing, $sformatf(" code%0d", c)};
    end
    for (int e = 1; e <= MAX_COMP_BUCKETS; e++) begin
      if (hit_edge_low[e] == 0) missing = {missing, $sformatf(" edge_low%0d", e)};
      if (hit_edge_high[e] == 0) missing = {missing, $sformatf(" edge_high%0d", e)};
    end
    if (hit_raw_edge == 0) missing = {missing, " raw_at_451"};
    for (int o = 0; o < BUCKETS_PER_BLOCK; o++) begin
      if (hit_offsets[o] == 0) missing = {missing, $sformatf(" offset%0d", o)};
    end
    if (hit_tie_pattern == 0) missing = {missing, " tie_pattern"};
    if (hit_tie_bd == 0) missing = {missing, " tie_bd"};
    if (hit_bd_invalid == 0) missing = {missing, " bd_invalid"};
    if (hit_bd_larger == 0) missing = {missing, " bd_larger"};
    if (hit_local == 0) missing = {missing, " local"};
    if (hit_back_to_back == 0) missing = {missing, " back_to_back"};
    if (hit_unreadable == 0) missing = {missing, " unreadable"};
    if (hit_in_err == 0) missing = {missing, " in_err"};
    if (hit_in_poison == 0) missing = {missing, " in_poison"};
    $display("chosen tags %0d %0d %0d %0d %0d %0d, sizes %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             hit_tag[0], hit_tag[1], hit_tag[2], hit_tag[3], hit_tag[4], hit_tag[5],
             hit_size[0], hit_size[1], hit_size[2], hit_size[3], hit_size[4], hit_size[5],
             hit_size[6], hit_size[7], hit_size[8]);
    $display("ties won by patterns %0d, by base-delta %0d, raw at 451 bits %0d",
             hit_tie_pattern, hit_tie_bd, hit_raw_edge);
    if (missing == "") pass_check();
    else fail_check({"stimulus missed:", missing});
  endfunction

  function automatic void count_items(ref dec_item_t items[$]);
    foreach (items[k]) begin
      if (items[k].in.tag.enc == DEC_COMP) hit_offsets[items[k].in.tag.offset]++;
      if (items[k].kind == KIND_LOST) hit_unreadable++;
      if (items[k].in.err) hit_in_err++;
      if (items[k].in.poison) hit_in_poison++;
    end
  endfunction

  // test sequence
  initial begin
    int unsigned split;
    test_rand = tb_rand_start(STREAM_TEST);
    comp_rand = tb_rand_start(STREAM_COMP);
    mem_rand = tb_rand_start(STREAM_MEM);
    local_rand = tb_rand_start(STREAM_LOCAL);
    cycle = 0;
    passed = 0;
    failed = 0;
    local_accepts = 0;
    checking_trips = 1'b0;
    comp_in_valid = 1'b0;
    comp_in = comp_idle(test_rand);
    mem_in_valid = 1'b0;
    mem_in = dec_input(test_rand, DEC_COMP, 0, '0);
    local_in_valid = 1'b0;
    local_in = dec_input(test_rand, DEC_COMP, 0, '0);
    build_feasible();

    // stimulus
    add_directed_lines(comp_lines);
    for (int c = 0; c < CLASSES; c++) begin
      for (int k = 0; k < CLASS_LINES; k++) begin
        comp_lines.push_back(c == CLASS_MIXED ? mixed_line() : class_line(c));
      end
    end
    for (int k = 0; k < MIXED_LINES; k++) comp_lines.push_back(any_line());
    foreach (comp_lines[k]) begin
      record_coverage(comp_lines[k]);
      check_reference(comp_lines[k]);
    end

    foreach (comp_lines[k]) begin
      if (k % 5 == 0) add_line_items(local_items, comp_lines[k], 1'b1);
      else add_line_items(mem_items, comp_lines[k], k < 2000);
    end
    add_special_items(mem_items);
    add_special_items(local_items);
    add_input_errors(mem_items, 6);
    add_input_errors(local_items, 6);
    count_items(mem_items);
    count_items(local_items);
    $display("stimulus: %0d lines, %0d memory items, %0d local items", comp_lines.size(),
             mem_items.size(), local_items.size());

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // full rate, then gaps
    checking_trips = 1'b1;
    split = comp_lines.size() / 3;
    fork
      begin
        drive_comp(0, split, 0);
        drive_comp(split, 2 * split, 30);
        drive_comp(2 * split, comp_lines.size(), 70);
      end
      begin
        drive_mem(0);
      end
      begin
        drive_local(20);
      end
    join
    drain();
    checking_trips = 1'b0;
    $display("comp outputs %0d, decomp outputs %0d (local %0d)", comp_outputs, dec_outputs,
             local_outputs);

    // mixed memory gaps with local traffic
    mem_items.delete();
    local_items.delete();
    for (int k = 0; k < 600; k++) begin
      add_line_items(mem_items, any_line(), 1'b0);
      add_line_items(local_items, any_line(), 1'b0);
    end
    add_input_errors(mem_items, 10);
    add_input_errors(local_items, 10);
    run_decomp(40, 0);
    drain();

    // round trip
    build_trip_items();
    $display("round trip: %0d lines", trips.size());
    run_decomp(10, 30);
    drain();

    // reset with lines in flight
    reset_in_flight();

    check_coverage();
    $display("comp outputs %0d, decomp outputs %0d (local %0d)", comp_outputs, dec_outputs,
             local_outputs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $error("codec test failed");
    $finish;
  end

  // protocol checks
  property p_ready_idle;
    @(posedge clk) disable iff (!rst_n) local_in_ready == !mem_in_valid;
  endproperty
  a_ready_idle: assert property (p_ready_idle);

  property p_comp_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(comp_out_valid);
  endproperty
  a_comp_known: assert property (p_comp_known);

  property p_dec_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(dec_out_valid) && !$isunknown(local_in_ready);
  endproperty
  a_dec_known: assert property (p_dec_known);

  property p_local_stable;
    @(posedge clk) disable iff (!rst_n)
      local_in_valid && !local_in_ready |=> local_in_valid && $stable(local_in);
  endproperty
  a_local_stable: assert property (p_local_stable);

endmodule

package imc_ref_codec_pkg;

  import imc_pkg::*;

  // format constants
  localparam int unsigned TAG_W = 3;
  localparam int unsigned ENCODINGS = 6;
  localparam int unsigned WORDS32 = 16;
  localparam int unsigned WORDS64 = 8;
  localparam int unsigned PATTERN_CODE_W = 3;
  localparam int unsigned PATTERNS = 8;
  localparam int unsigned PATTERN_HEAD_BITS = TAG_W + WORDS32 * PATTERN_CODE_W;
  localparam int unsigned BUCKET_BITS = 64;
  localparam int unsigned RAW_BITS = DATA_W;

  localparam logic [TAG_W-1:0] TAG_PATTERN = 3'd0;
  localparam logic [TAG_W-1:0] TAG_BD64_D1 = 3'd1;
  localparam logic [TAG_W-1:0] TAG_BD64_D2 = 3'd2;
  localparam logic [TAG_W-1:0] TAG_BD64_HIGH = 3'd3;
  localparam logic [TAG_W-1:0] TAG_BD32_D1 = 3'd4;
  localparam logic [TAG_W-1:0] TAG_BD32_D2 = 3'd5;
  localparam logic [TAG_W-1:0] TAG_LOST = 3'd6;
  localparam logic [TAG_W-1:0] TAG_RESERVED = 3'd7;

  typedef logic [DATA_W-1:0] line_t;

  // one encoding of a line; enc is zero above bits, and cut at 512 bits when longer
  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [ENC_BITS_W-1:0] bits;
    logic [SIZE_W-1:0] buckets;
    line_t enc;
  } ref_cand_t;

  // every candidate and the one kept; a raw line has tag 0 and enc equal to the line
  typedef struct packed {
    ref_cand_t [ENCODINGS-1:0] cand;
    logic [TAG_W-1:0] tag;
    line_t enc;
    logic [ENC_BITS_W-1:0] bits;
    logic [SIZE_W-1:0] size;
    logic zero;
    logic raw;
  } ref_comp_t;

  // a decoded slot; bits is the length read from the slot
  typedef struct packed {
    line_t data;
    logic unreadable;
    logic [TAG_W-1:0] tag;
    logic [ENC_BITS_W-1:0] bits;
  } ref_dec_t;

  // bit fields
  function automatic line_t field_mask(input int unsigned width);
    if (width >= DATA_W) return '1;
    return (line_t'(1) << width) - line_t'(1);
  endfunction

  function automatic line_t get_field(input line_t vector, input int unsigned pos,
                                      input int unsigned width);
    /* verilator no_inline_task */
    if (pos >= DATA_W) return '0;
    return (vector >> pos) & field_mask(width);
  endfunction

  function automatic line_t put_field(input line_t vector, input int unsigned pos,
                                      input int unsigned width, input line_t value);
    /* verilator no_inline_task */
    if (pos >= DATA_W) return vector;
    return vector | ((value & field_mask(width)) << pos);
  endfunction

  function automatic logic [31:0] word32(input line_t line, input int unsigned index);
    return line[32*index+:32];
  endfunction

  function automatic logic [63:0] word64(input line_t line, input int unsigned index);
    return line[64*index+:64];
  endfunction

  function automatic int unsigned ceil_buckets(input int unsigned bits);
    return (bits + BUCKET_BITS - 1) / BUCKET_BITS;
  endfunction

  // sign extension of the low from bits of value to width bits, zero above width
  function automatic logic [63:0] sext(input logic [63:0] value, input int unsigned from,
                                       input int unsigned width);
    /* verilator no_inline_task */
    logic [63:0] low_mask;
    logic [63:0] width_mask;
    logic [63:0] result;
    low_mask = (from >= 64) ? '1 : ((64'd1 << from) - 64'd1);
    width_mask = (width >= 64) ? '1 : ((64'd1 << width) - 64'd1);
    result = value & low_mask;
    if (from > 0 && value[from-1]) result = result | ~low_mask;
    return result & width_mask;
  endfunction

  function automatic logic fits_sext(input logic [63:0] value, input int unsigned from,
                                     input int unsigned width);
    logic [63:0] width_mask;
    width_mask = (width >= 64) ? '1 : ((64'd1 << width) - 64'd1);
    return sext(value, from, width) == (value & width_mask);
  endfunction

  // word patterns
  function automatic int unsigned pattern_width(input int unsigned code);
    case (code)
      0: return 0;
      1: return 4;
      2: return 8;
      3: return 16;
      4: return 16;
      5: return 16;
      6: return 8;
      default: return 32;
    endcase
  endfunction

  function automatic logic pattern_holds(input int unsigned code, input logic [31:0] word);
    case (code)
      0: return word == 32'h0;
      1: return fits_sext(64'(word), 4, 32);
      2: return fits_sext(64'(word), 8, 32);
      3: return fits_sext(64'(word), 16, 32);
      4: return word[15:0] == 16'h0;
      5: return fits_sext(64'(word[15:0]), 8, 16) && fits_sext(64'(word[31:16]), 8, 16);
      6:
      return (word[15:8] == word[7:0]) && (word[23:16] == word[7:0]) && (word[31:24] == word[7:0]);
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [31:0] pattern_payload(input int unsigned code, input logic [31:0] word);
    case (code)
      0: return 32'h0;
      1: return {28'h0, word[3:0]};
      2: return {24'h0, word[7:0]};
      3: return {16'h0, word[15:0]};
      4: return {16'h0, word[31:16]};
      5: return {16'h0, word[23:16], word[7:0]};
      6: return {24'h0, word[7:0]};
      default: return word;
    endcase
  endfunction

  function automatic logic [31:0] pattern_word(input int unsigned code, input logic [31:0] payload);
    logic [15:0] high_half;
    logic [15:0] low_half;
    case (code)
      0: return 32'h0;
      1: return 32'(sext(64'(payload[3:0]), 4, 32));
      2: return 32'(sext(64'(payload[7:0]), 8, 32));
      3: return 32'(sext(64'(payload[15:0]), 16, 32));
      4: return {payload[15:0], 16'h0};
      5: begin
        high_half = 16'(sext(64'(payload[15:8]), 8, 16));
        low_half  = 16'(sext(64'(payload[7:0]), 8, 16));
        return {high_half, low_half};
      end
      6: return {4{payload[7:0]}};
      default: return payload;
    endcase
  endfunction

  // smallest payload first, then the lowest code
  function automatic int unsigned pattern_code(input logic [31:0] word);
    int unsigned best;
    best = PATTERNS - 1;
    for (int unsigned code = 0; code < PATTERNS; code++) begin
      if (pattern_holds(code, word) && pattern_width(code) < pattern_width(best)) best = code;
    end
    return best;
  endfunction

  function automatic ref_cand_t encode_patterns(input line_t line);
    /* verilator no_inline_task */
    ref_cand_t cand;
    int unsigned pos;
    int unsigned code;
    logic [31:0] word;
    cand = '0;
    cand.valid = 1'b1;
    cand.tag = TAG_PATTERN;
    cand.enc = put_field('0, 0, TAG_W, line_t'(TAG_PATTERN));
    pos = PATTERN_HEAD_BITS;
    for (int unsigned i = 0; i < WORDS32; i++) begin
      word = word32(line, i);
      code = pattern_code(word);
      cand.enc = put_field(cand.enc, TAG_W + PATTERN_CODE_W * i, PATTERN_CODE_W, line_t'(code));
      cand.enc =
          put_field(cand.enc, pos, pattern_width(code), line_t'(pattern_payload(code, word)));
      pos += pattern_width(code);
    end
    cand.bits = ENC_BITS_W'(pos);
    cand.buckets = SIZE_W'(ceil_buckets(pos));
    return cand;
  endfunction

  // base-delta
  function automatic int unsigned bd_word_bits(input logic [TAG_W-1:0] tag);
    return (tag == TAG_BD32_D1 || tag == TAG_BD32_D2) ? 32 : 64;
  endfunction

  function automatic int unsigned bd_delta_bits(input logic [TAG_W-1:0] tag);
    case (tag)
      TAG_BD64_D1: return 8;
      TAG_BD64_D2: return 16;
      TAG_BD64_HIGH: return 32;
      TAG_BD32_D1: return 8;
      default: return 16;
    endcase
  endfunction

  // tag 3 keeps only the high half of its base, so its head is tag, h and mask
  function automatic int unsigned bd_head_bits(input logic [TAG_W-1:0] tag);
    if (tag == TAG_BD64_HIGH) return TAG_W + 32 + WORDS64;
    return TAG_W + bd_word_bits(tag) + DATA_W / bd_word_bits(tag);
  endfunction

  function automatic int unsigned bd_size_bits(input logic [TAG_W-1:0] tag);
    return bd_head_bits(tag) + (DATA_W / bd_word_bits(tag)) * bd_delta_bits(tag);
  endfunction

  function automatic logic [63:0] bd_word(input line_t line, input int unsigned index,
                                          input int unsigned word_bits);
    return (word_bits == 32) ? 64'(word32(line, index)) : word64(line, index);
  endfunction

  function automatic ref_cand_t encode_base_delta(input line_t line, input logic [TAG_W-1:0] tag);
    /* verilator no_inline_task */
    ref_cand_t cand;
    int unsigned word_bits;
    int unsigned delta_bits;
    int unsigned words;
    int unsigned head;
    logic [63:0] word_mask;
    logic [63:0] base;
    logic [63:0] word;
    logic [63:0] diff;
    logic found;
    word_bits = bd_word_bits(tag);
    delta_bits = bd_delta_bits(tag);
    words = (word_bits == 32) ? WORDS32 : WORDS64;
    head = bd_head_bits(tag);
    word_mask = (word_bits >= 64) ? '1 : ((64'd1 << word_bits) - 64'd1);

    base = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < words; i++) begin
      word = bd_word(line, i, word_bits);
      if (!found && !fits_sext(word, delta_bits, word_bits)) begin
        base  = word;
        found = 1'b1;
      end
    end

    cand = '0;
    cand.valid = 1'b1;
    cand.tag = tag;
    cand.enc = put_field('0, 0, TAG_W, line_t'(tag));
    cand.enc = put_field(cand.enc, TAG_W, word_bits, line_t'(base));
    for (int unsigned i = 0; i < words; i++) begin
      word = bd_word(line, i, word_bits);
      if (fits_sext(word, delta_bits, word_bits)) begin
        cand.enc = put_field(cand.enc, head + delta_bits * i, delta_bits, line_t'(word));
      end else begin
        diff = (word - base) & word_mask;
        if (!fits_sext(diff, delta_bits, word_bits)) cand.valid = 1'b0;
        cand.enc = put_field(cand.enc, TAG_W + word_bits + i, 1, line_t'(1));
        cand.enc = put_field(cand.enc, head + delta_bits * i, delta_bits, line_t'(diff));
      end
    end
    cand.bits = ENC_BITS_W'(bd_size_bits(tag));
    cand.buckets = SIZE_W'(ceil_buckets(bd_size_bits(tag)));
    return cand;
  endfunction

  function automatic ref_cand_t encode_high_half(input line_t line);
    /* verilator no_inline_task */
    ref_cand_t cand;
    logic [31:0] high;
    logic [63:0] word;
    logic found;
    high = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < WORDS64; i++) begin
      word = word64(line, i);
      if (!found && !fits_sext(word, 32, 64)) begin
        high  = word[63:32];
        found = 1'b1;
      end
    end

    cand = '0;
    cand.valid = 1'b1;
    cand.tag = TAG_BD64_HIGH;
    cand.enc = put_field('0, 0, TAG_W, line_t'(TAG_BD64_HIGH));
    cand.enc = put_field(cand.enc, TAG_W, 32, line_t'(high));
    for (int unsigned i = 0; i < WORDS64; i++) begin
      word = word64(line, i);
      if (!fits_sext(word, 32, 64)) begin
        if (word[63:32] != high) cand.valid = 1'b0;
        cand.enc = put_field(cand.enc, TAG_W + 32 + i, 1, line_t'(1));
      end
      cand.enc = put_field(cand.enc, bd_head_bits(TAG_BD64_HIGH) + 32 * i, 32, line_t'(word[31:0]));
    end
    cand.bits = ENC_BITS_W'(bd_size_bits(TAG_BD64_HIGH));
    cand.buckets = SIZE_W'(ceil_buckets(bd_size_bits(TAG_BD64_HIGH)));
    return cand;
  endfunction

  // every candidate, then the fewest buckets with the lowest tag on a tie
  function automatic ref_comp_t compress(input line_t line);
    /* verilator no_inline_task */
    ref_comp_t   result;
    int unsigned best;
    result = '0;
    result.cand[0] = encode_patterns(line);
    for (int unsigned t = 1; t < ENCODINGS; t++) begin
      result.cand[t] = (TAG_W'(t) == TAG_BD64_HIGH) ? encode_high_half(line) :
          encode_base_delta(line, TAG_W'(t));
    end
    best = 0;
    for (int unsigned t = 1; t < ENCODINGS; t++) begin
      if (result.cand[t].valid && result.cand[t].buckets < result.cand[best].buckets) best = t;
    end

    result.zero = (line == '0);
    if (result.zero) begin
      result.tag  = TAG_PATTERN;
      result.enc  = result.cand[0].enc;
      result.bits = result.cand[0].bits;
      result.size = '0;
    end else if (int'(result.cand[best].buckets) > MAX_COMP_BUCKETS) begin
      result.raw  = 1'b1;
      result.tag  = TAG_PATTERN;
      result.enc  = line;
      result.bits = ENC_BITS_W'(RAW_BITS);
      result.size = SIZE_W'(BUCKETS_PER_BLOCK);
    end else begin
      result.tag  = result.cand[best].tag;
      result.enc  = result.cand[best].enc;
      result.bits = result.cand[best].bits;
      result.size = result.cand[best].buckets;
    end
    return result;
  endfunction

  function automatic logic [SIZE_W-1:0] line_size(input line_t line);
    // only the size is wanted here
    /* verilator lint_off UNUSEDSIGNAL */
    ref_comp_t result;
    /* verilator lint_on UNUSEDSIGNAL */
    result = compress(line);
    return result.size;
  endfunction

  // decoder of one slot; bits past the block end read as zero
  function automatic ref_dec_t decode(input line_t block, input int unsigned offset);
    /* verilator no_inline_task */
    ref_dec_t result;
    line_t slot;
    int unsigned pos;
    int unsigned code;
    int unsigned word_bits;
    int unsigned delta_bits;
    int unsigned words;
    int unsigned head;
    logic [63:0] word_mask;
    logic [63:0] base;
    logic [63:0] delta;
    logic [63:0] word;
    result = '0;
    slot = (offset >= BUCKETS_PER_BLOCK) ? '0 : (block >> (BUCKET_BITS * offset));
    result.tag = slot[TAG_W-1:0];

    case (result.tag)
      TAG_PATTERN: begin
        pos = PATTERN_HEAD_BITS;
        for (int unsigned i = 0; i < WORDS32; i++) begin
          code = int'(get_field(slot, TAG_W + PATTERN_CODE_W * i, PATTERN_CODE_W));
          result.data[32*i+:32] =
              pattern_word(code, 32'(get_field(slot, pos, pattern_width(code))));
          pos += pattern_width(code);
        end
        result.bits = ENC_BITS_W'(pos);
      end
      TAG_BD64_HIGH: begin
        base = 64'(get_field(slot, TAG_W, 32));
        head = bd_head_bits(result.tag);
        for (int unsigned i = 0; i < WORDS64; i++) begin
          word = 64'(get_field(slot, head + 32 * i, 32));
          if (slot[TAG_W+32+i]) result.data[64*i+:64] = {base[31:0], word[31:0]};
          else result.data[64*i+:64] = sext(word, 32, 64);
        end
        result.bits = ENC_BITS_W'(bd_size_bits(result.tag));
      end
      TAG_LOST, TAG_RESERVED: begin
        result.unreadable = 1'b1;
        result.bits = ENC_BITS_W'(TAG_W);
      end
      default: begin
        word_bits = bd_word_bits(result.tag);
        delta_bits = bd_delta_bits(result.tag);
        words = (word_bits == 32) ? WORDS32 : WORDS64;
        head = bd_head_bits(result.tag);
        word_mask = (word_bits >= 64) ? '1 : ((64'd1 << word_bits) - 64'd1);
        base = 64'(get_field(slot, TAG_W, word_bits));
        for (int unsigned i = 0; i < words; i++) begin
          delta =
              sext(64'(get_field(slot, head + delta_bits * i, delta_bits)), delta_bits, word_bits);
          if (slot[TAG_W+word_bits+i]) word = (base + delta) & word_mask;
          else word = delta;
          if (word_bits == 32) result.data[32*i+:32] = word[31:0];
          else result.data[64*i+:64] = word;
        end
        result.bits = ENC_BITS_W'(bd_size_bits(result.tag));
      end
    endcase
    return result;
  endfunction

  // slot image helpers
  function automatic line_t place_slot(input line_t block, input int unsigned offset,
                                       input int unsigned buckets, input line_t enc);
    line_t slot_mask;
    slot_mask = field_mask(BUCKET_BITS * buckets) << (BUCKET_BITS * offset);
    return (block & ~slot_mask) | ((enc << (BUCKET_BITS * offset)) & slot_mask);
  endfunction

  function automatic line_t lost_line();
    return line_t'(TAG_LOST);
  endfunction

endpackage

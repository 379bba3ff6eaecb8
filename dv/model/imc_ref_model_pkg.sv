package imc_ref_model_pkg;

  import imc_pkg::*;

  typedef logic [DATA_W-1:0] line_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef longint unsigned u64_t;

  // values a line may hold while a page command is in flight or just ended
  class line_set;
    line_t value[$];
    bit applied[$];

    function void add(input line_t data, input bit done);
      for (int i = 0; i < value.size(); i++) begin
        if (value[i] == data && applied[i] == done) begin
          return;
        end
      end
      value.push_back(data);
      applied.push_back(done);
    endfunction

    function bit holds(input line_t data);
      for (int i = 0; i < value.size(); i++) begin
        if (value[i] == data) begin
          return 1;
        end
      end
      return 0;
    endfunction
  endclass

  // flat golden memory, keyed by host line address
  line_t golden[u64_t];
  bit uncertain[u64_t];
  line_set alts[u64_t];
  int unsigned write_count[u64_t];
  bit cmd_pending[u64_t];
  u64_t host_lines;

  // raw sums of the statistics counters that a transaction-level model can predict
  u64_t rd_txns;
  u64_t wr_txns;
  u64_t lines_read;
  u64_t lines_written;
  u64_t partial_lines;
  u64_t comp_bytes;
  u64_t comp_lines;
  u64_t zero_lines_written;
  u64_t raw_lines_written;
  u64_t page_commands;

  function automatic void clear(input u64_t lines);
    golden.delete();
    uncertain.delete();
    alts.delete();
    write_count.delete();
    cmd_pending.delete();
    host_lines = lines;
    rd_txns = 0;
    wr_txns = 0;
    lines_read = 0;
    lines_written = 0;
    partial_lines = 0;
    comp_bytes = 0;
    comp_lines = 0;
    zero_lines_written = 0;
    raw_lines_written = 0;
    page_commands = 0;
  endfunction

  function automatic bit in_range(input u64_t line);
    return line < host_lines;
  endfunction

  function automatic line_t read_line(input u64_t line);
    if (golden.exists(line)) begin
      return golden[line];
    end
    return '0;
  endfunction

  function automatic bit known(input u64_t line);
    return !uncertain.exists(line);
  endfunction

  function automatic line_t merge(input line_t old_data, input line_t new_data,
                                  input strb_t strb);
    line_t result;
    result = old_data;
    for (int b = 0; b < STRB_W; b++) begin
      if (strb[b]) begin
        result[8*b+:8] = new_data[8*b+:8];
      end
    end
    return result;
  endfunction

  // a write line takes effect at its W handshake
  function automatic void write_line(input u64_t line, input line_t data, input strb_t strb);
    line_t merged;
    imc_ref_codec_pkg::ref_comp_t comp;
    lines_written++;
    if (strb != '1) begin
      partial_lines++;
    end
    if (strb == '0) begin
      return;
    end
    merged = merge(read_line(line), data, strb);
    if (strb != '1) begin
      if (uncertain.exists(line)) begin
        merged = merge('0, data, strb);
      end
    end else begin
      uncertain.delete(line);
    end
    comp = imc_ref_codec_pkg::compress(merged);
    if (comp.zero) begin
      zero_lines_written++;
    end else if (comp.raw) begin
      raw_lines_written++;
      comp_bytes += 64;
    end else begin
      comp_lines++;
      comp_bytes += (u64_t'(comp.bits) + 7) / 8;
    end
    if (write_count.exists(line)) begin
      write_count[line]++;
    end else begin
      write_count[line] = 1;
    end
    if (cmd_pending.exists(line / LINES_PER_PAGE) || alts.exists(line)) begin
      line_set next;
      line_set old;
      next = new();
      if (!alts.exists(line)) begin
        old = new();
        old.add(read_line(line), 0);
        alts[line] = old;
      end
      old = alts[line];
      if (cmd_pending.exists(line / LINES_PER_PAGE)) begin
        old.add('0, 1);
      end
      for (int i = 0; i < old.value.size(); i++) begin
        next.add(merge(old.value[i], data, strb), old.applied[i]);
      end
      alts[line] = next;
      golden[line] = next.value[0];
      return;
    end
    if (merged == '0) begin
      golden.delete(line);
    end else begin
      golden[line] = merged;
    end
  endfunction

  function automatic bit is_multi(input u64_t line);
    return alts.exists(line) || cmd_pending.exists(line / LINES_PER_PAGE);
  endfunction

  // every value a read accepted now may return
  function automatic void acceptable(input u64_t line, ref line_t values[$]);
    line_set entry;
    values.delete();
    if (alts.exists(line)) begin
      entry = alts[line];
      for (int i = 0; i < entry.value.size(); i++) begin
        values.push_back(entry.value[i]);
      end
    end else begin
      values.push_back(read_line(line));
    end
    if (cmd_pending.exists(line / LINES_PER_PAGE)) begin
      values.push_back('0);
    end
  endfunction

  function automatic int unsigned writes_of(input u64_t line);
    return write_count.exists(line) ? write_count[line] : 0;
  endfunction

  // a read that saw one of several values settles the line when nothing changed it since
  function automatic void settle(input u64_t line, input line_t data, input int unsigned writes);
    line_set entry;
    if (!alts.exists(line) || cmd_pending.exists(line / LINES_PER_PAGE) ||
        writes_of(line) != writes) begin
      return;
    end
    entry = alts[line];
    if (!entry.holds(data)) begin
      return;
    end
    alts.delete(line);
    if (data == '0) begin
      golden.delete(line);
    end else begin
      golden[line] = data;
    end
  endfunction

  // a zero-page or discard command takes effect at some cycle between GO and its end
  function automatic void command_start(input u64_t page);
    line_set entry;
    u64_t line;
    cmd_pending[page] = 1;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      line = page * LINES_PER_PAGE + i;
      if (!alts.exists(line)) begin
        entry = new();
        entry.add(read_line(line), 0);
        alts[line] = entry;
      end
      entry = alts[line];
      entry.add('0, 1);
    end
    page_commands++;
  endfunction

  function automatic void command_end(input u64_t page);
    line_set entry;
    line_set old;
    u64_t line;
    if (!cmd_pending.exists(page)) begin
      return;
    end
    cmd_pending.delete(page);
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      line = page * LINES_PER_PAGE + i;
      uncertain.delete(line);
      entry = new();
      old = alts[line];
      old.add('0, 1);
      for (int k = 0; k < old.value.size(); k++) begin
        if (old.applied[k]) begin
          entry.add(old.value[k], 0);
        end
      end
      if (entry.value.size() == 1) begin
        alts.delete(line);
        if (entry.value[0] == '0) begin
          golden.delete(line);
        end else begin
          golden[line] = entry.value[0];
        end
      end else begin
        alts[line] = entry;
      end
    end
  endfunction

  function automatic void mark_uncertain(input u64_t line);
    uncertain[line] = 1'b1;
  endfunction

  // zero-page and discard take effect at their acceptance
  function automatic void zero_page(input u64_t page);
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      golden.delete(page * LINES_PER_PAGE + i);
      uncertain.delete(page * LINES_PER_PAGE + i);
    end
    page_commands++;
  endfunction

  function automatic int unsigned size_of(input line_t data);
    return int'(imc_ref_codec_pkg::line_size(data));
  endfunction

  // page entry layout

  typedef struct {
    bit stored;
    bit raw;
    int unsigned block;
    int unsigned bucket;
    int unsigned size;
  } slot_t;

  function automatic imc_entry_t to_entry(input line_t beat);
    return imc_entry_t'(beat);
  endfunction

  function automatic int unsigned packed_slot_size(input imc_entry_t entry, input int unsigned i);
    int unsigned code;
    code = int'(entry.code[i]);
    if (code == 0) begin
      return 0;
    end
    if (code <= 8) begin
      return code;
    end
    return int'(entry.dead[code-9]);
  endfunction

  // start cursor of every line of a packed page, and the page's data blocks
  function automatic void packed_layout(input imc_entry_t entry, output int unsigned start[64],
                                        output int unsigned data_blocks);
    int unsigned q;
    int unsigned s;
    q = 0;
    for (int unsigned i = 0; i < LINES_PER_PAGE; i++) begin
      s = packed_slot_size(entry, i);
      start[i] = q;
      if (s > 0) begin
        if ((q % 8) + s > 8) begin
          q = 8 * (q / 8 + 1);
        end
        start[i] = q;
        q = q + s;
      end
    end
    data_blocks = (q + 7) / 8;
  endfunction

  function automatic slot_t line_slot(input imc_entry_t entry, input int unsigned i);
    slot_t slot;
    int unsigned start[64];
    int unsigned data_blocks;
    int unsigned code;
    int unsigned b;
    code = int'(entry.code[i]);
    slot.stored = 0;
    slot.raw = 0;
    slot.block = 0;
    slot.bucket = 0;
    slot.size = 0;
    if (code >= 9) begin
      slot.stored = 1;
      slot.raw = 1;
      slot.block = 63 - (code - 9);
      slot.size = 8;
      return slot;
    end
    if (code == 0) begin
      return slot;
    end
    if (mode_uniform(entry.mode)) begin
      b = int'(uniform_buckets(entry.mode));
      slot.stored = 1;
      slot.raw = (b == 8);
      slot.block = (i * b) / 8;
      slot.bucket = (i * b) % 8;
      slot.size = b;
      return slot;
    end
    packed_layout(entry, start, data_blocks);
    slot.stored = 1;
    slot.raw = (code == 8);
    slot.block = start[i] / 8;
    slot.bucket = start[i] % 8;
    slot.size = code;
    return slot;
  endfunction

  // structural rules of one entry; returns an empty string when it holds
  function automatic string entry_problem(input imc_entry_t entry);
    int unsigned start[64];
    int unsigned data_blocks;
    int unsigned code;
    bit infl_used[7];
    int unsigned b;
    bit block_used[64];
    if (mode_poisoned(entry.mode)) begin
      return "";
    end
    for (int k = 0; k < 64; k++) begin
      block_used[k] = 0;
    end
    for (int k = 0; k < 7; k++) begin
      infl_used[k] = 0;
    end
    if (mode_uniform(entry.mode)) begin
      b = int'(uniform_buckets(entry.mode));
      data_blocks = (64 * b + 7) / 8;
      for (int unsigned i = 0; i < 64; i++) begin
        code = int'(entry.code[i]);
        if (code >= 1 && code <= 8 && code != b) begin
          return $sformatf("uniform page with B %0d has line %0d code %0d", b, i, code);
        end
        if (code >= 1 && code <= 8) begin
          block_used[(i*b)/8] = 1;
        end
      end
    end else begin
      packed_layout(entry, start, data_blocks);
      for (int unsigned blk = 0; blk < data_blocks; blk++) begin
        block_used[blk] = 1;
      end
    end
    for (int unsigned i = 0; i < 64; i++) begin
      code = int'(entry.code[i]);
      if (code >= 9) begin
        if (infl_used[code-9]) begin
          return $sformatf("inflation block %0d used twice", code - 9);
        end
        infl_used[code-9] = 1;
        if (63 - (code - 9) < data_blocks) begin
          return $sformatf("inflation block %0d overlaps %0d data blocks", code - 9,
                           data_blocks);
        end
      end
    end
    for (int unsigned blk = 0; blk < 64; blk++) begin
      bit used;
      used = block_used[blk];
      if (blk >= 57 && infl_used[63-blk]) begin
        used = 1;
      end
      if (used && entry.chunk[blk/8] == '0) begin
        return $sformatf("block %0d in use but chunk %0d is not held", blk, blk / 8);
      end
    end
    return "";
  endfunction

  // machine address of block b of a page
  function automatic u64_t block_addr(input imc_entry_t entry, input int unsigned blk);
    return {entry.chunk[blk/8], 3'(blk % 8), 6'b0};
  endfunction

endpackage

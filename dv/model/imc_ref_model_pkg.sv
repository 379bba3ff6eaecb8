package imc_ref_model_pkg;

  import imc_pkg::*;

  typedef logic [DATA_W-1:0] line_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef longint unsigned u64_t;

  typedef class ref_model;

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

  // placement of serialized writes

  // chunk fields hold the model's own chunk numbers (0 for none), not machine pointers
  typedef struct {
    imc_entry_t entry;
    logic [63:0] buffered;
    bit queued;
  } page_state_t;

  typedef enum int {
    RULE_ZERO = 1,
    RULE_IN_PLACE = 2,
    RULE_GROWTH = 3,
    RULE_APPEND = 4,
    RULE_INFLATE = 5,
    RULE_DEFER = 6,
    RULE_WAIT = 7
  } place_e;

  bit placement_on;
  page_state_t pages[u64_t];
  u64_t next_chunk;
  u64_t growth_history[$];
  int unsigned infl_threshold = 4;
  int unsigned mode_slack = 1;
  u64_t pool_size;
  u64_t low_mark;
  u64_t crit_mark;

  // predicted counters
  u64_t chunks_alloc;
  u64_t chunks_freed;
  u64_t inflations;
  u64_t deferrals;
  u64_t repacks;
  u64_t placed[8];
  int unsigned last_kept;
  int unsigned last_fresh;
  int unsigned last_writes;
  u64_t repack_writes;
  u64_t waiting[$];
  u64_t rmw_reads;
  u64_t host_pool_writes;
  u64_t repack_aborts;
  u64_t lost_chunks;

  // reclaim: the candidate table, pages whose reclaim gave nothing back, and whether reclaim
  // runs; the table is taken oldest first
  localparam int unsigned RECLAIM_TABLE = 8;
  localparam int unsigned RECLAIM_MARGIN = 16;
  u64_t candidates[$];
  u64_t no_gain[$];
  bit poisoned[u64_t];
  bit fill_fails[u64_t];
  bit reclaim_running;
  u64_t reclaims;

  function automatic void reclaim_clear();
    ref_model::reclaim_clear();
  endfunction

  // write lines that a test makes fail: the merge read of a partial write, or the fill of its
  // page, gets an error, so the line is counted as written but never placed and keeps its data
  typedef enum int {
    REFUSE_MERGE_READ = 1,
    REFUSE_FILL = 2
  } refusal_e;
  refusal_e refused[u64_t];

  function automatic void clear(input u64_t lines);
    ref_model::clear(lines);
  endfunction

  function automatic bit in_range(input u64_t line);
    return ref_model::in_range(line);
  endfunction

  function automatic line_t read_line(input u64_t line);
    return ref_model::read_line(line);
  endfunction

  function automatic bit known(input u64_t line);
    return ref_model::known(line);
  endfunction

  function automatic line_t merge(input line_t old_data, input line_t new_data,
                                  input strb_t strb);
    return ref_model::merge(old_data, new_data, strb);
  endfunction

  // a write line takes effect at its W handshake
  function automatic void write_line(input u64_t line, input line_t data, input strb_t strb);
    ref_model::write_line(line, data, strb);
  endfunction

  function automatic bit is_multi(input u64_t line);
    return ref_model::is_multi(line);
  endfunction

  // every value a read accepted now may return
  function automatic void acceptable(input u64_t line, ref line_t values[$]);
    ref_model::acceptable(line, values);
  endfunction

  function automatic int unsigned writes_of(input u64_t line);
    return ref_model::writes_of(line);
  endfunction

  // a read that saw one of several values settles the line when nothing changed it since
  function automatic void settle(input u64_t line, input line_t data, input int unsigned writes);
    ref_model::settle(line, data, writes);
  endfunction

  // A read accepted while a command of its page is pending may be ordered before the command,
  // so the value it returns says nothing of the line after the command's end.
  function automatic bit command_pending(input u64_t page);
    return ref_model::command_pending(page);
  endfunction

  // a zero-page or discard command takes effect at some cycle between GO and its end
  function automatic void command_start(input u64_t page);
    ref_model::command_start(page);
  endfunction

  function automatic void command_end(input u64_t page);
    ref_model::command_end(page);
  endfunction

  // a rejected zero-page or discard command touches no page; valid while no write to the page
  // was accepted after its GO
  function automatic void command_refused(input u64_t page);
    ref_model::command_refused(page);
  endfunction

  function automatic void mark_uncertain(input u64_t line);
    ref_model::mark_uncertain(line);
  endfunction

  // zero-page and discard take effect at their acceptance
  function automatic void zero_page(input u64_t page);
    ref_model::zero_page(page);
  endfunction

  function automatic int unsigned size_of(input line_t data);
    return ref_model::size_of(data);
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
    return ref_model::to_entry(beat);
  endfunction

  function automatic int unsigned packed_slot_size(input imc_entry_t entry, input int unsigned i);
    return ref_model::packed_slot_size(entry, i);
  endfunction

  // start cursor of every line of a packed page, and the page's data blocks
  function automatic void packed_layout(input imc_entry_t entry, output int unsigned start[64],
                                        output int unsigned data_blocks);
    ref_model::packed_layout(entry, start, data_blocks);
  endfunction

  function automatic slot_t line_slot(input imc_entry_t entry, input int unsigned i);
    return ref_model::line_slot(entry, i);
  endfunction

  // structural rules of one entry; returns an empty string when it holds
  function automatic string entry_problem(input imc_entry_t entry);
    return ref_model::entry_problem(entry);
  endfunction

  // machine address of block b of a page
  function automatic u64_t block_addr(input imc_entry_t entry, input int unsigned blk);
    return ref_model::block_addr(entry, blk);
  endfunction

  // placement of serialized writes: the entry each page should hold
  function automatic void placement_start(input u64_t pool, input u64_t low, input u64_t crit,
                                          input int unsigned threshold, input int unsigned slack);
    ref_model::placement_start(pool, low, crit, threshold, slack);
  endfunction

  // chunks of a poisoned page that was zeroed stay allocated and are counted lost
  function automatic u64_t free_chunks();
    return ref_model::free_chunks();
  endfunction

  // reclaim turns on in the cycle the pool becomes low, also in the dip of a repack that takes
  // its new chunks before it frees the old ones
  function automatic void note_level(input u64_t lowest);
    ref_model::note_level(lowest);
  endfunction

  function automatic int unsigned held_chunks(input imc_entry_t entry);
    return ref_model::held_chunks(entry);
  endfunction

  function automatic u64_t mapped_pages();
    return ref_model::mapped_pages();
  endfunction

  function automatic page_state_t page_state(input u64_t page);
    return ref_model::page_state(page);
  endfunction

  function automatic int unsigned inflated_lines(input imc_entry_t entry);
    return ref_model::inflated_lines(entry);
  endfunction

  function automatic int unsigned data_blocks_of(input imc_entry_t entry);
    return ref_model::data_blocks_of(entry);
  endfunction

  // takes a chunk for block blk; returns 0 when the pool is critical and none may be taken
  function automatic bit take_chunk(ref imc_entry_t entry, input int unsigned blk);
    return ref_model::take_chunk(entry, blk);
  endfunction

  // write placement rules 1 to 6 for a line of n buckets
  function automatic place_e place(input u64_t page, input int unsigned i, input int unsigned n);
    return ref_model::place(page, i, n);
  endfunction

  typedef struct {
    bit stored;
    bit raw;
    int unsigned start;
    int unsigned size;
  } place_slot_t;

  // where line i of an entry is stored, as a bucket cursor over blocks 0 to 63
  function automatic place_slot_t slot_of(input imc_entry_t entry, input int unsigned i);
    return ref_model::slot_of(entry, i);
  endfunction

  // a repack of one page; tight for a repack command, growth otherwise
  function automatic bit repack_page(input u64_t page, input bit tight);
    return ref_model::repack_page(page, tight);
  endfunction

  // queued repacks, in page order, as they run once the block is quiet
  function automatic int unsigned run_queued();
    return ref_model::run_queued();
  endfunction

  // writes that waited at the critical watermark, placed once it clears
  function automatic int unsigned retry_waiting();
    return ref_model::retry_waiting();
  endfunction

  function automatic bit repack_queued();
    return ref_model::repack_queued();
  endfunction

  // a zero-page or discard command frees every chunk of the page, or counts them lost when the
  // entry is poisoned
  function automatic void place_zero_page(input u64_t page);
    ref_model::place_zero_page(page);
  endfunction

  // reclaim

  // an inflated line, a dead slot, or a held chunk in which no line has a slot
  function automatic bit reclaim_candidate(input imc_entry_t entry);
    return ref_model::reclaim_candidate(entry);
  endfunction

  function automatic bit in_list(input u64_t list[$], input u64_t page);
    return ref_model::in_list(list, page);
  endfunction

  function automatic void forget_no_gain(input u64_t page);
    ref_model::forget_no_gain(page);
  endfunction

  function automatic void remember_no_gain(input u64_t page);
    ref_model::remember_no_gain(page);
  endfunction

  // a placed host write adds its page to the table, replacing the oldest when full
  function automatic void note_placed(input u64_t page);
    ref_model::note_placed(page);
  endfunction

  // the entry of a page read as poisoned from here on (mode 7 in its stored entry)
  function automatic void poison_page(input u64_t page);
    ref_model::poison_page(page);
  endfunction

  // model state that a skipped repack leaves as it was
  typedef struct {
    page_state_t state;
    bit existed;
    u64_t alloc;
    u64_t freed;
    u64_t next;
    u64_t repacks;
    u64_t writes;
    u64_t no_gain[$];
    bit running;
  } snapshot_t;

  function automatic snapshot_t snapshot(input u64_t page);
    return ref_model::snapshot(page);
  endfunction

  function automatic void restore(input u64_t page, input snapshot_t saved);
    ref_model::restore(page, saved);
  endfunction

  // a repack command's tight repack, skipped when it takes no new chunk and frees none
  function automatic bit command_repack(input u64_t page);
    return ref_model::command_repack(page);
  endfunction

  // a repack whose read met a failed fill of the page's entry ends with the page as it was and
  // nothing taken or freed; the attempt counts as an abort and is not started again
  function automatic void repack_fill_failed(input u64_t page);
    ref_model::repack_fill_failed(page);
  endfunction

  // a tight repack whose write fails takes the new chunks of its layout, frees them again and
  // leaves the page as it was; returns the blocks it would have written
  function automatic int unsigned tight_repack_write_failed(input u64_t page);
    return ref_model::tight_repack_write_failed(page);
  endfunction

  // one reclaim: a tight repack that aborts on a poisoned entry or a failed fill, and is skipped
  // when its layout needs at least as many chunks as the page holds; a skipped page, or one whose
  // fill failed, is remembered as one that gave nothing back
  function automatic bit reclaim_page(input u64_t page);
    return ref_model::reclaim_page(page);
  endfunction

  // reclaim is on from the pool becoming low until FREE_COUNT reaches LOW_WM + 16, and takes the
  // oldest candidate whenever an engine is free
  function automatic int unsigned run_reclaims();
    return ref_model::run_reclaims();
  endfunction

  // the oldest candidate taken now, for a test that has seen the block start its reclaim
  function automatic void start_reclaim();
    ref_model::start_reclaim();
  endfunction

  function automatic bit reclaim_due();
    return ref_model::reclaim_due();
  endfunction

  // the model's steps as static methods, so a simulator that copies package functions into
  // their callers copies only the forwarders above
  class ref_model;

    static function void reclaim_clear();
      candidates.delete();
      no_gain.delete();
      poisoned.delete();
      fill_fails.delete();
      reclaim_running = 0;
    endfunction

    static function void clear(input u64_t lines);
      refused.delete();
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
      placement_on = 0;
      pages.delete();
      waiting.delete();
      reclaim_clear();
    endfunction

    static function bit in_range(input u64_t line);
      return line < host_lines;
    endfunction

    static function line_t read_line(input u64_t line);
      if (golden.exists(line)) begin
        return golden[line];
      end
      return '0;
    endfunction

    // a zero line is kept as an absent key, which read_line returns as zero
    static function void store_line(input u64_t line, input line_t value);
      if (value == '0) begin
        golden.delete(line);
      end else begin
        golden[line] = value;
      end
    endfunction

    static function bit known(input u64_t line);
      return !uncertain.exists(line);
    endfunction

    static function line_t merge(input line_t old_data, input line_t new_data,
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

    static function void write_line(input u64_t line, input line_t data, input strb_t strb);
      line_t merged;
      imc_ref_codec_pkg::ref_comp_t comp;
      lines_written++;
      if (strb != '1) begin
        partial_lines++;
      end
      if (strb == '0) begin
        return;
      end
      if (refused.exists(line)) begin
        if (placement_on && refused[line] == REFUSE_MERGE_READ) begin
          rmw_reads++;
        end
        refused.delete(line);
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
      if (placement_on) begin
        place_e rule;
        page_state_t state;
        state = page_state(line / LINES_PER_PAGE);
        if (strb != '1 && state.entry.code[line%LINES_PER_PAGE] != 0 &&
            !state.buffered[line%LINES_PER_PAGE]) begin
          rmw_reads++;
        end
        rule = place(line / LINES_PER_PAGE, int'(line % LINES_PER_PAGE), int'(comp.size));
        if (rule == RULE_WAIT) begin
          waiting.push_back(line);
        end else if (rule != RULE_ZERO && rule != RULE_DEFER) begin
          host_pool_writes++;
        end
        if (rule != RULE_WAIT) begin
          note_placed(line / LINES_PER_PAGE);
        end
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
      store_line(line, merged);
    endfunction

    static function bit command_pending(input u64_t page);
      return cmd_pending.exists(page);
    endfunction

    static function bit is_multi(input u64_t line);
      return alts.exists(line) || cmd_pending.exists(line / LINES_PER_PAGE);
    endfunction

    static function void acceptable(input u64_t line, ref line_t values[$]);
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

    static function int unsigned writes_of(input u64_t line);
      return write_count.exists(line) ? write_count[line] : 0;
    endfunction

    static function void settle(input u64_t line, input line_t data, input int unsigned writes);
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
      store_line(line, data);
    endfunction

    static function void command_start(input u64_t page);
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

    static function void command_end(input u64_t page);
      line_set entry;
      line_set old;
      u64_t line;
      if (!cmd_pending.exists(page)) begin
        return;
      end
      cmd_pending.delete(page);
      if (placement_on) begin
        place_zero_page(page);
      end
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
          store_line(line, entry.value[0]);
        end else begin
          alts[line] = entry;
        end
      end
    endfunction

    static function void command_refused(input u64_t page);
      if (!cmd_pending.exists(page)) begin
        return;
      end
      cmd_pending.delete(page);
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        alts.delete(page * LINES_PER_PAGE + i);
      end
      page_commands--;
    endfunction

    static function void mark_uncertain(input u64_t line);
      uncertain[line] = 1'b1;
    endfunction

    static function void zero_page(input u64_t page);
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        golden.delete(page * LINES_PER_PAGE + i);
        uncertain.delete(page * LINES_PER_PAGE + i);
      end
      page_commands++;
    endfunction

    static function int unsigned size_of(input line_t data);
      return int'(imc_ref_codec_pkg::line_size(data));
    endfunction

    static function imc_entry_t to_entry(input line_t beat);
      return imc_entry_t'(beat);
    endfunction

    static function int unsigned packed_slot_size(input imc_entry_t entry, input int unsigned i);
      /* verilator no_inline_task */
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

    static function void packed_layout(input imc_entry_t entry, output int unsigned start[64],
                                          output int unsigned data_blocks);
      /* verilator no_inline_task */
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

    static function slot_t line_slot(input imc_entry_t entry, input int unsigned i);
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

    static function string entry_problem(input imc_entry_t entry);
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

    static function u64_t block_addr(input imc_entry_t entry, input int unsigned blk);
      return {entry.chunk[blk/8], 3'(blk % 8), 6'b0};
    endfunction

    static function void placement_start(input u64_t pool, input u64_t low, input u64_t crit,
                                            input int unsigned threshold, input int unsigned slack);
      placement_on = 1;
      pages.delete();
      growth_history.delete();
      next_chunk = 1;
      pool_size = pool;
      low_mark = low;
      crit_mark = crit;
      infl_threshold = threshold;
      mode_slack = slack;
      chunks_alloc = 0;
      chunks_freed = 0;
      inflations = 0;
      deferrals = 0;
      repacks = 0;
      rmw_reads = 0;
      host_pool_writes = 0;
      repack_writes = 0;
      repack_aborts = 0;
      lost_chunks = 0;
      reclaims = 0;
      reclaim_clear();
      for (int r = 0; r < 8; r++) begin
        placed[r] = 0;
      end
    endfunction

    static function u64_t free_chunks();
      return pool_size - (chunks_alloc - chunks_freed);
    endfunction

    static function void note_level(input u64_t lowest);
      if (lowest < low_mark) begin
        reclaim_running = 1;
      end
    endfunction

    static function int unsigned held_chunks(input imc_entry_t entry);
      int unsigned count;
      count = 0;
      for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
        if (entry.chunk[c] != 0) begin
          count++;
        end
      end
      return count;
    endfunction

    static function u64_t mapped_pages();
      u64_t count;
      count = 0;
      foreach (pages[p]) begin
        for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
          if (pages[p].entry.chunk[c] != 0) begin
            count++;
            break;
          end
        end
      end
      return count;
    endfunction

    static function page_state_t page_state(input u64_t page);
      page_state_t state;
      if (pages.exists(page)) begin
        return pages[page];
      end
      state.entry = '0;
      state.buffered = '0;
      state.queued = 0;
      return state;
    endfunction

    static function int unsigned inflated_lines(input imc_entry_t entry);
      /* verilator no_inline_task */
      int unsigned count;
      count = 0;
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        if (entry.code[i] >= 9) begin
          count++;
        end
      end
      return count;
    endfunction

    static function int unsigned data_blocks_of(input imc_entry_t entry);
      int unsigned start[64];
      int unsigned blocks;
      if (mode_uniform(entry.mode)) begin
        return 8 * int'(uniform_buckets(entry.mode));
      end
      packed_layout(entry, start, blocks);
      return blocks;
    endfunction

    static function bit take_chunk(ref imc_entry_t entry, input int unsigned blk);
      if (entry.chunk[blk/8] != 0) begin
        return 1;
      end
      if (free_chunks() <= crit_mark) begin
        return 0;
      end
      entry.chunk[blk/8] = PTR_W'(next_chunk);
      next_chunk++;
      chunks_alloc++;
      note_level(free_chunks());
      return 1;
    endfunction

    static function place_e place(input u64_t page, input int unsigned i, input int unsigned n);
      page_state_t state;
      imc_entry_t entry;
      int unsigned code;
      int unsigned b;
      int unsigned slot;
      int unsigned start[64];
      int unsigned blocks;
      int unsigned q;
      bit uniform;
      bit raw_slot;
      bit later_in_block;
      bit later_any;
      bit fits;
      place_e rule;
      state = page_state(page);
      entry = state.entry;
      if (state.buffered[i]) begin
        return RULE_DEFER;
      end
      uniform = mode_uniform(entry.mode);
      b = int'(uniform_buckets(entry.mode));
      code = int'(entry.code[i]);
      rule = RULE_DEFER;

      if (n == 0 && (code == 0 || uniform)) begin
        entry.code[i] = '0;
        rule = RULE_ZERO;
      end else begin
        raw_slot = (code >= 8) || (uniform && b == 8);
        slot = uniform ? b : ((code <= 7) ? code : 0);
        if (raw_slot || n <= slot) begin
          if (uniform && code == 0) begin
            entry.code[i] = CODE_W'(b);
          end
          rule = RULE_IN_PLACE;
        end
      end

      if (rule == RULE_DEFER && !uniform) begin
        packed_layout(entry, start, blocks);
        later_in_block = 0;
        later_any = 0;
        for (int unsigned j = i + 1; j < LINES_PER_PAGE; j++) begin
          if (packed_slot_size(entry, j) > 0) begin
            later_any = 1;
            if (start[j] / 8 == start[i] / 8) begin
              later_in_block = 1;
            end
          end
        end
        if (code >= 1 && code <= 7 && n <= 7 && !later_in_block && (start[i] % 8) + n <= 8) begin
          entry.code[i] = CODE_W'(n);
          rule = RULE_GROWTH;
        end else if (!later_any) begin
          q = 0;
          for (int unsigned j = 0; j < i; j++) begin
            if (packed_slot_size(entry, j) > 0) begin
              q = start[j] + packed_slot_size(entry, j);
            end
          end
          if ((q % 8) + n > 8) begin
            q = 8 * (q / 8 + 1);
          end
          fits = 1;
          for (int unsigned j = 0; j < LINES_PER_PAGE; j++) begin
            if (entry.code[j] >= 9 && 63 - (int'(entry.code[j]) - 9) < (q + n + 7) / 8) begin
              fits = 0;
            end
          end
          if (fits) begin
            if (!take_chunk(entry, q / 8)) begin
              return RULE_WAIT;
            end
            entry.code[i] = CODE_W'(n);
            rule = RULE_APPEND;
          end
        end
      end

      if (rule == RULE_DEFER) begin
        blocks = data_blocks_of(entry);
        for (int unsigned k = 0; k < INFL_BLOCKS; k++) begin
          bit used;
          used = 0;
          for (int unsigned j = 0; j < LINES_PER_PAGE; j++) begin
            if (int'(entry.code[j]) == 9 + k) begin
              used = 1;
            end
          end
          if (!used && 63 - k >= blocks) begin
            if (!take_chunk(entry, 56)) begin
              return RULE_WAIT;
            end
            if (code == 0) begin
              entry.dead[k] = '0;
            end else begin
              entry.dead[k] = DEAD_W'(uniform ? b : packed_slot_size(entry, i));
            end
            entry.code[i] = CODE_W'(9 + k);
            rule = RULE_INFLATE;
            inflations++;
            if (infl_threshold != 0 && inflated_lines(entry) == infl_threshold) begin
              state.queued = 1;
            end
            break;
          end
        end
      end

      if (rule == RULE_DEFER) begin
        state.buffered[i] = 1'b1;
        state.queued = 1;
        deferrals++;
      end
      state.entry = entry;
      pages[page] = state;
      placed[int'(rule)]++;
      return rule;
    endfunction

    static function place_slot_t slot_of(input imc_entry_t entry, input int unsigned i);
      place_slot_t where;
      slot_t slot;
      slot = line_slot(entry, i);
      where.stored = slot.stored;
      where.raw = slot.raw;
      where.start = 8 * slot.block + slot.bucket;
      where.size = slot.size;
      return where;
    endfunction

    static function bit repack_page(input u64_t page, input bit tight);
      page_state_t state;
      imc_entry_t old_entry;
      imc_entry_t packed_entry;
      imc_entry_t uniform_entry;
      imc_entry_t entry;
      place_slot_t old_slot;
      place_slot_t new_slot;
      int unsigned s[64];
      int unsigned start[64];
      int unsigned q;
      int unsigned largest;
      int unsigned b;
      int unsigned packed_chunks;
      int unsigned uniform_chunks;
      int unsigned used_chunks;
      int unsigned last;
      int unsigned data_blocks;
      bit has_zero;
      bit use_uniform;
      bit forced;
      bit keep[8];
      u64_t free_at_start;
      state = page_state(page);
      old_entry = state.entry;
      free_at_start = free_chunks();

      // present sizes, and the packed layout with tight slots
      has_zero = 0;
      largest = 0;
      q = 0;
      for (int unsigned i = 0; i < LINES_PER_PAGE; i++) begin
        s[i] = size_of(read_line(page * LINES_PER_PAGE + i));
        if (s[i] == 0) begin
          has_zero = 1;
        end
        if (s[i] > largest) begin
          largest = s[i];
        end
        start[i] = q;
        if (s[i] > 0) begin
          if ((q % 8) + s[i] > 8) begin
            q = 8 * (q / 8 + 1);
          end
          start[i] = q;
          q += s[i];
        end
      end
      packed_entry = '0;
      for (int unsigned i = 0; i < LINES_PER_PAGE; i++) begin
        packed_entry.code[i] = CODE_W'(s[i]);
      end
      if (!tight) begin
        for (int unsigned blk = 0; blk < 64; blk++) begin
          last = 64;
          for (int unsigned i = 0; i < LINES_PER_PAGE; i++) begin
            if (s[i] > 0 && start[i] / 8 == blk) begin
              last = i;
            end
          end
          if (last < 64) begin
            packed_entry.code[last] = CODE_W'(8 - start[last] % 8);
          end
        end
      end
      packed_chunks = ((q + 7) / 8 + 7) / 8;

      b = (largest <= 1) ? 1 : (largest <= 2) ? 2 : (largest <= 4) ? 4 : 8;
      forced = 0;
      if (!tight) begin
        foreach (growth_history[h]) begin
          if (growth_history[h] == page) begin
            forced = (free_chunks() >= low_mark);
          end
        end
      end
      if (forced) begin
        b = 8;
      end
      uniform_entry = '0;
      uniform_entry.mode = (b == 1) ? MODE_U1 : (b == 2) ? MODE_U2 : (b == 4) ? MODE_U4 : MODE_U8;
      for (int unsigned i = 0; i < LINES_PER_PAGE; i++) begin
        uniform_entry.code[i] = (s[i] == 0) ? CODE_W'(0) : CODE_W'(b);
      end
      uniform_chunks = b;

      // mode choice
      if (tight) begin
        use_uniform = uniform_chunks < packed_chunks;
      end else if (forced) begin
        use_uniform = 1;
      end else if (has_zero) begin
        use_uniform = !(packed_chunks + mode_slack <= uniform_chunks);
      end else begin
        use_uniform = uniform_chunks <= packed_chunks;
      end
      entry = use_uniform ? uniform_entry : packed_entry;
      used_chunks = use_uniform ? uniform_chunks : packed_chunks;

      // a line keeps its place when its slot starts where it did and keeps its stored form; a
      // chunk whose lines all keep their place keeps its pointer
      for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
        keep[c] = (c < int'(used_chunks)) && old_entry.chunk[c] != 0;
      end
      for (int unsigned i = 0; i < LINES_PER_PAGE; i++) begin
        new_slot = slot_of(entry, i);
        if (new_slot.stored && new_slot.start / 64 < used_chunks) begin
          old_slot = slot_of(old_entry, i);
          if (!old_slot.stored || old_slot.raw != new_slot.raw || old_slot.start != new_slot.start ||
              state.buffered[i]) begin
            keep[new_slot.start/64] = 0;
          end
        end
      end
      last_kept = 0;
      last_fresh = 0;
      last_writes = 0;
      data_blocks = data_blocks_of(entry);
      for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
        if (keep[c]) begin
          entry.chunk[c] = old_entry.chunk[c];
          last_kept++;
        end else begin
          if (old_entry.chunk[c] != 0) begin
            chunks_freed++;
          end
          if (c < int'(used_chunks)) begin
            entry.chunk[c] = PTR_W'(next_chunk);
            next_chunk++;
            chunks_alloc++;
            last_fresh++;
            for (int unsigned blk = 8 * c; blk < 8 * c + 8; blk++) begin
              if (blk < data_blocks) begin
                last_writes++;
              end
            end
          end
        end
      end

      if (!tight) begin
        growth_history.push_back(page);
        while (growth_history.size() > 15) begin
          void'(growth_history.pop_front());
        end
      end
      state.entry = entry;
      state.buffered = '0;
      state.queued = 0;
      pages[page] = state;
      repacks++;
      repack_writes += last_writes;
      forget_no_gain(page);
      note_level(free_at_start - last_fresh);
      return 1;
    endfunction

    static function int unsigned run_queued();
      int unsigned count;
      count = 0;
      foreach (pages[p]) begin
        if (pages[p].queued) begin
          void'(repack_page(p, 0));
          count++;
        end
      end
      return count;
    endfunction

    static function int unsigned retry_waiting();
      u64_t still[$];
      int unsigned count;
      count = 0;
      foreach (waiting[w]) begin
        if (place(waiting[w] / LINES_PER_PAGE, int'(waiting[w] % LINES_PER_PAGE),
                  size_of(read_line(waiting[w]))) == RULE_WAIT) begin
          still.push_back(waiting[w]);
        end else begin
          note_placed(waiting[w] / LINES_PER_PAGE);
          count++;
        end
      end
      waiting = still;
      return count;
    endfunction

    static function bit repack_queued();
      foreach (pages[p]) begin
        if (pages[p].queued) begin
          return 1;
        end
      end
      return 0;
    endfunction

    static function void place_zero_page(input u64_t page);
      page_state_t state;
      state = page_state(page);
      for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
        if (state.entry.chunk[c] != 0) begin
          if (poisoned.exists(page)) begin
            lost_chunks++;
          end else begin
            chunks_freed++;
          end
        end
      end
      pages.delete(page);
      poisoned.delete(page);
      forget_no_gain(page);
    endfunction

    static function bit reclaim_candidate(input imc_entry_t entry);
      bit used[8];
      place_slot_t slot;
      int unsigned blocks;
      if (mode_poisoned(entry.mode)) begin
        return 0;
      end
      if (entry.dead != '0 || inflated_lines(entry) != 0) begin
        return 1;
      end
      for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
        used[c] = 0;
      end
      if (mode_uniform(entry.mode)) begin
        for (int unsigned i = 0; i < LINES_PER_PAGE; i++) begin
          slot = slot_of(entry, i);
          if (slot.stored) begin
            used[slot.start/64] = 1;
          end
        end
      end else begin
        blocks = data_blocks_of(entry);
        for (int unsigned blk = 0; blk < blocks; blk++) begin
          used[blk/8] = 1;
        end
      end
      for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
        if (entry.chunk[c] != 0 && !used[c]) begin
          return 1;
        end
      end
      return 0;
    endfunction

    static function bit in_list(input u64_t list[$], input u64_t page);
      foreach (list[i]) begin
        if (list[i] == page) begin
          return 1;
        end
      end
      return 0;
    endfunction

    static function void forget_no_gain(input u64_t page);
      for (int i = no_gain.size() - 1; i >= 0; i--) begin
        if (no_gain[i] == page) begin
          no_gain.delete(i);
        end
      end
    endfunction

    static function void remember_no_gain(input u64_t page);
      if (no_gain.size() == RECLAIM_TABLE) begin
        void'(no_gain.pop_front());
      end
      no_gain.push_back(page);
    endfunction

    static function void note_placed(input u64_t page);
      if (poisoned.exists(page) || in_list(no_gain, page) || in_list(candidates, page) ||
          !reclaim_candidate(page_state(page).entry)) begin
        return;
      end
      if (candidates.size() == RECLAIM_TABLE) begin
        void'(candidates.pop_front());
      end
      candidates.push_back(page);
    endfunction

    static function void poison_page(input u64_t page);
      poisoned[page] = 1;
    endfunction

    static function snapshot_t snapshot(input u64_t page);
      snapshot_t saved;
      saved.state = page_state(page);
      saved.existed = pages.exists(page);
      saved.alloc = chunks_alloc;
      saved.freed = chunks_freed;
      saved.next = next_chunk;
      saved.repacks = repacks;
      saved.writes = repack_writes;
      saved.no_gain = no_gain;
      saved.running = reclaim_running;
      return saved;
    endfunction

    static function void restore(input u64_t page, input snapshot_t saved);
      if (saved.existed) begin
        pages[page] = saved.state;
      end else begin
        pages.delete(page);
      end
      chunks_alloc = saved.alloc;
      chunks_freed = saved.freed;
      next_chunk = saved.next;
      repacks = saved.repacks;
      repack_writes = saved.writes;
      no_gain = saved.no_gain;
      reclaim_running = saved.running;
    endfunction

    static function bit command_repack(input u64_t page);
      snapshot_t saved;
      saved = snapshot(page);
      void'(repack_page(page, 1));
      if (chunks_alloc == saved.alloc && chunks_freed == saved.freed) begin
        restore(page, saved);
        return 0;
      end
      return 1;
    endfunction

    static function void repack_fill_failed(input u64_t page);
      repack_aborts++;
    endfunction

    static function int unsigned tight_repack_write_failed(input u64_t page);
      snapshot_t saved;
      int unsigned fresh;
      int unsigned writes;
      saved = snapshot(page);
      void'(repack_page(page, 1));
      fresh = last_fresh;
      writes = last_writes;
      restore(page, saved);
      chunks_alloc += fresh;
      chunks_freed += fresh;
      repack_aborts++;
      return writes;
    endfunction

    static function bit reclaim_page(input u64_t page);
      snapshot_t saved;
      if (poisoned.exists(page)) begin
        repack_aborts++;
        return 0;
      end
      if (fill_fails.exists(page)) begin
        repack_aborts++;
        remember_no_gain(page);
        return 0;
      end
      saved = snapshot(page);
      void'(repack_page(page, 1));
      if (held_chunks(pages[page].entry) >= held_chunks(saved.state.entry)) begin
        restore(page, saved);
        remember_no_gain(page);
        return 0;
      end
      reclaims++;
      return 1;
    endfunction

    static function int unsigned run_reclaims();
      int unsigned count;
      count = 0;
      if (free_chunks() < low_mark) begin
        reclaim_running = 1;
      end
      while (reclaim_running) begin
        if (free_chunks() >= low_mark + RECLAIM_MARGIN) begin
          reclaim_running = 0;
        end else if (candidates.size() == 0) begin
          break;
        end else begin
          void'(reclaim_page(candidates.pop_front()));
          count++;
        end
      end
      return count;
    endfunction

    static function void start_reclaim();
      reclaim_running = 1;
      if (candidates.size() != 0) begin
        void'(reclaim_page(candidates.pop_front()));
      end
    endfunction

    static function bit reclaim_due();
      return (reclaim_running || free_chunks() < low_mark) && candidates.size() != 0;
    endfunction
  endclass

endpackage

package tb_meta_pkg;
  import imc_pkg::*;

  // fold of an entry that stands for its cursors
  function automatic imc_cursors_t scan(input imc_entry_t e);
    logic [$bits(imc_cursors_t)-1:0] c;
    logic [$bits(imc_entry_t)-1:0] bits;
    c = '0;
    bits = e;
    for (int i = 0; i < $bits(imc_entry_t); i++) begin
      c[i % $bits(imc_cursors_t)] ^= bits[i];
    end
    return imc_cursors_t'(c);
  endfunction

  // digest of an entry, returned as the block of a read
  function automatic logic [BLOCK_W-1:0] digest(input imc_entry_t e);
    logic [31:0] d;
    logic [$bits(imc_entry_t)-1:0] bits;
    d = 32'h1234_5678;
    bits = e;
    for (int k = 0; k < $bits(imc_entry_t) / 32; k++) begin
      d = {d[30:0], d[31]} ^ bits[k*32 +: 32] ^ 32'(k);
    end
    return BLOCK_W'(d);
  endfunction

  // a write sets the line's code and bumps the chunk of its group
  function automatic imc_entry_t apply_write(input imc_entry_t e, input logic [LINE_IDX_W-1:0] line,
                                             input logic [SIZE_W-1:0] size);
    imc_entry_t r;
    r = e;
    r.code[line] = size;
    r.chunk[line[5:3]] = r.chunk[line[5:3]] + 1'b1;
    return r;
  endfunction

  // a write that fits its slot, or a zero line in a zero slot, leaves the entry as it is
  function automatic bit write_keeps(input imc_entry_t e, input logic [LINE_IDX_W-1:0] line,
                                     input logic [SIZE_W-1:0] size);
    return (size == '0) ? (e.code[line] == '0) : (CODE_W'(size) <= e.code[line]);
  endfunction

  function automatic imc_entry_t write_result(input imc_entry_t e, input logic [LINE_IDX_W-1:0] line,
                                              input logic [SIZE_W-1:0] size);
    return write_keeps(e, line, size) ? e : apply_write(e, line, size);
  endfunction

  // contents of the table in memory before any writeback
  function automatic imc_entry_t initial_entry(input logic [PAGE_W-1:0] page);
    logic [$bits(imc_entry_t)-1:0] bits;
    logic [31:0] x;
    imc_entry_t r;
    x = 32'(page) * 32'h9E37_79B9 + 32'h7F4A_7C15;
    for (int k = 0; k < $bits(imc_entry_t) / 32; k++) begin
      x = x ^ (x << 13);
      x = x ^ (x >> 17);
      x = x ^ (x << 5);
      bits[k*32 +: 32] = x;
    end
    r = imc_entry_t'(bits);
    r.mode = MODE_PACKED;
    return r;
  endfunction

endpackage

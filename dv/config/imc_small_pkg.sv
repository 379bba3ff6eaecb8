package imc_small_pkg;

  // fewer trackers, queues and buffers than the reference configuration, to bring out
  // widths and levels that only hold at the reference sizes
  localparam imc_pkg::imc_cfg_t SMALL_CFG = '{
    host_addr_w:      39,
    mem_addr_w:       38,
    axi_id_w:         8,
    read_trackers:    48,
    write_trackers:   16,
    meta_banks:       4,
    meta_sets:        128,
    meta_ways:        8,
    meta_entries:     1024,
    mshrs:            8,
    update_buffer:    2,
    writeback_buffer: 4,
    realloc_entries:  8,
    repack_engines:   1,
    ptr_cache:        64,
    ptr_burst:        16,
    mem_outstanding:  256,
    mem_read_queue:   8,
    mem_write_queue:  16,
    local_queue:      8,
    local_read_queue: 32,
    comp_stages:      4,
    decomp_stages:    4,
    layout_stages:    2,
    scan_stages:      3
  };

endpackage

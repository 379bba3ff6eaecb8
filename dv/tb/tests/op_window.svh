  // metadata op figures of a window, from the probe's op-port totals and the counters
  function automatic void report_ops(input string window, input imc_probe_pkg::op_totals_t ops_start,
                                     input counters_t at_start, input counters_t at_end);
    imc_probe_pkg::op_totals_t ops_end;
    longint unsigned txns;
    longint unsigned lines;
    ops_end = imc_probe_pkg::totals;
    txns = counter_delta(at_start, at_end, "STAT_HOST_RD_TXNS") +
           counter_delta(at_start, at_end, "STAT_HOST_WR_TXNS");
    lines = counter_delta(at_start, at_end, "STAT_HOST_RD_LINES") +
            counter_delta(at_start, at_end, "STAT_HOST_WR_LINES");
    report_share({window, "_retries_per_txn"},
                 ops_end.answers[ANS_RETRY] - ops_start.answers[ANS_RETRY], txns);
    report_share({window, "_waits_per_txn"},
                 ops_end.answers[imc_probe_pkg::ANSWER_FULL] -
                 ops_start.answers[imc_probe_pkg::ANSWER_FULL], txns);
    report_share({window, "_meta_fills_per_txn"}, counter_delta(at_start, at_end, "STAT_META_FILLS"),
                 txns);
    report_share({window, "_ops_per_line"}, ops_end.ops - ops_start.ops, lines);
    $display("COUNT %s retry_with_every_mshr_busy %0d", window,
             ops_end.retry_all_busy - ops_start.retry_all_busy);
    $display("COUNT %s every_mshr_busy_cycles %0d", window,
             ops_end.all_busy_cycles - ops_start.all_busy_cycles);
  endfunction

task automatic test_stats();
  traffic_t t;
  dram.clear_counters();
  t = default_traffic();
  t.pages = 128;
  t.bad_pct = 3;
  t.oob_pct = 2;
  traffic(t, txns);
  wait_quiet(2000);
  check_stats(0);
  stats_bounds();
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  meta_walk(1);
  check_stats(1);
  stats_bounds();
endtask

// counters that depend on timing, against the bounds the traffic sets
task automatic stats_bounds();
  longint unsigned value[string];
  string names[$];
  logic [31:0] setting;
  longint unsigned threshold;
  longint unsigned ops;
  names = '{"STAT_HOST_RD_LINES", "STAT_HOST_WR_LINES", "STAT_PARTIAL_WRITES", "STAT_FWD_READS",
            "STAT_INFLATIONS", "STAT_DEFERRALS", "STAT_REPACKS", "STAT_REPACK_ABORTS",
            "STAT_META_HITS", "STAT_META_MISSES", "STAT_META_FILLS", "STAT_META_WRITEBACKS",
            "STAT_XB_META_FILL", "STAT_XB_META_WB", "STAT_XB_RMW_READ", "STAT_XB_REPACK_RD",
            "STAT_XB_REPACK_WR", "STAT_COMP_LINES"};
  foreach (names[i]) begin
    read_stat(names[i], value[names[i]]);
  end
  apb_read("REPACK", setting);
  threshold = longint'(setting & rv("REPACK_INFL_THRESHOLD"));

  // reads from pending writes, and placements by inflation or deferral, come from counted lines
  check(value["STAT_FWD_READS"] <= value["STAT_HOST_RD_LINES"],
        $sformatf("FWD_READS %0d within %0d read lines", value["STAT_FWD_READS"],
                  value["STAT_HOST_RD_LINES"]));
  check(value["STAT_INFLATIONS"] + value["STAT_DEFERRALS"] <= value["STAT_HOST_WR_LINES"],
        $sformatf("INFLATIONS %0d + DEFERRALS %0d within %0d write lines",
                  value["STAT_INFLATIONS"], value["STAT_DEFERRALS"], value["STAT_HOST_WR_LINES"]));

  // with no command and no error, every repack follows a deferral or a threshold crossing
  check(value["STAT_REPACKS"] <= value["STAT_DEFERRALS"] +
                                 ((threshold == 0) ? 0 : value["STAT_INFLATIONS"] / threshold),
        $sformatf("REPACKS %0d within %0d deferrals and %0d inflations", value["STAT_REPACKS"],
                  value["STAT_DEFERRALS"], value["STAT_INFLATIONS"]));
  check(value["STAT_REPACK_ABORTS"] == 0,
        $sformatf("REPACK_ABORTS %0d with a full pool", value["STAT_REPACK_ABORTS"]));

  // every fill and writeback is at least one beat
  check(value["STAT_META_FILLS"] <= value["STAT_XB_META_FILL"],
        $sformatf("META_FILLS %0d, metadata read beats %0d", value["STAT_META_FILLS"],
                  value["STAT_XB_META_FILL"]));
  check(value["STAT_META_WRITEBACKS"] <= value["STAT_XB_META_WB"],
        $sformatf("META_WRITEBACKS %0d, metadata write beats %0d", value["STAT_META_WRITEBACKS"],
                  value["STAT_XB_META_WB"]));
  // the traffic writes no line without a strobe, so every counted write line is an op
  ops = value["STAT_HOST_RD_LINES"] - value["STAT_FWD_READS"] + value["STAT_HOST_WR_LINES"];
  check(value["STAT_META_HITS"] >= ops,
        $sformatf("META_HITS %0d, at least one for each of %0d ops", value["STAT_META_HITS"],
                  ops));

  // pool beats are host lines, partial-write reads and repack beats, and nothing else
  check(value["STAT_XB_RMW_READ"] <= value["STAT_PARTIAL_WRITES"],
        $sformatf("XB_RMW_READ %0d within %0d partial writes", value["STAT_XB_RMW_READ"],
                  value["STAT_PARTIAL_WRITES"]));
  check(value["STAT_XB_RMW_READ"] + value["STAT_XB_REPACK_RD"] <= dram.rd_beats[REG_POOL] &&
        dram.rd_beats[REG_POOL] <= value["STAT_XB_RMW_READ"] + value["STAT_XB_REPACK_RD"] +
                                    value["STAT_HOST_RD_LINES"],
        $sformatf("pool reads %0d against XB_RMW_READ %0d, XB_REPACK_RD %0d and %0d read lines",
                  dram.rd_beats[REG_POOL], value["STAT_XB_RMW_READ"],
                  value["STAT_XB_REPACK_RD"], value["STAT_HOST_RD_LINES"]));
  check(value["STAT_XB_REPACK_WR"] <= dram.wr_beats[REG_POOL] &&
        dram.wr_beats[REG_POOL] <= value["STAT_XB_REPACK_WR"] + value["STAT_HOST_WR_LINES"],
        $sformatf("pool writes %0d against XB_REPACK_WR %0d and %0d write lines",
                  dram.wr_beats[REG_POOL], value["STAT_XB_REPACK_WR"],
                  value["STAT_HOST_WR_LINES"]));
  check(value["STAT_COMP_LINES"] <= value["STAT_HOST_WR_LINES"], "COMP_LINES within write lines");
endtask

module imc_meta_store
  import imc_pkg::*;
#(
  parameter imc_cfg_t CFG       = IMC_CFG,
  parameter type      entry_t   = imc_entry_t,
  parameter type      cursors_t = imc_cursors_t,
  parameter type      inject_t  = ecc_inject_t
) (
  input  logic                                   clk,
  input  logic                                   rst_n,

  // lookup stage: update buffer by page, then the array read of a hit
  input  logic [PAGE_W-1:0]                      look_page,
  output logic                                   look_hit,
  output entry_t                                 look_entry,
  output cursors_t                               look_cursors,
  input  logic                                   read,
  input  logic [$clog2(CFG.meta_sets)-1:0]       read_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]       read_way,
  input  logic                                   kill,
  input  logic [CFG.meta_ways-1:0]               kill_ways,

  // install: the victim leaves, and its entry is written a cycle later
  input  logic                                   evict,
  input  logic                                   evict_dirty,
  input  logic [$clog2(CFG.meta_sets)-1:0]       evict_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]       evict_way,
  output logic                                   evict_hit,
  output entry_t                                 evict_entry,
  output logic                                   victim_read,
  input  logic                                   install,
  input  logic [$clog2(CFG.meta_sets)-1:0]       install_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]       install_way,
  input  entry_t                                 install_entry,
  input  cursors_t                               install_cursors,

  // changed entries from the layout, and corrected ones
  input  logic                                   update,
  input  logic [$clog2(CFG.meta_sets)-1:0]       update_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]       update_way,
  input  logic [PAGE_W-1:0]                      update_page,
  input  entry_t                                 update_entry,
  input  cursors_t                               update_cursors,
  input  logic                                   repair,
  input  logic [$clog2(CFG.meta_sets)-1:0]       repair_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]       repair_way,
  input  logic [PAGE_W-1:0]                      repair_page,
  input  entry_t                                 repair_entry,
  input  cursors_t                               repair_cursors,
  output logic                                   write_through,
  output logic [$clog2(CFG.update_buffer+1)-1:0] count,

  // array read result, one cycle after the read
  output entry_t                                 rd_raw,
  output entry_t                                 rd_fixed,
  output logic [$bits(entry_t)/64-1:0]           rd_single,
  output logic [$bits(entry_t)/64-1:0]           rd_double,
  output cursors_t                               rd_cursors,

  // error injection
  input  inject_t                                inject,
  input  logic                                   inject_grant,
  output logic                                   array_may_write,
  output logic                                   array_write
);

  localparam int unsigned SET_W  = $clog2(CFG.meta_sets);
  localparam int unsigned WAY_W  = $clog2(CFG.meta_ways);
  localparam int unsigned LINE_W = SET_W + WAY_W;

  // update buffer: layout results first, repairs when the slot is free
  logic              push_valid;
  logic [SET_W-1:0]  push_set;
  logic [WAY_W-1:0]  push_way;
  logic [PAGE_W-1:0] push_page;
  entry_t            push_entry;
  cursors_t          push_cursors;
  logic              push_room;
  logic              drain_ready;
  logic              drain_valid;
  logic [SET_W-1:0]  drain_set;
  logic [WAY_W-1:0]  drain_way;
  entry_t            drain_entry;
  cursors_t          drain_cursors;

  assign push_valid    = (update || repair) && push_room;
  assign push_set      = update ? update_set : repair_set;
  assign push_way      = update ? update_way : repair_way;
  assign push_page     = update ? update_page : repair_page;
  assign push_entry    = update ? update_entry : repair_entry;
  assign push_cursors  = update ? update_cursors : repair_cursors;
  assign write_through = update && !push_room;

  imc_meta_upd #(
    .CFG      (CFG),
    .entry_t  (entry_t),
    .cursors_t(cursors_t)
  ) u_upd (
    .clk          (clk),
    .rst_n        (rst_n),
    .look_page    (look_page),
    .look_hit     (look_hit),
    .look_entry   (look_entry),
    .look_cursors (look_cursors),
    .evict_valid  (evict),
    .evict_set    (evict_set),
    .evict_way    (evict_way),
    .evict_hit    (evict_hit),
    .kill_valid   (kill),
    .kill_set     (read_set),
    .kill_ways    (kill_ways),
    .evict_entry  (evict_entry),
    .push_valid   (push_valid),
    .push_set     (push_set),
    .push_way     (push_way),
    .push_page    (push_page),
    .push_entry   (push_entry),
    .push_cursors (push_cursors),
    .push_room    (push_room),
    .drain_ready  (drain_ready),
    .drain_valid  (drain_valid),
    .drain_set    (drain_set),
    .drain_way    (drain_way),
    .drain_entry  (drain_entry),
    .drain_cursors(drain_cursors),
    .count        (count)
  );

  // array port: write-through, install, victim read, lookup, drain
  logic              en;
  logic              we;
  logic [LINE_W-1:0] addr;
  entry_t            wentry;
  cursors_t          wcursors;

  assign victim_read = evict && evict_dirty && !evict_hit;
  assign drain_ready = drain_valid && !write_through && !victim_read && !install
                       && !(read && !write_through);

  assign en          = write_through || victim_read || install || read || drain_ready;
  assign we          = write_through || install || drain_ready;
  assign array_write = we;

  // a write this cycle is possible; it does not wait for the lookup's read,
  // which decides whether a drain happens, so the injection grant is early
  assign array_may_write = write_through || install || drain_valid;

  always_comb begin
    addr     = {read_set, read_way};
    wentry   = drain_entry;
    wcursors = drain_cursors;
    if (write_through) begin
      addr     = {update_set, update_way};
      wentry   = update_entry;
      wcursors = update_cursors;
    end else if (install) begin
      addr     = {install_set, install_way};
      wentry   = install_entry;
      wcursors = install_cursors;
    end else if (victim_read) begin
      addr = {evict_set, evict_way};
    end else if (drain_ready) begin
      addr = {drain_set, drain_way};
    end
  end

  imc_meta_data #(
    .CFG      (CFG),
    .entry_t  (entry_t),
    .cursors_t(cursors_t),
    .inject_t (inject_t)
  ) u_data (
    .clk         (clk),
    .en          (en),
    .we          (we),
    .addr        (addr),
    .wentry      (wentry),
    .wcursors    (wcursors),
    .inject      (inject),
    .inject_grant(inject_grant),
    .rd_raw      (rd_raw),
    .rd_fixed    (rd_fixed),
    .rd_single   (rd_single),
    .rd_double   (rd_double),
    .rd_cursors  (rd_cursors)
  );

  // checks
  property one_port_use;
    @(posedge clk) disable iff (!rst_n)
      $onehot0({write_through, victim_read, install, read && !write_through, drain_ready});
  endproperty
  property victim_not_pushed;
    @(posedge clk) disable iff (!rst_n)
      evict |-> !(push_valid && push_set == evict_set && push_way == evict_way);
  endproperty
  a_one_port_use:      assert property (one_port_use);
  a_victim_not_pushed: assert property (victim_not_pushed);

endmodule

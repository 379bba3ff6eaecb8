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
  input  logic                                   kill,
  input  logic [$clog2(CFG.meta_sets)-1:0]       kill_set,
  input  logic [CFG.meta_ways-1:0]               kill_ways,

  // array reads: a host op entering (c0), whose read of every way pair
  // starts a cycle later beside its tag compare (c1)
  input  logic                                   read_next,
  input  logic [$clog2(CFG.meta_sets)-1:0]       read_next_set,
  input  logic [CFG.meta_ways-1:0]               read_hit,
  input  logic [$clog2(CFG.meta_ways)-1:0]       read_way,
  output logic                                   read_lost,

  // install: the victim is read in the cycle after its choice (c1), leaves
  // the update buffer a cycle later (c2), and its way is written after that
  input  logic                                   fill_next,
  input  logic                                   victim_next,
  input  logic [$clog2(CFG.meta_sets)-1:0]       victim_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]       victim_way,
  output logic                                   victim_lost,
  output logic                                   victim_read,
  input  logic                                   evict,
  input  logic [$clog2(CFG.meta_sets)-1:0]       evict_set,
  input  logic [$clog2(CFG.meta_ways)-1:0]       evict_way,
  output logic                                   evict_hit,
  output entry_t                                 evict_entry,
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
  output logic                                   repair_taken,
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
  output logic                                   array_write
);

  localparam int unsigned SET_W  = $clog2(CFG.meta_sets);
  localparam int unsigned WAY_W  = $clog2(CFG.meta_ways);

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
  assign repair_taken  = repair && !update && push_room;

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
    .kill_set     (kill_set),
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

  // next cycle's use of the array port, in priority order: a write-through
  // of a changed entry when the update buffer is full, the victim read of an
  // install, the install write, the read of a host op, and a drain of the
  // update buffer. The port is chosen a cycle ahead, so that every array pin
  // but one comes from a register, and a write-through is written a cycle
  // after the layout gives it. Fills and host ops never compete, because a
  // fill keeps host ops out of c0 for the two cycles after it.
  logic              next_look;
  logic              next_victim;
  logic              next_write;
  logic [SET_W-1:0]  next_set;
  logic [WAY_W-1:0]  next_way;
  entry_t            next_entry;
  cursors_t          next_cursors;
  logic              look_now;
  logic              read_lost_q;
  logic              victim_lost_q;

  assign write_through = update && !push_room;
  assign drain_ready   = drain_valid && !write_through && !fill_next && !install && !read_next;

  assign next_look   = read_next && !write_through;
  assign next_victim = victim_next && !write_through && !install;
  assign next_write  = write_through || install || drain_ready;

  always_comb begin
    next_set     = drain_set;
    next_way     = drain_way;
    next_entry   = drain_entry;
    next_cursors = drain_cursors;
    if (write_through) begin
      next_set = update_set;
      next_way = update_way;
    end else if (install) begin
      next_set     = install_set;
      next_way     = install_way;
      next_entry   = install_entry;
      next_cursors = install_cursors;
    end else if (fill_next) begin
      next_set = victim_set;
      next_way = victim_way;
    end else if (read_next) begin
      next_set = read_next_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_lost_q   <= 1'b0;
      victim_lost_q <= 1'b0;
    end else begin
      read_lost_q   <= read_next && write_through;
      victim_lost_q <= victim_next && (write_through || install);
    end
  end

  assign read_lost   = read_lost_q;
  assign victim_lost = victim_lost_q;

  imc_meta_data #(
    .CFG      (CFG),
    .entry_t  (entry_t),
    .cursors_t(cursors_t),
    .inject_t (inject_t)
  ) u_data (
    .clk            (clk),
    .rst_n          (rst_n),
    .next_look      (next_look),
    .next_victim    (next_victim),
    .next_write     (next_write),
    .next_set       (next_set),
    .next_way       (next_way),
    .next_entry     (next_entry),
    .next_cursors   (next_cursors),
    .next_through   (write_through),
    .through_entry  (update_entry),
    .through_cursors(update_cursors),
    .look_hit       (read_hit),
    .look_way       (read_way),
    .look           (look_now),
    .victim         (victim_read),
    .write          (array_write),
    .inject         (inject),
    .inject_grant   (inject_grant),
    .rd_raw         (rd_raw),
    .rd_fixed       (rd_fixed),
    .rd_single      (rd_single),
    .rd_double      (rd_double),
    .rd_cursors     (rd_cursors)
  );

  // checks
  property fill_apart_from_ops;
    @(posedge clk) disable iff (!rst_n) !((fill_next || install) && read_next);
  endproperty
  property fills_apart;
    @(posedge clk) disable iff (!rst_n) !(fill_next && install);
  endproperty
  property install_after_write_through;
    @(posedge clk) disable iff (!rst_n) !(install && write_through);
  endproperty
  property lookup_read_taken;
    @(posedge clk) disable iff (!rst_n) read_lost_q |-> !look_now;
  endproperty
  property victim_not_pushed;
    @(posedge clk) disable iff (!rst_n)
      evict |-> !(push_valid && push_set == evict_set && push_way == evict_way);
  endproperty
  a_fill_apart_from_ops:         assert property (fill_apart_from_ops);
  a_fills_apart:                 assert property (fills_apart);
  a_install_after_write_through: assert property (install_after_write_through);
  a_lookup_read_taken:           assert property (lookup_read_taken);
  a_victim_not_pushed:           assert property (victim_not_pushed);

endmodule

-- messages of one page and one line

const
  NRD: 2;
  NWR: 2;
  NT: 4;          -- trackers 0..1 read, 2..3 write
  NQ: 6;          -- memory port queue, two places kept for pushes made by responses
  NO: 2;          -- outstanding on m_axi
  MAXREQ: 3;      -- host requests and commands accepted in one run
  META: 2;        -- block number of the page entry

type
  trk_t: 0..NT-1;
  val_t: 0..3;    -- 0 zero line, 1 and 2 host data, 3 another page's data
  dblk_t: 0..1;
  blk_t: 0..2;
  seq_t: 0..5;
  loc_t: enum { L_ZERO, L_B0, L_B1, L_RB };
  chunk_t: 0..2;  -- 2 means no chunk held
  ent_t: record
    loc: loc_t;
    chunk: chunk_t;
    side: boolean;  -- another line of the page is deferred into the buffer
  end;
  own_t: enum { O_FREE, O_PAGE, O_OTHER };
  tstate_t: enum { T_FREE, T_WAIT, T_ANS, T_SLEEP_FILL, T_SLEEP_LOCK,
                   T_SLEEP_CHUNK, T_SLEEP_ROOM, T_ORDERED, T_DONE };
  ans_t: enum { A_DONE, A_MISS, A_LOCKED, A_NOCHUNK, A_NOROOM };
  slot_t: enum { B_FREE, B_LINE, B_PAGE };
  kind_t: enum { K_DISCARD, K_REPACK };
  client_t: enum { C_HOST, C_META, C_REPACK, C_OTHER };
  rstate_t: enum { R_IDLE, R_QUEUED, R_READ, R_WRITE };
  ostate_t: enum { X_IDLE, X_WRITE, X_HOLD };

  trk_r: record
    st: tstate_t;
    seq: seq_t;
    ans: ans_t;
    woken: boolean;       -- a wake of the answer's kind came before the answer was seen
    ordered: boolean;     -- read: ordered, write: committed (as the host port knows it)
    dropped: boolean;
    have_data: boolean;
    data: val_t;
    expect: val_t;
  end;

  cmd_r: record
    kind: kind_t;
    st: tstate_t;       -- a repack command waits for its repack in T_ORDERED
    seq: seq_t;
    ans: ans_t;
    woken: boolean;
  end;

  req_r: record
    valid: boolean;
    write: boolean;
    blk: blk_t;
    dval: val_t;
    eval: ent_t;
    client: client_t;
    tag: trk_t;
    read_since: boolean;  -- a read of this block entered after this write
  end;

var
  side_start: boolean;  -- the run starts with another line of the page deferred
  trk: array [trk_t] of trk_r;
  cmd: cmd_r;
  next_seq: seq_t;
  golden: val_t;

  -- metadata cache, one way for the page
  present: boolean;
  entry: ent_t;
  dirty: boolean;
  mshr_busy: boolean;
  locked: boolean;

  -- writeback buffer
  wb_valid: boolean;
  wb_entry: ent_t;
  wb_inflight: boolean;
  wb_sent: ent_t;

  -- reallocation buffer, one slot held by the line or by another line of the page
  rb: slot_t;
  rb_val: val_t;

  -- repack engine
  rp: rstate_t;
  rp_old: loc_t;
  rp_old_chunk: chunk_t;
  rp_new: dblk_t;
  rp_val: val_t;
  rp_side: boolean;
  cmd_rp: boolean;      -- the queued or running repack is the command's

  -- another page that reuses freed chunks
  other: ostate_t;
  other_blk: dblk_t;

  owner: array [dblk_t] of own_t;

  queue: array [0..NQ-1] of req_r;
  outst: array [0..NO-1] of req_r;

  mem_data: array [dblk_t] of val_t;
  mem_meta: ent_t;

-- helpers

function no_ent(): ent_t;
var e: ent_t;
begin
  e.loc := L_ZERO; e.chunk := 2; e.side := false;
  return e;
end;

function is_read(t: trk_t): boolean;
begin
  return t < NRD;
end;

function wval(t: trk_t): val_t;
begin
  return t - NRD + 1;
end;

function loc_blk(l: loc_t): dblk_t;
begin
  if l = L_B0 then return 0; else return 1; endif;
end;

function blk_loc(b: dblk_t): loc_t;
begin
  if b = 0 then return L_B0; else return L_B1; endif;
end;

function is_blk(l: loc_t): boolean;
begin
  return l = L_B0 | l = L_B1;
end;

function accepted(t: trk_t): boolean;
begin
  return trk[t].st != T_FREE;
end;

function older(t: trk_t; s: seq_t): boolean;
begin
  return accepted(t) & trk[t].seq < s;
end;

function cmd_older(s: seq_t): boolean;
begin
  return cmd.st != T_FREE & cmd.seq < s;
end;

function read_settled(t: trk_t): boolean;
begin
  return trk[t].ordered | trk[t].st = T_DONE;
end;

-- youngest write or command older than s: returns NT for the command, NT+1 for none
function youngest_writer(s: seq_t): 0..NT+1;
var best: 0..NT+1; bs: seq_t; found: boolean;
begin
  found := false; best := NT + 1; bs := 0;
  for t: trk_t do
    if !is_read(t) & older(t, s) then
      if !found | trk[t].seq > bs then best := t; bs := trk[t].seq; found := true; endif;
    endif;
  endfor;
  if cmd_older(s) & cmd.kind = K_DISCARD then
    if !found | cmd.seq > bs then best := NT; found := true; endif;
  endif;
  return best;
end;

function writer_settled(w: 0..NT+1): boolean;
begin
  if w = NT + 1 then return true; endif;
  if w = NT then return cmd.st = T_DONE; endif;
  return trk[w].ordered;
end;

function free_block_exists(): boolean;
begin
  return owner[0] = O_FREE | owner[1] = O_FREE;
end;

function pick_free(): dblk_t;
begin
  if owner[0] = O_FREE then return 0; else return 1; endif;
end;

function queue_count(): 0..NQ;
var n: 0..NQ;
begin
  n := 0;
  for i: 0..NQ-1 do if queue[i].valid then n := n + 1; endif; endfor;
  return n;
end;

-- credit for a request that pushes up to n transactions
function room(n: 0..2): boolean;
begin
  return queue_count() + n + 2 <= NQ;
end;

function outst_free(): boolean;
begin
  for i: 0..NO-1 do if !outst[i].valid then return true; endif; endfor;
  return false;
end;

function running(): boolean;
begin
  return rp = R_READ | rp = R_WRITE;
end;

function any_wake_pending(): boolean;
begin
  for t: trk_t do
    if trk[t].st = T_ANS | trk[t].st = T_SLEEP_FILL then return true; endif;
  endfor;
  return cmd.st = T_ANS | cmd.st = T_SLEEP_FILL;
end;

-- memory port enqueue; a write merges only when no read of its block entered since
procedure mem_push(w: boolean; b: blk_t; dv: val_t; ev: ent_t; c: client_t; tg: trk_t);
var done: boolean;
begin
  done := false;
  if w then
    for i: 0..NQ-1 do
      if !done & queue[i].valid & queue[i].write & queue[i].blk = b & !queue[i].read_since
         & queue[i].client = c then
        if b = META then queue[i].eval := ev; else queue[i].dval := dv; endif;
        done := true;
      endif;
    endfor;
  else
    for i: 0..NQ-1 do
      if queue[i].valid & queue[i].write & queue[i].blk = b then queue[i].read_since := true; endif;
    endfor;
  endif;
  if !done then
    assert queue_count() < NQ "memory port queue overflow";
    queue[queue_count()].valid := true;
    queue[queue_count() - 1].write := w;
    queue[queue_count() - 1].blk := b;
    if b = META then queue[queue_count() - 1].eval := ev; else queue[queue_count() - 1].dval := dv; endif;
    queue[queue_count() - 1].client := c;
    queue[queue_count() - 1].tag := tg;
    queue[queue_count() - 1].read_since := false;
  endif;
end;

procedure queue_remove(i: 0..NQ-1);
begin
  for j: 0..NQ-2 do
    if j >= i then queue[j] := queue[j + 1]; endif;
  endfor;
  undefine queue[NQ - 1];
  queue[NQ - 1].valid := false;
end;

function conflict_outstanding(w: boolean; b: blk_t): boolean;
begin
  for i: 0..NO-1 do
    if outst[i].valid & outst[i].blk = b & (w | outst[i].write) then return true; endif;
  endfor;
  return false;
end;

function read_eligible(i: 0..NQ-1): boolean;
begin
  if !queue[i].valid | queue[i].write then return false; endif;
  for j: 0..NQ-1 do
    if j < i & queue[j].valid & queue[j].write & queue[j].blk = queue[i].blk then return false; endif;
  endfor;
  return !conflict_outstanding(false, queue[i].blk);
end;

function write_eligible(i: 0..NQ-1): boolean;
begin
  if !queue[i].valid | !queue[i].write then return false; endif;
  for j: 0..NQ-1 do
    if j < i & queue[j].valid & queue[j].blk = queue[i].blk then return false; endif;
  endfor;
  return !conflict_outstanding(true, queue[i].blk);
end;

function write_urgent(i: 0..NQ-1): boolean;
begin
  for j: 0..NQ-1 do
    if j > i & queue[j].valid & !queue[j].write & queue[j].blk = queue[i].blk then return true; endif;
  endfor;
  return false;
end;

function some_read_eligible(): boolean;
begin
  for i: 0..NQ-1 do if read_eligible(i) then return true; endif; endfor;
  return false;
end;

-- wake broadcast: sleepers replay, and a wake that races an unseen answer is kept
procedure wake(a: ans_t);
var s: tstate_t;
begin
  if a = A_MISS then s := T_SLEEP_FILL;
  elsif a = A_LOCKED then s := T_SLEEP_LOCK;
  elsif a = A_NOROOM then s := T_SLEEP_ROOM;
  else s := T_SLEEP_CHUNK; endif;
  for t: trk_t do
    if trk[t].st = s then trk[t].st := T_WAIT; undefine trk[t].ans; trk[t].woken := false;
    elsif trk[t].st = T_ANS & trk[t].ans = a then trk[t].woken := true; endif;
  endfor;
  if cmd.st = s then cmd.st := T_WAIT; undefine cmd.ans; cmd.woken := false;
  elsif cmd.st = T_ANS & cmd.ans = a then cmd.woken := true; endif;
end;

procedure free_block(b: dblk_t);
begin
  assert owner[b] = O_PAGE "freeing a chunk the page does not own";
  owner[b] := O_FREE;
  wake(A_NOCHUNK);
end;

-- lookup shared by host ops, commands and repack; true when the entry is usable
function lookup(var a: ans_t): boolean;
begin
  if locked then a := A_LOCKED; return false; endif;
  if !present & wb_valid then
    present := true; entry := wb_entry; dirty := true;
  endif;
  if !present then
    if !mshr_busy then
      mshr_busy := true;
      mem_push(false, META, 0, no_ent(), C_META, 0);
    endif;
    a := A_MISS;
    return false;
  endif;
  return true;
end;

procedure answer(t: trk_t; a: ans_t);
begin
  trk[t].st := T_ANS; trk[t].ans := a; trk[t].woken := false;
end;

-- a zero page, or a page whose other line is deferred into the one buffer slot and queued for
-- a repack, with one chunk free; only the second start takes repack commands
ruleset side: boolean do
startstate
begin
  side_start := side;
  for t: trk_t do
    undefine trk[t];
    trk[t].st := T_FREE; trk[t].ordered := false; trk[t].dropped := false;
    trk[t].have_data := false; trk[t].woken := false;
  endfor;
  undefine cmd;
  cmd.st := T_FREE; cmd.woken := false;
  next_seq := 0; golden := 0;
  present := false; undefine entry; dirty := false; mshr_busy := false; locked := false;
  wb_valid := false; undefine wb_entry; wb_inflight := false; undefine wb_sent;
  rb := B_FREE; undefine rb_val;
  rp := R_IDLE; undefine rp_old; undefine rp_old_chunk; undefine rp_new; undefine rp_val;
  undefine rp_side; cmd_rp := false;
  other := X_IDLE; undefine other_blk;
  for b: dblk_t do owner[b] := O_FREE; mem_data[b] := 3; endfor;
  for i: 0..NQ-1 do undefine queue[i]; queue[i].valid := false; endfor;
  for i: 0..NO-1 do undefine outst[i]; outst[i].valid := false; endfor;
  mem_meta := no_ent();
  if side then
    mem_meta.chunk := 0; mem_meta.side := true;
    owner[0] := O_PAGE;
    rb := B_PAGE;
    rp := R_QUEUED;
  endif;
end;
end;

-- host acceptance: a read at AR, a write line at its W beat
ruleset t: trk_t do
  rule "accept"
    trk[t].st = T_FREE & next_seq < MAXREQ
  ==>
    trk[t].st := T_WAIT;
    trk[t].seq := next_seq;
    next_seq := next_seq + 1;
    trk[t].ordered := false;
    if is_read(t) then trk[t].expect := golden; else golden := wval(t); endif;
  end;
end;

rule "accept discard"
  cmd.st = T_FREE & next_seq < MAXREQ
==>
  cmd.kind := K_DISCARD;
  cmd.st := T_WAIT; cmd.seq := next_seq; next_seq := next_seq + 1; golden := 0;
end;

rule "accept repack command"
  side_start & cmd.st = T_FREE & next_seq < MAXREQ
==>
  cmd.kind := K_REPACK;
  cmd.st := T_WAIT; cmd.seq := next_seq; next_seq := next_seq + 1;
end;

-- order chain and issue
ruleset t: trk_t do
  rule "forward"
    is_read(t) & trk[t].st = T_WAIT & youngest_writer(trk[t].seq) < NT
    & !trk[t].ordered
  ==>
    var w: trk_t;
  begin
    w := youngest_writer(trk[t].seq);
    if !trk[w].ordered then
      assert wval(w) = trk[t].expect "forwarded data is not the last write";
      trk[t].st := T_DONE; trk[t].ordered := true;
    endif;
  end;

  rule "issue"
    trk[t].st = T_WAIT & room(2)
  ==>
    var a: ans_t; ok: boolean; blk: dblk_t;
  begin
    ok := true;
    if is_read(t) then
      ok := writer_settled(youngest_writer(trk[t].seq));
      if cmd_older(trk[t].seq) then ok := ok & cmd.st = T_DONE; endif;
    else
      for u: trk_t do
        if older(u, trk[t].seq) then
          if is_read(u) then ok := ok & read_settled(u); else ok := ok & trk[u].ordered; endif;
        endif;
      endfor;
      if cmd_older(trk[t].seq) then ok := ok & cmd.st = T_DONE; endif;
    endif;
    if ok then
      if lookup(a) then
        if is_read(t) then
          if entry.loc = L_ZERO then
            trk[t].have_data := true; trk[t].data := 0; answer(t, A_DONE);
          elsif entry.loc = L_RB then
            assert rb = B_LINE "entry points at a buffer slot the line does not hold";
            trk[t].have_data := true; trk[t].data := rb_val; answer(t, A_DONE);
          else
            mem_push(false, loc_blk(entry.loc), 0, no_ent(), C_HOST, t);
            answer(t, A_DONE);
          endif;
        else
          if entry.loc = L_ZERO then
            if entry.chunk < 2 then
              blk := entry.chunk;
              entry.loc := blk_loc(blk); dirty := true;
              mem_push(true, blk, wval(t), no_ent(), C_HOST, t);
              answer(t, A_DONE);
            elsif free_block_exists() then
              blk := pick_free();
              owner[blk] := O_PAGE;
              entry.loc := blk_loc(blk); entry.chunk := blk; dirty := true;
              mem_push(true, blk, wval(t), no_ent(), C_HOST, t);
              answer(t, A_DONE);
            else
              answer(t, A_NOCHUNK);
            endif;
          elsif entry.loc = L_RB then
            assert rb = B_LINE "entry points at a buffer slot the line does not hold";
            rb_val := wval(t); answer(t, A_DONE);
          else
            mem_push(true, loc_blk(entry.loc), wval(t), no_ent(), C_HOST, t);
            answer(t, A_DONE);
          endif;
        endif;
      else
        answer(t, a);
      endif;
    endif;
  end;

  -- growth that no rule can place: the line goes to the reallocation buffer, or waits for room
  rule "issue deferred write"
    !is_read(t) & trk[t].st = T_WAIT & present & !locked
    & (is_blk(entry.loc) | (entry.loc = L_ZERO & entry.chunk < 2))
  ==>
    var ok: boolean;
  begin
    ok := true;
    for u: trk_t do
      if older(u, trk[t].seq) then
        if is_read(u) then ok := ok & read_settled(u); else ok := ok & trk[u].ordered; endif;
      endif;
    endfor;
    if cmd_older(trk[t].seq) then ok := ok & cmd.st = T_DONE; endif;
    if ok then
      if rb = B_FREE then
        rb := B_LINE; rb_val := wval(t); entry.loc := L_RB; dirty := true;
        if rp = R_IDLE then rp := R_QUEUED; endif;
        answer(t, A_DONE);
      else
        answer(t, A_NOROOM);
      endif;
    endif;
  end;

  -- the host port sees the answer
  rule "answer"
    trk[t].st = T_ANS
  ==>
  begin
    switch trk[t].ans
    case A_DONE:
      trk[t].ordered := true;
      if is_read(t) then
        if trk[t].have_data then
          assert trk[t].data = trk[t].expect "read returned stale data";
          trk[t].st := T_DONE;
        else
          trk[t].st := T_ORDERED;
        endif;
      else
        trk[t].st := T_DONE;
      endif;
      undefine trk[t].ans;
    case A_MISS:
      if trk[t].woken then trk[t].st := T_WAIT; else trk[t].st := T_SLEEP_FILL; endif;
      undefine trk[t].ans;
    case A_LOCKED:
      if trk[t].woken then trk[t].st := T_WAIT; else trk[t].st := T_SLEEP_LOCK; endif;
      undefine trk[t].ans;
    case A_NOCHUNK:
      if trk[t].woken then trk[t].st := T_WAIT; else trk[t].st := T_SLEEP_CHUNK; endif;
      undefine trk[t].ans;
    case A_NOROOM:
      if trk[t].woken then trk[t].st := T_WAIT; else trk[t].st := T_SLEEP_ROOM; endif;
      undefine trk[t].ans;
    endswitch;
    trk[t].woken := false;
  end;
end;

-- a write waits for a chunk or for room, or waits in its line's chain behind one that does
function bound(u: trk_t): boolean;
begin
  if trk[u].st = T_SLEEP_CHUNK | trk[u].st = T_SLEEP_ROOM then return true; endif;
  if trk[u].st != T_WAIT then return false; endif;
  for v: trk_t do
    if !is_read(v) & older(v, trk[u].seq) & (trk[v].st = T_SLEEP_CHUNK | trk[v].st = T_SLEEP_ROOM)
    then return true; endif;
  endfor;
  return false;
end;

-- a write that waits in its line's chain behind another write
function chained(u: trk_t): boolean;
begin
  if trk[u].st != T_WAIT then return false; endif;
  for v: trk_t do
    if !is_read(v) & older(v, trk[u].seq) & !trk[v].ordered then return true; endif;
  endfor;
  return false;
end;

-- older requests that a command may leave behind it
function passable(u: trk_t): boolean;
var w: 0..NT+1;
begin
  if is_read(u) then
    if read_settled(u) then return true; endif;
    w := youngest_writer(trk[u].seq);
    if w >= NT then return false; endif;
    if cmd.kind = K_DISCARD then return bound(w); endif;
    return !trk[w].ordered;
  endif;
  if trk[u].ordered | bound(u) then return true; endif;
  return cmd.kind = K_REPACK & chained(u);
end;

procedure cmd_finish();
begin
  cmd.st := T_DONE; cmd_rp := false;
end;

-- page command: waits for older requests but those it passes; a discard drops the waiting writes
rule "command issue"
  cmd.st = T_WAIT & room(1)
==>
  var ok: boolean; a: ans_t; w: 0..NT+1;
begin
  ok := true;
  for u: trk_t do
    if older(u, cmd.seq) then ok := ok & passable(u); endif;
  endfor;
  if ok & cmd.kind = K_DISCARD then
    for u: trk_t do
      if older(u, cmd.seq) & is_read(u) & !read_settled(u) then
        w := youngest_writer(trk[u].seq);
        assert wval(w) = trk[u].expect "superseded write forwarded wrong data";
        trk[u].st := T_DONE; trk[u].ordered := true;
      endif;
    endfor;
    for u: trk_t do
      if older(u, cmd.seq) & !is_read(u) & !trk[u].ordered then
        trk[u].st := T_DONE; trk[u].ordered := true; trk[u].dropped := true;
      endif;
    endfor;
  endif;
  if ok then
    if lookup(a) then
      if cmd.kind = K_DISCARD then
        if entry.chunk < 2 then free_block(entry.chunk); endif;
        if entry.loc = L_RB | entry.side then
          rb := B_FREE; undefine rb_val;
          wake(A_NOROOM);
        endif;
        if rp = R_QUEUED then rp := R_IDLE; endif;
        entry := no_ent(); dirty := true;
        cmd_finish();
      else
        cmd_rp := true;
        if rp = R_IDLE then rp := R_QUEUED; endif;
        cmd.st := T_ORDERED;
      endif;
    else
      cmd.st := T_ANS; cmd.ans := a; cmd.woken := false;
    endif;
  endif;
end;

rule "command answer"
  cmd.st = T_ANS
==>
begin
  assert cmd.ans = A_MISS | cmd.ans = A_LOCKED "unexpected command answer";
  if cmd.woken then cmd.st := T_WAIT;
  elsif cmd.ans = A_MISS then cmd.st := T_SLEEP_FILL;
  else cmd.st := T_SLEEP_LOCK; endif;
  undefine cmd.ans; cmd.woken := false;
end;

-- repack: lock, read, write a new chunk, swap after OKAY, unlock, free
rule "background repack"
  !side_start & rp = R_IDLE & present & is_blk(entry.loc)
==>
  rp := R_QUEUED;
end;

-- a queued repack that a write waits on for room looks its entry up again
rule "repack fill"
  rp = R_QUEUED & !present & (wb_valid | !mshr_busy) & room(1)
  & exists t: trk_t do trk[t].st = T_SLEEP_ROOM end
==>
  var a: ans_t;
begin
  if lookup(a) then endif;
end;

rule "repack lock"
  rp = R_QUEUED & present & !locked & room(1)
==>
begin
  if entry.loc = L_ZERO & !entry.side then
    rp := R_IDLE;
    if cmd_rp then cmd_finish(); endif;
  elsif !free_block_exists() then
    -- no chunk: the page is unchanged and stays queued, and a command's repack ends
    if cmd_rp then cmd_finish(); endif;
  else
    locked := true;
    rp_old := entry.loc;
    rp_old_chunk := entry.chunk;
    rp_side := entry.side;
    rp_new := pick_free();
    owner[rp_new] := O_PAGE;
    if entry.loc = L_RB then
      rp_val := rb_val;
      rp := R_WRITE;
      mem_push(true, rp_new, rp_val, no_ent(), C_REPACK, 0);
    elsif entry.loc = L_ZERO then
      -- only the other line moves
      rp_val := 0;
      rp := R_WRITE;
      mem_push(true, rp_new, rp_val, no_ent(), C_REPACK, 0);
    else
      rp := R_READ;
      mem_push(false, loc_blk(entry.loc), 0, no_ent(), C_REPACK, 0);
    endif;
  endif;
end;

-- another page takes a free chunk, writes it and frees it again
rule "other page write"
  !side_start & other = X_IDLE & free_block_exists() & room(1)
==>
  other_blk := pick_free();
  owner[other_blk] := O_OTHER;
  other := X_WRITE;
  mem_push(true, other_blk, 3, no_ent(), C_OTHER, 0);
end;

-- other pages may take chunks for good, so that only this page can free one
rule "pool taken"
  free_block_exists()
==>
  owner[pick_free()] := O_OTHER;
end;

rule "other page free"
  other = X_HOLD
==>
  owner[other_blk] := O_FREE;
  undefine other_blk;
  other := X_IDLE;
  wake(A_NOCHUNK);
end;

-- eviction of an idle way; a dirty entry goes to the writeback buffer
rule "evict"
  present & !locked & !cmd_rp & !mshr_busy & !any_wake_pending() & rp != R_READ & rp != R_WRITE & room(1)
==>
begin
  if dirty then
    wb_valid := true;
    wb_entry := entry;
    if !wb_inflight then
      wb_inflight := true; wb_sent := entry;
      mem_push(true, META, 0, entry, C_META, 0);
    endif;
  endif;
  present := false; undefine entry; dirty := false;
end;

-- memory port issue
ruleset i: 0..NQ-1 do
  rule "issue read"
    read_eligible(i) & outst_free()
  ==>
    var k: 0..NO-1; done: boolean;
  begin
    done := false;
    for j: 0..NO-1 do
      if !done & !outst[j].valid then k := j; done := true; endif;
    endfor;
    outst[k] := queue[i];
    queue_remove(i);
  end;

  rule "issue write"
    write_eligible(i) & outst_free() & (write_urgent(i) | !some_read_eligible())
  ==>
    var k: 0..NO-1; done: boolean;
  begin
    done := false;
    for j: 0..NO-1 do
      if !done & !outst[j].valid then k := j; done := true; endif;
    endfor;
    outst[k] := queue[i];
    queue_remove(i);
  end;
end;

-- DRAM answers any outstanding transaction; the client must expect it
ruleset k: 0..NO-1 do
  rule "dram response"
    outst[k].valid
  ==>
    var r: req_r;
  begin
    r := outst[k];
    undefine outst[k];
    outst[k].valid := false;
    if r.write then
      if r.blk = META then mem_meta := r.eval; else mem_data[r.blk] := r.dval; endif;
      switch r.client
      case C_HOST:
      case C_META:
        assert wb_inflight "writeback response with none in flight";
        if wb_entry = wb_sent then
          wb_valid := false; undefine wb_entry; wb_inflight := false; undefine wb_sent;
        else
          wb_sent := wb_entry;
          mem_push(true, META, 0, wb_entry, C_META, 0);
        endif;
      case C_REPACK:
        assert rp = R_WRITE & locked "repack write response not expected";
        if rp_old != L_ZERO then entry.loc := blk_loc(rp_new); endif;
        entry.chunk := rp_new; entry.side := false; dirty := true;
        if rp_old_chunk < 2 then free_block(rp_old_chunk); endif;
        locked := false;
        wake(A_LOCKED);
        if rp_old = L_RB | rp_side then
          rb := B_FREE; undefine rb_val;
          wake(A_NOROOM);
        endif;
        if cmd_rp then cmd_finish(); endif;
        rp := R_IDLE; undefine rp_old; undefine rp_old_chunk; undefine rp_new; undefine rp_val;
        undefine rp_side;
      case C_OTHER:
        assert other = X_WRITE "other page response not expected";
        assert owner[r.blk] = O_OTHER "other page lost its chunk";
        other := X_HOLD;
      endswitch;
    else
      switch r.client
      case C_HOST:
        assert is_read(r.tag) & (trk[r.tag].st = T_ANS | trk[r.tag].st = T_ORDERED)
               & !trk[r.tag].have_data "read data not expected";
        trk[r.tag].have_data := true;
        trk[r.tag].data := mem_data[r.blk];
        if trk[r.tag].st = T_ORDERED then
          assert trk[r.tag].data = trk[r.tag].expect "read returned stale data";
          trk[r.tag].st := T_DONE;
        endif;
      case C_META:
        assert mshr_busy & !present "fill response not expected";
        present := true; entry := mem_meta; dirty := false; mshr_busy := false;
        wake(A_MISS);
      case C_REPACK:
        assert rp = R_READ & locked "repack read response not expected";
        rp_val := mem_data[r.blk];
        rp := R_WRITE;
        mem_push(true, rp_new, rp_val, no_ent(), C_REPACK, 0);
      case C_OTHER:
        assert false "other page never reads";
      endswitch;
    endif;
  end;
end;

-- checks

function true_entry(): ent_t;
begin
  if present then return entry; endif;
  if wb_valid then return wb_entry; endif;
  return mem_meta;
end;

function te_chunk(): chunk_t;
var e: ent_t;
begin
  e := true_entry();
  return e.chunk;
end;

function te_loc(): loc_t;
var e: ent_t;
begin
  e := true_entry();
  return e.loc;
end;

invariant "page owns the chunk its entry names"
  te_chunk() = 2 | owner[te_chunk()] = O_PAGE;

invariant "a stored line lies in the page's chunk"
  !is_blk(te_loc()) | te_chunk() = loc_blk(te_loc());

invariant "the page owns only chunks it names or a repack holds"
  forall b: dblk_t do
    owner[b] != O_PAGE | te_chunk() = b
    | ((rp = R_READ | rp = R_WRITE) & rp_new = b)
  end;

function te_side(): boolean;
var e: ent_t;
begin
  e := true_entry();
  return e.side;
end;

invariant "buffer slot held by the line exactly when the entry names it"
  (rb = B_LINE) = (te_loc() = L_RB | (running() & rp_old = L_RB));

invariant "buffer slot held by the page's other line exactly when the entry names it"
  (rb = B_PAGE) = (te_side() | (running() & rp_side));

invariant "a write sleeps on a chunk only while none is free"
  forall t: trk_t do
    !(trk[t].st = T_SLEEP_CHUNK | (trk[t].st = T_ANS & trk[t].ans = A_NOCHUNK & !trk[t].woken))
    | !free_block_exists()
  end;

invariant "a write sleeps on room only while the buffer is full"
  forall t: trk_t do
    !(trk[t].st = T_SLEEP_ROOM | (trk[t].st = T_ANS & trk[t].ans = A_NOROOM & !trk[t].woken))
    | rb != B_FREE
  end;

invariant "writes of the line commit in acceptance order"
  forall u: trk_t do forall v: trk_t do
    is_read(u) | is_read(v) | !accepted(v) | !older(u, trk[v].seq) | !trk[v].ordered
    | trk[u].ordered
  end end;

invariant "a write after a command commits after the command"
  forall v: trk_t do
    is_read(v) | !accepted(v) | !cmd_older(trk[v].seq) | !trk[v].ordered | cmd.st = T_DONE
  end;

invariant "a discard completes after every older request"
  cmd.st != T_DONE | cmd.kind != K_DISCARD
  | forall u: trk_t do !older(u, cmd.seq) | read_settled(u) end;

invariant "no conflicting transactions to one block outstanding"
  forall i: 0..NO-1 do forall j: 0..NO-1 do
    i = j | !outst[i].valid | !outst[j].valid | outst[i].blk != outst[j].blk
    | (!outst[i].write & !outst[j].write)
  end end;

invariant "one writeback in flight"
  forall i: 0..NO-1 do forall j: 0..NO-1 do
    i = j | !outst[i].valid | !outst[j].valid
    | !(outst[i].blk = META & outst[j].blk = META & outst[i].write & outst[j].write)
  end end;

-- a wait that nothing will end: no chunk is free, and only this page's repack could free room
function stuck(v: trk_t): boolean;
begin
  return (trk[v].st = T_SLEEP_CHUNK & !free_block_exists())
         | (trk[v].st = T_SLEEP_ROOM & rb = B_PAGE & !free_block_exists() & !running());
end;

function held(u: trk_t): boolean;
begin
  if stuck(u) then return true; endif;
  if trk[u].st != T_WAIT then return false; endif;
  for v: trk_t do
    if !is_read(v) & older(v, trk[u].seq) & stuck(v) then return true; endif;
  endfor;
  return false;
end;

function settled(): boolean;
begin
  return forall t: trk_t do trk[t].st = T_FREE | trk[t].st = T_DONE | held(t) end
         & (cmd.st = T_FREE | cmd.st = T_DONE);
end;

rule "quiescent"
  settled()
==>
begin
end;

-- a write may wait for good when the pool is empty and nothing frees a chunk or room
liveness "every request completes"
  settled();

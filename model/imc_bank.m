-- one metadata bank, cycle by cycle

const
  NT: 2;          -- trackers
  NP: 2;          -- pages, both in the one set
  OPS: 3;         -- ops each tracker issues
  NONE: NT;       -- no tracker issues in this cycle

type
  trk_t: 0..NT-1;
  page_t: 0..NP-1;
  ver_t: 0..3;
  ops_t: 0..OPS;
  tst_t: enum { K_IDLE, K_READY, K_FLIGHT, K_SLEEP, K_DONE };
  res_t: enum { S_HIT, S_MISS, S_RETRY };

  trk_r: record
    st: tst_t;
    left: ops_t;
    page: page_t;
    write: boolean;
    must_hit: boolean;   -- woken by a fill, so its entry is pinned until it passes the tag stage
  end;

  op_r: record
    valid: boolean;
    trk: trk_t;
    page: page_t;
    write: boolean;
    res: res_t;
    ver: ver_t;          -- entry version this op works on
  end;

var
  trk: array [trk_t] of trk_r;
  st_t: op_r;
  st_d: op_r;
  st_l: op_r;
  st_u: op_r;

  -- the one way: tag, valid and dirty flops, data array, update buffer
  tag_valid: boolean;
  tag_page: page_t;
  dirty: boolean;
  arr_ver: ver_t;
  ub_valid: boolean;
  ub_ver: ver_t;

  -- MSHR
  mshr_busy: boolean;
  mshr_page: page_t;
  mshr_back: boolean;
  mshr_ver: ver_t;

  -- writeback buffer
  wb_valid: boolean;
  wb_page: page_t;
  wb_ver: ver_t;

  dram: array [page_t] of ver_t;
  golden: array [page_t] of ver_t;

function op_on_way(o: op_r): boolean;
begin
  return o.valid & o.res = S_HIT;
end;

function way_busy(): boolean;
begin
  if op_on_way(st_t) | op_on_way(st_d) | op_on_way(st_l) | op_on_way(st_u) then return true; endif;
  for t: trk_t do
    if trk[t].must_hit then return true; endif;
  endfor;
  return false;
end;

function miss_in_flight(): boolean;
begin
  return (st_t.valid & st_t.res = S_MISS) | (st_d.valid & st_d.res = S_MISS)
       | (st_l.valid & st_l.res = S_MISS) | (st_u.valid & st_u.res = S_MISS);
end;

function newest(): ver_t;
begin
  if ub_valid then return ub_ver; endif;
  return arr_ver;
end;

procedure drop_op(var o: op_r);
begin
  undefine o;
  o.valid := false;
end;

procedure cycle(issuer: 0..NT; fill_back: boolean);
var
  t_next: op_r;
  l_in: ver_t;
  d_read: boolean;
  install: boolean;
  u_out: op_r;
  l_out_ver: ver_t;
begin
  -- the fill response arrives
  if fill_back & mshr_busy & !mshr_back then
    mshr_back := true;
    mshr_ver := dram[mshr_page];
  endif;

  -- layout stage output
  if st_l.valid & st_l.res = S_HIT & st_l.write then
    l_out_ver := (st_l.ver + 1) % 4;
  endif;

  -- data stage reads the way as it stood before this edge; the layout stage
  -- input takes the newest older version, from the layout or update stage
  d_read := st_d.valid & st_d.res = S_HIT;
  if d_read then
    if st_l.valid & st_l.res = S_HIT & st_l.page = st_d.page & st_l.write then
      l_in := l_out_ver;
    elsif st_u.valid & st_u.res = S_HIT & st_u.page = st_d.page & st_u.write then
      l_in := (st_u.ver + 1) % 4;
    else
      l_in := newest();
    endif;
  endif;

  -- update stage: answer, and write the update buffer
  u_out := st_u;
  if st_u.valid then
    if st_u.res = S_HIT then
      assert st_u.ver = golden[st_u.page] "op did not see the newest entry";
      if st_u.write then
        golden[st_u.page] := (golden[st_u.page] + 1) % 4;
        ub_valid := true;
        ub_ver := golden[st_u.page];
        dirty := true;
      endif;
      trk[st_u.trk].left := trk[st_u.trk].left - 1;
      if trk[st_u.trk].left = 0 then trk[st_u.trk].st := K_DONE; else trk[st_u.trk].st := K_IDLE; endif;
    elsif st_u.res = S_MISS then
      trk[st_u.trk].st := K_SLEEP;
    else
      trk[st_u.trk].st := K_READY;
    endif;
  endif;

  -- fill install in a free cycle, once every miss answer for it has been given
  install := mshr_busy & mshr_back & !d_read & !way_busy() & !miss_in_flight()
             & !(tag_valid & dirty & wb_valid);

  -- the update buffer drains into the array in a free cycle
  if !d_read & !install & ub_valid & !(st_u.valid & st_u.res = S_HIT & st_u.write) then
    arr_ver := ub_ver;
    ub_valid := false;
    undefine ub_ver;
  endif;

  -- tag stage for the issuing tracker
  -- an install takes the tag stage's slot, so no op compares against the old tag
  drop_op(t_next);
  if issuer != NONE & !install then
    t_next.valid := true;
    t_next.trk := issuer;
    t_next.page := trk[issuer].page;
    t_next.write := trk[issuer].write;
    trk[issuer].st := K_FLIGHT;
    if tag_valid & tag_page = trk[issuer].page then
      t_next.res := S_HIT;
      trk[issuer].must_hit := false;
    elsif mshr_busy & mshr_page = trk[issuer].page then
      t_next.res := S_MISS;
    elsif mshr_busy then
      t_next.res := S_RETRY;
    else
      t_next.res := S_MISS;
      mshr_busy := true;
      mshr_page := trk[issuer].page;
      mshr_back := false;
      if wb_valid & wb_page = trk[issuer].page then
        mshr_back := true;
        mshr_ver := wb_ver;
      endif;
    endif;
  endif;

  -- install: the victim goes to the writeback buffer, sleepers wake
  if install then
    if tag_valid & dirty then
      wb_valid := true;
      wb_page := tag_page;
      wb_ver := newest();
    endif;
    ub_valid := false;
    undefine ub_ver;
    tag_valid := true;
    tag_page := mshr_page;
    arr_ver := mshr_ver;
    assert mshr_ver = golden[mshr_page] "fill installed an old entry";
    dirty := false;
    for t: trk_t do
      if trk[t].st = K_SLEEP & trk[t].page = mshr_page then
        trk[t].st := K_READY;
        trk[t].must_hit := true;
      endif;
    endfor;
    mshr_busy := false;
    undefine mshr_page;
    mshr_back := false;
    undefine mshr_ver;
  endif;

  -- advance
  st_u := st_l;
  st_l := st_d;
  if d_read then st_l.ver := l_in; endif;
  st_d := st_t;
  st_t := t_next;
end;

startstate
begin
  for t: trk_t do
    undefine trk[t];
    trk[t].st := K_IDLE;
    trk[t].left := OPS;
    trk[t].must_hit := false;
  endfor;
  drop_op(st_t); drop_op(st_d); drop_op(st_l); drop_op(st_u);
  tag_valid := false; undefine tag_page; dirty := false; undefine arr_ver;
  ub_valid := false; undefine ub_ver;
  mshr_busy := false; undefine mshr_page; mshr_back := false; undefine mshr_ver;
  wb_valid := false; undefine wb_page; undefine wb_ver;
  for p: page_t do dram[p] := 0; golden[p] := 0; endfor;
end;

-- a tracker picks its next op
ruleset t: trk_t do ruleset p: page_t do ruleset w: boolean do
  rule "choose op"
    trk[t].st = K_IDLE & trk[t].left > 0
  ==>
    trk[t].st := K_READY;
    trk[t].page := p;
    trk[t].write := w;
  end;
end; end; end;

-- one clock cycle: who issues, and whether the fill returns
ruleset i: 0..NT do ruleset f: boolean do
  rule "cycle"
    (i = NONE | trk[i].st = K_READY)
  ==>
    cycle(i, f);
  end;
end; end;

-- writeback response
rule "writeback done"
  wb_valid
==>
  dram[wb_page] := wb_ver;
  wb_valid := false;
  undefine wb_page;
  undefine wb_ver;
end;

invariant "cached entry is the newest"
  !tag_valid | st_u.valid | st_l.valid | st_d.valid | newest() = golden[tag_page];

invariant "clean entry matches memory"
  !tag_valid | dirty | newest() = dram[tag_page]
  | (wb_valid & wb_page = tag_page);

liveness "every op completes"
  forall t: trk_t do trk[t].st = K_DONE | trk[t].st = K_IDLE end;

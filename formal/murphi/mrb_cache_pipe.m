const
  REQS: 3;
  ROWS: 2;
  WAYS: 1;
  MSHRS: 2;
  BEATS: 2;
  GENS: 1;
  TAG_BUFFER: 2;

  -- hazard fixes, set one to 0 to see its counterexample
  PENDING_GUARD: 1;
  STAGE_FORWARD: 1;
  BUFFER_FORWARD: 1;
  MERGE_REPLAY: 1;

  -- 1 holds the release until the tag buffer is empty, which alone is not enough
  RELEASE_DRAIN: 0;

type
  req_t: 0..REQS-1;
  row_t: 0..ROWS-1;
  way_t: 0..WAYS-1;
  mshr_t: 0..MSHRS-1;
  beat_t: 0..BEATS-1;
  beat_count_t: 0..BEATS;
  gen_t: 0..GENS;
  data_t: 0..ROWS*(GENS+1)-1;
  count_t: 0..REQS;
  buffer_t: 0..TAG_BUFFER-1;
  buffer_count_t: 0..TAG_BUFFER;

  req_state: enum {r_idle, r_wait, r_replay, r_pipe, r_read, r_merged, r_fill, r_fetch, r_done};
  tag_state: enum {tag_invalid, tag_filling, tag_valid};
  op_kind: enum {op_lookup, op_inval};
  action: enum {do_hit, do_merge, do_alloc, do_bypass, do_inval, do_nothing};
  patch_state: enum {p_idle, p_drain, p_inval, p_wait, p_done};

  tag_rec: record
    st: tag_state;
    row: row_t;
  end;

  stage_rec: record
    valid: boolean;
    kind: op_kind;
    id: req_t;
    row: row_t;
    act: action;
    way: way_t;
    mshr: mshr_t;
  end;

  buffer_rec: record
    way: way_t;
    tag: tag_rec;
  end;

  mshr_rec: record
    valid: boolean;
    row: row_t;
    way: way_t;
    killed: boolean;
    leader: req_t;
    count: beat_count_t;
  end;

  req_rec: record
    st: req_state;
    row: row_t;
    way: way_t;
    count: beat_count_t;
    first: data_t;
    need: gen_t;
  end;

var
  s1: stage_rec;
  s2: stage_rec;
  tags: array [way_t] of tag_rec;
  pending: array [way_t] of count_t;
  data: array [way_t] of array [beat_t] of data_t;
  buffer: array [buffer_t] of buffer_rec;
  buffered: buffer_count_t;
  mshr: array [mshr_t] of mshr_rec;
  req: array [req_t] of req_rec;
  mem: array [row_t] of array [beat_t] of data_t;
  patch: patch_state;
  acked: gen_t;

function data_of(r: row_t; g: gen_t): data_t;
begin
  return r * (GENS + 1) + g;
end;

function gen_of(d: data_t): gen_t;
begin
  return d % (GENS + 1);
end;

function row_of(d: data_t): row_t;
begin
  return d / (GENS + 1);
end;

-- tag and mshr view seen by the lookup stage

function settled_tag(w: way_t): tag_rec;
var t: tag_rec;
begin
  t := tags[w];
  for k: buffer_t do
    if k < buffered & buffer[k].way = w then t := buffer[k].tag; endif;
  endfor;
  return t;
end;

function settled_filling(w: way_t; r: row_t): boolean;
var t: tag_rec;
begin
  t := settled_tag(w);
  return t.st = tag_filling & t.row = r;
end;

function settled_valid(w: way_t): boolean;
var t: tag_rec;
begin
  t := settled_tag(w);
  return t.st = tag_valid;
end;

function view_tag(w: way_t): tag_rec;
var t: tag_rec;
begin
  t := tags[w];
  if BUFFER_FORWARD = 1 then
    t := settled_tag(w);
  endif;
  if STAGE_FORWARD = 1 then
    if s2.valid & (s2.act = do_alloc | s2.act = do_inval) & s2.way = w then
      if s2.act = do_alloc then
        t.st := tag_filling;
        t.row := s2.row;
      else
        undefine t;
        t.st := tag_invalid;
      endif;
    endif;
  endif;
  return t;
end;

function view_pending(w: way_t): count_t;
begin
  if STAGE_FORWARD = 1 & s2.valid & s2.act = do_hit & s2.way = w then
    return pending[w] + 1;
  endif;
  return pending[w];
end;

function view_mshr_busy(m: mshr_t): boolean;
begin
  return mshr[m].valid
         | STAGE_FORWARD = 1 & s2.valid & s2.act = do_alloc & s2.mshr = m;
end;

function victim_ok(w: way_t): boolean;
var t: tag_rec;
begin
  t := view_tag(w);
  if t.st = tag_filling then return false; endif;
  if PENDING_GUARD = 1 & view_pending(w) > 0 then return false; endif;
  return true;
end;

-- lookup stage decision

procedure decide(allocate: boolean);
var t: tag_rec; found: boolean;
begin
  s1.act := do_nothing;
  undefine s1.way;
  undefine s1.mshr;

  for w: way_t do
    t := view_tag(w);
    if t.st != tag_invalid & t.row = s1.row then
      s1.way := w;
      if s1.kind = op_inval then
        s1.act := do_inval;
      elsif t.st = tag_valid then
        s1.act := do_hit;
      else
        s1.act := do_merge;
        for m: mshr_t do
          if mshr[m].valid & mshr[m].way = w then s1.mshr := m; endif;
        endfor;
      endif;
    endif;
  endfor;
  if s1.kind = op_inval | s1.act != do_nothing then return; endif;

  s1.act := do_bypass;
  if !allocate then return; endif;
  found := false;
  for m: mshr_t do
    if !found & !view_mshr_busy(m) then
      found := true;
      s1.mshr := m;
    endif;
  endfor;
  if !found then undefine s1.mshr; return; endif;
  for w: way_t do
    if s1.act = do_bypass & victim_ok(w) then
      s1.act := do_alloc;
      s1.way := w;
    endif;
  endfor;
  if s1.act = do_bypass then undefine s1.mshr; endif;
end;

procedure push_tag(w: way_t; t: tag_rec);
begin
  assert buffered < TAG_BUFFER "tag write buffer overflow";
  buffer[buffered].way := w;
  buffer[buffered].tag := t;
  buffered := buffered + 1;
end;

procedure drain_tag();
begin
  tags[buffer[0].way] := buffer[0].tag;
  for k: buffer_t do
    if k + 1 < buffered then buffer[k] := buffer[k + 1]; endif;
  endfor;
  buffered := buffered - 1;
  undefine buffer[buffered];
end;

-- write stage

procedure write_stage();
var i: req_t; t: tag_rec;
begin
  if !s2.valid then return; endif;
  if s2.kind = op_lookup then i := s2.id; endif;
  switch s2.act
  case do_hit:
    pending[s2.way] := pending[s2.way] + 1;
    req[i].st := r_read;
    req[i].way := s2.way;
    req[i].count := 0;
  case do_merge:
    req[i].st := r_merged;

    -- the fill may have finished since the tag read, so replay at once
    if MERGE_REPLAY = 1 then
      req[i].st := r_replay;
      for m: mshr_t do
        if mshr[m].valid & mshr[m].row = s2.row then req[i].st := r_merged; endif;
      endfor;
    endif;
  case do_alloc:
    assert !mshr[s2.mshr].valid "two misses took one mshr";
    mshr[s2.mshr].valid := true;
    mshr[s2.mshr].row := s2.row;
    mshr[s2.mshr].way := s2.way;
    mshr[s2.mshr].killed := false;
    mshr[s2.mshr].leader := i;
    mshr[s2.mshr].count := 0;
    t.st := tag_filling;
    t.row := s2.row;
    push_tag(s2.way, t);
    req[i].st := r_fill;
    req[i].count := 0;
  case do_bypass:
    req[i].st := r_fetch;
    req[i].count := 0;
  case do_inval:
    for m: mshr_t do
      if mshr[m].valid & mshr[m].way = s2.way & mshr[m].row = s2.row then
        mshr[m].killed := true;
      endif;
    endfor;
    undefine t;
    t.st := tag_invalid;
    push_tag(s2.way, t);
  case do_nothing:
  endswitch;
  undefine s2;
  s2.valid := false;
end;

procedure take_beat(i: req_t; d: data_t);
begin
  assert row_of(d) = req[i].row "gather returned another row";
  if req[i].count = 0 then
    assert gen_of(d) >= req[i].need "gather after the release saw the old row";
    req[i].first := d;
  else
    assert d = req[i].first "gather returned a mix of old and new row";
  endif;
  req[i].count := req[i].count + 1;
end;

procedure finish(i: req_t);
begin
  undefine req[i];
  req[i].st := r_done;
end;

procedure reset_all();
begin
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  for w: way_t do
    undefine tags[w];
    tags[w].st := tag_invalid;
    pending[w] := 0;
    undefine data[w];
  endfor;
  undefine buffer;
  buffered := 0;
  for m: mshr_t do
    undefine mshr[m];
    mshr[m].valid := false;
  endfor;
  for i: req_t do
    undefine req[i];
    req[i].st := r_idle;
  endfor;
  for r: row_t do
    for k: beat_t do mem[r][k] := data_of(r, 0); endfor;
  endfor;
  patch := p_idle;
  acked := 0;
end;

startstate "reset"
  reset_all();
end;

-- row 0 is patched, so requests for it wait while it is locked

function r0_in_flight(): boolean;
begin
  for i: req_t do
    if req[i].st != r_idle & req[i].st != r_wait & req[i].st != r_done
       & req[i].row = 0 then
      return true;
    endif;
  endfor;
  return false;
end;

function locked(r: row_t): boolean;
begin
  return r = 0 & patch != p_idle & patch != p_done;
end;

-- issue

ruleset i: req_t; r: row_t do
  rule "issue"
    req[i].st = r_idle
  ==>
    req[i].st := r_wait;
    req[i].row := r;
  end;
end;

-- one clock edge of the lookup pipe

ruleset enter: 0..REQS; allocate: boolean do
  rule "clock"
    (enter = REQS | req[enter].st = r_wait & !locked(req[enter].row)
                  | req[enter].st = r_replay)
    & !(enter < REQS & patch = p_inval)
  ==>
  var drain: boolean;
  begin
    drain := buffered > 0 & (!s1.valid | buffered = TAG_BUFFER);
    if s1.valid & !drain then decide(allocate); endif;

    -- a full buffer drains ahead of the lookup, which then reads the tags again
    if drain then drain_tag(); endif;
    write_stage();

    if !drain then
      s2 := s1;
      undefine s1;
      s1.valid := false;
    endif;

    if !s1.valid & patch = p_inval then
      s1.valid := true;
      s1.kind := op_inval;
      s1.row := 0;
      patch := p_wait;
    elsif !s1.valid & enter < REQS then
      s1.valid := true;
      s1.kind := op_lookup;
      s1.id := enter;
      s1.row := req[enter].row;
      if req[enter].st = r_wait then
        req[enter].need := (req[enter].row = 0) ? acked : 0;
      endif;
      req[enter].st := r_pipe;
    endif;
  end;
end;

-- memory returns and hit reads

ruleset m: mshr_t do
  rule "fill beat"
    mshr[m].valid & (mshr[m].count < BEATS - 1 | buffered < TAG_BUFFER)
  ==>
  var i: req_t; d: data_t; t: tag_rec;
  begin
    i := mshr[m].leader;
    assert req[i].st = r_fill "fill beat without its leader";
    d := mem[mshr[m].row][mshr[m].count];
    take_beat(i, d);
    if !mshr[m].killed then
      assert pending[mshr[m].way] = 0 "fill overwrote a line with pending reads";
      data[mshr[m].way][mshr[m].count] := d;
    endif;
    mshr[m].count := mshr[m].count + 1;

    if mshr[m].count = BEATS then
      if !mshr[m].killed then
        t.st := tag_valid;
        t.row := mshr[m].row;
        push_tag(mshr[m].way, t);
      endif;
      for j: req_t do
        if req[j].st = r_merged & req[j].row = mshr[m].row then
          req[j].st := r_replay;
        endif;
      endfor;
      finish(i);
      undefine mshr[m];
      mshr[m].valid := false;
    endif;
  end;
end;

ruleset i: req_t do
  rule "bypass beat"
    req[i].st = r_fetch
  ==>
    take_beat(i, mem[req[i].row][req[i].count]);
    if req[i].count = BEATS then finish(i); endif;
  end;

  rule "hit beat"
    req[i].st = r_read
  ==>
    take_beat(i, data[req[i].way][req[i].count]);
    if req[i].count = BEATS then
      pending[req[i].way] := pending[req[i].way] - 1;
      finish(i);
    endif;
  end;
end;

-- row patch of row 0

rule "patch lock"
  patch = p_idle
==>
  patch := p_drain;
end;

rule "patch write"
  patch = p_drain & !r0_in_flight()
==>
  for k: beat_t do mem[0][k] := data_of(0, 1); endfor;
  patch := p_inval;
end;

-- the lock is freed once the invalidation has left the write stage

rule "patch release"
  patch = p_wait & !(s1.valid & s1.kind = op_inval)
  & !(s2.valid & s2.act = do_inval)
  & (RELEASE_DRAIN = 0 | buffered = 0)
==>
  acked := 1;
  patch := p_done;
end;

rule "restart"
  patch = p_done & !s1.valid & !s2.valid & buffered = 0
  & forall i: req_t do req[i].st = r_done endforall
==>
  reset_all();
end;

-- ownership

invariant "one mshr per way"
  forall m: mshr_t do forall n: mshr_t do
    m != n & mshr[m].valid & mshr[n].valid & !mshr[m].killed & !mshr[n].killed
    -> mshr[m].way != mshr[n].way
  endforall endforall;

invariant "one line per row"
  forall m: mshr_t do forall n: mshr_t do
    m != n & mshr[m].valid & mshr[n].valid -> mshr[m].row != mshr[n].row
  endforall endforall;

invariant "filling way owned by its mshr"
  forall m: mshr_t do
    mshr[m].valid & !mshr[m].killed & !(s2.valid & s2.act = do_alloc) ->
      settled_filling(mshr[m].way, mshr[m].row)
  endforall;

-- data

function line_matches(w: way_t): boolean;
var t: tag_rec;
begin
  t := settled_tag(w);
  if t.st != tag_valid | t.row = 0 & (patch = p_inval | patch = p_wait) then
    return true;
  endif;
  for k: beat_t do
    if data[w][k] != mem[t.row][k] then return false; endif;
  endfor;
  return true;
end;

invariant "valid line matches memory"
  forall w: way_t do line_matches(w) endforall;

invariant "pending reads name a valid line"
  forall w: way_t do pending[w] > 0 -> settled_valid(w) endforall;

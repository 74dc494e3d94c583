const
  BAGS: 2;
  SLOTS: 2;
  ROWS: 2;
  BEATS: 2;
  VERSIONS: 2;
  GENS: 2;
  TRANSIT: 1;
  CLIENTS: 2;

  -- 0 gives the original hold queue of one entry that stalls the path when full
  HOLD_FIX: 1;

type
  bag_t: 0..BAGS-1;
  req_t: 0..BAGS*SLOTS-1;
  slot_count_t: 0..SLOTS;
  row_t: 0..ROWS-1;
  beat_t: 0..BEATS-1;
  beat_count_t: 0..BEATS;
  ver_t: 0..VERSIONS-1;
  gen_t: 0..GENS;
  data_t: 0..ROWS*(GENS+1)-1;
  epoch_t: 0..1;
  count_t: 0..BAGS*SLOTS;
  client_t: 0..CLIENTS-1;

  bag_state: enum {b_wait, b_run, b_done};
  req_state: enum {r_idle, r_transit, r_held, r_recheck, r_follow,
                   r_lookup, r_merged, r_fill, r_fetch, r_read, r_done};
  line_state: enum {line_invalid, line_filling, line_valid};
  lock_state: enum {lock_free, lock_drain, lock_locked, lock_inval, lock_unlock};
  client_state: enum {c_idle, c_locking, c_reading, c_writing, c_releasing, c_done};
  lock_msg: enum {m_none, m_lock, m_release};
  resp_msg: enum {s_none, s_lock_ack, s_release_ack};

  bag_rec: record
    st: bag_state;
    ver: ver_t;
    issued: slot_count_t;
  end;

  req_rec: record
    st: req_state;
    row: row_t;
    epoch: epoch_t;
    need: gen_t;
    src: ver_t;
    count: beat_count_t;
    first: data_t;
  end;

  line_rec: record
    st: line_state;
    row: row_t;
    ver: ver_t;
    readers: count_t;
    data: array [beat_t] of data_t;
  end;

  mshr_rec: record
    valid: boolean;
    row: row_t;
    ver: ver_t;
    killed: boolean;
    leader: req_t;
  end;

  dedup_rec: record
    valid: boolean;
    row: row_t;
    ver: ver_t;
  end;

  lock_rec: record
    st: lock_state;
    row: row_t;
    owner: client_t;
    epoch: epoch_t;
  end;

  client_rec: record
    st: client_state;
    row: row_t;
    beat: beat_count_t;
    gen: gen_t;
    request: lock_msg;
    response: resp_msg;
  end;

var
  bag: array [bag_t] of bag_rec;
  req: array [req_t] of req_rec;
  path_valid: boolean;
  path_req: req_t;
  line: line_rec;
  mshr: mshr_rec;
  dedup: dedup_rec;
  lock: lock_rec;
  epoch_now: epoch_t;
  in_flight: array [epoch_t] of count_t;
  client: array [client_t] of client_rec;
  mem: array [row_t] of array [beat_t] of data_t;
  acked: array [row_t] of gen_t;
  version_now: ver_t;
  watermark: ver_t;
  bags_on: array [ver_t] of count_t;

-- helpers

function bag_of(i: req_t): bag_t;
begin
  return i / SLOTS;
end;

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

function hold_limit(): count_t;
begin
  if HOLD_FIX = 1 then
    return BAGS + TRANSIT;
  else
    return 1;
  endif;
end;

function held(): count_t;
var n: count_t;
begin
  n := 0;
  for i: req_t do
    if req[i].st = r_held | req[i].st = r_recheck then n := n + 1; endif;
  endfor;
  return n;
end;

function row_locked(r: row_t): boolean;
begin
  return lock.st != lock_free & lock.row = r;
end;

function bag_parked(b: bag_t): boolean;
begin
  for i: req_t do
    if bag_of(i) = b & (req[i].st = r_held | req[i].st = r_recheck) then
      return true;
    endif;
  endfor;
  return false;
end;

function line_hit(i: req_t): boolean;
begin
  return line.st = line_valid & line.row = req[i].row
         & line.ver = bag[bag_of(i)].ver & line.ver >= watermark;
end;

function line_victim(): boolean;
begin
  return line.st = line_invalid & line.readers = 0
         | line.st = line_valid & line.readers = 0;
end;

procedure free_line();
begin
  undefine line;
  line.st := line_invalid;
  line.readers := 0;
end;

-- beats are checked against the first one as they arrive, to keep the state small

procedure take_beat(i: req_t; d: data_t);
begin
  assert row_of(d) = req[i].row "gather returned another row";
  if req[i].count = 0 then
    assert gen_of(d) >= req[i].need "gather after the acknowledge saw the old row";
    req[i].first := d;
  else
    assert d = req[i].first "gather returned a mix of old and new row";
  endif;
  req[i].count := req[i].count + 1;
end;

procedure deliver(i: req_t);
var b: bag_t;
begin
  b := bag_of(i);
  assert req[i].src = bag[b].ver "bag read two versions";
  assert bag[b].ver >= watermark "bag read a retired version";

  assert in_flight[req[i].epoch] > 0 "epoch count underflow";
  in_flight[req[i].epoch] := in_flight[req[i].epoch] - 1;
  undefine req[i];
  req[i].st := r_done;

  for j: req_t do
    if bag_of(j) = b & req[j].st != r_done then return; endif;
  endfor;
  if bag[b].issued = SLOTS then
    bags_on[bag[b].ver] := bags_on[bag[b].ver] - 1;
    undefine bag[b];
    bag[b].st := b_done;
  endif;
end;

procedure replay(r: row_t; v: ver_t);
begin
  for j: req_t do
    if (req[j].st = r_follow | req[j].st = r_merged)
       & req[j].row = r & bag[bag_of(j)].ver = v then
      req[j].st := r_lookup;
    endif;
  endfor;
end;

procedure reset_all();
begin
  for b: bag_t do
    undefine bag[b];
    bag[b].st := b_wait;
  endfor;
  for i: req_t do
    undefine req[i];
    req[i].st := r_idle;
  endfor;
  path_valid := false;
  undefine path_req;
  free_line();
  undefine mshr;
  mshr.valid := false;
  undefine dedup;
  dedup.valid := false;
  undefine lock;
  lock.st := lock_free;
  epoch_now := 0;
  for e: epoch_t do in_flight[e] := 0; endfor;
  for c: client_t do
    undefine client[c];
    client[c].st := c_idle;
    client[c].request := m_none;
    client[c].response := s_none;
  endfor;
  for r: row_t do
    for k: beat_t do mem[r][k] := data_of(r, 0); endfor;
    acked[r] := 0;
  endfor;
  version_now := 0;
  watermark := 0;
  for v: ver_t do bags_on[v] := 0; endfor;
end;

startstate "reset"
  reset_all();
end;

-- bag dispatch and row issue

ruleset b: bag_t do
  rule "dispatch"
    bag[b].st = b_wait
  ==>
    bag[b].st := b_run;
    bag[b].ver := version_now;
    bag[b].issued := 0;
    bags_on[version_now] := bags_on[version_now] + 1;
  end;

  ruleset r: row_t do
    rule "issue"
      bag[b].st = b_run & bag[b].issued < SLOTS & !path_valid
      & (HOLD_FIX = 0 | !bag_parked(b))
    ==>
    var i: req_t;
    begin
      i := b * SLOTS + bag[b].issued;
      req[i].st := r_transit;
      req[i].row := r;
      path_valid := true;
      path_req := i;
      bag[b].issued := bag[b].issued + 1;
    end;
  end;
end;

-- lock check

ruleset i: req_t do
  rule "lock check park"
    (req[i].st = r_transit & path_valid & path_req = i | req[i].st = r_recheck)
    & row_locked(req[i].row)
    & (req[i].st = r_recheck | held() < hold_limit())
  ==>
    if req[i].st = r_transit then
      path_valid := false;
      undefine path_req;
    endif;
    req[i].st := r_held;
  end;

  rule "lock check pass"
    (req[i].st = r_transit & path_valid & path_req = i | req[i].st = r_recheck)
    & !row_locked(req[i].row)
  ==>
    if req[i].st = r_transit then
      path_valid := false;
      undefine path_req;
    endif;
    req[i].epoch := epoch_now;
    req[i].need := acked[req[i].row];
    in_flight[epoch_now] := in_flight[epoch_now] + 1;

    -- dedup check is folded into the lock check step
    if dedup.valid & dedup.row = req[i].row & dedup.ver = bag[bag_of(i)].ver then
      req[i].st := r_follow;
    else
      req[i].st := r_lookup;
    endif;
  end;

-- cache lookup

  rule "lookup hit or merge"
    req[i].st = r_lookup
    & (line_hit(i) | line.st = line_filling & line.row = req[i].row
                     & line.ver = bag[bag_of(i)].ver)
  ==>
    if line.st = line_valid then
      req[i].st := r_read;
      req[i].src := line.ver;
      req[i].count := 0;
      line.readers := line.readers + 1;
    else
      req[i].st := r_merged;
    endif;
  end;

  rule "lookup miss allocate"
    req[i].st = r_lookup & line.st != line_filling & !line_hit(i)
    & !mshr.valid & line_victim()
  ==>
    line.st := line_filling;
    line.row := req[i].row;
    line.ver := bag[bag_of(i)].ver;
    undefine line.data;
    mshr.valid := true;
    mshr.row := req[i].row;
    mshr.ver := bag[bag_of(i)].ver;
    mshr.killed := false;
    mshr.leader := i;
    if !dedup.valid then
      dedup.valid := true;
      dedup.row := req[i].row;
      dedup.ver := bag[bag_of(i)].ver;
    endif;
    req[i].st := r_fill;
    req[i].src := bag[bag_of(i)].ver;
    req[i].count := 0;
  end;

  rule "lookup miss bypass"
    req[i].st = r_lookup & !line_hit(i)
    & !(line.st = line_filling & line.row = req[i].row & line.ver = bag[bag_of(i)].ver)
  ==>
    req[i].st := r_fetch;
    req[i].src := bag[bag_of(i)].ver;
    req[i].count := 0;
  end;

-- read beats

  rule "fill beat"
    req[i].st = r_fill
  ==>
  var k: beat_t; d: data_t;
  begin
    assert mshr.valid & mshr.leader = i "fill beat without its mshr";
    k := req[i].count;
    d := mem[req[i].row][k];
    take_beat(i, d);
    if !mshr.killed then
      assert line.st = line_filling & line.row = mshr.row & line.ver = mshr.ver
        "fill beat for a line it does not own";
      line.data[k] := d;
    endif;

    if req[i].count = BEATS then
      if !mshr.killed then
        line.st := line_valid;
      endif;
      if dedup.valid & dedup.row = mshr.row & dedup.ver = mshr.ver then
        undefine dedup;
        dedup.valid := false;
      endif;
      replay(mshr.row, mshr.ver);
      undefine mshr;
      mshr.valid := false;
      deliver(i);
    endif;
  end;

  rule "bypass beat"
    req[i].st = r_fetch
  ==>
    take_beat(i, mem[req[i].row][req[i].count]);
    if req[i].count = BEATS then
      deliver(i);
    endif;
  end;

  rule "hit beat"
    req[i].st = r_read
  ==>
    assert line.readers > 0 "hit read on a line without a reader count";
    take_beat(i, line.data[req[i].count]);
    if req[i].count = BEATS then
      line.readers := line.readers - 1;
      if line.st = line_invalid & line.readers = 0 then
        free_line();
      endif;
      deliver(i);
    endif;
  end;
end;

-- host patch and optimizer clients

ruleset c: client_t do
  -- row 0 is the hot row that both clients lock, row 1 only competes for the set.
  -- the clients take turns, which keeps the run under five minutes
  rule "client lock"
    client[c].st = c_idle
    & forall d: client_t do
        d = c | client[d].st = c_idle | client[d].st = c_done
      endforall
  ==>
    client[c].st := c_locking;
    client[c].row := 0;
    client[c].request := m_lock;
  end;

  rule "client receive"
    client[c].response != s_none
  ==>
    switch client[c].response
    case s_lock_ack:
      assert client[c].st = c_locking "lock acknowledge not expected";
      client[c].gen := gen_of(mem[client[c].row][0]) + 1;
      client[c].beat := 0;
      if c = 0 then
        client[c].st := c_writing;
      else
        client[c].st := c_reading;
      endif;
    case s_release_ack:
      assert client[c].st = c_releasing "release acknowledge not expected";
      acked[client[c].row] := client[c].gen;
      undefine client[c];
      client[c].st := c_done;
      client[c].request := m_none;
    endswitch;
    client[c].response := s_none;
  end;

  -- the optimizer reads on its own path under the lock, so the read is one step
  rule "optimizer read"
    client[c].st = c_reading
  ==>
    for k: beat_t do
      assert gen_of(mem[client[c].row][k]) + 1 = client[c].gen "optimizer read a torn row";
    endfor;
    client[c].st := c_writing;
  end;

  rule "client write"
    client[c].st = c_writing
  ==>
    mem[client[c].row][client[c].beat] := data_of(client[c].row, client[c].gen);
    if client[c].beat = BEATS - 1 then
      undefine client[c].beat;
      client[c].st := c_releasing;
      client[c].request := m_release;
    else
      client[c].beat := client[c].beat + 1;
    endif;
  end;

-- lock table

  rule "lock insert"
    client[c].request = m_lock & lock.st = lock_free
  ==>
    assert in_flight[1 - epoch_now] = 0 "lock would reuse an undrained epoch";
    lock.st := lock_drain;
    lock.row := client[c].row;
    lock.owner := c;
    lock.epoch := epoch_now;
    epoch_now := 1 - epoch_now;
    client[c].request := m_none;
  end;

  rule "lock release"
    client[c].request = m_release
  ==>
    assert lock.st = lock_locked & lock.owner = c "release not expected";
    lock.st := lock_inval;
    client[c].request := m_none;
  end;
end;

rule "lock drained"
  lock.st = lock_drain & in_flight[lock.epoch] = 0
==>
  lock.st := lock_locked;
  assert client[lock.owner].response = s_none "response channel busy";
  client[lock.owner].response := s_lock_ack;
end;

-- release invalidates every live version of the row before the lock is freed

rule "release invalidate"
  lock.st = lock_inval
==>
  if line.st != line_invalid & line.row = lock.row & line.ver >= watermark then
    if line.st = line_filling then
      mshr.killed := true;
    endif;
    if line.readers = 0 then
      free_line();
    else
      line.st := line_invalid;
    endif;
  endif;
  lock.st := lock_unlock;
end;

rule "release unlock"
  lock.st = lock_unlock
==>
  for i: req_t do
    if req[i].st = r_held then req[i].st := r_recheck; endif;
  endfor;
  client[lock.owner].response := s_release_ack;
  undefine lock;
  lock.st := lock_free;
end;

-- versions

rule "table commit"
  version_now < VERSIONS - 1
==>
  version_now := version_now + 1;
end;

rule "version retire"
  watermark < version_now & bags_on[watermark] = 0
==>
  watermark := watermark + 1;
end;

-- restart once every gather and client has finished

rule "restart"
  forall b: bag_t do bag[b].st = b_done endforall
  & forall c: client_t do client[c].st = c_idle | client[c].st = c_done endforall
==>
  reset_all();
end;

-- ownership

invariant "one owner per line"
  (line.st = line_filling) = (mshr.valid & !mshr.killed)
  & (line.st = line_filling -> line.row = mshr.row & line.ver = mshr.ver);

invariant "one fill leader"
  forall i: req_t do
    req[i].st = r_fill -> mshr.valid & mshr.leader = i
  endforall;

invariant "dedup entry has its fill"
  dedup.valid -> mshr.valid & mshr.row = dedup.row & mshr.ver = dedup.ver;

invariant "one owner per lock entry"
  lock.st != lock_free ->
    (forall c: client_t do
       (client[c].st = c_reading | client[c].st = c_writing) -> lock.owner = c
     endforall)
    & client[lock.owner].st != c_idle & client[lock.owner].st != c_done;

invariant "row written only under its lock"
  forall c: client_t do
    client[c].st = c_writing -> lock.st = lock_locked & lock.owner = c
                                & lock.row = client[c].row
  endforall;

-- data

invariant "valid line matches memory"
  line.st = line_valid & line.ver >= watermark ->
    row_locked(line.row)
    | forall k: beat_t do line.data[k] = mem[line.row][k] endforall;

invariant "no read of a row being written"
  forall i: req_t do
    (req[i].st = r_fill | req[i].st = r_fetch | req[i].st = r_read)
    -> !(lock.st = lock_locked & lock.row = req[i].row)
  endforall;

-- versions

invariant "counted versions are live"
  forall b: bag_t do bag[b].st = b_run -> bag[b].ver >= watermark endforall;

-- progress

invariant "request path never stalls on a locked row"
  !(path_valid & row_locked(req[path_req].row) & held() >= hold_limit());

const
  ROWS: 2;
  ENTRIES: 3;
  REQS: 2;
  HOST_SHARE: 2;
  OPT_SHARE: 1;

  -- 0 lets the insert stage take the tail that the compare saw without checking it again
  TAIL_RECHECK: 1;

  -- 0 lets the insert stage miss the lock inserted in the cycle before
  INSERT_BYPASS: 1;

type
  row_t: 0..ROWS-1;
  row_pick_t: 0..ROWS;
  entry_t: 0..ENTRIES-1;
  entry_ref_t: 0..ENTRIES;
  req_t: 0..REQS-1;
  req_pick_t: 0..REQS;
  count_t: 0..REQS;
  epoch_t: 0..1;
  share_t: 0..ENTRIES+3;
  client_t: enum {host, opt};
  place_t: enum {place_none, place_host, place_opt};

  entry_state: enum {e_free, e_chain, e_drain, e_next, e_locked, e_release,
                     e_inval, e_done, e_ghost};
  client_state: enum {c_idle, c_lock, c_placed, c_locked, c_release, c_released};
  req_state: enum {r_idle, r_arrive, r_flight, r_held, r_ready};

  entry_rec: record
    st: entry_state;
    row: row_t;
    owner: client_t;
    pred: entry_ref_t;
    parked: count_t;
  end;

  stage_rec: record
    valid: boolean;
    owner: client_t;
    row: row_t;
    tail: entry_ref_t;
  end;

  client_rec: record
    st: client_state;
    row: row_t;
    entry: entry_ref_t;
  end;

  req_rec: record
    st: req_state;
    row: row_t;
    epoch: epoch_t;
    entry: entry_ref_t;
  end;

var
  entry: array [entry_t] of entry_rec;
  s1: stage_rec;
  s2: stage_rec;
  s3: stage_rec;
  last_insert: entry_ref_t;
  client: array [client_t] of client_rec;
  req: array [req_t] of req_rec;
  epoch_q: epoch_t;
  in_flight: array [epoch_t] of count_t;
  drain_active: boolean;
  inval_busy: boolean;
  inval_entry: entry_ref_t;

-- helpers

function blocking(e: entry_t): boolean;
begin
  return entry[e].st = e_drain | entry[e].st = e_next | entry[e].st = e_locked
         | entry[e].st = e_release | entry[e].st = e_inval;
end;

function live(e: entry_t): boolean;
begin
  return entry[e].st != e_free;
end;

-- the newest entry of the row's chain, none if the row has no entry
function tail_of(r: row_t): entry_ref_t;
var found: boolean;
begin
  for e: entry_t do
    if live(e) & entry[e].row = r then
      found := false;
      for f: entry_t do
        if live(f) & entry[f].pred = e then found := true; endif;
      endfor;
      if !found then return e; endif;
    endif;
  endfor;
  return ENTRIES;
end;

function owned(c: client_t): share_t;
var n: share_t;
begin
  n := 0;
  for e: entry_t do
    if live(e) & entry[e].owner = c then n := n + 1; endif;
  endfor;
  if s1.valid & s1.owner = c then n := n + 1; endif;
  if s2.valid & s2.owner = c then n := n + 1; endif;
  if s3.valid & s3.owner = c then n := n + 1; endif;
  return n;
end;

function share(c: client_t): share_t;
begin
  if c = host then return HOST_SHARE; else return OPT_SHARE; endif;
end;

function free_entry(): entry_ref_t;
begin
  for e: entry_t do
    if !live(e) then return e; endif;
  endfor;
  return ENTRIES;
end;

procedure reset_all();
begin
  for e: entry_t do
    undefine entry[e];
    entry[e].st := e_free;
    entry[e].pred := ENTRIES;
  endfor;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  undefine s3;
  s3.valid := false;
  last_insert := ENTRIES;
  for c: client_t do
    undefine client[c];
    client[c].st := c_idle;
    client[c].entry := ENTRIES;
  endfor;
  for i: req_t do
    undefine req[i];
    req[i].st := r_idle;
    req[i].entry := ENTRIES;
  endfor;
  epoch_q := 0;
  for p: epoch_t do in_flight[p] := 0; endfor;
  drain_active := false;
  inval_busy := false;
  inval_entry := ENTRIES;
end;

startstate "reset"
  reset_all();
end;

-- inputs between clock edges

ruleset c: client_t; r: row_t do
  rule "client lock"
    client[c].st = c_idle
  ==>
    client[c].st := c_lock;
    client[c].row := r;
  end;
end;

ruleset c: client_t do
  rule "client release"
    client[c].st = c_locked
  ==>
    client[c].st := c_release;
  end;

  rule "client done"
    client[c].st = c_released
  ==>
    undefine client[c];
    client[c].st := c_idle;
    client[c].entry := ENTRIES;
  end;
end;

ruleset i: req_t; r: row_t do
  rule "request"
    req[i].st = r_idle
  ==>
    req[i].st := r_arrive;
    req[i].row := r;
  end;
end;

-- one clock edge: which request takes the check port, which read delivers its last beat,
-- whether the cache finishes the invalidation, and which client's lock is placed

ruleset check: req_pick_t; deliver: req_pick_t; inval_done: boolean; place: place_t do
  rule "clock"
    (check = REQS | req[check].st = r_arrive | req[check].st = r_ready)
    & (deliver = REQS | req[deliver].st = r_flight)
    & (!inval_done | inval_busy)
    & (place = place_none
       | place = place_host & client[host].st = c_lock & owned(host) < share(host)
       | place = place_opt & client[opt].st = c_lock & owned(opt) < share(opt))
    -- the check port takes a waiting request in every cycle
    & (check != REQS | forall i: req_t do req[i].st != r_arrive & req[i].st != r_ready endforall)
  ==>
  var
    blocker: entry_ref_t;
    started: boolean;
    drain_ends: boolean;
    freed: array [entry_t] of boolean;
    pred: entry_ref_t;
    slot: entry_ref_t;
    stage: stage_rec;
  begin
    started := false;
    for e: entry_t do freed[e] := false; endfor;

    -- lock check, on the entry states of the cycle before
    if check != REQS then
      blocker := ENTRIES;
      for e: entry_t do
        if blocking(e) & entry[e].row = req[check].row
           & !(entry[e].st = e_inval & inval_done) then
          blocker := e;
        endif;
      endfor;
      if blocker != ENTRIES then
        assert req[check].st = r_arrive "re-entered read parked again";
        req[check].st := r_held;
        req[check].entry := blocker;
        entry[blocker].parked := entry[blocker].parked + 1;
      else
        if req[check].st = r_ready then
          entry[req[check].entry].parked := entry[req[check].entry].parked - 1;
        endif;
        req[check].st := r_flight;
        req[check].epoch := epoch_q;
        req[check].entry := ENTRIES;
        in_flight[epoch_q] := in_flight[epoch_q] + 1;
      endif;
    endif;

    -- last beat of a read
    if deliver != REQS then
      in_flight[req[deliver].epoch] := in_flight[req[deliver].epoch] - 1;
      undefine req[deliver];
      req[deliver].st := r_idle;
      req[deliver].entry := ENTRIES;
    endif;

    -- release acknowledge a cycle after the invalidation, and the ghost keeps the chain
    for e: entry_t do
      if entry[e].st = e_done then
        entry[e].st := e_ghost;
        client[entry[e].owner].st := c_released;
        for i: req_t do
          if req[i].st = r_held & req[i].entry = e then req[i].st := r_ready; endif;
        endfor;
      endif;
    endfor;

    -- a ghost with no parked reads is freed and its successor starts blocking
    for e: entry_t do
      if entry[e].st = e_ghost & entry[e].parked = 0 then
        freed[e] := true;
      endif;
    endfor;

    -- invalidation, one at a time, the next one picked while the cache works
    if inval_done then
      entry[inval_entry].st := e_done;
      inval_busy := false;
      inval_entry := ENTRIES;
    endif;
    if !inval_busy then
      for e: entry_t do
        if !inval_busy & entry[e].st = e_release then
          entry[e].st := e_inval;
          inval_busy := true;
          inval_entry := e;
        endif;
      endfor;
    endif;

    -- releases from the clients
    for c: client_t do
      if client[c].st = c_release & client[c].entry != ENTRIES then
        assert entry[client[c].entry].st = e_locked "release of an entry not locked";
        entry[client[c].entry].st := e_release;
        client[c].entry := ENTRIES;
      endif;
    endfor;

    -- insert stage
    if s3.valid then
      slot := free_entry();
      assert slot != ENTRIES "placed lock found no vacant entry";
      pred := ENTRIES;
      if INSERT_BYPASS = 1 & last_insert != ENTRIES then
        if live(last_insert) & entry[last_insert].row = s3.row & !freed[last_insert] then
          pred := last_insert;
        endif;
      endif;
      if pred = ENTRIES & s3.tail != ENTRIES then
        if TAIL_RECHECK = 0
           | live(s3.tail) & entry[s3.tail].row = s3.row & !freed[s3.tail] then
          pred := s3.tail;
        endif;
      endif;
      entry[slot].row := s3.row;
      entry[slot].owner := s3.owner;
      entry[slot].parked := 0;
      entry[slot].pred := pred;
      if pred = ENTRIES then
        entry[slot].st := e_next;
        started := true;
      else
        entry[slot].st := e_chain;
      endif;
      client[s3.owner].entry := slot;
      last_insert := slot;
    else
      last_insert := ENTRIES;
    endif;

    -- frees take effect, and successors of freed entries head their chains
    for e: entry_t do
      if freed[e] then
        for f: entry_t do
          if live(f) & entry[f].pred = e then
            entry[f].pred := ENTRIES;
            if entry[f].st = e_chain then
              entry[f].st := e_next;
              started := true;
            endif;
          endif;
        endfor;
        undefine entry[e];
        entry[e].st := e_free;
        entry[e].pred := ENTRIES;
        if last_insert = e then last_insert := ENTRIES; endif;
        if inval_entry = e then inval_entry := ENTRIES; endif;
      endif;
    endfor;

    -- epochs: a drain ends when the older epoch is empty, then entries that started
    -- blocking meanwhile take the next drain
    drain_ends := drain_active & in_flight[1 - epoch_q] = 0;
    if drain_ends then
      for e: entry_t do
        if entry[e].st = e_drain then
          entry[e].st := e_locked;
          client[entry[e].owner].st := c_locked;
        endif;
      endfor;
      drain_active := false;
    endif;
    if !drain_active then
      for e: entry_t do
        if entry[e].st = e_next then
          entry[e].st := e_drain;
          drain_active := true;
        endif;
      endfor;
      if drain_active then
        epoch_q := 1 - epoch_q;
      endif;
    endif;

    -- engine stages, one lock placed per cycle
    s3 := s2;
    if s1.valid then
      s2 := s1;
      s2.tail := tail_of(s1.row);
    else
      undefine s2;
      s2.valid := false;
    endif;
    if place != place_none then
      if place = place_host then
        stage.owner := host;
      else
        stage.owner := opt;
      endif;
      stage.valid := true;
      stage.row := client[stage.owner].row;
      stage.tail := ENTRIES;
      client[stage.owner].st := c_placed;
      s1 := stage;
    else
      undefine s1;
      s1.valid := false;
    endif;
  end;
end;

-- ownership

invariant "one blocking entry per row"
  forall e: entry_t do
    forall f: entry_t do
      e != f & blocking(e) & blocking(f) -> entry[e].row != entry[f].row
    endforall
  endforall;

invariant "host and optimizer never hold one row"
  !(client[host].st = c_locked & client[opt].st = c_locked
    & client[host].row = client[opt].row);

invariant "a held lock is its client's"
  forall e: entry_t do
    entry[e].st = e_locked -> client[entry[e].owner].st = c_locked
                             | client[entry[e].owner].st = c_release
  endforall;

-- order

invariant "no read of a locked row in flight"
  forall c: client_t do
    client[c].st = c_locked ->
      forall i: req_t do
        !(req[i].st = r_flight & req[i].row = client[c].row)
      endforall
  endforall;

invariant "held reads wait on a blocking entry or its ghost"
  forall i: req_t do
    req[i].st = r_held -> req[i].entry != ENTRIES
                          & (blocking(req[i].entry) | entry[req[i].entry].st = e_done)
  endforall;

-- progress

liveness "every lock is acknowledged"
  client[host].st != c_lock & client[host].st != c_placed
  & client[opt].st != c_lock & client[opt].st != c_placed;

liveness "every held read resumes"
  forall i: req_t do req[i].st != r_held & req[i].st != r_ready endforall;

const
  ENTRIES   : 2;
  BUCKETS   : 3;
  TUPLES    : 5;   -- tuples offered in one run
  SLOTS     : 3;   -- tuple buffer, shared by every pending list
  APPLY_MAX : 2;   -- inserts applied before a write-back is forced
  WRITES    : 2;   -- writes outstanding per ID
  -- 0 is the design. 1 to 5 are faults that the negative checks must catch:
  --   1  an entry is freed when its last write is issued, not at its B
  --   2  the free test misses a tuple whose compare hit the entry
  --   3  no allocation bypass from the action stage to the compare stage
  --   4  apply queueing by event, and a list-empty test blind to an append
  --   5  an apply ending as its write-back issues queues no new write-back
  VARIANT   : 0;

type
  entry_t  : 0..ENTRIES-1;
  bucket_t : 0..BUCKETS-1;
  tuple_t  : 0..TUPLES-1;
  slot_t   : 0..SLOTS-1;
  wslot_t  : 0..WRITES-1;
  copies_t : 0..2;
  image_t  : array [tuple_t] of copies_t;  -- copies of each tuple in a bucket

  write_t : record
    bucket : bucket_t;
    data   : image_t;
  end;

  entry_state_t : record
    valid       : boolean;
    tag         : bucket_t;
    reading     : boolean;         -- AR issued, R not taken
    image_valid : boolean;
    image       : image_t;         -- bucket RAM word of the entry
    list        : array [slot_t] of tuple_t;
    count       : 0..SLOTS;
    queued      : boolean;         -- in the apply queue
    wb_queued   : boolean;         -- in the write-back queue
    kick        : boolean;         -- apply request event, VARIANT 4 only
  end;

  id_writes_t : record
    q : array [wslot_t] of write_t;  -- AW issued, B not taken, oldest first
    n : 0..WRITES;
  end;

  state_t : record
    sent      : 0..TUPLES;
    bucket_of : array [tuple_t] of bucket_t;

    -- LOOKUP PIPELINE
    s1_valid : boolean;
    s1_tuple : tuple_t;
    s2_valid : boolean;
    s2_tuple : tuple_t;
    s2_hit   : boolean;
    s2_entry : entry_t;

    ent : array [entry_t] of entry_state_t;

    -- APPLY UNIT
    aq       : array [entry_t] of entry_t;
    aq_n     : 0..ENTRIES;
    busy     : boolean;
    busy_ent : entry_t;
    work     : image_t;
    applied  : 0..APPLY_MAX;

    -- WRITE-BACK QUEUE
    wq   : array [entry_t] of entry_t;
    wq_n : 0..ENTRIES;

    -- MEMORY
    writes     : array [entry_t] of id_writes_t;
    mem        : array [bucket_t] of image_t;
    last_write : array [bucket_t] of image_t;  -- data of the newest AW per bucket
  end;

var
  st : state_t;

-- HELPERS
function slots_used(s : state_t) : 0..SLOTS * ENTRIES;
var n : 0..SLOTS * ENTRIES;
begin
  n := 0;
  for e : entry_t do
    n := n + s.ent[e].count;
  end;
  return n;
end;

function buckets_used(s : state_t) : 0..BUCKETS;
var n : 0..BUCKETS;
begin
  n := 0;
  for t : tuple_t do
    if t < s.sent & s.bucket_of[t] >= n then
      n := s.bucket_of[t] + 1;
    end;
  end;
  return n;
end;

function bump(c : copies_t) : copies_t;
begin
  if c = 2 then return 2; else return c + 1; end;
end;

function drained(s : state_t) : boolean;
begin
  return s.sent = TUPLES & !s.s1_valid & !s.s2_valid & !s.busy
    & s.aq_n = 0 & s.wq_n = 0
    & (forall e : entry_t do !s.ent[e].valid & s.writes[e].n = 0 end);
end;

procedure clear_entry(var x : entry_state_t);
begin
  undefine x;
  x.valid := false;
  x.reading := false;
  x.image_valid := false;
  x.count := 0;
  x.queued := false;
  x.wb_queued := false;
  x.kick := false;
end;

-- START
startstate "reset"
begin
  undefine st;
  st.sent := 0;
  st.s1_valid := false;
  st.s2_valid := false;
  for e : entry_t do
    clear_entry(st.ent[e]);
    st.writes[e].n := 0;
  end;
  st.aq_n := 0;
  st.busy := false;
  st.wq_n := 0;
  for b : bucket_t do
    for t : tuple_t do
      st.mem[b][t] := 0;
      st.last_write[b][t] := 0;
    end;
  end;
end;

-- ONE CLOCK CYCLE
-- Every firing is one cycle. The rule reads the state before the edge (cur)
-- and writes the state after it (st); its parameters are what the memory and
-- the input do in that cycle.
-- in_bucket = BUCKETS: no tuple offered. r_id, b_id = ENTRIES: no response.
-- A tuple takes a bucket already used or the lowest unused one. Buckets are
-- symmetric, so every other order is a renaming of one of these.
ruleset in_bucket : 0..BUCKETS; aw_ready : boolean; r_id : 0..ENTRIES;
        b_id : 0..ENTRIES do
rule "cycle"
  (in_bucket = BUCKETS
    | (st.sent < TUPLES & in_bucket <= buckets_used(st)))
  & (!aw_ready | st.wq_n > 0)
  & (r_id = ENTRIES | st.ent[r_id].reading)
  & (b_id = ENTRIES | st.writes[b_id].n > 0)
==>
var
  cur          : state_t;
  s1_bucket    : bucket_t;
  s1_hit       : boolean;
  s1_entry     : entry_t;
  s2_go        : boolean;
  append       : boolean;     -- S2 appends to s2_entry this cycle
  alloc        : boolean;
  alloc_entry  : entry_t;
  found        : boolean;
  pop_ent      : entry_t;
  popping      : boolean;     -- apply unit takes the head of its list
  remaining    : 0..SLOTS;
  finish       : boolean;
  issue        : boolean;
  issue_ent    : entry_t;
  head_tuple   : tuple_t;
  k            : 0..SLOTS;
  blocked      : boolean;
begin
  cur := st;

  -- ACTION STAGE (S2)
  append := false;
  alloc := false;
  if cur.s2_valid then
    if cur.s2_hit then
      append := slots_used(cur) < SLOTS;
    else
      found := false;
      for e : entry_t do
        if !found & !cur.ent[e].valid then
          found := true;
          alloc_entry := e;
        end;
      end;
      alloc := found & slots_used(cur) < SLOTS;
    end;
  end;
  s2_go := !cur.s2_valid | append | alloc;
  if !s2_go & slots_used(cur) = SLOTS then
    cover "lookup stalls on a full tuple buffer" true;
  end;
  if !s2_go & slots_used(cur) < SLOTS then
    cover "miss stalls with every entry in use" true;
  end;

  -- COMPARE STAGE (S1)
  s1_hit := false;
  if cur.s1_valid then
    s1_bucket := cur.bucket_of[cur.s1_tuple];
    for e : entry_t do
      if cur.ent[e].valid & cur.ent[e].tag = s1_bucket then
        s1_hit := true;
        s1_entry := e;
      end;
    end;
    if VARIANT != 3 & alloc & cur.bucket_of[cur.s2_tuple] = s1_bucket then
      cover "tuple behind an allocation hits through the bypass" true;
      s1_hit := true;
      s1_entry := alloc_entry;
    end;
  end;

  -- APPLY UNIT
  popping := cur.busy;
  finish := false;
  if popping then
    pop_ent := cur.busy_ent;
    assert "apply on an empty list" cur.ent[pop_ent].count > 0;
    remaining := cur.ent[pop_ent].count - 1;
    if VARIANT != 4 & append & cur.s2_entry = pop_ent then
      remaining := remaining + 1;
    end;
    if append & cur.s2_entry = pop_ent & cur.ent[pop_ent].count = 1 then
      cover "append in the cycle the list empties" true;
    end;
    finish := remaining = 0 | cur.applied + 1 = APPLY_MAX;
    if finish & remaining > 0 then
      cover "write-back forced by the apply bound" true;
    end;
  end;

  -- WRITE-BACK ISSUE
  issue := aw_ready & cur.wq_n > 0;
  if issue then
    issue_ent := cur.wq[0];
    issue := cur.writes[issue_ent].n < WRITES;
    if !issue then
      cover "write-back waits for a B of its ID" true;
    end;
  end;

  -- TUPLE PIPELINE UPDATE
  if s2_go then
    if cur.s1_valid then
      st.s2_valid := true;
      st.s2_tuple := cur.s1_tuple;
      st.s2_hit := s1_hit;
      if s1_hit then
        st.s2_entry := s1_entry;
      else
        undefine st.s2_entry;
      end;
    else
      st.s2_valid := false;
      undefine st.s2_tuple;
      undefine st.s2_hit;
      undefine st.s2_entry;
    end;
    if in_bucket < BUCKETS then
      st.s1_valid := true;
      st.s1_tuple := cur.sent;
      st.bucket_of[cur.sent] := in_bucket;
      st.sent := cur.sent + 1;
    else
      st.s1_valid := false;
      undefine st.s1_tuple;
    end;
  end;

  -- PENDING LISTS
  if popping then
    for j : slot_t do
      if j + 1 < cur.ent[pop_ent].count then
        st.ent[pop_ent].list[j] := cur.ent[pop_ent].list[j + 1];
      else
        undefine st.ent[pop_ent].list[j];
      end;
    end;
    st.ent[pop_ent].count := cur.ent[pop_ent].count - 1;
  end;
  if append then
    assert "append to a free entry" cur.ent[cur.s2_entry].valid;
    if cur.ent[cur.s2_entry].count = 0 & cur.writes[cur.s2_entry].n > 0
       & !cur.ent[cur.s2_entry].wb_queued then
      cover "insert meets an outstanding write" true;
    end;
    k := st.ent[cur.s2_entry].count;
    st.ent[cur.s2_entry].list[k] := cur.s2_tuple;
    st.ent[cur.s2_entry].count := k + 1;
    if VARIANT = 4 & cur.ent[cur.s2_entry].count = 0
       & cur.ent[cur.s2_entry].image_valid & !cur.ent[cur.s2_entry].queued
       & !(cur.busy & cur.busy_ent = cur.s2_entry) then
      st.ent[cur.s2_entry].kick := true;
    end;
  end;
  if alloc then
    clear_entry(st.ent[alloc_entry]);
    st.ent[alloc_entry].valid := true;
    st.ent[alloc_entry].tag := cur.bucket_of[cur.s2_tuple];
    st.ent[alloc_entry].reading := true;
    st.ent[alloc_entry].list[0] := cur.s2_tuple;
    st.ent[alloc_entry].count := 1;
  end;

  -- WRITE ISSUE AND B
  if b_id < ENTRIES then
    st.mem[cur.writes[b_id].q[0].bucket] := cur.writes[b_id].q[0].data;
    for j : wslot_t do
      if j + 1 < cur.writes[b_id].n then
        st.writes[b_id].q[j] := cur.writes[b_id].q[j + 1];
      else
        undefine st.writes[b_id].q[j];
      end;
    end;
    st.writes[b_id].n := cur.writes[b_id].n - 1;
  end;
  if issue then
    if cur.busy & cur.busy_ent = issue_ent then
      cover "write issued while its entry is being applied" true;
    end;
    k := st.writes[issue_ent].n;
    st.writes[issue_ent].q[k].bucket := cur.ent[issue_ent].tag;
    st.writes[issue_ent].q[k].data := cur.ent[issue_ent].image;
    st.writes[issue_ent].n := k + 1;
    st.last_write[cur.ent[issue_ent].tag] := cur.ent[issue_ent].image;
    for j : entry_t do
      if j + 1 < cur.wq_n then
        st.wq[j] := cur.wq[j + 1];
      else
        undefine st.wq[j];
      end;
    end;
    st.wq_n := cur.wq_n - 1;
    st.ent[issue_ent].wb_queued := false;
  end;

  -- APPLY UPDATE
  if popping then
    head_tuple := cur.ent[pop_ent].list[0];
    st.work[head_tuple] := bump(cur.work[head_tuple]);
    if finish then
      st.ent[pop_ent].image := st.work;
      st.busy := false;
      undefine st.busy_ent;
      undefine st.work;
      undefine st.applied;
      -- A write-back leaving the queue this cycle carries the old image, so
      -- the entry is queued again.
      if !cur.ent[pop_ent].wb_queued
         | (VARIANT != 5 & issue & issue_ent = pop_ent) then
        if cur.ent[pop_ent].wb_queued then
          cover "write-back queued again in its issue cycle" true;
        end;
        st.wq[st.wq_n] := pop_ent;
        st.wq_n := st.wq_n + 1;
        st.ent[pop_ent].wb_queued := true;
      end;
      if VARIANT = 4 & remaining > 0 then
        st.ent[pop_ent].kick := true;
      end;
    else
      st.applied := cur.applied + 1;
    end;
  elsif cur.aq_n > 0 then
    st.busy := true;
    st.busy_ent := cur.aq[0];
    st.work := cur.ent[cur.aq[0]].image;
    st.applied := 0;
    st.ent[cur.aq[0]].queued := false;
    for j : entry_t do
      if j + 1 < cur.aq_n then
        st.aq[j] := cur.aq[j + 1];
      else
        undefine st.aq[j];
      end;
    end;
    st.aq_n := cur.aq_n - 1;
  end;

  -- APPLY QUEUE
  -- Queued when the image is valid, the list is not empty and the entry is
  -- neither queued nor applied. VARIANT 4 queues on events instead.
  found := false;
  for e : entry_t do
    if !found & !cur.ent[e].queued & !(cur.busy & cur.busy_ent = e) then
      if VARIANT = 4 then
        found := cur.ent[e].kick;
      else
        found := cur.ent[e].valid & cur.ent[e].image_valid
          & cur.ent[e].count > 0;
      end;
      if found then
        st.aq[st.aq_n] := e;
        st.aq_n := st.aq_n + 1;
        st.ent[e].queued := true;
        st.ent[e].kick := false;
      end;
    end;
  end;

  -- READ DATA
  if r_id < ENTRIES then
    if exists j : entry_t do cur.writes[j].n > 0 end then
      cover "read data returns with a write outstanding" true;
    end;
    assert "stale read"
      cur.mem[cur.ent[r_id].tag] = cur.last_write[cur.ent[r_id].tag];
    st.ent[r_id].reading := false;
    st.ent[r_id].image_valid := true;
    st.ent[r_id].image := cur.mem[cur.ent[r_id].tag];
    if VARIANT = 4 then
      st.ent[r_id].kick := true;
    end;
  end;

  -- FREE
  -- Freed with an empty list and every B taken. An entry that a tuple in
  -- either lookup stage has hit stays, because its append is still to come.
  for e : entry_t do
    blocked := !cur.ent[e].valid | !cur.ent[e].image_valid
      | cur.ent[e].count > 0 | cur.ent[e].queued | cur.ent[e].wb_queued
      | (cur.busy & cur.busy_ent = e)
      | (cur.s2_valid & cur.s2_hit & cur.s2_entry = e);
    if VARIANT != 1 & cur.writes[e].n > 0 then
      blocked := true;
    end;
    if VARIANT != 2 & s1_hit & s1_entry = e then
      blocked := true;
    end;
    if !blocked then
      clear_entry(st.ent[e]);
    end;
  end;
end;
end;

-- PROPERTIES
invariant "one entry per bucket"
  forall a : entry_t do forall b : entry_t do
    (a != b & st.ent[a].valid & st.ent[b].valid)
      -> st.ent[a].tag != st.ent[b].tag
  end end;

invariant "no tuple stored twice"
  forall t : tuple_t do
    (forall b : bucket_t do st.mem[b][t] <= 1 end)
    & (forall e : entry_t do st.ent[e].image_valid -> st.ent[e].image[t] <= 1 end)
    & (st.busy -> st.work[t] <= 1)
  end;

invariant "every insert in memory exactly once"
  drained(st) ->
    forall t : tuple_t do forall b : bucket_t do
      st.mem[b][t] = (b = st.bucket_of[t] ? 1 : 0)
    end end;

liveness "drains" drained(st);

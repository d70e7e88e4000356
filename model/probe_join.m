const
  ENTRIES : 2;
  BUCKETS : 2;
  PROBES  : 5;   -- probes offered in one run
  SLOTS   : 3;   -- probe buffer, shared by every list
  LINKS   : 2;   -- longest chain, home bucket included
  -- 0 is the design. 1 to 3 are faults that the negative checks must catch:
  --   1  an entry stays open until the walk of its home bucket ends
  --   2  no buffer credit, so the action stage can stall holding a hit
  --   3  lookup compares every entry in use, not only open ones
  VARIANT : 0;

type
  entry_t  : 0..ENTRIES-1;
  bucket_t : 0..BUCKETS-1;
  probe_t  : 0..PROBES-1;
  slot_t   : 0..SLOTS-1;
  link_t   : 0..LINKS-1;
  seen_t   : 0..2;

  entry_state_t : record
    valid  : boolean;
    tag    : bucket_t;
    open   : boolean;
    beats  : 0..2;                -- beats still to come of the current read
    link   : link_t;              -- chain position of the current read
    landed : boolean;             -- both beats in the bucket RAM, not walked
    queued : boolean;             -- in the walk queue
    list   : array [slot_t] of probe_t;
    count  : 0..SLOTS;
  end;

  state_t : record
    chain     : array [bucket_t] of 1..LINKS;
    sent      : 0..PROBES;
    bucket_of : array [probe_t] of bucket_t;

    -- LOOKUP PIPELINE
    s1_valid : boolean;
    s1_probe : probe_t;
    s2_valid : boolean;
    s2_probe : probe_t;
    s2_hit   : boolean;
    s2_entry : entry_t;

    ent : array [entry_t] of entry_state_t;

    -- WALK
    wq       : array [entry_t] of entry_t;
    wq_n     : 0..ENTRIES;
    busy     : boolean;
    busy_ent : entry_t;
    pos      : slot_t;

    -- CHECKING ONLY
    seen    : array [probe_t] of array [link_t] of seen_t;
    retired : array [probe_t] of boolean;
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
  for p : probe_t do
    if p < s.sent & s.bucket_of[p] >= n then
      n := s.bucket_of[p] + 1;
    end;
  end;
  return n;
end;

function drained(s : state_t) : boolean;
begin
  return s.sent = PROBES & !s.s1_valid & !s.s2_valid & !s.busy & s.wq_n = 0
    & (forall e : entry_t do !s.ent[e].valid end);
end;

procedure clear_entry(var x : entry_state_t);
begin
  undefine x;
  x.valid := false;
  x.open := false;
  x.beats := 0;
  x.landed := false;
  x.queued := false;
  x.count := 0;
end;

-- START
-- Every pair of chain lengths is a start state.
ruleset len0 : 1..LINKS; len1 : 1..LINKS do
startstate "reset"
begin
  undefine st;
  st.chain[0] := len0;
  st.chain[1] := len1;
  st.sent := 0;
  st.s1_valid := false;
  st.s2_valid := false;
  for e : entry_t do
    clear_entry(st.ent[e]);
  end;
  st.wq_n := 0;
  st.busy := false;
  for p : probe_t do
    for l : link_t do
      st.seen[p][l] := 0;
    end;
    st.retired[p] := false;
  end;
end;
end;

-- ONE CLOCK CYCLE
-- Every firing is one cycle. The rule reads the state before the edge (cur)
-- and writes the state after it (st). in_bucket = BUCKETS offers no probe,
-- r_id = ENTRIES takes no read beat, and stall holds the walk as a full
-- result queue does. A probe takes a bucket already used or the lowest unused
-- one, since buckets are symmetric.
ruleset in_bucket : 0..BUCKETS; r_id : 0..ENTRIES; stall : boolean do
rule "cycle"
  (in_bucket = BUCKETS
    | (st.sent < PROBES & in_bucket <= buckets_used(st)))
  & (r_id = ENTRIES | st.ent[r_id].beats > 0)
  & (!stall | st.busy)
==>
var
  cur         : state_t;
  s1_bucket   : bucket_t;
  s1_hit      : boolean;
  s1_entry    : entry_t;
  s2_go       : boolean;
  append      : boolean;
  alloc       : boolean;
  alloc_entry : entry_t;
  found       : boolean;
  credit      : boolean;
  push_ent    : entry_t;
  walk_ent    : entry_t;
  walk_probe  : probe_t;
  walk_last   : boolean;
  k           : 0..SLOTS;
begin
  cur := st;

  -- ACTION STAGE (S2)
  -- A probe enters the pipeline only with a buffer slot for it, so a hit
  -- never waits here.
  append := false;
  alloc := false;
  if cur.s2_valid then
    if cur.s2_hit then
      append := VARIANT != 2 | slots_used(cur) < SLOTS;
    else
      found := false;
      for e : entry_t do
        if !found & !cur.ent[e].valid then
          found := true;
          alloc_entry := e;
        end;
      end;
      alloc := found & (VARIANT != 2 | slots_used(cur) < SLOTS);
      if !found then
        cover "miss waits for a free entry" true;
      end;
    end;
  end;
  s2_go := !cur.s2_valid | append | alloc;

  -- COMPARE STAGE (S1)
  s1_hit := false;
  if cur.s1_valid then
    s1_bucket := cur.bucket_of[cur.s1_probe];
    for e : entry_t do
      if cur.ent[e].valid & cur.ent[e].tag = s1_bucket
         & (cur.ent[e].open | VARIANT = 3) then
        s1_hit := true;
        s1_entry := e;
      end;
    end;
    if alloc & cur.bucket_of[cur.s2_probe] = s1_bucket then
      cover "probe behind an allocation joins through the bypass" true;
      s1_hit := true;
      s1_entry := alloc_entry;
    end;
    if s1_hit & r_id = s1_entry & cur.ent[r_id].beats = 2 then
      cover "probe compares in the cycle the first beat is taken" true;
    end;
    if !s1_hit & (exists e : entry_t do
                    cur.ent[e].valid & cur.ent[e].tag = s1_bucket end) then
      cover "probe finds only a closed entry of its bucket" true;
    end;
  end;

  -- PROBE PIPELINE UPDATE
  credit := slots_used(cur) + (cur.s1_valid ? 1 : 0)
    + (cur.s2_valid ? 1 : 0) < SLOTS;
  if VARIANT = 2 then
    credit := true;
  end;
  if s2_go then
    if cur.s1_valid then
      st.s2_valid := true;
      st.s2_probe := cur.s1_probe;
      st.s2_hit := s1_hit;
      if s1_hit then
        st.s2_entry := s1_entry;
      else
        undefine st.s2_entry;
      end;
    else
      st.s2_valid := false;
      undefine st.s2_probe;
      undefine st.s2_hit;
      undefine st.s2_entry;
    end;
    if in_bucket < BUCKETS & credit then
      st.s1_valid := true;
      st.s1_probe := cur.sent;
      st.bucket_of[cur.sent] := in_bucket;
      st.sent := cur.sent + 1;
    else
      st.s1_valid := false;
      undefine st.s1_probe;
    end;
  end;

  -- JOIN AND ALLOCATE
  if append then
    assert "join of a free entry" cur.ent[cur.s2_entry].valid;
    if !cur.ent[cur.s2_entry].open then
      cover "join lands after the entry closed" true;
    end;
    k := cur.ent[cur.s2_entry].count;
    st.ent[cur.s2_entry].list[k] := cur.s2_probe;
    st.ent[cur.s2_entry].count := k + 1;
  end;
  if alloc then
    clear_entry(st.ent[alloc_entry]);
    st.ent[alloc_entry].valid := true;
    st.ent[alloc_entry].tag := cur.bucket_of[cur.s2_probe];
    st.ent[alloc_entry].open := true;
    st.ent[alloc_entry].beats := 2;
    st.ent[alloc_entry].link := 0;
    st.ent[alloc_entry].list[0] := cur.s2_probe;
    st.ent[alloc_entry].count := 1;
  end;

  -- READ BEATS
  if r_id < ENTRIES then
    if cur.ent[r_id].beats = 2 then
      if VARIANT != 1 then
        st.ent[r_id].open := false;
      end;
      if exists e : entry_t do e != r_id & cur.ent[e].beats = 1 end then
        cover "read beats of two IDs interleave" true;
      end;
    else
      st.ent[r_id].landed := true;
    end;
    st.ent[r_id].beats := cur.ent[r_id].beats - 1;
  end;

  -- WALK QUEUE
  found := false;
  for e : entry_t do
    if !found & cur.ent[e].landed & !cur.ent[e].queued
       & !(cur.busy & cur.busy_ent = e) then
      found := true;
      push_ent := e;
      st.ent[e].queued := true;
    end;
  end;

  -- WALK
  -- One probe per cycle against the bucket in the RAM. After the last probe
  -- the entry hops with its own ID or, at the chain end, retires its list.
  if cur.busy then
    if !stall then
      walk_ent := cur.busy_ent;
      walk_probe := cur.ent[walk_ent].list[cur.pos];
      st.seen[walk_probe][cur.ent[walk_ent].link] :=
        cur.seen[walk_probe][cur.ent[walk_ent].link] + 1;
      walk_last := cur.pos + 1 = cur.ent[walk_ent].count;
      if walk_last then
        st.busy := false;
        undefine st.busy_ent;
        undefine st.pos;
        st.ent[walk_ent].landed := false;
        if VARIANT = 1 & cur.ent[walk_ent].link = 0 then
          st.ent[walk_ent].open := false;
        end;
        if cur.ent[walk_ent].link + 1 < cur.chain[cur.ent[walk_ent].tag] then
          cover "entry hops with its own ID" true;
          st.ent[walk_ent].link := cur.ent[walk_ent].link + 1;
          st.ent[walk_ent].beats := 2;
        else
          for j : slot_t do
            if j < st.ent[walk_ent].count then
              st.retired[st.ent[walk_ent].list[j]] := true;
            end;
          end;
          if st.ent[walk_ent].count > 1 then
            cover "entry closes with two probes" true;
          end;
          clear_entry(st.ent[walk_ent]);
        end;
      else
        st.pos := cur.pos + 1;
      end;
    end;
  elsif cur.wq_n > 0 then
    st.busy := true;
    st.busy_ent := cur.wq[0];
    st.pos := 0;
    st.ent[cur.wq[0]].queued := false;
    for j : entry_t do
      if j + 1 < cur.wq_n then
        st.wq[j] := cur.wq[j + 1];
      else
        undefine st.wq[j];
      end;
    end;
    st.wq_n := cur.wq_n - 1;
  end;
  if found then
    st.wq[st.wq_n] := push_ent;
    st.wq_n := st.wq_n + 1;
  end;
end;
end;

-- PROPERTIES
invariant "one open entry per bucket"
  forall a : entry_t do forall b : entry_t do
    (a != b & st.ent[a].valid & st.ent[b].valid
      & st.ent[a].open & st.ent[b].open)
      -> st.ent[a].tag != st.ent[b].tag
  end end;

invariant "no probe sees a bucket twice"
  forall p : probe_t do forall l : link_t do st.seen[p][l] <= 1 end end;

invariant "a retired probe has seen its whole chain"
  forall p : probe_t do
    st.retired[p] ->
      forall l : link_t do
        st.seen[p][l] = (l < st.chain[st.bucket_of[p]] ? 1 : 0)
      end
  end;

invariant "every probe retires"
  drained(st) -> forall p : probe_t do st.retired[p] end;

liveness "drains" drained(st);

const
  ENTRIES    : 2;
  HOMES      : 3;   -- home buckets
  OVERFLOW   : 2;   -- overflow buckets in the larger region
  HOME_SLOTS : 1;   -- group slots of a home bucket
  OVF_SLOTS  : 2;   -- group slots of an overflow bucket
  SLOTS      : 2;   -- the larger of the two
  KEYS       : 4;
  TUPLES     : 4;   -- tuples offered in one run
  TURN       : 2;   -- tuples applied in one apply turn
  WRITES     : 2;   -- writes outstanding per ID
  -- 0 is the design. 1 to 8 are faults that the negative checks must catch:
  --   1  the overflow bucket is taken mid-pass and the pass goes on in it
  --   2  the home re-read is an event at the end of a pass away from home
  --   3  no home-open bit, so the pass list follows the entry to the hop
  --   4  the home re-read does not wait for the B responses
  --   5  a tuple appended in the cycle of a commit joins the hop bucket's pass
  --   6  a tuple appended in the cycle of a home re-read stays in the
  --      next-pass list
  --   7  an entry is freed with writes outstanding
  --   8  no allocation bypass from the action stage to the compare stage
  VARIANT    : 0;

type
  entry_t  : 0..ENTRIES-1;
  home_t   : 0..HOMES-1;
  bucket_t : 0..HOMES+OVERFLOW-1;
  key_t    : 0..KEYS-1;
  count_t  : 0..TUPLES;
  slot_t   : 0..SLOTS-1;
  index_t  : 0..TUPLES-1;
  wslot_t  : 0..WRITES-1;
  write_t  : 0..ENTRIES*WRITES-1;         -- ID times WRITES plus position

  image_t : record
    n      : 0..SLOTS;                   -- slot j valid when n > j
    key    : array [slot_t] of key_t;
    count  : array [slot_t] of count_t;
    linked : boolean;                    -- next-valid
    next   : bucket_t;
  end;

  list_t : record
    n : 0..TUPLES;
    k : array [index_t] of key_t;        -- keys of the waiting tuples
  end;

  entry_state_t : record
    valid       : boolean;
    home        : home_t;
    at          : bucket_t;              -- bucket of the image or read
    home_open   : boolean;
    reading     : boolean;               -- AR issued, R not taken
    image_valid : boolean;
    queued      : boolean;               -- in the apply queue
    reread_req  : boolean;               -- VARIANT 2 only
  end;

  state_t : record
    -- INPUT
    sent      : 0..TUPLES;
    keys_used : 0..KEYS;
    home_of   : array [key_t] of home_t;
    accepted  : array [key_t] of count_t;
    dropped   : array [key_t] of count_t;

    -- LOOKUP PIPELINE
    s1_valid : boolean;
    s1_key   : key_t;
    s2_valid : boolean;
    s2_key   : key_t;
    s2_hit   : boolean;
    s2_entry : entry_t;

    ent       : array [entry_t] of entry_state_t;
    image     : array [entry_t] of image_t;  -- bucket RAM row of the entry
    pass      : array [entry_t] of list_t;
    next_pass : array [entry_t] of list_t;

    -- APPLY UNIT
    aq       : array [entry_t] of entry_t;
    aq_n     : 0..ENTRIES;
    busy     : boolean;
    busy_ent : entry_t;
    work     : image_t;
    created  : array [slot_t] of boolean;  -- group made in this turn
    dirty    : boolean;
    applied  : 0..TURN;
    hop      : list_t;

    -- OVERFLOW REGION
    limit : 1..OVERFLOW;
    bump  : 0..OVERFLOW;

    -- MEMORY
    -- Writes of one ID complete in order, oldest first.
    writes     : array [entry_t] of 0..WRITES;  -- AW issued, B not taken
    w_bucket   : array [write_t] of bucket_t;
    w_data     : array [write_t] of image_t;
    mem        : array [bucket_t] of image_t;
    last_write : array [bucket_t] of image_t;  -- data of the newest AW per bucket
  end;

var
  st : state_t;

-- HELPERS
function homes_used(s : state_t) : 0..HOMES;
var n : 0..HOMES;
begin
  n := 0;
  for k : key_t do
    if k < s.keys_used & s.home_of[k] >= n then
      n := s.home_of[k] + 1;
    end;
  end;
  return n;
end;

function capacity(b : bucket_t) : 0..SLOTS;
begin
  if b < HOMES then return HOME_SLOTS; else return OVF_SLOTS; end;
end;

function holds(x : image_t; k : key_t) : 0..SLOTS;
var n : 0..SLOTS;
begin
  n := 0;
  for j : slot_t do
    if j < x.n & x.key[j] = k then
      n := n + 1;
    end;
  end;
  return n;
end;

function total(x : image_t; k : key_t) : 0..SLOTS * TUPLES;
var n : 0..SLOTS * TUPLES;
begin
  n := 0;
  for j : slot_t do
    if j < x.n & x.key[j] = k then
      n := n + x.count[j];
    end;
  end;
  return n;
end;

function held_elsewhere(s : state_t; b : bucket_t; k : key_t)
  : 0..SLOTS * (HOMES + OVERFLOW);
var n : 0..SLOTS * (HOMES + OVERFLOW);
begin
  n := 0;
  for c : bucket_t do
    if c != b then
      n := n + holds(s.last_write[c], k);
    end;
  end;
  return n;
end;

function memory_count(s : state_t; k : key_t)
  : 0..SLOTS * TUPLES * (HOMES + OVERFLOW);
var n : 0..SLOTS * TUPLES * (HOMES + OVERFLOW);
begin
  n := 0;
  for b : bucket_t do
    n := n + total(s.mem[b], k);
  end;
  return n;
end;

function drained(s : state_t) : boolean;
begin
  return s.sent = TUPLES & !s.s1_valid & !s.s2_valid & !s.busy & s.aq_n = 0
    & (forall e : entry_t do !s.ent[e].valid & s.writes[e] = 0 end);
end;

-- A key is held by at most one slot of memory, one slot of the newest writes
-- of all buckets, and one slot of an entry's image (the working image while
-- it is applied) together with the newest writes of the other buckets.
function no_key_twice() : boolean;
var
  in_mem     : 0..SLOTS * (HOMES + OVERFLOW);
  in_written : 0..SLOTS * (HOMES + OVERFLOW);
  in_image   : 0..SLOTS;
  written_at : 0..SLOTS;
begin
  for k : key_t do
    in_mem := 0;
    in_written := 0;
    for b : bucket_t do
      for j : slot_t do
        if j < st.mem[b].n & st.mem[b].key[j] = k then
          in_mem := in_mem + 1;
        end;
        if j < st.last_write[b].n & st.last_write[b].key[j] = k then
          in_written := in_written + 1;
        end;
      end;
    end;
    if in_mem > 1 | in_written > 1 then
      return false;
    end;
    for e : entry_t do
      if st.ent[e].valid & (st.ent[e].image_valid | (st.busy & st.busy_ent = e))
      then
        in_image := 0;
        written_at := 0;
        for j : slot_t do
          if st.busy & st.busy_ent = e then
            if j < st.work.n & st.work.key[j] = k then
              in_image := in_image + 1;
            end;
          elsif j < st.image[e].n & st.image[e].key[j] = k then
            in_image := in_image + 1;
          end;
          if j < st.last_write[st.ent[e].at].n
             & st.last_write[st.ent[e].at].key[j] = k then
            written_at := written_at + 1;
          end;
        end;
        if in_image + in_written - written_at > 1 then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

procedure clear_image(var x : image_t);
begin
  x.n := 0;
  for j : slot_t do
    x.key[j] := 0;
    x.count[j] := 0;
  end;
  x.linked := false;
  x.next := 0;
end;

procedure clear_list(var l : list_t);
begin
  undefine l;
  l.n := 0;
end;

procedure push(var l : list_t; k : key_t);
begin
  assert "list overflow" l.n < TUPLES;
  l.k[l.n] := k;
  l.n := l.n + 1;
end;

procedure pop(var l : list_t);
begin
  for j : index_t do
    if j + 1 < l.n then
      l.k[j] := l.k[j + 1];
    else
      undefine l.k[j];
    end;
  end;
  l.n := l.n - 1;
end;

-- l := l followed by m
procedure concat(var l : list_t; m : list_t);
begin
  for j : index_t do
    if j < m.n then
      push(l, m.k[j]);
    end;
  end;
end;

procedure clear_entry(var s : state_t; e : entry_t);
begin
  undefine s.ent[e];
  s.ent[e].valid := false;
  s.ent[e].home_open := false;
  s.ent[e].reading := false;
  s.ent[e].image_valid := false;
  s.ent[e].queued := false;
  s.ent[e].reread_req := false;
  undefine s.image[e];
  clear_list(s.pass[e]);
  clear_list(s.next_pass[e]);
end;

procedure idle_apply(var s : state_t);
begin
  s.busy := false;
  undefine s.busy_ent;
  undefine s.work;
  undefine s.created;
  undefine s.dirty;
  undefine s.applied;
  clear_list(s.hop);
end;

-- START
-- The overflow region holds one or two buckets.
ruleset region : 1..OVERFLOW do
startstate "reset"
begin
  undefine st;
  st.sent := 0;
  st.keys_used := 0;
  for k : key_t do
    st.accepted[k] := 0;
    st.dropped[k] := 0;
  end;
  st.s1_valid := false;
  st.s2_valid := false;
  for e : entry_t do
    clear_entry(st, e);
    st.writes[e] := 0;
  end;
  st.aq_n := 0;
  idle_apply(st);
  st.limit := region;
  st.bump := 0;
  for b : bucket_t do
    clear_image(st.mem[b]);
    clear_image(st.last_write[b]);
  end;
end;
end;

-- ONE CLOCK CYCLE
-- Every firing is one cycle. The rule reads the state before the edge (cur)
-- and writes the state after it (st); its parameters are what the input and
-- the memory do in that cycle.
-- in_key = KEYS: no tuple offered. r_id, b_id = ENTRIES: no response.
-- A tuple takes a key already used or the lowest unused one, and a new key
-- takes a home bucket already used or the lowest unused one. Keys and home
-- buckets are symmetric, so every other choice is a renaming of these.
ruleset in_key : 0..KEYS; in_home : home_t; r_id : 0..ENTRIES;
        b_id : 0..ENTRIES do
rule "cycle"
  ((in_key = KEYS & in_home = 0)
    | (in_key < KEYS & st.sent < TUPLES
       & ((in_key < st.keys_used & in_home = 0)
          | (in_key = st.keys_used & in_home <= homes_used(st)))))
  & (r_id = ENTRIES | st.ent[r_id].reading)
  & (b_id = ENTRIES | st.writes[b_id] > 0)
==>
var
  cur         : state_t;
  s1_home     : home_t;
  s1_hit      : boolean;
  s1_entry    : entry_t;
  s2_go       : boolean;
  append      : boolean;
  alloc       : boolean;
  alloc_entry : entry_t;
  found       : boolean;
  e           : entry_t;
  key         : key_t;
  slot        : slot_t;
  work        : image_t;
  created     : array [slot_t] of boolean;
  dirty       : boolean;
  hop         : list_t;
  popping     : boolean;
  early       : boolean;
  remaining   : 0..TUPLES;
  finish      : boolean;
  commit      : boolean;
  take        : boolean;
  exhausted   : boolean;
  target      : bucket_t;
  reread      : array [entry_t] of boolean;
  pass        : list_t;
  next_pass   : list_t;
  open        : boolean;
  k           : 0..ENTRIES * WRITES;
  blocked     : boolean;
begin
  cur := st;

  -- ACTION STAGE (S2)
  append := false;
  alloc := false;
  if cur.s2_valid then
    if cur.s2_hit then
      append := true;
    else
      found := false;
      for x : entry_t do
        if !found & !cur.ent[x].valid then
          found := true;
          alloc_entry := x;
        end;
      end;
      alloc := found;
      if !found then
        cover "miss stalls with every entry in use" true;
      end;
    end;
  end;
  s2_go := !cur.s2_valid | append | alloc;

  -- COMPARE STAGE (S1)
  s1_hit := false;
  if cur.s1_valid then
    s1_home := cur.home_of[cur.s1_key];
    for x : entry_t do
      if cur.ent[x].valid & cur.ent[x].home = s1_home then
        s1_hit := true;
        s1_entry := x;
      end;
    end;
    if VARIANT != 8 & alloc & cur.home_of[cur.s2_key] = s1_home then
      cover "tuple behind an allocation hits through the bypass" true;
      s1_hit := true;
      s1_entry := alloc_entry;
    end;
  end;

  -- APPLY STEP
  -- One tuple per cycle against the working image: update on a match,
  -- insert at the tail of the chain with a free slot, else the hop list.
  popping := cur.busy;
  early := false;
  finish := false;
  commit := false;
  take := false;
  exhausted := false;
  if popping then
    e := cur.busy_ent;
    assert "apply on an empty pass list" cur.pass[e].n > 0;
    key := cur.pass[e].k[0];
    work := cur.work;
    created := cur.created;
    dirty := cur.dirty;
    hop := cur.hop;
    found := false;
    for j : slot_t do
      if j < work.n & work.key[j] = key then
        found := true;
        slot := j;
      end;
    end;
    if found then
      if created[slot] then
        cover "tuple matches a group created earlier in its turn" true;
      end;
      if cur.ent[e].at >= HOMES & !created[slot] then
        cover "tuple matches a group of an overflow bucket" true;
      end;
      work.count[slot] := work.count[slot] + 1;
      dirty := true;
    elsif work.n < capacity(cur.ent[e].at) then
      assert "a bucket with next-valid set has a free slot" !work.linked;
      if work.n > 0 then
        cover "group inserted behind another" true;
      end;
      work.key[work.n] := key;
      work.count[work.n] := 1;
      created[work.n] := true;
      work.n := work.n + 1;
      dirty := true;
    else
      if work.linked then
        cover "tuple moves to the hop list of a linked bucket" true;
      else
        cover "tuple moves to the hop list of the last bucket" true;
      end;
      if hop.n > 0 then
        cover "hop list of two tuples" true;
      end;
      push(hop, key);
      if VARIANT = 1 & !work.linked & cur.bump < cur.limit then
        early := true;
      end;
    end;

    open := cur.ent[e].home_open | VARIANT = 3;
    remaining := cur.pass[e].n - 1;
    if append & cur.s2_entry = e & open then
      remaining := remaining + 1;
    end;
    if append & cur.s2_entry = e & cur.pass[e].n = 1 then
      cover "append in the cycle the pass list empties" true;
    end;
    finish := remaining = 0 | cur.applied + 1 = TURN | early;
    if finish & remaining > 0 & hop.n = 0 then
      cover "turn ends at the bound with the pass unfinished" true;
    end;

    -- COMMIT TO A HOP
    if finish & hop.n > 0 then
      if work.linked then
        commit := true;
        target := work.next;
        cover "commit reads the next bucket" true;
      elsif cur.bump < cur.limit then
        commit := true;
        take := true;
        target := HOMES + cur.bump;
        cover "commit takes an overflow bucket" true;
      else
        exhausted := true;
        cover "overflow region exhausted" true;
      end;
      if commit & remaining > 0 then
        cover "commit with tuples left in the pass list" true;
      end;
      if commit & !cur.ent[e].home_open then
        cover "second hop of one walk" true;
      end;
    end;
  end;

  -- HOME RE-READ
  -- A state rule: away from home, next-pass list waiting, no pass queued or
  -- running, no read outstanding and every write answered.
  for x : entry_t do
    reread[x] := cur.ent[x].valid & !cur.ent[x].home_open & VARIANT != 3
      & cur.next_pass[x].n > 0 & cur.pass[x].n = 0
      & !cur.ent[x].queued & !(cur.busy & cur.busy_ent = x)
      & !cur.ent[x].reading
      & (cur.writes[x] = 0 | VARIANT = 4)
      & (cur.ent[x].reread_req | VARIANT != 2);
  end;

  -- LOOKUP PIPELINE UPDATE
  if s2_go then
    if cur.s1_valid then
      st.s2_valid := true;
      st.s2_key := cur.s1_key;
      st.s2_hit := s1_hit;
      if s1_hit then
        st.s2_entry := s1_entry;
      else
        undefine st.s2_entry;
      end;
    else
      st.s2_valid := false;
      undefine st.s2_key;
      undefine st.s2_hit;
      undefine st.s2_entry;
    end;
    if in_key < KEYS then
      st.s1_valid := true;
      st.s1_key := in_key;
      if in_key = cur.keys_used then
        st.home_of[in_key] := in_home;
        st.keys_used := cur.keys_used + 1;
      end;
      st.accepted[in_key] := cur.accepted[in_key] + 1;
      st.sent := cur.sent + 1;
    else
      st.s1_valid := false;
      undefine st.s1_key;
    end;
  end;

  -- LISTS
  -- A tuple appended in the cycle of a commit or a re-read goes to the list
  -- that the home-open bit selects after the edge.
  for x : entry_t do
    if cur.ent[x].valid then
      pass := cur.pass[x];
      next_pass := cur.next_pass[x];
      open := cur.ent[x].home_open;
      if popping & x = e then
        pop(pass);
      end;
      if commit & x = e then
        if VARIANT = 3 | early then
          next_pass := hop;
          concat(next_pass, pass);
          pass := next_pass;
          next_pass := cur.next_pass[x];
        else
          concat(pass, next_pass);
          next_pass := pass;
          pass := hop;
        end;
        open := false;
      end;
      if reread[x] then
        cover "home re-read" true;
        pass := next_pass;
        clear_list(next_pass);
        open := true;
      end;
      if append & cur.s2_entry = x then
        if commit & x = e then
          cover "append in the cycle of a commit" true;
        end;
        if reread[x] then
          cover "append in the cycle of a home re-read" true;
        end;
        if !cur.ent[x].home_open & !reread[x] then
          cover "tuple waits for a home re-read" true;
        end;
        if !cur.ent[x].image_valid & cur.ent[x].home_open
           & cur.ent[x].at = cur.ent[x].home then
          cover "tuple joins the pass during its home read" true;
        end;
        if VARIANT = 6 & reread[x] then
          push(next_pass, cur.s2_key);
        elsif open | VARIANT = 3
           | (VARIANT = 5 & commit & x = e & cur.ent[x].home_open) then
          push(pass, cur.s2_key);
        else
          push(next_pass, cur.s2_key);
        end;
      end;
      st.pass[x] := pass;
      st.next_pass[x] := next_pass;
      st.ent[x].home_open := open;
      if reread[x] then
        st.ent[x].at := cur.ent[x].home;
        st.ent[x].reading := true;
        st.ent[x].image_valid := false;
        undefine st.image[x];
        st.ent[x].reread_req := false;
      end;
    elsif append & cur.s2_entry = x then
      error "append to a free entry";
    end;
  end;
  if alloc then
    clear_entry(st, alloc_entry);
    st.ent[alloc_entry].valid := true;
    st.ent[alloc_entry].home := cur.home_of[cur.s2_key];
    st.ent[alloc_entry].at := cur.home_of[cur.s2_key];
    st.ent[alloc_entry].home_open := true;
    st.ent[alloc_entry].reading := true;
    push(st.pass[alloc_entry], cur.s2_key);
  end;

  -- B RESPONSE
  -- Memory performs a write when its B is sent.
  if b_id < ENTRIES then
    k := b_id * WRITES;
    st.mem[cur.w_bucket[k]] := cur.w_data[k];
    for j : wslot_t do
      if j + 1 < cur.writes[b_id] then
        st.w_bucket[k + j] := cur.w_bucket[k + j + 1];
        st.w_data[k + j] := cur.w_data[k + j + 1];
      else
        undefine st.w_bucket[k + j];
        undefine st.w_data[k + j];
      end;
    end;
    st.writes[b_id] := cur.writes[b_id] - 1;
  end;

  -- APPLY UPDATE
  if popping then
    if finish then
      if take then
        work.linked := true;
        work.next := target;
        dirty := true;
      end;
      if dirty then
        assert "write beyond the per-ID limit" st.writes[e] < WRITES;
        k := e * WRITES + st.writes[e];
        st.w_bucket[k] := cur.ent[e].at;
        st.w_data[k] := work;
        st.writes[e] := st.writes[e] + 1;
        st.last_write[cur.ent[e].at] := work;
      end;
      if exhausted then
        for j : index_t do
          if j < hop.n then
            assert "dropped tuple has a group in its chain"
              holds(work, hop.k[j]) + held_elsewhere(cur, cur.ent[e].at, hop.k[j])
              = 0;
            st.dropped[hop.k[j]] := st.dropped[hop.k[j]] + 1;
          end;
        end;
      end;
      if commit then
        st.ent[e].at := target;
        if take then
          st.bump := cur.bump + 1;
          clear_image(st.image[e]);
        else
          st.ent[e].reading := true;
          st.ent[e].image_valid := false;
          undefine st.image[e];
        end;
      else
        st.image[e] := work;
        if VARIANT = 2 & !cur.ent[e].home_open & st.pass[e].n = 0
           & cur.next_pass[e].n > 0 then
          st.ent[e].reread_req := true;
        end;
      end;
      idle_apply(st);
    else
      st.work := work;
      st.created := created;
      st.dirty := dirty;
      st.applied := cur.applied + 1;
      st.hop := hop;
    end;
  elsif cur.aq_n > 0 then
    st.busy := true;
    st.busy_ent := cur.aq[0];
    st.work := cur.image[cur.aq[0]];
    for j : slot_t do
      st.created[j] := false;
    end;
    st.dirty := false;
    st.applied := 0;
    clear_list(st.hop);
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
  -- Queued when the image is valid, the pass list is not empty, the entry is
  -- neither queued nor applied and its ID can take one more write.
  found := false;
  for x : entry_t do
    if !found & cur.ent[x].valid & cur.ent[x].image_valid
       & cur.pass[x].n > 0 & !cur.ent[x].queued
       & !(cur.busy & cur.busy_ent = x) then
      if cur.writes[x] < WRITES then
        found := true;
        st.aq[st.aq_n] := x;
        st.aq_n := st.aq_n + 1;
        st.ent[x].queued := true;
      else
        cover "apply waits for a B of its ID" true;
      end;
    end;
  end;

  -- READ DATA
  if r_id < ENTRIES then
    if exists j : entry_t do exists w : wslot_t do
         w < cur.writes[j]
         & cur.w_bucket[j * WRITES + w] != cur.ent[r_id].at
       end end then
      cover "read data returns before a write of another bucket" true;
    end;
    assert "stale read"
      cur.mem[cur.ent[r_id].at] = cur.last_write[cur.ent[r_id].at];
    st.ent[r_id].reading := false;
    st.ent[r_id].image_valid := true;
    st.image[r_id] := cur.mem[cur.ent[r_id].at];
  end;

  -- FREE
  -- Freed with empty lists and every B taken. An entry that a tuple in
  -- either lookup stage has hit stays, because its append is still to come.
  for x : entry_t do
    blocked := !cur.ent[x].valid | cur.ent[x].reading
      | cur.pass[x].n > 0 | cur.next_pass[x].n > 0
      | cur.ent[x].queued | (cur.busy & cur.busy_ent = x)
      | (VARIANT != 7 & cur.writes[x] > 0)
      | (cur.s2_valid & cur.s2_hit & cur.s2_entry = x)
      | (s1_hit & s1_entry = x);
    if !blocked then
      if !cur.ent[x].home_open then
        cover "entry freed away from home" true;
      end;
      clear_entry(st, x);
    end;
  end;
end;
end;

-- PROPERTIES
invariant "one entry per home bucket"
  forall a : entry_t do forall b : entry_t do
    (a != b & st.ent[a].valid & st.ent[b].valid)
      -> st.ent[a].home != st.ent[b].home
  end end;

invariant "no key held twice in a chain"
  no_key_twice();

invariant "next-pass list waits only away from home"
  forall e : entry_t do
    (st.ent[e].valid & st.ent[e].home_open) -> st.next_pass[e].n = 0
  end;

invariant "every update in memory exactly once"
  drained(st) ->
    forall k : key_t do
      memory_count(st, k) = st.accepted[k] - st.dropped[k]
    end;

liveness "drains" drained(st);

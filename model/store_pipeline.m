-- Store-buffer and ordering pipeline

const
  UOPS : 3;
  LINES : 1;
  BYTES : 2;
  LQ_SIZE : 3;
  STB1_SIZE : 2;
  STB2_SIZE : 3;
  WINDOW_SIZE : 2;
  WB_SIZE : 2;
  DRAIN_SIZE : 2;
  AMOS : 1;
  REMOTES : 0;
  SWITCHES : 0;

  -- Data tags: 0 is the initial value, seq + 1 is the value a store or AMO writes.
  TAG_REMOTE : UOPS + 1;
  -- Source of a load byte: 0 is the cache, seq + 1 is the STB1 entry of that store.
  SRC_CACHE : 0;

type
  seq_t : 0..UOPS - 1;
  line_t : 0..LINES - 1;
  byte_t : 0..BYTES - 1;
  tag_t : 0..UOPS + 1;
  src_t : 0..UOPS;
  mask_t : 1..(1 << BYTES) - 1;

  kind_t : enum { K_LOAD, K_STORE, K_AMO };
  mode_t : enum { RVWMO, TSO };

  -- U_STB2 is a store whose LQ search is pending. U_DONE is a completed load or store, or an AMO sent to the L2.
  state_t : enum {
    U_FREE, U_WAIT, U_PIPE, U_MISS, U_WAIT_MSHR, U_WAIT_STORE, U_WOKEN,
    U_REPLAY, U_STB2, U_DONE, U_AMO_READY, U_RETIRED
  };

  mshr_state_t : enum { M_IDLE, M_WAIT_DRAIN, M_SENT, M_FILL_READY };
  hold_t : enum { HOLD_NONE, HOLD_FILL, HOLD_WB };

  uop_t : record
    kind : kind_t;
    line : line_t;
    mask : mask_t;
    state : state_t;
    mode : mode_t;
    skip : boolean;
    nfs : boolean;
    performed : boolean;
    checked : boolean;
    wait_seq : seq_t;
    data : array [byte_t] of tag_t;
    src : array [byte_t] of src_t;
  end;

  stb1_t : record
    valid : boolean;
    seq : seq_t;
  end;

  window_t : record
    valid : boolean;
    seq : seq_t;
    hidden : array [seq_t] of boolean;
  end;

  wb_t : record
    valid : boolean;
    line : line_t;
    wait_fill : boolean;
    data : array [byte_t] of tag_t;
  end;

  drain_t : record
    valid : boolean;
    line : line_t;
    barrier : boolean;
    data : array [byte_t] of tag_t;
    stores : array [seq_t] of boolean;
  end;

var
  uop : array [seq_t] of uop_t;
  mode : mode_t;
  tso_hold : boolean;
  switch_point : 0..UOPS;
  switch_barrier : boolean;

  -- slice pipeline
  e1 : 0..UOPS;
  e2 : 0..UOPS;
  e3 : 0..UOPS;
  s4 : 0..UOPS;
  hold : hold_t;
  hold_wb : 0..WB_SIZE - 1;

  -- bank
  l1_valid : array [line_t] of boolean;
  l1_data : array [line_t] of array [byte_t] of tag_t;
  stb1 : array [0..STB1_SIZE - 1] of stb1_t;
  stb1_newest : 0..STB1_SIZE - 1;
  window : array [0..WINDOW_SIZE - 1] of window_t;
  wb : array [0..WB_SIZE - 1] of wb_t;

  -- MSHR and drain
  mshr_state : mshr_state_t;
  mshr_line : line_t;
  fill_data : array [byte_t] of tag_t;
  drain : array [0..DRAIN_SIZE - 1] of drain_t;
  acks_pending : 0..DRAIN_SIZE + UOPS;
  amo_inval : boolean;

  -- L2 and the other agent
  mem : array [line_t] of array [byte_t] of tag_t;
  probe_pending : boolean;
  probe_line : line_t;
  probe_byte : byte_t;
  remotes_left : 0..REMOTES;
  switches_left : 0..SWITCHES;
  programmed : 0..UOPS;

  -- ghost state for the checks
  performed_at_l2 : array [seq_t] of boolean;
  last_tag : array [line_t] of array [byte_t] of tag_t;
  remote_after : array [line_t] of array [byte_t] of boolean;
  remote_seen : array [line_t] of array [byte_t] of boolean;
  redispatch : 0..UOPS;
  redispatch_skip : boolean;

-- Helpers

function covers(s : seq_t; l : line_t; b : byte_t) : boolean;
begin
  return uop[s].line = l & (uop[s].mask >> b) % 2 = 1;
end;

function overlaps(s : seq_t; t : seq_t) : boolean;
begin
  return exists b : byte_t do
    covers(s, uop[s].line, b) & covers(t, uop[s].line, b)
  end;
end;

function is_store(s : seq_t) : boolean;
begin
  return !isundefined(uop[s].kind) & uop[s].kind = K_STORE;
end;

function is_amo(s : seq_t) : boolean;
begin
  return !isundefined(uop[s].kind) & uop[s].kind = K_AMO;
end;

function is_load(s : seq_t) : boolean;
begin
  return !isundefined(uop[s].kind) & uop[s].kind = K_LOAD;
end;

function dispatched(s : seq_t) : boolean;
begin
  return uop[s].state != U_FREE;
end;

function in_flight(s : seq_t) : boolean;
begin
  return uop[s].state != U_FREE & uop[s].state != U_RETIRED;
end;

function lq_count() : 0..UOPS;
var n : 0..UOPS;
begin
  n := 0;
  for s : seq_t do
    if is_load(s) & in_flight(s) then
      n := n + 1;
    end;
  end;
  return n;
end;

function stb2_count() : 0..UOPS;
var n : 0..UOPS;
begin
  n := 0;
  for s : seq_t do
    if is_store(s) & in_flight(s) then
      n := n + 1;
    end;
  end;
  return n;
end;

function head() : 0..UOPS;
begin
  for s : seq_t do
    if uop[s].state != U_RETIRED then
      return s;
    end;
  end;
  return UOPS;
end;

function effective_tso(s : seq_t) : boolean;
begin
  return uop[s].mode = TSO | mode = TSO;
end;

function drain_tso() : boolean;
begin
  return mode = TSO | tso_hold;
end;

function drain_has_line(l : line_t) : boolean;
begin
  for i := 0 to DRAIN_SIZE - 1 do
    if drain[i].valid & drain[i].line = l then
      return true;
    end;
  end;
  return false;
end;

function drain_has_byte(l : line_t; b : byte_t) : boolean;
begin
  for i := 0 to DRAIN_SIZE - 1 do
    if drain[i].valid & drain[i].line = l & !isundefined(drain[i].data[b]) then
      return true;
    end;
  end;
  return false;
end;

function drain_count() : 0..DRAIN_SIZE;
var n : 0..DRAIN_SIZE;
begin
  n := 0;
  for i := 0 to DRAIN_SIZE - 1 do
    if drain[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function wb_count() : 0..WB_SIZE;
var n : 0..WB_SIZE;
begin
  n := 0;
  for i := 0 to WB_SIZE - 1 do
    if wb[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function wb_ready() : 0..WB_SIZE;
begin
  for i := 0 to WB_SIZE - 1 do
    if wb[i].valid & !wb[i].wait_fill then
      return i;
    end;
  end;
  return WB_SIZE;
end;

function woken_load() : 0..UOPS;
begin
  for s : seq_t do
    if uop[s].state = U_WOKEN then
      return s;
    end;
  end;
  return UOPS;
end;

function replay_load() : 0..UOPS;
begin
  for s : seq_t do
    if uop[s].state = U_REPLAY then
      return s;
    end;
  end;
  return UOPS;
end;

-- Another source takes the next bank slot, so issue readiness is withheld.
function slot_claimed() : boolean;
begin
  return hold != HOLD_NONE | mshr_state = M_FILL_READY | woken_load() < UOPS
    | probe_pending | amo_inval | wb_count() = WB_SIZE | replay_load() < UOPS;
end;

procedure request_redispatch(s : seq_t; skip : boolean);
begin
  if s < redispatch then
    redispatch := s;
    redispatch_skip := skip;
  elsif s = redispatch & skip then
    redispatch_skip := true;
  end;
end;

procedure clear_load(s : seq_t);
begin
  uop[s].performed := false;
  uop[s].checked := false;
  undefine uop[s].data;
  undefine uop[s].src;
  undefine uop[s].wait_seq;
end;

procedure clear_hidden(s : seq_t);
begin
  for i := 0 to WINDOW_SIZE - 1 do
    if window[i].valid then
      window[i].hidden[s] := false;
      if forall t : seq_t do !window[i].hidden[t] end then
        window[i].valid := false;
        undefine window[i].seq;
        undefine window[i].hidden;
      end;
    end;
  end;
end;

-- Squash a load hit by an invalidation of its line, by the ordering rules
procedure snoop(l : line_t; from_amo : boolean; amo_seq : seq_t);
var squash : boolean;
begin
  for p : seq_t do
    if is_load(p) & in_flight(p) & uop[p].performed & uop[p].line = l then
      squash := false;
      if from_amo then
        squash := p > amo_seq;
      else
        for o : seq_t do
          if o < p & in_flight(o) then
            if is_amo(o) then
              squash := true;
            elsif is_load(o) & !uop[o].performed & uop[o].state != U_DONE then
              if effective_tso(p) | uop[o].line = l then
                squash := true;
              end;
            end;
          end;
        end;
      end;
      if squash then
        request_redispatch(p, uop[p].skip);
      end;
    end;
  end;
end;

-- Youngest older store covering a byte: UOPS when none
function youngest_older(s : seq_t; l : line_t; b : byte_t) : 0..UOPS;
var y : 0..UOPS;
begin
  y := UOPS;
  for t : seq_t do
    if t < s & is_store(t) & covers(t, l, b)
       & (uop[t].state = U_STB2 | uop[t].state = U_DONE | uop[t].state = U_RETIRED) then
      y := t;
    end;
  end;
  return y;
end;

function hidden_from(y : seq_t; s : seq_t) : boolean;
begin
  for i := 0 to WINDOW_SIZE - 1 do
    if window[i].valid & window[i].seq = y & window[i].hidden[s] then
      return true;
    end;
  end;
  return false;
end;

-- Bank read in E2
procedure bank_read(s : seq_t);
var l : line_t; hit : boolean; found : boolean; k : 0..STB1_SIZE - 1;
begin
  l := uop[s].line;
  hit := true;
  for b : byte_t do
    if covers(s, l, b) then
      found := false;

      -- Forward from the most recently allocated STB1 entry
      if !uop[s].skip then
        for j := 0 to STB1_SIZE - 1 do
          k := (stb1_newest + STB1_SIZE - j) % STB1_SIZE;
          if !found & stb1[k].valid & covers(stb1[k].seq, l, b) then
            uop[s].src[b] := stb1[k].seq + 1;
            uop[s].data[b] := stb1[k].seq + 1;
            found := true;
          end;
        end;
      end;

      -- Merge the write buffer over the array, on a tag hit only
      for i := 0 to WB_SIZE - 1 do
        if !found & l1_valid[l] & wb[i].valid & wb[i].line = l & !isundefined(wb[i].data[b]) then
          uop[s].src[b] := SRC_CACHE;
          uop[s].data[b] := wb[i].data[b];
          found := true;
        end;
      end;

      if !found & l1_valid[l] then
        uop[s].src[b] := SRC_CACHE;
        uop[s].data[b] := l1_data[l][b];
        found := true;
      end;

      if !found then
        hit := false;
      end;
    end;
  end;
  uop[s].performed := hit;
  if !hit then
    undefine uop[s].data;
    undefine uop[s].src;
  end;
end;

-- STB2 check of one load access in E3
procedure check_load(s : seq_t);
var l : line_t; y : 0..UOPS; pass : boolean; wait : 0..UOPS; wait_now : boolean;
begin
  l := uop[s].line;
  pass := true;
  wait := UOPS;
  wait_now := false;
  for b : byte_t do
    if covers(s, l, b) then
      y := youngest_older(s, l, b);
      if uop[s].src[b] != SRC_CACHE then
        if y = UOPS | uop[s].src[b] != y + 1 then
          pass := false;
        end;
      elsif y != UOPS then
        if uop[y].state = U_STB2 | uop[y].state = U_DONE then
          pass := false;
          wait := y;
        elsif hidden_from(y, s) then
          pass := false;
          wait_now := true;
        end;
      end;
    end;
  end;
  clear_hidden(s);

  if pass then
    uop[s].state := U_DONE;
    uop[s].checked := true;
  elsif !uop[s].skip then
    request_redispatch(s, true);
    uop[s].state := U_REPLAY;
    clear_load(s);
  elsif wait != UOPS & !wait_now then
    uop[s].state := U_WAIT_STORE;
    uop[s].wait_seq := wait;
    clear_load(s);
    uop[s].wait_seq := wait;
  else
    uop[s].state := U_REPLAY;
    clear_load(s);
  end;
end;

-- Load leaves E3 on a miss
procedure miss(s : seq_t);
var l : line_t;
begin
  l := uop[s].line;
  clear_load(s);
  if mshr_state = M_IDLE then
    mshr_state := M_WAIT_DRAIN;
    mshr_line := l;
    uop[s].state := U_MISS;
  elsif mshr_line = l & mshr_state != M_FILL_READY then
    uop[s].state := U_MISS;
  else
    uop[s].state := U_WAIT_MSHR;
  end;
end;

-- Store in E3 writes STB2 and STB1
procedure store_execute(s : seq_t);
var k : 0..STB1_SIZE - 1; free : 0..STB1_SIZE;
begin
  uop[s].state := U_STB2;
  if !uop[s].nfs then
    free := STB1_SIZE;
    for j := 0 to STB1_SIZE - 1 do
      if free = STB1_SIZE & !stb1[j].valid then
        free := j;
      end;
    end;
    if free = STB1_SIZE then
      k := (stb1_newest + 1) % STB1_SIZE;
    else
      k := free;
    end;
    stb1[k].valid := true;
    stb1[k].seq := s;
    stb1_newest := k;
  end;
end;

-- Store search of the LQ, one cycle after its STB2 write
procedure store_search(s : seq_t);
begin
  -- Complete the store only now, so that the core cannot retire a load that the search flushes.
  uop[s].state := U_DONE;
  for p : seq_t do
    if p > s & is_load(p) & in_flight(p) & uop[p].performed & overlaps(p, s) then
      request_redispatch(p, false);
    end;
  end;
end;

procedure stb1_purge(s : seq_t);
begin
  for j := 0 to STB1_SIZE - 1 do
    if stb1[j].valid & stb1[j].seq = s then
      stb1[j].valid := false;
      undefine stb1[j].seq;
    end;
  end;
end;

-- Drain entry that a committed store merges into: DRAIN_SIZE to allocate
function drain_target(l : line_t) : 0..DRAIN_SIZE;
var target : 0..DRAIN_SIZE; youngest : 0..DRAIN_SIZE; blocked : boolean; e : 0..DRAIN_SIZE;
begin
  target := DRAIN_SIZE;
  youngest := DRAIN_SIZE;
  for i := 0 to DRAIN_SIZE - 1 do
    if drain[i].valid then
      youngest := i;
    end;
  end;
  if youngest = DRAIN_SIZE then
    return DRAIN_SIZE;
  end;
  if drain_tso() then
    if drain[youngest].line = l & !drain[youngest].barrier then
      target := youngest;
    end;
  else
    -- Merge into the youngest entry of the line with no barrier placed after it
    blocked := false;
    for j := 0 to DRAIN_SIZE - 1 do
      e := DRAIN_SIZE - 1 - j;
      if e <= youngest & !blocked & target = DRAIN_SIZE then
        if drain[e].barrier then
          blocked := true;
        elsif drain[e].line = l then
          target := e;
        end;
      end;
    end;
  end;
  return target;
end;

-- Commit of the store at the head into the drain and the write buffer
function can_commit_store(s : seq_t) : boolean;
var l : line_t; wb_ok : boolean;
begin
  l := uop[s].line;
  wb_ok := wb_count() < WB_SIZE;
  for i := 0 to WB_SIZE - 1 do
    if wb[i].valid & wb[i].line = l then
      wb_ok := true;
    end;
  end;
  return (drain_target(l) < DRAIN_SIZE | drain_count() < DRAIN_SIZE) & wb_ok;
end;

procedure commit_store(s : seq_t);
var l : line_t; target : 0..DRAIN_SIZE; w : 0..WB_SIZE; v : 0..WINDOW_SIZE;
begin
  l := uop[s].line;

  -- Merge into the drain or allocate its next entry
  target := drain_target(l);
  if target = DRAIN_SIZE then
    target := drain_count();
    assert target < DRAIN_SIZE "drain overflow";
    drain[target].valid := true;
    drain[target].line := l;
    drain[target].barrier := false;
    for t : seq_t do
      drain[target].stores[t] := false;
    end;
  end;
  for b : byte_t do
    if covers(s, l, b) then
      drain[target].data[b] := s + 1;
    end;
  end;
  drain[target].stores[s] := true;

  -- Coalesce into the write buffer
  w := WB_SIZE;
  for i := 0 to WB_SIZE - 1 do
    if wb[i].valid & wb[i].line = l then
      w := i;
    end;
  end;
  if w = WB_SIZE then
    for i := 0 to WB_SIZE - 1 do
      if w = WB_SIZE & !wb[i].valid then
        w := i;
      end;
    end;
    assert w < WB_SIZE "write buffer overflow";
    wb[w].valid := true;
    wb[w].line := l;
    wb[w].wait_fill := mshr_state = M_SENT & mshr_line = l;
  end;
  for b : byte_t do
    if covers(s, l, b) then
      wb[w].data[b] := s + 1;
      last_tag[l][b] := s + 1;
      remote_after[l][b] := false;
      remote_seen[l][b] := false;
    end;
  end;

  -- Keep the store in the window for loads that read the bank before it reached the write buffer
  if e2 != UOPS & is_load(e2) then
    v := WINDOW_SIZE;
    for i := 0 to WINDOW_SIZE - 1 do
      if v = WINDOW_SIZE & !window[i].valid then
        v := i;
      end;
    end;
    assert v < WINDOW_SIZE "written-store window overflow";
    window[v].valid := true;
    window[v].seq := s;
    for t : seq_t do
      window[v].hidden[t] := t = e2;
    end;
  end;

  stb1_purge(s);
  uop[s].state := U_RETIRED;

  -- Wake loads that wait for this store to reach the write buffer
  for p : seq_t do
    if uop[p].state = U_WAIT_STORE & uop[p].wait_seq = s then
      uop[p].state := U_REPLAY;
      undefine uop[p].wait_seq;
    end;
  end;
end;

-- Retire a load and check its value
procedure retire_load(s : seq_t);
var l : line_t;
begin
  l := uop[s].line;
  assert uop[s].checked "load retired with a value that its check did not pass";
  for b : byte_t do
    if covers(s, l, b) then
      assert uop[s].data[b] = last_tag[l][b]
             | (remote_after[l][b] & uop[s].data[b] = TAG_REMOTE)
        "load returned neither the youngest older store nor memory";
      assert !remote_seen[l][b] | uop[s].data[b] = TAG_REMOTE
        "load returned an older value than an older load of the byte";
      if uop[s].data[b] = TAG_REMOTE then
        remote_seen[l][b] := true;
      end;
    end;
  end;
  uop[s].state := U_RETIRED;
  clear_load(s);
  undefine uop[s].skip;
  undefine uop[s].mode;
end;

-- Redispatch from a µop: the core flushes it and every younger µop
procedure flush(p : seq_t; skip : boolean);
begin
  for s : seq_t do
    if s >= p & dispatched(s) then
      uop[s].state := U_FREE;
      clear_load(s);
      undefine uop[s].mode;
      undefine uop[s].nfs;
      if s = p then
        uop[s].skip := skip;
      else
        undefine uop[s].skip;
      end;
      if is_store(s) then
        stb1_purge(s);
      end;
      clear_hidden(s);
      if e1 = s then e1 := UOPS; end;
      if e2 = s then e2 := UOPS; end;
      if e3 = s then e3 := UOPS; end;
      if s4 = s then s4 := UOPS; end;
    end;
  end;
end;

function all_retired() : boolean;
begin
  return forall s : seq_t do uop[s].state = U_RETIRED end;
end;

function finished() : boolean;
begin
  return all_retired() & drain_count() = 0 & acks_pending = 0 & wb_count() = 0
    & mshr_state = M_IDLE & !probe_pending & hold = HOLD_NONE;
end;

startstate "reset"
begin
  for s : seq_t do
    undefine uop[s];
    uop[s].state := U_FREE;
    uop[s].performed := false;
    uop[s].checked := false;
    performed_at_l2[s] := false;
  end;
  mode := RVWMO;
  tso_hold := false;
  switch_point := UOPS;
  switch_barrier := false;
  e1 := UOPS;
  e2 := UOPS;
  e3 := UOPS;
  s4 := UOPS;
  hold := HOLD_NONE;
  undefine hold_wb;
  for l : line_t do
    l1_valid[l] := false;
    undefine l1_data[l];
    for b : byte_t do
      mem[l][b] := 0;
      last_tag[l][b] := 0;
      remote_after[l][b] := false;
      remote_seen[l][b] := false;
    end;
  end;
  for j := 0 to STB1_SIZE - 1 do
    stb1[j].valid := false;
    undefine stb1[j].seq;
  end;
  stb1_newest := 0;
  for i := 0 to WINDOW_SIZE - 1 do
    window[i].valid := false;
    undefine window[i].seq;
    undefine window[i].hidden;
  end;
  for i := 0 to WB_SIZE - 1 do
    undefine wb[i];
    wb[i].valid := false;
  end;
  mshr_state := M_IDLE;
  undefine mshr_line;
  undefine fill_data;
  for i := 0 to DRAIN_SIZE - 1 do
    undefine drain[i];
    drain[i].valid := false;
  end;
  acks_pending := 0;
  amo_inval := false;
  probe_pending := false;
  undefine probe_line;
  undefine probe_byte;
  remotes_left := REMOTES;
  switches_left := SWITCHES;
  programmed := 0;
  redispatch := UOPS;
  redispatch_skip := false;
end;

-- Program order

function next_dispatch() : 0..UOPS;
begin
  for s : seq_t do
    if uop[s].state = U_FREE then
      return s;
    end;
  end;
  return UOPS;
end;

function amo_count() : 0..UOPS;
var n : 0..UOPS;
begin
  n := 0;
  for s : seq_t do
    if is_amo(s) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Dispatch the next µop, first time or after a redispatch
procedure dispatch();
var n : 0..UOPS;
begin
  n := next_dispatch();
  if n < UOPS then
    if (is_load(n) & lq_count() < LQ_SIZE) | (is_store(n) & stb2_count() < STB2_SIZE) | is_amo(n) then
      uop[n].mode := mode;
      if is_load(n) then
        if isundefined(uop[n].skip) then
          uop[n].skip := false;
        end;
        uop[n].state := U_WAIT;
      elsif is_store(n) then
        uop[n].state := U_WAIT;
      else
        uop[n].state := U_AMO_READY;
      end;
    end;
  end;
end;

-- Choose each µop once, before the first cycle. The first µop takes line 0, because the lines are interchangeable.

ruleset k : kind_t; l : line_t; m : mask_t do
  rule "program"
    programmed < UOPS
    & (programmed > 0 | l = 0)
    & (k = K_LOAD | m = 1 | (k = K_STORE & m = 2))
    & (k != K_AMO | amo_count() < AMOS)
  ==>
  begin
    uop[programmed].kind := k;
    uop[programmed].line := l;
    uop[programmed].mask := m;
    programmed := programmed + 1;
  end;
end;

-- Register write of the ordering mode, taking effect at the current dispatch point

rule "mode switch"
  programmed = UOPS & switches_left > 0
==>
var p : 0..UOPS;
begin
  p := UOPS;
  for s : seq_t do
    if p = UOPS & uop[s].state = U_FREE then
      p := s;
    end;
  end;
  if mode = TSO then
    mode := RVWMO;

    -- Keep the drain in TSO mode until every older store is acknowledged
    tso_hold := acks_pending > 0 | drain_count() > 0
      | exists s : seq_t do s < p & is_store(s) & uop[s].state != U_RETIRED end;
  else
    mode := TSO;
  end;
  switch_point := p;
  switch_barrier := true;
  switches_left := switches_left - 1;
end;

-- L2: send the MSHR's READ once the drain holds no store to the line

rule "mshr read"
  mshr_state = M_WAIT_DRAIN & !drain_has_line(mshr_line)
  & !(amo_inval & uop[head()].line = mshr_line)
  & !(exists s : seq_t do
        is_amo(s) & uop[s].state = U_DONE & uop[s].line = mshr_line
      end)
==>
begin
  mshr_state := M_SENT;

  -- Drop the line's write-buffer entries, whose stores the L2 already holds.
  for i := 0 to WB_SIZE - 1 do
    if wb[i].valid & wb[i].line = mshr_line & !(hold = HOLD_WB & hold_wb = i) then
      undefine wb[i];
      wb[i].valid := false;
    end;
  end;
end;

-- L2: return the fill; READs to a line with a remote write pending wait

rule "l2 fill"
  mshr_state = M_SENT & !(probe_pending & probe_line = mshr_line)
==>
begin
  mshr_state := M_FILL_READY;
  fill_data := mem[mshr_line];
end;

-- L2: write the oldest drain entry

rule "drain write"
  drain[0].valid
==>
var l : line_t;
begin
  l := drain[0].line;
  for s : seq_t do
    if drain[0].stores[s] then
      assert !performed_at_l2[s] "store reached the L2 twice";
      for t : seq_t do
        if t < s & (is_store(t) | is_amo(t)) & !drain[0].stores[t] then
          if uop[t].line = l then
            assert performed_at_l2[t] "stores to one line reached the L2 out of program order";
          end;
          if uop[s].mode = TSO then
            assert performed_at_l2[t] "TSO store reached the L2 ahead of an older store";
          end;
        end;
      end;
    end;
  end;
  for s : seq_t do
    if drain[0].stores[s] then
      performed_at_l2[s] := true;
    end;
  end;
  for b : byte_t do
    if !isundefined(drain[0].data[b]) then
      mem[l][b] := drain[0].data[b];
    end;
  end;
  for i := 0 to DRAIN_SIZE - 2 do
    drain[i] := drain[i + 1];
  end;
  undefine drain[DRAIN_SIZE - 1];
  drain[DRAIN_SIZE - 1].valid := false;
  acks_pending := acks_pending + 1;
end;

rule "l2 write ack"
  acks_pending > 0
==>
begin
  acks_pending := acks_pending - 1;
  if acks_pending = 0 & drain_count() = 0 & switch_point != UOPS then
    if forall s : seq_t do
         s >= switch_point | !is_store(s) | uop[s].state = U_RETIRED
       end then
      tso_hold := false;
    end;
  end;
end;

-- Other agent: a remote write, with its probe sent first

ruleset l : line_t; b : byte_t do
  rule "remote write"
    programmed = UOPS & remotes_left > 0 & !probe_pending
  ==>
  begin
    probe_pending := true;
    probe_line := l;
    probe_byte := b;
    remotes_left := remotes_left - 1;
  end;
end;

-- AMO: performed by the L2, response returns

rule "amo response"
  exists s : seq_t do is_amo(s) & uop[s].state = U_DONE end
==>
begin
  for s : seq_t do
    if is_amo(s) & uop[s].state = U_DONE then
      uop[s].state := U_RETIRED;
    end;
  end;
end;

-- One clock cycle of the slice, with the core's issue and commit choices

ruleset issue : 0..UOPS; nfs : boolean; commit : boolean do
  rule "cycle"
    programmed = UOPS
    & (issue = UOPS & !nfs)
    | (programmed = UOPS & issue < UOPS & uop[issue].state = U_WAIT & e1 = UOPS
       & !slot_claimed() & (!nfs | is_store(issue)))
  ==>
  var h : 0..UOPS; a : 0..UOPS; w : 0..WB_SIZE; occupant : 0..UOPS; r : 0..UOPS;
  begin
    redispatch := UOPS;
    redispatch_skip := false;
    dispatch();

    -- Store search of the LQ from the previous cycle's STB2 write
    if s4 != UOPS then
      store_search(s4);
      s4 := UOPS;
    end;

    -- E3: loads write the LQ and launch their check, stores write STB2 and STB1
    if e3 != UOPS then
      if is_load(e3) then
        if uop[e3].performed then
          check_load(e3);
        else
          miss(e3);
        end;
      else
        store_execute(e3);
        s4 := e3;
      end;
      e3 := UOPS;
    end;

    -- E2: one bank slot
    assert hold = HOLD_NONE | e1 = UOPS "accepted µop meets a reserved slot";
    occupant := UOPS;
    if hold = HOLD_FILL then
      l1_valid[mshr_line] := true;
      l1_data[mshr_line] := fill_data;
      for i := 0 to WB_SIZE - 1 do
        if wb[i].valid & wb[i].line = mshr_line then
          wb[i].wait_fill := false;
        end;
      end;
      for p : seq_t do
        if uop[p].state = U_MISS then
          uop[p].state := U_WOKEN;
        elsif uop[p].state = U_WAIT_MSHR then
          uop[p].state := U_REPLAY;
        end;
      end;
      mshr_state := M_IDLE;
      undefine mshr_line;
      undefine fill_data;
      hold := HOLD_NONE;
    elsif hold = HOLD_WB then
      for b : byte_t do
        if !isundefined(wb[hold_wb].data[b]) then
          l1_data[wb[hold_wb].line][b] := wb[hold_wb].data[b];
        end;
      end;
      undefine wb[hold_wb];
      wb[hold_wb].valid := false;
      hold := HOLD_NONE;
      undefine hold_wb;
    elsif e1 != UOPS then
      occupant := e1;
    elsif mshr_state = M_FILL_READY then
      hold := HOLD_FILL;
    elsif woken_load() < UOPS then
      occupant := woken_load();
    elsif probe_pending then
      -- Probe: invalidate, search the LQ, acknowledge, and the L2 performs the remote write
      l1_valid[probe_line] := false;
      undefine l1_data[probe_line];
      snoop(probe_line, false, 0);
      mem[probe_line][probe_byte] := TAG_REMOTE;
      remote_after[probe_line][probe_byte] := !drain_has_byte(probe_line, probe_byte);
      probe_pending := false;
      undefine probe_line;
      undefine probe_byte;
    elsif amo_inval then
      -- AMO: invalidate its own L1 copy, search the LQ like a probe, and send it to the L2
      a := head();
      l1_valid[uop[a].line] := false;
      undefine l1_data[uop[a].line];
      snoop(uop[a].line, true, a);
      for b : byte_t do
        if covers(a, uop[a].line, b) then
          mem[uop[a].line][b] := a + 1;
          last_tag[uop[a].line][b] := a + 1;
          remote_after[uop[a].line][b] := false;
          remote_seen[uop[a].line][b] := false;
        end;
      end;
      performed_at_l2[a] := true;
      uop[a].state := U_DONE;
      amo_inval := false;
    elsif wb_count() = WB_SIZE & wb_ready() < WB_SIZE then
      w := wb_ready();
      if l1_valid[wb[w].line] then
        hold := HOLD_WB;
        hold_wb := w;
      else
        undefine wb[w];
        wb[w].valid := false;
      end;
    elsif replay_load() < UOPS then
      occupant := replay_load();
    elsif wb_ready() < WB_SIZE & issue = UOPS then
      -- Start a read-modify-write in an idle slot only when no µop was accepted for the next one.
      w := wb_ready();
      if l1_valid[wb[w].line] then
        hold := HOLD_WB;
        hold_wb := w;
      else
        undefine wb[w];
        wb[w].valid := false;
      end;
    end;
    if occupant != UOPS then
      uop[occupant].state := U_PIPE;
      if is_load(occupant) then
        bank_read(occupant);
      end;
    end;
    e2 := occupant;

    -- Commit at the head of the ROB
    if commit then
      h := head();
      if h < UOPS then
        if is_load(h) & uop[h].state = U_DONE then
          retire_load(h);
        elsif is_store(h) & uop[h].state = U_DONE & can_commit_store(h) then
          commit_store(h);
        elsif is_amo(h) & uop[h].state = U_AMO_READY & !amo_inval
              & drain_count() = 0 & acks_pending = 0
              & !(mshr_state != M_IDLE & mshr_line = uop[h].line) then
          amo_inval := true;
        end;
      end;
    end;

    -- Place the drain barrier of a mode switch once every older store has committed
    if switch_barrier then
      if forall s : seq_t do
           s >= switch_point | !is_store(s) | uop[s].state = U_RETIRED
         end then
        for i := 0 to DRAIN_SIZE - 1 do
          if drain[i].valid & (i = DRAIN_SIZE - 1 | !drain[(i + 1) % DRAIN_SIZE].valid) then
            drain[i].barrier := true;
          end;
        end;
        switch_barrier := false;
      end;
    end;

    -- Advance the pipeline and accept the issued µop
    e3 := e2;
    e2 := UOPS;
    if issue < UOPS then
      e1 := issue;
      uop[issue].state := U_PIPE;
      if is_store(issue) then
        uop[issue].nfs := nfs;
      end;
    else
      e1 := UOPS;
    end;

    -- Redispatch from the oldest cause
    if redispatch < UOPS then
      flush(redispatch, redispatch_skip);
    end;
    redispatch := UOPS;
    redispatch_skip := false;
  end;
end;

-- Properties

invariant "at most one write-buffer entry a line"
  forall i : 0..WB_SIZE - 1 do
    forall j : 0..WB_SIZE - 1 do
      (i < j & wb[i].valid & wb[j].valid) -> wb[i].line != wb[j].line
    end
  end;

liveness "every µop retires and every store reaches the L2"
  finished();

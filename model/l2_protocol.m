-- L2 message protocol

const
  LINES : 2;
  ALIASES : 2;
  BYTES : 1;
  STORES : 2;
  REMOTES : 1;
  RESETS : 0;
  MISSES : 2;
  REQ_DEPTH : 2;
  RSP_DEPTH : 4;
  PRB_DEPTH : 4;
  WB_DEPTH : 2;
  DRAIN_DEPTH : 2;
  WQ_DEPTH : 3;

  -- Data tags name the last writer of a byte. Tag 0 is the initial value.
  TAG_AMO : STORES + 1;
  TAG_SC : STORES + 2;
  TAG_REMOTE : STORES + 3;
  TAG_MAX : STORES + 2 + REMOTES;
  SEQ_MAX : STORES + 2;

type
  line_t : 0..LINES - 1;
  alias_t : 0..ALIASES - 1;
  byte_t : 0..BYTES - 1;
  tag_t : 0..TAG_MAX;
  seq_t : 0..SEQ_MAX;
  rver_t : 0..REMOTES;

  req_kind_t : enum { READ, WRITE, AMO };
  rsp_kind_t : enum { FILL, WRITE_ACK, AMO_RESP, PROBE };
  prb_kind_t : enum { PRB_REMOTE, PRB_ALIAS, PRB_FOLLOW };
  mshr_state_t : enum { MSHR_IDLE, MSHR_SENT };
  sc_state_t : enum { SC_IDLE, SC_SENT, SC_ACCEPTED };

  data_t : array [byte_t] of tag_t;

  -- A WRITE or AMO names one byte, which stands for a byte mask with one bit set.
  req_t : record
    kind : req_kind_t;
    line : line_t;
    va_alias : alias_t;
    byte : byte_t;
    tag : tag_t;
    seq : seq_t;
    sc : boolean;
  end;

  rsp_t : record
    kind : rsp_kind_t;
    line : line_t;
    va_alias : alias_t;
    data : data_t;
    rver : rver_t;
  end;

  prb_t : record
    kind : prb_kind_t;
    line : line_t;
  end;

  l1_t : record
    valid : boolean;
    data : data_t;
    rver : rver_t;
  end;

  wb_t : record
    line : line_t;
    va_alias : alias_t;
    byte : byte_t;
    tag : tag_t;
    wait_fill : boolean;
  end;

  drain_t : record
    line : line_t;
    byte : byte_t;
    tag : tag_t;
    seq : seq_t;
  end;

  rec_t : record
    valid : boolean;
    va_alias : alias_t;
  end;

var
  -- link
  link_active : boolean;
  link_ready : boolean;
  resets_left : 0..RESETS;

  -- LSU side
  l1 : array [line_t] of array [alias_t] of l1_t;
  wb : array [0..WB_DEPTH - 1] of wb_t;
  wb_count : 0..WB_DEPTH;
  drain : array [0..DRAIN_DEPTH - 1] of drain_t;
  drain_count : 0..DRAIN_DEPTH;
  wq_sc : array [0..WQ_DEPTH - 1] of boolean;
  wq_count : 0..WQ_DEPTH;
  mshr_state : mshr_state_t;
  mshr_line : line_t;
  mshr_alias : alias_t;
  amo_busy : boolean;
  amo_line : line_t;
  resv_valid : boolean;
  resv_line : line_t;
  resv_rver : rver_t;
  sc_state : sc_state_t;
  sc_line : line_t;
  sc_rver : rver_t;
  owed : array [0..PRB_DEPTH - 1] of line_t;
  owed_count : 0..PRB_DEPTH;

  -- request port, LSU to L2
  req : array [0..REQ_DEPTH - 1] of req_t;
  req_count : 0..REQ_DEPTH;

  -- response port, L2 to LSU
  rsp : array [0..RSP_DEPTH - 1] of rsp_t;
  rsp_count : 0..RSP_DEPTH;

  -- L2 side
  mem : array [line_t] of data_t;
  rver : array [line_t] of rver_t;
  rec : array [line_t] of rec_t;
  prb : array [0..PRB_DEPTH - 1] of prb_t;
  prb_count : 0..PRB_DEPTH;
  remote_busy : boolean;
  remote_line : line_t;
  remote_byte : byte_t;
  remote_tag : tag_t;
  remote_probes : 0..PRB_DEPTH;

  -- workload budgets and ghost state
  misses_left : 0..MISSES;
  stores_left : 0..STORES;
  amo_left : 0..1;
  lr_left : 0..1;
  sc_left : 0..1;
  remotes_left : 0..REMOTES;
  next_seq : seq_t;
  last_seq : seq_t;

-- Queue helpers

procedure push_req(r : req_t);
begin
  assert req_count < REQ_DEPTH "request port overflow";
  req[req_count] := r;
  req_count := req_count + 1;
end;

procedure pop_req();
begin
  for i := 0 to REQ_DEPTH - 2 do
    if i + 1 < req_count then
      req[i] := req[i + 1];
    end;
  end;
  req_count := req_count - 1;
  undefine req[req_count];
end;

procedure push_rsp(r : rsp_t);
begin
  assert rsp_count < RSP_DEPTH "response port overflow";
  rsp[rsp_count] := r;
  rsp_count := rsp_count + 1;
end;

procedure pop_rsp();
begin
  for i := 0 to RSP_DEPTH - 2 do
    if i + 1 < rsp_count then
      rsp[i] := rsp[i + 1];
    end;
  end;
  rsp_count := rsp_count - 1;
  undefine rsp[rsp_count];
end;

procedure pop_wb();
begin
  for i := 0 to WB_DEPTH - 2 do
    if i + 1 < wb_count then
      wb[i] := wb[i + 1];
    end;
  end;
  wb_count := wb_count - 1;
  undefine wb[wb_count];
end;

procedure drop_wb(i : 0..WB_DEPTH - 1);
begin
  for j := 0 to WB_DEPTH - 2 do
    if j >= i & j + 1 < wb_count then
      wb[j] := wb[j + 1];
    end;
  end;
  wb_count := wb_count - 1;
  undefine wb[wb_count];
end;

procedure pop_drain();
begin
  for i := 0 to DRAIN_DEPTH - 2 do
    if i + 1 < drain_count then
      drain[i] := drain[i + 1];
    end;
  end;
  drain_count := drain_count - 1;
  undefine drain[drain_count];
end;

procedure pop_wq();
begin
  for i := 0 to WQ_DEPTH - 2 do
    if i + 1 < wq_count then
      wq_sc[i] := wq_sc[i + 1];
    end;
  end;
  wq_count := wq_count - 1;
  undefine wq_sc[wq_count];
end;

procedure pop_owed();
begin
  for i := 0 to PRB_DEPTH - 2 do
    if i + 1 < owed_count then
      owed[i] := owed[i + 1];
    end;
  end;
  owed_count := owed_count - 1;
  undefine owed[owed_count];
end;

procedure pop_prb();
begin
  for i := 0 to PRB_DEPTH - 2 do
    if i + 1 < prb_count then
      prb[i] := prb[i + 1];
    end;
  end;
  prb_count := prb_count - 1;
  undefine prb[prb_count];
end;

procedure invalidate(l : line_t; a : alias_t);
begin
  l1[l][a].valid := false;
  undefine l1[l][a].data;
  undefine l1[l][a].rver;
end;

-- L2 helpers

procedure send_probe(k : prb_kind_t; l : line_t);
var r : rsp_t;
begin
  assert prb_count < PRB_DEPTH "probe queue overflow";
  prb[prb_count].kind := k;
  prb[prb_count].line := l;
  prb_count := prb_count + 1;

  -- Send alias 0 when no copy is recorded, because the probe still has to reach the LQ.
  undefine r;
  r.kind := PROBE;
  r.line := l;
  if rec[l].valid then
    r.va_alias := rec[l].va_alias;
  else
    r.va_alias := 0;
  end;
  push_rsp(r);
end;

procedure perform_remote();
begin
  mem[remote_line][remote_byte] := remote_tag;
  rver[remote_line] := rver[remote_line] + 1;
  remote_busy := false;
  undefine remote_line;
  undefine remote_byte;
  undefine remote_tag;
  remote_probes := 0;
end;

procedure check_order(s : seq_t);
begin
  assert s > last_seq "own writes performed out of program order";
  last_seq := s;
end;

-- Probe ack, seen by the L2 in the same cycle

procedure probe_ack();
begin
  if prb_count = 0 | prb[0].line != owed[0] then
    error "probe ack that the L2 does not expect";
  end;
  if prb[0].kind != PRB_ALIAS then
    remote_probes := remote_probes - 1;
    if remote_probes = 0 then
      perform_remote();
    end;
  end;
  pop_prb();
  pop_owed();
end;

-- Reset of the LSU side

procedure reset_lsu();
begin
  for l : line_t do
    for a : alias_t do
      invalidate(l, a);
    end;
  end;
  undefine wb;
  wb_count := 0;
  undefine drain;
  drain_count := 0;
  undefine wq_sc;
  wq_count := 0;
  mshr_state := MSHR_IDLE;
  undefine mshr_line;
  undefine mshr_alias;
  amo_busy := false;
  undefine amo_line;
  resv_valid := false;
  undefine resv_line;
  undefine resv_rver;
  sc_state := SC_IDLE;
  undefine sc_line;
  undefine sc_rver;
  undefine owed;
  owed_count := 0;
  undefine req;
  req_count := 0;
end;

-- Predicates

function lsu_up() : boolean;
begin
  return link_active & link_ready;
end;

function drain_has_line(l : line_t) : boolean;
begin
  for i := 0 to DRAIN_DEPTH - 1 do
    if i < drain_count & drain[i].line = l then
      return true;
    end;
  end;
  return false;
end;

function wb_has_byte(l : line_t; b : byte_t) : boolean;
begin
  for i := 0 to WB_DEPTH - 1 do
    if i < wb_count & wb[i].line = l & wb[i].byte = b then
      return true;
    end;
  end;
  return false;
end;

function write_unperformed(t : tag_t) : boolean;
begin
  for i := 0 to DRAIN_DEPTH - 1 do
    if i < drain_count & drain[i].tag = t then
      return true;
    end;
  end;
  for i := 0 to REQ_DEPTH - 1 do
    if i < req_count & req[i].kind != READ & req[i].tag = t then
      return true;
    end;
  end;
  return false;
end;

function probe_pending(l : line_t) : boolean;
begin
  for i := 0 to PRB_DEPTH - 1 do
    if i < prb_count & prb[i].line = l then
      return true;
    end;
  end;
  return false;
end;

function quiescent() : boolean;
begin
  return link_active & link_ready & req_count = 0 & rsp_count = 0
    & prb_count = 0 & owed_count = 0 & wb_count = 0 & drain_count = 0
    & wq_count = 0 & mshr_state = MSHR_IDLE & !amo_busy
    & sc_state = SC_IDLE & !remote_busy;
end;

startstate "reset"
begin
  link_active := true;
  link_ready := true;
  resets_left := RESETS;
  reset_lsu();
  undefine rsp;
  rsp_count := 0;
  for l : line_t do
    for b : byte_t do
      mem[l][b] := 0;
    end;
    rver[l] := 0;
    rec[l].valid := false;
    undefine rec[l].va_alias;
  end;
  undefine prb;
  prb_count := 0;
  remote_busy := false;
  undefine remote_line;
  undefine remote_byte;
  undefine remote_tag;
  remote_probes := 0;
  misses_left := MISSES;
  stores_left := STORES;
  amo_left := 1;
  lr_left := 1;
  sc_left := 1;
  remotes_left := REMOTES;
  next_seq := 0;
  last_seq := 0;
end;

-- LSU: load miss sends a READ

ruleset l : line_t; a : alias_t do
  rule "load miss"
    lsu_up() & misses_left > 0 & !l1[l][a].valid & mshr_state = MSHR_IDLE
    & !drain_has_line(l) & !(amo_busy & amo_line = l) & req_count < REQ_DEPTH
  ==>
  var r : req_t;
  begin
    mshr_state := MSHR_SENT;
    mshr_line := l;
    mshr_alias := a;
    misses_left := misses_left - 1;

    -- Drop write-buffer entries of the line, whose stores the L2 already holds.
    for i := WB_DEPTH - 1 to 0 by -1 do
      if i < wb_count & wb[i].line = l then
        drop_wb(i);
      end;
    end;

    -- Invalidate a copy under another alias, which the dropped entries can no longer update.
    for o : alias_t do
      if o != a & l1[l][o].valid then
        invalidate(l, o);
      end;
    end;

    undefine r;
    r.kind := READ;
    r.line := l;
    r.va_alias := a;
    push_req(r);
  end;
end;

-- LSU: store commit into drain and write buffer

ruleset l : line_t; a : alias_t; b : byte_t do
  rule "store commit"
    link_active & stores_left > 0 & !amo_busy
    & drain_count < DRAIN_DEPTH & wb_count < WB_DEPTH
  ==>
  begin
    next_seq := next_seq + 1;

    drain[drain_count].line := l;
    drain[drain_count].byte := b;
    drain[drain_count].tag := STORES - stores_left + 1;
    drain[drain_count].seq := next_seq;
    drain_count := drain_count + 1;

    wb[wb_count].line := l;
    wb[wb_count].va_alias := a;
    wb[wb_count].byte := b;
    wb[wb_count].tag := STORES - stores_left + 1;
    wb[wb_count].wait_fill := mshr_state = MSHR_SENT & mshr_line = l;
    wb_count := wb_count + 1;

    stores_left := stores_left - 1;
  end;
end;

-- LSU: write-buffer update of the L1

rule "write-buffer update"
  link_active & wb_count > 0 & !wb[0].wait_fill
==>
var l : line_t; a : alias_t;
begin
  l := wb[0].line;
  a := wb[0].va_alias;
  if l1[l][a].valid then
    l1[l][a].data[wb[0].byte] := wb[0].tag;
  else
    -- Invalidate a copy under the other alias, so that it cannot keep old data.
    for o : alias_t do
      if o != a & l1[l][o].valid then
        invalidate(l, o);
      end;
    end;
  end;
  pop_wb();
end;

-- LSU: drain sends its oldest line

rule "drain write"
  lsu_up() & drain_count > 0 & req_count < REQ_DEPTH & wq_count < WQ_DEPTH
==>
var r : req_t;
begin
  undefine r;
  r.kind := WRITE;
  r.line := drain[0].line;
  r.byte := drain[0].byte;
  r.tag := drain[0].tag;
  r.seq := drain[0].seq;
  r.sc := false;
  push_req(r);
  wq_sc[wq_count] := false;
  wq_count := wq_count + 1;
  pop_drain();
end;

-- LSU: AMO at the head of the ROB

ruleset l : line_t; b : byte_t do
  rule "amo"
    lsu_up() & amo_left > 0 & !amo_busy & drain_count = 0 & wq_count = 0
    & sc_state = SC_IDLE & !(mshr_state = MSHR_SENT & mshr_line = l)
    & req_count < REQ_DEPTH
  ==>
  var r : req_t;
  begin
    for a : alias_t do
      invalidate(l, a);
    end;
    next_seq := next_seq + 1;
    undefine r;
    r.kind := AMO;
    r.line := l;
    r.byte := b;
    r.tag := TAG_AMO;
    r.seq := next_seq;
    push_req(r);
    amo_busy := true;
    amo_line := l;
    amo_left := 0;
  end;
end;

-- LSU: LR hits the L1 and sets the reservation

ruleset l : line_t; a : alias_t do
  rule "lr"
    link_active & lr_left > 0 & l1[l][a].valid
  ==>
  begin
    resv_valid := true;
    resv_line := l;
    resv_rver := l1[l][a].rver;
    lr_left := 0;
  end;
end;

-- LSU: SC fails without a reservation

rule "sc fail"
  link_active & sc_left > 0 & lr_left = 0 & !resv_valid & sc_state = SC_IDLE
  & drain_count = 0 & wq_count = 0 & !amo_busy
==>
begin
  sc_left := 0;
end;

-- LSU: SC with its reservation sends a WRITE

ruleset a : alias_t; b : byte_t do
  rule "sc write"
    lsu_up() & sc_left > 0 & resv_valid & sc_state = SC_IDLE
    & drain_count = 0 & wq_count = 0 & !amo_busy
    & req_count < REQ_DEPTH & wb_count < WB_DEPTH & wq_count < WQ_DEPTH
  ==>
  var r : req_t;
  begin
    next_seq := next_seq + 1;
    undefine r;
    r.kind := WRITE;
    r.line := resv_line;
    r.byte := b;
    r.tag := TAG_SC;
    r.seq := next_seq;
    r.sc := true;
    push_req(r);
    wq_sc[wq_count] := true;
    wq_count := wq_count + 1;

    wb[wb_count].line := resv_line;
    wb[wb_count].va_alias := a;
    wb[wb_count].byte := b;
    wb[wb_count].tag := TAG_SC;
    wb[wb_count].wait_fill := mshr_state = MSHR_SENT & mshr_line = resv_line;
    wb_count := wb_count + 1;

    sc_state := SC_SENT;
    sc_line := resv_line;
    sc_rver := resv_rver;
    resv_valid := false;
    undefine resv_line;
    undefine resv_rver;
    sc_left := 0;
  end;
end;

-- LSU: take one response

rule "lsu response"
  link_active & rsp_count > 0
==>
var m : rsp_t;
begin
  m := rsp[0];
  pop_rsp();
  switch m.kind
  case FILL:
    if mshr_state != MSHR_SENT | mshr_line != m.line | mshr_alias != m.va_alias then
      error "FILL without a matching MSHR";
    end;
    l1[m.line][m.va_alias].valid := true;
    l1[m.line][m.va_alias].data := m.data;
    l1[m.line][m.va_alias].rver := m.rver;
    mshr_state := MSHR_IDLE;
    undefine mshr_line;
    undefine mshr_alias;
    for i := 0 to WB_DEPTH - 1 do
      if i < wb_count & wb[i].line = m.line then
        wb[i].wait_fill := false;
      end;
    end;

  case WRITE_ACK:
    if wq_count = 0 then
      error "WRITE_ACK without an outstanding WRITE";
    end;
    if wq_sc[0] then
      if sc_state != SC_ACCEPTED then
        error "WRITE_ACK of an SC that was not accepted";
      end;
      sc_state := SC_IDLE;
      undefine sc_line;
      undefine sc_rver;
    end;
    pop_wq();

  case AMO_RESP:
    if !amo_busy then
      error "AMO_RESP without an outstanding AMO";
    end;
    amo_busy := false;
    undefine amo_line;

  case PROBE:
    invalidate(m.line, m.va_alias);
    if resv_valid & resv_line = m.line then
      resv_valid := false;
      undefine resv_line;
      undefine resv_rver;
    end;
    if owed_count >= PRB_DEPTH then
      error "more probes owed than the L2 can have outstanding";
    end;
    owed[owed_count] := m.line;
    owed_count := owed_count + 1;

    -- Acknowledge at once unless an SC WRITE to the line waits for acceptance, which holds this ack and later ones.
    if !(sc_state = SC_SENT & sc_line = owed[0]) then
      probe_ack();
    end;
  endswitch;
end;

-- L2: accept one request

rule "l2 accept"
  link_active & link_ready & req_count > 0 & rsp_count + 3 <= RSP_DEPTH
==>
var m : req_t; r : rsp_t;
begin
  m := req[0];
  pop_req();
  undefine r;
  switch m.kind
  case READ:
    -- Probe the old alias before filling under a new one.
    if rec[m.line].valid & rec[m.line].va_alias != m.va_alias then
      send_probe(PRB_ALIAS, m.line);
    end;
    rec[m.line].valid := true;
    rec[m.line].va_alias := m.va_alias;
    r.kind := FILL;
    r.line := m.line;
    r.va_alias := m.va_alias;
    r.data := mem[m.line];
    r.rver := rver[m.line];
    push_rsp(r);

    -- Follow a fill of a line with a remote write pending by a probe, and keep the write waiting for its ack.
    if remote_busy & remote_line = m.line then
      send_probe(PRB_FOLLOW, m.line);
      remote_probes := remote_probes + 1;
    end;

  case WRITE:
    check_order(m.seq);
    if m.sc then
      if sc_state != SC_SENT then
        error "SC WRITE accepted in the wrong SC state";
      end;
      assert rver[m.line] = sc_rver "SC performed after a remote write to its reserved line";
      sc_state := SC_ACCEPTED;

      -- Release the probe acks held for the SC in the cycle of acceptance.
      for i := 0 to PRB_DEPTH - 1 do
        if owed_count > 0 then
          probe_ack();
        end;
      end;
    end;
    mem[m.line][m.byte] := m.tag;
    r.kind := WRITE_ACK;
    push_rsp(r);

  case AMO:
    check_order(m.seq);
    mem[m.line][m.byte] := m.tag;
    r.kind := AMO_RESP;
    push_rsp(r);
  endswitch;
end;

-- L2: the other agent writes one byte

ruleset l : line_t; b : byte_t do
  rule "remote write"
    remotes_left > 0 & !remote_busy & rsp_count < RSP_DEPTH & prb_count < PRB_DEPTH
  ==>
  begin
    remote_busy := true;
    remote_line := l;
    remote_byte := b;
    remote_tag := TAG_REMOTE + REMOTES - remotes_left;
    if link_ready then
      send_probe(PRB_REMOTE, l);
      remote_probes := 1;
    else
      perform_remote();
    end;
    remotes_left := remotes_left - 1;
  end;
end;

-- Link reset

rule "lsu reset"
  resets_left > 0 & link_active
==>
begin
  link_active := false;
  reset_lsu();
  resets_left := resets_left - 1;
end;

-- Hold link-active low until link-ready falls, so that the L2 cannot miss a short reset.
rule "lsu leaves reset"
  !link_active & !link_ready
==>
begin
  link_active := true;
end;

rule "l2 sees link low"
  !link_active & link_ready
==>
begin
  -- Perform the remote write whose probe is now taken as acknowledged.
  if remote_busy then
    perform_remote();
  end;
  undefine rsp;
  rsp_count := 0;
  undefine prb;
  prb_count := 0;
  for l : line_t do
    rec[l].valid := false;
    undefine rec[l].va_alias;
  end;
  link_ready := false;
end;

-- Hold link-ready low until link-active rises again.
rule "l2 raises link ready"
  !link_ready & link_active
==>
begin
  link_ready := true;
end;

-- Properties

invariant "at most one va_alias of a line in L1"
  forall l : line_t do
    !(l1[l][0].valid & l1[l][1].valid)
  end;

invariant "L2 records every L1 copy"
  forall l : line_t do
    forall a : alias_t do
      l1[l][a].valid -> (rec[l].valid & (rec[l].va_alias = a | probe_pending(l)))
    end
  end;

invariant "no stale L1 copy without an unacknowledged probe"
  forall l : line_t do
    forall a : alias_t do
      forall b : byte_t do
        l1[l][a].valid ->
          (l1[l][a].data[b] = mem[l][b] | wb_has_byte(l, b)
           | write_unperformed(l1[l][a].data[b]) | probe_pending(l))
      end
    end
  end;

liveness "every request and probe completes"
  quiescent();

-- Keep a finished run from counting as a deadlock
rule "idle"
  quiescent()
==>
begin
end;

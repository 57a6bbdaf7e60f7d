-- Odemira-RC port ordering protocol

const
  LINES: 2;
  SEQ_MOD: 4;
  ADDRS: 2;
  OPS: 4;
  TAGS: 1;
  NP_DEPTH: 2;
  CPL_DEPTH: 1;
  LINK_DEPTH: 2;
  UP_DEPTH: 1;
  P_CREDITS: 1;
  NP_CREDITS: 1;
  CPL_CREDITS: 1;
  RX_NP_DEPTH: 1;
  DMA_READS: 1;

  -- Stamp test: 0 latches a flag when the sent pointer reaches the stamp,
  -- 1 is a range test against the commit pointer, 2 is a half-range compare.
  STAMP: 0;
  CHECK_STICKY: true;

type
  seq_t: 0..SEQ_MOD-1;
  slot_t: 0..LINES-1;
  addr_t: 0..ADDRS-1;
  byte_t: enum { DB, PL };
  kind_t: enum { PLAIN, FULL, PART };
  id_t: 0..OPS;
  write_t: 1..OPS;
  tag_t: 0..TAGS-1;
  np_count_t: 0..NP_DEPTH;
  cpl_count_t: 0..CPL_DEPTH;
  link_count_t: 0..LINK_DEPTH;
  up_count_t: 0..UP_DEPTH;
  msg_kind_t: enum { NONE, MWR, MRD, CPLD, DMA_RD };

  data_t: array [byte_t] of id_t;
  mask_t: array [byte_t] of boolean;
  ids_t: array [write_t] of boolean;

  line_t: record
    addr: addr_t;
    en: mask_t;
    wr: data_t;
  end;

  entry_t: record
    valid: boolean;
    seq: seq_t;
  end;

  -- A stamp is the commit pointer when the request was ordered. The flag
  -- is the latch for STAMP 0 and a ghost for the other tests.
  stamp_t: record
    seq: seq_t;
    ok: boolean;
  end;

  np_t: record
    addr: addr_t;
    stamp: stamp_t;
    need: data_t;
    must: id_t;
  end;

  cpl_t: record
    stamp: stamp_t;
    must: id_t;
  end;

  msg_t: record
    kind: msg_kind_t;
    addr: addr_t;
    en: mask_t;
    data: data_t;
    tag: tag_t;
    must: id_t;
  end;

  read_t: record
    valid: boolean;
    need: data_t;
  end;

  barrier_t: record
    valid: boolean;
    addr: addr_t;
    kind: kind_t;
    id: id_t;
    stamp: stamp_t;
  end;

var
  -- Write-combining buffer
  ring: array [slot_t] of line_t;
  sent: seq_t;
  commit: seq_t;
  tail: seq_t;
  floor: seq_t;
  table: array [addr_t] of entry_t;

  -- Transmit sources and resources
  np: array [0..NP_DEPTH-1] of np_t;
  np_count: np_count_t;
  cpl: array [0..CPL_DEPTH-1] of cpl_t;
  cpl_count: cpl_count_t;
  tags: array [tag_t] of read_t;
  p_credit: 0..P_CREDITS;
  np_credit: 0..NP_CREDITS;
  cpl_credit: 0..CPL_CREDITS;
  barrier: barrier_t;
  rx_np: 0..RX_NP_DEPTH;

  -- Link in both directions
  down: array [0..LINK_DEPTH-1] of msg_t;
  down_count: link_count_t;
  up: array [0..UP_DEPTH-1] of msg_t;
  up_count: up_count_t;

  -- Device
  memory: array [addr_t] of data_t;
  received: ids_t;
  received_max: id_t;
  p_return: 0..P_CREDITS;
  np_return: 0..NP_CREDITS;
  cpl_return: 0..CPL_CREDITS;
  rx_credit: 0..RX_NP_DEPTH;
  dma_issued: 0..DMA_READS;
  dma_open: 0..DMA_READS;

  -- Host and ghost state
  ops: 0..OPS;
  last: array [addr_t] of data_t;
  acked: array [addr_t] of data_t;
  bytes_left: array [write_t] of 0..2;

-- Sequence arithmetic
function next(s: seq_t): seq_t;
begin
  return (s + 1) % SEQ_MOD;
end;

function prev(s: seq_t): seq_t;
begin
  return (s + SEQ_MOD - 1) % SEQ_MOD;
end;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQ_MOD - a) % SEQ_MOD;
end;

function slot(s: seq_t): slot_t;
begin
  return s % LINES;
end;

function writes(k: kind_t; b: byte_t): boolean;
begin
  if k = PLAIN then
    return b = PL;
  elsif k = FULL then
    return b = DB;
  else
    return true;
  endif;
end;

-- Stamp tests
function eligible(st: stamp_t): boolean;
begin
  if STAMP = 0 then
    return st.ok;
  elsif STAMP = 1 then
    return !(dist(sent, st.seq) > 0 & dist(sent, st.seq) <= dist(sent, commit));
  else
    return dist(st.seq, sent) < SEQ_MOD / 2;
  endif;
end;

procedure settle(var st: stamp_t);
begin
  if STAMP = 0 then
    if st.seq = sent then
      st.ok := true;
    endif;
  else
    if CHECK_STICKY then
      assert !(st.ok & !eligible(st)) "a satisfied stamp reads as unsent again";
    endif;
    st.ok := st.ok | eligible(st);
  endif;
end;

procedure settle_all();
begin
  for i: 0..NP_DEPTH-1 do
    if i < np_count then
      settle(np[i].stamp);
    endif;
  endfor;
  if cpl_count > 0 then
    settle(cpl[0].stamp);
  endif;
  if barrier.valid then
    settle(barrier.stamp);
  endif;
end;

procedure new_stamp(var st: stamp_t);
begin
  st.seq := commit;
  st.ok := false;
  settle(st);
end;

-- Youngest write in a committed line not yet sent. Lines hold writes in
-- host order, so the device must have it and every older surviving write.
function committed_youngest(): id_t;
var
  s: seq_t;
  youngest: id_t;
begin
  youngest := 0;
  s := sent;
  while s != commit do
    for b: byte_t do
      if ring[slot(s)].en[b] & ring[slot(s)].wr[b] > youngest then
        youngest := ring[slot(s)].wr[b];
      endif;
    endfor;
    s := next(s);
  endwhile;
  return youngest;
end;

-- Canonical empty records
procedure empty_line(var l: line_t);
begin
  l.addr := 0;
  for b: byte_t do
    l.en[b] := false;
    l.wr[b] := 0;
  endfor;
end;

procedure empty_msg(var m: msg_t);
begin
  m.kind := NONE;
  m.addr := 0;
  m.tag := 0;
  for b: byte_t do
    m.en[b] := false;
    m.data[b] := 0;
  endfor;
  m.must := 0;
end;

procedure empty_np(var e: np_t);
begin
  e.addr := 0;
  e.stamp.seq := 0;
  e.stamp.ok := false;
  for b: byte_t do
    e.need[b] := 0;
  endfor;
  e.must := 0;
end;

procedure empty_cpl(var e: cpl_t);
begin
  e.stamp.seq := 0;
  e.stamp.ok := false;
  e.must := 0;
end;

procedure empty_read(var r: read_t);
begin
  r.valid := false;
  for b: byte_t do
    r.need[b] := 0;
  endfor;
end;

procedure empty_barrier();
begin
  barrier.valid := false;
  barrier.addr := 0;
  barrier.kind := PLAIN;
  barrier.id := 0;
  barrier.stamp.seq := 0;
  barrier.stamp.ok := false;
end;

-- Link queues
procedure push_down(m: msg_t);
begin
  assert down_count < LINK_DEPTH "downstream link overflow";
  down[down_count] := m;
  down_count := down_count + 1;
end;

procedure pop_down();
begin
  for i: 0..LINK_DEPTH-2 do
    down[i] := down[i + 1];
  endfor;
  empty_msg(down[LINK_DEPTH - 1]);
  down_count := down_count - 1;
end;

procedure push_up(m: msg_t);
begin
  assert up_count < UP_DEPTH "upstream link overflow";
  up[up_count] := m;
  up_count := up_count + 1;
end;

procedure pop_up();
var
  i: 0..UP_DEPTH;
begin
  i := 0;
  while i + 1 < UP_DEPTH do
    up[i] := up[i + 1];
    i := i + 1;
  endwhile;
  empty_msg(up[UP_DEPTH - 1]);
  up_count := up_count - 1;
end;

procedure reset();
begin
  for s: slot_t do
    empty_line(ring[s]);
  endfor;
  sent := 0;
  commit := 0;
  tail := 0;
  floor := 0;
  for a: addr_t do
    table[a].valid := false;
    table[a].seq := 0;
  endfor;
  for i: 0..NP_DEPTH-1 do
    empty_np(np[i]);
  endfor;
  np_count := 0;
  for i: 0..CPL_DEPTH-1 do
    empty_cpl(cpl[i]);
  endfor;
  cpl_count := 0;
  for t: tag_t do
    empty_read(tags[t]);
  endfor;
  p_credit := P_CREDITS;
  np_credit := NP_CREDITS;
  cpl_credit := CPL_CREDITS;
  empty_barrier();
  rx_np := 0;
  for i: 0..LINK_DEPTH-1 do
    empty_msg(down[i]);
  endfor;
  for i: 0..UP_DEPTH-1 do
    empty_msg(up[i]);
  endfor;
  down_count := 0;
  up_count := 0;
  p_return := 0;
  np_return := 0;
  cpl_return := 0;
  rx_credit := RX_NP_DEPTH;
  dma_open := 0;
  ops := 0;
  dma_issued := 0;
  for a: addr_t do
    for b: byte_t do
      last[a][b] := 0;
      acked[a][b] := 0;
      memory[a][b] := 0;
    endfor;
  endfor;
  for w: write_t do
    received[w] := false;
    bytes_left[w] := 0;
  endfor;
  received_max := 0;
end;

function done(): boolean;
var
  idle: boolean;
begin
  idle := true;
  for t: tag_t do
    idle := idle & !tags[t].valid;
  endfor;
  return idle & ops = OPS & dma_issued = DMA_READS & dma_open = 0 & sent = tail
         & np_count = 0 & cpl_count = 0 & !barrier.valid & rx_np = 0
         & down_count = 0 & up_count = 0
         & p_return = 0 & np_return = 0 & cpl_return = 0;
end;

-- Buffer operations
procedure commit_to(upto: seq_t);
begin
  if dist(commit, upto) > 0 & dist(commit, upto) <= dist(commit, tail) then
    if dist(commit, floor) < dist(commit, upto) then
      floor := upto;
    endif;
    commit := upto;
    settle_all();
  endif;
end;

procedure drop_byte(l: slot_t; b: byte_t);
var
  w: id_t;
begin
  w := ring[l].wr[b];
  assert w != 0 "enabled byte without a writer";
  bytes_left[w] := bytes_left[w] - 1;
  ring[l].en[b] := false;
  ring[l].wr[b] := 0;
end;

function can_merge(a: addr_t; combine: boolean): boolean;
begin
  return commit != tail & ring[slot(prev(tail))].addr = a & combine;
end;

procedure host_write(a: addr_t; k: kind_t; bar: boolean);
var
  id: id_t;
  line: seq_t;
  l: slot_t;
  e: entry_t;
begin
  ops := ops + 1;
  id := ops;

  -- Supersede the doorbell's last full-cover write
  e := table[a];
  if k = FULL & e.valid & dist(commit, e.seq) < dist(commit, tail)
     & dist(commit, e.seq) >= dist(commit, floor) & ring[slot(e.seq)].addr = a then
    if ring[slot(e.seq)].en[DB] then
      drop_byte(slot(e.seq), DB);
    endif;
  endif;

  -- Merge into the open line or open a new one
  if can_merge(a, !bar) then
    line := prev(tail);
  else
    line := tail;
    empty_line(ring[slot(line)]);
    ring[slot(line)].addr := a;
    tail := next(tail);
  endif;
  l := slot(line);
  for b: byte_t do
    if writes(k, b) then
      if ring[l].en[b] then
        drop_byte(l, b);
      endif;
      ring[l].en[b] := true;
      ring[l].wr[b] := id;
      bytes_left[id] := bytes_left[id] + 1;
      last[a][b] := id;
    endif;
  endfor;
  if k = FULL then
    table[a].valid := true;
    table[a].seq := line;
  elsif k = PART then
    floor := tail;
  endif;

  -- Answer B now, or after the barrier and older lines are taken
  if bar then
    commit_to(tail);
    barrier.valid := true;
    barrier.addr := a;
    barrier.kind := k;
    barrier.id := id;
    new_stamp(barrier.stamp);
  else
    for b: byte_t do
      if writes(k, b) then
        acked[a][b] := id;
      endif;
    endfor;
  endif;
end;

-- Host
ruleset a: addr_t; k: kind_t; bar: boolean do
  rule "host write"
    ops < OPS & !(bar & (barrier.valid | k != PLAIN))
    & (can_merge(a, !bar) | dist(sent, tail) < LINES)
  ==>
  begin
    host_write(a, k, bar);
  end;
end;

rule "write finds the ring full"
  ops < OPS & dist(sent, tail) = LINES & commit = sent
==>
begin
  commit_to(next(sent));
end;

ruleset a: addr_t do
  rule "host read"
    ops < OPS & np_count < NP_DEPTH
  ==>
  begin
    ops := ops + 1;
    commit_to(tail);
    empty_np(np[np_count]);
    np[np_count].addr := a;
    np[np_count].need := acked[a];
    np[np_count].must := committed_youngest();
    new_stamp(np[np_count].stamp);
    np_count := np_count + 1;
  end;
end;

ruleset j: slot_t do
  rule "hold limit expires"
    dist(commit, (commit + j) % SEQ_MOD) < dist(commit, tail)
  ==>
  begin
    commit_to((commit + j + 1) % SEQ_MOD);
  end;
end;

rule "barrier B response"
  barrier.valid & eligible(barrier.stamp)
==>
begin
  for b: byte_t do
    if writes(barrier.kind, b) then
      acked[barrier.addr][b] := barrier.id;
    endif;
  endfor;
  empty_barrier();
end;

-- Transmit sources
rule "send posted line"
  sent != commit
  & (!(ring[slot(sent)].en[DB] | ring[slot(sent)].en[PL])
     | (p_credit > 0 & down_count < LINK_DEPTH))
==>
var
  m: msg_t;
  l: slot_t;
begin
  l := slot(sent);
  if ring[l].en[DB] | ring[l].en[PL] then
    empty_msg(m);
    m.kind := MWR;
    m.addr := ring[l].addr;
    m.en := ring[l].en;
    m.data := ring[l].wr;
    push_down(m);
    p_credit := p_credit - 1;
  endif;
  for a: addr_t do
    if table[a].valid & table[a].seq = sent then
      table[a].valid := false;
      table[a].seq := 0;
    endif;
  endfor;
  empty_line(ring[l]);
  sent := next(sent);
  settle_all();
end;

ruleset t: tag_t do
  rule "send read request"
    np_count > 0 & eligible(np[0].stamp) & !tags[t].valid
    & forall u: tag_t do u < t -> tags[u].valid end
    & np_credit > 0 & down_count < LINK_DEPTH
  ==>
  var
    m: msg_t;
  begin
    tags[t].valid := true;
    tags[t].need := np[0].need;
    empty_msg(m);
    m.kind := MRD;
    m.addr := np[0].addr;
    m.tag := t;
    m.must := np[0].must;
    push_down(m);
    np_credit := np_credit - 1;
    for i: 0..NP_DEPTH-2 do
      np[i] := np[i + 1];
    endfor;
    empty_np(np[NP_DEPTH - 1]);
    np_count := np_count - 1;
  end;
end;

rule "send completion"
  cpl_count > 0 & eligible(cpl[0].stamp) & cpl_credit > 0 & down_count < LINK_DEPTH
==>
var
  m: msg_t;
begin
  empty_msg(m);
  m.kind := CPLD;
  m.must := cpl[0].must;
  push_down(m);
  cpl_credit := cpl_credit - 1;
  empty_cpl(cpl[0]);
  cpl_count := cpl_count - 1;
end;

-- Receive side of the port
rule "port takes a TLP"
  up_count > 0
==>
var
  m: msg_t;
begin
  m := up[0];
  switch m.kind
  case CPLD:
    assert tags[m.tag].valid "completion for a tag that is not in use";
    for b: byte_t do
      assert m.data[b] >= tags[m.tag].need[b] "read misses a write whose B came before its AR";
    endfor;
    empty_read(tags[m.tag]);
  case DMA_RD:
    assert rx_np < RX_NP_DEPTH "inbound NP queue overflow";
    rx_np := rx_np + 1;
  else
    error "port receives a TLP it does not expect";
  endswitch;
  pop_up();
end;

rule "inbound read leaves the NP queue"
  rx_np > 0 & cpl_count < CPL_DEPTH
==>
begin
  rx_np := rx_np - 1;
  rx_credit := rx_credit + 1;
  empty_cpl(cpl[0]);
  cpl[0].must := committed_youngest();
  new_stamp(cpl[0].stamp);
  cpl_count := 1;
end;

-- Device
rule "device takes a TLP"
  down_count > 0 & (down[0].kind != MRD | up_count < UP_DEPTH)
==>
var
  m: msg_t;
  r: msg_t;
  youngest: id_t;
begin
  m := down[0];
  switch m.kind
  case MWR:
    youngest := received_max;
    for b: byte_t do
      if m.en[b] then
        assert m.data[b] > received_max "posted line carries a write older than one received";
        memory[m.addr][b] := m.data[b];
        received[m.data[b]] := true;
        if m.data[b] > youngest then
          youngest := m.data[b];
        endif;
      endif;
    endfor;
    received_max := youngest;
    p_return := p_return + 1;
  case MRD:
    assert m.must = 0 | received[m.must] "read request passes an older posted line";
    empty_msg(r);
    r.kind := CPLD;
    r.tag := m.tag;
    r.data := memory[m.addr];
    push_up(r);
    np_return := np_return + 1;
  case CPLD:
    assert dma_open > 0 "completion for no DMA read";
    assert m.must = 0 | received[m.must] "completion passes an older posted line";
    dma_open := dma_open - 1;
    cpl_return := cpl_return + 1;
  else
    error "device receives a TLP it does not expect";
  endswitch;
  pop_down();
end;

rule "device sends a DMA read"
  dma_issued < DMA_READS & rx_credit > 0 & up_count < UP_DEPTH
==>
var
  m: msg_t;
begin
  empty_msg(m);
  m.kind := DMA_RD;
  push_up(m);
  rx_credit := rx_credit - 1;
  dma_issued := dma_issued + 1;
  dma_open := dma_open + 1;
end;

rule "posted credit update"
  p_return > 0
==>
begin
  p_credit := p_credit + p_return;
  p_return := 0;
end;

rule "non-posted credit update"
  np_return > 0
==>
begin
  np_credit := np_credit + np_return;
  np_return := 0;
end;

rule "completion credit update"
  cpl_return > 0
==>
begin
  cpl_credit := cpl_credit + cpl_return;
  cpl_return := 0;
end;

rule "run complete"
  done()
==>
begin
  for a: addr_t do
    assert memory[a] = last[a] "device memory differs from the last host writes";
  endfor;
  for w: write_t do
    assert received[w] | bytes_left[w] = 0 "a write was lost";
  endfor;
  reset();
end;

startstate
begin
  reset();
end;

-- Properties
function tag_uses(t: tag_t): 0..LINK_DEPTH + UP_DEPTH;
var
  n: 0..LINK_DEPTH + UP_DEPTH;
begin
  n := 0;
  for i: 0..LINK_DEPTH-1 do
    if i < down_count & down[i].kind = MRD & down[i].tag = t then
      n := n + 1;
    endif;
  endfor;
  for i: 0..UP_DEPTH-1 do
    if i < up_count & up[i].kind = CPLD & up[i].tag = t then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function in_flight(k: msg_kind_t): link_count_t;
var
  n: link_count_t;
begin
  n := 0;
  for i: 0..LINK_DEPTH-1 do
    if i < down_count & down[i].kind = k then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

invariant "each tag is owned by exactly the request in flight"
  forall t: tag_t do
    tags[t].valid -> tag_uses(t) = 1
  end
  & forall t: tag_t do
    !tags[t].valid -> tag_uses(t) = 0
  end;

invariant "credits are conserved"
  p_credit + p_return + in_flight(MWR) = P_CREDITS
  & np_credit + np_return + in_flight(MRD) = NP_CREDITS
  & cpl_credit + cpl_return + in_flight(CPLD) = CPL_CREDITS;

-- Odemira-RC buffer update pipeline

const
  LINES: 2;
  SEQ_MOD: 4;
  ADDRS: 2;
  WRITES: 4;

  -- Design choices. Setting one to false reproduces a finding.
  CHECK_ADDR: true;
  INVALIDATE: true;
  FLOOR_PAST_LINE: true;
  FLOOR_FOLLOWS_COMMIT: true;
  FORWARD_TABLE: true;
  FORWARD_FLOOR: true;
  FORWARD_COMMIT: true;
  CLEAR_WINS: true;

  -- A hit that clears nothing is flagged. Turn this off to see what a stale
  -- entry clears when the address check and invalidation are both off.
  CHECK_EMPTY_HIT: true;

type
  seq_t: 0..SEQ_MOD-1;
  slot_t: 0..LINES-1;
  addr_t: 0..ADDRS-1;
  byte_t: enum { DB, PL };
  kind_t: enum { PLAIN, FULL, PART };
  id_t: 0..WRITES;
  event_t: enum { NONE, OLDEST, ALL };

  -- A line keeps two ghost flags for the checks: closed (committed in host
  -- order, which a barrier does before its commit stage) and touched (holds a
  -- partial doorbell write, so it is below the floor).
  line_t: record
    addr: addr_t;
    en: array [byte_t] of boolean;
    wr: array [byte_t] of id_t;
    closed: boolean;
    touched: boolean;
  end;

  entry_t: record
    valid: boolean;
    seq: seq_t;
  end;

  beat_t: record
    valid: boolean;
    addr: addr_t;
    kind: kind_t;
    combine: boolean;
    id: id_t;
    hit: entry_t;
    victim: id_t;
    line: seq_t;
  end;

var
  ring: array [slot_t] of line_t;
  head: seq_t;
  commit: seq_t;
  tail: seq_t;
  floor: seq_t;
  table: array [addr_t] of entry_t;
  s1: beat_t;
  s2: beat_t;
  s3: beat_t;
  s4: beat_t;
  issued: id_t;
  last_full: array [addr_t] of id_t;
  last: array [addr_t] of array [byte_t] of id_t;
  device: array [addr_t] of array [byte_t] of id_t;
  sent_max: id_t;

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

-- Pipeline and line helpers
procedure empty_line(var l: line_t);
begin
  l.addr := 0;
  l.closed := false;
  l.touched := false;
  for b: byte_t do
    l.en[b] := false;
    l.wr[b] := 0;
  endfor;
end;

procedure empty_beat(var x: beat_t);
begin
  x.valid := false;
  x.addr := 0;
  x.kind := PLAIN;
  x.combine := false;
  x.id := 0;
  x.hit.valid := false;
  x.hit.seq := 0;
  x.victim := 0;
  x.line := 0;
end;

-- Clear the ghost state of one run of writes
procedure new_epoch();
begin
  for a: addr_t do
    last_full[a] := 0;
    for b: byte_t do
      last[a][b] := 0;
      device[a][b] := 0;
    endfor;
  endfor;
  issued := 0;
  sent_max := 0;
end;

procedure reset();
begin
  for s: slot_t do
    empty_line(ring[s]);
  endfor;
  head := 0;
  commit := 0;
  tail := 0;
  floor := 0;
  for a: addr_t do
    table[a].valid := false;
    table[a].seq := 0;
  endfor;
  empty_beat(s1);
  empty_beat(s2);
  empty_beat(s3);
  empty_beat(s4);
  new_epoch();
end;

function done(): boolean;
begin
  return issued = WRITES & !s1.valid & !s2.valid & !s3.valid & !s4.valid & head = tail;
end;

-- Move the commit pointer up to a sequence
procedure commit_to(upto: seq_t);
var
  s: seq_t;
begin
  if dist(commit, upto) > 0 & dist(commit, upto) <= dist(commit, tail) then
    if FLOOR_FOLLOWS_COMMIT & dist(commit, floor) < dist(commit, upto) then
      floor := upto;
    endif;
    s := commit;
    while s != upto do
      ring[slot(s)].closed := true;
      s := next(s);
    endwhile;
    commit := upto;
  endif;
end;

-- Send or free the head line
procedure transmit(commit_start: seq_t);
var
  l: slot_t;
  youngest: id_t;
begin
  if head != commit_start then
    l := slot(head);
    youngest := sent_max;
    for b: byte_t do
      if ring[l].en[b] then
        assert ring[l].wr[b] > sent_max "line carries a write older than one already sent";
        device[ring[l].addr][b] := ring[l].wr[b];
        if ring[l].wr[b] > youngest then
          youngest := ring[l].wr[b];
        endif;
      endif;
    endfor;
    sent_max := youngest;

    -- Invalidate table entries of the freed line
    if INVALIDATE then
      for a: addr_t do
        if table[a].valid & table[a].seq = head then
          table[a].valid := false;
          table[a].seq := 0;
        endif;
      endfor;
      if s2.valid & s2.hit.valid & s2.hit.seq = head then
        s2.hit.valid := false;
        s2.hit.seq := 0;
      endif;
    endif;

    empty_line(ring[l]);
    head := next(head);
  endif;
end;

-- Accept a host write beat into stage 1
procedure accept(a: addr_t; k: kind_t; c: boolean);
begin
  issued := issued + 1;
  s1.valid := true;
  s1.addr := a;
  s1.kind := k;
  s1.combine := c;
  s1.id := issued;
  s1.hit.valid := false;
  s1.hit.seq := 0;
  s1.line := 0;
  s1.victim := 0;

  -- Track the cancellable write in host order
  if k = FULL then
    s1.victim := last_full[a];
    last_full[a] := issued;
  elsif k = PART then
    for d: addr_t do
      last_full[d] := 0;
    endfor;
  endif;
  for b: byte_t do
    if writes(k, b) then
      last[a][b] := issued;
    endif;
  endfor;
end;

-- One clock cycle of the pipeline and its environment
procedure cycle(take: boolean; ev: event_t; offer: boolean; a: addr_t; k: kind_t; c: boolean);
var
  commit_start: seq_t;
  commit3: seq_t;
  commit2: seq_t;
  floor2: seq_t;
  merge: boolean;
  stall: boolean;
  line3: seq_t;
  tail3: seq_t;
  target: entry_t;
  target_addr: addr_t;
  read: entry_t;
  hit: boolean;
  kill: boolean;
  cleared: boolean;
  l: slot_t;
  s: seq_t;
begin
  commit_start := commit;

  -- Read the doorbell table for stage 1
  read := table[s1.addr];

  -- See a barrier in stage 4 as committed
  commit3 := commit;
  if FORWARD_COMMIT & s4.valid & !s4.combine & dist(commit, s4.line) < dist(commit, tail) then
    commit3 := next(s4.line);
  endif;

  -- Decide the stage 3 placement
  merge := false;
  stall := false;
  line3 := tail;
  tail3 := tail;
  if s3.valid then
    merge := commit3 != tail & ring[slot(prev(tail))].addr = s3.addr & s3.combine;
    if merge then
      line3 := prev(tail);
    elsif dist(head, tail) = LINES then
      stall := true;
    else
      tail3 := next(tail);
    endif;
  endif;

  if stall then
    -- Commit the oldest line and hold stages 1 to 3
    if s4.valid & !s4.combine then
      commit_to(next(s4.line));
    endif;
    empty_beat(s4);
    if commit = head then
      commit_to(next(head));
    endif;
  else
    -- Find the stage 2 supersede target with forwarding from stage 3
    hit := false;
    kill := false;
    if s2.valid & s2.kind = FULL then
      target := s2.hit;
      if FORWARD_TABLE & s3.valid & s3.kind = FULL & s3.addr = s2.addr then
        target.valid := true;
        target.seq := line3;
      endif;
      target_addr := ring[slot(target.seq)].addr;
      if s3.valid & !merge & target.seq = line3 then
        target_addr := s3.addr;
      endif;

      commit2 := commit3;
      if FORWARD_COMMIT & s3.valid & !s3.combine then
        commit2 := tail3;
      endif;
      floor2 := floor;
      if FORWARD_FLOOR & s3.valid & s3.kind = PART then
        if FLOOR_PAST_LINE then
          floor2 := tail3;
        else
          floor2 := line3;
        endif;
      endif;
      if FLOOR_FOLLOWS_COMMIT & dist(commit2, floor2) > dist(commit2, tail3) then
        floor2 := commit2;
      endif;

      hit := target.valid
             & dist(commit2, target.seq) < dist(commit2, tail3)
             & dist(commit2, target.seq) >= dist(commit2, floor2)
             & (!CHECK_ADDR | target_addr = s2.addr);
    endif;

    -- Close older lines for a barrier in stage 3
    if s3.valid & !s3.combine then
      s := head;
      while s != tail do
        ring[slot(s)].closed := true;
        s := next(s);
      endwhile;
    endif;

    -- Clear the doorbell enables of the superseded write
    if hit then
      cleared := false;
      if s3.valid & s3.kind = FULL & s3.addr = s2.addr & target.seq = line3 & CLEAR_WINS then
        assert s2.victim = s3.id "supersede cancels a write that is not the latest full-cover one";
        kill := true;
        cleared := true;
      endif;
      if !(s3.valid & !merge & target.seq = line3) then
        l := slot(target.seq);
        if ring[l].en[DB] then
          assert s2.victim != 0 & ring[l].wr[DB] = s2.victim
            "supersede clears a byte of a write it may not cancel";
          assert !ring[l].closed "supersede clears a byte of a committed line";
          ring[l].en[DB] := false;
          ring[l].wr[DB] := 0;
          cleared := true;
        endif;
      endif;
      assert cleared | !CHECK_EMPTY_HIT "supersede hit cancels nothing";
    endif;

    -- Check that a cancellable write was cancelled
    if s2.valid & s2.kind = FULL & s2.victim != 0 & !hit then
      s := head;
      while s != tail do
        l := slot(s);
        assert !(ring[l].en[DB] & ring[l].wr[DB] = s2.victim & !ring[l].closed & !ring[l].touched)
          "supersede missed a cancellable write";
        s := next(s);
      endwhile;
      assert !(s3.valid & s3.id = s2.victim & s3.combine
               & !(merge & ring[slot(line3)].touched))
        "supersede missed the write ahead of it";
    endif;

    -- Place the stage 3 beat
    if s3.valid then
      if !merge then
        empty_line(ring[slot(line3)]);
        ring[slot(line3)].addr := s3.addr;
        tail := tail3;
      endif;
      l := slot(line3);
      assert !ring[l].closed "write merged into a committed line";
      for b: byte_t do
        if writes(s3.kind, b) & !(kill & b = DB) then
          ring[l].en[b] := true;
          ring[l].wr[b] := s3.id;
        endif;
      endfor;
      if s3.kind = FULL then
        table[s3.addr].valid := true;
        table[s3.addr].seq := line3;
      elsif s3.kind = PART then
        ring[l].touched := true;
        if FLOOR_PAST_LINE then
          floor := tail3;
        else
          floor := line3;
        endif;
      endif;
      if !s3.combine then
        ring[l].closed := true;
      endif;
      s3.line := line3;
    endif;

    -- Commit through the line of a barrier in stage 4
    if s4.valid & !s4.combine then
      commit_to(next(s4.line));
    endif;

    -- Advance the pipeline
    s4 := s3;
    s3 := s2;
    s2 := s1;
    if s2.valid then
      s2.hit := read;
      if FORWARD_TABLE & s4.valid & s4.kind = FULL & s4.addr = s2.addr then
        s2.hit.valid := true;
        s2.hit.seq := s4.line;
      endif;
      if s2.kind != FULL then
        s2.hit.valid := false;
        s2.hit.seq := 0;
      endif;
    endif;
    empty_beat(s1);
  endif;

  -- Apply a hold expiry or a read
  if ev = OLDEST & commit != tail then
    commit_to(next(commit));
  elsif ev = ALL then
    commit_to(tail);
  endif;

  -- Send the head line if the transmit unit is ready
  if take then
    transmit(commit_start);
  endif;

  -- Take the offered beat unless stage 3 stalls
  if offer & !stall then
    accept(a, k, c);
  endif;
end;

-- Clock cycles
ruleset take: boolean; ev: event_t do
  rule "cycle without a write"
    !done()
  ==>
  begin
    cycle(take, ev, false, 0, PLAIN, false);
  end;

  ruleset a: addr_t; k: kind_t; c: boolean do
    rule "cycle with a write"
      issued < WRITES & (c | k != PART)
    ==>
    begin
      cycle(take, ev, true, a, k, c);
    end;
  end;
end;

-- Start a new run of writes on the idle buffer. The pointers, floor and table
-- carry over, so the line sequence wraps across runs.
rule "new epoch"
  done()
==>
begin
  new_epoch();
end;

startstate
begin
  reset();
end;

invariant "device holds the last host write of every byte"
  done() -> device = last;

invariant "floor stays between the commit pointer and the tail"
  !FLOOR_FOLLOWS_COMMIT | dist(commit, floor) <= dist(commit, tail);

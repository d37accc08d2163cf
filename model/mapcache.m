-- /D map cache pipeline, cycle by cycle.
-- Sizes: one set of 2 ways, lines L M N of 2 entries (one per bank),
-- 2 miss slots with their write-back entries, 4 operations.
-- Updates go to the entries of L, lookups to any line.

const
  HOLD_SECOND_WRITEBACK: true;  -- a line's second write-back waits for the first one's response
  NEWEST_COPY: true;            -- of two buffered copies of a line, a fill takes the newer
  FILL_DROPS_BUFFERED_WRITES: true;  -- a fill discards its way's write-buffer entries
  CAPTURE_UNTIL_REPLAYED: true;      -- a slot holds its line until its last waiter replays

  NUM_WAYS: 2;
  NUM_LINES: 3;
  NUM_BANKS: 2;
  NUM_SLOTS: 3;
  NUM_OPS: 5;
  LINE_L: 0;

type
  Way: 0..NUM_WAYS-1;
  Line: 0..NUM_LINES-1;
  Bank: 0..NUM_BANKS-1;
  SlotId: 0..NUM_SLOTS-1;
  OpId: 0..NUM_OPS-1;
  Value: 0..NUM_OPS+1;
  LineData: array [Bank] of Value;

  OpKind: enum { LOOKUP, UPDATE };
  Operation: record
    id: OpId;
    kind: OpKind;
    line: Line;
    bank: Bank;
    expected: Value;   -- entry value when the operation arrived
    value: Value;      -- updates
  end;

  -- requests offered by the requesters
  Choice: enum { C_UPDATE_A, C_UPDATE_B, C_LOOKUP_A, C_LOOKUP_B, C_LOOKUP_M, C_LOOKUP_N, C_NONE };

  WayState: record
    valid: boolean;
    dirty: boolean;
    line: Line;
    pending: boolean;   -- reserved by a miss slot until its last waiter replays
  end;

  SlotState: enum { SL_FREE, SL_AXI, SL_LOCAL, SL_READY, SL_REPLAY };
  MissSlot: record
    state: SlotState;
    line: Line;
    way: Way;
    source: SlotId;     -- write-back entry that supplies the fill
    data: LineData;
    count: 0..NUM_OPS;
    waiters: array [0..NUM_OPS-1] of Operation;
  end;

  WbState: enum { WB_EMPTY, WB_COPY, WB_READY, WB_ISSUED };
  WriteBack: record
    state: WbState;
    line: Line;
    rank: 0..NUM_SLOTS-1;  -- older copies of this line still held
    data: LineData;
  end;

  WriteBuffer: record
    valid: boolean;
    way: Way;
    value: Value;
  end;

  S1Kind: enum { T_NEW, T_REPLAY, T_FILL };
  S1Reg: record
    valid: boolean;
    kind: S1Kind;
    op: Operation;
    slot: SlotId;
  end;

  S2Kind: enum { D_ACCESS, D_VICTIM, D_FILL };
  S2Reg: record
    valid: boolean;
    kind: S2Kind;
    op: Operation;
    way: Way;
    slot: SlotId;
    data: LineData;
  end;

var
  dram: array [Line] of LineData;
  ways: array [Way] of WayState;
  lru: Way;
  banks: array [Way] of LineData;
  wbuf: array [Bank] of WriteBuffer;
  slots: array [SlotId] of MissSlot;
  wb: array [SlotId] of WriteBack;
  request: record valid: boolean; op: Operation; end;
  s1: S1Reg;
  s2: S2Reg;
  last_internal: boolean;
  next_id: 0..NUM_OPS;
  done: array [OpId] of boolean;
  latest: array [Bank] of Value;   -- ghost: entries of L in arrival order
  versions: Value;                 -- ghost: update values handed out

---------------------------------------------------------------------------

function bank_read(w: Way; b: Bank): Value;
begin
  if wbuf[b].valid & wbuf[b].way = w then return wbuf[b].value; end;
  return banks[w][b];
end;

procedure complete(op: Operation; old: Value);
begin
  if done[op.id] then error "operation completed twice"; end;
  done[op.id] := true;
  assert old = op.expected "operation saw an entry out of arrival order";
end;

function slot_free(s: SlotId): boolean;
begin
  return slots[s].state = SL_FREE & wb[s].state = WB_EMPTY;
end;

function capturing_slot(l: Line; var s: SlotId): boolean;
begin
  for i: SlotId do
    if slots[i].state != SL_FREE & slots[i].line = l &
       (CAPTURE_UNTIL_REPLAYED | slots[i].state != SL_REPLAY) then
      s := i; return true;
    end;
  end;
  return false;
end;

procedure enqueue_waiter(s: SlotId; op: Operation);
begin
  assert slots[s].count < NUM_OPS "waiter queue overflow";
  slots[s].waiters[slots[s].count] := op;
  slots[s].count := slots[s].count + 1;
end;

---------------------------------------------------------------------------
-- stage 1: tags, dirty and replacement flops, miss slots, write-back tags.
-- Returns false when the operation must stay in stage 1.

function tag_stage(pick: SlotId): boolean;
var s: SlotId;
    v: Way;
    found: boolean;
    hit: boolean;
    w: Way;
    matches: 0..NUM_SLOTS;
    k: SlotId;
begin
  if s1.kind = T_FILL then
    s := s1.slot;
    ways[slots[s].way].valid := true;
    ways[slots[s].way].dirty := false;
    ways[slots[s].way].line := slots[s].line;
    s2.valid := true; s2.kind := D_FILL; s2.way := slots[s].way; s2.data := slots[s].data;
    undefine slots[s].data;
    slots[s].state := SL_REPLAY;
    undefine slots[s].source;
    return true;
  end;

  -- a line held by a miss slot takes new operations as waiters, in order
  if s1.kind = T_NEW & capturing_slot(s1.op.line, s) then
    enqueue_waiter(s, s1.op);
    return true;
  end;

  hit := false;
  for i: Way do
    if ways[i].valid & ways[i].line = s1.op.line & (s1.kind = T_REPLAY | !ways[i].pending) then
      hit := true; w := i;
    end;
  end;
  if hit then
    if s1.op.kind = UPDATE then ways[w].dirty := true; end;
    lru := 1 - w;
    s2.valid := true; s2.kind := D_ACCESS; s2.op := s1.op; s2.way := w;
    return true;
  end;
  assert s1.kind = T_NEW "replay missed";

  -- miss: needs a free slot and a way that no slot holds
  found := false;
  for i: SlotId do
    if !found & slot_free(i) then s := i; found := true; end;
  end;
  if !found then return false; end;
  if !ways[lru].pending then v := lru;
  elsif !ways[1 - lru].pending then v := 1 - lru;
  else return false;
  end;

  undefine slots[s];
  slots[s].line := s1.op.line;
  slots[s].way := v;
  slots[s].count := 0;
  enqueue_waiter(s, s1.op);

  -- fill source: a write-back copy of the line, else DRAM through AXI ID s
  matches := 0;
  for i: SlotId do
    if wb[i].state != WB_EMPTY & wb[i].line = s1.op.line then
      matches := matches + 1; k := i;
    end;
  end;
  if matches = 0 then
    slots[s].state := SL_AXI;
  else
    slots[s].state := SL_LOCAL;
    if matches = 1 then
      slots[s].source := k;
    elsif NEWEST_COPY then
      for i: SlotId do
        if wb[i].state != WB_EMPTY & wb[i].line = s1.op.line & wb[i].rank = matches - 1 then
          slots[s].source := i;
        end;
      end;
    else
      slots[s].source := pick;
    end;
  end;

  -- victim: a dirty line moves to this slot's write-back entry
  if ways[v].valid & ways[v].dirty then
    wb[s].state := WB_COPY;
    wb[s].line := ways[v].line;
    wb[s].rank := 0;
    for i: SlotId do
      if i != s & wb[i].state != WB_EMPTY & wb[i].line = ways[v].line then wb[s].rank := wb[s].rank + 1; end;
    end;
    s2.valid := true; s2.kind := D_VICTIM; s2.way := v; s2.slot := s;
  end;
  ways[v].valid := false;
  ways[v].pending := true;
  undefine ways[v].dirty;
  undefine ways[v].line;
  return true;
end;

---------------------------------------------------------------------------
-- one clock cycle; choice is the requesters' input, r_id and b_id the AXI
-- responses that arrive (NUM_SLOTS for none), pick a free choice of the plan

procedure cycle(choice: Choice; r_id: 0..NUM_SLOTS; b_id: 0..NUM_SLOTS; pick: SlotId);
var used: array [Bank] of boolean;
    stall2: boolean;
    move1: boolean;
    b: Bank;
    w: Way;
    old: Value;
    internal: boolean;
    new_ok: boolean;
    rs: SlotId;
    found: boolean;
    op: Operation;
begin
  for i: Bank do used[i] := false; end;

  -- local fills copy their write-back entry once it holds data
  for s: SlotId do
    if slots[s].state = SL_LOCAL then
      if wb[slots[s].source].state = WB_READY | wb[slots[s].source].state = WB_ISSUED then
        slots[s].data := wb[slots[s].source].data;
        slots[s].state := SL_READY;
      end;
    end;
  end;

  -- AXI responses; a write lands in DRAM when its response returns
  if r_id < NUM_SLOTS then
    if slots[r_id].state != SL_AXI then error "read response for an ID with no read"; end;
    slots[r_id].data := dram[slots[r_id].line];
    slots[r_id].state := SL_READY;
  end;
  if b_id < NUM_SLOTS then
    if wb[b_id].state != WB_ISSUED then error "write response for an ID with no write"; end;
    dram[wb[b_id].line] := wb[b_id].data;
    for i: SlotId do
      if i != b_id & wb[i].state != WB_EMPTY & wb[i].line = wb[b_id].line & wb[i].rank > wb[b_id].rank then
        wb[i].rank := wb[i].rank - 1;
      end;
    end;
    undefine wb[b_id];
    wb[b_id].state := WB_EMPTY;
  end;

  -- stage 2: entry banks with their write buffers
  stall2 := false;
  if s2.valid then
    switch s2.kind
    case D_ACCESS:
      b := s2.op.bank;
      w := s2.way;
      if s2.op.kind = UPDATE & wbuf[b].valid & wbuf[b].way != w then
        -- both hit one bank: the buffer drains this cycle, the update waits
        banks[wbuf[b].way][b] := wbuf[b].value;
        undefine wbuf[b];
        wbuf[b].valid := false;
        used[b] := true;
        stall2 := true;
      else
        old := bank_read(w, b);
        used[b] := true;
        complete(s2.op, old);
        if s2.op.kind = UPDATE then
          wbuf[b].valid := true; wbuf[b].way := w; wbuf[b].value := s2.op.value;
        end;
      end;
    case D_VICTIM:
      for i: Bank do
        wb[s2.slot].data[i] := bank_read(s2.way, i);
        used[i] := true;
      end;
      wb[s2.slot].state := WB_READY;
    case D_FILL:
      for i: Bank do
        banks[s2.way][i] := s2.data[i];
        -- a buffered write to the evicted line must not land on the new one
        if FILL_DROPS_BUFFERED_WRITES & wbuf[i].valid & wbuf[i].way = s2.way then
          undefine wbuf[i];
          wbuf[i].valid := false;
        end;
        used[i] := true;
      end;
    endswitch;
    if !stall2 then
      undefine s2;
      s2.valid := false;
    end;
  end;

  -- stage 1
  move1 := false;
  if s1.valid & !stall2 then
    move1 := tag_stage(pick);
    if move1 then
      undefine s1;
      s1.valid := false;
    end;
  end;

  -- stage 0: fills and replays alternate with new requests
  if !s1.valid then
    found := false;
    for s: SlotId do
      if !found & slots[s].state = SL_REPLAY then rs := s; found := true; end;
    end;
    for s: SlotId do
      if !found & slots[s].state = SL_READY then rs := s; found := true; end;
    end;
    internal := found;
    new_ok := request.valid;
    if internal & (!new_ok | !last_internal) then
      s1.valid := true;
      s1.slot := rs;
      if slots[rs].state = SL_READY then
        s1.kind := T_FILL;
      else
        s1.kind := T_REPLAY;
        s1.op := slots[rs].waiters[0];
        for i: 0..NUM_OPS-2 do
          if i + 1 < slots[rs].count then slots[rs].waiters[i] := slots[rs].waiters[i+1]; end;
        end;
        slots[rs].count := slots[rs].count - 1;
        undefine slots[rs].waiters[slots[rs].count];
        if slots[rs].count = 0 then
          -- last waiter: the line is released to ordinary hits
          ways[slots[rs].way].pending := false;
          undefine slots[rs];
          slots[rs].state := SL_FREE;
        end;
      end;
      last_internal := true;
    elsif new_ok then
      s1.valid := true;
      s1.kind := T_NEW;
      s1.op := request.op;
      if s1.op.line = LINE_L then
        s1.op.expected := latest[s1.op.bank];
        if s1.op.kind = UPDATE then latest[s1.op.bank] := s1.op.value; end;
      else
        s1.op.expected := 0;
      end;
      undefine request;
      request.valid := false;
      last_internal := false;
    end;
  end;

  -- write-back issue
  for i: SlotId do
    if wb[i].state = WB_READY & !(HOLD_SECOND_WRITEBACK & wb[i].rank > 0) then
      wb[i].state := WB_ISSUED;
    end;
  end;

  -- write buffers drain on a free bank port
  for i: Bank do
    if wbuf[i].valid & !used[i] then
      banks[wbuf[i].way][i] := wbuf[i].value;
      undefine wbuf[i];
      wbuf[i].valid := false;
    end;
  end;

  -- requesters
  if choice != C_NONE then
    assert !request.valid & next_id < NUM_OPS "request offered while busy";
    undefine op;
    op.id := next_id;
    next_id := next_id + 1;
    switch choice
    case C_UPDATE_A: op.kind := UPDATE; op.line := LINE_L; op.bank := 0;
    case C_UPDATE_B: op.kind := UPDATE; op.line := LINE_L; op.bank := 1;
    case C_LOOKUP_A: op.kind := LOOKUP; op.line := LINE_L; op.bank := 0;
    case C_LOOKUP_B: op.kind := LOOKUP; op.line := LINE_L; op.bank := 1;
    case C_LOOKUP_M: op.kind := LOOKUP; op.line := 1; op.bank := 0;
    case C_LOOKUP_N: op.kind := LOOKUP; op.line := 2; op.bank := 0;
    endswitch;
    if op.kind = UPDATE then
      versions := versions + 1;
      op.value := versions;
    end;
    request.valid := true;
    request.op := op;
  end;
end;

---------------------------------------------------------------------------

function idle(): boolean;
begin
  return !request.valid & !s1.valid & !s2.valid &
    forall s: SlotId do slot_free(s) endforall;
end;

ruleset choice: Choice; r_id: 0..NUM_SLOTS; b_id: 0..NUM_SLOTS; pick: SlotId do
  rule "cycle"
    (choice = C_NONE | (!request.valid & next_id < NUM_OPS)) &
    (r_id = NUM_SLOTS | slots[r_id].state = SL_AXI) &
    (b_id = NUM_SLOTS | wb[b_id].state = WB_ISSUED) &
    (pick = 0 | !NEWEST_COPY) &
    !(idle() & choice = C_NONE)
  ==>
  begin
    cycle(choice, r_id, b_id, pick);
  end;
endruleset;

rule "quiescent"
  idle() & next_id = NUM_OPS
==>
begin
end;

---------------------------------------------------------------------------
-- L dirty in way 0 (entry a updated to 1) and M clean in way 1, L least
-- recently used, as after an update of a and a lookup of M

startstate
begin
  undefine dram;
  for l: Line do for i: Bank do dram[l][i] := 0; end; end;
  undefine ways;
  ways[0].valid := true; ways[0].dirty := true;  ways[0].line := LINE_L; ways[0].pending := false;
  ways[1].valid := true; ways[1].dirty := false; ways[1].line := 1;      ways[1].pending := false;
  lru := 0;
  banks[0][0] := 1; banks[0][1] := 0;
  banks[1][0] := 0; banks[1][1] := 0;
  undefine wbuf;
  for i: Bank do wbuf[i].valid := false; end;
  undefine slots;
  for s: SlotId do slots[s].state := SL_FREE; end;
  undefine wb;
  for s: SlotId do wb[s].state := WB_EMPTY; end;
  undefine request; request.valid := false;
  undefine s1; s1.valid := false;
  undefine s2; s2.valid := false;
  last_internal := false;
  next_id := 0;
  for i: OpId do done[i] := false; end;
  latest[0] := 1;
  latest[1] := 0;
  versions := 1;
end;

---------------------------------------------------------------------------

invariant "at rest, every operation completed and L holds its latest entries"
  !(idle() & next_id = NUM_OPS) |
  (forall i: OpId do done[i] endforall &
   forall i: Bank do
     (exists w: Way do ways[w].valid & ways[w].line = LINE_L endexists)
     | dram[LINE_L][i] = latest[i]
   endforall &
   forall w: Way do
     !(ways[w].valid & ways[w].line = LINE_L) |
     forall i: Bank do bank_read(w, i) = latest[i] endforall
   endforall);

-- Command ordering, GC relocation and read fence, as messages between units.
-- Sizes: 2 LPNs, 2 tags, 3 buffer handles, one die, one victim superblock
-- with 2 units, host stream of 3 two-unit programs, GC stream of one
-- two-unit program, 2 relocation slots, host write budget of 3 units.

const
  NUM_LPNS: 2;
  NUM_TAGS: 2;
  NUM_HANDLES: 2;
  NUM_CMDS: 2;
  WRITE_UNITS: 2;
  QUEUE_DEPTH: 2;
  BUFFER_DEPTH: 3;

  -- erase waits until every relocated unit's GC program has passed
  ERASE_WAITS_FOR_GC_PROGRAM: true;

  -- physical units: victim V0 V1, host stream H0..H5, GC stream G0..G3
  VICTIM_BASE: 0;
  HOST_BASE: 2;
  NUM_PUAS: 12;
  UNMAPPED: 12;

  -- two-unit programs: 0..2 host stream, 3..4 GC stream
  NUM_HOST_PROGS: 3;
  FIRST_GC_PROG: 3;
  NUM_PROGS: 5;
  MAX_SEQ: 5;

type
  Lpn: 0..NUM_LPNS-1;
  Tag: 0..NUM_TAGS-1;
  Handle: 0..NUM_HANDLES-1;
  Pua: 0..NUM_PUAS-1;
  MapValue: 0..UNMAPPED;
  Seq: 0..MAX_SEQ;          -- 0 means unmapped in the ghost state
  Prog: 0..NUM_PROGS-1;
  Slot: 0..1;
  Epoch: 0..1;
  Length: 1..2;
  Offset: 0..1;
  Count: 0..BUFFER_DEPTH;

  Op: enum { OP_READ, OP_WRITE, OP_TRIM, OP_FLUSH };

  MsgKind: enum {
    M_LOOKUP, M_TRIM, M_UPDATE, M_CAS, M_CHECK,  -- to the map engine
    M_RESULT,                                    -- map to read router
    M_WRITE_UNIT, M_FENCE, M_GC_UNIT,            -- to the allocator
    M_COPY, M_RELEASE,                           -- buffer-command stream
    M_HOST_READ, M_GC_READ, M_PROGRAM, M_ERASE,  -- die queues
    M_PROGRAM_PASS                               -- die to allocator
  };

  Msg: record
    kind: MsgKind;
    tag: Tag;
    lpn: Lpn;
    pua: MapValue;
    new_pua: Pua;
    seq: Seq;
    handle: Handle;
    slot: Slot;
    epoch: Epoch;
    prog: Prog;
  end;

  Queue: record
    limit: Count;
    count: Count;
    msgs: array [0..BUFFER_DEPTH-1] of Msg;
  end;

  Entry: record
    valid: boolean;
    op: Op;
    first: Lpn;
    length: Length;
    age: 0..NUM_TAGS-1;
    dispatched: boolean;
    left: 0..2;
    expected: array [Offset] of Seq;   -- reads and flushes
    seq: Seq;                          -- writes, first unit
    handles: array [Offset] of Handle; -- writes, until dispatch
  end;

  UnitState: enum { U_FREE, U_PLACED, U_PROGRAMMED, U_ERASED };
  Unit: record
    state: UnitState;
    pad: boolean;
    lpn: Lpn;
    seq: Seq;
    handle: Handle;   -- held while placed
    slot: Slot;       -- GC units
  end;

  ProgState: enum { P_EMPTY, P_FILLING, P_ISSUED, P_PASSED };
  Program: record
    state: ProgState;   -- as the allocator's pending table sees it
    fill: 0..2;
  end;

  HandleState: record
    held: boolean;
    lpn: Lpn;
    seq: Seq;
  end;

  SlotState: enum { S_IDLE, S_CHECK, S_NEED_HANDLE, S_READ, S_SEND, S_PLACE, S_DONE };
  GcSlot: record
    state: SlotState;
    handle: Handle;
    lpn: Lpn;
    seq: Seq;
    placed: boolean;
    cas_ok: boolean;
    programmed: boolean;
  end;

  GcState: enum { G_WALK, G_DRAIN, G_ERASING, G_FINISHED };

var
  -- host and hazard table
  cmds_left: 0..NUM_CMDS;
  write_units_left: 0..WRITE_UNITS;
  next_seq: Seq;
  table: array [Tag] of Entry;

  -- map engine
  map: array [Lpn] of MapValue;

  -- NAND and pending-program table
  units: array [Pua] of Unit;
  progs: array [Prog] of Program;
  fence_wait: array [Tag] of array [Prog] of boolean;

  -- buffer manager
  handles: array [Handle] of HandleState;

  -- GC and read fence
  slots: array [Slot] of GcSlot;
  gc: GcState;
  epoch: Epoch;
  epoch_reads: array [Epoch] of 0..4;

  -- streams
  intake_to_map: Queue;
  alloc_to_map: Queue;
  gc_to_map: Queue;
  map_to_router: Queue;
  intake_to_alloc: Queue;
  gc_to_alloc: Queue;
  buffer_cmd: Queue;
  die_host_read: Queue;
  die_gc_read: Queue;
  die_host_prog: Queue;
  die_gc_prog: Queue;
  die_erase: Queue;
  die_to_alloc: Queue;

  -- ghost: latest accepted write per LPN (0 after a trim) and last flushed one
  latest: array [Lpn] of Seq;
  flushed: array [Lpn] of Seq;

---------------------------------------------------------------------------
-- queues

function has_space(q: Queue; n: Count): boolean;
begin
  return q.count + n <= q.limit;
end;

procedure push(var q: Queue; m: Msg);
begin
  assert q.count < q.limit "queue overflow";
  q.msgs[q.count] := m;
  q.count := q.count + 1;
end;

procedure pop(var q: Queue);
begin
  for i: 0..BUFFER_DEPTH-2 do
    if i + 1 < q.count then
      q.msgs[i] := q.msgs[i+1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.msgs[q.count];
end;

function in_range(e: Entry; l: Lpn): boolean;
begin
  return e.first <= l & l < e.first + e.length;
end;

function overlap(a: Entry; b: Entry): boolean;
begin
  return a.first < b.first + b.length & b.first < a.first + a.length;
end;

function prog_of(p: Pua): Prog;
begin
  return (p - HOST_BASE) / 2;
end;

function prog_base(g: Prog): Pua;
begin
  return HOST_BASE + 2 * g;
end;

function stream_prog(first: Prog; last: Prog): Prog;
begin
  for g: Prog do
    if first <= g & g <= last & (progs[g].state = P_EMPTY | progs[g].state = P_FILLING) then
      return g;
    end;
  end;
  error "stream out of pages";
  return 0;
end;

function free_handles(): 0..NUM_HANDLES;
var n: 0..NUM_HANDLES;
begin
  n := 0;
  for h: Handle do
    if !handles[h].held then n := n + 1; end;
  end;
  return n;
end;

---------------------------------------------------------------------------
-- intake completion, called by the unit that finishes a command's unit

procedure free_entry(t: Tag);
begin
  for u: Tag do
    if table[u].valid & table[u].age > table[t].age then
      table[u].age := table[u].age - 1;
    end;
  end;
  undefine table[t];
  table[t].valid := false;
end;

procedure unit_done(t: Tag; o: Op);
begin
  if !(table[t].valid & table[t].op = o & table[t].dispatched & table[t].left > 0) then
    error "completion for a tag that expects none";
  end;
  table[t].left := table[t].left - 1;
  if table[t].left = 0 then
    free_entry(t);
  end;
end;

procedure read_data(t: Tag; l: Lpn; s: Seq);
begin
  if !(table[t].valid & table[t].op = OP_READ & table[t].dispatched & in_range(table[t], l)) then
    error "read data for a tag that expects none";
  end;
  assert s = table[t].expected[l - table[t].first] "read returned stale or foreign data";
  unit_done(t, OP_READ);
end;

procedure flush_done(t: Tag);
begin
  for l: Lpn do
    if in_range(table[t], l) then
      if table[t].expected[l - table[t].first] = latest[l] then
        flushed[l] := latest[l];
      end;
    end;
  end;
  undefine fence_wait[t];
  unit_done(t, OP_FLUSH);
end;

---------------------------------------------------------------------------
-- host commands

ruleset op: Op; first: Lpn; length: Length do
  rule "host command"
    cmds_left > 0 & first + length <= NUM_LPNS &
    exists t: Tag do !table[t].valid endexists &
    (op != OP_WRITE | (write_units_left >= length & free_handles() >= length))
  ==>
  var t: Tag;
      n: 0..NUM_TAGS;
      e: Entry;
  begin
    n := 0;
    for u: Tag do
      if table[u].valid then n := n + 1; else t := u; end;
    end;
    e.valid := true;
    e.op := op;
    e.first := first;
    e.length := length;
    e.age := n;
    e.dispatched := false;
    e.left := length;
    if op = OP_FLUSH then e.left := 1; end;
    for i: Offset do
      if i < length then
        switch op
        case OP_READ, OP_FLUSH:
          e.expected[i] := latest[first + i];
        case OP_WRITE:
          if i = 0 then e.seq := next_seq; end;
          for h: Handle do
            if !handles[h].held & isundefined(e.handles[i]) then
              handles[h].held := true;
              handles[h].lpn := first + i;
              handles[h].seq := next_seq;
              e.handles[i] := h;
            end;
          end;
          latest[first + i] := next_seq;
          next_seq := next_seq + 1;
          write_units_left := write_units_left - 1;
        case OP_TRIM:
          latest[first + i] := 0;
        endswitch;
      end;
    end;
    table[t] := e;
    cmds_left := cmds_left - 1;
  end;
endruleset;

---------------------------------------------------------------------------
-- hazard table dispatch

function conflicts(a: Entry; b: Entry): boolean;
begin
  return overlap(a, b) & (a.op != OP_READ | b.op != OP_READ);
end;

ruleset t: Tag do
  rule "dispatch"
    table[t].valid & !table[t].dispatched &
    !exists u: Tag do
      u != t & table[u].valid & table[u].age < table[t].age & conflicts(table[u], table[t])
    endexists &
    (table[t].op = OP_READ -> (has_space(intake_to_map, table[t].length))) &
    (table[t].op = OP_TRIM -> (has_space(intake_to_map, table[t].length))) &
    (table[t].op != OP_READ & table[t].op != OP_TRIM -> (has_space(intake_to_alloc, table[t].length)))
  ==>
  var m: Msg;
  begin
    table[t].dispatched := true;
    switch table[t].op
    case OP_READ:
      for i: Offset do
        if i < table[t].length then
          undefine m;
          m.kind := M_LOOKUP; m.tag := t; m.lpn := table[t].first + i; m.epoch := epoch;
          epoch_reads[epoch] := epoch_reads[epoch] + 1;
          push(intake_to_map, m);
        end;
      end;
    case OP_TRIM:
      for i: Offset do
        if i < table[t].length then
          undefine m;
          m.kind := M_TRIM; m.tag := t; m.lpn := table[t].first + i;
          push(intake_to_map, m);
        end;
      end;
    case OP_WRITE:
      for i: Offset do
        if i < table[t].length then
          undefine m;
          m.kind := M_WRITE_UNIT; m.tag := t; m.lpn := table[t].first + i;
          m.seq := table[t].seq + i; m.handle := table[t].handles[i];
          push(intake_to_alloc, m);
        end;
      end;
      undefine table[t].seq;
      undefine table[t].handles;
    case OP_FLUSH:
      undefine m;
      m.kind := M_FENCE; m.tag := t;
      push(intake_to_alloc, m);
    endswitch;
  end;
endruleset;

---------------------------------------------------------------------------
-- map engine: one operation from one requester at a time

procedure map_op(var q: Queue);
var m: Msg;
    r: Msg;
begin
  m := q.msgs[0];
  pop(q);
  switch m.kind
  case M_LOOKUP:
    undefine r;
    r.kind := M_RESULT; r.tag := m.tag; r.lpn := m.lpn; r.pua := map[m.lpn]; r.epoch := m.epoch;
    push(map_to_router, r);
  case M_TRIM:
    map[m.lpn] := UNMAPPED;
    unit_done(m.tag, OP_TRIM);
  case M_UPDATE:
    map[m.lpn] := m.new_pua;
    unit_done(m.tag, OP_WRITE);
  case M_CHECK:
    if slots[m.slot].state != S_CHECK then error "check result in wrong slot state"; end;
    if map[m.lpn] = m.pua then
      slots[m.slot].state := S_NEED_HANDLE;
    else
      slots[m.slot].state := S_DONE;
      slots[m.slot].placed := false;
    end;
  case M_CAS:
    if slots[m.slot].state != S_PLACE then error "swap result in wrong slot state"; end;
    if map[m.lpn] = m.pua then
      assert units[m.pua].lpn = m.lpn & units[m.pua].seq = m.seq "swap moves other data";
      map[m.lpn] := m.new_pua;
      slots[m.slot].cas_ok := true;
    else
      slots[m.slot].cas_ok := false;
    end;
    slots[m.slot].state := S_DONE;
  else
    error "map engine got an unexpected message";
  endswitch;
end;

rule "map: intake" intake_to_map.count > 0 & has_space(map_to_router, 1) ==> begin map_op(intake_to_map); end;
rule "map: allocator" alloc_to_map.count > 0 ==> begin map_op(alloc_to_map); end;
rule "map: GC" gc_to_map.count > 0 ==> begin map_op(gc_to_map); end;

---------------------------------------------------------------------------
-- read router

rule "router"
  map_to_router.count > 0 & has_space(buffer_cmd, 1) & has_space(die_host_read, 1)
==>
var m: Msg;
    r: Msg;
begin
  m := map_to_router.msgs[0];
  pop(map_to_router);
  if m.kind != M_RESULT then error "router got an unexpected message"; end;
  epoch_reads[m.epoch] := epoch_reads[m.epoch] - 1;
  undefine r;
  if m.pua = UNMAPPED then
    read_data(m.tag, m.lpn, 0);
  elsif m.pua >= HOST_BASE & progs[prog_of(m.pua)].state != P_PASSED then
    -- the pending-program check and the copy's place in the stream are one step
    if isundefined(units[m.pua].handle) then error "pending table names a unit without a handle"; end;
    r.kind := M_COPY; r.tag := m.tag; r.lpn := m.lpn; r.handle := units[m.pua].handle;
    push(buffer_cmd, r);
  else
    r.kind := M_HOST_READ; r.tag := m.tag; r.lpn := m.lpn; r.pua := m.pua;
    push(die_host_read, r);
  end;
end;

---------------------------------------------------------------------------
-- buffer manager: one ordered stream of copies and releases

rule "buffer command"
  buffer_cmd.count > 0
==>
var m: Msg;
begin
  m := buffer_cmd.msgs[0];
  pop(buffer_cmd);
  if !handles[m.handle].held then error "buffer command on a free handle"; end;
  switch m.kind
  case M_COPY:
    assert handles[m.handle].lpn = m.lpn "copy from a handle holding another LPN";
    read_data(m.tag, m.lpn, handles[m.handle].seq);
  case M_RELEASE:
    undefine handles[m.handle];
    handles[m.handle].held := false;
  else
    error "buffer got an unexpected message";
  endswitch;
end;

---------------------------------------------------------------------------
-- write allocator

procedure issue(g: Prog);
var m: Msg;
    b: Pua;
begin
  b := prog_base(g);
  for i: Offset do
    if units[b + i].state = U_FREE then
      units[b + i].state := U_PLACED;
      units[b + i].pad := true;
    end;
  end;
  progs[g].state := P_ISSUED;
  undefine progs[g].fill;
  undefine m;
  m.kind := M_PROGRAM; m.prog := g;
  if g >= FIRST_GC_PROG then push(die_gc_prog, m); else push(die_host_prog, m); end;
end;

procedure place(g: Prog; var p: Pua; l: Lpn; s: Seq; h: Handle);
begin
  if progs[g].state = P_EMPTY then progs[g].state := P_FILLING; progs[g].fill := 0; end;
  if progs[g].state != P_FILLING then error "placement into a program that is not filling"; end;
  p := prog_base(g) + progs[g].fill;
  units[p].state := U_PLACED;
  units[p].pad := false;
  units[p].lpn := l;
  units[p].seq := s;
  units[p].handle := h;
  progs[g].fill := progs[g].fill + 1;
end;

rule "allocator: host stream"
  intake_to_alloc.count > 0 & has_space(alloc_to_map, 1) & has_space(die_host_prog, 1)
==>
var m: Msg;
    r: Msg;
    g: Prog;
    p: Pua;
    n: 0..NUM_HOST_PROGS;
begin
  m := intake_to_alloc.msgs[0];
  pop(intake_to_alloc);
  switch m.kind
  case M_WRITE_UNIT:
    g := stream_prog(0, NUM_HOST_PROGS-1);
    place(g, p, m.lpn, m.seq, m.handle);
    undefine r;
    r.kind := M_UPDATE; r.tag := m.tag; r.lpn := m.lpn; r.new_pua := p;
    push(alloc_to_map, r);
    if progs[g].fill = 2 then issue(g); end;
  case M_FENCE:
    n := 0;
    for h: 0..NUM_HOST_PROGS-1 do
      if progs[h].state = P_FILLING then issue(h); end;
      fence_wait[m.tag][h] := progs[h].state = P_ISSUED;
      if progs[h].state = P_ISSUED then n := n + 1; end;
    end;
    if n = 0 then flush_done(m.tag); end;
  else
    error "allocator host input got an unexpected message";
  endswitch;
end;

rule "allocator: GC stream"
  gc_to_alloc.count > 0 & has_space(alloc_to_map, 1) & has_space(die_gc_prog, 1)
==>
var m: Msg;
    r: Msg;
    p: Pua;
    g: Prog;
begin
  m := gc_to_alloc.msgs[0];
  pop(gc_to_alloc);
  if m.kind != M_GC_UNIT then error "allocator GC input got an unexpected message"; end;
  g := stream_prog(FIRST_GC_PROG, NUM_PROGS-1);
  place(g, p, m.lpn, m.seq, m.handle);
  units[p].slot := m.slot;
  undefine r;
  r.kind := M_CAS; r.lpn := m.lpn; r.pua := m.pua; r.new_pua := p; r.seq := m.seq; r.slot := m.slot;
  push(alloc_to_map, r);
  if progs[g].fill = 2 then issue(g); end;
end;

ruleset g: Prog do
  rule "pad timer"
    progs[g].state = P_FILLING &
    (g >= FIRST_GC_PROG -> has_space(die_gc_prog, 1)) &
    (g < FIRST_GC_PROG -> has_space(die_host_prog, 1))
  ==>
  begin
    issue(g);
  end;
endruleset;

rule "allocator: program pass"
  die_to_alloc.count > 0 & has_space(buffer_cmd, 2)
==>
var m: Msg;
    r: Msg;
    g: Prog;
    b: Pua;
begin
  m := die_to_alloc.msgs[0];
  pop(die_to_alloc);
  if m.kind != M_PROGRAM_PASS then error "allocator got an unexpected completion"; end;
  g := m.prog;
  if progs[g].state != P_ISSUED then error "program pass for a program not issued"; end;
  progs[g].state := P_PASSED;
  b := prog_base(g);
  for i: Offset do
    if !units[b + i].pad then
      undefine r;
      r.kind := M_RELEASE; r.handle := units[b + i].handle;
      push(buffer_cmd, r);
      if g >= FIRST_GC_PROG then
        alias s: slots[units[b + i].slot] do
          if !(s.placed & (s.state = S_PLACE | s.state = S_DONE) & !s.programmed) then
            error "GC program pass for a slot that expects none";
          end;
          s.programmed := true;
        end;
      end;
    end;
    undefine units[b + i].handle;
    undefine units[b + i].slot;
  end;
  for t: Tag do
    if table[t].valid & table[t].op = OP_FLUSH & !isundefined(fence_wait[t][g]) then
      if fence_wait[t][g] then
        fence_wait[t][g] := false;
        if forall h: 0..NUM_HOST_PROGS-1 do !fence_wait[t][h] endforall then
          flush_done(t);
        end;
      end;
    end;
  end;
end;

---------------------------------------------------------------------------
-- die: host read, GC read, host program, GC program; an erase may pass programs

rule "die: host read"
  die_host_read.count > 0
==>
var m: Msg;
begin
  m := die_host_read.msgs[0];
  pop(die_host_read);
  assert units[m.pua].state != U_ERASED "host read reached an erased block";
  assert units[m.pua].state = U_PROGRAMMED "host read of a unit not programmed";
  read_data(m.tag, m.lpn, units[m.pua].seq);
end;

rule "die: GC read"
  die_host_read.count = 0 & die_gc_read.count > 0
==>
var m: Msg;
    s: Slot;
begin
  m := die_gc_read.msgs[0];
  pop(die_gc_read);
  s := m.slot;
  assert units[m.pua].state = U_PROGRAMMED "GC read of a unit not programmed";
  if slots[s].state != S_READ then error "GC read completion in wrong slot state"; end;
  handles[slots[s].handle].lpn := units[m.pua].lpn;
  handles[slots[s].handle].seq := units[m.pua].seq;
  slots[s].lpn := units[m.pua].lpn;
  slots[s].seq := units[m.pua].seq;
  slots[s].state := S_SEND;
end;

procedure program(var q: Queue);
var m: Msg;
    r: Msg;
    b: Pua;
begin
  m := q.msgs[0];
  pop(q);
  b := prog_base(m.prog);
  for i: Offset do
    if units[b + i].state != U_PLACED then error "program of a unit not placed"; end;
    units[b + i].state := U_PROGRAMMED;
  end;
  undefine r;
  r.kind := M_PROGRAM_PASS; r.prog := m.prog;
  push(die_to_alloc, r);
end;

rule "die: host program"
  die_host_read.count = 0 & die_gc_read.count = 0 & die_host_prog.count > 0 & has_space(die_to_alloc, 1)
==>
begin
  program(die_host_prog);
end;

rule "die: GC program"
  die_host_read.count = 0 & die_gc_read.count = 0 & die_host_prog.count = 0 &
  die_gc_prog.count > 0 & has_space(die_to_alloc, 1)
==>
begin
  program(die_gc_prog);
end;

rule "die: erase"
  die_host_read.count = 0 & die_gc_read.count = 0 & die_erase.count > 0
==>
begin
  pop(die_erase);
  if gc != G_ERASING then error "erase completion GC does not expect"; end;
  for i: Slot do
    undefine units[VICTIM_BASE + i];
    units[VICTIM_BASE + i].state := U_ERASED;
  end;
  gc := G_FINISHED;
end;

---------------------------------------------------------------------------
-- GC engine

ruleset s: Slot do
  rule "GC: check"
    gc = G_WALK & slots[s].state = S_IDLE & has_space(gc_to_map, 1)
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := M_CHECK; m.slot := s; m.pua := VICTIM_BASE + s;
    m.lpn := units[VICTIM_BASE + s].lpn;   -- from the victim's summary
    push(gc_to_map, m);
    slots[s].state := S_CHECK;
  end;

  rule "GC: read"
    slots[s].state = S_NEED_HANDLE & free_handles() > 0 & has_space(die_gc_read, 1)
  ==>
  var m: Msg;
  begin
    for h: Handle do
      if !handles[h].held & isundefined(slots[s].handle) then
        handles[h].held := true;
        slots[s].handle := h;
      end;
    end;
    undefine m;
    m.kind := M_GC_READ; m.slot := s; m.pua := VICTIM_BASE + s;
    push(die_gc_read, m);
    slots[s].state := S_READ;
  end;

  rule "GC: relocate"
    slots[s].state = S_SEND & has_space(gc_to_alloc, 1)
  ==>
  var m: Msg;
  begin
    undefine m;
    m.kind := M_GC_UNIT; m.slot := s; m.lpn := slots[s].lpn; m.seq := slots[s].seq;
    m.handle := slots[s].handle; m.pua := VICTIM_BASE + s;
    push(gc_to_alloc, m);
    undefine slots[s].handle;
    undefine slots[s].lpn;
    undefine slots[s].seq;
    slots[s].placed := true;
    slots[s].programmed := false;
    slots[s].state := S_PLACE;
  end;
endruleset;

function slot_finished(s: Slot): boolean;
begin
  if slots[s].state != S_DONE then return false; end;
  if ERASE_WAITS_FOR_GC_PROGRAM & slots[s].placed then
    if slots[s].cas_ok & !slots[s].programmed then return false; end;
  end;
  return true;
end;

rule "GC: flip read epoch"
  gc = G_WALK & forall s: Slot do slot_finished(s) endforall
==>
begin
  epoch := 1 - epoch;
  gc := G_DRAIN;
end;

rule "GC: erase"
  gc = G_DRAIN & epoch_reads[1 - epoch] = 0 & has_space(die_erase, 1)
==>
var m: Msg;
begin
  for l: Lpn do
    assert map[l] = UNMAPPED | map[l] >= HOST_BASE "erase while the victim holds valid units";
  end;
  undefine m;
  m.kind := M_ERASE;
  push(die_erase, m);
  gc := G_ERASING;
end;

---------------------------------------------------------------------------
-- end of a run

rule "quiescent"
  gc = G_FINISHED &
  forall t: Tag do !table[t].valid endforall &
  forall g: Prog do progs[g].state = P_EMPTY | progs[g].state = P_PASSED endforall &
  buffer_cmd.count = 0 & die_to_alloc.count = 0
==>
begin
end;

---------------------------------------------------------------------------

startstate
begin
  undefine table;
  for t: Tag do table[t].valid := false; end;
  cmds_left := NUM_CMDS;
  write_units_left := WRITE_UNITS;

  undefine units;
  for p: Pua do units[p].state := U_FREE; end;
  for l: Lpn do
    units[VICTIM_BASE + l].state := U_PROGRAMMED;
    units[VICTIM_BASE + l].pad := false;
    units[VICTIM_BASE + l].lpn := l;
    units[VICTIM_BASE + l].seq := l + 1;
    map[l] := VICTIM_BASE + l;
    latest[l] := l + 1;
    flushed[l] := l + 1;
  end;
  next_seq := NUM_LPNS + 1;

  undefine progs;
  for g: Prog do progs[g].state := P_EMPTY; end;
  undefine fence_wait;

  undefine handles;
  for h: Handle do handles[h].held := false; end;

  undefine slots;
  for s: Slot do slots[s].state := S_IDLE; end;
  gc := G_WALK;
  epoch := 0;
  epoch_reads[0] := 0;
  epoch_reads[1] := 0;

  undefine intake_to_map;   intake_to_map.count := 0; intake_to_map.limit := QUEUE_DEPTH;
  undefine alloc_to_map;    alloc_to_map.count := 0; alloc_to_map.limit := QUEUE_DEPTH;
  undefine gc_to_map;       gc_to_map.count := 0; gc_to_map.limit := QUEUE_DEPTH;
  undefine map_to_router;   map_to_router.count := 0; map_to_router.limit := QUEUE_DEPTH;
  undefine intake_to_alloc; intake_to_alloc.count := 0; intake_to_alloc.limit := QUEUE_DEPTH;
  undefine gc_to_alloc;     gc_to_alloc.count := 0; gc_to_alloc.limit := QUEUE_DEPTH;
  undefine buffer_cmd;      buffer_cmd.count := 0; buffer_cmd.limit := BUFFER_DEPTH;
  undefine die_host_read;   die_host_read.count := 0; die_host_read.limit := QUEUE_DEPTH;
  undefine die_gc_read;     die_gc_read.count := 0; die_gc_read.limit := QUEUE_DEPTH;
  undefine die_host_prog;   die_host_prog.count := 0; die_host_prog.limit := QUEUE_DEPTH;
  undefine die_gc_prog;     die_gc_prog.count := 0; die_gc_prog.limit := QUEUE_DEPTH;
  undefine die_erase;       die_erase.count := 0; die_erase.limit := QUEUE_DEPTH;
  undefine die_to_alloc;    die_to_alloc.count := 0; die_to_alloc.limit := QUEUE_DEPTH;
end;

---------------------------------------------------------------------------
-- invariants

function write_pending(l: Lpn): boolean;
begin
  return exists t: Tag do
    table[t].valid & (table[t].op = OP_WRITE | table[t].op = OP_TRIM) & in_range(table[t], l)
  endexists;
end;

invariant "map names the unit holding the latest write"
  forall l: Lpn do
    write_pending(l) |
    (latest[l] = 0 & map[l] = UNMAPPED) |
    (latest[l] != 0 & map[l] != UNMAPPED &
     units[map[l]].lpn = l & units[map[l]].seq = latest[l] &
     (units[map[l]].state = U_PLACED | units[map[l]].state = U_PROGRAMMED))
  endforall;

invariant "a flushed write has a programmed copy on NAND"
  forall l: Lpn do
    latest[l] = 0 | flushed[l] != latest[l] |
    exists p: Pua do
      units[p].state = U_PROGRAMMED & !units[p].pad & units[p].lpn = l & units[p].seq = latest[l]
    endexists
  endforall;

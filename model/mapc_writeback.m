-- /C segment write-back, message level.
-- Sizes: one translation page of 2 segments, one entry per segment,
-- 3 NAND page slots, 3 updates. A segment's generation is kept as a flag
-- (changed after its copy was taken), which is all that the end of a
-- write-back compares. A write-back takes any set of the page's cached
-- segments, and merges the others, dirty or not, from the old page.

const
  RELOAD_WAITS_FOR_DIRECTORY: true;  -- a miss on a segment in write-back waits for the directory
  KEEP_DIRTY_AFTER_COPY: true;   -- an update after the copy keeps the segment dirty
  ONE_WRITEBACK_PER_PAGE: true;  -- a second write-back of a page waits for the first
  DIRECTORY_AT_PASS: true;       -- the directory changes when the program passes
  FENCE_BEFORE_ERASE: true;      -- a stale page is erased only with no read in flight to it

  NUM_SEGS: 2;
  NUM_SLOTS: 3;
  NUM_UPDATES: 3;
  NUM_WB: 2;

type
  Seg: 0..NUM_SEGS-1;
  Slot: 0..NUM_SLOTS-1;
  Value: 0..NUM_UPDATES;
  WbId: 0..NUM_WB-1;
  Members: 1..(1 << NUM_SEGS) - 1;
  PageData: array [Seg] of Value;

  SlotState: enum { P_FREE, P_PROGRAM, P_VALID, P_STALE };
  NandPage: record
    state: SlotState;
    data: PageData;
  end;

  CacheState: enum { C_ABSENT, C_LOADING, C_PRESENT };
  Segment: record
    state: CacheState;
    data: Value;
    dirty: boolean;
    pinned: boolean;          -- member of a write-back
    copied: boolean;          -- its copy for the write-back was taken
    changed: boolean;         -- updated after the copy
    load_slot: Slot;          -- page the load reads
  end;

  -- a write-back: pin, copy cached segments, merge the others from one page
  -- read, program, then change the directory on pass
  WbState: enum { W_IDLE, W_COPY, W_MERGE, W_MERGE_READ, W_PROGRAM, W_PASSED };
  WriteBack: record
    state: WbState;
    member: array [Seg] of boolean;   -- segments pinned by this write-back
    have: array [Seg] of boolean;
    image: PageData;
    read_slot: Slot;
    target: Slot;
  end;

var
  nand: array [Slot] of NandPage;
  directory: Slot;
  cache: array [Seg] of Segment;
  wbs: array [WbId] of WriteBack;
  latest: PageData;         -- ghost: entries in update order
  updates: 0..NUM_UPDATES;  -- ghost: updates handed out

---------------------------------------------------------------------------

function page_in_writeback(): boolean;
begin
  for w: WbId do
    if wbs[w].state != W_IDLE then return true; end;
  end;
  return false;
end;

function in_writeback(g: Seg): boolean;
begin
  for w: WbId do
    if wbs[w].state != W_IDLE & wbs[w].member[g] then return true; end;
  end;
  return false;
end;

function reads_in_flight(s: Slot): boolean;
begin
  for g: Seg do
    if cache[g].state = C_LOADING & cache[g].load_slot = s then return true; end;
  end;
  for w: WbId do
    if wbs[w].state = W_MERGE_READ & wbs[w].read_slot = s then return true; end;
  end;
  return false;
end;

procedure check_readable(s: Slot);
begin
  assert nand[s].state = P_VALID | nand[s].state = P_STALE
    "read of a translation page that is not programmed";
end;

---------------------------------------------------------------------------
-- host side: lookups and updates of the cache

ruleset g: Seg do

  rule "miss loads the segment"
    cache[g].state = C_ABSENT & (!RELOAD_WAITS_FOR_DIRECTORY | !in_writeback(g))
  ==>
    cache[g].state := C_LOADING;
    cache[g].load_slot := directory;
  end;

  rule "load completes"
    cache[g].state = C_LOADING
  ==>
    check_readable(cache[g].load_slot);
    cache[g].state := C_PRESENT;
    cache[g].data := nand[cache[g].load_slot].data[g];
    cache[g].dirty := false;
    cache[g].pinned := false;
    cache[g].copied := false;
    cache[g].changed := false;
    undefine cache[g].load_slot;
  end;

  rule "lookup hits"
    cache[g].state = C_PRESENT
  ==>
    assert cache[g].data = latest[g] "lookup returned a stale entry";
  end;

  rule "update hits"
    cache[g].state = C_PRESENT & updates < NUM_UPDATES
  ==>
    updates := updates + 1;
    latest[g] := updates;
    cache[g].data := updates;
    cache[g].dirty := true;
    if cache[g].pinned & cache[g].copied then cache[g].changed := true; end;
  end;

  rule "clean segment is evicted"
    cache[g].state = C_PRESENT & !cache[g].dirty & !cache[g].pinned
  ==>
    undefine cache[g];
    cache[g].state := C_ABSENT;
  end;

  -- a member's pin ends with its copy, unless it changed after the copy
  rule "copied segment is evicted"
    cache[g].state = C_PRESENT & cache[g].pinned &
    cache[g].copied & !cache[g].changed
  ==>
    undefine cache[g];
    cache[g].state := C_ABSENT;
  end;

endruleset;

---------------------------------------------------------------------------
-- write-back

ruleset w: WbId do

  ruleset m: Members do
    rule "write-back starts"
      wbs[w].state = W_IDLE &
      (!ONE_WRITEBACK_PER_PAGE | !page_in_writeback()) &
      forall g: Seg do
        ((m >> g) & 1) = 0 | (cache[g].state = C_PRESENT & !cache[g].pinned)
      endforall &
      exists g: Seg do ((m >> g) & 1) = 1 & cache[g].dirty endexists
    ==>
    for g: Seg do
      wbs[w].member[g] := ((m >> g) & 1) = 1;
      wbs[w].have[g] := false;
      if wbs[w].member[g] then
        cache[g].pinned := true;
        cache[g].copied := false;
        cache[g].changed := false;
      end;
    end;
    wbs[w].state := W_COPY;
    end;
  endruleset;

  ruleset g: Seg do
    rule "write-back copies a cached segment"
      wbs[w].state = W_COPY & wbs[w].member[g] & !wbs[w].have[g]
    ==>
      assert cache[g].state = C_PRESENT "pinned segment left the cache";
      wbs[w].image[g] := cache[g].data;
      wbs[w].have[g] := true;
      cache[g].copied := true;
    end;
  endruleset;

  rule "copies taken"
    wbs[w].state = W_COPY &
    forall g: Seg do !wbs[w].member[g] | wbs[w].have[g] endforall
  ==>
    wbs[w].state := W_MERGE;
  end;

  rule "merge reads the page"
    wbs[w].state = W_MERGE &
    exists g: Seg do !wbs[w].have[g] endexists
  ==>
    wbs[w].state := W_MERGE_READ;
    wbs[w].read_slot := directory;
  end;

  rule "merge read completes"
    wbs[w].state = W_MERGE_READ
  ==>
    check_readable(wbs[w].read_slot);
    for g: Seg do
      if !wbs[w].have[g] then
        wbs[w].image[g] := nand[wbs[w].read_slot].data[g];
        wbs[w].have[g] := true;
      end;
    end;
    undefine wbs[w].read_slot;
    wbs[w].state := W_MERGE;
  end;

  ruleset s: Slot do
    rule "program issues"
      wbs[w].state = W_MERGE & nand[s].state = P_FREE &
      forall g: Seg do wbs[w].have[g] endforall
    ==>
      nand[s].state := P_PROGRAM;
      wbs[w].target := s;
      wbs[w].state := W_PROGRAM;
      if !DIRECTORY_AT_PASS then
        nand[directory].state := P_STALE;
        directory := s;
      end;
    end;
  endruleset;

  rule "program passes"
    wbs[w].state = W_PROGRAM
  ==>
    nand[wbs[w].target].state := P_VALID;
    nand[wbs[w].target].data := wbs[w].image;
    if DIRECTORY_AT_PASS then
      nand[directory].state := P_STALE;
      directory := wbs[w].target;
    end;
    for g: Seg do
      if wbs[w].member[g] & cache[g].state = C_PRESENT then
        cache[g].pinned := false;
        cache[g].copied := false;
        if !(KEEP_DIRTY_AFTER_COPY & cache[g].changed) then
          cache[g].dirty := false;
        end;
        cache[g].changed := false;
      end;
    end;
    undefine wbs[w];
    wbs[w].state := W_IDLE;
  end;

endruleset;

---------------------------------------------------------------------------
-- map-block GC erases stale translation pages

ruleset s: Slot do
  rule "stale page is erased"
    nand[s].state = P_STALE & (!FENCE_BEFORE_ERASE | !reads_in_flight(s))
  ==>
    undefine nand[s];
    nand[s].state := P_FREE;
  end;
endruleset;

---------------------------------------------------------------------------

startstate
begin
  undefine nand;
  for s: Slot do nand[s].state := P_FREE; end;
  nand[0].state := P_VALID;
  for g: Seg do nand[0].data[g] := 0; end;
  directory := 0;
  undefine cache;
  for g: Seg do cache[g].state := C_ABSENT; end;
  undefine wbs;
  for w: WbId do wbs[w].state := W_IDLE; end;
  for g: Seg do latest[g] := 0; end;
  updates := 0;
end;

-- a segment that is clean in the cache, or not cached, is current on NAND
-- once no write-back of its page is in flight
invariant "a clean or uncached segment is current in the directory's page"
  page_in_writeback() |
  forall g: Seg do
    (cache[g].state = C_PRESENT & cache[g].dirty) |
    (nand[directory].state = P_VALID & nand[directory].data[g] = latest[g])
  endforall;

invariant "a cached segment holds its latest entry"
  forall g: Seg do
    cache[g].state != C_PRESENT | cache[g].data = latest[g]
  endforall;

GC engine
=========

The GC engine (``aqf_gc``) frees superblocks. It takes one victim at a time
from the block manager, reads the summary page of each of its good blocks,
checks every entry against the map and relocates the units that are still
live through the allocator's GC stream. Once the walk is over and no
relocation of the victim is in flight, the victim waits behind the read
fence and the durability count of its relocated units, and is then handed to
the block manager for erase. Meanwhile the next victim is already being
collected. Scrubs of failed blocks run beside the victim with their own
walker. The engine also paces host writes and its own relocations with a
credit balance.

The design is split over thirteen files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``aqf_gc``
     - Owned-handle stock and shares, die read merge, and the wiring of the
       modules below
   * - ``aqf_gc_victim``
     - Watermarks, the data victim's request and latch, map sweep start,
       collection end and the erase target
   * - ``aqf_gc_request``
     - Victim request and latch handshake, one instance for the data victim
       and one for the map victim of /C
   * - ``aqf_gc_walk``
     - Summary reads (one unit per die held at once), word reads, entry walk
       in turn over the held units, spare walk for an unreadable summary (one
       instance for the victim, one for scrubs)
   * - ``aqf_gc_sweep``
     - Map sweep for units whose LPN is unknown
   * - ``aqf_gc_check``
     - Map check port shared by the slots and the sweep, lost log
   * - ``aqf_gc_bufport``
     - Buffer command merge and read data routing to the walkers
   * - ``aqf_gc_scrub``
     - Scrub job state and the scrub walker
   * - ``aqf_gc_slots``
     - The 64 relocation slots, map checks, relocation reads, units to the
       allocator, lost units, handle releases
   * - ``aqf_gc_fence``
     - Queue of collected victims, read fence, durability wait, erase request
   * - ``aqf_gc_credit``
     - Pacing balance, gain in flight, relocation gate and the unpaced cases
   * - ``aqf_gc_map``
     - Map victim context of /C: request, its own summary walker, directory
       checks, load-dirty queue, directory sweep (nothing is built in /D)
   * - ``aqf_gc_pkg``
     - Entry and context types

Everything is in flops. The slot table is 64 entries of about 130 bits, and
the victim walker holds about 42 bits per held unit (2.7 Kbit at 64 dies)
plus 16 queued entries.

Starting and stopping
---------------------

GC runs from the cycle after its free count is below ``cfg_i.gc_start``
until the cycle after it is above ``cfg_i.gc_stop``, but only while
``enable_i`` is high. Its free count is ``free_count_i`` plus the collected
victims in the erase queue, the erases in flight and a victim collected in
that cycle. A victim thus counts as free from its collection, as in the
write-amplification model, and a slow program or erase does not make GC take
one victim more before it stops. An erase that fails leaves the count one
too high until its answer comes back. The block manager adds an erased
superblock to ``free_count_i`` a cycle before its answer reaches GC, so
``free_count_i`` and ``enable_i`` are registered before the sum. Without
that register the superblock counted twice for a cycle, and GC stopped at
``gc_stop`` rather than above it when an erase ended at that count. The core
drives ``enable_i`` from the block manager's
``formatted_o``, because the free count reads 0 from reset until a format
has filled the free FIFO, and GC must not ask for a victim then. While
``enable_i`` is low GC stops, and the start watermark reads as not crossed.
While it runs and no
victim is being collected, it raises ``victim_req_valid_o`` if the erase queue
has room. The request stays up until the block manager takes it, and the
victim that follows is collected even if GC has stopped in between. The block
manager decides whether the victim is greedy or a wear-leveling one. It
never offers two wear-leveling victims in a row or one at a free count below
the reserve plus 3 (plus 4 in /C), and a wear-leveling victim carries
``pair_valid`` and ``pair_units``, the valid count and good data units of
the greedy choice it displaced. A victim
whose valid count is zero skips the walk and goes straight to the erase
queue. Scrubs do not hold the victim request back.

While ``hold_i`` is high (the core raises it during a quiesce and while the
block is quiesced) no new request is raised and no victim is taken, so a
victim offered by the block manager waits there until the hold ends. While
``scrub_hold_i`` is high (the core raises it only while the block is
quiesced) no scrub job is taken, and the job offered waits at the error
handler. Scrubs are not held during the quiesce itself, because the quiesce
is reached only once the error handler has no failed block left to scrub.
``stop_i`` rises at a fatal AXI error of the map engine and stays high until
reset. GC then stops as if ``enable_i`` were low, so the pacing no longer
applies and its balance is cleared, it takes no victim, and the victim in
collection never counts as collected, so it is never erased. Its relocations
already in flight finish, and a check or swap on a failed map line comes
back not applied.

Once the allocator's GC stream can get no superblock after the fatal error,
the allocator raises ``gc_drop_i`` and takes every unit offered on
``gc_unit`` without placing it. A unit taken while ``gc_drop_i`` is high
expects no swap result. Its slot releases the handle, as for a dead spare
entry, and is then free, so the unit stays at its victim PUA.

A scrub does not depend on the victim, so failed blocks are still scrubbed
after the stop while the victim stays in collection. With ``gc_drop_i`` high
the units the scrub finds are handed back in the same way and stay in the
failed block, which the error handler then retires.

``quiet_o`` is high when no victim is in collection (the map sweep included)
and no scrub runs, that is when no relocation can change the map. A request that is up does not
keep ``quiet_o`` low, because it can wait for a closed superblock for a long
time.

Walking the summaries
---------------------

A die reads one unit at a time, so the walk has to spread the 64 relocation
slots over the dies. The walker therefore holds the summary units of several
blocks at once, one per die (``SummaryRing``, which is ``max(4, Dies)``), and
hands out their entries in turn.

Summary units are fetched with the die index fastest: unit 0 of (die 0,
plane 0), (die 1, plane 0) and so on to the last die, then plane 1 of every
die, and unit 1 of every block after the last plane. Blocks set in the
victim's retired mask are skipped. The walker keeps that mask in fetch order
and turns it by one place at each fetch step, so the current block's bit is
always bit 0 and no mux over the 256 blocks of a full-size superblock is
needed. Each fetched unit takes a free place in
the walker (the lowest) and is read into an owned handle with one die read
(``ClassGcRead``, one-hot plane, page ``PagesPerBlock - 1``, ``count`` 1,
``to_host`` 0, the place in the context). Completions can return in any
order. Because the places are refilled in fetch order and every block has
the same number of entries, the units held lie on different dies.

Summary unit ``u`` holds entries ``u * 1024`` to ``u * 1024 + 1023`` of the
block, but only entries below ``SummaryEntries`` are used. Every cycle the
walker picks one held unit that has entries left, round-robin from the one
after the last pick, and issues a ``BufRead`` of the 32-byte word that holds
its next entry. Only that entry's lane is kept. The entries leave in pick
order, one per cycle, and pads (0xFFFFFFFF) are dropped. Entry ``e`` of
block (die ``d``, plane ``p``) is the unit ``{victim, page e / 4, d, p, unit
e mod 4}``. With 64 dies the first 64 entries are therefore on 64 dies, and
a die sees its next entry only after every other held unit has had one.

The core keeps read responses ready, so a pick takes its place in a queue of
16 entries at issue, and a word read is issued only with room for its data.
A unit whose entries have all been picked is released with ``BufRelease``
ahead of the next pick, and its place can be refilled. Reading one word per
entry costs eight times the buffer reads of a word-by-word walk. That is at
most one read a cycle, and the entry rate is bound by the slots anyway.

For example, at the top-level performance geometry (64 dies, 4 planes, 60
entries per block) the walker holds the plane 0 blocks of all 64 dies, and
the slots hold one or two units of each die instead of 64 units of die 0.

Relocation slots
----------------

Every entry takes a free slot before its check is issued, so a check result
never waits for a slot. A victim entry takes the lowest free slot of slots 0
to 59, and slots 60 to 63 are kept for scrubs (see Scrub jobs). A slot then
moves as follows.

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - Entry taken
     - ``MapLookup`` of the LPN, ``ctx`` = {kind 0, slot}
   * - Map result, entry dead (the old entry is not this PUA)
     - Slot freed
   * - Map result, entry live
     - Relocation read of the PUA into the next owned handle, ``ctx`` =
       {kind 1, slot}
   * - Read completion ``FlashPass``
     - Unit sent on ``gc_unit`` with the spare LPN and sequence number
   * - Swap result on ``place_rsp`` (``ctx`` = slot)
     - Slot freed, whether the swap was applied or not
   * - Read completion ``FlashUncorrectable``
     - Handle released, then ``MapCas`` of the LPN from the victim PUA to
       0xFFFFFFFE with ``ctx`` = {kind 1, slot}
   * - Lost swap result, old entry is the victim PUA
     - ``lost_valid_o`` raised with the PUA and LPN, slot freed
   * - Lost swap result, any other old entry
     - Slot freed, nothing logged

All stages run in parallel over different slots, so up to 64 relocations are
in flight together (60 of one victim) and each stream can move one slot per cycle. Every stream
out of the slots (map requests, reads, units, releases) picks the lowest
pending slot into an output register, lost swaps ahead of checks on the map
port. The handle of a relocated unit belongs to the allocator from the
``gc_unit`` handshake and is released by it when the GC program passes.

A unit is logged as lost only when its entry really becomes lost. The
lost swap's result raises ``lost_valid_o`` in the next cycle, and only if its
old entry is the victim PUA. If the host wrote or trimmed the LPN after the
check, the swap fails, the host's data stands and nothing is logged. The
registers count ``GC_LOST_UNITS`` and the error handler logs a record of
kind 3 from the same pulse, so a lost unit is counted and logged once. For
example, a unit at PUA 0x00120345 with LPN 77 whose read fails gives
``MapCas`` (LPN 77, expected 0x00120345, new 0xFFFFFFFE). A result with old
entry 0x00120345 logs (0x00120345, 77), while a result with old entry
0x00400010 (a host write that landed first) logs nothing.

The map results of both kinds come back on the GC check port in any order
and are matched by ``ctx``. ``map_rsp_ready_o``, ``place_rsp_ready_o`` and
``die_cpl_ready_o`` are always high, because a held completion would stall
host reads on the same die scheduler channel.

.. list-table::
   :header-rows: 1

   * - Context
     - Bits above the 6-bit slot or ring index
   * - Map check port
     - 0 check, 1 lost swap, 2 sweep lookup, 3 sweep swap
   * - Die reads
     - 0 summary unit (index into the read-ahead ring), 1 relocation, 2
       spare read

Unreadable summaries
--------------------

When a summary read completes uncorrectable, the walker hands out every
position of that summary unit's range as a spare entry, in the same turn as
the other held units and without word reads, and then releases the handle.
A spare entry takes a slot and an owned handle and is read first. A pad
(spare LPN 0xFFFFFFFF) is released and its slot freed. Otherwise the spare
LPN is checked against the map, and a live unit is sent to the allocator
straight from the handle that already holds it, while a dead one is released.

An uncorrectable read of a spare entry releases its handle and frees its
slot without a log record. Nobody knows that unit's LPN, so the map may still
point to it, and the victim would keep a valid count and have its erase
refused. The slots flag such a unit, and the victim then gets a map sweep
before it is collected, which also logs the unit.

The sweep starts once the victim's walk is over and none of its slots is
busy. At that point every unit of the victim whose LPN was known has been
relocated, swapped to lost or found dead, so a map entry that still points
into the victim can only belong to a unit of unknown LPN. The sweep looks up
every LPN from 0 to ``LogicalUnits - 1`` on the GC check port, one a cycle,
and for every result whose old entry is a PUA in the victim it issues
``MapCas`` from that PUA to 0xFFFFFFFE. A swap that takes effect (the map
engine reports it applied) is logged on ``lost_*`` with the PUA and the LPN,
and this is the only record of that unit. A host write that lands first
makes the swap fail, the newer data wins and nothing is logged.

At most 16 LPNs are in the sweep at a time, counted from the lookup until
the lookup misses the victim, the swap fails or the log record leaves, which
also keeps the sweep within the 16 results of space that the map engine
allows a port. The slots go first on the map port, and a sweep request that
was offered and not taken stays on the port until it is. Lost records of
the slots go ahead of those of the sweep. A slot record is a pulse from a
map result and cannot wait, so a sweep record that meets one (a scrub can
lose a unit while the victim is swept) stays in the sweep's 16-entry log
queue, which the sweep's credits keep from overflowing. At full /D size a
sweep makes about 1.9G lookups, which is at least 5.6 seconds at 333 MHz
and longer where map misses hold it to 16 in flight. We accept that for a
double fault. The sweep rate has not been measured.

.. list-table::
   :header-rows: 1

   * - Context kind on the map port
     - Use
   * - 2
     - Sweep lookup
   * - 3
     - Sweep swap to lost

Scrub jobs
----------

A scrub job (``scrub_*``: superblock, die, planes, the summary handles of
those blocks and the first page past the word lines placed on each plane) is
taken whenever no other scrub runs and ``scrub_hold_i`` is low, whether or
not a victim is being collected. It has its own walker (``u_scrub_walk``), which holds four summary
units (``ScrubRing``). They enter the walker as read, with the given
handles, so no summary read is issued.

A scrub walks only the entries below its plane's limit page (page x 4
entries), because the allocator writes a summary entry only when it places
the unit and the rest of the handle holds stale data. Each ring unit keeps
its own end, the smaller of its entry range's end and that limit, and a
unit that starts at or past the limit enters spent and is only released.
For example, with a limit of page 3 (word line 0 placed) on plane 0 the
scrub walks entries 0 to 11 and reads summary words 0 and 1 of that plane,
and with a limit of page 0 it reads nothing and releases the handles. The victim
walker uses the whole range. Its entries go into the same 64 slots as the
victim's and are offered ahead of the victim's entries. Each slot records the
superblock of its entry and whether it belongs to the scrub, so the victim
and the scrub each know when their own slots are free. Word reads of the
two walkers carry a tag in the lowest context bit (0 victim, 1 scrub), and
the responses are steered by it. ``scrub_done_o`` pulses once the scrub's
walk is over and none of its slots is busy. A scrub does not enter the erase
queue and does not end the victim.

In /C a scrub can walk a map block, whose entries are translation-page
units (spare LPN ``0x80000000 | t``, marked ``map`` by the walker). They do
not go to the slots. The map context takes them after its own victim's
entries and checks unit 0 of each page against the directory, like a map
victim's, and a page the directory still points to is loaded dirty. The
scrub then also waits until the map context has no check in flight and its
live-page queue is empty, so every such page has reached the map engine
before the block is retired. Its old copy stays readable on the retired
block until the write-back moves it.

Scrubs used to wait for the victim to be collected. When the allocator's
own GC superblock failed, its close waited for the retire, the retire for
the scrub and the scrub for the victim, whose units had nowhere to go, so
GC stalled for good. Running the scrub beside the victim is not enough on
its own, because the victim can hold every slot with units that wait for
the GC stream while the stream waits for the retire. We therefore keep the
top ``ScrubSlots`` (4) slots for scrubs. A victim entry never takes one of
them, and a scrub entry takes one of them first and any free slot after
that, so a scrub always has four slots whatever the victim holds. The
scrub's checks, reads and lost swaps then need only the map, the die
scheduler and the buffer, and its live units need the GC stream to take
units. The victim gives up 4 of its 64 slots for this, and the
``gc_slots_scrub_reserve`` assertion checks that a kept slot is free or
holds a scrub entry.

For example, with the GC stream stalled and slots 0 to 59 holding units of
the victim that wait to be sent, a scrub of a failed block takes slots 60
to 63. A dead entry frees its slot at its check result, so a scrub whose
units are all dead ends while the stream is still stalled, and a live unit
waits in its slot for the stream like the victim's.

The summary handles of a scrub are the allocator's and are not counted in
GC's shares, but the walker releases them.

Collection end and erase
------------------------

A victim is collected once its walk is over, none of its slots is busy and
its map sweep, if it needed one, has ended. Its valid count is then zero,
the pacing balance is cleared and the victim enters the erase queue (two
entries) with its durability target. The head of the
queue goes through these steps, one victim at a time:

#. ``read_fence_flip_o`` is pulsed for one cycle.
#. After one settle cycle, GC waits for ``read_fence_drained_i``.
#. GC waits until ``gc_durable_i - target`` is not negative (32-bit,
   wrapping).
#. ``erase_req_valid_o`` is raised with the superblock and held until taken.

The target is ``gc_placed_total_i`` sampled with the last ``place_rsp``
before collection, or ``gc_durable_i`` at the latch if no unit was
relocated. Swap results of a scrub can only move the target later. The
erase therefore waits until every unit relocated out of the victim has been
programmed. ``erase_done`` is always taken and only counted. An erase that
the block manager refuses shows in its own ``erase_refused_o``.

The rule relies on these definitions from the allocator:

* ``gc_placed_total_i`` counts GC-stream units taken on ``gc_unit``, modulo
  2^32, and has counted a unit no later than the cycle its swap result is
  presented on ``place_rsp``.
* ``gc_durable_i`` is the largest ``n`` such that the first ``n`` GC units in
  placement order have had their programs pass, modulo 2^32. It never goes
  down, and it reaches ``gc_placed_total_i`` once the open GC program is
  padded.
* Both are cleared by the same reset.

Map victims
-----------

In /C the map stream fills superblocks with whole translation pages, and
each write-back leaves the page's old copy dead in an older map superblock.
GC keeps their number down with a second victim context, which runs beside
the data victim and independently of the watermarks. Whenever
``map_closed_count_i`` (closed map superblocks, from the block manager) is
greater than ``cfg_i.map_footprint_limit`` and ``enable_i`` is high and
``hold_i`` low, GC raises ``map_victim_req_valid_o``, one map victim at a
time.

A map unit's spare LPN is its translation page number with bit 31 set, and
the four units of a page are units 0 to 3 of one NAND page, so the victim's
summaries name every page written there. A third instance of the walker
reads them exactly as for a data victim (good blocks only, four units ahead)
and hands out one entry per unit. Only entries of unit 0 are checked,
because the directory holds the PUA of unit 0. For each one GC reads the
directory entry of the page (``dir_req_*``, one read in flight) and the page
is live when that entry is this unit's PUA. A live page goes into a queue of
four and then to the map engine on ``load_dirty_*``, which loads the page's
segments and marks them dirty, so that a later write-back moves the page. A
directory read is only issued while the queue has room for its page.

For example, a map victim 40 whose block (die 1, plane 0) has translation page
5 at page slot 7 gives summary entries 7 x 4 to 7 x 4 + 3, each 0x80000005.
GC reads directory entry 5. If it holds {40, page 7, die 1, plane 0, unit 0},
page 5 is loaded dirty. If it holds anything else, page 5 was written again
later and this copy is dead.

The map engine writes a dirty segment back on its own only when it needs
the line or while half of its lines are dirty, so with little traffic the
last loaded pages could stay in the cache. Once every live page has gone to
the engine and only the count is missing, GC raises ``map_flush_o``, which
the core ORs into the engine's quiesce input. The engine then writes back
every dirty segment, each page whole, as on a quiesce, until the count
reaches zero. This also writes back dirty segments of other pages early,
which would have gone out later anyway.

The victim is collected once the walk is over, every check has come back,
the queue is empty and ``map_victim_zero_i`` is high, that is the block
manager has seen the directory move away from every page of the victim
(its valid count, four units per live page, is zero). It then enters the
erase queue behind any data victim that is ready in the same cycle and goes
through the same read fence. Its durability target is ``gc_durable_i`` at
that time, so it does not wait for GC units, because a directory entry only
changes once the program of the new copy has passed. A victim with no valid
page skips the walk.

In /C the fence also waits for the map engine's segment loads that read the
directory before the flip (``aqf_mapc_fence``), because such a load can
still aim at the victim's old copy of a page and can wait long for an owned
handle before its NAND read reaches the die queue. The core gives GC the
AND of the two drained flags.

When a summary unit of a map victim is unreadable, the walker hands out
spare entries for it. The map context drops them and, after the walk, reads
every directory entry from 0 to 2^(LPN width - 12) - 1 and loads every page
whose entry points into the victim. A page found live by the walk and again
by the sweep before its write-back passed is loaded twice, which costs one
more write-back and nothing else.

The map walker's die reads carry bit 8 of ``ctx`` set (above the kind and
ring index) and its buffer reads bit 1 of the buffer context, and GC routes
their completions and data by these bits. Its summary reads go ahead of
relocation reads on the die port, and its buffer commands come after those
of the scrub walker. Its handles come from the same stock and are counted
against a share of their own (see Handles).

Pacing
------

We pace both sides. The balance below holds host units while GC has not yet
earned them, and GC in turn runs at most 64 units ahead of what the host has
spent. Without the second half GC relocated at its own rate, collected its
victims earlier than the model while they still held more live units, and
the write amplification depended on the NAND times and the host rate.

Pacing is in force while GC runs and has latched a data victim since it
started, whether greedy or wear-leveling. The balance ``B`` then moves by
these rules, with ``V`` and ``U`` the pacing counts of the last data victim
(below):

* every ``gc_placed_i`` pulse adds the gain ``G``, the larger of ``U - V``
  and ``U / 64 + 1`` (rounded down before the add). Map-stream units in /C
  add nothing, because they free no data space, and with a gain of their
  own the host could spend more than the victims free,
* every ``host_taken_i`` pulse seen while the free count is below
  ``gc_start`` subtracts ``V``.

``host_taken_i`` is high in the cycle the allocator takes a host unit from
the intake, which is also the cycle its pick reads ``host_pace_ok_o``. The
allocator's own placement pulse comes two cycles later, and a balance
charged from it let the host take three or four units on one stale
non-negative balance. Charged at the take, no unit is in flight to the
balance, so a unit is taken only on a balance that is not negative and the
balance never falls below ``-V``. GC units are still counted from their
placement pulses. A gain that arrives late only holds the host a few
cycles longer.

``B`` never rises above ``64 G``. Each cycle the new balance is compared
with the registered ``64 G`` and saturates there, in GC's unpaced cases as
well.

A greedy victim is paced with its own valid count as ``V`` and its own
good data units as ``U``. A wear-leveling victim is paced with the pair,
``V`` = ``(valid + pair_valid + 1) / 2`` and ``U`` = ``(units +
pair_units) / 2``, the means of its own counts and those of the greedy
choice, ``V`` rounded up and ``U`` rounded down. The pair is then pending,
and the next data victim is paced with it instead of its own counts, which
clears it. A reset or a format (``format_i``, the core's format start) also
clears a pending pair, while a GC stop and a quiesce keep it. Map victims
of /C neither take nor clear it. For example, with every block good (``U``
= 480), a wear-leveling victim of 480 valid units taken while the greedy
choice has 360 is paced with ``V`` = 420 and ``G`` = 60, so is the greedy
victim of 360 after it, and a further greedy victim of 200 is paced with
its own 200. If a retired block leaves the wear-leveling victim with
``U`` = 420 of its own, the pair is paced with ``U`` = 450 instead.

A format is taken as earlier than a victim latched in its own cycle, so it
clears the pair of a wear-leveling victim latched before that cycle and
leaves the one latched in it. ``victim_valid_count_o`` (``GC_VICTIM_VALID``)
and ``victim_units_o`` (``GC_VICTIM_UNITS``) give the pacing ``V`` and
``U`` of the last data victim, from two cycles after its latch. The walk and
the erase target take nothing from them, since the walk reads the retired
mask of the victim itself.

``B`` carries over from one victim to the next. The steps of a victim are
registered three cycles after its latch, and a host unit taken after one
victim is collected and before then costs the old ``V``. In the cycle after
the steps are registered, ``B`` is clamped to ``[-V, 64 G]`` of the new
victim, so a victim with a smaller ``V`` does not start below its floor and
one with a smaller gain does not start above its ceiling. We register the
victim, then ``V`` and ``U``, then the steps, to keep the means' adds and
the choice of the pending pair away from the gain's compare, and clamp a cycle after
that to keep the compare and shift out of the balance's path. For that
cycle ``B`` may lie outside the new
bounds, and the assertions on the bounds skip it. A host unit is taken only
on a balance that is not negative, so outside that cycle the lower clamp
never acts, which an assertion also checks.

Without the floor, a victim with every unit valid earns nothing and the host
would wait for the whole victim, which the requirements rule out while the
reserve holds. With it the host gets at least one unit per 64 GC units. The
floor takes effect only for ``V`` above about ``63 U / 64``, where the exact
rule would leave the host almost stopped. Each such victim then lets the
host take up to ``U / 64 + 1`` units more than it frees, a sixty-fourth of
a superblock, and the allocator still keeps the reserve from the host
streams. Greedy victims in steady state are far from all valid, so the write
amplification does not change.

``B`` is cleared in every cycle in which pacing is not in force. Pacing ends
when GC stops or at a fatal map error (which stops GC).

Pacing is also out of force, and ``B`` cleared, in every cycle in which GC
has no victim to collect for: no victim is being collected, and either
``hold_i`` is high or no victim has been promised (the block manager has not
taken the request) and ``victim_avail_i`` is low. The core drives
``victim_avail_i`` from the block manager's ``closed_any_o``. Without this
rule, a GC that runs while no superblock is closed would leave host writes
waiting on a negative balance that no GC unit can pay back until GC stops.
The same holds while the victim in hand is in its map sweep
(``sweep_busy``), which places no unit and at full size takes about 1.9G
lookups.
``host_pace_ok_o`` is low exactly while pacing is in force, the free count is
below ``gc_start`` and ``B`` is negative. It is therefore never low at or
above the start watermark.

We keep pacing on between victims because the time from one victim's
collection to the next victim's first GC unit (the last reads and swaps, the
victim request and the summary reads) earns no credit. A host left unpaced
in that gap takes space that the next victim has not yet won back, and with
``V`` close to ``U`` each victim wins back only ``U - V`` units. The credit
that GC earned ahead on the last victim pays for those units.

For example, with ``U`` = 480 and ``V`` = 360, each host unit costs 360 and
each GC unit earns 120, so three GC units pay for one host unit. With ``V``
= 480 each GC unit earns the floor of 8, so 60 GC units pay for one host
unit.

The timing, which the testbench models exactly, is: a host take in cycle
``t``, with the registered below-start flag of ``t``, is in
``credit_balance_o`` from ``t + 1``. A GC or map pulse in cycle ``t`` is
registered in ``t + 1`` and is in ``credit_balance_o`` from ``t + 2``. The
watermark flags are registered from the free count. A victim latched in
cycle ``t`` has its own and pair counts and wear flag registered in
``t + 1``, where ``V`` and ``U`` are formed. They are registered in
``t + 2``, where the steps ``G``, ``-V``, ``G - V`` and the ceiling ``64 G``
are formed, with both candidates of ``G`` computed beside the compare that
picks one. They are in force from ``t + 3``, and the clamp acts on the
balance registered at the end of ``t + 3``. Each cycle
forms the balance with and without the host step in two adds of
``2 * ValidCountWidth + 2`` bits, and the take, which comes late in the
cycle from the allocator's pick, only selects between them.

Relocation pacing
-----------------

A relocation starts when the slots load the read of a live victim unit
(``reloc_start``), after its map check, and ends with its swap result, a
failed read or a drop (``reloc_ends``, up to three in one cycle). Each slot
keeps a flag from its start to its end. The credit module keeps the gain of
the relocations in flight, ``A``, by adding ``G`` at every start and
subtracting it at every end. A victim is latched only after every slot of the
last one is free, so one ``G`` serves all of them, and an assertion checks
that ``A`` is zero at the latch. The end comes from the swap result, which
follows the placement pulse, so for a few cycles a placed unit is counted in
both ``B`` and ``A``. GC then waits a little longer and never runs further
ahead.

``reloc_ok`` lets the slots pick a victim read. It is high in these cases:

* below the start watermark while pacing is in force, when ``B + A`` is
  below ``64 G``,
* always in the unpaced cases: pacing is not in force (GC has stopped and
  finishes its victim, or no victim is there to collect for), ``hold_i`` is high (a quiesce is
  requested or in force), ``free_count_i`` is at or below
  ``cfg_i.reserve + 1``, or ``host_offered_i`` has been low for 255 cycles
  in a row.

At or above the start watermark, with pacing in force and none of these
cases, no victim read starts. The host units placed there are not charged,
so the free count falls back below ``gc_start`` and GC follows.

The core drives ``host_offered_i`` from the valid of the allocator's host
unit input. A unit that the pacing holds keeps that valid high, so a waiting
host never counts as idle, and the count keeps the gap between two commands
from releasing GC. One superblock above the reserve GC runs freely, so the
pacing never holds it back there. The free count of this rule is
``free_count_i`` itself, without the collected victims. Note that this does
not win back the space that pads, scrubs and map units take, because the host is still paid for every GC unit at the
victim's ratio. Reads of scrub slots and spare reads of a victim unit
whose summary was unreadable are never masked and do not count in ``A``.

The gate is formed from registers, as ``B + A - 64 G`` in one three-input
add of ``2 * ValidCountWidth + 2`` bits, and masks the read pick of the
slots. A start in cycle ``t`` is in ``A`` from ``t + 1``. The ends arrive
late in the cycle from the die completions, so ``A`` less zero, one, two and
three ``G`` is formed from registers and the end count only selects one of
them. Added in series, the end count failed setup by 79.2 ps.

The unit testbench keeps its own count of the paced relocations in flight,
from the reads it sees leave the slots and the swap results, failed reads
and drops it drives, and checks every victim read against the gate of the
cycle it was picked in. Its directed test holds a victim below the start
watermark with the host writing one unit in ten cycles, then at the start
watermark, where no read may start, and then lets the host go idle.

For example, take ``U`` = 480 and ``V`` = 360 below the start watermark, so
``G`` = 120 and ``64 G`` = 7,680. From ``B`` = 0 GC starts relocations as
fast as its slots allow until ``B + A`` reaches 7,680, that is 64 units
ahead, and then waits. As they are placed ``B`` climbs to 7,680 and ``A``
falls to 0. Each host unit now takes 360 off ``B``, which lets three more
relocations start.
With a victim of ``V`` = 480, ``G`` is 8 and each host unit lets 60 start.
Once the host stops writing for 255 cycles, GC starts the rest of the victim
at once, and ``B`` stops at 7,680 (or 512 for the second victim).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Use
   * - ``cfg_i``, ``free_count_i``
     - in
     - Watermarks ``gc_start`` and ``gc_stop``, free superblocks
   * - ``enable_i``
     - in
     - GC may run (a format has ended)
   * - ``format_i``
     - in
     - A format starts, which clears a pending pair
   * - ``hold_i``, ``quiet_o``
     - in, out
     - No new victim, and nothing of GC in flight
   * - ``scrub_hold_i``
     - in
     - No new scrub job (the block is quiesced)
   * - ``victim_avail_i``
     - in
     - The block manager holds a closed superblock
   * - ``victim_req_*``, ``victim_*``
     - out, in
     - Victim request (no data) and the victim (``victim_t``)
   * - ``erase_req_*``, ``erase_done_*``
     - out, in
     - Erase of a collected victim and its answer
   * - ``die_req_*``, ``die_cpl_*``
     - out, in
     - Summary, relocation and spare reads on the GC read port
   * - ``map_req_*``, ``map_rsp_*``
     - out, in
     - GC check port: ``MapLookup`` and lost ``MapCas``
   * - ``place_rsp_*``
     - in
     - Swap results of the GC place port, ``ctx`` = slot
   * - ``gc_unit_*``
     - out
     - Relocated units (``gc_unit_t``)
   * - ``gc_drop_i``
     - in
     - High while a unit taken on ``gc_unit`` is not placed (after a fatal
       AXI error with no superblock for the GC stream)
   * - ``host_pace_ok_o``
     - out
     - Low while host placement must wait
   * - ``host_taken_i``
     - in
     - High in each cycle the allocator takes a host unit
   * - ``host_offered_i``
     - in
     - The allocator's host unit input is valid
   * - ``gc_placed_i``
     - in
     - One-cycle pulse per GC unit placed
   * - ``gc_durable_i``, ``gc_placed_total_i``
     - in
     - 32-bit counts, defined above
   * - ``read_fence_flip_o``, ``read_fence_drained_i``
     - out, in
     - Read fence of the read router
   * - ``buf_cmd_*``
     - out
     - ``BufRead`` with ``ctx`` = {``BufOwnerGc``, 0} and ``BufRelease``
   * - ``buf_rsp_*``
     - in
     - Read data. Only ``BufRead`` responses with owner ``BufOwnerGc`` are
       used, and ready is always high.
   * - ``own_*``
     - in
     - Owned handles, asked for only while a victim or scrub is collected
       and the shares have room, two held ahead
   * - ``gc_data_release_i``
     - in
     - One-cycle pulse per GC data handle the allocator releases after its
       GC program passed
   * - ``scrub_*``
     - in, out
     - Scrub job, its handshake and ``scrub_done_o``
   * - ``gc_active_o``
     - out
     - A victim is being collected
   * - ``victim_valid_count_o``, ``victim_units_o``
     - out
     - Pacing ``V`` and ``U`` of the last data victim latched
   * - ``credit_balance_o``
     - out
     - ``B``, signed
   * - ``lost_valid_o``, ``lost_pua_o``, ``lost_lpn_o``
     - out
     - One-cycle pulse per swap to lost that took effect, with the unit's
       PUA and LPN
   * - ``map_closed_count_i``
     - in
     - /C: closed map superblocks, compared with
       ``cfg_i.map_footprint_limit``
   * - ``map_victim_req_*``, ``map_victim_*``
     - out, in
     - /C: map victim request and the map victim (``victim_t``)
   * - ``map_victim_zero_i``
     - in
     - /C: the valid count of the last map victim taken is zero
   * - ``dir_req_*``, ``dir_rsp_*``
     - out, in
     - /C: directory reads by translation page, one in flight, answers
       always taken
   * - ``load_dirty_*``
     - out, in
     - /C: live translation pages of a map victim, to the map engine
   * - ``map_placed_i``
     - in
     - /C: one-cycle pulse per map-stream unit placed, never in the cycle of
       a ``gc_placed_i`` pulse
   * - ``map_flush_o``
     - out
     - /C: a map victim waits only for its count, write back every dirty
       segment

Handles
-------

GC takes owned handles into a stock of two and counts every handle that
leaves the stock against one of two shares of the buffer manager's owned
pool (the pool and all its shares are given in the interface specification,
under "Buffer ports").

.. list-table::
   :header-rows: 1

   * - Share
     - Size
     - Counted from
     - Counted until
   * - Summary reads
     - ``max(4, Dies)``, the units the walker holds (64 at /D full size and
       at the top-level performance geometry, 4 at the small test geometry)
     - The summary read
     - The walker's ``BufRelease`` leaving the engine
   * - GC data
     - ``64 + (2 * Dies + 1) * UnitsPerProgram`` (6,256 at /D full size,
       280 at the small test geometry)
     - The relocation or spare read
     - The slots' ``BufRelease`` (dead spare, pad, lost unit) or a
       ``gc_data_release_i`` pulse

A relocated unit's handle belongs to the allocator from the ``gc_unit``
handshake until its GC program passes, so the GC data share covers the 64
slots, the GC program filling and two queued GC programs on every die. A
summary read is issued only while its count is below its share and a relocation or
spare read only while the GC data count is below its share, and the stock
takes a handle only while the stock and both counts stay within the sum of
the two shares. A full share therefore waits only for its own handles. The
counts saturate at zero, and assertions check that no release would take
them below it and that neither goes over its share.

In /C a third share of 4 covers the map walker's summary reads, counted from
the read to the map walker's ``BufRelease``, and the stock fills only while
all three counts and the stock stay within the sum of the three shares.

The allocator's summary share is counted by the allocator, and a scrub's
summaries are the allocator's handles.

Testbench
---------

``dv/unit/gc/tb_gc.sv`` drives the engine at the small geometry with models
of the block manager (victims built on the fly with live, dead, pad and
duplicate entries, retired blocks, an erase check that no map entry points
into the superblock), the map (an array with compare-and-swap, results out
of order with 16 results of space), the die scheduler (reads with random
delay, out of order, injected uncorrectable summaries and units), the
allocator (placement, swap into the map model, durability in placement
order after a random delay), the buffer (summary images, responses in
order) and host placements. Every ready is random.

It checks that every relocation read follows a live check, no unit is
relocated twice, each unit carries its spare LPN and sequence number and the
handle that holds it, no slot is reused while busy and no more than 64 are in
flight, a victim ends only with every slot free, the erase follows the fence
flip and drain after the last swap and only once every relocated unit has
passed, host writes between check and swap survive, every unreadable unit
of known LPN gets its lost swap, every handle is released exactly once,
victims are asked for only while GC runs, no victim holds more than 60
slots, and the balance and
``host_pace_ok_o`` match a model of the rules above in every cycle. At every
victim it compares the registered ``G``, ``-V``, ``64 G``,
``victim_valid_count_o`` and ``victim_units_o`` with the model's, which
keeps its own pending pair and clears it on ``format_i``. Its block manager
model offers a planned wear-leveling victim as greedy when the data victim
before it was wear-leveling, and gives a wear-leveling victim a greedy
choice with a planned number of retired blocks and a planned share of its
good units live. The log gives the pairs latched, paced again by the next
data victim and dropped by a format. It also
counts the owned handles GC holds per share from the handle states and
checks them against the shares of the interface specification in every
cycle, checks that no victim is asked for before ``enable_i``, that the host
is never paced while GC has no victim to collect for, that a scrub leaves no
map entry in its blocks, and that a map sweep looks up every LPN exactly
once and swaps only units of unknown LPN. The allocator model releases a GC
data handle on ``gc_data_release_i`` once its program passes.

The lost log is checked against the map model. A record is expected for
exactly the swaps to lost (from the slots or the sweep) that take effect in
the model's map, each once, no earlier than its result and with the LPN the
model holds for that unit. A swap that fails, a unit of unknown LPN at its
read and a unit that read fine expect no record. Run the tests with
``make test-unit-gc``.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``unit_gc_directed``
     - No victim before the format, ordinary victims, GC running with no
       closed superblock while the host writes, GC data filling its share of
       280 under slow program passes, a scrub started and finished while a
       slow victim is collected, unreadable units under unreadable summaries
       and the map sweep with host writes between a sweep lookup and its
       swap, all 60 victim slots busy under slow reads, two scrubs while
       every victim slot waits for a stalled GC stream (one of dead units,
       which must end within 20,000 cycles with the stream still stalled,
       then one of live units, which must fill all 64 slots), a scrub with
       unreadable units during a map sweep, an all-valid victim during
       which the host must still place at least ``U / 64`` units, host
       overwrites between check
       and swap with unreadable units among them, unreadable summaries and
       units with a retired block, an empty and a wear-leveling victim
       (95% live, greedy choice with two retired blocks and 50% live), then
       greedy, wear-leveling (one retired block, greedy choice all good and
       75% live), greedy and two more greedy victims of 75, 100, 75, 40 and
       10% live units (the host idles during the first and writes all the
       time after it). Their ``V``, ``U``, ``victim_valid_count_o``,
       ``victim_units_o``, ``G`` and bounds are checked against the rule:
       the first and third take the pending pair, the second its own pair
       and the last two their own counts. At least one balance must be
       lowered to a new ``64 G``, one raised to a new ``-V`` and the host
       held during the wear-leveling victim. A wear-leveling victim is then
       followed by a format pulse, and the data victim after it must be
       paced with its own ``V`` and ``U``. Then come a stop and restart, and ``stop_i`` raised with a victim in collection
       and another waiting (no erase of it, no new victim, no pacing). With
       the stop, ``gc_drop_i`` is raised, and every unit taken from then on
       must have its handle released by GC and its slot freed within 30,000
       cycles. Two scrubs then start and must each end within 100,000
       cycles with the victim still held, their units handed back and every
       handle released
   * - ``unit_gc_random``
     - 14 random victims, 15% of them planned as wear-leveling with a random
       greedy choice (a random share live, one or two retired blocks in
       30%), six format pulses at random times, with random
       backpressure, read delays and host rates, host writes between checks or sweep lookups and their swaps,
       unreadable units under unreadable summaries in some, and two
       resets in mid-traffic after which the interrupted victims are
       collected again

``dv/unit/gc/tb_gc_map.sv`` (test ``unit_gc_map``) runs the /C build with
models of the block manager's map superblocks (closed count, victim offer,
and a zero flag raised three cycles after the model's last live page has
moved), the directory (one read at a time, answers after 1 to 4 cycles), the
map engine (load-dirty with random ready, and a write-back that moves the
page 10 to 150 cycles later), the die scheduler (summary reads out of order,
one unreadable summary hiding a live page), the buffer and the read fence,
with random ready everywhere. Each victim's summaries hold random pages in
random slots, some pages twice, and the directory points at one slot of some
of them, elsewhere or nowhere. It checks that a map victim is asked for only
while the closed map superblocks exceed the limit, that exactly the pages
live at the take are loaded dirty and, outside a sweep, each once, that no
second directory read is in flight, that every summary handle is released
once and never read before its summary, and that the erase comes only at a
zero count, after a fence flipped once the count was zero and drained. The
write-back model moves 40% of the loaded pages only during a flush, and the
bench checks that the flush comes only after every live page was loaded and
ends once the count is zero. Five
map victims run with limits of 2 and 0. At the end a data victim is held in
collection and host, GC and map pulses are checked against the pacing
rules. The test runs seed 5. Seeds 1 to 4 and 6 to 12 passed when run by
hand.

Known limits
------------

* The next victim is requested only after the current one has no slot in
  flight, so the relocation pipe drains at every victim boundary.
* Held summary units advance in step, so they run out together, and at
  every plane the walk waits for a round of summary reads, each queued at its
  die behind that die's relocation reads.
* The buffer command stream is shared round-robin with the allocator and the
  read router, so under heavy host traffic the walker gets a third of it,
  and a victim of mostly dead entries walks at most one entry per three
  cycles.
* The unit testbench has 4 dies, so its walker holds 4 units and the turn
  over 64 held units has run only in the top-level performance build.
* A map sweep walks the whole LPN space however few units it looks for.
* A scrub's live units still need the GC stream to take units, so a GC
  stream that waits for the scrub's own retire to take any unit stalls
  GC. The kept slots only remove the wait for a slot.
* The unit tests run scrubs only in the directed test, and never across a
  reset. The directed test runs a scrub with unreadable units during a map
  sweep, but a sweep lost record waiting behind a slot lost record in the
  same cycle has not been seen in simulation.
* The slot and lost paths pick the lowest pending slot, which is not fair
  between slots. Every slot is still served because the work per slot is
  finite.
* Static wear leveling happens only while GC runs, because GC asks for a
  victim only then.
* Outside a flush the map engine cleans only the segment it chose in each
  write-back, so a page loaded dirty early in a map victim can be written
  back up to four times, once per segment. Only the tail of a victim is
  flushed.
* The map victim context has only a directed and seeded bench of its own.
  No test runs it with the /C map engine, and no top-level /C test exists.

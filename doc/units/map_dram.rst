Map engine /D
=============

The map engine of variant /D (``aqf_map_dram``) keeps the page map in
controller DRAM and caches it on chip. It serves lookups, updates and
compare-and-swaps (CAS) from seven requesters at one operation a cycle on
hits. A miss takes one of 32 miss slots and reads its line over the AXI4
master, while operations on other lines go on. The operation that missed is
answered straight from the read data, later operations on the line wait
behind it in order and are replayed once the line is in. Dirty victims
leave through a write-back buffer, so neither a fill nor an eviction waits
for a write response. An AXI error response is logged and the request is
sent again, up to a limit, and the response past the limit fails the line
for good.

The design is split over these files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``aqf_map_dram``
     - Connections between the parts, quiesce walker, invalidate
   * - ``aqf_map_arb``
     - Request grants a cycle ahead and their reservations, internal
       operations, early answers and the issue into the pipeline
   * - ``aqf_map_results``
     - Result queues and the results in flight per port, change queue,
       error record queue
   * - ``aqf_map_pipe``
     - The four pipeline stages and the decision logic
   * - ``aqf_map_state``
     - Valid, dirty, busy and replacement bits as one row per set in a
       register file, with forwarding, the clearing sweep and the count of
       dirty lines
   * - ``aqf_map_tags``
     - Tag RAMs with their input registers and write buffer
   * - ``aqf_map_bank``
     - One entry bank with its input registers, write buffer and forwarding
       (eight instances)
   * - ``aqf_map_miss``
     - Miss slots with the operation that missed, waiter pool, links and
       free list, replay
   * - ``aqf_map_fill``
     - AXI read channels, fills from the write-back buffer, the fill
       register and the early answer, read retries
   * - ``aqf_map_wb``
     - Write-back buffer, the AXI write channels and write retries
   * - ``aqf_map_pkg``
     - Cache geometry, sizes of the internal queues and internal types

Operations
----------

Every operation reads the old entry and returns it with its ``ctx`` and
``lpn``.

.. list-table::
   :header-rows: 1

   * - ``op``
     - Effect
     - ``applied``
   * - ``MapLookup``
     - none
     - 0
   * - ``MapUpdate``
     - writes ``new_entry``
     - 1
   * - ``MapCas``
     - writes ``new_entry`` if the old entry equals ``expected``
     - 1 if written

Each applied update or CAS sends ``{old_entry, new_entry}`` on the change
stream, in the order the writes take effect. Operations on one LPN take
effect in the order the engine accepts them, whatever port they come from.
Results of one port can come back out of order across lines (a hit overtakes
an older miss), so requesters match them by ``ctx``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``
     - in
     - One request stream per ``map_port_e``. Ready comes from a register
       and is high for at most one port, see Arbitration. It is low until
       ``init_done_o`` and during an invalidate.
   * - ``rsp_valid_o``, ``rsp_ready_i``, ``rsp_o``
     - out
     - One result stream per port, 16 results deep
   * - ``change_valid_o``, ``change_ready_i``, ``change_o``
     - out
     - Old and new entry of every applied write, to the block manager
   * - ``err_valid_o``, ``err_ready_i``, ``err_o``
     - out
     - Valid/ready stream of ``err_record_t``, one record per AXI error
       response and one more per fatal response, from a queue of 4
   * - ``fatal_o``
     - out
     - Pulse for each request that failed for good
   * - ``cfg_i``
     - in
     - Only ``map_base`` and ``axi_retry_limit`` are used
   * - ``init_done_o``
     - out
     - Rises when the sweep of the set state after reset ends
   * - ``invalidate_i``
     - in
     - Pulse. Drops every line without write-back.
   * - ``invalidate_busy_o``
     - out
     - High from the cycle after ``invalidate_i`` until the drain, the clear
       and the sweep of the set state are over. The core holds the format
       busy while it is high.
   * - ``quiesce_i``, ``quiesce_done_o``
     - in, out
     - Level. Writes back every dirty line.
   * - ``m_axi_*``
     - AXI4
     - 256-bit master, ID per miss slot (reads) or buffer entry (writes)

Cache
-----

The cache has ``MapSets`` sets of 4 ways (512 sets, 64 KiB at full size)
with 32-byte lines of 8 entries. LPN ``n`` lives in line ``n >> 3`` at entry
``n[2:0]``. The set is the low bits of the line number and the tag the rest.
In DRAM the line sits at ``map_base + (n >> 3) * 32`` and entry ``e`` is bits
``[32e+31:32e]`` of the beat.

Tags are kept in four RAMs of ``MapSets`` x tag bits, one per way, so a tag
write touches one way only. The data is kept in eight entry banks of
``MapSets * 4`` x 32 bits (2,048 x 32 at full size, one fakeram7_2048x39
each). Bank ``e`` holds entry ``e`` of every line at address ``{set, way}``.
A line is busy from the miss that takes its way until the last operation
waiting on it has been replayed, and a busy line is never chosen as a
victim.

The valid, dirty and busy bits of the four ways, the replacement bits and
the two host-read tickets (see Host reads) form one 25-bit row per set,
kept in a two-port register file (``aqf_ram_2p_reg``, 512 x 25 at full
size). We read the row of every operation in its issue cycle, so it arrives
in stage 2 with the tags, and stage 2 writes back at most one whole row a
cycle. A read does not see the
rows written in the two cycles after it was requested, so the last two rows
written are held in registers and forwarded. Their set matches are taken in
stage 1, which leaves only a 3-to-1 selection after the register file. A
table of 512 rows in flops would have needed a 512-to-1 selection for every
read and a decoded write of every row, which is what made synthesis slow.

The engine also counts its dirty lines. Each row write adds the valid dirty
ways of the new row and subtracts those of the old one, so the count is
always the number of dirty lines and quiesce needs no OR over the sets.

Replacement is a tree pseudo-LRU of 3 bits per set, updated on every hit and
every way taken. The victim is the lowest invalid way that is not busy, else
the way the tree points to, where a half or a way with nothing idle in it is
passed over. A dirty victim that may not take a write-back entry gives way to
the lowest idle clean line, so that the miss does not wait for a B response.

Pipeline
--------

An operation is accepted in cycle 0 and its result is valid in cycle 5.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - Arbitration
     - One operation is picked and accepted, see below. Its tag reads are
       loaded into the tag RAMs' input registers.
   * - 1
     - Stage 1
     - Tag RAMs and set state read, line compared with the 32 miss slots,
       set compared with the rows being written
   * - 2
     - Stage 2
     - Decision: join a miss slot, hit, or miss (take a slot and a way).
       The set's row is written back, and tag writes and slot and buffer
       allocations are done here.
       A new miss looks up the write-back buffer and loads its AXI read.
       The bank accesses of stage 3 are loaded into each bank's input
       registers.
   * - 3
     - Stage 3
     - One bank read on a hit, eight bank reads for a victim, eight bank
       writes for a fill
   * - 4
     - Stage 4
     - Old entry from the bank and its write buffer, CAS compare, new entry
       into the bank's write buffer, result and change pushed
   * - 5
     - Result queue
     - ``rsp_valid_o`` is high. A victim line is written to the write-back
       buffer.

Every decision is taken in stage 2 in issue order, which is what makes the
per-LPN order hold. Nothing after stage 2 can stall, so the arbiter reserves
what an operation may need before accepting it.

Every tag RAM and every entry bank is driven from its own registers
(enable, write enable, address and data), so no net reaches the pins of more
than one RAM, and only the RAM wrapper's row select sits between a register
and a macro pin. The tag registers are loaded in the issue cycle and the
bank registers in stage 2, for the access of the next cycle.

Tag writes go through a write buffer of 4 entries that drains whenever stage
1 does not read the tags, and stage 2 sees pending tag writes by forwarding.
Each entry bank has a write buffer of 8 entries that drains in any cycle in
which stage 3 leaves the bank idle, and stage 4 reads through it. An update
therefore reads and writes only its own bank, and a fill drops any buffered
write to the line it replaces. Because a drain is chosen one cycle before
its RAM write, the entry stays in the buffer until the end of the write
cycle, and stays after it if a newer write of the same address has landed in
it since the choice. An entry that a fill is dropping in the same cycle is
never chosen.

An update or CAS marks its line dirty in stage 2, before its write, so that a
victim chosen in the next cycle is written back. A CAS that fails on a hit
leaves the line dirty, which costs one needless write-back.

Arbitration
-----------

The ports are granted one cycle ahead, so ``req_ready_o`` is a register and
no path runs from ``req_valid_i`` or ``quiesce_i`` to it. In each cycle the
arbiter picks the port that will be ready in the next one. A port whose
request is waiting and not taken this cycle is picked round-robin after the
port granted last. Without such a request, the grant stays with the port
taken this cycle, so a port that sends one request a cycle keeps that rate,
or else rests on the host read port, because a lone host read carries the
latency target. A request that arrives at another port while the engine is
idle waits one cycle for its grant, and so does a host read that arrives
just after another port was taken. A granted request
is accepted and issued in the same cycle. The engine relies on a request
staying valid and unchanged until it is taken, as the handshake rules
require, and checks it with an assertion.

Internal operations (fills, replays, way retries and quiesce cleans, in that
priority) take the cycles that no granted request uses. When both wait, the
next cycle is left without a grant after a request was issued, so internal
operations and requests alternate. A port is granted only when:

* its results in flight, counted from acceptance to the result transfer, are
  fewer than 16, so its result queue never overflows;
* a miss slot is left for it, counting the requests in stages 1 and 2. The
  host read port may use all 32 slots, the other ports at most 28 together,
  and the ports other than host read, trim and host write at most 24
  together;
* for an update or CAS, the change queue (8 entries) has room for it, for
  every write in the pipeline and for an early answer that writes in the
  same cycle;
* the waiter pool has a free entry for it and for every request in stages 1
  and 2, because each of them can take one in stage 2. A port other than
  host read must also leave 16 entries free.

Every count is taken as it will stand after the issue of the current cycle,
with no frees counted. A port that was just taken may send a request whose
operation is not known yet, so it is granted again only if the change queue
has room, and one place in the change queue is kept for an early answer in
the next cycle. Every port is also held off while the tag write buffer holds
2 entries or any bank write buffer holds 4, counting the writes of the
current cycle, which gives the buffers a cycle to drain. A full result queue
therefore stalls only its own port.

Misses
------

A miss takes the lowest free slot and a victim way. Its own operation is the
first waiter on the slot and is kept in the slot, in a register of its own.
Every later operation on the line joins the slot's list in order. These
waiters are kept in a shared pool of 128 entries. Every waiter is an
operation that holds result space, so at full size the 7 x 16 operations in
flight always fit and the pool check above never holds a port back. The
check matters at reduced sizes (the formal harness uses a pool of 16), where
the pool is smaller than the result space.

The pool is a two-port register file behind ``aqf_ram_2p_reg``, so its
enables, addresses and data come from registers and a read returns two
cycles after it is requested. Each list has a head, a tail and a count per
slot. The link from a waiter to the next one of its slot is written into a
RAM of 128 x 7 at the old tail when the next waiter joins, and it is read
together with the waiter's payload. A link written at or after that read
(the waiter was the tail when it was read) is taken from the write itself.
Free places are handed out by a counter until every place has been used
once. After that a freed place goes into a FIFO in a second RAM of 128 x 7,
whose head is read a cycle ahead into a register, or straight into that
register when the FIFO is empty, so a place freed in one cycle can be taken
in the next. Both small RAMs are flops in the wrapper, each read at one
registered address, and no table of 128 entries is read by every slot.

In stage 2 the new miss also looks for its line in the write-back buffer.
If the line is there and has not been acknowledged, the fill is taken from
the newest copy in the buffer, because AXI does not order a read behind a
write on the other channel. A victim that the operation one stage ahead
links into the buffer in the same cycle is found through a forward.
Otherwise the slot's AXI read of one beat, with the slot number as
``arid``, goes to the address register at the end of stage 2, or to a
queue behind it when another read is waiting.

Good read data goes straight to the fill register when no other fill waits.
Data from the write-back buffer is read into it two cycles after the read
request, and the register takes no other fill in those two cycles. In the
cycle after the register is loaded, the slot's first waiter is answered from
the fill data and from the slot's register: its old entry and CAS compare
come from the line, its result and change go straight to the result and
change queues, and its new entry is written into the line in the
register. The fill is then offered to the arbiter and goes through the
pipeline only to install the line, setting it dirty if the answer wrote. The other waiters are replayed one at a time
through the pipeline as hits, and the slot is freed when its last operation
has passed stage 2 (the fill itself if it had only one waiter). Fills and
replays alternate with new requests when both wait.

The early answer is pushed only in a cycle in which stage 4 pushes no
result, so each queue still takes one entry a cycle and a result and its
change leave their queues together. When stage 4 is busy, the arbiter
leaves one issue slot empty and waits four cycles before leaving another,
so under a stream of hits the answer waits at most four cycles. Because
requests are granted a cycle ahead, the empty slot is chosen one cycle
early, from the fill load and the stage 3 read that will make the answer
wait. An early answer that writes also needs room in the change queue.

For example, a lookup accepted in cycle 0 misses in stage 2 and its AR
handshake can be in cycle 3. If the R handshake comes R cycles later, the
answer is pushed in cycle R + 4 and the result is valid in cycle R + 5. A
miss on an idle engine therefore costs its AXI round trip on top of the 5
cycles of a hit and nothing else.

A slot freed by its fill can be taken by a new miss while an older retry of
that slot is still in stage 1. A retry therefore acts only if the slot still
holds the line it was issued for.

A miss that finds no way it may take, or a dirty victim with no write-back
entry it may take and no idle clean line, still takes its slot but gets no
way. It parks there, and the slot is retried through the pipeline after any
slot is freed, any write-back is acknowledged or any parked miss gets its
way. The misses that found every way of their set busy, or all but one for
a port other than host read, are counted in ``set_full_waits_o``, which
software reads as ``MAP_SET_FULL_WAITS``.

Host reads
----------

A host read carries the latency target, so a miss of any other port must
never keep it from its DRAM read. The other ports therefore leave the host
read port a share of everything a miss needs, and a host read miss that does
have to park is the next in its set to get a way.

The shares are kept as follows:

* A miss of another port takes a way only while a second way of its set is
  idle, so the other ports never hold the last idle way of a set.
* A miss of another port takes a write-back entry only while more than a
  quarter of the entries (8 of 32, at least one) are free, and so does a
  quiesce clean. The count of free entries is taken from registers a cycle
  late, so stage 2 only reads one flag.
* The arbiter keeps an eighth of the miss slots (4 of 32) and of the waiter
  places (16 of 128) for the host read port, each at least one, see
  Arbitration.

A host read miss thus finds an idle way unless host read misses hold one of
the set's ways, and a write-back entry unless the buffer is full and host
read victims hold at least the share. If its dirty victim gets no entry, it
takes an idle clean line of the set if there is one.

A host read miss that parks takes the set's next ticket (``read_next`` in the
set's row, which is then incremented). No other miss of the set takes a way
while ``read_next`` and ``read_serving`` differ, neither a new miss nor the
retry of a miss parked earlier, and a parked host read takes a way only when
its ticket equals ``read_serving``. Once it has its way, ``read_serving`` is
incremented. Retries take the parked host reads first, and a way given to a
parked miss starts a new round of retries, so the next host read of the set
does not wait for another release. The tickets are 5 bits wide, which
covers the 16 host reads that can be in flight.

For example, GC checks of lines A, B and C miss in set 9 and take three of
its ways. A fourth check D finds one idle way and parks. A host read of line
E in set 9 takes that way and its AR leaves in cycle 3. D takes a way once
two ways of the set are idle again. If a second host read F had missed in
set 9 while all four ways were busy, F would have parked with the set's
ticket, and D could not take a way before F.

Replays
-------

A slot whose fill has passed stage 2 with waiters left is ready. The ready
slots take turns round-robin in slot order, and each turn replays the head
waiter of one slot. The next slot is chosen one cycle ahead from the
updated waiter counts and held in a register, which selects the head that
is read from the pool. A turn reads the pool and the link (two cycles),
stages the waiter and offers it to the arbiter, so replays leave at most
one every four cycles. A turn takes a fifth cycle when the replay alternates
with a new request, and waits while a fill takes the pipeline, or while the
change queue has no room for a replayed write. Only one replay is between the arbiter and
stage 2 at a time, so a slot is freed when a replay of it passes stage 2
and its list is empty.

A slot keeps its turn order while new requests join it, so one line with a
steady stream of requests cannot hold back the others. With N slots ready
(at most 32), the k-th replayed waiter of a slot is issued within 1 + k·N turns after its
fill passes stage 2 (the first turn finishes a replay already staged). For
example, with one line kept busy by the host ports and a fresh line of four
operations, the last of the three replays of the fresh line is issued
within 1 + 3·2 = 7 turns, or 35 cycles while no other fill arrives, and its
result is valid 5 cycles later. Operations on one line still take effect in
arrival order, because each slot's list is replayed from its head.

AXI errors
----------

Every request counts its error responses, a miss slot's read in
``aqf_map_fill`` and a write-back entry's write in ``aqf_map_wb``, each in
an 8-bit counter per slot or entry. An error response is retried while the
count before it is below ``axi_retry_limit``. The response that finds the
count at the limit is fatal, and ``fatal_o`` pulses for it in the next
cycle. The pulse comes from a flop because a fatal write is decoded from
the B channel in the cycle of its response.

A read answered with SLVERR or DECERR goes into the read data queue like
good data, but when it reaches the head its data is dropped and a record of
kind ``ErrMapRead`` is made. Within the limit the slot goes back into the AR
queue, so the same line is read again with the same ID, and the slot and
its waiters stay as they are. The record register holds one record, and the
next failed read waits at the head of the queue until the record has moved
on, which holds back the fills behind it too.

A fatal read makes a second record, of kind ``ErrMapFatal``, right after the
first, and puts the slot into a queue of failed slots. That queue loads the
fill register when neither a local fill nor good read data wants it, with
the fill marked failed. The first waiter is answered from it as usual, but
with ``failed`` set, ``old_entry`` 0xFFFFFFFE and ``applied`` 0, and no
change. The failed fill then passes the pipeline without installing the
line, and the slot's other waiters are replayed with the slot's failed flag,
so stage 2 leaves the set state and the banks alone and stage 4 answers them
the same way. The slot is freed by its last replay as usual, which also
frees its way.

The line of a fatal read is also recorded in a table of 32 failed lines,
written round-robin. Once a line has failed, every new read passes a check
stage one cycle after stage 2. A read whose line is in the table goes
straight to the failed-slot queue without an AR, and any other read goes to
the AR queue. Before the first failure reads leave straight from stage 2, so
the miss latency is unchanged. For example, with the limit 2, a lookup of
line 40 that keeps getting DECERR makes three ARs and four records (three of
kind 6 and one of kind 8) and is answered failed with every operation queued
behind it, and a later update of line 40 is answered failed without a
fourth AR.

A write answered with an error is handled by the write-back buffer. A
record of kind ``ErrMapWrite`` is made, and ``bready`` is low while the
write record register is full. Within the limit the retry goes out from the
line's newest copy. If a newer copy is held behind the failed entry, that
copy takes over the count and is released, and the failed entry is freed.
Otherwise the entry is marked unsent and sends its data again with its ID,
unless a newer copy is linked before the retry has gone out, which then
takes over in the same way. A line therefore never has two writes in flight
and a retry never lands after a newer write.

A fatal write makes a second record, of kind ``ErrMapFatal``. The newest
copy of the line is then kept in the buffer for good, marked failed and
never sent again, and a miss of the line is served from it. A copy of the
line evicted later takes over the failed mark and frees the older copy, so
one line never holds more than one entry this way. Because the failed entry
is never freed, ``quiesce_done_o`` stays low and an invalidate never ends.

Both records carry the first LPN of the line, with every other field 0,
and are merged into a queue of 4 entries, read errors first. Records are
never dropped. A consumer that holds ``err_ready_i`` low holds back the
retries, and a held read retry also holds back the read data behind it.

Write-back
----------

A dirty victim, or a line cleaned by quiesce, takes one of 32 write-back
buffer entries in stage 2. Its data is written in cycle 5 and it is sent as
one AXI write with the entry index as ``awid`` and ``wstrb`` all ones. The
entry is freed by its B response. The buffer is a register file behind
``aqf_ram_2p_reg``, so every macro pin comes from a register. A read, for a
fill or for a write to send, returns two cycles after its request, and it
sees data written in any earlier cycle.

AXI does not order two writes with different IDs even to one address, so a
second copy of a line is held in the buffer until the first copy's OKAY
response (see AXI errors for an error response). If two copies of a line are in the buffer, a miss is served from
the newer one. For example, line L is evicted dirty into entry 3, a lookup of
L is served from entry 3, L is updated and evicted again into entry 7. Entry
7 is not sent until entry 3's B response has arrived, and a third miss of L
is served from entry 7.

Quiesce, invalidate and reset
-----------------------------

While ``quiesce_i`` is high and a line is dirty, a walker issues a clean for
every line position in turn, as an internal operation. In stage 2 the clean
writes the line back if it is valid, dirty and idle, and the line stays
valid and becomes clean. Other positions pass through without effect. A
clean that finds the write-back buffer full is skipped, and the line is
visited again on the next pass. A pass takes ``MapSets * 4`` issue cycles,
shared with requests when both wait. ``quiesce_done_o`` is high when no line is dirty, the
pipeline is empty, no miss slot is in use and the write-back buffer is empty.
It does not depend on ``quiesce_i``. A write accepted after it rose makes its
line dirty again, so the map in DRAM matches the engine only while no
requester writes (GC relocations included).
The core uses ``quiesce_done_o`` only to decide when a requested quiesce is
reached. The quiesced state itself is a flag in the register block, so a
``MAP_*`` lookup, which holds a miss slot and lowers ``quiesce_done_o``
while it runs, does not end it.

``invalidate_i`` stops new requests. Once every operation in flight has
finished and every write-back already in the buffer has been acknowledged,
the set state is cleared by a sweep of ``MapSets`` cycles, one row a cycle
through the register file's write port, and ready returns when it ends.

After reset the same sweep clears every row, and ``init_done_o`` rises
when it ends. Nothing relies on the initial contents of the register file.
The tag RAMs are never cleared, because a tag is only compared for a way
whose valid bit is set, and a valid bit is only set by a fill that has
written its tag. The AXI port shares the reset, and every request and slot
in flight is dropped.

Limitations
-----------

* The table of failed lines has 32 entries. A line whose read failed is
  forgotten once 32 later lines have failed, and a miss on it then reads
  DRAM again, with its own count and records.
* A newer copy linked in the same cycle as its older copy's error response
  waits behind the retry of the older data, which is still correct but sends
  the line twice. At a fatal response it would wait for good.
* A stream of updates that all fall in one bank (the same ``lpn[2:0]``) runs
  at about one operation every two cycles, because the bank's write buffer
  only drains in cycles when the bank is idle.
* A miss's answer can wait up to four cycles for a free stage 4 under a
  stream of hits, and the slot's later waiters wait for the fill to pass the
  pipeline.
* The operation that missed is kept in its slot, 96 bits for each of the 32
  slots, so that its answer does not wait for a pool read. That costs
  about 3,100 flops.
* A fill from the write-back buffer waits two cycles for its data, and
  holds back the fills from AXI in those cycles.
* A slot's waiters after the first are replayed at most one every four
  cycles, shared round-robin with the other ready slots. A line that gains
  waiters as fast as they are replayed keeps its slot, and the line stays
  busy.
* A failed CAS on a hit marks its line dirty.
* Stage 2 holds the tag compare, the forwarding of the set state, the victim
  choice and the slot and buffer allocations. The grant for the next cycle
  depends on the tag compare through the tag buffer count.
* A request that arrives at a port without the grant waits one cycle. For
  example, a GC check that arrives on an idle engine is accepted one cycle
  later than before the grant was registered. A grant held by a port that
  sends nothing leaves its cycle to the internal operations.
* A share protects the host read port only up to its size. A host read
  miss whose dirty victim finds the write-back buffer full and no idle clean
  line in its set waits for an entry. The other ports cannot take the entry that frees, but a newer host
  read miss of another set can.
* The other ports hold at most three ways of a set at a time, so four misses
  of theirs into one set replace its four lines only if the fourth, which
  takes a way after a fill, is pointed to the remaining old line by the
  pseudo-LRU tree.

Verification
------------

The unit testbench (``dv/unit/map/tb_map.sv``) runs at the small geometry
(16 sets). It keeps a reference map that applies every accepted request in
acceptance order, and an AXI DRAM slave with 60 to 300 cycles of random
latency, random backpressure on all five channels, reads answered in random
order across IDs, and writes that land in DRAM at their own random times, so
writes with different IDs can complete in either order. The slave flags an
AR of a line whose write is not acknowledged (a write answered with an
error counts as not acknowledged until it is sent again) and a second write
to a line before the first one's B response. It can answer a read with
SLVERR or DECERR and garbage data, or fail a write, which then leaves DRAM
unchanged and is answered with an error, at random or for the next n
responses of one line.

Every result is checked against the reference (``lpn``, old entry,
``applied``, ``failed``), every change against the writes still owed, every error
record against the error responses still owed (kind, LPN, other fields 0),
and after each quiesce every DRAM entry of the 256-line test space against
the reference.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``unit_map_directed``
     - Access in the first cycle after reset, hit latency of a lookup and an
       update, latency of a lookup miss and of a CAS miss beyond their AXI
       round trip (checked to be no more than the hit latency), back-to-back
       hits on rotating and on one bank, the double write-back case of a line
       with its first write held for 3,000 cycles, five misses into one set
       with slow DRAM, the same line from every port, invalidate with dirty
       lines
   * - ``unit_map_random``, ``unit_map_random_2``
     - Random lookups, updates and CAS on all seven ports, 60% of them on a
       moving window of 24 lines, with backpressure on every output, quiesce
       and compare three times, reset in mid-traffic, invalidate after a
       quiesce
   * - ``unit_map_heavy``
     - The random test with requests offered in 90% of cycles
   * - ``unit_map_two_writebacks``
     - A dirty line evicted with its write held, filled again from the
       write-back buffer, updated and evicted again: the second copy waits
       for the first B, and DRAM ends with the second version
   * - ``unit_map_newest_copy``
     - With two buffered copies of a line, an update that misses is filled
       from the newer copy with no AXI read
   * - ``unit_map_fill_over_write``
     - A fill lands in a way whose bank write buffer still holds an update
       of the evicted line, queued behind two other updates of that bank:
       the new line keeps its own entries and the old line keeps the update
   * - ``unit_map_replay_order``
     - A third update of an LPN arrives from another port at every offset
       from one cycle before a fill to after its slot is freed: each old
       entry follows arrival order and the line is read from DRAM once
   * - ``unit_map_errors``
     - The random test with 8% of reads and 8% of writes answered with an
       error and the record output ready half the time, quiesce and compare
       twice, then, with the limit 12, one line whose next 12 reads fail
       (its lookup, update and CAS wait while other lines go on) and one
       whose next 9 write-backs fail (a lookup is served from the write-back
       buffer meanwhile), with the record output ready 10% of the time and
       no fatal error
   * - ``unit_map_axi_transient``
     - Limit 3: a line whose read gets exactly three error responses (its
       lookup, update and CAS wait) and a line whose write-back gets three,
       then OKAY. Four ARs and four AWs, normal results, no fatal error,
       and DRAM matches after a quiesce
   * - ``unit_map_axi_fatal``
     - Limit 2: a line whose reads always fail, with five operations from
       four ports waiting on it, gives three ARs, three records of kind 6,
       one of kind 8, one ``fatal_o`` pulse and five failed results. Two
       later operations on it fail without an AR, and a fresh line is read
       once and answered normally. A line whose write-backs always fail
       gives three AWs and records of kind 7 and 8, is served from the
       buffer with its newest data, and an update evicted again takes over
       the failed entry without an AW. Neither line's DRAM entries change,
       and a quiesce does not finish
   * - ``unit_map_axi_rewrite``
     - A write-back held by DRAM with a newer copy of its line held behind
       it is answered SLVERR: the newer copy is the retry, so the line sees
       two AWs in all, DRAM matches the reference right after the retry's
       OKAY, and a miss reads the newest data
   * - ``unit_map_busy_line``
     - The host read and host write ports keep one line's slot full of
       lookups and updates while 24 bursts of four operations (lookup,
       update, CAS) on fresh lines come from the other ports. The busy line
       must hold its slot throughout, each burst's line is read once, and
       its last result must come within 36 cycles of its fill being issued:
       2 cycles to stage 2, 1 to choose the slot, 7 turns of 4 cycles and
       the hit latency. A turn that alternates with requests takes 5
       cycles, so the bound holds only while the ports leave some cycles
       free.
   * - ``unit_map_host_wait``
     - The six other ports stream operations on 16 warm lines, one in eight
       on a fresh line, while 200 lone host reads are sent. Each host read
       must be taken within 5 cycles of being presented, which is what the
       intake-to-enqueue target of 16 cycles leaves beside the 11 cycles of
       the idle path. It fails on this design (a known issue).
   * - ``unit_map_host_way``
     - Four GC checks miss in one set behind slow reads, and at least three
       of them must read DRAM. A host read then misses in the same set. Its
       AR must leave within 3 cycles and its result come within the hit
       latency of its own R handshake
   * - ``unit_map_host_writeback``
     - Write-backs are held while GC checks evict dirty lines until the
       other ports may take no more entries. A host read then misses in a
       set whose victim is dirty and must write it back through the host
       read share. Host reads fill the rest of the buffer, and a last one
       misses in a set with a clean idle line. Each must take one round
       trip

Measured on these tests: the hit latency is 5 cycles from request handshake
to result valid for a lookup and for an update. A lookup that misses on an
idle engine takes 253 cycles with a round trip of 248 cycles from AR to R
handshake, and a CAS that misses 178 cycles with a round trip of 173, 5
cycles beyond the round trip in both cases, which is the hit latency. A
stream of 256 updates and lookups on hits from one port, on rotating banks,
is accepted in 256 cycles. The same number of updates all in one bank takes
535 cycles, against 504 before the bank buffer counted the write of the
current cycle. In ``unit_map_busy_line`` the last result of a burst came at
most 31 cycles after its fill was issued (seed 1), against the bound of 36
(25 before the pool read took two cycles). ``unit_map_errors`` (seed 11)
injects 272 read and 201 write error responses, with the retry limit at 12,
and checks all 473 records. In ``unit_map_host_way`` three of the four GC
checks read DRAM and the fourth parks, and the host read's AR leaves 3
cycles after acceptance, its result 206 cycles after acceptance with a
round trip of 201. In ``unit_map_host_writeback`` GC's victims hold 24
entries, and both host reads take 46 cycles with a round trip of 41, the
first writing back its dirty victim and the second taking a clean line.
Every test prints how many set state rows stage 2 took from the last and
from the one before last row write, and ``unit_map_random`` fails if either
count is zero.

At the top level, with the /D perf geometry, a host read that hits the map
takes 11 cycles from intake to die-queue enqueue (``perf.latency_hit.1``,
200 samples, target 16), a miss adds its AXI round trip and 11 cycles
(``perf.latency_miss.1``, 64 samples, round trips of up to 290 cycles), and
2,000 random reads at a hit ratio of 0.712 run at one every 48.00 cycles
(``perf.read_rate.1``, target 48). These figures did not change with the host
read shares.

In ``unit_map_host_wait`` (seed 1) the host reads waited 4.10 cycles on
average and at most 11 for their grant (4.41 and 10 on seed 2).

The SVA run of the formal harness (``sva_map_cas``) passes on this version.
The bounded proof (``map_cas``) was not run on it. On the version before
the set state change, the proof reached its time limit of 600 seconds at
step 16 of 27, which counts as a failure.

The full-size synthesis (``make synth-unit-aqf_map_dram``) of the revision
in which the waiter pool and the write-back buffer got registered inputs,
before the AXI error limit, ran Yosys in 15:00 of wall time and 7:33 of CPU
time on one core of a machine shared with other builds (load about 35). It gives 166,281 cells,
26,028 flops and 26 macros: eight 2,048 x 39 entry banks, eight 256 x 32
tag macros (two rows per way, each with its own enable register), six
register files of 128 x 64 (four for the set state, two for the waiter
pool) and four of 64 x 64 (write-back buffer). Its unit timing at 3.0 ns has
no failing setup endpoint, with a worst slack of +565.2 ps from stage 2's
line to the next grant, and 2 hold endpoints at -1.1 ps before clock tree
synthesis. Every one of the 1,148 macro input pins comes from a flop.
Before the registered macro inputs the unit had 195,396 cells and 21,717
flops, and 30 macro input nets came from logic.

The same run on the revision with the host read shares (Yosys 9:03 of wall
time, 6:23 of CPU time) gives 179,916 cells,
28,091 flops and the same 26 macros, with every macro input pin from a flop.
No register endpoint fails, the worst at +394.2 ps from ``req_valid_i``
through the grant, the fill register and the write-back buffer's freed flag
to the retry flags of the slots. Hold misses by 1.1 ps at 2 endpoints. The
output ``fatal_o`` fails by 292.7 ps on its path from ``m_axi_bid_i``
through the write-back error count, which the shares do not touch. The
revision before them, run the same way, gives 177,850 cells, 27,872 flops,
+313.6 ps at the registers and -255.6 ps on that same output path.

The unit tests were also built once at full size (512 sets) and run by hand.
The random, heavy, replay-order and busy-line tests passed. The directed and
error tests failed only on their own reach checks (no write-back of line L,
no full-set wait, too few injected errors), because the cache then holds the
whole test space. Every DRAM comparison had 0 mismatches. These runs are no
part of the test list.

Not run: the cover tasks of the proof, and coverage.

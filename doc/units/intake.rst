Intake and hazard table
=======================

The intake (``aqf_intake``) takes host commands, gives write units their
sequence numbers, pairs write handles with their units, and holds every
command in the hazard table until no older conflicting command remains. It
then splits each command into units for the map engine, the allocator or the
fence, counts the units back as they finish, and sends one host completion
per command.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``aqf_intake``
     - Intake and insertion stages, sequence counter, the tag banks and
       type queues, read and trim splitting
   * - ``aqf_intake_bank``
     - First LPN, length, read status, worst unit and its read place of 64
       tags, with one read port per type queue and one for the completion
   * - ``aqf_intake_queue``
     - One type's dispatch: a pick and a queue of two per bank, and the
       registered choice of the bank whose head is offered
   * - ``aqf_hazard``
     - The 256-entry hazard table, its two-stage range compare, the wait
       counts and the retire broadcast
   * - ``aqf_hazard_count``
     - Population count of a new entry's compare vector
   * - ``aqf_intake_write``
     - Handle pairing, the handle banks, the sequence base RAM and the
       write unit stream
   * - ``aqf_intake_pairing``
     - The pairing queue in a register-file RAM with a prefetched head
   * - ``aqf_intake_done``
     - Unit completion counting, retire, the completion picks and slots,
       and the host completion queue
   * - ``aqf_intake_split``
     - Splitting of queued reads and trims into map requests
   * - ``aqf_intake_pick``
     - Round-robin pick of one request, over 64 tags in dispatch and
       completion, over 256 in the retire queue and over the four
       completion slots

Pipeline
--------

A read that meets no conflict shows its first unit four cycles after the
host handshake.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - Intake
     - Handshake on the host port, last LPN computed (``lpn + length - 1``)
   * - 1
     - Compare
     - Abort check, range compare against every entry still visible and
       directly against the command in the insertion stage
   * - 2
     - Insertion
     - Entry written, wait count zero and eligible if the compare vector is
       empty, sequence number taken, handle pairing queued
   * - 3
     - Dispatch
     - Eligible entries picked per type and bank into the group queues,
       with their fields read from the bank, and the group to offer chosen
   * - 4
     - Unit out
     - First unit valid on ``rd_map``, ``trim_map`` or ``fence``

A write unit leaves three cycles after its pick from the write queue,
because its handle and sequence base are read from RAM on the way out. The
host port never stalls on the pipeline, so ``host_cmd_ready_o`` is simply
``host_open_i`` once reset has ended (one cycle after the release of
``rst_ni``).

Hazard table
------------

Two commands conflict when their ranges overlap and at least one of them is
not a read, so trims and flushes act as barriers on their range. Each entry
holds its type, its first and last LPN and a wait count, the number of older
conflicting commands that have not yet broadcast their retire. An entry is
eligible when its count is zero, it has not been dispatched and, for a
write, every handle is in.

Counting. In the compare stage a new command is compared against every
visible entry. The command in the insertion stage is not in the table yet,
so it is compared directly. The result is the compare vector, one bit per
tag, captured into the insertion stage. If the vector is empty the entry is
written with a count of zero and is eligible in the next cycle, so only the
OR of the vector lies on the hit path. Otherwise the entry is written as not
yet counted and ``aqf_hazard_count`` counts the vector, first in 16-bit
groups and then the sum of the groups, and loads the count two cycles after
insertion.

Retire. When the last unit of a command is done, its tag is flagged in the
retire queue. One flagged tag a cycle is picked round-robin, its range and
type are read from the entry in the next cycle, and the cycle after that
the broadcast passes. Every counted entry that conflicts with the broadcast
counts down by one. No age compare is needed, because an entry retires only
at count zero, so every live entry that conflicts with it is younger and
counted it. The retiring entry stays visible to the compare until its
broadcast has passed, and the broadcast also releases the host completion,
so the host cannot reuse the tag while its retire is still queued. Up to
four entries can retire in one cycle (one per completion stream), and since
each tag has its own flag the queue cannot overflow. The order of
broadcasts is free.

Races. A broadcast can pass a command between its compare and the load of
its count. Such a broadcast is taken off the count only when its tag is set
in the command's captured vector, and the bit is then cleared. The entry
broadcasting in the compare cycle is left out of the vector. A tag reused
after its broadcast is therefore never confused with the old command of the
same tag.

For example, take a write of LPNs 0 to 3 waiting for handles, then a read
of LPNs 3 to 5, then a read of LPNs 5 and 6. The first read gets a count of
one, the second read gets zero and dispatches four cycles after it was
accepted. When the write retires, its broadcast takes the first read to
zero and it dispatches.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Kept in
   * - Hazard entries (type, range, count, flags)
     - 256 x 77
     - Flops, compared all at once
   * - Write handles
     - 8,192 x 16
     - Four ``fakeram7_2048x39`` banks
   * - Sequence bases
     - 256 x 48
     - Two ``fakeregfile_128x64`` through ``aqf_ram_2p_reg``
   * - Pairing queue
     - 256 x 14
     - Two ``fakeregfile_128x64`` through ``aqf_ram_2p_tiles``, and a
       prefetch queue of 4 x 14 in flops
   * - First LPN, length, read status, worst unit and its read place per
       tag
     - 256 x 72 (/D full size)
     - Flops in four banks of 64 tags, each bank read through 64-entry
       muxes
   * - Unit count per tag
     - 256 x 6
     - Flops, every count moves down on its own

The handle RAM keeps one word per {tag, unit index}. The two low bits of
the unit index pick the bank, and the tag and the upper index bits form the
row. A unit read and a handle write meet in one bank only when their index
bits match. The read then goes first and ``whandle_ready_o`` drops for that
cycle, and in the next cycle a read of that bank waits instead, so a handle
never waits two cycles in a row. Without that turn a stream of one-unit
writes would read bank 0 in every cycle and hold the handles off. Each bank has its own registered
enable, write enable, address and data, so each of these nets drives a
single macro. The sequence bases sit behind ``aqf_ram_2p_reg``, which
registers the row enables, address and data in front of the two register
files. Their read is requested in the issue cycle and the data meets the
unit in the output stage, as before. Because a read misses a write
requested in the same cycle, an assertion checks that no command issues in
the cycle of its own insert. A Yosys elaboration of ``aqf_intake`` alone at full size (read, ``proc``,
``flatten``, ``stat``) shows eight macros, four ``fakeram7_2048x39`` and
four ``fakeregfile_128x64``, which is the intake's limit.

Per-tag fields. No flop array of the intake is read at a random index
through more than 64 entries, so the fields of a tag are kept in the bank
of its two upper tag bits (``aqf_intake_bank``). The insertion stage writes
the first LPN and the length, and resets the status, of every command,
aborted or not. A read result updates its tag's status and worst unit with
a read through the bank's own 64-entry mux. Each bank has a read port for
the read, write and trim queues and one for the completion pick, so every
pick reads its fields in the cycle it is made. A RAM would not do here: the
two register files left in the limit give one read port for the four
readers, and a read from a registered address would add two cycles to the
unblocked read.

Pairing queue. The queue of {tag, length} is 3,584 bits, under the flop
threshold of the RAM wrappers, so ``aqf_intake_pairing`` uses the tiling
(``aqf_ram_2p_tiles`` with its input register) directly. A read returns two
cycles after its request, and the head is prefetched into a queue of four in
flops, with a read issued while the prefetch queue and the reads in flight
leave room, so one entry can leave every cycle. An entry that arrives while
the RAM is empty and no read is in flight skips the RAM, so the first
handle of a write is taken as early as with the flop queue.

The hazard table holds 20,762 flops at 256 tags, against a limit of 24,000.
We counted them by hand from the register declarations at the full-size
LPN width of 31 bits. Yosys gives the same total for ``aqf_hazard`` with
``aqf_hazard_count`` flattened in, after ``proc`` and ``flatten``: 4,890
flop bits from ``stat -width`` plus the 15,872 bits of the two range arrays,
which it still holds as memories at that point.

.. list-table::
   :header-rows: 1

   * - Registers
     - Flops
   * - First and last LPN, 256 x 62
     - 15,872
   * - Wait counts, 256 x 8
     - 2,048
   * - Valid, dispatched, handles, counted and retire flags, 256 x 5
     - 1,280
   * - Type, 256 x 2
     - 512
   * - Count pipeline (two vectors, group and total sums, tags)
     - 621
   * - Insertion stage (vector, range, type, tag)
     - 330
   * - Broadcast stages, handle event and retire pick
     - 99
   * - Total
     - 20,762

Dispatch and units
------------------

Each type (read, write, trim, flush) has its own queues
(``aqf_intake_queue``), so a write stalled by pacing never holds back a
read. Within a type every bank of 64 tags has a round-robin pick over its
eligible entries and a queue of two commands, so a type can dispatch up to
four commands a cycle. A pick is made only while its queue has room, and
the entry stays eligible in the table until then. One group queue at a time
offers its head to the stream. The offering group is chosen a cycle ahead
from the queues that will hold a command: it keeps the turn until its head
is popped, and then passes it round-robin to the next filled group. The
head mux therefore has a registered select, and a command picked into an
empty type still shows its first unit in the next cycle. The order of
commands within a type is free, since every queued command is eligible.
Every stream sends one unit a cycle.

.. list-table::
   :header-rows: 1

   * - Stream
     - Unit
   * - ``rd_map``
     - ``MapLookup`` of ``lpn + i``, ``ctx`` = {tag, i} in bits 12:0
   * - ``trim_map``
     - ``MapUpdate`` of ``lpn + i`` to ``MapUnmapped``, ``ctx`` = {tag, i}
   * - ``wr_unit``
     - ``lpn + i``, ``seq + i``, handle of unit i, tag, i, and ``cold`` when
       the length is at least ``cfg_i.cold_length``
   * - ``fence``
     - The flush's tag

Sequence numbers are taken in the insertion stage, in acceptance order. A
write of n units takes the counter's value s and moves it to s + n, and unit
i gets s + i. The counter resets to 1, and ``seq_load_valid_i`` loads it
while no write is in the pipeline. ``seq_next_o`` shows its value.

Write handles arrive in acceptance order and unit order. The insertion
stage pushes every write that was not aborted onto a pairing queue of
{tag, length}, and each handle is written at the head's tag and the next
index. When a command's last handle is in, its entry is marked complete for
handles one cycle later. The head of the pairing queue is held in a
register, so ``whandle_ready_o`` rises two cycles after the push at the
earliest. The queue sits in a RAM behind its prefetch queue, as described
under Storage.

Completion
----------

Unit completions come from ``unit_done`` (reads), ``wr_rsp`` (writes) and
``trim_rsp`` (trims), and are counted per tag. A flush is done when
``fence_done`` returns its tag. All completion ports are always ready after
reset. For a read we keep the worst status so far and the lowest unit index
that has it, and with them the die, superblock and page where that unit was
read (``place`` of ``unit_done``, 0 for a unit that did not reach flash).
The completion queue carries that place beside the host completion on
``host_cpl_place_o``, for the error handler's kind 5 record. A read unit can also complete with ``UnitInternalError``, and a
write or trim result can come back with ``failed`` set, when its map entry
could not be read after a fatal AXI error. The core also answers a write
unit with ``failed`` set when it finds no free superblock after a fatal
error (see the allocator's document). A flush whose ``fence_done`` comes with
``fence_done_lost_i`` covers a unit that was dropped after the fatal error,
and completes with internal error. Internal error ranks above every other
status.

.. list-table::
   :header-rows: 1

   * - Command
     - Status
     - LPN
   * - Read, write or trim with a unit whose map entry failed
     - ``CplInternalError``
     - Lowest such LPN
   * - Flush over a unit dropped after the fatal error
     - ``CplInternalError``
     - First LPN
   * - Read with an uncorrectable unit and none failed
     - ``CplUncorrectable``
     - Lowest uncorrectable LPN
   * - Read with an unmapped unit and none uncorrectable
     - ``CplUnmapped``
     - Lowest unmapped LPN
   * - Other reads, writes, trims, flushes
     - ``CplOk``
     - First LPN
   * - Length 0 or above 32, or a range past the last logical unit
     - ``CplAborted``
     - First LPN

The entry retires in the cycle after its last unit completion is taken.
Its broadcast passes three cycles later at the earliest, and up to about 256
cycles later when every tag retires at once. The broadcast releases the
completion, and the tag stays busy until the completion handshake. Every bank of 64 tags picks round-robin from its part of the pending
vector into a slot of its own, loaded with the tag's status, worst unit
and first LPN from the bank. The four slots take turns into a queue of
four, and the LPN is formed on the way in. A released completion reaches
the queue's output three cycles after the broadcast, as before, and the
order of completions is free. An aborted
command never enters the table. It is released straight from the insertion
stage and takes no handles.

``idle_o`` is high when no tag is busy, that is, no command is in the table
and no completion is pending.

Reset
-----

Reset drops every command. All control state, including the wait counts,
the retire flags and the bank enables, is reset. The LPN ranges, the first
LPN and length in the tag banks, the handle banks, the pairing RAM and the
sequence RAM are not cleared, because a word is always written before it is
read. Every input stream's ready is low in reset and in the
first cycle after it.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Checks
   * - ``aqf_intake``
     - Output handshakes hold, control outputs known, accepted command
       known, no sequence load with a write in the insertion stage
   * - ``aqf_hazard``
     - Insertion only into a free tag, dispatch only of eligible entries,
       retire only of dispatched entries and once, a count never counts
       down from zero, a dispatched entry has a count of zero, a count is
       loaded only into an entry waiting for it, a broadcast comes only from
       a dispatched entry at count zero, handle events only for writes
   * - ``aqf_hazard_count``
     - A vector never names its own tag, the corrected count stays in range
       and matches the bits left in the vector
   * - ``aqf_intake_write``
     - No push into a full output or pairing queue, one access per bank a
       cycle, a handle held off at most one cycle, known handles and bank
       enables, bank shape
   * - ``aqf_intake_pairing``
     - No push into a full queue or a full prefetch queue, one source into
       the prefetch queue a cycle, the RAM count in range
   * - ``aqf_intake_bank``
     - A read result never meets the insert of its own tag, group shape
   * - ``aqf_intake_queue``
     - Pop only of a valid head, a filled group queue is always offered
   * - ``aqf_intake_done``
     - No tag accepted while busy, every unit completion matches a command
       of that type in the table with units left, a completion is released
       once and only for a tag out of the table, a slot holds a busy tag
       that is out of the table and no longer pending

Unit testbench
--------------

The testbench (``dv/unit/intake``) plays the host, the buffer manager, the
map engine, the allocator and the read router, with random delays and
backpressure on every stream. Its model accepts commands in handshake order,
works out aborts, sequence numbers and handle pairing from the command
stream, and keeps a table of commands whose last unit response has not been
delivered. It checks:

* that no command shows its first unit while an older conflicting command is
  in the model's table, and that no write shows one before all its handles
  were delivered,
* every unit's LPN, context, op, sequence number, handle and cold flag, and
  that each unit is issued once,
* the status and LPN of every completion, and that it comes after the last
  unit response,
* ``idle_o``, ``seq_next_o`` and output stability while a stream is stalled,
* that every command finishes, so a count that never reaches zero fails the
  drain of its phase.

It also reads two internal values for coverage only (the number of retires
waiting for broadcast and the largest count loaded), and the backlog test
fails if its queue never held eight retires.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``unit_intake_directed``
     - Read latency on an idle table, basic mix, later commands passing a
       blocked write, type queues under backpressure, trim and flush
       barriers, entry freed before the host takes the completion, read
       statuses (internal error in a read, a write, a trim and a flush
       among them),
       aborts, sequence load with the port closed, conflicting
       commands of every type pair one a cycle, one entry waiting on several
       that retire out of order, 48 retires at once with a tag reused for a
       conflicting write in the cycle its completion is taken and a read of
       that LPN in the next cycle, a write held while 600 later commands
       pass, reset in traffic with a command in the first open cycle
   * - ``unit_intake_random``
     - Random mixes on 64 and 16 LPNs with lengths 1 to 32, aborts, random
       unit statuses (failed map updates of writes and trims and flushes
       over a lost unit included), varying backpressure and delays, all 256 tags in
       flight, two resets in traffic and a sequence load after one of them

Run them with ``make test-unit-intake``.

Measured results
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Budget
     - Measured
   * - Unblocked read, host handshake to ``rd_map_valid_o``
     - 4 cycles (intake 1, compare 2, dispatch 1)
     - 4 cycles
   * - Hazard table flops at 256 tags
     - At most 24,000
     - 20,762
   * - Macros in the intake
     - At most 8
     - 8
   * - Macro input nets not from a flop, ``aqf_intake`` synthesized alone
       at full size
     - 0
     - 0

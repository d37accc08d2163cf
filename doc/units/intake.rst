Intake and hazard table
=======================

The intake (``aqf_intake``) takes host commands, gives write units their
sequence numbers, pairs write handles with their units, and holds every
command in the hazard table until no older conflicting command remains. It
then splits each command into units for the map engine, the allocator or the
fence, counts the units back as they finish, and sends one host completion
per command.

The design is split over four files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``aqf_intake``
     - Intake stage, sequence counter, handle pairing, per-type queues and
       unit splitting, unit counting and the completion queue
   * - ``aqf_hazard``
     - The 256-entry hazard table and its two-stage range compare
   * - ``aqf_intake_split``
     - Splitting of queued reads and trims into map requests
   * - ``aqf_intake_pick``
     - Round-robin pick of one tag out of 256, used by dispatch and
       completion

Pipeline
--------

A command goes through four stages before its first unit is shown.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - Intake
     - Handshake on the host port, last LPN computed (``lpn + length - 1``)
   * - 1
     - Compare 1
     - Abort check, range compare against every valid entry and against the
       command in compare 2
   * - 2
     - Compare 2
     - Dependency row written, sequence number taken, handle pairing queued,
       per-tag state initialized
   * - 3
     - Dispatch
     - Eligible entries picked per type into the type queues
   * - 4
     - Unit out
     - First unit valid on ``rd_map``, ``trim_map`` or ``fence``

A write unit leaves one cycle later than a read unit, because its handle and
sequence base are read from RAM on the way out. The host port never stalls on
the pipeline, so ``host_cmd_ready_o`` is simply ``host_open_i`` once reset has
ended (one cycle after the release of ``rst_ni``).

Hazard table
------------

The table has one entry per tag with its type, its first and last LPN and a
256-bit dependency row. Two commands conflict when their ranges overlap and
at least one of them is not a read, so trims and flushes act as barriers on
their range. When a command reaches compare 1 we compare its range against
every valid entry, and the conflicting ones become its dependency row in
compare 2. Everything in the table at that point is older, so the row holds
exactly the older conflicting commands and the entry's age is implicit in it.

An entry is eligible once its row is empty, it has not been dispatched and,
for a write, every handle is in. When an entry retires, its column is
cleared in every row. Dispatch only looks at the table's own state, so a
blocked entry never delays a later one that does not depend on it.

Two races are closed in the compare pipeline:

* The command in compare 2 is not yet in the table when the next command is
  in compare 1. Compare 1 therefore also compares against the compare 2
  command directly.
* An entry may retire while a command is between the stages. Its column clear
  has then missed the new row, so compare 2 masks the row with the entries
  that are still valid and not retiring in that cycle.

For example, a write of LPNs 0 to 3 waiting for handles, a read of LPNs 3 to
5 and a read of LPNs 5 and 6 give rows of {}, {write} and {} in that order.
The second read dispatches four cycles after it was accepted, while the first
read waits for the write to complete.

Dispatch and units
------------------

Each type (read, write, trim, flush) has its own round-robin pick over the
eligible entries and its own queue of two commands, so a write stalled by
pacing never holds back a read. A pick is made only while the type's queue
has room, and the entry stays eligible in the table until then. Every
stream sends one unit a cycle.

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

Sequence numbers are taken in compare 2, in acceptance order. A write of n
units takes the counter's value s and moves it to s + n, and unit i gets
s + i. The counter resets to 1, and ``seq_load_valid_i`` loads it while no
write is in the pipeline. ``seq_next_o`` shows its value.

Write handles arrive in acceptance order and unit order. Compare 2 pushes
every write that was not aborted onto a pairing queue of {tag, length}, and
each handle is written into the handle RAM (8,192 x 16, one word per
{tag, unit index}) at the head's tag and the next index. When a command's
last handle is in, its entry is marked complete for handles. The head of
the pairing queue is held in a register, so ``whandle_ready_o`` rises two
cycles after the push at the earliest, and the entry is marked complete for
handles one cycle after its last handle. The per-tag sequence base sits in a
256 x 48 RAM.

Completion
----------

Unit completions come from ``unit_done`` (reads), ``wr_rsp`` (writes) and
``trim_rsp`` (trims), and are counted per tag. A flush is done when
``fence_done`` returns its tag. All completion ports are always ready after
reset. For a read we keep the worst status so far and the lowest unit index
that has it.

.. list-table::
   :header-rows: 1

   * - Command
     - Status
     - LPN
   * - Read with an uncorrectable unit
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

The entry leaves the table in the cycle after its last unit completion is
taken, whether or not the host has taken the completion. The tag stays busy
until the completion handshake, because the host does not reuse it before
then. Completions are picked round-robin from a per-tag pending vector into a
queue of four, so their order is free. An aborted command goes straight from
compare 2 to the pending vector and takes no handles.

``idle_o`` is high when no tag is busy, that is, no command is in the table
and no completion is pending.

Reset
-----

Reset drops every command. All control state, including the dependency rows,
is reset. The handle and sequence RAMs are not cleared, because a word is
always written before it is read. Every input stream's ready is low in reset
and in the first cycle after it.

Assertions
----------

The unit checks its output handshakes, that no tag is accepted while busy,
that every unit completion matches a command of that type in the table, that
a dependency row only names valid entries and never itself, that only
eligible entries are dispatched, and that its queues never overflow.

Unit testbench
--------------

The testbench (``dv/unit/intake``) plays the host, the buffer manager, the map
engine, the allocator and the read router, with random delays and
backpressure on every stream. Its model accepts commands in handshake order,
works out aborts, sequence numbers and handle pairing from the command stream,
and keeps a table of commands whose last unit response has not been
delivered. It checks:

* that no command shows its first unit while an older conflicting command is
  in the model's table, and that no write shows one before all its handles
  were delivered,
* every unit's LPN, context, op, sequence number, handle and cold flag, and
  that each unit is issued once,
* the status and LPN of every completion, and that it comes after the last
  unit response,
* ``idle_o``, ``seq_next_o`` and output stability while a stream is stalled.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``unit_intake_directed``
     - Read latency on an idle table, basic mix, later commands passing a
       blocked write, type queues under backpressure, trim and flush
       barriers, entry freed before the host takes the completion, read
       statuses, aborts, sequence load with the port closed, reset in
       traffic with a command in the first open cycle
   * - ``unit_intake_random``
     - Random mixes on 64 and 16 LPNs with lengths 1 to 32, aborts, random
       unit statuses, varying backpressure and delays, all 256 tags in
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
     - 4 cycles, at most 5
     - 4 cycles

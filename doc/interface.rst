Aqueduct-FTL interface specification
====================================

Aqueduct-FTL sits between the controller's NVMe front end and its flash
channel sequencers. The front end hands it unit commands and buffer handles,
the sequencers execute the NAND operations it issues, and firmware sets it up
through APB registers. Variant /D keeps the page map in controller DRAM
behind an AXI4 master, variant /C keeps it in NAND. This document gives what
can be seen at the ports of the top modules ``aqf_ftl_d`` and ``aqf_ftl_c``,
fully enough to build a testbench and a reference model from. Internal
streams are described in the unit documents under ``doc/units``.

Every port is synchronous to ``clk_i``. Every stream uses a valid/ready
handshake: a transfer happens on a rising edge where both are high, valid
never waits for ready, and a raised valid holds with stable data until the
transfer. The block keeps this rule on its outputs and expects it on its
inputs.

Geometry and addresses
----------------------

The geometry is fixed at build time by the defines read in ``aqf_pkg``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - /D full size
     - /C full size
     - Small test build
     - Performance test build
     - Write-amplification test build
   * - Channels x dies per channel
     - 16 x 4
     - 8 x 2
     - 2 x 2
     - 16 x 4
     - 2 x 2
   * - Planes per die
     - 4
     - 4
     - 2
     - 4
     - 2
   * - Pages per block (16 KiB, 4 units each)
     - 1,024
     - 1,024
     - 16
     - 16
     - 64
   * - Superblocks
     - 2,048
     - 1,024
     - 32
     - 64
     - 256
   * - PUA width
     - 31
     - 28
     - 14
     - 20
     - 19
   * - Data units per superblock
     - 1,047,552
     - 261,888
     - 480
     - 15,360
     - 2,016
   * - Logical space (LPNs)
     - 1,879,048,192
     - 234,881,024
     - 11,264 in /D, 10,240 in /C
     - 860,160
     - 458,752

The performance and write-amplification test builds are /D builds.

A 4 KiB unit on NAND is named by its physical unit address (PUA), the bit
concatenation {superblock, page, die, plane, unit}. Every field count is a
power of two. A superblock holds one block per plane on every die, and the
block number on each plane equals the superblock number. Die numbers put
consecutive dies on different channels: die ``d`` is on channel
``d mod Channels`` as die ``d / Channels`` of that channel.

Pages per block is one more than a multiple of three. Pages 0 to P-2 form
word lines of three pages, each written by one one-shot program on every good
plane of the die. Within one program, units are numbered page first, then
good plane in ascending order, then unit, so with G good planes unit ``u``
lands on page ``3w + u / (4G)``. The last page of every block holds its
summary, a list of 32-bit LPNs in page-and-unit order (entry
``page * 4 + unit``). Pad units carry LPN 0xFFFFFFFF and sequence number 0.

The logical space is 7/8 of the raw units (12.5% over-provisioning), unless
the superblocks left beside the reserve hold fewer data units. Those are
every superblock but 4 for the reserve (the reset value of ``RESERVE``), one
open superblock for each stream (3 in /D, 4 in /C) and one victim. The
logical space is then their data units, rounded down to a multiple of 1,024
(one map segment). For example, the small test build in /D keeps
32 - 4 - 3 - 1 = 24 superblocks of 480 data units, 11,520 units, so its
logical space is 11,264 LPNs. The full-size builds and the write-amplification
test build have 7/8 of raw. The small and performance test builds lose 1/16
of every block to the summary page and have the smaller figure.

A map entry is 32 bits: with bit 31 clear it holds a PUA, 0xFFFFFFFF means
unmapped and 0xFFFFFFFE means lost.
Other values with bit 31 set are reserved and read as lost.

Sequence numbers are 48 bits, one per write unit, assigned in the order the
block accepts commands. A write of n units accepted when the next number is s
takes s to s+n-1, unit i getting s+i. Relocation and re-issue keep a unit's
number. The counter resets to 1 and can be loaded through ``SEQ_NEXT``.

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk_i``
     - in
     - The core clock, 333 MHz (3.0 ns).
   * - ``rst_ni``
     - in
     - Active-low reset, asserted asynchronously, released through a
       two-stage synchronizer.

There is one clock domain, so a reset of the domain is a reset of the whole
block. Reset drops every command in flight without a completion and clears
all control state. The AXI slave shares this reset. The flash sequencers do
not, because a NAND operation in flight cannot be abandoned, and the buffer
manager and the host front end may keep running through a reset of the
block alone. The outputs ``flash_halt_o``, ``fcmd_valid_o``, ``fcmd_o``,
``buf_cmd_valid_o``, ``host_cpl_valid_o`` and ``host_cmd_ready_o`` change as
soon as ``rst_ni`` falls. While any peer keeps running, ``rst_ni`` must
therefore fall in step with ``clk_i``, meeting the block's setup and hold
time, so that a running peer never samples these outputs as they change.

After reset is released the block clears its RAM-backed tables with a sweep.
While the sweep runs, and until every flash channel has been seen idle, every
input stream other than the flash completion and buffer response ports
holds ready low and ``STATUS.READY`` reads 0. ``flash_halt_o`` is high
until every channel has been seen idle, which can be before the sweep ends,
and every flash completion is accepted and discarded while it is high. No
port takes a transfer while ``rst_ni`` is low or before the first rising
edge after the synchronizer's release. The buffer response port is ready
from the cycle after the release, and the buffer manager must not answer a
command issued before the reset.
The host command port then stays closed until firmware sets
``CTRL.ENABLE``, normally after ``CMD.FORMAT`` has finished or after it has
loaded the tables of a rebuilt drive. The synchronizer releases the block's
reset on the second rising edge of ``clk_i`` after ``rst_ni`` rises, and APB
is served from the next cycle.

Host command port
-----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``host_cmd_valid_i``
     - in
     - 1
     - Command valid
   * - ``host_cmd_ready_o``
     - out
     - 1
     - Command accepted
   * - ``host_cmd_i.op``
     - in
     - 2
     - 0 read, 1 write, 2 trim, 3 flush
   * - ``host_cmd_i.tag``
     - in
     - 8
     - Command tag, unique among commands in flight
   * - ``host_cmd_i.lpn``
     - in
     - 32
     - First LPN
   * - ``host_cmd_i.length``
     - in
     - 6
     - Number of units, 1 to 32

A command covers LPNs ``lpn`` to ``lpn + length - 1``. The host must not
reuse a tag before it has received that tag's completion. A command whose
length is 0 or above 32, or whose range passes the last logical unit,
completes with status aborted and has no other effect. It takes no write
handles.

Ordering. Two commands conflict when their ranges overlap and at least one of
them is not a read, so trims and flushes are barriers on their range. An
aborted command conflicts with nothing. A command takes effect after every
older conflicting command has finished inside the block (a write when its
map updates have taken effect), where older means accepted earlier. The order of non-conflicting commands is
free, and a command blocked behind an older one never holds back a later
command that does not conflict with it. Completions may return in any order.

* A read returns, for each unit, the data of the newest completed write or
  trim to that LPN accepted before the read, or zeros if there is none.
* A write completes when every unit has a PUA and its map entry points there.
  Its data stays in its buffer handle until the program passes, and reads in
  the meantime are served from the handle.
* A trim sets each LPN of its range unmapped.
* A flush completes after every older overlapping command has finished
  inside the block (a read once all its data is in the host buffer), though
  their completions may reach the port after its own, and after every host
  data program issued before it has passed on NAND. Partly filled
  host programs are padded and issued for it. Writes that completed before
  the flush was accepted are therefore durable when it completes. Summary
  programs are not waited for, and a write that had not completed when the
  flush was accepted is covered only if it overlaps the flush.

Host completion port
--------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``host_cpl_valid_o``
     - out
     - 1
     - Completion valid
   * - ``host_cpl_ready_i``
     - in
     - 1
     - Completion taken
   * - ``host_cpl_o.tag``
     - out
     - 8
     - Tag of the command
   * - ``host_cpl_o.status``
     - out
     - 3
     - 0 ok, 1 unmapped data, 2 uncorrectable, 3 aborted, 4 internal error
   * - ``host_cpl_o.lpn``
     - out
     - 32
     - LPN that the status refers to

Exactly one completion is sent for each accepted command. For a read the
status is uncorrectable if any unit was uncorrectable or lost, with ``lpn``
the lowest such LPN; otherwise unmapped data if any unit was unmapped (its
data was delivered as zeros), with ``lpn`` the lowest unmapped LPN; otherwise
ok with ``lpn`` the command's first LPN. Writes, trims and flushes complete
ok, and aborted commands aborted, with the command's first LPN. A completion
is sent only after every unit's data has been delivered to the host's read
buffer. No data is delivered for a unit that is uncorrectable or lost.

Internal error is the status of a command that needs a map entry the block
could not read or write after a fatal AXI error, of a write with a unit that
found no free superblock after it, or of a flush that covers a unit dropped
after it (see "AXI4 master (/D)"). It takes precedence over every other
status, and ``lpn`` is the lowest LPN of the command whose map entry could
not be read or written or whose unit was not placed, or a flush's first LPN.
No data is delivered for such a unit. Internal error never occurs in /C.

Buffer ports
------------

The controller's buffer manager holds the data. The block never moves data
itself except through the buffer command stream, and it names data by 16-bit
handles.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``buf_whandle_valid_i``, ``buf_whandle_ready_o``, ``buf_whandle_i``
     - in, out, in
     - 16
     - Write handles, one per write unit
   * - ``buf_alloc_valid_i``, ``buf_alloc_ready_o``, ``buf_alloc_handle_i``
     - in, out, in
     - 16
     - Owned handles offered by the buffer manager
   * - ``buf_cmd_valid_o``, ``buf_cmd_ready_i``, ``buf_cmd_o``
     - out, in, out
     - see below
     - Buffer commands, executed in order
   * - ``buf_rsp_valid_i``, ``buf_rsp_ready_o``, ``buf_rsp_i``
     - in, out, in
     - see below
     - Buffer responses, in command order

Write handles arrive in command acceptance order, and within a command in
unit order. The buffer manager must have at least 32 write handles. The block takes exactly ``length`` handles for each accepted
write and none for other commands. It may accept a write command before all
its handles have arrived, and a handle may be offered before its command is
accepted, in which case it waits until that command has been accepted.

Owned handles are buffer handles the block takes for its own use
(summaries, GC relocation, /C map segments). They come from an owned pool of
the buffer manager that host write data can never take: the buffer manager
never offers a pool handle on ``buf_whandle_*``, and a released owned handle
goes back to the pool. The buffer manager offers a pool handle on
``buf_alloc_*`` whenever it has one. The block keeps a small stock of owned
handles between uses, and it releases an owned handle only when it has
finished with it, so owned handles are not all back at the end of a test. A
reset abandons every handle the block holds, and the buffer manager reclaims
them when it resets the block.

The owned pool must hold at least ``OwnedHandles`` handles, the sum of the
shares below. ``UnitsPerProgram`` is ``12 * Planes`` (three pages of four
units on every plane) and ``SummaryHandles`` is the number of 4 KiB units in
a block's summary page in use (``ceil(4 * (PagesPerBlock - 1) / 1024)``).

.. list-table::
   :header-rows: 1

   * - Share
     - Handles
   * - Allocator summaries, two superblocks per stream
     - ``2 * Streams * Dies * Planes * SummaryHandles``
   * - GC summary reads, one summary unit per die and at least 4
     - ``max(4, Dies)``
   * - GC data, the 64 relocation slots, the GC program filling and two
       queued GC programs per die
     - ``64 + (2 * Dies + 1) * UnitsPerProgram``
   * - /C map segment loads, one per segment cache line
     - ``SegmentSets * SegmentWays``
   * - /C map write-backs, four page contexts of four segments, the map
       program filling and two queued map programs per die
     - ``16 + (2 * Dies + 1) * UnitsPerProgram``
   * - /C map engine stock
     - 2
   * - /C GC summary reads of map victims
     - 4

.. list-table::
   :header-rows: 1

   * - Geometry
     - Allocator summaries
     - GC summary reads
     - GC data
     - ``OwnedHandles``
   * - /D full size (64 dies, 4 planes, 1,024 pages)
     - 6,144
     - 64
     - 6,256
     - 12,464
   * - Small test geometry (4 dies, 2 planes, 16 pages)
     - 48
     - 4
     - 280
     - 332
   * - Top-level performance geometry (64 dies, 4 planes, 16 pages)
     - 1,536
     - 64
     - 6,256
     - 7,856

``Streams`` is 3 in /D and 4 in /C, where the map stream also keeps
summaries. In /C the three map shares and the map victims' summary reads
are added to the sum.

.. list-table::
   :header-rows: 1

   * - Geometry
     - Allocator summaries
     - GC summary reads, data and map victims
     - GC data
     - Map loads, write-backs and stock
     - ``OwnedHandles``
   * - /C full size (16 dies, 4 planes, 1,024 pages, 8 x 4 segments)
     - 2,048
     - 16 + 4
     - 1,648
     - 32 + 1,600 + 2
     - 5,350
   * - /C small test build (4 dies, 2 planes, 16 pages, 2 x 2 segments)
     - 64
     - 4 + 4
     - 280
     - 4 + 232 + 2
     - 590

The block counts the owned handles it holds for each share and stops asking
for one whose count has reached its share, so a full share only ever waits
for its own handles to come back. Write handles are a separate matter: the
host may queue writes until every write handle is taken, and GC still gets
the owned handles it needs to earn the credit that lets those writes go.

.. list-table::
   :header-rows: 1

   * - ``buf_cmd_o`` field
     - Width
     - Use
   * - ``op``
     - 3
     - 0 release, 1 copy, 2 zero, 3 write, 4 read
   * - ``handle``
     - 16
     - Handle operated on (release, copy, write, read)
   * - ``dest``
     - 13
     - Host read unit {tag, unit index} (copy, zero)
   * - ``word``
     - 7
     - 32-byte word within the 4 KiB unit (write, read)
   * - ``mask``
     - 32
     - Byte enables of the word (write)
   * - ``data``
     - 256
     - Write data (write)
   * - ``ctx``
     - 8
     - Returned with the response (read)

Release returns a handle to the buffer manager. Every write handle and every
owned handle is released exactly once, after the program that holds its data
has passed (or, for an owned handle used for reading, when the block is done
with it). After a program fail, passed means passed on that handle's plane. The pad handle (``PAD_HANDLE``) is never released. Copy delivers
the 4 KiB of a handle to host read unit ``dest``. Zero delivers zeros to
``dest``. Write stores the masked bytes of ``data`` into word ``word`` of the
handle. Read returns word ``word`` of the handle.

The buffer manager executes commands in order. A copy from a handle always
appears in the stream before that handle's release, so a handle is never
freed under a copy. Copy and zero are answered with a response carrying
``op`` and ``dest`` once the data is in the host buffer; read is answered
with ``op``, ``data`` and ``ctx``. Release and write have no response.
Responses come in command order.

Flash channel ports
-------------------

Each channel has one command stream, one completion stream and an idle
signal.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - ``fcmd_valid_o[c]``, ``fcmd_ready_i[c]``, ``fcmd_o[c]``
     - out, in, out
     - Command beats of channel c
   * - ``fcpl_valid_i[c]``, ``fcpl_ready_o[c]``, ``fcpl_i[c]``
     - in, out, in
     - Completions of channel c
   * - ``fch_idle_i[c]``
     - in
     - Channel c has no operation in flight, no suspended operation and no
       completion waiting to be taken
   * - ``flash_halt_o``
     - out
     - The block is in reset or draining; see below

A command is a header beat (``fcmd_o.header`` = 1, fields in ``fcmd_o.hdr``)
followed by exactly ``count`` unit beats (``header`` = 0, fields in
``fcmd_o.unit``). No beat of another command comes in between.

.. list-table::
   :header-rows: 1

   * - Header field
     - Description
   * - ``op``
     - 0 read, 1 program, 2 erase, 3 suspend, 4 resume
   * - ``die``
     - Die within the channel
   * - ``planes``
     - Plane mask
   * - ``block``
     - Block number (equal to the superblock number)
   * - ``page``, ``unit``
     - First page and unit
   * - ``count``
     - Number of unit beats that follow
   * - ``cmd_id``
     - Command id, returned in the completion

.. list-table::
   :header-rows: 1

   * - Unit field
     - Description
   * - ``to_host``
     - Read data goes to a host read unit rather than a handle
   * - ``handle``
     - Data handle, or the host destination {tag, unit index} when
       ``to_host`` is set
   * - ``lpn``, ``seq``
     - Spare contents to program (program only)

The operations are:

* Read: one unit. ``planes`` is one-hot, ``page`` and ``unit`` name the unit
  and ``count`` is 1. The unit beat names where the data goes. The completion
  carries the unit's spare LPN and sequence number.
* Program: either a word line, with ``page`` = 3w, ``count`` = 12 x good
  planes and unit beats in the order of the one-shot layout above, or a
  summary page, with ``page`` = pages per block - 1 and ``count`` = 4 x good
  planes. Each unit beat gives the handle to program and the spare contents.
  Pages of a block are programmed in ascending order, each once.
* Erase: every plane in ``planes`` of the block. ``count`` is 0.
* Suspend and resume: ``count`` is 0 and ``cmd_id`` names the program or
  erase to suspend or resume.

The block issues at most one read, program or erase at a time to a die, and
waits for its completion before the next, except that it may issue reads to a
die whose program or erase it has suspended. It suspends an operation at most
4 times. It never sends a resume while a read it issued to the suspended die
has not completed.

.. list-table::
   :header-rows: 1

   * - Completion field
     - Description
   * - ``die``, ``cmd_id``
     - Die within the channel and command id of the operation
   * - ``status``
     - 0 pass, 1 program fail, 2 erase fail, 3 uncorrectable, 4 suspended,
       5 resumed
   * - ``fail_planes``
     - Failed planes of a program or erase fail
   * - ``lpn``, ``seq``
     - Spare contents of a read unit

Every read, program and erase gets one completion with its final status.
Suspend and resume are acknowledged with status suspended and resumed. A
suspend that reaches a die whose operation has already ended is dropped
without an answer, and the operation's completion is then its only answer.
Each die's completions come back in the order its operations end.

Reset and the sequencers. ``flash_halt_o`` is high from reset until the
block has seen every ``fch_idle_i`` high together, which can be before the
sweep ends. While it is high a sequencer must drop any partly received command, resume every
suspended operation and let it finish, and report idle only when no
operation is in flight. From the cycle after the reset release the block
accepts and discards completions during that time, and it issues no
command. A completion offered in reset waits. This keeps a completion of an operation
issued before reset from being matched to a new command with the same id.

AXI4 master (/D)
----------------

The map lives in DRAM at ``MAP_BASE``: the entry of LPN ``n`` is the 32-bit
word at ``MAP_BASE + 4n``, little-endian. The block reads and writes whole
32-byte lines of 8 entries, each as one beat of 256 bits (``axlen`` 0,
``axsize`` 5, ``axburst`` INCR, ``wstrb`` all ones). IDs are 5 bits. Reads
use the miss slot as ID, writes the write-back buffer entry.

The block never has two writes to one line outstanding, because AXI does not
order writes with different IDs, and it never reads a line whose write it has
not seen acknowledged. Firmware fills the map region with 0xFFFFFFFF before
a format, or with a rebuilt map before enabling the host port.

Error responses. An R or B response other than OKAY (SLVERR or DECERR) is
an error response. Each one adds a record to the error log, of kind 6 (map
DRAM read error) for R and kind 7 (map DRAM write error) for B. The
record's LPN is the first LPN of the 32-byte line (the line address minus
``MAP_BASE``, divided by 4) and its other fields are 0. Data of a failed
read is dropped.

A request, that is a read of a line or a write-back of a line, counts its
error responses. The block sends it again while that count is at most
``AXI_RETRY_LIMIT``, and the error response that takes the count above the
limit is fatal. The fatal response adds one more record, of kind 8 (map
DRAM fatal error), with the same LPN. An OKAY response ends the request and
its count. For example, with the reset value 8 a read answered SLVERR
eight times and then OKAY leaves eight records of kind 6 and is otherwise
invisible, while a ninth SLVERR would have been fatal and left a ninth
record of kind 6 and one of kind 8. With the limit 0 the first error
response is fatal.

While the count stays within the limit the error is transient, and the host
does not see it: every map operation waiting on the line waits for the
retry, every command completes with its normal status and data, and only
the error log shows what happened. Operations on other lines go on
meanwhile.

A line has at most one write-back in flight until that write is answered
OKAY. A failed write counts as not acknowledged, so the line is not read
from DRAM before its OKAY (a miss on it is served from the write-back
buffer). A retried write sends the line's newest data. If the line left the
cache again after the first send, the retry carries that newer copy, with
every update made since, and the older copy is dropped. An update made
while the line is back in the cache goes out with the line's next
write-back, after the OKAY. A retried write therefore never lands after a
newer one, and DRAM ends with the newest line.

Fatal error. At the fatal response the block does the following:

* Every host command waiting on the failed read completes with status
  internal error, with ``lpn`` as given under "Host completion port".
* A host write whose map update waits on the failed line also completes
  with internal error. Its data may or may not be on NAND, and reads of its
  LPNs after the fatal error are not defined.
* GC operations waiting on the failed read drop their victim. GC takes no
  new victim and never erases the one it holds, which keeps its valid
  count and reads state 3 (victim) through ``TBL_*``.
* A failing write-back keeps its line dirty and pinned. The copy stays in
  the write-back buffer and is never evicted or dropped, a miss on the line
  is served from it, and it is not sent again.
* ``IRQ_STATUS`` bit 4 (fatal error) is set, and ``STATUS.FATAL`` reads 1
  until reset.
* The host command port closes (``host_cmd_ready_o`` low and
  ``STATUS.HOST_OPEN`` 0) until the next reset, whatever ``CTRL.ENABLE``
  says.
* GC takes no new victim and the credit pacing is cleared, so writes
  already accepted are not held by pacing.
* The host streams may also take the superblocks of the reserve, because GC
  will never free one again.

Commands already accepted that need no failed line complete afterwards with
their normal status, except the writes that find no free superblock (below).
A later map operation that misses on a line whose read has failed completes
its command with internal error instead of sending the read again. Other map
operations on a failed line (GC checks and swaps, the compare-and-swaps of a
re-issue after a program fail and ``MAP_*`` accesses) are not applied, so a
``MAP_*`` access leaves 0xFFFFFFFE in ``MAP_DATA`` with ``APPLIED`` 0. Every
accepted command gets its completion and no read returns wrong data. A
request on another line can fail later as well, each with its own count and
its own record of kind 8. Only a reset recovers the block. A quiesce or a
format needs every dirty line written back and never finishes while a failed
copy is pinned, and a quiesce also needs GC without a victim, so it never
finishes while GC holds the victim it kept at the fatal error.

Writes accepted before or at the fatal error are placed while free
superblocks last. A host write unit whose stream needs a new superblock when
none is free is not placed. Its buffer handle is released as for a completed
write, and its command completes with internal error. Such a write may have
some or none of its units on NAND, and reads of its LPNs are not defined.
For example, if only the 4 superblocks of the reserve are free at the fatal
error and far more write units wait than fit in them, the host streams fill
those 4 superblocks, each write whose units all went in completes ok, and
every other write completes with internal error.

The GC stream follows the same rule after the fatal error. Once it needs a
new superblock and none is free, it asks for none, and a request it made
before the fatal error that is still waiting is withdrawn. Its units are
then not placed:

* A unit that GC relocates from its victim or from a scrub stays at its old
  PUA, and GC releases its buffer handle. The victim is never erased after
  the fatal error, so the map entry stays good.
* A unit re-issued after a program fail (or taken over from a program on the
  failed block) has its map entry swapped from the failed PUA to lost, as
  for a GC unit whose read failed, unless a host write or trim has changed
  the entry since. Later reads of that LPN complete uncorrectable. No record
  is logged for it, ``GC_LOST_UNITS`` does not count it, and its buffer
  handle is kept until reset.

A flush that covers such a dropped host unit completes with internal error,
because the unit's data is not on NAND. Every later flush covers the same
write, so it too completes with internal error until reset. For example, if
a host program fails on one plane after the free count has reached 0 and
the GC stream has no open superblock, the 12 units of that plane are
swapped to lost, and a flush waiting on the program completes with internal
error. A GC victim collected before the fatal error is not erased once a GC
unit has been dropped this way.

Map in NAND (/C)
----------------

``aqf_ftl_c`` has every port of ``aqf_ftl_d`` except the AXI4 master, and
the same ports behave the same way. Its map lives on NAND in translation
pages, found through an on-chip directory that firmware can reach through
the ``DIR_*`` registers. The differences that can be seen from outside are
given here.

A translation page ``t`` holds the map entries of LPNs ``t * 4096`` to
``t * 4096 + 4095``. It is stored as the four units of one NAND page on one
plane, where unit ``k`` holds segment ``k``: the 1,024 entries of LPNs
``t * 4096 + k * 1024`` onward, each a little-endian 32-bit word in LPN
order. Seen in the buffer, word ``w`` of the handle holds entries ``8w`` to
``8w + 7``, entry ``8w + j`` in bits ``32j + 31`` to ``32j``. For example,
the entry of LPN 5,002 is in page 1, unit 0, word 113, bits 95 to 64. The
directory entry of page ``t`` is the PUA of unit 0 of its latest copy, and
0xFFFFFFFF for a page never written, whose entries all read as unmapped.

Each unit of a translation page carries the spare LPN ``0x80000000 | t``
and sequence number 0. Translation pages are programmed through a fourth
open stream, the map stream, with its own open superblock. Its programs
are ordinary one-shot programs of the GC program class, padded like the
others when the pad timer expires, so a map superblock never holds host or
GC data. Its summary pages list the spare LPN of every unit, that is
``0x80000000 | t`` for a translation-page unit and 0xFFFFFFFF for a pad.

The engine reads one unit of a translation page from NAND when a map
operation misses its 4 KiB segment cache, into an owned handle, and a read
for a host read uses the host-read class. Dirty segments are written back a
whole translation page at a time, with every segment of the page that is
dirty when its write-back starts in the same program. A page's directory entry changes only
when the program holding its new copy has passed. Until then the old copy
stays valid and is still read for the segments that were not rewritten.

Quiesce in /C writes back every dirty segment, and ``STATUS.QUIESCED``
also requires that no write-back is in flight. Because a write-back
completes only when the map program holding it passes, a quiesce that
needs a write-back lasts at least ``PAD_TIMEOUT`` cycles unless the map
program fills first. Once quiesced, the directory and the translation pages
on NAND hold the whole map. ``CMD.FORMAT`` drops every cached
segment without writing it back and sets every directory entry to
unmapped, so no DRAM has to be prepared. ``MAP_BASE`` has no effect, and
the error log never holds records of kinds 6, 7 and 8. ``STREAM_UNITS[3]``
counts the translation-page units placed in the map stream.

Map superblocks are collected by GC on their own. Whenever more map
superblocks are closed than ``MAP_FOOTPRINT``, GC takes the closed map
superblock with the fewest valid translation pages (the lowest erase count
among equals) as a map victim, beside any data victim and whatever the
watermarks. It reads the victim's summaries, and every translation page
whose directory entry still points into the victim is loaded into the
segment cache and marked dirty, so that a later write-back moves it. The
victim is erased, through the read fence like any GC victim, once the
directory points to none of its pages. A translation page counts as valid
while the directory points to it, so the valid count of a map superblock, as
read through ``TBL_*``, is four units for each such page, and its state reads
6 while it is open and 7 while it is closed. Units placed in the map stream
add nothing to the pacing balance, and the map stream may take a superblock
from the reserve like the GC stream. For example, with ``MAP_FOOTPRINT`` = 3, a
fourth closed map superblock starts the collection of the emptiest one, and
collection stops when three are left. At the reset value 0 every closed map
superblock is collected.

A map program that fails costs no map entry. Each translation page on a
failed plane is written again from the same data to a new page of the map
stream, and its directory entry keeps the old copy until a program of the
page has passed. Map units carry no host LPN, so no compare-and-swap is
made for them. The failed blocks are scrubbed and retired as for a data
program, where the scrub moves every translation page that the directory
still points to in them through a write-back, as map-block GC does. A
failed summary program of the map stream is handled the same way. The log
records are those of a data program fail.

APB4 registers and interrupt
----------------------------

Firmware configures and watches the block through an APB4 slave with 12-bit
byte addresses and 32-bit data. Every register is one aligned word. Outside
reset the slave adds no wait states, so ``pready_o`` is high in every access
phase. ``pstrb_i`` and ``pprot_i`` are ignored, so a write always replaces
the whole word. ``irq_o`` is high while any interrupt status bit is set whose
mask bit is also set. The offsets and fields are also given as C macros in
``sw/aqf_regs.h``.

``pslverr_o`` is raised in the access phase of a transfer that the block
refuses. A refused write changes nothing and has no side effect, and a
refused read returns 0. The block refuses:

* any access to an offset that is not in the table below, including an
  offset that is not a multiple of 4, and in /D the three ``DIR_*`` offsets,
* a write to a read-only (RO) register,
* a write to a ``TBL_*`` register while ``TBL_CTRL.GO`` reads 1, a write to a
  ``MAP_*`` register while ``MAP_CTRL.GO`` reads 1, and in /C a write to a
  ``DIR_*`` register while ``DIR_CTRL.GO`` reads 1, each of which includes a
  second GO,
* a write of ``TBL_CTRL`` with GO set while ``TBL_INDEX`` is at or above the
  superblock count, a write of ``MAP_CTRL`` with GO set while ``MAP_LPN`` is
  at or above the logical unit count, and in /C a write of ``DIR_CTRL`` with
  GO set while ``DIR_INDEX`` is at or above the directory depth
  (2^(LPN width - 12), which is 65,536 at /C full size).

No other access is refused. In particular a write to a write-only (WO) or
write-1 (W1S, W1C) register is accepted whatever the state of the block,
and reads of every mapped register, including the window registers while
their GO reads 1, complete without an error. A WO register reads 0. A write
of a field narrower than 32 bits keeps only the field, and the other bits
read 0. The superblock counts (``GC_START``, ``GC_STOP``, ``RESERVE`` and
``MAP_FOOTPRINT``) are clamped on a write: a value above the superblock
count is stored as the superblock count. For example, writing 0xFFFF to
``GC_START`` in a build of 2,048 superblocks reads back 2,048.

In the table, "build" reset values are fixed by the build's parameters, and
"Busy" names what an access does while an operation started through the
register is still running. A register without a busy entry has no running
operation of its own. Bits not listed read 0.

.. list-table::
   :header-rows: 1
   :widths: 7 16 6 9 30 32

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
     - Side effects and busy behaviour
   * - 0x000
     - ``ID``
     - RO
     - 0x41514601
     - [31:0] block identifier and version
     - None
   * - 0x004
     - ``GEOMETRY0``
     - RO
     - build
     - [7:0] channels, [15:8] dies per channel, [23:16] planes, [24] variant
       C (1 in /C, 0 in /D)
     - None
   * - 0x008
     - ``GEOMETRY1``
     - RO
     - build
     - [15:0] pages per block, [31:16] superblocks
     - None
   * - 0x00C
     - ``GEOMETRY2``
     - RO
     - build
     - [7:0] PUA width in bits
     - None
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE
     - ENABLE = 1 opens the host command port once ``STATUS.READY`` is 1,
       unless ``STATUS.FATAL`` is 1. ENABLE = 0 closes it to new commands;
       commands already accepted complete.
   * - 0x014
     - ``CMD``
     - W1S
     - 0
     - [0] FORMAT, [1] ERASE, [2] QUIESCE. FORMAT reads 1 while the format
       runs, ERASE holds the choice of the last format started, QUIESCE reads
       1 while the quiesce is requested.
     - Writing FORMAT = 1 starts a format (see "Format" below), erasing the
       free superblocks first when ERASE = 1 in the same write. Writing
       QUIESCE = 1 requests a quiesce, and the bit clears itself when
       ``STATUS.QUIESCED`` is reached. Writing 0 to a bit has no effect.
       Busy: a FORMAT write while FORMAT reads 1 is ignored, without an
       error, and ERASE keeps the running format's choice. A QUIESCE write
       while QUIESCE reads 1 has no further effect.
   * - 0x018
     - ``STATUS``
     - RO
     - 0
     - [0] READY (sweep and channel drain done), [1] FORMAT_BUSY,
       [2] QUIESCED (the quiesced state, see "Quiesce" below),
       [3] HOST_OPEN (ENABLE and READY and not FATAL), [4] FATAL (a fatal
       AXI error has occurred)
     - None. It reads 0x1 once the sweep is done and before any format,
       because reset ends the quiesced state. FATAL stays 1 until reset.
   * - 0x020
     - ``GC_START``
     - RW
     - 8
     - [15:0] free superblocks below which GC starts, clamped
     - Also the level at or below which a queued erase goes ahead of
       programs at the die scheduler
   * - 0x024
     - ``GC_STOP``
     - RW
     - 12
     - [15:0] free superblocks above which GC stops, clamped
     - None
   * - 0x028
     - ``RESERVE``
     - RW
     - 4
     - [15:0] free superblocks kept from the host streams until a fatal
       AXI error, clamped
     - None
   * - 0x02C
     - ``PAD_TIMEOUT``
     - RW
     - 4096
     - [31:0] cycles after the last unit placed in a partly filled program,
       after which it is padded
     - None
   * - 0x030
     - ``COLD_LENGTH``
     - RW
     - 8
     - [5:0] writes of this many units or more go to the cold stream
     - Each unit of a write is classed when the intake passes it to the
       allocator, so a change applies to units not yet passed on and can
       split a write in flight between the hot and cold streams
   * - 0x034
     - ``SUSPEND_HOLD``
     - RW
     - 2000
     - [15:0] cycles the host-read queue of a die must stay empty before a
       suspended operation resumes, for suspend windows 1 to 3
     - None
   * - 0x038
     - ``SUSPEND_HOLD_LAST``
     - RW
     - 8000
     - [15:0] the same for the fourth suspend window of an operation. An
       operation's windows also end once they have spent four times this
       many cycles in all with no host read queued or running
     - None
   * - 0x03C
     - ``ERASE_AGE_LIMIT``
     - RW
     - 65536
     - [31:0] cycles after which a queued erase goes ahead of programs
     - An erase that has waited more than this many cycles at its die is
       served before that die's programs
   * - 0x040
     - ``WEAR_THRESHOLD``
     - RW
     - 1024
     - [15:0] erase-count spread that triggers static wear leveling
     - Wear leveling triggers when the largest erase count of a closed
       superblock exceeds the smallest by more than this value. While it
       triggers, the next data victim GC takes is the closed superblock with
       the smallest erase count (the lowest superblock number among equals)
       instead of the greedy one, with three exceptions: the data victim
       taken before it was also a wear-leveling victim, ``FREE_COUNT`` is
       below ``RESERVE`` + 3, or that superblock is
       the greedy choice anyway, in which case it is taken as a greedy
       victim. Wear-leveling and greedy victims therefore alternate at
       most, at any free count above that band, and static wear leveling
       does not run while GC is stopped. "Pacing" below gives how a
       wear-leveling victim is paced and why the band is needed
   * - 0x044
     - ``MIN_GOOD_BLOCKS``
     - RW
     - build
     - [15:0] good blocks below which a superblock is retired whole. The
       reset value is half the blocks of a superblock (channels x dies per
       channel x planes / 2).
     - Used at a format and at every erase fail
   * - 0x048
     - ``MAP_FOOTPRINT``
     - RW
     - 0
     - [15:0] /C: closed map superblocks above which map-block GC runs,
       clamped. See "Map in NAND (/C)".
     - In /D the register is kept only for a common firmware: it stores,
       clamps and reads back a write exactly as in /C and drives nothing.
   * - 0x04C
     - ``PAD_HANDLE``
     - RW
     - 0
     - [15:0] handle programmed for pad units, never released
     - None
   * - 0x050
     - ``MAP_BASE_LO``
     - RW
     - 0
     - [31:5] map base address [31:5]. Bits [4:0] read 0, so the base is
       32-byte aligned.
     - /D: DRAM address of the map entry of LPN 0. Firmware sets it before
       the format.
   * - 0x054
     - ``MAP_BASE_HI``
     - RW
     - 0
     - [7:0] map base address [39:32]
     - As ``MAP_BASE_LO``
   * - 0x060
     - ``SEQ_NEXT_LO``
     - RW
     - 1
     - Reads the next sequence number [31:0]
     - A write loads the next sequence number with {staged
       ``SEQ_NEXT_HI``, written value}. Firmware writes it while the host
       port is closed.
   * - 0x064
     - ``SEQ_NEXT_HI``
     - RW
     - 0
     - Reads the next sequence number [47:32]
     - A write of [15:0] only stages the value for the next
       ``SEQ_NEXT_LO`` write, so it does not read back until then.
   * - 0x070
     - ``FREE_COUNT``
     - RO
     - 0
     - [15:0] free superblocks
     - None
   * - 0x074
     - ``ERASE_SPREAD``
     - RO
     - 0
     - [15:0] smallest and [31:16] largest erase count of closed superblocks
     - None
   * - 0x078
     - ``ERASE_REFUSED``
     - RO
     - 0
     - [31:0] erases refused at a non-zero valid count (must stay 0)
     - Each refusal also sets ``IRQ_STATUS`` bit 2
   * - 0x07C
     - ``MAP_SET_FULL_WAITS``
     - RO
     - 0
     - [31:0] /D: map misses that found all four ways of their set waiting
       for fills, or three for a miss of a port other than host read, which
       leaves the last idle way to host reads. Reads 0 in /C.
     - None
   * - 0x080
     - ``HOST_UNITS_LO``
     - RO
     - 0
     - Host write units placed by the allocator [31:0]
     - None
   * - 0x084
     - ``HOST_UNITS_HI``
     - RO
     - 0
     - Host write units [63:32]
     - None. The two halves are separate reads, so firmware reads HI, LO,
       HI and repeats when HI changed.
   * - 0x088
     - ``NAND_UNITS_LO``
     - RO
     - 0
     - Units of every program that passed (host, GC, pad, summary and, in
       /C, map units), counted at its completion [31:0]
     - None
   * - 0x08C
     - ``NAND_UNITS_HI``
     - RO
     - 0
     - NAND units [63:32]
     - As ``HOST_UNITS_HI``
   * - 0x090 + 4s
     - ``STREAM_UNITS[s]``
     - RO
     - 0
     - [31:0] data units placed by stream s: host hot (0), host cold (1), GC
       (2) and, in /C, map (3). Slot 3 (0x09C) reads 0 in /D. A unit written
       again after a program fail counts again here, in the stream that
       places it (GC for a data unit, map for a translation page), and not
       again in ``HOST_UNITS``.
     - None
   * - 0x0A0
     - ``GC_STATUS``
     - RO
     - 0
     - [0] GC is collecting
     - None
   * - 0x0A4
     - ``GC_VICTIM_VALID``
     - RO
     - 0
     - Pacing count V of the current data victim, latched when it is
       chosen: its live units, or for a wear-leveling victim and the data
       victim after one, the pair count described under "Pacing"
     - None
   * - 0x0A8
     - ``GC_VICTIM_UNITS``
     - RO
     - 0
     - Pacing units U of the current data victim, latched with V: its
       good data units, or for a wear-leveling victim and the data victim
       after one, the pair's units described under "Pacing"
     - None
   * - 0x0AC
     - ``GC_CREDIT_LO``
     - RO
     - 0
     - Credit balance of the pacing [31:0], two's complement
     - None. A read also captures the balance [63:32] in the same cycle for
       ``GC_CREDIT_HI``.
   * - 0x0B0
     - ``GC_LOST_UNITS``
     - RO
     - 0
     - [31:0] units that GC swapped to lost, counted when the swap takes
       effect (see "Lost GC reads" below)
     - None
   * - 0x0B4
     - ``GC_CREDIT_HI``
     - RO
     - 0
     - Credit balance [63:32] captured by the last read of ``GC_CREDIT_LO``
     - None. The balance can cross zero between two reads, so firmware
       reads LO and then HI, and the pair is one value the balance had.
   * - 0x0B8
     - ``WA_CTRL``
     - W1S
     - 0
     - Write [0] START. Reads [0] BUSY, [1] VALID, [2] SATURATED.
     - START snapshots ``NAND_UNITS`` and ``HOST_UNITS`` and starts the
       divide (see "Write amplification" below), clearing VALID and
       SATURATED. Busy: a START while BUSY reads 1 starts again from a new
       snapshot, without an error.
   * - 0x0BC
     - ``WRITE_AMP``
     - RO
     - 0
     - Write amplification of the last snapshot, unsigned 16.16 fixed point
     - Busy: reads 0 while ``WA_CTRL.VALID`` is 0, which includes the whole
       divide
   * - 0x0C0
     - ``TBL_CTRL``
     - RW
     - 0
     - [1:0] TABLE (0 valid count, 1 erase count, 2 retired bitmap, 3
       state), [4:2] WORD of the retired bitmap, [8] WRITE, [31] GO
     - Writing with GO = 1 starts one access to superblock ``TBL_INDEX``,
       and GO reads 1 until it has finished (see "Indirect access" below).
       Busy: every write to ``TBL_CTRL``, ``TBL_INDEX`` or ``TBL_DATA`` is
       refused while GO reads 1.
   * - 0x0C4
     - ``TBL_INDEX``
     - RW
     - 0
     - [31:0] superblock of the access
     - Busy: as ``TBL_CTRL``
   * - 0x0C8
     - ``TBL_DATA``
     - RW
     - 0
     - [31:0] write data, and read data once GO has cleared
     - Busy: as ``TBL_CTRL``. A read while GO reads 1 returns the value
       before the access.
   * - 0x0D0
     - ``MAP_CTRL``
     - RW
     - 0
     - [0] WRITE, [1] CAS (compare-and-swap, takes precedence over WRITE),
       [30] APPLIED, [31] GO
     - Writing with GO = 1 starts one map access to ``MAP_LPN``, and GO
       reads 1 until it has finished. APPLIED reads 1 if the last access
       wrote the entry: always for a WRITE, and for a compare-and-swap when
       the entry held ``MAP_EXPECTED``. Busy: every write to a ``MAP_*``
       register is refused while GO reads 1.
   * - 0x0D4
     - ``MAP_LPN``
     - RW
     - 0
     - [31:0] LPN of the access
     - Busy: as ``MAP_CTRL``
   * - 0x0D8
     - ``MAP_DATA``
     - RW
     - 0
     - [31:0] new entry. After the access it holds the old entry.
     - Busy: as ``MAP_CTRL``. A read while GO reads 1 returns the new entry
       written before the access.
   * - 0x0DC
     - ``MAP_EXPECTED``
     - RW
     - 0
     - [31:0] expected entry of a compare-and-swap
     - Busy: as ``MAP_CTRL``
   * - 0x0E0
     - ``DIR_CTRL``
     - RW
     - 0
     - /C only: [0] WRITE, [31] GO
     - Writing with GO = 1 starts one directory access to ``DIR_INDEX``,
       and GO reads 1 until it has finished. Busy: every write to a
       ``DIR_*`` register is refused while GO reads 1. Not mapped in /D.
   * - 0x0E4
     - ``DIR_INDEX``
     - RW
     - 0
     - /C only: [31:0] translation page of the access (LPN / 4096)
     - Busy: as ``DIR_CTRL``
   * - 0x0E8
     - ``DIR_DATA``
     - RW
     - 0
     - /C only: [31:0] the page's directory entry (the PUA of its latest
       copy). Write data, and read data once GO has cleared.
     - Busy: as ``DIR_CTRL``. A write access leaves the written value.
   * - 0x100
     - ``ERRLOG_COUNT``
     - RO
     - 0
     - [4:0] records in the error log, 0 to 16
     - None
   * - 0x104
     - ``ERRLOG_OVERFLOW``
     - RO
     - 0
     - [31:0] records lost because the log was full
     - None
   * - 0x108
     - ``ERRLOG_KIND``
     - RO
     - 0
     - Oldest record: [3:0] kind (1 program fail, 2 erase fail, 3 lost GC
       read, 5 uncorrectable host read, 6 map DRAM read error, 7 map DRAM
       write error, 8 map DRAM fatal error, other values reserved), [15:8]
       die, [23:16] planes
     - Reads 0 while the log is empty
   * - 0x10C
     - ``ERRLOG_BLOCK``
     - RO
     - 0
     - Oldest record: [15:0] superblock, [31:16] page
     - Reads 0 while the log is empty
   * - 0x110
     - ``ERRLOG_LPN``
     - RO
     - 0
     - Oldest record: LPN, 0xFFFFFFFF when not known
     - Reads 0 while the log is empty
   * - 0x114
     - ``ERRLOG_POP``
     - WO
     - 0
     - Write [0] POP
     - POP = 1 removes the oldest record. It has no effect on an empty log.
   * - 0x140
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] format done, [1] quiesce done, [2] erase refused, [3] error
       logged, [4] fatal error
     - Writing 1 to a bit clears it. An event in the same cycle as the
       clear sets the bit again (see "Interrupts" below).
   * - 0x144
     - ``IRQ_MASK``
     - RW
     - 0
     - [4:0] 1 enables the interrupt of that status bit
     - None
   * - 0x148
     - ``IRQ_TEST``
     - WO
     - 0
     - Write [4:0]
     - Writing 1 to a bit sets that status bit, as its event would. Bit 4
       sets only the status bit, and neither ``STATUS.FATAL`` nor the
       block's behaviour changes.
   * - 0x14C
     - ``AXI_RETRY_LIMIT``
     - RW
     - 8
     - [7:0] times one AXI request is sent again after error responses
     - /D: see "AXI4 master (/D)". A new value applies to the next error
       response of every request. In /C the register stores and reads back
       a write and drives nothing.

Counters. Every counter starts at 0 on reset and wraps at its width. The
unit counters follow the units with a delay of at most three cycles, so
after a quiesce, once GC has stopped and the pad timeout has passed,
``HOST_UNITS`` equals the write units the host sent and ``NAND_UNITS`` the
units of every passed program.

Lost GC reads. When a GC relocation read is uncorrectable, GC issues a
compare-and-swap of that LPN's map entry from the victim PUA to lost. Only if
the swap takes effect, that is the result's old entry is the victim PUA, is
one record of kind 3 logged with the unit's PUA and LPN and
``GC_LOST_UNITS`` incremented. If the host wrote or trimmed the LPN after
GC's check, no data was lost and nothing is logged or counted. A unit whose
summary entry and spare are both unreadable has no known LPN and is not
logged at its read. The map sweep of its victim later swaps every entry that
still points into the victim to lost, and each of those swaps that takes
effect logs one record of kind 3 with the LPN and the unit's PUA and is
counted. Every lost unit is therefore counted and logged once, at the swap
that made it lost.

GC starts collecting when the free count falls below ``GC_START`` and takes
victims one after another until the free count rises above
``GC_STOP``, finishing the victim in hand. In these watermark rules and in
the pacing below, the free count is ``FREE_COUNT`` plus the superblocks that
GC has collected and whose erase has not yet finished, so a slow erase does
not make GC take more victims. A victim counts as collected once every live
unit in it has been relocated and placed and any map sweep it needs (see
"Lost GC reads") has finished.

Pacing. While GC runs, GC and the host share the placement through a
credit balance, read in ``GC_CREDIT``. With U the value in
``GC_VICTIM_UNITS`` and V the pacing count of the victim in hand (below),
every GC unit placed (a relocated or scrubbed unit, not a pad) adds the gain
G, the larger of U - V and floor(U / 64) + 1, and every host unit placed
while the free count is below ``GC_START`` subtracts V. The balance
saturates at 64 G. Below ``GC_START`` two rules hold:

* A host write unit is placed only while the balance is not negative.
* GC starts the relocation of a live unit only while the balance, with G
  added for every relocation in flight (started and not yet ended by its
  map update, a failed read or a drop), is below 64 G. GC thus runs at most
  64 units ahead of what the host has spent.

At or above ``GC_START``, host units are not charged and GC starts no
relocation, except in the unpaced cases below. Under a steady stream of
uniform random host writes the free count therefore stays just below
``GC_START``, and GC collects up to ``GC_STOP`` only once host writes pause.
For example, with U = 480 a victim of V = 360 adds 120 per GC unit (three GC
units pay for one host unit), and one of V = 480 adds 8 (60 GC units pay for
one). The floor of G keeps host writes going at one unit per at most 64 GC
units when the victim is all or nearly all valid.

A greedy victim is the closed data superblock with the fewest live units,
then the lowest erase count, then the lowest superblock number, and it is
paced with its own live units as V and its own good data units as U. A
wear-leveling victim W is usually all valid and frees no net space, so paced
on its own it would hold the host to the floor of G for a whole superblock,
while any host unit that it lets through is space that the exact pacing
never wins back. Its cost is therefore shared with the greedy victim after
it. When W is taken, the block manager also gives the live units Vg and the
good data units Ug of the superblock that the greedy rule would have taken
instead, read at the same moment as W's own (after every change taken
before the victim request). W and the next data victim after it are both
paced with the pair counts V = ceil((Vw + Vg) / 2) and
U = floor((Uw + Ug) / 2), where Vw and Uw are W's own. The greedy choice of that moment stays
closed and its live units only fall, so the victim after W has at most Vg
live units. For example, with every block good (U = 480), a wear-leveling
victim of 480 live units taken while the greedy choice has 360 is paced
with V = 420 and G = 60, and so is the greedy victim of 360 after it. The
host places one unit per seven GC units during the two instead of one per
three, 120 units in all, which is the net space that they free.

The pair gives the host no more than the two victims free, with two
limits. Where the victim after W is not the greedy choice of W's moment and
has fewer good units, the host gets up to the difference more. Where G is at
its floor, with Vg near U, the host gets up to 2 (floor(U / 64) + 1) units
more. A pending pair is cleared by a reset and by a format, and is kept
across a GC stop and a quiesce.

While W is collected, the GC stream and both host streams can each open a
superblock before W's erase returns one, so W is never taken within three
superblocks of the reserve. A host stream would otherwise wait at the
reserve for W, which frees nothing. The /C map stream can open one as well,
but it is not allowed for, because with the reset watermarks (``GC_START``
8, ``RESERVE`` 4) the pacing holds the free count at ``GC_START`` - 1, which
is exactly ``RESERVE`` + 3, and a band one higher would keep wear leveling
from running in /C while the host writes.

A host unit is charged in the cycle it is placed, and GC units are added a
few cycles after they are placed, which can only hold the host a little
longer. The balance carries over from one victim to the next, so a unit
placed between two victims, or in the few cycles after the next victim is
taken and before its V and G take effect, costs the V of the earlier one.
When the next
victim is taken, a balance below its -V is raised to -V and one above its
64 G is lowered to 64 G. The balance thus stays between -V and 64 G of the
victim in hand. It is cleared whenever pacing is not in force, while the
victim in hand is in its map sweep (see "Lost GC reads"), and while GC holds
no victim and can take none (a quiesce is requested or in force, or no
superblock is closed), so the host is never held by a balance that no GC
unit can raise.

GC relocates without pacing while it finishes a victim after it has stopped,
while a quiesce is requested or in force, while ``FREE_COUNT`` is at or below
``RESERVE`` + 1, and once 255 cycles have passed with no host write unit
waiting for placement. The units it relocates then still add G up to the
saturation. Near the reserve GC is thus never held back by the pacing, but
the balance still pays the host for every GC unit, so space that the exact
pacing loses, such as pads, scrub units and map units (/C), is not won back
while host writes go on.
Scrubs, map victims (/C) and units whose summary entry was unreadable are
never paced.

The reference model of write amplification places one unit at a time with
the same watermarks and rules, choosing its own greedy victims, without the
lead and without the unpaced cases. While GC runs and the free count is
below ``GC_START``, it places a GC unit while the balance is negative and a
host unit otherwise. At or above ``GC_START`` it places host units only. A
victim is collected, and its superblock is free, once its last live unit is
placed, and a summary page per block is counted when its superblock closes.
The model has no wear leveling, so every victim in it is greedy and paced
with its own V. The write-amplification target compares the block with that
model under uniform random single-unit writes, with ``WEAR_THRESHOLD`` above
any erase spread that the run reaches.

Write amplification. Writing ``WA_CTRL.START`` copies ``NAND_UNITS`` (N) and
``HOST_UNITS`` (H) and starts a restoring divide that yields one quotient
bit every two cycles, so ``WA_CTRL.BUSY`` reads 1 for 160 cycles. The result
is floor(N * 65536 / H). A result of 2^32 or more, which includes H = 0,
reads 0xFFFFFFFF with ``WA_CTRL.SATURATED`` set. For example N = 3,000 and
H = 2,000 give 0x00018000 (1.5). A START while a divide runs starts it again
from new copies.

Indirect access. The ``TBL_*`` window reads and writes the block manager's
tables, the ``MAP_*`` window the map and, in /C, the ``DIR_*`` window the
translation-page directory, each one access at a time. Firmware writes the
index and data registers, then the control register with GO set, and polls
GO until it reads 0. Reads of every window register return its current value
at any time. A write to a window's registers while its GO reads 1 is
refused, so a running access never sees its operands change. The three
windows are independent, so an access can run in each at once.

A ``TBL_*`` read leaves the entry in ``TBL_DATA``: the valid count, the
erase count, the state (0 free, 1 open, 2 closed, 3 victim, 4 erasing, 5
retired and, in /C, 6 open and 7 closed for a map superblock) or, for the retired bitmap, bits [32w+31:32w] of the superblock's
bitmap for ``TBL_CTRL.WORD`` = w. Bit b of the bitmap is the block of die
b / planes, plane b mod planes, and 1 means retired. A ``TBL_*`` write
replaces the valid count, the erase count or the bitmap word, and
``TBL_DATA`` keeps the written value. A bitmap write also moves the
superblock's good-block count by the bits it changes. A write to the state
(table 3) changes nothing. Every table write also updates the superblock's
place in the victim and wear-leveling order, as an update from the map
engine would.

Table writes are meant for loading a drive's erase counts and retired
bitmap after reset and before ``CMD.FORMAT``, with the host port closed.
For example, to mark the block of die 1, plane 0 of superblock 7 retired in a
build with 4 planes, firmware writes 7 to ``TBL_INDEX``, 0x10 to
``TBL_DATA`` and 0x80000102 to ``TBL_CTRL`` (GO, WRITE, table 2, word 0).
The format keeps what was loaded and retires every superblock left with
fewer than ``MIN_GOOD_BLOCKS`` good blocks. A table write at another time is
carried out as well, but the block does not protect its own use of the
entry, so firmware must not write the valid count of a superblock that is
open, closed or a victim.

A ``MAP_*`` access goes through the map engine like a host lookup (read),
update (WRITE) or compare-and-swap (CAS) and can miss in the cache, so GO
stays 1 for a DRAM round trip. It is ordered with host traffic on the same
LPN as described in "Where requests meet". After it ``MAP_DATA`` holds the
old entry. A ``DIR_*`` read leaves the directory entry in ``DIR_DATA``, and
a ``DIR_*`` write replaces it and leaves the written value.

Interrupts. A status bit is set by its event and stays set until firmware
writes 1 to it in ``IRQ_STATUS``. An event in the same cycle as the clear
wins, so no event is lost. Erase refused has no event in a correct block,
so ``IRQ_TEST`` is its only source in a test. Every fatal AXI response is
an event of the fatal error bit, and the first one also sets
``STATUS.FATAL``.

Format. Writing ``CMD.FORMAT`` drops every cached map line without writing
it back, makes every superblock with at least ``MIN_GOOD_BLOCKS`` good blocks
free with a valid count of 0, and retires the others. With ``CMD.ERASE`` the
free superblocks are erased first, except their retired blocks. Erase counts
and the retired bitmap are kept, so firmware can load them through
``TBL_*`` between reset and the format. The map region in DRAM must already
hold unmapped entries. ``CMD.FORMAT`` and ``STATUS.FORMAT_BUSY`` read 1, and
the format-done interrupt waits, until the block manager has set every
superblock and the map engine has dropped its cache and, in /C, cleared every
directory entry. The block then serves commands as soon as ``CTRL.ENABLE``
is set. In /C the directory is cleared one entry a cycle, so a full-size
format lasts at least 65,536 cycles.

Quiesce. While ``CMD.QUIESCE`` is set the block writes back every dirty map
line, and GC finishes the victim it is collecting but takes no new one.
Firmware stops the host traffic and sends a flush first. The quiesce is
reached when no command is in flight, no program is pending or partly
filled, GC has no victim in collection, no map line is dirty and the error
handler has no failed block in hand, that is no block waits for its quiet,
scrub or retire step and no scrub runs. ``CMD.QUIESCE`` then clears itself
and the block enters the quiesced state, which ``STATUS.QUIESCED`` reads.

The quiesced state ends only when the next host command is accepted at the
host port, when a format starts, or at reset. While it lasts GC takes no new
victim and starts no scrub, and the block issues no flash read or program of
its own, so the map and the valid counts agree. ``MAP_*``, ``TBL_*``
and other register accesses do not end it. A victim whose units have all
moved counts as collected, so its erase can still be issued after
``STATUS.QUIESCED`` reads 1. The block keeps its owned handles. For example,
firmware can quiesce, read the map through ``MAP_*`` and the valid counts
through ``TBL_*``, and then send a host command, at which GC goes on.

Reset. Every register returns to its reset value, and a window access or
divide in flight is dropped. ``pready_o`` is held low while ``rst_ni`` is low
and until the synchronizer releases the block's reset, so no transfer
completes in that time. A transfer whose setup phase is sampled at the third
rising edge after ``rst_ni`` rises or later is served as usual, without a
wait state. A transfer whose setup phase is sampled earlier, or that is in
its access phase when ``rst_ni`` falls, waits in its access phase. It is
decoded at the third rising edge after ``rst_ni`` rises and ends at the next
one, served like any other transfer on the registers' reset values. For
example, a write to ``GC_START`` whose setup phase falls in reset takes
effect and reads back, and a read of ``ID`` returns 0x41514601.

NAND errors
-----------

The block handles every flash error itself and reports it in the error log
(``ERRLOG_*``), which raises ``IRQ_STATUS`` bit 3. The host sees an error
only when data it reads is gone.

.. list-table::
   :header-rows: 1

   * - Event
     - What the block does
     - Log record
   * - Program fail (status 1, failed planes in the completion)
     - The data units on the failed planes are written again elsewhere from
       the handles the block still holds, each with a compare-and-swap from
       the failed PUA, so a host write or trim of the LPN in between wins.
       Reads of these units are served from the buffer until the new copies
       are placed. Units on the planes that passed stay where they are, and
       their handles are released after the program's completion. Pad and
       summary units are not written again. The summary handles of a failed
       summary program go to the scrub of the failed blocks and are released
       after it. The failed blocks leave the open superblock before that die's
       next word line. Units on earlier word lines of the failed blocks are
       moved by GC, and the blocks are then marked in the retired bitmap.
       A later program of the same stream that was already placed on the
       failed blocks when the fail arrived, queued or still filling, is
       taken over. A filling one is padded as it stands and issued, every
       such program still goes to the die, and its units on the failed
       blocks are written again elsewhere like those of the failed program.
       A summary program of the failed block that completes before that
       takeover, whether it passed or failed itself on other planes, is held
       for it, so its summary handles of the failed planes go to the scrub.
       No unit placed after the fail completion was taken lands on a failed
       block. These two rules on leaving the superblock hold whatever
       earlier fail is still being handled, as long as at most four failed
       blocks are in hand. A fail of a fifth block waits until one of them
       is retired, and until then later programs of its stream can still be
       placed on it. They are taken over like the programs above.
     - Kind 1, with die, failed planes, superblock and page
   * - Program fail of a map-stream program (/C)
     - Each translation page on a failed plane is written again to a new
       map-stream page from the same data, and the directory keeps its old
       entry until that program passes. Blocks are handled as for any
       program fail (see "Map in NAND (/C)").
     - Kind 1, as above
   * - Erase fail (status 2)
     - The failed blocks are marked retired. The superblock becomes free with
       holes, or is retired whole when fewer than ``MIN_GOOD_BLOCKS`` good
       blocks remain.
     - Kind 2, with die, planes and superblock
   * - Uncorrectable host read (status 3)
     - The command completes uncorrectable with the lowest failing LPN. A
       read of an LPN whose entry is lost completes uncorrectable as well.
     - Kind 5, one per command, for its lowest failing LPN, with the LPN and
       the die, superblock and page where its unit was read. A unit whose
       map entry was already lost is not read, and its record gives die,
       superblock and page 0.
   * - Uncorrectable GC read
     - The map entry is swapped from the victim PUA to lost, so later host
       reads of the LPN complete uncorrectable until the host writes it.
     - Kind 3, with die, superblock, page and LPN, once per unit whose
       entry became lost
   * - Unreadable summary page
     - GC reads every unit of the block for the LPN in its spare. A unit
       whose spare is unreadable too is found by a sweep of the map and its
       entry swapped to lost.
     - Kind 3 for each entry swapped to lost

A superblock with a failed block that is still being handled is not
reported closed, so GC never takes it as a victim before every such block
is retired. Until then the units on the earlier word lines of the failed
blocks are moved by the scrub alone, and the later collection of the
superblock skips the retired blocks.

The scrub finds these units in the block's summary entries, which the
block still holds in its summary handles. An entry is written only when its
unit is placed, so the scrub of each failed plane walks only the entries of
the word lines placed on the block before its plane-mask clear. For example,
a fail of word line 1 (pages 3 to 5) on plane 0 of a die whose word line 2
was already placed leaves entries 0 to 35 of that plane to walk, and a fail
of the summary program leaves every entry. The rest of the summary handle is
never read. A later data program of the block that passes before the
takeover marks it is released as a program that passed, and its units on
the failed planes are moved by the scrub.

A unit written again after a program fail counts as written only when its
new program passes. A flush completes only after those programs pass, and a
GC victim is erased only after every unit moved out of it, or written again
from it, has passed. Each handle is released once, after the program that
finally holds its data has passed and no read can still find the unit at an
address it was written to before, and after every copy from the handle.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Requests
     - Outcome
   * - One LPN
     - Host commands that conflict
     - Take effect in acceptance order
   * - One LPN
     - Host reads only
     - Order free
   * - One LPN
     - A host write or trim and a GC relocation of the same LPN
     - The host write or trim wins. The relocation swaps the map entry only
       if it still holds the victim PUA, so a newer entry is never
       overwritten and the relocated copy is left dead.
   * - One LPN
     - A read of a unit whose program has not passed
     - Served from the write handle by a copy
   * - One LPN
     - A host write or trim and GC's swap to lost after an uncorrectable
       GC read
     - Order free. If the swap lands first, the unit is counted and logged
       as lost and the host write then replaces the lost entry. If the
       write lands first, the swap fails and nothing is logged.
   * - One LPN
     - A flush and a re-issue of the LPN's unit after a program fail
     - The flush completes only after the re-issued program has passed
   * - One map line
     - Operations on entries of one line
     - Take effect in the order the map engine accepts them; the outcome for
       each LPN is as above
   * - One map line in DRAM
     - Two write-backs
     - Never outstanding together; DRAM ends with the newer line
   * - One handle
     - Copy and release
     - Every copy decided before the release is in the buffer stream ahead of
       it
   * - One superblock
     - Erase and reads of it
     - The erase is issued only at a valid count of zero, after every read
       that found a PUA in it is in a die queue; reads go before an erase at
       a die
   * - One superblock
     - Erase of a GC victim and the programs of its relocated units
     - The erase waits until every unit relocated out of the victim has been
       programmed successfully, so a flushed unit always has a programmed
       copy
   * - One die
     - Queued operations
     - Host read, GC read, host program, GC program, erase, in that order;
       an erase goes ahead of programs after ``ERASE_AGE_LIMIT`` cycles or
       while ``FREE_COUNT`` is at or below ``GC_START``
   * - Die-scheduler descriptors
     - A host read and requests of every other class
     - A host-class request (every host read, and on /C the translation
       read for a host read's miss) takes any free descriptor. A request of
       another class is accepted only while the other classes hold fewer
       than ``Descriptors`` - ``HostReadReserve`` - ``MapPortShare``
       descriptors, or fewer than ``Descriptors`` - ``HostReadReserve`` for
       the /C map port. A host read therefore waits for a descriptor only
       while the pool is empty and host-class requests hold at least
       ``HostReadReserve``, and it then takes the next one released.
       ``HostReadReserve`` is one per die, at most a quarter of ``Descriptors``
       (4 in the small test build, 64 at full size /D, 16 at full size
       /C). ``MapPortShare`` equals ``HostReadReserve`` in /C and is 0 in
       /D.
   * - One die
     - A host read and a running program or erase
     - The operation is suspended if it has been suspended fewer than 4
       times, otherwise the read waits for it to finish

Measurement points
------------------

Two targets are defined inside the block, so the testbench looks at one
internal handshake for them and nowhere else. The host-read enqueue at the
die scheduler is the handshake of ``u_core.die_req_valid[0]`` and
``u_core.die_req_ready[0]``, and the low 13 bits of ``u_core.die_req[0].ctx``
hold the read unit's {tag, unit index}. Intake-to-enqueue latency runs from
the cycle of the host command handshake to the cycle of that enqueue
handshake for the command's first unit.

Protocol models
---------------

The ordering rules above and the /D map-cache pipeline were model-checked in
Murphi before their RTL was written, and the /C segment write-back after its
engine was written (``make model``). The rules the models had to settle are
listed in the Protocol models document, section "Decisions". Each
counterexample has a directed test except two of the /C model's (a directory
change before the program passes, and the erase of a stale translation page
under a read), which need the /C top and map-block GC.

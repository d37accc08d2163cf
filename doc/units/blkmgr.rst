Block manager
=============

The block manager (``aqf_blkmgr``) keeps the state of every superblock: its
valid count, erase count, number of good blocks and state in one record
table, its retired blocks in a bitmap, and the free superblocks in a FIFO. It
hands free superblocks to the allocator, picks victims for GC through a
pipelined min-tree (``aqf_mintree``) and erases superblocks through the die
scheduler.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``aqf_blkmgr``
     - Init sweep, grant output, format, responses and the unit instances
   * - ``aqf_blkmgr_issue``
     - Change queue and stage A arbitration
   * - ``aqf_blkmgr_pipe``
     - Record and bitmap tables, stage R and B registers, forwarding
   * - ``aqf_blkmgr_retired``
     - Retired bitmap RAM banks behind their input register
   * - ``aqf_blkmgr_victim``
     - Data tree updates, closed count and data victim selection
   * - ``aqf_blkmgr_victim_out``
     - Victim output register, used by the data and the map victim
   * - ``aqf_blkmgr_update``
     - Stage B: the effect of each operation on the record and bitmap
   * - ``aqf_blkmgr_erase``
     - Erase slots, die walker and GC's erase answer queue
   * - ``aqf_blkmgr_fifo``
     - Free FIFO
   * - ``aqf_blkmgr_map``
     - Map superblocks of /C: closed count, map min-tree, map victim pick and
       the count of the last map victim (nothing is built in /D)
   * - ``aqf_mintree``
     - Victim min-tree
   * - ``aqf_blkmgr_pkg``
     - Record, operation and slot types

Every change to the tables goes through one pipeline of three stages. Stage
A picks one operation a cycle and requests the read of its record and, when
it needs it, of its retired bitmap. Stage R waits while the RAMs read, and
stage B modifies the record and requests its write. Both tables register
their inputs in front of the macros, so every macro pin is driven straight
from a flop, as the storage budget asks. The price is that a write lands a
cycle after stage B requests it, and a read requested in stage A misses the
writes of the two operations ahead of it.

Those writes are forwarded. When an operation issues, we compare its
superblock with the one stage B is writing (the far write), and a cycle
later, in stage R, with the one stage B is writing then (the near write).
The operation takes the near record if it matches, else the far one, else
the RAM's. For example, a decrement of superblock 5 followed in the next two
cycles by an increment of 6 and a table read of 5 gives the read the count
the decrement wrote, from the far path, while 6 (in the same RAM row) is
never forwarded. Concurrent assertions in ``aqf_blkmgr_pipe`` restate the
rule against the writes of the last two cycles.

The bitmap is a one-port RAM because it is written rarely. An operation that
reads it is held back while stage B writes it, since both would use the port
in the same cycle. The far bitmap write therefore never meets a read of the
same superblock, and only the near one is forwarded. The bitmap is split into
one bank per macro row (8 banks of 256 x 256 at full /D size), and the bank
enables are decoded before the input register.

Grants and erase starts change state in stage B that stage A checks (the
grant output, the erase slots), so stage A waits while one of its kind is in
stage R or B. The data victim selection likewise waits for both stages to
drain.

.. list-table::
   :header-rows: 1

   * - Table
     - Contents
     - RAM
   * - Record
     - State (``sb_state_e``), erase count, valid count, good blocks
     - ``aqf_ram_2p_reg``, Superblocks x 48 bits at full size
   * - Retired bitmap
     - Bit ``die * Planes + plane`` set for a retired block
     - ``aqf_ram_1p`` banks in ``aqf_blkmgr_retired``, Superblocks x
       BlocksPerSuperblock
   * - Free FIFO
     - Free superblock numbers with a registered head
     - ``aqf_ram_2p_reg`` in ``aqf_blkmgr_fifo``
   * - Min-tree
     - One RAM per level, log2(Superblocks) levels
     - ``aqf_ram_2p_reg`` per level, root in flops

No flop array of the unit is read or written at a random index through a mux
of more than 64 entries at full size. The record, bitmap, free FIFO and
leaf tables are macros there, and the wrappers keep in flops only the tree
levels of 32 nodes or fewer. The widest flop mux left is the erase walker's
pick of one die's planes from the good-block mask, 64 entries at full /D
size.

After reset a sweep writes every record (state ``SbRetired``, counts zero,
every block good) and clears the bitmap, one superblock a cycle. The min-tree
clears its levels in parallel. ``init_done_o`` rises when both are done, and
every input port holds ready low until then. Nothing can be allocated until
firmware formats the block. ``formatted_o`` is low from reset and from the
start of every format, and rises when a format ends. GC runs only while it
is high, because the free count reads 0 before the first format.

Operation
---------

Valid counts move only with the map engine's changes. A change whose old
entry is a PUA decrements the old superblock's count and one whose new entry
is a PUA increments the new superblock's count. Changes wait in a 4-entry
queue of count operations, and ``change_ready_o`` is high while two entries
are free, so one change is taken every other cycle when nothing else needs
the pipeline. A count never goes below zero (an assertion checks it).

Stage A serves its sources in this order: erase completions, retire
requests, erase finishes, superblock closes, grants, map victim takes (/C),
erase requests, count operations, table requests, format. Every operation other than a count costs
the change queue one cycle.

A superblock request is granted from the head of the free FIFO. Host streams
(``StreamHot``, ``StreamCold``) are granted only while ``free_count_o`` is
greater than ``cfg_i.reserve``, the GC and map streams whenever the FIFO is
not empty. Once ``fatal_i`` is high (a fatal AXI error) the host streams are
also granted whenever the FIFO is not empty, because GC frees no superblock
after it. A request waits and is never refused. The grant carries the
superblock, its retired mask and the requesting stream, and the superblock
becomes ``SbOpen``. One grant is outstanding at a time. ``free_count_o`` is
the FIFO's count and drops in the cycle the request is taken.

``sb_closed_i`` moves a superblock from ``SbOpen`` to ``SbClosed``. Whenever a
closed record changes, or a record enters or leaves ``SbClosed``, stage B sends
a leaf update to the min-tree one cycle later. ``closed_any_o`` is high while
at least one superblock is closed, that is while a victim request can be
served, one cycle after stage B writes the record.

Map superblocks
~~~~~~~~~~~~~~~

In /C the map stream writes whole translation pages into superblocks of its
own. A grant to ``StreamMap`` makes the superblock ``SbMapOpen`` (6) instead
of ``SbOpen``, and its close makes it ``SbMapClosed`` (7) instead of
``SbClosed``. Because the data tree and ``closed_any_o`` only look at
``SbClosed``, a map superblock is never offered as a data victim, and the
data tree gets exactly the leaf updates it got before. The state is read
back through ``TableState`` like any other.

A translation page is valid while the directory points to it. The /C map
engine reports every directory write of a write-back as a change from the
old directory entry to the new one, and its wrapper (``aqf_core_map_c``)
turns each into four unit changes, one per unit of the page, round robin
with the map changes on the one change port. The valid count of a map
superblock therefore counts units, four for each live translation page,
and moves with the same operations as for data units. The two kinds of
change touch disjoint superblocks, so their relative order does not
matter.

``aqf_blkmgr_map`` follows stage B like the data tree does. It keeps
``map_closed_count_o``, the number of ``SbMapClosed`` records, and a second
min-tree (an ``aqf_mintree`` instance) whose leaves are the map superblocks.
Its key is the same {valid count, erase count}, so the map victim has the
fewest valid pages and the lowest erase count among equals. There is no wear
rule for map superblocks.

A map victim request (``map_victim_req_*``) is served while at least one map
superblock is closed. Unlike the data victim, the change stream is not
stopped. The module waits until the map tree has taken every leaf update sent
so far, or for 32 cycles at most so that a steady stream of map changes
cannot hold it off, and reads the root. It then issues an ``OpTakeMap`` for
that superblock
through stage A, below grants and above erase checks and changes. Stage B
takes it only if the record is still ``SbMapClosed``, makes it ``SbVictim``
and loads ``map_victim_o`` (superblock, valid count, good blocks times
``SummaryEntries``, the retired mask, ``wear``, ``pair_valid`` and
``pair_units`` 0). The request is
acknowledged in that cycle. If the record has changed, the pick starts
again. A change that is still in stage R or B when the root is read can make the
choice slightly less greedy, never wrong.

From the take on, the module copies the victim's valid count from every
stage B write of its record, and ``map_victim_zero_o`` is high while that
copy is zero. Nothing is written into a victim, so the flag stays high once
it rises. GC erases the victim through ``erase_req`` like a data victim, and
the erase check still demands a valid count of zero.

Min-tree
~~~~~~~~

Each node holds the minimum greedy key {valid count, erase count} with its
superblock, the minimum erase count with its superblock, and the maximum
erase count, over closed superblocks. A superblock that is not closed has
the largest key and does not count for the erase range. Ties go to the lower
superblock number. The greedy minimum also carries the good-block count of
its superblock, which leaves the root on ``root_good_o``. With ``CarryGood``
= 0 the count is left out of the level RAMs and ``root_good_o`` is 0, for a
tree that has no use for it such as the map tree of /C.

The tree RAMs register their enables, address and data in front of every
register file (``aqf_ram_2p_reg``), so a read returns two cycles after its
request and a write lands a cycle after it. An accepted update first spends
a cycle in an entry stage, which requests the write of its leaf. Stage k
then holds the update's node at level k, gets the sibling whose read was
requested two cycles earlier, and forms the parent, which stage k + 1 holds
and whose write into level k + 1 stage k requests. One update enters every
cycle. The sibling read misses the write that the previous update requests
in the same cycle, so when that write is to the sibling, the node is taken
from the previous update's stage one cycle later. An update taken in cycle
t is visible at the root in cycle t + log2(Superblocks) + 2 (13 cycles at
full size, 7 at the small test geometry). ``erase_min_o`` and
``erase_max_o`` come from the root and are 0 while no superblock is
closed.

Victims
~~~~~~~

A victim request is served only while at least one superblock is closed.
The block manager then stops taking changes, lets the change queue, the
pipeline and the tree drain, and reads the root, so the victim reflects every
change taken before the request was accepted. This costs the change stream
about 20 cycles per victim. The victim is the greedy root unless all of the
following hold, in which case the superblock with the lowest erase count
(the lowest number among equals) is taken and ``wear`` is set:

* the erase range (maximum minus minimum) is greater than
  ``cfg_i.wear_threshold``,
* the last data victim decided since reset was not a wear-leveling victim,
* ``free_count_o`` is at least ``cfg_i.reserve`` + ``Streams``, that is
  ``cfg_i.reserve`` + 3 in /D and ``cfg_i.reserve`` + 4 in /C,
* the coldest superblock is not the greedy root. If it is, it goes out as a
  greedy victim with ``wear`` 0.

The second condition is the ``wear`` bit of the last decision, which is 0
after reset, so the first data victim after reset can already be a
wear-leveling one and a wear-leveling victim is always followed by a greedy
one. Map victims (/C) do not touch it. The third condition keeps a
wear-leveling victim, which frees nothing, away from the reserve. While it
is collected every stream (hot, cold, GC and in /C map) can open one more
superblock before its erase returns one, and a host stream would otherwise
wait at the reserve for it.

A wear-leveling victim also carries two counts of the greedy root of the
cycle of the decision, which GC pairs it with for its pacing.
``pair_valid`` is the root's valid count and ``pair_units`` its good data
units, the root's good-block count from ``root_good_o`` times
``SummaryEntries``. Both are 0
for greedy and map victims. For example, with a threshold of 5, a free
count well above the reserve and closed superblocks at (erase count, valid
count) (2, 30), (10, 6) and (12, 20), where the one at 6 valid units has a
retired block, the first victim is the one at erase count 2 with
``pair_valid`` 6 and ``pair_units`` (``BlocksPerSuperblock`` - 1) x
``SummaryEntries``, and the second is the greedy root with 6 valid units.

The reply gives the valid count V, the good data units U (good blocks x
``SummaryEntries``), ``wear``, ``pair_valid``, ``pair_units`` and the
retired mask. The superblock becomes ``SbVictim`` and leaves the tree.

Erase
~~~~~

An erase request is checked after every change already taken has been
applied (new changes are held off while the request waits). It is accepted
when the valid count is zero and the superblock is a victim or closed.
Otherwise ``erase_refused_o`` pulses for one cycle and ``erase_done`` returns
the superblock with ``passed`` 0.

The map engine pushes a change into its change queue in the same cycle as
the result that GC acts on, so the victim's last decrements can still wait
in that queue (and in /C in the change merge of ``aqf_core_map_c``) when GC
raises its erase. The core therefore passes GC's erase through
``aqf_core_erase_hold``, which offers it to the block manager only once every
change queued ahead of it has been taken. It takes each change source as
full when the erase arrives (8 changes in /D, 48 in /C) and counts the
changes that leave it, and a source that is seen empty is clear at once.

An accepted erase takes one of 4 erase slots and the superblock becomes
``SbErasing``. A walker sends one ``die_req_t`` per die that has good planes,
in die order (``cls`` ``ClassErase``, ``planes`` the die's good planes,
``block`` the superblock, page, unit and count 0, ``ctx`` the slot). Every
completion sets the retired bits of its ``fail_planes`` when the status is
``FlashEraseFail``. When every die of the slot has completed, the erase
finishes: the erase count goes up by one, and the superblock is pushed on the
free FIFO (``SbFree``) if it still has at least ``cfg_i.min_good_blocks``
good blocks, or becomes ``SbRetired``. Erases finish in the order they were
accepted. A GC erase then returns ``erase_done`` with ``passed`` 1 when the
superblock went back to the free FIFO and 0 when it was retired.

``retire_i`` sets the retired bits of one die's planes and lowers the good
block count. It does not change the state.

Format
~~~~~~

A ``format_start_i`` pulse while ``init_done_o`` is high and no format runs
empties the free FIFO and raises ``format_busy_o``. One format operation per
superblock then runs in ascending order. It clears the valid count and makes
the superblock ``SbRetired`` if it has fewer than ``cfg_i.min_good_blocks``
good blocks. Otherwise, with ``format_erase_i`` clear, it becomes ``SbFree``
and is pushed at once. With ``format_erase_i`` set it is erased as above
first, and because erases finish in order the free FIFO is still filled in
ascending order. Erase counts and the retired bitmap are kept. Format is
meant to run with no other traffic at the block manager.

Table access
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``table_id``
     - Read
     - Write
   * - ``TableValid``
     - Valid count
     - Sets the count (the tree follows if the superblock is closed)
   * - ``TableErase``
     - Erase count
     - Sets the count (the tree follows if the superblock is closed)
   * - ``TableRetired``
     - Word ``word`` of the retired bitmap, 0 past the last word
     - Replaces the word and updates the good block count
   * - ``TableState``
     - ``sb_state_e`` value
     - Ignored

Every accepted request gets exactly one response, in order, three cycles
after it was taken. A write returns the old value. A table request is taken only
when the change queue is empty, so it sees every change taken before it. A
table request and a change taken in the same cycle are applied in that
order.

Synthesis
---------

``make synth-unit-aqf_blkmgr`` at full /D size gave 74,603 cells, of which
11,594 are flops, and 88 macros (8 fakeram7_256x256 for the bitmap, 78
fakeregfile_128x64 and 2 fakeregfile_64x64 for the record table, the free
FIFO and the data tree's levels). The area is 53,874 um2 and the worst
setup slack at the slow corner +166.8 ps, on an input-to-output path
(``cfg_i`` to ``sb_req_ready_o``). Hold misses by 1.1 ps at 2 endpoints
before placement. Every macro input net comes from a flop, and none drives
more than 16 macro pins.

Testbenches
-----------

``tb_mintree`` (test ``unit_mintree_random``) drives random leaf updates
with keys and erase counts drawn from small ranges so that ties are common,
at a random density and over a random range of leaves, back-to-back updates on one leaf, on siblings and on
leaves that share only the upper path, and a reset in mid-traffic. It
recomputes the root from its own copy of the leaves after every cycle's
update and compares every field of the root in every cycle against the
value of log2(Superblocks) + 2 cycles earlier. It also checks ``idle_o``.
Every update carries a random good-block count, and a second tree built
with ``CarryGood`` = 0 takes the same updates and must give the same root
with a good count of 0.

``tb_blkmgr`` models the allocator, the map change stream (a small LPN map
whose entries point into open superblocks), GC (victim, relocation of its
units, erase), the die scheduler (random completion delays and order, 10 to
50% erase fails on random planes), the error handler and the registers, with
random ready on every output. Its reference keeps every table, the free FIFO
order and the erase slots, and checks every grant (number, mask, stream),
victim (all fields, greedy and wear), erase request, ``erase_done``, table
response, refusal count, the reserve rule and, after each quiet period, the
free count, the erase range, ``formatted_o`` and ``closed_any_o``. It also
checks that ``formatted_o`` stays low while a format runs. ``unit_blkmgr_directed`` covers table loads
before format, format with and without erase, greedy and wear victims, a
refused erase, back-to-back changes to one superblock, the reserve rule with
a waiting host request, the whole reserve granted to a host stream while
``fatal_i`` is high, and a reset in mid-traffic with an access in the
first cycle after the sweep, and the wear rule. There, six closed
superblocks span erase counts 2 to 12 with a threshold of 5 and the free
count at ``cfg_i.reserve`` + 3, the lowest at which /D takes a
wear-leveling victim. Blocks are retired in the first wear-leveling victim
(one), in the greedy root it is paired with (one) and in the root of the
second pair (two). The bench checks six victims in turn: a wear-leveling
victim first after reset with the greedy root's valid count and good data
units in ``pair_valid`` and ``pair_units``, a greedy one requested right
behind it, a greedy one at ``cfg_i.reserve`` + 2 after one more grant, a
greedy one back at ``cfg_i.reserve`` + 3 with the coldest superblock also
the greedy root, a wear-leveling one after that, and a greedy last one. The
/C value of the band is not run by a unit test, because the /C bench has no
wear rule case. The log counts the
wear-leveling victims of each test. ``unit_blkmgr_random`` runs twelve phases of
random traffic with a reset in the middle. ``unit_blkmgr_back_to_back``
issues operations one a cycle on one superblock and on two neighbours that
share a RAM row: increments of one superblock, units moved back and forth
between the neighbours and within one of them, table writes and reads
alternating between the neighbours, retires and a close each read back at
once, and erase requests presented the cycle after the last change that
empties the superblock. Every value it checks comes from the reference. It
counts the hazards it met from the stage B writes of the last two cycles
(the same superblock one and two cycles later, the neighbour one cycle
later, a bitmap read after its write) and fails below 20, 20, 20 and 2 of
them. These tests run the /D build, with the map victim request held low.

``tb_blkmgr_map`` (test ``unit_blkmgr_map``) runs the /C build with directed
traffic: map and data grants, directory changes into map superblocks, erase
counts set through the table window, closes and victim requests. Its
expected values follow from the rules above. It checks the states read back,
``map_closed_count_o`` and ``closed_any_o`` with only map superblocks closed,
that a data request is not served then and a map request is not served
without a closed map superblock, the data victim among mixed closed
superblocks, the map victim by valid count and by erase count on a tie, an
empty map victim, ``map_victim_zero_o`` before and after the last unit
moves, a refused erase of a map victim with a live page and the erase that
follows once the page has moved. It is directed only, and it does not check
the data tree's timing or run a reset.

Two comparisons are loose. The reference finishes an erase when the last
completion is taken, a few cycles before the block manager does, so erase
count and state reads within 24 cycles of a finish are skipped (they are
counted in the log), and between quiet periods the free count is only checked
not to exceed the reference. For the same reason the reference judges the
band of the wear rule on ``free_count_o`` of the cycle the victim is
taken.

Die scheduler
=============

The die scheduler (``aqf_diesched``) holds every flash request of the block
until its die can take it, issues it on the die's channel as command beats,
and returns the completion to the port that enqueued it. Requests wait in a
shared pool of ``Descriptors`` entries (1,024 at full size, 64 in the small
test build). Each die has five queues, one per class, kept as linked lists
through the pool, and the descriptor index is the flash command id.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``aqf_diesched``
     - Enqueue arbitration, count of the descriptors held by the other
       classes and its two limit flags, descriptor RAM, next-pointer RAM,
       shared read port, free-count compare, descriptor release, completion
       ports, channel drain
   * - ``aqf_diesched_pool``
     - Free list of descriptor ids (ring in RAM, three prefetched ids)
   * - ``aqf_diesched_chan``
     - One per channel: its dies' queues, die selection, command register,
       beat engine, completion matching
   * - ``aqf_diesched_lists``
     - One per channel: head, tail and non-empty flag of each class queue of
       the channel's dies, erase age per die
   * - ``aqf_diesched_die``
     - One per die: operation state, suspend count and hold timer, and the
       die's next request to its channel

Enqueue
-------

One request is accepted per cycle over all ports. The host-read port (port
0) wins unless it also won the previous cycle while another port waited, so
a host read waits at most one cycle for another port, and the other four
ports share the rest round-robin. A request is accepted only when a free
descriptor is prefetched, so ``req_ready_o`` falls when the pool is empty.
Every ready stays low until the free-list sweep (``Descriptors`` cycles after
reset) has ended and the channels have drained.

Host-class requests (``cls`` of ``ClassHostRead``) have descriptors that no
other class can take. The scheduler counts the descriptors held by requests
of the other classes. Such a request on the GC-read, program or erase port
is offered to the round-robin only while that count is below
``Descriptors`` - ``HostReadReserve`` - ``MapPortShare``, and on the map
port only while it is below ``Descriptors`` - ``HostReadReserve``.
``HostReadReserve`` is one per die, at most a quarter of the pool, and
``Descriptors`` must be at least 4, so that every class keeps at least one.
``MapPortShare`` is ``HostReadReserve`` in /C and 0 in /D, whose map port
is unused. A host-class request takes any free descriptor, whichever port
it comes on, so the /C map port's translation read for a host miss is
treated like a host read.

The map port gets a share of its own because it sends a host miss's
translation read in order behind the engine's other reads (segment loads
for GC and write-back reads, all ``ClassGcRead``), and a raised request
cannot be withdrawn. If those reads were held off at the same count as GC
reads, programs and erases, a refused one would keep the host-class read
behind it waiting for one of them to complete. With the share, a map-port
request of another class is refused only while map traffic itself holds
``MapPortShare`` descriptors beyond what the other ports can take.
The count sits in a register loaded from its next value (this cycle's
accept and release applied), and the compare is registered too, so it adds
nothing to the enqueue path and is exact when an accept and a release meet
in one cycle. Each released id carries a flag saying whether its request was
host class.

Without the reserve, GC reads, programs and erases can hold the whole pool.
In the small build, for example, 52 GC reads, 5 programs and 7 erases can
hold all 64 descriptors while die 0 runs a 10,000-cycle erase, and a host
read to die 0 would then wait for one of them to complete instead of
suspending the erase. We count what the other classes hold rather than
what is free, because a count of free descriptors would let a backlog of
host reads to one die take every descriptor as it is released and keep
programs, GC and erases off every die. With the held count the other ports
still win every other accept under the port-0 rule when host reads hold
most of the pool.

The other classes can hold at most 68 GC reads (relocation and scrub slots
and summary units), 24 programs and 16 erases in the small build, more than
the 60 descriptors they are allowed there. At full size /D the bound is 768
of 1,024 and at /C about 320, below ``Descriptors`` - ``HostReadReserve``,
so there the limit never acts and the reserve only matters in the test
builds.

A host read therefore waits for a descriptor only while the pool is empty
with host-class requests holding at least ``HostReadReserve``, and it is
then enqueued at the next release of any descriptor. The reserve is taken
first come, first served and is not kept per die. Host reads that hold it
and wait behind an operation already suspended four times, behind the rest
of a long read to one die, or on a channel whose completions a port holds
back, keep later host reads at the enqueue for as long as that lasts (see
the known issues).

The count goes up when a request of another class is accepted and down
when a released id comes back with its host flag clear. The channel sets the
flag from the class of the completing operation and passes it with the id
through its release FIFO and the release round-robin, so no state is kept
per descriptor. Both flags are computed for either outcome of the accept,
which then only selects one. The map port is given to the scheduler as the
``MapPort`` parameter. The masked valids feed both the round-robin and the
check that gives the other ports a turn after a host win, so a host read
never waits for a port that cannot take a descriptor. The round-robin keeps
an offer that was not taken. That is safe because only the take of that
offer can raise the count and close its port.

In the cycle after the handshake the request is written to the descriptor
RAM and appended to the queue of its die and class. Its class comes from
``cls``, and its completion goes back to the enqueuing port, whatever the
class. The queue is non-empty, and the request can be picked, two cycles
after the handshake.

Queues
------

The queues of a die are kept in the slice of its channel
(``aqf_diesched_lists`` inside ``aqf_diesched_chan``), which holds the head,
tail and non-empty flag of each of its dies' five lists. At full size /D a
slice has 4 dies, so an append or a pop selects one of 20 lists, never one of
320. The handshake cycle decodes the channel bits of the die and registers a
valid for that channel alone, together with the die within the channel, the
class and the id, so the append reaches exactly one slice in the next cycle.

The next pointers, each with the enqueue cycle of the entry it points to,
are a RAM indexed by descriptor id that all channels share
(``u_links``). We kept it shared because every access already comes one a
cycle. Appends are accepted one a cycle over all ports, so at most one slice
writes a link in a cycle, and every pop goes through the shared descriptor
read port, whose grant and id also address the link read. A RAM per channel
would need the whole id range in each of 16 slices. An append to a non-empty
list registers its link write (the old tail, the new id and the cycle) in its
slice. The top level ORs the valid writes of all slices into the RAM's input
register, and the ``diesched_one_link_write`` assertion checks that at most
one is valid.

A pop happens in the cycle the read port grants the channel. Popping the
last entry clears the flag at once, and a pop of a longer list moves the head
two cycles later, when the next pointer arrives with the descriptor. Because
the link write leaves a cycle after its append, a pop in the cycle right
after an append to a one-entry list would read the old link. The slice
compares its registered link write with the popped id in that cycle and, on
a match, takes the link from its own register. For example, with only A in
die 1's host-read queue, B is appended in cycle 10 and the link A to B is
requested at the RAM in cycle 11. If A is popped in cycle 11, its read gets
the old data, so the slice takes B from its register when the read returns
in cycle 13 and B is the head from cycle 14. An append that meets a pop of a one-entry list in the same
cycle becomes the new head directly.

No other table of the unit is read at a random index through a wide mux.
The operation state, suspend count and hold timer of a die sit in that
die's own ``aqf_diesched_die``, the channel reads one of its own dies'
status for a completion, and the erase age is computed per die in the
slice.

Choosing the next operation
---------------------------

A die runs one read, program or erase at a time. An idle die takes the head
of its first non-empty queue in this order:

#. host read
#. GC read
#. erase, when it is urgent
#. host program
#. GC program
#. erase

An erase is urgent when the one at the head of the die's erase queue has
waited more than ``erase_age_limit`` cycles since it was appended, or when
``free_count_i`` is at or below ``gc_start``. Both are registered, the age in
the channel slice and the free-count compare once for the unit. Within one
class the queue is first in, first out.

Each die registers its choice every cycle, and the channel picks one die
round-robin among those with a choice. Host-read pops and suspends go ahead
of every other choice on the channel. A pick is dropped in the cycle after
any change of the die's state, so it always reflects the state of the cycle
before. The channel then asks for the descriptor through the one read port
that all channels share, host reads first, then round-robin over channels.
The descriptor arrives two cycles after the grant and becomes the command
register, and the beat engine sends it when the previous command has left.
The descriptor RAM and the free-id ring register their inputs in front of
every register file (``aqf_ram_2p_reg``), which is where the second cycle
comes from.

A channel holds back programs while one of its dies is in a read chain,
that is, while the die has a host read queued. The one exception is a die
whose host read must wait for a program or erase that has already been
suspended four times, because that read waits for the whole operation
anyway and holding the channel's programs for a whole erase would stall
them. A program's data transfer holds the channel bus, and the sequencer
holds back the data-out of any read whose tR ends during it, which delays
the host read queued behind that read by the rest of the transfer. The
scheduler cannot see when a transfer ends, so it never starts one while a
host read waits on the channel, whatever the transfer time. For example,
with dies 0 and 2 on channel 0, die 0 runs a read and has another host read
queued. A program for die 2 waits until the last host read queued at die 0
has been issued, and it is sent then, while that read runs. Erases are not
held, because they carry no data.

Programs flow whenever no host read waits on their channel, so a program
waits at most until the host reads queued on its channel have been issued.
A host read that arrives while a program's transfer is already on the bus
is not protected. The first such read at a die is issued at once, but its
data-out can wait for the rest of the transfer, and a second host read
queued behind it at the same die waits that long too. Only a sequencer that
lets a read's data-out go ahead of a program's data-in, or tells the
scheduler when a transfer ends, can bound that case.

Commands
--------

A command is a header beat followed by exactly ``count`` unit beats, with
nothing in between.

.. list-table::
   :header-rows: 1

   * - Operation
     - ``count``
     - Unit beats
   * - Read
     - 1
     - ``to_host`` and ``handle`` of the request, ``lpn`` and ``seq`` zero
   * - Program
     - ``count`` of the request
     - From the pending-program table, one read per unit
   * - Erase, suspend, resume
     - 0
     - None

For a program the engine reads the pending-program table at
``{stream, die, slot, unit}``, where stream and slot are the
``pending_ref_t`` in the low bits of the request's ``handle``. The data is
taken two cycles after ``pend_rd_en_o``, because the allocator registers the
store address behind its name map before it reaches the macros. A read is
issued only when the four-entry beat FIFO has room for its data, counting
the two reads that can be in flight, so a program's unit beats still leave
one a cycle while the channel is ready. The first unit beat follows the
header two cycles later than it did with a one-cycle table. Suspend and
resume carry the running operation's id in ``cmd_id``, the die, and zero in
every other field.

Completions
-----------

A completion is matched by die and ``cmd_id`` against the die's running
operation and its window read, which each die keeps with its port, ``ctx``,
superblock and page in flops. A read, program or erase completion frees the
descriptor, ends the operation and goes to its port with ``cls``, the full
die number, ``ctx``, the request's superblock and page, and ``status``,
``fail_planes``, ``lpn`` and ``seq`` of the flash completion. Suspended
and resumed acknowledgements only move the die's state. Each channel takes one completion per cycle into a two-entry FIFO.
Released ids pass a two-entry FIFO per channel and go back to the free list
at one per cycle.

The operation ends, and its descriptor is freed, when the completion enters
the two-entry output FIFO of its port. Once a port has two completions
waiting there, a further completion for it keeps its die in the running
state and holds back the later completions of its channel, so no die of
that channel issues again until the port takes one. A failed
program is no exception. Its completion frees its descriptor when the
allocator's program port takes it, which that port does only while the
release queue of every channel has room. The allocator keeps its own
name for the program (the pending slot carried in ``handle``) until the
program's re-issue ends, but the scheduler never sees that name, so it
neither holds the die's queue nor keeps a descriptor. A descriptor can only
be held for as long as a port holds back a completion, and while it is held
the other dies' requests keep taking descriptors, so a long hold can fill
the pool and stop enqueues on every port.

Suspend and resume
------------------

When a host read is queued at a die that runs a program or erase, the die
sends ``FlashSuspend`` if that operation has been suspended fewer than four
times. After ``FlashSuspended`` the die is in a suspend window and issues
the queued host reads one at a time, each after the completion of the one
before. Nothing else is issued to the die in a window, and a GC read never
opens one. Once no host read has been queued or running for
``suspend_hold`` cycles (``suspend_hold_last`` in the fourth window) the die
sends ``FlashResume``, and after ``FlashResumed`` the operation runs again. A
host read that arrives after the fourth window waits until the operation
completes. The suspend count is reset when the die starts a new operation
and is asserted never to exceed four.

A window also ends once the operation's windows have been idle for four
times ``suspend_hold_last`` cycles in all, counting every cycle in a window
in which no host read was queued or running. Without that limit, host reads
that arrive just inside the hold keep the windows open for as long as they
come. The die then idles between them, the suspended operation makes no
progress, and everything queued behind it waits. Once the limit is reached,
each later window serves the reads queued when it opened and resumes at its
first idle cycle. Reads that are queued in a window are still served back to
back, so the limit only cuts the idle gaps.

In ``small.rec_fail_queued.1`` the side traffic's reads reached the failing
program's die every 200 to 3,000 cycles and opened two windows (cycles
206,424 to 213,216 and 213,942 to 221,274), each ended by the hold after its
last read. The program completed at cycle 221,280 and the die's next
program, queued at cycle 214,110, was issued 8 cycles later. That run stays
below the limit. A limit of one ``suspend_hold_last`` per window, which we
tried first, changed the run of ``small.read_wait.1`` (a host read met an
operation suspended four times and waited 2,556 cycles), while the limit
over all windows leaves that run cycle for cycle as it is without a limit.

This gives the bound for a die with an operation queued behind a suspended
one. The suspended operation idles at most 4 x ``suspend_hold_last`` cycles
in all (32,000 at the reset values) and one cycle in each later window, plus
the sequencer's suspend and resume
latencies and the host reads it serves. Once it completes, the die
registers its next pop in the following cycle. The
``die_window_idle_bound`` assertion checks that a die whose windows have
reached the limit asks to resume in the next idle cycle of a window. How
long the channel then takes to grant the die is not bounded inside the
scheduler, because a program also waits for host reads queued anywhere on
its channel, for the shared descriptor port (which host reads of every
channel take first) and for the sequencer's ready.

The hold times reset to 2,000 and 8,000 cycles. A short hold resumes the
operation between two reads of one burst, which spends the four suspends
early, and the reads that come after the fourth window wait for the whole
operation. In ``small.read_wait.1`` (tR 200, tPROG 3,000, tBERS 10,000,
suspend latency 50) the longest host-read wait and the cost in host writes
were these, all on seed 1:

.. list-table::
   :header-rows: 1

   * - Hold, last hold (cycles)
     - Host write units per million cycles
     - Longest wait (cycles)
     - Reads that met a fourth suspend
   * - 64, 512
     - 6,348
     - 8,569
     - 16
   * - 1,000, 8,000
     - 5,500
     - 5,894
     - 3
   * - 1,500, 8,000
     - 5,181
     - 6,455
     - 2
   * - 2,000, 8,000
     - 5,093
     - 238
     - 0

So the reset values cost about 20% of the write rate of the shortest hold in
this mix, and only they met the wait bound of 250 cycles. The figures were
taken on the block with the new reset values, with the other rows written
through the registers. On the current design, with four relocation slots
kept for scrubs, the same run at the reset values gives 5,132 host write
units per million cycles and a longest wait of 2,483 cycles, that of one
read that met an operation suspended four times, so it misses the bound
(see the known issues).

The operation can finish while a suspend is on its way. The sequencer then
sends the operation's completion and drops the suspend without an answer,
and the die goes idle. Note that a host read that arrives in the cycle the
resume is chosen waits for the next suspend.

Reset and drain
---------------

The sequencers are not reset with the block. After reset ``flash_halt_o`` is
high and ``drained_o`` low. Every flash completion is accepted and dropped,
and no command is issued. In the cycle after every ``fch_idle_i`` has been
high together, ``flash_halt_o`` falls and ``drained_o`` rises. While
``flash_halt_o`` is high a sequencer must drop any partly received command,
resume every suspended operation and let it finish, and report idle only when
nothing is in flight, so that no completion of an old command can match a new
command with the same id.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Enqueue handshake to the request in its die queue
     - 2
   * - Enqueue handshake to the header beat of a host read at an idle die,
       idle channel, no other channel asking for the read port
     - 9
   * - Extra wait for the shared read port
     - up to one cycle per other channel with a host read waiting

Both figures were measured by ``unit_diesched_directed``.

Unit testbench
--------------

``dv/unit/diesched/tb_diesched.sv`` drives all five ports with random
requests and backpressure on every output, and models a sequencer per
channel with dies that have tR, tPROG, tBERS and suspend and resume latency
in cycles. The dies keep running through a reset. The testbench checks the
command framing and every beat against the request and the pending table
(which answers two cycles after a read),
one operation per die and host reads only in a window, the class order, the
erase age and free-count rules, the suspend count, that each suspend has a
host read queued behind it, the resume hold and the idle limit (a resume
before the hold only once the operation's windows have been idle for four
last holds in all, and never more than 16 cycles per window read and
suspend past that, because the bench counts idle time up to each read's
header), completion routing with every
field, and the drain after reset. Run it with
``make test-unit-diesched BUILD=build/diesched``.

When ``t_xfer`` is set, the testbench's sequencer models the channel bus:
a program's data-in takes ``t_xfer`` cycles per unit before its tPROG, a
read's data-out takes ``t_xfer`` cycles after its tR, and the bus serves one
transfer at a time in arrival order (window reads do not use it). In the
long-transfer case each host read chain starts when no transfer is on the
bus, and the testbench checks that every host read waits at most
``t_suspend + t_read + t_xfer + 16`` cycles from becoming the oldest host
read at its die to its header, that no program starts inside a chain, and
that a program starts after each chain. The 16 cycles cover the completion
and issue pipelines. The longest wait measured was 129 cycles against that
bound of 144.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``unit_diesched_directed``
     - Latency, class order behind an erase, GC read during a program,
       four suspends and a read that meets the fifth, 40 host reads 150
       cycles apart during a program with a hold of 200 and a last hold of
       500 (the windows must end on their idle limit of 2,000 cycles, so the
       program is suspended at least twice), erase by age and by
       free count, no program start behind a read chain, host read chains
       beside programs whose transfer (480 cycles) is longer than tR (100
       cycles), pool full, reset with suspended programs, and no gap
       between the unit beats of a program while the channel is ready
   * - ``unit_diesched_random``
     - 2,100 random requests on all ports in three phases with two resets
       in mid-traffic, 5% flash failures and a changing free count
   * - ``unit_diesched_reserve``
     - GC reads to die 0 behind a 10,000-cycle erase fill the pool down to
       the host-read reserve, then a host read to die 0 is enqueued at once
       and suspends the erase. A host read on the map port takes a reserve
       descriptor and a GC read there does not, and host reads to a channel
       that takes no command take the whole reserve. Host reads may also
       fill all but two descriptors and a GC read is still taken.
   * - ``unit_diesched_map_share``
     - Built for /C, where the map port has a share of four. With no channel
       taking a command, GC reads, programs and erases on ports 1 to 3 fill
       56 descriptors and no more, and GC reads on the map port take exactly
       four beyond them. Host reads on the map port and port 0 still take the
       reserve. Once the channels run again, every waiting request is taken
       and completes once to its own port. The sequence runs twice.

The class-order check only flags a request that was already queued when the
die became free and was then passed by a lower class, because the exact cycle
of each choice is internal.

Formal proofs
=============

We check two properties formally at the small test size: the
compare-and-swap ordering of the map engine /D (``aqf_map_dram``) and the
suspend bound of the die scheduler (``aqf_diesched``). Each unit sits in a
harness of its own (``formal/aqf_formal_map.sv`` and
``formal/aqf_formal_diesched.sv``) that drives it only through its ports and
models what lies outside it. No property binds to internal state of the RTL.

Every choice of a harness (the next request, when DRAM answers, when a die
finishes) is an input of the harness. SymbiYosys leaves these inputs free, so
the proof covers every legal sequence up to its depth. The Verilator
testbenches (``formal/tb_sva_map.sv`` and ``formal/tb_sva_diesched.sv``)
drive the same inputs at random and check the same properties written as
concurrent SVA.

Both forms read the small geometry: 2 channels of 2 dies, 2 planes, 16 pages
per block, 32 superblocks, 2 map sets (8 cache lines) and 8 descriptors.
Yosys reads the design with ``read_slang``, which defines ``SYNTHESIS``, so
the RTL's own assertion macros are empty in the proofs. They are active in
the Verilator runs.

Map engine harness
------------------

One LPN is tracked. It and its initial DRAM value are free constants taken
during reset. The harness keeps a shadow of the tracked entry that applies
every accepted operation on the tracked LPN in acceptance order, as the unit
document specifies. Any one of those operations can be picked as the watched
operation. At its acceptance the harness records the shadow value, whether a
CAS would apply, its new entry and its ``ctx``, and when the result with that
``ctx`` comes back it is compared with the record.

The requesters drive three ports (host read, host write and GC place), so
both the host and the shared miss slot budgets are used. Each holds a
request until it is taken. The operation, LPN, entries and expected value
are free. The ``ctx`` of a request is its port and a count of that port's
requests, so every request in a run has its own ``ctx``.

The abstract AXI slave stores only the tracked entry. Every other entry of
every line reads as a free value each time. This allows more behaviour than
a real DRAM and is sound for properties that only look at the tracked LPN.

.. list-table::
   :header-rows: 1

   * - Channel
     - Abstract slave
   * - AR, R
     - AR is always ready. Reads are answered in any order across IDs, and a
       read older than ``ReadLatency`` cycles (4 in the proof, 12 in the
       testbench) is answered first. The tracked entry is read at the R
       handshake.
   * - AW, W, B
     - AW is taken, then its W. The write lands in DRAM at a free time before
       its B response, which comes in any order and at most
       ``WriteLatency`` cycles after W (4 in the proof, 12 in the
       testbench).

The result and change streams are always ready, so a result and its change
leave in the same cycle. The watched result is compared with the change
stream in that cycle.

Die scheduler harness
---------------------

Port 0 sends host reads only, ports 1 to 4 send GC reads, programs and
erases, and only host reads go to the host. A unit beat with ``to_host`` set
is therefore a host read. A host read carries its own sequence number in
``handle``, which names it at the channel. Requests have free dies, blocks
and pages, and a program has at most ``MaxProgramBeats`` (2) unit beats.
``suspend_hold``, ``suspend_hold_last`` and ``erase_age_limit`` are free
constants up to 3, 7 and 15, and ``free_count_i`` is free every cycle.

The abstract sequencer of a channel follows each die's operation from the
command beats. An operation runs until the sequencer chooses to end it. A
suspend is answered within ``SuspendLatency`` (3) cycles of its header beat,
unless the operation ends first, in which case the suspend is dropped. A
resume is answered within ``ResumeLatency`` (3) cycles. A read issued in a
suspend window ends at a free time. Completions of one channel leave one a
cycle in a free order, with an answer that is due taking the slot.
``fcmd_ready_i`` and ``cpl_ready_i`` are always high. A channel is idle when
none of its dies has an operation and no completion or unit beat is pending.

A host read is watched when it is enqueued at a die whose program or erase
has been suspended fewer than 4 times, while no other host read is queued or
running at that die.

Read bound
~~~~~~~~~~

The bound on the watched read is 40 cycles from the enqueue handshake to its
unit beat. It is taken from the pipeline as follows. The read is in its die
queue 2 cycles after the handshake and the die registers its suspend request
a cycle later. The channel can be busy with the other die's command (a
descriptor read of up to 2 cycles, the command register and a program of 3
beats), which is at most about 8 cycles before the suspend is selected, and
the suspend header leaves about 3 cycles later. The sequencer answers within
3 cycles, and the answer takes about 3 cycles through the completion queue
and the die state. Round-robin can then give the channel to the other die
once more (about 8 cycles), after which the descriptor read, the command
register and the header and unit beat take about 6. A die that is already
resuming adds the resume latency, 3 cycles. The sum is about 39, rounded to
40.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Form proved
     - Engine
     - Depth
     - Time
     - Result
   * - ``map_old_entry``: the watched result's old entry is the shadow value
       after every earlier accepted operation on the LPN
     - ``!(watched_result) || old_ok``
     - smtbmc bitwuzla
     - 20
     - 111 s
     - Passed, not reached
   * - ``map_cas_applied``: a CAS applies exactly when the shadow held its
       expected value
     - ``!(watched_result) || applied_ok``
     - smtbmc bitwuzla
     - 20
     - 111 s
     - Passed, not reached
   * - ``map_cas_change``: a change is sent with the watched result exactly
       when it applied, with its old and new entry
     - ``!(watched_result) || change_ok``
     - smtbmc bitwuzla
     - 20
     - 111 s
     - Passed, not reached
   * - ``map_one_result``: the watched operation is answered once
     - ``!watched_again``
     - smtbmc bitwuzla
     - 20
     - 111 s
     - Passed, not reached
   * - ``map_known_result``: every result answers a request taken on its own
       port and not yet answered
     - ``!result_unknown``
     - smtbmc bitwuzla
     - 20
     - 111 s
     - Passed, not reached
   * - ``map_drained``: after the requesters stop, every request is answered
       within ``DrainBound`` cycles
     - ``drain < DrainBound || all_answered``
     - smtbmc bitwuzla
     - 20
     - 111 s
     - Passed, not reached
   * - ``map_one_accept``, ``map_no_read_of_open_write``,
       ``map_one_open_write``: at most one request is accepted a cycle, the
       tracked line is never read while its write is unanswered, and never
       written twice at once
     - ``!two_accepts``, ``!(tracked_ar && write_open)``,
       ``!second_write``
     - smtbmc bitwuzla
     - 20
     - 111 s
     - Passed, not reached
   * - ``die_suspend_limit``: no operation is suspended more than 4 times
     - ``!suspend_over``
     - smtbmc bitwuzla
     - 30
     - 34 s
     - Passed
   * - ``die_read_bound``: the watched host read is issued within 40 cycles
     - ``!watched || age < 40``
     - smtbmc bitwuzla
     - 30
     - 34 s
     - Passed, not reached
   * - ``die_one_operation``, ``die_window_host_only``: no read, program or
       erase is issued to a busy die, except one host read at a time in a
       suspend window
     - ``!conflict``, ``!window_other_read``
     - smtbmc bitwuzla
     - 30
     - 34 s
     - Passed

The concurrent forms in the testbenches use ``|->`` and ``##N``, for example
``$rose(stopped) |-> ##DrainBound all_answered`` and
``watch_start |-> ##[1:40] watched_issued``.

Results
-------

All times are wall clock on a shared machine, for the ``bmc`` task alone.
Each ``.sby`` also has a ``cover`` task of the same depth that shows whether
the checks are reached.

No property failed, in the proofs or in the testbenches, and no proof is
unbounded. ``abc pdr`` was run on the die scheduler harness for about six
minutes and had not converged (frame 17), so it was stopped and the proofs
are bounded model checks.

The die scheduler proof is bounded to 30 cycles from reset. Its cover task
reaches the first suspend at step 21 and the issue of a watched host read at
step 29, so ``die_suspend_limit``, ``die_one_operation`` and
``die_window_host_only`` are checked on runs that include a suspend and a
suspend window. Deeper runs were stopped before they finished: bitwuzla at
depth 40 spent over 7 minutes on step 31, and boolector and yices at depth
36 were at step 30 after 5 minutes. Note that a fifth suspend needs four windows and is far beyond
30 cycles, so the suspend limit is only checked for the first suspends of an
operation. The read bound cannot expire within 30 cycles (a program is
running at the earliest by cycle 19), so ``die_read_bound`` is checked only
in simulation.

The map engine proof is bounded to 20 cycles from reset, and it is
vacuous for every check on results. The first operation after reset always
misses, and its result needs more than 20 cycles: the first request is taken
at step 4, its AR leaves at step 9 and the DRAM answer comes at step 11 at
the earliest, and the fill and the replay then pass the pipeline. The cover
task at depth 20 reaches neither cover, so ``make formal`` fails on it.
Cover runs at depth 24 and 26 (bitwuzla, yices, boolector, and bitwuzla with
two ports and DRAM data tied to zero) were stopped after 4 to 6 minutes at
steps 19 to 23 without reaching a result. The cost comes from sizes the defines do
not reach: 32 miss slots, 32 write-back lines of 256 bits and 128 waiters.
The CAS and order properties of the map engine are therefore checked only by
the Verilator run ``sva_map_cas``.

.. list-table::
   :header-rows: 1

   * - Test (seed)
     - Measured
   * - ``sva_map_cas`` (5)
     - 39 of 40 runs had a watched result, 23 applied and 16 not, no check
       failed
   * - ``sva_diesched_suspend`` (9)
     - 27 host reads watched, the longest wait 24 cycles against the bound of
       40, 875 suspends of which 6 were the fourth of an operation, no check
       failed

Each concurrent assertion of both testbenches was seen to fail on a
deliberately broken copy of the harness or testbench (a wrong shadow, a
bound of 12 cycles, a limit of 3 suspends, a window read counted as a
conflict). These copies are not kept.

What the harnesses leave out
----------------------------

.. list-table::
   :header-rows: 1

   * - Harness
     - Not exercised
   * - Map engine
     - ``invalidate_i`` (it drops dirty lines, which the shadow does not
       model), backpressure on results and changes, AR and AW backpressure,
       W before its AW, error responses, a non-zero ``map_base``, the trim,
       GC check, error and register ports, and reset in mid-traffic
   * - Die scheduler
     - Backpressure on command beats and completions, programs of more than
       2 unit beats, hold times above 3 and 7 cycles, a sequencer that keeps
       running through a reset, and more than one watched read per run

Running
-------

``make formal`` runs every task of both ``.sby`` files and fails if any of
them fails, is unreached or reaches its time limit of 600 seconds. It takes
about 3 minutes, and at present it fails on the map engine cover task as
described above. The
Verilator runs are the tests ``sva_map_cas`` and ``sva_diesched_suspend`` of
``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``sva_map_cas``
     - 40 runs of 3,000 cycles, each from reset with its own tracked LPN and
       watched operation, requests offered on three ports in 45% of cycles,
       40% of them on the tracked LPN and the rest on its line and on lines
       of its set, DRAM latency up to 12 cycles and random quiesce. Each run
       ends with a drain of 208 cycles.
   * - ``sva_diesched_suspend``
     - 30 runs of 4,000 cycles from reset, host reads in 6% of cycles and
       other requests in 3% per port, operations that end rarely so that they
       are suspended often, and random hold times

Formal proofs
=============

We check two units formally at a small size, the compare-and-swap ordering
of the map engine /D (``aqf_map_dram``) and the suspend bound of the die
scheduler (``aqf_diesched``). Each unit sits in a harness of its own
(``formal/aqf_formal_map.sv`` and ``formal/aqf_formal_diesched.sv``) that
drives it only through its ports and models what lies outside it. The
properties of the units look only at their ports. Only the invariants of
the die scheduler harness and one cover of the map engine read internal
state of the RTL.

Every choice of a harness (the next request, when DRAM answers, when a die
finishes) is an input of the harness. SymbiYosys leaves these inputs free, so
a proof covers every legal sequence up to its depth. The Verilator
testbenches (``formal/tb_sva_map.sv`` and ``formal/tb_sva_diesched.sv``)
drive the same inputs at random and check the same properties written as
concurrent SVA.

Both forms read the same defines. The geometry is 2 channels of 2 dies,
2 planes, 16 pages per block, 32 superblocks and 8 descriptors. The map
engine has 2 sets (8 cache lines), 4 miss slots (1 of them for the host),
2 write-back lines and 16 waiters. Yosys reads the design with
``read_slang``, which defines ``SYNTHESIS``, so the RTL's own assertion
macros are empty in the proofs. They are active in the Verilator runs.

One map set is not a usable size. With ``AQF_MAP_SETS=1`` the set index is
still one bit wide and takes a bit of the line number, so a line can index a
set that does not exist. A cover run at that size showed a hit on an empty
cache. We therefore use 2 sets.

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
requests, so every request in a run has its own ``ctx``. A port keeps at
most 5 requests unanswered (16 waiters shared by three ports). The unit does
not check for room in its waiter pool when it takes a request, so it relies
on the requesters for this. With 8 waiters and no such limit the Verilator
run trips the RTL assertion ``miss_append_room``, which is why we use 16.

The abstract AXI slave stores only the tracked entry and answers the IDs
the unit uses (its miss slots and write-back lines). ``map_id_range``
checks that no other ID is sent.

.. list-table::
   :header-rows: 1

   * - Channel
     - Abstract slave
   * - AR, R
     - AR is always ready. Reads are answered in any order across IDs, and a
       read older than ``ReadLatency`` cycles (2 in the proof, 12 in the
       testbench) is answered first. The tracked entry is read at the R
       handshake.
   * - AW, W, B
     - AW is taken, then its W. The write lands in DRAM at a free time before
       its B response, which comes in any order and at most
       ``WriteLatency`` cycles after W (2 in the proof, 12 in the
       testbench).

The result and change streams are always ready, so a result and its change
leave in the same cycle. The watched result is compared with the change
stream in that cycle.

The proof narrows the data to keep the solver within its time. These are
harness parameters, set in ``formal/map_cas.sby`` and left at their full
range in the testbench.

.. list-table::
   :header-rows: 1

   * - Parameter
     - In the proof
   * - ``EntryBits`` = 2
     - Entries, expected values and the initial value take 4 values. The
       unit only compares and copies entries, so 4 values still give a CAS
       that matches and one that does not, and a stale value that differs
       from the current one.
   * - ``FreeOtherEntries`` = 0
     - The other entries of a line read from DRAM as zero instead of free
       values.
   * - ``NarrowLpns`` = 1
     - A request names the tracked LPN, one of three other LPNs of its line,
       or one of four other lines of its set (enough to evict it).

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

The bound on the watched read is 40 cycles from the enqueue handshake to its
unit beat. It is the sum of the pipeline steps on its way. The read is in its
die queue 2 cycles after the handshake and the die registers its suspend
request a cycle later. The other die's command can hold the channel for
about 8 cycles, the suspend header leaves about 3 cycles later, the
sequencer answers within 3 and the answer takes about 3 through the
completion queue and the die state. Round-robin can give the channel to the
other die once more (about 8), and the descriptor read, the command register
and the header and unit beat take about 6. A die that is already resuming
adds the resume latency of 3. The sum is about 39, rounded to 40.

The harness also compares its view of each die with the die's own state in
the RTL (``die_state_valid``, ``die_count_bound``, ``die_busy_idle``,
``die_pop_idle``, ``die_pop_busy``, ``die_window_lost`` and
``die_suspends_counted``). They are the only checks that read internal
signals, and we wrote them to make the suspend limit inductive. Each is an
invariant of the design: the die never counts past 4 suspends and asks for a
suspend only below 4, a die whose command is on its way to the sequencer or
whose operation or window read the sequencer runs is busy with it, and the
sequencer has seen no more suspends of an operation than the die has counted.
A suspend that waits in the channel's command register is already counted
by the die but not yet seen. The testbench checks them all in one
concurrent assertion, ``die_invariants``.

Properties
----------

Times are wall clock for one task of ``make formal`` on one core of a
shared machine, with the two proofs running at the same time. All proofs use
SymbiYosys with ``smtbmc`` and bitwuzla. The map engine runs with
``--nomem``, which turns memories into flip-flops. With SMT arrays an
earlier version of the same check stalled at step 24 for over 5 minutes,
and writing a trace took over 4 minutes.

.. list-table::
   :header-rows: 1

   * - Property
     - Form proved
     - Depth
     - Time
     - Result
   * - ``map_old_entry``. The watched result's old entry is the shadow value
       after every earlier accepted operation on the LPN
     - ``!(watched_result) || old_ok``
     - 22
     - 601 s
     - Undecided, steps 0 to 17 passed
   * - ``map_cas_applied``. A CAS applies exactly when the shadow held its
       expected value
     - ``!(watched_result) || applied_ok``
     - 22
     - 601 s
     - Undecided, steps 0 to 17 passed
   * - ``map_cas_change``. A change is sent with the watched result exactly
       when it applied, with its old and new entry
     - ``!(watched_result) || change_ok``
     - 22
     - 601 s
     - Undecided, steps 0 to 17 passed
   * - ``map_one_result``. The watched operation is answered once
     - ``!watched_again``
     - 22
     - 601 s
     - Undecided, steps 0 to 17 passed
   * - ``map_known_result``. Every result answers a request taken on its own
       port and not yet answered
     - ``!result_unknown``
     - 22
     - 601 s
     - Undecided, steps 0 to 17 passed
   * - ``map_drained``. After the requesters stop, every request is answered
       within ``DrainBound`` cycles
     - ``drain < DrainBound || all_answered``
     - 22
     - 601 s
     - Cannot expire at this depth, simulation only
   * - ``map_one_accept``, ``map_no_read_of_open_write``,
       ``map_one_open_write``, ``map_id_range``. At most one request is
       accepted a cycle, the tracked line is never read while its write is
       unanswered nor written twice at once, and AXI IDs stay below the
       number of miss slots and write-back lines
     - ``!two_accepts``, ``!(tracked_ar && write_open)``,
       ``!second_write``, ``!id_out_of_range``
     - 22
     - 601 s
     - Undecided, steps 0 to 17 passed
   * - ``die_suspend_limit``. No operation is suspended more than 4 times
     - ``!suspend_over``
     - 30
     - 140 s
     - Passed, but a fifth suspend is out of reach at this depth
   * - ``die_read_bound``. The watched host read is issued within 40 cycles
     - ``!watched || age < 40``
     - 30
     - 140 s
     - Cannot expire at this depth, simulation only
   * - ``die_one_operation``, ``die_window_host_only``. No read, program or
       erase is issued to a busy die, except one host read at a time in a
       suspend window
     - ``!conflict``, ``!window_other_read``
     - 30
     - 140 s
     - Passed
   * - ``die_state_valid``, ``die_count_bound``, ``die_busy_idle``,
       ``die_pop_idle``, ``die_pop_busy``, ``die_window_lost``,
       ``die_suspends_counted``. The invariants of the die scheduler harness
     - ``!state_invalid``, ``!(count_over || want_over)`` and so on
     - 30
     - 140 s
     - Passed

Each cover has a task of its own, so a reached cover does not wait for the
others. ``map_cover_replay_result`` reads the pipeline's stage 4 inside the
RTL, because a replayed result looks like any other at the ports.

.. list-table::
   :header-rows: 1

   * - Cover
     - Depth
     - Reached at step
     - Time
   * - ``map_cover_cas_applied``. The watched CAS is answered and applied
     - 12
     - 11
     - 45 s
   * - ``map_cover_cas_refused``. The watched CAS is answered and refused
     - 12
     - 11
     - 55 s
   * - ``map_cover_three_results``. Three operations on the tracked LPN are
       answered
     - 20
     - 19
     - 148 s
   * - ``map_cover_replay_result``. A waiter on the tracked LPN is answered
       by its replay after the fill
     - 22
     - 21
     - 85 s
   * - ``die_cover_suspend``. A suspend is issued
     - 34
     - 23
     - 189 s
   * - ``die_cover_watched_read``. A watched host read is issued
     - 34
     - 32
     - 189 s

The two die scheduler covers were rerun after its descriptor and link RAMs
moved behind registered inputs, which made the watched read two steps later,
so their depth went from 30 to 34. That run took 189 s for both covers on a
shared machine.

The concurrent forms in the testbenches use ``|->`` and ``##N``, for example
``$rose(stopped) |-> ##DrainBound all_answered`` and
``watch_start |-> ##[1:40] watched_issued``.

Depth of the map engine proof
-----------------------------

The depth of 22 cycles comes from the paths an operation takes from its
request to its result, which we measured with cover tasks. The first request
is taken at step 3, two cycles after reset. On a miss, stage 2 allocates a
slot and the read address leaves in the next cycle, the read data can come
two cycles later, and the fill register answers the miss's first waiter from
the fill data. That result leaves at step 11 at the
earliest. The fill then installs the line, and a later request on the line
hits, with its result at step 16 at the earliest. Further waiters of the
same miss replay only after the install, and the first such result leaves at
step 21. A depth of 22 (steps 0 to 21) covers all three paths, so the order
checks would see an early answer, a hit and a replay on the tracked LPN,
including a waiter whose shadow depends on an earlier operation of the same
miss. In a cover run on a copy of the harness, which we did not keep, the
tracked line was read from DRAM a second time at step 20, after a clean
eviction, but no write of the tracked line to DRAM was reached within 22
cycles. So a refetch after a write-back is not covered at this depth.

Results
-------

The die scheduler proof passes. Its bounded task checks every property
to 30 cycles from reset in 140 seconds, and its cover task reaches the first
suspend at step 21 and the issue of a watched host read at step 29, so the
checks run on traces that include a suspend and a suspend window. A fifth
suspend needs four suspend windows and is far beyond 30 cycles, so
``die_suspend_limit`` is checked only for the first suspends of an
operation. The read bound cannot expire within 30 cycles (a program runs at
the earliest by cycle 19, so the bound ends at about cycle 60), and
``die_read_bound`` holds in simulation only.

We tried to prove the suspend limit for every depth by k-induction, with the
invariants above as the strengthening, at induction depths of 8, 10 and 12.
Every attempt failed in the induction step, the last two (depth 10) on
``die_busy_idle``, one of them with further invariants on the completions
queued for each die, which we did not keep. We did not read out the state the solver started from.
We expect it holds a completion or command on its way between the sequencer
and the die, which would need further invariants on the channel's completion
and beat queues. A depth of 12 also took 7 minutes, close to the time limit.
An ``abc pdr`` run on the same harness without the read bound had not
converged when it reached the time limit of 10 minutes (frame 16), and a
run on the suspend limit alone was stopped after about 2 minutes. So the
die scheduler proof stays bounded.

The map engine proof is undecided, which counts as a failure. Its bounded
task passed steps 0 to 17 and reached the time limit of 600 seconds while
checking step 18 of the 22 it needs, so the replay path is not checked. The
cover tasks show that every path the depth is meant to include can be
reached. Before we set the depth to 22, the same task with the earlier depth
of 27 reached step 18 of 27 in 600 seconds. With ``smtbmc yices`` the check
ran at the speed of bitwuzla (step 14 after 72 seconds), and so did
``smtbmc boolector`` (step 14 after 100 seconds) and ``abc bmc3`` (frame 14
after 85 seconds). We found no counterexample in any of these runs. No unbounded proof
of the map engine was tried in this round. An earlier ``abc pdr`` run on an
older version of the harness reached frame 20 in 10 minutes without
converging.

The first result of the map engine now leaves at step 11 where it took 24
before, because a fill's first waiter is answered from the fill data. The
other waiters of the miss still replay after the install, so the replay
path became the longest one and sets the depth. Since the waiter pool got
registered inputs, a replay reads the pool one cycle later, so by the
design's timing the first replayed result should leave at step 22 and the
depth should be 23. The cover task has not been run again to confirm it,
and the harness still asks for 22.

.. list-table::
   :header-rows: 1

   * - Test (seed)
     - Measured
   * - ``sva_map_cas`` (5)
     - 40 runs, each with a watched result, 19 applied and 21 not, no check
       failed
   * - ``sva_diesched_suspend`` (9)
     - 24 host reads watched, the longest wait 24 cycles against the bound of
       40, 912 suspends of which 15 were the fourth of an operation, no check
       failed

Each concurrent assertion of both testbenches was once seen to fail on a
deliberately broken copy of the harness or testbench (a wrong shadow, a
bound of 12 cycles, a limit of 3 suspends, a window read counted as a
conflict, and for ``die_invariants`` a suspend count check that fires when
the sequencer has seen as many suspends as the die counted). These copies
are not kept. ``map_id_range`` and the other invariants of the die
scheduler harness have not been checked this way.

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
       GC check, error and register ports, reset in mid-traffic, more than
       5 unanswered requests per port, and in the proof also entries beyond
       4 values, other entries of a line that are not zero, LPNs outside
       the tracked line and four lines of its set, and a refetch of the
       tracked line after its write-back
   * - Die scheduler
     - Backpressure on command beats and completions, programs of more than
       2 unit beats, hold times above 3 and 7 cycles, a sequencer that keeps
       running through a reset, and more than one watched read per run, and
       in the proof also a fifth suspend of one operation and the expiry of
       the read bound

Running
-------

``make formal`` runs every task of both ``.sby`` files one at a time, each
in an sby call of its own, and fails if any of them fails, is unreached or
reaches its time limit of 600 seconds. We start one call per task because
sby, running all tasks of a file with ``--sequential``, did not start the
next task after one reached its time limit. The Verilator runs are the
tests ``sva_map_cas`` and ``sva_diesched_suspend`` of ``make test``, also
run alone by ``make test-formal-sva``.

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

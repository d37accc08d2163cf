Top-level test plan
===================

The top-level tests drive ``aqf_ftl_d`` and ``aqf_ftl_c`` through the
testbench models and check them against a transaction-level reference
model. The model and the tests were written from the interface
specification and the port lists of the tops alone, without the RTL.

Reference model
---------------

The model (``aqf_ref_model``) keeps the host's view of the drive. It sees
every command handshake, completion and read delivery through an observer,
and it predicts each of them from the order in which commands were accepted.

At acceptance a write takes the next sequence numbers (the counter starts
at 1 and follows ``SEQ_NEXT``), and each of its LPNs then holds the write's
token and number. A trim sets its LPNs unmapped. Because conflicting
commands take effect in acceptance order, a read sees for each unit the
newest write or trim accepted before it, so the model fixes the expected
data of the read there and then. For example, a write of LPNs 10 to 12
accepted at sequence number 1, followed by a read of 9 to 13, expects zeros
for 9 and 13, the write's tokens with numbers 1 to 3 for the others, and
completion status unmapped with LPN 9.

The model checks:

* every completion's status and LPN, including aborted commands (length 0,
  above 32, or a range past the last logical unit),
* exactly one completion for each accepted command and none for a tag that
  is not in flight,
* that a command completes only after every older conflicting command,
* each read unit's data: the token, or zeros for an unmapped unit, and for a
  unit read from flash its spare LPN and sequence number,
* that every unit that holds data or zeros was delivered once before the
  read's completion.

A unit that is lost, or whose NAND copy was made uncorrectable, needs no
delivery and its data is not checked. The read's status must still be
uncorrectable with the lowest such LPN.

A test that makes every DRAM read of one map line fail names that line to
the model (``set_failed_line``). Every read, write or trim accepted later
whose range touches the line must then complete with internal error (status
4), with ``lpn`` the lowest LPN of the range in the line, and it may leave
its other units undelivered. The LPNs of such a write or trim become
undefined: a read of them may see old or new data and completes ok or
unmapped, and the map walk accepts an unmapped entry or any programmed unit
with the right spare LPN. Flushes need no map line and complete as usual.

A reset drops the commands in flight and loads the sequence counter with 1.
A format leaves every LPN unmapped.

Invariants
----------

After a quiesce (``check_invariants``) the testbench reads the map from DRAM
(the entry of LPN ``n`` at ``MAP_BASE + 4n``) and checks that:

* every entry agrees with the model (unmapped, lost, or a PUA),
* every mapped PUA lies in a data page and its unit is programmed with that
  LPN, the latest sequence number and the latest write's token,
* no two LPNs point to one PUA,
* each superblock's valid count (table 0 through ``TBL_CTRL``,
  ``TBL_INDEX`` and ``TBL_DATA``) equals the number of entries pointing into
  it,
* ``ERASE_REFUSED`` reads 0, and the buffer manager holds no write or owned
  handle.

A PUA is decoded as {superblock, page, die, plane, unit} with the widths of
``aqf_pkg``. Erase at zero is covered by ``ERASE_REFUSED`` and by the map
walk, because a unit erased after its program would read as not programmed.
An erase that hits a block whose units were all remapped first is not caught
by this check.

Tests
-----

The small build has 2 channels of 2 dies, 2 planes, 16 pages per block and
32 superblocks. The perf build has 16 channels of 4 dies, 4 planes, 16 pages
per block and 64 superblocks. Every test is self-checking through the model,
and every run has a cycle watchdog (``+max_cycles``) given in the test list.

.. list-table::
   :header-rows: 1
   :widths: 16 8 52 24

   * - Test
     - Build
     - Checks
     - Measures
   * - ``smoke``
     - small
     - Format, writes, reads from the handles and from flash, trim, flush and
       the invariants
     -
   * - ``rw_random``
     - small
     - Random reads, writes, trims and flushes of 1 to 32 units on 256 LPNs,
       so most ranges overlap, with up to 256 tags in flight. Seeds 2 and 3
       add backpressure on the completion, buffer command, flash command and
       AXI ports and host idle gaps
     - Most commands in flight
   * - ``overlap``
     - small
     - Directed conflicts: a read between two writes of one range, write
       chains, trim and flush barriers, overlapping reads. A write blocked
       behind a read with a 40,000-cycle tR must not hold back a later read,
       write or buffered read of other LPNs
     -
   * - ``buffer_hit``
     - small
     - Reads of units in a partly filled program, and of units in programs
       running with a 60,000-cycle tPROG, are served by copies. After a
       flush the same units come from flash
     - Units served by copy
   * - ``pad_timeout``
     - small
     - A 3-unit write and then idle with ``PAD_TIMEOUT`` 2,000. The program
       is issued between 2,000 and 3,000 cycles after the write, passes,
       holds the 3 units and 21 pad units (LPN 0xFFFFFFFF, sequence number
       0), and the write handles are released
     - Cycles from the write to the program
   * - ``flush``
     - small
     - Four rounds of writes, then a flush with an overlapping write and read
       around it. Every program issued before the flush passed before its
       completion (from the NAND log), and every unit written before it is
       on NAND in a program that passed
     - Units checked durable
   * - ``trim``
     - small
     - Trims of mapped, unmapped and partly mapped ranges, trims racing
       writes and reads, valid counts after trims of flushed data
     -
   * - ``unmapped``
     - small
     - Reads of never-written and trimmed LPNs, up to the last logical unit,
       report the lowest unmapped LPN
     -
   * - ``aborted``
     - small
     - Every abort cause on every command type completes aborted with the
       first LPN, takes no handles and no sequence numbers, and a range
       ending exactly at the last logical unit is served
     -
   * - ``uncorrectable``
     - small
     - A unit made uncorrectable on NAND and an entry set lost through
       ``MAP_CTRL`` make reads complete uncorrectable at the lowest such
       LPN, and a rewrite clears both
     -
   * - ``axi_latency``
     - small
     - Random traffic on 4,096 LPNs, eight times the small map cache, with
       AXI latency of 60 to 300 cycles and 30% request backpressure
     - AXI reads and writes, round trip range
   * - ``reset_mid_traffic``
     - small
     - Two resets, each with a program and a map miss outstanding. APB reads
       ``ID`` and writes ``PAD_TIMEOUT`` as the synchronizer releases,
       ``flash_halt_o`` falls only after every channel was seen idle, a
       command waiting at the port is taken in the first open cycle, and
       traffic then runs clean to the invariants
     -
   * - ``reset_sequencer``
     - small
     - A reset just after a suspend, and a reset after 3 unit beats of a
       program command, with the same checks after each reset
     -
   * - ``latency_hit``
     - perf
     - 200 single-unit reads of cached lines, one at a time, with no AXI
       read during the run. The enqueue is the one host-read enqueue the
       probe sees while the read is in flight
     - Intake to die-queue enqueue, maximum and mean. Target at most 16
       cycles
   * - ``latency_miss``
     - perf
     - 64 reads of evicted lines, each taking exactly one AXI read, each
       followed by a hit of the same LPN
     - Miss latency minus its AXI round trip. Target at most the hit
       latency of the same run, and at most 16 cycles
   * - ``read_rate``
     - perf
     - 2,000 single-unit reads offered one every 48 cycles with tR 1,500,
       70% at random to lines that fit in a quarter of the cache and 30%
       once each to lines evicted earlier. The evicted lines are picked
       evenly over the dies, because consecutive writes share a die. The
       hit ratio, counted from AXI reads, must be within 0.65 to 0.75 for
       the run to count
     - Interval between accepted reads. Target at most 48 cycles
   * - ``ref_selftest``
     - none
     - The model and the invariant checks against hand-worked sequences,
       including one case for each fault they must report
     -

A measurement prints its figure and its target and fails its test if the
target is missed. The latency and read-rate runs are without GC, and
``latency_gc`` repeats the hit-latency run with GC collecting. Overwrites
of 32 units keep GC busy, with at most 16 commands in flight so that paced
writes never hold the tags the reads need. Read pairs count only while GC is
collecting before and after them, and the first read of a pair that fetched
its map line gives a miss sample, which is printed without a target.

GC, suspend and error tests
---------------------------

These tests run on the small build and are listed in ``dv/tests/tests_gc.mk``
and ``dv/tests/tests_err.mk``. Each ends with the invariant checks after a
quiesce, and the GC tests also check at every erase that each flushed LPN
has a passed program outside the erased superblock.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks and printed figures
   * - ``gc_overwrite_relocating``
     - Host overwrites and trims of LPNs whose relocation is in flight
     - The host's data wins every race, and the map and the valid counts
       agree after the quiesce
   * - ``gc_episodes``
     - Sustained writes through several GC start and stop episodes
     - Host writes keep completing after each stop
   * - ``gc_reserve_floor``
     - Every closed superblock nearly all valid, writes at the reserve floor
     - The free count never reaches zero, each erase issues within its age
       limit, and the longest gap between host completions
   * - ``gc_slow_reads``
     - A mostly valid victim with 3,000-cycle reads and all 64 slots busy
       while host traffic runs
     - Progress within the cycle budget and the invariants
   * - ``wear_level``
     - Reset watermarks, hot writes until a superblock is erased twice, then a wear threshold of 1 and unbroken writes until 3
       cold superblocks are collected. ``FREE_COUNT`` is read every 20
       cycles
     - Erase counts, closings and victims come from the NAND log, and live
       units from the reference model. A data victim decided with the
       spread above the threshold, ``FREE_COUNT`` at or above ``RESERVE`` +
       3 and a greedy or no data victim before it must be the
       least-erased closed superblock. Any other victim must be the greedy
       choice, and it fails where the model shows that it had more live
       units than another closed superblock. A victim is shown to be a
       wear-leveling one when it is least-erased and the model shows the
       same, and at least one must be. A trigger, least count or band that
       differs between the two ends of the selection window leaves the
       victim undecided, and a victim of unknown class leaves the next one
       undecided unless it must be greedy anyway. The undecided victims and
       those near the band are counted apart
   * - ``wear_unbroken``
     - NAND times drawn per seed (tR 25 to 90, tPROG 100 to 450, tBERS 300
       to 1,500) and ``PAD_TIMEOUT`` 1,500 to 4,000, ``WEAR_THRESHOLD`` 1,
       ``GC_START`` 12, ``GC_STOP`` 16. One superblock of cold data (LPNs
       10,000 to 10,479 in 30 writes of 16 units and a flush), then four
       commands always queued over LPNs 0 to 2,499: 94% writes, 5% reads
       and 1% flushes, lengths 1 to 4 three times in four and otherwise 1 to
       32, and 3 LPNs in 10 from 0 to 23. ``ERASE_SPREAD`` and
       ``FREE_COUNT`` are read every 200 commands
     - The cold superblock is erased within 1,500,000 cycles of traffic.
       For 300,000 cycles after that the spread, read from the register and
       rebuilt from the NAND log, stays within T + 3: T + 1 where the rule
       triggers, one greedy erase before the next wear-leveling victim and
       one more for a hot superblock erased while the superblocks at the
       least count are taken, plus one for every victim after the cold erase
       whose window did not read ``FREE_COUNT`` at or above ``RESERVE`` + 3.
       The longest stop of host placement with
       ``FREE_COUNT`` above ``RESERVE`` must not exceed the
       ``pace_write_rate`` bound plus 96 (tR + transfer) for three host
       read commands of 32 units ahead of GC reads. Victims are judged as
       in ``wear_level``. The cycles at which the cold superblock was taken
       and erased, the victims, erases, spread changes, longest stop and
       least free count are printed
   * - ``gc_erase_after_program``
     - Victims with 5 live units each, tPROG of 30,000 cycles and a pad
       timeout of 20,000
     - Every erase comes after the pass of the program holding each unit
       relocated out of its block, and at least one erase waited 15,000
       cycles or more
   * - ``seq_next_rebuild``
     - Reset with 256 commands outstanding, then a format with erase and
       ``SEQ_NEXT`` loaded from the largest sequence number in the spares
     - ``SEQ_NEXT`` reads 1 after the reset, the spares stay below the
       model's next number, and every later unit carries a number at or
       above the loaded value
   * - ``read_meets_fourth_suspend``
     - Reads that reach an erase already suspended 4 times
     - The read waits for the erase to finish, and no operation is
       suspended a fifth time
   * - ``read_wait``
     - Steady random writes mixed with random reads at tR 200, tPROG 3,000
       and tBERS 10,000
     - Maximum and 99.99th percentile of host-read wait at a die against
       suspend latency plus one tR, and the reads that met an operation
       suspended 4 times (count and longest wait)
   * - ``read_enqueue_gc``
     - 9,000 single-unit writes at random over LPNs 0 to 5,999 at tPROG
       300, then for ``+run_cycles`` cycles at tR 200, tPROG 3,000, tBERS
       10,000 and suspend latency 50, single-unit writes over the same
       LPNs kept 24 deep beside single-unit host reads, one at a time,
       each sent 50 to 400 cycles after the one before and not before it
       has completed. GC collects during the run, with the reset
       watermarks, and its reads, programs and erases compete with the
       host reads for die-scheduler descriptors. /D only
     - For each read that reaches NAND, the host-read enqueue within 16
       cycles of its acceptance, and its issue at the die within suspend
       latency plus tR plus 16 cycles (266). A map miss moves the start to
       the last AXI answer for its map line, or, where the read joined a
       fetch of the line already in flight, to its acceptance plus that
       fetch's round trip. Reads that met an operation suspended 4 times
       are counted apart, with their longest wait. Every read over a bound is printed, with
       the maximum and 99.99th percentile of both waits. Intake to enqueue
       less the round trip, for the misses that fetched their own line, is
       printed without a bound
   * - ``pace_write_rate``
     - LPNs 0 to 5,999 written once, then single-unit writes to LPNs drawn
       uniformly from that range, 64 kept queued, with the reset watermarks
       and tPROG 600, tBERS 2,000. Measured from the first sample with GC
       collecting below ``GC_START`` over 20,000 writes, sampling
       ``FREE_COUNT``, ``GC_STATUS`` and ``HOST_UNITS`` every 100 cycles
     - Host units and GC units placed per 10,000 cycles, with the free
       count of each window. The longest run of samples with no new host
       unit, while a sent unit waits for placement and ``FREE_COUNT`` stays
       above ``RESERVE``, must not exceed
       64 (tR + transfer) + 2 (tR + the longer of tPROG and tBERS), which
       is 17,328 cycles here. The pacing floor holds a host unit for at
       most 64 GC units, which GC may have to read one after another from
       one die behind an operation it cannot suspend, and the bound adds
       one more such wait and read for the next victim's summary page.
       The longest stop at any free count and the samples at or below
       ``RESERVE`` are printed without a bound
   * - ``latency_gc``
     - The hit-latency run of the perf build with GC always collecting
     - Intake to die-queue enqueue against 16 cycles
   * - ``wa_steady``
     - Uniform random 4 KiB writes at 256 superblocks of 64-page blocks
       (``make wa``), warm-up until the model's write amplification over
       one chunk of logical/16 units is within 1% of the chunk before
     - Write amplification over a window of logical/8 units against the
       greedy model's, within 2%
   * - ``wa_small``
     - Single-unit writes of LPNs 0 to 5,999 in order, then to LPNs drawn
       uniformly from the same range, 21,000 units in all with four
       commands waiting at the host port. The watermarks are at their reset
       values and ``PAD_TIMEOUT`` is 100,000 cycles. Seed 1 runs at tR 20,
       tPROG 60 and tBERS 100, and seed 2 at the read-wait times of tR 200,
       tPROG 3,000 and tBERS 10,000, because the model has no time and must
       predict the block at both
     - Write amplification from ``HOST_UNITS`` and ``NAND_UNITS`` over the
       last 9,000 host units against the greedy model's over the same
       writes, within 2%, and every write completes. The relocated units
       and the mean free count of both are printed. The model must place
       every unit and stay below ``WEAR_THRESHOLD``
   * - ``err_program_fail_stripe``
     - A program fail on one die of a stripe whose other dies passed, then
       GC of that superblock through its erase
     - Re-issued units readable, the block retired, every handle returned
       once
   * - ``err_program_fail_overwrite``
     - Host overwrites of units being re-issued
     - The host write wins, and the re-issued copy is dead
   * - ``err_summary_fail``
     - A program fail on a summary page
     - The block is retired and its units stay readable
   * - ``err_erase_fail``
     - Erase fails until a superblock falls below the good-block minimum
     - Blocks retired, the superblock reused with holes or retired whole
   * - ``err_host_uncorrectable``
     - Host reads of units made uncorrectable
     - Status uncorrectable with the first failing LPN, and a kind 5 record
       whose die, superblock and page are those of the unit's PUA
   * - ``err_gc_lost``
     - Uncorrectable GC reads
     - A log record with PUA and LPN, later host reads uncorrectable, and a
       host write clears the LPN
   * - ``err_summary_unit_lost``
     - The summary page of one block of a closed superblock and one live
       unit of that block made uncorrectable, then GC of the superblock
       through its erase, with traffic on another range
     - The summary read fails and every unit of the block is read after it,
       the unit's LPN turns lost (map entry, one kind 3 record,
       ``GC_LOST_UNITS`` up by the predicted count), a host read of it
       completes uncorrectable and a write clears it, the other units of the
       block read back, the free count never reaches zero
   * - ``err_mixed``
     - Every error kind at random under traffic, with completion and buffer
       stalls on seed 2
     - The model's counts of each record kind and the invariants

Hazard ordering and edge tests
------------------------------

The hazard ordering tests drive ``aqf_intake`` alone (``make
test-unit-hazard``, bench ``dv/unit/intake/tb_hazard_order.sv``). Their
model keeps every accepted command live until its last unit response has
been taken. When a command shows its first unit, no older live command may
conflict with it, and every command must complete exactly once with its tag,
status and LPN. The bench holds chosen commands' responses to keep them
live. It only sees the ports, so it needs no change when the table is
redesigned.

The edge tests run on the small top-level build and are listed in
``dv/tests/tests_edge.mk`` (``make test-top-edge``), except the three on
the AXI retry limit and the fatal error, which are listed in
``dv/tests/tests_axi.mk`` (``make test-top-axi``) and take their rules from
the "AXI4 master (/D)" section of the interface specification. Apart from
``edge_apb_reset``'s resets, each ends with the reference model's checks
and the invariants after a quiesce. ``edge_axi_fatal`` cannot drain the
host port, which stays closed, so it waits for every accepted command and
then quiesces.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks and the rule or finding covered
   * - ``unit_hazard_pairs``
     - Every ordered pair of read, write, trim and flush on overlapping
       ranges (same start, last unit, first unit), sent 0 to 3 cycles
       apart with the first one held 40 cycles, every pair again with the
       first one retiring from 4 cycles before to 8 cycles after the second
       one's acceptance, then all 64 triples one a cycle
     - A conflicting second command waits for the first to retire and
       then dispatches within 200 cycles. A read behind a read is not held
       back (review finding 14)
   * - ``unit_hazard_long_hold``
     - One read, write, trim or flush held live while 300, 600 or 1,100
       non-conflicting commands pass, then one command of each type behind
       it and unrelated ones beside it
     - The conflicting ones wait, the unrelated ones complete meanwhile,
       and every waiter dispatches within 200 cycles of the release
       (finding 15)
   * - ``unit_hazard_tag_reuse``
     - Up to 40 single-unit commands on each response stream released
       together, so 4 retire a cycle, with write T among them. The host
       reuses T for a write or trim of the same LPN in the cycle after T's
       completion and sends a read of it 0 to 2 cycles later, then holds
       the new command
     - The read waits for the new command, and T's first command completes
       exactly once (finding 16)
   * - ``unit_hazard_random``
     - 12,000 random commands on 48 and 400 LPNs with response delays up
       to 40 cycles, 70% output ready, random holds of up to 600 cycles
     - The ordering rule, unit fields and completions throughout
   * - ``edge_axi_error_single``
     - One SLVERR read response and one DECERR write response, then random
       errors of both codes (4% of reads, 8% of writes, 12 in all) under
       traffic on 8,192 LPNs
     - One error-log record per error response (kind 6 or 7, first LPN of
       the line, other fields 0), no overflow, ``IRQ_STATUS`` bit 3, normal
       completions and the invariants after the retries
   * - ``edge_axi_error_repeat``
     - The same with each failing line failing 4 responses in a row and
       AXI ready stalls of 20%
     - As above. Since the retry limit was specified, random picks never
       take one line's run of error responses past 8 (the reset value of
       ``AXI_RETRY_LIMIT``), so both tests stay transient
   * - ``edge_axi_transient``
     - At the reset limit of 8, a read of a line answered SLVERR 8 times and
       a write-back answered DECERR 8 times, the same lines again after an
       eviction with the codes swapped, then 600 random commands on 8,192
       LPNs with random runs of 1 to 4 error responses. Then
       ``AXI_RETRY_LIMIT`` set to 3 and the same with runs of exactly 3
       and random runs of 1 to 3
     - ``AXI_RETRY_LIMIT`` reads 8 after reset and the written value
       after a write. Every run of error responses ends in OKAY and every
       command completes with the model's status and data. For each limit,
       the longest run ended by OKAY equals the limit on R and on B (else
       the case was not reached) and no run is longer. One record of kind 6
       or 7 per error response, none of kind 8, ``STATUS.FATAL`` and
       ``IRQ_STATUS`` bit 4 clear, both codes injected, and the invariants
   * - ``edge_axi_error_rewrite``
     - Four rounds, on the lines of LPNs 1,000, 1,200, 1,400 and 1,600.
       Two LPNs of the line are written, and the line's write-back is held
       in the DRAM model and set to fail once (SLVERR, then DECERR) or
       twice in a row (each code). While it is held, the first LPN and the
       line's sixth are written again and 256 other lines are read, so
       the line is updated and pushed out again. Then the answers, more
       evictions and reads of every LPN of the line, with 10% AXI ready
       stalls
     - The first answer has the injected code, as many error answers as
       injected come before an OKAY, the updates complete before the first
       answer and a read of the line follows the OKAY (else the case was
       not reached). No two writes of the line are outstanding and the
       line is not read before its OKAY (DRAM model). After a quiesce
       ``MAP_DATA`` (read at the end of the round) and DRAM hold the same
       entry, newer than the first write-back's, no older copy of the line
       lands after the newest, the reads return the model's data, one
       kind 7 record per error answer, and the invariants. Whether the
       retry itself carries the update depends on whether the line left
       the cache, which the ports do not show, so the retry's data is only
       printed
   * - ``edge_axi_fatal``
     - 2,400 LPNs written, the watermarks at 30 and 31 so that GC always
       collects, and random writes and reads on that range until three
       samples show GC collecting with a negative credit balance. Then every
       read of the map line of LPN 10,000 answers DECERR, and a read of
       10,000, a read of 9,998 to 10,001 and a write of 10,003 and 10,004
       are sent while the traffic goes on
     - The three commands complete with internal error at LPN 10,000 and
       every other accepted command completes with the model's status and
       data. Writes were in flight and GC was collecting at the fatal
       error (else the case was not reached). ``STATUS.FATAL``,
       ``IRQ_STATUS`` bit 4, ``STATUS.HOST_OPEN`` 0 even after
       ``CTRL.ENABLE`` is written again, and ``host_cmd_ready_o`` low from
       then on. Each read of the line is answered with an error, 9 a
       request, none is sent after the fatal response, with one kind 6
       record each and one kind 8 record a request. The credit balance
       reads 0, GC reads no superblock after the fatal error that was
       neither a victim then (``TBL_*`` state) nor read in the 20,000
       cycles before, and ``GC_STATUS`` falls within
       300,000 cycles, because the victim in collection needs no failed
       line and GC finishes it as under a quiesce. After a quiesce the map
       walk and the valid counts agree with the model, and only the
       unaccepted commands and the failed write hold write handles
   * - ``edge_apb_reset``
     - APB reads and writes whose setup phase is sampled in reset, at the
       first and second edge after ``rst_ni`` rises and at the third, one
       of them during a reset in traffic
     - No transfer completes before the third edge. Held transfers are
       served with the register map's values and writes take effect. The
       third-edge transfer has no wait state (requirement that no port
       accepts a transfer while its logic is in reset)
   * - ``edge_txfer_reads``
     - Reads and writes of 1 to 4 units mixed at 45% reads, with 40
       cycles of channel bus per unit, so a program's data takes 960
       cycles against a tR of 200
     - Every read returns the model's data. Host-read wait at the die
       (maximum, 99.99th percentile) and NAND read time are printed, not
       checked against a bound
   * - ``edge_no_gc_before_format``
     - 30,000 cycles after power-up with erase counts loaded far apart and
       a wear threshold of 16, then a format with erase. Later a reset in
       traffic with closed superblocks, and 30,000 cycles before a second
       format with erase
     - No flash command before ``CMD.FORMAT``, only erases during a format
       with erase, ``GC_STATUS`` clear throughout, and the invariants after
       traffic
   * - ``edge_reset_offers``
     - Resets of 3,000 and 2 cycles in traffic, each with programs running
       and a map read outstanding. In reset the host driver, buffer manager
       and DRAM slave keep a valid or ready raised on every stream they
       drive, the NAND models offer the completions of operations that end
       in reset, and a write is queued that the host driver offers from the
       first edge after reset
     - No handshake on any stream in reset or at the two edges before the
       synchronizer releases. No host command, write handle, owned handle
       or buffer response is taken before ``flash_halt_o`` falls, the queued
       write is taken only after ``CTRL.ENABLE``, and the invariants after
       traffic (requirement that no port accepts a transfer while its logic
       is in reset)

Reset at each port
------------------

The block has one reset, so every reset test resets the whole block. A
transfer is offered in reset when the valid (for a stream into the block) or
the ready (for a stream out of it) is high at an edge while ``rst_ni`` is low
or at one of the two edges before the synchronizer releases. The first cycle
after reset is the third edge after ``rst_ni`` rises. The models share the
block's reset and stay quiet in it, except the NAND models, so offers in
reset come from ``aqf_tb_pkg::offer_in_reset`` in ``edge_reset_offers``.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Port
     - Offered in reset
     - Offered in the first cycle after
   * - Host command
     - ``edge_reset_offers``: not taken
     - ``edge_reset_offers``: a write offered from the first edge after
       reset is not taken before ``flash_halt_o`` falls, nor before
       ``CTRL.ENABLE``
   * - Host completion
     - ``edge_reset_offers``: no valid
     - Not tested. Nothing is in flight to complete
   * - Buffer write handles
     - ``edge_reset_offers``: not taken
     - Not tested. The host driver offers a handle only after its command's
       handshake
   * - Buffer allocate
     - ``edge_reset_offers``: not taken
     - The buffer manager offers an owned handle from the first edge after
       every reset. ``edge_reset_offers`` checks that none is taken before
       ``flash_halt_o`` falls
   * - Buffer command
     - ``edge_reset_offers``: no valid
     - Not tested
   * - Buffer response
     - ``edge_reset_offers``: not taken
     - Not tested. No command is outstanding to answer
   * - Flash command (each channel)
     - The NAND models keep ready high in reset. No valid
       (``edge_reset_offers``), and the NAND model counts any beat while
       ``flash_halt_o`` is high in every reset test
     - No beat while ``flash_halt_o`` is high (NAND model,
       ``fcmd_halted`` assertion, ``reset_mid_traffic``,
       ``reset_sequencer``)
   * - Flash completion (each channel)
     - ``edge_reset_offers``: completions of programs that end during a
       3,000-cycle reset are not taken
     - Accepted and discarded while ``flash_halt_o`` is high. No test
       offers one at exactly that edge
   * - Flash idle (each channel)
     - ``reset_mid_traffic`` and ``reset_sequencer``: ``flash_halt_o``
       falls only after every channel was seen idle
     - As in reset
   * - AXI AW, W and AR
     - ``edge_reset_offers``: no valid while the DRAM slave holds ready high
     - Not tested
   * - AXI B and R
     - Not tested. The slave shares the block's reset and has no response
       to give in it. ``reset_mid_traffic`` and ``regs_reset`` reset with a
       map read outstanding and check the invariants after
     - Not tested, for the same reason
   * - APB
     - ``edge_apb_reset``, ``regs_reset`` and ``regs_reset_values``: a
       transfer whose setup falls in reset waits and is served at the third
       edge. The ``apb_ready_in_reset`` assertion runs in every test
     - ``edge_apb_reset`` and ``regs_reset``: served without a wait state

Recovery, durability and owned-handle tests
-------------------------------------------

These tests run on the small build and are listed in
``dv/tests/tests_recovery.mk`` (``make test-top-recovery``), except
``rec_gc_fail_power_loss`` and the two scrub tests, which are listed in
``dv/tests/tests_fail.mk`` (``make test-top-fail``). They take the
error-handling rules from the "NAND errors" section of the interface
specification, and the owned-handle pool from its "Buffer ports" section.
Each test that
does not reset the block ends with the invariant checks after a quiesce and
a check that both buffer pools balance and every write handle is back.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks and printed figures
   * - ``rec_paced_owned``
     - 1,024 handles, so host writes hold every write handle while pacing
       holds them back, with GC collecting (design review, owned-handle
       shares)
     - Samples where the write pool is empty, GC is collecting and the
       balance is negative must occur, the free count never reaches zero,
       and the run finishes with the invariants
   * - ``rec_second_fail``
     - A program fail on one plane of a die, and every later page of both
       blocks of that die in the superblock set to fail, so the next
       program to reach them fails while the first is handled
     - A second fail is seen and printed with whether the first block was
       already retired, the data reads back, and GC erases the superblock
       without the retired planes and with ``ERASE_REFUSED`` at 0
   * - ``rec_fail_after_summary``
     - A program fail on the last word line of a die, after the die's
       summary program was placed
     - Every live unit of the passed word lines of the failed block moves
       out of it (polled through ``MAP_*``), then GC erases the superblock
       with ``ERASE_REFUSED`` at 0 and every LPN reads back
   * - ``rec_fail_queued``
     - A program fail at word line 1 while cold-stream writes place the
       die's next word line behind it. The writes go one at a time, so the
       programs fill in LPN order, and the failing program is held at its
       end (``hold_end``) until that next program is full. Reads and trims
       of a range written first run meanwhile (design review, queued
       program on a failing block)
     - The die's next program of the stream is full before the fail
       completes (its last unit's write has completed), the program of that
       word line that reaches the die holds exactly those LPNs and no pad,
       GC erases the superblock with ``ERASE_REFUSED`` at 0, every LPN reads
       back its latest sequence number before and after, and the free count
       never reaches zero
   * - ``rec_reissue_durable``
     - Writes that fit in two programs per die, a program fail on the
       first of them, a flush while it runs, and a reset as soon as the
       flush completes
     - A rebuild from the spares on NAND finds every LPN with the number
       and token of its last write, and the run prints how many failed
       units had a passed re-issued copy when the flush completed
   * - ``rec_fail_read_sweep``
     - Four program fails on different dies, each held at its end while
       single-unit host reads of its failed units start, then released at
       a cycle where the program is not suspended. From the release on,
       the reads are of the last failed unit, whose re-issue swap comes
       last. Reads go every cycle from the end of the fail's array time to
       8 cycles after its completion, and after that round r reads at the
       cycle offsets from the completion that equal r modulo 4, so the
       four rounds together read at every offset.
       One fail has the die's next program queued behind it. Reads, trims
       and short writes run on another range, paused during each sweep
       because the host port takes one command a cycle
     - Every offset from the fail's completion to 200 cycles after it, and
       to the earliest cycle at which ``MAP_*`` showed every failed unit's
       entry moved, has a read accepted in some round (a cycle with ready
       low is counted apart). Each read's data and sequence number are
       checked by the model, and every read completes. The run prints how
       many were served by copy and from flash
   * - ``rec_fail_filling``
     - A program fail at word line 0. Cold writes one at a time up to 16
       units into the die's next program, with the failing program held at
       its end, the pad timer out of reach and the side traffic writing
       nothing, then the fail and more cold writes 100 cycles later, then GC
       of the superblock through its erase
     - The filling program reaches the die padded, with exactly the 16
       units placed before the fail, no other program of the failed block
       is issued after the fail, GC erases the superblock without the
       retired plane and with ``ERASE_REFUSED`` at 0, and every LPN reads
       back
   * - ``rec_no_victim``
     - Watermarks at the superblock count so GC always runs, and single-unit
       overwrites of 200 LPNs, so GC has no victim before the first
       superblock closes and between victims later (design review,
       pacing without a victim)
     - No gap between host completions longer than 200,000 cycles while
       writes are waiting, samples both with and without a victim, and the
       invariants
   * - ``rec_gc_fail_power_loss``
     - As ``err_gc_program_fail``: the GC program that carries the last
       of the victim's kept units fails on every plane. Each program that
       carries one of its units again is held at its end, and once every
       failed unit is in such a program (or 200,000 cycles later) the
       block is reset. The held programs are failed as the power goes, so
       those copies are lost
     - At least one re-issued unit was in a held program at the reset
       (else the case was not reached), and none of them had ended. The
       victim was not erased before the reset. A rebuild from the spares
       finds every LPN flushed and not trimmed since with its flushed
       number and token, the rebuilt drive reads every LPN back, and the
       invariants
   * - ``rec_scrub_slots_busy``
     - A hot superblock written full, then cold writes one at a time up to
       the program of word line 2 on die 0, which fails on plane 1 and is
       held. GC takes the hot superblock with 3,000-cycle reads until it
       holds 64 owned handles over its count before GC, then the fail is
       released
     - At the fail the block holds at least 64 owned handles more than
       before GC, and the first scrub read of the failed block comes before
       the hot superblock's erase (else the case was not reached). The
       failed block is retired, its live units move out, every LPN reads
       back, no entry points into a retired block, and the invariants
   * - ``rec_scrub_map_sweep``
     - As ``err_summary_unit_lost``: one block of a closed superblock with
       its summary and one live unit under it made uncorrectable, and GC
       of the superblock. Once GC's read of the unreadable unit fails,
       which starts the map sweep, cold writes go on one at a time and the
       next program on the following die at word line 1 or above (not the
       last) fails on plane 1
     - A program failed during the sweep, and a scrub read of the failed
       block comes before the swept superblock's erase (else the case was
       not reached). The unit turns lost, the failed block is retired with
       its live units moved, every LPN reads back, no entry points into a
       retired block, and the invariants
   * - ``rec_rebuild_seq_next``
     - Overwrites of 192 LPNs, a flush, and more overwrites cut by a reset.
       Firmware rebuilds the map from the spares on NAND and starts the
       drive again: erase counts and every superblock that holds a
       programmed unit loaded as retired, a format without erase, the
       rebuilt map and valid counts, ``SEQ_NEXT`` one above the largest
       number found, then ``CTRL.ENABLE``. Overwrites of the same LPNs, a
       flush, and a second reset with reads in flight (design review R3)
     - After the first reset every LPN rebuilds to a write the model
       numbered for it, no older than its flushed write. After the second
       every LPN rebuilds to its latest write, with the token and number the
       model predicts, although older copies stay on NAND. The rebuilt drive
       reads back from NAND, and the invariants hold after each quiesce

The ``err_mixed`` prediction of ``GC_LOST_UNITS`` counts a failed GC read
as surely lost when its unit still held the newest data accepted, and as
possibly lost when a newer write or trim of that LPN was accepted but had
not completed, because the block may then swap the entry to lost before
that command's map update overwrites it. The register must lie between the
two counts.

Error-handler limit tests
-------------------------

These tests run on the small build, are listed in
``dv/tests/tests_err2.mk`` (``make test-top-err2``) and run in ``make test``
with the recovery list. They take their rules from the "NAND errors"
section of the interface specification and the failed-block and pool
limits from the architecture's "Errors" and "Write allocator" sections.
Each ends with the invariant checks after a quiesce, the check that no map
entry points into a retired block, and the check that every write handle
is back.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks and printed figures
   * - ``err_fail_collected``
     - Cold writes one at a time from LPN 0, so that the first cold
       superblock holds program k on die k mod 4. The program of word line
       ``+fail_wordline`` on die 0 fails on plane 1 and is held at its end
       while the stream places on die 0 behind it: the die's summary for
       the last word line (seeds 1 and 3), or the next word line, full and
       queued (seed 2, word line 2). Every LPN on the other dies is trimmed
       and the watermarks are raised before the release, and reads take
       2,000 cycles from the release on. On seeds 1 and 2 GC has no other
       victim and takes the superblock when it closes. On seed 3
       (``+busy_victim=1``) a closed hot superblock is collected first, so
       the failed block's units wait for GC's slots
     - The failing program holds the LPNs of the layout. On seeds 1 and 2
       GC takes the superblock while its failed block is not yet retired (a
       read of the retired bitmap that started after GC's first read of one
       of the superblock's summary pages still shows the block good), else
       the case was not reached. On
       seed 3 GC is collecting the hot superblock when the fail completes.
       The erase leaves out the retired plane with ``ERASE_REFUSED`` at 0,
       and every LPN reads back. Prints the cycles of the fail, the start
       of GC's walk and the retirement, and the program-fail and
       summary-lost records
   * - ``err_six_blocks``
     - Hot writes of 4 units and cold writes of 8 on their own ranges, and
       one held program on each die: both planes of die 0 and one of die 3
       in the hot stream, one plane of die 1 and both of die 2 in the cold
       stream. All four are released in one cycle, so six blocks fail
       together, more than the four the error handler keeps. Seed 1 arms
       the first programs, seed 2 (``+fail_wordline=2``) programs of word
       line 2 or 3, whose blocks hold passed units to move
     - The fails complete within one tPROG of each other, every write
       completes, each of the six blocks ends retired, the log holds one
       program fail record for each held program and no other, and both
       ranges read back
   * - ``err_pool_full``
     - Writes over 3,000 LPNs, then random traffic (70% writes) while
       every data program issued on channel 0 fails on its lowest plane,
       until 64 programs have been set to fail or 600,000 cycles have
       passed, then 100,000 cycles more of traffic. A progress line every
       100,000 cycles gives the host commands, the failed programs, the
       free count and the last program issued on each die
     - No hang (the watchdog), every command completes, the range reads
       back. From the NAND log, the largest number of failed programs of
       channel 0 waiting at once for their units to show up in a later
       program, an upper bound on those waiting for re-issue. Below the
       pool's 32 slots the test fails, because the pool was then never
       full of them
   * - ``err_gc_program_fail``
     - Three superblocks of cold data, a flush, every unit of the first
       superblock but one in six trimmed, and GC of it. The GC program
       that carries the last of its live units fails on every plane and
       is held at its end for 300 cycles
     - Every unit of the failed GC program that is still the newest copy
       has a passed copy before the victim's first erase, every erase
       passes the relocation and live-data checks of the GC tests, and
       after a flush of the whole range every LPN's newest data is
       programmed on NAND (by number and token) and reads back. Prints
       each program that carried the victim's units
   * - ``err_fail_during_takeover``
     - Cold writes one at a time lay out the cold superblock by LPN, and the
       program of a random word line on a random die A fails on one plane
       and is held at its end. Hot writes of 1 to 4 units fill word line 0
       on every die, where the hot program of another die C fails on one
       plane and is held, and the hot program of die A queues behind the
       first fail. Cold writes then place die A's next word line, which
       queues behind that hot program. The first fail is released and the
       hot program is held on die A, so the first takeover keeps waiting for
       the cold program behind it. The second fail is released 2,000 cycles
       later, and 100 cycles after it hot writes bring the stream back to
       die C. Die A is released once a program of die C in that superblock
       carries units written after the second fail
     - No write unit whose handle was taken on ``buf_whandle`` after a
       program fail's completion is programmed on a failed plane of that
       die and superblock (from each unit's token in the NAND log). The die
       A word line was placed before the first fail and had not reached the
       die at the second fail, and the hot stream placed on die C again
       after it, else the case was not reached. Every write handle take is
       seen, both blocks are retired with one program fail record each, and
       both ranges read back
   * - ``err_fail_retire_state``
     - The state of the known failure of ``err_mixed`` seed 1, reached on
       purpose (listed in ``dv/tests/tests_fail.mk``). Cold writes one at a
       time fill a superblock, and the program of word line 4
       (``+fail_wordline``) on die 0, which has live units on the word
       lines below, fails on plane 1 and is held while the stream places
       behind it. The failed block's summary units are made uncorrectable,
       every LPN of the other dies is trimmed and the watermarks are
       raised, so GC takes the superblock as soon as it closes. From the
       release of the fail on, reads take 3,000 cycles (``+slow_read``), so
       that the scrub of the failed block is meant to be still running
       when GC walks the superblock
     - GC reads the failed block's summary page, or the log holds a
       summary-lost record for the superblock, before the block reads
       retired (else the case was not reached). After GC of the superblock
       and a quiesce, no map entry points into a retired block, every LPN
       reads back and the invariants hold

Register tests
--------------

These tests run on the small build and are listed in
``dv/tests/tests_regs.mk``. They take the register map, the reset values
and the refusal rules from the "APB4 registers and interrupt" section of
the interface specification, and the fixed-point format of
``WRITE_AMP`` from its "Write amplification" paragraph. The register map of
the testbench (``regs_spec`` in ``dv/tests/aqf_tests_regs.svh``) is written
from that table, and the reference model predicts the counts that move with
traffic:

* host write units by stream, counted at acceptance and at completion, with
  the hot or cold choice made from ``COLD_LENGTH``,
* ``WRITE_AMP`` as floor(N x 65,536 / H), saturated to 0xFFFFFFFF with
  ``SATURATED`` set when the quotient reaches 2^32 or H is 0,
* the greedy victim's V as the lowest valid count over closed superblocks,
  its U as good blocks x 4 x (pages per block - 1), and the pacing balance
  as (U - V) per GC unit placed minus V per host unit placed below the
  start watermark.

During traffic a counter cannot be predicted to the unit, because a write
is placed some time between its acceptance and its completion. The tests
then check the counter between the model's count of completed writes,
taken three cycles ahead to allow for the counters' delay, and its count
of accepted writes. After a quiesce the counts must be exact.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Stimulus
     - Checks
   * - ``regs_reset_values``
     - Every register read after reset, a write whose setup phase falls in
       reset, writes to every read-only register and to every other word
       and unaligned offset, then a format with erase and a second FORMAT
       written while it runs
     - Reset values of the table, ``pslverr`` and a read of 0 for every
       unmapped offset, ``pslverr`` and no change for every write to a
       read-only register, and nothing changed at the end. The second
       FORMAT is ignored, ERASE keeps the running format's choice, and
       every block is erased exactly once
   * - ``regs_rw``
     - 48 patterns written to every plain RW register, and the staged
       ``SEQ_NEXT`` load
     - Each pattern reads back masked to its field and clamped for the
       superblock counts, the staged high half appears only with the low
       write, and a drive runs on the restored values
   * - ``regs_counters``
     - 1,800 random reads and writes over 9,000 LPNs with ``COLD_LENGTH``
       6 and the watermarks at 12 and 16 so that GC runs, a snapshot every
       100 commands, then two rounds in which the drive
       is quiesced, the watermarks are raised to the superblock count and
       one read lets GC take a victim. In the second round four writes are
       sent while the victim is collected
     - ``HOST_UNITS``, ``STREAM_UNITS`` hot and cold against the model's
       bounds during traffic and exactly after a quiesce, ``STREAM_UNITS``
       GC against the data units of the NAND model's passed programs,
       ``NAND_UNITS`` against the NAND log, ``WRITE_AMP`` and ``SATURATED``
       against the model (bounded during traffic, exact at rest),
       ``WA_CTRL.BUSY`` for 160 cycles within 4 with VALID, SATURATED and
       ``WRITE_AMP`` at 0 right after START, and a START during a divide
       starting it again. In each round the superblock states (table 3)
       against the NAND model, then ``GC_VICTIM_VALID`` and
       ``GC_VICTIM_UNITS`` of the first victim against the model, with the
       map that the invariant checks have just matched against the model
       giving the valid counts, and its balance (read ``GC_CREDIT_LO``, then
       ``GC_CREDIT_HI``) sampled every 150 cycles against the model between the GC and host unit counters read around
       it, and held at or below 64 G. A round fails unless it samples the first victim after GC units
       were placed, and the second also after host units were placed
   * - ``regs_irq``
     - ``IRQ_TEST`` on each bit, a format, a quiesce after traffic
     - Each status bit set, kept while masked, ``irq_o`` only for an
       unmasked bit, a write of 1 clearing only its bit, and
       ``ERASE_REFUSED`` at 0
   * - ``regs_errlog``
     - Erase fails on one plane of 20 superblocks, so the format logs more
       records than the log holds
     - ``ERRLOG_COUNT`` 16 and ``ERRLOG_OVERFLOW`` 4, each popped record of
       kind 2 with a new failed superblock, its die and plane mask as armed
       and an LPN of 0xFFFFFFFF, records in the order the NAND model
       completed the fails with the lost ones the last to complete, the
       record registers at 0 once empty, a pop of the empty log changing
       nothing, each failed block set in the retired bitmap, and interrupt
       bit 3
   * - ``regs_indirect``
     - Erase counts and a retired block loaded through ``TBL_*`` before a
       format with erase, 500 random commands on 4,096 LPNs with window
       accesses alongside, and a map lookup that misses while its window
       is written
     - A ``TBL_*`` write returns its value, a state write changes nothing,
       and a GO past the table or the logical space is refused. Under traffic, valid counts at most U,
       erase counts between the loaded value plus the NAND model's finished
       and started erases of the superblock, the retired bitmap as loaded,
       and the map entry of every LPN that no write or trim touched during
       the lookup against the model and the NAND unit it names. During the
       miss every window write is refused, ``MAP_DATA`` reads the value
       written before the access, and the lookup ends with its own operands
       and the model's entry. After a quiesce, 700 entries against
       DRAM, a failed compare-and-swap, erase counts and the retired block
       never programmed or erased
   * - ``regs_reset``
     - Two resets under traffic with a program, an AXI read, a map lookup
       and a divide in flight, and an APB transfer in the first cycle after
       the release and one whose setup phase falls in reset
     - The transfer is served, every other register is back at its reset
       value (the lookup and the divide dropped), the interrupt is low, and
       traffic then runs to the invariants
   * - ``regs_header``
     - ``sw/aqf_regs.h`` compiled into the testbench as C and read through
       DPI
     - Every register and field of the header against the testbench's map
       (offset, writable mask, shift, and the values of the table, state,
       error kind and interrupt constants), the counts of both, and every
       register reached through the header's offsets

The DPI check can fail. With ``AQF_REG_GC_STOP`` moved to 0x028 in a
scratch copy of the header, ``regs_header`` reports the offset (and the
register it reaches there) and fails, and with ``AQF_SB_CLOSED`` set to 3 it
reports that constant. The balance check is exact in practice, because the
GC and host counters read around the balance mostly agree. With the model's
step per GC unit changed to U - V + 1 in a scratch copy, ``regs_counters``
failed at 67 of its 80 balance samples.

/C tests
--------

The /C build (see the testbench document) runs the host, reset, GC and
error tests of the small lists unchanged, with watchdogs twice as long.
``reset_mid_traffic`` waits for a NAND read into an owned handle instead of
an AXI read before each reset. Each test ends with the same checks, where
the map comes from the directory and the translation pages on NAND.

Invariants in /C. After the quiesce, besides the checks above:

* every directory entry is unmapped or the PUA of unit 0 of a data page,
  and no two translation pages share one,
* the four units of that page are programmed, with spare LPN
  0x80000000 + translation page and sequence number 0,
* each superblock's valid count equals its data entries plus four for every
  translation page in it.

The layout, the spare and the valid count of translation pages are those
of the interface specification, section "Map in NAND (/C)".

Every /C test runs a monitor of the flash log. It follows every program
whose units carry translation pages, keeps each page's location at its last
passed program, and fails the test when:

* two programs holding one translation page are in flight together,
* an erase hits the block that holds a page's current copy,
* a read into a handle names an unprogrammed unit of a block that held
  translation pages, or a read of a translation-page unit completes
  uncorrectable.

With ``+map_trace`` it prints every map program, its end and every read of
a translation-page unit.

The directory read through ``DIR_*`` after a quiesce must equal the
monitor's location, or unmapped for a page never programmed.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - Checks
     - Measures
   * - ``mapc_writeback_races``
     - Every translation page written back once, then six rounds. Each
       round dirties a page's segments and reads the other pages until a
       write-back program of that page appears (with a quiesce request
       after 20,000 cycles to pad a map program), and holds its array time
       for about 9,000 cycles. Meanwhile ``DIR_*`` must keep the old entry,
       and the round writes and reads every segment of the page and reads
       every other segment, so that segments of the page miss and are
       updated during its write-back. After the release a quiesce must
       write the page back a second time. Reads of every LPN and the
       invariants end the test. A round that finds no write-back to hold,
       no map read of a held page, or no second write-back fails it
     - Map unit reads of a held page, updates while held
   * - ``mapc_reserve_floor``
     - The ``gc_reserve_floor`` traffic (GC start 5, stop 6, random
       single-unit writes, here over the whole logical space of 10,240
       LPNs and 3,000 of them) with
       ``MAP_FOOTPRINT`` 1, so
       that map-block GC runs. The free count, sampled every 100 cycles,
       never reaches 0 and reaches the floor (reserve + 1), at least one
       map program is issued at the floor, map-block GC erases at least one
       map block, and host completions never stop for 200,000 cycles
     - Lowest free count, map programs at the floor
   * - ``mapc_dir_window``
     - ``DIR_*`` reads unmapped after the format. GO with ``DIR_INDEX`` at
       the directory depth is refused and changes nothing, and at depth - 1
       it is served. After traffic and a quiesce every entry equals the
       monitor's location and the invariants hold. 64 ``MAP_*`` lookups
       equal the translation pages on NAND. A ``DIR_*`` write leaves the
       written value in ``DIR_DATA`` and reads back, and the old entry is
       written back before any command. A ``DIR_INDEX`` write right behind
       GO is refused exactly when it does not change the register
     -
   * - ``mapc_latency_hit``
     - 200 single-unit reads of LPNs 0 to 63, one at a time, after the
       segment was loaded, with no map unit read during the run
     - Intake to die-queue enqueue on a segment hit, maximum and mean.
       Target at most 16 cycles
   * - ``mapc_pace_steady``
     - At the reset watermarks and ``MAP_FOOTPRINT``, the whole logical
       space is written once and then 3,000 single-unit writes at random
       over it are kept 64 deep, so that GC runs paced below ``GC_START``
       while the segment cache writes translation pages back. Every 100
       cycles the test reads V and U, ``GC_CREDIT``, V and U again, and
       then ``FREE_COUNT``, ``GC_STATUS``, ``HOST_UNITS`` and
       ``STREAM_UNITS[2]`` and ``[3]``. ``FREE_COUNT`` must never be below
       ``RESERVE``. The balance must lie within -V and 64 G of the victim
       read before or after it. Over a run of samples of one victim with
       GC collecting below ``GC_START``, each predicted from the first of
       the run, it must move by G for each GC unit less V for each host
       unit, with nothing for map units, within the slack of
       ``pacing_floor``. A run ends where its GC units could have reached
       64 G. While ``FREE_COUNT``
       is above ``RESERVE`` and host units wait, ``HOST_UNITS`` must not
       stand still for longer than 64 relocations that each wait for a
       padded write-back, a translation-page read and a unit read, plus
       one erase and one program (162,600 cycles at the listed timing).
       Every command completes, and the invariants and the directory
       hold after the quiesce. A sample is paced when the free count is
       also above ``RESERVE`` + 1. A run in which no command completes for
       1,000,000 cycles stops there, without the end checks. Fewer than
       200 paced samples, or no
       paced interval with both map and GC units, fails the test
     - Lowest free count, longest placement stop, balance range, map
       units under pacing

Note that the monitor cannot tell a segment load from a write-back's merge
read, so "map unit reads of a held page" counts both. A stale load is
caught by the data it returns (the model checks every read) and by the
invariants after the next write-back.

No /C test compares write amplification, because the greedy model places
no map-stream units and so cannot predict a /C run.

Failed-block, fatal-error, quiesce and register-rule tests
-----------------------------------------------------------

These tests are listed in ``dv/tests/tests_settle.mk`` (``make
test-top-settle``) and ``dv/tests/tests_rules.mk`` (``make
test-top-rules`` and ``make test-top-c-format``) and run in ``make test``.
Each was seen to fail on the design before the change that its rule
describes, except where the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Build
     - Checks
   * - ``err_summary_behind_fail``
     - small, /C
     - The last data word line of die 3 fails while the die's summary
       program is queued behind it and passes before the takeover. No live
       LPN may map into the block once it reads retired, GC must then erase
       the superblock, and the invariants must hold.
   * - ``err_summary_fails_itself``
     - small, /C
     - As ``err_summary_behind_fail``, but the last data word line of die 3
       (page 12) fails on plane 1 and the die's summary program (page 15)
       fails on plane 0. The summary fail must complete while the plane 1
       block still reads unretired, else the test reports its case not
       reached. Both blocks must then read retired, both fails must be
       logged as kind 1 with their die, planes, superblock and page, no
       kind 4 record may be logged, no live LPN may map into either block,
       every written LPN must read back and the invariants must hold.
   * - ``edge_axi_fatal_full``
     - small
     - Drive filled to three quarters with GC collecting, 250 writes of 32
       units queued, and a fatal AXI error (retry limit 0, a read error on a
       missing line). Every accepted command gets exactly one completion,
       with status ok or internal error, within 400,000 cycles, every write
       handle comes back, ``STATUS.FATAL`` is 1 and the host port stays
       closed.
   * - ``edge_axi_fatal_fail``
     - small
     - GC off and no reserve, LPNs 0 to 9,999 written and overwritten until
       ``FREE_COUNT`` reads 0, so the GC stream never opens a superblock.
       With programs of 30,000 cycles, 12 writes of 4 units are read back
       from the buffer and a flush of the first is sent. After a fatal AXI
       error every program that completes fails one plane until the first
       fail. Every command must complete, each failed unit not written since
       must map to lost through ``MAP_*`` and the flush must complete with
       internal error if any unit of those writes was lost. It was not run
       on the design before the change to the GC stream after the fatal
       error, and it fails on the current design at the flush's status (see
       the known issues).
   * - ``edge_axi_fatal_flush_lost``
     - small
     - The same fill, then a write of 4 units and a flush that pads their
       program. After the fatal error plane 0 of that program fails, so the
       write's data is lost, and the flush must complete with internal
       error. It fails on the current design (see the known issues).
   * - ``edge_axi_fatal_many_fails``
     - small
     - The fill of ``edge_axi_fatal_full``, so GC holds a victim at the
       fatal error with free superblocks left. Six writes, each followed by
       a flush, have their programs held and then failed on one plane after
       the fatal error, 5,000 cycles apart, on six different blocks. Every
       command must complete, a flush with internal error only if a write
       it covers lost data, each failed block must get one kind 1 record and every
       failed block must read retired in the end. It passes on the current
       design, so the stop of a fifth failed block in the known issues was
       not seen.
   * - ``quiesce_map_window``
     - small
     - After a quiesce with GC free to run, a ``MAP_*`` read of a line that
       misses and one of a cached line. ``STATUS`` must stay 0xD and no
       flash read or program may be issued for 20,000 cycles, until a host
       read, after which GC goes on.
   * - ``mapc_quiesce_fail``
     - /C
     - Rounds of reads and writes over 80 segments with map-stream programs
       failing at random, then a flush and a quiesce. Once ``CMD.QUIESCE``
       clears, ``STATUS`` must stay 0xD with no flash read or program and no
       host command. Seed 2 fails only the map program placed during the
       quiesce. On the design before the change neither seed reached its
       quiesce check, because the traffic stopped first. With that stop
       mended and the quiesced-state change taken out both seeds pass, so
       the test does not show a scrub that starts after a quiesce.
   * - ``mapc_quiesce_failed_block``
     - /C
     - Rounds as in ``mapc_quiesce_fail``, then one-unit writes that walk
       the map stream round the dies until a write-back program holds one
       translation page and its other plane holds only pads over the live
       copy of a page lower in the block. That plane fails, and the program
       is held at its end until the rest of the flash is idle. Seed 1 fails
       the program that the quiesce itself writes back, and seed 2 fails
       one written back on an eviction and requests the quiesce 20 cycles
       after its completion. When ``STATUS.QUIESCED`` first reads 1 every
       failed block must be retired with its kind 1 record logged. Until the
       next host command ``STATUS`` must stay quiesced and no flash read,
       program or erase may be issued (a segment load of a ``MAP_*`` read
       and the erase of a superblock with no valid unit are allowed) while
       ``TBL_*``, ``DIR_*``, ``MAP_*`` and register reads are made, and the
       directory, translation pages and invariants must match the model.
       Host traffic must then complete. It fails with "case not reached"
       unless the fail completed with the block not yet retired when the
       quiesce was requested. Without the quiesced-state change seed 1
       fails because its quiesce never ends, and seed 2 stopped before its
       case was reached (see the known issues).
   * - ``scrub_map_range``
     - small
     - Owned handles offered with stale contents (``+owned_stale``), and a
       program fail on word line 1 of die 0. Every AXI map access must lie
       inside the map region, and the invariants must hold.
   * - ``errlog_read_location``
     - small, /C
     - Uncorrectable reads of units on die 3, superblock 0, pages 0 and 1.
       Each kind 5 record must carry the unit's die, superblock, page and
       LPN.
   * - ``fill_logical_space``
     - small
     - Every LPN of the logical space written once in 32-unit writes with
       the default watermarks. Every write must complete.
   * - ``pacing_floor``
     - small
     - GC collecting below ``GC_START`` with writes kept queued.
       ``GC_CREDIT``, read LO then HI, must never be below the victim's
       ``-V``, and its moves must match ``HOST_UNITS`` and
       ``STREAM_UNITS[2]``. Moves are predicted only where ``FREE_COUNT``
       plus the superblocks GC has read and not yet erased on every die is
       below ``GC_START``, because the watermarks count a collected
       superblock as free before its erase ends.
   * - ``credit_whole_read``
     - small
     - 1,600 LO-then-HI reads of ``GC_CREDIT`` while the balance crosses
       zero. Each pair must be a value the balance could have had, from
       ``-V`` to 64 G of the victim read before or after it.
   * - ``pace_hold_above_start``
     - small
     - NAND read 200, program 3,000 and erase 10,000 cycles, reset
       watermarks. The drive is filled down to 9 free superblocks, and then
       single-unit writes at random over 5,000 LPNs, at most 4 in flight and
       120 to 200 cycles apart, stream for 450,000 cycles after GC starts.
       ``FREE_COUNT`` must stay at or below ``GC_START`` + 1, which allows
       one victim finished by the relocations in flight when the watermark
       free count reaches ``GC_START``, and ``GC_CREDIT`` must stay within
       ``-V`` and 64 G of the victim read before or after it. The run must
       collect at least 4 victims, none of them with 64 live units or
       fewer, and must not meet the reserve.
   * - ``pace_idle_catch_up``
     - small
     - The set-up of ``pace_hold_above_start``, 150,000 cycles of the
       stream, and then no more writes. ``FREE_COUNT`` must rise above
       ``GC_STOP`` within 255 cycles, a pad timeout and one tPROG, plus
       for each victim needed 120 units of a die at tR and tPROG / 24 each
       and one tBERS. ``GC_CREDIT`` must read exactly 64 G once the GC
       units of one victim since its first sample would take the balance
       read then two units past 64 G, must carry over to the next victim lowered to
       its 64 G at most, and must read 0 once GC has stopped.
   * - ``format_then_serve``
     - /C, /C format build
     - A read and a write sent as soon as ``CMD.FORMAT`` reads 0 must
       complete within 3,000 cycles, and the directory must read unmapped.
       Only the format build, whose directory has 7,168 pages against 256
       superblocks, shows the fault.

GC pacing tests
---------------

These tests take the cases of the design review of the GC pacing that the
interface specification now settles ("APB4 registers and interrupt", the
watermark and pacing paragraphs and "Quiesce"). They are listed in
``dv/tests/tests_pace.mk`` (``make test-top-pace``) and run in ``make
test``. Each writes single units at random over its span (LPNs 0 to
9,999 for the quiesce test and 0 to 5,999 for the balance test) until GC
collects below ``GC_START`` and then keeps such writes queued, except where
the table says otherwise, and each ends with the invariant checks.
Their bounds are worked out in the test source from the NAND times and the
pacing rules, and the known issues give how each behaves on the current
design.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Build
     - Checks
   * - ``pace_quiesce_held``
     - small
     - 32 writes kept queued at tPROG = 1,500, and 16 rounds in which the
       sender stops, a flush is sent and ``CMD.QUIESCE`` is written at once:
       after a random delay, once the victim's valid count (read through
       ``TBL_*``) is 12 or fewer, once it is 0, or just after the victim
       registers change.
       ``STATUS.QUIESCED`` must read 1 within 125,000 cycles with no command
       outstanding and ``CMD.QUIESCE`` clear, no flash read or program may be
       issued in the quiesced state (2,000 to 10,000 cycles), and after the
       next write a command must complete within 125,000 cycles with
       ``STATUS.QUIESCED`` at 0. At least one quiesce must be written with
       the balance negative and writes waiting, and one near a victim's
       end. The test also counts the quiesces during which ``GC_CREDIT``
       read negative with writes still waiting, and the victims whose valid
       count reached 0 during a quiesce with writes waiting, with the
       balance read then. At least one such victim must have ended with the
       balance negative, which is the case of a paced host with no victim
       left to raise the balance. Seeds 1 and 2.
   * - ``pace_reserve_band``
     - small
     - LPNs 0 to 10,239 written once in cold 8-unit writes, then 16
       single-unit writes kept queued on every eighth LPN, at the default
       NAND times and ``PAD_TIMEOUT``, until 120 superblocks have been
       erased. ``FREE_COUNT``, sampled every 200 cycles, must never be below
       ``RESERVE``, and a write whose wait saw no sample at or below
       ``RESERVE`` must complete within 100,000 cycles of its acceptance.
       At least one program must have been padded.
   * - ``pace_credit_bounds``
     - small
     - Four phases of 600 samples with writes over 6,000 and 9,000 LPNs, a
       hot set of 600 LPNs taking 90% of them, and 3,000 LPNs, with pauses
       of 300 to 3,000 cycles before 3% of the samples. A sample reads
       ``GC_VICTIM_VALID`` and ``GC_VICTIM_UNITS``, ``GC_CREDIT`` (LO, then
       HI) and the victim registers again, and only samples whose victim
       registers read the same twice are checked. The balance must lie
       between -V and 64 G of that victim. At least three victims must be
       seen, and the balance must have been negative and within G of 64 G.
   * - ``pace_wear_pair``
     - small
     - ``GC_START`` 11 and ``GC_STOP`` 14. LPNs 5,000 to 7,399 written once
       in cold 8-unit writes, five whole superblocks, and then 32
       single-unit writes kept queued at random over LPNs 0 to 4,999, with
       ``PAD_TIMEOUT`` at 1,000,000 cycles, until every other closed
       superblock has been erased and one of them twice. With GC collecting
       below ``GC_START``, ``WEAR_THRESHOLD`` is written to 1 under the
       stream. Victims are found in the flash log, and their V and U are
       read from the victim registers, sampled about every 70 cycles. Every
       victim after the write is judged as in ``wear_level``, and a
       superblock never erased (W) must be taken. W and the victim after it
       (N) must both read the pair counts, U of 480 and V of ceil((Vw + Vg)
       / 2), with Vw from the model and Vg between the model's bounds on the
       greedy choice at W's moment. N must be greedy and have no more live
       units than that bound of Vg. Each sample of ``GC_CREDIT`` whose
       victim registers read the same twice must lie between -V and 64 G
       of them. From the latch of W to the latch after N the host must
       place units, ``FREE_COUNT`` must stay above ``RESERVE``, and the host
       units must come within the tolerance given in the test source of G /
       V times the live units of W and N. ``HOST_UNITS`` must not stop for
       more than 50,000 cycles while ``FREE_COUNT`` is above ``RESERVE``.
       Seeds 1 and 2.

Cover points
------------

These are the cases the tests aim at. They are not collected as coverage
yet. The model's summary line at the end of each test counts deliveries by
source and completions by status.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Group
     - Points
   * - Read delivery
     - From flash, by copy, zero fill, and a read that mixes all three
   * - Completion status
     - Ok, unmapped, uncorrectable (lost and injected), aborted for each
       cause
   * - Conflicts
     - Read after write, write after read, write after write, trim and
       flush barriers, and a blocked command passed by a younger
       non-conflicting one
   * - Commands in flight
     - 1, 2 to 15, 16 to 127, 128 to 255, 256
   * - Command length
     - 1, 2 to 7, 8 (the cold-stream threshold), 9 to 31, 32
   * - Map engine
     - Hit, miss, hit under miss, miss to a line under write-back, dirty
       eviction
   * - Programs
     - Full, padded by timeout, padded by flush, read by copy while pending,
       overwritten while pending
   * - Suspend
     - A read suspends a program and an erase, counts 1 to 4, and a read
       meeting an operation suspended 4 times
   * - Reset
     - With a program running, a suspend in force, a command half sent, an
       AXI read outstanding, an AXI write outstanding, and a command waiting
       at the host port
   * - Backpressure
     - Completion, buffer command, flash command and AXI request ports,
       each while the others stall
   * - AXI error responses
     - SLVERR and DECERR on R and B, runs of 1 up to the retry limit at 8
       and at 3, a write-back answered with an error while its line is
       updated and pushed out, and a fatal read with writes paced and GC
       collecting

Known issues
============

Each line is a missing feature, a failing test or a missed target, with its
reason. Tests named here are listed in ``dv/known_failures.txt`` and do not
fail ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - GC engine, credit pacing and wear leveling
     - Not built yet. Without GC the drive fills once every superblock has
       been written, and the write-amplification and read-wait targets are
       not measured.
   * - Error handler
     - Not built yet. A program fail keeps its pending program and handles
       and raises a sticky flag instead of being re-issued.
   * - Variant /C
     - The map engine ``aqf_map_nand`` is built and unit-tested, but
       ``aqf_ftl_c``, the allocator's map stream and map-block GC are not
       built, so /C does not run at the top level.
   * - ``unit_mapc_random`` fails
     - The /C map engine runs one segment copy at a time, about 256 buffer
       commands per cached segment of a page written back, so with a small
       cache too few requests complete to reach the test's floor of 1,000
       results (238 seen). Every result it did return was correct.
   * - /C hit latency
     - A segment-cache hit takes 6 cycles plus the buffer read round trip
       (10 to 12 cycles measured in the unit test), over the 4 cycles the
       16-cycle budget gives the map pipeline.
   * - AXI error responses
     - A read or write response other than OKAY is not reported.
   * - Synthesis, formal proofs, coverage and layout
     - Not run yet.

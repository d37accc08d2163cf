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
     - Not built yet. ``aqf_ftl_c`` and its map engine do not exist.
   * - AXI error responses
     - A read or write response other than OKAY is not reported.
   * - Synthesis, formal proofs, coverage and layout
     - Not run yet.

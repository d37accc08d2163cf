Read router
===========

The read router (``aqf_rdroute``) takes the map results of host reads and
decides where each unit is served from. It has no tables. Lookups pass
through it to the allocator without a register, and its only state is a few
small queues, the two read fence counters and the two drain counters.

Routing
-------

The map result context holds the host destination ({tag, unit index}) in its
low 13 bits. The entry decides the path.

.. list-table::
   :header-rows: 1

   * - Entry
     - Action
     - Unit completion
   * - 0xFFFFFFFF (unmapped)
     - ``BufZero`` with ``dest`` on ``buf_cmd``
     - ``UnitUnmapped`` when the ``BufZero`` response comes back
   * - 0xFFFFFFFE (lost), or any other value with bit 31 set
     - None
     - ``UnitUncorrectable`` at once
   * - A result with ``failed`` set (its line failed after a fatal AXI
       error, entry 0xFFFFFFFE)
     - None
     - ``UnitInternalError`` at once
   * - PUA, lookup hits
     - The allocator sends ``BufCopy`` from the unit's handle
     - ``UnitOk`` when the ``BufCopy`` response comes back
   * - PUA, lookup misses
     - Read on ``die_req``
     - ``UnitOk`` on ``FlashPass``, ``UnitUncorrectable`` on
       ``FlashUncorrectable``

A PUA result is offered to the allocator as ``pend_lookup`` in the same
cycle, and the map result is taken when the allocator takes the lookup. The
allocator answers two cycles later. A hit can take longer while the copy
queue of its channel is full, and a miss never waits for that queue (see
Write allocator, Pending lookup and buffer commands). A miss is offered on
``die_req`` in the cycle the answer arrives, so ``die_req_valid_o`` rises two cycles after the
map result is taken when nothing stalls. A read request has:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``cls``
     - ``ClassHostRead``
   * - ``die``, ``block``, ``page``, ``unit``
     - From the PUA (``block`` is the superblock)
   * - ``planes``
     - One-hot plane of the PUA
   * - ``count``, ``to_host``
     - 1, 1
   * - ``handle``, ``ctx``
     - The destination, zero-extended

Completions
-----------

Unit completions come from three places: flash completions on ``die_cpl``,
buffer responses on ``buf_done`` and lost entries. They are merged
round-robin onto ``unit_done``. A flash completion's die, superblock and page
go with it as ``place``, for the error record of an uncorrectable read, and
the other two sources give 0. None is dropped. A source whose turn has not
come is held by its own ready, and lost entries wait in a two-entry queue.

Read fence
----------

GC uses the read fence before an erase. A read is counted from the cycle its
map request is taken until its map result leaves (unmapped or lost), its
``die_req`` handshake, or its lookup hit is taken, against the epoch current
when its map request was taken. The epoch travels in bit 13 of the map
context. ``fence_flip_i`` flips the epoch. ``fence_drained_o`` is high
while the count of the other epoch is zero, so after a flip it rises once
every read counted before the flip is in a die queue or was served from the
buffer. At most four reads wait for lookup answers at a time.

Lookup drain
------------

The allocator keeps a failed or taken-over slot visible to the pending
lookup until every read that could still carry its PUA has passed the
lookup. For that it uses a second pair of counters, kept exactly like the
read fence, with the drain epoch in bit 14 of the map context.
``drain_flip_i`` flips the drain epoch (a flip waits while a lookup is
offered to the map engine and not yet taken), and ``drain_done_o`` is high
while no read of the other epoch is in flight and no flip is waiting. The
allocator flips only after the error handler has seen every swap of the slot
answered, so a read that entered the map after the flip finds the new entry,
and a read that entered before it is counted until its lookup answer has
been taken.

An assertion checks that both counter pairs count the same reads in flight.

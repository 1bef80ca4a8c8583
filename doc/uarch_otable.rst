Order table
===========

The order table (``vq_order_table``) holds every live order under its key of
session and order ID, checks each cancel, partial cancel, replace and execute
against the stored order, and turns every accepted event into book
operations. Orders are kept in a 4-way cuckoo hash with buckets of 4 entries
and a 64-entry stash. Stash entries are moved into the ways by relocation
steps, and entries of a resynchronized symbol are removed by a scrubber. Both
run in slots that carry no table operation.

The unit follows the core-unit convention. It passes one slot a cycle with a
fixed latency of 7 cycles and never stalls.

Storage
-------

============================  ==================================  ===============  ===============
Array                         Organization                        Full             Reduced
============================  ==================================  ===============  ===============
way RAM (4)                   bucket x 4 entries                  8,192 x 648      256 x 616
stash                         registers, entry, live bit, kicks   64               64
generation table              registers, symbol x 4 bits          1,024            64
============================  ==================================  ===============  ===============

Every way RAM sits behind ``vq_ram_1r1w`` with a read latency of 2. An entry
holds a valid bit, the symbol generation at the add, the 38-bit key (session
in the upper 6 bits), symbol, participant, side, price, remaining quantity and
the low 32 bits of the add timestamp. A bucket is written whole, so every
write is a read-modify-write of the bucket read by the same operation.

An entry is live when it is valid and its generation equals the current
generation of its stored symbol. Every other entry is free. Stash entries
carry their own live bit, which a resynchronization clears for every stash
entry of the symbol, so the stash needs no generation lookup.

Pipeline
--------

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
1      slot registered with its table operation, or a background step in an idle
       slot
2      key times each way multiplier, one product per key byte
3      products summed in pairs
4      sums added, top bits give the 4 bucket addresses
5      way RAM reads issued, key compared with all 64 stash entries
6      RAM latency
7      decide and write: forwarding merge, lookup, checks, way and stash writes
out    slot, table response
=====  ==========================================================================

The hash input is ``order_id XOR (session << 26)``. A slot is idle for the
table when it is not a command and carries no add, cancel, partial cancel,
replace or execute with cause ``CAUSE_NONE``.

Decide and write
----------------

Only stage 7 changes table state, one operation a cycle in slot order, so
consecutive operations are serialized. The RAM data reaching stage 7 misses
the bucket writes of the two cycles before it. Each way therefore keeps its
last two bucket writes with their addresses, and the newest matching one
replaces the RAM word. The stash match vector of stages 5 and 6 is updated in
every cycle for the stash entry that stage 7 writes, so it is exact when it
reaches stage 7. Stage 7 reads the stash registers and the generation table
directly.

A lookup takes the live entry with the key from the 16 candidate entries, or
else from the stash. A key is held at most once, live or stale, because an add
of a key held stale overwrites that entry, or clears it from the stash when it
places the order in a way.

=================  =========================================================  ====================
Operation          Outcome                                                    Cause when rejected
=================  =========================================================  ====================
add                stale copy of the key, else the first free entry in way    ``DUP_ORDER`` when
                   order then entry order, else the first free stash entry    live, ``TABLE_FULL``
cancel             entry removed                                              see below
partial, execute   quantity reduced, entry removed at zero                    see below
replace            price and quantity replaced, side and add time kept        see below
=================  =========================================================  ====================

For cancel, partial cancel, replace and execute the checks are made in the
order of the specification: ``UNKNOWN_ORDER`` when the key is not held,
``STALE_ORDER`` when it is held only with an old generation,
``FIELD_MISMATCH`` when participant, symbol or side differ, and
``OVER_RESTING`` when a partial cancel or execute asks for more than the
resting quantity.

Slot results
------------

=======================  ==========================================================
Field                    Value
=======================  ==========================================================
``ot.found``             1 when the key was live before the event
``ot.participant``       stored participant, or the add's
``ot.add_time``          stored add time, or the add's timestamp bits 31:0
``ot.price``             stored price before the event, or the add's price
``ot.qty_before``        stored quantity, 0 for an add
``ot.qty_after``         quantity after the event, 0 when removed
``op``                   add: ``BOOK_ADD`` of the quantity at the price;
                         cancel: ``BOOK_SUB`` of the resting quantity at the
                         stored price; partial and execute: ``BOOK_SUB`` of the
                         message quantity; replace: ``BOOK_SUB`` of the old
                         quantity at the old price
=======================  ==========================================================

Symbol and side of ``op`` are those of the stored order. A rejected event
carries ``BOOK_NONE``, and its ``ot`` holds the stored order for
``DUP_ORDER``, ``FIELD_MISMATCH`` and ``OVER_RESTING`` and is zero otherwise.
An accepted replace puts ``BOOK_ADD`` of the new quantity at the new price,
with ``op.second`` set, into the following slot, which the merge leaves
empty.

Table reads of ``TBL_ORDER`` and ``TBL_SYMBOL`` give ``tbl_resp_o`` in the
cycle the command leaves the unit. An order read returns zero for a key that
is not live, including any session of 64 or more. A symbol read fills bits 7:4
with the generation.

Relocation
----------

In an idle slot the relocation engine takes the lowest stash entry that is
live, not already in flight and under the kick limit of 8, and sends its key
down the pipeline. At stage 7 the step is dropped when the stash entry no
longer holds that live key. Otherwise the entry moves to the first free entry
of its 4 buckets, and ``relocation_o`` is asserted for one cycle. When all 16
candidates are live, the entry displaces the resident at the victim position,
a 4-bit counter of way and entry that advances on every displacement, and the
displaced order takes the freed stash entry with the kick count plus one. Kick
counts are cleared whenever an entry of a way is freed, so orders held at the
limit are tried again once space appears. Several relocation steps can be in
flight, each on its own stash entry.

``stash_full_o`` is asserted for one cycle when the last free stash entry is
taken.

Resynchronization and scrubbing
-------------------------------

``CMD_SYMBOL_RESYNC`` increments the 4-bit generation of its symbol at stage
7, clears the live bits of the stash entries of that symbol, and drops
``resync_ready_o``. Idle slots that relocation does not use carry scrub steps.
A scrub step reads the same bucket address in all 4 ways, clears every stale
entry there, and clears the stash entry whose index equals the low 6 bits of
the address when it is stale. After ``OT_BUCKETS`` scrub steps following the
resynchronization, ``resync_ready_o`` is asserted again. The command register
holds the next resynchronization until then, so at most two generations of a
symbol are ever held and the 4-bit count cannot wrap onto a live entry.

Reset
-----

After reset the unit writes an empty bucket to every address of the 4 ways,
one address a cycle (8,192 cycles at full size, 256 reduced), with the stash,
generations and all pipeline state cleared by the reset. ``init_done_o`` is
then asserted. Table reads during the sweep return zero, and no event may
arrive during it.

Timing
------

Stage 7 holds the longest paths: the bucket compare of the two-entry write
history, 16 key compares and generation lookups, the 64-entry stash priority
select and a 32-bit quantity compare and subtract. It has not been through
synthesis. Should it miss the clock, the generation lookups and RAM-side key
compares move to stage 6, with stage 7 re-checking only the forwarded buckets.

Protocol models
===============

The sequence rules and the sequencer's pipeline are checked by explicit-state
model checking with Rumur, at the smallest sizes at which messages, copies
and slots collide. ``make model`` builds and runs every model outside CI and
fails on the first property that a model violates. The models are in
``dv/protocol``.

=======================  ====================================  =========  ========
Run                      Model and size                        States     Time
=======================  ====================================  =========  ========
``vq_session``           one session, two symbols, three       3,502,357  135 s
                         numbers, ports two deep
``vq_session_pair``      two sessions sharing one symbol, two  5,296,354  216 s
                         numbers, ports one deep
``vq_seq_pipe``          two sessions, two symbols, numbers    1,263,208  103 s
                         0 and 1
``vq_pane``              clamp of 5 panes, widths 0 to 2,      299,598    9 s
                         timestamps 0 to 13
``vq_order_pipe_reloc``  order table pipeline, relocation      442,819    77 s
                         with one generation
``vq_order_pipe_gen``    order table pipeline, generations     616,682    75 s
                         and the scrubber without relocation,
                         stash of 1
=======================  ====================================  =========  ========

The times are those that each verifier reports, on 8 cores shared with
other work, for ``make model-vq_session`` and the other targets named by run.
The two order table runs are from a later ``make model-order``, with a load
average of 20 to 35 on the 8 cores.
Each verifier is compiled with ``-O2 -mcx16``
and idle fields (unused port entries, log entries no rule can read again,
pipeline registers of empty slots) are undefined so that equal futures share
one state. In the order table model these include the rows that forwarding
will replace before they are read, and the result of an operation that the
operation behind it does not read.

Session model
-------------

``vq_session.m`` models the exchange, two ports and the block. For each
session the exchange sends numbered messages on one order key: add, cancel,
partial cancel, replace and execute, each only in a state of the order that
allows it, and messages that the validator rejects after the sequence check.
It also sends heartbeats and replays. Each message is put on each port or
lost there, so copies, losses and the skew between the ports arise from the
interleaving. The merge takes the head of either port. The block applies the
sequence rules, the session-symbol map and the quarantine vector, and an
order table and book reduced to the order's symbol and quantity. Software
resynchronizes sessions and symbols at any time, within the rules below.

The model checks:

* order: the messages of a session are applied in rising numbers, so no
  message is applied twice and none after a later one;
* data: an order that the block holds on a symbol that is neither quarantined
  nor suspect is held by the exchange, after the last message the block took,
  with the same symbol and quantity;
* unexpected messages: an add of an order the block holds, a field mismatch
  or a quantity above the resting one may occur only on a quarantined or
  suspect symbol;
* a gap opens only when a number below the gap message was never taken, so
  a rejected message does not open a false gap;
* ownership: every order that no quarantine covers is in its session's row;
* progress: from every state a state is reachable with no session gap-open
  and no symbol flagged (a liveness property), and no state is without a
  next step.

Software may resynchronize any session in any state, and replays may arrive
at any time. A resynchronization with the start flag may also come while
copies of the session's messages are in either port. Its start number is one
above the last number that the block applied for the session, the lowest
that the specification allows, or the exchange's next number. A
resynchronization without the start flag is made only while no copy of the
session's messages is in a port, as the specification's usage rule for a
session carried on both ports requires. Cover statements check that a start
resynchronization is reached from gap-open and from unsynchronized, and with
a copy of an applied message still in a port, and a cover that is never hit
fails the run.

Under the earlier rules the model held only with two more conditions on
software, and without them it found two counterexamples. In the first, a
session in sequence loses a cancel on both ports, is resynchronized, and is
synchronized by its next message, which leaves the cancelled order in the
book of an unflagged symbol. In the second, a replayed add synchronizes a
resynchronized session on an old number and is applied after the execution
that ended the order. The specification now has two rules that remove both:
a resynchronization of a session in sequence quarantines its row, and a
retransmitted message never synchronizes a session. Each counterexample is a
directed phase of ``make test-seq`` (``lose_resync`` and ``resync_replay``),
which fails with the earlier rules.

Without the condition on copies in a port, the model finds a copy that
arrives through the slower port after a resynchronization without the start
flag, synchronizes the session on its own number and is applied a second
time. With the start flag the same copy is below the start number and is
rejected as a duplicate, and no message is applied twice. A start number
equal to the last applied number fails the order check again, which is why
the specification asks for a number above every applied one. Both failing
versions were run by hand. The late-copy case with the start flag is the
``start_dual`` phase of ``make test-seq``.

Pipeline model
--------------

``vq_seq_pipe.m`` follows the sequencer cycle by cycle from stage 1 to stage
3: the session records read in stage 1 with the bypass from the stage 2
write, the map row read in stage 2 from a RAM that returns the old row for a
read in the cycle of its write, the bypass from the last stage 3 write, and
the quarantine vector, with the quarantine of the row at the resync of a
session in sequence. In every cycle the environment offers an event or a
heartbeat, either with or without the retransmission flag, a session or
symbol resync or an empty slot. Each slot is also
applied whole to a reference when it enters, and the model checks that it
leaves with the reference's cause, gap and quarantined flag, and that the
drained pipeline holds the reference's records, map and quarantine vector.
Removing either bypass makes it fail within 4 slots.

Pane model
----------

``vq_pane.m`` follows the pane stage cycle by cycle: the difference to the
pane end of two slots back and to the previous slot's timestamp, the count of
boundaries with the previous slot's step, the rephase candidates under the
active and the pending width with the version bit, and epochs that load a new
width. Each accepted message is also applied to the pane rule of the
specification, and the model checks the step and the pane end after every
slot. Ignoring the previous slot's step, or taking the active width after a
load, makes it fail.

Order table pipeline model
--------------------------

``vq_order_pipe.m`` follows the order table cycle by cycle from the RAM read
to the write at W: the ways, the stash, every operation in flight with its
RAM data, stash search and view, the rows written at W that are kept for
forwarding, the relocation engine with its busy and parked flags, and the
scrubber. It has the forwarding paths and corrections of the order table's
microarchitecture chapter and no others. Two ways of one bucket of one
entry, a stash of 2 and 3 keys make every key share both buckets, so a third
key needs the stash. In every cycle the environment offers an add or a
partial cancel of any key, an empty slot, or (in the second run) a symbol
resync, and empty slots take relocation or scrub steps. The second run has a
stash of one entry, so there 3 keys fill the table.

The model checks:

* at X2, that the corrected view of the operation equals the table with the
  write at W applied;
* at W, that the change of the table is the serial specification of the
  operation, which keeps every order's data and the order of operations;
* in every state, that no key is held twice, that no stale entry survives a
  finished scrub pass, and that every busy stash entry has its relocation
  step in flight;
* progress: a parked entry waits only while the ways are full, which with the
  kick bound lets relocation go on, and Rumur's deadlock detection finds no
  state without a next step.

Each forwarding path was taken out of the model in turn, and each removal
gave a counterexample, except the stash entry freed just ahead, which 3 keys
in 4 places cannot reach. This was done before the cut described below
(adds of quantity 2 in the first run, a stash of 2 in the second) and has
not been repeated on the cut runs. Each counterexample is a directed phase of
``make test-order`` (``traces``), and its stash-full phase covers the path
the model cannot reach. The model forced these rules of the
microarchitecture chapter: an add of a key held only by a stale entry reuses
that entry, relocation drops a stale stash entry and never displaces a stale
way entry, and a chain that reaches the kick bound is parked until a way
entry is freed.

What the models leave out
-------------------------

* Sizes: the pane clamp is 5 panes in place of 16, widths are 0 to 2 and
  timestamps 0 to 13; sequence numbers do not wrap; sessions have one order
  key.
* The session model gives a start number of one above the last applied
  number or the exchange's next number, and no number between them. In the
  run with two sessions a resynchronization with the start flag waits, like
  one without it, until no copy of the session is in a port. With copies in
  the ports that run was stopped after four minutes with most of its
  liveness check still to do, on course for well over five. Its cover of
  a start resynchronization with a copy in a port is taken out.
* The sequencer pipeline model has only the resynchronization without the
  start flag. The start number's path through the stage 1 bypass is
  checked by ``make test-seq``.
* The pane model takes
  rejected messages as empty slots, which they are to the pane stage, and
  raises and drops commit pending only in cycles of empty slots.
* The validator's checks are one flag per message, and the time skew check is
  left out of the pipeline models.
* The order table model starts at the RAM read, without the hash stages, and
  has one way RAM register where the RTL has two. It therefore forwards from
  W and one row history register where the RTL forwards from W and two. A
  version with both registers (operations entering one stage earlier, a
  second history register) ran past five minutes in both runs, with over
  four million states explored and the queue still growing, and was cut
  back. The second history register is covered by the formal proof and by
  ``make test-order``.
* Replace, execute, over-resting quantities and field mismatches take the
  paths of partial cancel and are left out. Relocation and generations run
  separately.
* Every add has quantity 1, so a partial cancel always removes its order and
  no order is updated in place. With adds of quantity 2 the relocation run
  also updated stash and way entries in place while relocation moved them,
  and it had 2,391,002 states and took 379 s, past five minutes. Updates in
  place during relocation are covered by ``make test-order`` and by the
  formal proof, whose quantities are 1 to 3.
* The run with generations has a stash of one entry. With two, and with the
  scrub step's unused tag still defined, it had 1,085,430 states and took
  319 s. It therefore leaves out a clean step over two stash entries and the
  choice between two free stash entries of which one is stale. The
  relocation run keeps the stash of two, with one generation.
* The order table is an exact map: cuckoo placement, the stash, relocation and
  the scrubber are the order table's own concern. Symbol generations are
  modelled as the removal of the symbol's orders.
* Direct loads, the skew allowance and sketch restarts are left out of the
  pane model, and stream time and the pane number are not compared there,
  since they follow from the step.
* Core and port resets, FIFO overflow counts, and the numbering restart of an
  exchange.

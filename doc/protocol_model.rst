Protocol models
===============

The sequence rules and the sequencer's pipeline are checked by explicit-state
model checking with Rumur, at the smallest sizes at which messages, copies
and slots collide. ``make model`` builds and runs every model outside CI and
fails on the first property that a model violates. The models are in
``dv/protocol``.

======================  ====================================  =========  ========
Run                     Model and size                        States     Time
======================  ====================================  =========  ========
``vq_session``          one session, two symbols, three       751,885    30 s
                        numbers, ports two deep
``vq_session_pair``     two sessions sharing one symbol, two  455,018    20 s
                        numbers, ports one deep
``vq_session_changed``  as ``vq_session``, with both rule     1,308,167  45 s
                        changes and no software rules
``vq_seq_pipe``         two sessions, two symbols, numbers    392,298    30 s
                        0 and 1
``vq_pane``             clamp of 5 panes, widths 0 to 2,      299,598    15 s
                        timestamps 0 to 13
======================  ====================================  =========  ========

The times were taken on 8 cores shared with other work, and the whole of
``make model`` took under 3 minutes. Each verifier is compiled with ``-O2 -mcx16``
and idle fields (unused port entries, log entries no rule can read again,
pipeline registers of empty slots) are undefined so that equal futures share
one state.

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

With the sequence rules as specified, the model holds only under two
software rules, which the environment keeps: a session is resynchronized
only while it is gap-open, and no replay reaches a session between its
resynchronization and its first message. A resynchronization is made only
while no copy of the session's messages is in a port. Without the first rule
the model finds a session in sequence whose cancel is lost on both ports,
then resynchronized, then synchronized by its next message, which leaves
the cancelled order in the book of an unflagged symbol. Without the second it
finds a replayed add that synchronizes a resynchronized session on an old
number and is applied after the execution that ended the order. The run
``vq_session_changed`` shows that two rule changes remove both cases with no
software rule: a resynchronization of a session in sequence quarantines its
row, and a retransmitted message never synchronizes a session. The session
sequencer chapter lists these cases.

Pipeline model
--------------

``vq_seq_pipe.m`` follows the sequencer cycle by cycle from stage 1 to stage
3: the session records read in stage 1 with the bypass from the stage 2
write, the map row read in stage 2 from a RAM that returns the old row for a
read in the cycle of its write, the bypass from the last stage 3 write, and
the quarantine vector. In every cycle the environment offers an event, a
heartbeat, a session or symbol resync or an empty slot. Each slot is also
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

What the models leave out
-------------------------

* Sizes: the pane clamp is 5 panes in place of 16, widths are 0 to 2 and
  timestamps 0 to 13; sequence numbers do not wrap; sessions have one order
  key.
* The pipeline model leaves out the retransmission flag, which only names
  the cause of a message below the expected number. The pane model takes
  rejected messages as empty slots, which they are to the pane stage, and
  raises and drops commit pending only in cycles of empty slots.
* The validator's checks are one flag per message, and the time skew check is
  left out of the pipeline models.
* The order table is an exact map: cuckoo placement, the stash, relocation and
  the scrubber are the order table's own concern. Symbol generations are
  modelled as the removal of the symbol's orders.
* Direct loads, the skew allowance and sketch restarts are left out of the
  pane model, and stream time and the pane number are not compared there,
  since they follow from the step.
* Core and port resets, FIFO overflow counts, and the numbering restart of an
  exchange.

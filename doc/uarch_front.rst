Decoders, merge and validator
=============================

The front of the core pipeline (``vq_front``) takes messages from the two
ingest ports, checks each message's CRC, extracts its fields, merges both
ports into one stream of at most one slot a cycle, places table commands in
empty slots and checks every message against the range rules and the
per-symbol limits. It has one decoder per port (``vq_decoder``), the merge
(``vq_merge``) and the validator (``vq_validator``). Everything runs on the
core clock.

Ports
-----

=====================  ====  ====================  ===============================================
Port                   Dir   Type                  Description
=====================  ====  ====================  ===============================================
``clk_i``              in    logic                 core clock
``rst_ni``             in    logic                 core reset, active low
``msg0_valid_i``       in    logic                 port 0 message presented
``msg0_index_i``       in    logic [31:0]          port 0 message index
``msg0_data_i``        in    logic [255:0]         port 0 message, byte 0 on bits 7:0
``msg0_ready_o``       out   logic                 port 0 message taken with ``msg0_valid_i``
``msg1_*``             \-    \-                    port 1, as port 0
``cmd_valid_i``        in    logic                 table command offered
``cmd_i``              in    ``vq_cmd_t``          table command
``cmd_ready_o``        out   logic                 command taken with ``cmd_valid_i``
``pause_i``            in    logic                 take no messages (commands still pass)
``time_ns_i``          in    logic [63:0]          time input
``merge_valid_o``      out   logic                 ``merge_slot_o`` holds a message or a command
``merge_slot_o``       out   ``vq_slot_t``         merge output, the order of the pipeline
``slot_o``             out   ``vq_slot_t``         validated slot, one a cycle
``tbl_resp_o``         out   ``vq_tbl_resp_t``     limits table read response
``init_done_o``        out   logic                 limits table swept after reset
=====================  ====  ====================  ===============================================

No message and no command is taken before ``init_done_o``.

Every output that goes to another unit comes from a register that drives
that output and nothing else. The whole design is timed from the unit
netlists as written, and the unit is synthesized against the load of the
units that read it, so only such a register can be sized for that load
without slowing the unit's own paths. ``slot_o``, ``tbl_resp_o``,
``init_done_o``, ``msg0_ready_o`` and ``msg1_ready_o`` follow that rule. Each
decoder takes a message on a copy of its ready register, and the decoders and
the merge start on a copy of the validator's sweep flag. Synthesis keeps the
copies apart, and a register's own hold path counts as part of it. Two
outputs are exceptions.

=================  ===============================================================
Output             Reason
=================  ===============================================================
``cmd_ready_o``    It depends on this cycle's ``pause_i`` and on the messages that
                   the merge takes. A registered ready would need a command skid
                   buffer and would change the command handshake. It drives only
                   the control unit's command register.
``merge_slot_o``   Its ``stream_time`` field is ``time_ns_i`` of the same cycle. It
                   goes only to the validator inside the unit and to the testbench.
                   ``merge_valid_o`` is a register.
=================  ===============================================================

Decoders
--------

A decoder takes a message when ``msgN_valid_i`` and ``msgN_ready_o`` are both
high. The message is registered, and in the next stage the fields are
extracted and the CRC-16/CCITT-FALSE is computed as two halves side by side:
bytes 0 to 14 from the initial value 0xFFFF and bytes 15 to 29 from zero.
Because the CRC is linear, the third stage carries the first half's value
across 15 zero bytes and adds the second half's to obtain the CRC of bytes 0
to 29, which is compared with bytes 30 and 31. A message whose CRC differs
gets the cause ``CRC``. A message with a good CRC and a type code outside 1
to 6 gets ``UNKNOWN_TYPE``.

The decoded message, its index and its cause are written into a queue of 4
entries. The decoder counts the messages in its two stages against the
queue's room, and a message never waits inside a stage. ``msgN_ready_o`` is
registered from the count of the next cycle, the message taken and the entry
popped in this cycle included, so it has the value that the count gives in
every cycle, except that it rises one cycle after ``init_done_o``. One port alone is taken every cycle.

Merge
-----

In every cycle the merge puts one slot into its output register, which is
``merge_slot_o``:

#. The slot after a replace is empty. This holds for every message decoded
   as a replace, whatever its later checks give, and such a slot never
   carries a command.
#. Otherwise, unless ``pause_i`` is high, the merge takes the head of a
   decoder queue. When both queues hold a message, the port that was not
   taken last is taken.
#. Otherwise a command offered on ``cmd_valid_i`` is taken.
#. Otherwise the slot is empty.

A message slot carries kind ``SLOT_EVENT``, the port, the message index, the
decoded fields and the decoder's cause. A command slot carries kind
``SLOT_COMMAND`` and the command. Every other field is zero, except
``stream_time``, which on ``merge_slot_o`` is ``time_ns_i`` of the same cycle,
so it is the time of the cycle in which the slot leaves the merge. The
validator registers it with the slot, and the sequencer's skew check uses it.
``merge_valid_o`` is high for message and command slots.

Validator
---------

The validator keeps the limits table, one 96-bit word per symbol in a
``vq_ram_1r1w`` with a read latency of 2:

======  ===============
Bits    Field
======  ===============
31:0    minimum price
63:32   maximum price
95:64   maximum quantity
======  ===============

After reset the table is swept to minimum 0, maximum price 0xFFFFFFFF and
maximum quantity 0xFFFFFFFF, one word a cycle, and ``init_done_o`` rises when
the sweep ends (1,024 cycles at full size, 64 reduced).

Every slot reads the table in the cycle it leaves the merge: a message at its
symbol, a command at its index. A limits write (``CMD_TABLE_WRITE`` on
``TBL_LIMITS`` with an index below the symbol count) writes the table in that
same cycle. Since reads and writes happen in slot order at one point of the
pipeline, an event in the slot right after a write reads the new limits, and
no forwarding is needed. A write with an index out of range changes nothing.

Two cycles later the data arrives and the cause is set to the first failing
check of this list, in which the sequencer later inserts its own causes:

#. ``CRC`` from the decoder
#. ``SESSION_RANGE``: session 64 or more
#. ``UNKNOWN_TYPE`` from the decoder
#. ``SYMBOL_RANGE``: symbol not below the symbol count, heartbeats excepted
#. ``PARTICIPANT_RANGE``: participant not below the participant count,
   heartbeats excepted
#. ``PRICE_RANGE``: add or replace price below the minimum or above the
   maximum
#. ``QTY_RANGE``: add, partial cancel, replace or execute quantity zero or
   above the maximum

A limits read (``CMD_TABLE_READ`` on ``TBL_LIMITS``) returns the word on
``tbl_resp_o`` bits 95:0, valid in the cycle ``slot_o`` carries the command.
An index out of range returns zero, still with ``valid`` set. Other commands
pass unchanged.

Latency
-------

==========================================  ======
Path                                        Cycles
==========================================  ======
message taken to ``merge_slot_o``           4
``merge_slot_o`` to ``slot_o``              3
message taken to ``slot_o``, no contention  7
==========================================  ======

A message waits one more cycle for each message of the other port that the
merge takes before it and for each replace bubble.

Verification
------------

``make test-front`` runs ``tb_front`` on both builds and once more on the full
build from a random register state. The testbench computes the CRC bit by
bit, extracts the fields and applies the cause list and its own copy of the
limits table, all from the message format, and checks every merge slot and
every validator slot against them.

=========================  ==================================================================
Check                      Stimulus
=========================  ==================================================================
CRC                        the check value of ``123456789`` in the testbench's CRC; a bit
                           flipped in each of the 32 bytes of a message
field extraction           a message with every byte distinct, and one of zeros
round-robin                24 messages queued on each port behind a pause; the merge
                           output alternates ports
replace bubble             replaces on both ports with commands waiting; no slot after a
                           replace is used
command insertion          commands alone, during traffic and during a pause
pause                      no message slot while paused, commands taken
limits write, then use     a write and an event on the same symbol in consecutive slots
every cause                each cause alone and the precedence of pairs of them
limits reads               reset values, written values, an index out of range
random traffic             3,600 messages with 6% unknown types, 5% out-of-range fields,
                           8% flipped bits and random pauses, with port stalls of 0% and
                           30%, and 500 limits reads and writes
reset in mid-traffic       a reset with messages in flight, the sweep, then traffic from the
                           first cycle that allows it
=========================  ==================================================================

All three runs pass, and the testbench also runs under Verilator.

Synthesis of ``vq_front`` at full size (``make synth-vq_front``) gives 20,122
cells, 5,596 of them registers, and 32 register-file macros for the limits
table. It meets the 1,739 ps clock at the slow corner before layout with
142.9 ps of slack between registers, on the first CRC half in a decoder, and
29.2 ps on the slot output into its 120 fF load.

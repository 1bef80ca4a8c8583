Control and status
==================

The control and status block (``vq_csr``) is the APB4 slave of the design. It
holds the block's registers, the shadow, pending and active configuration, the
counters by cause, the interrupt status and the table command register. It
watches the slot at the end of the core pipeline to count messages by cause,
to apply a commit at its epoch and to complete table commands. It runs on the
core clock and is reset by the core reset.

The block is made of ``vq_csr`` (APB, registers, configuration and interrupts),
``vq_csr_cmd`` (table commands) and ``vq_csr_counters`` (counters). The
register addresses and field positions are in ``vq_csr_pkg``, and software
finds the same map in ``sw/vq_regs.h``.

Ports
-----

============================================ === ================== ===============================================================
Port                                         Dir Type               Description
============================================ === ================== ===============================================================
``clk_i``                                    in  logic              core clock
``rst_ni``                                   in  logic              core reset, active low
``psel_i`` ... ``pprot_i``                   in  APB4               request, ``paddr_i`` is 12 bits and ``pprot_i`` is ignored
``prdata_o``                                 out logic [31:0]       read data, from a register
``pready_o``                                 out logic              low in reset, high from the first cycle after it
``pslverr_o``                                out logic              error, from a register, high only in a failing access phase
``cfg_pending_o``                            out ``vq_cfg_t``       pending configuration set
``cfg_load_o``                               out logic              pulse, units load the pending set now
``commit_pending_o``                         out logic              a commit waits for its epoch slot
``accepted_any_i``                           in  logic              a message has been accepted since core reset
``port0_cfg_o``, ``port1_cfg_o``             out ``vq_port_cfg_t``  port configuration and enable
``pause_o``                                  out logic              merge pause (``CTRL`` bit 4)
``pane_stats_en_o``                          out logic              ``CTRL`` bit 2
``hh_stats_en_o``                            out logic              ``CTRL`` bit 3
``cmd_valid_o``                              out logic              command offered to the merge, from a register
``cmd_o``                                    out ``vq_cmd_t``       command
``cmd_ready_i``                              in  logic              command taken into an empty slot
``resync_ready_i``                           in  logic              a symbol resync may be offered (order table and pattern tracker)
``release_ready_i``                          in  logic              a throttle release-all may be offered (throttle controller)
``tbl_resp_i``                               in  ``vq_tbl_resp_t``  OR of every unit's table response
``end_slot_i``                               in  ``vq_slot_t``      slot at the end of the pipeline (the alert engine's ``slot_o``)
``init_done_i``                              in  logic              every unit's RAM sweep has finished
``gap_i`` ... ``momentum_eviction_i``        in  logic              event pulses, one count each
``stash_full_i``                             in  logic              order-table stash full, level or pulse
``thr_cmd_done_i``                           in  logic              pulse, a command slot has passed the throttle controller
``thr_raise_i`` ... ``thr_taken_i``          in  logic              throttle counter pulses, one count each
``port0_count_inc_i``, ``port1_count_inc_i`` in  logic [15:0][15:0] per-cycle increments of the port counters
``irq_o``                                    out logic              interrupt, level, from a register
============================================ === ================== ===============================================================

APB interface
-------------

``pready_o`` is low while the core is in reset and high from the first cycle
after it, so every access completes without wait states. An access whose
access phase is held across a reset completes in the second cycle after the
reset ends.

Each access is decided in its setup phase. The read data, the error and one
write strobe per register group (``vq_csr_write_t``) are computed there from
``paddr_i``, ``pwrite_i``, ``pstrb_i`` and the register state, and are
registered beside the address and ``pwdata_i``. Every APB output therefore
comes from a register. APB always follows a setup phase with an access phase,
so a strobe registered in the setup phase is applied at the end of the access
phase without ``penable_i``. ``penable_i`` reaches only the eight strobe
registers, and the strobes that enable the shadow, pending, active and
counter registers start at flip-flops. The first cycle after reset with an access
phase held across the reset is treated as a setup phase.

The address, data and read data registers load in every cycle, so no APB
input drives a wide enable. The access phase uses only what they took at the
end of the setup phase. The error register loads only in the setup phase and
clears otherwise, which keeps ``pslverr_o`` low outside a failing access
phase. ``pwdata_i`` and ``pstrb_i`` must be valid in the setup phase, as APB4
requires.

A write takes effect at the end of its access phase, and the setup phase of
the next transfer is one cycle later at the earliest, so that transfer sees
the write. A read returns the new value, a write to a port register fails once
the previous transfer has set the port's enable, and a write to ``COMMIT`` or
``TBL_CTRL`` sees the busy bit that the previous transfer set. A counter read
in the transfer after a ``COUNTER_CLEAR`` write sees the cleared counter (see
Counters and interrupts).

The read data is one AND-OR over every word below 0x600, selected by two
one-hot fields of the word address, so the read decode is shallow as well.

An access completes with ``pslverr_o`` set, and changes nothing, when it is one
of these:

* a read or write of an unmapped or misaligned address
* a write to a read-only register
* a write with any bit of ``pstrb_i`` low
* a write to ``COMMIT`` while a commit is pending, whatever the data
* a write to ``TBL_CTRL`` while a command is busy
* a write to a port register while that port's enable bit is set

The checks are made in the setup phase, and ``pslverr_o`` is set in the
access phase of the failing access only. A read of a write-only register
returns zero without an error.

The counter block at 0x400 holds 17 registers, ``ACCEPTED`` and one for each
of the 16 reject causes, so it ends at 0x440 (``OVER_RESTING``). The event
counters at 0x480 are 18 and end at 0x4C4 (``THR_TAKEN``). The shadow
registers end at 0x1AC (``THR_CAP3``) and their active copies at 0x2AC.
``VERSION`` reads 0x00010300.

Configuration
-------------

The shadow registers (0x100 to 0x1AC) are written by software. The pattern
and ignition registers from 0x168 on hold fields narrower than a word
(``SPOOF_NUM`` and ``SPOOF_DEN`` 16 bits, ``LAYER_LEVELS`` 6, ``LAYER_TICKS`` 5,
``PATTERN_NS`` and ``IGN_NS`` 30, ``IGN_TICKS`` and ``IGN_DRIVES`` 16), and
``CLASS_ENABLE`` holds the eight class enables, momentum in bit 7. The
throttle registers from 0x194 on are ``THR_CTRL`` (enable in bit 0, maximum
level in bits 5:4), ``THR_CLASS`` (eight bits, as ``CLASS_ENABLE``),
``THR_DURATION`` and ``THR_HOLD`` (whole words, in us) and ``THR_CAP1`` to
``THR_CAP3`` (14 bits each), and they reach the units as the ``thr_*`` fields
of ``vq_cfg_t``, ``thr_cap[0]`` being the cap of level 1. Every reset value is
the specification's. A write of 1 to
bit 0 of ``COMMIT`` copies all of them into the pending set on
``cfg_pending_o`` and sets ``STATUS`` bit 1. The pending set then stays
unchanged until the commit has been applied, because every unit loads it when
the epoch slot reaches that unit.

``cfg_pending_o`` changes in the cycle after the commit write, and
``commit_pending_o`` rises, or ``cfg_load_o`` pulses, 4 cycles later. The
delay gives units time to derive values from the pending set (the pane-width
multiples of the sequencer, the rate-limit tolerance of the alert engine)
before any unit can load it. At that point the commit takes one of two paths.

* If no message has been accepted since the core reset (``accepted_any_i``
  low), ``cfg_load_o`` pulses for one cycle and the commit is applied at once.
  The ``ACTIVE_*`` registers take the new values and ``STATUS`` bit 1 clears.
* Otherwise ``commit_pending_o`` rises and stays high until a slot with
  ``epoch`` set appears on ``end_slot_i``. The commit is then applied in that
  cycle and ``commit_pending_o`` falls.

The sequencer marks the epoch on the next slot that advances the pane number,
so the commit is applied when the last unit has loaded it. Four cycles after
the core reset, ``cfg_load_o`` also pulses once so that every unit loads the
reset values, which the ``ACTIVE_*`` registers show.

A commit is applied at the end of the cycle in which it is decided. A read set
up in that cycle returns the old ``ACTIVE_*`` value with ``STATUS`` bit 1 set,
and a read set up in the next cycle returns the new value with the bit clear.

The pending and active sets are 1,037 bits each, and the pending set is held
twice (see Outputs from registers), so no decision that ends late in a cycle
may reach all of them. Their enables therefore come from two banks of 32
registers, one register for each slice of 33 bits, and each register drives
about 66 loads. Synthesis is told to keep the copies, which it would
otherwise merge.

* The commit copies are loaded in the setup phase of a write of 1 to
  ``COMMIT``, beside the commit strobe, and enable the pending set in the
  access phase.
* The busy copies follow ``STATUS`` bit 1 in every cycle. While no commit is
  busy the active set equals the pending set, so it then loads from the
  pending set in every cycle, and it holds while a commit is busy.

The active set therefore takes a new value one cycle after the commit is
applied. The ``ACTIVE_*`` read takes the pending set whenever the busy copies
are clear, which covers that cycle, so the value that software reads does
not move. An assertion checks that each commit copy equals the commit strobe
and each busy copy equals ``STATUS`` bit 1.

Table commands
--------------

A write to ``TBL_CTRL`` starts a command with the operation and table written,
``TBL_INDEX`` and ``TBL_WDATA0-3``. Any operation code starts a command. The
command is copied into a register, so later writes to ``TBL_INDEX`` or
``TBL_WDATA`` do not change it, and ``TBL_RDATA`` is cleared.

``cmd_valid_o`` is then held with a stable ``cmd_o`` until ``cmd_ready_i``.
A symbol resync is offered only once ``resync_ready_i`` is high, which
``vq_top`` forms as the AND of the order table's and the pattern tracker's
``resync_ready_o``, so the resync waits for both scrubbers' passes. A
throttle release-all (operation 6, whatever the table field) is offered only
once ``release_ready_i`` is high, so a second release-all waits until the
throttle controller's sweep has made a whole pass since the first and the
first has entered the controller's FIFO. Every command also waits for
``init_done_i``, because the merge takes commands once the front end's own
sweep has ended, which can be before the throttle controller's. The offer
is a register, so a waiting command is offered in the cycle after its
ready rises, and other commands in the cycle after the ``TBL_CTRL`` write as
before. Once raised, the offer holds until it is taken.

Once the command has been taken, the next slot of kind command on
``end_slot_i`` is its slot. The command completes when two things have
happened: 8 cycles have passed since that slot, which covers the heavy-hitter
tracker beside the pipeline, and the throttle controller has pulsed
``thr_cmd_done_i``. The controller takes its slots from the alert engine one
cycle ahead of ``end_slot_i`` and passes a command some cycles later, after
its own response, so ``TBL_STATUS`` bit 0 stays set until the command has
passed every unit. The controller pulses its done when the command's slot has
passed its table. A release-all or caps command that then waits at the head
of the line for room in the FIFO does not keep bit 0 set, so a stalled
gateway holds up no later table read, resynchronization or limits write, and
the waiting command is still never overtaken. Only one command is in flight
at a time, so any done pulse while a command is busy is that command's, and
an assertion checks that none comes while the engine is idle. Every valid ``tbl_resp_i``
from the start to the completion is ORed into ``TBL_RDATA``, the
controller's read of table 12 among them. The table field of
``TBL_CTRL`` is four bits and is carried to ``cmd_o`` as written, so a read of
table 11 (momentum) travels exactly as one of table 10. Both are answered by
the pattern tracker no later than the cycle in which their slot leaves the
sketch, well before the slot reaches ``end_slot_i``, and the 256-bit
response fills all eight ``TBL_RDATA`` words, so the command engine needs
nothing for them beyond the OR. On completion
``TBL_STATUS`` bit 0 clears, bit 1 sets and ``CMD_DONE`` is raised.

Counters and interrupts
-----------------------

Every counter input is registered once before it is added, so a counter shows
an event two cycles after its input. A write of 1 to bit 0 of
``COUNTER_CLEAR`` clears every counter. An increment that reaches a counter in
the cycle it is cleared is kept. The clear is registered in a copy of its own
for each counter, so that no single register drives all 1,920 counter bits,
and it chooses between the increment and the sum at the end of the path.
Every counter reads as zero in the cycle after the clearing write, while the
clear is being applied, so a read in the next transfer sees the counters
cleared. An increment in that cycle is ordered after the read.

=========================================  ===============================  ==================
Input                                      Counter                          Interrupt
=========================================  ===============================  ==================
``end_slot_i``, kind event, cause none     ``ACCEPTED``
``end_slot_i``, kind event, other cause    the cause's counter
``gap_i``                                  ``GAPS``                         ``GAP``
``alert_i``                                ``ALERTS``
``suppressed_symbol_i``                    ``SUPPRESSED_SYMBOL``
``suppressed_rate_i``                      ``SUPPRESSED_RATE``
``alert_dropped_i``                        ``ALERT_DROPPED``                ``RECORD_DROPPED``
``stats_dropped_i``                        ``STATS_DROPPED``                ``RECORD_DROPPED``
``overflow_full_i``                        ``OVERFLOW_FULL``
``agg_overflow_i``                         ``AGG_OVERFLOW``
``crossed_i``                              ``CROSSED``
``suspect_i``                              ``SUSPECT_SYMBOLS``              ``SUSPECT``
``relocation_i``                           ``RELOCATIONS``
``eviction_i``                             ``PATTERN_EVICTIONS``
``momentum_eviction_i``                    ``MOMENTUM_EVICTIONS``
``thr_raise_i``                            ``THR_RAISES``
``thr_release_i``                          ``THR_RELEASES``
``thr_software_i``                         ``THR_SOFTWARE``
``thr_deferred_i``                         ``THR_DEFERRED``                 ``THR_DEFERRED``
``thr_taken_i``                            ``THR_TAKEN``
``stash_full_i``, rising                                                    ``STASH_FULL``
``port*_count_inc_i``                      port counters, by the increment
``port*_count_inc_i[FIFO_FULL]`` not zero                                   ``FIFO_OVERFLOW``
``init_done_i``, rising                                                     ``INIT_DONE``
command completion                                                          ``CMD_DONE``
=========================================  ===============================  ==================

An interrupt status bit is set by its source whether or not it is enabled, and
is cleared by writing 1 to it in ``IRQ_STATUS``. A set and a clear in the same
cycle leave the bit set. ``irq_o`` is registered and follows the status one
cycle later. It is high while any enabled status bit is set.

Outputs from registers
----------------------

Every output of the block goes to another unit or to the APB port and
leaves a flip-flop that drives that output and nothing else. Where the block
reads the same value itself, it keeps a copy of its own that is loaded in the
same way, and synthesis is told to keep the copies apart. An assertion checks
that every output copy equals its twin.

==========================================================  =======================================================
Output                                                      Register
==========================================================  =======================================================
``prdata_o``, ``pslverr_o``                                  read data and error registers
``pready_o``                                                 ready register, beside the one that decodes the access
``cfg_pending_o``                                            output copy of the pending set (1,037 bits)
``cfg_load_o``                                               load pulse register
``commit_pending_o``                                         output copy of the epoch wait register
``port0_cfg_o``, ``port1_cfg_o``                             output copies of the port registers and of ``CTRL``
``pause_o``, ``pane_stats_en_o``, ``hh_stats_en_o``          bits of the output copy of ``CTRL``
``cmd_valid_o``                                              output copy of the offer register
``cmd_o``                                                    command register
``irq_o``                                                    interrupt register
==========================================================  =======================================================

There is no exception. The copies cost no cycle: an ordinary command is still
offered in the cycle after the ``TBL_CTRL`` write, a resync or release-all
that waits is offered one cycle after its ready rises, and every other output
changes in the same cycle as before.

Verification
------------

The unit testbench (``make test-csr``) drives APB with a bus-functional master
and checks against a register map and counter model written from the
specification. It runs again from a random start state. A stand-in for the
throttle controller pulses ``thr_cmd_done_i`` 5 cycles after each command
slot on ``end_slot_i``, inside the 8-cycle tail, unless a test holds it back.

=========================================================  ====================================================================
Test                                                       Result
=========================================================  ====================================================================
reset value of every register, by a read of each           184 registers match the specification
every word address read                                    mapped words answer, the rest and misaligned ones are errors
RW registers written and read back, with a strobe low      writable bits only, strobe errors change nothing
writes to RO registers and unmapped words                  errors, values unchanged
port registers while the port is enabled                   errors, while the other port stays writable
commit before the first message                            one load pulse, ``ACTIVE_*`` updated, no epoch request
commit after the first message                             epoch request, second commit refused, applied at the epoch slot only
shadow writes after a commit                               reach the pending set only with the next commit
pattern registers written past their fields, committed     field widths kept, pending set on ``cfg_pending_o``,
and applied at an epoch slot                               ``ACTIVE_*`` at 0x268 to 0x280 change at the epoch only
``PATTERN_EVICTIONS`` pulses, back to back, then a clear   4 counted, ``RELOCATIONS`` unchanged, zero in the next
                                                           transfer, 0x4C8 an error
ignition registers and ``CLASS_ENABLE`` written past       field widths kept, pending set on ``cfg_pending_o``,
their fields, committed and applied at an epoch slot       ``ACTIVE_*`` at 0x284 to 0x290 change at the epoch only
``MOMENTUM_EVICTIONS`` pulses beside the pattern ones      3 and 2 counted, zero after a clear, write an error,
                                                           0x4C8 an error
table read of table 11                                     ``cmd_o`` carries table 11, the 256-bit response fills
                                                           ``TBL_RDATA0-7``
table read with ``cmd_ready_i`` held low                   command held and stable, responses ORed, done after the tail
symbol resync with ``resync_ready_i`` low                  not offered until it rises, other commands not held
throttle registers written past their fields, committed    field widths kept, ``thr_*`` fields of ``cfg_pending_o``,
and applied at an epoch slot                               ``ACTIVE_*`` at 0x294 to 0x2AC change at the epoch only
throttle set with the controller's done pulse held back    fields on ``cmd_o``, busy 20 cycles past the tail, done
                                                           in the cycle after the pulse
throttle refresh with the done pulse inside the tail       busy until the tail ends
release-all with ``release_ready_i`` low                   not offered until it rises; refresh, set and a
                                                           release-all under a low ``resync_ready_i`` not held
read of table 12                                           ``cmd_o`` carries table 12, the controller's response
                                                           fills ``TBL_RDATA0-7``
counters under random traffic, 3,000 cycles                every counter matches the model
32-bit wrap of a port counter                              wraps
``COUNTER_CLEAR``                                          every counter zero
each interrupt source, ``THR_DEFERRED`` included,         status, ``irq_o`` and clearing as specified
enables, W1C
write then read of each RW register, back to back          the written value, also after two writes in a row
port enable, then a port register write at once            error and value kept, accepted once the enable clears
``COMMIT``, then ``STATUS`` and a second ``COMMIT``        commit pending, second commit refused, a later shadow write
                                                           stays out of the pending set
an ``ACTIVE_*`` or ``STATUS`` read set up in the epoch     old value and bit 1 set in the epoch cycle, new value and
slot's cycle or in the next one                            bit 1 clear in the next
``TBL_CTRL``, then status reads and a second start         busy, done and ``TBL_RDATA`` cleared, second start refused,
                                                           command fields from the transfers just before
W1C of ``IRQ_STATUS`` bits, each followed by a read        the cleared bit reads zero, ``irq_o`` low after the last
``COUNTER_CLEAR``, then counter reads at once              zero, and a write of zero clears nothing
errors among valid transfers, all back to back             ``pslverr_o`` in the failing transfer only
reset with a command and a commit in flight                ``pready_o`` low, outputs low, reset values after
reads and writes set up before, in and after a reset       one wait state when the access phase is held across the
                                                           reset and none otherwise, correct data, writes take effect
=========================================================  ====================================================================

The register header that software includes is checked by ``make test-regs``.
A C program compiled with the system compiler (C99, every warning an error)
prints each value that the header defines, and the record and table field
macros applied to each single-bit value and to four patterns. A script compares them with the
testbench's register map and reference model, and with the tables of the
interface specification where those hold no value. A macro that the script
does not know fails the test.

Synthesis
---------

The block was synthesized alone at full size at the slow corner with the
project's constraints (``make synth-vq_csr``), with the throttle registers and
every output copy.

=========  =========  ===========  =============  ===============
Cells      Registers  Area (um2)   Slack, all     Slack, between
                                   paths (ps)     registers (ps)
=========  =========  ===========  =============  ===============
28,502     8,086      4,921        115.6          115.6
=========  =========  ===========  =============  ===============

The clock is met, and the synthesis tool's estimate after layout leaves 4 ps.
The worst path is the carry chain of a 32-bit port counter.

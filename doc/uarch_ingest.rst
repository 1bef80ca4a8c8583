Ingest port
===========

An ingest port (``vq_port``) takes the AXI4-Stream of one 25GbE MAC, checks the
Ethernet, IPv4 and UDP headers of every frame, cuts the UDP payload into
32-byte messages and hands them to the core through a dual-clock message
FIFO. Most of the port runs on the MAC clock. The parser (``vq_ingest``) works
on one beat a cycle and never stalls, so ``mac_tready_o`` is high whenever the
port is out of reset. The write stage (``vq_ingest_write``) numbers the
messages, keeps the frame counts and writes one FIFO entry a cycle. The FIFO
(``vq_msg_fifo``) carries messages and status entries into the core clock
domain, where the port consumes status entries itself and presents only
messages. Each message passes the FIFO as soon as its last byte has arrived,
so a frame's messages do not wait for its UDP checksum.

Ports
-----

=================  ====  =================  ==============================================
Port               Dir   Width              Description
=================  ====  =================  ==============================================
``mac_clk_i``      in    1                  MAC clock, 390.625 MHz
``mac_rst_ni``     in    1                  port reset, released on ``mac_clk_i``
``mac_tdata_i``    in    64                 stream data, byte 0 of a beat on bits 7:0
``mac_tkeep_i``    in    8                  byte enables, contiguous from bit 0
``mac_tlast_i``    in    1                  last beat of a frame
``mac_tuser_i``    in    1                  frame error, valid on the last beat
``mac_tvalid_i``   in    1                  beat valid
``mac_tready_o``   out   1                  ready, low during the port reset and its flush
``clk_i``          in    1                  core clock, 575 MHz
``rst_ni``         in    1                  core reset, released on ``clk_i``
``cfg_i``          in    ``vq_port_cfg_t``  port configuration, core domain
``core_ready_i``   in    1                  core out of reset and swept, core domain
``msg_valid_o``    out   1                  message presented
``msg_index_o``    out   32                 message index
``msg_data_o``     out   256                message, byte 0 on bits 7:0
``msg_ready_i``    in    1                  message taken
``count_inc_o``    out   16 x 16            per-cycle increment of each port counter
=================  ====  =================  ==============================================

``count_inc_o[i]`` is the increment of port counter ``i`` in the order of
``vq_port_count_e``. The core adds it to its 32-bit counter every cycle.

Parser
------

Every beat passes the stages below, one MAC cycle each, whatever frame it
belongs to. Per-frame results are registers that the beats of a frame update
as they pass, so the next frame can follow in the cycle after ``tlast``.

=====  =====================  =============================================================
Cycle  Registers              Work
=====  =====================  =============================================================
0      input                  beat taken when ``tvalid`` and ``tready`` are high
1      header, message        beat index and byte count, header fields, realignment,
                              message buffer
2      landing                message gated by the header checks, message index
3      write stage            choice between a message and a status entry, full check
4      FIFO RAM, pointer      entry written and the Gray write pointer advanced
=====  =====================  =============================================================

Header fields are taken from the beat in which they arrive. The VLAN tag is
recognized in beat 1, and from then on each IPv4 header field is taken at
either of its two possible positions. The UDP header position follows from
the tag and the IHL. An IHL below 5 is taken as 5 for every position, because
such a frame fails the header checks anyway. Addresses and the port are
compared big-endian, with the first byte on the wire in the top byte of the
``vq_port_cfg_t`` field (``mac_addr[47:40]`` is frame byte 0).

The port configuration is copied into the MAC domain in the cycle that the
synchronized enable bit rises. Frames use the copy, so a frame in progress
when software disables the port and rewrites its registers still sees the old
values, and the configuration bits never cross the clock domains while they
change.

Realignment
~~~~~~~~~~~

The payload starts at ``P = L + 4 x IHL + 8`` bytes, where ``L`` is 14, or 18 with
a tag. A window holds the previous and the current beat, and a shifter takes
8 bytes from it at an offset of 1 to 8 bytes. The offset is chosen so that the
shifted word is the UDP header in the beat that holds byte ``P - 1``, and payload
word ``j`` in ``j + 1`` beats later. Every legal header gives a payload offset of
2 modulo 4 (42 to 86 bytes), but the shifter takes any offset. Four payload
words make a message, with byte 0 in bits 7:0. A message is complete in the
beat that holds its last byte, provided that the message lies inside
``UDP length - 8`` and that the beat holds enough valid bytes. Words past the end
of the datagram are shifted but never complete a message.

Checksums
~~~~~~~~~

The IPv4 and UDP checksums are summed over the beats as they pass, in a
pipeline (``vq_ingest_csum``) behind the parser. Stage 1 masks the bytes of each beat by their
position, stage 2 adds the four 16-bit words of the beat, and stage 3 adds
the beat into a 17-bit accumulator that folds its carries back every cycle.
The IPv4 header ends at least five beats before the first message of the
frame completes, and its checksum result is registered four cycles after the
header's last beat, so the header checks are final when the first message
reaches the gate. The UDP sum covers the datagram as the UDP length defines
it, and the pseudo-header is added at the end of the frame.

Frame results
~~~~~~~~~~~~~

The beat with ``tlast`` sends a token down five stages beside the checksum
pipeline. Each stage collects a result in the cycle in which it is final for
the frame and not yet changed by the next one: the header checks in stage 1,
the length and partial-message tests in stage 2, both accumulators in stage 4,
and the causes in stage 5, in the order of the specification's Frame
acceptance table. A frame's counts therefore appear six MAC cycles after its
last beat, behind all of its messages.

Messages and frame counts
-------------------------

A message of a frame that passes its header checks gets the next 32-bit
message index, whether or not the FIFO takes it. The index restarts at zero
with the port reset and is kept through a core reset.

Frame counts gather in 32-bit accumulators on the MAC side, one for each
counter from ``FRAMES`` to ``PARTIAL``. The write stage writes a status entry
(``is_status`` set, ``data[16*i +: 16]`` the increment of counter ``i``) in a cycle
that has no message to write and room in the FIFO. An entry carries each
count whole, or 0x8000 of a count at or above 0x8000, so a long wait for room
loses nothing. The counts leave the accumulators in the cycle that the entry
is written, so status entries are at most every other cycle.

A message that finds the FIFO full is dropped. The drop advances a Gray-coded
counter that the core side samples through a synchronizer, and the difference
between samples is the ``FIFO_FULL`` increment. ``MESSAGES`` counts the
messages that the core takes and ``PORT_RESET`` the messages discarded by a
flush, both on the core side.

Message FIFO
------------

The FIFO holds 32 entries of ``vq_fifo_entry_t`` (289 bits) in ``vq_ram_dc``. The
write pointer lives only in Gray code, and each write toggles the one bit
that changes. The read side keeps a binary pointer and its Gray copy. Each
side sees the other's pointer through a two-stage ``vq_sync``. The write side
counts an entry in flight as written when it checks for room, so an entry is
never written over before it is read.

The read side reads an entry when the FIFO is not empty and its read
register is free or being emptied. Status entries and flushed messages are
consumed at the read register. Every other message moves on to the port's
output register, which is refilled in the cycle that the core takes it, so a
message reaches ``msg_valid_o`` two core cycles after the write pointer
arrives. While the core does not take messages, the port holds 32 entries,
one message in the read register and one presented message.

Every output to the core (``msg_valid_o``, ``msg_index_o``, ``msg_data_o`` and
``count_inc_o``) comes from a register that drives that output and nothing
else. The whole design is timed from the unit netlists as written, and the
unit is synthesized against the load of the units that read it, so only
such a register can be sized for that load without slowing the unit's own
paths. The output register's load and the message count read a copy of the
valid flag, which synthesis keeps apart from it. A register's own hold path
counts as part of it, because the library has no flip-flop with an enable.
``mac_tready_o`` leaves the block and is timed by its port constraint.

The latency from the MAC edge that takes the beat holding a message's last
byte to the core edge at which ``msg_valid_o`` is first sampled high with that
message is four MAC cycles, the synchronizer, one read cycle and the output
register. The unit test measured at most 10.9 core cycles.

Resets
------

The port has two resets. On the MAC clock its logic falls into three reset
domains.

==================================  ======================  ==================================
Logic                               Reset                   Notes
==================================  ======================  ==================================
parser, message index, frame        both resets at once     ``mac_rst_ni`` or'ed with the core
counts, MAC-side synchronizers                              reset on the MAC clock
flush request, ``tready``           port reset              ``mac_rst_ni``
write stage, write pointer, drop    core reset              ``rst_ni`` through ``vq_reset_sync``
count                                                       on the MAC clock
read side, core-side counters       core reset              ``rst_ni``
==================================  ======================  ==================================

Both resets are released on the MAC clock, so the combined reset of the
first domain is released synchronously. Neither reset alone clears the
parser or the frame counts, so work that the port has finished is not lost
with it. Every bit that passes from the parser to the write stage lands in a
register of the write stage before it is used. A core reset that falls close
to a MAC clock edge can then lose or keep the message that was landing, but
the write pointer still moves by at most one Gray step.

Port reset
~~~~~~~~~~

The port reset lowers ``tready`` at once. The beats already taken drain
through the parser, so every message whose last byte has arrived is written
to the FIFO and every frame whose last beat has been taken is counted with
its end-of-frame causes. Two MAC cycles after the reset is asserted, a
synchronized abort returns the beat position and the message index to the
start of a frame. Only the frame in progress is lost. A four-phase handshake
flushes the FIFO.

#. The write side raises the flush request, a register bit that the reset
   sets.
#. The read side sees the synchronized request. Every entry that it reads
   while the request stands is tagged for discard, and so is the entry
   already in its read register. Tagged entries are consumed at once, so
   the flush never waits for the core. A tagged message is counted under
   ``PORT_RESET``, and a tagged status entry is still counted. The message
   in the port's output register is discarded and counted under
   ``PORT_RESET`` as well, unless the core takes it in that cycle. When the
   FIFO is empty the read side raises the acknowledge.
#. The write side, out of reset, drops the request once it sees the
   acknowledge, nothing is left in the parser or the write stage, and its
   synchronized read pointer has reached the write pointer.
#. The read side drops the acknowledge once it sees the request fall, and the
   write side raises ``tready`` once it sees the acknowledge fall.

Every message written before the request falls has therefore been read while
the request stood. So a message that the core has not read at the reset is
discarded and counted, whatever the merge does, and a frame that starts in
the first cycle that ``tready`` is high is received whole. Status entries may
still go out during the handshake and count either way.

Core reset
~~~~~~~~~~

The core reset reaches the MAC side through an asynchronous-assert,
synchronous-release synchronizer and clears, at the same moment as the read
side, everything that holds or samples a FIFO pointer: the write pointer, the
synchronized read pointer, the write stage and the drop count. No register
therefore samples a pointer while it changes, and both pointers start from
zero, so no entry written before the reset is ever read. The entries in the
FIFO are discarded without a count, like every core counter. The parser keeps
running with ``tready`` high.

The frame counts are not reset with the write stage. A second two-stage
synchronizer samples that reset on the MAC clock, and the port sees the
reset in the cycle in which the synchronizer's output first reads it, two
MAC edges after the assertion. The first stage sampled it at the edge before
that cycle, so the beat taken at that edge is the first beat taken after the
assertion. Every decision below is made from the synchronizer's output in
that cycle.

* A token in stage 1 of the end-of-frame pipeline belongs to a frame whose
  last beat was that beat. It is kept and marked not ready.
* The tokens in the later stages, the counts on their way to the write
  stage, the landing register and the accumulators belong to frames that
  ended before the assertion. They are cleared, like the core's counters.
* The message in the parser's output register was cut from that beat. It is
  dropped and takes no index.

From the same cycle the parser sees the core as not ready. A frame in
progress when the reset is seen, or one that starts while the core is not
ready, cuts no more messages and is counted once, under ``DISABLED`` if the
port was disabled at its start and otherwise under ``NOT_READY``, whether it
ends during the reset or after it. These counts wait in the accumulators
until the write stage runs again. Messages cut before the assertion keep
their index, and those that the write stage had not yet written are lost.
A reset asserted close to a MAC edge can be sampled at that edge or at the
next one. The frame, its counts and its last message then all follow the
edge at which the reset was sampled.

Rules at the ports
------------------

The port applies these rules, which the specification's Frame acceptance
section leaves open.

* A frame is a runt when it ends before byte ``L + 4 x max(IHL, 5) + 8``, or
  before the IHL byte.
* All of a frame's counts, ``FRAMES`` and the header causes included, are taken
  at its last beat.
* ``NOT_READY`` also counts a frame during which the core becomes not ready. Its
  messages before that point are delivered, and the frame is not counted
  under ``FRAMES``.
* A datagram whose checksum field is not zero and that did not arrive whole
  counts under ``UDP_CHECKSUM``. With a UDP length below 8 the checksum covers
  the 8-byte UDP header, and the pseudo-header carries the length field as it
  stands.
* Messages are cut to the UDP length even when it exceeds the IPv4 total
  length less the header, in which case ``LENGTH`` is also counted.
* A message index is used by every message cut from a frame that passes,
  including those dropped on a full FIFO or lost at a core reset.

Verification
------------

``make test-ingest`` runs the unit testbench (``tb_ingest``) twice, once from
reset and once with the port's registers started at random values. Its frame
generator builds Ethernet, IPv4 and UDP frames with their checksums and
messages with their CRC, and a reference model written from the specification
gives each frame's counts and messages. The scoreboard matches every
delivered message, its index and its latency, and checks every port counter
against the model after each phase. Near a reset a frame's counts may land
on either side of it, and the check allows both.

==============  ==========================================================================
Phase           Stimulus
==============  ==========================================================================
headers         each header cause, causes that meet, runts at every boundary, each
                end-of-frame cause
offsets         both Ethernet header lengths, IHL 5 to 15, every last-beat byte count
random          600 random frames, mostly good, gaps of 0 to 3 cycles
bubbles         random frames with ``tvalid`` low inside frames
line rate       60 frames of packed messages, back to back, every beat valid
backpressure    random ``msg_ready_i``
fifo full       the core stops reading during packed traffic
fifo depth      42 messages while the core waits, 34 held
count backlog   33,000 one-beat frames behind a held message
enable          frames while disabled, configuration changes, MAC filter off
core ready      frames while the core is not ready
port reset      port reset in line-rate traffic, next frame taken as ``tready`` rises
port flush      port reset with a full FIFO
flush paused    port reset while the core takes nothing, every message flushed
reset at eof    port reset 0 to 6 cycles after the last beat of four frames, every
                frame counted and every message delivered or flushed
reset in frame  core reset three beats before the end of a frame, one ``NOT_READY``
core at eof     core reset of 16 core cycles from 8 MAC cycles after to 3 before the
                edge that takes a frame's last beat, in steps of 0.05 cycle from 1
                after, for an enabled port, a disabled port and a core not ready,
                every counter and the next message index against the reference
core reset      core reset in traffic, then frames while not ready
core flush      core reset with a full FIFO
both resets     both resets at once, then line rate
==============  ==========================================================================

=========================================  =========================================  ==========================
Result                                     Value                                      Make target
=========================================  =========================================  ==========================
message latency, core cycles, maximum      10.9 (at most 12 required)                 ``make test-ingest``
messages lost at line rate                 0                                          ``make test-ingest``
synthesis, cells and registers             11,709 and 3,061, with 7 RAM macros        ``make synth-vq_port``
slack at the slow corner, core and MAC     354 ps and 367 ps                          ``make synth-vq_port``
slack between core registers               926 ps                                     ``make synth-vq_port``
=========================================  =========================================  ==========================

======================================
Leominster-ROC interface specification
======================================

1 Design
========

Leominster-ROC is the digital core of a readout chip for 192 by 256 pixels. Pixels are grouped in
regions of 2 by 2 that share a buffer of six hit entries. A hit waits in its region for the trigger
latency. A trigger selects the hits of one to four consecutive crossings, which are tagged with the
trigger's 6-bit tag, drained column by column, built into an event and sent on one to four serial
lanes. Events leave in the order in which they were requested.

The matrix runs on the 40 MHz bunch-crossing clock ``clk_bx``. The periphery (command decoder,
trigger table, event builder, lanes, configuration and monitoring) runs on the 400 MHz clock
``clk_per``. Every figure in this document that verification needs is given once, here.

2 Ports
=======

2.1 Parameter
-------------

The top level ``lroc_top`` has one parameter.

============ ======= ==================================================================
Parameter    Default Meaning
============ ======= ==================================================================
``N_COL``    32      Number of core columns. The chip has 32. The layout build uses 2.
============ ======= ==================================================================

2.2 Port list
-------------

All ports are listed in the following table. P stands for ``N_COL * 1536``, the number of pixels.

============== ===== =========== ========== =============================================================
Port           Dir   Width       Domain     Function
============== ===== =========== ========== =============================================================
``clk_per``    in    1           --         Periphery clock, 400 MHz
``clk_bx``     in    1           --         Crossing clock, 40 MHz, rising edges coincident with ``clk_per``
``rst_per_n``  in    1           async      Periphery reset, active low
``rst_bx_n``   in    1           async      Matrix reset, active low
``cmd_i``      in    4           clk_bx     Command bits of one crossing from the clock-recovery circuit
``chip_id_i``  in    4           static     Chip ID strap pins (section 4.5)
``tagged_i``   in    1           static     Tagged-block strap pin (section 12.1)
``merge_i``    in    32          clk_bx     Lane word of the merging input from its deserializer
                                            (section 12)
``disc_i``     in    P           async      Discriminator outputs, one per pixel
``inj_o``      out   P           clk_per    Injection strobes, one per pixel
``trim_o``     out   5 P         clk_bx     Threshold trim values, five bits per pixel
``lane_o``     out   128         clk_bx     Four 32-bit lane words, lane k in bits ``32k+31:32k``
``busy_o``     out   1           clk_bx     Trigger table busy
============== ===== =========== ========== =============================================================

``cmd_i`` is driven on the rising ``clk_bx`` edge that starts a crossing and is sampled by the chip
at the next rising edge. ``lane_o`` and ``busy_o`` change only at the rising ``clk_bx`` edge that
starts a crossing and hold their value for that crossing. ``trim_o`` changes only at a rising
``clk_bx`` edge. ``inj_o`` changes at rising ``clk_per`` edges. ``merge_i`` is driven like ``cmd_i``.
``chip_id_i`` and ``tagged_i`` are tied at the module and are sampled only in the last ``clk_per``
cycle of a periphery reset (sections 4.5 and 12.1).

2.3 Pixel addressing
--------------------

A pixel is addressed by its column ``c`` (0 to ``8 N_COL - 1``) and row ``r`` (0 to 191). Its bit in
``disc_i`` and ``inj_o`` is ``192 c + r``, and its trim is ``trim_o[5(192 c + r) + 4 : 5(192 c + r)]``.
The matrix addresses derived from it are given below.

================== =============================== =======
Field              Value                           Width
================== =============================== =======
Core column        ``c / 8``                       5
Region row         ``r / 2``                       7
Region column      ``(c mod 8) / 2``               2
Pixel in region    ``2 (r mod 2) + (c mod 2)``     2
================== =============================== =======

The hit map of a region hit has bit ``b`` set for the pixel with pixel-in-region index ``b``.

3 Clocks, crossing phase and resets
===================================

3.1 Clocks
----------

``clk_per`` runs at exactly ten times ``clk_bx`` and the two have coincident rising edges. Crossing
``n`` is the ``clk_bx`` period that starts at rising edge ``n``. Inside a crossing, the ten
``clk_per`` cycles are phases 0 to 9, and phase 0 starts at the ``clk_bx`` edge. The chip finds the
phase by itself from ``clk_bx``, so no phase signal is needed at the ports.

3.2 Resets
----------

Each reset pin is asserted asynchronously and released synchronously. The chip stretches an
internal reset to at least two crossings, so a pulse of any length on a pin resets the whole of its
domain and is seen by the other domain. A pin released during crossing ``n`` (after the edge that
starts it) ends the internal reset of its domain at the edge that starts crossing ``n + 2``.
Crossing ``E`` below is the first crossing in which neither internal reset is asserted, and crossing
``P`` is the first crossing in which the internal periphery reset is not asserted (``E`` after a
periphery reset alone).

The effect of each reset alone is listed in the following table.

================ ============================================================================================
Reset            Effect
================ ============================================================================================
``rst_per_n``    The periphery returns to its defaults, global registers and counters included. The command
                 decoder is unlocked and decodes nothing. The trigger table is emptied and events in flight
                 are lost without a trailer. ``lane_o`` is all zero and ``busy_o`` is low. The end-of-column
                 FIFOs are emptied. The regions drop every stored entry and store no hit until the stamp
                 reload. Pixel configuration is kept. Luminosity counting is disabled, both histogram
                 banks are cleared and no luminosity block is sent (section 10.5). The chip ID is
                 taken from ``chip_id_i`` again, and the next command trigger is not tag-checked
                 (section 4.6). The tagged bit is taken from ``tagged_i`` again, ``FORWARD`` is
                 cleared, the forwarding queue is emptied and the merging input loses lock
                 (section 12.7).
``rst_bx_n``     Regions, pixel configuration, column bases and end-of-column FIFOs return to their
                 defaults. The discriminator inputs are ignored. Events already in the trigger table are
                 still emitted, in order, with the matrix-reset flag in their trailer and without the hits
                 that the reset erased. The event being built is closed at once. Every other event whose
                 drain had started is drained again after the reset and gets no hits from it. A
                 luminosity nibble that holds a crossing whose hits the reset kept from being formed is
                 flagged (section 10.3).
================ ============================================================================================

After either reset the periphery reloads the region stamps. The reload reaches the regions in crossing
``E + 1``, and a hit of crossing ``h`` is stored only if ``h >= E``. A trigger whose window starts
before crossing ``E`` (trigger crossing ``t`` with ``t - L < E``) carries the gap flag in its header.
The gap flag is decided when the trigger is released, so an event released before a reset keeps its
header flags, and only its trailer's matrix-reset flag marks it (section 6.4).
A write to ``LATENCY`` that takes effect in crossing ``D`` works the same way with ``D`` in place of
``E``: untagged entries are freed, and a trigger with ``t - L < D`` carries the gap flag.
The command decoder needs four sync frames to lock after a periphery reset (section 4.2), so the first
command can take effect in crossing ``P + 21`` at the earliest.

No port accepts a transfer while the logic behind it is in reset. Commands are not decoded, hits are
not stored and lanes send zero words (periphery reset) or carry no hits of the matrix (matrix reset).
``merge_i`` is ignored during a periphery reset, and a matrix reset has no effect on merging.

4 Command interface
===================

4.1 Bit order and frames
------------------------

``cmd_i`` delivers four bits per crossing, ``cmd_i[3]`` first in time. Commands are 16-bit frames
that start at any bit position. Frame bit 15 is sent first. The crossing that carries frame bit 15 is
the frame's first crossing ``F``. A frame spans crossings ``F`` to ``F+3`` when it starts on
``cmd_i[3]``, and ``F`` to ``F+4`` otherwise.

Every frame has the following layout.

========= =========== ===================================================================
Bits      Field       Meaning
========= =========== ===================================================================
15:12     code        Command code
11:2      payload     Ten bits, layout by command
1         parity_high Makes the number of ones in bits 15:8 and bit 1 odd
0         parity_low  Makes the number of ones in bits 7:2 and bit 0 odd
========= =========== ===================================================================

A frame with a wrong parity bit or an unknown code is a bad frame. The sync frame is ``0xF69A``,
and any other frame with code 0xF is a bad frame.
Sync frames also fill every frame slot in which the controller has nothing to send.

4.2 Alignment and lock
----------------------

After reset the decoder is unlocked and searches all 16 bit offsets for the sync frame. It locks at
the end of the fourth consecutive sync frame found at one offset, 16 bits apart. While locked it
decodes a frame every 16 bits at that offset and ignores sync frames at other offsets. It unlocks at
the end of the eighth consecutive bad frame. Any good frame, sync included, ends a run of bad frames.
After a loss of lock the search starts again with the frames whose first bit is in a later crossing
than the first bit of the eighth bad frame, so a sync frame that starts in the same crossing as that
bad frame is not counted. While unlocked no command is executed. The dropped-frame counter counts every bad frame while locked,
every aborted register write or read, and every loss of lock.

4.3 Commands
------------

The commands and their payloads are given below. A command takes effect in crossing ``F+5`` of its
frame. A register write takes effect in crossing ``F+5`` of its last data frame, and a register read
in crossing ``F+5`` of its address frame. Commands with a chip ID are executed only by the chips
that it addresses (section 4.5).

====== ============== ====================================================== =========================
Code   Command        Payload bits 11:2                                      Frames
====== ============== ====================================================== =========================
0x1    Trigger        pattern (11:8), tag (7:2)                              1
0x2    Read request   chip ID (11:8), tag (7:2)                              1
0x3    Clear          chip ID (11:8)                                         1
0x4    BCR            0                                                      1
0x5    ECR            0                                                      1
0x6    Register write chip ID (11:8)                                         4 (then three data frames)
0x7    Register read  chip ID (11:8)                                         2 (then one data frame)
0x9    Injection      0                                                      1
0xA    Data           data byte (11:4), index (3:2)                          only inside a register access
0xF    Sync           fixed frame 0xF69A                                     1
====== ============== ====================================================== =========================

Codes 0x0, 0x8 and 0xB to 0xE are unknown. Bits of the payload that are given as zero are ignored.
A trigger with pattern 0000 is a bad frame.

Trigger
   Pattern bit 11 requests a trigger for crossing ``F``, bit 10 for ``F+1``, bit 9 for ``F+2`` and
   bit 8 for ``F+3``. The frame's tag belongs to its first trigger, and each further trigger of the
   frame carries the next tag. The trigger for crossing ``t`` is released in crossing ``t+5``. A
   trigger frame is executed whole or not at all, since triggers are released only after the whole
   frame has passed its checks.
Read request
   Queues the event with the given tag, in either mode (section 5.6).
Clear
   Section 5.8.
BCR
   The bunch count of crossing ``F`` becomes 0 (section 5.3). The region stamps are reloaded.
ECR
   Triggers released from crossing ``F+5`` on count events from 0.
Register write
   The first frame carries the chip ID. The next three frame slots must hold data frames: index 2
   with the register address, index 0 with the high data byte and index 1 with the low byte, in
   that order. The write takes effect in crossing ``F+5`` of the third data frame.
Register read
   The first frame carries the chip ID, and the next frame slot must hold a data frame with index 2
   and the register address. The register value in crossing ``F+5`` of the address frame is sent in
   a register block (section 7.4).
Injection
   Starts the injection sequence (section 8.2).
Sync
   No operation.

4.4 Bad frames inside a register access
---------------------------------------

A register write or read is aborted, and counted once as a dropped frame, when one of its data slots
holds anything but the expected data frame. If that frame is bad it is counted as well. If it is a
valid command other than data, it is executed as usual, and a register write or read in that slot
starts a new access. A data frame outside a register access, or with the wrong index, is a bad
frame. A loss of lock or a periphery reset ends an access in progress without a further count. These
rules do not depend on the chip ID that the access carries.

4.5 Chip addressing
-------------------

Several chips can share one command line. Each chip takes its chip ID from ``chip_id_i`` through a
synchronizer in the last ``clk_per`` cycle of a periphery reset and holds it in a voted register
(section 9.1) until the next periphery reset, so a change of the pins at any other time has no
effect. ``CHIP_ID`` reads it (section 9.2).

Read request, clear, register write and register read carry a chip ID in bits 11:8 of their first
frame. A chip executes such a command when the ID is its own or 15. IDs 0 to 14 address one chip and
15 addresses every chip of the line, so a chip strapped to 15 executes only commands addressed to
15. Trigger, BCR, ECR, injection and sync carry no chip ID and are executed by every chip, so the
tag, event and bunch counters of the chips of a line follow the same commands.

Every chip parses every frame in the same way, whatever chip ID it carries. Alignment, lock, parity,
bad frames, aborts (section 4.4) and the dropped-frame count are therefore the same on every chip of
a line. Only the execution of a complete register access, read request or clear depends on the ID.
The data frames of an access addressed to another chip are consumed without effect, and a command
addressed to another chip is not counted.

``LATENCY``, ``INJ_CTRL``, ``INJ_DELAY`` and ``INJ_WIDTH`` are line registers. They decide whether and
in which crossing an automatic injection trigger is released (section 8.2), which must be the same on
every chip of a line, because each such trigger takes a tag. A write to a line register is executed
only when it is addressed to 15. A write to a line register addressed to one chip, its own included,
is ignored by every chip and is not counted. A chip is left out of an injection by its pixel
injection enables alone, and then sends the automatic trigger's event without injected hits.

4.6 Rejoining the line after a periphery reset
----------------------------------------------

After a periphery reset of one chip, its tag and event counters start at 0 while the other chips of
the line go on. The first command trigger released after a periphery reset therefore takes the tag
of its frame without a tag check. It sets no tag-error flag, is not counted as a tag error, and takes
the current event count without the move of section 5.3. Every later trigger is checked as usual,
and the further triggers of the same frame follow with the next tags. An automatic injection trigger
released before it takes the next tag as usual (section 5.11) and does not end this state.
``STATUS`` bit 5 (tags checked) is 0 from the periphery reset and is set from the crossing after the
release of that first command trigger (crossing ``t + 6`` for a trigger for crossing ``t``).

A controller brings a reset chip back in step with the other chips of its line by the following
sequence, sent once the chip is locked again (section 3.2):

#. The line registers that do not hold their reset values, written addressed to 15. Every chip of the
   line executes these writes, and a ``LATENCY`` write frees the untagged entries of every chip and
   sets the gap flag as section 8.3 gives.
#. The other registers of the reset chip, written addressed to its ID.
#. An ECR and a BCR.

The next trigger then sets the chip's tag counter to that of the line. From the ECR on, the event
counts of every chip agree with the controller's, and from the BCR on, the bunch counts do (the first
BCR after a periphery reset is not checked, section 5.3). Events triggered before the ECR carry the
reset chip's own event counts. Software reads ``STATUS`` bit 5 to see that tags are checked again and
bit 4 to see that BCRs are.

5 Triggers and events
=====================

5.1 Latency and window
----------------------

``L`` is the programmed latency (register ``LATENCY``, 0 to 500). ``W`` is the programmed window
(register ``WINDOW``, 1 to 4 crossings). A trigger for crossing ``t`` selects the hits whose leading
edge fell in crossings ``t - L`` to ``t - L + W - 1``. The hit of crossing ``t - L + k`` is tagged with
window offset ``k``. ``W`` is taken when the trigger is released, so a ``WINDOW`` write that takes
effect in crossing ``D`` applies to triggers released in crossing ``D`` or later.

A newer trigger ends the window of an older one. If the trigger for crossing ``t'`` follows the
trigger for ``t`` with ``t' < t + W``, the older trigger selects only crossings ``t - L`` to
``t' - L - 1``, and its effective window is ``t' - t``. The header reports the effective window. A hit
takes at most one tag. A lost trigger (section 5.4) ends the window of an older trigger like any other
and selects no hits.

The region stamp counters are 9 bits wide. The effective latency used inside the regions is ``L + 4``
and must stay below 512, which holds for every legal latency.

5.2 Occupancy of the region buffers
-----------------------------------

The rules below decide region overflow exactly. Crossings refer to hit crossings, as seen at
``disc_i``.

* A region hit of crossing ``h`` takes the lowest-numbered free entry (entries 0 to 5). With no free
  entry it is lost and counted as a region loss.
* An entry that holds a hit of crossing ``h`` that no trigger selects is free for a hit of crossing
  ``h + L + 5`` or later.
* An entry that is selected stays occupied until it is drained or dropped. An entry freed by a drain
  grant or a drop that the regions evaluate in crossing ``x`` is free for a hit of crossing ``x - 1`` or
  later.
* The tag-bus word of trigger crossing ``t`` and window offset ``k`` is evaluated by the regions in
  crossing ``t + 6 + k``. The drain of an event reaches the regions in the crossing after its last
  tag-bus word when no other drain is in progress and no drop is waiting (section 5.9), and one entry per
  column is granted in each crossing from then on, in priority order.

5.3 Counters and identifiers
----------------------------

The bunch counter has 12 bits and counts crossings from 0 to ``ORBIT - 1``, then wraps to 0. After a
periphery reset the bunch count of crossing ``P`` is 0. A BCR sets the count of its frame's first
crossing ``F`` to 0. If the count that the chip had for crossing ``F`` was not 0, the BCR is a bunch
error. It is counted and sets the bunch-error flag of the next trigger accepted in crossing
``F + 5`` or later (section 5.4). The first BCR after a periphery reset or after a write to
``ORBIT`` is not checked. Status bit 4 is set while BCRs are checked, that is from the first BCR
after such a reset or write. Every BCR also reloads the region stamps, which changes nothing while
they are in step.

A write to ``ORBIT`` that takes effect in crossing ``W`` applies from the count of crossing ``W - 4``
on. A count of the new ``ORBIT - 1`` or more is followed by 0, so a count of crossing ``W - 5`` at or
above the new ``ORBIT - 1`` is followed by 0 in crossing ``W - 4``, and a lower one counts on. The
bunch count ``bcnt(h)`` of crossing ``h`` is the count defined in this section. Headers, trailers and
the luminosity bins (section 10) carry it. The count that ``BCNT`` reads and that monitoring blocks
carry is kept for the current crossing and can differ from ``bcnt`` between a write to ``ORBIT`` and
the next BCR.

The event counter has 32 bits. Each released trigger takes the current count and advances it by one,
including a trigger that is lost. An ECR taking effect in crossing ``F+5`` sets the count to 0 for the triggers released from that
crossing on. The header
carries bits 15:0 of the count and the bunch count of the trigger crossing ``t``.

The tag counter has 6 bits. Each released trigger takes the current tag and advances it by one. The
trigger's tag from the frame is checked against it. On a mismatch the trigger adopts the frame's tag,
its event count becomes the current count plus ``d``, where ``d`` is the difference of the frame's tag
and the expected tag modulo 64, read as a signed number from -32 to 31, and its header carries the
tag-error flag. The counters continue from the adopted values, so later triggers agree with the
controller. The first command trigger after a periphery reset is not checked (section 4.6).

5.4 Slot states
---------------

The trigger table has 64 slots, one per tag. A slot is in one of the states below and also holds a
queued bit.

========== ===========================================================================================
State      Meaning
========== ===========================================================================================
Free       No event
Pending    Triggered, window still open
Tagged     Window complete, not queued
Requested  Window complete and queued
Reading    Drain started, event being built or waiting to be built
Dropping   Timed out, its drop not yet in the matrix
========== ===========================================================================================

A released trigger finds the slot of its tag. If the slot is Free, the trigger is accepted and the
slot becomes Pending in the crossing of release. If the slot is not Free, the trigger is lost. A
slot that becomes Free after its trailer in crossing ``m`` is Free for a trigger released in
crossing ``m`` or later, and one that becomes Free after its drop in crossing ``m`` for a trigger
released in ``m + 1`` or later. A lost trigger is counted, sets the lost-trigger flag in the header
of the next accepted trigger, and still takes its tag and event count. A bunch error likewise flags
the next accepted trigger. In request mode that event need not be the next one sent, and the flags
are lost with an event that is cleared or times out. The window is complete in the crossing after
its last tag-bus word is evaluated by the regions, and the slot becomes Tagged, or Requested when it
is queued. A Requested slot becomes Reading when its drain starts, and Free in the crossing after
its trailer is handed to the lanes, that is placed in the block stream by the builder. This is never
later than the crossing in which the block that holds the trailer's first bit leaves its lane
(section 7.2), and that block can leave many crossings later, after the hold of section 6.5 or
behind other blocks. A queued Pending slot whose drain can start at once skips Requested: its drain
is written in the crossing of its last tag-bus word's evaluation, and it becomes Reading then. A
clear in that crossing still frees it, and a clear one crossing later finds it Reading.

5.5 Busy
--------

``busy_o`` is high in crossing ``n + 1`` when, at the end of crossing ``n``, 63 or more slots are not
Free, or the slot of the next tag or of the tag after it is not Free. A trigger counts from its
release crossing ``t + 5``, so ``busy_o`` reflects a trigger for crossing ``t`` from crossing ``t + 6``.
A slot that becomes Free in crossing ``m`` counts as Free from the end of crossing ``m``.

After ``busy_o`` rises the controller may send one more trigger, and no further trigger until
``busy_o`` falls. One slot is kept free for that trigger. Because a trigger is seen on ``busy_o`` six
crossings after its own crossing, a controller that has 62 or more events outstanding (triggered and
not yet received) keeps its triggers at least seven crossings apart, so that no more than one
trigger is sent after ``busy_o`` rises. A trigger that finds its slot not Free is lost (section 5.4).

5.6 Readout modes and request queue
-----------------------------------

In automatic mode (``MODE[0] = 0``) every accepted trigger is queued when it is accepted. In request
mode (``MODE[0] = 1``) it waits for a read request. The mode is taken when a trigger is accepted, so
a slot accepted in request mode stays unqueued after ``MODE[0]`` is cleared until it is requested,
cleared or timed out. A read request, in either mode, queues the slot of its tag if it is Pending or
Tagged and not yet queued. A request that finds the slot Free, Requested, Reading or Dropping, or
already queued, is refused and counted as a request error. A slot queued while Pending becomes
Requested in the crossing its window completes. The queue holds up to 64 tags in request order, and
events are emitted in that order.

5.7 Timeout
-----------

A slot that is Tagged and not queued for ``TIMEOUT`` crossings (counted from the crossing it became
Tagged) times out. Slots time out one per crossing, in the order in which they became Tagged, so a
slot that falls due with others (after a ``TIMEOUT`` write) stays Tagged until its turn. A read
request in between queues it and a clear frees it, and neither counts as a timeout. A slot that
times out enters Dropping and is counted. Its tag is dropped in the matrix and it becomes Free in
the crossing after the regions evaluate the drop. ``TIMEOUT = 0`` disables it, and a slot that
became Tagged while it was 0 never times out. When a read request and the timeout meet on one slot
in one crossing, the request wins, and no slot times out in that crossing.

A ``TIMEOUT`` write that takes effect in crossing ``D`` applies to every Tagged slot from crossing
``D + 1``, counted as ever from the crossing each slot became Tagged. A write of 0 holds every timeout
until a nonzero value is written, and a slot that was Tagged before the write of 0 then times out as
usual.

The drop is written in the crossing the slot enters Dropping, unless a clear, a hit-cap drop or an
earlier drop takes that crossing (section 5.9), in which case the slot waits in Dropping. A drop is
evaluated by the regions in the crossing after it is written, so a slot whose drop is written in
crossing ``f`` is Free in ``f + 2``.

5.8 Clear
---------

A clear takes effect in crossing ``F+5``. It ends every open window at once, so the regions evaluate no
further tag-bus word of an earlier trigger from crossing ``F+6`` on. It frees every Pending, Tagged and
Requested slot in that crossing. In crossing ``F+6`` the regions free every tagged entry except those of
the event being drained. Reading events complete as usual. A Dropping slot completes its drop.

5.9 Drain and build
-------------------

The matrix drains one event at a time, in queue order. A drain starts when its slot is Requested and
every column has finished the previous drain. It reaches the regions in the latest of three
crossings: the crossing after the event's last tag-bus word, the crossing after its read request
takes effect (request mode), and the second crossing after the crossing in which the last column
wrote the previous event's end marker. Drops go first, so the drain waits one crossing for each drop
written ahead of it, the drop of a slot that times out while it waits included. Each column grants
one entry per crossing in priority order: lowest region row first, then lowest region column, then
lowest entry. A column writes the event's end marker in the crossing after its last grant of the
event, or in the crossing in which the drain reaches the regions when it holds no entry of the
event. A grant that a full end-of-column FIFO holds back is tried again in the next crossing, so the
marker still follows the last grant. A masked column stores no hits, drops its entries and answers
every drain with the end marker alone.

The event builder starts an event when its slot is Reading and it is next in the queue. It writes the
header, then the hits of columns 0 to ``N_COL - 1`` in column order, then the trailer.

5.10 Hit cap
------------

An event sends at most ``HIT_CAP`` hits. The builder takes ``HIT_CAP`` when it starts an event, so a
write applies from the next event that it starts. When the cap is reached, the event's tag is
dropped in the matrix, so the columns finish at once, and any further hit of the event that reaches
the builder is discarded. A column that still holds entries of the event when the regions evaluate
the drop writes its end marker in the next crossing. The trailer's hit count is the number of hits
sent. If any hit was discarded or dropped, the trailer has the truncation flag and the truncated
count, so that the hits sent plus the truncated count equal the hits that the window selected. An
event whose window selected exactly ``HIT_CAP`` hits or fewer is not truncated.

5.11 Injection triggers
-----------------------

An automatic injection trigger (section 8.2) is released like a command trigger and takes the next tag
and event count without a tag check. Its header carries the injection flag. The controller must count
it. When it meets a command trigger in one release crossing, the command trigger is released and the
injection trigger is lost, counted as a lost trigger and flagged, and takes no tag.
A lost injection trigger takes no event count either, so the controller does not count it. The
lost-trigger flag is set in the header of the command trigger released in that crossing.

6 Event format
==============

6.1 Records
-----------

Events are written as a stream of records packed back to back into the payload of data blocks
(section 7). Bit 63 of a payload comes first in the stream. Every record begins with a 2-bit type.
The hits of an event are written in one of two formats, region records (section 6.3) or tree records
(section 6.6), and the header's format flag tells which.

============ ======================= ==========================================================
Type         Record                  Length
============ ======================= ==========================================================
11           Header                  45 bits
10           Hit, absolute address   20 bits, plus 2 for the offset, plus 4 per fired pixel
01           Hit, row delta          12 bits, plus 2 for the offset, plus 4 per fired pixel
10           Tree, absolute address  22 to 110 bits, in a tree-format event only (section 6.6)
01           Tree, row delta         14 to 102 bits, in a tree-format event only (section 6.6)
00 01        Trailer                 35 bits, plus 16 when truncated
00 00        Padding                 the rest of the block
============ ======================= ==========================================================

A record starts only where at least four bits remain in the block. Fewer remaining bits are zero and
are skipped by the reader.

6.2 Header
----------

The header fields are given below, first field first.

======== ======================================================================
Bits     Field
======== ======================================================================
2        Type 11
16       Event count, bits 15:0
12       Bunch count of the trigger crossing
6        Tag
2        Effective window minus one
6        Flags: tag error, bunch error, lost trigger, desync, gap, injection
1        Format: 0 for region records, 1 for tree records
======== ======================================================================

The header flags have the following meaning.

============= ==============================================================================
Flag          Set when
============= ==============================================================================
tag error     The frame's tag did not match the tag counter (section 5.3)
bunch error   A bunch error occurred since the previous accepted trigger (section 5.3)
lost trigger  A trigger was lost since the previous accepted trigger (section 5.4)
desync        A region stamp mismatch was found and the stamps have not been in step since
              for one effective latency (section 8.3)
gap           The window starts before the stamps were valid or before a latency write
              (section 3.2)
injection     The trigger came from the injection sequencer
============= ==============================================================================

6.3 Hits
--------

A hit record has the fields below, first field first. The absolute form carries the core column and
region row. The delta form is used for every hit that follows a hit of the same core column within the
event, with a region row difference of 0 to 15, and carries that difference instead.

============= ============= =================================================================
Absolute      Delta         Field
============= ============= =================================================================
2 (10)        2 (01)        Type
5             --            Core column
7             --            Region row
--            4             Region row minus that of the previous hit
2             2             Region column
4             4             Hit map
2             2             Window offset, only when the event's effective window is above 1
4 each        4 each        ToT of each fired pixel, in ascending pixel-in-region order
============= ============= =================================================================

The ToT code counts the crossings in which the synchronized discriminator was high, 1 to 14. Code 15
means 15 or more, or that the pixel was still high when its entry expired.

6.4 Trailer
-----------

The trailer fields are listed below.

======== =====================================================================
Bits     Field
======== =====================================================================
4        Type 0001
6        Tag
12       Bunch count, as in the header
10       Hit count, the number of region hits sent
3        Flags: truncated, matrix reset, marker error
16       Truncated count, saturating, only when the truncated flag is set
======== =====================================================================

In the region format each hit record is one region hit. In the tree format each region with a fired
pixel in a tree record is one region hit, so the hit count is the same for the same hits in either
format.

The matrix-reset flag is set in every event that was in the trigger table during a matrix reset,
unless its trailer had already been handed to the lanes. A trailer carries the flag when ``rst_bx_n``
is low at a rising ``clk_per`` edge before the edge at which the trailer is handed over. A trailer
handed over at or before the first such edge keeps the flag clear, and its hits are complete,
although the slot stays Reading until the next crossing. The
marker-error flag is set when a column's end marker carried another tag. The builder then ends that
column and goes on, so the event still completes.

6.5 Packing
-----------

The next record always follows the previous one, across block boundaries, in both formats. When the
builder has sent a trailer and no further record is ready, the partial block waits for the next
event's header for at most ``PACK_HOLD`` crossings and is then closed with padding. A write to
``PACK_HOLD`` applies to a block already waiting, which is closed at once when it has waited that
long (a write of 0 closes it). A one-crossing event at design occupancy has a header, a trailer and
3.7 hits of about 26 bits, about 180 bits with the sync headers, under the 200-bit figure of the
requirements.

A chip strapped to tagged blocks packs its records into the 59-bit record areas of tagged data blocks
and closes the block that holds an event's trailer at once with padding, without waiting for
``PACK_HOLD``, so every event begins a block (section 12.1).

6.6 Tree records
----------------

The ``FORMAT`` bit of ``MODE`` selects the hit format. With 0, the default after reset, the hits of an
event are region records (section 6.3). With 1 they are tree records. The builder samples ``FORMAT``
when it starts an event, so an event never mixes formats, and a write under traffic takes effect from
the next event that the builder starts. Headers, trailers, padding, packing and striping are the same
in both formats.

A tree record carries the hits of one core column, one region row and one window offset: the four
regions of the row side by side, which are 2 pixel rows by 8 pixel columns, 16 pixels. Its fields are
listed below, first field first.

============= ============= =================================================================
Absolute      Delta         Field
============= ============= =================================================================
2 (10)        2 (01)        Type
5             --            Core column
7             --            Region row
--            4             Region row minus that of the previous record
2             2             Window offset, only when the event's effective window is above 1
4 to 30       4 to 30       Hit map as a binary tree
4 each        4 each        ToT of each fired pixel, in leaf order
============= ============= =================================================================

The delta form follows the rule of the region format. It is used for every record that follows a
record of the same core column within the event, with a region row difference of 0 to 15.

The 16 pixels of a record are the leaves of the tree. The pixel with pixel-in-region index ``b`` in
region column ``k`` is leaf ``4 k + b``. The tree halves the leaves four times: region columns 0 and 1
against 2 and 3 (leaf bit 3), one region column against the other (leaf bit 2), pixel row 0 against
pixel row 1 (leaf bit 1), and pixel column 0 against pixel column 1 (leaf bit 0). The lower half is
the left one. Each of the 15 inner nodes that holds a hit writes the code of its two halves, 0 for the
left half only, 10 for the right half only and 11 for both. The code is written in preorder, so a
node's two bits are followed by the code of its left half and then by that of its right half, each
only where that half holds a hit. The root always holds a hit. A single fired pixel takes 4 to 8 code
bits, and 16 fired pixels take 30, so a tree record is 14 to 110 bits long. The ToT fields follow
the code, one for each fired pixel, in ascending leaf order.

As an example, a one-crossing event has hits in core column 3, region row 10, with pixel 0 fired in
region column 0 (ToT 5) and pixel 1 fired in region column 1 (ToT 7). The fired leaves are 0 and 5.
The root writes 0 (leaves 0 to 7 only), node 0-7 writes 11, node 0-3 writes 0 (pixel row 0 only),
node 0-1 writes 0 (leaf 0 only), node 4-7 writes 0, and node 4-5 writes 10 (leaf 5 only). As the
first record of its column the record is absolute, 30 bits in all:

=========== ======= ========= ============ ====== ======
Type        Column  Row       Code         ToT    ToT
=========== ======= ========= ============ ====== ======
10          00011   0001010   01100010     0101   0111
=========== ======= ========= ============ ====== ======

The same two region hits take 24 and 16 bits as region records.

The records of an event follow the drain order. Core columns come in ascending order, and within a
core column the region rows do not decrease. A row of a core column ends in the following cases: a
hit of another region row or core column, a hit of a region that the row's record of the same offset
already holds, the core column's end marker, the hit cap, and the end of the event's hits (the
trailer, or the close of the event by a matrix reset). When a row ends, its records leave in
ascending window offset order, one for each offset that holds a hit, and the hits of the same row that
follow form new records, which have a row delta of 0.

While the block that holds the event's header has not been closed, a row also ends whenever its core
column has no further hit word or end marker waiting and no earlier record of the event is still on
its way to the block stream, so that the first block does not wait for a row that drains over several
crossings. The records that such a row end sends follow one another directly, in ascending offset
order, and the first of them begins in the block that holds the header's last bit.

A row and window offset is therefore sent as one record, except after a repeated region or while the
header's block is open. Two entries of one region take one tag and window offset only when the
region's stamp counter has been upset, so that two of its hits carry one stamp before the reload
that corrects it (section 8.3). No record holds a region twice, and every record is complete, so a
receiver decodes each record by itself.

The hit cap (section 5.10) counts region hits in both formats. A row that the cap cuts leaves as a
record of the hits taken before the cap. When a matrix reset closes an event, the hits already taken
leave as records before the trailer and count as sent.

7 Lanes
=======

7.1 Blocks
----------

A block is 66 bits: a 2-bit sync header followed by a 64-bit payload. The sync header is 01 for a
data block and 10 for a control block. A control block has its type in payload bits 63:56.

============= ======= =================================================================
Block         Type    Payload
============= ======= =================================================================
Data          --      64 bits of the event stream. Tagged: chip ID in 63:60, ``START`` in
                      59, 59 bits of the event stream in 58:0 (section 12.1)
Idle          0x1E    Zero in bits 55:0
Register      0x33    Address in 55:48, data in 47:32, chip ID in 31:28, zero in 27:0
Monitoring    0x4B    Status in 55:40, bunch count in 39:28, counter address in 27:20,
                      counter value in 19:4, chip ID in 3:0
Lumi header   0x55    Nibble number in 55:40, orbits integrated in 39:20, number of bins
                      in 19:8, chip ID in 7:4, flags in 3:0 (section 10.6)
Lumi data     0x66    Chip ID in 55:52, word index in 50:40, bin ``2w`` in 37:19, bin
                      ``2w + 1`` in 18:0, zero elsewhere (section 10.6)
Break         0x78    Chip ID in 55:52, gap causes in 45:40, dropped blocks in 15:0, zero
                      elsewhere (section 12.5)
============= ======= =================================================================

Every control block other than idle carries the chip ID of the chip that formed it, tagged or not,
so a receiver can tell the service blocks of two chips apart on one lane.

7.2 Scrambler and gearbox
-------------------------

The 64 payload bits of every block pass the self-synchronous scrambler ``x^58 + x^39 + 1`` in stream
order, bit 63 first. Each scrambled bit is the data bit XOR the scrambled bits 39 and 58 positions
earlier. The scrambler state is all ones after reset and continues from block to block. Sync headers
are not scrambled.

Each lane sends its blocks as one continuous bit stream, sync header first, and cuts it into one
32-bit word per crossing, bit 31 first. A 66-bit block takes 2.0625 crossings, so 16 blocks fill 33
words. The first word after a periphery reset starts with the sync header of the first block. A block
leaves in the crossing whose lane word carries its first sync-header bit. The sync header is sent in the
order written, so a data block starts with 0 then 1. Only data blocks count for striping (section 7.3).

7.3 Striping
------------

``LANES`` selects one to four active lanes (lanes 0 to ``LANES``). Data blocks are dealt round-robin to
the active lanes, block ``k`` to lane ``k mod n``, counted from reset or from the last change of
``LANES``. A receiver merges them in the same order. A lane with nothing to send sends idle blocks.
Inactive lanes send zero words. A lane that is
switched on again starts like a lane after reset, with its scrambler state all ones. ``LANES`` should be written only while no event is in the trigger
table.
A write taking effect in crossing ``D`` reaches the lanes by crossing ``D + 4``. A lane switched off
sends zero words from then on, and a lane switched on sends the first sync-header bit of its first
block as bit 31 of a lane word. Lanes that stay active continue their block streams and scramblers.
A partial block that waits for ``PACK_HOLD`` (section 6.5) across the write is dealt as the first
block of the new count.

7.4 Service blocks
------------------

Register, monitoring and luminosity blocks are service blocks and are sent on lane 0 only. Lane 0
sends a service block only if none of its seven previous blocks was a service block, so they take at
most one eighth of the lane. Lane 0 chooses each block in the following order: the held service
block when the share allows it, a forwarded block of the merging input (section 12.4), a data block,
and otherwise an idle block. Forwarded blocks count as neither service nor data blocks for the share
and for striping.

Lane 0 holds one service block for its next slot. The held block is chosen from the waiting blocks
in the cycle in which the block held before it is sent, or at once when none is held. A register
block is chosen first. Otherwise a monitoring or a luminosity block is chosen, and when both wait
they take turns: the kind that was chosen less recently goes, and a monitoring block goes first
after a periphery reset. A luminosity block waits in the luminosity unit until it is chosen, and it
is handed over in the cycle in which it is chosen (section 10.4).

Register blocks wait in a queue of four, which includes the held block when it is a register block.
A register read that takes effect in crossing ``D`` is not answered when four register blocks of
earlier reads leave lane 0 after crossing ``D``. A controller that leaves at least 17 crossings
between the register reads that a chip executes never fills its queue, and the register block of
each of its reads leaves lane 0 within 40 crossings of the crossing in which the read takes effect,
with luminosity counting on or off and at every nibble length. Monitoring blocks are sent every
``MON_INTERVAL`` crossings and step through the counters 0x20 to 0x2B and then ``CNT_LOSS[0]`` to
``CNT_LOSS[N_COL-1]``, starting at 0x20 after a periphery reset. ``CNT_LUMI_EXT`` and the counters
of the merging input (0x38 to 0x3C) are not in this rotation. A monitoring block that cannot leave
when it falls due waits. At most one monitoring block waits besides the held block, so blocks that
fall due meanwhile are merged into that one. The rotation advances one counter for each monitoring
block sent, so a merged block carries the next counter of the rotation and no counter is skipped. A
monitoring block's status, bunch count and counter value are taken in one crossing, at most 40
crossings before the block leaves, so the bunch count dates the counter value. A sample taken in the
crossing in which a BCR or an ``ORBIT`` write takes effect may carry the bunch count from before or
after it.

8 Matrix services
=================

8.1 Region front
----------------

A leading edge is a rising edge of an unmasked pixel's synchronized discriminator. The leading edges
of one region in the same crossing form one region hit. A discriminator that rises in crossing ``h``
is a hit of crossing ``h``. ToT is counted while the synchronized discriminator stays high. A pixel
that is still high cannot start a new hit. A discriminator that rises in crossing ``h`` and falls in
crossing ``h + k`` reports ToT code ``k`` (15 for ``k`` of 15 or more). Its entry expires in crossing
``h + L + 6`` (regions' view), so a pixel with ``k >= L + 4`` reports 15 because its write is
cancelled.

8.2 Injection
-------------

An injection command taking effect in crossing ``D`` starts the injection pulse in crossing
``J = D + 1 + INJ_DELAY.coarse``, at phase ``INJ_DELAY.fine`` of that crossing, for ``INJ_WIDTH``
``clk_per`` cycles. ``inj_o`` of every pixel with its injection enable set carries the pulse. With
``INJ_CTRL[0]`` set, an automatic trigger for crossing ``J + L`` follows (section 5.11). The settings are
taken when the command takes effect, and an injection command during a running sequence is ignored.
A sequence runs from crossing ``D`` until its pulse has ended and, with ``INJ_CTRL[0]`` set, its
automatic trigger has been released in crossing ``J + L + 5``.
``INJ_WIDTH = 0`` gives no pulse but still releases the automatic trigger, and a fine phase above 9 acts
as 9. The registers that decide the automatic trigger are line registers (section 4.5), so every chip
of a command line releases the same automatic triggers in the same crossings.

8.3 Stamps and desync
---------------------

The periphery keeps a reference stamp that advances once per crossing and never jumps. It is 0 in
crossing ``P`` (section 3.2), counts modulo 512 and is not changed by a matrix reset, a BCR or a
``LATENCY`` write. The region stamps are reloaded from it on every BCR and after either reset. Every ``DSY_INTERVAL`` crossings
the periphery reads one region stamp, stepping through all regions, and compares it with the
reference. A check takes three crossings from request to answer, and a check that falls due while
the previous one is open is skipped, so ``DSY_INTERVAL`` values of 1 and 2 give a check every third
and every fourth crossing. Each region is therefore checked once in every ``384 N_COL`` checks, in
an order that is not specified. A mismatch is counted and sets the desync status. The desync status
ends one effective latency after the next reload. A header carries the desync status of the crossing
in which its trigger is released. A reload that changes a region's stamp frees that region's
untagged entries and counts them as region losses, except an entry that expires in that crossing,
which is freed without being counted. A region hit allocated in the crossing of such a reload is
lost and counted as well. A write to ``LATENCY`` frees every untagged entry in the matrix the same
way and sets the gap flag as section 3.2 gives. The regions use the new latency from the crossing of
that reload, so the entry freed there without being counted is the one that the new latency expires
in that crossing, and an entry that the old latency would have expired then is counted as a loss.

8.4 Pixel configuration access
------------------------------

Pixel configuration is reached through ``PIX_ADDR``, ``PIX_DATA`` and ``PIX_CMD``. A write to
``PIX_CMD`` in crossing ``D`` reaches the regions in crossing ``D + 1``. Read data is in
``PIX_RDATA`` from crossing ``D + 3`` on. A region stamp read returns the region's stamp of crossing
``D + 1``, which is the reference stamp of ``D + 1`` while the stamps are in step (section 8.3).
Write matrix ignores ``PIX_ADDR``, and write core column uses only its core column field. A core
column of ``N_COL`` or more selects no pixel, and so does a region row above 95 in a write pixel or
read access, so nothing is written and a read returns 0. Such accesses take the usual time. An
access whose crossing ``D + 1`` falls from the crossing in which ``rst_bx_n`` falls to crossing
``E`` of that reset writes nothing and reads 0, and a region stamp read with ``D + 1 = E + 1``
returns 0 as well. A pixel configuration written this way applies to hits of crossing ``D`` and
later. A write to ``COLMASK_LO`` or ``COLMASK_HI`` taking effect in crossing ``D`` masks or unmasks
hits of crossing ``D - 1`` and later, and a masked column frees its stored entries in crossing
``D + 1``. A stamp check of the desync logic waits while a pixel access is in progress.

9 Registers
===========

9.1 Access
----------

Registers have 8-bit addresses and 16 bits of data. Writes take effect in the crossing given in
section 4.3. Writes to read-only or unused addresses are ignored, and reads of unused addresses return
zero. Every bit of the configuration registers 0x01 to 0x12, 0x14 and 0x15 and of ``CHIP_ID`` (the chip
ID and the tagged bit) is stored three times. The
majority of the three drives the logic and is written back into all three copies every ``clk_per``
cycle, and every cycle in which a register needed a correction is counted. An upset of one copy is
therefore corrected in the next cycle and changes nothing else. When two copies of a bit are upset in
one cycle, their value wins the vote, and the register holds it from the next cycle on, written back
into all three copies. That cycle is counted as one correction.

9.2 Register map
----------------

The registers are listed below. Bits not listed read as zero.

======= ================ ====== ======== ===========================================================
Address Name             Access Reset    Fields
======= ================ ====== ======== ===========================================================
0x00    ID               RO     0x1E01   Chip identification
0x01    LATENCY          RW     400      8:0 latency ``L`` in crossings, 0 to 500
0x02    WINDOW           RW     0        1:0 window minus one
0x03    MODE             RW     0        0 request mode, 1 tree format (section 6.6)
0x04    TIMEOUT          RW     4000     15:0 timeout in crossings, 0 disables
0x05    HIT_CAP          RW     1023     9:0 hits per event
0x06    PACK_HOLD        RW     20       7:0 hold of a partial block, crossings
0x07    LANES            RW     0        1:0 active lanes minus one
0x08    COLMASK_LO       RW     0        15:0 mask of core columns 15 to 0
0x09    COLMASK_HI       RW     0        15:0 mask of core columns 31 to 16
0x0A    ORBIT            RW     3564     11:0 orbit length in crossings, 16 or more
0x0B    INJ_CTRL         RW     0        0 automatic trigger after injection
0x0C    INJ_DELAY        RW     0        8:0 coarse delay in crossings, 15:12 fine phase 0 to 9
0x0D    INJ_WIDTH        RW     0        7:0 pulse width in ``clk_per`` cycles
0x0E    MON_INTERVAL     RW     0        15:0 crossings between monitoring blocks, 0 disables
0x0F    DSY_INTERVAL     RW     64       15:0 crossings between stamp checks, 0 disables
0x10    PIX_ADDR         RW     0        15:11 core column, 10:4 region row, 3:2 region column,
                                         1:0 pixel in region
0x11    PIX_DATA         RW     0        6:2 trim, 1 injection enable, 0 mask
0x12    PIX_CMD          RW     0        2:0 access: 1 write pixel, 2 write core column,
                                         3 write matrix, 4 read pixel, 5 read region stamp,
                                         other values start no access
0x13    PIX_RDATA        RO     0        Result of the last read access
0x14    LUMI_CTRL        RW     0        0 luminosity counting enabled, 7:4 nibble length ``k``
                                         (``2^k`` orbits), values below 4 act as 4
0x15    MERGE            RW     0        0 ``FORWARD``: forward the merging input's blocks on lane 0,
                                         on a tagged chip only (section 12.4)
0x20    CNT_FRAMES       RO     0        Dropped frames
0x21    CNT_LOST         RO     0        Lost triggers
0x22    CNT_TAGERR       RO     0        Tag errors
0x23    CNT_BCERR        RO     0        Bunch errors
0x24    CNT_DESYNC       RO     0        Stamp mismatches
0x25    CNT_BUSY         RO     0        Crossings with ``busy_o`` high
0x26    CNT_CORRECT      RO     0        Register corrections
0x27    CNT_REQERR       RO     0        Refused read requests
0x28    CNT_TIMEOUT      RO     0        Timed-out events
0x29    CNT_STALL        RO     0        Crossings in which a column drain stalled on a full FIFO
0x2A    CNT_MARKERR      RO     0        End markers with a wrong tag
0x2B    CNT_TRUNC        RO     0        Truncated events
0x2C    CNT_LUMI_EXT     RO     0        Extended luminosity nibbles
0x30    STATUS           RO     --       0 locked, 1 busy, 2 desync, 3 stamps valid, 4 BCRs checked,
                                         5 tags checked (section 4.6), 6 merging input locked
                                         (section 12.2)
0x31    EVCNT_LO         RO     0        Next event count, bits 15:0
0x32    EVCNT_HI         RO     0        Next event count, bits 31:16
0x33    BCNT             RO     --       Bunch count of the crossing of the read
0x34    NEXT_TAG         RO     0        5:0 next tag
0x35    LUMI_STATUS      RO     --       0 nibble being counted, 1 readout in progress, 2 bank sweep
                                         in progress (section 10.5)
0x36    LUMI_NIBBLE      RO     0        Number of the nibble being counted, 0 while none is
                                         counted
0x37    CHIP_ID          RO     --       3:0 chip ID taken from ``chip_id_i`` at the last periphery
                                         reset (section 4.5), 4 tagged, taken from ``tagged_i``
                                         (section 12.1)
0x38    CNT_MRG_HDR      RO     0        Invalid sync headers of the merging input while locked
0x39    CNT_MRG_TYPE     RO     0        Merging-input control blocks of unknown type dropped
0x3A    CNT_MRG_OWN      RO     0        Merging-input blocks with this chip's ID dropped
0x3B    CNT_MRG_LOCK     RO     0        Losses of lock of the merging input
0x3C    CNT_MRG_FULL     RO     0        Merging-input blocks lost to a full forwarding queue
0x3F    CNT_CLEAR        WO     --       Writing bit 0 set clears every counter
0x40+c  CNT_LOSS[c]      RO     0        Region losses in core column ``c``
======= ================ ====== ======== ===========================================================

``LATENCY``, ``INJ_CTRL``, ``INJ_DELAY`` and ``INJ_WIDTH`` are line registers, written only by writes
addressed to 15 (section 4.5). ``CNT_CLEAR`` reads as zero, and so does ``CNT_LOSS[c]`` for ``c`` of
``N_COL`` or more.
Pixel configuration resets to mask 0, injection enable 0 and trim 16 on a matrix reset. A region
stamp read returns the stamp in bits 8:0, and a pixel read returns the configuration in bits 6:0.

9.3 Counters
------------

Every counter is 16 bits wide, saturates at 0xFFFF, and is cleared by a periphery reset and by a
write to ``CNT_CLEAR``.

Each counted event has a date, and each counter a lag ``n``. A register read or a ``CNT_CLEAR``
write that takes effect in crossing ``R`` includes every event dated ``R - n`` or earlier and none
dated later. A read includes an event when the value it returns counts it, and a ``CNT_CLEAR`` write
when the event is not counted after the write. The events of ``CNT_CORRECT``, ``CNT_MARKERR`` and
``CNT_TRUNC`` fall in single ``clk_per`` cycles, so one dated ``R`` may be included as well. The
dates and lags are given in the following table.

=================================== ========================================================== ===
Counter                             Event date                                                 n
=================================== ========================================================== ===
``CNT_FRAMES``                      Crossing ``F + 5`` of the bad frame, of the frame that     1
                                    aborts an access, or of the eighth bad frame
``CNT_LOST``, ``CNT_TAGERR``        Release crossing of the trigger                            1
``CNT_BCERR``, ``CNT_REQERR``       Crossing ``F + 5`` of the BCR or the read request          1
``CNT_DESYNC``, ``STATUS`` bit 2    Third crossing of the stamp check, in which it is answered 1
``CNT_BUSY``, ``STATUS`` bit 1      Crossing in which ``busy_o`` is high                       0
``CNT_CORRECT``                     ``clk_per`` cycle in which a register needed a correction  1
``CNT_TIMEOUT``                     Crossing in which the slot enters Dropping                 1
``CNT_STALL``                       Crossing in which the column held back its grant           1
``CNT_MARKERR``                     Cycle in which the builder takes the end marker            1
``CNT_TRUNC``                       Cycle in which the builder writes the event's trailer      1
``CNT_LUMI_EXT``                    Section 10.5                                               --
0x38 to 0x3C, ``STATUS`` bit 6      Crossing of the ``merge_i`` word that holds the block's    2
                                    last bit
``CNT_LOSS[c]``                     Crossing in which the regions evaluate the loss: ``h + 2`` 2
                                    for a hit of crossing ``h``, the reload's crossing for a
                                    stamp reload
=================================== ========================================================== ===

A region hit of crossing ``h`` lost to overflow is therefore first read in crossing ``h + 4``. The
builder writes a trailer before it hands the trailer to the lanes, so a read includes every
truncated event whose trailer was handed over in crossing ``R - 1`` or earlier, and possibly some
whose trailers still wait. An event that falls in the ``clk_per`` cycle of a ``CNT_CLEAR`` write is
lost to the clear.

10 Luminosity counts
====================

10.1 Counts and bins
--------------------

The chip counts region hits by bunch crossing for the luminosity measurement. The region hits of each
crossing are added to one bin of a histogram that has one bin per bunch count. The histogram is
integrated over a lumi nibble of ``2^k`` orbits and sent on lane 0 as luminosity blocks while the next
nibble is counted. Counting is enabled by ``LUMI_CTRL`` bit 0 and is off after a periphery reset.

Every region hit that a region forms (section 8.1) is counted once, whether the region stores it or
loses it to overflow, and also when it is lost in the crossing of a stamp reload (section 8.3).
Injected hits are counted like any other. A hit that no region forms is not counted. These are the
hits of masked pixels and masked core columns, the hits of regions whose stamps are not valid
(section 3.2), and the hits that a matrix reset keeps the regions from forming. When ``rst_bx_n``
falls in crossing ``m`` (after the edge that starts ``m``, up to the edge that ends it), these are the
hits of crossings ``m - 1`` to ``E - 1``, with ``E`` as in section 3.2. They are exactly the hits that
are neither stored nor counted as a region loss.

A region hit of crossing ``h`` (its discriminator rises in crossing ``h``) is counted in bin
``bcnt(h)``, the bunch count of crossing ``h`` (section 5.3). This is the bunch count in the header of
a trigger for crossing ``h``. A hit read out at window offset ``k`` of the trigger for crossing ``t``
is a hit of crossing ``t - L + k`` (section 5.1), so a hit of crossing ``h`` read out at offset 0
carries ``bcnt(h + L)`` in its header and is counted in bin ``bcnt(h)``, ``L`` crossings earlier.

Every crossing is integrated, also one without hits, so the count of a crossing (0 to ``384 N_COL``)
is added to the bin of its bunch count. A bin is 19 bits wide and saturates at ``2^19 - 1``
(524,287).

The counts of crossing ``h`` reach the luminosity unit in crossing ``h + 8``, together with the marks
of section 10.3. A write to ``LUMI_CTRL`` that takes effect in crossing ``W`` therefore applies from the
counts of crossing ``W - 8`` on, for the enable bit and for ``k`` alike.

10.2 Nibbles
------------

An orbit start is a crossing ``h`` with ``bcnt(h) = 0``. A nibble begins at an orbit start and holds
every crossing up to the orbit start at which the next nibble begins, or up to the end of counting.
The orbits integrated of a nibble are the orbit starts that it holds, its first crossing included.

At every orbit start after its first crossing the chip compares the orbits integrated so far with
``2^k``, where ``k`` is ``LUMI_CTRL`` bits 7:4 as it applies to the counts of that orbit start
(section 10.1), and 4 when the field is below 4. A nibble that holds ``2^k`` orbits or more ends at this
orbit start when the readout of the previous nibble is complete, and the orbit start begins the next
nibble. Otherwise the nibble goes on (section 10.4). A change of ``k`` during a nibble therefore
applies to the nibble being counted, and a nibble that already holds more orbits than the new
``2^k`` ends at the next orbit start at which the readout is complete.

The number of bins of a nibble is the highest bunch count of the crossings it holds, plus one. It
covers every bin that the nibble counted, also when ``ORBIT`` was raised during the nibble. ``ORBIT``
is 16 or more (section 9.2), so a nibble has at most 4,095 bins. The nibble number is 0 for the first
nibble after counting is enabled and one more for each further nibble, modulo ``2^16``. The orbits
integrated saturate at ``2^20 - 1``.

10.3 Flags
----------

Each nibble has four flags, which its header carries (section 10.6). They are listed below.

===== ============== ===============================================================================
Bit   Flag           Set when
===== ============== ===============================================================================
0     Extended       The nibble went on past ``2^k`` orbits because a readout was not complete
                     (section 10.4)
1     Orbit length   The nibble holds a crossing with an orbit mark
2     Matrix reset   The nibble holds a crossing whose hits a matrix reset kept the regions from
                     forming (section 10.1)
3     Saturated bin  A bin of the nibble holds ``2^19 - 1``
===== ============== ===============================================================================

Orbit marks are set on the following crossings:

* A BCR whose frame's first crossing is ``F`` marks crossing ``F - 1`` when the count that the chip had
  for crossing ``F`` was not 0, whether or not the BCR is checked (section 5.3). Crossing ``F - 1`` is
  the last crossing of the orbit that the BCR shortened or lengthened. A BCR that finds the count at 0
  sets no mark.
* A write to ``ORBIT`` that takes effect in crossing ``W`` marks crossing ``W - 5``, the last crossing
  counted with the old length (section 5.3), also when it writes the value that ``ORBIT`` holds.

A nibble that holds an orbit of a length other than that of its first orbit therefore has the
orbit-length flag. A mark on a crossing that no nibble holds (counting disabled, or before the first
nibble) sets no flag.

10.4 Banks, readout and extension
---------------------------------

The chip holds two histogram banks of 2,048 words. Word ``w`` of a bank holds the bins of bunch counts
``2w`` and ``2w + 1``. One bank accumulates the nibble being counted while the other is read out. When
a nibble ends, the banks swap. The bank of the ended nibble is read out, and the other bank, which its
own readout has left all zero, accumulates the next nibble from its first crossing on.

The readout of a nibble with ``B`` bins sends the header block and then one data block for each word
``w`` from 0 to ``(B - 1) / 2``, rounded down, in ascending order. Each word is cleared as it is read.
When ``B`` is odd the second bin of the last word is 0. The blocks are service blocks of lane 0
(section 7.4). A luminosity block is handed over in the cycle in which lane 0 chooses it as its held
service block, and the readout is complete when its last data block has been handed over. The header
of the next nibble follows the last data block, so the blocks of two nibbles never interleave.

A nibble that holds ``2^k`` orbits at an orbit start while the readout of the previous nibble is not
complete is extended by whole orbits. The orbit start is counted as one more orbit of the nibble, the
nibble's extended flag is set, and ``CNT_LUMI_EXT`` counts the nibble once, at its first extension.
The check is repeated at every following orbit start until the readout is complete. No count is lost,
and none is added to another nibble.

Whether a readout is complete at an orbit start follows from lane 0 as a receiver sees it. Let ``X``
be the crossing in which the last data block of the readout leaves lane 0 (section 7.2). At the orbit
start of crossing ``h`` the readout is complete when ``X <= h + 24`` and not complete when
``X >= h + 27``. For ``X = h + 25`` and ``X = h + 26`` the chip may decide either way. The window
holds the phase in which the block is handed over and the 16 or 17 crossings in which lane 0 sends
the eight blocks from one service block to the next.

A readout of ``B`` bins is ``1 + (B + 1) / 2`` blocks, rounded down. With lane 0's share to itself a
luminosity block leaves every eight blocks of 66 bits, 16.5 crossings, so the readout of a full
3,564-bunch orbit takes about 29,400 crossings, 8.3 orbits. Monitoring and register blocks lengthen
it. A nibble shorter than its readout is extended.

10.5 Enable, disable and resets
-------------------------------

Counting is enabled by a write that sets ``LUMI_CTRL`` bit 0 while it is clear. A write that keeps it
set changes only ``k``. When counting is enabled by a write that takes effect in crossing ``W``, the
bank that is not being read out is cleared by a sweep of 2,048 ``clk_per`` cycles. The first nibble
begins at the first orbit start ``h`` with ``h >= W + 197``. It is nibble 0. A readout in progress
continues and clears its own bank, and the first nibble then ends only at an orbit start at which that
readout is complete (section 10.4).

When counting is disabled by a write that takes effect in crossing ``W``, the counts of crossings
``W - 8`` and later are not added, and the nibble being counted is discarded. No block of it is sent,
and its bank is cleared by the sweep of the next enable. A nibble ended by an orbit start of crossing
``W - 9`` or earlier is read out in full. A readout in progress completes. With counting disabled and
no readout in progress, lane 0 carries no luminosity block, so every lane stream is that of release
1.1.

A periphery reset ends counting and any readout at once, without a further block. ``LUMI_CTRL``,
``CNT_LUMI_EXT`` and ``LUMI_NIBBLE`` return to 0. Both banks are cleared by a sweep of 2,048 ``clk_per``
cycles that starts in crossing ``P``. A receiver sees the luminosity blocks sent before the reset,
possibly a header followed by fewer data blocks than it announces, and then the zero words of the
reset. Counting can be enabled during the sweep, and the rule for the first nibble holds unchanged.

A matrix reset changes no luminosity state. The crossings whose hits it keeps the regions from forming
add 0 to their bins and set the matrix-reset flag of the nibble that holds them. A readout in progress
is not affected.

``LUMI_STATUS`` gives the state of the unit. Bit 0 is set while a nibble is counted, bit 1 from the
end of a nibble until its readout is complete, and bit 2 while a bank is swept. ``LUMI_NIBBLE`` holds
the number of the nibble being counted, and 0 while none is counted.

A register read that takes effect in crossing ``R`` returns the value of phase 2 of ``R``. The
changes of ``LUMI_STATUS``, ``LUMI_NIBBLE`` and ``CNT_LUMI_EXT`` reach the reads as given in the
following table, where ``h`` is the crossing of the orbit start that decides the change (section
10.2). A read before the crossing given returns the value before the change, and a read from that
crossing on returns the value after it.

==================================================================== ===========================
Change                                                               First read that returns it
==================================================================== ===========================
First nibble after an enable begins: bit 0 set                       ``R = h + 9``
Nibble ends: bit 1 set, ``LUMI_NIBBLE`` one more                     ``R = h + 9``
Nibble extended for the first time: ``CNT_LUMI_EXT`` one more        ``R = h + 9``
Readout complete: bit 1 clear                                        ``R = X0``, as below
Counting disabled in crossing ``W``: bit 0 and ``LUMI_NIBBLE`` to 0  ``R = W + 1``
Counting enabled in crossing ``W``: bit 2 set                        ``R = W + 1``
Sweep of that enable ends: bit 2 clear                               ``R = W + 206``
Sweep after a periphery reset ends: bit 2 clear                      ``R = P + 205``
==================================================================== ===========================

A readout is complete when its last data block is handed over, which happens in the cycle in which
lane 0 takes the service block held before it for sending (section 7.4). ``X0`` is the crossing in
which that service block leaves lane 0. It is the eighth block before the last data block on lane 0
and can be a register, monitoring or luminosity block. With ``X`` the crossing in which the last
data block leaves, ``X0 = X - 16`` when the block's first sync-header bit is one of bits 15:0 of its
lane word, and ``X0 = X - 17`` when it is one of bits 31:16.

The rule for bit 2 after an enable holds also for an enable that takes effect during the sweep after
a periphery reset. Register writes apply at crossings, so ``LUMI_CTRL`` never changes twice within
one crossing.

10.6 Luminosity blocks
----------------------

A nibble is sent as one header block followed by its data blocks (section 10.4). Both are control
blocks (section 7.1). The header block's payload is given in the following table. Bits not listed are
zero.

======= ================== =========================================================================
Bits    Field              Value
======= ================== =========================================================================
63:56   Type               0x55
55:40   Nibble number      Section 10.2
39:20   Orbits integrated  Orbit starts of the nibble, saturating at ``2^20 - 1``
19:8    Number of bins     Highest bunch count of the nibble plus one
7:4     Chip ID            Section 4.5
3:0     Flags              Section 10.3
======= ================== =========================================================================

The data block of word ``w`` has the payload below. Bits not listed are zero.

======= ================== =========================================================================
Bits    Field              Value
======= ================== =========================================================================
63:56   Type               0x66
55:52   Chip ID            Section 4.5
50:40   Word index         ``w``
37:19   Bin ``2w``         Count of bunch count ``2w``, saturating at ``2^19 - 1``
18:0    Bin ``2w + 1``     Count of bunch count ``2w + 1``, saturating at ``2^19 - 1``
======= ================== =========================================================================

11 Outcomes of meeting operations
=================================

The outcome of every pair of operations that can meet on one slot, entry, queue or crossing is given
in the following table.

======================================================== ========================================================
Operations                                               Outcome
======================================================== ========================================================
Trigger and expiry of the same entry                     The entry is tagged, whatever the other entries hold
Two triggers inside one window                           The newer one takes over the tag bus (section 5.1)
Read request and timeout on one slot                     The request wins and the slot is queued
Read request during Dropping                             Refused and counted
Read request and clear in one crossing                   The clear frees the slot, and the request is refused
                                                         and counted
Read request for a Pending slot                          Queued, Requested when the window completes
Clear during an open window                              The window ends, the slot is freed, its entries are
                                                         dropped in the next crossing
Clear during a drain                                     The draining event completes with all its hits
Clear and a drain start in one crossing                  The clear wins and the drain does not start
Drop and drain grant on one entry                        The entry is written to the FIFO and counted as a hit
Drop and tagging of one entry in one crossing            The entry is freed and counted as dropped
Expiry and a ToT write of one entry                      The write is cancelled and the pixel reports code 15
BCR with triggers in flight                              Triggers already released keep their bunch count
ECR with triggers in flight                              Triggers already released keep their event count
Injection trigger and command trigger in one crossing    Section 5.11
Lock lost in the middle of a trigger frame               The frame is bad and none of its triggers is released
Write to ``HIT_CAP`` or to the ``MODE`` format bit       Takes effect from the next event that the builder
under traffic                                            starts (sections 5.10 and 6.6)
Register write to a setting in use                       Takes effect for triggers released in the crossing
                                                         in which the write takes effect or later (section
                                                         5.1), except ``HIT_CAP`` and the format bit (row
                                                         above), ``PACK_HOLD`` (section 6.5), ``LATENCY``
                                                         (section 8.3), ``LANES`` (section 7.3), the column
                                                         masks (section 8.4) and ``TIMEOUT``, which applies
                                                         to every Tagged slot from the next crossing
                                                         (section 5.7)
Register access and stamp check on the column path       The register access goes first
Seventh hit in a full region                             Lost and counted as a region loss
Hit while the stamps are invalid or the column masked    Not stored and not counted, as a loss or in the
                                                         luminosity counts (section 10.1)
Luminosity counting enabled during a readout             The readout completes and clears its bank. Only the
                                                         other bank is swept, and nibble 0 ends only at an orbit
                                                         start at which the readout is complete
Luminosity counting disabled during a readout            The readout completes as its header announces. The
                                                         nibble being counted is discarded
Counting disabled and enabled again during one readout   As in both rows above. The readout completes with every
                                                         bin of its nibble, and nibble 0 is counted in the other
                                                         bank
``ORBIT`` raised in mid-nibble                           Counts above the old length go to their own bins. The
                                                         nibble's bins reach its highest count, and every one is
                                                         read out and cleared. Orbit-length flag set
``ORBIT`` lowered in mid-nibble                          A count of crossing ``W - 5`` at or above the new
                                                         ``ORBIT - 1`` is followed by an orbit start in
                                                         ``W - 4``. The nibble that holds ``W - 5`` has the
                                                         orbit-length flag and sends every bin it counted
BCR with ``F`` in the 8 crossings before the orbit       ``F`` becomes the orbit start and the later crossing is
start that would end a nibble                            none. The nibble ends at ``F``, or is extended from
                                                         there, and has the orbit-length flag (mark on
                                                         ``F - 1``). Every count stays in the bin of its own
                                                         bunch count
BCR with ``F`` on the orbit start that would end a       No mark and no flag. The nibble ends as it would have
nibble
Periphery reset in mid-nibble or in mid-readout          Counting and readout end without a further block. Both
                                                         banks are swept (section 10.5)
Matrix reset in mid-nibble or in mid-readout             The crossings whose hits it keeps from being formed
                                                         count 0 and flag the nibble that holds them. A
                                                         readout goes on
A bin at ``2^19 - 1`` receives a further count           The bin stays at ``2^19 - 1``. Saturated-bin flag set
Nibble holds ``2^k`` orbits before the previous          The nibble is extended by one orbit, flagged, and
readout is complete                                      counted once in ``CNT_LUMI_EXT`` (section 10.4)
Write to ``k`` in mid-nibble                             Applies to the nibble being counted from the orbit
                                                         starts of crossing ``W - 8`` on (section 10.2)
Service slot wanted by register, monitoring and          The register block is held first. Monitoring and
luminosity blocks at once                                luminosity blocks then take turns (section 7.4)
Command addressed to another chip                        No effect and no count. Its frames are parsed as on
                                                         every chip (section 4.5)
Trigger, BCR or bad frame in a data slot of an access    As for an access to this chip (section 4.4). The
addressed to another chip                                access is aborted and counted once, a bad frame is
                                                         counted as well, and a trigger or BCR is executed,
                                                         so every chip of the line counts the same
Lock lost inside an access addressed to another chip     The access ends and the loss of lock is counted, as
                                                         on every chip of the line
Line-register write addressed to one chip                Ignored by every chip, the addressed one included,
                                                         and not counted
Broadcast register read while the chips' register        Each chip answers from its own queue. A chip whose
queues differ                                            queue is full does not answer (section 7.4). Each
                                                         register block carries the ID of its chip
Addressed clear on one chip while another chip reads     The addressed chip frees its Pending, Tagged and
the same tag                                             Requested slots (section 5.8). The other chip's
                                                         event completes. Tag counters stay in step, because
                                                         triggers are broadcast
Read request addressed to another chip in the crossing   The request has no effect here, so the timeout fires
of this chip's timeout of that tag                       and the slot enters Dropping (section 5.7)
``chip_id_i`` changed while the chip runs                No effect until the next periphery reset
Forwarded block and held service block at one lane 0     The service block goes when the share allows it, and
pick                                                     the forwarded block takes the next slot (section 12.4)
Gap that begins while the forwarding queue is full       The break block enters in the crossing in which lane 0
                                                         takes the next forwarded block. Blocks arriving up to
                                                         that crossing are lost, counted in ``CNT_MRG_FULL``
                                                         when forwardable, and counted in its dropped count.
                                                         Later losses of the gap count in ``CNT_MRG_FULL`` only
                                                         (section 12.5)
``FORWARD`` cleared inside a gap                         A break block already queued is sent. A break not yet
                                                         queued is discarded with the gap. Setting ``FORWARD``
                                                         again begins a new gap with its own break block
Periphery reset of this chip with blocks queued          The queue is emptied and its blocks are lost without a
                                                         break block. ``FORWARD`` is 0 after the reset, and the
                                                         write that sets it sends a break block (section 12.7)
Periphery reset of the neighbor inside a forwarded event Its zero words are invalid headers. The first of them
                                                         begins a gap and queues a break block, so a receiver
                                                         discards the partial event. Forwarding resumes after
                                                         64 valid headers of the neighbor's new stream
``LANES`` write with forwarded blocks waiting            Forwarding on lane 0 goes on unchanged. Forwarded
                                                         blocks do not count in the striping of section 7.3
Block with this chip's ID as the first block after a     Dropped and counted in ``CNT_MRG_OWN``. The gap goes
gap                                                      on, and its break block, already queued or still
                                                         waiting, is the only one sent for it
Two causes of a gap before its break block is queued     One break block, with both cause flags set
Invalid header or own-ID block after the break block of  No further break block. The gap ends at the next
a gap was queued                                         forwarded block
``tagged_i`` changed while the chip runs                 No effect until the next periphery reset
======================================================== ========================================================

12 Merging input
================

Two chips of a module can share one output link. A chip with forwarding on receives the lane 0 of a
neighbor chip on ``merge_i`` and sends every block of it that is not idle on its own lane 0 between
its own blocks. Both chips take their clocks from the same command line, so the neighbor's blocks
arrive at exactly the rate of this chip's lane, at an unknown bit and block alignment. No signal goes
back to the neighbor.

12.1 Tagged blocks
------------------

A receiver must tell whose block each one is and must be able to resume a chip's events after a gap.
Each chip therefore takes a tagged bit from ``tagged_i`` through a synchronizer in the last ``clk_per``
cycle of a periphery reset and holds it with the chip ID in the voted ``CHIP_ID`` register (bit 4)
until the next periphery reset. A change of the pin at any other time has no effect. Untagged blocks,
the default, are those of release 1.3.

On a tagged chip every data block has the payload below. The records of an event follow one another
across blocks within the event as in section 6.5, over the 59-bit record areas.

======= ================== =========================================================================
Bits    Field              Value
======= ================== =========================================================================
63:60   Chip ID            Section 4.5
59      ``START``          1 on the first block of an event, whose record area begins with the header
58:0    Record area        59 bits of the event stream, bit 58 first
======= ================== =========================================================================

The packer of a tagged chip closes the block that holds an event's trailer at once, with padding, and
does not wait for ``PACK_HOLD``. Every event therefore begins a block with ``START`` set. A
one-crossing event at design occupancy then takes about 215 bits on the lane with its sync headers,
against about 188 untagged.

12.2 Receiver and block lock
----------------------------

The word of ``merge_i`` in crossing ``c`` is sampled like ``cmd_i``. Bit 31 comes first in the
neighbor's bit stream, which holds its 66-bit blocks, sync header first, at any bit offset to the
words. The receiver cuts the stream into 66-bit blocks. A sync header of 01 or 10 is valid, and 00 and
11 are invalid. Block lock follows the manner of 64b/66b with the counts below. The lock search runs
whenever the periphery is out of reset, so software can read the lock in ``STATUS`` bit 6 before it
sets ``FORWARD``.

==================== =======================================================================
State                Rule
==================== =======================================================================
After reset          The first block begins with bit 31 of the ``merge_i`` word of crossing
                     ``P`` (section 3.2).
Not locked           A valid header adds one to the run of valid headers, and the block with
                     the 64th valid header in a row locks. An invalid header clears the run,
                     and the next block begins 67 bits after the invalid one's first bit.
Locked               Blocks are counted in windows of 64, the first beginning with the block
                     after the one that locks. The 16th invalid header within one window
                     loses lock, and the search starts again with the run cleared at the
                     block 67 bits after that header's first bit. Other invalid headers
                     leave the block boundary in place. A window with 15 or fewer ends with
                     the count cleared. Every invalid header is counted in ``CNT_MRG_HDR``,
                     and every loss of lock in ``CNT_MRG_LOCK``.
==================== =======================================================================

From any alignment, lock takes one slip per invalid header and then 64 valid headers in a row. At a
wrong alignment a stream of scrambled blocks shows an invalid header in about every second block, and
at most 65 wrong alignments are passed, so the receiver locks after about 130 blocks on average and
within 400 blocks (825 crossings) of the first block of such a stream. Words of zero never lock.

The payload is descrambled by ``x^58 + x^39 + 1`` in stream order (section 7.2). The descrambler is
self-synchronizing and needs no alignment.

A block is qualified when it and the 63 blocks before it had valid headers at the current alignment.
Only qualified blocks are forwarded, so an invalid header stops forwarding for at least 64 blocks. A
slip of the deserializer or a restart of the neighbor on a new alignment does so from the first
invalid header that it causes (section 12.5), and a wrong alignment is qualified from a search with a
probability of ``2^-64``.

12.3 Classification
-------------------

Each qualified block is classified by its sync header, its type and the chip ID of its format. Data
blocks carry the ID in bits 63:60, which requires a tagged neighbor. The outcome of each class is
given below.

=========================================== ===================================================
Block                                       Outcome
=========================================== ===================================================
Idle (0x1E)                                 Dropped, not counted, no gap
Data, register, monitoring, luminosity      Forwarded when ``FORWARD`` is set on a tagged chip
header or data, or break, with another ID
The same with this chip's own ID            Dropped, counted in ``CNT_MRG_OWN``, gap
Control block of another type               Dropped, counted in ``CNT_MRG_TYPE``, gap
=========================================== ===================================================

A break block received from a neighbor is forwarded unchanged, so chains are possible while their
load fits section 12.4, but only two chips on one link are specified. The counters of the merging
input count whether or not ``FORWARD`` is set, except ``CNT_MRG_FULL``. They are 16 bits wide,
saturate and are cleared like every other counter (section 9.3).

12.4 Forwarding
---------------

``FORWARD`` (``MERGE`` bit 0) enables forwarding and acts only on a tagged chip. A write that
takes effect in crossing ``D`` acts on the blocks that would enter the queue from crossing ``D`` on,
and a write that sets it queues its break block in crossing ``D``. Forwarded blocks
enter a queue of 40 blocks in arrival order and are sent on lane 0 with their own sync headers, their
payloads scrambled again by lane 0 (section 7.4). Lane 0 sends a forwarded block whenever its
service share does not take the slot, ahead of the chip's own data blocks, so forwarded blocks get at
least seven of every eight slots while they wait.

The queue never loses a block while, in every ``N`` consecutive block slots of the merging input, at
most ``38 + floor((7 N + 2) / 8)`` blocks are forwardable. This is ``D - 2 + 7 N / 8`` for a queue of
``D = 40`` blocks, rounded as given, and it is exact: a stream with one forwardable block more in
some ``N`` slots, for example 307 in 307 slots, loses a block when lane 0's service share takes every
eighth slot at the worst phase between the two streams. The neighbor's 64 events in flight at design occupancy with one-crossing windows, sent
back to back with its own luminosity readout taking every eighth slot, make a run of about 240 to 260
blocks, which needs ``D - 2`` of 30 to 33. A forwardable block that finds the queue full is lost,
counted in ``CNT_MRG_FULL``, and begins a gap.

A block whose last bit is in the ``merge_i`` word of crossing ``c`` leaves lane 0 by crossing
``c + 8`` when the queue is empty. A register read of the neighbor that takes effect in crossing
``R`` on the neighbor is therefore answered on this chip's lane 0 by crossing ``R + 40 + d + 8``,
where ``d`` is the delay in crossings from the neighbor's lane word to this chip's ``merge_i``.

At design occupancy and 1 MHz the tagged data of two chips take about 34% of lane 0 and their
service blocks at most 25%.

12.5 Gaps and break blocks
--------------------------

While forwarding is on, a gap in the forwarded stream begins when ``FORWARD`` is set, at an invalid
header, at a loss of lock, or when a qualified block that is not idle is dropped (own ID, unknown
type or full queue). It ends when the next forwarded block enters the queue. Every gap is marked by
exactly one break block, queued in the crossing in which the gap begins or, when the queue is full,
in the crossing in which lane 0 takes the next forwarded block and so frees an entry. A cause that
arises inside a gap whose break block is queued begins no new gap. The break block's payload is
given below. Bits not listed are zero.

======= ================== =========================================================================
Bits    Field              Value
======= ================== =========================================================================
63:56   Type               0x78
55:52   Chip ID            This chip's ID
45:40   Causes             Bit 0 queue full, 1 invalid header, 2 unknown type, 3 own ID, 4 lock
                           lost, 5 forwarding enabled, each set when that cause arose from the
                           beginning of the gap until the break block was queued
15:0    Dropped blocks     Blocks not forwarded, other than qualified idle blocks, from the
                           beginning of the gap, its first included, up to and including the
                           crossing in which the break block was queued, saturating at 0xFFFF
======= ================== =========================================================================

Clearing ``FORWARD`` stops new blocks from entering the queue, and blocks already in it are sent. A
break block not yet queued is discarded with its gap.

A slip of the deserializer or a restart of the neighbor is seen only at the first invalid header
after it. The block that the cut falls in still has a valid header, and the blocks that follow at the
new alignment show valid headers by chance, each with a probability of one half, so on average about
two blocks with corrupted payloads reach the classification before the first invalid header. Those
that read as idle, unknown types or this chip's ID are dropped as any such block is, and the others
are forwarded. A dropped one begins a gap, and the next forwarded one ends it, so a slip can give
more than one break block. The first invalid header begins a gap unless a dropped corrupted block has
begun one already, and in that case it adds no break block. Either way every corrupted block that is
forwarded is followed by a break block before the neighbor's next block at the right alignment, and a receiver that
discards the partial event at each break discards the corrupted data blocks with it. A corrupted
block that reads as a service block of the neighbor is not discarded this way, and neither is an
event that a corrupted block completes with a trailer before the break block arrives. A restart of the
neighbor's scrambler at an unchanged alignment corrupts the payloads of the blocks that follow it
until the descrambler has its 58 new bits, without an invalid header and so without a gap. A lane 0
restarts only after a periphery reset, whose zero words are invalid headers.

12.6 Receiving a shared link
----------------------------

A receiver separates the blocks of lane 0 by the chip ID of each block (section 7.1). The data blocks
of the chip that drives the link are merged with its other lanes in the order of section 7.3, which
forwarded blocks do not enter. A break block tells the receiver that blocks of the chip behind that
chip's merging input were lost. The receiver discards that chip's partial event and resumes at its
next data block with ``START`` set. Events completed before the gap and every event that begins
after it are whole.

The rules of use are the following, because neither chip can detect a breach:

* The chips of one link have distinct chip IDs.
* The neighbor runs one lane (``LANES`` = 0) and is strapped to tagged blocks, as is the chip that
  forwards.
* One link carries two chips, at design occupancy.

12.7 Resets and mode changes
----------------------------

A periphery reset of this chip empties the queue, loses lock, clears ``FORWARD`` and takes the tagged
bit again from ``tagged_i``, so nothing is forwarded until software sets ``FORWARD`` again, and that
write sends a break block. A matrix reset has no effect on merging. A periphery reset of the neighbor
sends zero words, which are invalid headers, so forwarding stops at the first of them, a break block
is sent, and forwarding resumes only after 64 valid headers of the neighbor's new stream, whatever
the lock did meanwhile. Blocks that the neighbor sends within those 64 are not forwarded, and the
events they begin are discarded by the receiver until the next ``START``. A write to ``LANES`` leaves
forwarding on lane 0 unchanged.

=========================
Leominster-ROC design
=========================

1 Units
=======

The design is split into the units below. Each unit is one module in ``rtl/``, except where a unit is
split for size, and library wrappers sit in ``rtl/lib/``.

=============== =========== ========= ============================================================
Unit            Instances   Clock     Function
=============== =========== ========= ============================================================
lroc_rst        1           both      reset synchronizers, stretching, cross-domain resets
lroc_phase      1           both      crossing phase counter locked to a ``clk_bx`` toggle flop
lroc_cmd        1           clk_per   frame alignment, lock, decode, chip addressing, trigger release
lroc_cfg        1           clk_per   triplicated registers, register access, pixel access
lroc_trig       1           clk_per   64 slots, tag bus, request queue, drain sequencing, busy
lroc_mon        1           clk_per   counters, bunch counter, reference stamp, reload, desync,
                                      injection, service blocks
lroc_evb        1           clk_per   header, column merge, row delta, hit cap, trailer, packing
lroc_evb_tree   1           clk_per   row accumulators and tree-record encoder of the tree format
lroc_stripe     1           clk_per   round-robin distribution of data blocks to the lanes
lroc_lane       4           clk_per   block FIFO, block choice, service share, idle, scrambler, gearbox
lroc_merge      1           clk_per   gearbox, block lock, descrambler, classification, forwarding
                                      queue, break blocks, counters
lroc_lumi_sum   1           clk_per   matrix hit count, delayed bunch count and marks for lroc_lumi
lroc_lumi       1           clk_per   luminosity banks, nibbles, swap and extension, luminosity
                                      blocks
lroc_ccol       N_COL       clk_bx    column base, 384 regions, drain tree, markers, loss and hit sums
lroc_region     384/column  clk_bx    synchronizers, leading edges, ToT, pixel configuration
lroc_rbuf       1/region    clk_bx    stamp counter, six entries, expiry, tagging, drops
lroc_eoc        N_COL       both      hit FIFO and marker queue across the 10:1 boundary
=============== =========== ========= ============================================================

2 Timing between the domains
============================

2.1 Phase
---------

``bx_phase`` counts 0 to 9 in ``clk_per`` and is 0 in the cycle that starts at a ``clk_bx`` edge. It
is formed by ``lroc_phase`` from a toggle flop in ``clk_bx`` and keeps counting through a matrix
reset.

2.2 Crossing the boundary
-------------------------

Every path between the domains starts and ends at a flop. Inside the periphery (the end-of-column
FIFOs, the phase counter and the resets) such a path meets one ``clk_per`` period. A ``clk_per`` flop
that feeds a core column is updated at the end of phase 7 at the latest (``LROC_PHASE_CW``) and holds
its value until the ``clk_bx`` edge has captured it, which leaves two periods for the path. The
periphery takes the loss sums, hit sums and stall outputs of the columns in phase 1
(``LROC_PHASE_COL_COUNT``) and reads ``done`` and the read data in phase 2 (``LROC_PHASE_COL_READ``),
two and three periods after the ``clk_bx`` edge that launched them. These windows hold the wire to the farthest column (section 7.3).

2.3 Control word
----------------

The periphery writes one control word per crossing. Its fields come from three units: the tag bus and
tag operation from ``lroc_trig`` (bits 17:0), the stamp reload from ``lroc_mon`` (bits 28:18) and the
configuration access from ``lroc_cfg`` (bits 54:29). Each unit updates its fields at the end of phase
7 of crossing ``c`` and holds them for one crossing. The column base registers the word at the edge
that starts crossing ``c + 1``, and the regions evaluate it during ``c + 1``. The field layout is in
``lroc_defs.vh``.

A drain operation starts a drain: the column base holds the drain tag and drains until no entry of the
tag is left. Drop operations act in the one crossing in which the regions evaluate them.

2.4 Fixed delays
----------------

The following delays are fixed and are what the effective latency of ``L + 4`` rests on.

================================================ ==================================================
Event                                            Crossing
================================================ ==================================================
Discriminator rises                              ``h``
Region allocates the hit, stamp of ``h + 2``     ``h + 2`` (two synchronizer flops, edge flop)
Trigger frame bit of crossing ``t``              ``t``
Trigger released by ``lroc_cmd`` (phase 2 pulse) ``t + 5``
Tag-bus word written into the control word       ``t + 5``, end of phase 7
Tag-bus word evaluated by the regions            ``t + 6``
Expiring stamp in ``t + 6``                      stamp of ``t + 6`` minus ``L + 4`` = stamp of ``h + 2``
================================================ ==================================================

2.5 Resets
----------

``lroc_rst`` synchronizes both reset pins in ``clk_bx``, so every internal reset is asserted with its
pin and released at a crossing edge. Each group of consumers has its own synchronizer, and the
synchronizer flops are kept through synthesis so that no two groups share a reset net. The groups
are listed in the following table.

=============== ============= ===================================================================
Reset           Pin           Consumers
=============== ============= ===================================================================
``rst_per``     ``rst_per_n`` command decoder, configuration, trigger table, monitoring, builder,
                              stripe, lanes, phase counter
``rst_bx``      ``rst_bx_n``  core columns (regions, pixel configuration), phase counter
``rst_bx_per``  ``rst_bx_n``  trigger table (matrix-reset handling)
``rst_any_per`` either pin    monitoring, read-side reset flop of each end-of-column FIFO
``rst_any_bx``  either pin    column bases, write side of each end-of-column FIFO
=============== ============= ===================================================================

The read side of each end-of-column FIFO takes its reset through a ``clk_per`` flop of its own,
which is set with ``rst_any_per`` and released one ``clk_per`` cycle after it. The valid outputs
into the builder are therefore gated by a flop inside the FIFO, and the shared reset flop drives
only the 32 set inputs and the monitoring. Both pointers are still zero in the extra cycle, because
the write side takes its first word at the next crossing edge.

3 Internal interfaces
=====================

3.1 Command decoder outputs
---------------------------

Every command output of ``lroc_cmd`` is a one-cycle pulse in phase 2 (``LROC_PHASE_CMD``) of the
crossing in which the command takes effect. At most one trigger is released per crossing. The
dropped-frame pulse can occur up to three times in one crossing (phases 2, 4 and 6), once for each
dropped frame, aborted register access or loss of lock, and the counter counts every cycle it is high.

The decoder samples the bit window in phase 9, selects the frame at the locked offset in phase 0 and
decodes it in phase 1. The chip ID field (bits 11:8) of the selected frame is compared with the voted
chip ID in phase 0, so the decode in phase 1 reads two flags, one for a frame addressed to this chip
or to 15 and one for a frame addressed to 15. A read request or clear is executed when the first flag
is set. A register access keeps both flags from its first frame and steps through the states below,
one per frame slot. Each state accepts only the data frame with its index. Any other frame ends the
access and is counted as an abort, whatever chip the access addresses, and a register write or read
in that slot starts a new access.

================== ===================== ==================================================
State              Expected data index   On the expected data frame
================== ===================== ==================================================
``ACC_WR_ADDR``    2                     Address stored, go to ``ACC_WR_DATA_HI``
``ACC_WR_DATA_HI`` 0                     High byte stored, go to ``ACC_WR_DATA_LO``
``ACC_WR_DATA_LO`` 1                     Write executed if addressed, back to ``ACC_IDLE``
``ACC_RD_ADDR``    2                     Read executed if addressed, back to ``ACC_IDLE``
================== ===================== ==================================================

A completed write to ``LATENCY``, ``INJ_CTRL``, ``INJ_DELAY`` or ``INJ_WIDTH`` is executed only with
the flag of ID 15. The address compare for these line registers reads the stored address, which has
been stable for a crossing when the last data frame is decoded.

The first command trigger released after a periphery reset is marked by ``m_trig_first`` beside its
``m_trig_valid`` pulse, and ``lroc_trig`` then adopts the frame's tag with no tag check and no move of
the event count. ``tags_checked`` rises in the ``clk_per`` cycle after that pulse (phase 3 of release
crossing ``t + 5``) and stays set until the next periphery reset. A register read takes the status in
phase 2, so ``STATUS`` bit 5 reads 1 from crossing ``t + 6`` on. Automatic injection triggers enter
``lroc_trig`` directly and leave the flag alone.

3.2 Column and end-of-column FIFO
---------------------------------

The column writes hit words and end markers into its FIFO with ``valid``/``ready`` in ``clk_bx``. A
hit word holds region row, region column, hit map, four ToT fields and the window offset. A marker
holds the tag, the column's hit count for the tag and the count of the tag's entries freed by a drop
of the tag while it drained. ``done`` is high for one crossing, the crossing after the marker was
written. ``stall`` is high in every crossing in which a grant was held back by a full FIFO.
``loss_sum`` is the column's sum of region losses of one crossing and ``hit_sum`` its sum of region
hits, both registered every crossing after the same fixed pipeline delay (section 3.10).

The read side presents a registered head word and marker in ``clk_per`` with ``valid``/``ready``
(show-ahead). It accepts a pop at least every second ``clk_per`` cycle. Both pointers are reset by
either reset and the FIFO reads as empty while either reset is asserted and for one ``clk_per`` cycle
after it (section 2.5).

3.3 Region and column base
--------------------------

The column base registers the control word and drives the 384 regions. For each region it provides
the tag bus, the drop operation, the reload, the drain state (active and tag), a one-hot drain grant,
write enables per pixel with the write data, and a read select. Each region returns a drain request,
its drain record (hit map, four ToT fields, window offset) of the lowest requesting entry, its loss
count, drop count and hit pulse of the crossing, and its read data, which is zero unless the region is
selected. The column base combines requests with a fixed-priority tree (region row, then region
column), and the records and read data with AND-OR trees.

3.4 Trigger table and event builder
-----------------------------------

``lroc_trig`` offers the event at the builder's queue pointer when its slot is Reading, as a
descriptor (event count, bunch count, tag, effective window, header flags) with ``valid``/``ready``.
The builder answers with ``ev_done`` when the trailer is written into the block stream, and with
``cap_drop`` when the hit cap is reached. The table answers a matrix reset with ``ev_close`` (close the
event being built at once) and holds ``ev_mreset`` high for an event that was in the table during a
matrix reset. The builder takes ``cfg_tree_format`` (``MODE`` bit 1) in the cycle in which it takes
the descriptor, writes it into the header's format flag and keeps it for the event.

The table's timeout list (``lroc_trig_timeout``) links the Tagged slots that are not queued in the
order they became Tagged, so only its head can be due. It counts crossings in 17 bits, one more than
``TIMEOUT``, and keeps each slot's Tagged crossing in a 64-word RAM. The RAM's read port is free in
phase 3, so a sweep reads one slot's Tagged crossing into a register there and, in phase 4, marks the
slot old once it has waited 65,536 crossings. Both steps are timed by flags registered from phase 2,
which keeps the phase decode off the RAM address. Each slot is swept every 64 crossings, so the mark
is set long before the 17-bit difference can wrap. The head is due when it is marked old or its wait reaches a nonzero
``TIMEOUT``, which keeps interface section 5.7 for a hold of ``TIMEOUT = 0`` of any length.

3.5 Configuration and monitoring
--------------------------------

``lroc_cfg`` owns addresses 0x00 to 0x1F and forwards every other access to ``lroc_mon``, which answers
a read in the next cycle. A stamp check request from ``lroc_mon`` accepted by ``lroc_cfg`` in crossing
``a`` is evaluated by the regions in ``a + 1`` and answered in ``a + 2`` with the stamp of ``a + 1``.
Register blocks pass from ``lroc_cfg`` through ``lroc_mon``, which merges them with monitoring blocks
into one service stream for lane 0. Luminosity blocks from ``lroc_lumi`` join that stream as its
third source (section 3.10). ``LUMI_CTRL`` (0x14) is the 19th voted register of ``lroc_cfg``, and
``lroc_mon`` answers reads of ``CNT_LUMI_EXT`` (0x2C), ``LUMI_STATUS`` (0x35) and ``LUMI_NIBBLE``
(0x36), since every address above 0x1F is forwarded to it.

The chip ID and the tagged strap are the 20th voted register, held in ``u_chip_id`` (4 bits) and
``u_tagged`` (1 bit, ``CHIP_ID`` bit 4), whose corrections count as those of one register.
``chip_id_i`` and ``tagged_i`` reach it through one two-flop synchronizer in ``lroc_top``. The
register has no reset value: it is written from the synchronizer in every cycle of ``rst_per`` and
keeps the value of the last one. Its corrections are counted with those of the other voted
registers. ``lroc_cfg`` answers reads of ``CHIP_ID`` (0x37) itself. The voted chip ID goes to the
decoder's address compare, to ``lroc_merge`` and to every block that carries it (section 3.13), and
the tagged bit to the packer (section 3.11).

``MERGE`` (0x15) is the 21st voted register (``u_merge``, 1 bit), written like 0x01 to 0x14 and
not a line register. ``lroc_cfg`` gives ``lroc_merge`` its ``FORWARD`` bit ANDed with the tagged
bit, so forwarding stays off on an untagged chip. ``lroc_merge`` holds the five merging counters
and clears them on a periphery reset and on ``cnt_clear``, the one-cycle pulse of a ``CNT_CLEAR``
write from ``lroc_mon``. ``lroc_mon`` reads them at 0x38 to 0x3C and the lock in ``STATUS`` bit 6,
through its read multiplexer and not through ``lroc_mon_cnt``, so they stay out of the monitoring
rotation. The monitoring blocks' status field carries the lock like every other status bit.

3.6 Builder items
-----------------

Inside ``lroc_evb`` the column walk writes items into a stage register in front of a four-entry item
FIFO. The item's data follows the builder's state alone, and the walk's decision drives only its
valid flag, so the decode of the current column's head ends at the stage. ``lroc_evb_tree`` reads
them, turns the hits of tree-format events into tree records and hands items to the packer
(``lroc_evb_pack``), all in ``clk_per`` with ``valid``/``ready``. Items keep their order. The fields
are named in ``rtl/lroc_defs.vh``.

A builder item is 59 bits: kind (58:57), length (56:51) and record (50:0). The kinds are listed
below.

======== =========== ==================================================================================
Kind     Name        Record
======== =========== ==================================================================================
0        Hit         Bit 37 set when the event's effective window is above 1, core column in 36:32, the
                     end-of-column hit word in 31:0. Length 0.
1        Header      The 45-bit header left-aligned in 50:6, so the format flag is bit 6. Length 45.
2        Trailer     The trailer left-aligned in 50:0, 35 or 51 bits as its length gives.
3        Row end     Tree-format events only. Bit 0 is set when the walk has ended a core column (an
                     end marker, also one of another tag), bit 1 when the hit cap has been reached.
                     Both are set when the two are pending together. Length 0.
======== =========== ==================================================================================

In a tree-format event a column end and the cap set a pending row-end flag, and the row-end item is
written from that flag in a later cycle, before any further hit or the trailer, so the marker compare
does not reach the item FIFO's write in the same cycle. The walk waits while the flag is set. Columns
passed by the empty-column scan hold no hit and set no flag. A pending row end is still written
before the trailer of an event closed by a matrix reset. Region-format events write no row end, and
their walk is the same as in release 1.0.

A packer item is 74 bits: kind (73:72), a continuation flag (71), length (70:64) and record (63:0).
Hit items of region-format events pass unchanged, with the builder item's record in 50:0, and the
packer codes them as region records (interface section 6.3). Headers and trailers pass left-aligned
in 63:0. Kind 3 carries a tree record, left-aligned, 1 to 64 bits long. Record bits past the length
must be zero. A tree record of more than 64 bits is handed over as two items, and the first has the
continuation flag set. The packer places the second part right behind the first, even where fewer
than four bits of the block remain, and applies the four-bit rule of interface section 6.1 only where
a record starts.

The packer takes one item per cycle and writes at most one block per cycle into its block FIFO. A
part starts at bit 63 of the block at the latest and is at most 64 bits long, so it ends in the next
block at the latest. ``hdr_open`` is high from the cycle after the packer has placed a header until
the cycle in which the block that holds the header's last bit is written into the block FIFO, so a
header that crosses a block boundary keeps it high until the second block is written. It is low in
every cycle in which an item waits in the packer's record stage, because that item can close the
header's block.

``lroc_evb_tree`` has the ports below besides the two item streams (``s_item_*`` from the item FIFO,
``m_item_*`` to the packer) and ``clk_per`` and ``rst_per``.

============= ===== ====================================================================================
Port          Dir   Function
============= ===== ====================================================================================
``col_empty`` in    The column walk is in an event and its current core column presents neither a hit
                    word nor an end marker
``hdr_open``  in    From the packer: the block that holds the last bit of the last header taken has
                    not been written into the block FIFO yet, and no item waits to be placed
============= ===== ====================================================================================

In a region-format event the unit forwards every item, one per cycle. In a tree-format event it
accumulates hits per row and window offset and ends a row as interface section 6.6 states. A row end
on ``col_empty`` is taken only while ``hdr_open`` is high, the unit holds no item at its input, its
encoder holds no record, and an accumulator is not empty. Nothing then stands between the row's
records and the header's block, so the first of them begins in that block. The unit accepts one hit item per cycle except in cycles in which a
row's records leave, and it takes a row end, a header or a trailer only after every accumulator of
the previous row has left.

An item takes five cycles through ``lroc_evb_tree``. ``lroc_evb`` counts the events routed through
the unit, from the header leaving the stage register to the trailer leaving the unit. A region-format
event whose header is written while that count is zero goes straight to the packer, from the stage
register while the item FIFO is empty and from the FIFO otherwise. Its items thus reach the packer in
the cycle after the walk writes them, as in release 1.0. The cycle matters because a lane picks its
next block only at phase 7 and an idle lane picks about every other crossing, so one cycle more can
delay a first block by two crossings. The choice between stage register and FIFO is made by a flop
that holds the FIFO's valid flag, set by its push and cleared by the pop of its last item, because
the flag decoded from the FIFO's level missed ``clk_per`` into the packer by 41.2 ps in synthesis.
``lroc_evb_chk`` asserts that the flop equals the FIFO's own flag. Every other event goes through the unit, which keeps the items
in order and delays a region-format event by five cycles. The route is stored with each item in the
stage register and the FIFO. The next event is taken only after the previous
trailer has been placed, so no header waits uncounted in the stage when a route is decided.

3.7 Tree unit
-------------

``lroc_evb_tree`` takes each builder item into a held-item register and works on it there. The held
item is compared with the row key (core column and region row) and with the region flags of the
accumulator of its window offset. A hit that joins the row is written into that accumulator in the
same cycle, so one hit item is taken per cycle. Headers, trailers and the hits of region-format
events go to the encoder pipeline (``lroc_evb_tree_enc``) behind any records, and a row-end item is
dropped.

A row end sets the flush flag. The accumulators that hold a region then enter the encoder one per
cycle, lowest window offset first, and the held item waits until the last one has left. It is then
handled again against empty accumulators, so a hit starts the next row and a trailer or header
passes. A row end on ``col_empty`` is taken only in a cycle without a held item and without
``s_item_valid``, and once started it sends every filled accumulator. The record type is chosen as an
accumulator enters the encoder, from the column and row of the previous record, which the header
clears.

The encoder has four registered stages, listed below. Every stage holds its item until the next
stage can take it, and the octet stage holds a record of more than 64 bits until both of its
parts have left. An item offered while the input stage is held waits in a skid register in front of
it, so the encoder's ready is a flop. The ready chain back from the packer therefore ends inside the
encoder and never reaches the held item or the builder's item FIFO.

=========== =======================================================================================
Stage       Work done on the stage's registers
=========== =======================================================================================
Input       Prefix (type, address or row step, window offset) and its length, codes of the 8 pairs
            and 4 quads of leaves, prefix counts of the map
Quad        Codes of the 2 octets and the root, ToT slots selected by the prefix counts, positions
            of the fields and record length
Octet       Prefix, codes and ToT fields shifted into a 110-bit record, split at 64 bits
Output      Packer item
=========== =======================================================================================

A node code is formed from the node's two halves and the codes of its children, which are shifted
behind it by their lengths, so no stage searches the map. An item taken in cycle ``t`` is offered to
the packer in cycle ``t + 5`` when nothing waits ahead of it. The records of a row leave from four
cycles after the held item ended the row. A periphery reset clears the held item, the accumulators,
the skid register and the stage valid flags, and nothing is sent.

3.8 Luminosity unit
-------------------

``lroc_lumi`` counts the region hits of every crossing into two histogram banks and sends each
nibble as luminosity blocks (interface section 10). Each bank is one ``lroc_ram_sp`` of 2,048 words of
39 bits, the bins of bunch counts ``2w`` and ``2w + 1`` in bits 37:19 and 18:0 of word ``w``. One bank
accumulates, and the other is read out by ``lroc_lumi_read``. ``acc_bank_reg`` names the accumulating
bank, and the readout always works on the other one. The ports besides ``clk_per`` and ``rst_per``
are listed below.

================== ===== =========================================================================
Port               Dir   Function
================== ===== =========================================================================
``chip_id``        in    Voted chip ID, written into every luminosity block (section 3.13)
``cfg_enable``     in    ``LUMI_CTRL`` bit 0, straight from the voted register
``cfg_k``          in    ``LUMI_CTRL`` bits 7:4, straight from the voted register
``s_cnt_valid``    in    One cycle per crossing outside periphery reset, at a fixed phase
``s_cnt_hits``     in    Region hits of the hit crossing, 0 to 12,288
``s_cnt_bcnt``     in    Bunch count of the hit crossing
``s_cnt_orbit``    in    Orbit mark of the hit crossing (interface section 10.3)
``s_cnt_mreset``   in    Matrix-reset mark of the hit crossing
``m_blk_*``        out   Luminosity block payloads with ``valid``/``ready``, type in 63:56
``ext_count``      out   One-cycle pulse at the first extension of a nibble, for ``CNT_LUMI_EXT``
``nibble``         out   ``LUMI_NIBBLE``
``status``         out   ``LUMI_STATUS`` bits 2:0
================== ===== =========================================================================

The interface figures rest on three rules for the units around it:

* ``s_cnt_valid`` is high in one of phases 3 to 9, so a register write, which lands in phase 3, is
  sampled with the counts of its own crossing. Counts reach the unit at least four cycles apart.
* ``cfg_enable`` and ``cfg_k`` pass no flop between the voted register and the unit.
* The service arbiter takes a luminosity block only in the cycle in which it places it as lane 0's
  held service block, with no buffer between.

The unit samples ``cfg_enable`` and ``cfg_k`` with each count and decides everything in the cycle
after it. Its pipeline is listed below, with ``t`` the cycle of ``s_cnt_valid``. With the counts in
phase ``p`` the stages fall in phases ``p`` to ``p + 5``, modulo 10.

======= ========================================================================================
Cycle   Work
======= ========================================================================================
``t``   Counts, bunch count, marks, enable and ``k`` registered. Orbits integrated compared
        with ``2^k`` and the result registered
``t+1`` Decision: enable (sweep start), first nibble, swap or extension, orbits integrated,
        highest bunch count, flags, nibble number, readout start
``t+2`` Read of word ``bcnt[11:1]`` in the accumulating bank, the new one after a swap
``t+3`` Read data of the macro. The bin of ``bcnt[0]`` and the other bin registered
``t+4`` 19-bit saturating add of the 14-bit count, saturation flag
``t+5`` Word written back
======= ========================================================================================

Counts of two crossings are ten cycles apart, so a write back ends before the next read of the same
bank, and bins ``2w`` and ``2w + 1`` in consecutive crossings never meet in flight.

An orbit start is a count with bunch count 0. While a nibble is counted, an orbit start whose
registered compare shows ``2^k`` orbits ends the nibble when the readout is idle and the other bank
is not being swept. The decision then flips ``acc_bank_reg``, starts the readout with the nibble's
number, orbits, number of bins (highest bunch count plus one), flags and last word, and starts the
next nibble with this count. Otherwise the nibble is extended, its extended flag is set, and the
first extension raises ``ext_count``. The saturation flag is set from cycle ``t+4`` and the swap
clears it in a later cycle ``t'+1``, because counts are at least four cycles apart.

Both banks are swept from the first cycle after a periphery reset, one word per cycle for 2,048
cycles. An enable, seen at the count of crossing ``W``, sweeps the accumulating bank from ``t+2``
to ``t+2049`` and sets the waiting state. The first nibble starts at an orbit start whose decision
cycle finds the sweep ended. The first such count is that of crossing ``W + 205``, ten cycles per
crossing, which is hit crossing ``W + 197``. A disable, seen the same way, clears the counting and
waiting states and the nibble number and leaves the banks as they are. Each port serves its sweep
first, then the accumulation's read and write when its bank accumulates, and otherwise the readout.
A sweep of the accumulating bank runs only while no nibble is counted, and the readout bank is swept
only after a periphery reset, so the roles never meet on a port.

``lroc_lumi_read`` latches the header at the start and places it in a two-entry block FIFO. It then
reads one word every second cycle: a word read in cycle ``u`` enters the FIFO as a data block in
``u + 1``, and the same cycle writes it to zero. A read is issued only when its block will find a
free entry, counting the header and a read still in flight. Each entry carries a last-block flag,
and the readout is busy until the entry with that flag is handed over. The FIFO holds the next block
whenever lane 0's held place frees, so the last data block is handed over in a cycle in which lane 0
picks the service block before it (phase 7 of the crossing before that block leaves). The readout
turns idle one cycle later. The decision for the orbit start of hit crossing ``h`` is in crossing
``h + 8``, at the phase of the counts plus one, which with lane 0's eight blocks of 16 or 17
crossings from one service block to the next gives the window of interface section 10.4.

Every control and pipeline register takes the synchronous periphery reset. The reset sets both
sweeps, empties the block FIFO and ends the readout, so nothing is sent. ``AW`` (default
``LROC_LUMI_AW``, 11) sets the bank size and ``K_MIN`` (default 4) the least ``k``, so a proof can
run on banks of ``2^AW`` words with bunch counts below ``2^(AW + 1)`` and short nibbles. Below 4,096
bits a bank is built from flops with the macro's registered read, so the proof sees the same
timing. ``make lint-unit-lumi`` lints the unit alone at the product size and at ``AW = 3``.

3.9 One-port RAM wrapper
------------------------

``lroc_ram_sp`` (parameters ``WIDTH``, ``DEPTH``, ``AW``) has one port: ``ce``, ``we``, ``addr``,
``wdata`` and ``rdata``. A cycle with ``ce`` and without ``we`` reads, and the word is on ``rdata``
from the next cycle until the next read. A cycle with ``ce`` and ``we`` writes and leaves ``rdata`` as
it was. There is no write mask. Arrays of up to 4,096 bits are flops with a registered read and take
no reset. Larger arrays map to a PDK macro, which on ASAP7 is ``fakeram7_2048x39`` for 2,048 words of
39 bits. Any other large shape stops elaboration with the missing module
``lroc_ram_sp_shape_has_no_pdk_macro``. Synthesis and layout take the macro as a black box from the
PDK's views. ``dv/models/fakeram7_2048x39.v`` is the project's simulation model of the macro, with the
same read and write behaviour, and only the simulation file lists name it.

3.10 Hit count path
-------------------

Each region gives a hit pulse (``hit``) in every crossing in which it forms a region hit, that is in
which it has a leading edge, valid stamps, and neither reset nor column mask. The pulse is the
buffer's allocation request before the free-entry and reload checks, so a hit that is stored, one
lost to overflow and one lost in the crossing of a changing reload all give it. It is combinational
and adds no register to the region. A hit of crossing ``h`` gives its pulse in crossing ``h + 2``,
when the region allocates it.

The column base sums the 384 pulses in the groups of the loss sum: each group of eight region rows
(32 regions) is added into a 6-bit register, and the twelve group sums into the 9-bit ``hit_sum``
register, one crossing later. ``hit_sum`` of the pulses of crossing ``x`` is therefore out in crossing
``x + 2``, beside the loss sum of the same crossing, and the column leaves the count of hit crossing
``h`` in crossing ``h + 4``. Both registers take ``rst_any_bx``. ``lroc_ccol_chk`` asserts that
``hit_sum`` equals the number of pulses two crossings before.

``lroc_lumi_sum`` turns the column counts into the count stream of ``lroc_lumi``. Its pipeline is
listed below for hit crossing ``h``, with the phase at whose end each register is written.

================ ======== ====================================================================
Crossing         Phase    Work
================ ======== ====================================================================
``h + 4``        1        ``hit_sum`` of every column taken (two periods after its edge)
``h + 4``        2        Eight sums of four columns, 11 bits
``h + 4``        3        Two sums of four, 13 bits
``h + 4``        4        Matrix count, 14 bits
``h + 5``        1        Bunch count of ``lroc_mon_bunch`` taken before a BCR can change it
``h + 5``        2        Line entry 0 written: matrix count, ``bcnt(h)`` from ``lroc_mon_bunch``,
                          orbit mark of an ``ORBIT`` write of this crossing, matrix-reset mark
``h + 6``        2        Entry 1, with the orbit mark of a BCR of this crossing that moved the count
``h + 7``        2        Entry 2
``h + 8``        2        Entry 3, which drives ``m_cnt_*``. ``m_cnt_valid`` is high in phase 3
================ ======== ====================================================================

The adder stages run every cycle, so a stage holds the sum of phase 1's counts from phase 5 until
phase 4 of the next crossing, when line entry 0 has taken it. The line moves in phase 2, the phase
of the command pulses, and holds its outputs for ten cycles. The counts, bunch count and marks of hit
crossing ``h`` therefore reach ``lroc_lumi`` in crossing ``h + 8`` (``D = 8``), in phase 3, which is
also the first phase in which a register write of that crossing is seen. The layout build sums two
columns on the same tree, with the other 30 inputs tied to zero. Synthesized alone for the chip at the
slow corner, the unit has 1,830 cells (546 registers) and meets the 2,500 ps clock with an estimated
515 ps to spare.

The bunch count that ``lroc_mon_bunch`` gives in crossing ``c`` belongs to crossing ``c - 5``. The BCR
of a frame with first crossing ``F`` takes effect in phase 2 of ``F + 5`` and makes that count 0, so the
line takes it in phase 2 and gets ``bcnt(F) = 0``. The count taken in phase 1 of the same crossing is
the one that the chip had for ``F`` before the BCR, and a BCR that finds it not 0 marks hit crossing
``F - 1``, which is line entry 0 at that moment. ``cfg_orbit`` changes in phase 3 of the crossing ``W``
in which an ``ORBIT`` write takes effect, and the count of ``W - 4`` is the first that the bunch
counter forms with it in phase 9 of ``W``, so the write marks ``W - 5``, the entry written in the same
phase 2.

The regions take the matrix reset from a ``clk_bx`` register, one crossing after the crossing in which
``rst_bx`` rises, and form no hit until the stamp reload that follows the reset reaches them in
crossing ``E + 1``. With ``rst_bx_n`` asserted during crossing ``m``, the hits of crossings ``m - 1``
to ``E - 1`` are therefore not formed. ``lroc_lumi_sum`` takes ``rst_bx_per`` at the end of phase 9 of
every crossing, the edge at which the regions' register takes ``rst_bx``, and marks hit crossing
``h`` when the reset was seen at the end of ``h`` or of ``h + 1``. A pin that falls inside the last
``clk_per`` cycle of ``m`` is seen by both at the same edge.

A periphery reset clears the column registers, the adder inputs and the line, so the counts and
marks of the eight crossings in flight are lost. The bunch counts of the line restart at the values
that ``ORBIT``'s reset value gives to crossings ``E - 9`` to ``E - 6``, so the stream carries the
bunch counts 3,556 to 3,563 in crossings ``E`` to ``E + 7`` and 0 for hit crossing ``E`` in
``E + 8``. ``lroc_lumi_sum_chk`` asserts that ``m_cnt_valid`` is high in phase 3 of every crossing
outside periphery reset and in no other phase, that the stream holds still between two such cycles,
and the ranges of the column and matrix counts.

``lroc_mon_svc`` loads lane 0's held service block from three sources. A waiting register block goes
first. Otherwise a due monitoring block and a waiting luminosity block take turns through
``lumi_turn_reg``, which is set by a monitoring block and cleared by a luminosity block, and is clear
after a periphery reset. A luminosity block is taken (``s_lumi_ready``) in the cycle in which it is
loaded. With no luminosity block offered the choice and the blocks are those of release 1.1.

The register block of a read that takes effect in crossing ``R`` enters the queue in phase 4 of
``R``. At most one block is held ahead of it, so in the worst case lane 0 takes a held luminosity or
monitoring block in phase 7 of ``R - 1`` and loads the next one of them in the same cycle. That block
leaves at the next allowed service slot, eight blocks later, and the register block eight blocks after
that. Sixteen blocks are 33 lane words, so the register block is picked in crossing ``R + 32`` and
leaves lane 0 in ``R + 33``. This is the bound with luminosity blocks always waiting, at every nibble
length, and also with monitoring blocks due in every crossing as in release 1.1. The tests
``svc_latency_*`` drive ``lroc_mon_svc`` and lane 0 with reads 17 to 20 crossings apart and measure
this worst case against the 40 crossings of the interface.

3.11 Tagged blocks
------------------

On a tagged chip ``lroc_evb_pack`` places records into the top 59 bits of its part register and
writes each block as the chip ID, ``START`` and those 59 bits. On an untagged chip it packs over all
64 bits exactly as in release 1.3. The rules that differ are listed below.

========================== ================================ ==========================================
Rule                       Untagged                         Tagged
========================== ================================ ==========================================
Record area                Payload bits 63:0                Payload bits 58:0
Last bit a record starts   60                               55
Block of a trailer         Waits ``PACK_HOLD`` for a header Written at once, the rest padded with zeros
Chip ID                    --                               Bits 63:60, the voted chip ID
``START``                  --                               Bit 59, set on the block that opens with
                                                            the header
========================== ================================ ==========================================

Every event therefore starts at bit 0 of a block, and its header, 45 bits long, never leaves its
first block. ``hdr_open`` compares a header's end with the end of the area, so the tree unit's row
ends on empty columns work on 59-bit areas unchanged.

A part of 63 or 64 bits that starts at bit 54 or 55 of an area fills the next area as well, and the
block queue takes one block per cycle. The packer writes the first block as the part is placed,
keeps up to 60 bits in the part register and sets ``flush_reg``. The flag also follows a trailer
that ran into a second block, and a record without continuation that left fewer than four bits in
the next area. While it is set the packer places no record, and in the first cycle in which the
block queue has room it writes the part, keeps the bits beyond the area and clears the flag. Each
such part costs one cycle. ``ev_done`` still follows the placement of the trailer.

``lroc_evb_chk`` asserts the chip ID and ``START`` of every tagged block, a header at bit 0 and no
record placed while the flag is set. ``tb_evb`` decodes the 59-bit areas in its own stream decoder
and runs the random tests and ``tagged`` on a tagged chip.

3.12 Lane 0 block choice
------------------------

``lroc_lane`` has a third input, ``s_fwd_*``, which carries a 66-bit block with its own sync header
in bits 65:64. Only lane 0 connects it, to ``lroc_merge``, and lanes 1 to 3 tie it off. At its pick
in phase 7 a lane takes the first block of the table below that waits.

===== ========== ============================================ ============ =================
Order Block      Condition                                    Sync header  Share history
===== ========== ============================================ ============ =================
1     Service    None of the seven previous blocks a service  10           1
                 block
2     Forwarded  Head of the forwarding queue                 Its own      0
3     Data       Head of the lane's block FIFO                01           0
4     Idle       Always                                       10           0
===== ========== ============================================ ============ =================

``s_fwd_ready`` is high for one cycle, at the pick that takes the block. The forwarded payload passes
the lane's scrambler like any other, since ``lroc_merge`` descrambles a block before it queues it.
``lroc_stripe`` deals only own data blocks, so a forwarded block does not move the stripe. Lane 0 is
always on, so a write to ``LANES`` leaves forwarding as it is.

``lroc_lane_chk`` asserts the order at every pick, the handshake of the forwarded input and its sync
header in the frame, and counts each choice as a cover point. The tests ``svc_forward`` and
``svc_forward_idle`` run lane 0 with service, forwarded and data or no data blocks, decode the lane
stream and check every block against the choice that the table gives for the blocks that waited at
its pick.

3.13 Chip ID in the service blocks
----------------------------------

Every service block carries the voted chip ID, tagged or not. The fields and the units that write
them are listed below.

=============== ======== ============================================================
Block           Bits     Written by
=============== ======== ============================================================
Register        31:28    ``lroc_mon_svc``, when the block is loaded
Monitoring      3:0      ``lroc_mon_svc``, when the block is loaded
Lumi header     7:4      ``lroc_lumi_read``, latched with the header at the readout's start
Lumi data       55:52    ``lroc_lumi_read``, as the word enters its block FIFO
=============== ======== ============================================================

The chip ID changes only in a periphery reset, which empties every queue of service blocks, so no
block carries an earlier ID. The luminosity proofs take the chip ID as constant for the same reason.

3.14 Merging unit
-----------------

``lroc_merge`` holds the receiver (``lroc_merge_rx``), the forwarding queue with the gap and break
logic (``lroc_merge_queue``) and the five merging counters. The receiver works in fixed phases of each
crossing, listed below. A block takes about two crossings on the input, so one block at most is cut
in a crossing, and every stage has the rest of the crossing to settle.

======= ===================================================================================
Phase   Step
======= ===================================================================================
9       ``merge_i`` sampled, like ``cmd_i``
0       the word appended to the gearbox, 98 bits with the fill below one block
1       a slip asked for by the previous block drops the oldest bit left
2       a block cut when 66 bits or more are held
3       sync header checked, lock, unlock window and run of valid headers stepped, payload
        descrambled from the received bits
4       block classified by type and chip ID, counter events formed
5       block written into the queue, or its gap and break recorded
6       ``m_fwd_valid`` seen by lane 0, which picks in phase 7
======= ===================================================================================

One run counter of valid headers serves the lock search and the qualification, because a slip
follows only an invalid header, which clears the run. A block whose header is valid while the run
already stands at 63 is qualified. ``FORWARD`` is sampled in phase 4, one phase before a block can
be written, so the break of an enable never meets a block at the queue's single write port. A block
whose last bit arrives in crossing ``c`` is offered to lane 0 in phase 6 of ``c + 1``, and leaves
lane 0 by ``c + 7`` when lane 0's next two picks go to a service block and to it.

The queue holds 40 entries of 66 bits that shift towards the head, so the block offered to lane 0
comes from a register. An entry freed by a take is written from the next cycle on, and a break owed
while the queue is full takes the first freed entry ahead of any block of that cycle. These two rules
set the exact no-loss bound of interface 12.4. ``N`` input slots span ``2.0625 (N - 1)`` crossings,
in which lane 0 picks at least ``N - 2`` times at the worst phase, and its service share takes at
most ``ceil((N - 2) / 8)`` of those picks. The unit bench searches the 17,424 relative phases of the
neighbor's offset, lane 0's fill and the service share and finds 307 blocks in 307 slots the shortest
burst that loses a block (``merge_queue_beyond``). The break's dropped count is kept with its
successor, so no adder lies between the block's flags and the queue entries.

4 Protocol models
=================

4.1 Models
----------

The slot protocol is model-checked in Murphi by ``make model`` (outside CI). The two models are listed
below, with what each leaves out given at the top of its file.

====================== ================================================ ============================
Model                  Scope                                            Result of ``make model``
====================== ================================================ ============================
``slot_messages.m``    Messages: trigger, window tagging, read request, No error, 4,682,468 states
                       timeout, clear, drain, drop, emission and both   in 128 s
                       resets, at 2 slots and 2 columns of 2 entries
``drain_pipeline.m``   Crossing by crossing: control word pipeline,     No error, 1,436,740 states
                       done collection, end-of-column queues, at 2      in 245 s
                       slots and 2 columns of one entry
====================== ================================================ ============================

Both check that no entry holds the tag of a Free slot unless a drop covering that tag is already in
the control pipeline, that events leave exactly once and in request order, and that nothing
deadlocks. ``drain_pipeline.m`` steps the trigger table through each crossing in phase order, as
the RTL does: slots are freed in phase 0, the done flags are read in phase 2, and the operation and
the tag-bus word are written together at the end of phase 7.

4.2 Counterexamples and decisions
---------------------------------

The counterexamples found while the models were written, and the decisions they forced, are listed
below. Each has a directed test in the trigger-table testbench: ``trig_window_stages`` (1),
``trig_early_drain_reset`` (2), ``trig_clear_before_drain`` (3), ``trig_cap_after_drain`` (4) and
``trig_clear_entries`` (5).

== =================================================================== ==================================================
#  Counterexample                                                      Decision
== =================================================================== ==================================================
1  Trigger A with a one-crossing window, trigger B with a longer       Window completions sit in three stages (end, next,
   window in the next crossing, any release in the crossing after:     due), and the due stage is loaded before a takeover
   B's takeover overwrote A's completion and A stayed Pending.         loads the stage behind it.
2  A slot drained early (queued while Pending), then a matrix reset:   A completion that finds a slot no longer Pending is
   the completion timer later found a Free slot.                       ignored. The event closes with the matrix-reset
                                                                       flag and its tag can be used again.
3  A builder that starts an event on Requested hangs when a clear      The builder starts an event only when its slot is
   frees the slot before its drain starts.                             Reading (interface 5.9).
4  A cap drop issued after the capped event's drain ended hits a       A cap drop is issued only while the capped event
   reused tag.                                                         drains, and is discarded once every column is done.
5  Right after a clear, entries still hold the tag of a slot that is   Accepted: the drop in crossing ``F+6`` removes them
   already Free, for one crossing.                                     (interface 5.8), and the invariant allows it.
== =================================================================== ==================================================

5 Formal proofs
===============

5.1 Setup
---------

``make formal`` runs SymbiYosys on the files in ``formal/``, one ``.sby`` file per property, as a
stage of CI. Every proof reads the RTL as it is, with sizes reduced through the ``ifndef`` macros of
``lroc_defs.vh``, and proves the ``FORMAL`` forms of the assertions in the bound checkers. The
simulators check the concurrent forms of the same properties. A proof that fails, ends undecided or
times out fails the target, and the target prints one line per proof with its result, mode, depth and
engine. A proof that passed runs again only when a source changes.

The region-buffer proofs run on one ``lroc_region`` at full size (six entries, 9-bit stamps, 6-bit
tags). Every input is free after a reset in the first crossing, so the latency, tag bus, tag
operations, reloads, masking and drain signals take any value in any crossing.

The trigger-table proofs run on ``lroc_trig`` inside ``formal/lroc_trig_ftop.sv``. The wrapper
supplies a phase count that starts at any value, resets that change only at a crossing edge with the
periphery reset asserted in the first crossing, commands only in phase 2, register values that
change only with a command, and two models. The column model raises ``done`` for one whole crossing,
once per drain and column, from the second crossing after the drain was written, and forgets the
drain on a matrix reset. The builder model ends or caps only an event that it has taken. Both models
may wait for ever, except in the read bound.

The end-of-column proof runs on ``lroc_eoc`` inside ``formal/lroc_eoc_ftop.sv`` with four hit words
and two markers (``LROC_EOC_HIT_DEPTH`` and ``LROC_EOC_MK_DEPTH``), with ``multiclock on``. The
wrapper toggles ``clk_per`` on every global step and raises ``clk_bx`` with any choice of ``clk_per``
rising edges, so every clock ratio and an uneven crossing are covered. Both resets come from one
``clk_bx`` flop, as in ``lroc_rst``, and are asserted in the first crossing. The other inputs are
free, including every bit of the hit words and markers. The checker counts the words written and
read, and follows one freely chosen hit word and one marker by data and by the number of words ahead
of it. A word that is lost, repeated, added or moved out of order therefore shows at a tracked word
or in the counts. The tracked marker also records the hits written up to its own crossing, and the
checker requires the hit head to be offered while any of them is left and the marker is offered.
Induction needs nine helper assertions, which tie the counts to the pointers, keep the captured read
pointers between the read and write pointers, and keep each tracked word in its RAM slot until it
reaches the head register.

The tree-unit proof runs on ``lroc_evb_tree`` with its encoder at full size. The periphery reset is
free, and every input is free after it, except that a hit item carries a fired pixel, as every hit
word of a column does. The checker counts the hit items taken at the input, less the region-format
hits and the regions of the records handed to the encoder, and asserts that the count is zero
whenever a header or trailer is handed to the encoder (``f_tree_event``) and that no hit is written
into a region that its accumulator already holds (``f_tree_region``). Four helpers close the
induction: the count equals the regions held in the accumulators and the held hit, the region flags
match the accumulated maps, a held hit has a fired pixel, and a flush runs only while an accumulator
is filled. The proof stops at the encoder's input, and the simulators check the same counts at the
unit's output, where the checker decodes every record.

A proof may carry a helper assertion of its unit when induction needs one, and the helper is proved
with it.

5.2 Read bound
--------------

The read bound is proved on 2 slots and one column under the following assumptions, which the
wrapper makes with ``LROC_FORMAL_LIVE``:

* no reset after the first crossing, and ``TIMEOUT`` is 0 (both inputs are tied off, not assumed);
* the column raises ``done`` in the second crossing after the drain was written;
* the builder takes an offered event by the second cycle of the offer, and ends it by the third cycle
  after taking it.

The checker counts the crossings in which each slot is Requested, and asserts that no count exceeds
``LROC_READ_BOUND`` while every drain has closed within ``LROC_DRAIN_BOUND`` crossings and no matrix
reset has occurred (``f_read_bound``). It also counts the crossings in which each slot is Reading,
and asserts that no count exceeds ``LROC_FREE_BOUND`` while, in addition, every offered event has
ended within ``LROC_BUILD_BOUND`` crossings of its offer (``f_free_bound``). The bounds, in
crossings, are listed below with the defaults that the simulations use.

====================== ========== ======================
Macro                  Proof      Simulation
====================== ========== ======================
``LROC_DRAIN_BOUND``   2          2,400 per drain
``LROC_READ_BOUND``    8          ``64 * 2,402``
``LROC_BUILD_BOUND``   1          2,400 per event
``LROC_FREE_BOUND``    6          ``64 * 2,402``
====================== ========== ======================

The bounds are not vacuous. With ``LROC_READ_BOUND`` set to 5 a bounded run fails in cycle 82, so a
slot can stay Requested for six crossings, and with ``LROC_FREE_BOUND`` set to 1 one fails in cycle
32. The Requested count alone is not inductive, and the property-directed engine left it undecided
after 1,500 s. The five helper invariants below are proved with the two counts and close the proof. Each holds from
the periphery reset until the first matrix reset or late drain, and the simulations check them too.

=================== ===============================================================================
Helper              Invariant
=================== ===============================================================================
``f_read_slot``     A Requested or Reading slot is queued, and a Free, Tagged or Dropping slot is not.
``f_read_window``   A Pending slot's tag is in the open window or in one of its completion stages.
``f_read_queue``    The queue entries from the drain pointer to the write pointer are the queued
                    Pending and Requested slots, each once, and those from the builder pointer to the
                    drain pointer are the Reading slots whose trailer has not been handed over. Both
                    copies of the ring agree, and the started pointer equals the drain pointer.
``f_read_head``     While an event is offered or built, the builder's head is the oldest drained
                    entry, and the builder's state matches the checker's.
``f_read_drain``    The drain unit's open drain and done flags match those that the checker derives
                    from the control words.
=================== ===============================================================================

5.3 Results
-----------

The proofs and their results from ``make formal`` are listed below. A bounded proof found no failure
within the given number of ``clk_per`` cycles from reset (ten to a crossing). The two reach runs cover
the cases that the proofs depend on (a tagged entry, a grant, a drop, a loss and a full buffer, and a
built event, a timeout, busy, a lost trigger and a request-mode event) to show that the assumptions
leave them reachable.

== ==================================== ============== ========================= ================ ==========================
#  Property (assertions)                Proof          Unit and size             Engine           Result
== ==================================== ============== ========================= ================ ==========================
1  Entry never Free and Tagged          entry_state    ``lroc_region``, one      smtbmc yices,    Proved
   (``f_state_legal``, ``f_free_view``,                region, full size         k-induction 4
   ``f_tagged_no_hit``)
2  Tag only inside the window           tag_window     as 1                      as 1             Proved
   (``f_tag_window``, ``f_tag_taken``,
   ``f_tag_dropped``)
3  Hit drained once, dropped or         hit_once       as 1                      as 1             Proved
   counted (``f_grant_free``,
   ``f_grant_once``, ``f_drop_count``,
   ``f_loss_count``)
4  Slot steps of interface 5.4, and an  slot_step      ``lroc_trig``, 4 slots,   smtbmc yices,    Proved
   old timeout head due                                2 columns                 k-induction 12
   (``f_slot_step``, ``f_old_due``)
5  Free left only by a trigger          leave_free     as 4                      as 4             Proved
   (``f_leave_free``)
6  Events offered in request order      emit_order     as 4                      as 4             Proved
   (``f_order``, ``f_ev_reading``,
   ``f_ev_hold``)
7  Busy from its two conditions         busy_rule      as 4                      abc pdr          Proved
   (``f_busy_rule``, ``f_busy_edge``)
8  Requested slot read within 8         read_bound     ``lroc_trig``, 2 slots,   abc pdr          Proved in 65 s
   crossings, Reading slot freed                       1 column
   within 6 (``f_read_bound``,
   ``f_free_bound``, five helpers)
9  End-of-column words leave in order,  eoc_order      ``lroc_eoc``, 4 hit       smtbmc yices,    Proved (2 s)
   once, markers behind their hits                     words, 2 markers          k-induction 8
   (``f_hit_order``, ``f_hit_count``,
   ``f_hit_offer``, ``f_mk_order``,
   ``f_mk_count``, ``f_mk_offer``,
   ``f_mk_after``)
10 Tree unit hits handed on once, no    tree_count     ``lroc_evb_tree``, full   smtbmc yices,    Proved (4 s)
   region twice in a record                            size                      k-induction 4
   (``f_tree_event``,
   ``f_tree_region``, four helpers)
11 Forwarded blocks leave in order and  merge_order    ``lroc_merge``, queue of  smtbmc yices,    Proved (3 s)
   once, and the breaks between two                    4 entries                 k-induction 8
   forwarded blocks equal the gaps
   begun between them, less those
   discarded by clearing ``FORWARD``
   (``f_order``, ``f_gap_out``,
   ``f_brk_out``, 17 helpers)
-- Region cases reached                 region_reach   as 1                      smtbmc yices,    All 5 reached
                                                                                 cover 12
-- Trigger-table cases reached          trig_reach     as 4                      smtbmc yices,    All 5 reached
                                                                                 cover 60
== ==================================== ============== ========================= ================ ==========================

The slot steps, Free exits and emission order depend on the request queue, the timeout list and the
drop queue, which are held in arrays. Induction closes on them with the seven invariants below, which
the checker reads from the table's registers and arrays and which each of the three proofs proves
with its own property. Induction succeeds at 3 steps, and the proofs are run with depth 12 because
the solver took about half as long with it. Each proof took 20 to 22 s on one core.

========================= ===========================================================================
Invariant                 Holds that
========================= ===========================================================================
``f_slot_inv_state``      Requested and Reading slots are queued, Free, Tagged and Dropping slots are
                          not, and only a Reading slot waits to be freed after its trailer.
``f_slot_inv_rel``        The commands held for phase 3 and the lookups of phase 3 agree with the
                          trigger released in the crossing, and a trigger is accepted into a Free slot.
``f_slot_inv_list``       The timeout list is one path from its head to its tail through exactly its
                          members.
``f_slot_inv_member``     Every member is Tagged and unqueued, apart from a request taking effect, a
                          timeout fires only at the head, and a waiting push is for a Tagged slot
                          outside the list.
``f_slot_inv_drop``       Every Dropping slot waits exactly once in the drop queue or the drop stages,
                          and no other slot does.
``f_slot_inv_queue``      The queue from the builder pointer holds each queued slot once, Reading up to
                          the started pointer and Pending or Requested after it, and the builder head
                          and the drain candidate agree with it.
``f_slot_inv_emit``       A queued slot is marked emitted exactly while it is built or waits for its
                          trailer, and no slot in the queue was queued after a slot behind it.
========================= ===========================================================================

The checker keeps the request order as a queued-before relation between slots. Order numbers of a
fixed width would wrap when one event waits at the builder while many others are queued and cleared.
The builder model may end an event that it took in the last cycle of a matrix reset before that
event is drained again, so the drain pointer can fall behind the builder pointer, and the invariants
allow it. The concurrent forms of the seven invariants passed in the trigger-table unit tests
(``trig_window_stages``, ``trig_request_timeout`` and the eight ``trig_random`` tests) and in 16
two-column tests (``top2_readout_request_burst``, ``_request_order``, ``_slot_reuse``,
``_busy_full``, ``_timeout``, ``_timeout_write`` and ``_random_21``, ``top2_random_traffic_sim``,
``top2_svc_inj_collision``, and ``top2_err_clear_auto``, ``_clear_request``, ``_hit_cap``,
``_reset_matrix``, ``_short_reset_bx``, ``_reset_periphery`` and ``_short_reset_per``).

The read and free bounds are proved with their five helpers in one unbounded run of the
property-directed engine, which took 65 s in the last ``make formal`` and up to 235 s while other jobs
shared the machine. The concurrent forms of the eight properties passed in the top-level tests that
were run with the trigger-table checker bound (the three two-column tests, ``top_smoke`` and
``top_reset_matrix``), and in the region and core-column tests, except ``f_free_bound`` and the five
helpers. Those were run in the trigger-table tests ``trig_random_auto_2``, ``trig_random_request_1``,
``trig_random_mixed_1``, ``trig_request_timeout``, ``trig_matrix_reset``, ``trig_clear_drain_start`` and
``trig_sim_request_timeout``, and in the two-column tests ``top2_readout_request_burst``,
``top2_err_clear_request`` and ``top2_err_reset_matrix``, and passed.

The end-of-column proof also passed once at 16 hit words and 8 markers, in 10 s. The concurrent forms
of its properties and helpers passed in the five core-column tests (``make test
TEST_FILTER='^ccol_sim'``). In those tests two faults planted in a copy of ``lroc_eoc`` were each
reported by them, a flipped head data bit by ``a_hit_order`` in ``ccol_sim_random`` and a marker read
pointer that steps by two by ``a_mk_count``, ``a_mk_ptr`` and ``a_mk_offer`` in
``ccol_sim_markers``. The same two kinds of fault on the hit FIFO, run against the proof, left it
undecided and the induction step failing, and a captured read pointer one ahead failed
``f_hit_seen`` at step 5.

The luminosity proofs run on ``lroc_lumi`` with ``LROC_LUMI_AW = 2`` and ``K_MIN = 0``, so a bank has
four words and a nibble can end after one orbit. Bunch counts are assumed below 8 and counts at least
four cycles apart (the product gives one per crossing of ten cycles). Enable, ``k``, the counts, the
marks, the lane's ready and the reset are free. ``lumi_banks`` proves that the sweep, the
accumulation and the readout never share a bank, that each accumulation read and write-back belongs
to one added count, that the word written back differs from the word read only in the count's bin,
by the saturated count, that each word read out is cleared in the next cycle, and the block
handshake. ``lumi_readout`` proves that a header is followed by the data blocks of words 0 to
``(B - 1) / 2`` in order. ``lumi_bins`` follows one free bin through both banks and proves that each
data block carries the counts added to it since its bank was cleared, that bins at or above ``B`` are
zero and that a nibble starts in an all-zero bank. All three are k-induction with bitwuzla (10, 8 and
8 steps), closed by seven helper invariants on the unit's state, block FIFO, readout progress, sweeps
and RAM contents, which bind internal registers under ``FORMAL`` only. With the readout's clear
removed, or with the swap ignoring a busy readout, a 40-step bounded run finds a counterexample at
step 13 and step 20.

The merging proof runs the whole unit with ``merge_i``, ``FORWARD``, ``CNT_CLEAR`` and lane 0's take
free in every cycle after the reset. A forwarded block's place in the queue is followed by the
checker from its entry, and a copy of the gap state written from interface 12.5 counts the gaps
begun and the breaks queued. A gap that ``FORWARD`` clears after its break was queued and that a set
of ``FORWARD`` follows gives two breaks between the same two forwarded blocks, so the property counts
breaks against gaps, not against one. Lock takes 64 blocks, so the 8-step base case reaches no
forwarded block, and the result rests on the induction. Six faults planted in copies of the queue
(a gap never ended, a block queued while a break is owed, a wrong tail, a late break, no discard, a
level not lowered) each failed the proof.

6 Coverage
==========

6.1 Measurement
---------------

Every Verilator model of ``make test`` except the full-matrix one is built with line and user
coverage, and each of its runs writes its own data file. ``make coverage`` merges the files of the
last ``make test`` with ``verilator_coverage`` and gives the figures per RTL file and in total. The
full-matrix model is left without counters so that the longest runs keep their speed. The
region-buffer checker is left out of the two-column model, because it slows its 768 regions down
about tenfold, and runs in the region and core-column tests and the two-column simulator runs.

A line is counted when a statement in a procedural block or an arm of a condition covers it.
Continuous assignments without a condition carry no point in Verilator. Every arm of an ``if``,
``else if``, ``case`` item and ``?:`` is a branch, the implicit ``else`` of an ``if`` included. A
point that several instances, parameter sets or models share is counted once, and is hit when any of
them hit it.

A run of a listed known issue (``dv/tests.list``) that fails stops before it writes its data, so the
target names it and leaves it out of the figures. The target fails when any other instrumented run
left no data or did not pass, when line or branch coverage
is below 90%, when a labelled cover point of ``dv/checkers/`` is missing from the data or not hit,
when an exclusion's first line does not read as it quotes or the exclusion matches no point, and on
any line of the data that it cannot read. It prints the figures of each RTL file, the missed lines
and branches and the count of each cover point, and ends with a line that gives both totals.

6.2 Results
-----------

The figures of the current RTL are given in the README, from the ``make coverage`` stage of the
``bash .ci/run`` listed there.

6.3 Exclusions
--------------

Each exclusion is a line of ``dv/coverage/exclusions.txt`` with the file, the line range, the text of
the range's first line and the reason. The target compares that text with the RTL, so a range that
lines added above it have moved fails the run instead of leaving out other code. No exclusion is
listed. The builder's foreign end-marker arm, which no sequence at the ports reaches, is reached by
the builder's unit bench (``evb_marker_error``).

6.4 Cover points
----------------

The cover points are concurrent ``cover property`` statements in the bound checkers. Verilator counts
them into the coverage files, and the target reads them from there. The region-buffer points are
reached in the region and core-column tests, and the trigger-table points in the trigger-table and
two-column tests.

============================ ============================================================== =======
Cover point                  Case                                                           Hits
============================ ============================================================== =======
``c_expiry_five_tagged``     Trigger in the crossing an entry expires, other five Tagged    2
``c_tot_at_expiry``          ToT counter still running in the crossing its entry expires    2,154
``c_buffer_full``            All six entries in use                                         68,418
``c_hit_lost``               Region hit lost                                                7,416
``c_tagged_dropped``         Tagged entry dropped                                           283
``c_drain_grant``            Entry granted to the drain                                     5,953
``c_busy_last_slot``         Busy with 63 triggers in flight                                4,757
``c_tag_wrap``               Trigger takes tag 63, so the next tag wraps                    688
``c_clear_in_flight``        Clear with triggers in flight                                  1,204
``c_ecr_in_flight``          Event-counter reset with triggers in flight                    592
``c_cap_drop``               Hit cap reached                                                8,156
============================ ============================================================== =======

The ``c_tot_at_expiry`` count comes from the region tests alone, run after the point was redefined.

The command decoder, monitoring, event builder and lane dealer carry the points below. They were
added after the run of section 6.2, so their hits come from single runs of the named tests in the
coverage models (the flat two-column model and the monitoring and event-builder testbenches), not
from ``make coverage``. Each point is reached by the test given, and most by others as well.

================================ ================================================== ================================ ==============
Cover point                      Case                                               Test                             Hits
================================ ================================================== ================================ ==============
``c_lock_gained``                Decoder locks                                      ``top2_err_lock_loss``           2
``c_lock_offset_0``              Lock on a frame that starts on ``cmd_i[3]``        ``top2_err_lock_loss``           2
``c_lock_offset_1``              Lock on a frame that starts on ``cmd_i[2]``        ``top2_svc_lanes_off9``          1
``c_lock_offset_2``              Lock on a frame that starts on ``cmd_i[1]``        ``top2_consecutive_off14_sim``   1
``c_lock_offset_3``              Lock on a frame that starts on ``cmd_i[0]``        ``top2_consecutive_off7_sim``    1
``c_unlock_bad_frames``          Lock lost at the eighth bad frame                  ``top2_err_lock_loss``           1
``c_unlock_reset``               Lock lost to a periphery reset                     ``top2_err_reset_periphery``     1
``c_write_abort``                Register write aborted in a data slot              ``top2_err_flags_counters``      1
``c_code_trigger``               Trigger frame executed                             ``top2_err_clear_request``       115
``c_code_read_req``              Read request executed                              ``top2_err_clear_request``       89
``c_code_clear``                 Clear executed                                     ``top2_err_clear_request``       32
``c_code_bcr``                   BCR executed                                       ``top2_err_bcr_inflight``        6
``c_code_ecr``                   ECR executed                                       ``top2_err_bcr_inflight``        1
``c_code_reg_write``             Register write frame executed                      ``top2_err_flags_counters``      8
``c_code_reg_read``              Register read executed                             ``top2_err_bcr_inflight``        23
``c_code_inject``                Injection executed                                 ``top2_svc_inj_pulse``           21
``c_code_data``                  Data frame taken in a write                        ``top2_err_flags_counters``      14
``c_code_sync``                  Sync frame decoded while locked                    ``top2_err_desync_resync``       1,068
``c_saturated_*`` (12 points)    Event at 0xFFFF, one point per event counter       ``mon_counters``                 131 to 592,052
``c_saturated_loss_first``       Losses of column 0 overflow its counter            ``top2_err_loss_saturation``     24
``c_saturated_loss_last``        Losses of the last column overflow its counter     ``mon_counters``                 65,225
``c_desync_set``                 Desync raised                                      ``top2_err_desync_resync``       1
``c_desync_cleared``             Desync ended after a reload                        ``top2_err_desync_resync``       1
``c_reload_reset``               Stamp reload after a reset                         ``top2_err_flags_counters``      2
``c_reload_bcr``                 Stamp reload after a BCR                           ``top2_err_bcr_inflight``        6
``c_reload_latency``             Stamp reload after a latency write                 ``top2_err_flags_counters``      2
``c_inj_auto_trigger``           Automatic injection trigger released               ``top2_svc_inj_pulse``           7
``c_hit_cap_trunc``              Event truncated at the hit cap                     ``top2_err_hit_cap``             21
``c_hold_padding``               Partial block padded after ``PACK_HOLD``           ``top2_err_desync_resync``       28
``c_events_share_block``         Header placed behind the previous trailer          ``top2_err_hit_cap``             28
``c_cont_closes_block``          Last part of a two-part tree record closes a block ``top2_tree_offsets``            9
``c_lanes_1``                    Data block dealt with one lane active              ``top2_err_hit_cap``             150
``c_lanes_2``                    Data block dealt with two lanes active             ``top2_svc_lanes``               48
``c_lanes_3``                    Data block dealt with three lanes active           ``top2_svc_lanes``               44
``c_lanes_4``                    Data block dealt with four lanes active            ``top2_svc_lanes``               118
================================ ================================================== ================================ ==============

Most event counters take one event per crossing or per frame at best, so 65,535 of them are far beyond
a short two-column run, and ``CNT_MARKERR`` has no cause at the ports. Their saturation points are
therefore reached in the monitoring unit tests, which drive the counter inputs directly and read
every counter through the register port against the testbench's own count. The lane-count points sit in their own checker on the lane dealer,
because the event builder does not see ``LANES``.

The tree unit's checker carries the points below. Their hits come from ``make coverage`` of the
release 1.1 suite, in which the tree unit's and the builder's unit tests and the two-column tree
tests reach them. The level of a node code is the leaf bit that the node splits on, so bit 3 is the
root. The longest record across a block boundary is the builder checker's ``c_cont_closes_block``
(22 hits in that run), where the second part of a two-part record closes a block.

============================ =============================================================== =========
Cover point                  Case                                                            Hits
============================ =============================================================== =========
``c_code_left_bit3``         Node code 0 (left half only) at the root                        37,883
``c_code_right_bit3``        Node code 10 (right half only) at the root                      36,811
``c_code_both_bit3``         Node code 11 (both halves) at the root                          81,641
``c_code_left_bit2``         Node code 0 at a region pair                                    52,203
``c_code_right_bit2``        Node code 10 at a region pair                                   50,922
``c_code_both_bit2``         Node code 11 at a region pair                                   77,334
``c_code_left_bit1``         Node code 0 at a region                                         60,715
``c_code_right_bit1``        Node code 10 at a region                                        60,252
``c_code_both_bit1``         Node code 11 at a region                                        122,078
``c_code_left_bit0``         Node code 0 at a pixel pair                                     108,182
``c_code_right_bit0``        Node code 10 at a pixel pair                                    107,484
``c_code_both_bit0``         Node code 11 at a pixel pair                                    106,792
``c_one_pixel``              Record with one fired pixel                                     19,100
``c_sixteen_pixels``         Record with 16 fired pixels                                     153
``c_record_110``             Record of 110 bits                                              78
``c_four_offsets``           One row holding hits at four window offsets                     549
``c_end_other_row``          Row ended by a hit of another row or core column                106,905
``c_end_repeat``             Row ended by a repeated region                                  15,213
``c_end_column``             Row ended by a column's end marker                              8,197
``c_end_cap``                Row ended by the hit cap                                        385
``c_end_trailer``            Row ended by the trailer                                        785
``c_end_idle``               Row ended on an empty column while the header's block is open   1,655
============================ =============================================================== =========

The luminosity unit's checker carries the points below. Their hits come from one Verilator coverage
run of the unit's 13 tests at seed 1. The eight ``c_lumi_bcr_short_*`` points are an orbit that ends
or extends a nibble and is 1 to 8 crossings shorter than the orbit before it, a BCR at each of the
eight crossings before the boundary, all reached by ``lumi_bcr_boundary``.

============================ =============================================================== =========
Cover point                  Case                                                            Hits
============================ =============================================================== =========
``c_lumi_swap``              Banks swapped at a nibble end                                   253
``c_lumi_extension``         Nibble extended by an orbit                                     28
``c_lumi_saturation``        Bin saturated by an added count                                 705
``c_lumi_enable_readout``    Counting enabled while a readout runs                           14
``c_lumi_disable_readout``   Counting disabled while a readout runs                          29
``c_lumi_flag_extended``     Header with the extended flag                                   28
``c_lumi_flag_orbit``        Header with the orbit-length flag                               37
``c_lumi_flag_mreset``       Header with the matrix-reset flag                               8
``c_lumi_flag_saturated``    Header with the saturated-bin flag                              4
``c_lumi_bcr_short_1`` to    Last orbit 1 to 8 crossings shorter than the one before         1 or 2
``_8``                                                                                       each
============================ =============================================================== =========

7 Layout
========

7.1 Blocks
----------

``make pnr`` synthesizes the blocks of the two-column layout build and places and routes each one
with the OpenROAD flow scripts on the ASAP7 platform (RVT cells), from ``pnr/config.mk`` and
``pnr/lroc_layout.sdc``. It runs outside CI. A matrix of two core columns holds about 1.1 million
cells, far past the 40,000-cell limit for a whole block, so the build is laid out in three blocks,
in this order: the region, the core column, and the periphery, which is the two-column top with both
core columns cut out at their pins.

The region is laid out whole and is then used as a hard block. It is routed on M2 to M5 only, with
the block power grid of the platform (M1 and M2 rails, M5 straps and an M4 and M5 ring, power pins
on M5), so M6 and M7 stay free over it. After routing, the flow writes its macro views from the
routed design: an abstract LEF, in which every layer that the region uses is blocked over its whole
area, and a timing model for each of WC and BC, taken with the extracted
parasitics and the propagated clock tree of the routed region. The region die is 23.0 um square.

The core column is its base logic (the synthesized ``lroc_ccol`` without the region module) around
384 instances of the region macro. ``pnr/region_array.tcl`` places the macros in an array of 16 by
24 at a pitch of 29 um before any cell is placed. The 96 region rows are folded into four stacks of
24, side by side, so region row ``r`` and column ``c`` go to array column ``(r / 24) * 4 + c`` and
array row ``r % 24``. The channels of about 6 um between the macros hold the base logic and its
wiring, and signals are routed on M2 to M7. The column grid has M5 and M6 straps and connects to the
M5 straps of each region. The die is 470 x 702 um. Every region instance is the same routed block,
so no step of the column can resize or buffer a region's inside. The column skips the repair on
global routes, because placement has already buffered its long nets and that repair ran out of
memory on the shared machine.

On the chip the pixel front ends sit over their own region, so the 10,752 pixel-facing ports
(``disc_i``, ``inj_o`` and ``trim_o``) are not placed on the die edges. ``pnr/pixel_pins.tcl`` runs
after the macros are placed and puts each of them as a pin on M7 over the region macro that it
joins, 0.5 or 0.9 um inside the macro from its pin on the top or bottom edge, or 2.0 to 2.9 um
inside from its pin on a side edge. The pins of one edge alternate between depths, so that
neighbours never share a track at the same height. The other 166 ports, the clock among them, are
placed by the flow on the middle 100 um of the bottom edge (x from 185 to 285 um), which faces the
periphery. Spread over the whole bottom edge, they pulled the column base apart, and the path from
the control word to the hit counter missed by 134 ps before the clock tree.

The periphery is synthesized with the core column as a black box and read by the flow with an empty
column module. ``pnr/column_ports.tcl`` then gives every column pin that reaches a periphery cell a
block port (``col0_cw_i[3]``, for example), one per net, and removes the 3,072 ``disc_i`` ports,
which reach no periphery cell. The pixel-facing pins therefore belong to the column.

The periphery also holds the two banks of the luminosity unit, each an instance of the platform's
RAM macro ``fakeram7_2048x39`` (20.3 x 166.6 um, pins on M4). The flow reads its LEF and Liberty
file (``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``), and both corners take the same Liberty file,
because the platform gives the macro no other (0.7 V, 25 C). The macro placer puts both on the
bottom edge of the die, one in each half, with a halo of 2 um, and the platform's power grid
joins their M4 pins to its M5 straps. The platform has no layout of the macro, so it is left empty
in the GDS (``GDS_ALLOW_EMPTY``). The periphery keeps its utilization of 40%, which counts the
macros, so its die grew from 186.5 to 230.2 um square.

7.2 Constraints
---------------

The layout reuses the constraints of synthesis. The region takes ``syn/lroc_region.sdc``, the core
column takes ``syn/lroc_ccol.sdc``, and the periphery takes ``syn/lroc_periphery.sdc``, which reads
``syn/lroc.sdc`` and adds the column ports. Each ``clk_bx`` column port gets the share of the
crossing that ``syn/lroc_ccol.sdc`` leaves outside the column, so the two blocks together fill one
crossing. The ``clk_per`` column ports cross the wire to the far columns in windows of two or three
periods, which the periphery, the wire and the column share as section 7.3 gives. The injection
strobe keeps one period.

The discriminator inputs of the core column are asynchronous, and each feeds the synchronizer of its
own region. ``pnr/lroc_layout.sdc`` therefore counts their minimum delay (250 ps) from the arrival of
``clk_bx`` at that region's clock pin (``set_input_delay -reference_pin``), where the port delay
of ``syn/lroc_ccol.sdc`` counts it from the clock port. Counted from the port, the minimum delay
would make the hold repair cover the whole clock tree of the column on every pixel input. The
maximum delay is unchanged.

The core column's ports on the virtual ``clk_per`` (the control word, the column settings, ``done``,
the read data, ``loss_sum``, ``hit_sum`` and ``stall``) keep 500 ps of each window inside the column, counted
from an ideal clock in ``syn/lroc_ccol.sdc``. The column's own clock tree takes more than that
across its die (section 7.4). The budget assumes that on the chip the clock reaches the column's
registers when it reaches the periphery's, which the chip's clock distribution must provide.
``pnr/lroc_layout.sdc`` therefore restates these ports on ``clk_bx``, with
the same 500 ps before and after its edge (a maximum delay of 24,500 ps and a minimum of 50 ps), and
counts them from the arrival of ``clk_bx`` at the first control word register of the column base.
The injection strobe and ``inj_o`` stay on ``clk_per`` and pass the column without a register.

Reset ports get no delays before placement, because their nets are unbuffered there.
``pnr/reset_delays.tcl`` reads the constraints again with them just before clock tree synthesis,
and they are timed from then on. Both corners are timed after routing with extracted parasitics:
WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C). Hold is repaired with a 20 ps margin.

``clk_bx`` stays a clock generated from ``clk_per``, as in synthesis. No path joins the two clock
ports in a block, so the timer warns at every stage and times each clock tree from its own port,
whose edges the PLL aligns with those of the other.

7.3 Wire to the far core columns
--------------------------------

The layout places two core columns beside the periphery. On the chip the 32 columns stand side by
side across the matrix, and the periphery sits below its middle. The design assumes a pixel pitch of
50 um in both directions, as is usual for hybrid pixel chips of outer barrel layers. A column is then
400 um wide and 9.6 mm high, and the matrix is 12.8 mm wide. The base of column 0 or 31 lies 6.2 mm to
the side of the middle, and the row of column bases is about 0.2 mm above the periphery, so the wire
to the farthest column base is taken as 6.4 mm.

A buffered wire is estimated at 0.50 ns per mm on M6 and M7 and 0.65 ns per mm on M4 and M5 at the
slow corner. The figures come from the platform's layer resistance and capacitance (M6: 11.9 ohm and
0.176 fF per um, M4: 20.3 ohm and 0.189 fF per um) and the SS tables of ``BUFx12f_ASAP7_75t_R``, with
repeaters spaced 100 to 150 um apart, where the delay per mm is least. They are an engineering
estimate and not a layout result, because the two-column layout has no wire of this length. The
6.4 mm wire then takes 3.2 ns on M6 and M7 and 4.2 ns on M4 and M5, more than one ``clk_per`` period.

The end-of-column FIFOs are placed in the periphery, so their pointers cross between the clocks inside
it. The signals that cross the wire fall into six groups: the control word (``cw_i``, with the tag bus
and tag operation, the stamp reload and the configuration access), the column settings
(``latency_eff`` and ``col_masked``), ``done`` with the read data (``rvalid`` and ``rdata``), the
counts ``loss_sum`` and ``hit_sum`` with ``stall``, the FIFO write side (``m_hit_*`` and ``m_mk_*``)
with ``rst_bx``, ``rst_any_bx`` and the fixed ``col_index``, and the injection strobe
(``inj_pulse``). They are listed
in the following table with the window between launch and capture and the shares of the two blocks,
all in ps. The wire share is what is left, and the margin is that share less 3.2 ns of wire and
0.2 ns of clock skew between the middle and the edge of the chip.

======================= ====================== ==================== ====== ========= ====== ===== ========
Group                   Launch                 Capture              Window Periphery Column Wire  Margin
======================= ====================== ==================== ====== ========= ====== ===== ========
Control word            ``clk_per``, phase 7   ``clk_bx``           5,000  500       500    4,000 600
Column settings         ``clk_per``, any write ``clk_bx``           5,000  500       500    4,000 600
Done and read data      ``clk_bx``             ``clk_per``, phase 2 7,500  2,000     500    5,000 1,600
Counts and stall        ``clk_bx``             ``clk_per``, phase 1 5,000  1,000     500    3,500 100
FIFO write side, resets ``clk_bx``             ``clk_bx``           25,000 5,000     20,000 none  see text
Injection strobe        ``clk_per``            pixel                2,500  500       2,000  none  see text
======================= ====================== ==================== ====== ========= ====== ===== ========

The windows of the first four groups are set by the phases in which the periphery writes and reads
them (section 2.2). ``syn/lroc.sdc`` gives the paths through the column's pins multicycle exceptions
of two or three periods, ``syn/lroc_periphery.sdc`` gives the periphery's column ports the same
windows and shares, and ``syn/lroc_ccol.sdc`` keeps the column to 500 ps of each. The column's
registers take these ports directly, in under 300 ps in synthesis. The wire of the first two groups
and of the counts must run on M6 and M7, because 4.2 ns on M4 and M5 does not fit, and the counts
keep only 100 ps of margin even there.

The exceptions hold only while the launching flops hold still in the window. ``lroc_trig_chk``,
``lroc_mon_chk`` and ``lroc_cfg_chk`` assert that the control word changes only at the end of phase 7,
and ``lroc_cfg_chk`` asserts that ``latency_eff`` and the column mask never change at the end of
phase 8 (``a_col_inputs_hold``). The column drives ``done``, ``loss_sum``, ``hit_sum``, ``stall``,
``rvalid`` and ``rdata`` from ``clk_bx`` flops, which change only at a crossing edge, and the periphery reads them
only in the phases above.

The ``clk_bx`` groups have a whole crossing of 25,000 ps. The constraints share it between the blocks
without a wire share, but the logic on these paths is a few gates on either side (under 0.5 ns from
``m_hit_ready`` to the region pins in the column run), so the 4.2 ns wire fits without an exception. The injection strobe reaches the pixels without
a flop on the way and is timed to ``inj_o`` within one period. On the chip it arrives at the far
columns 3.2 ns later than at the near ones, and higher rows later again, so it must be distributed as a
balanced tree, and the injection time of each column is then offset by that tree's delay. Neither is
done yet.

7.4 Checks
----------

``pnr/checks.tcl`` runs at the end of the flow and records the routed nets, the router's violations,
the ports that carry both a minimum and a maximum delay, and the worst setup and hold slack of each
corner. The port delays are read back from the constraints that the flow holds at the end, and
every port but a clock must have both. ``make pnr`` prints one line per block and check
and fails on any negative slack, unrouted net or violation, and on a record that is missing or not
understood. The table below gives the last layout of each block, each on RTL that is the block's
RTL of release 1.2: the region of commit ``8c65077``, the core column of ``fbfef30`` and the
periphery of ``a2dc358``. Each block was laid out alone or in one ``make pnr`` with three cores,
on a machine shared with other runs.

=========== ======= ============= ======= =============== =========== === ======== ======== ======= =======
Block       Cells   Die (um)      Time    Routed nets     Ports       DRC Setup WC Setup BC Hold WC Hold BC
=========== ======= ============= ======= =============== =========== === ======== ======== ======= =======
Region      1,363   23.0 x 23.0   123 s   1,604/1,604     132/132     0   1411.8   1458.1   58.1    27.2
Periphery   95,266  230.3 x 230.3 496 s   100,683/100,683 404/404     0   21.7     252.1    56.7    19.7
Core column 15,928  470.0 x 702.0 655 s   169,078/169,078 10926/10926 0   88.0     299.6    17.6    26.1
=========== ======= ============= ======= =============== =========== === ======== ======== ======= =======

Cells are counted in the synthesized netlist (for the core column, its base logic beside the 384
region macros, and for the periphery, its cells beside the two RAM macros) and slacks are in ps.
The time is that of the flow after synthesis, and the region's includes its macro views. The worst
WC setup paths are a column loss sum port into the monitoring counter in the periphery and the read
data port ``rdata[6]`` of the core column, whose margin was 117.8 ps in release 1.1. An earlier
periphery run on commit ``8c65077`` passed with +20.9 ps of WC setup.

After the builder's direct item was taken from a flop (section 3.6 and commit ``8843aea``), the
periphery was laid out again alone. It routed every net (101,036) without a violation in 347 s, but
missed WC setup by 15.4 ps on the path from ``col0_loss_sum[0]`` into the region-loss counter
``u_mon.u_cnt.g_loss[0].count_reg[6]``, whose RTL was that of release 1.1 (BC setup +245.1 ps,
hold +56.7 ps at WC and +24.4 ps at BC). The port's minimum delay of 50 ps lies below the clock
tree's 190 ps at the counter, so the hold repair put 10 buffers (300 ps) on the path, which its
setup side then lacked. Behind the 12-bit add of the loss sum, the path still carried through the
counter's top four bits and the saturation test, whose result selected all 16 bits. The hit sum and
stall ports of the same layout had over 650 ps of WC setup slack.

Each region-loss counter of ``lroc_mon_cnt`` is therefore split at the width of the loss sum
(commit ``a2dc358``). The loss sum is added to the low 12 bits of the counter. The carry out of that
add selects the top four bits or their increment, and it forces the low bits to all ones when the
top bits are already all ones. The increment and the all-ones test are formed from the register
alone, so only the add and the select lie between the port and the flops. The counter takes the
same value in every cycle as before, which a Yosys equivalence proof of the two versions (registers
matched by name, ``equiv_simple`` and ``equiv_induct``) showed for 2 and for 32 columns. The
periphery of that commit, laid out alone, passed every check in 496 s: 95,266 cells beside the two
RAM macros, a die of 230.3 x 230.3 um, 100,683 of 100,683 nets routed, no violation, setup +21.7 ps
at WC and +252.1 ps at BC, and hold +56.7 ps at WC and +19.7 ps at BC. The worst WC setup path is
still a loss sum port, from ``col1_loss_sum[0]`` to ``u_mon.u_cnt.g_loss[1].count_reg[1]``, which
now holds 13 hold buffers (385 ps) beside an add of 560 ps.

The region and the core column were not laid out again for either change of the periphery,
because neither touched their RTL. The core column was laid out once more on commit ``fbfef30``, in which the hit sum
takes no reset, and passed every check in 655 s on a less loaded machine: 15,928 cells, 169,078 of
169,078 nets routed, no violation, setup +88.0 ps at WC and +299.6 ps at BC, hold +17.6 ps at WC and
+26.1 ps at BC. Its routed netlist (140,610 cells) was proved equal to the RTL in 90 s. The periphery first missed setup at WC by 50.0 ps, in a run of earlier
RTL, on the path from the voted latency register through the adder of ``cfg_latency_eff`` to the
core column's ``latency_eff`` port, and the sum now leaves ``lroc_cfg`` from a register.

In the core column, global routing ended 26,680 tracks over the derated capacity, 121% at worst in
the middle of the die and 2.5% of the die over 100%. Detailed routing removed every violation in its
second iteration (59,046 after the first) at a peak of 5.4 GB. The clock enters at the middle of the
bottom edge, and its tree reaches the registers after 610 to 1,139 ps at WC, the base registers
among the last, because the tree is balanced with the far regions. The hold repair added 219 hold
cells.

The core column took several runs. With every port on the die edges, global routing overflowed by
117% at worst, and the two runs of that layout were stopped by the machine's out-of-memory handler.
With the pixel ports over their regions the column routed clean, but its ``clk_per`` ports, counted
from an ideal clock, missed setup by 846.7 ps at WC and 188.5 ps at BC: the tree's latency alone used
up the 500 ps share, and the hold repair padded the control word inputs (50 ps minimum delay) by
about that latency, so the path from ``cw_i[9]`` to ``hit_count_reg[11]`` took 2,358 ps from the
port. The hold repair added 2,828 cells in that run. Earlier runs with the discriminator delays
counted from the clock port added about 22,000. Two other ways were stopped once their timing after
clock tree synthesis was known. A tree held to 100 ps of skew still took 681 to 851 ps, and the
router's alignment of the virtual clock with the tree gave one early and one late latency for both
corners, 414 ps apart, so that the hold repair padded each of the 1,536 paths from ``inj_pulse`` to
``inj_o`` by the difference (21,260 hold cells). The constraints of section 7.2, which count these
ports from the clock at the column base, gave the run in the table.

7.5 Equivalence of the routed netlists
--------------------------------------

``make pnr-equiv`` proves the routed netlist that the flow writes for each block equal to the RTL
of that block, outside CI. A block passes only on an equivalent verdict. A block without a routed
netlist, a proof that cannot run and a proof left undecided within its budget (3,600 s by default)
all fail. The commands are described in ``tools/README.rst``.

The region is proved against ``lroc_region``. The core column is proved as its base logic against
``lroc_ccol``, with ``lroc_region`` a black box on both sides, so the 384 region macros are compared
at their pins. The cells inside the macros are those of the routed region, whose netlist, abstract
and timing models are all written from one routed database, and the region proof covers them. The
column proof therefore fails when the region proof of the same run has not passed, when the routed
column holds a region module of its own (the regions were not kept as macros), or when it holds
other than 384 region macros.

The periphery is proved against the two-column top of ``rtl/lroc_layout.f`` with ``lroc_ccol`` as a
black box, so the core columns are compared at their pins. The routed periphery lacks the column
instances, because ``pnr/column_ports.tcl`` made the column pins block ports and removed ``disc_i``,
so the cut is undone on a copy of the routed netlist before the proof. The column instances of the
netlist that the flow read are walked in the order of that script, and each pin bit is matched with
the port that the script named after its column, pin and bit, or with the port already made for its
net. These ports become wires again, the top ports of the read netlist (``disc_i`` among them) are
restored, and both columns are instanced as black boxes with the connections of the read netlist:
ports, constants, nets shared by several pins and the nets that join column pins alone. A column
port that matches no pin stops the proof, and a pin bit left unjoined differs at its box pin or at
the logic that it feeds. Where one tie net drives several bits of a column pin (``col_index`` of
core column 1), the script makes one port for them, and the routed netlist still declares the whole
bus. Bits of that range that appear nowhere in the routed netlist are passed over. ``trim_o`` and
``inj_o`` are taken off the reference, because the columns alone drive them and the periphery
netlist has neither. The periphery has two clocks, so its proof runs with the control rule off, and
glitches on clocks and resets and the crossings between the clocks are not checked. The two RAM
macros of the luminosity unit are library cells without a function, so both sides hold them as
boxes, and they are compared at their pins like the core columns. The reference is written with
the macro's Liberty file, where the RTL instances the macro by name.

Tie cells, buffers and resized cells are read with their Liberty functions. The flow's netlist
leaves out the filler, tap and decap cells, which have no function. The results of one run of
``make pnr-equiv`` on the layouts of section 7.4 are listed in the following table. Cells are
counted in the routed netlists, with the cells that the flow adds, and times are wall times with
three threads on the loaded machine.

=========== ======= =============================================== ========== =======
Block       Cells   Proof                                           Result     Time
=========== ======= =============================================== ========== =======
Region      1,517   ``lroc_region``                                 Equivalent 1 s
Core column 142,131 Column base, 384 regions as black boxes         Equivalent 119 s
Periphery   99,687  Two-column top, 2 core columns and 2 RAM macros Equivalent 33 s
                    as black boxes
=========== ======= =============================================== ========== =======

On commit ``8843aea`` the same target proved the region and the core column again, and the
periphery of its second layout (100,591 cells, 30 s), all three in 160 s. On commit ``a2dc358`` it
proved the periphery of section 7.4 (100,238 cells, 78 s) and the same region and core column
layouts again (3 s and 397 s), all three in 478 s on a machine loaded by other jobs.

The routed core column of the run before the last (2,828 hold cells, 131,907 routed cells) was also
proved equivalent, in 192 s. The earlier flat column, 616,291 routed cells with its regions, ended
without a verdict after 2,694 s.

To show that the periphery proof can fail, copies of its netlist were changed. In the first, bits
0 and 1 of ``cw_i`` at the pins of core column 0 were swapped, and the checker reported the copy not
equivalent at ``g_col[0].u_ccol.cw_i[0]`` in 254 s. In the second, one ``AND2x2`` cell was made an
``OR2x2``, and the checker gave no answer within a budget of 600 s (a failure) and named the changed
cell as the suspect. In a third copy, made from the periphery of release 1.2, bits 0 and 1 of
``addr_in`` were swapped at the macro of bank 0, and the checker reported the copy not equivalent
at exactly those two pins in 268 s.

8 Netlist checks
================

8.1 Netlist
-----------

The netlist checks run on the layout build (``rtl/lroc_layout.f``), which holds the whole periphery
and two core columns. It is synthesized as ``make synth`` synthesizes the chip, on ASAP7 at the slow
corner with the same libraries and constraints, in three runs: the region once, the core column once
with the region's netlist, and the chip with the column's netlist and the region as a black box. The
hierarchy of the region, the core column and the ten periphery units is kept, and registers keep
their polarity so that the equivalence checker can match them. The netlist is written to
``build/netlist/lroc_top.v`` and is not committed.

8.2 Checks
----------

The checks run outside CI. ``make netlist-checks`` runs every one of them but the unit proofs and
prints one result line for each, and a check that cannot run fails. The commands and options are
described in ``tools/README.rst``. The checks are listed in the following table.

============================= ========================================================================
Target                        Check
============================= ========================================================================
``make netlist``              Synthesis of the layout build, with the cell count and the worst slack
                              of the chip run read from the reports, and no negative slack
``make netlist-equiv``        Three equivalence proofs: the region and the column run's core column
                              against the RTL, and the chip run's netlist (periphery and both core
                              columns) with the 768 regions as black boxes compared at their pins,
                              against the RTL with the column run's core column in place of its RTL
``make netlist-equiv-units``  Sixteen smaller proofs of the same netlist: the region, the column run's
                              core column against the RTL and the chip run's against the column
                              run's, each with its regions as black boxes, each periphery unit, and
                              the top level with the columns and the periphery units as black boxes
``make netlist-test``         Test ``windows`` with seed 11 (``top2_readout_windows`` on the RTL):
                              windows of two to four crossings, offsets and overlapping windows, with
                              every event checked by the scoreboard against the reference model
``make netlist-tree``         Test ``tree_offsets`` with seed 43 (``top2_tree_offsets`` on the RTL):
                              tree records of rows with hits at several window offsets, every node
                              code, and one and 16 fired pixels, checked against the model
``make netlist-lumi``         Test ``lumi_nibbles`` with seed 52 (``top2_sim_lumi_nibbles_occ3`` on the
                              RTL): luminosity counting on with nibbles of 16 orbits of 64 crossings
                              at three times design occupancy beside triggers and readout, every bin
                              of every nibble compared with the model, and at least one nibble
``make netlist-merge``        Test ``merge_forward`` with seed 94 and ``+TAGGED=1``
                              (``top2_merge_forward`` on the RTL): a behavioral neighbor drives the
                              merging input through the deserializer model, and the tagged chip
                              forwards its blocks beside its own events. ``FORWARD`` is cleared
                              behind a burst and set again, so the chip sends two break blocks.
                              Every forwarded block and every whole neighbor event is compared with
                              what the neighbor sent, and at least one block must be forwarded and
                              one break block sent
``make netlist-xstart``       Test ``smoke`` with seed 1 and ``+XCHECK``: every bit of ``busy_o``,
                              ``lane_o``, ``trim_o`` and ``inj_o`` is checked for X or Z at each falling
                              ``clk_per`` edge from crossing E to the end of the test
``make netlist-upset``        Test ``scrub`` with seed 14 (``top2_err_scrub`` on the RTL): one copy of
                              each of the 20 voted registers 0x01 to 0x12, ``MERGE`` and ``CHIP_ID``
                              is upset in mid-traffic, the last with two ID bits and the tagged bit.
                              The tagged bit is then upset alone in another copy, and two copies of
                              ``INJ_WIDTH`` after it. Counting is then enabled with 64-crossing orbits
                              and ``k`` = 4, and the enable bit and the low bit of ``k`` are upset in
                              one copy of ``LUMI_CTRL`` halfway through nibble 0. The register values
                              and the correction count are read back and compared with the model, and
                              nibble 0 must hold counts and be compared in full
``make netlist-desync``       Test ``desync`` with seed 12 (``top2_err_desync`` on the RTL): the stamp
                              of one region is moved by 37 in mid-traffic, and the hits that the
                              resync drops in that region are counted and compared with the model
``make netlist-resync``       Test ``desync_resync`` with seed 25 (``top2_err_desync_resync`` on the
                              RTL): the same upset without traffic, with the desync status and count
                              read after a whole sweep of the stamp check and compared with the model
============================= ========================================================================

The simulator runs use the PDK's cell models without delays and start from unknown values in every
register. The reset pins are low from the start and are released in crossing 2, so crossing E
(interface section 3.2) is crossing 4.

The testbench runs the netlist with ``LROC_TB_NETLIST`` defined (``dv/tb/tb_netlist.f``). The
define drops the ``N_COL`` override, which the netlist does not have, and no checker is bound,
because the units that the checkers bind into are flattened in the netlist. The upsets go through
tasks that ``dv/tb/lroc_tb_netlist_upsets.py`` writes from the netlist. A copy upset has one task
branch for each copy flop of ``lroc_cfg``. The three copies of a bit share one data net, so the task
forces the flop cell's inner data net across one rising ``clk_per`` edge instead, and the copy alone
takes the complement of its next value. The RTL run flips the copy between edges, so the upset is
seen one ``clk_per`` cycle later in the netlist run. Every flip of one upset is started before any is
waited for, so they all meet the same edge. The chip ID and the tagged bit are voted apart, and an
upset of both must fall in one cycle to be counted as one correction, as the RTL run and the model
count it. The script stops when a voted bit lacks one of its three copy flops.

A stamp upset names the nine stamp flops of ``lroc_region`` (``u_rbuf.stamp_reg``) inside the upset
region's instance (``g_col[1].u_ccol`` and ``g_rrow[40].g_rcol[2].u_region``). It forces the state
nets of these cells to the moved stamp in the middle of the crossing, as the RTL run forces the
register. A released force on a state net leaves the value stored in the cell's primitive as it was,
so the force is held across the next ``clk_bx`` edge, at which the flops store the next stamp
counted from the moved one, and released 1.25 ns after it. From that edge on the stamp follows the
RTL run.

8.3 Results
-----------

The results of one run of ``make netlist-checks`` from an empty netlist folder on the release 1.4
RTL (commit ``e2035e7``, whose RTL is that of commit ``cdeac9b``) are listed below. It took 9.1
minutes with four cores on a machine shared with other runs. Times are wall times.

====================== ======= =========================================================== ========
Check                  Result  Figures                                                     Time
====================== ======= =========================================================== ========
Synthesis              Pass    1,191,162 cells: 144,378 outside the regions and 768         46 s
                               regions of 1,363 cells; worst setup slack of the chip run
                               +89.7 ps
Equivalence            Pass    3 of 3 proofs: the region, the column run's core column,     109 s
                               and the chip run with the column run's netlist as its
                               core columns and the 2 RAM macros as black boxes
Top-level test         Pass    1,097 crossings, 24 events, 57 hits                          10 s
Tree format test       Pass    1,674 crossings, 22 events, 236 hits                         13 s
Luminosity test        Pass    4,494 crossings, 3 nibbles with 192 bins and 2,675 counted   28 s
                               hits compared, 103 events, 69 hits read out
Merging test           Pass    5,970 crossings, 279 neighbor blocks forwarded with 2 break  38 s
                               blocks, 48 of 70 neighbor events whole (the others cut
                               while ``FORWARD`` was clear), 22 own events, 49 hits
Start from X           Pass    Every output known in 4,655 ``clk_per`` cycles from          6 s
                               crossing 4 (470 crossings), and unknown in the first 11
                               cycles
Copy upsets            Pass    552 copy flops of 22 voted units named, ``MERGE`` and the    93 s
                               tagged bit among them; 3,198 crossings, 31 events, 15 hits
Stamp upset            Pass    9 stamp flops named; 2,217 crossings, 52 events, 52 hits     76 s
Stamp upset, resync    Pass    9 stamp flops named; 4,646 crossings, 30 events, 30 hits     123 s
====================== ======= =========================================================== ========

On commit ``cdeac9b`` the copy upset test failed on the netlist with a correction count one above
the model's after the ``CHIP_ID`` upset. The netlist testbench flipped the ID bits and the tagged bit
at two successive edges, so two corrections were counted where the RTL run counts one. The
testbench was corrected as described in section 8.2, and the RTL was not changed.

The direct proof of the chip run against the RTL, with the regions as black boxes, was left
undecided within its 3,600 s budget on the RTL before commit ``a2dc358`` (it stopped on the drop
count sum of 384 regions), and passed in 2,180 s after it. The proof in two steps above replaces
it: the column run's netlist is proved equal to the column's RTL, and the chip run is proved
equal to an RTL top whose core columns are that netlist.

In the luminosity test the netlist's two RAM macros run on the project's own model of the macro
(``dv/models/fakeram7_2048x39.v``), whose words start unknown like every register of the netlist
and are cleared by the sweep after the periphery reset.

``make netlist-equiv-units`` passed all 16 proofs on the same commit in 112 s: the region, the
core column of the column run against its RTL, the core column of the chip run against that
netlist, the periphery units and the top level. The slowest was the column run's core column
(92 s).

To show that the checks can fail, one ``NAND2x1`` cell of a copy of the region's netlist was made an
``AND2x2``. The region proof reported the copy not equivalent, and the top-level test failed on it
with a lane that lost block lock in crossing 83. A run of the stamp upset test with the stamp forced
to its own value failed at the two reads of column 1's loss count. In a copy of the netlist of the
run above, the new-data inputs of bits 41 and 42 of the merging receiver's block register (bits 0
and 1 of a forwarded header's event count) were swapped, and the merging test failed with 213
errors, among them forwarded blocks that the neighbor never sent.

The proofs are of the synthesized netlist, not of a routed one, and the runs have no delays, so
neither stands for a layout or for timing. The chip proof runs with the control rule off, because
the design has two clocks, so glitches on clocks and resets and the crossings between the clocks
are not checked by it. Only the eight tests above are run on the netlist, and the full 32-column
netlist is not simulated.

9 Test suite
============

9.1 Models and builds
---------------------

``make test`` runs every test of ``dv/tests.list`` and builds one Verilator model per top, file list
and build options, once per run. The unit testbenches and a flat two-column model of the top-level
testbench carry line and user coverage. The two-column model leaves out the region-buffer checker,
and its stamp and register upsets reach into the regions through hierarchical names
(``LROC_TB_FLAT``). The full-matrix model builds the core column once as a hierarchical block. The
checkers of ``dv/tb/tb_chip.f`` are bound in its top, and the core column's checker, listed in
``dv/tb/tb_chip.lroc_ccol.f``, is bound inside the block, which the runner verilates with that list.
A checker bound into the block from the top's list sees only the block's generated wrapper, whose
ports do not include the column's internal nets. The testbench's own sources are left out of the
block's verilation, because Verilator keeps the classes of the testbench package in the block's
library even though the block never uses them. Without them the full-matrix model's compile took
238 s of CPU time instead of 343 s. Verilator's first call on a hierarchical build writes the plan
of blocks and then verilates them all itself, before the runner has added the block's list, so the
runner ends that call at the plan (``MAKE=true``) and verilates the block and the top once. The
full-matrix verilation then took 34.0 s and 33.3 s of CPU time instead of 65.1 s and 60.5 s, in two
pairs run side by side, with the same C++ but for the wrapper's hash of its build folder. The
simulator compiles each of its tests for itself, because its random start state needs a compile per
run.

The testbench's own files carry no coverage counters, because coverage is read from the RTL and the
checkers' cover points alone. A two-column run then writes 1,817 points instead of 6,023, with the
same RTL and checker points. The stamp and register upsets of the flat builds are forced and
released by edge-triggered blocks that never wait, on strobes that the sequencer raises 13.125 ns
into the crossing and lowers 1.25 ns later. A force made by a process that waits put the forced
register, and all the logic that it feeds, in Verilator's active region, where it was evaluated at
every time step of every two-column run, upset or not, and a profile of ``top2_svc_registers`` gave
12.9% of its samples to that logic. The 86 two-column Verilator runs took 759.1 s of CPU time
instead of 960.5 s, measured in turn on three slots at a load of 11 to 20, with 525,153 crossings
and the same log lines in both but for the run times.

The three models that hold whole core columns (the core column bench, the two-column model and the
full-matrix model) are verilated with the gate, DFG and table optimizations off, so that the regions
of a column share one copy of their code. The gate optimization gives each region logic of its own.
The table optimization turns a region's case statements into table lookups and gives the index
variable of each lookup a number of its own, which alone keeps otherwise equal region functions
apart. Without it the region C++ of the full-matrix block fell from 40 MB to 0.14 MB (the block from
58 MB to 18 MB) and that of the two-column model from 83 MB to 0.3 MB. The core column bench keeps
code per region even so (51 MB, from 114 MB), because Verilator gives the sampled values of every
concurrent assertion of the region-buffer checker variables of their own in each instance, and an
instance-free message alone left the copies apart. Verilator places the coverage points before these optimizations.
The two-column model declared the same 12,693 points with and without the table optimization, and
the twelve core column runs gave the same points, the same cover-point counts and the same logs.
All 38 full-matrix tests passed with the ``FIGURE`` lines of the README.

The CPU time of the builds and runs that the options changed is given below. Each pair was measured
on the 8-core machine while other jobs kept it loaded to about twice its cores, which raises CPU
times, so the figures compare with each other and not with an idle run. The short
``target_trailer`` run is its first 200 triggers (``+TRIGGERS=200``, 9,025 crossings), which gave
the same log with and without the table optimization.

============================================ ============ ===========
Build or run                                 Before (s)   After (s)
============================================ ============ ===========
Core column bench, build                     715          396
Core column bench, its 12 runs               563          238
Full-matrix model, build                     716          508
Full-matrix ``target_trailer``, short        71.5         44.8
============================================ ============ ===========

Under the same load the two-column build took 368 s and its 75 runs 1,041 s, and the 38
full-matrix runs 2,853 s, with ``target_trailer`` at 534 s and ``target_lumi`` at 583 s. The idle CI
run of the README gave 436 s, 1,084 s, 2,235 s, 454 s and 462 s with the table optimization on.

Verilator splits each model's C++ into files of about 20,000 statements and its functions at 3,000
statements, and joins the files into 32 groups, whatever the number of slots. Each group compiles in
about a minute at most, and the groups save the header parsing of hundreds of small files, which
took the two-column model's compile from 907 s to 461 s of CPU time. The two-column and two-chip
models are joined into 8 groups instead, because each of their files loads the model's precompiled
header of about 140 MB, at about 0.8 s of CPU time a file. Built and run side by side with the 32
groups, the two-chip build took 248 s instead of 331 s and the two-column build 195 s instead of
261 s, with the same logs and the same coverage data, and their runs took no longer. The
full-matrix model is joined into 8 groups as well. At 32 groups Verilator joined none of the files
of the core column bench, the trigger table bench or the full-matrix model's block, and at 8 it
still left those of the block and of the trigger table bench apart. Built side by side with five of its runs (``top_smoke``,
``top_single_hits``, ``top_random_traffic``, ``target_overflow`` and
``target_first_block_auto1``), the full-matrix build took 234.6 s of CPU time instead of 284.0 s,
with the same logs. The two binaries then ran ``target_overflow`` four times side by side, in 65.8 s
of CPU time on average with the groups and 67.0 s without, and under callgrind ``top_smoke`` ran
8.677 and 8.678 billion instructions, so the runs are as fast as before.
The core column bench is joined into 8 groups too. Its build took 307.8 s instead of 320.7 s and
263.0 s instead of 288.6 s in two pairs, and its twelve runs in the first pair gave the same logs
and coverage data. Under callgrind 300 crossings of ``ccol_random_1`` ran 15.426 and 15.425 billion instructions with
and without the groups. The run-time code is compiled at
the build's ``OPT_FAST`` (``-O1`` for the two-column model, whose runs take about ten times as long
at ``-O0``, and for the core column bench, whose build took 287 s instead of 317 s and its twelve
runs 130 s instead of 159 s against the default ``-Os``, side by side), and the code that runs once at ``-O0``. The monitoring and event builder benches,
whose runs are short, are compiled at ``-O0`` throughout. This took the monitoring build from 106 s
to 42 s of CPU time and its five runs from 2 s to 5 s, the event builder's two builds from 79 s and
89 s to 35 s and 32 s and their 32 runs from 13 s to 37 s. A unit bench with long random runs stays
at the default level, because its runs took three to four times as long at ``-O0``
(``trig_random_auto_2`` 66 s instead of 19 s, the 17 luminosity unit runs 223 s instead of 102 s). Verilator's run-time library, 13 to 18 s of compile
in every model, is compiled once for all builds that compile it with the same command. The runner
keeps its objects by a hash of that command and the Verilator version, and the first build to need
them compiles them under a lock while the others wait and copy them. Each compiler process has a
limit of 300 s of CPU time (``FILE_TIMEOUT``), and the verilation and the compile each have 1,800 s
of CPU time (``BUILD_TIMEOUT``), so waiting for slots or other load is not counted. Wall time is
stopped only at twice the limit, against a hang. A build stopped by a limit fails all its tests. The runner writes
each compiled file's times to ``objects.txt`` in the build folder.

A unit bench with less than 4 MB of C++, or less than 16 MB at ``-O0``, is compiled as one file
(``VM_PARALLEL_BUILDS=0``), with its run-once code at ``OPT_FAST``. Its few files then no longer pay
for building and loading the two precompiled headers, and at ``-O0`` the headers are parsed once.
The core column bench and the top-level models keep their file groups, and the trigger table bench
(10 MB at ``-Os``) took 101 s as one file against 84 s in groups. The ten builds of the command
decoder, region, tree, luminosity, luminosity sum, service, event builder and monitoring benches
and their 99 Verilator runs were made before and after the change, side by side, each on two cores
of the loaded 8-core machine. The logs were the same but for run times, and so was the coverage
data. The following table lists the CPU times.

======================================= ============ ===========
Builds and runs                         Before (s)   After (s)
======================================= ============ ===========
Event builder bench                     34.8         19.1
Event builder bench at two columns      31.3         11.9
Luminosity unit bench                   61.7         49.7
Region bench                            31.7         22.8
Command decoder bench                   38.9         32.8
Monitoring bench                        24.8         18.7
Tree unit bench                         30.5         26.3
All ten builds                          264.8        192.0
Their 99 runs                           163.0        156.4
======================================= ============ ===========

9.2 Full-matrix runs
--------------------

Verilator evaluates a hierarchical block again at every trigger of a process that writes the block's
inputs or waits on its outputs. The testbench therefore writes ``disc_i`` only at falling ``clk_per``
edges and waits on no block output, so each core column block is evaluated 21 times per crossing
instead of 54. The middle-of-crossing step samples the outputs at the falling edge 13.75 ns into the
crossing. The design has no falling-edge logic, so this sees the same values as any time between the
rising edges at 12.5 and 15 ns. Register and stamp upsets are left out of this build, because the
block allows no hierarchical name into a region and the register upsets are not needed there. A
profile of
``target_trailer`` with perf then gave 46% of the time to the regions' triggers and logic, 19% to the
column base, its FIFO and its checker, 17% to copying the block's ports across its wrapper, 7% to the
periphery with its checkers, and about 1% to the testbench's classes. The change took the first 10,000
crossings of ``target_trailer`` from 134 s to 69 s of CPU time, with the same ``FIGURE`` lines.

A later profile, of ``target_trailer`` with 60 triggers and of ``target_lumi`` with a 300-crossing
orbit, gave the testbench's classes about 1% of the time in both, the sensor and luminosity models
included, so their per-hit work is not worth cutting. The regions took 28% and 31%, the column's
own code 23% and 19%, the block's trigger evaluation 16% and 15%, and the port copies across the
block's wrapper 11% and 10%. Both profiles were taken with the table optimization still on.

The wrapper that Verilator generates for the block hands its inputs over and evaluates it from an
``always_comb`` over every input, so the top still evaluated each block at every trigger of the
logic that drives those inputs, whether or not a value changed: 20 input updates per crossing (the
periphery's ``clk_per`` registers and the falling-edge writer) and both ``clk_bx`` edges. The runner
now rewrites the wrapper in the build folder (``dv/tb/hier_edges.py``, for the inputs listed in
``dv/tb/tb_chip.lroc_ccol.edges``). The block's inputs are handed over just before each rising
``clk_bx`` edge, which is then evaluated, and between edges the block is evaluated only when
one of the two inputs with a path to an output through no flop changes. These are ``inj_pulse``,
which reaches ``inj_o``, and ``m_hit_ready``, which reaches the hit and marker outputs through the
drain's grant. The hand-over also lowers the block's clock, so the falling edge needs no evaluation
of its own. Every other input reaches only ``clk_bx`` flops, so the block samples the same values at
every edge. The rewrite fails the build if the block has any trigger other than the rising
``clk_bx`` edge.

``make lint`` derives the set of inputs from the RTL and fails when it differs from the file in
either direction (``lint-edges``). Yosys reads the column of ``rtl/lroc_chip.f`` flat, regions
included, and deletes its flops and memory write ports. The clean pass then removes every cell
outside the outputs' combinational cones, and the inputs still read by a cell or joined to an
output form the set. The paths are structural, so a path that the logic always blocks still counts,
which costs only evaluations. A latch, an asynchronous set or reset, or an unclocked memory write
port would hide a path and a clocked read port would add one, so any of them fails the check, as do
a Yosys error and an empty or unreadable result. The check takes about 20 s of CPU time. ``m_hit_ready`` was missing from the
hand-made list at first, and a miter of two columns with the ready at 0 and 1 proved that the valid
outputs and the hit data never differ but did not close on the marker data within 22 minutes, so
the ready is listed. It changes about once per block in a run.

Counted with uprobes on the wrapper's functions, and on ``top_smoke`` also with debugger breakpoint
counts, each block was evaluated 2.006 times per crossing over the 470 crossings of ``top_smoke``
and 2.001 times over the 3,689 of ``top_single_hits``, where the build without the rewrite gave
21.99 and 22.00. Its scheduler's NBA step ran 3 times per crossing instead of 23, and the top's
evaluation 20 times in both builds. These counts were taken before ``m_hit_ready`` joined the list.
The region logic runs once per crossing in both builds, and the remaining time is mostly that region
logic, which the evaluation count cannot reduce further.

Release 1.3's runner lost the rewrite during the compile. The run-time library's cache key
(section 9.1) was read with ``make -n -B`` from the model's makefile, and make remakes a makefile
that it reads even under ``-n``. The hierarchical makefile holds a rule for the top's makefile, so
``-B`` verilated the block and then the top again and replaced the rewritten wrapper with
Verilator's own. The key is now read with the top's makefile held as it is (``-o``). From a clean
clone, the 37 full-matrix runs took 870 s of CPU time with the rewrite kept, where they took 1,432 s
in the CI run of release 1.3 on the same machine, and ``target_trailer`` took 289 s instead of 467 s.

The 37 full-matrix runs were made with the rewrite lost and with it kept, from the trees of the
commits before and after that fix, side by side on the shared 8-core machine at a
load of 12 to 29. Every log line of the 37 pairs was the same but for wall times and memory sizes.
CPU times rise under such load, so the runs compare only within a pair. Some of them are listed
below.

=========================================== ============ ===========
Run                                         Lost (s)     Kept (s)
=========================================== ============ ===========
``top_smoke``, 470 crossings                1.9          1.4
``top_single_hits``, 3,689 crossings        15.7         10.6
``top_random_traffic``                      26.7         17.8
``target_overflow``                         99.4         59.2
``target_busy``                             180.5        111.7
``target_tree_trailer``                     323.4        213.2
``target_trailer``                          493.4        314.2
All 37 runs                                 1,482.9      943.8
=========================================== ============ ===========

The eight first-block runs spent most of their time between their 40 triggers. Of the 6,538
crossings of ``target_first_block_auto1``, 5,200 lay in the gaps of 100 to 160 crossings between
triggers, 500 in the latency before the first trigger and about 800 in the counter reads and the quiet
end, and the model's construction took under 0.1 s. The gaps are now 60 to 90 crossings, 80 to 110
in request mode, and the report still requires the lane to be idle before each event. The run took
12.6 s of CPU time instead of 31.5 s over 4,438 crossings, with both changes.

``target_trailer`` counts luminosity with the full orbit and k = 4, and its triggers go on until
nibble 1 has ended, so the run takes 115,790 crossings. It took 365 s of CPU time, where the trailer
run alone took 411 s over 81,433 crossings before both changes.

9.3 Scheduling and memory
-------------------------

Builds and runs share ``NPROC`` slots, one per core by default, so the runner never starts more jobs
than the machine has cores, and a job starts whenever a slot is free and its memory fits. A free slot
goes to a waiting build step first, the model whose tests have the most time in their limits first,
and otherwise to a run. A build takes one slot to verilate and up to a quarter of the slots to
compile, but a compile takes only the slots that are free. Runs whose model is built start longest
time limit first. ``build/test/times.txt`` lists the wall and CPU seconds and the peak memory of every
build and run, with each build's verilation and compile CPU time and its longest file.

The memory rule takes the peak resident memory of each kind of job, as the runner measures it, and
starts a job only while its peak and those of the running jobs fit in nine tenths of the memory
(``dv/run_tests.sh``).

9.4 CPU budget
--------------

The whole ``bash .ci/run`` must fit 10,800 s of CPU time on the slowest machine of this kind, which is
90 minutes on two cores. Its CPU time is the user and system time of all its processes, measured on
the machine at hand. It is scaled to the slow machine by the ``bash .ci/run`` of release 1.2 (commit
``68e81ba``), which took 12,752 s there and is run again on the machine at hand from a clean clone of
its commit, side by side with the run to be scaled and each held to four cores with ``taskset``.

The machine's speed changed by over a tenth between runs within one session, so only runs made side
by side compare. The commit of the README's figures took 5,158 s alone on eight cores and 4,660 s in
such a pair 17 minutes later, and release 1.2's run took 5,719 s in that pair and 5,012 s in an
earlier session. The machine's speed alone therefore moves a run's CPU time by about a tenth. The
ratio of the two whole runs is used, because the ratios of single runs differ widely between the
machines: ``target_trailer`` of release 1.2 took 843 s on the slow machine and 294 s to 411 s on the
8-core machine of the README's figures, and ``ccol_random_1`` 192 s and 43 s. The README gives both
figures of the pair and the scaled CPU time.

The equivalence proofs of the planted faults matched only the unit's registers at first, so the
wrapper's phase count and resets stood unmatched in almost every partition. Such a partition cannot
close by induction, because the two copies of the phase count are unrelated in the induction step,
and half of the partitions of the trigger-table proofs went on to ``abc pdr``, each in a process of
its own. The m05, m49, m61 and m66 proofs now match the wrapper's registers too and add their logic
only to the partitions that hold the fault's register (``dv/mutants/README.rst``). The four rows ran
in 230.7 s of CPU time before and 54.2 s after (m05 from 87.7 s to 18.5 s and m66 from 88.4 s to
24.3 s), each tree with ``MUTANT_JOBS=1 NPROC=1`` on a core of its own, side by side, with the same
four verdict lines. Each new proof failed, as it should, against a fault of the same register that
shows at the ports, and without the added wrapper logic.

Release 1.4 adds the merging unit's bench (a build of 125 s and 25 runs of about 75 s), 31 two-column
and two-chip tests, the full-matrix run ``target_merge`` (122 s) and 20 planted faults, and took two
passes at savings: the small unit benches compiled as one file, the full-matrix model and the core
column bench in 8 file groups, and the fault proofs above, about 330 s of CPU time here in all. The
run of commit ``6dbd56a`` took 5,667 s beside release 1.2's 6,256 s, both on four cores, which scales
to about 11,550 s on the slow machine, over the budget. That commit's table held no proof for m71,
whose proof took a further few hundred seconds in the run of the README. The largest costs of the pair
run are listed below.

============================================== ======= ===============
Group                                          Runs    CPU time (s)
============================================== ======= ===============
Verilator builds                               16      1,421
Full-matrix runs                               38      1,223
Two-column runs in Verilator                   101     933
Unit runs in Verilator                         167     523
Two-column runs in the simulator               15      374
Two-chip runs                                  26      314
Unit runs in the simulator                     46      53
Lint, elaboration, proofs, coverage, faults            827
============================================== ======= ===============

9.5 Target runs
---------------

The tree-format first-row run (``target_tree_first_row``) fills the first region row of core column 0
in all four regions at all four offsets of a four-crossing window, 16 hit words that drain over 16
crossings. A stress run fails with fewer than 300 losses, 100 regions with losses or 20 columns with
losses (both columns on the two-column build), so a quiet run cannot pass.

9.6 Chip addressing in the testbench
------------------------------------

The top-level environment takes the chip ID of its chip from ``+CHIP_ID``, or from the seed modulo 16,
and drives ``chip_id_i`` with it. Its controller addresses every register access, read request and
clear to the chip's own ID or to 15, drawn at random, and line-register writes always to 15. The
random tests, the target runs and the stress runs also send read requests, clears, reads and writes
addressed to other IDs into free frame slots, about 30 in every thousand, and the model must predict
that none of them changes anything. Directed tests keep their frame plans and send none.

The two-chip testbench (``lroc_tb2``, ``dv/tb/tb_two.f``) holds two two-column tops with their own
chip IDs on one ``cmd_i``. Each chip has its own sensor model, lane receivers, reference model and
scoreboard. The environment of chip A drives the line, and that of chip B takes each crossing's
command bits and frames from it, so both models decode the same frames by their own IDs. A periphery
reset of one chip leaves the controller's counts alone, so the model of that chip must predict the
rejoin of interface section 4.6. Verilator keeps one class for both ``lroc_top`` instances, so the
two-chip model costs about as much to build as the two-column model. Tests that need only one chip
run on the two-column model.

9.7 Tagged and forwarded blocks in the testbench
------------------------------------------------

The environment takes the tagged strap from ``+TAGGED`` (0 by default) and drives ``tagged_i`` with
it. The model holds the tagged bit with the chip ID, so ``CHIP_ID`` reads, upsets and the strap taken
at a periphery reset follow the chip. ``merge_i`` is driven from one variable of the environment
(``merge_word``), which stays zero unless a test writes it. While it is zero the model predicts
``STATUS`` bit 6 and the five merging counters as 0, and a test that drives the input clears
``merge_quiet`` to leave them unpredicted.

The lane merge classifies every block by its chip ID field. A control block with another chip's ID,
a tagged data block with another ID and every break block are foreign. Foreign blocks of lane 0 fill
non-service slots of the one-in-eight history and enter neither the striping nor the data and
service counts, and they are an error unless the test accepts them. Every other control block must
carry the chip's own ID, and a luminosity block is compared with the model with that ID in its
field. On a tagged chip the record parser reads the 59-bit record areas, and ``START`` must be set
on exactly the blocks whose area begins with a header. A header anywhere else in a tagged block is
an error, so every event must begin a block.

Foreign blocks go in lane 0 order to a decoder (``lroc_tagged_rx``) that keeps a record parser per
chip ID, with the register, monitoring and luminosity blocks of each chip. A break block from one chip
discards the partial event of every other chip's stream, and that stream resumes at its next data
block with ``START``. The self-test packs tagged events for one chip, drops blocks after a break
block of another, and checks the events decoded, discarded and skipped.

The tagged runs repeat the random, four-lane, tree-format, readout and luminosity tests of the
two-column model on a tagged chip. ``svc_forward_idle`` sets ``FORWARD`` with ``merge_i`` at zero
and expects one break block of this chip's ID for each write that sets it, with the enable cause,
and none on an untagged chip. The tagged event size is counted with the share of the sync header,
chip ID and ``START`` of each 59-bit area, and is measured on the full matrix by the merged run
(section 9.5).

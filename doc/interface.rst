Melodica-ROC interface specification
====================================

Melodica-ROC is the digital periphery of a hybrid pixel-strip readout chip.
It serves 64 double columns of 256 pixels and 8 strip groups of 32 strips.
Every hit is held in its source's buffer until a validation claims it, and
only claimed hits leave the chip. The output is a stream of events,
each a header, the claimed hits, loss words, a trailer and run records,
packed into scrambled 64b/66b blocks on one to four lanes.

This document specifies what is seen at the ports. Together with the parts
included below it is the reference for the reference model and every test.
Record layouts are the packed structs of ``mel_pkg``, and their bit positions
are repeated here in tables.

Ports
-----

One clock drives the whole block. The clock period is also the timestamp
tick (3.0 ns at 333.33 MHz).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - System clock and timestamp tick
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, released through a two-stage synchronizer
   * - ``cmd_serial``
     - in
     - 1
     - Command line, one bit per clock (see Command line and timebase)
   * - ``time_bus``
     - out
     - 17
     - Bit 16 is the current epoch index, bits 15:0 the current timestamp
   * - ``col_valid[d]``, ``col_ready[d]``
     - in, out
     - 1 each per double column
     - Column bus handshake
   * - ``col_hit[d]``
     - in
     - 37 per double column
     - ``col_hit_t``: address [36:29], epoch index [28], ``T`` [27:12], fine
       code ``F`` [11:8], ToT [7:0]
   * - ``strip_valid[g]``, ``strip_ready[g]``
     - in, out
     - 1 each per strip group
     - Strip bus handshake
   * - ``strip_hit[g]``
     - in
     - 30 per strip group
     - ``strip_hit_t``: strip [29:25], epoch index [24], ``T`` [23:8], ToT [7:0]
   * - ``strip_prompt[g]``
     - in
     - 32 per strip group
     - Prompt discriminator bits, one tick long, bit ``i`` for strip ``i``
   * - ``lane_strobe[l]``
     - in
     - 4
     - The serializer of lane ``l`` takes ``lane_block[l]`` at this edge
   * - ``lane_block[l]``
     - out
     - 4 x 66
     - Sync header and scrambled payload (see Output lanes)

The parameters ``NUM_DC`` (64) and ``NUM_SG`` (8) set the number of double
columns and strip groups. A smaller build keeps the source numbering of the
output words: double column ``d`` is source ``d`` and strip group ``g`` is
source ``64 + g``.

Reset
-----

``rst_n`` low resets every control register of the block at once. While the
block is in reset and until the first clock edge after the synchronized
release, ``col_ready`` and ``strip_ready`` are low, ``time_bus`` is zero and
every lane carries ``IDLE_BLOCK`` (sync header ``10``, payload ``0x1E`` in
bits 7:0 and zero elsewhere, unscrambled). The synchronizer releases the
reset on the second rising edge after ``rst_n`` rises. In the first cycle
after release ``time_bus`` shows epoch index 0 and timestamp 0, the command
line is unlocked, both configuration banks hold their reset values, every
mask bit, hot bit, region offset and pixel count is clear, every buffer,
queue, slot and counter is empty or zero, and the first rate interval starts
(see Automatic hot-pixel masking). A handshake on a column or strip bus in
the first cycle that shows ``col_ready`` high is accepted as in any other
cycle.

The block has one clock domain, so a reset always resets all of it. A reset
in mid-traffic discards every buffered hit, pending validation and partly
sent block. The lanes return to ``IDLE_BLOCK`` at once, and the receiver
must resynchronize on the alignment blocks that follow.

Front-end interface
-------------------

The time bus is a registered output that changes only after a rising edge,
so during cycle ``k`` it shows tick ``k``. The front ends must capture it on
a clock edge: a pixel's or strip's leading edge is first synchronized to
``clk`` and then enables the capture of all 17 bits of ``time_bus`` at one
rising edge. The captured ``T`` is therefore always a value the bus really
held, never a mixture of two values in transition. The fixed delay of that
synchronizer is the same for every hit and for the strip prompt bits, and it
is absorbed in the latency setting. Asynchronous capture of ``time_bus`` is
not supported.

A hit is offered on its bus with ``valid`` high and is accepted at the rising
edge at which ``valid`` and ``ready`` are both high. The acceptance tick is
the timestamp on ``time_bus`` during that cycle, in the timeline of the hit's
epoch (see Epochs). ``valid`` and the hit must stay stable until accepted.

A hit captured at an edge is offered one cycle after its stamp at the
earliest, so it passes the late check only with ``D_fe`` of 1 or more. A
hit is accepted in its own stamp tick only when the front end drives
``time_bus`` straight onto its bus in that cycle, so that the block's input
register is the capture. That is what ``D_fe`` 0 admits, and the path from
``time_bus`` through the front end to the column bus must then fit in one
cycle.

A double column accepts at most one hit every two cycles. ``col_ready`` is
low in the cycle after an accepted hit and otherwise high once out of reset.
A full buffer does not lower ``col_ready``. The hit is accepted and counted
as lost to overflow (see Loss accounting).

A strip group accepts at most one strip per cycle. ``strip_ready`` is low in
reset and while the group's queue of dropped strips could not take every
strip already in its input pipeline, which only happens during a long burst
of strips that find the cluster table full. A full cluster table does not
stall the bus, because a stalled strip would turn late and its loss would
no longer be accounted. The strip bus must honor ``strip_ready``.

A mask word or region offset written by a register write is applied to
hits accepted from the cycle after it reaches the source, which is well
before any later command can arrive. A mask or offset write and a hit that
looks up the same bank in the same cycle cannot meet, because these writes
only reach the shadow bank and hits of a live epoch only read active banks.

Every pixel hit also carries the 4-bit fine code ``F`` of its front end's
TDC, which the block uses as given under Fine time and region offsets.
Strip hits have no fine code.

Time and the matching rule
--------------------------

Timestamps are 16 bits and wrap every 65,536 ticks. Every comparison of two
times is modular: ``a`` is before ``b`` when ``(b - a) mod 2^16`` lies in
``[1, 2^15 - 1]``.

Each epoch has its own latency ``L`` (0 to 4,095 ticks), window ``W`` (0 to
1,023, the window is ``W + 1`` ticks long), late limit ``D_fe`` (0 to 1,023
ticks, 320 after reset), mode, masks and lane count. A validation at time
``V`` claims the hit ``(T, e)`` when

::

    (V + off_e - L_e - T) mod 2^16 <= W_e

so the validation arrives between ``L`` and ``L + W`` ticks after the hit,
with both edges inclusive, and the window always lies in the past of ``V``.
Here ``V`` is in the timeline of the epoch that is current when the
validation arrives, and ``off_e`` maps it to the timeline of the hit's epoch.
``off_e`` is zero unless a timestamp reset lies between the hit's epoch and
the current one, in which case it is the timestamp ``R`` that the old
timeline had reached at the first tick of the new one (see Epochs). For a
pixel hit of an epoch with FINE_EN set, ``T`` in this rule is the hit's
corrected time ``T_c`` (see Fine time and region offsets).

Checks at acceptance, in this order:

1. The hit's epoch index names no live epoch: the hit is discarded and
   counted as a no-epoch discard.
2. The hit's pixel or strip is masked in the configured mask bank of its
   epoch: the hit is discarded and counted as masked.
3. The hit's pixel is hot (see Automatic hot-pixel masking): the hit is
   discarded and counted as a hot discard. Strips are never hot.
4. Late check: with ``a`` the acceptance tick in the hit's epoch timeline,
   the hit is discarded and counted as late when ``(a - T) mod 2^16`` is
   greater than ``D_fe`` of its epoch. A hit whose ``T`` lies after ``a``
   therefore counts as late too.

A hit that passes is stored, or lost to overflow when its buffer is full.
The specification's input depth ``M_IN`` is 16 ticks: a hit with timestamp
``T`` is in its buffer and can be matched from tick ``T + D_fe + M_IN`` on,
with the ``D_fe`` of its epoch. This also holds for a strip, which waits in
its cluster until ``D_fe + CLUSTER_CLOSE`` ticks after ``T`` (see Strip
clusters). A validation is broadcast to the sources only when its window is
complete in this sense for every epoch that it claims, with the epoch's
fine-time margin added (see Validations and events, Broadcast and
completeness). A validation with a short latency therefore waits, and at
the maximum latency it is complete on arrival.

Epochs
------

An epoch is a period with one configuration. The configuration has two
banks, one per epoch index, and the bank of the current epoch is active.
Register writes to epoch fields, mask writes and offset writes land in the
other bank, the shadow. An EPOCH_SWITCH command names a future timestamp
``X`` of the current timeline. From its acceptance the shadow is locked. At
tick ``X`` the epoch index on ``time_bus`` toggles, the shadow becomes the
active bank of the new epoch, and the epoch number (8 bits, 0 after reset)
is incremented. From then on two epochs are live. Every hit carries the
epoch index that the front end captured with its ``T``, and it is judged by
the bank of that index only: its mask, region offsets, FINE_EN, ``D_fe``,
latency and window.

The old epoch is released once two things hold. Every old-epoch hit has
arrived, which is ``D_fe + M_IN`` ticks after ``X - 1`` (with the old
epoch's ``D_fe``), and no pending or future validation can claim an
old-epoch hit any more, judged by the hits' corrected times when the old
epoch has FINE_EN set. At release the sources drop whatever old-epoch hits
and drop records remain (counting unclaimed hits as expired), the active
bank is copied into the shadow, and the lock clears. A hit that still
arrives with the released index later is discarded as a no-epoch discard.
The ports do not always show the release cycle, and what a switch or
timestamp reset near it may do is given under Epoch switches and the shadow
lock.

While the shadow is locked, a second EPOCH_SWITCH, a TS_RESET, and every
write to an epoch field, a mask or a region offset are refused and counted.
An EPOCH_SWITCH whose ``X`` is less than ``MIN_SWITCH_LEAD`` (64) ticks
ahead, or not before the current tick plus 2^15, is refused and counted as
well.

A timestamp reset is an epoch switch that takes effect at a fixed delay
after its command (see Command line and timebase) and also restarts the
timeline: the new epoch's first tick has timestamp 0. If the old timeline
had reached timestamp ``R - 1`` on the tick before, the old epoch gets
``off = R``: a validation at ``V`` in the new timeline lies at ``V + R`` in
the old one.

A validation claims the hits of both live epochs, each under its own
epoch's rule, but only of epochs whose mode uses its kind: VALIDATE commands
claim hits of epochs in validated mode, self-validations claim hits of
epochs in self-validation mode, and a slice claims hits of its own
triggerless epoch only.

Every event carries the lane count of its header's epoch, and the lanes
change at the first event whose count differs from the one in use (see
Output lanes). Slices of the old epoch that are placed after the switch
still carry the old count, so the lane count can change back and forth
while both epochs are live and the old one is triggerless.

Modes
-----

.. list-table::
   :header-rows: 1

   * - Mode
     - Value
     - Validations
   * - Validated
     - 0
     - VALIDATE commands from the gamma array or the focal plane
   * - Triggerless
     - 1
     - Contiguous slices of ``SLICE_LEN`` ticks, so every hit is streamed
   * - Self-validation
     - 2
     - The OR of the unmasked strip prompt bits, with a hold-off
   * - Off
     - 3
     - None, every hit expires

Ordering
--------

Events leave in the order in which their validations were accepted into the
validation table (see Validations and events). Inside an event, sources
appear in increasing source number: double columns 0 to 63, then strip
groups 64 to 71. Inside one double column, hits appear in the order in which
they were accepted at the column bus. Inside one strip group, clusters
appear in the order in which they close, that is in increasing ``T + D_fe +
CLUSTER_CLOSE`` with the ``D_fe`` of their own epoch and, for an equal
closing tick, in increasing first strip. Within one epoch this is increasing
``T``. Across a switch that changes ``D_fe`` the two epochs interleave by
closing tick. For example, after a switch from ``D_fe`` = 900 to 320, a
new-epoch cluster at ``T`` = 7158 (closing at 7482) leaves before an
old-epoch cluster at ``T`` = 7108 (closing at 8012).

A hit can be claimed by any number of validations and appears once in every
event whose window contains it. No hit appears twice in one event.

Strip clusters
--------------

A strip group merges strips of one epoch with the same ``T`` into clusters.
Two strips belong to one cluster when they are adjacent (strip numbers
differ by one) or joined by a chain of adjacent strips of the same ``T``
and epoch. A strip number that arrives twice for one ``T`` and epoch is
merged into its cluster. A cluster reports its first (lowest) and last
(highest) strip, ``T``, the epoch index and the largest ToT of its strips.
Strips do not merge across strip groups.

A strip is accepted at most ``D_fe`` ticks after its ``T`` (the late check),
and its cluster closes ``D_fe + CLUSTER_CLOSE`` (4) ticks after ``T``, so a
strip accepted on the last legal tick still joins it.

The cluster table of a group has eight entries. A strip reaches the table
three cycles after its acceptance, and a strip that needs a new cluster
while all eight entries are in use is lost to overflow. A cluster keeps its
entry after it closes, until it leaves the table for the buffer. Closed
clusters leave one per cycle without a gap, in the order given under
Ordering, and each one in the cycle after its closing tick at the
earliest. Its entry is free from the cycle after it leaves. For example,
a cluster that closes alone on tick 1,000 leaves in cycle 1,001, so its
entry can already take a strip accepted on tick 999. When eight clusters
close on tick 1,000, the last of them leaves in cycle 1,008.

Loss accounting
---------------

A hit lost to overflow (a full double-column buffer of 32 entries, a full
strip buffer of 64 clusters, or a full cluster table) is counted in its
source's overflow counter and in a drop record of its source. A drop record
holds the epoch index, the earliest and the latest ``T`` of the hits it
covers and their count. A source keeps two drop records per epoch index.
A drop that finds both records of its epoch index in use merges into the
newer one and widens its range, so a record can count hits that no window
would have claimed, but it never counts fewer than were lost. A record is
freed once no pending or future validation can claim its latest ``T``, and
at the release of its epoch.

When a validation's window of epoch ``e`` overlaps the ``[earliest, latest]``
range of a drop record of that epoch, the record's count is added to the
source's overflow count for that event. A source with a non-zero overflow
count, or with hits truncated by the 255-hit cap, sends a loss word after
its hits in that event, and the trailer flags the event. Every hit that the
reference model expects in an event and that is missing from it must be
covered in this way.

A hit that no validation claimed is dropped once no pending or future
validation can claim it, and is counted as expired unclaimed.

Places in a buffer
~~~~~~~~~~~~~~~~~~

A buffer is full only when each of its places holds a hit that a pending or
future validation can still claim, a hit that a broadcast already received
by the source still has to copy, or a hit that is still giving up its place.
A hit that can no longer be claimed gives up its place at most 32 cycles
(64 in a strip group) after the source applies the horizon that passed it,
and two cycles after the release of its epoch reaches the source. A hit that reaches the buffer in that last cycle
already takes the place. Hits leave their places in any order, so one old
hit that a validation can still claim never holds back the places of
younger hits that have expired.

For example, a double column that holds two hits of an epoch with ``L`` at
4,095, while a switch has made current an epoch that keeps its hits only a
few hundred ticks, has 30 places for the new epoch's hits until the old hits
are claimed or expire.

Hits that wait past half the time range
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stalled lanes can hold a slot, and the hits it claims, for any time. A hit
that has waited 66,560 ticks (2^16 + 2^10) since its ``T`` is far. A far hit
keeps its meaning as older than every time that is not far. It matches only
a window that the table marks far (see Expiry horizon). A far horizon
expires nothing by its time, and any other valid horizon of the hit's epoch
expires it. The same holds for a drop record whose latest ``T`` has turned far.

A drop record whose earliest ``T`` has turned far reaches back without
limit. Its count is added to every far window of its epoch, and to every
other window of its epoch that starts at or before its latest ``T``, unless
the latest ``T`` is far too. A drop merged into such a record becomes its
latest ``T``, and the record keeps reaching back, so its count stays
attached to every window that could claim a hit that it covers.

Automatic hot-pixel masking
---------------------------

A pixel that fires far more often than the beam can explain is masked by the
block itself. Every pixel of a double column has a count of its hits in the
current rate interval and a hot bit. A pixel whose count goes past
HOT_LIMIT becomes hot, and its later hits are discarded. Strips are never
masked automatically. HOT_LIMIT and HOT_INTERVAL are global registers (see
Registers, masks and monitor, Register map), and software reads and clears
the hot bits through the mask access (Registers, masks and monitor, Hot
bits). Both registers reset to 0, so automatic masking is off after reset.

Rate intervals
~~~~~~~~~~~~~~

The rate interval is ``P = 2^(10 + HOT_INTERVAL)`` clock cycles, from 1,024
cycles (3.07 us) at HOT_INTERVAL 0 to 2^20 cycles (3.15 ms) at 10.
Intervals run back to back from a restart cycle ``s``, and their boundaries
fall in the cycles ``s + k P`` for ``k >= 1``. A hit belongs to the interval
that contains its acceptance cycle ``a``, and a hit accepted in a boundary
cycle belongs to the new interval. The intervals are counted in clock
cycles, not in timestamps, so timestamp resets, epoch switches and releases
do not move the boundaries.

The intervals restart in two cases:

- After reset, ``s`` is cycle 0, the first cycle after the synchronized
  release, in which ``time_bus`` first shows tick 0. ``col_ready`` rises at
  the end of that cycle (see Reset), so the first hit of the run is
  accepted in cycle 1 or later. A reset in mid-interval clears every count and
  hot bit (see Reset) and starts a new run of intervals there.
- A write of HOT_LIMIT or HOT_INTERVAL that reaches the configuration unit
  in cycle ``n`` restarts them at ``s = n + 3``, whatever value it writes,
  also the value already held. Hits accepted up to ``n + 2`` count in the
  old interval under the old limit, and hits accepted from ``n + 3`` on
  count in the new interval under the new limit and with the new period.
  Boundaries of the old run up to ``n + 2`` still take place, and later ones
  do not.

At every boundary and restart every pixel count clears. Counts never carry
over: a hit of the old interval adds nothing to the count of the new one,
even when it is accepted in the cycle before the boundary. It can still make
its pixel hot in its own interval, and that hot bit stays set.

Counting and hot pixels
~~~~~~~~~~~~~~~~~~~~~~~

A hit counts toward the rate of its pixel when it passes all four checks at
acceptance (see Time and the matching rule), that is when it is stored or
lost to overflow, and the limit of its interval is not 0. A discarded hit
never counts, also when the release of its epoch made it a no-epoch
discard. Counts belong to the pixel and not to an epoch, so hits of both
live epochs add to one count. A count is 4 bits wide and saturates at 15.

A counted hit that finds HOT_LIMIT or more counted hits of its pixel earlier
in the same interval (and since the pixel's last hot clear), so that the
count after it exceeds the limit, makes the pixel hot. With HOT_LIMIT at 2 this is the third counted hit of an
interval, and with 15 the 16th. That hit is itself stored (or lost to
overflow), and it is counted once in global counter 16. Every hit of a hot
pixel accepted after it that passes the no-epoch and configured mask checks
is a hot discard, counted in global counter 17, and a hot discard does not
count toward the rate. The settings reach from one hit in 3.15 ms (318 Hz)
to 15 hits in 3.07 us (4.9 MHz).

HOT_LIMIT at 0 stops the counting, and no pixel becomes hot. Hot bits that
are already set keep masking until software clears them.

Hot bits
~~~~~~~~

Hot bits are sticky and do not belong to an epoch, so a hot pixel's hits of
either epoch are discarded. Only a reset and a software clear clear them.
Interval boundaries, restarts, epoch switches, releases and timestamp resets
leave them alone. Like the configured masks, the hot bits and the pixel
counts are not triplicated.

Example
~~~~~~~

HOT_LIMIT holds 2, and a write of 0 to HOT_INTERVAL reaches the
configuration unit in cycle ``s - 3``, so the intervals restart in cycle
``s`` with ``P`` = 1,024. Pixel 37 of double column 5 is bit 5 of hot word 2
of source 5, which software addresses with MASK_ADDR = 0x0542.

.. list-table::
   :header-rows: 1
   :widths: 16 48 10 8 18

   * - Cycle
     - What happens
     - Count
     - Hot
     - Counted in
   * - ``s - 3``
     - The HOT_INTERVAL write reaches the configuration unit
     - any
     - 0
     -
   * - ``s``
     - Restart, every count clears
     - 0
     - 0
     -
   * - ``s + 10``
     - Hit of pixel 37 accepted and stored
     - 1
     - 0
     - source counter 0
   * - ``s + 40``
     - Hit accepted and stored
     - 2
     - 0
     - source counter 0
   * - ``s + 90``
     - Hit accepted and stored, and the pixel becomes hot
     - 3
     - 1
     - source counter 0, global 16
   * - ``s + 120``
     - Hit accepted and discarded as hot
     - 3
     - 1
     - global 17
   * - ``s + 200``
     - A MASK_DATA read reaches the configuration unit and returns 0x0020,
       in a response word that enters the response queue in ``s + 203``
     - 3
     - 1
     -
   * - ``s + 1,024``
     - Boundary, every count clears
     - 0
     - 1
     -
   * - ``s + 1,500``
     - A MASK_DATA write of 0x0020 (a hot clear) reaches the configuration
       unit
     - 0
     - 1
     -
   * - ``s + 1,501``
     - A hit accepted here would still be a hot discard
     - 0
     - 1
     -
   * - ``s + 1,502``
     - The hot bit is clear for hits accepted from here, and they count
       from zero in the interval that started at ``s + 1,024``
     - 0
     - 0
     -

A read that reaches the unit in ``s + 90`` or earlier returns 0, and one
from ``s + 91`` on returns 0x0020. Three more counted hits of pixel 37
accepted from ``s + 1,502`` up to ``s + 2,047`` make it hot again, and the
third of them is stored.

Fine time and region offsets
----------------------------

The TDC of a pixel front end measures where inside its tick the leading
edge fell and sends it with the hit as a 4-bit fine code ``F``, so the hit's
time is ``T + F/16`` ticks (187.5 ps steps). The time at which a pixel
fires also depends on where it sits, and we correct that per region. A
region is the 16 pixels of one mask word, that is the pixels of one double
column whose address bits 7:4 agree, so region ``r`` holds pixels ``16 r``
to ``16 r + 15`` and a double column has 16 regions. Each region has one
offset ``O`` per configuration bank, an 8-bit two's-complement number in
1/16 tick (-128 to +127, which is -8 to +7.94 ticks). Offsets reset to 0,
are written and read through the mask access (see Registers, masks and
monitor, Region offsets) and, like the masks, are not triplicated.

The epoch field FINE_EN (0x20 in the shadow bank, 0x28 in the active one,
reset 0) turns the correction and its margins on for the epochs of its
bank. With FINE_EN clear the offsets of that bank are not applied, so the
hit keeps its raw ``T`` and ``F``. With FINE_EN clear in both banks the
block behaves at every port exactly as it would without fine time, tick for
tick, except that pixel words carry the fine code in bits 27:24.

Strips have no fine code and no offsets, and the strip cluster word does
not change.

Correction
~~~~~~~~~~

A pixel hit of an epoch with FINE_EN set is corrected at acceptance. Its
raw ``T`` is first extended to the 18-bit internal timeline as ``T_x`` (see
Validations and events), where the late check has already bounded its age
by ``D_fe``. Then the offset ``O`` of the hit's region, taken from the bank
of the hit's epoch index, is sign-extended and subtracted with the fine
code appended:

::

    {T_cx, F_c} = ({T_x, F} - sext(O)) mod 2^22

``T_cx`` is the corrected time on the internal timeline and ``F_c`` the
corrected fine code. The pixel word carries ``T_c = (T_cx - base_e) mod
2^16``, which is ``T_cx`` in the timeline of the hit's own epoch as for
every other hit, and ``F_c``. Since ``T_x`` and ``T`` agree in that
timeline, the same result comes from 20-bit arithmetic on the timestamp:

::

    {T_c, F_c} = ({T, F} - sext(O)) mod 2^20

``T_c - T`` lies between -8 ticks (``O`` = +127 with ``F`` = 0) and +8
ticks (``O`` = -128, any ``F``). Note that ``O`` = +127 with ``F`` = 15
gives only -7.

.. list-table:: Correction examples
   :header-rows: 1
   :widths: 12 10 14 14 10 40

   * - ``O``
     - ``F``
     - ``T``
     - ``T_c``
     - ``F_c``
     - Case
   * - -128
     - 5
     - 1,000
     - 1,008
     - 5
     - Latest possible ``T_c``
   * - -1
     - 15
     - 1,000
     - 1,001
     - 0
     - Carry into the tick
   * - +1
     - 0
     - 1,000
     - 999
     - 15
     - Borrow from the tick
   * - +127
     - 0
     - 1,000
     - 992
     - 1
     - Earliest possible ``T_c``
   * - +127
     - 15
     - 1,000
     - 993
     - 0
     - Borrow with the largest fine code
   * - -128
     - 3
     - 65,535
     - 7
     - 3
     - Carry across the timestamp wrap
   * - +127
     - 0
     - 3
     - 65,531
     - 1
     - Borrow across the timestamp wrap

A negative offset can put ``T_c`` up to 8 ticks after the acceptance tick.
Such a hit is stored and matched like any other, also with ``D_fe`` at 0.
For example, with ``O`` = -128 a hit at ``T`` = 1,000 with ``F`` = 0 that is
accepted at 1,004 has ``T_c`` = 1,008, and every window that contains 1,008
claims it. We extend ``T`` before the subtraction for this reason. A 16-bit
``T_c`` extended against the acceptance tick would read as 65,532 ticks old.

The corrected time takes the place of ``T`` in these rules:

- the matching rule, on the tick part ``T_c`` only, so ``F_c`` is never
  compared and window edges stay whole ticks;
- expiry, so a hit is dropped once no pending or future validation can
  claim its ``T_c``;
- drop records, whose earliest and latest ``T`` are corrected times, and the
  loss words, which count a record when its corrected range overlaps the
  window;
- the pixel word, with ``T_c`` in bits 15:0 and ``F_c`` in bits 27:24.

These keep the raw ``T`` and the acceptance cycle:

- the checks at acceptance (no epoch, mask, hot and late), so a hit is late
  when ``(a - T) mod 2^16`` is greater than ``D_fe`` whatever its offset;
- the hot-pixel count;
- every rule stated by the acceptance tick or cycle, such as the order of
  hits within a double column, the first hit that a mask or offset write
  applies to, and the release cut for old-epoch hits.

A hit is corrected with the offset of its region in the bank of its own
epoch index, read together with its mask. An old-epoch and a new-epoch hit
of one region in one window are therefore each corrected by their own bank.

**Across a timestamp reset.** A hit stays in the timeline of its own epoch
after correction, also when the correction takes it past the end of that
epoch. Take a timestamp reset that leaves the old timeline at ``R`` =
20,000, with both epochs in validated mode, FINE_EN set, ``L`` = 600 and
``W`` = 200. An old-epoch hit at ``T`` = 19,999 (``R - 1``) in a region with
``O`` = -128 has ``T_c`` = 20,007 (``R + 7``) in the old timeline, and its
pixel word carries 20,007 and the old epoch index. A new-epoch hit at ``T``
= 0 with ``O`` = +127 and ``F`` = 0 has ``T_c`` = 65,528 and ``F_c`` = 1 in
the new timeline. A VALIDATE with ``V`` = 700 in the new timeline claims
both, because ``(700 + 20,000 - 600 - 20,007) mod 2^16`` = 93 and ``(700 -
600 - 65,528) mod 2^16`` = 108 are both at most 200.

Margins
~~~~~~~

The correction moves a hit's time by up to 8 ticks either way, so every
rule that waits for the hits of a window, or decides that no validation can
claim a hit any more, keeps a margin for each epoch ``e``. The margin
``m_e`` is ``OFF_MARGIN`` (8 ticks) when FINE_EN is set in the bank of
``e`` and 0 when it is clear. The bank of a live epoch cannot change, so
``m_e`` stays fixed for the whole life of the epoch. The margins enter these
rules, each given where its rule is specified:

- completeness of every kind of validation, for each claimed epoch
  (Validations and events, Broadcast and completeness);
- the release of the old epoch (Registers, masks and monitor, Epoch
  switches and the shadow lock);
- the slice tiling of a triggerless epoch at a switch and at a timestamp
  reset (Validations and events, Slices);
- the expiry horizon of an epoch that has just become live (Validations and
  events, Expiry horizon).

Output words
------------

Every record is a 48-bit word whose bits 47:44 give its type. Reserved bits
are zero. Numbers are unsigned. A receiver ignores filler words.

.. list-table:: Word types
   :header-rows: 1

   * - Type
     - Name
     - Contents
   * - 0x0
     - Filler
     - All 48 bits zero
   * - 0x1
     - Header
     - Opens an event
   * - 0x2
     - Pixel hit
     - One hit of a double column
   * - 0x3
     - Strip cluster
     - One cluster of a strip group
   * - 0x4
     - Loss
     - Overflow and truncation counts of one source in this event
   * - 0x5
     - Trailer
     - Closes an event
   * - 0x6
     - Run
     - Validations without an event of their own, or with a rejected event
   * - 0x8
     - Service header
     - Opens a service frame
   * - 0x9
     - Service data
     - Counter bits of a service frame
   * - 0xA
     - Register read
     - Answer to a REG_READ command

.. list-table:: Header (0x1)
   :header-rows: 1

   * - Bits
     - Field
   * - 47:44
     - Type, 0x1
   * - 43:42
     - Kind: 0 VALIDATE, 1 self-validation, 2 slice
   * - 41
     - VALIDATE source: 0 gamma array, 1 focal plane (0 for other kinds)
   * - 40
     - Reserved
   * - 39:32
     - Epoch number of the header's epoch (see Event composition)
   * - 31:16
     - Event number: the 6-bit tag for a VALIDATE, otherwise the kind's own counter
   * - 15:0
     - ``V`` in that epoch's timeline (a slice gives its first tick)

.. list-table:: Pixel hit (0x2)
   :header-rows: 1

   * - Bits
     - Field
   * - 47:44
     - Type, 0x2
   * - 43:37
     - Source number (double column, 0 to 63)
   * - 36:29
     - Pixel address in the double column (0 to 255)
   * - 28
     - Epoch index of the hit
   * - 27:24
     - Corrected fine code ``F_c``, the raw ``F`` when FINE_EN of the hit's
       epoch is clear
   * - 23:16
     - ToT
   * - 15:0
     - Corrected time ``T_c``, the raw ``T`` when FINE_EN of the hit's
       epoch is clear

.. list-table:: Strip cluster (0x3)
   :header-rows: 1

   * - Bits
     - Field
   * - 47:44
     - Type, 0x3
   * - 43:37
     - Source number (64 + strip group)
   * - 36:32
     - First strip
   * - 31:27
     - Last strip
   * - 26
     - Epoch index of the cluster
   * - 25:24
     - Reserved
   * - 23:16
     - Largest ToT of the cluster's strips
   * - 15:0
     - ``T``

.. list-table:: Loss (0x4)
   :header-rows: 1

   * - Bits
     - Field
   * - 47:44
     - Type, 0x4
   * - 43:37
     - Source number
   * - 36:32
     - Reserved
   * - 31:16
     - Overflow count of the drop records that overlap this event's window (saturating)
   * - 15:0
     - Hits of this source matched but not sent because of the 255-hit cap

.. list-table:: Trailer (0x5)
   :header-rows: 1

   * - Bits
     - Field
   * - 47:44
     - Type, 0x5
   * - 43
     - Truncated: at least one hit was not sent because of the cap
   * - 42
     - Overflow: at least one loss word carries a non-zero overflow count
   * - 41:40
     - Reserved
   * - 39:32
     - Hit words sent in this event (0 to 255)
   * - 31:16
     - Event number, as in the header
   * - 15:0
     - Hits matched, sent or not (saturating)

.. list-table:: Run (0x6)
   :header-rows: 1

   * - Bits
     - Field
   * - 47:44
     - Type, 0x6
   * - 43:42
     - Kind: 0 VALIDATE, 1 self-validation, 2 slice
   * - 41
     - Reason: no live epoch in a mode that uses this kind
   * - 40
     - Reason: lost on the command line (VALIDATE only)
   * - 39
     - Reason: refused because all 16 slots were in use
   * - 38
     - Reason: the event was removed by a REJECT (VALIDATE only, never with
       another reason)
   * - 37:32
     - Reserved
   * - 31:16
     - First event number of the run (the first tag for VALIDATE)
   * - 15:0
     - Number of consecutive event numbers in the run (tags count modulo 64)

Service frames and register-read words are specified under Registers, masks
and monitor.

Invariants
----------

The tests check three invariants on every output stream:

1. Every hit in an event lies inside its own epoch's window relative to the
   event's validation, by the matching rule above.
2. No hit appears twice in one event.
3. Events leave in validation order. The event numbers of one kind are
   consecutive across events and run records, so no number is skipped
   unless a run record stands in its place, and no number appears twice.

.. include:: interface_command.rst

.. include:: interface_validations.rst

.. include:: interface_registers.rst

.. include:: interface_lanes.rst

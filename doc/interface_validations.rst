Validations and events
----------------------

The validation table turns every validation into a slot. It holds up to 16
slots in the order in which it accepted them, broadcasts each slot to all
sources once its windows are complete, and hands the slots to the event
builder in the same order. The builder turns each slot into one event: a
header, the claimed hits source by source, loss words, a trailer and the run
records that the slot carries. Validations that get no slot of their own are
reported in run records, so every event number of every kind appears in the
stream exactly once. A VALIDATE event that a REJECT removes is replaced by a
run record too.

In this section ``now`` is the 18-bit internal tick count of the timebase
(see Command line and timebase), and every window below is given on that
timeline. A hit ``(T, e)`` lies at ``T_x = now - ((ts[e] - T) mod 2^16)``,
counted at its acceptance. A pixel hit of an epoch with FINE_EN set lies at
its corrected time ``T_cx`` instead (see Fine time and region offsets),
which takes the place of ``T_x`` everywhere below. A window of epoch index
``e`` with start ``S`` and width ``w`` claims the hit when ``(T_x - S) mod
2^18 <= w``. Ticks named below are the ticks at which a request reaches the
validation table.

Validation kinds
~~~~~~~~~~~~~~~~

There are three kinds of validation, and each claims hits only of the live
epochs whose mode uses it. A validation claims every such epoch at once,
each with its own bank, so one validation can claim old-epoch and new-epoch
hits under two different rules.

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 26

   * - Kind
     - Source and ``V_x``
     - Claims, window of epoch ``e``
     - Event number
   * - VALIDATE (0)
     - A VALIDATE command. ``V_x`` and ``v_ts`` come from the timebase.
     - Every live epoch in validated mode. Start ``V_x - L_e - W_e``, width
       ``W_e``.
     - The 6-bit tag
   * - Self-validation (1)
     - The strip OR at pin tick ``t``. ``V_x = now(t) + SELF_DELAY``.
     - Every live epoch in self-validation mode. Start ``V_x - L_e - W_e``,
       width ``W_e``.
     - 16-bit self-validation counter
   * - Slice (2)
     - The next tile of a triggerless epoch. ``V_x`` is its first tick.
     - Its own epoch only. Start ``V_x``, width equal to the slice length
       minus one.
     - 16-bit slice counter

Both counters are zero after reset and count every validation of their
kind, refused ones included. The tag of a VALIDATE comes from the host, and
the tags missing from its sequence are reported as lost (see Refusals and
runs).

VALIDATE
~~~~~~~~

A VALIDATE that leaves the timebase at tick ``n`` is placed at tick ``n +
2``, or at ``n + 3`` when it carries lost tags, which are placed first. The
claimed epochs are those live and in validated mode at that tick, and the
header takes the epoch number and lane count of the epoch current at that
tick. Here an epoch released in tick ``r`` still counts as live up to tick
``r + 1`` (Registers, masks and monitor, Epoch switches and the shadow
lock). When no live epoch is in validated mode, the VALIDATE is refused with
the no-epoch reason. Otherwise, when all 16 slots are in use, it is refused
as full.

Self-validation
~~~~~~~~~~~~~~~

The strip OR is the OR of the prompt bits of every strip group, as seen on
the pins at tick ``t``, after the mask bank of the epoch current at ``t``
has removed the masked strips. The table looks at it at tick ``t + 3``, and
takes the pulse when the epoch current at ``t + 3`` is in self-validation
mode and no hold-off is running. ``SELF_DELAY`` and ``SELF_HOLDOFF`` are
taken from that epoch's bank. A pulse that is taken starts a hold-off, and
pulses at pin ticks ``t + 1`` up to ``t + max(SELF_HOLDOFF, 1)`` are ignored.
An ignored pulse gets no event number. Note that a hold-off of zero acts as
one, so at most one self-validation is taken every two ticks. The hold-off
counts down in every mode and runs on across a switch, so a pulse just after
a switch into another self-validation epoch can still be ignored.

A pulse taken at pin tick ``t`` is placed at tick ``t + 5``. The header
gives the epoch number and lane count of the epoch current at ``t + 3``,
and ``V`` in that epoch's timeline, ``(V_x - base) mod 2^16``. The claims
are made for the epochs live and in self-validation mode at ``t + 5``,
where again an epoch released in tick ``r`` counts as live up to ``r + 1``.
``V_x`` normally lies in the future, and the slot simply waits for its
windows to complete.

For example, with ``SELF_DELAY`` = 4,200, ``L`` = 4,000 and ``W`` = 100, a
strip OR at internal tick 10,000 gives ``V_x`` = 14,200 and claims the hits
from 10,100 to 10,200.

Slices
~~~~~~

A live epoch in triggerless mode is cut into slices of ``SLICE_LEN`` ticks
(256 to 1,024) of its own bank, with no gap and no overlap between the
slices of one epoch. With ``m`` the epoch's fine-time margin (see Fine time
and region offsets, Margins), the first slice starts at ``X - m``, where
``X`` is the tick at which the epoch became current after a switch or a
timestamp reset. The epoch after reset is never triggerless, because MODE
resets to validated and writes reach only the shadow bank. When the epoch
stops being current at ``X'``, its tiling runs on past ``X' - 1`` and its
last slice ends at ``X' - 1 + m``, so the last slice is shorter when the
tiling does not fit. When a slice ends exactly at ``X' - 1`` and ``m`` is
8, the last slice covers only ``X'`` to ``X' + 7``. A slice is complete at
the first tick at which ``now >= start + length - 1 + D_fe + M_IN + m``
(with the slice's own ``D_fe`` and margin), and it is placed on the tick
after that.

The last slice of the old epoch and the first slice of the new one
therefore overlap by ``m_old + m_new`` ticks. A slice claims hits of its
own epoch only, so every hit is still sent in exactly one slice. At a
timestamp reset the new epoch's first slice starts ``m_new`` ticks before
tick 0 of the new timeline, and its header gives ``V`` = 65,528 when
``m_new`` is 8.

The header gives the slice's own epoch number and lane count, and ``V`` is
the first tick of the slice in that epoch's timeline. A slice never claims
hits of the other epoch, even when both are triggerless.

For example, take a triggerless epoch with ``SLICE_LEN`` = 512 and
``D_fe`` = 320 that became current at internal tick 10,000, and a switch at
internal tick 11,300. The epoch gives slices [10,000, 10,511], [10,512,
11,023] and [11,024, 11,299], and a triggerless new epoch with the same
length starts with [11,300, 11,811]. The first slice is placed at tick
10,848.

With FINE_EN set in both epochs, and the old epoch current from 10,008 so
that its first slice again starts at 10,000, the old epoch's last slice
runs to 11,307 and the new epoch starts 8 ticks before the switch. Every
slice waits 8 ticks longer to be complete:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Slice
     - FINE_EN clear
     - Placed at
     - FINE_EN set
     - Placed at
   * - Old, first
     - [10,000, 10,511]
     - 10,848
     - [10,000, 10,511]
     - 10,856
   * - Old, second
     - [10,512, 11,023]
     - 11,360
     - [10,512, 11,023]
     - 11,368
   * - Old, last
     - [11,024, 11,299]
     - 11,636
     - [11,024, 11,307]
     - 11,652
   * - New, first
     - [11,300, 11,811]
     - 12,148
     - [11,292, 11,803]
     - 12,148
   * - New, second
     - [11,812, 12,323]
     - 12,660
     - [11,804, 12,315]
     - 12,660

With FINE_EN set, an old-epoch hit at ``T`` = 11,299 with ``O`` = -128 has
``T_c`` = 11,307 and is sent in the old epoch's last slice, and a new-epoch
hit at ``T`` = 11,300 with ``O`` = +127 and ``F`` = 0 has ``T_c`` = 11,292
and is sent in the new epoch's first slice, once each. When the switch is a
TS_RESET whose new timeline starts at internal tick 11,300 (bit 0 of its
frame at 11,292), the slices and placement ticks are the same. The old
slices keep their headers in the old timeline, and the first two new
slices give ``V`` = 65,528 and 504 (with FINE_EN clear, 0 and 512).

Slots
~~~~~

Each validation that is not refused takes the next free slot. The table
decides one request per tick. When requests of several kinds are ready on
the same tick, a self-validation goes first, then a VALIDATE (its lost tags,
then the validation itself), then a slice of the epoch that is not current,
then a slice of the current epoch. A request that loses waits for the next
tick and keeps its event number order, because numbers are given when a
request is decided.

A slot holds the kind, the event number, the VALIDATE source, ``V`` for the
header, the epoch number and lane count for the header, and for each epoch
index a claim flag, the window start and the width. It also holds the
nonempty bits returned by the sources, three runs (see Refusals and runs),
its hold end and a rejected bit (see Second-level reject). A slot is free
again from the third tick after the tick in which the framer accepts its
last word. For example, when the framer takes the trailer of a slot without
runs at tick 1,000, a decision at tick 1,003 can use that slot and a
decision at tick 1,002 cannot.

Broadcast and completeness
~~~~~~~~~~~~~~~~~~~~~~~~~~

The windows of a slot are complete from the first tick ``c`` at which, for
every epoch index ``e`` that it claims, ``c >= S_e + w_e + D_fe(e) + M_IN +
m(e)``. ``D_fe(e)`` is the value in the bank of index ``e``, and ``m(e)`` is
the fine-time margin of that bank (see Fine time and region offsets,
Margins). For a live epoch these are its own values, because the bank of a
live epoch never changes. The rule is the same
for every kind of validation, and ``S_e + w_e`` is the last tick of the
window (``V_x - L_e`` for a VALIDATE or a self-validation, the last tick for
a slice). A slot
is complete from the first tick at or after both ``c`` and its hold end
``h``, which lies ``L2_HOLD`` ticks after the placement of a VALIDATE slot
and equals the placement tick for every other kind (see Second-level
reject). Slots are broadcast strictly in slot order. The oldest slot that
has not been broadcast waits until it is complete, and no younger slot
passes it, even one that is already complete. Run-only slots (below) are
never broadcast.

A slot that is marked rejected when it is the oldest slot not yet broadcast
is skipped. It is stepped over like a run-only slot, without waiting for
completeness, hold, the spacing of broadcasts or match-queue room, and no
source ever sees it. The broadcast unit decides between the two from the
rejected bit as it stands in the cycle in which it acts on the slot, so a
slot is either broadcast or skipped, never both.

For example, a VALIDATE at ``V`` = 5,000 for an epoch with ``L`` = 100,
``W`` = 20 and ``D_fe`` = 320 claims 4,880 to 4,900. With FINE_EN clear its
windows are complete from 5,236. With FINE_EN set they are complete from
5,244, because a hit at ``T`` = 4,908 with ``O`` = +127 and ``F`` = 0 has
``T_c`` = 4,900, may be accepted as late as 5,228 and is in its buffer by
5,244.

There are at least four ticks between two broadcasts, and a broadcast is
sent only when every source has room in its match queue. Every source
reports, for each broadcast, whether it matched a hit or has a loss count for
the claimed windows. The builder visits exactly those sources. Because the
order of events is the order of slots, a slow slot holds back every younger
one, but it never changes what they contain.

**Slots that wait long.** A slot can wait behind stalled lanes for any
time. Once its windows are complete and its hold end has passed, both stay
so until the slot is broadcast or skipped. Because internal times are 18
bits and compared modulo 2^18, the table marks each claimed window start of
a slot as far from the tick after it is ``FAR_AGE`` (65,536) ticks old, and
the mark stays until the slot is used again. A slot with a far window is
complete. The broadcast carries the far mark of each window. A source takes
a hit as far from ``ENTRY_FAR_AGE`` (66,560) ticks after its time, and a far
hit matches only a window that is marked far.

In the tick in which the table marks a window start far, it also sends the
new mark to every source, and each source notes which hits of that epoch
index it holds that are not far. A far window claims only the hits noted at
its own mark that lie in the window. Every hit that a window can claim is in
its buffer ``D_fe + M_IN + m`` ticks after the window's end, and a window
start turns far 1,024 ticks before any hit of its window does, so every hit
that a slot claimed when it was placed is still claimed when it is
broadcast. The noted hits lie within 2^17 ticks of the window start, so the
compare stays exact however long the slot waits. A far window never claims
a hit accepted after its mark, nor one that was already far at the mark.

For example, with ``L`` = 4,095, ``W`` = 1,023 and ``D_fe`` = 20, a VALIDATE
with ``V_x`` = 10,403 claims 5,285 to 6,308. If its slot is still waiting at
tick 70,821, when the window start is 65,536 ticks old, the start is marked
far from tick 70,822, and the slot is broadcast with that mark whenever the
lanes let it. A hit at 6,000 turns far at 72,560 and is still claimed. A hit
at 268,144 lies in the window modulo 2^18, but it is accepted after the mark,
so this slot never claims it.

**Claims of a released epoch.** The old epoch that a slot claims can be
released in tick ``r`` while the slot still waits (see Registers, masks and
monitor, Epoch switches and the shadow lock). This needs an old window that
starts after ``X - 1 + m_old``, the latest corrected time of an old-epoch
hit, since a window that starts earlier holds the old horizon until the
slot's nonempty bits are back. A VALIDATE gets such a window with an old
latency below ``D_fe + M_IN + m_old``, and a self-validation whenever
``SELF_DELAY`` places the old window after ``X - 1 + m_old``. The claim can match nothing,
because no old-epoch hit has a time after ``X - 1 + m_old`` and no drop
record overlaps the window. The release therefore drops it. Up to tick ``r +
3`` the claim counts with the old epoch's own ``D_fe`` and margin, and from
tick ``r + 4`` on the slot no longer claims that index. Its completeness
then no longer waits for the old window, and it never claims a hit of a
later epoch that takes the same index, whatever its window says. The event
carries the other claims as usual, so only its timing changes.

For example, take an old epoch in validated mode with ``L`` = 0, ``W`` = 20
and ``D_fe`` = 1,023, a switch at ``X`` = 7,500 to a validated epoch with
``L`` = 600, ``W`` = 200 and ``D_fe`` = 320, and no slot that holds the
release. The ``D_fe`` wait allows the release from 8,539 and the validated
bound from 7,500 + 20 + 1,064 = 8,584, which is the later, so ``r`` =
8,584. A VALIDATE with ``V`` = 7,600, placed about 25 ticks later, claims
the old window 7,580 to 7,600 and the new window 6,800 to 7,000 (complete at
7,336). By the old ``D_fe`` its old window would be complete at 7,600 +
1,023 + 16 = 8,639. The claim is dropped from tick 8,588, so the slot is
complete at ``c`` = 8,588 and its event waits from 8,590. A second VALIDATE
with ``V`` = 7,892 claims 7,872 to 7,892 and 7,092 to 7,292, which by the old
``D_fe`` would complete at 8,931. It is complete at 8,588 too, and it is
broadcast behind the first slot. Both events are empty, because no old-epoch
hit lies after 7,499 and no new-epoch hit before 7,500.

The same case with FINE_EN set in both epochs runs 8 ticks later. The
``D_fe`` wait still allows the release from 8,539, and the validated bound
now from 8,592, so ``r`` = 8,592. The first VALIDATE's new window is
complete at 7,344, and its old window would be complete at 7,600 + 1,023 +
16 + 8 = 8,647. The claim is dropped from tick 8,596, so the slot is
complete at ``c`` = 8,596 and its event waits from 8,598. The second
VALIDATE's old window would complete at 8,939, and it is complete at 8,596
too. Both events are still empty, because no old-epoch hit has a corrected
time after 7,507 and no new-epoch hit one before 7,492.

A self-validation example: epoch 0 in self-validation mode with ``L`` =
1,000, ``W`` = 100 and ``D_fe`` = 320 switches at ``X`` = 2,000 to epoch 1,
also in self-validation mode, with ``L`` = 4,000, ``W`` = 100, ``D_fe`` = 320
and ``SELF_DELAY`` = 4,100. A strip OR at 2,100 gives ``V_x`` = 6,200 and
claims epoch 0 over 5,100 to 5,200 and epoch 1 over 2,100 to 2,200. Epoch 0
is released at ``r`` = 2,000 + 1,108 + 9 = 3,117, the claim of index 0 is
dropped from 3,121, and the slot is complete then. A switch at 3,600 to a
validated epoch 2 puts index 0 back in use, and an epoch-2 hit stamped at
5,150 goes only to the VALIDATE events that claim it, never to this
self-validation event.

Refusals and runs
~~~~~~~~~~~~~~~~~

A validation that gets no slot still uses its event number. Such numbers are
gathered into runs: a first number, a count and the reasons. Each slot has
one run per kind (VALIDATE, self-validation, slice), and the run is sent
after the slot's event. A refusal, or a group of lost tags, is added to the
run of its kind in the youngest slot. When the table is empty, or the
builder has already started the youngest slot, it takes a new slot of its
own, a run-only slot, which has no event and no broadcast.

Numbers of one kind that go into the same run are always consecutive, so
the run's count simply grows. VALIDATE numbers count modulo 64, and a run
count saturates at 65,535. The reasons of a run are the OR of the reasons
of the numbers in it.

.. list-table:: Run reasons
   :header-rows: 1
   :widths: 18 82

   * - Reason
     - Cause
   * - Full
     - All 16 slots were in use at the decision. Applies to every kind.
   * - Lost
     - The tags from ``tag - lost_cnt`` to ``tag - 1`` (modulo 64) never
       arrived. They are added as one group before the VALIDATE that reported
       them.
   * - No epoch
     - A VALIDATE arrived while no live epoch was in validated mode.
   * - Rejected
     - A REJECT was taken for the tag of this VALIDATE slot (see
       Second-level reject). The run stands in place of the slot's event,
       has count 1 and no other reason, and never joins another run.

When all 16 slots are in use the youngest slot cannot have been started,
because the builder works on the oldest one, so a refusal always has a
place.

For example, suppose tag 9 holds the youngest slot and the builder has not
reached it. Tag 10 is refused as full, which opens the VALIDATE run of that
slot with first 10 and count 1. Tag 13 then arrives with ``lost_cnt`` = 2
and is refused as full too. The lost tags 11 and 12 and then tag 13 join
the run, which ends as first 10, count 4, with the full and lost reasons.

Event composition
~~~~~~~~~~~~~~~~~

The builder takes slots in slot order and builds one at a time. A slot with
an event gives these words in this order:

1. The header.
2. For every source whose nonempty bit is set, in increasing source number:
   its hit words, then a loss word when its overflow count or its truncated
   count is not zero.
3. The trailer.
4. One run word for each run of the slot that is not empty, in kind order
   (VALIDATE, self-validation, slice).

A run-only slot gives its run words only. A rejected slot gives one run word
with the rejected reason in place of items 1 to 3, and then its own run
words as in item 4. The rejected run word has kind VALIDATE, flags 41:39
clear, bit 38 set, the slot's tag as its first number and count 1. Words of
two slots never interleave, so the last word of one slot is followed by the
first word of the next.

.. list-table:: Header fields
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - Kind
     - Kind of the validation
   * - VALIDATE source
     - Source bit of the VALIDATE, zero for the other kinds
   * - Epoch number
     - The epoch current when the slot was placed (VALIDATE), when the pulse
       was taken (self-validation), or the slice's own epoch
   * - Event number
     - Tag zero-extended to 16 bits, or the kind's counter
   * - ``V``
     - ``v_ts`` of the VALIDATE, or ``(V_x - base) mod 2^16`` in the timeline
       of the header's epoch

Hit words are the sources' own pixel and strip words, unchanged. The
builder sends at most 255 of them per event (``HIT_CAP``). Hits matched after
the 255th sent one are read from their sources and counted, per source, as
truncated, and nothing else happens to them. The cap counts hits of all
sources together, so with 250 hits from double column 3 and 10 from double
column 7, column 7 sends 5 and truncates 5.

.. list-table:: Loss word and trailer fields
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - Loss, source
     - Source number of the output words (double column ``d``, or ``64 + g``)
   * - Loss, overflow
     - The source's overflow count for this slot's windows
   * - Loss, truncated
     - Hits of this source not sent because of the cap (saturating)
   * - Trailer, truncated flag
     - Set when any hit of the event was truncated
   * - Trailer, overflow flag
     - Set when any loss word of the event has a non-zero overflow count
   * - Trailer, hits sent
     - Hit words in the event, 0 to 255
   * - Trailer, event number
     - As in the header
   * - Trailer, hits matched
     - Every hit read from the sources for this event, sent or truncated,
       saturating at 65,535

.. list-table:: Run word fields
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - Kind
     - Kind of the run
   * - Reasons
     - OR of the reasons of its numbers (full, lost, no epoch), or the
       rejected reason alone
   * - First
     - First event number of the run (a tag zero-extended for VALIDATE)
   * - Count
     - Number of consecutive event numbers, saturating at 65,535

The lane count of the header's epoch goes to the framer with the first word
of each event. A run-only slot and a rejected slot carry no lane count, so a
lane-count change waits for the next event with a header.

Requests that meet
~~~~~~~~~~~~~~~~~~

Two VALIDATEs with the same ``V`` (a gamma and a focal-plane validation with
different compensation, for example) reach the table in different ticks,
because the command line carries one frame at a time. Each takes its own
slot in arrival order, both claim the same hits, and each hit appears in
both events.

A self-validation, a VALIDATE and a slice that are ready on the same tick
are placed one per tick in the order given under Slots. A VALIDATE is
decided in every mode, because it must at least be refused with the
no-epoch reason, so it can meet a self-validation or a slice while only one
epoch is live. A self-validation and a slice, or slices of both epochs, meet
only while an old and a new epoch are both live.

A refusal that arrives on the tick at which the builder starts the youngest
slot goes to a new run-only slot, and the started slot keeps the runs it had
on the tick before. The run-only slot is then sent right after that slot.

A slot that is complete while an older slot is not waits for it. Its hits
stay in the sources, which cannot expire them, so it loses nothing by the
wait.

A compensation write and a VALIDATE are both frames, so only their order on
the command line matters. A VALIDATE takes the compensation of its source
when its frame has been decoded, which means that every VALIDATE sent before
the write uses the old value and every later one the new value. A VALIDATE
in flight when the write lands keeps its window, and the horizon is not
moved by the write at all, because it always leaves room for the largest
compensation. For example, when COMP_GAMMA goes from 0 to 800, a gamma
VALIDATE sent right after the write gets a ``V`` 800 ticks earlier than the
old value would have given it, and every hit of its window is still held.
When COMP_FOCAL goes from 1,023 to 0, a focal-plane VALIDATE sent right before
the write keeps ``V = stamp + phase - 1,023`` and claims its hits as usual.

Expiry horizon
~~~~~~~~~~~~~~

The table tells every source, for each live epoch, the earliest window start
that a pending or future validation can still use. A hit before that point
can never be claimed, and the source drops it as expired. A slot keeps its
windows in the horizon until its nonempty bits are back from every source,
or until it is skipped. A slot that waits for its hold end is not broadcast,
so its windows stay in the horizon and its hits stay in their buffers.
The horizon of an epoch that has just become live follows a rule of its
own, given at the end of this section. Future validations are covered with
these bounds, in ticks before ``now``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Mode of the epoch
     - Earliest window start of a future validation
   * - Validated
     - ``now - 32 - 1,023 - L - W``. The bound takes the compensation at
       its largest value, whatever COMP_GAMMA and COMP_FOCAL hold, because a
       raised compensation applies to the next VALIDATE and would otherwise
       reach hits that have already expired
   * - Self-validation
     - ``now - 8 - L - W``. The bound takes ``SELF_DELAY`` as zero, because a
       later epoch that is current when the strip pulse comes may use a
       shorter delay than the one in force now
   * - Triggerless
     - The start of the epoch's next slice, or ``now`` after its last slice
   * - Off
     - ``now``

A hit counted as expired is therefore one that no validation claimed and
none could still claim.

**Far horizon.** The horizon of an epoch is far while a slot that holds it
has a far window start for that epoch (see Broadcast and completeness,
Slots that wait long). It turns far with the same delay as any other change
of a slot candidate, and it stops being far when that slot's nonempty bits
are back or the slot is skipped. While the horizon of an epoch is far, the
sources expire no hit of that epoch by time. Once it is no longer far, every
hit of the epoch that has turned far expires, together with the hits before
the horizon. The bounds of future validations and the next slice start lie
less than 2^13 ticks behind ``now``, so they never make a horizon far.

The old epoch of a handover is not released while its horizon is far. When
``X - 1 + m_old`` lies ``2^16 + 64`` ticks or more in the past, a horizon of
the old epoch that is not far counts as having passed it. With the lanes
running, none of this shows at the ports, because no slot waits for 2^16
ticks.

**Newly live epoch.** With FINE_EN set, a hit of the epoch that becomes
current at ``X`` can carry a corrected time down to ``X - m``, so the
horizon of its index ``e`` must not pass ``X - m`` before the validations
that can claim such hits are done with it. Here ``X`` is the internal tick
at which the switch or timestamp reset makes ``e`` current. Counted in the
table's own ticks, the horizon of ``e`` is invalid from ``X`` to ``X + 7``,
and an invalid horizon expires nothing. From ``X + 8`` on it is valid, the
sources apply it one tick later, and its first valid value is the one
computed at ``X + 1``. That value depends on the mode. A triggerless epoch
shows exactly ``X - m``, the start of its first slice, until that slice has
its nonempty bits back from every source. A validated epoch shows at most
``X - 1,054 - L - W`` and a self-validation epoch at most ``X - 7 - L - W``,
because the bounds of future validations above already lie before every
window that a validation placed from ``X`` on can claim. Nothing that the
index's previous epoch left in the horizon is used for ``e``. For example,
with ``m`` = 8 and a triggerless epoch with ``SLICE_LEN`` = 512 and
``D_fe`` = 320 current from ``X`` = 11,300, the first slice covers 11,292 to
11,803 and is complete at 12,147, and the horizon of ``e`` reads 11,292 from 11,308
until that slice's nonempty bits are back. With FINE_EN clear none of this
shows at the ports, because no hit of the new epoch lies before ``X``.

Second-level reject
~~~~~~~~~~~~~~~~~~~

A second-level trigger can decide, some microseconds after a VALIDATE, that
its event is not wanted. It then sends a REJECT with the tag of that
VALIDATE (see Command line and timebase, REJECT), and the block removes the
event if the builder has not started its slot yet. The slot then gives a
single run word with the rejected reason in place of its event, so the tag
still appears in the stream exactly once. At the stated load a slot is
broadcast and its event leaves well within a microsecond, which is too early
for any second-level decision, so every VALIDATE slot is held back from its
broadcast by a programmed time, ``L2_HOLD``.

**Hold.** A VALIDATE slot placed in tick ``p`` has the hold end
``h = p + L2_HOLD``, with the L2_HOLD value in force at ``p`` (Registers,
masks and monitor, Register map). Self-validation slots, slices and run-only
slots have ``h = p``, so they are never held. The hold end is one more
condition of completeness (see Broadcast and completeness), and it counts
for the broadcast and for the framer's waiting rule alike. Because a slot is
never ready before ``p + 4``, an L2_HOLD of 0 to 4 changes nothing. The hold
end lies on the internal timeline, so a timestamp reset does not move it,
and a later write to L2_HOLD does not change it either.

**Tag record.** The table keeps a record of three states for each of the 64
tags. Every record is NONE after reset and changes as follows:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Event for tag ``t``
     - Record of ``t``
   * - A VALIDATE with tag ``t`` takes a slot
     - PLACED
   * - The builder starts a VALIDATE slot that holds tag ``t`` while the
       record is PLACED and no other slot holds ``t``
     - STARTED
   * - A VALIDATE with tag ``t`` is refused (full or no epoch)
     - NONE
   * - Tag ``t`` is reported lost (one of the ``lost_cnt`` tags before a
       VALIDATE)
     - NONE

The start changes the record only when the started slot holds the latest
placement of ``t``. An older slot that holds the same tag from 64 tags
earlier leaves the record as it is when it starts, so a younger slot that
still waits keeps its tag PLACED, and a tag refused since stays NONE.

A model knows every change to NONE and PLACED exactly, because they follow
the VALIDATE decisions. Only the start of a slot is left to the block, within
the bounds given below.

**Lookup and outcome.** With ``k`` the tick of bit 0 of the REJECT frame,
the REJECT is looked up in tick ``k + 6`` against every used slot of kind VALIDATE that is not run-only, and the youngest slot
holding the tag is picked. Refused and lost tags take no slot, so after a
long busy run one tag can hold two slots. The youngest of them is the one
the host sent last. In the apply tick ``a = k + 7`` the REJECT has exactly
one outcome:

.. list-table::
   :header-rows: 1
   :widths: 14 50 22 14

   * - Outcome
     - Condition in tick ``a``
     - Effect
     - Counter
   * - Taken
     - The record is PLACED, and the youngest slot holding the tag has not
       been started and is not started in tick ``a``
     - The slot is marked rejected
     - global 13
   * - Late
     - The record is STARTED, or the record is PLACED and the slot has been
       started, in tick ``a`` or earlier
     - None, the event leaves whole
     - global 14
   * - Unmatched
     - The record is NONE
     - None
     - global 15

A second REJECT of the same tag is judged in the same way. It is taken again,
and counted again, while the slot has not started, and it is late after
that. The first one made the slot ready, so the second can be late even
inside the hold. For example, with REJECTs of one tag applied at 11,000 and
11,016 to a slot whose hold ends at 11,667 and no older slot waiting, the
first is taken and the second may be taken or late. A rejected VALIDATE still counts in global counter 0, because it took
a slot. Self-validation and slice numbers are not tags and are never
matched, and a run-only slot holds no tag of its own.

**When the outcome is certain.** Let ``r`` be the tick from which the slot
is ready (see Output lanes, Word sources and priority). For a slot that an
earlier REJECT has already taken, this is the ready tick that the earlier
REJECT gave it. The outcome of a REJECT whose record is PLACED depends on that
tick:

- ``a < r``: the REJECT is taken, and the slot is skipped, since it cannot
  be broadcast before it is complete.
- ``a >= r``, up to the start of the slot: the block may give taken or late.
  A taken REJECT may then find the slot skipped or already broadcast, in
  which case the slot is drained.
- Late is certain when the lane strobe that takes the block carrying the
  last bit of the slot's header comes at tick ``a + 2`` or earlier.

A checker follows what the stream shows. A run word with the rejected reason
in place of the event means taken, and the event itself means late. The
counters 13 and 14 must agree with the stream.

**Skip and drain.** A skipped slot is never broadcast, so no source matches
it and it leaves the horizon at the skip. Hits in its windows that no other
validation claims expire and count in per-source counter 2. A slot that is
rejected after its broadcast is drained instead. Its hits were matched and
copied to the readout queues, and the builder reads them out and drops them,
so they count neither as expired nor as truncated, and the slot gives no
loss word. The stream looks the same in both cases. For a REJECT applied at
or after ``r``, a checker therefore accepts per-source counter 2 with or
without the hits that only the rejected slot claims. Overflow (counter 1)
is counted at the drop and does not depend on the reject.

For example, take ``L2_HOLD`` = 1,667 (5 us) and a VALIDATE placed at tick
10,000 whose windows are complete at tick 10,040. Its hold end is 11,667,
so ``r`` = 11,667. A REJECT applied at tick 11,000 (bit 0 of its frame at
10,993) is taken and the slot is skipped. The outcome is reported at 11,001
and stands in counter 13 from 11,003, and the slot is ready from 11,001, so
with no older slot left its run word is waiting from 11,003. A REJECT
applied at tick 11,700 may be taken or late. It is late for certain when the
block holding the end of the header was taken by a strobe at tick 11,702 or
earlier.

**Same tag in two slots.** Suppose the lanes stall while tag 5 holds a slot
that the builder has not reached, and the table fills up behind it. The host
keeps sending, and its tags run on and wrap, so 64 tags later tag 5 comes
again. When that VALIDATE takes a slot (a slot has just become free), a
REJECT of tag 5 applied while both slots wait is taken by the new slot, and
the older event leaves whole. It is also taken by the new slot after the
older one has started, because that start does not change the record. When the second tag 5 is refused as full
instead, the record of tag 5 becomes NONE, and a REJECT of tag 5 applied
while the older slot waits is unmatched. It names the host's latest tag 5,
which has no event, so the older slot keeps its event although it has not
started. The record stays NONE when the older slot starts, so a later REJECT
of tag 5 is unmatched too.

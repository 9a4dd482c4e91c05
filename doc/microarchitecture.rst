Melodica-ROC microarchitecture
==============================

Melodica-ROC is one synchronous block. Hits wait in 72 sources until the
validation table broadcasts a window that claims them, and the event builder
and the output framer turn the copies into the lane stream. What is visible
at the top-level ports is specified in the Melodica-ROC interface
specification, which decides wherever the two documents seem to differ.
Every width, field and record named here is defined in ``mel_pkg``.

Units
-----

Each unit is one module in its own file. The double column and the strip
group wrap the same four source modules (input checks, mask banks, release
squash and readout), so the input checks, the match rule, the drop records
and the readout queue are one design.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Module
     - Instances
     - Job
   * - ``mel_top``
     - 1
     - Reset synchronizer, unit wiring, OR of the mask readback
   * - ``mel_cmd_decoder``
     - 1
     - Line synchronizer, frame lock and slip, CRC, command decode, tag
       tracking, error pulses
   * - ``mel_timebase``
     - 1
     - Tick counter, epoch records, time bus, validation time ``V_x``
   * - ``mel_reconfig``
     - 1
     - Acceptance of switches and timestamp resets, toggle, release, shadow lock
   * - ``mel_config``
     - 1
     - Register file, triplicated configuration, mask bus with the hot-bank
       and offset-bank decode, read pipeline with the monitor snapshot,
       response queue
   * - ``mel_hot_timer``
     - 1
     - Rate interval counter in ``mel_config``, restart on a write of
       HOT_LIMIT or HOT_INTERVAL, registered interval tick
   * - ``mel_monitor``
     - 1
     - Counters, counter select for register reads, service frames
   * - ``mel_dc_buffer``
     - ``NUM_DC``
     - Column handshake and pixel words around the source modules, the hot
       pixels and the region offsets
   * - ``mel_hot_pixels``
     - 1 per double column
     - Pixel counts and hot bits, interval and software clears, hot-bank
       readback
   * - ``mel_strip_group``
     - ``NUM_SG``
     - Strip handshake, prompt OR, queue of dropped strips and strip words
       around the source modules
   * - ``mel_source_check``
     - 1 per source
     - Capture, mask and offset lookup, liveness, mask, hot and late checks,
       extension of ``T`` and the fine-time correction, and the cluster
       close tick for strips
   * - ``mel_bus_banks``
     - 1 per source and 1 more per double column
     - Two banks of mask words or of region offsets, mask bus write and
       readback, copy at release
   * - ``mel_release_squash``
     - 1 per source
     - Registered release and the squash of a checked hit of the released
       epoch
   * - ``mel_cluster_table``
     - 1 per strip group
     - Eight open clusters, closing batches in first-strip order, count of
       the clusters a release drops
   * - ``mel_source_readout``
     - 1 per source
     - Match core, marker words, readout queue, monitor events of the source
   * - ``mel_match_buffer``
     - 1 per source
     - Entries, parallel compare, drop records, match queue, copier, expiry
       scan, age matrix, free of dead entries
   * - ``mel_validation_table``
     - 1
     - VALIDATE capture, decisions, horizon candidates, oldest slot toward the
       builder
   * - ``mel_vt_slots``
     - 1
     - Slot ring, slot payload and hold end, runs of refused numbers,
       nonempty capture, started and rejected bits
   * - ``mel_vt_broadcast``
     - 1
     - Completeness pipeline with the hold, broadcast pointer and register,
       skip of rejected slots, spacing, credits, ready slot toward the framer
   * - ``mel_vt_reject``
     - 1
     - Tag records, parallel tag lookup over the slots, youngest-match
       encoder, registered result
   * - ``mel_vt_self``
     - 1
     - Strip-OR self-validations with hold-off
   * - ``mel_vt_slicer``
     - 2
     - Triggerless slices of one epoch index
   * - ``mel_vt_horizon``
     - 1
     - Registered tree of the expiry horizon
   * - ``mel_event_builder``
     - 1
     - Slot walk over the readout queues, truncation, loss words, trailer, runs
   * - ``mel_output_framer``
     - 1
     - Word selection, packing into groups, striping, alignment rounds, lane
       change
   * - ``mel_framer_lane``
     - 4
     - Two-block holding register, scrambler and output register of one lane

The primitives ``mel_fifo``, ``mel_prio_enc``, ``mel_sync``,
``mel_reset_sync``, ``mel_tmr_reg``, ``mel_sat_counter`` and
``mel_delay_line`` sit in ``rtl/prim``. ``mel_reset_sync`` is ``mel_sync`` with a constant one behind
the reset.

The storage and fixed pipelines that verification most often needs are
listed below. Every depth is a constant of ``mel_pkg`` or a local parameter
of the module named.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Item
     - Depth
     - Where
   * - Double-column buffer
     - 32 entries
     - ``DC_DEPTH``, one hit accepted every other cycle
   * - Strip-group buffer
     - 64 entries
     - ``SG_DEPTH``, clusters, while the bus takes one strip per cycle
   * - Open clusters
     - 8
     - ``CLUSTER_TABLE_SIZE``, with a batch queue of 8 closing sets
   * - Dropped strips waiting for the core
     - 4
     - ``mel_strip_group``, ready is held low unless the queue can take every
       strip still in the input stages
   * - Drop records
     - 2 per epoch index
     - ``DROP_RECS_PER_EPOCH``, four per source
   * - Match queue
     - 2 vectors
     - ``MATCH_Q_DEPTH``, also the credit count per source
   * - Readout queue
     - 4 words
     - ``RQ_DEPTH``
   * - Validation slots
     - 16
     - ``NUM_SLOTS``
   * - Tag records
     - 64
     - ``mel_vt_reject``, one of NONE, PLACED and STARTED per tag
   * - Builder output FIFO
     - 4 words
     - ``mel_event_builder``
   * - Register-read responses
     - 4 words
     - ``mel_config``
   * - Lane holding register
     - 2 blocks
     - ``mel_framer_lane``
   * - Input checks
     - 3 cycles
     - ``mel_source_check``, from the handshake to the core write, or to the
       cluster table for strips
   * - Region offsets
     - 2 x 16 x 8 bits
     - Per double column, in flops, one bank per epoch index
   * - Pixel counts and hot bits
     - 256 x 5 bits
     - ``mel_hot_pixels``, per double column, in flops
   * - Interval tick
     - 2 registers
     - ``mel_hot_timer`` output and ``mel_hot_pixels`` input, the same depth
       to every column
   * - Broadcast to ``ne``
     - 4 cycles
     - ``NE_LATENCY``, from ``bcast`` at the source port
   * - Decoder
     - 5 cycles
     - ``DECODE_DELAY`` of ``mel_cmd_decoder``, from the tick of the last bit
       of a frame to the decoder outputs
   * - Reject
     - 2 cycles
     - ``mel_vt_reject`` and ``mel_vt_slots``, from ``rej_o`` to the apply in
       the slot ring
   * - Validation time
     - 3 cycles
     - ``mel_timebase``, phase added, compensation taken off, registered
   * - Register reads
     - 3 stages
     - ``mel_config``, then the response FIFO

Clock, reset and time
---------------------

The block has one clock. ``rst_n`` is synchronized by ``mel_reset_sync`` and
every unit gets the synchronized active-low reset. Control state is reset.
Storage that is qualified by a reset valid bit (buffer payloads, FIFO
contents) need not be.

Inside the block every stored time is an 18-bit count (``tsx_t``) of a
free-running tick counter ``now`` that only the block reset clears. The
timestamp that the front ends and output words see is 16 bits and belongs
to an epoch's timeline: ``ts_e = (now - base_e) mod 2^16``. A timestamp
reset changes only ``base`` of the new epoch, so no stored time is ever
rebased. An 18-bit comparison holds while two times lie less than 2^17
ticks apart, and a time that can wait longer behind stalled lanes is marked
far (see Validations and events, Slots that wait long, in the interface
specification). A 16-bit hit time ``T`` of epoch index ``e`` is extended
once, at acceptance, as ``T_x = now - ((ts_e - T) mod 2^16)``. The late check has
already bounded that age by ``D_fe``. A pixel hit of a bank with FINE_EN set
is then corrected by its region offset, and its ``T_cx`` is stored in place
of ``T_x`` (see Fine time). The correction comes after the extension,
because a negative offset can put the corrected time up to 8 ticks after
``now``, which an extension of a corrected 16-bit time would read as almost
2^16 ticks old.

``time_info_t`` leaves the timebase registered and leads real time by
``TIME_LEAD`` (one) tick. A unit that registers it once on entry therefore
sees ``now`` and ``ts`` of the current cycle. ``time_info.ts[e]`` is the
timestamp of the current tick in the timeline of epoch index ``e`` and
``time_info.base[e]`` the base of that timeline.

Comparisons use ``tsx_before`` and ``tsx_in_window`` from ``mel_pkg``. A hit
``T_x`` matches the window of its epoch index when
``(T_x - start) mod 2^18 <= width``. For a validation at ``V_x`` in an epoch
with latency ``L`` and window ``W``, ``start = V_x - L - W`` and
``width = W``.

Command line
------------

The decoder syncs ``cmd_serial`` through two flops, shifts it into a 16-bit
window and checks the window at one boundary every 16 cycles. While
unlocked it compares the window with the SYNC and the IDLE frame, counts
consecutive matches up to ``LOCK_SYNCS`` and slips the boundary by one bit
on any other value. Once locked it registers each frame with its CRC result
and the stamp of its first bit, and ``UNLOCK_ERRORS`` consecutive CRC errors
drop the lock and slip the boundary. The CRC of ``mel_pkg`` (``crc4``) is
sent inverted (``CRC_XOR``), and the SYNC and IDLE payloads are chosen so
that no read of two alignment frames at a wrong offset passes it. A slip
while the host idles therefore always loses lock. The line rules are given
in the interface specification (Command line and timebase, Alignment and
lock).

The command stage keeps the next expected VALIDATE tag and sends every
VALIDATE with ``lost_cnt``, the number of tags skipped since the last good
one. The timebase adds the phase, takes off the compensation of the named
source and passes ``val_req_t`` to the table three cycles later, with
``V_x`` on the internal timeline and the 16-bit ``V`` for the header.

Validation table to sources
---------------------------

``bcast_t`` leaves the table from a register, at most once every four
cycles, and reaches every source on the same wire. Each source registers it
on entry. For every epoch index it carries the claim flag, the window start
and width and the epoch's timeline base, so a source can format the 16-bit
time of a copied hit without looking up an epoch that may have been
released since.

Each source compares all of its entries and its drop records in parallel
and drives ``ne_o`` exactly ``NE_LATENCY`` (four) cycles after the cycle in
which ``bcast.valid`` was high at its port. ``ne_o`` is high when at least
one entry matched or a drop record overlapping a claimed window holds a loss
count, and it is low in every other cycle. The table samples the whole
``ne`` vector in that cycle and stores it in the slot.

Every broadcast pushes one match vector into the source's two-deep match
queue. A vector with no match and no loss leaves the queue without producing
any word. Credit flow: the table keeps a credit count per source, starting at
``MATCH_Q_DEPTH``, takes one from every source for each broadcast, and gives
one back for each cycle in which that source's ``credit_o`` is high. A source
raises ``credit_o`` for one cycle, registered, whenever a vector leaves its
queue. The table broadcasts only when every credit count was at least one in
the cycle before. The four-cycle spacing makes that registered check safe, so
a match queue can never overflow, and each source asserts that.

Slots are broadcast strictly in slot order. The oldest slot not yet
broadcast passes a four-stage pipeline that decides completeness, which for
every claimed epoch ``e`` is ``now >= start_e + width_e + D_fe,e + M_IN +
m_e``, with ``m_e`` the fine-time margin of the index (see Fine time) and
the slot's own width (``W`` for a validation, the last tick of a slice
less its first), and ``now`` at or past the slot's hold end. It fires when
it is complete, the spacing has run out and every source has a credit.
Run-only slots are skipped, and so are rejected slots (see Second-level
reject). This pipeline, the
broadcast pointer, the spacing counter, the credit counts and
``slot_ready`` sit in ``mel_vt_broadcast``. The table hands it the windows
of every slot (``slot_win_t``), and it selects the slot at its own pointer.

A slot can wait behind stalled lanes for longer than the 2^17 ticks that
the 18-bit compares reach, and the completeness compares would then read
its due ticks as lying in the future. The table therefore keeps a far mark
per slot and claimed index (``slot_far_q``), set in the cycle after the
window start is ``FAR_AGE`` ticks old and cleared only when the slot is
written again. A far window is complete and its hold has ended, because
both lie within about 10,000 ticks of the window start, so the pipeline
treats a window with a far mark as done and a slot with any far mark as past
its hold. The mark is set while the compares still read true, so a slot
never goes from complete back to incomplete, including the slots behind the
pointer that are only looked at later. Until a mark is set nothing changes,
so the fire decision keeps its ticks in normal operation. The broadcast
register takes the marks from the slot at the fire, like the claim, and
sends them as ``win[e].far_past``. Each mark is also sent once, in the
cycle in which it is set, as a bit of ``bcast.far_mark``. That field is
valid in every cycle and reaches the sources a cycle ahead of any broadcast
that carries the mark, so the sources note their far candidates first (see
Match core).

The other stored times of the table need no mark, because no stall holds
them:

- the window starts of a VALIDATE or a strip pulse wait only a few cycles
  for the decision, which takes at most one other request in between;
- a slice is taken, or refused as busy, within two ticks of being complete,
  so the slicer's next start stays within ``SLICE_LEN + D_fe + M_IN + m``
  (about 2,100 ticks) of ``now``, and its end, due tick and limit are
  rebuilt with it;
- the hold end of a slot and its due ticks lie within about 10,000 ticks of
  its window start, so the far mark covers them;
- the completeness stages reload from the slot in every cycle;
- the reject records hold tags, and the self-validation hold-off is a
  count.

In the reconfiguration unit, the switch tick is compared in the 16-bit
timeline only while a switch is pending, which is less than 2^15 ticks, and
the ``D_fe + M_IN`` wait is latched in ``fe_done_q`` when it is first met.

The release of an epoch index drops every slot's claim of that index. The
table keeps a dropped bit per slot and index, set in the cycle after
``time_info.live`` falls and cleared when the slot is written again, and
masks the stored claim with it for the broadcast and for the horizon. A slot
can be in the completeness pipeline while its claim drops, so the broadcast
register takes the claim from the slot at the fire and not from stage D.
Only a self-validation, whose window can lie after the old epoch's end, or a
VALIDATE at an old latency below ``D_fe + M_IN + m_old`` can still claim a released
index, and neither window can hold a hit of it, so the drop only lets the
event go earlier. Without it, a later epoch that takes the index would be
judged by the old window.

Expiry horizon
--------------

``horizon_t`` gives, per epoch index, the earliest window start that a
pending or future validation can still use. For a live index ``e`` the table
takes the oldest of these candidates:

- the window start of every slot that claims ``e`` and whose ``ne`` vector
  is not back yet, so a broadcast slot stays inside the horizon until every
  source has captured its match;
- the start of the next slice of a triggerless index;
- a fixed age behind ``now``, which bounds validations that may still
  arrive. In validated mode it is ``L + W + 1,023 + 32``. The 1,023 is the
  largest value of COMP_GAMMA and COMP_FOCAL, taken whatever the registers
  hold, so a compensation write never moves the horizon and a VALIDATE sent
  after a raise still finds its hits. The 32 covers the frame, decode and
  request pipeline. In self-validation mode it is ``L + W + 8``, with the
  delay taken as zero because a later epoch may use a shorter one. In
  triggerless mode and in mode off it is zero.

``mel_vt_horizon`` turns every candidate into an age, keeps the largest age
in a registered tree and subtracts it from the ``now`` of its first stage,
so the horizon only lags. A slot window with a far mark enters the tree as
the all-ones age, which no other candidate reaches (slot starts that are not
far are younger than ``FAR_AGE + 2`` ticks, the fixed ages and the next
slice start stay below 2^13 ticks), so it always wins, and the output sets
``far_past`` for that index. A source expires nothing of a far index by
time. Without the mark, a start more than 2^17 ticks old would read as a
start in the future with age zero, and the horizon would jump to ``now``. The horizon stays invalid after reset until the
bank constants behind it have settled, and for the first eight ticks of an
index that has just become live (see Fine time, Margins). It is registered
once more on entry to every source, where the match core's scan applies it
(see Match core). The table asserts that the horizon of
a validated epoch never moves back and never passes the window start of a
VALIDATE on its way to a slot, while it is not far.

These assertions cover the far marks:

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Assertion
     - Module
     - Holds that
   * - ``a_far_mark_sticky``
     - ``mel_validation_table``
     - a far mark clears only when its slot is written again
   * - ``a_far_mark_in_time``
     - ``mel_validation_table``
     - a claimed window start of a slot in use is marked by the time it is
       ``FAR_AGE + 1`` ticks old
   * - ``a_far_mark_sent``
     - ``mel_validation_table``
     - ``bcast.far_mark`` shows a mark exactly in the cycle in which it is
       set
   * - ``a_far_match_candidate``
     - ``mel_match_buffer``
     - a far window matches only far candidates of its slot
   * - ``a_far_slot_complete``
     - ``mel_vt_broadcast``
     - a slot with a far window is complete
   * - ``a_complete_stays``
     - ``mel_vt_broadcast``
     - a slot seen complete at the pointer stays complete until it is
       broadcast or skipped, unless a bank constant changed in between
   * - ``a_far_candidate_far``
     - ``mel_vt_horizon``
     - the horizon is far whenever a far candidate was in the tree
   * - ``a_not_ahead_of_candidate``, ``a_not_ahead_of_next``
     - ``mel_vt_horizon``
     - a horizon that is not far lies at or before every slot window start
       and next slice start of the same sample
   * - ``a_next_start_young``
     - ``mel_vt_horizon``
     - the next slice start is less than ``FAR_AGE`` ticks old
   * - ``a_release_never_far``
     - ``mel_reconfig``
     - no release is decided while the old horizon is far

Release
-------

``release_t`` from the reconfiguration unit names the old epoch index.
Every source registers it in ``mel_release_squash``, in step with the match
core's own copy, and in the next cycle (``r + 2`` under Epoch control) the
core marks every entry of that index dead and frees its drop records. A
dead entry still held by a queued match vector is copied as usual before it
is freed, and an unclaimed entry killed by the release is reported as
expired, one report per cycle from a backlog. A pixel hit that reaches the
core write, or a strip that reaches the cluster table, in that cycle is
squashed by ``mel_release_squash`` and counted as having no epoch. The mask
banks and the configuration copy the active bank into the released one.

A strip group loses old-epoch strips and clusters in three more places in
the same cycle, and each one is counted once:

.. list-table::
   :header-rows: 1

   * - Where
     - What happens
     - Counter
   * - Cluster table
     - Every open cluster of the index is dropped, the one picked for the
       drain in that cycle included
     - Expired
   * - Drain register
     - The cluster picked in the cycle before is not written to the core
     - Expired
   * - Head of the dropped-strip queue
     - Written to the core as a drop as usual. The core counts it as
       overflow and opens no drop record, because the release frees the
       records of that index in the same cycle
     - Overflow

The cluster table reports how many clusters it dropped one cycle after the
release. The strip group adds them, and a squashed drain, to a small
backlog, and reports one of them as expired in every cycle in which the
core reports none. By the input-depth rule the first two cases do not
occur in normal operation. The last old-epoch cluster closes ``D_fe +
CLUSTER_CLOSE`` ticks after ``X - 1`` and, with at most eight clusters in
the table, leaves the drain register about ten cycles later. The release
comes at least ``D_fe + M_IN`` ticks after ``X - 1`` and is registered
again in the strip group. The third case needs a strip
that found the table full to wait in its queue past the release, which it
can do while closing clusters keep the core write port busy in every
cycle.

Match core
----------

``mel_match_buffer`` keeps every entry in its place from the write until it
is freed. A new hit goes to the lowest place that is empty or is being freed
in that cycle, so a write and a free can meet on one place and the write
wins. The buffer is full only when every place holds an entry that is live,
or dead but still held. The full flag is combinational from the state
registers and goes to the write decision only.

An entry is held while a match vector in the compare pipeline (stages 2 to
4) or the match queue has its bit set, and while copier stage B has it,
because stage B reads the entry in the cycle after. Every dead entry that is
not held is freed at the end of the cycle, wherever it sits, and in the same
cycle as any number of others. The count behind ``used_o`` subtracts them all.

The copier must send the matches of a vector in acceptance order, which no
longer follows the place. An age matrix keeps, for every pair of places
``i < j``, whether ``i`` was written before ``j`` (496 bits at 32 entries,
2,016 at 64). A write sets its own row and column so that the new entry is
younger than every other place. The bits are only read for pairs of valid
entries, so they have no reset. The copier picks the remaining match that
no other remaining match is older than, a one-hot vector that a priority
encoder turns into the stage B index, and clears that bit in the queued
vector. For example, with entries written to places 5, 2 and 7 in that
order and all three matched, the copies leave from places 5, 2 and 7.

The expiry scan visits one place per cycle and also takes the source's tick
count (``time_info.now``, registered). It sets an entry's far mark when
``(now - T_x) mod 2^18`` lies in ``[ENTRY_FAR_AGE, 2^17)``, and the mark
stays until the entry is freed. The scan kills an entry of index ``e`` only
when ``horizon.valid[e]`` is set and ``horizon.far_past[e]`` is clear, and
then when the entry is far or its ``T_x`` lies before
``horizon.time_x[e]``. A far entry matches only a window whose
``far_past`` is set. One scan round takes ``DEPTH`` cycles, so a place is
given up at most ``DEPTH`` cycles after ``horizon_q`` passes its entry.

A window with ``far_past`` set is compared only with the far candidates of
its slot (``far_candidate_q``, one bit per slot and place). In the cycle in
which ``bcast.far_mark`` shows the mark of slot ``s`` and index ``e``, every
place of index ``e`` takes as its bit of slot ``s`` whether it holds an
entry that is not far, and a write to a place clears its bit for every slot.
The candidates' times lie within 2^17 ticks of the window start, so the
modular compare is exact for them however long the slot waits. The bits are
read only for a far window, whose mark always comes first, so they have no
reset.

Drop records are checked every cycle against the same tick count. A record
is open once its earliest time turns far and far once its latest time
does, and both marks stay until the record is freed or reopened. An open
record overlaps every window with ``far_past`` set and, unless it is far,
every other window that starts at or before its latest time (stage 2
registers that compare). A drop merged into a far record becomes its latest
time and clears the far mark, and the record stays open. A record expires
by the same rule as an entry, with its latest time.

Sources to the event builder
----------------------------

Every source ends in a readout queue of ``RQ_DEPTH`` (four) words of
``rq_word_t``. For each match vector whose ``ne`` bit was set, the copier
pushes the matching entries in acceptance order as formatted hit
words, then one marker word with ``marker = 1`` whose
``word[LOSS_CNT_W-1:0]`` holds the overflow count of the overlapping drop
records (zero when there is none). Every word carries the slot index of the
broadcast that produced it.

The head of the queue is presented straight from the queue's flops
(``rq_valid_o``, ``rq_word_o``), with no logic from ``rq_pop_i`` in front.
``rq_pop_i`` high in a cycle in which ``rq_valid_o`` is high removes the
head, and the next word is presented in the following cycle. Popping an
empty queue is an assertion failure.

Slots to the event builder
--------------------------

``slot_info_t`` describes the oldest slot that the builder has not finished.
``valid`` is high when that slot can be built: its ``ne`` vector is back (or
it is a run-only slot, which has no event). The builder pulses
``slot_start_i`` when it takes the slot. From that cycle the table freezes the
slot's runs, and later refusals go to a younger slot or to a new run-only
slot. The builder pulses ``slot_done_i`` after the last word of the slot
(trailer or last run word) has been accepted by the framer, and the table
frees the slot in the next cycle. ``valid`` is low in the cycle after
``slot_done_i``.

The builder emits, per slot: header, then for each source with its
``nonempty`` bit set, in source order, its hit words and a loss word when
that source's overflow or truncation count is not zero, then the trailer,
then one run word for each valid run in kind order (VALIDATE, self, slice).
A run-only slot produces its run words only, and a rejected slot is
described under Second-level reject. Hits past the 255th of an event
are popped and counted but not sent. ``sop`` marks the first word of a
slot's output and ``eop`` the last one. ``lanes_valid`` and ``lanes_m1`` go
with ``sop`` of a slot that has an event and give the lane count of the
event's epoch.

The queue heads reach the builder through a 72-way mux that is registered on
both sides, and the next nonempty source comes from a registered priority
encoder. A source is therefore popped at most every other cycle. Words go
into a four-word output FIFO toward the framer.

Validation sources
------------------

The table decides one request per tick, in this order: a self-validation, a
run of lost VALIDATE tags, a VALIDATE, a slice of the old epoch index, a
slice of the current one. A request takes a slot, or it is refused when the
table is full (or, for a VALIDATE, when no live epoch is in validated mode).
Lost tags never take a slot. A refused request, and every run of lost tags,
joins the run of its kind on the youngest slot. When that
slot has already been started by the builder, or the table is empty, the run
opens a new run-only slot.

The decision is made in ``mel_validation_table``, next to the request
sources, and the ring itself is ``mel_vt_slots``. The ring takes at most one
allocation or one refusal per cycle and keeps the head and tail pointers,
every slot's payload and control bits, its three runs and the ``ne`` vector
that comes back ``NE_LATENCY`` cycles after the slot's broadcast. It hands
its whole state back to the table, which reads the oldest slot for the
builder and every slot for the horizon, and passes the windows of every slot
on to ``mel_vt_broadcast``. A VALIDATE run only ever holds six-bit tags, and
a self-validation or a slice is only refused when the table is full. The ring
therefore ties the upper ten bits of a VALIDATE run's first number and the
lost and no-epoch flags of the other two runs to zero, which lets synthesis
drop their flops.

Each epoch index has its own slicer. After every change it walks a short
settle sequence (end, clamp to the last tick of a retiring epoch, due time)
before it offers the slice. After reset the slicer first waits one cycle,
because its registered slice length still holds its reset value, so a bank
that is triggerless from reset starts with a full slice at tick zero. When
its index becomes current the slicer starts at ``X - m`` of its own margin,
and when it is retired its last slice ends at ``X - 1 + m``. A retiring
slicer walks its pending slice again only when the slice's end is not yet
known or reaches the new limit, because such a slice needs the clamp and
cannot be complete before ``X + 15``. A slice that ends
before the limit keeps its settled state, so one that is complete on ``X``
to ``X + 3``, or that lost its tick to another request, is still offered on
the next tick. Walking it again would hold it back until ``X + 5`` and let a
request of the new epoch overtake it.

Second-level reject
-------------------

A REJECT reaches the table as ``cmd_rej_t`` from the decoder, at the same
delay after its frame as every other decoder output. The table looks the tag
up in the cycle after the pulse, registers the result and applies it to the
ring in the cycle after that. The record takes a decision two cycles after
it is made, so no VALIDATE may be decided in the lookup cycle or the one
before. Command frames are 16 cycles apart and a VALIDATE is decided at
least nine cycles before a later REJECT's lookup, and the table asserts
that.

``mel_vt_reject`` keeps a record per tag. A VALIDATE that takes a slot sets
its tag to PLACED, ``slot_start_i`` of a VALIDATE slot that is not run-only
sets STARTED when the record is PLACED and no other slot holds the tag, and
a refusal of the tag (full or no epoch) or a lost report sets NONE. The start
of an older slot that holds the same tag from 64 tags earlier must leave the
record alone, because the record belongs to the host's latest use of the
tag. The PLACED state is needed because a 64-bit record of started tags
alone would let a REJECT take an older slot when the host's latest use of
the tag was refused. The lookup compares the tag with
all 16 slots in parallel, qualified by used, not run-only and kind VALIDATE,
and a priority encoder from the tail picks the youngest match. The match and
the record state are registered together. Telling the tag's latest holder
at a start takes 16 more six-bit compares, of the head slot's tag against
every other slot.

The result is applied in ``mel_vt_slots``, in the same always block that
sets the started bit on ``slot_start_i``, so the order between the builder
taking a slot and a reject is settled in one place. A PLACED record whose
slot is neither started nor being started in this cycle sets the slot's
rejected bit (taken). Anything else with a PLACED or STARTED record is late,
and a NONE record is unmatched. The three outcomes go to the monitor as
one-cycle pulses in ``glb_evt_o`` (``reject_taken``, ``reject_late``,
``reject_unmatched``). The rejected bit is cleared when the slot is written
again, and the ring does nothing else with it.

Each slot also stores its hold end, ``p + L2_HOLD`` for a VALIDATE placed in
``p`` and ``p`` for every other kind, as a ``tsx_t`` with the payload, so it
ages like every other stored time. The completeness test of
``mel_vt_broadcast`` takes it as a third condition in stage C, so a slot
is complete from ``max(c, p + 4, h)`` and fires at the earliest one cycle
later. The hold end is 18 bits wide rather than 16, because every stored time
is. The hold does not enter the horizon, since a
slot that has not been broadcast keeps its windows there anyway.

The broadcast unit alone decides what happens to a rejected slot. In the
cycle in which the slot at its pointer would fire, it reads the live
rejected bit of that slot from the ring, not a copy from its completeness
pipeline. A rejected slot is skipped like a run-only slot, without waiting
for completeness, hold, spacing or credits, and only the skip marks the
slot's ``ne`` vector back and all zero in the ring, through a registered
``skip`` output with the slot index. That also takes the slot out of the
horizon. A skip clears completeness stages B to D, as a fire does. A slot
rejected after its fire keeps its windows in the horizon until its ``ne``
vector is back, as every broadcast slot does.

For a REJECT applied in cycle ``a`` to the slot at the pointer, the
rejected bit is live from ``a + 1``, the skip is decided then, the pointer
moves at ``a + 2`` and ``slot_ready`` is high from ``a + 3``. The skip
output reaches the ring at ``a + 2``, the ``ne`` vector is back at ``a + 3``,
and the builder can start the slot at ``a + 4``. Because a fire comes at
``r + 1`` at the earliest, a REJECT applied at ``a <= r`` always skips,
one cycle more than the specification promises.

The builder reads the rejected bit from ``slot_info_t``, which the table
freezes at ``slot_start`` and which includes a reject taken in the start
cycle at the head. For a rejected slot it sends one run word (kind VALIDATE,
reason bit 38, the tag as first number, count 1) with ``sop`` and no lane
count. When the slot was broadcast, the builder then drains it. It visits
every nonempty source as usual and pops the readout queue up to and
including the slot's marker, but pushes no hit or loss word and counts no
truncation. The slot's own run words follow in kind order, and the last
word carries ``eop``.

The design asserts that a started slot is never marked rejected, that a
rejected slot is never broadcast, that the builder pushes no hit or loss
word of a rejected slot, that a PLACED tag has an unstarted youngest holder
and a STARTED tag has no unstarted holder, and that the lookup never meets a
VALIDATE decision.

Framer inputs
-------------

The framer takes three valid/ready word streams: builder words
(``evt_word_t``), service frames from the monitor (``svc_word_t``, ``sof``
on the service header, ``eof`` on the last word) and register-read responses
(one ``word_t`` each). It switches between streams only between a builder
``eop`` and the next ``sop``, or between service frames. At such a boundary
a register-read response goes first, then a service frame that has waited
longer than SVC_MAX_DEFER, then an event, then any other service frame while
``slot_ready`` from the table is low. Ready may depend on valid. Valid and
data are held until accepted.

The table sets ``slot_ready``, a register, while the oldest slot not yet
broadcast is complete, and while any slot has been broadcast or skipped and
is not yet done. The builder offers no header while it drains between two
slots, and without the flag a frame would slip in there ahead of events that
are already queued.

Output framer and lanes
-----------------------

Words are written into a group of four, and the group leaves as three
blocks, each to the next active lane in the round once that lane has room.
When a block waits on a word that is not coming, filler words complete it.
Alignment rounds, one alignment block on each lane of the round, are placed
only between groups, so a periodic round can fall inside an event. A round
is sent after reset, on a lane-count change, and periodically. The periodic
round falls due eight rounds of data blocks before ``ALIGN_PERIOD_BLOCKS``,
which leaves room for the group in progress and one more, as the interface
specification requires (Output lanes, Alignment rounds). A change is taken
at the ``sop`` of the first event whose ``lanes_m1`` differs. The framer
holds that event, closes the block stream, sends the round over the larger
of the two lane sets and then uses the new count.

Each ``mel_framer_lane`` holds two blocks and scrambles the one it shows
with its own x^58 + x^39 + 1 state. With nothing held it shows a scrambled
idle block, which is not part of the striped stream. The output register is
recomputed every cycle from the state after that cycle's strobe, so a strobe
in any cycle takes a complete block.

Configuration
-------------

``mel_config`` drives ``cfg_t`` from its voted register. ``cfg.bank[i]`` is
the bank of epoch index ``i``. The bank of ``time_info.cur_idx`` is active
and the other is the shadow while only one epoch is live. Writes to epoch
fields land in the shadow bank and are refused while the shadow is locked.
At release the active bank is copied into the released one, and a write in
the same cycle lands on the copy (see Epoch control).

The whole ``cfg_t`` (214 bits, two banks of 71 bits and 72 global bits)
sits in one ``mel_tmr_reg``. Its three copies are voted bit by bit every cycle, and
every copy is reloaded with the vote, or with the write, so a single upset
lasts one cycle. A bit whose copies disagree is a correction. The
corrections of a cycle are counted in 16-bit chunks, summed, saturated at
255 and added to global counter 12 of the monitor. The copies carry
``keep``, and the synthesis script also sets it on their flop cells, since
synthesis would otherwise merge them.

Mask bus: ``mask_req_t`` is broadcast to every source. A source whose
``SRC_ID`` equals ``src`` performs the write, or answers a read on
``mask_rsp_o`` two cycles after the request at its port. All other sources
drive ``mask_rsp_o`` to zero. The top ORs the responses. A mask write in
cycle ``n`` is seen by hits looked up from cycle ``n + 2``. Mask writes go to
the shadow bank, and reads to the bank that MASK_ADDR names. With ``hot``
set the request belongs to ``mel_hot_pixels`` of a double column, and the
mask banks (``mel_bus_banks``) ignore it (see Hot pixels). With ``offset``
set it belongs to the offset banks of a double column (see Fine time).

Register reads pass three stages into a four-entry response FIFO. A read
that finds the FIFO full is dropped and counted as a refused access, because
the stages behind it cannot stall.

Hot pixels
----------

The rate interval is counted in one place, ``mel_hot_timer`` inside
``mel_config``, and every double column keeps its own 256 counts and hot
bits in ``mel_hot_pixels`` next to its input checks. The strip groups have
neither. The rules are specified in the interface specification (Automatic
hot-pixel masking).

Interval timer
~~~~~~~~~~~~~~

The timer is a free-running count of ``HOT_PERIOD_W`` (21) bits, compared
under the mask ``2^(10 + HOT_INTERVAL) - 1``. The count runs one cycle ahead
of the cycle within the interval, and the tick that it decides reaches the
columns two registers later: ``hot_tick_o`` (``hot_tick_t``, with ``clear``
and ``limit``) at the timer output and ``hot_tick_q`` at the input of every
``mel_hot_pixels``. So every column sees ``hot_tick_q.clear`` in the
boundary cycle ``b`` itself, and its counts clear at the end of ``b``. Reset
loads the count with one, which puts the first boundary at cycle ``P`` for
the interval that starts in the first cycle after release.

A write of HOT_LIMIT or HOT_INTERVAL in cycle ``n`` raises ``restart_i``,
which the timer registers. In ``n + 1`` the registered restart loads the count
with zero and sets ``hot_tick_o.clear`` for ``n + 2``, so the columns see the
restart clear in ``n + 3``. ``cfg.glb.hot_limit`` changes in ``n + 1`` and
reaches ``hot_tick_o.limit`` in ``n + 2``, so the new limit arrives with the
clear. We do not restart on a vote correction, since the voted value does not
change. HOT_INTERVAL is clamped at the write, so the period mask never needs
more than 21 bits. The write path also changes the period only together with a
restart, which keeps a boundary from being skipped or doubled.

Column pipeline
~~~~~~~~~~~~~~~

``mel_hot_pixels`` follows the three stages of ``mel_source_check``. With
``a`` the acceptance cycle of a hit:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - What happens
   * - ``a``
     - Handshake. The pixel index and the limit in force are captured. The
       column keeps the limit from each clear cycle in ``limit_q``, and a
       hit accepted in the clear cycle takes the new limit from the tick, so
       every hit carries the limit of its own interval.
   * - ``a + 1``
     - The count and hot bit of the pixel are read through a 256-to-1 mux
       of 5 bits and registered, together with the configured mask. The
       hit is marked stale when this cycle is a clear cycle, an interval
       clear for every pixel or a software clear of its own pixel.
   * - ``a + 2``
     - Checks in ``mel_source_check`` (no epoch, configured mask, the hot
       bit from the read, late). A hit that passes counts when the limit it
       carries is not zero and the release does not name its epoch in this
       cycle. The count plus one is compared with the limit, and the count
       write and the hot set land at the end of the cycle. A stale hit
       writes no count but still sets the hot bit.
   * - ``a + 3``
     - Outcome registers. A passed hit goes to the core write, and the hot
       discard or hot set goes to the monitor as ``src_evt_t.hot`` or
       ``src_evt_t.hot_set``, in step with ``masked``.

A column accepts at most one hit every two cycles, so the read of the next
hit (at ``a + 3`` at the earliest) always comes after the write of the last
one, and no bypass is needed. The read mux is registered before the
incrementer and the compare to keep the 333 MHz path short.

Two clears meet the write port. An interval or software clear of a pixel
wins over a count write in the same cycle, so a write of the old interval
that lands in the clear cycle is lost. A hit whose read met the clear is
stale and drops its write one cycle later. Together these make sure that no
count of an old interval, or from before a software clear, survives the
clear. A hot set, on the other hand, wins over a software clear of the same
pixel in the same cycle. A hit that reads in the clear cycle keeps the
values that it read, so it is judged by the interval and the state before
the clear, as the specification requires.

``mel_release_squash`` turns a passed hit into a no-epoch discard when the
release of its epoch arrives in the hit's check cycle. Such a hit must not
count, so ``mel_hot_pixels`` compares ``release_i`` with the hit's epoch in
the same cycle and stops both the count and the hot set.

Software access
~~~~~~~~~~~~~~~

``mel_config`` keeps MASK_ADDR bit 6 as ``mask_hot_q``. A hot access to a
double column goes out on the mask bus with ``mask_req_t.hot`` set, with the
same timing as a mask access. The mask banks ignore such a request, and
``mel_hot_pixels`` captures it in ``n + 2``, the cycle in which a mask write
would land. A clear takes effect at the end of that cycle, so hits read from
``n + 3`` on, that is accepted from ``n + 2`` on, see it. A read samples the
hot word in the same cycle and answers on ``mask_rsp_o`` in ``n + 3``, like a
mask read, and the double column ORs the two responses. A hot write is never
refused by the lock.

A hot access to a strip group number never reaches the bus, because the
strip groups keep no hot bank and their mask logic would take it as a mask
access. A hot read of a strip group in the build is answered by the read
pipeline itself with zero, and one of a number above the strip groups in
the build answers with the invalid flag. A hot access to a double column
number not in the build goes out on the bus and finds no source, as a mask
access does.

Assertions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Assertion
     - Module
     - Holds that
   * - ``a_hot_never_stored``
     - ``mel_dc_buffer``
     - a hit read as hot never reaches the core write
   * - ``a_hot_set_stored``
     - ``mel_dc_buffer``
     - the hit that sets its pixel hot is written to the core
   * - ``a_no_stale_count``
     - ``mel_hot_pixels``
     - no count write from before a clear of its pixel lands after it
   * - ``a_clear_wins``
     - ``mel_hot_pixels``
     - every count cleared in a cycle is zero in the next
   * - ``a_count_saturates``
     - ``mel_hot_pixels``
     - a count write is the old count plus one, saturated at 15
   * - ``a_set_wins``
     - ``mel_hot_pixels``
     - a hot set is never lost to a software clear in the same cycle
   * - ``a_limit_zero_off``
     - ``mel_hot_pixels``
     - a hit carrying limit 0 never counts
   * - ``a_clear_when_due``
     - ``mel_hot_timer``
     - the clear comes exactly when the interval in force has elapsed or
       two cycles after a restart request
   * - ``a_limit_with_clear``
     - ``mel_hot_timer``
     - the limit in the tick changes only with a clear
   * - ``a_hot_tick_same_cycle``
     - ``mel_top``
     - every double column sees the tick of the timer one cycle later
   * - ``a_hot_never_to_strip``
     - ``mel_config``
     - no hot request on the mask bus names a strip group
   * - ``a_hot_never_refused``
     - ``mel_config``
     - writes of HOT_LIMIT, HOT_INTERVAL and hot clears are never refused
   * - ``a_global_index_zero``
     - ``mel_monitor``
     - global indices 18 to 31 read zero

Fine time
---------

A double column folds the region correction into the input stages that it
already has, so a pixel hit still takes three cycles from the handshake to
the core write, and ``M_IN`` stays 16. The strip groups carry no fine code
and build ``mel_source_check`` without it. The rules are specified in the
interface specification (Fine time and region offsets).

Offset banks
~~~~~~~~~~~~

A second ``mel_bus_banks`` (``u_offsets``) sits beside the mask banks in
every double column and holds two banks of ``REGIONS_PER_DC`` (16) offsets
of ``OFFSET_W`` (8) bits, one per epoch index, in flops. It takes a mask bus
request with ``offset`` set and ``hot`` clear, with the timing of the mask
banks: a write is in the bank two cycles after the request at its port, and
a read answers on ``mask_rsp_o`` two cycles after it, with bits 15:8 zero.
The double column ORs the mask, hot and offset responses, of which at most one
is valid. A release copies the active bank into the released one in the
same cycle as the masks. The banks are cleared only by reset and are not
triplicated.

``mel_config`` keeps MASK_ADDR bit 5 as ``mask_offset_q``. It puts an offset
access on the bus only for a double column number, and never an access
with bits 6 and 5 both set. A read that stays off the bus is answered by
the read pipeline itself, with zero for a strip group in the build and with
the invalid flag otherwise. An offset write is refused under the lock like
a mask write, also when it stays off the bus.

Column pipeline
~~~~~~~~~~~~~~~

``mel_source_check`` with ``FINE_TIME`` set forms the corrected time in two
halves. With ``a`` the acceptance cycle of a pixel hit:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - What happens
   * - ``a``
     - Handshake. The fine code is captured with the rest of the hit.
   * - ``a + 1``
     - Lookup. The offset of region ``addr[7:4]`` in the bank of the hit's
       epoch index is read beside the mask bit, and it is replaced by zero
       when ``src_cfg.fine_en`` of that index is clear. The stage registers
       ``{now, F} - sext(O)`` in 22 bits, next to the age of the hit.
   * - ``a + 2``
     - Checks on the raw age as before. The extension adds the complement
       of ``{age, 4'hF}`` to the registered value, which takes off
       ``age + 1`` ticks (the extra tick is the lead of ``time_info``) and
       leaves ``{T_cx, F_c}``.
   * - ``a + 3``
     - Outcome registers and the core write with ``T_cx`` and ``F_c``.

The check stage thus keeps one add behind the registered lookup, 22 bits
wide instead of 18, and the subtract of the offset sits in the lookup stage
next to the 16-to-1 mux, so the correction adds no stage. With FINE_EN clear
the offset term is zero, and ``T_cx = T_x`` and ``F_c = F`` hold by
construction. Strip groups take the raw path, whose extension is the
18-bit add it was before.

Entry and readout word
~~~~~~~~~~~~~~~~~~~~~~

The payload of a pixel entry carries ``F_c`` beside the address and the
ToT, four more bits in each of the 32 entries. The entry's time is
``T_cx``, so the match, the expiry scan and the drop records use the
corrected time without a change, and none of them looks at ``F_c``. The
copier formats the pixel word with ``T_c = T_cx - base`` from the broadcast
and ``F_c`` in bits 27:24, which were zero before, so the readout queue
keeps its width.

Margins
~~~~~~~

The margin of an index is ``OFF_MARGIN`` when ``fine_en`` of its bank is
set and zero otherwise, and every unit takes it from the bank. The bank of
a live index does not change, so no unit has to follow a margin that moves.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Where
     - What the margin changes
   * - ``mel_validation_table``
     - The registered per-index constant ``D_fe + M_IN`` that
       ``mel_vt_broadcast`` adds to a window's last tick in its
       completeness pipeline becomes ``D_fe + M_IN + m``.
   * - ``mel_vt_slicer``
     - A slicer whose index becomes current starts its first slice at
       ``X - m``, and one whose index is retired clamps its last slice at
       ``X - 1 + m``. Its own due time adds ``m`` as well. The slicer
       registers ``m`` from the bank, so the value read at the switch is
       the one of the epoch that owns the index.
   * - ``mel_reconfig``
     - The unit keeps ``X - 1`` from the toggle and adds the margin of the
       old bank, which stays locked until the release, to get
       ``X - 1 + m_old``. The release waits until the old horizon has passed
       that tick, and the arrival wait keeps ``X - 1``.
   * - ``mel_validation_table``, ``mel_vt_horizon``
     - The table leaves a newly live index out of the horizon in its switch
       tick, when its slicer still holds the previous epoch's state, and
       ``restart_i`` clears whatever that epoch left in the horizon
       pipeline when the index comes live again. The horizon of the index
       is therefore invalid from ``X`` to ``X + 7`` and never shows a value
       after ``X - m`` that the previous epoch computed.

Assertions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Assertion
     - Module
     - Holds that
   * - ``a_fine_rule``
     - ``mel_source_check``
     - the time and fine code that leave the checks are ``{T_x, F} -
       sext(O)``, with ``O`` taken as zero when FINE_EN is clear
   * - ``a_fine_off``
     - ``mel_source_check``
     - with FINE_EN clear the hit leaves with its raw ``T_x`` and ``F``
   * - ``a_fine_span``
     - ``mel_source_check``
     - the corrected time lies within ``OFF_MARGIN`` ticks of the raw one
   * - ``a_raw_time``
     - ``mel_source_check``
     - a strip leaves with its raw ``T_x`` and no fine code
   * - ``a_core_corrected``
     - ``mel_dc_buffer``
     - every core write carries the corrected time formed from the column
       bus and the banks beside the pipeline
   * - ``a_late_raw``, ``a_pass_raw``
     - ``mel_dc_buffer``
     - the late check decides by the raw age
   * - ``a_fine_en_clear``
     - ``mel_dc_buffer``
     - a passed hit of a bank with FINE_EN clear is written with its raw
       time
   * - ``a_offset_rsp_high``
     - ``mel_bus_banks``
     - bits 15:8 of an offset reply are zero
   * - ``a_bus_write_only``
     - ``mel_bus_banks``
     - a mask or an offset changes only by its own write or a release copy
   * - ``a_bus_kind``
     - ``mel_bus_banks``
     - a hot request, or one of the other kind of bank, is never selected,
       so an offset request never reaches the mask banks
   * - ``a_hot_no_offset``
     - ``mel_hot_pixels``
     - a request with the offset flag never reaches the hot bank, so bits 6
       and 5 together address nothing in a double column either
   * - ``a_offset_never_to_strip``
     - ``mel_config``
     - no offset request on the mask bus names a strip group or has the
       hot flag set
   * - ``a_offset_write_refused``
     - ``mel_config``
     - an offset write is carried out exactly when the shadow is unlocked
   * - ``a_no_bank_off_bus``
     - ``mel_config``
     - an access with bits 6 and 5 set never reaches the bus, is never
       refused and reads as invalid zero
   * - ``a_fine_en_locked``
     - ``mel_config``
     - a FINE_EN write under the lock changes no bank
   * - ``a_release_after_margin``
     - ``mel_reconfig``
     - the release is decided only once the old horizon has passed
       ``X - 1 + m_old``, unless that tick has turned far
   * - ``a_complete_with_margin``
     - ``mel_validation_table``
     - a broadcast window of a live index that is not far is complete by
       that index's ``D_fe + M_IN + m``
   * - ``a_fresh_horizon_floor``
     - ``mel_validation_table``
     - the horizon of a newly live index stays at or before ``X - m`` while
       a validation or slice can still claim that tick
   * - ``a_first_slice_at_floor``
     - ``mel_validation_table``
     - the first slice of a newly live triggerless index starts at
       ``X - m``
   * - ``a_slice_no_gap_no_overlap``, ``a_last_slice_at_range_end``
     - ``mel_vt_slicer``
     - the slices of one epoch tile ``X - m`` to ``X' - 1 + m`` with no gap
       and no overlap
   * - ``a_release_after_last_slice``
     - ``mel_vt_slicer``
     - a triggerless index is released only after its last slice, which
       ends at ``X - 1 + m``, has been taken

Monitor
-------

Every source reports one-cycle events (``src_evt_t``). Counter 0 counts a
hit or cluster only when the match core stores it, and a write that finds
the buffer full counts as overflow alone. The readout takes the core's
write pulse (``wr_stored_o``) for this, which is high exactly when a write
finds room. A strip group therefore
counts clusters, and a strip that finds the cluster table full is an
overflow. Every counter is one ``mel_sat_counter``, 24 bits wide, which
saturates and restarts from the increment of the cycle in which it is
reported. The late, masked, no-epoch, hot and hot-set bits of all sources
are summed in a registered tree, one partial sum per group of eight sources,
so counters 3, 4, 5, 16 and 17 take the same two extra cycles. At each
service interval the monitor
captures one group of eight sources, or the global counters, clears them in
the same cycle and sends the frame. The frame layout and the counter
numbers are specified in the interface specification (Registers, masks and
monitor).

Monitor selection: ``mon_sel`` bit 9 selects the global counters, with the
counter index in bits 4:0, and an index from 18 to 31 selects zero. Otherwise
bits 8:2 hold the source index and bits 1:0 the counter (0 accepted, 1
overflow, 2 expired unclaimed, 3 truncated). ``mon_value`` follows ``mon_sel``
after two cycles. A MON_DATA_LO read takes bits 15:0 of ``mon_value`` in its
second read stage and keeps all 24 bits as the snapshot. A MON_DATA_HI read
returns bits 23:16 of the snapshot, so the two halves of a pair always belong
together. The snapshot is zero after reset and changes only on a MON_DATA_LO
read.

Epoch control
-------------

``epoch_ctl_t`` comes from the reconfiguration unit. A switch for tick ``X``
is accepted when no handover is in progress and ``X`` lies 64 to 32,767
ticks ahead, and a timestamp reset when no handover is in progress. The
shadow lock is set from the cycle after acceptance. ``toggle`` is high for
one cycle. A toggle in cycle ``c`` is registered into the timebase's leading
state, so ``time_info`` shows the new epoch index from cycle ``c + 1`` (for
tick ``c + 2``) and ``time_bus`` from cycle ``c + 2``. For a switch at ``X``
the toggle is therefore raised in the cycle in which ``time_info`` shows
``X - 1``. ``ts_reset`` is high with ``toggle`` when the new epoch also
starts a new timeline at timestamp zero, and an accepted timestamp reset
toggles in the next cycle.

The old index is released once ``D_fe + M_IN`` ticks (with the old bank's
``D_fe``) have passed since ``X - 1`` and the old horizon has passed
``X - 1 + m_old`` or is invalid, where ``m_old`` is the old bank's margin
(see Fine time). The unit decides this three cycles before
``release_valid`` and passes the decision through a short register chain,
because the units that see the release need it in different cycles. Take
``r`` as the release tick, the first tick at which an old-index hit at a
source port is a no-epoch discard. A hit accepted in tick ``a`` meets the
live bit of ``time_info`` in cycle ``a + 2``, so the live bit must drop in
cycle ``r + 2``, while STATUS must show the release from a read in
``r - 1``:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - What happens
   * - ``r - 2``
     - Decision. The wait is compared with ``now + 2``, so a release that
       the wait fixes lands on ``X + D_fe + M_IN``.
   * - ``r - 1``
     - ``releasing`` rises. STATUS bit 3 reads zero from here, since a read
       shows tick ``n + 1``.
   * - ``r``
     - Release cycle. The lock is still set, so a switch, a timestamp reset
       or an epoch write is refused. Reads of 0x10 to 0x17 return the active
       bank from here until the copy lands.
   * - ``r + 1``
     - ``release_valid``. ``shadow_lock`` is already low, so a request is
       accepted. The configuration copies the active bank into the old one
       and puts a write of this cycle on top of the copy. The sources
       register the release, and the timebase clears the live bit.
   * - ``r + 2``
     - ``time_info`` shows the old index dead, which the checks of hits
       accepted in ``r`` see.

The check of a hit accepted in ``a`` also needs its index live at ``a``
itself, from the live bits registered beside the time bus, because a new
index is live in ``time_info`` up to three ticks before its epoch starts.
From ``r + 1`` on, a switch or a timestamp reset can hand the released
index to a new epoch whose live bit is already up in cycle ``a + 2`` for a
hit accepted in ``r + 1`` or ``r + 2``. Both samples then read live for two
different epochs, so the check also compares bit 1 of the index's epoch
number at the two samples (``epoch_turn``). Epochs alternate between the
two indices and are numbered in order, so that bit flips with every new
epoch on an index, and no index starts two epochs within three ticks.

A far old horizon has passed nothing, so the release waits while it is
far. The last old tick can itself age far during such a wait. The unit sets
``last_far_q`` once ``X - 1 + m_old`` is ``FAR_AGE + 64`` ticks old, and
from then on a valid old horizon that is not far counts as past it. The 64
ticks cover the cycle of the slot mark and the horizon tree, so any slot
window at or before that tick is already far at our input. The wait on
``D_fe + M_IN`` is latched in ``fe_done_q`` when it is first met, and it is
met about a thousand ticks after the switch, so it needs no mark.

The wait is known at the switch, so it is met exactly. A release that the
horizon decides lags the bound of the epoch's mode, because the horizon
reaches us seven stages behind ``now`` (the tree and its output register),
and the decision leads ``r`` by two more. For an epoch whose bound decides,
``r`` is therefore ``X + m_old + L + W + 1,064`` in validated mode and
``X + m_old + L + W + 17`` in self-validation mode. For example, after a
switch at ``X`` = 1,200 out of a validated epoch with ``L`` = 4,095 and
``W`` = 332, the old bank is released in tick 6,691 when no slot holds it,
or in 6,699 with FINE_EN set in the old bank.

We do not shorten this by taking the bound straight from the bank
registers. A slot written just before the decision shows in the horizon
only seven cycles later, and the margins in the bounds do not cover that.
A strip pulse in tick ``p`` is in the slot ring at ``p + 6`` and in the
horizon at ``p + 13``, while the self-validation bound counts it only 8
ticks back. A VALIDATE reaches the ring 26 ticks after its frame starts,
or later when a self-validation or a lost run takes the decision slot
first, against 32 ticks in the validated bound. A release on the bound
tick could therefore drop old-epoch hits that such a slot still claims.

Note that in validated mode the fixed age of the horizon keeps the old bank
for more than ``L + W + 1,055`` ticks past ``X - 1``, which is longer than
any ``D_fe + M_IN``, and in triggerless mode the last slice holds the
horizon until it is complete, which is ``D_fe + M_IN`` past ``X - 1`` as
well (``D_fe + M_IN + 2 m_old`` with the margin). The ``D_fe`` wait
therefore decides the release only for a self-validation epoch whose ``L +
W + m_old`` is below ``D_fe - 1``, and for an epoch in mode off, whose
horizon follows ``now``, unless its FINE_EN is set and its ``D_fe`` is 0,
when ``X + m_old + 9`` decides.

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
group wrap the same three source modules, so the match rule, the drop
records and the readout queue are one design.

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
     - Line synchronizer, frame lock and slip, CRC, command decode, error pulses
   * - ``mel_timebase``
     - 1
     - Tick counter, epoch records, time bus, validation time ``V_x``
   * - ``mel_reconfig``
     - 1
     - Acceptance of switches and timestamp resets, toggle, release, shadow lock
   * - ``mel_config``
     - 1
     - Register file, voted configuration banks, mask bus, read pipeline and
       response queue
   * - ``mel_monitor``
     - 1
     - Counters, counter select for register reads, service frames
   * - ``mel_dc_buffer``
     - ``NUM_DC``
     - Column handshake and pixel words around the source modules
   * - ``mel_strip_group``
     - ``NUM_SG``
     - Strip handshake, prompt OR, queue of dropped strips and strip words
       around the source modules
   * - ``mel_source_check``
     - 1 per source
     - Capture, mask lookup, liveness and late checks, extension of ``T``, and
       the cluster close tick for strips
   * - ``mel_source_mask``
     - 1 per source
     - Two mask banks, mask bus write and readback, copy at release
   * - ``mel_cluster_table``
     - 1 per strip group
     - Eight open clusters, closing batches in first-strip order
   * - ``mel_source_readout``
     - 1 per source
     - Match core, marker words, readout queue, monitor events of the source
   * - ``mel_match_buffer``
     - 1 per source
     - Entries, parallel compare, drop records, match queue, copier, expiry
       scan, head release
   * - ``mel_validation_table``
     - 1
     - Decisions, slots, runs, completeness, broadcast, credits, nonempty
       capture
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
``mel_reset_sync`` and ``mel_tmr_reg`` sit in ``rtl/prim``.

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
rebased, and a queued time can age 2^17 ticks before an 18-bit comparison
goes wrong. A 16-bit hit time ``T`` of epoch index ``e`` is extended once, at
acceptance, as ``T_x = now - ((ts_e - T) mod 2^16)``. The late check has
already bounded that age by ``D_fe``.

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
which ``bcast.valid`` was high at its port. ``ne_o`` is high when at least one
entry matched or a drop record overlapping a claimed window holds a loss
count, and it is don't-care in other cycles. The table samples the whole
``ne`` vector in that cycle and stores it in the slot.

Every broadcast pushes one match vector into the source's two-deep match
queue. A vector with no match and no loss leaves the queue without producing
any word. Credit flow: the table keeps a credit count per source, starting at
``MATCH_Q_DEPTH``, takes one from every source for each broadcast, and gives
one back for each cycle in which that source's ``credit_o`` is high. A source
raises ``credit_o`` for one cycle whenever a vector leaves its queue. The
table only broadcasts when every credit count is at least one, so a match
queue can never overflow, and each source asserts that.

``horizon_t`` gives, per epoch index, the earliest window start that a
pending or future validation can still use. It is registered in the table
and once more on entry to every source, the same depth as ``bcast``. A
rotating scan visits one entry per cycle and marks it dead when it is of
epoch ``e`` and its ``T_x`` lies before ``horizon.time_x[e]``. A drop record
is freed when its latest time lies before the horizon of its epoch. The
table keeps a broadcast slot inside the horizon until its ``ne`` vector is
back, so the horizon never passes a window whose match the sources have not
yet captured.
The bound for VALIDATEs that may still arrive uses the largest
compensation instead of COMP_GAMMA and COMP_FOCAL, so a compensation write
never moves the horizon.

``release_t`` from the reconfiguration unit marks every entry and drop
record of the released epoch index dead. A dead entry still held by a
queued match vector is copied as usual before it is freed.

Sources to the event builder
----------------------------

Every source ends in a readout queue of ``RQ_DEPTH`` (four) words of
``rq_word_t``. For each match vector whose ``ne`` bit was set, the copier
pushes the matching entries in buffer order from the head as formatted hit
words, then one marker word with ``marker = 1`` whose
``word[LOSS_CNT_W-1:0]`` holds the overflow count of the overlapping drop
records (zero when there is none). Every word carries the slot index of the
broadcast that produced it.

The head of the queue is presented straight from the queue's flops
(``rq_valid_o``, ``rq_word_o``), with no logic from ``rq_pop_i`` in front. ``rq_pop_i`` high in a cycle in which ``rq_valid_o`` is high
removes the head, and the next word is presented in the following cycle.
Popping an empty queue is an assertion failure.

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
A run-only slot produces its run words only. ``sop`` marks the first word of
a slot's output and ``eop`` the last one. ``lanes_valid`` and ``lanes_m1``
go with ``sop`` of a slot that has an event and give the lane count of the
event's epoch.

Framer inputs
-------------

The framer takes three valid/ready word streams: builder words
(``evt_word_t``), service frames from the monitor (``svc_word_t``, ``sof`` on
the service header, ``eof`` on the last word) and register-read responses
(one ``word_t`` each). It switches between streams only between a builder
``eop`` and the next ``sop``, or between service frames. Ready may depend
on valid. Valid and data are held until accepted.

Configuration
-------------

``mel_config`` drives ``cfg_t`` from its voted registers. ``cfg.bank[i]`` is
the bank of epoch index ``i``. The bank of ``time_info.cur_idx`` is active
and the other is the shadow while only one epoch is live.

Mask bus: ``mask_req_t`` is broadcast to every source. A source whose
``SRC_ID`` equals ``src`` performs the write, or answers a read on
``mask_rsp_o`` two cycles after the request at its port. All other sources
drive ``mask_rsp_o`` to zero. The top ORs the responses. A mask write in
cycle ``n`` is seen by hits looked up from cycle ``n + 2``.

Monitor selection: ``mon_sel`` bit 9 selects the global counters, with the
counter index in bits 3:0. Otherwise bits 8:2 hold the source index and bits
1:0 the counter (0 accepted, 1 overflow, 2 expired unclaimed, 3 truncated).
``mon_value`` follows ``mon_sel`` after two cycles.

Epoch control
-------------

``epoch_ctl_t`` comes from the reconfiguration unit. ``toggle`` is high for
one cycle. A toggle in cycle ``c`` is registered into the timebase's leading
state, so ``time_info`` shows the new epoch index from cycle ``c + 1`` (for
tick ``c + 2``) and ``time_bus`` from cycle ``c + 2``. For a switch at ``X``
the toggle is therefore raised in the cycle in which ``time_info`` shows
``X - 1``. ``ts_reset`` is high with ``toggle`` when the new epoch also
starts a new timeline at timestamp zero. ``release_valid`` with
``release_idx`` frees the old epoch, and ``shadow_lock`` is high from switch
acceptance until release.

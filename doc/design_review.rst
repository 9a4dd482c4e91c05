Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who had
only the requirements and the plan. They worked concrete cases through it
and reported each fault with its failing case. The table keeps each finding
in our own words, its severity, the fix taken into the design (or why there
is none) and the test or run that covers it. A finding whose test does not
exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Ready bits reach the table through registers, so two same-tick
       validations were both broadcast to a source whose copier was stalled,
       and the second match vector was lost.
     - Critical
     - Per-source credit counters in the table. A broadcast needs a credit
       from every source, and a source returns one when a vector leaves its
       queue.
     - ``pairs_full_queue`` (bursts of VALIDATE pairs with the same ``V``
       at two stalled lanes, each claiming 30 hits of one double column,
       which is meant to fill its readout queue and stall its copier,
       although neither is visible at the ports), the match-queue
       overflow assertion in every source, the table's ``credit`` proof and
       the match-core proof. ``pairs_full_queue`` does not observe the
       credit limit itself. A run of it on the 8 + 2 build with a probe on
       the table's credit counts found broadcasts held for a credit in
       about 22,700 cycles. The unit tests reach a broadcast at the credit
       limit with the copier stalled as a required cover point. The
       stalled-lane tests ``lossfree_stall_11`` and ``four_lanes_stall_12``
       carry about three validations each, the same probe found no
       broadcast held for a credit in them, and they do not cover this
       case.
   * - R2
     - A focal-plane validation with large compensation was complete first
       and was broadcast before an older gamma validation, so its hits landed
       in the wrong event.
     - Data corruption
     - Strict slot-order broadcast. Every readout word carries its slot
       index, and the builder asserts it.
     - ``order_compensation`` (latency 100 with compensations 600 ticks
       apart, so each focal-plane VALIDATE is complete before the older
       gamma one), the table's ``order`` proof and the builder's slot-index
       assertion in every test.
   * - R3
     - The horizon dropped a broadcast slot before the sources had matched
       it, and the inclusive early-edge hit was marked dead. With a full
       buffer the freed head could also be rewritten before the copy.
     - Silent loss
     - A slot stays in the horizon until its nonempty vector is back, and
       the horizon reaches the sources through the same register depth as
       the broadcast.
     - The table's horizon induction (the ``hz_*`` tasks), the
       match-core proof (pending-window and hold checks, unbounded), the
       core's assertion in every source and every top-level test that no
       broadcast window starts before the horizon, and the random unit
       tests, which hold broadcasts in some phases while the testbench keeps
       the horizon at the pending window start. At the top level the fixed
       age of a validated epoch keeps the horizon behind a waiting slot for
       about 1,000 ticks after it arrives, less its compensation, and no
       directed top-level test
       puts an edge hit at the start of a window whose slot holds the
       horizon.
   * - R4
     - With ``D_fe`` used exactly, a strip accepted on the last legal tick
       missed its cluster, and a short-latency broadcast compared before the
       last hits were written.
     - Loss or mismatch
     - Fixed input depth ``M_IN`` (16 ticks) in the specification. Clusters
       close ``CLUSTER_CLOSE`` (4) ticks after ``T + D_fe``, and windows are
       complete ``D_fe + M_IN`` after their end.
     - ``corner_late`` (pixels and a three-strip cluster accepted exactly
       ``D_fe`` late on the window edge at latency 100) and
       ``corner_strip_edge``.
   * - R5
     - Drops arrive out of ``T`` order, so a record of first and last ``T``
       missed a large-ToT hit dropped late, and a full record set merged
       epochs.
     - Missing loss flag
     - Drop records keep the modular minimum and maximum ``T`` and merge
       only within one epoch index.
     - The unit test ``full`` at all three depths, with out-of-order drops
       and a drop merged into a full record set as required cover points,
       and the match-core reach run (a drop merged into a full record set).
       ``corner_drop_order`` drops a large-ToT hit after three younger ones
       in a double column and on a full cluster table, and runs exact. Its
       window claims the large-ToT hit and none of the three younger drops
       (it also claims stored hits of the same source), so only a record
       that keeps the modular minimum ``T`` overlaps it. The loss-covered
       runs ``fullload_1``, ``fullload_2`` and ``reconfig_1`` do not
       compare a drop that both the block and the model make with its loss
       word, so they cannot catch a wrong drop-record range.
       The merge across epochs is covered by ``corner_loss_switch`` (S5).
   * - R6
     - A timestamp reset left slot times and the decoder's stamp in the old
       timeline, so windows landed far off and broadcasts stalled.
     - Critical
     - Every stored time is on an 18-bit internal tick count that the
       timestamp reset never touches. Only the time bus and the output words
       use an epoch's timeline, so nothing needs rebasing.
     - ``ts_reset_pending`` (two timestamp resets, each with validations
       waiting in the table for their windows, a VALIDATE frame on the line
       across the restart and old-epoch windows open) and ``reconfig_1``
       (five timestamp resets under the stated load).
   * - R7
     - At short latency the old bank was released before a legal late
       old-epoch hit arrived, which was then judged by the next epoch.
     - Wrong-epoch judgement
     - Release also waits ``D_fe + M_IN`` past the last old tick, and a hit
       whose index names no live epoch is discarded and counted.
     - The handover proof (``prove``, unbounded by k-induction), which
       takes any horizon that trails the current tick by less than 2^15
       ticks and never moves back, and which shows that the release comes
       only after ``D_fe + M_IN`` past ``X - 1``, and the same check as an
       assertion in ``mel_reconfig``. ``mel_ho_sim`` keeps the horizon close
       behind the current tick, so there the wait can decide a release. In
       validated and triggerless mode the old horizon already holds the bank
       longer, so ``corner_switch_open``, whose last old-epoch hit arrives
       ``D_fe`` after ``X - 1``, passes without the wait.
       ``corner_self_release`` switches out of a self-validation epoch with
       ``L + W + 8`` below ``D_fe + M_IN``, where the wait decides: a pixel
       and a strip stamped on ``X - 1`` and accepted ``D_fe`` late are
       stored under the old epoch, a switch that arrives before the wait
       has passed is refused, and STATUS shows the old epoch live and then
       released. No event claims the late hits, because any slot whose
       window holds ``X - 1`` keeps the horizon at least that long itself.
       The wait also decides for an epoch in mode off, whose horizon follows
       the current tick, which ``mode_off_switch`` covers the same way.
       The discard of a hit whose index is no longer live is covered by
       ``monitor_service`` (an old-epoch hit that arrives long after the
       release) and ``release_edge_hits`` (old-epoch pixels accepted on
       every tick around a release, counted as late before it and as
       no-epoch discards from it on).
   * - R8
     - A VALIDATE lost to a CRC error or lock loss left a gap in the tags.
     - Broken invariant
     - The decoder tracks the next tag, and a gap becomes a lost run in the
       stream.
     - ``cmderr_1``, ``cmderr_2`` and ``cmd_errors_detail`` (VALIDATE frames
       with CRC errors, and lock lost by CRC errors and by slips), and
       ``cmd_slips`` (VALIDATEs lost while the decoder hunts), all checked
       against the tag-continuity invariant. The table's ``numbers`` task,
       proved by induction, covers the lost runs in the table.
   * - R9
     - Place and route of the 8 + 2 build is far beyond the flow's size.
     - Budget
     - ``make pnr`` runs unit by unit at the 8 + 2 size from one
       configuration and SDC.
     - ``make synth`` reports cells per unit against the budget, for the
       8 + 2 build and at full size for the four units that grow with the
       source count. On the RTL of commit f386474 the 8 + 2 build came to
       467,515 cells, about 4.7 times the planned 75,000 to 100,000, which
       is listed as a known issue in the README. Under ``make pnr-unit``
       every unit is laid out whole at 8 + 2, the strip group and the
       validation table included, and every layout meets every check after
       routing, on the current RTL with the current SDC. ``make pnr`` has
       not been run as one command, and the top was not laid out as a
       whole. The README's Layout section has the figures.
   * - R10
     - The event size rested on an unstated reading of the load. Taken as
       20 MHz of clusters, it put the 99th-percentile latency at 2.9 us, and
       strip words were undercounted.
     - Latency target
     - The load is 20 MHz of pixel hits, and every strip hit is budgeted as
       a word. Service frames yield to waiting events.
     - ``fullload_2`` on two lanes fails at a 99th-percentile latency of 667
       cycles or more and reports that latency and the event sizes it saw.
       No service frame is sent while it measures, so the yield of service
       frames to events is covered by ``service_defer`` instead.
   * - R11
     - Triggerless slices had no length bounds. Slices shorter than about
       60 ticks overran two lanes and the builder, and whole slices came
       out as busy records.
     - Throughput
     - Slices are 256 to 1,024 ticks, and the builder skips an empty source
       with at most one idle cycle.
     - ``triggerless_256`` and ``triggerless_1024`` run the stated hit load
       on two lanes at both slice limits, compared word for word, and fail
       on any run record or loss word, so a refused slice or a lost hit
       fails them. They report the slice latency. ``slices`` and
       ``slices_3`` cover the slice tiling and the cut at a switch.
   * - R12
     - Ten-word service frames forced counters that wrapped in milliseconds.
     - Monitor
     - 24-bit saturating counters, cleared when reported, in frames of at
       most 19 words.
     - ``monitor_service`` checks counter sums over several rotations
       against the model at moderate load. ``monitor_fullload_1`` runs
       several rotations at the stated validated-mode load, but there the
       testbench checks the global counters at every frame and the
       per-source counters only once, at the end of the test, within a
       slack that the difference between the block's and the model's drops
       allows. The testbench checks the length of every service frame.
       ``mon_snapshot`` reads a counter well past 16 bits. No test drives a
       counter to its 24-bit saturation.
       ``service_defer`` holds a frame behind a run of events past
       ``SVC_MAX_DEFER``.
   * - R13
     - The VALIDATE layout and the decode time were not fixed, so the
       latency budget could be worked with a two-frame VALIDATE.
     - Latency budget
     - One 16-bit VALIDATE frame. The decoder reports it 5 cycles after
       the tick of its last bit, and the timebase hands ``V`` to the table
       3 cycles later.
     - The latency figure of ``fullload_2`` is measured from the last bit of
       each VALIDATE frame, and the decoder asserts its fixed delay.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A front end that latches the binary time bus asynchronously can
       capture a mixture of two values while the bus changes.
     - Data corruption
     - The specification requires clocked capture: the leading edge is
       synchronized to ``clk`` and enables a capture of all 17 bits on one
       edge. ``time_bus`` is a registered output with output delays in the
       SDC.
     - Specified in the front-end interface. The testbench front ends
       capture on a clock edge. No test can show an asynchronous capture
       fault, since the latch is outside the block.
   * - S2
     - Synthesis can merge the three identical configuration copies, which
       turns the voter into a wire.
     - Loss of protection
     - The synthesis scripts put a keep attribute on the three copies, and
       ``make synth`` fails unless every configuration bit has three copy
       flops in the netlist.
     - ``make synth`` (642 copy flops for 214 bits), and ``tmr_flip`` in
       ``make gls-test``, which flips one bit in each of the three copy flops
       of the 2 + 1 netlist in turn and checks the vote, the scrub and the
       correction counter. Both ran on the RTL of commit f386474 and not
       since. ``tmr_scrub`` checks the vote and the scrub at RTL.
   * - S3
     - A validation queued behind long backpressure can wait past half the
       16-bit range, so live hits looked older than the horizon.
     - Silent loss
     - Internal times are 18 bits, and a stored time that waits past
       ``FAR_AGE`` (2^16 ticks) is marked far (C11), so a slot may wait
       behind stalled lanes longer than half the range. The worst
       backpressure case with strobes every 16 cycles (16 full events on one
       lane) is about 63,000 ticks.
     - ``corner_long_queue``: sixteen events of 256 hits on one lane, and
       every expected hit must come out. The 16th slot waits about 46,000
       cycles before it is built, past half the 16-bit range. A run on the
       8 + 2 build, with the traffic of the absent sources dropped, put its
       trailer 49,377 cycles after its VALIDATE. The committed full-size
       case was not run for that figure.
   * - S4
     - Strip clusters closing on the last tick of a window drain one per
       cycle and can miss a broadcast that only waited ``D_fe`` plus the
       close depth.
     - Silent loss
     - Two constants: clusters close ``CLUSTER_CLOSE`` after ``T + D_fe``,
       and windows count as complete (and old epochs as arrived) only
       ``M_IN`` after ``T + D_fe``, which covers a drain of eight clusters.
     - ``corner_strip_edge`` (eight strip clusters on the last tick of a
       window at latency 60, the last strip accepted ``D_fe`` after ``T``).
   * - S5
     - Old-epoch drop records filled the set, so a new-epoch drop right
       after a switch had no record and its loss went uncounted.
     - Missing loss count
     - Every source keeps two drop records per epoch index.
     - ``corner_loss_switch`` (both old-epoch records of one double column
       in use, then a new-epoch hit lost on the full buffer right after the
       switch and claimed by a later validation).
   * - S6
     - One run per slot could not hold refused, lost and refused tags in a
       row, nor refusals of two kinds.
     - Broken invariant
     - Each slot has one run per validation kind with first number, count
       and a set of reason flags.
     - ``corner_table_full`` (refused, lost and refused tags in one run),
       ``runs_two_kinds`` and ``runs_full_slices`` (a VALIDATE run and a
       slice run on one slot, the slice run opened first and the VALIDATE
       run sent first, with the switch to triggerless mode at two different
       ticks) and ``runs_three_kinds`` (runs of all three kinds on one slot,
       sent in kind order).

Code review
-----------

A later read of the RTL against the specification found five faults that
the plan reviews had not reached. The fixes changed the horizon bound of
validated mode and the command-line codes, so they are listed here in the
same form. C6 was found later by a directed test, C7 by a read of the
validation table while the release gap was being specified, and C8 by a
read of the fine-time RTL, although the slicer logic it concerns is older.
C9 to C11 were found by directed cases against the laid-out RTL, and C12 by
a check of the layout constraints in OpenSTA.

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - COMP_GAMMA raised from 0 to 800 while VALIDATEs flow. The horizon
       had already expired hits up to the old bound, so the next gamma
       VALIDATE found its window edge hits gone and its event came out
       empty with no loss count.
     - Silent loss
     - The bound for VALIDATEs that may still arrive takes the largest
       compensation (1,023) instead of the registers, so a write never
       moves the horizon. Hits are kept up to 1,023 ticks longer.
     - ``compensation_writes`` (both registers written up and down, hits on
       and one tick outside the edges), and the assertions that the
       horizon of a validated epoch never moves back and never passes a
       VALIDATE on its way to a slot.
   * - C2
     - The line slips by one to three bits while the host sends only SYNC
       and IDLE frames. Those frames read late still passed the CRC, so
       the decoder kept a wrong boundary until the next command.
     - Lost commands
     - The CRC is sent inverted and SYNC and IDLE have new codes, so no
       rotation and no read across two idle frames passes the check, and
       hunting locks on either code. Lock is lost by the sixth check after
       a slip.
     - ``cmd_slips`` and ``cmd_slips_2`` (slips of 1 to 15 bits, dropped
       and repeated, while the host sends only SYNC and IDLE frames, on the
       RTL), and ``make slip-check``, which checks the codes and walks the
       specified lock rules through every slip of 1 to 15 bits over every
       SYNC and IDLE mix in a model of those rules.
   * - C3
     - MON_DATA_LO and MON_DATA_HI read a counter that kept counting, so a
       carry between the two reads gave a value off by 65,536.
     - Wrong counter value
     - A MON_DATA_LO read takes a snapshot of the whole counter, and
       MON_DATA_HI returns the high byte of the snapshot.
     - ``mon_snapshot`` (pairs of reads of a fast counter with carries
       between them, and a MON_SEL write between the two reads).
   * - C4
     - A double-column hit that found the buffer full was counted as
       accepted and as overflow, and a strip group counted strips rather
       than the clusters it stored.
     - Wrong counter value
     - Counter 0 counts only hits and clusters written into the buffer.
     - The counter comparison at the end of every top-level test but
       ``hang_watchdog``, which meets the failing cases in
       ``corner_full_buffer`` (hits that find a double-column buffer full),
       ``corner_late`` (three strips stored as one cluster) and
       ``open_clusters_counters`` (strips dropped on a full cluster table,
       with the counters read back). ``monitor_fullload_1`` runs the same
       comparison at the stated load, where a full buffer is rare, and there
       a double column's counters 0 and 1 are compared with the model only
       as a sum, each alone within the difference of the overflow counts.
   * - C5
     - A bank that is triggerless from reset got a first slice of one tick,
       which shifted the tiling of the whole epoch.
     - Wrong windows
     - The slicer loads the slice length before it places the first slice.
     - An assertion on the first slice length in ``mel_vt_slicer``. No
       test exercises it. No top-level test can start a bank triggerless
       from reset, because the reset mode is validated.
       ``triggerless_first_switch`` and ``triggerless_first_ts_reset`` start
       the first triggerless epoch as early as the ports allow (ticks 225
       and 132), but that start is a switch, which restarts the slicer. ``mel_vt_sim``
       starts with a triggerless bank, but an epoch command reaches the
       slicer before its first slice is offered, so it does not reach the
       assertion either, and the formal proofs read the RTL without its
       assertions.
   * - C6
     - Sixteen VALIDATEs queue behind a long event while a service frame
       falls due, with SVC_MAX_DEFER at 0xFFFF. The frame goes out at the
       end of the first event, ahead of the fifteen that wait, because the
       builder drains its output queue before it starts the next slot and
       so offers no header at that boundary.
     - Service frames not deferred
     - The table tells the framer, through one register, while a slot is
       ready: the oldest slot not yet broadcast once it is seen complete,
       and every broadcast or run-only slot until the builder is done with
       it. A frame that is not overdue waits on that as well as on an
       offered header. The specification gives the cycles from which an
       event counts as waiting and a bound between a word and the strobe
       that takes it (Output lanes, Word sources and priority).
     - ``service_defer_never`` (the frame leaves behind all sixteen queued
       events), ``service_defer`` and ``service_defer_zero``, and the
       framer's assertion that a frame that is not overdue never goes while
       a slot is ready.
   * - C7
     - Epoch 0 in self-validation mode (``L`` 1,000, ``W`` 100) switches at
       2,000 to a self-validation epoch 1 with ``SELF_DELAY`` 4,100. A strip
       OR at 2,100 claims epoch 0 over 5,100 to 5,200, a window that lies
       after epoch 0's end and so does not hold its release. Epoch 0 is
       released at 3,117, and a switch at 3,600 puts a validated epoch 2 on
       index 0. The slot still claimed index 0, so epoch-2 hits stamped
       inside 5,100 to 5,200 went into the self-validation event.
     - Wrong-epoch judgement
     - The release drops every slot's claim of the released index, from
       tick ``r + 4`` (Validations and events, Broadcast and completeness),
       and the broadcast reads the slot's claim at the fire, not a copy from
       its completeness pipeline. An assertion in the table states that no
       slot that can be broadcast claims a released index, and the table
       checks follow the dropped claims.
     - ``self_claim_released`` (the case above, 6,000 ticks later, events
       compared word for word; it fails on the RTL before the fix, where
       the self-validation event carried the later epoch's hits),
       ``old_claim_released`` (a VALIDATE's old window after the old
       epoch's end), the checker self-test that moves a hit onto the window
       of a dropped claim, and the validation-table proofs with the new
       table checks.
   * - C8
     - A triggerless epoch (``SLICE_LEN`` 256, ``D_fe`` 320) ends at a
       switch to ``X`` = 6,614, where its slice [6,023, 6,278] is
       complete, so the slice is placed on 6,615. A VALIDATE of the new
       validated epoch is placed on 6,617. The retiring slicer walked its
       pending slice again at the switch and offered it only on 6,619, so
       the VALIDATE's event left ahead of the slice's.
     - Event order
     - A retiring slicer walks its slice again only when the slice's end is
       not yet known or reaches the new limit ``X - 1 + m``, which is when
       it needs the clamp. Such a slice cannot be complete before
       ``X + 15``, so the walk, done by ``X + 4``, never delays it.
     - ``slice_complete_on_switch``, ``slice_complete_after_switch_fine``,
       ``slice_complete_on_ts_reset`` and ``slice_complete_on_ts_reset_fine``
       (each fails on the RTL before the fix), the slicer's tiling
       assertions in every triggerless test, and the mutant rows M227 and
       M228 on the new condition.
   * - C9
     - Six hits of a validated epoch with ``L`` 4,095 wait in a double
       column when a switch starts a triggerless epoch (``SLICE_LEN`` 256,
       ``D_fe`` 100). The buffer freed only its head, so the oldest
       held hit kept every later dead entry in place, and from the fifth
       slice on every new-epoch hit was lost to overflow until the old
       epoch was released.
     - Loss
     - Entries stay in place and a hit takes the lowest open place. An
       age matrix keeps the acceptance order for the copier, and every dead
       entry that no queued vector or copier stage holds is freed in the
       next cycle (Loss accounting gives the bound).
     - ``free_order_triggerless``, ``free_order_validated`` and
       ``free_order_strip`` (each fails on the RTL before the fix), the
       match-core unit test and proof with out-of-order frees and copies in
       acceptance order.
   * - C10
     - A stale hit of a released epoch index, accepted in ``X - 3`` to
       ``X - 1`` of a switch that gives the index to a new epoch, was
       judged by the new epoch and sent in its events, because the
       liveness check read the live bits two cycles after the handshake
       from a bus that leads the time bus by one tick.
     - Wrong epoch
     - A hit is live only if its index was live at its acceptance tick,
       still is in the check stage, and holds the same epoch at both, so the
       start of an epoch is cut at the acceptance tick, the release cut
       stays where it was, and an epoch that a timestamp reset starts on a
       released index never takes a stale hit accepted after the release.
     - ``stale_index_switch``, ``stale_index_ts_reset``,
       ``stale_index_strip`` and ``stale_index_late`` (each fails on the RTL
       before the fix), ``stale_index_release_ts_reset`` and
       ``stale_index_release_late`` (each fails on the RTL with the two live
       samples alone), ``stale_index_release_switch``, the hot-pixel unit
       test's start cuts, and the input checks' assertions on the no-epoch
       outcome.
   * - C11
     - Four slots claim 24 hits while every lane strobe stops for about
       130,000 ticks. Once the third slot's window start was 2^17 ticks old
       the modular compare read it as lying in the future, so the horizon
       jumped ahead and expired the hits it claims, and its completeness
       read false again until the tick count wrapped.
     - Loss and hang
     - Slot window starts, entries and drop records get far marks at
       ``FAR_AGE`` and ``ENTRY_FAR_AGE`` ticks of age. A far candidate makes
       the horizon far, a far horizon expires nothing by time and holds the
       release, far windows count as complete and past their hold end, and
       a far hit matches only a far window. The table sends each new far
       mark to the sources, and a far window claims only the hits that its
       source held and that were not far at the mark, so it never claims a
       hit stamped a multiple of 2^18 ticks away (Validations and events,
       Slots that wait long).
     - ``stall_half_range`` (fails on the RTL before the fix),
       ``far_window_late_hit`` and ``far_window_far_hit`` (each fails on the
       RTL whose far windows compared every entry modulo 2^18), the far-mark
       assertions of the table, the horizon, the release and the match core,
       and the match-core unit test's far case.
   * - C12
     - Every input and output of the layout constraints had a minimum delay
       of +50 ps, so an output's hold requirement was relaxed to -30 ps
       while each input assumed data no earlier than 50 ps after the edge.
       In OpenSTA at BC a flop to an output port showed +68.5 ps and an
       input port to a flop +20.0 ps, but the two joined flop to flop
       only +8.2 ps.
     - Hold at unit boundaries
     - Inputs assume 10 ps and outputs hold 10 ps (a minimum output delay of
       -10 ps), the fastest clock-to-output at BC less the skew allowed
       between units, so both sides of a boundary check one figure.
     - ``make pnr-unit`` of every unit with the new constraints, whose
       final checks report the worst input-port and output-port hold paths
       at BC (Layout in the README).

Second-level reject
-------------------

The second-level reject (REJECT, L2_HOLD, skip and drain) changes the
decoder, the validation table, the event builder and the monitor, so its
plan was reviewed in the same way before its RTL was written. The reviewer
had the requirements, the plan and this specification, and no RTL. L1 to L5
are that review's findings. L6 and L7 were found while the table was
being built and proved. The tests named here are specified in the Test
plan, and they run in CI (the coverage build for the directed tests,
``make test-full`` for ``fullload_reject``).

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The ring marked slot S rejected two cycles before S fired from the
       four-stage completeness pipeline. S was broadcast anyway while the
       builder took it as skipped and empty, so its copies and marker stayed
       in the readout queues. The next event of those sources took them or
       failed the slot check, and the copier stalled.
     - Data corruption
     - The ring only records a rejected bit. The broadcast unit alone
       decides between fire and skip, in its fire cycle, from the live bit
       of the slot at its pointer, and only a skip marks the ``ne`` vector
       back and empty. A slot rejected after its fire is drained by the
       builder, which pops its words up to the slot's marker and sends none
       of them.
     - ``reject_sweep_fire`` (a REJECT moved one cycle at a time across the
       cycle in which its slot fires, every event compared with the model
       and the per-source counters accepted for a skip or a drain), the
       assertions that a rejected slot is never broadcast and that the
       builder pushes no hit or loss word of a rejected slot, and the
       table's ``order``, ``numbers`` and ``reject`` proofs, in which the
       harness drives REJECTs of any tag (Formal proofs, Second-level
       reject).
   * - L2
     - At the stated load and maximum latency a slot is complete when its
       VALIDATE arrives, and its event has left within about a microsecond,
       long before any second-level decision. No REJECT would ever be taken.
     - Feature inert
     - L2_HOLD (0x06) holds the broadcast of every VALIDATE slot until
       L2_HOLD ticks after its placement. Each slot keeps its own hold end,
       and the loss, latency and reconfiguration targets are still measured
       with L2_HOLD at 0.
     - ``fullload_reject`` at full size (the stated load on two lanes with
       L2_HOLD at 1,667 ticks, 30% of VALIDATEs rejected at random delays
       inside and beyond the hold). Every REJECT applied before its hold end
       must be taken, the loss target must be met, and the latency is
       reported with the hold. ``reject_in_hold`` and ``l2_hold_write``
       cover the hold on the 8 + 2 build.
   * - L3
     - A REJECT 50 cycles after the header found the slot started (late),
       and one 400 cycles after found it freed (unmatched). The stream was
       the same in both cases, so the service frame's counters differed from
       the model.
     - Counter mismatch
     - A record per tag (NONE, PLACED, STARTED), set by the VALIDATE
       decisions and the slot start, decides late and unmatched exactly. A
       tag whose slot has started stays late after the slot is freed.
     - ``reject_sent_tag`` (a tag whose event has left), ``reject_busy_run_tag``
       (a tag inside a busy run) and ``reject_lost_tag`` (a tag lost on the
       line), each with global counters 13 to 15 compared with the model.
   * - L4
     - With the lanes stalled, tags 16 to 68 were refused into a run, and
       tag 69 (5 modulo 64) took a slot while the slot of tag 5 was still
       queued. A REJECT of tag 5 then matched two slots.
     - Wrong event removed
     - The lookup takes the youngest match with a priority encoder from the
       tail, which is the tag the host sent last. The start of the older
       slot leaves the tag's record as it is, so the younger slot stays
       rejectable after the older one has started.
     - ``reject_tag_twice`` (a REJECT of a tag held by two slots after a
       long busy run) and ``reject_table_full`` (REJECTs while all 16 slots
       are in use).
   * - L5
     - A slot rejected before its broadcast became ready at once, so its
       run word went ahead of a service frame that the waiting rule sends
       first.
     - Word order
     - A slot whose REJECT is taken in tick ``a`` is ready from
       ``min(r, a + 1)``, as a run-only slot, and the release gap closes
       with the strobe that takes the slot's last word.
     - ``reject_service_frame`` (a service frame due while a rejected slot
       is ready) and ``reject_switch_end_of_epoch`` (a switch requested
       around a rejected slot at the end of the old epoch).
   * - L6
     - Tag 5 waits in a slot that the builder has not reached, and 64 tags
       later the host's next tag 5 is refused as full. With only a record
       of started tags, a REJECT of tag 5 found the older slot unstarted and
       removed its event, although the host meant its latest tag 5, which
       has no event.
     - Wrong event removed
     - The record also keeps PLACED. A refusal or a lost report of the tag
       sets it to NONE, and a REJECT of a tag in NONE is unmatched.
     - ``reject_refused_tag`` (the case above, with the older event
       compared word for word and counter 15), and the assertion that the
       tag record agrees with the slot ring.
   * - L7
     - The tag record takes a VALIDATE decision two cycles after it is
       made. A REJECT looked up in the cycle after VALIDATE 0 was placed
       still read the record as NONE and was counted unmatched instead of
       taken (a bounded run of the ``reject`` proof, before its harness
       kept that cycle clear). A refusal in the same place would have let
       the REJECT take an older slot of the tag.
     - None at the ports
     - Command frames are 16 cycles apart, so a VALIDATE is decided at
       least nine cycles before the lookup of a later REJECT. The table
       asserts that neither the lookup cycle nor the one before meets a
       VALIDATE decision, and the proof assumes only that.
     - The assertion ``a_reject_clear_of_validate`` in every simulation,
       and the ``reject`` proof with the assumption narrowed to those two
       cycles.

Automatic hot-pixel masking
---------------------------

Automatic hot-pixel masking (HOT_LIMIT, HOT_INTERVAL, the hot bits and
global counters 16 and 17) changes the double-column buffer's input stage,
the configuration, the monitor and the register map, so its plan was
reviewed in the same way before its RTL was written. The reviewer had the
requirements, the plan and this specification, and no RTL. The tests named
here are specified in the Test plan.

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - The strip groups were left unchanged, so a MASK_DATA write with the
       hot bit set reached strip group 64 as an ordinary mask write. Since a
       hot clear is not refused by the lock, it masked strips 0 to 15 in the
       old epoch's live bank between the switch tick and the release.
     - Lost hits
     - The configuration unit decodes MASK_ADDR bit 6 itself. It puts no
       hot access to a strip group number on the mask bus, answers a hot
       read of a strip group in the build with zero and the invalid flag
       clear, and the mask banks (``mel_bus_banks``) ignore every request
       with ``mask_req_t.hot`` set.
     - ``hot_strip_group_access`` (hot clears and reads to both strip
       groups with the shadow locked, before and after the switch tick,
       under strip traffic, with both configured banks read back and
       counter 4 compared), and the assertions ``a_hot_never_to_strip`` and
       ``a_hot_strip_no_bus`` in every test.
   * - H2
     - With HOT_LIMIT at 1, a hit accepted one cycle before a boundary
       wrote its count of 1 after the clear. The pixel entered the new
       interval at 1, and its next hit made it hot at one hit per interval.
     - Pixel masked for good
     - A hit counts in the interval of its acceptance cycle. A clear wins
       over a count write in the same cycle, a hit whose read meets the
       clear drops its count write and keeps its hot set, and a hit of the
       new interval reads zero. Every hit carries the limit of its own
       interval, which reaches the columns with the restart clear.
     - ``hot_boundary_sweep_1`` and ``hot_boundary_sweep_15`` (one pixel's
       acceptance moved from four cycles before a boundary to three after
       it, with a hit in each neighbouring interval, at limits 1 and 15,
       against the model), ``hot_restart_sweep_1`` and
       ``hot_restart_sweep_15`` (the same sweep around a restart by a
       register write), and the assertions ``a_no_stale_count``,
       ``a_clear_wins``, ``a_clear_when_due`` and ``a_hot_tick_same_cycle``
       in every test.
   * - H3
     - MON_SEL took the global index in four bits, so 0x210 read counter 0
       and counters 16 and 17 could not be read. A HOT_INTERVAL of 12 could
       mean no boundary at all, which at limit 15 masks every ordinary
       pixel within a second.
     - Unverifiable
     - The global index is MON_SEL bits 4:0, and 18 to 31 read zero. A
       HOT_INTERVAL write above 10 stores 10, as SLICE_LEN clamps.
       HOT_LIMIT at 0 stops the counting and new hot sets, and hot bits
       already set keep masking until they are cleared.
     - ``hot_counter_select`` (global indices 0 to 31, with counters 16 and
       17 nonzero), ``hot_interval_clamp`` (writes of 11 to 15 and
       larger words, read back and timed by their boundaries) and
       ``hot_limit_zero`` (HOT_LIMIT 0 with hot pixels present), and the
       assertions ``a_global_index_zero`` and ``a_limit_zero_off``.
   * - H4
     - A hot pixel's old-epoch hit in the release gap is a no-epoch discard
       when the release came first and a hot discard otherwise, so
       counters 3 + 4 + 5 differed by one between two legal release ticks.
     - Checker fails a legal outcome
     - The fixed sum of the gap's hits is counters 3, 4, 5 and 17, and the
       gap table's old-epoch-hit row gives masked, hot or late. Neither
       outcome counts toward the rate.
     - ``hot_gap_sweep`` and ``hot_gap_sweep_stall`` (a hot pixel's
       old-epoch hits swept across the gap while lane backpressure moves
       the release, checked with the four-counter sum).
   * - H5
     - The plan gave 3,500 cells per column, which leaves out the readback
       and the clear and misstates the share of the double-column buffer.
     - Budget
     - About 5,000 cells per column, added to the size overrun that is
       already listed. The read mux is registered before the incrementer,
       and the tick is registered once in every column.
     - ``make synth-unit UNIT=mel_dc_buffer`` before and after, with the
       hierarchy kept at the slow corner. The buffer went from 26,161 cells
       and 3,462 flops to 35,100 cells and 4,823 flops, of which
       ``u_hot`` has 9,419 cells and 1,360 flops. That is 8,939 cells per
       column (34 %), well above the 5,000 of the fix, so the 8 + 2 build
       grows by about 71,500 cells and the full-size build by about
       572,000.

Fine-time codes and region offsets
----------------------------------

Fine-time codes and region offsets (the fine code on the column bus and in
pixel words, the offset banks, FINE_EN and the margins) change the double
column's input stages, the configuration, the validation table and the
reconfiguration unit, so the plan was reviewed in the same way before its
RTL was written. The reviewer had the requirements, the plan and this
specification, and no RTL. The tests named here are specified in the Test
plan, and this table does not record their results.

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - With ``D_fe`` 320 and offset -128, a hit at ``T`` 1,000 with ``F`` 0
       accepted at 1,004 corrects to 1,008. Extended to the internal
       timeline as a corrected 16-bit time, its age read (1,004 - 1,008)
       mod 2^16 = 65,532 ticks, so the entry never matched its window and
       the scan expired it without a loss word. With ``D_fe`` 0 every hit
       with a negative correction was lost.
     - Silent loss
     - The raw ``T`` is extended at acceptance, where the late check bounds
       its age, and the offset is subtracted from the extended time with
       the fine code appended, ``{T_cx, F_c} = {T_x, F} - sext(O)``. The
       pixel word carries ``T_cx`` in the hit's own epoch timeline. The
       late check and the hot-pixel count keep the raw ``T``.
     - ``fine_dfe_zero`` (hits at offsets -1 and -128 accepted 2 to 7
       ticks after ``T`` with ``D_fe`` 7, so that the corrected time lies
       after the acceptance tick, and all of them late after a switch to
       ``D_fe`` 0), ``fine_ts_reset_old_hit`` (an
       old-epoch hit at ``R - 1`` with offset -128, sent as ``R + 7`` in
       the old timeline), ``fine_offset_extremes`` (offsets -128, -1, 0, +1
       and +127 with fine codes 0 and 15, across a tick and across the
       timestamp wrap) and ``fine_window_edges`` (raw time inside a window
       and corrected time outside, and the reverse, on both inclusive
       edges).
   * - F2
     - A fixed margin of 8 ticks moved completeness, the release and the
       slice tiling whatever the offsets held. The release example moved
       from 8,584 to 8,592, which refuses a switch that the rules without
       fine time accept and gives an event to a VALIDATE that got a
       no-epoch run before, and the triggerless switch example gained a
       shifted first slice. Every directed test that pins a tick would
       fail.
     - Regressions fail
     - The epoch field FINE_EN (0x20 shadow, 0x28 active, reset 0, refused
       under the lock like every epoch field) turns the correction and its
       margin ``m_e`` on. With it clear the offsets are not applied and the
       margin is 0, so with FINE_EN clear in both banks the ports behave as
       before, except that pixel words carry the fine code. Completeness
       uses the margin of each claimed epoch, the release the old epoch's
       margin and the slice tiling the margin of each epoch. Offsets are
       written to the shadow bank through MASK_ADDR bit 5, refused under the
       lock, and kept off the strip groups.
     - Every earlier test, unchanged with FINE_EN clear.
       ``fine_switch_enable_on`` and ``fine_switch_enable_off`` (a switch
       that turns FINE_EN on or off), ``fine_switch_offsets`` (a switch
       that changes the offsets, with old- and new-epoch hits of one region
       in one window), ``fine_release_old_hits`` (a release with old-epoch
       hits corrected past ``X - 1``), ``fine_triggerless_switch``,
       ``fine_triggerless_ts_reset``, ``fine_validated_switch`` and
       ``fine_validated_ts_reset`` (hits corrected across the epoch
       boundary, each sent exactly once). The register side is covered by
       ``fine_locked_writes`` (FINE_EN and offsets written while locked),
       ``fine_bank_readback``, ``fine_strip_group_access`` and
       ``fine_hot_and_offset_bits`` (MASK_ADDR bits 6 and 5 together).
       ``triggerless_fine_256`` flips FINE_EN at three switches inside
       triggerless traffic, one of them a timestamp reset, and
       ``lossfree_fine_1`` runs random offsets word for word on the 8 + 2
       build. The full-load runs ``fullload_fine`` and ``reconfig_fine`` use
       random fine codes and offsets over the whole range, and the latter
       changes offsets and FINE_EN at its switches. The targets measured
       with FINE_EN clear must not move.
   * - F3
     - The plan put the 8-tick extreme at offset +127 with ``F`` 15, which
       gives ``T_c = T - 7``, so a completeness test built on it never
       reached the edge of the margin.
     - Test misses the edge
     - ``T_c - T`` runs from -8 ticks (offset +127 with ``F`` 0) to +8
       ticks (offset -128, any ``F``), and the specification states both
       ends.
     - ``fine_margin_ends`` (a short-latency validation with a hit at the
       late bound at offset +127 with ``F`` 0, and one at offset -128) and
       ``fine_offset_extremes``.

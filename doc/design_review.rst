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
     - Match-queue overflow assertion in every source, the formal proofs of the table (no broadcast without a credit) and of the match core (queue), the stalled-lane tests ``lossfree_stall_11`` and ``four_lanes_stall_12``, and ``pairs_full_queue`` (bursts of same-tick VALIDATE pairs while one readout queue is full and the lanes stall).
   * - R2
     - A focal-plane validation with large compensation was complete first
       and was broadcast before an older gamma validation, so its hits landed
       in the wrong event.
     - Data corruption
     - Strict slot-order broadcast. Every readout word carries its slot
       index, and the builder asserts it.
     - ``order_compensation`` (latency 100 with compensations 600 ticks apart), the formal table proof (strict slot order) and the builder's slot-index assertion in every test.
   * - R3
     - The horizon dropped a broadcast slot before the sources had matched
       it, and the inclusive early-edge hit was marked dead.
     - Silent loss
     - A slot stays in the horizon until its nonempty vector is back, and
       the horizon reaches the sources through the same register depth as
       the broadcast.
     - The formal table proof (``horizon`` task), the match-core proof (``prove``, with the pending-window and hold checks), and the unit tests that put edge hits at the window start while broadcasts are held.
   * - R4
     - With ``D_fe`` used exactly, a strip accepted on the last legal tick
       missed its cluster, and a short-latency broadcast compared before the
       last hits were written.
     - Loss or mismatch
     - Fixed input depth ``M_IN`` (16 ticks) in the specification. Clusters
       close ``CLUSTER_CLOSE`` (4) ticks after ``T + D_fe``, and windows are
       complete ``D_fe + M_IN`` after their end.
     - ``corner_late`` (pixels and a three-strip cluster accepted exactly ``D_fe`` late on the window edge at latency 100) and ``corner_strip_edge``.
   * - R5
     - Drops arrive out of ``T`` order, so a record of first and last ``T``
       missed a large-ToT hit dropped late, and a full record set merged
       epochs.
     - Missing loss flag
     - Drop records keep the modular minimum and maximum ``T`` and merge
       only within one epoch index.
     - ``corner_full_buffer``, the unit tests with out-of-order drops, and the loss-covered checks of ``fullload_1``, ``fullload_2`` and ``reconfig_1``.
   * - R6
     - A timestamp reset left slot times and the decoder's stamp in the old
       timeline, so windows landed far off and broadcasts stalled.
     - Critical
     - Every stored time is on an 18-bit internal tick count that the
       timestamp reset never touches. Only the time bus and the output words
       use an epoch's timeline, so nothing needs rebasing.
     - ``ts_reset_pending`` (resets with validations waiting in the table, one in the decoder and old-epoch windows open), ``reconfig_1`` (five timestamp resets under the stated load) and ``corner_reset``.
   * - R7
     - At short latency the old bank was released before a legal late
       old-epoch hit arrived, which was then judged by the next epoch.
     - Wrong-epoch judgement
     - Release also waits ``D_fe + M_IN`` past the last old tick, and a hit
       whose index names no live epoch is discarded and counted.
     - ``corner_switch_open`` and the handover proof (``prove``, unbounded by k-induction).
   * - R8
     - A VALIDATE lost to a CRC error or lock loss left a gap in the tags.
     - Broken invariant
     - The decoder tracks the next tag, and a gap becomes a lost run in the
       stream.
     - ``cmderr_1``, ``cmderr_2`` and ``cmd_errors_detail``, checked against the tag-continuity invariant.
   * - R9
     - Place and route of the 8 + 2 build is far beyond the flow's size.
     - Budget
     - ``make pnr`` runs unit by unit at the 8 + 2 size from one
       configuration and SDC.
     - ``make pnr``. The event builder and the reconfiguration unit meet every check at 8 + 2. The other units have not finished the flow (see the known issues in the README).
   * - R10
     - The event size rested on an unstated reading of the load.
     - Latency target
     - The load is 20 MHz of pixel hits, and every strip hit is budgeted as
       a word. Service frames yield to waiting events.
     - ``fullload_2`` on two lanes reports the 99th-percentile latency and the event sizes it saw.
   * - R11
     - Triggerless slices had no length bounds and could overrun two lanes.
     - Throughput
     - Slices are 256 to 1,024 ticks, and the builder skips an empty source
       with at most one idle cycle.
     - ``triggerless_256`` and ``triggerless_1024`` run the stated hit load on two lanes at both slice limits and report loss and slice latency. ``slices`` and ``slices_3`` cover the slice tiling and the cut at a switch.
   * - R12
     - Ten-word service frames forced counters that wrapped in milliseconds.
     - Monitor
     - 24-bit saturating counters, cleared when reported, in frames of at
       most 19 words.
     - ``monitor_service`` checks counter sums over several rotations against the model at moderate load, and ``monitor_fullload_1`` does the same at the stated validated-mode load. That test fails on one strip-group count, because the specification does not say whether a strip group counts strips or clusters, and it is listed with the known failures. ``service_defer`` holds a frame behind a run of events past ``SVC_MAX_DEFER``.
   * - R13
     - The VALIDATE layout and the decode time were not fixed.
     - Latency budget
     - One 16-bit VALIDATE frame, decoded in 8 cycles after its last bit.
     - The latency figure of ``fullload_2`` is measured from the last bit of each VALIDATE frame.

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
     - Specified in the front-end interface. The testbench front ends capture on a clock edge. No test can show an asynchronous capture fault, since the latch is outside the block.
   * - S2
     - Synthesis can merge the three identical configuration copies, which
       turns the voter into a wire.
     - Loss of protection
     - The synthesis scripts put a keep attribute on the three copies, and ``make synth`` fails unless every configuration bit has three copy flops in the netlist.
     - ``make synth`` (576 copy flops for 192 bits), and ``tmr_flip`` in ``make gls-test``, which flips one bit in each of the three copy flops of the 2 + 1 netlist in turn and checks the vote, the scrub and the correction counter.
   * - S3
     - A validation queued behind long backpressure can wait past half the
       16-bit range, so live hits looked older than the horizon.
     - Silent loss
     - Internal times are 18 bits, so a queued time can age 2^17 ticks. The
       worst backpressure case (16 full events on one lane) is about 63,000
       ticks.
     - ``corner_long_queue``: the 16th slot waits about 49,000 cycles and every expected hit comes out.
   * - S4
     - Strip clusters closing on the last tick of a window drain one per
       cycle and can miss a broadcast that only waited ``D_fe`` plus the
       close depth.
     - Silent loss
     - Two constants: clusters close ``CLUSTER_CLOSE`` after ``T + D_fe``,
       and windows count as complete (and old epochs as arrived) only
       ``M_IN`` after ``T + D_fe``, which covers a drain of eight clusters.
     - ``corner_strip_edge``.
   * - S5
     - Old-epoch drop records filled the set, so a new-epoch drop right
       after a switch had no record and its loss went uncounted.
     - Missing loss count
     - Every source keeps two drop records per epoch index.
     - ``corner_loss_switch``.
   * - S6
     - One run per slot could not hold refused, lost and refused tags in a
       row, nor refusals of two kinds.
     - Broken invariant
     - Each slot has one run per validation kind with first number, count
       and a set of reason flags.
     - ``corner_table_full`` (refused, lost and refused tags in one run) and ``runs_two_kinds`` (a VALIDATE run and a slice run on one slot, sent in kind order).

Code review
-----------

A later read of the RTL against the specification found five faults that
the plan reviews had not reached. The fixes changed the horizon bound of
validated mode and the command-line codes, so they are listed here in the
same form.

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
     - ``make slip-check`` (every slip of 1 to 15 bits over every SYNC and
       IDLE mix), ``cmd_slips`` and ``cmd_slips_2``.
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
     - The counter comparison at the end of every top-level test,
       ``monitor_fullload_1`` and ``corner_full_buffer``.
   * - C5
     - A bank that is triggerless from reset got a first slice of one tick,
       which shifted the tiling of the whole epoch.
     - Wrong windows
     - The slicer loads the slice length before it places the first slice.
     - An assertion on the first slice length in ``mel_vt_slicer``. No
       committed test starts a bank triggerless from reset (the reset mode
       is validated), so no run exercises it yet.

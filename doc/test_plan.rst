Test plan
=========

The block is checked at three levels. The match core, where most of the
hit-path bugs would hide, has a unit testbench with its own reference model.
The whole block is checked through its top-level ports against the C
reference model, which is written from the interface specification alone.
The ordering and ownership rules that simulation reaches least easily are
proved with SymbiYosys at small sizes, as the Formal proofs document
describes.

Top-level tests
---------------

Every top-level test plays a stimulus file through the front-end, command
and serializer models of the testbench. The testbench reports every
accepted hit and every command bit to the model and feeds every received
word to the checker. Below overflow the checker compares word for word. The
tests at the stated load in validated mode (``fullload_1``, ``fullload_2``,
the ``measure_`` runs, ``reconfig_1``, ``reconfig_36_switches``, ``monitor_fullload_1`` and
``fullload_reject``) run in loss-covered mode instead. There every received hit must be
expected, and every expected hit that is missing must be covered by a loss
count of its source in that event. A refused validation that the model
expected as an event is also accepted there, if its run word gives the full
table as the reason. The checker also checks the three invariants of
the specification on the received stream alone. A test passes only when
every expected word has arrived, and it fails when no word arrives for
200,000 cycles while words are still expected.

Every top-level test also compares every monitor counter with the model,
the four counters of each source (accepted, overflow, expired, truncated)
and the eighteen global counters. The testbench sums the counters that
service frames report. After each frame no sum may be above the model's
count, because the model counts an event on the earliest tick the chip can.
In loss-covered mode only the global counters are checked after each frame,
and the source counters only at the end.
After the drain the testbench sends SYNC frames on the stimulus line's frame
grid, writes 256 to SVC_INTERVAL and waits for one full rotation of frames
behind the first two, so every counter is reported after the traffic has
ended. Each sum must then lie between the model's count at the write and
its count when the frame arrived. The model counts an unclaimed hit as
expired on the first tick at which the Expiry horizon rule lets the chip
drop it. The accepted count is the hits stored in a double column and the
clusters stored in a strip group, as in the model. In loss-covered mode a
source's buffer can drop a few hits that the model stored, or keep a few
that it dropped, so there the accepted, expired and truncated counts may
differ from the model's only by that difference in overflow. A validation
that the block refused as full claims nothing, so a hit that the model gave
only to refused validations expires in the block. The checker counts such
hits per source, once each, leaving out any hit that another slot holds for
certain, and raises the top of the expired range by that count in both
compares. The truncations of a refused validation lower the bottom of the
truncated range in the same way. Global counter
12 is compared with the upsets that the testbench deposited. Only
``hang_watchdog`` compares no counter, because it stops the strobes and ends
when its watchdog fires.

The tests of the second-level reject set L2_HOLD, and every other test
keeps it at 0 and sends no REJECT. The model gives every VALIDATE slot its
hold end and keeps the tag records. It expects a REJECT applied before its
slot's ready tick to be taken, and it knows an unmatched REJECT exactly.
For a REJECT applied later the checker follows the stream, where a rejected
run word in place of the event means taken and the event means late, and
counters 13 and 14 must agree with what the stream showed. Because skip and drain look
the same in the stream, per-source counter 2 is then accepted with or
without the hits that only the rejected slot claimed.

The tests at the stated load and the reconfiguration tests keep HOT_LIMIT
at 0, so their loss, latency and reconfiguration figures are taken with
automatic masking off. Only ``fullload_hot`` runs that load with hot pixels.

Tests that track register writes also check when service frames leave.
The testbench follows the due times that the SVC_INTERVAL writes give,
including a change from one nonzero interval to another, which keeps the
count. The ports do not show the cycle in which the framer takes a word, but
the specification bounds it (Output lanes, Words at the lanes) by the
strobe of the block that carries the word's last bit and by the eleventh
latest strobe of the blocks before it in the striped stream. The testbench
takes the strobe of the block eleven places before it in the striped stream
as the lower bound instead, which can be later than the take after the lane
count drops while a lane above the new count is stalled (Known issues in
the README). The testbench numbers the blocks as it receives them, and the
checker records the tick at which the model placed each slot, which gives
the tick from which each slot's event waits (Output lanes, Word sources and
priority). These checks run in exact mode only, except the second, which
also runs in loss-covered mode (``monitor_fullload_1``):

- Every due time from the cycle before a frame's head arrived on makes a
  next frame, built by one cycle after that due time or by the arrival of
  the previous frame's last word, whichever is later. The sums after that
  frame must not pass the model's counts in that cycle.
- A frame must not be taken before the second cycle after its due time,
  when its head is first offered.
- A frame that is not yet overdue must not be taken once the next slot
  still to arrive is waiting. With ``SVC_MAX_DEFER`` at 0xFFFF it must wait
  behind every ready slot.
- The framer must not take an event header once the waiting frame is
  overdue, counted from the latest cycle in which it can have been built
  and the largest ``SVC_MAX_DEFER`` in force.

Both directions are checked only where the bounds are sure, so a frame that
leaves a few blocks early or late can still pass. The exact cycle in which a
frame is built is pinned by MON_DATA_LO reads in ``mon_service_clear`` and
``service_interval_change``.

Each test runs once, on one of two builds of the testbench. Most run at the
full size of 64 double columns and 8 strip groups, among them every test at
the stated load, the register and mask maps, the monitor's readout of every
source, and the directed cases that use more sources than the small build
has. The tests listed below run at 8 double columns and 2 strip groups on
the coverage build instead, so their runs also give the coverage figures
(see Coverage and mutants below). They make the same checks there as at
full size. A directed case is folded onto the small build (double column
``d`` on ``d mod 8``, strip group ``g`` on ``g mod 2``) and is placed there
only when no two of its sources land on one, seeded random traffic of the
absent sources is dropped, and a scripted test is drawn for the small build
by ``mel_stim.py --dc 8 --sg 2``. The tests on the coverage build are:

- directed cases ``corner_drop_order``, ``corner_edges``,
  ``corner_full_buffer``, ``corner_loss_switch``, ``corner_strip_edge``,
  ``corner_switch_open`` and ``self_mask_switch``;
- seeded tests ``lossfree_1``, ``lossfree_2``, ``cmderr_1``, ``cmderr_2``,
  ``knobs_short_latency``, ``knobs_four_lanes``, ``self_validation_3``,
  ``slices_3`` and ``lossfree_fine_1``;
- scripted tests ``tmr_scrub``, ``lane_changes``, ``lane_changes_2``,
  ``cmd_errors_detail``, ``noepoch_runs``, ``runs_two_kinds``,
  ``runs_three_kinds``, ``runs_full_slices``, ``ts_reset_pending``,
  ``pairs_full_queue``, ``service_defer``, ``service_overlap``,
  ``service_defer_never``, ``service_defer_zero``, ``compensation_writes``,
  ``cmd_slips``, ``cmd_slips_2``, ``truncation_counters``,
  ``release_lock_edge``, ``slices_lane_flip``, ``runs_tag_wrap``,
  ``order_self_validate``, ``self_pulses_ts_reset``, ``status_epoch_wrap``,
  ``status_release_edge``, ``service_lane_changes``, ``switch_lead_edges``
  and ``register_ignored_accesses``;
- scripted tests of the release gap and of claims of a released epoch
  ``gap_switch``, ``gap_switch_backlog``, ``gap_ts_reset``,
  ``gap_ts_reset_backlog``, ``gap_window_write``,
  ``gap_window_write_backlog``, ``gap_mask_write``,
  ``gap_mask_write_backlog``, ``gap_validate_old_only``,
  ``gap_validate_old_only_backlog``, ``gap_status_read``,
  ``gap_status_read_backlog``, ``gap_request_before``,
  ``gap_request_after``, ``old_claim_released``, ``self_claim_released`` and
  ``validate_release_edge``;
- tests of the second-level reject ``reject_in_hold``,
  ``reject_drain_backed_up``, ``reject_sweep_fire``, ``reject_sweep_start``,
  ``reject_busy_run_tag``, ``reject_lost_tag``, ``reject_sent_tag``,
  ``reject_tag_twice``, ``reject_refused_tag``, ``reject_self_number``,
  ``reject_truncated``, ``reject_loss_words``, ``reject_with_runs``,
  ``reject_epoch_switch``, ``reject_release``,
  ``reject_switch_end_of_epoch``, ``reject_ts_reset``, ``reject_table_full``,
  ``reject_service_frame``, ``reject_crc_error``, ``reject_bad_bits`` and
  ``l2_hold_write``;
- tests of automatic hot-pixel masking ``hot_limit_edge``,
  ``hot_spread_boundary``, ``hot_boundary_sweep_1``,
  ``hot_boundary_sweep_15``, ``hot_restart_sweep_1``,
  ``hot_restart_sweep_15``, ``hot_interval_clamp``, ``hot_limit_zero``,
  ``hot_counter_select``, ``hot_strip_group_access``, ``hot_gap_sweep``,
  ``hot_gap_sweep_backlog``, ``hot_gap_sweep_backlog_2``,
  ``hot_gap_sweep_stall``, ``hot_read_clear``, ``hot_clear_locked``,
  ``hot_and_mask``, ``hot_old_epoch_window``, ``hot_ts_reset`` and
  ``hot_reset_mid_interval``;
- directed fine-time tests ``fine_offset_extremes``, ``fine_window_edges``,
  ``fine_margin_ends``, ``fine_dfe_zero``, ``fine_ts_reset_old_hit``,
  ``fine_locked_writes``, ``fine_bank_readback``,
  ``fine_strip_group_access``, ``fine_hot_and_offset_bits``,
  ``fine_switch_offsets``, ``fine_switch_enable_on``,
  ``fine_switch_enable_off``, ``fine_release_old_hits``,
  ``fine_triggerless_switch``, ``fine_triggerless_ts_reset``,
  ``fine_validated_switch``, ``fine_validated_ts_reset``,
  ``triggerless_late_bound``, ``triggerless_newly_live``,
  ``fine_dfe_zero_accept``, ``fine_margin_slice_order``,
  ``fine_mode_off_release``, ``fine_short_last_slice``,
  ``fine_off_release_tie``, ``fine_off_release_arrival``,
  ``slice_complete_on_switch``, ``slice_complete_after_switch_fine``,
  ``slice_complete_on_ts_reset`` and ``slice_complete_on_ts_reset_fine``;
- tests of how long entries and epoch indices stay in use
  ``free_order_triggerless``, ``free_order_validated``,
  ``free_order_strip``, ``stale_index_switch``, ``stale_index_ts_reset``,
  ``stale_index_strip``, ``stale_index_late``,
  ``stale_index_release_ts_reset``, ``stale_index_release_switch`` and
  ``stale_index_release_late``, and of slots that wait
  behind stalled lanes ``stall_half_range``, ``far_record_expiry``,
  ``release_after_far_stall``, ``release_long_after_fe_wait``,
  ``far_window_late_hit`` and ``far_window_far_hit``.

The list is ``SMALL_TESTS`` in ``dv/run_tests.sh``. A test added to the
runner runs at full size unless it is put on that list. ``make test`` runs
both shares, ``make test-full`` only the full-size one and ``make coverage``
only the other.

CI runs the full-size share through ``make test-ci``, which leaves out the
long load runs because they take most of the time of that share. These are
``fullload_2_3`` to ``fullload_2_8`` with the pool ``fullload_2`` of all
eight runs, ``fullload_reject_1`` with its pool ``fullload_reject``,
``reconfig_1`` and ``fullload_hot``. They are listed as ``LONG_TESTS`` in
``dv/run_tests.sh``, and only ``make test-full`` runs them. Every other
full-size test runs in both targets, and both run ``make slip-check`` and
``make checker-test`` first. The runner of ``make test-ci`` names every test
and pool that it left out in one line before its totals, so a long run
never drops out of a result without notice.

CI still measures the three stated targets, on shorter runs. The first two
runs of ``fullload_2`` are pooled as ``fullload_2_pair`` for loss and
latency, and ``reconfig_36_switches`` takes the reconfiguration profile
through 36 switches. Both are described in the table below. ``make
test-full`` runs them too, so it still holds every full-size test.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it covers
   * - ``lossfree_1``, ``lossfree_2``, ``lossfree_dense_21``
     - Validated mode on one lane with loss-free traffic, exact agreement
       (``lossfree_dense_21`` at 100 kHz of validations)
   * - ``lossfree_stall_11``, ``four_lanes_stall_12``
     - Serializer strobes delayed at random (one lane, and four lanes with
       skew at 5 MHz of pixel hits), so the lanes hold back the framer and
       the builder. At 10 kHz of validations they carry about three events
       each, so no broadcast waits for a credit, and the credit limit is
       left to ``pairs_full_queue``
   * - ``cmderr_1``, ``cmderr_2``, ``cmd_errors_detail``
     - CRC errors (bit flips in 2% of IDLE and 8% of VALIDATE frames), two
       one-bit slips, register writes cut short by a VALIDATE, lock from
       every bit offset, lock loss by four CRC errors, stray DATA frames,
       REJECT frames with payload bits 7:6 set (bad opcodes) and two
       switches back to back, of which at least one is refused, with tag
       accounting and the error counters
   * - ``corner_wrap``
     - A window straddling the timestamp wrap
   * - ``corner_edges``
     - Validations landing exactly on both inclusive window edges, and hits
       one tick outside each edge
   * - ``corner_same_tick``
     - Two validations on one tick from the gamma array and the focal plane
   * - ``corner_full_buffer``
     - Forty hits into one double column inside one window, so the buffer
       is full when two validations match it and loss words follow. The
       eight hits that are dropped arrive in ``T`` order
   * - ``corner_late``
     - Hits and a three-strip cluster accepted exactly ``D_fe`` after ``T``
       on the window edge at short latency, and one tick later
   * - ``corner_strip_edge``
     - Eight strip clusters on the last tick of a window at short latency
   * - ``corner_strip_order``
     - Strip clusters on both sides of a switch that lowers ``D_fe`` from 900
       to 320. The old-epoch cluster has the earlier ``T`` but closes about
       530 ticks after the new-epoch one, and the event lists the clusters
       of each group in closing order, the new-epoch cluster first
   * - ``corner_switch_open``
     - An epoch switch while old-epoch windows are open, with the last
       old-epoch hit accepted ``D_fe`` after its tick. Both epochs are
       validated, so the horizon, not the ``D_fe`` wait, keeps the old bank
       live until well after that hit
   * - ``corner_loss_switch``
     - A drop right after a switch while the old epoch's drop records are
       in use
   * - ``corner_release_race``
     - Pixels and strips of the live epoch accepted in the cycle the old
       epoch is released
   * - ``corner_table_full``
     - A full table: refused, lost and refused VALIDATEs in a row in one run
   * - ``corner_long_queue``
     - Sixteen events of 256 hits on one lane. At about 3,100 cycles per
       event on one lane the last slot waits about 46,000 cycles before it
       is built, which is past half the 16-bit range. Twelve more VALIDATEs
       and fresh hits follow while the backlog drains
   * - ``corner_hit_cap``
     - An event of more than 255 hits, with truncation counts and flags
   * - ``corner_reset``, ``reset_alone``
     - A reset in mid-traffic, with a pixel and a strip offered in the first
       cycle after it ends and an older hit captured before the reset and
       offered after it, which is late, and a reset of a quiet block. In
       both the first SYNC frame starts in the first cycle after the reset.
       The first command comes only after 24 SYNC frames (an ID read in
       ``reset_alone``, a VALIDATE in ``corner_reset``), so the earliest
       decode after a reset is left to ``reset_mid_traffic``
   * - ``self_validation``, ``self_validation_3``
     - Self-validation mode with the strip OR, masks and hold-off
   * - ``slices``, ``slices_3``
     - Triggerless slices, and the last slice cut short by a switch
   * - ``knobs_short_latency``, ``knobs_four_lanes``
     - Short latency and four lanes set by an epoch switch before traffic
   * - ``fullload_1``, ``fullload_2``
     - The stated load (20 MHz pixel hits, 50 kHz per strip, 100 kHz
       validations, ``L`` = 4,095, a 1 us window) on two lanes, reporting
       the loss fraction, the 99th-percentile and maximum latency and the
       event sizes. Both fail at 0.2% loss or more and at a 99th-percentile
       latency of 667 cycles (2 us) or more. ``fullload_1`` runs 300,000
       ticks of traffic. ``fullload_2`` is eight runs of 500,000 ticks on
       seeds 21 to 28 (``fullload_2_1`` to ``fullload_2_8``), which run side
       by side and each pass or fail on their own limits as above. Each run
       also writes the latency of every validation it measured
       (``+latency_file``), and ``dv/pool_load.py`` takes all eight
       together as one more result, ``fullload_2``. It fails when the pooled
       loss or 99th percentile misses the same limits, below 1,100
       validations or 34,000 in-window hits in all, when a latency file
       is missing or cannot be read, or when the pool does not get exactly
       its eight runs. Runs 3 to 8 and the pool of eight run only in
       ``make test-full``
   * - ``fullload_2_pair``
     - The load measurement of CI. ``fullload_2_1`` and ``fullload_2_2``
       are pooled by ``dv/pool_load.py`` as for ``fullload_2``, with the same
       loss and latency limits, and the least sample sizes of the eight runs
       scaled to two (275 validations and 8,500 in-window hits). It fails
       unless it gets exactly those two runs
   * - ``measure_lanes_1``, ``measure_lanes_4``
     - The same load on one and on four lanes in one run each of 3.5
       million ticks on seed 2, run by ``make measure`` outside CI, with
       the same loss limit and failing below 1,000 measured validations
   * - ``reconfig_1``
     - 200 epoch switches and five timestamp resets under the stated load,
       changing latency, window, masks, ``D_fe``, mode and lane count. Any
       hit judged by the wrong epoch, any lost validation and a loss of 0.2%
       or more of the in-window hits fail the test. An expected hit that is
       missing counts as lost even when a loss word covers it. The
       stimulus runs for 830,784 ticks, and only ``make test-full`` runs it
   * - ``reconfig_36_switches``
     - The reconfiguration run of CI. The profile of ``reconfig_1`` on
       seed 2, with 36 epoch switches and one timestamp reset in 164,816
       ticks of stimulus, changing the same settings under the stated load.
       The checker fails it on the same three conditions as ``reconfig_1``
   * - ``fullload_fine``
     - The load, seeds and limits of ``fullload_2`` (runs
       ``fullload_fine_1`` to ``fullload_fine_8``, pooled as
       ``fullload_fine``) with ``FINE_EN`` set, a random fine code on every
       pixel hit and a random offset in every region of the 64 double
       columns. Each run and the pool fail at 0.2% loss or more and at a
       99th-percentile latency of 667 cycles or more, and the pool also
       below 1,100 validations or 34,000 in-window hits. The eight runs
       double the time of the full-size tests, so ``make load-fine`` runs
       them outside CI from their own seed list
   * - ``reconfig_fine``
     - ``reconfig_1`` on the same seed with fine codes. Every region starts
       with a random offset, each epoch draws ``FINE_EN`` at random, and one
       to four regions get new offsets before each switch. It fails on the
       same three conditions as ``reconfig_1``. Every ``FINE_EN`` write is
       read back, because a write that lands in the release gap is decided
       for the model by its readback. It runs
       outside CI in ``make load-fine``, to keep the two-core CI run within
       its budget
   * - ``triggerless_fine_256``
     - ``triggerless_256`` with ``FINE_EN`` set, random fine codes and
       offsets, and three switches inside the traffic that each flip
       ``FINE_EN`` and move a few offsets. The middle one is a timestamp
       reset. The run is compared word for word, and any run record or loss
       word fails it, so every hit must land in one slice of its own epoch
   * - ``lossfree_fine_1``
     - Traffic at 4 MHz of pixel hits, 40 kHz of validations and a
       1,024-tick window on the 8 + 2 build, with ``FINE_EN`` set and random
       offsets in every region of its eight double columns, compared word
       for word. After the traffic it reads one region's offset from both
       banks, writes and reads the offset of strip group 64 and an address
       with ``MASK_ADDR`` bits 6 and 5 both set, then turns ``FINE_EN`` off
       and on again by two switches. An offset write right after the first
       switch meets the lock, and the active ``FINE_EN`` and both banks of
       that region are read in each epoch
   * - ``tmr_scrub``
     - Upsets of single configuration copies under traffic, an upset of two
       copies of one bit (which moves the vote until the register is
       written again), then one upset of every bit of the struct, with the
       vote, the scrub and the correction counter
   * - ``monitor_service``
     - Several rotations of service frames under traffic with masked, late
       and no-epoch hits and command errors, their format and counter sums
       against the model, and a MON_DATA read of every counter of every
       source, expired hits included
   * - ``registers_map``
     - Every register, refusals while locked, and mask words in both banks
   * - ``lane_changes``, ``lane_changes_2``
     - Live lane-count changes at epoch boundaries under stalled strobes
   * - ``order_compensation``
     - Latency below ``D_fe`` with the two sources' compensations 600 ticks
       apart, so each focal-plane validation is complete before the older
       gamma one and must still follow it
   * - ``noepoch_runs``
     - VALIDATEs while no live epoch is in validated mode, each refused
       with a no-epoch run
   * - ``runs_two_kinds``
     - Sixteen VALIDATEs at latency 0 and ``D_fe`` 1,023 fill the table
       across a switch to triggerless mode at tick 7,000. The mode writes
       go in after epoch 0 is released at tick 6,291, because the shadow is
       locked until then. The youngest slot collects a refused slice, then
       refused, lost and refused tags, then two more refused slices with
       one more refused tag between them, so it opens its slice run first
       and must still send its VALIDATE run first. After a switch back to validated mode, a burst of 17
       VALIDATEs leaves a run alone on the youngest slot, and a register
       read behind it is answered only when the run word closes that slot
   * - ``runs_three_kinds``
     - Sixteen self-validations (``SELF_DELAY`` equal to ``L``, ``D_fe``
       1,023) hold every slot. The youngest slot collects refused
       self-validations, then two refused slices after a switch to
       triggerless mode, and between them VALIDATEs refused with the
       no-epoch reason and a tag lost on the line. It must send its
       VALIDATE, self-validation and slice runs in that order, each with its
       reasons and count
   * - ``runs_full_slices``
     - A full table of VALIDATEs across a change from validated to
       triggerless mode, with the switch placed after the release of
       epoch 0. The youngest slot collects a refused slice, then refused,
       lost and refused tags, then two more refused slices with one more
       refused tag between them, so its VALIDATE run goes out ahead of its
       slice run and both carry the full reason
   * - ``ts_reset_pending``
     - Two timestamp resets, each with validations waiting in the table for
       their windows, a VALIDATE in the decoder across the restart and
       old-epoch windows still open
   * - ``pairs_full_queue``
     - Four bursts of eight VALIDATE pairs with the same ``V`` (gamma array,
       then focal plane) on two lanes with stalled strobes. Every validation
       claims the same 30 hits of one double column, so its readout queue
       fills and the pairs meet a stalled copier
   * - ``service_defer``
     - A service frame that falls due during a run of sixteen 240-hit events
       on one lane. A counter read in the middle of the run adds up only
       when the frame went out once ``SVC_MAX_DEFER`` had passed
   * - ``service_overlap``
     - Service frames every 100, 150 and 230 cycles on one lane while hits
       on every source and late hits move the accepted, expired and late-hit
       counters (no VALIDATE is sent, so no hit is claimed). A group frame
       takes longer than the interval to leave, so the next frame falls due
       while it is still out and must be built as soon as its last word has
       been accepted, carrying only the counts up to then
   * - ``service_defer_never``
     - ``SVC_MAX_DEFER`` at 0xFFFF under randomly stalled strobes, which
       stretch the run of sixteen 240-hit events past 2^16 cycles, with a
       frame falling due early in the run. Every slot is ready by then, so
       the frame must arrive behind all sixteen events
   * - ``service_defer_zero``
     - ``SVC_MAX_DEFER`` at 0 with a frame falling due every 3,001 cycles
       during the run of sixteen 240-hit events. Each frame is overdue before
       the event it fell due in ends, and must go out ahead of the next one
   * - ``service_interval_change``
     - SVC_INTERVAL changed five times between nonzero values, from 700
       to 483, 932, 302, 529 and 309 cycles. The changes to 302 and 309 come
       after the new interval has already passed since the last due time,
       so the next frame falls due in the following cycle. Late hits fill a
       global counter before the global frame after each change, and a
       MON_DATA_LO read of it fails in the frame's build cycle when the
       frame was built a cycle early (changes to 483 and 302) and one cycle
       later when it was built a cycle late (932, 529 and 309)
   * - ``monitor_fullload_1``
     - Service frames every 1,500 cycles at the stated validated-mode load on
       two lanes, then every counter except the expiry counters read back
       against the model
   * - ``compensation_writes``
     - COMP_GAMMA and COMP_FOCAL written up and down while VALIDATEs flow,
       with a VALIDATE in the frame before and after each write and hits on
       and one tick outside the window edges of each
   * - ``cmd_slips``, ``cmd_slips_2``
     - Slips of 1 to 15 bits, dropped and repeated, while the host sends
       only SYNC and IDLE frames. Lock must be lost and found again without
       host action, and every VALIDATE is decoded or reported as lost
   * - ``mon_snapshot``
     - MON_DATA_LO and MON_DATA_HI read pairs of a counter that counts about
       32 a cycle, with carries between the two reads, a HI read before any
       LO read and a MON_SEL write between the two reads
   * - ``truncation_counters``
     - One event past the 255-hit cap, then the accepted, overflow and
       truncated counters of every source
   * - ``open_clusters_counters``
     - The same with more than eight strip clusters open at once in every
       group, so strips are dropped on the full cluster table
   * - ``counter_select``
     - MON_SEL values past the last global counter, which read zero
   * - ``triggerless_256``, ``triggerless_1024``
     - Triggerless mode at the stated hit load on two lanes at both
       slice-length limits, compared word for word. Any run record or loss
       word fails the test, so no slice may be refused and every hit must be
       streamed. The result line reports the slice latency (from the tick
       the slice is placed in the table to the strobe that takes its
       trailer)
   * - ``triggerless_first_switch``, ``triggerless_first_ts_reset``
     - The line locks at the earliest frame check after reset, MODE is
       written in the first decoded frame, and the triggerless bank becomes
       current by a switch at the shortest lead (first tick 225) or by a
       timestamp reset (first tick 132). Hits stream through six slices,
       including the epoch's first tick and both sides of the first slice
       boundary, with one VALIDATE whose window ends on the old epoch's last
       tick. The slicer's assertion on the first slice after reset is not
       reached, because MODE resets to validated and the switch restarts the
       slicer
   * - ``reset_mid_traffic``
     - ``rst_n`` low for three cycles while events leave on two lanes,
       service frames run, a read is in flight and an accepted switch is not
       yet due. A pixel and a strip are accepted in the first cycle after
       the release, the line locks at the earliest check, and STATUS, ID,
       LATENCY and ACT_LANES are read in the first decoded frames. Ready is
       checked low and the lanes send IDLE blocks during the reset
   * - ``ts_reset_first_tick``
     - Two timestamp resets under traffic, with pixels and strips stamped
       on the new timeline's first tick and the tick before it, one of each
       accepted on the first tick, STATUS read in the frame after the
       TS_RESET frame, a refused switch and a VALIDATE window across the
       restart
   * - ``mon_service_clear``
     - The global service frame is built one cycle before, in the cycle of,
       and 1, 8 and 16 cycles after a MON_DATA_LO read of a counter past
       2^16. The LO and HI replies must hold only what was counted before
       the frame that cleared the counter
   * - ``release_backlog``
     - Twelve VALIDATEs on one lane claim the same 250 old-epoch hits after
       a switch and again after a timestamp reset. A switch and a timestamp
       reset placed after the old bank's own bounds, but before those events
       have left, fall in the release gap, so the model follows the outcome
       on ``time_bus`` and STATUS must agree with it. A switch after the
       backlog is accepted
   * - ``self_mask_switch``
     - Prompts of one strip that is masked in one of two epochs, three
       ticks and one tick before two switches in self-validation mode. The
       strip OR takes the mask of the epoch current at the pin tick
   * - ``reply_queue_full``
     - Six register reads in consecutive frames while three 250-hit events
       leave on one lane. Four replies are queued, the fifth and sixth reads
       get no reply and count in global counter 11, and a later MON_DATA_HI
       is checked against the model
   * - ``corner_drop_order``
     - A double column and a strip group on a full cluster table each drop
       three hits in ``T`` order, then a large-ToT hit 100 and 45 ticks
       older. A 21-tick window claims that hit and stored hits of its source
       but none of the three younger drops, a second one claims the three
       pixels dropped in order, and the test runs exact, so each loss word
       must lie between the model's drops in the window and its overlapping
       records
   * - ``corner_self_release``
     - A switch out of a self-validation epoch (L 100, W 50, so that
       ``L + W + 8`` is below ``D_fe + M_IN``) with a pixel and a strip
       stamped on ``X - 1`` and accepted ``D_fe`` late. Both must be stored
       under the old epoch, a switch arriving before the ``D_fe + M_IN``
       wait has passed must be refused, and STATUS shows the old epoch live
       and then released
   * - ``mode_off_switch``
     - A switch from validated mode into an epoch in mode off while
       old-epoch windows are open and hits flow, and back to validated mode.
       VALIDATEs in the off epoch claim only the old epoch, with windows on
       both edges of its last tick and one wholly past it, and their headers
       carry the off epoch and its lane count. After the release they are
       refused with no-epoch runs. Off-epoch hits are stored and expire,
       masked, late and released-index hits are counted, and no off-epoch
       hit appears in an event. Leaving the off epoch, whose horizon follows
       the current tick, a hit and a strip accepted ``D_fe`` late are still
       stored, a switch and a write that arrive before the ``D_fe + M_IN``
       wait has passed are refused, and STATUS shows the old epoch live and
       then released
   * - ``status_before_switch``
     - STATUS read in ticks ``X - 17``, ``X - 1`` and ``X + 15`` around a
       switch, and the read in tick ``X - 1`` must already show the new
       epoch. Then sixteen switches at short latency, each changing one
       bank field, with that field read through 0x10 to 0x1F in ticks
       ``X - 17``, ``X - 1`` and ``X + 15``, so the read in tick ``X - 1``
       must already see the bank choice of tick ``X``
   * - ``release_gap``, ``release_gap_ts_reset``
     - A switch, or a timestamp reset, that reaches the reconfiguration
       unit inside the release gap, about 80 ticks after the old epoch's own
       bounds allow the release and several hundred ticks before the
       trailer of the last claiming event (40 hits on one lane) has left.
       The model follows the outcome that ``time_bus`` shows, and STATUS
       reads, a later event with its header epoch and counter 10 must agree
       with it. A switch before the gap must be refused
   * - ``release_gap_backlog``
     - The switch inside the release gap while six 250-hit events wait on
       one lane with stalled strobes, then new-epoch hits, an event and
       STATUS reads after the backlog
   * - ``gap_switch``, ``gap_switch_backlog``
     - On the 8 + 2 build, a switch that reaches the reconfiguration unit
       at tick 6,800, about 100 ticks into the release gap of an epoch with
       ``L`` 4,095 and ``W`` 332 switched out at 1,201. Without a backlog the
       gap is held by one 40-hit event on one lane, and with it by six
       240-hit events on a stalled lane. Service frames run every 100 cycles
       while the switch waits for its tick. The outcome that ``time_bus``
       shows must agree with STATUS reads, with counter 10 and with the
       epoch that judges later hits. The block takes the switch without a
       backlog and refuses it with one
   * - ``gap_ts_reset``, ``gap_ts_reset_backlog``
     - The same gaps with a timestamp reset in tick 6,800, taken without a
       backlog and refused with one
   * - ``gap_window_write``, ``gap_window_write_backlog``
     - A WINDOW write in tick 6,800 of the gap, read back after the gap with
       counter 11, and then judged by the next epoch's window, which holds
       two of three edge hits at ``W`` 100 and all three at 300. Carried out
       without a backlog and refused with one
   * - ``gap_mask_write``, ``gap_mask_write_backlog``
     - A MASK_DATA write of one pixel in tick 6,800 of the gap, read back
       from the shadow bank after the gap, with counter 11, and a hit on the
       pixel in the next epoch, which must be masked exactly when the write
       was carried out
   * - ``gap_validate_old_only``, ``gap_validate_old_only_backlog``
     - The new epoch is off, so a VALIDATE placed in the gap claims the old
       epoch alone. It must come as an empty event while the old epoch is
       held and as a no-epoch run once it is released, with one VALIDATE
       before the gap that must get an event and one after it that must get
       a run
   * - ``gap_status_read``, ``gap_status_read_backlog``
     - STATUS, LATENCY (0x10) and MASK_DATA of the old index read in four
       frames of the gap, where the old and the active bank differ. Every
       reply must fit one release tick, together with the requests before it
   * - ``gap_request_before``
     - A switch that reaches the unit in tick 6,692, the gap's first tick,
       which must be refused, and a STATUS read before it
   * - ``gap_request_after``
     - A switch, a WINDOW write and a STATUS read after the trailer that
       held the gap has left, which the lock alone decides: the write is
       carried out and the switch is taken
   * - ``old_claim_released``
     - An old epoch with ``L`` 0, ``W`` 20 and ``D_fe`` 1,023 switched out
       at 7,500 to one with ``L`` 50 and ``W`` 60, and VALIDATEs with ``V``
       7,600 and 7,892 whose old windows lie after 7,499. The release at
       8,584 comes before those windows would be complete with the old
       ``D_fe``, so both slots drop their old claims at 8,588 and are
       complete then. Events are compared word for word
   * - ``self_claim_released``
     - A strip OR at 8,100 in a self-validation epoch (``L`` 4,000, ``W``
       100, ``SELF_DELAY`` 4,100) that claims the old self-validation epoch
       (``L`` 1,000, ``W`` 100, switched out at 8,000) over 11,100 to
       11,200. The old epoch is released at 9,117, so the claim is dropped
       from 9,121 and the slot is complete then, with the four new-epoch
       hits of 8,100 to 8,200. A validated epoch takes the old index at
       9,600, and its hits stamped from 11,100 to 11,200 must appear only in
       the two VALIDATE events that claim them. Events are compared word for
       word. Run against the RTL from before the block dropped such claims,
       the self-validation event carried the six later hits and the test
       failed
   * - ``validate_release_edge``
     - Four rounds that end a validated epoch (``L`` 0, ``W`` 5, ``D_fe``
       40) with a switch to an off epoch, so the bound fixes ``r`` at ``X +
       1,069``, and place one VALIDATE at ``r - 1``, ``r``, ``r + 1`` and
       ``r + 2``. The first three must give empty events with the off
       epoch's header and the last a no-epoch run
   * - ``release_edge_hits``
     - Eleven old-epoch pixels stamped on ``X - 1`` and accepted one per
       tick from six ticks before to four ticks after the release of an off
       epoch with ``D_fe`` 40, which the ``D_fe + M_IN`` wait fixes. Global
       counters 3 and 5 must count the hits before the release as late and
       the rest as no-epoch discards
   * - ``switch_window_past_end``
     - Two switches that raise the latency (``L`` 0 to 600, then ``L`` 0
       with ``D_fe`` 600 to ``L`` 400), with hits of both epochs around
       each. Each is followed by a VALIDATE whose old-epoch window straddles
       the switch and two whose old-epoch window lies wholly after it while
       the old epoch is still live. Such a slot is complete only once its
       empty old-epoch window is, up to 587 ticks later than without that
       window. Service frames run back to back on four lanes, so a frame
       sent in that time must pass the yield check, and the event must not
       arrive ahead of it
   * - ``release_lock_edge``
     - Thirty epochs, each ended by a timestamp reset, whose own bound fixes
       the release tick ``r``: the ``D_fe + M_IN`` wait in mode off, the
       validated bound at latency 0 and the self-validation bound at latency
       292. The epoch's ``D_fe`` or window puts one request on an exact
       tick: STATUS at ``r - 1`` to ``r + 2``, and a shadow write, a switch
       and a timestamp reset at ``r`` and ``r + 1``. STATUS must show the old
       epoch gone from ``r - 1`` on and the lock clear from ``r + 1``, a
       request at ``r`` must be refused and one at ``r + 1`` carried out, and
       two old-index pixels accepted at ``r - 1`` and ``r`` must count as
       late and as a no-epoch discard
   * - ``slices_lane_flip``
     - A switch from a triggerless epoch of 1,024-tick slices, ``D_fe``
       1,023 and two lanes to one of 256-tick slices, ``D_fe`` 40 and four
       lanes. The old epoch's slices are placed up to 1,040 ticks after
       their end, so they interleave with the new ones, and the lanes go
       from two to four and back with each. One old slice is placed on the
       same tick as the first new one and must leave first, the old epoch's
       last slice is cut short at the switch, and neither epoch's slices
       hold hits of the other. VALIDATEs meanwhile are refused with the
       no-epoch reason, one tag is lost on the line, and their run words
       change no lanes
   * - ``runs_tag_wrap``
     - Run words whose tags cross from 63 to 0, at lane changes. After a
       switch to four lanes at latency 0 and ``D_fe`` 1,023 the first
       VALIDATE carries tag 40, so a lost run of tags 0 to 39 leaves on the
       one lane in use before its event changes the lanes. Sixteen
       VALIDATEs with windows that overlap by five ticks fill the table, and
       the youngest slot's run collects tags 56 to 63 and 0 to 3 as full and
       lost. After a switch back to one lane, a lost run of 62 tags from 4
       across the wrap to 1 leaves on four lanes ahead of the event that
       changes them
   * - ``order_self_validate``
     - Slot order across kinds. After a switch from validated mode to
       self-validation (``SELF_DELAY`` 1,500, ``L`` 300, ``W`` 100), each
       strip pulse gives a slot that completes about 1,530 ticks after it.
       VALIDATEs between the pulses claim only the old validated epoch at
       latency 4,095, so they are complete at once, and each must still
       leave behind every self-validation placed before it. Neither kind
       claims hits of the other's epoch
   * - ``self_pulses_ts_reset``
     - Strip pulses on every pin tick across a timestamp reset between two
       self-validation epochs with different delays, hold-offs, latencies
       and lane counts. With the old hold-off of 3, pulses are taken five
       ticks before the restart, with the old bank and timeline, and on the
       old epoch's last tick, with the new ones, because the epoch that
       decides is the one current three ticks after the pin. Every taken
       pulse claims both epochs, the old one with windows that straddle the
       restart. Before that, a timestamp reset that arrives while a switch
       is pending must be refused, and the switch still takes place
   * - ``status_release_edge``
     - Sixteen switches between off epochs with ``D_fe`` 0, which the
       ``D_fe + M_IN`` wait releases at ``X + 16``. After each switch
       STATUS is read once in the locked frame before ``X`` and once in one
       of the cycles ``X + 10`` to ``X + 25``, a different one each time.
       Bit 3 must read 0 from ``X + 15`` on and bit 2 from ``X + 17`` on
   * - ``status_epoch_wrap``
     - 262 epochs, so the epoch number wraps from 255 to 0 in STATUS and in
       the event headers. Switches go between off epochs with ``D_fe`` 0,
       each with a STATUS read in the locked frame before ``X`` and one 24
       ticks after it, and epoch 128 starts with a timestamp reset. Epochs
       255 and 256 are validated, and two VALIDATEs in epoch 256 claim hits
       of both, so their headers carry epoch number 0 and their hits both
       epoch indices
   * - ``service_lane_changes``
     - Service frames every 350 cycles on stalled strobes while every epoch
       changes the lane count (4, 1, 3, 2, 4 and 1 lanes) and
       ``SVC_MAX_DEFER`` is set to 0, 0xFFFF, 40, 0, 1,000 and 150 in turn.
       From the second switch on, eight VALIDATEs around ``X`` claim the
       same 40 old-epoch hits, so frames fall due behind a backlog of events
       in which the lane count changes. The third switch is a timestamp
       reset, which must not move the due times. The schedule,
       yield and overdue checks of the service frames apply at every lane
       count, and STATUS and ID are read while the shadow is locked and
       after each release
   * - ``switch_lead_edges``
     - Epoch switches with leads of 63, 32,768, 65,535 and 0 ticks, which
       are refused, and of 72 and 32,767 ticks, which are taken (the
       shortest lead of 64 is taken in ``triggerless_first_switch``).
       STATUS is read after each refusal, after a switch cut short by a
       register read (which is still carried out), after four CRC errors and
       the lock that SYNC frames bring back, and around the long switch,
       during which a timestamp reset is refused. Global counters 8, 9 and
       10 are read in between
   * - ``register_ignored_accesses``
     - Writes to read-only and unmapped addresses, among them MON_DATA_LO
       and MON_DATA_HI between a LO and a HI read, which must leave the
       snapshot as it was. On the 8 + 2 build, mask and counter accesses to
       double column 8 and strip group 66 must read as missing (mask reads
       with the invalid flag, counters zero), and a mask write there must
       not reach double column 0 or strip group 64, which a modulo decode
       would hit. Hits on the pixels and strips of those words must still
       reach the event
   * - ``hang_watchdog``
     - The testbench's own hang check
   * - ``reject_in_hold``
     - REJECTs applied inside the hold of their slots, whose windows are
       complete long before the hold ends. Each must be taken and give its
       run word in place of the event, and the hits that only it claimed
       must count as expired. A second REJECT of one tag, sent while an
       older slot still waits, must be taken and counted again
   * - ``reject_drain_backed_up``
     - REJECTs applied after their slots were broadcast while stalled lanes
       hold the builder back, so a taken REJECT drains its slot. The hits
       of a drained slot must count neither as expired nor as truncated
   * - ``reject_sweep_fire``
     - One round per cycle offset, moving the REJECT of one slot across the
       cycle in which that slot fires. Every round is checked against the
       model, with the per-source counters accepted for a skip and for a
       drain, and no rejected slot may reach a source
   * - ``reject_sweep_start``
     - The same sweep across the builder's start of the slot. Each round
       must show taken or late in the stream, with counters 13 and 14 in
       agreement, and must be late once the strobe that takes the end of
       the header comes by ``a + 2``
   * - ``reject_busy_run_tag``
     - A REJECT of a tag refused as full into a busy run, which must be
       unmatched (counter 15) and change no word of the stream
   * - ``reject_lost_tag``
     - A REJECT of a tag lost to a CRC error on its VALIDATE frame, which
       must be unmatched
   * - ``reject_sent_tag``
     - REJECTs of a tag whose event has left, one while its slot is still
       in the table and one after it is freed. Both must be late (counter
       14)
   * - ``reject_tag_twice``
     - A tag held by two slots after a long busy run. The REJECT must take
       the younger slot, and the older event must leave whole
   * - ``reject_refused_tag``
     - A tag whose second VALIDATE is refused as full while the older slot
       with that tag waits. The REJECT must be unmatched, and the older
       event must leave whole
   * - ``reject_self_number``
     - REJECTs whose tags equal the low bits of waiting self-validation and
       slice numbers, with no VALIDATE of those tags placed. They must be
       unmatched and leave the self-validation and slice events whole
   * - ``reject_truncated``
     - A rejected slot whose event would pass 255 hits, once skipped and
       once drained. No truncation may be counted for it
   * - ``reject_loss_words``
     - A rejected slot whose windows overlap drop records. It must give no
       loss word, while the drops still count as overflow
   * - ``reject_with_runs``
     - A rejected slot that collected busy, lost and no-epoch runs. Its
       rejected run word must come first, followed by its own run words in
       kind order
   * - ``reject_epoch_switch``
     - REJECTs of slots that claim old-epoch and new-epoch windows across a
       switch that changes the lane count. A lane change must wait for the
       next event with a header
   * - ``reject_release``
     - A REJECT of the slot that holds the old epoch's horizon. The release
       may come as soon as the slot is skipped, and requests in the gap are
       checked against the gap as the rejected slot moves it
   * - ``reject_switch_end_of_epoch``
     - A switch requested just before and just after the strobe that takes
       the run word of a rejected slot at the end of the old epoch, whose
       outcome must fit the release gap closing at that strobe
   * - ``reject_ts_reset``
     - REJECTs of slots placed before a timestamp reset and applied after
       it. The hold ends must not move with the reset
   * - ``reject_table_full``
     - REJECTs while all 16 slots are in use and refusals pile up. Waiting
       slots must be taken, refused tags unmatched, and the youngest
       rejected slot must send the busy run it collected after its run word
   * - ``reject_service_frame``
     - A service frame that falls due while a slot rejected before its
       broadcast is ready. The frame must wait behind the run word from
       ``a + 3``, unless it is overdue
   * - ``reject_crc_error``
     - REJECT frames with CRC errors (counter 6, no effect on any slot),
       and a REJECT inside an open REG_WRITE, which breaks it (counter 8)
       and is then applied
   * - ``reject_bad_bits``
     - REJECT frames with payload bits 7:6 equal to 1, 2 and 3, each counted
       as a bad opcode (counter 7) with no effect on any slot
   * - ``l2_hold_write``
     - L2_HOLD written between VALIDATEs on the line, during a shadow lock
       and with bits 15:12 set. Each slot must wait for the value in force
       at its placement, and a readback shows bits 15:12 as zero
   * - ``hot_limit_edge``
     - One pixel driven to ``HOT_LIMIT`` and one past it in one interval, at
       limit 4 and then at 15. The pixel at the limit must stay clear, the
       other must turn hot on the hit that passes the limit, which is still
       stored, and every later hit of it, also after the restart that the
       second write makes, must be a hot discard. At limit 15 the sixteenth
       hit must set the bit although the count saturates at 15. A neighbour
       in the same hot word keeps its hits. It fails when the model is
       changed to set a pixel at the limit, to compare the saturated count,
       to discard the setting hit, to ignore restarts or to decode four
       bits of the MON_SEL global index
   * - ``hot_spread_boundary``
     - At limit 6 and 1,024-cycle intervals, seven hits in one interval set
       the pixel, seven hits split over a boundary in each of the six
       possible proportions set none, and a pixel with six hits in each of
       four intervals stays clear until it gets seven in the fifth. It
       fails when the model never clears counts, has intervals twice or
       half as long, ignores restarts, sets a pixel at the limit or
       discards the setting hit
   * - ``hot_boundary_sweep_1``, ``hot_boundary_sweep_15``
     - Three rounds around three boundaries at limit 1 and at 15, in which
       double column ``4 + d`` takes a hit in cycle ``B + d`` for ``d`` from
       -4 to 3. Before that hit its pixel has the limit in the old interval
       (first round) or one hit fewer (second and third), the third round
       adds a second hit in ``B + d + 2``, and enough new-interval hits
       follow to pass the limit only when the edge hits counted there. Hot
       words read after the edge hits and at the end of each round, and
       counters 16 and 17, show for every offset which interval each hit
       counted in, and that an old-interval count written back in or after
       the clear cycle is lost while its hot set stays. Both fail when the
       model puts the boundary one cycle early or late, lets an old count
       written back after the clear carry into the new interval, never
       clears counts, restarts at ``n + 2`` or ``n + 4``, has intervals
       twice as long, sets a pixel at the limit or discards the setting
       hit, and at limit 15 also when it compares the saturated count
   * - ``hot_restart_sweep_1``, ``hot_restart_sweep_15``
     - The same rounds around restarts at ``n + 3`` of writes of HOT_LIMIT
       and HOT_INTERVAL with their own values, and a fourth round across a
       HOT_LIMIT write that changes the limit (1 to 2, and 15 to 14). Edge
       hits up to ``n + 2`` must be judged with the old limit and old
       counts, and hits from ``n + 3`` with the new limit from zero. Both
       fail when the model restarts at ``n + 2`` or ``n + 4``, applies a
       new limit from ``n + 1``, restarts only on a changed value, lets an
       old count carry over, never clears counts or sets a pixel at the
       limit, and at limit 15 also when it compares the saturated count
   * - ``hot_interval_clamp``
     - HOT_INTERVAL writes of 11 to 16, 0x00FA, 0x8003 and 0xFFFF, each read
       back as 10, and writes of 10, 9, 3 and 0 read back as written. Writes
       with high bits to HOT_LIMIT, MASK_ADDR and MON_SEL read back with
       only their fields. After a write of 15, hit pairs at limit 1 around
       cycle ``s + 2^19`` must count together, and pairs in the last and
       first cycles around ``s + 2^20`` must count in the interval of each
       hit, so the boundary falls exactly 2^20 cycles after the restart.
       It fails when the model keeps bits 3:0 of the write, clamps bits 3:0
       instead of the whole word, drops MASK_ADDR bit 6 from the readback,
       has intervals twice or half as long or puts the boundary one cycle
       early or late
   * - ``hot_limit_zero``
     - HOT_LIMIT set to 0 with two hot pixels. They must keep discarding
       hits across boundaries, a pixel with ten hits in one interval must
       stay clear, and a cleared pixel must keep its hits. A hit in ``n +
       2`` of the write still sets a pixel at the old limit, and one in
       ``n + 3`` does not. Set back to 2, counting starts from zero. It
       fails when the model ignores hot bits or keeps counting while the
       limit is 0, applies the new limit from ``n + 1``, restarts at
       ``n + 2`` or ``n + 4`` or never clears counts
   * - ``hot_counter_select``
     - MON_DATA reads of global counters 0 to 31 through MON_SEL bit 9, with
       16 and 17 moved by five hot pixels and six hot discards, 18 to 31
       reading zero, and counters 0, 2 to 7, 10 and 11 moved by validations,
       lost tags, late, masked and no-epoch hits, frame errors and
       refusals, so a decode of four index bits reads a different value.
       MON_SEL values with bits 8:5 set must select the counter of bits
       4:0. Service frames run while the first pixels turn hot, so the
       18-counter global frame is checked too. It fails when the model decodes four index bits,
       takes bits 8:5 into the index or discards the setting hit
   * - ``hot_strip_group_access``
     - Hot clears of all ones and hot reads addressed to strip groups 64
       and 65 while the shadow is locked, before the switch tick (when the
       shadow is the next epoch's bank) and after it (when the shadow is
       the old epoch's live bank), with strips on masked and unmasked
       positions of both epochs and VALIDATEs that claim them. Both
       configured mask banks must read back as written, hot reads must
       answer zero with the invalid flag clear, counter 4 must count only
       the configured masks, the events must carry the strips unchanged,
       and only the ordinary mask write in the lock may count as refused.
       Hot accesses to double column 8 and strip group 66, which the build
       lacks, must answer with the invalid flag and must not clear the hot
       pixel of double column 0. It fails when the model writes a strip
       group's hot clear into its shadow mask bank regardless of the lock,
       or answers a strip group's hot read with its mask word
   * - ``hot_gap_sweep``, ``hot_gap_sweep_backlog``,
       ``hot_gap_sweep_backlog_2``, ``hot_gap_sweep_stall``
     - The release gap of the ``gap_`` tests with a hot pixel on every
       double column at limit 1. Old-epoch hits of those pixels are
       accepted at a fixed step across the gap, each a hot discard before
       the release and a no-epoch discard from it on, with new-epoch hits of
       the same pixels between them, which are hot discards in any case.
       In ``hot_gap_sweep`` one 40-hit event holds the gap. In the other
       three six VALIDATEs claim 240 old-epoch pixels on stalled lanes, so
       the release moves with the strobes, with stalls of up to 40 cycles
       on seeds 1 and 2 and of up to 120 cycles in ``hot_gap_sweep_stall``.
       Counter 17 depends on the release tick, so the service
       frames check it through the sum of counters 3, 4, 5 and 17
   * - ``hot_read_clear``
     - Hot words read and cleared at limit 3. A clear of a hot pixel and of
       one at count 2 leaves a third pixel hot and restarts both counts
       from zero. Clears that meet hits of the cleared pixels in ``n - 2``
       to ``n + 3``, where a set in ``n`` or ``n + 1`` wins over the clear
       and a count written then is lost, and reads that meet a set in
       ``n - 1`` (seen) and ``n`` (not seen)
   * - ``hot_clear_locked``
     - Hot clears while an accepted switch keeps the shadow locked, before
       ``X``, after it and in the last write slot before the release. Every
       clear is carried out, and only the configured mask write and the
       WINDOW write in the lock count as refused (counter 11 reads 2)
   * - ``hot_and_mask``
     - Hot and configured masks on the same pixels across two switches at
       limit 1. The configured mask is checked first, so a masked hit of a
       hot pixel counts in counter 4, its old-epoch hits after ``X`` are hot
       discards, and masked hits do not count toward the rate
   * - ``hot_old_epoch_window``
     - A pixel made hot by old-epoch hits just before a switch, whose later
       hits are hot discards in either epoch, and a pixel whose old-epoch
       and new-epoch hits add to one count, because counts belong to no
       epoch. VALIDATEs claim windows of both epochs, and old-epoch hits
       accepted after the gap are no-epoch discards, also those of the hot
       pixel
   * - ``hot_ts_reset``
     - A timestamp reset in the middle of an interval and a later switch at
       limit 1 and 1,024-cycle intervals, which must not move the
       boundaries. Hit pairs in the cycles ``(b - 3, b - 1)``, ``(b - 2,
       b)``, ``(b - 1, b + 1)`` and ``(b, b + 2)`` around each later
       boundary ``b``, and pairs across the first tick of the new timeline
       and across ``X``
   * - ``hot_reset_mid_interval``
     - ``rst_n`` low for three cycles in the middle of an interval, with two
       hot pixels and one at count 2 before it. Hits of the two hot pixels
       accepted in the first cycles after the release are stored, the
       first hot reads after lock return 0, HOT_LIMIT and HOT_INTERVAL read 0, and after HOT_LIMIT
       is written again a pixel becomes hot only with its third hit
   * - ``fullload_reject``
     - At full size, the stated load on two lanes with L2_HOLD at 1,667
       ticks (5 us) and 30% of VALIDATEs rejected at random delays inside
       and beyond the hold. Every REJECT applied before its hold end must be
       taken, the loss limit of ``fullload_2`` applies to the events that
       leave whole, and the result line reports the latency with the hold.
       Like ``fullload_2`` it is a pool, here of one run
       (``fullload_reject_1``, seed 31, 800,000 ticks), so the run and the
       pool each report a result. Only ``make test-full`` runs them
   * - ``fullload_hot``
     - At full size, the stated load of ``fullload_1`` for 400,000 ticks on
       seed 41 with four injected pixels on four double columns at 500 kHz
       each, HOT_LIMIT 15 and HOT_INTERVAL 6 (65,536 cycles), where the
       ordinary pixels stay far below 15 hits in an interval. Apart from the
       model, the testbench requires every injected pixel to pass the limit
       in the first interval, to be read back hot at its end, and every hot
       word read after the traffic to show exactly the injected pixels, each
       from the cycle after its setting hit. The loss limit of ``fullload_2``
       applies to the remaining hits, and the result line reports the set
       cycles and the hot discards. Only ``make test-full`` runs it
   * - ``free_order_triggerless``
     - Six hits of epoch 0 (``L`` 4,095, ``W`` 332) in double column 0,
       stamped 127 to 147, then a switch at 756 to a triggerless epoch
       (``SLICE_LEN`` 256, ``D_fe`` 100) with a hit in that column every 40
       ticks, until an off epoch takes over after epoch 0 is released at
       6,247. The old hits stay claimable up to about 5,630 and at most ten
       new ones wait for their slice, so the column never holds more than 16
       hits that a validation can still claim. Every slice must carry its
       hits with no loss word. A buffer that frees its entries only in
       acceptance order keeps the new hits behind the old ones and loses
       most of slices 4 to 15 to overflow
   * - ``free_order_validated``
     - The same old hits, then a switch at 756 to a validated epoch with
       ``L`` 0 and ``W`` 0, a hit every 60 ticks and a VALIDATE on each
       stamp. The bound of future validations keeps about 18 new hits
       claimable at a time, and every event must carry its hit with no loss
       word
   * - ``free_order_strip``
     - Four clusters of epoch 0 in strip group 0, then the triggerless epoch
       of ``free_order_triggerless`` with a single-strip cluster every 16
       ticks. About 24 new clusters wait for their slice at a time, far
       below the 64 entries, and no slice may carry a loss word
   * - ``stale_index_switch``, ``stale_index_strip``
     - Epoch A (off, ``D_fe`` 5, index 1) ends at a switch to 6,756 and is
       released at 6,777, and epoch C (validated, ``L`` 0, ``W`` 1,023,
       ``D_fe`` 1,023) takes index 1 at ``X_C`` = 7,332. Five hits of
       index 1 stamped at 6,755, the last tick of A, are accepted from
       ``X_C - 4`` to ``X_C``, as pixels in five double columns or as
       strips 3, 7, 11, 15 and 19 of strip group 0. A VALIDATE with ``V`` =
       7,412 claims 6,389 to 7,412 of C. The four hits accepted before
       ``X_C`` must be no-epoch discards (global counter 5 reads 4), and
       the one accepted on ``X_C`` is judged by C and is the only hit of
       the event. A source that takes the live bit from the time of its
       check stage rather than the acceptance tick sends the hits of
       ``X_C - 3`` to ``X_C - 1`` as well
   * - ``stale_index_ts_reset``
     - The same with a timestamp reset that starts C at 7,239, and ``V`` =
       80 in C's timeline. The hit accepted on ``X_C`` is 58,781 ticks old
       in C's timeline and counts as late, so the event is empty and global
       counters 3 and 5 read 1 and 4
   * - ``stale_index_late``
     - The switch case with ``D_fe`` 320 in C, below the hits' age of 573
       to 577 ticks. The four hits before ``X_C`` must still be no-epoch
       discards and not late, and only the one on ``X_C`` is late
   * - ``stale_index_release_ts_reset``
     - Epoch A (off, ``D_fe`` 4, index 1) is released at ``r`` = 6,771 and a
       TS_RESET at ``r + 1`` starts C on index 1 at 6,775 with the values of
       B (validated, ``L`` 0, ``W`` 1,023, ``D_fe`` 1,023). Hits of A
       accepted at ``r`` (pixel), ``r + 1`` (pixel) and ``r + 2`` (strip)
       must be no-epoch discards (global counter 5 reads 3, counter 3 reads
       0), and the VALIDATE at ``V`` = 80 in C gets an empty event
   * - ``stale_index_release_switch``
     - The same hits with an EPOCH_SWITCH at ``r + 1`` that starts C at
       6,872 on the same timeline. A fourth hit of A accepted at 6,872 is
       judged by C and is the only hit of the event
   * - ``stale_index_release_late``
     - The TS_RESET case with ``D_fe`` 20 in C, below the age of the strip
       at ``r + 1`` and the pixel at ``r + 2``. Both must count as no-epoch
       discards and not as late
   * - ``stall_half_range``
     - Four gamma VALIDATEs (``V`` 10,403 to 10,499) of a validated epoch
       with ``L`` 4,095, ``W`` 1,023 and ``D_fe`` 20 claim the same 24 hits
       of double column 0 on one lane, and every strobe stops from 10,363
       to 140,040 (settings ``strobe_stop`` and ``strobe_resume``). The
       first event fills the lane and the builder, so the third and fourth
       slots wait for match-queue room until long after their window
       starts (5,349 and 5,381) are 2^17 ticks old. A pixel of double
       column 1 accepted at 139,455, inside the stall, is claimed by a
       VALIDATE with ``V`` = 144,045. All five events must carry their hits
       and arrive before the drain ends at 147,064, no hit may expire, and
       global counter 0 must read 5. The stall is shorter than the hang
       watchdog's 200,000 cycles, so the watchdog keeps its default
   * - ``far_record_expiry``
     - Double column 0 takes 36 pixels stamped 6,188 to 6,258 and drops the
       last four into its two drop records. Four VALIDATEs (``V`` 10,403 to
       10,499) claim all of them while every strobe stops from 10,363 to
       150,000, so the records are more than 2^17 ticks old when the far
       slots leave and only their far marks can expire them. After the stall
       33 more pixels stamped from 152,000 on fill the column, and the last
       one, dropped at 152,065, must open a record of its own. The first
       VALIDATE after the stall carries that drop, and the second, whose
       window starts 100 ticks after it, must carry no loss word
   * - ``release_after_far_stall``
     - The claims of ``stall_half_range`` with every strobe stopped from
       10,363 to 282,304, and an EPOCH_SWITCH in the stall to epoch 2
       (``L`` 1,000, ``W`` 200, ``D_fe`` 100) at ``X`` = 20,060. Four
       VALIDATEs of epoch 2 in the stall (``V`` 22,060 to 24,460) each claim
       two pixels of one of double columns 1 to 4 and one strip of strip
       group 0, and their old windows, which start before ``X``, hold the
       old horizon. A pixel of double column 5 stamped at 281,504, inside
       the stall, is claimed by a VALIDATE with ``V`` = 282,604. The strobes
       resume at ``X + 2^18 + 100``, so once the waiting slots have left, the
       old horizon lies between 2^17 and 2^18 ticks past ``X - 1`` and only
       the far mark of the last old tick can release epoch 1. LATENCY and
       WINDOW writes from 286,304 must be carried out, and epoch 3 (``L``
       500, ``W`` 100) from 290,556 claims a pixel of double column 7. All
       11 events must carry their hits, no hit may expire, and global
       counters 0, 10 and 11 must read 11, 0 and 0. The setting
       ``hang_limit`` is raised above the stall
   * - ``release_long_after_fe_wait``
     - The same with the strobes resuming at ``X + 2^17 + 10,000``, so that
       the release comes more than 2^17 ticks after the end of the old
       epoch's ``D_fe`` wait, where the reconfiguration unit's assertion
       ``a_release_after_fe`` must take the far mark of the last old tick
       instead of comparing that end with ``now`` modulo 2^18
   * - ``far_window_late_hit``
     - The claims of ``stall_half_range`` with the strobes stopped until
       268,630. A pixel and a strip stamped 2^18 ticks after a tick of the
       two waiting windows, and not yet far when those slots leave, must go
       only to the later VALIDATE whose window holds them
   * - ``far_window_far_hit``
     - The same with the strobes stopped until 334,604 and the late pair
       stamped 2^18 + 19 ticks after the fourth window start, so it has
       turned far before those slots leave. It must go only to a later
       VALIDATE that waits behind them, and a pixel at 5,500, already far
       when the start of that VALIDATE is marked far, only to the first
       four events

The checker is itself checked by ``make checker-test``, which ``make test``
and ``make test-full`` run before their top-level tests. It plays scripted
stimulus through the model alone, changes one word of the model's stream and
requires the checker to fail on it with the expected message: a pixel of an
off epoch inside that epoch's own window, in an event whose header names the
off epoch and in one of the validated epoch after it, and a run word with a
reason that none of its refusals had. The changed pixel is also written into
the model's event, so only the window invariant can catch it. It then plays
``release_gap``, ``release_gap_ts_reset`` and ``release_gap_backlog`` with
the model's words held back 5,000 ticks, as behind a slow lane, once with
each outcome of the request in the gap, and both runs must pass. Without the
delay, ``release_gap`` must fail when the epoch index on ``time_bus`` is
inverted at tick 3,500, where the switch is surely refused, or at tick
7,000, where the requested switch is surely taken. These are 12 of the 75
runs of ``make checker-test``. The others are two runs of
``self_claim_released`` (as played, and with a hit moved onto the window of
a dropped claim) and the model's self-test scenarios for the second-level
reject (26 runs), hot pixels (13), fine time (10) and slot order in the
release gap (12).

The command-line codes are checked apart from simulation by ``make
slip-check``, which the same two targets also run first. It reads the SYNC
and IDLE codes and the CRC inversion from ``mel_pkg``, checks that the
model, the generator and the stimulus script use the same codes, shows that
no read of two idle frames at a wrong offset and no stuck line passes the
CRC, and walks the lock rules of the specification through every slip of 1
to 15 bits over every SYNC and IDLE mix. The walk is a model of those rules,
not of the RTL. The decoder itself meets slips in ``cmd_slips`` and
``cmd_slips_2``.

Fine time and region offsets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The directed fine-time tests are scripted in ``dv/tb/mel_stim_fine.py`` and
``dv/tb/mel_stim_fine_release.py`` and run on the 8 + 2 coverage build. Each one writes its offsets and FINE_EN
into the shadow bank and makes them current with a switch, so the epoch
after reset never has fine time. Pixel records carry the fine code as their
last field, and every hit that matters is pinned to its acceptance cycle:
the script keeps hits of one column three cycles apart and refuses to write
a stimulus in which a hit would be taken later than planned. The expected
words and counters come from the model.

Each test whose name starts with ``fine_`` also states the global counts
that the specification gives for its scenario, the hits stored in the
double columns and strip groups that it pins (per-source counter 0) and,
where every stored hit lies in a window, that none expired (counter 2).
The table below gives these literal values, with counter 0 (validations
that took a slot) as events. The testbench checks them against the
service-frame sums at the end of the run, beside the comparison with the
model, so a model and a block that are wrong the same way still fail.
Every global counter that the table does not name must read 0. In the
triggerless tests counter 0 counts slices and follows from the slice rule,
and the random traffic of the boundary tests is left to the model.

The front-end model normally captures ``time_bus`` at the end of a hit's
stamp cycle and offers the hit ``ToT + 2 + extra`` cycles after its stamp,
so a hit is two cycles old at the earliest, or one with an extra of -1. A
pixel record whose ToT plus extra is -2 comes from a front end whose
capture is matched to the block's input register: it drives ``time_bus``
straight onto the column bus in the stamp cycle, so the hit can be accepted
in the tick of its own stamp, which the late check passes with ``D_fe`` 0.
The value is still one that ``time_bus`` held at a rising edge, the edge
at which the block accepts the hit, as the interface specification asks
(Front-end interface). When the column is not ready in that cycle, the
front end holds the time it showed, as a capturing front end would. Strips
cannot be offered that way.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it covers
   * - ``fine_offset_extremes``
     - Offsets -128, -1, 0, +1 and +127 on region 3 of five double
       columns, and +127 and -128 on the neighbouring regions 3 and 4 of a
       sixth (pixels 63 and 64), with fine codes 0 and 15 on two adjacent
       stamps. One group sits in the middle of the timeline and one on
       ticks 65,535 and 0, so the corrections borrow and carry across a
       tick and across the wrap (for example -128 on 65,535 gives 7, and
       +127 with F 0 on 0 gives 65,528 with F 1). Each group lies in one
       window at L 600 and W 200. 2 events, 8 hits stored in each of the six
       columns, none expired
   * - ``fine_window_edges``
     - Both inclusive edges of one window at L 600 and W 200, with a
       region per case on each edge. Hits on the raw edge move out by +1,
       -16, -1 with F 15 and -128, hits one tick outside move in by -16
       and -1 with F 15, and hits 8 ticks outside move in by +127 with F 0
       and -128, each next to a hit one step further that stays out.
       Offset 0 gives the raw edges. The adjacent windows before and after
       take the hits that move out, so every hit is sent once. 3 events, 12
       and 13 hits stored in the two columns, none expired
   * - ``fine_margin_ends``
     - A window at L 10, W 50 and ``D_fe`` 320 with every hit accepted
       exactly ``D_fe`` after its stamp. The hit stamped 8 ticks after the
       late edge with +127 and F 0 corrects onto the edge and arrives last,
       so the slot must wait the full margin, and -128 moves hits stamped 8
       ticks before either edge onto it. Hits accepted 1 to 8 ticks past
       ``D_fe`` at -128 are late although their corrected age is within
       ``D_fe``, and a hit at +127 accepted on the last legal tick is kept
       although its corrected age is 8 ticks more. 3 events, 4 late hits
       (global counter 3) and 9 hits stored, none expired
   * - ``fine_dfe_zero``
     - At L 0, W 30 and ``D_fe`` 7, hits at -1 and -128 with F 0 and 15
       accepted 2 to 7 cycles after their stamp, so at -128 the corrected
       time lies 1 to 6 ticks after the acceptance tick and inside a window
       that ends on ``V``. Hits 8 cycles old are late, and after a switch
       to ``D_fe`` 0 the same 27 hits are all late, so global counter 3
       reads 30, with 4 events and 3 hits stored in each column
   * - ``fine_ts_reset_old_hit``
     - A timestamp reset with old-epoch hits stamped on ``R - 1`` and ``R
       - 8`` at -128, -1 and +127, so the first is sent as ``R + 7`` in the
       old timeline and -1 with F 15 gives ``R`` with F 0. The new epoch
       has other offsets on the same regions, and its hits on ``T`` = 0
       and 1 correct back to 65,528 and 65,535. One VALIDATE claims both
       epochs around the restart and the next one the 201 ticks after. 2
       events, 6 hits stored in each of three columns, none expired
   * - ``fine_locked_writes``
     - Offset and FINE_EN writes while the shadow is locked, before the
       switch tick and after it, when the shadow is the bank that the old
       epoch still uses with FINE_EN set. Old-epoch hits accepted after
       the refused writes must keep their old correction. Each round has
       three refusals by the lock and one write to the read-only 0x28, so
       global counter 11 reads 4 and then 8, and both offset banks and
       both FINE_EN addresses read back unchanged. After the release the
       same writes are taken, so counter 11 ends at 8. 1 event and 8 hits
       stored in each of two columns, none expired
   * - ``fine_bank_readback``
     - Offsets in six regions of four double columns, written with data in
       bits 15:8, read back from both banks with bits 15:8 zero, before the
       switch, between the switch tick and the release and after the
       release copy, and once more after one region is changed. FINE_EN
       is read at 0x20 and 0x28 with bits 15:1 zero (a write of 0xFFFE
       stores 0), 0x21, 0x27 and 0x29 answer with the invalid flag, and a
       write to 0x28 is refused. Hits in every written region show the
       active bank in use. Global counter 11 reads 1 (the write to 0x28), 1
       event, 14 hits stored, none expired
   * - ``fine_strip_group_access``
     - Offset writes and reads to strip groups 64 and 65, unlocked and
       while the shadow is locked before and after the switch tick. Reads
       answer 0 with the invalid flag clear, the configured strip masks of
       both banks read back as written, strips on masked and unmasked
       positions are claimed as usual, and only the six writes of each
       locked round count as refused (global counter 11 reads 12). Double
       column 8 and strip group 66, absent from the 8 + 2 build, answer with
       the invalid flag, and the write to double column 8 leaves the -128 of
       double column 0 alone. 3 events, 5 masked strips (counter 4), 17
       and 18 clusters stored in the two groups
   * - ``fine_hot_and_offset_bits``
     - MASK_ADDR bits 6 and 5 together, to a double column with a hot
       pixel, a configured mask and an offset, to strip group 64 and to the
       absent double column 8, unlocked and in the lock. Writes of 0xFFFF
       change nothing and are never counted (global counter 11 reads 0),
       reads answer 0 with the invalid flag set, and the hot word, both
       mask banks and the offset read back as before, which the hits of
       that column confirm. 1 event, 1 each in counters 4 (masked), 16
       (hot set) and 17 (hot discard), and 5 hits stored
   * - ``fine_switch_offsets``
     - A switch that swaps +127 and -128 between two regions of one double
       column and turns -1 into +1 on a third, with old-epoch and
       new-epoch hits of those regions in the eight ticks on each side of
       ``X`` and one VALIDATE whose windows hold them all. Each hit must be
       corrected by its own epoch's bank. 1 event, 16 hits stored in each of
       two columns, none expired
   * - ``fine_switch_enable_on``, ``fine_switch_enable_off``
     - A switch that turns FINE_EN on, and one that turns it off, with the
       offsets unchanged (-128, +127 and -1). Hits of the epoch with FINE_EN
       clear keep ``T`` and ``F``, the others are corrected. A second
       VALIDATE has windows that end on ``X + 7``. 2 events, 16 hits stored
       in each of two columns, none expired
   * - ``fine_release_old_hits``
     - At L 0 and W 20, old-epoch hits stamped from ``X - 8`` to ``X - 1``
       at -128 carry ``X`` to ``X + 7``. A VALIDATE whose old window starts
       on ``X + 7`` must still get the last of them, and one whose window
       starts on ``X + 24`` none. A chain of eight switches without
       VALIDATEs then reads STATUS once per switch, 1,082 to 1,093 ticks
       after ``X``, which spans the release with and without the old
       epoch's margin (``X + L + W + 1,064`` and 8 ticks later). 3 events,
       no refused switch, 12 hits stored in each of three columns
   * - ``fine_triggerless_switch``, ``fine_triggerless_ts_reset``
     - Triggerless epochs with FINE_EN and SLICE_LEN 256 across a switch
       or a timestamp reset and back to validated mode, with random traffic
       and random fine codes on every column, offsets from the whole range
       on every region of two columns, and pinned hits in the eight ticks
       on each side of every boundary at -128 (old) and +127 (new). The old
       slices run to ``X + 7`` and the new ones start at ``X - 8`` (at a
       timestamp reset, at 65,528), and every hit must be sent exactly once.
       Counter 0 counts the slices of both triggerless epochs,
       ``ceil((X' - X + 16) / 256)`` for an epoch current from ``X`` to
       ``X'``
   * - ``fine_validated_switch``, ``fine_validated_ts_reset``
     - The same boundaries in validated mode at L 600 and W 200, with ten
       VALIDATEs whose windows tile 2,010 ticks around the boundary in both
       epochs, so every hit there is sent exactly once. 10 events
   * - ``fine_dfe_zero_accept``
     - ``D_fe`` 0 at L 600 and W 15, with hits accepted in the tick of
       their stamp at -1 and -128 with F 0 and 15, and at 0. VALIDATEs 16
       ticks apart tile the windows, and each of five ends on one hit's
       corrected time (``T``, ``T + 1`` and twice ``T + 8``, the last two 8
       ticks after the acceptance tick). The same cases accepted one tick
       after their stamp are late. Two more hits offered in their stamp
       cycle miss it, one while ``col_ready`` is low and one behind an
       ordinary hit that holds the bus, so they keep their stamp and are late
       by 1 and 2 ticks, and the ordinary hit by 3. Then a timestamp reset
       at ``R``, where
       old-epoch hits stamped and accepted on ``R - 1`` correct to ``R + 7``
       (-128) and to ``R`` with F 0 (-1 with F 15). The VALIDATE at ``V`` =
       607 of the new timeline has the old window ``[R - 8, R + 7]`` and the
       new ``[65,528, 7]``, and new-epoch hits taken on tick 0 correct to 0
       and 8, the first tick of the next window. An old-epoch hit stamped on
       ``R - 1`` and taken on tick 0 is late. 9 events, 9 late hits, 11 hits
       stored, none expired
   * - ``fine_margin_slice_order``
     - A switch from a validated epoch to a triggerless one, both with
       FINE_EN, ``D_fe`` 320 and SLICE_LEN 256. The first slice runs from
       ``X - 8`` to ``X + 247``, is complete at ``X + 591`` with the margin
       and is placed at ``X + 592``. VALIDATEs of the old epoch are placed
       at ``X + 572``, ``X + 588`` and ``X + 604``, so the middle one must
       leave ahead of the slice, which it would follow without the margin.
       Hits at +127 with F 0 correct onto the slice's first and last tick,
       the latter accepted ``D_fe`` after its stamp. Counter 0 counts the 3
       VALIDATEs and the slices of the triggerless epoch
   * - ``triggerless_late_bound``
     - Triggerless slices of 256 ticks at ``D_fe`` 20 with FINE_EN clear,
       then at ``D_fe`` 30 with FINE_EN set and -128 on one region, with
       hits on the last tick of each slice (and 8 ticks before it at -128)
       accepted ``D_fe`` after their stamp. VALIDATEs sent from 12 ticks
       before to 12 ticks after the tick on which each slice is placed, and
       around the last slice after the return to validated mode, must keep
       their order against the slices, and every late-bound hit must be in
       its slice
   * - ``triggerless_newly_live``
     - A triggerless epoch with FINE_EN set becomes current on an index
       whose previous triggerless epoch has ended, after a triggerless, an
       off, a self-validation and a validated epoch on the other index, and
       once by a timestamp reset. Hits at +127 and F 0 stamped on ``X`` to
       ``X + 2`` and taken two cycles later correct to ``X - 8`` and on. They
       are written while the horizon of the index must still be invalid,
       and each must be sent in the first slice of its epoch
   * - ``fine_mode_off_release``
     - Off epochs with ``D_fe`` 0 end at a switch to ``X``, so the release
       comes at ``X + 17`` with FINE_EN set, where the margin bound decides,
       and at ``X + 16`` with it clear. Each of sixteen rounds places one
       request at the same distance from ``X`` with either setting: a
       STATUS read 15 to 18 ticks after ``X``, and a switch and a WINDOW
       write 17 and 18 ticks after it. Three old-index pixels stamped on
       ``X - 1`` are taken on ``X + 15`` to ``X + 17`` in every round. With
       FINE_EN set the switch and the write at ``X + 17`` are refused and
       the pixel on ``X + 16`` is late, with it clear they are taken and
       that pixel is a no-epoch discard. Global counters 3 and 5 read 24
       each, and counters 10 and 11 read 1 each
   * - ``slice_complete_on_switch``, ``slice_complete_after_switch_fine``,
       ``slice_complete_on_ts_reset``, ``slice_complete_on_ts_reset_fine``
     - A triggerless epoch (``SLICE_LEN`` 256, ``D_fe`` 320) ends at ``X``
       while one of its slices becomes complete on ``X`` (on ``X + 1`` with
       FINE_EN set in both epochs), so the slice is placed on the next
       tick. A VALIDATE of the validated new epoch is placed on ``X + 3``,
       or at a timestamp reset, whose own frame takes that VALIDATE slot, a
       strip hit stamped on ``X - 3`` (``X - 2`` with FINE_EN set) gives a
       self-validation of the new epoch with ``SELF_DELAY`` 0. The slice's
       event must leave ahead of the new epoch's event. A slicer that walks
       its pending slice again at the switch places it on ``X + 5`` and
       fails all four
   * - ``fine_off_release_tie``, ``fine_off_release_arrival``
     - Off epochs end at a switch to ``X`` with ``D_fe`` 1, where with
       FINE_EN set the ``D_fe`` wait and the margin bound tie on ``r`` =
       ``X + 17``, and with ``D_fe`` 20, where the wait gives ``X + 36`` and
       the margin bound only ``X + 17``. FINE_EN set or clear therefore
       gives the same ``r``.
       Each test has twenty rounds, ten with FINE_EN set in the old epoch
       and ten with it clear, and each round places one request relative to
       ``r``: a STATUS read from ``r - 2`` to ``r + 1``, or a switch or a
       WINDOW write on ``r - 1``, ``r`` or ``r + 1``. Only the switch and
       the write on ``r + 1`` are taken, and STATUS must read bits 3 and 2
       as 1 and 1, 0 and 1, 0 and 1, then 0 and 0. Four old-index pixels
       stamped on ``X - 1`` in every round are taken exactly ``D_fe`` after
       their stamp (stored, then expired), on ``r - 1`` (late), and
       on ``r`` and ``r + 1`` (no-epoch discards). Global counter 3 reads
       20, counter 5 reads 40, counters 10 and 11 read 4 each and every
       other global counter 0, and double columns 0 and 4 each store 10
       hits, all of which expire
   * - ``fine_short_last_slice``
     - A triggerless epoch with FINE_EN set and SLICE_LEN 256 ends at a
       switch that falls on a slice boundary, so its last slice covers
       only ``X`` to ``X + 7``. Old-epoch hits stamped on ``X - 8`` to
       ``X - 1`` at -128, and on ``X - 1`` at -1 with F 15 and at -16,
       correct onto those ticks and make a slice of 10 hits with ``V`` =
       ``X``.
       Hits that correct to ``X - 1`` stay in the full slice before it.
       The new epoch is triggerless with FINE_EN clear, so its first slice
       also starts on ``X`` and takes the new-epoch hits on ``X`` to
       ``X + 7``. A third triggerless epoch with FINE_EN set ends the same
       way at a timestamp reset, where the short slice gives ``V`` = ``R``
       in the old timeline and the new epoch's first slice ``V`` = 0. Every
       hit must be sent once, in the slice of its own epoch

Each test was also run against reference models with one fine-time rule
planted wrong, each in a scratch copy of the tree with its own 8 + 2
testbench build on the same RTL, where all the tests pass with the real
model. The table lists the tests that failed against each of them. The
rows down to the MASK_ADDR row were run before ``fine_dfe_zero_accept``,
``fine_margin_slice_order`` and the count checks were added. The last three
rows were run with the 19 tests whose names start with ``fine_`` and with
``triggerless_late_bound``, as they stand. The count checks were also shown
to fail on their own, with one expected count changed in a stimulus and
the real model. ``fine_mode_off_release`` and ``fine_short_last_slice``
came last and ran only against the three models of the last rows, with the
19 older fine-time tests, ``release_lock_edge`` and
``status_release_edge``; each failed only against its own wrong model.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Rule planted wrong in the model
     - Tests that fail
   * - The offset added instead of subtracted
     - every test above
   * - No carry or borrow from the fine code into the tick
     - ``fine_offset_extremes``, ``fine_window_edges``,
       ``fine_margin_ends``, ``fine_dfe_zero``, ``fine_ts_reset_old_hit``,
       ``fine_locked_writes``, ``fine_bank_readback``,
       ``fine_switch_offsets``, ``fine_switch_enable_on``,
       ``fine_switch_enable_off``, ``fine_release_old_hits``,
       ``fine_triggerless_switch``, ``fine_triggerless_ts_reset``,
       ``fine_validated_switch``, ``fine_validated_ts_reset``
   * - Margin 0 with FINE_EN set
     - ``fine_ts_reset_old_hit``, ``fine_locked_writes``,
       ``fine_switch_offsets``, ``fine_switch_enable_on``,
       ``fine_switch_enable_off``, ``fine_release_old_hits``,
       ``fine_triggerless_switch``, ``fine_triggerless_ts_reset``,
       ``fine_validated_switch``, ``fine_validated_ts_reset``
   * - A new epoch takes the offsets of the other bank
     - ``fine_offset_extremes``, ``fine_window_edges``,
       ``fine_margin_ends``, ``fine_dfe_zero``, ``fine_ts_reset_old_hit``,
       ``fine_locked_writes``, ``fine_bank_readback``,
       ``fine_strip_group_access``, ``fine_hot_and_offset_bits``,
       ``fine_switch_offsets``, ``fine_switch_enable_off``,
       ``fine_release_old_hits``, ``fine_triggerless_switch``,
       ``fine_triggerless_ts_reset``, ``fine_validated_switch``,
       ``fine_validated_ts_reset``
   * - Late check on the corrected time
     - ``fine_margin_ends``, ``fine_dfe_zero``
   * - Offsets applied with FINE_EN clear
     - ``fine_switch_enable_on``, ``fine_switch_enable_off``
   * - Offset writes not refused under the lock
     - ``fine_locked_writes``, ``fine_strip_group_access``
   * - Release copies no offsets into the shadow bank
     - ``fine_locked_writes``, ``fine_bank_readback``,
       ``fine_strip_group_access``, ``fine_switch_enable_on``,
       ``fine_release_old_hits``
   * - Region taken from pixel address bits 6:3
     - ``fine_offset_extremes``, ``fine_window_edges``,
       ``fine_margin_ends``, ``fine_dfe_zero``, ``fine_ts_reset_old_hit``,
       ``fine_locked_writes``, ``fine_bank_readback``,
       ``fine_hot_and_offset_bits``, ``fine_switch_offsets``,
       ``fine_switch_enable_on``, ``fine_switch_enable_off``,
       ``fine_release_old_hits``, ``fine_triggerless_switch``,
       ``fine_triggerless_ts_reset``, ``fine_validated_switch``,
       ``fine_validated_ts_reset``
   * - Corrected time extended to the timeline as a 16-bit time
     - ``fine_offset_extremes``, ``fine_window_edges``, ``fine_dfe_zero``,
       ``fine_ts_reset_old_hit``, ``fine_locked_writes``,
       ``fine_bank_readback``, ``fine_strip_group_access``,
       ``fine_triggerless_switch``, ``fine_triggerless_ts_reset``
   * - The first slice of a new triggerless epoch at ``X`` instead of
       ``X - 8``
     - ``fine_triggerless_switch``, ``fine_triggerless_ts_reset``
   * - Offset writes to a strip group land in its configured mask
     - ``fine_strip_group_access``
   * - MASK_ADDR bits 6 and 5 together taken as a hot clear
     - ``fine_hot_and_offset_bits``
   * - The corrected time extended against the acceptance tick as a 16-bit
       time, so a ``T_c`` after that tick reads as 65,536 ticks older
     - ``fine_offset_extremes``, ``fine_window_edges``, ``fine_dfe_zero``,
       ``fine_dfe_zero_accept``, ``fine_ts_reset_old_hit``,
       ``fine_locked_writes``, ``fine_bank_readback``,
       ``fine_strip_group_access``, ``fine_triggerless_switch``,
       ``fine_triggerless_ts_reset``
   * - The late check on the corrected time of a pixel, modulo 2^16
     - all 19 tests above whose names start with ``fine_``, and
       ``triggerless_late_bound``
   * - Completeness without the margin, while the slice tiling and the
       release keep theirs
     - ``fine_margin_slice_order``
   * - The release of an off epoch with FINE_EN set bound by the
       ``D_fe`` wait alone
     - ``fine_mode_off_release``
   * - The short last slice of a triggerless epoch not placed
     - ``fine_short_last_slice``
   * - The short last slice merged into the slice before it
     - ``fine_short_last_slice``

Note that no hit can show the margin of the completeness rule in an
event's contents. A hit whose corrected time is the last tick ``E`` of a
window has ``T <= E + 8`` and is accepted by ``E + 8 + D_fe``, which is 16
ticks before the window is complete with the margin and 8 ticks before it
would be complete without it. The model stores a hit at its acceptance
tick, so ``fine_margin_ends`` passes against a model without the margin and
is aimed at a block that stores a hit late within its input depth. The
margin shows at the ports where completeness places a slot, which
``fine_margin_slice_order`` checks.

``fine_off_release_tie`` and ``fine_off_release_arrival`` came later. They
were run against four models with the release of an off epoch planted
wrong, each in a scratch copy of the tree with the 8 + 2 testbench linked
against that model, together with the 21 older tests whose names start
with ``fine_``, ``triggerless_late_bound``, ``triggerless_newly_live``,
``release_lock_edge`` and ``status_release_edge``. The first row repeats a
fault of the table above. Both new tests pass against it, because at
``D_fe`` 1 and 20 the ``D_fe`` wait alone gives the right tick.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Rule planted wrong in the model
     - Tests that fail
   * - The release of an off epoch with FINE_EN set bound by the ``D_fe``
       wait alone
     - ``fine_mode_off_release``
   * - The release of an off epoch with FINE_EN set bound by the margin
       alone, without the ``D_fe`` wait
     - ``fine_off_release_arrival``
   * - The margin added to the ``D_fe`` wait of the release as well
     - ``fine_mode_off_release``, ``fine_off_release_tie``,
       ``fine_off_release_arrival``
   * - The margin bound of an off epoch one tick later (``X + m_old + 10``)
     - ``fine_mode_off_release``, ``fine_off_release_tie``

Hot pixels at full load
~~~~~~~~~~~~~~~~~~~~~~~

``fullload_hot`` checks the rate rule under the stated load, where it
matters in the beam hall. The generator adds four pixels in four different
double columns to the ``fullload`` traffic, each hit at 500 kHz with its own
random draws, so the rest of the traffic keeps its draws and every other
profile gives the same stimulus as before. The front-end dead time brings
each injected pixel to about 473 kHz. An ordinary pixel sees 20 MHz over
16,384 pixels, 1.2 kHz.

With ``HOT_INTERVAL`` at 6 the interval is 65,536 cycles, and a pixel turns
hot at its 16th counted hit in one interval (``HOT_LIMIT`` 15), which is
81 kHz. The margins come from the Poisson tail of the counts:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Case
     - Mean count
     - Probability
   * - An ordinary pixel passes the limit in one interval
     - 0.24
     - 4.5e-24 per pixel and interval, 5.1e-19 over the 16,380 ordinary
       pixels and the 7 intervals of the run
   * - An injected pixel stays at or below the limit in its first interval
     - 92.6
     - 1.7e-23 per pixel, 6.9e-23 for the four

The mean count of an injected pixel is taken over the part of the first
interval before its hot-bank read (65,214 cycles), and the dead time makes
its counts more regular than Poisson, so the second figure is an upper
bound. In the stimulus of seed 41 the four pixels pass the limit between
9,580 and 12,916 cycles after the restart, and no ordinary pixel has more
than five hits in one interval.

The test does not take the model's word for the hot pixels. The stimulus
names the pixels it drives hot (``HOT`` records) and the reply that it
expects for each hot-bank read (``HR`` records). It reads the hot bank of
each injected pixel's word so that the last read reaches the configuration
unit three cycles before the end of the first interval. Once the traffic
is over it reads every hot-bank word of the 64 double columns, which takes
65,536 cycles, and expects the four bits and nothing else. The testbench
matches every register-read reply to its read on the line and fails when a
hot-bank reply differs from its ``HR`` record or when a record gets no
reply. It also follows the rate rule for the injected pixels from the hits
accepted at the ports and from the ``HOT_LIMIT`` and ``HOT_INTERVAL`` writes
it decodes on the line. The hit that passes the limit must lie in the
first interval, and so must the last cycle covered by the first read that
shows the pixel hot, every read of the pixel's word must agree with the
cycle of that hit, global counter 16 must report exactly four pixels, and
global counter 17 must equal the hits of the four pixels accepted after
their sets. The checker still compares the stream and every counter with
the model, which also discards those hits rather than expecting them, so
they are not counted as lost.

Fine codes in generated tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The generator gives every pixel hit a fine code from 0 to 15, drawn from a
random stream of its own that is seeded from the test seed. Every other
record of a generated stimulus is therefore byte for byte what it was
before fine codes existed, and we regenerated the committed stimulus files
with the command on their first line. With the fine field taken out, every
committed file and the stimulus of every test in ``seeds.txt``,
``measure.txt`` and the runner compares equal to the output of the
generator without fine codes. A pixel record carries its fine code only
when it is not 0, after the extra field (``P 2100 9 14 30 0 11``). These
tests keep ``FINE_EN`` clear, so the fine code passes through and their
expected words change only in bits 27:24 of pixel words. The loss, latency
and reconfiguration targets are still taken from them with ``FINE_EN``
clear.

Offsets and ``FINE_EN`` draw from a second stream. With ``--offset-dcs N``
the generator writes a random offset from -128 to +127 to every region of
the first N double columns through ``MASK_ADDR`` bit 5, which takes six
frames a region, about 98,000 ticks for all 64. With ``--fine-en 1`` it
writes ``FINE_EN`` to the shadow bank, and the switch before the traffic
makes both active. In the ``reconfig`` profile the same option makes every
epoch draw its own ``FINE_EN``, and in the ``triggerless`` profile
``--fine-switches N`` adds N switches inside the traffic. When an epoch has
``FINE_EN`` set, the generator waits 8 more ticks (16 in triggerless mode)
before it takes the old bank as released.

The testbench checks two answers of the offset access by itself. A
``MASK_DATA`` read with ``MASK_ADDR`` bits 6 and 5 both set must answer data
0 with the invalid flag set, and an offset read of a strip group present in
the build must answer data 0 with the invalid flag clear.

Seed sweep
~~~~~~~~~~

``make sweep-fine`` runs the generator's fine-time profiles over many seeds
on the 8 + 2 build (``dv/sweep.mk``, rows in ``tests/cases/sweep_fine.txt``).
Each row names a kind of run, its profile, its seeds and its options, and an
option written ``lo:hi`` takes one value per seed, hashed from the seed, so a
run can be repeated from its name alone. The kinds cover validated runs with
offset accesses, short latencies with ``D_fe`` from 0 to 400, small ``D_fe``
around the late bound, hot pixels with ``FINE_EN``, the stated load,
reconfiguration with 21 to 40 switches and a timestamp reset, triggerless
runs that flip ``FINE_EN`` at switches, and self-validation. For these the
generator takes ``--dfe`` in the plain and self profiles, ``--hot-dcs`` to
keep injected hot pixels on the double columns of the build, and
``--fine-en`` and ``--offset-dcs`` in the self profile. Every earlier
stimulus is unchanged, byte for byte. The sweep fails when any run fails,
known failures included, so it stays outside CI. A run of seeds 100 to 139
over every kind (320 runs) passed. A later run of seeds 13 to 99, 140 to 150
and 241 to 245 over every kind but the dense one (824 runs) had six
failures, and their seeds joined their rows. The committed list (95 runs)
has the seven known failures of ``dv/known_failures.txt``: one exact
comparison above overflow, one reconfiguration run over its profile's loss
limit, two release-gap writes that the ports leave open, two strips that
the model's cluster table treats unlike the block, and one reconfiguration
run that ends in a triggerless epoch while its last slice is still inside
the block.

Lane-stall sweep
~~~~~~~~~~~~~~~~

The interface specification (Output lanes) lets the testbench stall the
strobes of any lane for any time, and a slot that waits behind the
stalled lanes must still get every hit it claims, however old its window start becomes. ``stall_half_range``
and ``far_record_expiry`` check one such case each. ``make sweep-stall``
runs random traffic with long stalls on the 8 + 2 build, outside CI, with
rows in ``tests/cases/sweep_stall.txt`` written as for the fine-time sweep.

With ``--stall N`` the generator stops every lane strobe once, for N ticks
(settings ``strobe_stop`` and ``strobe_resume``), while hits and VALIDATEs
go on. The spell draws from a random stream of its own, so the rest of the
traffic keeps its draws, and every stimulus generated without the option is
unchanged byte for byte. It starts at least 8,000 ticks into the traffic,
after the release of any switch that set up the epoch, and ends at least
20,000 ticks before the traffic does, so VALIDATEs after it claim hits
accepted during it. In the lossfree, knobs and fullload profiles four gamma
VALIDATEs, 32 ticks apart, follow the start of the spell. They all claim a
burst stamped inside their windows: half to all of ``--stall-burst``
pixels (16 unless given) in each of two double columns among the first
eight, and four strips in strip groups 0 and 1. The first event fills the
lanes, so the later slots wait out the spell with their hits. In the
reconfig profile the spell starts up to 128 ticks after the end of a
VALIDATE frame and can meet a switch and its release. We keep it to 2^14
ticks there, inside the age rule of 2^15 ticks, and leave a switch during a
longer stall to ``release_after_far_stall`` and
``release_long_after_fe_wait``. In the other profiles a spell can
last up to 2^17 + 2^15 ticks, which keeps it inside the hang watchdog's
200,000 cycles. A run with a stall does not check the loss or latency
target, since both assume a strobe every 16 cycles.

With ``--stall-spells K`` (1 to 8) the strobes stop K times for N ticks
each. The generator splits the traffic into K equal parts and places one
spell in each part as it places a single spell, so each part needs
N + 28,000 ticks. The burst goes with the first spell. Spells are written as
``STALL from until`` records, and a run with one spell keeps the two
settings.

.. list-table::
   :header-rows: 1
   :widths: 20 18 44 10 8

   * - Row
     - Spell (ticks)
     - Traffic
     - Compare
     - Seeds
   * - ``sweep_stall_short``
     - 200 to 900
     - knobs, 6 to 10 MHz, ``W`` 600 to 1,023, 150 to 300 kHz of
       VALIDATEs, one or two lanes
     - exact
     - 1 to 3
   * - ``sweep_stall_half``
     - 30,000 to 36,000
     - knobs, ``L`` 0 to 4,095, 2 MHz, 2 kHz per strip, 25 to 40 kHz,
       bursts of up to 12 pixels
     - exact
     - 1, 2
   * - ``sweep_stall_wrap``
     - 66,000 to 100,000
     - knobs, ``L`` 0 to 4,095, 1 MHz, 1 kHz per strip, 8 to 15 kHz,
       bursts of up to 12 pixels
     - exact
     - 1, 2
   * - ``sweep_stall_far``
     - 132,000 to 160,000
     - knobs, ``L`` 0 to 4,095, 0.5 MHz, 1 kHz per strip, 5 to 10 kHz,
       bursts of up to 12 pixels
     - exact
     - 1, 2, 12
   * - ``sweep_stall_overflow``
     - 66,000 to 100,000
     - knobs, 8 to 12 MHz, ``W`` 1,023, 40 to 60 kHz
     - loss-covered
     - 1, 3, 6, 7, 11, 14, 16
   * - ``sweep_stall_load``
     - 132,000 to 160,000
     - fullload
     - loss-covered
     - 1
   * - ``sweep_stall_reconfig``
     - 200 to 16,000
     - reconfig, 12 to 20 switches
     - loss-covered
     - 1
   * - ``sweep_stall_spells``
     - 3 spells of 200 to 900
     - knobs as ``sweep_stall_short``, over 120,000 ticks
     - exact
     - 1, 2
   * - ``sweep_stall_overflow_spells``
     - 3 spells of 66,000 to 100,000
     - knobs as ``sweep_stall_overflow``, over 400,000 ticks
     - loss-covered
     - 1, 2
   * - ``sweep_stall_reconfig_spells``
     - 3 spells of 200 to 16,000
     - reconfig, 12 to 20 switches
     - loss-covered
     - 1

Rates are those of the full-size traffic, of which the 8 + 2 build keeps
the first 8 double columns and 2 strip groups. The model does not know
about the stall, so it expects no loss and no refusal from it, and the
exact rows keep the load low enough for that. From the start of the burst
to the end of the spell a double column takes at most 29 hits and the
table at most 14 VALIDATEs over the first 200 seeds of each exact row,
against 32 entries and 16 slots. In the other rows the buffers and the table
overflow during the spell (``--loss-covered 1`` selects the loss-covered
compare in the knobs profile). Every missing hit must then be covered by a
loss word of its source, and a validation refused for a full table must
appear in a run that gives that reason.

In ``sweep_stall_overflow_3`` VALIDATEs 24 to 30 are refused, and the
expired counters of sources 64 and 65 read 60 and 60 against ranges of 54
to 60 and 56 to 60.

Unlike ``sweep-fine``, a failed run that ``dv/known_failures.txt`` lists
is reported without failing the target, and any other failed run fails
it. A failing seed stays in its row.

On the current RTL the list gives 24 runs and all pass, at 11 to 45
seconds a run on two jobs. Seeds 2 to 20 of the overflow row and 3 to 8 of
the three spell rows also pass. With the RTL of commit f386474 and the
single-spell rows of the list, the four runs whose spell passes 2^17 ticks
(``sweep_stall_far_1``, ``_2``, ``_12`` and ``sweep_stall_load_1``) stop on
the assertion ``a_horizon_not_ahead``.

Reference model readings
------------------------

The model follows the interface specification. Where the specification
leaves a choice open, or where the ports do not show what the block decided,
the model and the checker read it as below.

Model and checker
~~~~~~~~~~~~~~~~~

**Drop records.** Records are said to go at release, but nothing says
whether a record expires earlier. The model keeps every record to the
release, so its records give an upper bound, and the checker accepts an
overflow count between the drops that lie inside the window and the sum of
the records of the claimed epochs that overlap it.

**Full table.** Whether a slot is free depends on the lanes. The model
refuses a validation as full only when sixteen slots cannot have been freed
(none of them has reached completeness plus one tick, or an older one is in
that state). When the table may be full, it expects an event, and the
checker also accepts the number inside a run with the full reason.

**Runs of one slot.** The model merges a refusal into the run of the
youngest slot when that slot cannot have been started, and otherwise gives
it a run of its own. The checker compares runs number by number, so either
split is accepted. A slot with runs of two kinds sends them in kind order,
whatever order they opened in.

**Cluster table.** The chip keeps a closed cluster's entry until it drains,
one per cycle from the cycle after its closing tick, and frees the entry in
the cycle after that. The model frees it earlier, for a strip accepted on
the closing tick. Where the chip stores a strip that the model dropped, the
checker accepts the hit in loss-covered mode as one that may be present. The
seed sweep found this reading incomplete. In ``sweep_reconfig_89`` the
model drops a strip accepted one tick before an older cluster closes, which
the chip stores, and the chip then drops a later strip that the model
stores, so the overflow counts agree and the expired counts differ by one.
In ``sweep_reconfig_142`` the chip stores a strip outside every cluster the
model expects. Both are listed as known failures.

**Old-epoch windows past the epoch's end.** A VALIDATE or a self-validation
claims every live epoch of its mode, also an old epoch whose window starts
after that epoch's last tick. Such a window holds no hit and overlaps no
drop record, but the slot is complete only once that window is, at
``V - L + D_fe + M_IN`` with the old epoch's values. Without that window
the model would expect the event several hundred ticks early after a switch
that raised the latency (``switch_window_past_end``). Every claim is tied to
its epoch, so a later epoch on the same index is never claimed through it,
and a claim of a released index is dropped from ``r + 4``.

**Stale hits of a reused index.** The window invariant also places every
hit on the tick count and requires it to be stamped while its epoch was
current, which tells a hit of a released epoch from one of a later epoch on
the same index. A front end can still offer a hit stamped in the released
epoch after the later epoch has taken the index, and from that epoch's
first tick on the checks at acceptance judge it by the later epoch. The
checker therefore lets such a stamp lie up to the epoch's ``D_fe`` before
its first tick. ``stale_index_switch`` and ``stale_index_strip`` send such
a hit in an event.

**Self-validation across a switch.** The claims are made at pin tick plus 5
and the header epoch is taken at pin tick plus 3, so an event can hold hits
of the epoch after its header's epoch. The checker accepts such a hit under
that later epoch's window.

**Expired hits.** The model counts an unclaimed hit as expired on the first
tick at which the Expiry horizon rule lets the chip drop it: the bound of
the hit's epoch mode has passed ``T`` and no slot that is not yet final
claims a window of that epoch starting at or before ``T``. The chip counts
the same hit on that tick or later, so service-frame sums never pass the
model's count.

**Replies on a full response queue.** When the queue is full is not visible
at the ports, because the framer takes replies only between events. The
checker judges each reply when the next one arrives. It expects the reply
while fewer than four earlier replies are still unreceived at its entry
tick (read tick plus 3), and it expects no reply when four earlier replies
entered after the header of one event arrived and that event's trailer
arrived at least 1,024 ticks after the entry, so the framer was surely
inside the event throughout. Otherwise it accepts either. Every reply it
finds missing adds one to the model's count of global counter 11.

**Release tick in the gap.** The model keeps the release tick ``r`` of an
old epoch as an interval, from the first tick that the old epoch's own
bounds and its completed slots allow to the arrival of the last trailer that
holds it, and narrows it from what the ports show. The testbench hands over
``time_bus`` of every cycle (``mel_model_time_bus_seen``), so a switch or a
timestamp reset in the gap is decided by the toggle at ``X`` (or at the
request tick plus 3), and the old-epoch hits counted as late since an
accepted request move to the no-epoch counter. A toggle anywhere else, or a
missing one, fails. The generators do not keep requests clear of the gap.

**Hot-pixel counters.** The model counts a hot set (global counter 16) and a
hot discard (counter 17) in the cycle in which it accepts the hit, as it
does for the masked, late and no-epoch counters, so it runs a few cycles
ahead of the block there too.

**Hot pixels in the release gap.** An old-epoch hit of a hot pixel accepted
in the gap is a hot discard before ``r`` and a no-epoch discard from ``r``
on, so the checker compares the sum of counters 3, 4, 5 and 17 for the hits
of the gap, and a MON_DATA_LO read of one of these four counters inside the
gap gets one expected reply for each range of release ticks that gives the
same value. The checker keeps at most 4,096 such hits, 64 hit thresholds
and 16 candidate replies per read. Past those limits it takes the hits as
decided, so a longer sweep of hits across a gap could fail falsely.

**A hit of a hot pixel.** Besides comparing the stream, the checker fails a
received pixel hit when the model has its pixel hot over the hit's whole
possible acceptance range, from its ``T`` to ``T + D_fe``.

**Upsets of the hot-pixel registers.** The model does not follow a double
upset of HOT_LIMIT or HOT_INTERVAL, which would move the limit or the
period without a write. The upset tests therefore keep hot-pixel traffic
away from double upsets of those bits.

**Corrected time on the tick count.** The model keeps every hit on its own
64-bit tick count, which never wraps, and subtracts the offset there in
sixteenths of a tick with a floor division. This gives the same ``T_c`` and
``F_c`` as the subtraction modulo 2^22 on the extended time, because the
late check has already bounded the hit's age. For example, a hit at
``T`` = 3 with ``F`` = 0 and ``O`` = +127 gives -79 sixteenths, so ``T_c``
is 65,531 in its timeline and ``F_c`` is 1. Strips are never corrected.

**Margins of the release.** We take the old epoch's own release bound from
the last corrected time ``X - 1 + m_old``. In validated and self-validation
mode the horizon bound moves by ``m_old``. In triggerless mode it moves by
``2 m_old``, since the last slice ends at ``X - 1 + m_old`` and is complete
``m_old`` ticks after that. A slot whose old window starts at or before
``X - 1 + m_old`` holds the release like any slot with an old window before
``X``, and only a window starting later is dropped from ``r + 4``. The
arrival bound stays in raw time. The release tick itself stays an interval
narrowed from the ports, as in the gap.

**Expiry with offsets.** A triggerless hit is held ``m_e`` ticks longer
before the model counts it as expired, because its slice completes that much
later. In the other modes the hold already runs from ``T_c``.

**Lifetime in the checker.** The checker places a received hit on the tick
count from its ``T_c`` and the header, and it accepts the tick from ``m_e``
ticks before the epoch's first tick to ``m_e`` ticks after its last one. The
hot-pixel check widens the hit's acceptance range by ``m_e`` on both sides in
the same way, so it never fails a hit that a raw ``T`` within the margin
could explain.

**Offset access to strip groups.** A strip-group number present in the build
answers an offset read with data 0 and the invalid flag clear, and an
offset write there is refused and counted while the shadow is locked,
although it changes nothing. With MASK_ADDR bits 6 and 5 both set, a write
is neither carried out nor counted and a read answers with the invalid flag
set for every source number. MASK_ADDR reads back bit 5.

The self-test scenarios ``fine``, ``fine_slices``, ``fine_tiling``,
``fine_tiling_ts_reset`` and ``fine_release_claims`` hold hand-written
words for the offsets -128, -1, 0, +1 and +127 with ``F`` 0 and 15, across
the wrap and across a timestamp reset, for hits moved across both window
edges, and for the slice overlap at a switch and at a timestamp reset. The
model must produce exactly those words, the register replies and the
refusal count, and the slice placements, completeness ticks and release
tick of the specification's examples with FINE_EN set. ``make checker-test`` also requires the
checker to fail a pixel word with a wrong ``F_c``, a hit moved by its offset
past the first tick of its window, and an old-epoch hit of the overlap sent
in the new epoch's first slice.

Testbench
~~~~~~~~~

**Ready in tick 0.** ``col_ready`` and ``strip_ready`` stay low up to and
including tick 0, the first cycle after the synchronized release, and from
tick 1 on ``col_ready`` is the inverse of the previous cycle's acceptance.
A hit that waits through a reset is accepted in tick 1 at the earliest.

**Reset and the model.** The tick count of the model inputs keeps running
through a reset. ``mel_model_reset`` is called in the first cycle after
each release (the cycle in which ``time_bus`` shows 0 again), before any
other call for that cycle. Command bits, prompt bits and hits of cycles in
reset are not passed to the model. Words received before the reset stay
checked, and the receiver starts over with lane count one.

**Front ends across a reset.** The front-end models are not reset with the
block. A particle in reset captures ``time_bus`` = 0, and hits that are
waiting are offered again once ``col_ready`` or ``strip_ready`` rises.

**Strobe stalls.** ``CFG lanes_stall n`` lengthens one strobe interval in
four on every lane by 1 to ``n`` cycles, drawn from the test seed. ``CFG
lane_skew s`` (default 5) places the first strobe of lane ``l`` at cycle
``(l * s) mod 16``, so lane phases differ as the Output lanes section
allows.

**Block shown between strobes.** ``lane_block`` may change at most once
between two strobes, from an idle block to a formed block. The testbench
skips the change in the cycle right after a strobe, because the holding
register then shows its next block, and flags any later change that
replaces a block other than an idle block.

**Configuration upsets.** ``U <tick> <copy> <bit>`` flips bit ``bit`` of
``u_config.u_tmr.copy_q[copy]`` in the middle of cycle ``tick``, so the vote
at the edge that ends the cycle sees it. Every copy must hold the majority
one cycle later, and global counter 12 must count one for every bit
position that disagreed in that cycle. Two copies flipped at one position
move the configuration to the flipped value and count one, so a read of the
register returns the flipped bit until software writes it again.

**Counter reads under service frames.** The chip clears a counter when a
frame reports it and the model never does, so the testbench adds the sum
that frames have reported for that counter to every MON_DATA reply before
the checker compares it, and subtracts the corrections caused by upsets
from counter 12. A test that reads counters with MON_DATA therefore reads
them after SVC_INTERVAL is back at zero and the last frame has gone out.

**Lane count of an event.** Every event header is expected over the lane
count of its header's epoch, and an alignment round that changes the lane
count must be followed directly by an event header, with no run, service or
register-read word between them.

**Hang watchdog.** Runs that the chip merges differently from the model
count as outstanding for the watchdog, so a long idle stretch after such a
run would also trip it.

**Checker statistics.** ``mel_check_stat`` counts hits judged by the wrong
epoch (``MEL_STAT_WRONG_EPOCH``) and lost validations
(``MEL_STAT_LOST_VALIDATIONS``). Every hit or tag they count is also a
checker error, so a passing test has zero of each.

Unit tests of the match core
----------------------------

The unit testbench runs nine tests (edges, full, credit, release, reset,
far, far_alias, far_reuse and random) at 4 and 32 entries with the pixel
payload and at 64 entries with the strip payload. The random test runs on
two seeds, so ``make unit-test`` makes 30 runs. Each test names the cover
points it must reach, and it fails when one is not reached: hits on both
window edges and one tick outside each, windows across the 2^18 and 2^16
wraps, broadcasts four cycles apart and at the credit limit, a full buffer
during a match, out-of-order and merged drops, an edge hit written in the
cycle before its broadcast, release with entries and drop records left, and
a reset in mid-traffic with a write in the first cycle after it. The far
test holds broadcasts for about 262,000 ticks, so stored hits, far windows
and a far horizon pass 2^17 ticks of age, and at each step it checks the
stored count, the copies and markers of each window and the expired pulses
against counts of its own. The far_alias test holds two windows on the same
18-bit ticks, one range apart, until the younger one is marked far, and each
must claim only its own hits. In the far_reuse test the copier is stalled
behind an older window, so places that a far window noted at its mark are
freed only after the mark. New hits on the far window's ticks one range
later then take those places, and the far window must leave them to a
younger window.

Unit test of the hot-pixel stage
--------------------------------

A second unit testbench drives one double-column buffer with column hits,
interval ticks and hot-bank accesses on the mask bus, and follows the rate
rule in port cycles with a reference of its own, written from the
specification and not from the RTL's pipeline. One directed test covers a
pixel just below and just above the limit, boundary and restart sweeps at
limits 1 and 15 and to and from limit 0, a hot clear swept around an
automatic set, and a reset in mid-interval. Four random tests of 30,000
cycles each run on their own seeds. Every run fails when one of its listed
corner cases is not reached. A third testbench drives the fine codes and
region offsets of one double-column buffer in one directed and two random
runs, and checks every pixel word and every mask and offset readback
against a reference of its own, so ``make unit-test`` makes 38 runs in all.

Formal proofs
-------------

``make formal`` runs the proofs below and three Verilator simulations
(``mel_vt_sim``, ``mel_ho_sim`` and ``mel_mb_sim``) that drive the same
properties with random legal stimulus. Depths, run times and the
environment of every task are given in the Formal proofs document.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Task
     - Kind
     - What it shows
   * - ``validation_table`` ``credit``
     - Induction
     - No source has more than ``MATCH_Q_DEPTH`` broadcasts without a credit
       back
   * - ``validation_table`` ``order``
     - Induction
     - Broadcasts and slots to the builder in allocation order, each once,
       with the window and ``ne`` vector they were given
   * - ``validation_table`` ``numbers``
     - Induction
     - Every number of each kind enters and leaves once and in order, as an
       event or in a run
   * - ``validation_table`` ``hz_base`` to ``hz_goals``
     - Induction, in ten tasks
     - The horizon never passes the window start of a slot whose ``ne``
       vector is not back, and never moves back, while every horizon
       candidate lies less than 2^15 ticks behind the current tick
   * - ``handover`` ``prove`` and ``cover``
     - Induction, cover
     - Shadow lock, refusals, toggle on time, release only after
       ``D_fe + M_IN`` and the old horizon, no old-index hit judged after
       the release
   * - ``match_buffer`` ``prove`` and ``reach``
     - Induction, cover
     - Match queue under the credit rule, ``ne`` latency, no held or pending
       entry freed, copies in acceptance order with their marker, every expiry
       reported once

Coverage and mutants
--------------------

``make coverage`` builds the top-level testbench at the 8 + 2 size with line
and branch coverage and runs on it the tests listed above for that build,
with all their checks. It reports lines and branches per file and fails when
the total of either is below the 90% target, or when one of its tests fails.
No line or branch is excluded. The full-size tests give no coverage data.
It also reports the hit count of every bin of the testbench's cover points
and fails when one of them has none. The bins are sampled from the received
stream and from the model's placement of the event that the checker matched.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Bins
   * - ``cg_event.cp_wrap``
     - A window that straddles the timestamp wrap of its epoch
   * - ``cg_event.cp_first_edge``, ``cp_last_edge``
     - An expected hit on the first tick and on the last tick of a window
   * - ``cg_event.cp_same_tick``
     - A VALIDATE with the same ``V`` as the event before it
   * - ``cg_event.cp_open_switch``, ``cp_hit_epochs``
     - A validation that claims windows of both live epochs, and an event
       that holds hits of both epoch indices
   * - ``cg_event.cp_full_buffer``
     - A loss word with an overflow count from a double column and from a
       strip group
   * - ``cg_event.cp_mode``, ``cp_lanes``, ``cp_truncated``
     - Events of each validation kind (validated, self-validation,
       triggerless), events sent over one to four lanes, and a truncated
       event
   * - ``cg_refusal``
     - Run words with the full, lost, no-epoch and rejected reasons
   * - ``cg_reject.cp_outcome``
     - A REJECT taken, late and unmatched, as the checker resolved it
   * - ``cg_reject.cp_when``
     - A REJECT applied before its slot's ready tick, and one applied at or
       after it that was taken and one that was late
   * - ``cg_reject.cp_runs``, ``cp_two_slots``
     - A rejected run word followed by the slot's own run words, and a
       REJECT whose tag is held by two slots
   * - ``cg_counters``
     - A refused epoch switch and a refused register access, from the
       counters read out at the end
   * - ``cg_hot.cp_boundary``
     - A hit accepted at a nonzero limit within two cycles before a
       boundary and one accepted in the boundary cycle, and the same around
       a restart by a register write
   * - ``cg_hot.cp_set``, ``cp_discard``, ``cp_old_epoch``
     - Counters 16 and 17 moved in a global service frame, and a hot
       discard of an old-epoch hit as the model counted it
   * - ``cg_hot.cp_set_wins_clear``
     - A hot clear that leaves its pixel hot, because a hit set it while
       the clear was on its way, as the model counted it
   * - ``cg_hot.cp_access``
     - A hot-bank read with a bit set, and a hot read and a hot write
       addressed to a strip group
   * - ``cg_fine.cp_fine_code``
     - Pixel words with ``F_c`` 0 and 15
   * - ``cg_fine.cp_crossed``
     - A pixel word whose ``T_c`` differs from the raw ``T`` of its hit. The
       testbench keeps the last four hits accepted on each pixel and pairs
       the word with the hit of the same epoch index and ToT whose
       ``{T, F}`` lies nearest, at most 128 sixteenths of a tick away
   * - ``cg_fine.cp_offset_refused``
     - An offset write to a double column decoded at least four cycles
       after a switch command and before the epoch toggle on ``time_bus``
       at the tick it names, so inside the lock
   * - ``cg_fine.cp_offset_read``
     - Offset reads of a double column from bank 0 and from bank 1,
       answered without the invalid flag
   * - ``cg_fine.cp_strip_group``
     - An offset read and an offset write addressed to a strip group
   * - ``cg_fine.cp_both_bits``
     - A read and a write with ``MASK_ADDR`` bits 6 and 5 both set
   * - ``cg_fine.cp_fine_en_switch``
     - Reads of the active ``FINE_EN`` (0x28) in two neighbouring epochs
       that differ, once turned off and once turned on. A read in cycle
       ``n`` is placed in the epoch that ``time_bus`` shows in ``n + 1``
   * - ``cg_fine.cp_stamp_tick``
     - A pixel hit accepted in the tick of its stamp, and a pixel word of
       such a hit whose ``T_c`` lies after that tick, paired as for
       ``cp_crossed``

CI runs every row of ``dv/mutants/mutants.tsv`` with ``make mutants-ci``.
One copy of the tree carries every row behind a run-time selector, and each
row runs its named test on that copy's 8 + 2 testbench with the selector set
to the row. A row that the selector cannot guard is planted in a copy of
its own. These are M32, in a function that a parameter calls, M244, whose
condition runs over three lines, and M246, in the ``return`` of a function.
A row without a named test runs the whole mutant suite, the unit tests
first for the match core. The suite holds 12 directed cases, 6 seeded tests
and 89 scripted tests at the 8 + 2 size. A survivor must be listed in
``dv/mutants/survivors.txt`` as proved or waived, with its reason. A proved
row runs its proofs from ``dv/mutants/proofs.txt`` in CI, except the proofs
marked there as too long for CI, which run only in ``make mutants-table``.
These are M02 and M14 on the full-size validation table. M40 is waived,
so none of its proofs run. ``make
mutants-all`` plants every row in a copy of its own, and ``make mutants``
does so for the 30 rows of ``dv/mutants/ci_subset.txt`` (15 on control lines
and 15 on data lines, in 18 files and every unit). The Mutants document
gives how the rows and the subset were drawn and how the selector is
planted.

Synthesis and timing
--------------------

``make synth`` maps the 8 + 2 build (``mel_top`` with 8 double columns and
2 strip groups) and, at full size, the four units that grow with the source
count (validation table, event builder, monitor and configuration) to the
ASAP7 RVT cells with Yosys, against the slow-corner (SS) Liberty files. The
DC buffer and the strip group are the same at both sizes, so their full-size
figures are those of the 8 + 2 build. The report gives cells and flops per
unit and fails unless every configuration bit has three copy flops.

OpenSTA then times every netlist under the project SDC at the same corner:
the whole 8 + 2 top, one instance of each unit inside it, and each
full-size unit on its own. The two-flop reset synchronizer is timed only as
part of the top. For every unit the report gives the worst setup slack and
the five worst paths with start, end, slack and logic depth (the cells after
the launch point). Flops are named after the register bits they drive
(``group_count_q[6]_reg``), so the paths can be read against the RTL.

Before placement the clock is ideal, nets carry only pin loads and
high-fanout nets are not buffered, so these figures rank paths and show
logic depth but do not sign off timing. Only data pins are timed. Recovery
and removal checks stay off because the reset tree is not built until
placement. The report fails when a unit has no section, no constrained path
or fewer than five paths, or when a line of the timing output cannot be
parsed. Negative slack is marked as violated but does not fail the report,
since closure is judged after routing by ``make pnr``.

Gate-level tests
----------------

``make gls`` starts the 8 + 2 netlist from X in Icarus and checks that
every control output is known in reset and for 400 cycles after it, and
that no ready is asserted in reset.

The top-level testbench does not elaborate the 8 + 2 netlist in useful
time, so ``make gls-test`` synthesizes the smallest build that the top, the
model and the testbench support, 2 double columns and 1 strip group, with
the same script. It then builds the top-level testbench on that netlist in
Verilator with ``MEL_NETLIST`` defined and random initial flop state. The
cell models are written by Yosys from the functions in the same Liberty
files, because Verilator cannot run the UDP tables of the PDK's flop models.
Stimulus of the sources that the build lacks is dropped, and the output is
checked word for word against the reference model, exactly as at RTL. Each
run also drains for 20,000 cycles after its last tick.

The netlist runs are shorter than their RTL counterparts, because the
netlist simulates at a few hundred cycles per second. ``lossfree_1`` covers
60,000 ticks instead of 200,000, at the stated load rates so that the two
double columns see useful traffic, and the reconfiguration run has 21
switches and one timestamp reset instead of 200 switches and five resets.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and purpose
   * - ``lossfree_1``
     - ``mel_gen`` lossfree profile, seed 1, at 20 MHz of pixel hits,
       50 kHz per strip and 100 kHz of validations over 60,000 ticks
   * - ``reconfig_switch_reset``
     - ``mel_gen`` reconfiguration profile, seed 1, with 21 epoch switches
       and one timestamp reset, changing latency, window, masks, mode and
       lane count under traffic
   * - ``lane_changes``
     - The ``lanes`` scenario of ``mel_stim.py``, drawn for the 8 + 2 build:
       ten lane-count changes with stalled serializers
   * - ``tmr_flip``
     - One flip of bit 61 of the configuration struct (bit 3 of the active
       latency) in copy 0, 1 and 2 in turn, 3,000 ticks apart, under traffic
   * - ``tmr_scrub``
     - The ``tmr`` scenario of ``mel_stim.py``, drawn for the 8 + 2 build:
       single and double upsets, then one flip of every bit of the struct
       in copy 0, 1 or 2 in rotation, so every configuration bit is flipped
       in one of its copy flops

In ``tmr_flip`` the testbench deposits each flip into the state of the copy
flop, found by its name (``copy_q[N]_reg`` with N = copy x 192 + bit), after
a falling clock edge. Before the next rising edge it checks that the voted
output still holds the majority and that the correction output is set. One
cycle later all three copies must hold the vote again, and a read of the
correction counter after each flip must show exactly one more correction
than before. A copy flop missing from the netlist fails the test.

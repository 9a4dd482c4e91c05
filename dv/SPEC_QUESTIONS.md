# Specification readings

## Reference model readings

1. Decoder start. The specification does not say where the first 16-bit check ends after reset. The model checks the bits of ticks 0 to 15 first. Any start gives the same decoded commands after a SYNC preamble of 21 frames or more.
2. Request timing. The cycle in which a decoded request reaches the configuration and reconfiguration units is read as the decoder pulse cycle, bit 0 tick plus 5. This matches the stated TS_RESET_DELAY of 7.
3. Epoch release. The exact release tick is not fixed. The model releases at the later of `X - 1 + D_fe + 17` and the validated-mode horizon (`X + 32 + max(comp) + L + W + 1`). Writes and switches within that margin are timing-dependent, so the generators keep clear of it.
4. Cluster close and the cluster table. A cluster that closes on tick `c` is read as free for a strip accepted on tick `c`. A dropped cluster or strip counts one in the overflow count.
5. Strip group mask words 2 to 15. A MASK_DATA access to those words of a strip group is read as data zero with the invalid flag clear.
6. Self-validation mask bank. The strip OR is read with the mask bank of the epoch current at pin tick plus 3.
7. Loss word position. "A loss word after its hits" is read as directly after that source's hit words, before the next source. The checker accepts either that or a later position in the event.
8. Cluster order across epochs with different `D_fe`. Clusters are expected in `(T, epoch, first strip)` order even when the epochs close clusters at different delays.
9. Decoder start and TS_RESET delay, revised. The specification now fixes both. The model makes its first check on the bits that end at tick 12, and a TS_RESET whose bit 0 is on tick `k` starts the new timeline at `k + 8`. Readings 1 and 2 are replaced by this, except that an EPOCH_SWITCH lead is still measured at `k + 5`.
10. Drop record lifetime. Records are said to go at release, but nothing says whether a record expires earlier. The model assumes it does not, so its records give an upper bound. The checker accepts an overflow count between the drops that lie inside the window and the sum of the records of the claimed epochs that overlap it.
11. Table full. Whether a slot is free depends on the lanes. The model refuses a validation as full only when sixteen slots cannot have been freed (none of them has reached completeness plus one tick, or an older one is in that state). When the table may be full, it expects an event and the checker also accepts the number inside a run with the full reason.
12. Runs of one slot. The model merges a refusal into the run of the youngest slot when that slot cannot have been started, and otherwise gives it a run of its own. The checker compares runs number by number, so either split is accepted. When one slot carries runs of two kinds, the model sends them in kind order (VALIDATE, self-validation, slice), as Event composition says, whatever order they opened in.
13. Release and VALIDATE. The model releases an old epoch at the earliest tick allowed. A VALIDATE that arrives after that tick but before the chip releases can claim the old epoch in the chip. When the old epoch is the only one in validated mode, the chip may then give an event where the model gives a no-epoch run. The generators keep VALIDATEs away from that interval.

## Testbench readings

14. Ready in tick 0. The Reset section keeps `col_ready` and `strip_ready` low until the first clock edge after the synchronized release, which is the edge that ends tick 0. The testbench therefore requires both readies low up to and including tick 0, and `col_ready` equal to the inverse of the previous cycle's acceptance from tick 1 on. A hit that waits through a reset is accepted in tick 1 at the earliest.
15. Reset and the model. The tick count of the model inputs keeps running through a reset. `mel_model_reset` is called in the first cycle after each release (the cycle in which `time_bus` shows 0 again), before any other call for that cycle. Command bits, prompt bits and hits of cycles in reset are not passed to the model. Words received before the reset stay checked, and the receiver starts over with lane count one.
16. Front ends across a reset. The front-end models are not reset with the block. A particle in reset captures `time_bus` = 0, and hits that are waiting are offered again once `col_ready` or `strip_ready` rises.
17. Strobe stalls. `CFG lanes_stall n` lengthens one strobe interval in four on every lane by 1 to `n` cycles, drawn from the test seed. `CFG lane_skew s` (default 5) places the first strobe of lane `l` at cycle `(l * s) mod 16`, so lane phases differ as the Output lanes section allows.
18. Block shown between strobes. The Output lanes section allows `lane_block` to change at most once between two strobes, from an idle block to a formed block. The testbench skips the change in the cycle right after a strobe, because the holding register then shows its next block, and flags any later change that replaces a block other than an idle block.

## Reference model readings, reconfiguration

19. Release of an old epoch. The model now releases on the first tick at which the bounds of the old epoch's mode have passed `X - 1` and no slot that claims a window of the old epoch starting before `X` is within eight ticks of its completeness. A VALIDATE placed after the switch can hold the release this way at short latency. For a self-validation epoch the bound takes `SELF_DELAY` as zero, as the Expiry horizon table says. The reconfiguration generator leaves 1,200 ticks after the latest of these bounds before it writes the shadow again.
20. Masks at release. The model copies the active mask bank of every source into the shadow bank at release, as the Masks section says. Before this the model kept the old shadow masks, which no test had exercised.
21. Old-epoch windows past the epoch's end. The Validation kinds table has a VALIDATE or a self-validation claim every live epoch of its mode, with no exception for an old epoch whose window starts after that epoch's last tick. Such a window holds no hit and overlaps no drop record, because every old-epoch hit is stamped before `X`, but the slot is complete only once that window is, at `V - L + D_fe + M_IN` with the old epoch's values. The model used to leave the window out. After a switch that raised the latency it then had the event waiting several hundred ticks early, and a chip that sent a service frame in between failed the yield check. `switch_window_past_end` failed this way on the old rule. Service frame 23 was taken from cycle 9,409 while the model had event 12 waiting from cycle 9,391, and the event's old-epoch window (9,260 to 9,360 with `L` 0 and `D_fe` 320) makes it complete at 9,696. The model now claims every live epoch of the mode, and the test passes. The specification does not say what a claim means once the claimed epoch is released before the slot is complete, which can happen when the old latency is below `D_fe + M_IN`. The model then still waits for the window with the old epoch's `D_fe`, and the test keeps every such slot complete before the release.
22. Self-validation hold-off across a switch. A hold-off started in one self-validation epoch is read as still running after a switch to another self-validation epoch. The reconfiguration test has such pairs, so a chip that restarts the hold-off at the switch would show a different number of self-validation events.
23. Self-validation placed across a switch. The claims are made at pin tick plus 5 and the header epoch is taken at pin tick plus 3, so an event can hold hits of the epoch after its header's epoch. The checker accepts such a hit under that later epoch's window.
24. Clamp of SLICE_LEN. The Register map says that bits not listed ignore writes and that a write to SLICE_LEN is clamped to 256 to 1,024, but not which comes first. The chip clamps the whole 16-bit value (writing 0x5A5A reads back 1,024), while the model keeps bits 10:0 first (0x5A5A gives 602). We read it as the chip does, because a user who writes a value above the range expects the upper limit. The register test writes only values up to 2,047 to SLICE_LEN until this is settled.
25. Mask reset. The Register map gives MASK_DATA no reset value. The tests read it as "every mask bit is clear after reset", since without that no hit of any test would be guaranteed to pass its mask check, and the register test reads unwritten active mask words as zero.
26. Configuration upsets. `U <tick> <copy> <bit>` flips bit `bit` of `u_config.u_tmr.copy_q[copy]` in the middle of cycle `tick`, so the vote at the edge that ends the cycle sees it. The testbench expects every copy to hold the majority one cycle later, and global counter 12 to count one for every bit position that disagreed in that cycle. Two copies flipped at one position move the configuration to the flipped value and count one, so a read of the register returns the flipped bit until software writes it again.
27. Counter reads under service frames. The chip clears a counter when a frame reports it and the model never does, so the testbench adds the sum that frames have reported for that counter to every MON_DATA reply before the checker compares it, and subtracts the corrections caused by upsets from counter 12. The monitor test therefore reads counters only after SVC_INTERVAL is back at zero and the last frame has gone out.
28. Lane count of an event. Every event header is expected over the lane count of its header's epoch, and an alignment round that changes the lane count must be followed directly by an event header, with no run, service or register-read word between them.
29. Hang watchdog. A test fails when no word other than a filler has arrived for 200,000 cycles (`CFG hang_limit`) while the model has released more events, runs and register replies than were received. Runs that the chip merges differently from the model count as outstanding, so a long idle stretch after such a run would also trip it.
30. Clamp of SLICE_LEN, model. The model now clamps the whole 16-bit write data, as reading 24 reads it, so writing 0x5A5A stores 1,024 in the model too.
31. Checker counters. `mel_check_stat` has two more counters, `MEL_STAT_WRONG_EPOCH` (15) and `MEL_STAT_LOST_VALIDATIONS` (16), and the DPI functions are unchanged. Every hit or tag they count is also a checker error, so a passing test has zero of each.
32. Release under an output backlog. The model releases an old epoch once no slot that claims it is within eight ticks of its completeness. A slot that is complete but not yet broadcast, because the output is backed up, still holds the old epoch's horizon in the chip, so the chip releases later. With validations arriving about five times faster than one lane could send their events, the chip kept the old epoch live about 8,000 ticks longer than the model, and the model then expected a second reset to be accepted that the chip refused. `ts_reset_pending` keeps its output below the lane rate for this reason.

## Monitor counter readings

33. Expired hits. The model used to count an unclaimed hit as expired only when it dropped its own record of the hit, 70,000 ticks after `T`, or at a release. It now counts the hit on the first tick at which the Expiry horizon rule lets the chip drop it: the bound of the hit's epoch mode has passed `T` and no slot that is not yet final claims a window of that epoch starting at or before `T`. The chip counts the same hit on that tick or later, so service-frame sums never pass the model's count.
34. Accepted hits. The Monitor counters table now says that counter 0 counts the hits written into a double column's buffer and the clusters written into a strip group's buffer, so a hit lost to overflow or a strip merged into a cluster is not counted. The model counts the same, and the tests compare counter 0 against it like every other counter.
35. Counter readout. Every top-level test ends with SYNC frames on the stimulus line's frame grid and a write of 256 to SVC_INTERVAL, so the model and the chip see the same extra commands. The sums are taken from the third frame after the write on, because up to two frames may have been captured before it.

## Reference model readings, revised

36. Strip OR mask, revised. The model now masks the prompt bits of pin tick `t` with the mask bank of the epoch current at `t`, as the Self-validation section says. Mode, `SELF_DELAY` and `SELF_HOLDOFF` still come from the epoch current at `t + 3`. This replaces reading 6.
37. Release under an output backlog, revised. The Epochs section releases an old epoch once its horizon has passed `X - 1`, and a slot keeps its windows in the horizon until its nonempty bits are back from every source. The ports do not show when that happens, only that it lies between the slot's completeness and the arrival of its trailer. The model now holds the release until the checker has received every event that claims an old-epoch window starting before `X`, as well as the bounds of reading 19, so it refuses a switch, a timestamp reset or a shadow write that the chip surely refuses under a backlog. A request that arrives after the chip has released but before the last such trailer is still decided as refused, so the generators keep their 1,200-tick margin. This replaces the slot rule of reading 19 and the caveat of reading 32.
38. Replies dropped on a full response queue. The Refusals table refuses a read when the four-entry response queue is full, gives no reply and counts it in global counter 11, and a refused MON_DATA_LO still takes its snapshot. When the queue is full is not visible at the ports, because the framer takes replies only between events. The checker therefore judges each reply when the next one arrives. It expects the reply while fewer than four earlier replies are still unreceived at its entry tick (read tick plus 3), and it expects no reply when four earlier replies entered after the header of one event arrived and that event's trailer arrived at least 1,024 ticks after the entry, so the framer was surely inside the event throughout. Otherwise it accepts either. Every reply it finds missing adds one to the model's count of global counter 11.
39. Cluster table, revised. The Strip clusters section now gives the chip's timing: a closed cluster keeps its entry until it drains, one per cycle and no earlier than the cycle after its closing tick, and the entry is free from the cycle after it drains. The model keeps the rule of reading 4 and frees the entry for a strip accepted on the closing tick. The chip never drops a strip that the model stores. Where the chip stores a strip that the model dropped, the checker accepts the hit in loss-covered mode as one that may be present.
40. Cluster order, revised. The model and the Event composition section list the clusters of a strip group in closing order, so an old-epoch cluster with the earlier `T` follows a new-epoch cluster that closed first (`corner_strip_order`). This replaces reading 8.

## Reference model readings, release gap

41. STATUS and the bank registers in the tick before a switch. The Register map samples STATUS in cycle `n` but takes bits 1, 3 and 15:8, and the bank behind 0x10 to 0x1F, from the epoch state of tick `n + 1`. The model now does the same and counts a switch or timestamp reset that starts an epoch in tick `n + 1`. Bit 3 in the tick before a release still follows the model's own release tick, which the ports fix only when no slot holds the release.
42. Requests in the release gap. The Epoch switches and the shadow lock section gives a switch or timestamp reset inside the release gap two allowed outcomes. The model takes a request to be in the gap when the old epoch's own bounds passed before the request tick, every slot that claims an old-epoch window starting before `X` was complete before it, and the checker has not yet received the trailer of one of them. It then keeps the lock set and counts nothing until the tick in which the new epoch would start (`X`, or the request tick plus 3 for a timestamp reset). The testbench hands over `time_bus` of every cycle through `mel_model_time_bus_seen`. A toggled epoch index in that tick means the request was accepted, and the model moves the old epoch's release to the request tick, moves the old-epoch hits it counted as late since then to the no-epoch counter, and starts the new epoch. Otherwise it counts the refusal in global counter 10. The testbench compares `time_bus` with the model in every cycle, so a toggle anywhere else, or a missing one, fails. While a request waits, a service frame may already show its refusal and those no-epoch hits. A release held back by a trailer now clears the lock at once instead of a tick later, because the block released before the trailer left. This replaces readings 3 and 13 and the last sentence of reading 37 for switches and timestamp resets. `release_backlog` places its switch and its first timestamp reset in the gap, so it now checks that STATUS follows the outcome rather than the refusal itself. A shadow write, a VALIDATE or a STATUS read inside the gap is still decided as if the release came with the trailer, and the generators keep them out of it.
43. Late and no-epoch hits at the release. The Front-end interface discards a hit as no-epoch only when its index names no live epoch at acceptance, and an epoch is live up to its release. The model counts an old-epoch hit accepted before its release tick as late and one accepted in or after it as no-epoch, which is what the specification says. An earlier reading of the RTL suggested that the block counted such hits as no-epoch in about the last two ticks before its release. `release_edge_hits` accepts one old-epoch pixel per tick from six ticks before to four ticks after a release that the `D_fe + M_IN` wait fixes (an off epoch with `D_fe` 40), and the block counts six late and five no-epoch, as the model does. A release that the horizon holds is not tested at the tick, because the ports do not show its cycle.
44. Requests in the release gap, revised. The Epoch switches and the shadow lock section now gives every request kind its outcome against the release tick `r`. The model keeps `r` as an interval and narrows it from what the ports show, and the generators no longer keep requests clear of the gap. This replaces readings 3, 13, 19 and 42 where they differ.
45. Claims of a released epoch. The Broadcast and completeness section drops a slot's claim of a released index from `r + 4`. The model ties every claim to its epoch, so a later epoch on the same index is never claimed through it, and the checker's invariant 1 requires each hit to be stamped while its epoch was current.

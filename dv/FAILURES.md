# Open failures

No failure is open.

## Reference model readings, release gap

39. STATUS and the bank registers in the tick before a switch. The Register map samples STATUS in cycle `n` but takes bits 1, 3 and 15:8, and the bank behind 0x10 to 0x1F, from the epoch state of tick `n + 1`. The model now does the same and counts a switch or timestamp reset that starts an epoch in tick `n + 1`. Bit 3 in the tick before a release still follows the model's own release tick, which the ports fix only when no slot holds the release.
40. Requests in the release gap. The Epoch switches and the shadow lock section gives a switch or timestamp reset inside the release gap two allowed outcomes. The model takes a request to be in the gap when the old epoch's own bounds passed before the request tick, every slot that claims an old-epoch window starting before `X` was complete before it, and the checker has not yet received the trailer of one of them. It then keeps the lock set and counts nothing until the tick in which the new epoch would start (`X`, or the request tick plus 3 for a timestamp reset). The testbench hands over `time_bus` of every cycle through `mel_model_time_bus_seen`. A toggled epoch index in that tick means the request was accepted, and the model moves the old epoch's release to the request tick, moves the old-epoch hits it counted as late since then to the no-epoch counter, and starts the new epoch. Otherwise it counts the refusal in global counter 10. The testbench compares `time_bus` with the model in every cycle, so a toggle anywhere else, or a missing one, fails. While a request waits, a service frame may already show its refusal and those no-epoch hits. A release held back by a trailer now clears the lock at once instead of a tick later, because the block released before the trailer left. This replaces readings 3 and 13 and the last sentence of reading 37 for switches and timestamp resets. `release_backlog` places its switch and its first timestamp reset in the gap, so it now checks that STATUS follows the outcome rather than the refusal itself. A shadow write, a VALIDATE or a STATUS read inside the gap is still decided as if the release came with the trailer, and the generators keep them out of it.
41. Late and no-epoch hits at the release. The Front-end interface discards a hit as no-epoch only when its index names no live epoch at acceptance, and an epoch is live up to its release. The model counts an old-epoch hit accepted before its release tick as late and one accepted in or after it as no-epoch, which is what the specification says. The README noted from reading the RTL that the block counts such hits as no-epoch in about the last two ticks before its release. `release_edge_hits` accepts one old-epoch pixel per tick from six ticks before to four ticks after a release that the `D_fe + M_IN` wait fixes (an off epoch with `D_fe` 40), and the block counts six late and five no-epoch, as the model does. A release that the horizon holds is not tested at the tick, because the ports do not show its cycle.

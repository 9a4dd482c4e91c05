# Open failures

## mel_match_buffer: released entries are not counted as expired

When `release_i` kills entries that no validation claimed, `expired_o` does not pulse for them. The interface specification (Epochs) says that at release the sources drop the remaining old-epoch hits and count the unclaimed ones as expired, and `expired_o` is the only way the match core reports them to the monitor. Entries killed by the horizon are counted correctly.

| item | value |
| --- | --- |
| seed | 34 (also 24, 101, 201, 202, 301, 302) |
| command | `make -f dv/unit/unit.mk unit-test`, or alone `build/unit/mb_d64/Vmel_match_buffer_tb +test=release +seed=34 +verilator+rand+reset+2 +verilator+seed+34` |
| expected | one `expired_o` pulse for each of the 34 unclaimed index-0 entries that the release kills, as the model counts |
| observed | `expired_o pulsed 1 times, 34 entries died unclaimed` at the end of the drain |

The random tests lose expiries the same way whenever the release of the old index comes before the rotating scan has reached old entries that the horizon already passed (DEPTH 64, seed 301: 2,234 pulses for 2,415 entries). With epoch switches turned off, the same seeds count every expiry exactly. No other check fails in these runs, so copies, markers, loss counts, `ne_o` and credits agree with the model.

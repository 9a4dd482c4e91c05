# Directed cases for mutants that the other tests left alive

from mel_stim import validate_on
from mel_stim_fine import COUNTER_EVENTS, expect_globals, expect_sources
from mel_stim_hot_epoch import check_offers
from mel_stim_lifetime import hit, stalled_claims

# Double column 0 (32 entries) takes 36 pixels stamped 6,188 to 6,258 and
# drops the last four into its two drop records. Four VALIDATEs (V 10,403
# to 10,499, L 4,095, W 1,023) claim all of them while every strobe stops
# from 10,363 to 150,000, so the records are more than 2^17 ticks old when
# the far slots leave. Only their far marks can expire them then, because
# the modular compare reads them as younger than the horizon.
#
# After the stall the column takes 33 more pixels stamped from 152,000 on,
# and the last one is dropped at 152,065. It must open a record of its own.
# A record left over from before would take it instead, with its earliest
# time moved to 152,065 and its latest still at 6,258, which spans every
# window start of the next 2^17 ticks. So the first VALIDATE after the stall
# carries the drop and the second one, with its window starting 100 ticks
# after the drop, must carry no loss word.
FAR_STALL_FROM, FAR_STALL_UNTIL = 10363, 150000
REFILL_STAMP = 152000
REFILL_DROP = REFILL_STAMP + 2 * 32 + 1


def scenario_far_record_expiry(stim):
    stalled_claims(stim, FAR_STALL_FROM, FAR_STALL_UNTIL, 36)

    for index in range(33):
        stamp = REFILL_STAMP + 2 * index
        hit(stim, stamp + 1, 0, 3 * index + 1, 15, stamp)
    validate_on(stim, REFILL_DROP + 4095 + 10)
    validate_on(stim, REFILL_DROP + 100 + 4095 + 1023)
    check_offers(stim)
    expect_globals(stim, {COUNTER_EVENTS: 6})
    expect_sources(stim, {0: 64}, claimed=(0,))
    return 3000


MUTANTS_REPAIR_SCENARIOS = {
    'far_record_expiry': scenario_far_record_expiry,
}

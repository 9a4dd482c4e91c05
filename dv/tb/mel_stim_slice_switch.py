# Old-epoch slices that are complete in the ticks around a switch

from mel_stim import DECODE_DELAY, FRAME, LATENCY, MODE, SELF_DELAY, SLICE_LEN, TS_RESET_DELAY, WINDOW, switch_lead
from mel_stim_fine import (FINE_EN, MARGIN, M_IN, RELEASE_FIRST, VALIDATE_PLACE_DELAY, ts_reset,
                           validate_placed)

SLICE = 256
OLD_DFE = 320


def lead_for(stim, tick, wanted, modulus):
    start = stim.slot(tick, 3)
    for lead in range(100, 100 + modulus):
        if (start + 3 * FRAME - 1 + DECODE_DELAY + lead) % modulus == wanted:
            return lead
    raise ValueError('no switch lead gives %d modulo %d' % (wanted, modulus))


# A triggerless epoch (SLICE_LEN 256, D_fe 320) ends at X, which lies
# `after_complete` ticks after one of its slices is complete, so by the
# slice rule that slice is placed on the tick after it is complete. A
# request of the new epoch comes `request_offset` ticks after X: a VALIDATE
# placed there by a validated epoch, or at a timestamp reset (whose own frame
# takes that VALIDATE slot) a strip hit stamped there that a self-validation
# epoch with SELF_DELAY 0 turns into a request. The slice's event must leave
# ahead of the request's.
def slice_at_switch(stim, after_complete, request_offset, fine, at_ts_reset):
    margin = MARGIN if fine else 0
    fine_writes = [(FINE_EN, 1)] if fine else []
    complete_after_start = SLICE - 1 + OLD_DFE + M_IN + margin

    if at_ts_reset:
        x2_in_frame = (FRAME - 1 + TS_RESET_DELAY) % FRAME
    else:
        x2_in_frame = (VALIDATE_PLACE_DELAY % FRAME - request_offset) % FRAME
    x1_in_frame = (x2_in_frame - complete_after_start - after_complete + margin) % FRAME

    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 1), (SLICE_LEN, SLICE)] + fine_writes)
    x1 = switch_lead(stim, tick, lead_for(stim, tick, x1_in_frame, FRAME))

    mode = [(MODE, 2), (SELF_DELAY, 0)] if at_ts_reset else [(MODE, 0)]
    tick = stim.writes(x1 + RELEASE_FIRST, mode + [(LATENCY, 600), (WINDOW, 200)] + fine_writes)
    x2_in_slice = (x1 - margin + complete_after_start + after_complete) % SLICE
    if at_ts_reset:
        start = stim.slot(tick)
        while (start + FRAME - 1 + TS_RESET_DELAY) % SLICE != x2_in_slice:
            start += FRAME
        x2 = ts_reset(stim, start)
        stim.strip(x2 + request_offset, 0, 5, 10)
    else:
        x2 = switch_lead(stim, tick, lead_for(stim, tick, x2_in_slice, SLICE))
        validate_placed(stim, x2 + request_offset)
    if (x2 - after_complete - x1 + margin - complete_after_start) % SLICE:
        raise ValueError('no slice is complete %d ticks before %d' % (after_complete, x2))

    # Hits in the old epoch's last slices, so that their events carry words
    for index in range(8):
        stim.pixel(x2 - 400 + 37 * index, index % stim.num_dc, 10 + index, 20)
    return 4000


def scenario_slice_complete_on_switch(stim):
    return slice_at_switch(stim, 0, 3, False, False)


def scenario_slice_complete_after_switch_fine(stim):
    return slice_at_switch(stim, -1, 3, True, False)


def scenario_slice_complete_on_ts_reset(stim):
    return slice_at_switch(stim, 0, -3, False, True)


def scenario_slice_complete_on_ts_reset_fine(stim):
    return slice_at_switch(stim, 0, -2, True, True)


SLICE_SWITCH_SCENARIOS = {
    'slice_complete_on_switch': scenario_slice_complete_on_switch,
    'slice_complete_after_switch_fine': scenario_slice_complete_after_switch_fine,
    'slice_complete_on_ts_reset': scenario_slice_complete_on_ts_reset,
    'slice_complete_on_ts_reset_fine': scenario_slice_complete_on_ts_reset_fine,
}

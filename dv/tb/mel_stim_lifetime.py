# Lifetimes of buffer entries across an epoch switch

from mel_stim import DFE, LATENCY, MODE, SLICE_LEN, WINDOW, switch_lead, validate_on
from mel_stim_hot_epoch import check_offers

MODE_VALIDATED, MODE_TRIGGERLESS, MODE_OFF = 0, 1, 3


# Hits stamped at `stamp` and offered in cycle a. Pixels are pinned, so
# check_offers() confirms that their column takes each in that cycle.
def hit(stim, a, dc, addr, tot, stamp):
    stim.pixel(stamp, dc, addr, tot, a - stamp - tot - 2)
    stim.__dict__.setdefault('pinned', set()).add((dc, stamp, a))


def strip_hit(stim, a, group, strip, tot, stamp):
    stim.strip(stamp, group, strip, tot, a - stamp - tot - 2)


# Six hits of epoch 0 (L 4,095, W 332, D_fe 320) in double column 0,
# stamped 127 to 147 and accepted two ticks later, which only a VALIDATE up
# to about 5,630 could still claim. Returns the first free command tick.
def held_old_hits(stim):
    tick = stim.sync(0)
    for index in range(6):
        stamp = 127 + 4 * index
        hit(stim, stamp + 2, 0, 10 + index, 20, stamp)
    return tick


# Off epoch from the first tick after the release of epoch 0 (at 6,247 for
# a switch to 756), so the run ends with no slice in flight
def end_off(stim, x):
    tick = stim.write(x + 5500, MODE, MODE_OFF)
    return switch_lead(stim, tick, 100)


# A switch to X = 756 into a triggerless epoch (SLICE_LEN 256, D_fe 100)
# with a pixel every 40 ticks in the same column, accepted five ticks after
# its stamp. At most ten new-epoch hits wait for their slice, so with the
# six old ones the buffer never holds more than 16 claimable hits, and
# every slice must carry its hits without a loss word.
def scenario_free_order_triggerless(stim):
    tick = held_old_hits(stim)
    tick = stim.writes(tick, [(MODE, MODE_TRIGGERLESS), (SLICE_LEN, 256), (DFE, 100)])
    x = 756
    stim.switch(tick, x)
    end = end_off(stim, x)
    for index, stamp in enumerate(range(x, end - 40, 40)):
        hit(stim, stamp + 5, 0, index % 256, 12, stamp)
    check_offers(stim)
    return 3000


# The same column switched at 756 to a validated epoch with L 0 and W 0.
# A pixel every 60 ticks, and a VALIDATE with V on each stamp, so every
# event must carry its one new-epoch hit. A new hit stays claimable for the
# 1,055 ticks of the future-validation bound, about 18 of them at a time.
def scenario_free_order_validated(stim):
    tick = held_old_hits(stim)
    tick = stim.writes(tick, [(LATENCY, 0), (WINDOW, 0)])
    x = 756
    stim.switch(tick, x)
    for index, stamp in enumerate(range(x + 60, x + 6000, 60)):
        hit(stim, stamp + 5, 0, index % 256, 12, stamp)
        validate_on(stim, stamp)
    check_offers(stim)
    return 3000


# Four clusters of epoch 0 in strip group 0, then a switch to the
# triggerless epoch of free_order_triggerless and a single-strip cluster
# every 16 ticks. About 24 new-epoch clusters wait for their slice at a
# time, far below the 64 entries.
def scenario_free_order_strip(stim):
    tick = stim.sync(0)
    for index in range(4):
        stamp = 127 + 4 * index
        strip_hit(stim, stamp + 2, 0, 4 * index, 10, stamp)
    tick = stim.writes(tick, [(MODE, MODE_TRIGGERLESS), (SLICE_LEN, 256), (DFE, 100)])
    x = 756
    stim.switch(tick, x)
    end = end_off(stim, x)
    for index, stamp in enumerate(range(x, end - 16, 16)):
        strip_hit(stim, stamp + 5, 0, index % 32, 10, stamp)
    return 3000


LIFETIME_SCENARIOS = {
    'free_order_triggerless': scenario_free_order_triggerless,
    'free_order_validated': scenario_free_order_validated,
    'free_order_strip': scenario_free_order_strip,
}

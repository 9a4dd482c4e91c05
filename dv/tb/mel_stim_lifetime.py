# Lifetimes of buffer entries, epoch indices and slots that wait behind stalled lanes

from mel_stim import (DECODE_DELAY, DFE, FRAME, LATENCY, MODE, SLICE_LEN, WINDOW, switch_lead,
                      validate_on)
from mel_stim_fine import (COUNTER_EVENTS, COUNTER_LATE, COUNTER_NO_EPOCH, expect_globals, expect_sources,
                           ts_reset)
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


# Switch at X = 756 into a triggerless epoch (SLICE_LEN 256, D_fe 100), and
# to an off epoch from the first tick after the release of epoch 0 at
# 6,247, so the run ends with no slice in flight. Returns both switch ticks.
def triggerless_span(stim, tick):
    tick = stim.writes(tick, [(MODE, MODE_TRIGGERLESS), (SLICE_LEN, 256), (DFE, 100)])
    x = 756
    stim.switch(tick, x)
    tick = stim.write(x + 5500, MODE, MODE_OFF)
    return x, switch_lead(stim, tick, 100)


# The triggerless epoch with a pixel every 40 ticks in the same column,
# accepted five ticks after its stamp. At most ten new-epoch hits wait for
# their slice, so with the six old ones the buffer never holds more than 16
# claimable hits, and every slice must carry its hits without a loss word.
def scenario_free_order_triggerless(stim):
    x, end = triggerless_span(stim, held_old_hits(stim))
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


# Four clusters of epoch 0 in strip group 0, then the triggerless epoch
# with a single-strip cluster every 16 ticks. About 24 new-epoch clusters
# wait for their slice at a time, far below the 64 entries.
def scenario_free_order_strip(stim):
    tick = stim.sync(0)
    for index in range(4):
        stamp = 127 + 4 * index
        strip_hit(stim, stamp + 2, 0, 4 * index, 10, stamp)
    x, end = triggerless_span(stim, tick)
    for index, stamp in enumerate(range(x, end - 16, 16)):
        strip_hit(stim, stamp + 5, 0, index % 32, 10, stamp)
    return 3000


# Stale hits of a released index. Epoch 0 switches at 692 to epoch A (off,
# D_fe 5, index 1), which switches at 6,756 to epoch B (off, index 0) and is
# released at 6,777. Epoch C then takes index 1 at X_C = 7,332, or at 7,239
# by a timestamp reset. Hits of index 1 stamped at 6,755, the last tick of
# A, are offered late and accepted from X_C - 4 to X_C, one source each.
# Up to X_C - 1 each is a no-epoch discard and in no event. From X_C on it
# is judged by epoch C.
STALE_STAMP = 6755
STALE_SOURCES = {-4: 1, -3: 0, -2: 2, -1: 3, 0: 4}


def stale_setup(stim, dfe_c, by_ts_reset):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, MODE_OFF), (DFE, 5)])
    stim.switch(tick, 692)
    stim.switch(6192, 6756)
    tick = stim.writes(6784, [(MODE, MODE_VALIDATED), (LATENCY, 0), (WINDOW, 1023), (DFE, dfe_c)])
    if by_ts_reset:
        return ts_reset(stim, 7216)
    stim.switch(tick, 7332)
    return 7332


# Strips 3, 7, 11, 15 and 19 of group 0, so no two of them merge. Only the
# hit accepted on X_C can be late.
def stale_case(stim, dfe_c=1023, by_ts_reset=False, strips=False, late=0):
    x = stale_setup(stim, dfe_c, by_ts_reset)
    for after, dc in sorted(STALE_SOURCES.items()):
        if strips:
            strip_hit(stim, x + after, 0, 19 + 4 * after, 9, STALE_STAMP)
        else:
            hit(stim, x + after, dc, 77, 9, STALE_STAMP)
    check_offers(stim)
    validate_on(stim, x + 80)
    expect_globals(stim, {COUNTER_EVENTS: 1, COUNTER_LATE: late, COUNTER_NO_EPOCH: 4})
    return 3000


def scenario_stale_index_switch(stim):
    return stale_case(stim)


# In C's timeline the hit accepted at X_C is 58,781 ticks old, so late
def scenario_stale_index_ts_reset(stim):
    return stale_case(stim, by_ts_reset=True, late=1)


def scenario_stale_index_strip(stim):
    return stale_case(stim, strips=True)


# C keeps D_fe 320, below the stale hits' age of 573 to 577 ticks, so
# judged by C they would be late
def scenario_stale_index_late(stim):
    return stale_case(stim, dfe_c=320, late=1)


# Stale hits just after a release. Epoch 0 switches at 692 to epoch A (off,
# D_fe 4, index 1), which switches at 6,751 to epoch B (validated, L 0, W
# 1,023, index 0). The D_fe wait releases A at r = 6,771, and the release
# copies B's bank into the shadow, so epoch C on index 1 starts with B's
# values. Pixels and strips of index 1 are stamped at the end of A and
# accepted from r to r + 2, each before C starts, so each is a no-epoch
# discard and in no event.
RELEASE_R = 6771


def release_setup(stim, dfe_b):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, MODE_OFF), (DFE, 4)])
    stim.switch(tick, 692)
    tick = stim.writes(6192, [(MODE, MODE_VALIDATED), (LATENCY, 0), (WINDOW, 1023), (DFE, dfe_b)])
    stim.switch(tick, 6751)


# Request frames that reach the reconfiguration unit at r + 1
def ts_reset_after_release(stim):
    start = RELEASE_R + 1 - (FRAME - 1 + DECODE_DELAY)
    x = ts_reset(stim, start)
    if x != RELEASE_R + 4:
        raise ValueError('the TS_RESET moved, C starts at %d' % x)
    return x


def switch_after_release(stim, lead):
    start = RELEASE_R + 1 - (3 * FRAME - 1 + DECODE_DELAY)
    x = switch_lead(stim, start, lead)
    if x != RELEASE_R + 1 + lead:
        raise ValueError('the EPOCH_SWITCH moved, C starts at %d' % x)
    return x


# The pixel of double column 1 accepted at r is a no-epoch discard on any
# reading of the release
def release_case(stim, stale, x, expected_hits=0, stored=None):
    hit(stim, RELEASE_R, 1, 140, 9, 6749)
    for kind, after, source, index, tot, stamp in stale:
        if kind == 'P':
            hit(stim, RELEASE_R + after, source, index, tot, stamp)
        else:
            strip_hit(stim, RELEASE_R + after, source, index, tot, stamp)
    check_offers(stim)
    validate_on(stim, x + 80)
    expect_globals(stim, {COUNTER_EVENTS: 1, COUNTER_NO_EPOCH: 1 + len(stale) - expected_hits})
    expect_sources(stim, stored or {0: 0, 1: 0, 64: 0})
    return 3000


# A TS_RESET at r + 1 starts C at 6,775. The pixel at r + 1 and the strip at
# r + 2 were stamped at 6,750, 25 ticks before C. A source that judges them
# by C sends both in the event with T 65,511, and the event of V = 80 in C's
# timeline must have no hit.
def scenario_stale_index_release_ts_reset(stim):
    release_setup(stim, 1023)
    x = ts_reset_after_release(stim)
    return release_case(stim, [('P', 1, 0, 77, 9, 6750), ('S', 2, 0, 9, 33, 6750)], x)


# An EPOCH_SWITCH at r + 1 to X_C = 6,872 on the same timeline. The pixel of
# double column 2 accepted at X_C is judged by C and is the only hit of the
# event.
def scenario_stale_index_release_switch(stim):
    release_setup(stim, 1023)
    x = switch_after_release(stim, 100)
    stale = [('P', 1, 0, 77, 9, 6750), ('S', 2, 0, 9, 33, 6750), ('P', x - RELEASE_R, 2, 30, 9, 6750)]
    return release_case(stim, stale, x, expected_hits=1, stored={0: 0, 1: 0, 2: 1, 64: 0})


# C takes D_fe 20 from B, below the age of the strip at r + 1 (27 ticks)
# and of the pixel at r + 2 (23 ticks). Both must still count as no-epoch
# discards and not as late.
def scenario_stale_index_release_late(stim):
    release_setup(stim, 20)
    x = ts_reset_after_release(stim)
    return release_case(stim, [('S', 1, 0, 9, 33, 6745), ('P', 2, 0, 77, 9, 6750)], x)


# Four gamma VALIDATEs (V 10,403 to 10,499) of an epoch with L 4,095, W
# 1,023 and D_fe 20 claim the same 24 hits of double column 0, while every
# strobe stops from 10,363 to 140,040. The third and fourth slots wait for
# match-queue room far past 2^17 ticks, and their window starts (5,349 and
# 5,381) with them. A pixel of double column 1 accepted at 139,455, in the
# stall, is claimed by a VALIDATE at 144,045. All five events must carry
# their hits, and no hit may expire.
STALL_FROM, STALL_UNTIL = 10363, 140040


def stalled_claims(stim, stall_from, stall_until, count):
    """Four VALIDATEs claim count pixels of column 0 while the strobes stop"""
    stim.settings += ['strobe_stop %d' % stall_from, 'strobe_resume %d' % stall_until]
    tick = stim.sync(0)
    tick = stim.writes(tick, [(WINDOW, 1023), (DFE, 20)])
    switch_lead(stim, tick, 100)
    for index in range(count):
        stamp = 6188 + 2 * index
        hit(stim, stamp + 1, 0, 3 * index, 15, stamp)
    for index in range(4):
        stim.validate(10400 + 32 * index, phase=3)


def scenario_stall_half_range(stim):
    stalled_claims(stim, STALL_FROM, STALL_UNTIL, 24)
    hit(stim, 139455, 1, 40, 3, 139450)
    validate_on(stim, 139450 + 4095 + 500)
    check_offers(stim)
    expect_globals(stim, {COUNTER_EVENTS: 5})
    expect_sources(stim, {0: 24, 1: 1}, claimed=(0, 1))
    return 3000


FAR_STALL_X = 20060


# The four claims of stall_half_range on epoch 1, and a switch at X =
# 20,060 to epoch 2 (L 1,000, W 200, D_fe 100) while every strobe is
# stopped. Four epoch-2 VALIDATEs in the stall (V up to X + 4,400) hold the
# old horizon with their empty old windows, so the release waits for the
# resume. A LATENCY write 4,000 ticks after the resume must find the shadow
# free, and the switch to epoch 3 that uses it must be taken.
def far_stall_release(stim, resume):
    x = FAR_STALL_X
    stalled_claims(stim, STALL_FROM, resume, 24)

    # The stall outlasts the watchdog's default
    stim.settings.append('hang_limit %d' % (resume - STALL_FROM + 20000))

    # Epoch 2 while the lanes are stopped
    tick = stim.writes(12000, [(LATENCY, 1000), (WINDOW, 200), (DFE, 100)])
    if switch_lead(stim, max(tick, 19000), 1000) != x:
        raise ValueError('the switch to epoch 2 moved')
    for index in range(4):
        v = x + 2000 + 800 * index
        start = v - 1200
        hit(stim, start + 65, 1 + index, 20 + index, 10, start + 50)
        hit(stim, start + 115, 1 + index, 60 + index, 10, start + 100)
        strip_hit(stim, start + 165, 0, 4 * index, 8, start + 150)
        validate_on(stim, v)

    # Late in the stall, and claimed after it
    hit(stim, resume - 785, 5, 7, 10, resume - 800)
    validate_on(stim, resume + 300)

    # Shadow free again, and epoch 3 (L 500, W 100)
    tick = stim.write(resume + 4000, LATENCY, 500)
    tick = stim.write(tick, WINDOW, 100)
    later = resume + 6000
    hit(stim, later + 15, 6, 30, 10, later)
    validate_on(stim, later + 1100)
    x3 = switch_lead(stim, later + 2000, 200)
    hit(stim, x3 + 515, 7, 31, 10, x3 + 500)
    validate_on(stim, x3 + 500 + 550)

    check_offers(stim)
    expect_globals(stim, {COUNTER_EVENTS: 11})
    expect_sources(stim, {0: 24, 1: 2, 2: 2, 3: 2, 4: 2, 5: 1, 6: 1, 7: 1, 64: 4},
                   claimed=(0, 1, 2, 3, 4, 5, 6, 7, 64))
    return 3000


# Resume at X + 2^18 + 100. When the waiting slots have left, the old
# horizon lies between 2^17 and 2^18 ticks past X - 1, where the modular
# compare reads it as behind, and only the far mark of the last old tick
# lets the release pass. Without the mark the release would wait until the
# horizon is 2^18 ticks past X - 1, after the LATENCY write.
def scenario_release_after_far_stall(stim):
    return far_stall_release(stim, FAR_STALL_X + 2 ** 18 + 100)


# Resume at X + 2^17 + 10,000, so the release also comes more than 2^17
# ticks after the end of the D_fe wait
def scenario_release_long_after_fe_wait(stim):
    return far_stall_release(stim, FAR_STALL_X + 2 ** 17 + 10000)


ENTRY_FAR_AGE = 65536 + 1024


# The claims of stall_half_range with the strobes stopped until resume. A
# pixel of double column 1 and a strip of group 0, both stamped at stamp,
# are claimed only by a VALIDATE 500 ticks inside its window. The run goes
# on for the drain after the resume, even when the last command comes
# earlier.
def far_window_case(stim, resume, stamp):
    stalled_claims(stim, STALL_FROM, resume, 24)
    stim.settings.append('hang_limit %d' % (resume - STALL_FROM + 20000))
    stim.end = max(stim.end, resume)
    hit(stim, stamp + 2, 1, 200, 77, stamp)
    strip_hit(stim, stamp + 3, 0, 12, 55, stamp)
    validate_on(stim, stamp + 4095 + 500)


# The strobes stop from 10,363 to 268,630. The late pixel and strip are
# stamped at 268,041, which is tick 5,897 of the waiting windows (5,349 to
# 6,372 and 5,381 to 6,404) modulo 2^18, and are only about 600 ticks old,
# so not yet far, when those slots leave. They must go to the VALIDATE at
# 272,636 alone.
def scenario_far_window_late_hit(stim):
    far_window_case(stim, 268630, 5897 + 2 ** 18)
    check_offers(stim)
    expect_globals(stim, {COUNTER_EVENTS: 5})
    expect_sources(stim, {0: 24, 1: 1, 64: 1}, claimed=(0, 1, 64))
    return 3000


# Here the late pixel and strip are stamped at 267,544, 2^18 + 19 ticks
# after the start of the fourth window, and the strobes resume 500 ticks
# after they turn far themselves. Both stored times are then far, so the
# modular compare alone would put them in the third and fourth events. The
# VALIDATE at 272,139 waits behind those slots too, and its start turns far
# 1,547 ticks before the late hits, so its event must carry them. A pixel
# of double column 2 at 5,500 lies in all four early windows and, modulo
# 2^18, in the window of that VALIDATE, where it was already far when the
# start was marked.
def scenario_far_window_far_hit(stim):
    stamp = 5381 + 2 ** 18 + 19
    far_window_case(stim, stamp + ENTRY_FAR_AGE + 500, stamp)
    hit(stim, 5501, 2, 50, 15, 5500)
    check_offers(stim)
    expect_globals(stim, {COUNTER_EVENTS: 5})
    expect_sources(stim, {0: 24, 1: 1, 2: 1, 64: 1}, claimed=(0, 1, 2, 64))
    return 3000


LIFETIME_SCENARIOS = {
    'free_order_triggerless': scenario_free_order_triggerless,
    'free_order_validated': scenario_free_order_validated,
    'free_order_strip': scenario_free_order_strip,
    'stale_index_switch': scenario_stale_index_switch,
    'stale_index_ts_reset': scenario_stale_index_ts_reset,
    'stale_index_strip': scenario_stale_index_strip,
    'stale_index_late': scenario_stale_index_late,
    'stale_index_release_ts_reset': scenario_stale_index_release_ts_reset,
    'stale_index_release_switch': scenario_stale_index_release_switch,
    'stale_index_release_late': scenario_stale_index_release_late,
    'stall_half_range': scenario_stall_half_range,
    'release_after_far_stall': scenario_release_after_far_stall,
    'release_long_after_fe_wait': scenario_release_long_after_fe_wait,
    'far_window_late_hit': scenario_far_window_late_hit,
    'far_window_far_hit': scenario_far_window_far_hit,
}

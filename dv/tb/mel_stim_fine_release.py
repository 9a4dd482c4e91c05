# Fine-time release of an off epoch and the short last slice

from mel_stim import DECODE_DELAY, DFE, FRAME, MIN_SWITCH_LEAD, MODE, SLICE_LEN, STATUS, WINDOW
from mel_stim_fine import (FINE_EN, MARGIN, M_IN, RELEASE_FIRST, COUNTER_LATE,
                           COUNTER_REFUSED_ACCESS, fine_hit, fine_hits, fine_traffic,
                           expect_globals, expect_sources, keep_pinned_clear, next_epoch,
                           pixel_of, read_counters, ts_reset)
from mel_stim_hot_epoch import check_offers

COUNTER_NO_EPOCH, COUNTER_REFUSED_SWITCH = 5, 10

# Ticks from the first frame of a command to the units
ONE_FRAME = FRAME - 1 + DECODE_DELAY
THREE_FRAMES = 3 * FRAME - 1 + DECODE_DELAY


# Release tick of an off epoch that ends at X, from the larger of the
# arrival wait and the margin bound (B is 0 in mode off)
def off_release(x, dfe, fine_en):
    return x + max(dfe + M_IN, MARGIN * fine_en + 9)


# One off epoch ends at a switch to X, and one request reaches its unit
# `after` ticks past X: a STATUS read, a WINDOW write or another switch.
# Old-index pixels stamped on X - 1 are accepted `ages` ticks after that
# stamp, by default on X + 15, X + 16 and X + 17. FINE_EN of the next epoch
# is written first. Returns the first tick past the lock.
def off_round(stim, tick, index, fine_en, fine_next, kind, after, dfe=0, ages=(16, 17, 18)):
    tick = stim.write(tick, FINE_EN, fine_next)
    start = stim.slot(tick, 3)
    probe = start + 11 * FRAME
    x = probe + (ONE_FRAME if kind == 'status' else THREE_FRAMES) - after
    if x - (start + THREE_FRAMES) < MIN_SWITCH_LEAD:
        raise ValueError('switch to %d comes too late' % x)
    stim.switch(start, x & 0xFFFF)
    if stim.slot(probe, 1 if kind == 'status' else 3) != probe:
        raise ValueError('probe frame %d is taken' % probe)
    release = off_release(x, dfe, fine_en)

    for number, age in enumerate(ages):
        dc = (len(ages) * index + number) % stim.num_dc
        fine_hit(stim, x - 1, dc, pixel_of(number, index % 16), 5 * number, x - 1 + age)

    if kind == 'status':
        stim.read(probe, STATUS)
        return release + 2
    if kind == 'write':
        stim.write(probe, WINDOW, 0x100 + index)
        stim.read(release + 40, WINDOW)
        return release + 60

    # A switch taken here makes the next epoch current, with a copy of the
    # bank that FINE_EN was just written to
    begins = probe + THREE_FRAMES + 70
    stim.switch(probe, begins & 0xFFFF)
    return off_release(begins, dfe, fine_next) + 2


# Release of an off epoch with D_fe 0, where the margin bound X + 17 decides
# with FINE_EN set and the arrival wait X + 16 with it clear. Every probe
# runs once with each setting, at the same distance from X:
#   STATUS at X + 15 to X + 18  bit 3 clears from r - 1, bit 2 from r + 1
#   switch at X + 17 and X + 18  refused up to r
#   WINDOW write at X + 17, X + 18  refused up to r
# With FINE_EN set the switch and the write at X + 17 are refused, and of
# the pixels taken on X + 15 to X + 17 two are late and one a no-epoch
# discard. With it clear, one is late and two are no-epoch discards.
OFF_PROBES = [('status', 15), ('status', 16), ('status', 17), ('status', 18),
              ('switch', 17), ('switch', 18), ('write', 17), ('write', 18)]


def scenario_fine_mode_off_release(stim):
    rounds = [(fine_en, kind, after) for fine_en in (1, 0) for kind, after in OFF_PROBES]
    tick = stim.sync(0)
    x = next_epoch(stim, tick, [(MODE, 3), (DFE, 0), (FINE_EN, rounds[0][0])])

    tick = x + RELEASE_FIRST
    for index, (fine_en, kind, after) in enumerate(rounds):
        fine_next = rounds[min(index + 1, len(rounds) - 1)][0]
        tick = off_round(stim, tick, index, fine_en, fine_next, kind, after)
    read_counters(stim, tick + 100, (COUNTER_LATE, COUNTER_NO_EPOCH, COUNTER_REFUSED_SWITCH,
                                     COUNTER_REFUSED_ACCESS))
    check_offers(stim)
    return 3000


# Off epochs with D_fe 1 or 20, each round probed around the release r with
# FINE_EN set and then clear in the old epoch. At D_fe 1 with FINE_EN set
# the arrival wait and the margin bound tie on X + 17, and at D_fe 20 the
# arrival wait X + 36 decides, so r is the same with either setting. The
# rounds read STATUS from r - 2 to r + 1, and put a switch and a WINDOW
# write on r - 1, r and r + 1, where only the ones on r + 1 are taken. Of
# the four pixels of a round, the one taken D_fe after its stamp is stored
# and expires, the one on r - 1 is late and the ones on r and r + 1 are
# no-epoch discards.
def off_release_probes(stim, dfe, release_after):
    if off_release(0, dfe, 1) != release_after or off_release(0, dfe, 0) != release_after:
        raise ValueError('the release at D_fe %d is not X + %d' % (dfe, release_after))
    probes = [('status', release_after + step) for step in (-2, -1, 0, 1)]
    probes += [(kind, release_after + step) for kind in ('switch', 'write') for step in (-1, 0, 1)]
    rounds = [(fine_en, kind, after) for fine_en in (1, 0) for kind, after in probes]
    ages = (dfe, release_after, release_after + 1, release_after + 2)

    tick = stim.sync(0)
    x = next_epoch(stim, tick, [(MODE, 3), (DFE, dfe), (FINE_EN, rounds[0][0])])
    tick = x + RELEASE_FIRST
    for index, (fine_en, kind, after) in enumerate(rounds):
        fine_next = rounds[min(index + 1, len(rounds) - 1)][0]
        tick = off_round(stim, tick, index, fine_en, fine_next, kind, after, dfe, ages)
    read_counters(stim, tick + 100, (COUNTER_LATE, COUNTER_NO_EPOCH, COUNTER_REFUSED_SWITCH,
                                     COUNTER_REFUSED_ACCESS))

    refused = {kind: sum(1 for _, other, after in rounds if other == kind and after <= release_after)
               for kind in ('switch', 'write')}
    expect_globals(stim, {COUNTER_LATE: len(rounds), COUNTER_NO_EPOCH: 2 * len(rounds),
                          COUNTER_REFUSED_SWITCH: refused['switch'],
                          COUNTER_REFUSED_ACCESS: refused['write']})
    stored = {}
    for index in range(len(rounds)):
        dc = len(ages) * index % stim.num_dc
        stored[dc] = stored.get(dc, 0) + 1
    expect_sources(stim, stored)
    for dc, count in stored.items():
        stim.settings.append('expect_source_%d_2 %d' % (dc, count))
    check_offers(stim)
    return 3000


def scenario_fine_off_release_tie(stim):
    return off_release_probes(stim, 1, 17)


def scenario_fine_off_release_arrival(stim):
    return off_release_probes(stim, 20, 36)


# A triggerless epoch with FINE_EN set and SLICE_LEN 256 is current from
# X1, so its slices start on X1 - 8, and the switch at X2 falls on a slice
# boundary. The last full slice then ends on X2 - 1 and the last slice
# covers only X2 to X2 + 7. Old-epoch hits stamped X2 - 8 to X2 - 1 at -128
# (region 0 of double columns 0 and 1) correct onto those eight ticks, as
# do X2 - 1 at -1 with F 15 and at -16 (regions 1 and 2 of double column
# 2). Next to them, -128 on X2 - 9, -1 with F 14 on X2 - 1 and offset 0 on
# X2 - 1 stay in the full slice. The new epoch is triggerless with FINE_EN
# clear, so its first slice starts on X2 and its hits on X2 to X2 + 7 keep
# their raw time. A third triggerless epoch with FINE_EN set then ends the
# same way at a timestamp reset, where the short slice gives V = R in the
# old timeline and the new epoch's first slice V = 0. Each hit must be
# sent once, in the slice of its own epoch that holds its corrected time.
SLICE_OFFSETS = [(0, 0, -128), (1, 0, -128), (2, 1, -1), (2, 2, -16), (2, 3, 0)]


def short_slice_hits(stim, x):
    hits = [(x - 8 + step, step // 4, pixel_of(0, step), 15 * (step % 2)) for step in range(8)]
    hits += [(x - 9, 0, pixel_of(0, 8), 0), (x - 1, 2, pixel_of(1, 0), 15),
             (x - 1, 2, pixel_of(1, 1), 14), (x - 1, 2, pixel_of(2, 0), 0),
             (x - 1, 2, pixel_of(3, 0), 7)]
    hits += [(x + step, 3, pixel_of(0, step), 5 * step % 16) for step in range(8)]
    fine_hits(stim, hits)


def scenario_fine_short_last_slice(stim):
    slice_len, dfe = 256, 40
    tick = stim.sync(0)
    x1 = next_epoch(stim, tick, [(MODE, 1), (SLICE_LEN, slice_len), (DFE, dfe), (FINE_EN, 1)],
                    SLICE_OFFSETS)

    # Switch on the first slice boundary that leaves the lead
    tick = stim.write(x1 + RELEASE_FIRST, FINE_EN, 0)
    start = stim.slot(tick, 3)
    count = -(-(start + THREE_FRAMES + MIN_SWITCH_LEAD - (x1 - MARGIN)) // slice_len)
    x2 = x1 - MARGIN + count * slice_len
    stim.switch(start, x2 & 0xFFFF)
    short_slice_hits(stim, x2)

    # The timestamp reset starts its timeline 23 ticks after a frame, so X3
    # is put where the slice boundaries of its epoch meet that grid
    tick = stim.write(x2 + 300, FINE_EN, 1)
    start = stim.slot(tick, 3)
    earliest = start + THREE_FRAMES + MIN_SWITCH_LEAD
    x3 = earliest + (stim.origin + ONE_FRAME + 3 + MARGIN - earliest) % FRAME
    stim.switch(start, x3 & 0xFFFF)

    tick = stim.write(x3 + 300, FINE_EN, 0)
    frame = x3 - MARGIN - ONE_FRAME - 3
    while frame < tick or stim.slot(frame) != frame:
        frame += slice_len
    x4 = ts_reset(stim, frame)
    if (x4 - x3 + MARGIN) % slice_len:
        raise ValueError('timestamp reset at %d is off the slice grid' % x4)
    short_slice_hits(stim, x4)

    fine_traffic(stim, x2 - 700, x4 + 400, 0.01, columns=range(4, stim.num_dc))
    keep_pinned_clear(stim)
    check_offers(stim)
    return 3000


FINE_RELEASE_SCENARIOS = {
    'fine_mode_off_release': scenario_fine_mode_off_release,
    'fine_off_release_tie': scenario_fine_off_release_tie,
    'fine_off_release_arrival': scenario_fine_off_release_arrival,
    'fine_short_last_slice': scenario_fine_short_last_slice,
}

# Fine-time scenarios: region offsets, FINE_EN and their margins

from mel_stim import (DECODE_DELAY, DFE, FRAME, GLOBAL, LATENCY, MASK_ADDR, MASK_DATA, MODE,
                      OP_TS_RESET, SLICE_LEN, STATUS, TS_RESET_DELAY, WINDOW, opcode_frame,
                      switch_lead, validate_on)
from mel_stim_hot import read_mask
from mel_stim_hot_epoch import check_offers

FINE_EN, ACT_FINE_EN = 0x20, 0x28
HOT_LIMIT, HOT_INTERVAL = 0x07, 0x0D
OFFSET_BANK, HOT_BANK, READBACK_BANK = 0x20, 0x40, 0x80
MARGIN = 8
M_IN = 16
COUNTER_EVENTS, COUNTER_LATE, COUNTER_MASKED, COUNTER_NO_EPOCH = 0, 3, 4, 5
COUNTER_REFUSED_SWITCH, COUNTER_REFUSED_ACCESS = 10, 11
COUNTER_HOT_SET, COUNTER_HOT_DISCARD = 16, 17
GLOBAL_COUNTERS = 18

# Release of the epoch after reset (L 4,095, W 332, no fine time) after its
# switch, with room for the commands that follow
RELEASE_FIRST = 5491 + 100


# Release of a validated epoch with FINE_EN set, with some room
def release_after(latency, window):
    return latency + window + 1064 + MARGIN + 100


# Offset bank access through MASK_ADDR bit 5. Each returns the end of its
# frames.
def write_offset(stim, tick, source, region, value):
    tick = stim.write(tick, MASK_ADDR, source << 8 | OFFSET_BANK | region)
    return stim.write(tick, MASK_DATA, value & 0xFFFF)


def write_offsets(stim, tick, offsets):
    for source, region, value in offsets:
        tick = write_offset(stim, tick, source, region, value)
    return tick


def read_offset(stim, tick, source, region, bank):
    tick = stim.write(tick, MASK_ADDR, source << 8 | bank << 7 | OFFSET_BANK | region)
    return stim.read(tick, MASK_DATA)


def read_offsets(stim, tick, places, banks=(0, 1)):
    for source, region in places:
        for bank in banks:
            tick = read_offset(stim, tick, source, region, bank)
    return tick


def read_counters(stim, tick, counters):
    for counter in counters:
        tick = stim.read_counter(tick, GLOBAL | counter)
    return tick


# Global counts the testbench checks at the end against the service frames,
# beside the model. Every counter not named must read 0, and a count of
# None is left to the model.
def expect_globals(stim, counts):
    for index in range(GLOBAL_COUNTERS):
        value = counts.get(index, 0)
        if value is not None:
            stim.settings.append('expect_global_%d %d' % (index, value))


# Hits stored per source, and for the sources in `claimed` no expired hit
def expect_sources(stim, accepted, claimed=()):
    for source, value in sorted(accepted.items()):
        stim.settings.append('expect_source_%d_0 %d' % (source, value))
    for source in claimed:
        stim.settings.append('expect_source_%d_2 0' % source)


# Slices of a triggerless epoch current from X to X', each epoch's margin
# on both ends
def slice_count(x, x_next, slice_len=256):
    return -(-(x_next - x + 2 * MARGIN) // slice_len)


def ts_reset(stim, tick):
    start = stim.slot(tick)
    stim.command(start, [opcode_frame(OP_TS_RESET)])
    return start + FRAME - 1 + TS_RESET_DELAY


def pixel_of(region, index):
    return 16 * region + index


# Pixel hit stamped at `stamp` with fine code `fine` and accepted in cycle
# `a`. A column takes one hit every two cycles, so pinned hits of one column
# keep three cycles apart and check_offers() confirms every acceptance cycle
# at the end. A hit accepted in its stamp cycle comes from a front end that
# puts time_bus on the column bus in that cycle (ToT 0, extra -2).
def fine_hit(stim, stamp, dc, addr, fine, a):
    if dc >= stim.num_dc:
        raise ValueError('double column %d is not in this build' % dc)
    taken = stim.__dict__.setdefault('accepted', {}).setdefault(dc, set())
    if any(abs(a - other) < 3 for other in taken):
        raise ValueError('column %d accepts twice within two cycles of %d' % (dc, a))
    if a < stamp:
        raise ValueError('a hit stamped at %d cannot be accepted at %d' % (stamp, a))
    taken.add(a)
    tot = max(min(a - stamp - 2, 12), 0)
    stim.pixel(stamp, dc, addr, tot, a - stamp - 2 - tot, fine)
    stim.__dict__.setdefault('pinned', set()).add((dc, stamp, a))


# Hits accepted in stamp order per column, each at least `age` cycles after
# its stamp and three cycles after the one before it
def fine_hits(stim, hits, age=6):
    last = {}
    for stamp, dc, addr, fine in sorted(hits):
        a = max(stamp + age, last.get(dc, -10) + 3)
        fine_hit(stim, stamp, dc, addr, fine, a)
        last[dc] = a


# Random pixel traffic with random fine codes, clear of the pinned hits
def fine_traffic(stim, start, end, rate, columns=None):
    columns = list(range(stim.num_dc)) if columns is None else columns
    for tick in stim.arrivals(start, end, rate):
        stim.pixel(tick, stim.rng.choice(columns), stim.rng.randrange(256), stim.rng.randint(3, 40),
                   0, stim.rng.randrange(16))


# Random hits of a pinned column offered near a pinned hit would move its
# acceptance, so they are left out
def keep_pinned_clear(stim, margin=60):
    pinned = getattr(stim, 'pinned', set())
    kept = []
    for record in stim.records:
        fields = record[1].split()
        if fields[0] == 'P':
            stamp, dc = int(fields[1]), int(fields[2])
            offer = stamp + int(fields[4]) + 2 + int(fields[5])
            if (dc, stamp, offer) not in pinned and any(
                    pin_dc == dc and abs(offer - a) <= margin for pin_dc, _, a in pinned):
                continue
        kept.append(record)
    stim.records = kept


# Shadow fields and offsets, then a switch `lead` ticks after the command
# reaches the unit. Returns X on the tick count.
def next_epoch(stim, tick, fields=(), offsets=(), lead=100):
    tick = stim.writes(tick, list(fields))
    tick = write_offsets(stim, tick, offsets)
    return switch_lead(stim, tick, lead)


# VALIDATEs from `first_v` on whose windows of W = `window` follow each
# other without a gap, so every hit of those ticks lies in exactly one window
def tile_validates(stim, first_v, count, window):
    for index in range(count):
        validate_on(stim, first_v + index * (window + 1))


# Offsets -128, -1, 0, +1 and +127 on region 3 of double columns 0 to 4,
# and +127 and -128 on the neighbouring regions 3 and 4 of double column 5
# (pixels 63 and 64). Every column gets fine codes 0 and 15 on two adjacent
# stamps, once in the middle of the timeline and once on ticks 65,535 and
# 0, so corrections borrow and carry across a tick and across the wrap.
# Each group lies inside one window at L 600 and W 200.
EXTREMES = (-128, -1, 0, 1, 127)


def scenario_fine_offset_extremes(stim):
    tick = stim.sync(0)
    offsets = [(dc, 3, value) for dc, value in enumerate(EXTREMES)]
    offsets += [(5, 3, 127), (5, 4, -128)]
    next_epoch(stim, tick, [(LATENCY, 600), (WINDOW, 200), (FINE_EN, 1)], offsets)

    for centre in (5000, 65536):
        hits = []
        for dc in range(len(EXTREMES)):
            for index, (stamp, fine) in enumerate(
                    [(centre - 1, 0), (centre - 1, 15), (centre, 0), (centre, 15)]):
                hits.append((stamp, dc, pixel_of(3, 2 * index), fine))
        for stamp, fine in ((centre - 1, 0), (centre, 15)):
            hits.append((stamp, 5, 63, fine))
            hits.append((stamp, 5, 64, fine))
        fine_hits(stim, hits)
        validate_on(stim, centre + 700)
    expect_globals(stim, {COUNTER_EVENTS: 2})
    expect_sources(stim, {dc: 8 for dc in range(6)}, range(6))
    check_offers(stim)
    return 3000


# Both inclusive edges of the window [4,200, 4,400] of V = 5,000 (L 600,
# W 200). Each region of double column 0 (early edge E) and double column
# 1 (late edge) has its own offset, and each hit is placed so that only
# the correction moves it across the edge, one way or the other:
#   +1, F 0 on the edge            corrected one step before it
#   -16 and -1 with F 15           one tick outside, corrected onto the edge
#   +127 and -128                  8 ticks outside, corrected onto the edge,
#                                  and one tick further, corrected to just outside
#   0                              the raw edge and the tick outside it
# The windows of V - 201 and V + 201 take the hits just outside, so every
# hit is sent once, in the event that its corrected tick names.
EDGE_OFFSETS = {1: 1, 2: -16, 3: -1, 4: 127, 5: -128, 6: 0}


def scenario_fine_window_edges(stim):
    v, latency, window = 5000, 600, 200
    early, late = v - latency - window, v - latency
    tick = stim.sync(0)
    offsets = [(dc, region, value) for dc in (0, 1) for region, value in EDGE_OFFSETS.items()]
    next_epoch(stim, tick, [(LATENCY, latency), (WINDOW, window), (FINE_EN, 1)], offsets)

    # (region, stamp, fine) for the early and the late edge
    early_cases = [(1, early, 0), (1, early, 15), (2, early - 1, 0), (3, early - 1, 15),
                   (3, early - 1, 14), (4, early, 0), (4, early + 8, 0), (4, early + 7, 0),
                   (5, early - 8, 0), (5, early - 9, 15), (6, early, 0), (6, early - 1, 15)]
    late_cases = [(1, late + 1, 0), (1, late + 1, 1), (2, late, 0), (3, late, 15),
                  (3, late, 14), (4, late + 8, 0), (4, late + 9, 0), (4, late + 8, 15),
                  (5, late, 0), (5, late - 8, 0), (5, late - 7, 15), (6, late, 15),
                  (6, late + 1, 0)]
    hits = []
    for dc, cases in ((0, early_cases), (1, late_cases)):
        for index, (region, stamp, fine) in enumerate(cases):
            hits.append((stamp, dc, pixel_of(region, index % 16), fine))
    fine_hits(stim, hits)
    for sent in (v - window - 1, v, v + window + 1):
        validate_on(stim, sent)
    expect_globals(stim, {COUNTER_EVENTS: 3})
    expect_sources(stim, {0: 12, 1: 13}, (0, 1))
    check_offers(stim)
    return 3000


# Both ends of the margin at short latency (L 10, W 50, D_fe 320), for the
# window [4,940, 4,990] of V = 5,000. The hits that count are accepted
# exactly D_fe after their stamp, the last legal tick. With +127 and F 0 the hit
# stamped 8 ticks after the late edge corrects onto it and is the last hit
# of the window to arrive, so the slot must wait the full margin for it.
# With -128 the hit stamped 8 ticks before an edge corrects onto it. A
# tick further out each hit lands in the window of V - 51 or V + 51. Hits
# accepted 1 to 8 ticks past D_fe are late with either offset, because the
# late check keeps the raw stamp.
def scenario_fine_margin_ends(stim):
    v, latency, window, dfe = 5000, 10, 50, 320
    early, late = v - latency - window, v - latency
    tick = stim.sync(0)
    offsets = [(dc, region, value) for dc in range(8) for region, value in ((0, 127), (1, -128))]
    next_epoch(stim, tick, [(LATENCY, latency), (WINDOW, window), (FINE_EN, 1)], offsets)

    # (dc, region, stamp, fine, age)
    cases = [(0, 0, late + 8, 0, dfe), (1, 0, late + 9, 0, dfe), (2, 0, late + 8, 15, dfe),
             (3, 1, late - 8, 0, dfe), (4, 1, late - 7, 0, dfe), (5, 1, early - 8, 9, dfe),
             (6, 1, early - 9, 0, dfe), (7, 0, early + 8, 0, dfe), (0, 0, early + 7, 0, dfe),
             (5, 0, late + 7, 0, dfe + 1), (6, 1, late - 9, 0, dfe + 1),
             (7, 1, late - 12, 0, dfe + 8), (1, 0, late, 0, dfe + 1)]
    for index, (dc, region, stamp, fine, age) in enumerate(cases):
        fine_hit(stim, stamp, dc, pixel_of(region, index), fine, stamp + age)
    for sent in (v - window - 1, v, v + window + 1):
        validate_on(stim, sent)
    expect_globals(stim, {COUNTER_EVENTS: 3, COUNTER_LATE: 4})
    expect_sources(stim, {0: 2, 1: 1, 2: 1, 3: 1, 4: 1, 5: 1, 6: 1, 7: 1}, range(8))
    check_offers(stim)
    return 3000


# Placement of a slice against VALIDATEs, which shows the margin in the
# completeness rule at the ports. A validated epoch with FINE_EN switches at
# X to a triggerless one (FINE_EN, D_fe 320, SLICE_LEN 256), whose first
# slice runs from X - 8 to X + 247. It is complete at X + 591 and placed at
# X + 592, 8 ticks later than it would be without the margin. VALIDATEs of
# the old epoch are placed at X + 572, X + 588 and X + 604, so the middle
# one must leave ahead of the slice. The hit stamped X + 255 at +127 with F
# 0 corrects onto the slice's last tick and is taken D_fe after its stamp,
# and the one stamped X corrects onto its first tick.
VALIDATE_PLACE_DELAY = FRAME - 1 + 8 + 2


# VALIDATE framed so that it is placed in the table at tick p
def validate_placed(stim, p):
    sent = p - VALIDATE_PLACE_DELAY
    if (sent - stim.origin) % FRAME or sent in stim.used:
        raise ValueError('no frame places a VALIDATE at %d' % p)
    stim.validate(sent)


def scenario_fine_margin_slice_order(stim):
    placed_after = 592
    tick = stim.sync(0)
    x1 = next_epoch(stim, tick, [(LATENCY, 600), (WINDOW, 200), (FINE_EN, 1)],
                    [(0, 0, 127), (1, 0, 127)])

    # X on a tick from which a VALIDATE frame can be placed at X + 588
    tick = stim.writes(x1 + RELEASE_FIRST, [(MODE, 1), (SLICE_LEN, 256)])
    at = stim.slot(tick, 3) + 3 * FRAME - 1 + DECODE_DELAY
    lead = next(lead for lead in range(100, 100 + FRAME)
                if (at + lead + placed_after - 4 - VALIDATE_PLACE_DELAY - stim.origin) % FRAME == 0)
    x = switch_lead(stim, tick, lead)
    for offset in (-20, -4, 12):
        validate_placed(stim, x + placed_after + offset)
    fine_hit(stim, x + 255, 0, pixel_of(0, 1), 0, x + 255 + 320)
    fine_hit(stim, x, 1, pixel_of(0, 1), 0, x + 20)

    # Back to validated mode once the old epoch is released
    tick = stim.write(x + release_after(600, 200), MODE, 0)
    x_next = switch_lead(stim, tick, 100)
    expect_globals(stim, {COUNTER_EVENTS: 3 + slice_count(x, x_next)})
    expect_sources(stim, {0: 1, 1: 1}, (0, 1))
    check_offers(stim)
    return 3000


# Corrected times after the acceptance tick. The front-end model delivers a
# hit two cycles after its stamp at the earliest, so the epoch takes D_fe 7
# and hits are accepted 2 to 7 cycles after their stamp, at offsets -1 (region
# 0) and -128 (region 1) with F 0 and 15, at L 0 and W 30, where the window
# ends on V itself. With -128 every such hit corrects to 1 to 6 ticks after
# its acceptance. Hits 8 cycles old are late. A second epoch with D_fe 0
# then takes the same hits, which are all late.
def dfe_round(stim, v):
    hits = []
    for age in range(2, 8):
        for region in (0, 1):
            for fine in (0, 15):
                dc = (4 * (age - 2) + 2 * region + fine // 15) % 8
                stamp = v - 8 - (age - 2) * 3 - 5 * region
                hits.append((dc, region, stamp, fine, age))
    for dc, region in ((0, 1), (3, 0), (6, 1)):
        hits.append((dc, region, v - 40 + dc, 0, 8))
    for index, (dc, region, stamp, fine, age) in enumerate(hits):
        fine_hit(stim, stamp, dc, pixel_of(region, index % 16), fine, stamp + age)
    validate_on(stim, v)
    validate_on(stim, v + 31)


def scenario_fine_dfe_zero(stim):
    tick = stim.sync(0)
    offsets = [(dc, region, value) for dc in range(8) for region, value in ((0, -1), (1, -128))]
    x = next_epoch(stim, tick, [(LATENCY, 0), (WINDOW, 30), (DFE, 7), (FINE_EN, 1)], offsets)
    dfe_round(stim, 5000)

    x = next_epoch(stim, x + RELEASE_FIRST, [(DFE, 0)])
    dfe_round(stim, x + 600)
    tick = read_counters(stim, x + 900, (COUNTER_LATE,))
    expect_globals(stim, {COUNTER_EVENTS: 4, COUNTER_LATE: 30})
    expect_sources(stim, {dc: 3 for dc in range(8)}, range(8))
    check_offers(stim)
    return 3000


# D_fe 0 with hits accepted in the tick of their stamp, from a front end
# whose capture puts time_bus on the column bus in that cycle. At L 600 and
# W 15 the VALIDATEs tile windows of 16 ticks, and each of the first five
# after the first ends on the corrected time of one hit: -1 with F 0
# (T_c = T, F_c 1), -1 with F 15 (T + 1, F_c 0), -128 with F 0 and with F
# 15 (T + 8, which lies 8 ticks after the acceptance tick) and offset 0.
# The same cases stamped 5 ticks earlier and accepted one tick after their
# stamp are late. Across a timestamp reset at R, old-epoch hits stamped
# and accepted on R - 1 at -128 and at -1 with F 15 correct to R + 7 and
# to R (F_c 0) in the old timeline, and the VALIDATE at V = 607 of the new
# timeline has the old window [R - 8, R + 7] and the new [65,528, 7]. The
# new-epoch hits taken on tick 0 at -1 and -128 correct to 0 and 8, the
# latter the first tick of the next window. An old-epoch hit stamped R - 1
# and taken on tick 0 of the new timeline is late.
ACCEPT_CASES = [(0, 0, 0), (0, 15, 1), (1, 0, 8), (1, 15, 8), (2, 7, 0)]


def scenario_fine_dfe_zero_accept(stim):
    latency, window = 600, 15
    tick = stim.sync(0)
    offsets = [(dc, region, value) for dc in range(len(ACCEPT_CASES))
               for region, value in ((0, -1), (1, -128), (2, 0))]
    x = next_epoch(stim, tick, [(LATENCY, latency), (WINDOW, window), (DFE, 0), (FINE_EN, 1)],
                   offsets)

    first_v = x + latency + 200
    for index, (region, fine, shift) in enumerate(ACCEPT_CASES):
        stamp = first_v + 16 * (index + 1) - latency - shift
        fine_hit(stim, stamp, index, pixel_of(region, 0), fine, stamp)
        fine_hit(stim, stamp - 5, index, pixel_of(region, 1), fine, stamp - 4)
    for index in range(len(ACCEPT_CASES) + 2):
        validate_on(stim, first_v + 16 * index)

    # Offers that miss their stamp cycle keep the stamp. On double column 5
    # the second hit is offered while col_ready is low, and on double column
    # 6 the third finds the bus busy. Both are taken later and are late.
    # These hits are packed closer than fine_hit() allows and are not pinned.
    busy = first_v - latency + 16 * (len(ACCEPT_CASES) + 1) - 8
    stim.pixel(busy, 5, pixel_of(2, 4), 0, -2)
    stim.pixel(busy + 1, 5, pixel_of(2, 5), 0, -2)
    stim.pixel(busy, 6, pixel_of(2, 4), 0, -2)
    stim.pixel(busy - 1, 6, pixel_of(2, 6), 0, 0)
    stim.pixel(busy + 2, 6, pixel_of(2, 5), 0, -2)

    # Across a timestamp reset, with the same settings in the new epoch
    first = ts_reset(stim, x + RELEASE_FIRST)
    fine_hit(stim, first - 1, 0, pixel_of(1, 2), 0, first - 1)
    fine_hit(stim, first - 1, 1, pixel_of(0, 2), 15, first - 1)
    fine_hit(stim, first - 1, 2, pixel_of(1, 3), 15, first)
    fine_hit(stim, first, 3, pixel_of(1, 2), 0, first)
    fine_hit(stim, first, 4, pixel_of(0, 3), 0, first)
    for v in (607, 623):
        validate_on(stim, first + v)

    expect_globals(stim, {COUNTER_EVENTS: len(ACCEPT_CASES) + 4, COUNTER_LATE: len(ACCEPT_CASES) + 4})
    expect_sources(stim, {0: 2, 1: 2, 2: 1, 3: 2, 4: 2, 5: 1, 6: 1, 7: 0}, range(7))
    check_offers(stim)
    return 3000


# An old-epoch hit stamped on the last tick before a timestamp reset (R - 1)
# with offset -128 is sent as R + 7 in the old timeline, and with -1 and F
# 15 as R, F 0. The new epoch has other offsets on the same regions, so its
# hits on T = 0 and 1 correct back across the restart to 65,528 and 65,535.
# One VALIDATE at V = 700 of the new timeline claims [R - 100, R + 100] of
# the old and [-100, 100] of the new timeline, and the one after it the
# next 201 ticks of each.
def scenario_fine_ts_reset_old_hit(stim):
    tick = stim.sync(0)
    old_offsets = [(2, 5, -128), (3, 5, -1), (4, 5, 127)]
    x = next_epoch(stim, tick, [(LATENCY, 600), (WINDOW, 200), (FINE_EN, 1)], old_offsets)

    tick = write_offsets(stim, x + RELEASE_FIRST, [(2, 5, 127), (3, 5, 1), (4, 5, -128)])
    first = ts_reset(stim, tick + 100)
    hits = []
    for dc in (2, 3, 4):
        for index, (stamp, fine) in enumerate([(first - 1, 0), (first - 1, 15), (first - 8, 0),
                                                (first, 0), (first, 15), (first + 1, 0)]):
            hits.append((stamp, dc, pixel_of(5, index), fine))
    fine_hits(stim, hits, age=4)
    for v in (700, 901):
        validate_on(stim, first + v)
    expect_globals(stim, {COUNTER_EVENTS: 2})
    expect_sources(stim, {2: 6, 3: 6, 4: 6}, (2, 3, 4))
    check_offers(stim)
    return 3000


# Offset and FINE_EN writes while the shadow is locked, before and after
# the switch tick. After X2 the shadow is the bank that the old epoch still
# uses, with FINE_EN set, so a refused write that got through would move
# the old-epoch hits accepted after it. Every such write must be refused
# and counted in global counter 11, and both banks must read back as
# before. A write to ACT_FINE_EN is refused as read-only.
def locked_writes(stim, tick):
    tick = write_offset(stim, tick, 1, 2, -50)
    tick = stim.write(tick, FINE_EN, 0)
    tick = write_offset(stim, tick, 2, 2, 77)
    return stim.write(tick, ACT_FINE_EN, 0)


def read_fine_state(stim, tick):
    tick = read_offsets(stim, tick, [(1, 2), (2, 2)])
    tick = stim.read(tick, FINE_EN)
    return stim.read(tick, ACT_FINE_EN)


def scenario_fine_locked_writes(stim):
    tick = stim.sync(0)
    offsets = [(1, 2, 100), (2, 2, -100)]
    x1 = next_epoch(stim, tick, [(LATENCY, 600), (WINDOW, 200), (FINE_EN, 1)], offsets, lead=400)
    tick = locked_writes(stim, x1 - 400)
    if tick > x1 - 20:
        raise ValueError('locked writes before X run to %d' % tick)
    tick = read_fine_state(stim, x1 + 100)
    tick = read_counters(stim, tick, (COUNTER_REFUSED_ACCESS,))

    # The same settings again, so that the old epoch is the one with the
    # offsets above. Its hits stamped just before X2 are accepted after the
    # refused writes and within D_fe (320).
    x2 = switch_lead(stim, x1 + RELEASE_FIRST, 100)
    tick = locked_writes(stim, x2 - 10)
    for dc in (1, 2):
        for index in range(4):
            stamp = x2 - 1 - 2 * index
            a = tick + 5 + 3 * index
            if a - stamp > 320:
                raise ValueError('old-epoch hit at %d would be late at %d' % (stamp, a))
            fine_hit(stim, stamp, dc, pixel_of(2, index), 5 * index, a)
            fine_hit(stim, x2 + 20 * index, dc, pixel_of(2, 8 + index), 15 - index,
                     x2 + 20 * index + 6)
    validate_on(stim, x2 + 700)
    tick = read_fine_state(stim, x2 + 900)
    tick = read_counters(stim, tick, (COUNTER_REFUSED_ACCESS, COUNTER_LATE))

    # After the release the writes are taken
    tick = read_fine_state(stim, x2 + release_after(600, 200))
    tick = write_offset(stim, tick, 1, 2, -50)
    tick = stim.write(tick, FINE_EN, 0)
    tick = read_fine_state(stim, tick)
    read_counters(stim, tick, (COUNTER_REFUSED_ACCESS,))
    expect_globals(stim, {COUNTER_EVENTS: 1, COUNTER_REFUSED_ACCESS: 8})
    expect_sources(stim, {1: 8, 2: 8}, (1, 2))
    check_offers(stim)
    return 3000


# Offset readback of both banks through MASK_ADDR bit 7, before the switch
# (active all zero), between X and the release (the old bank still zero)
# and after the release copy. Writes carry data in bits 15:8, which must
# read back as zero. FINE_EN reads at 0x20 (shadow) and 0x28 (active) with
# bits 15:1 zero, 0x21, 0x27 and 0x29 are unmapped, and a write to 0x28 is
# refused.
READBACK_OFFSETS = [(0, 0, 0x5A80), (0, 15, 0x007F), (3, 7, 0xFFFF), (5, 9, 0x0101),
                    (7, 0, 0x8001), (7, 15, 0x00C3)]


def scenario_fine_bank_readback(stim):
    places = [(source, region) for source, region, _ in READBACK_OFFSETS] + [(3, 8)]
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 600), (WINDOW, 200), (FINE_EN, 0xFFFE)])
    tick = stim.read(tick, FINE_EN)
    tick = stim.write(tick, FINE_EN, 0xFFFF)
    for addr in (FINE_EN, ACT_FINE_EN, 0x21, 0x27, 0x29):
        tick = stim.read(tick, addr)
    tick = stim.write(tick, ACT_FINE_EN, 1)
    tick = write_offsets(stim, tick, READBACK_OFFSETS)
    tick = read_offsets(stim, tick, places)
    x = switch_lead(stim, tick, 100)

    # Between X and the release
    tick = read_offsets(stim, x + 50, places)
    tick = stim.read(tick, FINE_EN)
    tick = stim.read(tick, ACT_FINE_EN)

    # Hits in every written region, corrected by the active bank. No
    # VALIDATE comes before 4,427, so that the windows of the epoch after
    # reset lie after tick 0.
    v = max(x + 1700, 4500)
    hits = []
    for index, (source, region) in enumerate(places):
        for fine in (0, 15):
            hits.append((v - 700 + 10 * index, source, pixel_of(region, fine // 5), fine))
    fine_hits(stim, hits)
    validate_on(stim, v)

    # After the release the shadow holds a copy, then one region changes
    tick = read_offsets(stim, x + RELEASE_FIRST, places)
    tick = stim.read(tick, FINE_EN)
    tick = write_offset(stim, tick, 3, 8, 0x12)
    tick = stim.write(tick, FINE_EN, 0)
    tick = read_offsets(stim, tick, [(3, 7), (3, 8)])
    tick = stim.read(tick, FINE_EN)
    tick = stim.read(tick, ACT_FINE_EN)
    read_counters(stim, tick, (COUNTER_REFUSED_ACCESS,))
    expect_globals(stim, {COUNTER_EVENTS: 1, COUNTER_REFUSED_ACCESS: 1})
    expect_sources(stim, {0: 4, 3: 4, 5: 2, 7: 4}, (0, 3, 5, 7))
    check_offers(stim)
    return 3000


# Offset accesses to strip-group numbers 64 and 65 never reach the mask
# bus: writes change nothing (the strip masks of both banks read back as
# configured), reads answer 0 with the invalid flag clear, and a write in
# the lock is still refused and counted. Strips on masked and unmasked
# positions of both groups are claimed as usual. Double column 8 and strip
# group 66, absent from the 8 + 2 build, answer with the invalid flag, and
# the write to double column 8 must not reach double column 0, whose
# region 0 keeps its -128.
def strip_offset_accesses(stim, tick, value):
    for group in (64, 65):
        for region in (0, 1, 15):
            tick = write_offset(stim, tick, group, region, value)
    for group in (64, 65):
        tick = read_offset(stim, tick, group, 0, 0)
        tick = read_offset(stim, tick, group, 1, 1)
    return tick


def read_strip_masks(stim, tick):
    for group in (64, 65):
        for word in (0, 1):
            for bank in (0, 1):
                tick = read_mask(stim, tick, group, word, bank)
    return tick


def strip_round(stim, start, count):
    for index in range(count):
        for group in range(2):
            stim.strip(start + 40 * index + 5 * group, group, (7 * index + 3 * group) % 32, 10)


def scenario_fine_strip_group_access(stim):
    missing_dc = stim.num_dc if stim.num_dc < 64 else 72
    missing_sg = 64 + stim.num_sg if stim.num_sg < 8 else 72
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 600), (WINDOW, 200), (FINE_EN, 1),
                              (MASK_ADDR, 64 << 8), (MASK_DATA, 0x00F0),
                              (MASK_ADDR, 65 << 8 | 1), (MASK_DATA, 0x4001)])
    tick = write_offset(stim, tick, 0, 0, -128)
    tick = strip_offset_accesses(stim, tick, 0x7F)
    tick = write_offset(stim, tick, missing_dc, 0, 0x55)
    for source in (missing_dc, missing_sg):
        tick = read_offset(stim, tick, source, 0, 1)
    tick = read_offsets(stim, tick, [(0, 0)])
    tick = read_strip_masks(stim, tick)
    x = switch_lead(stim, tick, 1000)

    # In the lock, before and after X
    tick = strip_offset_accesses(stim, x - 1000, 0x80)
    if tick > x - 20:
        raise ValueError('strip-group accesses before X run to %d' % tick)
    tick = strip_offset_accesses(stim, x + 100, 0x01)
    tick = read_strip_masks(stim, tick)
    tick = read_offsets(stim, tick, [(0, 0)])

    strip_round(stim, x + 1500, 20)
    hits = [(x + 1500 + 30 * index, 0, pixel_of(0, index), 15 * (index % 2)) for index in range(8)]
    fine_hits(stim, hits)
    for v in (x + 2300, x + 2501, x + 2702):
        validate_on(stim, v)

    tick = read_strip_masks(stim, x + RELEASE_FIRST)
    tick = read_offsets(stim, tick, [(0, 0)])
    read_counters(stim, tick, (COUNTER_MASKED, COUNTER_REFUSED_ACCESS))
    expect_globals(stim, {COUNTER_EVENTS: 3, COUNTER_MASKED: 5, COUNTER_REFUSED_ACCESS: 12})
    expect_sources(stim, {0: 8, 64: 17, 65: 18}, (0,))
    check_offers(stim)
    return 3000


# MASK_ADDR bits 6 and 5 together address no bank. Writes of 0xFFFF with
# both bits set, to a double column with a hot pixel, a configured mask and
# an offset, to strip group 64 and to the absent double column 8, change
# nothing and are never counted, also while the shadow is locked. Reads
# answer 0 with the invalid flag set. The hot word, both mask banks and the
# offset read back as before, and the hits show the same.
def both_bits_accesses(stim, tick, sources):
    for source in sources:
        tick = stim.write(tick, MASK_ADDR, source << 8 | HOT_BANK | OFFSET_BANK | 1)
        tick = stim.write(tick, MASK_DATA, 0xFFFF)
        tick = stim.read(tick, MASK_DATA)
        tick = stim.write(tick, MASK_ADDR, source << 8 | READBACK_BANK | HOT_BANK | OFFSET_BANK | 3)
        tick = stim.read(tick, MASK_DATA)
    return tick


def read_dc1_state(stim, tick):
    tick = stim.write(tick, MASK_ADDR, 1 << 8 | HOT_BANK | 1)
    tick = stim.read(tick, MASK_DATA)
    for word in (1, 3):
        for bank in (0, 1):
            tick = read_mask(stim, tick, 1, word, bank)
    return read_offsets(stim, tick, [(1, 1)])


def scenario_fine_hot_and_offset_bits(stim):
    missing_dc = stim.num_dc if stim.num_dc < 64 else 72
    tick = stim.sync(0)
    tick = stim.write(tick, HOT_INTERVAL, 10)
    tick = stim.write(tick, HOT_LIMIT, 1)
    fine_hits(stim, [(tick + 50, 1, 20, 3), (tick + 80, 1, 20, 4)])
    tick = stim.writes(tick + 150, [(LATENCY, 600), (WINDOW, 200), (FINE_EN, 1),
                                    (MASK_ADDR, 1 << 8 | 3), (MASK_DATA, 0x0001)])
    tick = write_offset(stim, tick, 1, 1, 64)
    tick = both_bits_accesses(stim, tick, (1, 64, missing_dc))
    tick = read_dc1_state(stim, tick)
    x = switch_lead(stim, tick, 100)

    tick = both_bits_accesses(stim, x + 50, (1, 64))
    tick = read_dc1_state(stim, tick)
    v = max(x + 2200, 4600)
    hits = [(v - 700 + 20 * index, 1, addr, 7 + index)
            for index, addr in enumerate((16, 20, 31, 48, 49))]
    fine_hits(stim, hits)
    validate_on(stim, v)
    read_counters(stim, v + 200, (COUNTER_REFUSED_ACCESS, COUNTER_HOT_SET, COUNTER_HOT_DISCARD,
                                   COUNTER_MASKED))
    expect_globals(stim, {COUNTER_EVENTS: 1, COUNTER_MASKED: 1, COUNTER_HOT_SET: 1,
                          COUNTER_HOT_DISCARD: 1})
    expect_sources(stim, {1: 5})
    check_offers(stim)
    return 3000


# Hits of both epochs around a switch at X, all in one window. `near`
# hits are stamped in the eight ticks on each side of X on two regions of
# one column, plus one region of a second column. Old-epoch hits are taken
# after X, up to 60 cycles late.
def boundary_hits(stim, x, columns, regions):
    hits = []
    for dc in columns:
        for region in regions:
            for index, stamp in enumerate(range(x - 8, x + 8, 2)):
                hits.append((stamp, dc, pixel_of(region, index), (5 * index + dc) % 16))
    fine_hits(stim, hits, age=20)


# A switch that swaps the offsets of one region (+127 and -128 on regions
# 4 and 9 of double column 3, -1 and +1 on region 4 of double column 4),
# with hits of both epochs of those regions in the eight ticks on each side
# of X and one VALIDATE whose windows (equal in both epochs) hold them all.
# Each hit must be corrected by the bank of its own epoch index.
def scenario_fine_switch_offsets(stim):
    tick = stim.sync(0)
    x1 = next_epoch(stim, tick, [(LATENCY, 600), (WINDOW, 200), (FINE_EN, 1)],
                    [(3, 4, 127), (3, 9, -128), (4, 4, -1)])
    x2 = next_epoch(stim, x1 + RELEASE_FIRST, offsets=[(3, 4, -128), (3, 9, 127), (4, 4, 1)])
    boundary_hits(stim, x2, (3, 4), (4, 9))
    validate_on(stim, x2 + 700)
    expect_globals(stim, {COUNTER_EVENTS: 1})
    expect_sources(stim, {3: 16, 4: 16}, (3, 4))
    check_offers(stim)
    return 3000


# A switch that turns FINE_EN on, or off, with the offsets unchanged
# (-128 and +127 on region 6 of double columns 5 and 6, and -1 on region 2
# of double column 5). Hits of both epochs in one window: those of the
# epoch with FINE_EN clear keep T and F, the others are corrected. The
# second VALIDATE's windows end on X + 7, the last tick an old-epoch hit
# can correct to.
def switch_enable(stim, first, second):
    tick = stim.sync(0)
    x1 = next_epoch(stim, tick, [(LATENCY, 600), (WINDOW, 200), (FINE_EN, first)],
                    [(5, 6, -128), (6, 6, 127), (5, 2, -1)])
    x2 = next_epoch(stim, x1 + RELEASE_FIRST, [(FINE_EN, second)])
    boundary_hits(stim, x2, (5, 6), (2, 6))
    validate_on(stim, x2 + 607)
    validate_on(stim, x2 + 700)
    expect_globals(stim, {COUNTER_EVENTS: 2})
    expect_sources(stim, {5: 16, 6: 16}, (5, 6))
    check_offers(stim)
    return 3000


def scenario_fine_switch_enable_on(stim):
    return switch_enable(stim, 0, 1)


def scenario_fine_switch_enable_off(stim):
    return switch_enable(stim, 1, 0)


# Old-epoch hits corrected past X - 1 at a release. The old epoch has L 0,
# W 20 and offset -128 on region 0 of double columns 0 and 1, so its hits
# stamped from X - 8 to X - 1 carry X to X + 7. The VALIDATE at X + 27
# claims the old window [X + 7, X + 27], which starts after X - 1 and
# holds only the hit corrected to X + 7, and the one at X + 44 none. The
# one at X + 10 holds all of them with the new-epoch hits next to X.
#
# Then a chain of switches with no VALIDATE, each with one STATUS read that
# reaches the unit `after` ticks past X, with `after` around X + B + 9,
# where B = L + W + 1,055 is the validated bound and the margin of the old
# epoch adds 8 ticks.
STATUS_AFTER = (1082, 1083, 1084, 1088, 1090, 1091, 1092, 1093)


def scenario_fine_release_old_hits(stim):
    latency, window = 0, 20
    tick = stim.sync(0)
    x1 = next_epoch(stim, tick, [(LATENCY, latency), (WINDOW, window), (FINE_EN, 1)],
                    [(0, 0, -128), (1, 0, -128), (2, 0, 127)])
    x = switch_lead(stim, x1 + RELEASE_FIRST, 100)
    hits = []
    for dc in (0, 1, 2):
        for index, stamp in enumerate(range(x - 8, x + 4)):
            hits.append((stamp, dc, pixel_of(0, index), (3 * index) % 16))
    fine_hits(stim, hits, age=10)
    for v in (x + 10, x + 27, x + 44):
        validate_on(stim, v)

    tick = x + release_after(latency, window)
    for after in STATUS_AFTER:
        frame = stim.slot(tick + 300 + after, 1)
        x = frame + FRAME - 1 + DECODE_DELAY - after
        start = stim.slot(x - 200, 3)
        if start + 3 * FRAME - 1 + 5 + 64 > x:
            raise ValueError('no room for the switch before %d' % x)
        stim.switch(start, x & 0xFFFF)
        stim.read(frame, STATUS)
        tick = x + release_after(latency, window)
    expect_globals(stim, {COUNTER_EVENTS: 3})
    expect_sources(stim, {0: 12, 1: 12, 2: 12})
    check_offers(stim)
    return 3000


# Triggerless epochs with FINE_EN and SLICE_LEN 256. Region 0 of double
# columns 0 and 1 takes -128 and +127 in the first triggerless epoch and the
# reverse in the second, and every region of double columns 2 and 3 takes an
# offset drawn from the whole range. Random traffic with random fine codes
# runs through the epoch after reset, both triggerless epochs and back to
# validated mode, and pinned hits in the eight ticks on either side of each
# boundary correct across it. The old slices run to X - 1 + 8 and the new
# ones start at X - 8, so every hit must be sent exactly once.
def region_offsets(stim, columns, swapped):
    offsets = [(0, 0, 127 if swapped else -128), (1, 0, -128 if swapped else 127)]
    for dc in columns:
        for region in range(16):
            offsets.append((dc, region, stim.rng.choice((-128, -127, -64, -1, 0, 1, 63, 127))))
    return offsets


def pinned_boundary(stim, x, old_dc, new_dc):
    hits = []
    for index in range(8):
        hits.append((x - 8 + index, old_dc, pixel_of(0, index), 15 * (index % 2)))
        hits.append((x + index, new_dc, pixel_of(0, 8 + index), 15 * (index % 2)))
    fine_hits(stim, hits, age=12)


# Region 0 offsets at the three boundaries: none, then +127 for the new
# epoch's hits on double column 1; -128 for the old and +127 for the new on
# double column 0; -128 for the old on double column 1.
def triggerless_run(stim, by_ts_reset):
    columns = (2, 3) if stim.num_dc >= 4 else ()
    tick = stim.sync(0)
    x1 = next_epoch(stim, tick, [(MODE, 1), (SLICE_LEN, 256), (FINE_EN, 1)],
                    region_offsets(stim, columns, False))
    pinned_boundary(stim, x1, 0, 1)

    tick = write_offsets(stim, x1 + RELEASE_FIRST, region_offsets(stim, columns, True))
    if by_ts_reset:
        x2 = ts_reset(stim, tick)
    else:
        x2 = switch_lead(stim, tick, 100)
    pinned_boundary(stim, x2, 0, 0)

    base = x2 if by_ts_reset else 0
    tick = stim.write(x2 + 1200, MODE, 0)
    x3 = switch_lead(stim, tick, 100, base)
    pinned_boundary(stim, x3, 1, 0)

    fine_traffic(stim, x1 - 200, x3 + 300, 0.01)
    keep_pinned_clear(stim)
    expect_globals(stim, {COUNTER_EVENTS: slice_count(x1, x2) + slice_count(x2, x3)})
    check_offers(stim)
    return 4000


def scenario_fine_triggerless_switch(stim):
    return triggerless_run(stim, False)


def scenario_fine_triggerless_ts_reset(stim):
    return triggerless_run(stim, True)


# The same boundaries in validated mode (L 600, W 200): VALIDATEs whose
# windows tile the ticks from 1,000 before to 1,000 after the switch or
# timestamp reset, in both epochs at once, so each hit is sent once.
def validated_run(stim, by_ts_reset):
    window = 200
    columns = (2, 3) if stim.num_dc >= 4 else ()
    tick = stim.sync(0)
    x1 = next_epoch(stim, tick, [(LATENCY, 600), (WINDOW, window), (FINE_EN, 1)],
                    region_offsets(stim, columns, False))
    tick = write_offsets(stim, x1 + RELEASE_FIRST, region_offsets(stim, columns, True))

    # Frames before the boundary are left free for the first VALIDATEs
    if by_ts_reset:
        x2 = ts_reset(stim, tick + 400)
    else:
        x2 = switch_lead(stim, tick + 400, 100)
    pinned_boundary(stim, x2, 0, 0)

    first_v = x2 - 1000 + 600 + window + 3
    tile_validates(stim, first_v, 10, window)
    fine_traffic(stim, x2 - 1000, x2 + 1000, 0.02)
    keep_pinned_clear(stim)
    expect_globals(stim, {COUNTER_EVENTS: 10})
    check_offers(stim)
    return 3000


def scenario_fine_validated_switch(stim):
    return validated_run(stim, False)


def scenario_fine_validated_ts_reset(stim):
    return validated_run(stim, True)


# Triggerless slices with a short D_fe (20 ticks with FINE_EN clear, then
# 30 with FINE_EN set). Hits sit on the last tick of each slice and are
# accepted D_fe after their stamp, the last cycle the late check allows.
# In the second epoch an offset of -128 on region 2 moves hits stamped 8
# ticks before a slice end onto it. A slice is placed only on the tick
# after its completeness wait, and slots leave in placement order, so
# VALIDATEs sent a few ticks either side of that tick must keep their
# place in the stream. In the first epoch they claim windows of the
# validated epoch after reset, in the second they are refused, and after
# the return to validated mode they share the ticks with the last slice,
# which ends on X3 + 7 and holds an old-epoch hit stamped on X3 - 1.
def late_bound_round(stim, first, slice_len, count, dfe, margin, shifted=False):
    for index in range(count):
        end = first + (index + 1) * slice_len - 1
        for dc in range(stim.num_dc):
            fine_hit(stim, end, dc, pixel_of(1, index), 5 * dc % 16, end + dfe)
            if (dc + index) % 2 == 0:
                fine_hit(stim, end - 40, dc, pixel_of(1, 8 + index), dc, end - 40 + dfe)
            if shifted:
                fine_hit(stim, end - 8, dc, pixel_of(2, index), 0, end - 8 + dfe - 4)
        placed = end + dfe + M_IN + margin + 1
        if end >= 4500:
            validate_on(stim, placed - 12 + 8 * (index % 4))


def scenario_fine_triggerless_late_bound(stim):
    slice_len = 256
    tick = stim.sync(0)
    x1 = next_epoch(stim, tick, [(MODE, 1), (SLICE_LEN, slice_len), (DFE, 20)])
    late_bound_round(stim, x1, slice_len, 18, 20, 0)

    offsets = [(dc, 2, -128) for dc in range(stim.num_dc)]
    x2 = next_epoch(stim, x1 + RELEASE_FIRST, [(DFE, 30), (FINE_EN, 1)], offsets)
    late_bound_round(stim, x2 - MARGIN, slice_len, 4, 30, MARGIN, shifted=True)

    tick = stim.writes(x2 + 1200, [(MODE, 0), (LATENCY, 0), (WINDOW, 60)])
    x3 = switch_lead(stim, tick, 100)
    fine_hit(stim, x3 - 1, 0, pixel_of(2, 15), 0, x3 + 29)
    fine_hit(stim, x3 + 5, 1, pixel_of(3, 1), 0, x3 + 25)
    for v in (x3 + 20, x3 + 40, x3 + 60, x3 + 80):
        validate_on(stim, v)
    check_offers(stim)
    return 3000


# A triggerless epoch with FINE_EN set that becomes current on an index
# whose previous triggerless epoch has ended. Every column gets hits at
# +127 stamped on X to X + 2 and taken two cycles later, the earliest the
# front end allows, so they are written with corrected times down to X - 8
# while the horizon of the index is still invalid. Between the triggerless
# epochs the other index runs a triggerless, off, self-validation and
# validated epoch, and the last triggerless epoch comes with a timestamp
# reset. Each hit must be sent in the slice that starts at X - 8.
def newly_live_hits(stim, x):
    for dc in range(stim.num_dc):
        stamp = x + dc % 3
        fine_hit(stim, stamp, dc, pixel_of(0, dc), 0, stamp + 2)
        stamp = x + 4 + dc % 3
        fine_hit(stim, stamp, dc, pixel_of(0, 8 + dc), 15, stamp + 3)


def scenario_fine_triggerless_newly_live(stim):
    offsets = [(dc, 0, 127) for dc in range(stim.num_dc)]
    tick = stim.sync(0)
    x = next_epoch(stim, tick, [(MODE, 1), (SLICE_LEN, 256), (DFE, 40), (FINE_EN, 1)], offsets)
    newly_live_hits(stim, x)

    tick = x + RELEASE_FIRST
    for mode in (1, 3, 2, 0):
        tick = next_epoch(stim, tick, [(MODE, mode), (LATENCY, 100), (WINDOW, 50)])
        newly_live_hits(stim, tick)
        tick = stim.write(tick + 1500, MODE, 1)
        tick = write_offsets(stim, tick, offsets)
        if mode == 0:
            x = ts_reset(stim, tick)
        else:
            x = switch_lead(stim, tick, 100)
        newly_live_hits(stim, x)
        tick = x + 1500

    tick = stim.write(tick, MODE, 0)
    switch_lead(stim, tick, 100, x)
    check_offers(stim)
    return 3000


FINE_SCENARIOS = {name[len('scenario_'):]: function for name, function in list(globals().items())
                  if name.startswith('scenario_fine_')}

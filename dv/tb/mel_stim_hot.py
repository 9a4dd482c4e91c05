"""Hot-pixel scenarios of mel_stim.py"""

from mel_stim import (DECODE_DELAY, FRAME, GLOBAL, HOT_INTERVAL, HOT_LIMIT, ID, LATENCY, MASK_ADDR,
                      MASK_DATA, MON_DATA_HI, MON_DATA_LO, MON_SEL, OP_REJECT, STATUS, SVC_INTERVAL,
                      WINDOW, opcode_frame, switch_lead)

HOT_BANK, READBACK_BANK = 0x40, 0x80
INTERVAL_BASE, INTERVAL_MAX = 10, 10
RESTART_DELAY = 3
HOT_SET, HOT_DISCARD = 16, 17
HIT_TOT = 8
SWEEP = range(-4, 4)


def period(interval):
    return 1 << (INTERVAL_BASE + min(interval, INTERVAL_MAX))


# Cycle in which a command that ended (last frame done) at `end` reaches
# the configuration unit
def request_cycle(end):
    return end - 1 + DECODE_DELAY


# HOT_LIMIT or HOT_INTERVAL write. Returns the end of its frames and the
# restart cycle, from which hits count in the new interval.
def restart(stim, tick, addr, value):
    end = stim.write(tick, addr, value)
    return end, request_cycle(end) + RESTART_DELAY


# A hit of `pixel` on double column `dc` accepted in cycle `a`. The testbench
# offers a hit tot + 2 cycles after its particle and a column takes at most
# one hit every two cycles, so hits of one column must be two cycles apart
# to keep their acceptance cycles. `stamp` gives an older timestamp.
def accept(stim, a, dc, pixel, stamp=None, tot=HIT_TOT):
    if dc >= stim.num_dc:
        raise ValueError('double column %d is not in this build' % dc)
    taken = stim.__dict__.setdefault('accepted', {}).setdefault(dc, set())
    if any(abs(a - other) < 2 for other in taken):
        raise ValueError('column %d accepts twice within one cycle of %d' % (dc, a))
    taken.add(a)
    tick = a - tot - 2 if stamp is None else stamp
    extra = a - tick - tot - 2
    if extra < 0:
        raise ValueError('a hit stamped at %d cannot be accepted at %d' % (tick, a))
    stim.pixel(tick, dc, pixel, tot, extra)


def accept_run(stim, start, step, count, dc, pixel):
    for index in range(count):
        accept(stim, start + step * index, dc, pixel)
    return start + step * count


# Interval of cycle `a` in a run restarted at `start` with period `length`
def interval_of(a, start, length):
    return (a - start) // length


def one_interval(cycles, start, length):
    if len({interval_of(a, start, length) for a in cycles}) != 1:
        raise ValueError('cycles %s span a boundary' % sorted(cycles))


# First cycle from `first` on from which `span` cycles lie in one interval
def clear_of_boundaries(first, span, start, length):
    if interval_of(first, start, length) != interval_of(first + span, start, length):
        return start + (interval_of(first, start, length) + 1) * length + 10
    return first


# Hot-bank word read and write-one-to-clear through MASK_ADDR bit 6.
# Each returns the end of its frames.
def read_hot(stim, tick, source, word):
    tick = stim.write(tick, MASK_ADDR, source << 8 | HOT_BANK | word)
    return stim.read(tick, MASK_DATA)


def clear_hot(stim, tick, source, word, bits):
    tick = stim.write(tick, MASK_ADDR, source << 8 | HOT_BANK | word)
    return stim.write(tick, MASK_DATA, bits)


def read_mask(stim, tick, source, word, bank):
    tick = stim.write(tick, MASK_ADDR, source << 8 | bank << 7 | word)
    return stim.read(tick, MASK_DATA)


def read_words(stim, tick, words):
    for dc, word in words:
        tick = read_hot(stim, tick, dc, word)
    return tick


def read_hot_counters(stim, tick, extra=()):
    for counter in (HOT_SET, HOT_DISCARD) + tuple(extra):
        tick = stim.read_counter(tick, GLOBAL | counter)
    return tick


def need_sources(stim, num_dc=8, num_sg=2):
    if stim.num_dc < num_dc or stim.num_sg < num_sg:
        raise ValueError('needs %d double columns and %d strip groups' % (num_dc, num_sg))


# Line lock, then an epoch at latency 0 and window 20, so that a hit without
# a VALIDATE expires about 50 ticks after its stamp and no buffer fills.
# Returns the first free tick.
def hot_setup(stim):
    need_sources(stim)
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 0), (WINDOW, 20)])
    x = switch_lead(stim, tick, 100)
    return stim.slot(x)


# Interval and limit, HOT_INTERVAL first. Returns the end of the frames and
# the restart cycle of the HOT_LIMIT write.
def hot_enable(stim, tick, interval, limit):
    tick = stim.write(tick, HOT_INTERVAL, interval)
    return restart(stim, tick, HOT_LIMIT, limit)


# One pixel driven to the limit and one past it in one interval, first at
# limit 4 and then at 15, where the sixteenth counted hit sets the bit
# although the count saturates there. Hits after the set are hot discards,
# also after the restart, and a neighbour in the same word is left alone.
def scenario_hot_limit_edge(stim):
    tick = hot_setup(stim)
    length = period(1)
    tick, start = hot_enable(stim, tick, 1, 4)

    first = start + 200
    cycles = []
    for index in range(4):
        cycles.append(first + 30 * index)
        accept(stim, first + 30 * index, 1, 17)
    for index in range(8):
        cycles.append(first + 30 * index + 7)
        accept(stim, first + 30 * index + 7, 2, 200)
    for index in range(2):
        accept(stim, first + 30 * index + 11, 2, 201)
    one_interval(cycles, start, length)
    tick = read_words(stim, first + 300, [(1, 1), (2, 12), (2, 11), (2, 13)])
    tick = read_hot_counters(stim, tick)

    tick, start = restart(stim, tick + 100, HOT_LIMIT, 15)
    first = start + 100
    cycles = []
    for index in range(15):
        cycles.append(first + 20 * index)
        accept(stim, first + 20 * index, 3, 33)
    for index in range(18):
        cycles.append(first + 20 * index + 5)
        accept(stim, first + 20 * index + 5, 4, 250)
    for index in range(2):
        accept(stim, first + 20 * index + 9, 2, 200)
    one_interval(cycles, start, length)
    tick = read_words(stim, first + 400, [(3, 2), (4, 15), (1, 1), (2, 12)])
    read_hot_counters(stim, tick)
    return 3000


# The limit exceeded in one interval sets the bit, and the same number of
# hits split over a boundary in every proportion does not. One pixel gets
# exactly the limit in each of four intervals and one more in the fifth.
def scenario_hot_spread_boundary(stim):
    tick = hot_setup(stim)
    limit, length = 6, period(0)
    tick, start = hot_enable(stim, tick, 0, limit)
    boundary = start + length

    accept_run(stim, start + 100, 60, limit + 1, 0, 40)
    for dc in range(1, limit + 1):
        accept_run(stim, boundary - 200 + dc, 30, dc, dc, 60 + dc)
        accept_run(stim, boundary + 20 + dc, 30, limit + 1 - dc, dc, 60 + dc)
    for interval in range(4):
        accept_run(stim, start + length * interval + 300, 40, limit, 7, 99)
    accept_run(stim, start + 4 * length + 300, 40, limit + 1, 7, 99)

    words = [(0, 2), (1, 3), (2, 3), (3, 3), (4, 4), (5, 4), (6, 4), (7, 6)]
    read_words(stim, boundary + 400, words)
    tick = read_words(stim, start + 5 * length + 100, words)
    read_hot_counters(stim, tick)
    return 3000


# One sweep round around `edge`, a boundary or a restart. Column 4 + d gets
# `before` hits of its pixel in the old interval, one hit in cycle edge + d
# (with `pair` a second one in edge + d + 2), and `after` hits in the new
# interval. Its hot word is read after the edge hits and again at the end.
# Returns the first free tick after the round.
def sweep_round(stim, edge, pixel, before, after, pair=False):
    for d in SWEEP:
        dc = d + 4
        for index in range(before):
            accept(stim, edge - 60 - 20 * index, dc, pixel(dc))
        accept(stim, edge + d, dc, pixel(dc))
        if pair:
            accept(stim, edge + d + 2, dc, pixel(dc))
    words = [(d + 4, pixel(d + 4) // 16) for d in SWEEP]
    tick = read_words(stim, edge + 8, words)
    for d in SWEEP:
        for index in range(after):
            accept(stim, tick + 40 + 20 * index, d + 4, pixel(d + 4))
    return read_words(stim, tick + 60 + 20 * after, words)


def sweep_pixel(bit):
    return lambda dc: 16 * ((5 * dc + 3) % 16) + bit


# Rounds around three boundaries at one limit: a probe after `limit` hits,
# a probe after one hit fewer, and a pair of hits after one hit fewer, each
# followed by enough new-interval hits to pass the limit only when the edge
# hits counted there. The interval is 2,048 cycles.
def boundary_sweep(stim, limit):
    tick = hot_setup(stim)
    length = period(1)
    tick, start = hot_enable(stim, tick, 1, limit)
    rounds = [(sweep_pixel(2), limit, limit, False), (sweep_pixel(9), limit - 1, limit, False),
              (sweep_pixel(14), limit - 1, limit - 1, True)]
    for index, (pixel, before, after, pair) in enumerate(rounds):
        edge = start + (index + 1) * length
        if edge - 60 - 20 * before <= tick:
            raise ValueError('round %d starts before the last one ended' % index)
        tick = sweep_round(stim, edge, pixel, before, after, pair)
        if tick + 400 >= edge + length:
            raise ValueError('round %d runs past the next boundary' % index)
    read_hot_counters(stim, tick)
    return 3000


def scenario_hot_boundary_sweep_1(stim):
    return boundary_sweep(stim, 1)


def scenario_hot_boundary_sweep_15(stim):
    return boundary_sweep(stim, 15)


# The same rounds around restarts by register writes (n + 3): HOT_LIMIT and
# HOT_INTERVAL written with their own values, then a HOT_LIMIT write that
# changes the limit, which the edge hits must see from n + 3 only. The
# interval of 4,096 cycles is longer than any gap between restarts, so no
# boundary falls in the test.
def restart_sweep(stim, limit, new_limit, new_before, new_after):
    tick = hot_setup(stim)
    tick, start = hot_enable(stim, tick, 2, limit)
    rounds = [(HOT_LIMIT, limit, sweep_pixel(2), limit, limit, False),
              (HOT_INTERVAL, 2, sweep_pixel(6), limit - 1, limit, False),
              (HOT_LIMIT, limit, sweep_pixel(10), limit - 1, limit - 1, True),
              (HOT_LIMIT, new_limit, sweep_pixel(14), new_before, new_after, False)]
    for index, (addr, value, pixel, before, after, pair) in enumerate(rounds):
        frame = stim.slot(max(tick, start + 20 * before + 60))
        tick, edge = restart(stim, frame, addr, value)
        if edge - 60 - 20 * before <= start:
            raise ValueError('round %d starts before the last restart' % index)
        if edge - start >= period(2):
            raise ValueError('a boundary falls before round %d' % index)
        tick = sweep_round(stim, edge, pixel, before, after, pair)
        start = edge
    read_hot_counters(stim, tick)
    return 3000


def scenario_hot_restart_sweep_1(stim):
    return restart_sweep(stim, 1, 2, 1, 2)


def scenario_hot_restart_sweep_15(stim):
    return restart_sweep(stim, 15, 14, 14, 14)


# HOT_INTERVAL writes above 10 store 10, as does any 16-bit word above it,
# and HOT_LIMIT, MASK_ADDR and MON_SEL keep their own bits. The last write
# (15) starts a run of 2^20 cycles at limit 1, checked by pairs of hits
# around 2^19, which must count together, and around the first boundary,
# where the pairs in the last and first cycles of the intervals tell the
# boundary cycle. A wrong clamp moves the boundary far off.
def scenario_hot_interval_clamp(stim):
    tick = hot_setup(stim)
    for value in (11, 12, 13, 14, 15, 16, 0x00FA, 0x8003, 0xFFFF, 10, 9, 3, 0):
        tick = stim.write(tick, HOT_INTERVAL, value)
        tick = stim.read(tick, HOT_INTERVAL)
    for addr, value in ((HOT_LIMIT, 0x001F), (HOT_LIMIT, 0xFFF5), (HOT_LIMIT, 1),
                        (MASK_ADDR, 0xFFFF), (MASK_ADDR, 0), (MON_SEL, 0xFFFF), (MON_SEL, 0)):
        tick = stim.write(tick, addr, value)
        tick = stim.read(tick, addr)

    tick, start = restart(stim, tick, HOT_INTERVAL, 15)
    tick = stim.read(tick, HOT_INTERVAL)
    length = period(15)
    boundary = start + length
    accept(stim, start + 200, 0, 10)
    accept(stim, boundary - 200, 0, 10)
    accept(stim, start + length // 2 - 20, 1, 11)
    accept(stim, start + length // 2 + 20, 1, 11)
    accept(stim, boundary - 40, 2, 12)
    accept(stim, boundary + 40, 2, 12)
    accept(stim, boundary - 3, 3, 13)
    accept(stim, boundary - 1, 3, 13)
    accept(stim, boundary - 2, 4, 14)
    accept(stim, boundary, 4, 14)
    accept(stim, boundary, 5, 15)
    accept(stim, boundary + 2, 5, 15)
    read_words(stim, start + length // 2 + 100, [(0, 0), (1, 0)])
    tick = read_words(stim, boundary + 100, [(dc, 0) for dc in range(6)])
    read_hot_counters(stim, tick)
    return 3000


# HOT_LIMIT 0 with hot pixels present. Hot bits keep masking across
# boundaries, no new bit is set, and a pixel cleared meanwhile takes its
# hits again. Hits in n + 2 of the write still count with the old limit and
# hits from n + 3 on do not count. Written back to 2, counting starts from
# zero.
def scenario_hot_limit_zero(stim):
    tick = hot_setup(stim)
    limit, length = 2, period(1)
    tick, start = hot_enable(stim, tick, 1, limit)
    accept_run(stim, start + 100, 30, 3, 0, 3)
    accept_run(stim, start + 110, 30, 3, 1, 130)
    tick = read_words(stim, start + 300, [(0, 0), (1, 8)])

    # Limit 0, with two pixels at the limit that get one more hit at n + 2
    # and at n + 3
    frame = stim.slot(tick + 200)
    off = request_cycle(frame + 3 * FRAME) + RESTART_DELAY
    one_interval([off - 200, off], start, length)
    accept_run(stim, off - 200, 40, limit, 2, 20)
    accept(stim, off - 1, 2, 20)
    accept_run(stim, off - 190, 40, limit, 3, 21)
    accept(stim, off, 3, 21)
    tick, edge = restart(stim, frame, HOT_LIMIT, 0)
    assert edge == off

    # Hot discards over two boundaries, a pixel with many hits, and a clear
    accept_run(stim, off + 300, 1000, 4, 0, 3)
    accept_run(stim, off + 320, 20, 10, 5, 77)
    tick = read_words(stim, off + 600, [(0, 0), (1, 8), (2, 1), (3, 1), (5, 4)])
    tick = clear_hot(stim, tick, 1, 8, 1 << 2)
    accept_run(stim, tick + 100, 30, 5, 1, 130)
    tick = read_words(stim, max(tick + 400, off + 3400), [(0, 0), (1, 8), (5, 4)])
    tick = read_hot_counters(stim, tick)

    # Back to limit 2
    tick, start = restart(stim, tick, HOT_LIMIT, limit)
    accept_run(stim, start + 100, 30, limit + 1, 5, 77)
    accept_run(stim, start + 110, 30, limit + 1, 3, 21)
    accept(stim, start + 120, 0, 3)
    accept_run(stim, start + 130, 30, limit, 1, 130)

    # A hit in the restart cycle itself is judged by the new limit, so it
    # and two more make the pixel hot
    accept(stim, start, 6, 90)
    accept_run(stim, start + 40, 30, limit, 6, 90)
    tick = read_words(stim, start + 300, [(0, 0), (1, 8), (2, 1), (3, 1), (5, 4), (6, 5)])
    read_hot_counters(stim, tick)
    return 3000


# Global counters 0 to 31 through MON_SEL bit 9, with hot sets, hot
# discards and every lower counter that 16 to 31 could alias to counting
# something else. Service frames report the first hot pixels, and a second
# group is set after the frames stop, so the reads of 16 and 17 are not zero.
# Indices with bits 8:5 set read the counter of bits 4:0.
def scenario_hot_counter_select(stim):
    stim.settings.append('reg_track 1')
    need_sources(stim)
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 0), (WINDOW, 20), (MASK_ADDR, 6 << 8 | 4),
                              (MASK_DATA, 1 << 9)])
    x = switch_lead(stim, tick, 100)
    tick, start = hot_enable(stim, stim.slot(x), 1, 1)
    tick = stim.write(tick, SVC_INTERVAL, 200)
    stim.write(start + 1500, SVC_INTERVAL, 0)

    # Three hot pixels and five hot discards while frames run
    accept_run(stim, start + 100, 30, 3, 0, 1)
    accept_run(stim, start + 110, 30, 4, 1, 2)
    accept_run(stim, start + 120, 30, 4, 2, 3)

    # Masked, late and no-epoch hits. VALIDATEs come after 4,427, so the
    # windows they claim in epoch 0 lie after tick 0.
    accept_run(stim, start + 140, 30, 3, 6, 73)
    accept(stim, start + 400, 7, 8, stamp=start)
    accept(stim, x + 5700, 7, 9, stamp=x - 30)
    tick = stim.validate(4700)
    tick = stim.broken_validate(tick)
    tick = stim.validate(tick)
    tick = stim.command(tick, [opcode_frame(OP_REJECT, 0x80)])
    tick = stim.switch(tick, (tick + 30) & 0xFFFF)
    stim.write(tick, ID, 0x1234)

    # Two more hot pixels and one discard after the last frame
    length = period(1)
    first = clear_of_boundaries(start + 3000, 100, start, length)
    accept_run(stim, first, 30, 3, 3, 4)
    accept_run(stim, first + 10, 30, 2, 4, 5)

    tick = x + 6000
    tick = stim.write(tick, MON_SEL, GLOBAL | 31)
    tick = stim.read(tick, MON_SEL)
    for counter in range(32):
        tick = stim.read_counter(tick, GLOBAL | counter)
    for mon_sel in (GLOBAL | 0xF0, GLOBAL | 0x1F1, GLOBAL | 0x1F2):
        tick = stim.read_counter(tick, mon_sel)
    tick = stim.read(tick, MON_DATA_HI)
    stim.read(tick, MON_DATA_LO)
    return 3000


# Hot clears and reads addressed to both strip groups while the shadow is
# locked, before the switch tick (the shadow is the next epoch's bank) and
# after it (the shadow is the old epoch's live bank), with strips on masked
# and unmasked positions of both epochs. The banks read back as configured,
# hot reads answer zero, counter 4 counts only the configured masks, and the
# events carry the strips unchanged. An ordinary mask write in the lock is
# refused and counted, the hot ones are not. Hot accesses to sources that
# the build lacks behave as mask accesses, and the clear of a missing double
# column must not reach double column 0.
def scenario_hot_strip_group_access(stim):
    need_sources(stim)
    groups = (64, 65)
    first_masks = {(64, 0): 0x00F0, (64, 1): 0x0003, (65, 0): 0x0C00, (65, 1): 0x4000}
    second_masks = {(64, 0): 0x0F00, (65, 1): 0x0001}
    words = [(group, word) for group in groups for word in (0, 1)]

    def read_banks(tick):
        for group, word in words:
            for bank in (0, 1):
                tick = read_mask(stim, tick, group, word, bank)
        return tick

    def hot_accesses(tick):
        for group, word in words:
            tick = clear_hot(stim, tick, group, word, 0xFFFF)
        for group, word in ((64, 0), (65, 1), (64, 5)):
            tick = read_hot(stim, tick, group, word)
        return tick

    def strips(start, count, positions):
        for index in range(count):
            for g, strip in enumerate(positions[index % len(positions)]):
                stim.strip(start + 60 * index + 7 * g, g, strip, 10)

    # Epoch 1 (L 1,000, W 300) with the first masks, from X1 = 1,200
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 1000), (WINDOW, 300)])
    tick, start = restart(stim, tick, HOT_LIMIT, 3)
    for (group, word), bits in sorted(first_masks.items()):
        tick = stim.writes(tick, [(MASK_ADDR, group << 8 | word), (MASK_DATA, bits)])
    stim.switch(tick, 1200)
    tick = hot_accesses(1400)
    positions = [(5, 10), (9, 11), (20, 30), (2, 17), (4, 27), (8, 1)]
    strips(1300, 60, positions)
    stim.validate(4600)
    stim.validate(5200, source=1)

    # Epoch 0 (L 4,095, W 332) is released at 6,691. No VALIDATE is sent
    # before 4,427, so that every window of epoch 0 lies after tick 0. The
    # next epoch's masks differ in two words.
    tick = stim.read(6800, STATUS)
    for (group, word), bits in sorted(second_masks.items()):
        tick = stim.writes(tick, [(MASK_ADDR, group << 8 | word), (MASK_DATA, bits)])
    tick = read_banks(tick)

    # Switch to X2 = 9,600 and the lock up to the release of epoch 1 at
    # X2 + 2,364
    x = 9600
    tick = stim.switch(tick, x)
    tick = stim.read(tick, STATUS)
    tick = hot_accesses(tick)
    tick = stim.writes(tick, [(MASK_ADDR, 64 << 8), (MASK_DATA, 0x0001)])
    tick = read_banks(tick)
    if tick >= x - 100:
        raise ValueError('the accesses before the switch tick end at %d' % tick)
    tick = hot_accesses(x + 20)
    tick = read_banks(tick)
    tick = stim.read(tick, STATUS)
    if tick >= x + 1300:
        raise ValueError('the accesses after the switch tick end at %d' % tick)

    # Strips of both epochs around X2, old ones accepted up to 300 ticks
    # after it, and VALIDATEs whose windows take both sides
    strips(7000, 40, positions)
    for index, strip in enumerate((4, 8, 9, 5, 7, 11)):
        stim.strip(x - 40 + 6 * index, index % 2, strip, 10, 250 - 40 * index)
    strips(x + 80, 30, positions)
    for sent in (8300, 9100, x + 1200, x + 2100, x + 2900):
        stim.validate(sent)

    # After the release: banks, hot reads, counters
    tick = stim.read(x + 2700, STATUS)
    tick = read_banks(tick)
    tick = hot_accesses(tick)
    for counter in (4, 11, HOT_SET, HOT_DISCARD):
        tick = stim.read_counter(tick, GLOBAL | counter)
    for group in groups:
        tick = stim.read_counter(tick, group << 2)

    # Missing sources, and a hot pixel on double column 0 that a modulo
    # decode of double column 8 would clear
    missing_dc = stim.num_dc if stim.num_dc < 64 else 72
    missing_sg = 64 + stim.num_sg if stim.num_sg < 8 else 72
    first = clear_of_boundaries(tick + 50, 100, start, period(0))
    accept_run(stim, first, 20, 4, 0, 5)
    accept_run(stim, first + 10, 20, 4, 1, 6)
    tick = read_words(stim, tick + 200, [(0, 0), (1, 0)])
    for source in (missing_dc, missing_sg):
        tick = clear_hot(stim, tick, source, 0, 0xFFFF)
        tick = read_hot(stim, tick, source, 0)
    tick = read_words(stim, tick, [(0, 0), (1, 0)])
    tick = clear_hot(stim, tick, 1, 0, 0xFFFF)
    tick = read_words(stim, tick, [(0, 0), (1, 0)])
    tick = read_mask(stim, tick, 0, 0, 0)
    for counter in (11, HOT_SET, HOT_DISCARD):
        tick = stim.read_counter(tick, GLOBAL | counter)
    return 4000


SCENARIOS = {name[len('scenario_'):]: function for name, function in list(globals().items())
             if name.startswith('scenario_hot_')}

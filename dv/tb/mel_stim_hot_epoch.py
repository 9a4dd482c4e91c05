# Hot-pixel scenarios around epochs, clears, timestamp resets and resets

from mel_stim import (COMP_FOCAL, FRAME, GAP_X, GLOBAL, HOT_INTERVAL, HOT_LIMIT, LATENCY, MASK_ADDR,
                      MASK_DATA, OP_TS_RESET, STATUS, WINDOW, early_lock, gap_hold, opcode_frame,
                      switch_lead, validate_on)
from mel_stim_hot import (HOT_SET, clear_hot, hot_enable, read_hot, read_hot_counters,
                          request_cycle)


# Pixel hit accepted in cycle a, stamped at `stamp` or just in time
def hit(stim, a, dc, addr, tot=4, stamp=None):
    if stamp is None:
        stamp = a - tot - 2
    extra = a - stamp - tot - 2
    if extra < 0:
        raise ValueError('hit stamped at %d cannot be accepted at %d' % (stamp, a))
    stim.pixel(stamp, dc, addr, tot, extra)
    if not hasattr(stim, 'pinned'):
        stim.pinned = set()
    stim.pinned.add((dc, stamp, a))


def hits(stim, dc, addr, first, count, step=8):
    for index in range(count):
        hit(stim, first + step * index, dc, addr)
    return first + step * count


# Hot word read and clear, each returning the next free tick and the cycle
# of its MASK_DATA access
def hot_read(stim, tick, dc, word):
    end = read_hot(stim, tick, dc, word)
    return end, request_cycle(end)


def hot_clear(stim, tick, dc, word, bits):
    end = clear_hot(stim, tick, dc, word, bits)
    return end, request_cycle(end)


# Every hit placed with hit() must be accepted in its offer cycle. A column
# takes one hit every two cycles in offer order, so the queue of each
# column is played here. No hit is taken in reset or in cycle 0 after it,
# where col_ready is still low.
def check_offers(stim):
    resets = []
    queues = {}
    for order, (_, line) in enumerate(sorted(stim.records, key=lambda item: item[0])):
        fields = line.split()
        if fields[0] == 'P':
            tick, dc, tot, extra = (int(fields[i]) for i in (1, 2, 4, 5))
            queues.setdefault(dc, []).append((tick + tot + 2 + extra, tick, order))
        elif fields[0] == 'R':
            tick, cycles = int(fields[1]), int(fields[2])
            resets.append((tick, tick + cycles + 3))
    pinned = getattr(stim, 'pinned', set())
    for dc, queue in queues.items():
        taken = None
        for offer, tick, _ in sorted(queue):
            cycle = offer if taken is None else max(offer, taken + 2)
            for start, release in resets:
                if start <= cycle < release:
                    cycle = release
            if (dc, tick, offer) in pinned and cycle != offer:
                raise ValueError('double column %d takes the hit offered in cycle %d only in %d' %
                                 (dc, offer, cycle))
            taken = cycle


# Hot pixels with old-epoch hits accepted across a release gap. The gap
# is the one of the 8 + 2 gap tests: epoch 0 (L 4,095, W 332) ends at the
# switch to X = 1,201 and its own bounds allow the release from 6,692.
# Without a backlog a focal-plane VALIDATE framed at 6,624 claims forty
# pixels stamped just before X. With one, six VALIDATEs claim 240
# old-epoch pixels while the strobes stall, so the release waits for the
# lanes and moves with the stalls, up to the last trailer near 28,000.
# Pixel 240 + c of every double column c becomes hot at limit 1 before X.
# Its hits stamped at 1,100 are then accepted every `step` cycles from
# 6,400 to the end of the sweep: each is a hot discard before the release
# and a no-epoch discard from it on. A hit of the new epoch on the same
# pixels between them is a hot discard in any case.
def gap_sweep(stim, stall, sweep_end, backlog, step=16):
    stim.settings.append('lanes_stall %d' % stall)
    tick = stim.sync(0)
    tick = stim.write(tick, COMP_FOCAL, 1023)
    tick = stim.writes(tick, [(LATENCY, 1000), (WINDOW, 300)])
    tick, _ = hot_enable(stim, tick, 10, 1)
    stim.switch(tick, GAP_X)
    gap_hold(stim, backlog)

    hot_pixels = [(dc, 240 + dc) for dc in range(stim.num_dc)]
    for dc, addr in hot_pixels:
        hits(stim, dc, addr, 700 + 2 * dc, 2, step=20)
        hit(stim, 900 + 2 * dc, dc, addr)

    for dc, addr in hot_pixels:
        for index, a in enumerate(range(6400 + 2 * dc, sweep_end, step)):
            hit(stim, a, dc, addr, stamp=1100)
            if index % 4 == 0:
                hit(stim, a + step // 2, dc, addr, stamp=6300)

    # Counter 17 depends on the release tick, so only the service frames
    # report it, against the model's four-counter sum
    tick = sweep_end + 400
    for dc, addr in hot_pixels:
        tick, _ = hot_read(stim, tick, dc, addr >> 4)
    stim.read_counter(tick, GLOBAL | HOT_SET)
    check_offers(stim)
    return 8000


def scenario_hot_gap_sweep(stim):
    return gap_sweep(stim, 40, 9400, False)


def scenario_hot_gap_sweep_backlog(stim):
    return gap_sweep(stim, 40, 32000, True, step=32)


def scenario_hot_gap_sweep_stall(stim):
    return gap_sweep(stim, 120, 52000, True, step=32)


# Hot bits read and cleared at limit 3. Double column 1 word 2 holds pixels
# 32 (A), 33 (B) and 34 (C). A and C become hot and B reaches count 2. A
# clear of A and B leaves C hot and clears B's count, so three more hits of
# B and of A leave both clear, and a fourth of A makes it hot again.
#
# Then clears that meet hits, one double column each, word 5, clearing
# pixels 80 and 81 with the MASK_DATA write in cycle n:
#   dc 2: 80 at count 3 hit in n (set wins), 81 at count 3 hit in n + 2
#   dc 3: 80 at count 3 hit in n + 1 (set wins), 81 at count 3 hit in n + 3
#   dc 4: 80 at count 2 hit in n (count lost), 81 at count 3 hit in n - 2
#   dc 5: 80 at count 2 hit in n + 1 (count lost), 81 at count 3 hit in n - 1
# After the clear dc 2 and dc 3 read 0x0001, dc 4 and dc 5 read 0, and the
# counts start from 0 or 1 as the follow-up hits show.
#
# Last, reads that meet a hot set: on dc 6 the setting hit is accepted in
# the read's cycle n - 1 (seen), on dc 7 in n (not seen).
def scenario_hot_read_clear(stim):
    tick = stim.sync(0)
    tick, _ = hot_enable(stim, tick, 10, 3)

    # Hot bits of double column 1 and their clear
    hits(stim, 1, 32, 1000, 4, step=10)
    hits(stim, 1, 34, 1040, 4, step=10)
    hits(stim, 1, 33, 1080, 2, step=10)
    tick, _ = hot_read(stim, 1200, 1, 2)
    tick = stim.read(tick, MASK_DATA)
    tick, _ = hot_read(stim, tick, 1, 3)
    tick, _ = hot_clear(stim, tick + 100, 1, 2, 0x0003)
    tick, _ = hot_read(stim, tick, 1, 2)
    tick, _ = hot_clear(stim, tick, 1, 2, 0xFFF0)
    tick, _ = hot_read(stim, tick, 1, 2)
    after = tick + 100
    hits(stim, 1, 33, after, 3, step=10)
    hits(stim, 1, 32, after + 40, 3, step=10)
    tick, _ = hot_read(stim, after + 200, 1, 2)
    hit(stim, tick + 100, 1, 32)
    hit(stim, tick + 120, 1, 34)
    tick, _ = hot_read(stim, tick + 200, 1, 2)

    # Clears that meet hits
    cases = [(2, 3, 0, 3, 2), (3, 3, 1, 3, 3), (4, 2, 0, 3, -2), (5, 2, 1, 3, -1)]
    tick += 400
    for dc, count_80, offset_80, count_81, offset_81 in cases:
        start = stim.slot(tick + 400, 6)
        n = request_cycle(start + 6 * FRAME)
        hits(stim, dc, 80, n - 360, count_80, step=40)
        hits(stim, dc, 81, n - 340, count_81, step=40)
        hit(stim, n + offset_80, dc, 80)
        hit(stim, n + offset_81, dc, 81)
        tick, written = hot_clear(stim, start, dc, 5, 0x0003)
        if written != n:
            raise ValueError('hot clear of double column %d in cycle %d, not %d' % (dc, written, n))
    for dc, _, _, _, _ in cases:
        tick, _ = hot_read(stim, tick + 100, dc, 5)

    # Counts after the clears: dc 2 and 3 pixel 81 from 1, dc 4 and 5
    # pixel 80 from 0, so two and three hits leave them clear
    follow = tick + 100
    for dc in (2, 3):
        hits(stim, dc, 81, follow, 2, step=20)
        hit(stim, follow + 60, dc, 80)
    for dc in (4, 5):
        hits(stim, dc, 80, follow, 3, step=20)
        hits(stim, dc, 81, follow + 70, 3, step=20)
    tick = follow + 300
    for dc in (2, 3, 4, 5):
        tick, _ = hot_read(stim, tick, dc, 5)
    for dc in (2, 3, 4, 5):
        hit(stim, tick + 100, dc, 81 if dc < 4 else 80)
    tick += 300
    for dc in (2, 3, 4, 5):
        tick, _ = hot_read(stim, tick, dc, 5)

    # Reads that meet a hot set
    for dc, offset in ((6, -1), (7, 0)):
        start = stim.slot(tick + 300, 4)
        n = request_cycle(start + 4 * FRAME)
        hits(stim, dc, 112, n - 200, 3, step=40)
        hit(stim, n + offset, dc, 112)
        tick, read_at = hot_read(stim, start, dc, 7)
        if read_at != n:
            raise ValueError('hot read of double column %d in cycle %d, not %d' % (dc, read_at, n))
        tick, _ = hot_read(stim, tick + 100, dc, 7)

    read_hot_counters(stim, tick + 100)
    check_offers(stim)
    return 4000


# Hot clears while the shadow is locked by an accepted switch at X = 2,000
# out of epoch 0 (L 4,095, W 332, D_fe 320), which no validation claims, so
# the release comes at X + 5,491 = 7,491. Pixels 0 to 3 of double column 0
# are hot at limit 1 before the switch. Pixel 0 is cleared before X, pixel
# 1 after X, pixel 2 in the last write slot before the release (n = 7,476),
# and pixel 3 is never cleared. A configured mask write and a WINDOW write
# inside the lock are refused, so counter 11 must read 2 and no more.
def scenario_hot_clear_locked(stim):
    tick = stim.sync(0)
    tick, _ = hot_enable(stim, tick, 10, 1)
    for pixel in range(4):
        hits(stim, 0, pixel, 600 + 4 * pixel, 2, step=40)
    tick, _ = hot_read(stim, 800, 0, 0)
    tick = stim.switch(tick, 2000)
    tick = stim.read(tick, STATUS)

    # Before X
    tick, _ = hot_clear(stim, tick + 50, 0, 0, 0x0001)
    tick, _ = hot_read(stim, tick, 0, 0)
    tick = stim.writes(tick, [(MASK_ADDR, 0 << 8 | 1), (MASK_DATA, 0x0001)])
    tick = stim.read(tick, STATUS)
    hit(stim, tick + 60, 0, 0)
    hit(stim, tick + 70, 0, 3)
    tick = stim.read_counter(tick + 200, GLOBAL | 11)

    # After X, still locked
    tick, _ = hot_clear(stim, 2600, 0, 0, 0x0002)
    tick, _ = hot_read(stim, tick, 0, 0)
    tick = stim.write(tick, WINDOW, 77)
    tick = stim.read(tick, STATUS)
    hit(stim, tick + 40, 0, 1)
    hit(stim, tick + 60, 0, 0)
    hit(stim, tick + 80, 0, 2)
    tick, _ = hot_read(stim, tick + 200, 0, 0)

    # Last clear before the release, with STATUS read in the frame before it
    start = 7476 - 52
    if stim.slot(start - 4 * FRAME, 7) != start - 4 * FRAME:
        raise ValueError('no free slot for the clear before the release')
    stim.read(start - 4 * FRAME, STATUS)
    tick, written = hot_clear(stim, start - 3 * FRAME, 0, 0, 0x0004)
    if written != 7476:
        raise ValueError('hot clear in cycle %d, not 7,476' % written)
    tick = stim.read(tick, STATUS)
    tick, _ = hot_read(stim, tick, 0, 0)

    # Released, then the clears hold and pixel 3 is still hot
    tick = stim.read(7800, STATUS)
    hit(stim, tick + 40, 0, 2)
    hit(stim, tick + 60, 0, 3)
    hit(stim, tick + 80, 0, 1)
    tick, _ = hot_read(stim, tick + 200, 0, 0)
    tick = stim.write(tick, MASK_ADDR, 0 << 8 | 0x80 | 1)
    tick = stim.read(tick, MASK_DATA)
    read_hot_counters(stim, tick, extra=(11, 4))
    check_offers(stim)
    return 4000


# Hot and configured masks on one pixel, at limit 1, double column 2 word
# 3. Pixel 48 becomes hot in epoch 0 and is then masked in epoch 1. Pixel
# 49 is masked in epoch 1 first and then becomes hot in epoch 0. Pixel 51
# is masked in epoch 1 and never hot, and its masked hits do not count, so
# in epoch 2, which unmasks it, its second hit makes it hot. Pixel 50 is
# never masked and becomes hot with its second hit in epoch 1. In epoch 1
# the masked check comes first: hits of 48 and 49 are masked (counter 4),
# while their old-epoch hits accepted after X are hot discards (counter
# 17), since epoch 0 masks nothing.
def scenario_hot_and_mask(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 600), (WINDOW, 200)])
    tick, _ = hot_enable(stim, tick, 10, 1)
    hits(stim, 2, 48, 700, 2, step=20)
    tick, _ = hot_read(stim, 800, 2, 3)
    tick = stim.writes(tick, [(MASK_ADDR, 2 << 8 | 3), (MASK_DATA, 0x000B)])
    hits(stim, 2, 49, tick + 50, 2, step=20)
    tick, _ = hot_read(stim, tick + 200, 2, 3)
    tick = stim.write(tick, MASK_ADDR, 2 << 8 | 0x80 | 3)
    tick = stim.read(tick, MASK_DATA)
    x = 1500
    stim.switch(tick, x)

    # Old-epoch hits after X, and epoch-1 hits
    for index, pixel in enumerate((48, 49)):
        hit(stim, x + 100 + 10 * index, 2, pixel, stamp=x - 20 + index)
    for index in range(5):
        for offset, pixel in enumerate((48, 49, 50, 51)):
            hit(stim, x + 300 + 40 * index + 8 * offset, 2, pixel)
    tick, _ = hot_read(stim, x + 600, 2, 3)
    tick = read_hot_counters(stim, tick, extra=(4,))

    # Epoch 0 is released at X + 5,491 = 6,991. Epoch 2 unmasks the word.
    tick = stim.writes(7200, [(MASK_ADDR, 2 << 8 | 3), (MASK_DATA, 0)])
    x2 = 8000
    stim.switch(tick, x2)
    for index in range(2):
        for offset, pixel in enumerate((48, 49, 50, 51)):
            hit(stim, x2 + 100 + 40 * index + 8 * offset, 2, pixel)
    tick, _ = hot_read(stim, x2 + 300, 2, 3)
    tick = stim.write(tick, MASK_ADDR, 2 << 8 | 3)
    tick = stim.read(tick, MASK_DATA)
    read_hot_counters(stim, tick, extra=(4,))
    check_offers(stim)
    return 4000


# A hot pixel in an old-epoch window across a switch and a release, at
# limit 2. Epoch 0 (L 4,095, W 332) ends at X = 1,500 and epoch 1 has L 600
# and W 200. Double column 3 pixel 20 (P) is stamped at 1,400, 1,410 and
# 1,420, and the third hit makes it hot. Its later hits are hot discards in
# either epoch: old-epoch hits before and after X, new-epoch ones. Pixel 22
# (R) gets two old-epoch hits and becomes hot with its first new-epoch hit,
# because counts belong to no epoch. Pixels 21, 23 and 24 are controls with
# at most two counted hits each.
#
# A VALIDATE at V = 2,300 claims the epoch-1 window [1,500, 1,700], which
# holds R's first new-epoch hit, and one at V = 5,594 claims the epoch-0
# window [1,167, 1,499] and the epoch-1 window [4,794, 4,994]. The second
# opens a release gap that closes with its trailer, so old-epoch hits of P
# and pixel 24 accepted at 9,000 are surely no-epoch discards, P's included.
def scenario_hot_old_epoch_window(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 600), (WINDOW, 200)])
    tick, _ = hot_enable(stim, tick, 10, 2)
    x = 1500
    stim.switch(tick, x)

    # Old epoch
    for stamp in (1400, 1410, 1420, 1430, 1440):
        hit(stim, stamp + 6, 3, 20, stamp=stamp)
    hit(stim, 1411, 3, 21, stamp=1405)
    hit(stim, 1466, 3, 22, stamp=1460)
    hit(stim, 1476, 3, 22, stamp=1470)
    hit(stim, 1700, 3, 20, stamp=1450)
    hit(stim, 1710, 3, 21, stamp=1480)

    # New epoch: R becomes hot, P stays hot
    hit(stim, 1606, 3, 22, stamp=1600)
    hit(stim, 1656, 3, 22, stamp=1650)
    hit(stim, 1666, 3, 20, stamp=1660)
    hit(stim, 1676, 3, 23, stamp=1670)
    validate_on(stim, 2300)
    tick, _ = hot_read(stim, 2500, 3, 1)

    hit(stim, 4856, 3, 20, stamp=4850)
    hit(stim, 4866, 3, 23, stamp=4860)
    hit(stim, 4876, 3, 22, stamp=4870)
    validate_on(stim, 5594)

    # After the release of epoch 0
    hit(stim, 9000, 3, 20, stamp=1490)
    hit(stim, 9002, 3, 24, stamp=1491)
    tick, _ = hot_read(stim, 9200, 3, 1)
    read_hot_counters(stim, tick, extra=(5,))
    check_offers(stim)
    return 4000


# A timestamp reset in mid-interval at limit 1 and P = 1,024. The HOT_LIMIT
# write restarts the intervals at s, so boundaries fall at s + 1,024 k. A
# TS_RESET in the middle of the second interval, and later a switch, must
# not move them. Each probe is one pixel with two hits at a pair of cycles:
# both in one interval make it hot, one on each side of a boundary does not.
# Around each boundary after the reset the pairs are (b - 3, b - 1),
# (b - 2, b), (b - 1, b + 1) and (b, b + 2), on their own double columns,
# and two more pairs straddle the first tick of the new timeline and X.
def scenario_hot_ts_reset(stim):
    period = 1024
    tick = stim.sync(0)
    tick, start = hot_enable(stim, tick, 0, 1)

    reset_frame = stim.slot(start + period + 400)
    stim.command(reset_frame, [opcode_frame(OP_TS_RESET)])
    first = request_cycle(reset_frame + FRAME) + 3
    if (first - start) % period in (0, 1, period - 1):
        raise ValueError('timestamp reset next to a boundary')

    probes = []

    def boundary_probes(b, columns, addr):
        pairs = ((b - 3, b - 1), (b - 2, b), (b - 1, b + 1), (b, b + 2))
        for dc, (one, two) in zip(columns, pairs):
            hit(stim, one, dc, addr)
            hit(stim, two, dc, addr)
            probes.append((dc, addr))

    hit(stim, first - 5, 0, 10)
    hit(stim, first + 5, 0, 10)
    probes.append((0, 10))
    after_reset = start + period * (-(-(first - start) // period))
    boundary_probes(after_reset, (1, 2, 3, 4), 20)
    boundary_probes(after_reset + period, (5, 6, 7, 0), 30)
    tick = after_reset + period + 200
    for dc in range(8):
        for word in (0, 1):
            tick, _ = hot_read(stim, tick, dc, word)
    tick = read_hot_counters(stim, tick)

    # The old epoch is released at first + 5,491, then a switch to X
    x = switch_lead(stim, first + 5700, 400, base=first)
    if (x - start) % period in (0, 1, 2, period - 1, period - 2, period - 3):
        raise ValueError('switch next to a boundary')
    hit(stim, x - 4, 1, 40)
    hit(stim, x + 4, 1, 40)
    probes.append((1, 40))
    after_switch = start + period * (-(-(x - start) // period))
    boundary_probes(after_switch, (2, 3, 4, 5), 50)

    # Each probe once more, alone in the next interval: a hot discard or a
    # stored hit
    check_at = after_switch + period + 200
    for index, (dc, addr) in enumerate(probes):
        hit(stim, check_at + 20 * index, dc, addr)
    tick = check_at + 20 * len(probes) + 200
    for dc in range(8):
        for word in (0, 1, 2, 3):
            tick, _ = hot_read(stim, tick, dc, word)
    read_hot_counters(stim, tick)
    check_offers(stim)
    return 4000


# Reset of the block in mid-interval at limit 2, P = 1,024. Before it,
# double column 1 pixel 5 and double column 2 pixel 7 are hot and double
# column 1 pixel 6 is at count 2. rst_n is low for three cycles at 3,000,
# in the middle of an interval. Pixels 5 and 7 are accepted and stored in
# cycle 1 after the release, the first in which col_ready is high, and the
# earliest command after lock is a hot read of both words, which read 0.
# HOT_LIMIT and HOT_INTERVAL read their reset value 0. After HOT_LIMIT is
# written again, pixel 5 becomes hot only with its third hit.
def scenario_hot_reset_mid_interval(stim):
    tick = stim.sync(0)
    tick, _ = hot_enable(stim, tick, 0, 2)
    hits(stim, 1, 5, 1000, 3, step=20)
    hits(stim, 1, 6, 1010, 2, step=20)
    hits(stim, 2, 7, 1000, 3, step=20)
    tick, _ = hot_read(stim, 1300, 1, 0)
    tick, _ = hot_read(stim, tick, 2, 0)
    tick = read_hot_counters(stim, tick)
    if tick > 2950:
        raise ValueError('commands run into the reset')

    release = stim.reset(3000, 3)
    hit(stim, release + 1, 1, 5, tot=0, stamp=release - 1)
    hit(stim, release + 1, 2, 7, tot=0, stamp=release - 1)
    hit(stim, release + 3, 1, 6, tot=0, stamp=release + 1)

    tick = early_lock(stim, release)
    tick, _ = hot_read(stim, tick, 1, 0)
    tick, _ = hot_read(stim, tick, 2, 0)
    tick = stim.read(tick, HOT_LIMIT)
    tick = stim.read(tick, HOT_INTERVAL)
    tick = stim.read(tick, MASK_ADDR)

    # Counting from zero again
    tick, _ = hot_enable(stim, tick, 0, 2)
    hits(stim, 1, 5, tick + 100, 2, step=20)
    hits(stim, 1, 6, tick + 110, 1, step=20)
    tick, _ = hot_read(stim, tick + 300, 1, 0)
    hit(stim, tick + 50, 1, 5)
    hit(stim, tick + 60, 1, 6)
    hit(stim, tick + 80, 2, 7)
    tick, _ = hot_read(stim, tick + 200, 1, 0)
    tick, _ = hot_read(stim, tick, 2, 0)
    read_hot_counters(stim, tick)
    check_offers(stim)
    return 4000


HOT_EPOCH_SCENARIOS = {
    'hot_gap_sweep': scenario_hot_gap_sweep,
    'hot_gap_sweep_backlog': scenario_hot_gap_sweep_backlog,
    'hot_gap_sweep_stall': scenario_hot_gap_sweep_stall,
    'hot_read_clear': scenario_hot_read_clear,
    'hot_clear_locked': scenario_hot_clear_locked,
    'hot_and_mask': scenario_hot_and_mask,
    'hot_old_epoch_window': scenario_hot_old_epoch_window,
    'hot_ts_reset': scenario_hot_ts_reset,
    'hot_reset_mid_interval': scenario_hot_reset_mid_interval,
}

#!/usr/bin/env python3
"""Exhaustive check that the decoder finds every slip of the command line while it idles."""

import itertools
import re
import sys
from pathlib import Path

import mel_crc
from mel_crc import crc4, with_crc

FRAME = 16
SIZES = range(1, FRAME)
MIX_FRAMES = 8
FRAMES = 64
SLIP_FRAME = 2
ALIGNED_CHECKS = 8

# Limits stated in the specification (Command line, Alignment and lock)
DETECT_CHECKS = 6
RELOCK_TICKS = 20 * FRAME

root = Path(__file__).resolve().parents[2]
failures = []


def fail(message):
    failures.append(message)
    print('FAIL slip check: ' + message)


# Constants as the RTL, the model and the generators have them
def constant(path, pattern, base=16):
    text = (root / path).read_text()
    found = re.findall(pattern, text, re.M)
    if len(found) != 1:
        fail('%s: expected one match of %r, found %d' % (path, pattern, len(found)))
        return None
    return int(found[0], base)


pkg = 'rtl/mel_pkg.sv'
sync_payload = constant(pkg, r"SYNC_PAYLOAD = 8'h([0-9A-Fa-f]+);")
idle_payload = constant(pkg, r"IDLE_PAYLOAD = 8'h([0-9A-Fa-f]+);")
crc_xor = constant(pkg, r"CRC_XOR = 4'h([0-9A-Fa-f]+);")
lock_frames = constant(pkg, r"LOCK_SYNCS = (\d+);", 10)
unlock_errors = constant(pkg, r"UNLOCK_ERRORS = (\d+);", 10)
if failures:
    sys.exit(1)


def crc_ok(frame):
    return crc4(frame >> 4, crc_xor) == frame & 0xF


SYNC = with_crc(1 << 8 | sync_payload, crc_xor)
IDLE = with_crc(idle_payload, crc_xor)
ALIGN = (SYNC, IDLE)

for path, pattern, value in (
        ('dv/model/mel_model.c', r'^#define SYNC_FRAME 0x([0-9A-Fa-f]+)', SYNC),
        ('dv/model/mel_model.c', r'^#define IDLE_FRAME 0x([0-9A-Fa-f]+)', IDLE),
        ('dv/model/mel_crc.h', r'^#define CRC_XOR 0x([0-9A-Fa-f]+)', crc_xor),
        ('dv/model/mel_selftest.c', r'^#define IDLE_FRAME 0x([0-9A-Fa-f]+)', IDLE),
        ('dv/gen/mel_gen.c', r'^#define SYNC_FRAME 0x([0-9A-Fa-f]+)', SYNC),
        ('dv/gen/mel_gen.c', r'^#define IDLE_FRAME 0x([0-9A-Fa-f]+)', IDLE)):
    found = constant(path, pattern)
    if found is not None and found != value:
        fail('%s has %04x where the RTL package gives %04x' % (path, found, value))

sys.path.insert(0, str(root / 'dv/tb'))
import mel_stim  # noqa: E402

if mel_crc.CRC_XOR != crc_xor:
    fail('dv/tb/mel_crc.py has CRC_XOR %x where the RTL package gives %x' % (mel_crc.CRC_XOR, crc_xor))
if (mel_stim.SYNC, mel_stim.IDLE) != (SYNC, IDLE):
    fail('dv/tb/mel_stim.py has SYNC %04x and IDLE %04x, not the RTL values' %
         (mel_stim.SYNC, mel_stim.IDLE))

# Every read across two idle frames at a wrong offset has a bad CRC
reads = 0
if not (crc_ok(SYNC) and crc_ok(IDLE)):
    fail('SYNC %04x or IDLE %04x has a bad CRC' % (SYNC, IDLE))
for frame in (0x0000, 0xFFFF):
    if crc_ok(frame):
        fail('stuck line frame %04x passes the CRC' % frame)
for first, second in itertools.product(ALIGN, repeat=2):
    for offset in range(1, FRAME):
        window = (first << offset | second >> (FRAME - offset)) & 0xFFFF
        reads += 1
        if crc_ok(window):
            fail('%04x then %04x read %d bits late gives %04x, a good frame' %
                 (first, second, offset, window))


# The locked decoder after a slip, check by check, as the specification
# describes it. Windows that hold a repeated bit or the seam of a dropped run
# count as good frames, the worst case for the error count.
def run(frames, size, repeat, cut):
    sent = 0
    for value in frames:
        sent = sent << FRAME | value
    total = FRAME * len(frames)

    def sent_bits(first, last):
        return sent >> (total - 1 - last) & ((1 << (last - first + 1)) - 1)

    def window(end):
        first = end - FRAME + 1
        if end < cut:
            return sent_bits(first, end), False
        if repeat:
            if first < cut + size:
                return None, True
            return sent_bits(first - size, end - size), False
        if first < cut:
            return None, True
        return sent_bits(first + size, end + size), False

    limit = total - 2 * FRAME
    end = FRAME - 1
    errors = 0
    checks_after = 0
    while end < limit:
        value, seam = window(end)
        if end >= cut:
            checks_after += 1
        if seam or crc_ok(value):
            errors = 0
        else:
            errors += 1
        if errors == unlock_errors:
            break
        end += FRAME
    else:
        return 'lock never lost'
    if end < cut:
        return 'lock lost before the slip'
    loss_end = end
    loss_checks = checks_after

    end += FRAME + 1
    count = 0
    while end < limit:
        value, seam = window(end)
        if seam:
            return 'hunting read the slipped bits'
        if value in ALIGN:
            count += 1
            if count == lock_frames:
                break
            end += FRAME
        else:
            count = 0
            end += FRAME + 1
    else:
        return 'lock never regained'
    relock_end = end
    shift = -size if repeat else size
    if (end + 1 + shift) % FRAME:
        return 'locked off the frame grid'
    for _ in range(ALIGNED_CHECKS):
        end += FRAME
        value, _ = window(end)
        if value != frames[(end + 1 + shift) // FRAME - 1]:
            return 'locked window is not a sent frame'
    return loss_checks, loss_end - cut, relock_end - loss_end


cases = 0
worst_checks = 0
worst_ticks = 0
worst_relock = 0
for mix in range(1 << MIX_FRAMES):
    kinds = [mix >> (i % MIX_FRAMES) & 1 for i in range(FRAMES)]
    frames = [ALIGN[kind] for kind in kinds]
    for size in SIZES:
        for repeat in (False, True):
            for position in range(FRAME):
                cut = FRAME * SLIP_FRAME + position
                result = run(frames, size, repeat, cut)
                cases += 1
                if isinstance(result, str):
                    fail('mix %02x, %d bits %s at bit %d: %s' %
                         (mix, size, 'repeated' if repeat else 'dropped', position, result))
                    continue
                checks, ticks, relock = result
                worst_checks = max(worst_checks, checks)
                worst_ticks = max(worst_ticks, ticks)
                worst_relock = max(worst_relock, relock)

if worst_checks > DETECT_CHECKS:
    fail('lock lost only at frame check %d after a slip, the limit is %d' %
         (worst_checks, DETECT_CHECKS))
if worst_relock > RELOCK_TICKS:
    fail('lock regained %d ticks after its loss, the limit is %d' % (worst_relock, RELOCK_TICKS))

print('slip check: SYNC %04x, IDLE %04x, %d reads across idle frames all fail the CRC' %
      (SYNC, IDLE, reads))
print('slip check: %d slips, lock lost at frame check %d at the latest (%d ticks after the '
      'slip), lock regained at most %d ticks later' %
      (cases, worst_checks, worst_ticks, worst_relock))
if failures:
    print('FAIL slip check: %d failures' % len(failures))
    sys.exit(1)
print('PASS slip check')

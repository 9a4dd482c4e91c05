#!/usr/bin/env python3
"""Single-copy flips of one configuration bit: flip_stim.py <seed> [--dc N --sg N]"""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'dv', 'tb'))
import mel_stim  # noqa: E402

# Bit 3 of the active latency, which every window under traffic depends on
POSITION = mel_stim.LATENCY_LSB + 3
TMR_COUNTER = mel_stim.GLOBAL | 12


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('seed', type=int)
    parser.add_argument('--dc', type=int, default=64)
    parser.add_argument('--sg', type=int, default=8)
    args = parser.parse_args()

    stim = mel_stim.Stimulus(args.seed, args.dc, args.sg)
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)
    tick = stim.write(tick, mel_stim.COMP_GAMMA, 20)
    stim.write(tick, mel_stim.MON_SEL, TMR_COUNTER)
    stim.traffic(1000, 20000, 0.0015, 0.002)
    stim.validations(1000, 20000, 600)

    # Copies in turn, each followed by a read of the correction counter
    # Flips stay at 8 mod 16, clear of the cycles in which writes land.
    for copy in range(3):
        flip = 5008 + 3000 * copy
        stim.upset(flip, copy, POSITION)
        stim.read_counter(flip + 1000, TMR_COUNTER)
    stim.read(15000, mel_stim.LATENCY + mel_stim.ACTIVE)

    sys.stdout.write('# flip_stim.py %d\n' % args.seed)
    stim.write_out(sys.stdout, 20000)


if __name__ == '__main__':
    main()

#!/usr/bin/env python3
"""Directed top-level stimulus: mel_stim.py <scenario> <seed> [--dc N --sg N]"""

import argparse
import random
import sys

SYNC = 0x1B51
FRAME = 16
OP_IDLE, OP_SYNC, OP_TS_RESET, OP_SWITCH, OP_WRITE, OP_READ, OP_RESERVED, OP_DATA = range(8)

# Register addresses
ID, STATUS, COMP_GAMMA, COMP_FOCAL, SVC_INTERVAL, SVC_MAX_DEFER = range(6)
MASK_ADDR, MASK_DATA, MON_SEL, MON_DATA_LO, MON_DATA_HI = 0x08, 0x09, 0x0A, 0x0B, 0x0C
LATENCY, WINDOW, MODE, LANES, DFE, SLICE_LEN, SELF_DELAY, SELF_HOLDOFF = range(0x10, 0x18)
ACTIVE = 0x08
GLOBAL = 0x200

# Bit positions in the packed configuration struct
EPOCH_CFG_W = 70
LATENCY_LSB = 58
WINDOW_LSB = 48
GLOBAL_LSB = 2 * EPOCH_CFG_W
CFG_W = GLOBAL_LSB + 52
COMP_FOCAL_LSB = GLOBAL_LSB + 32
COMP_GAMMA_LSB = GLOBAL_LSB + 42


def crc4(data):
    crc = 0
    for i in range(11, -1, -1):
        feedback = ((crc >> 3) ^ (data >> i)) & 1
        crc = ((crc << 1) & 0xF) ^ (0x3 if feedback else 0)
    return crc


def with_crc(upper):
    return upper << 4 | crc4(upper)


def opcode_frame(opcode, payload=0):
    return with_crc(opcode << 8 | payload)


def validate_frame(tag, source=0, phase=0):
    return with_crc(1 << 11 | source << 10 | phase << 6 | tag)


class Stimulus:
    def __init__(self, seed, num_dc, num_sg):
        self.rng = random.Random(seed)
        self.num_dc = num_dc
        self.num_sg = num_sg
        self.records = []
        self.settings = []
        self.used = set()
        self.origin = 0
        self.tag = 0
        self.end = 0

    # Line
    def frame(self, tick, value):
        self.records.append((tick, 'F %d %04x' % (tick, value)))
        self.used.add(tick)
        self.end = max(self.end, tick + FRAME)

    def sync(self, start, count=24):
        self.origin = start
        for i in range(count):
            self.frame(start + FRAME * i, SYNC)
        return start + FRAME * count

    def slot(self, tick, count=1):
        index = max(0, -(-(tick - self.origin) // FRAME))
        while any(self.origin + FRAME * (index + i) in self.used for i in range(count)):
            index += 1
        return self.origin + FRAME * index

    def command(self, tick, frames):
        start = self.slot(tick, len(frames))
        for i, value in enumerate(frames):
            self.frame(start + FRAME * i, value)
        return start + FRAME * len(frames)

    def write(self, tick, addr, data):
        return self.command(tick, [opcode_frame(OP_WRITE, addr), opcode_frame(OP_DATA, data >> 8),
                                   opcode_frame(OP_DATA, data & 0xFF)])

    def read(self, tick, addr):
        return self.command(tick, [opcode_frame(OP_READ, addr)])

    def switch(self, tick, at):
        return self.command(tick, [opcode_frame(OP_SWITCH), opcode_frame(OP_DATA, at >> 8 & 0xFF),
                                   opcode_frame(OP_DATA, at & 0xFF)])

    def read_counter(self, tick, mon_sel):
        tick = self.write(tick, MON_SEL, mon_sel)
        tick = self.read(tick, MON_DATA_LO)
        return self.read(tick, MON_DATA_HI)

    def validate(self, tick, source=0, phase=0):
        end = self.command(tick, [validate_frame(self.tag % 64, source, phase)])
        self.tag += 1
        return end

    # Particles and other records
    def pixel(self, tick, dc, addr, tot, extra=0):
        self.records.append((tick, 'P %d %d %d %d %d' % (tick, dc, addr, tot, extra)))
        self.end = max(self.end, tick + tot + extra + 4)

    def strip(self, tick, group, strip, tot, extra=0):
        self.records.append((tick, 'S %d %d %d %d %d' % (tick, group, strip, tot, extra)))
        self.end = max(self.end, tick + tot + extra + 4)

    def upset(self, tick, copy, position):
        self.records.append((tick, 'U %d %d %d' % (tick, copy, position)))

    def reset(self, tick, cycles):
        self.records.append((tick, 'R %d %d' % (tick, cycles)))
        self.used = set()
        return tick + cycles + 2

    def traffic(self, start, end, pixel_rate, strip_rate):
        tick = start
        while pixel_rate > 0:
            tick += int(self.rng.expovariate(pixel_rate)) + 1
            if tick >= end:
                break
            self.pixel(tick, self.rng.randrange(self.num_dc), self.rng.randrange(256),
                       self.rng.randint(3, 120))
        tick = start
        while strip_rate > 0:
            tick += int(self.rng.expovariate(strip_rate)) + 1
            if tick >= end:
                break
            self.strip(tick, self.rng.randrange(self.num_sg), self.rng.randrange(32),
                       self.rng.randint(3, 60))

    def validations(self, start, end, gap, source=0):
        tick = start
        while True:
            tick += int(self.rng.expovariate(1.0 / gap)) + 1
            if tick >= end:
                break
            tick = self.validate(tick, source, self.rng.randrange(16))

    def write_out(self, out, drain=None):
        for line in self.settings:
            out.write('CFG %s\n' % line)
        if drain is not None:
            out.write('CFG drain %d\n' % drain)
        for _, line in sorted(self.records, key=lambda item: item[0]):
            out.write(line + '\n')
        out.write('END %d\n' % (self.end + 16))


# TMR scrub under traffic
def scenario_tmr(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)
    tick = stim.write(tick, COMP_GAMMA, 20)
    tick = stim.write(tick, MON_SEL, GLOBAL | 12)
    stim.traffic(1000, 52000, 0.02, 0.004)
    stim.validations(1000, 52000, 900)

    # Single upsets: active latency, the gamma compensation, shadow window,
    # then two bits of two copies in one cycle
    stim.upset(5000, 0, LATENCY_LSB + 3)
    stim.read_counter(7000, GLOBAL | 12)
    stim.upset(9000, 2, COMP_GAMMA_LSB + 2)
    stim.read_counter(11000, GLOBAL | 12)
    stim.upset(13000, 1, EPOCH_CFG_W + WINDOW_LSB)
    stim.upset(17000, 0, 10)
    stim.upset(17000, 1, GLOBAL_LSB + 20)
    stim.read_counter(20000, GLOBAL | 12)
    stim.read(21000, LATENCY + ACTIVE)
    stim.read(21100, COMP_GAMMA)
    stim.read(21200, WINDOW)

    # Double upset of one bit: the vote follows the two flipped copies
    stim.upset(25000, 0, COMP_FOCAL_LSB + 3)
    stim.upset(25000, 2, COMP_FOCAL_LSB + 3)
    stim.read(27000, COMP_FOCAL)
    stim.read_counter(27500, GLOBAL | 12)
    stim.write(30000, COMP_FOCAL, 0)
    stim.read(31000, COMP_FOCAL)

    # One upset of every bit of the struct, copies in turn
    # Ticks stay at 8 mod 16, clear of the cycles in which writes land.
    positions = list(range(CFG_W))
    stim.rng.shuffle(positions)
    for index, position in enumerate(positions):
        stim.upset(32008 + 96 * index, index % 3, position)
    stim.read_counter(32008 + 96 * CFG_W + 500, GLOBAL | 12)
    for addr in [COMP_GAMMA, COMP_FOCAL, SVC_INTERVAL, SVC_MAX_DEFER] + list(range(0x10, 0x20)):
        stim.read(32008 + 96 * CFG_W + 700, addr)


# Service frames and counter sums
def scenario_monitor(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)

    # Masks of the next epoch, then the switch
    tick = stim.write(tick, MASK_ADDR, 5 << 8 | 2)
    tick = stim.write(tick, MASK_DATA, 0x0020)
    tick = stim.write(tick, MASK_ADDR, (64 + 1) << 8)
    tick = stim.write(tick, MASK_DATA, 0x0008)
    switch_at = tick + 600
    tick = stim.switch(tick, switch_at)
    stim.write(tick + 32, WINDOW, 200)
    stim.write(switch_at + 2000, ID, 0x1234)
    stim.switch(switch_at + 2100, (switch_at + 2140) & 0xFFFF)

    # A hit stamped in the old epoch that arrives after its release
    stim.pixel(switch_at - 40, 6, 17, 10, 12000)

    # Traffic, masked and late hits, service frames every 1,500 cycles
    stim.write(switch_at + 200, SVC_INTERVAL, 1500)
    stim.traffic(switch_at + 100, 80000, 0.02, 0.004)
    stim.validations(switch_at + 100, 40000, 800)
    stim.tag += 1
    stim.validations(40000, 80000, 800)
    for tick in range(switch_at + 300, 78000, 3100):
        stim.pixel(tick, 5, 37, 20)
        stim.pixel(tick + 7, 5, 36, 20)
        stim.strip(tick + 11, 1, 3, 20)
        stim.pixel(tick + 13, stim.num_dc - 1, 1, 20, 400)
        stim.strip(tick + 17, stim.num_sg - 1, 30, 10, 330)

    # Command errors while the line stays locked
    stim.command(12000, [SYNC ^ 0x0010])
    stim.command(16000, [opcode_frame(OP_RESERVED)])
    stim.command(20000, [opcode_frame(OP_DATA, 0x12)])
    stim.command(24000, [opcode_frame(OP_WRITE, COMP_GAMMA), opcode_frame(OP_DATA, 0), 0x0000])
    stim.command(28000, [opcode_frame(OP_SYNC, 0x00)])

    # Stop the frames, wait for the last one, then read every counter
    tick = stim.write(86000, SVC_INTERVAL, 0)
    tick += 6000
    for source in list(range(stim.num_dc)) + [64 + g for g in range(stim.num_sg)]:
        for counter in range(4):
            tick = stim.read_counter(tick, source << 2 | counter)
    for counter in range(13):
        tick = stim.read_counter(tick, GLOBAL | counter)
    return 30000


# Register map
def scenario_registers(stim):
    tick = stim.sync(0)

    # Reset values and the unmapped addresses
    for addr in range(256):
        if addr != MASK_DATA:
            tick = stim.read(tick + FRAME, addr)

    # Every writable register with three patterns
    # SLICE_LEN is left to the clamp values below, because the patterns set
    # bits above its field.
    writable = [COMP_GAMMA, COMP_FOCAL, SVC_MAX_DEFER, MASK_ADDR, MON_SEL, LATENCY, WINDOW, MODE,
                LANES, DFE, SELF_DELAY, SELF_HOLDOFF]
    for pattern in (0xFFFF, 0x5A5A, 0xA5A5):
        for addr in writable:
            tick = stim.write(tick, addr, pattern)
            tick = stim.read(tick, addr)
        tick = stim.write(tick, SVC_INTERVAL, pattern)
        tick = stim.read(tick, SVC_INTERVAL)
        tick = stim.write(tick, SVC_INTERVAL, 0)
        for addr in range(0x18, 0x20):
            tick = stim.read(tick + FRAME, addr)

    # Clamp of SLICE_LEN
    for value in (100, 255, 256, 700, 1024, 1025, 2047, 512):
        tick = stim.write(tick, SLICE_LEN, value)
        tick = stim.read(tick, SLICE_LEN)

    # Shadow settings for the next epoch, after the patterns
    for addr, value in ((COMP_GAMMA, 0), (COMP_FOCAL, 0), (SVC_MAX_DEFER, 0x1000), (LATENCY, 2000),
                        (WINDOW, 300), (MODE, 0), (LANES, 0), (DFE, 320), (SELF_DELAY, 4200),
                        (SELF_HOLDOFF, 64)):
        tick = stim.write(tick, addr, value)

    # Read-only and unmapped writes are refused
    for addr in (ID, STATUS, MON_DATA_LO, MON_DATA_HI, 0x18, 0x1B, 0x1F, 0x06, 0x07, 0x0D, 0x0E,
                 0x0F, 0x20, 0x80, 0xFF):
        tick = stim.write(tick, addr, 0x0F0F)
    for addr in (ID, STATUS, 0x18, 0x1B, 0x1F, 0x06):
        tick = stim.read(tick, addr)

    # Mask words of a double column and a strip group, both banks
    masks = [(5 << 8 | 2, 0x0020), (63 << 8 | 15, 0x8001), (0, 0x1234), ((64 + 1) << 8, 0xA5A5),
             ((64 + 1) << 8 | 1, 0x5A5A)]
    for addr, data in masks:
        tick = stim.write(tick, MASK_ADDR, addr)
        tick = stim.write(tick, MASK_DATA, data)
    for addr, _ in masks + [((64 + 1) << 8 | 5, 0), (72 << 8, 0), (127 << 8 | 3, 0)]:
        for bank in (0x80, 0):
            tick = stim.write(tick, MASK_ADDR, addr | bank)
            tick = stim.read(tick, MASK_DATA)
    tick = stim.write(tick, MASK_ADDR, 72 << 8)
    tick = stim.write(tick, MASK_DATA, 0xFFFF)

    # Switch, then refused writes, switch and reset while the shadow is locked
    tick = stim.read(tick, STATUS)
    switch_at = tick + 2000
    tick = stim.switch(tick, switch_at)
    tick = stim.read(tick + 200, STATUS)
    tick = stim.write(tick, WINDOW, 77)
    tick = stim.write(tick, MASK_DATA, 0x7777)
    tick = stim.write(tick, COMP_GAMMA, 5)
    tick = stim.switch(tick, (switch_at + 1000) & 0xFFFF)
    tick = stim.command(tick, [opcode_frame(OP_TS_RESET)])
    tick = stim.read(tick, WINDOW)
    tick = stim.read(tick, COMP_GAMMA)
    tick = stim.write(tick, MASK_ADDR, 5 << 8 | 2 | 0x80)
    tick = stim.read(tick, MASK_DATA)

    # A refused switch whose lead is too short, once the lock has cleared
    stim.read(switch_at + 500, STATUS)
    tick = switch_at + 9000
    tick = stim.read(tick, STATUS)
    tick = stim.switch(tick, (tick + 30) & 0xFFFF)
    tick = stim.switch(tick, (tick + 40000) & 0xFFFF)

    # The copy at release: shadow fields and masks follow the active bank
    for addr in range(0x10, 0x20):
        tick = stim.read(tick, addr)
    for addr, _ in masks:
        for bank in (0, 0x80):
            tick = stim.write(tick, MASK_ADDR, addr | bank)
            tick = stim.read(tick, MASK_DATA)

    # Masked and unmasked hits of the new epoch, and one VALIDATE for them
    hits_at = tick + 200
    for i in range(6):
        stim.pixel(hits_at + 40 * i, 5, 37, 10)
        stim.pixel(hits_at + 40 * i + 3, 5, 36, 10)
        stim.strip(hits_at + 40 * i + 5, 1, 0, 10)
        stim.strip(hits_at + 40 * i + 7, 1, 3, 10)
    tick = stim.validate(hits_at + 2000 + 100)

    # Counters of the refusals and masked hits
    tick += 600
    for counter in (4, 10, 11):
        tick = stim.read_counter(tick, GLOBAL | counter)
    for source in (5, 65):
        tick = stim.read_counter(tick, source << 2)


# Lane counts that change with every epoch
def scenario_lanes(stim):
    stim.settings.append('lanes_stall 40')
    stim.settings.append('lane_skew 7')
    tick = stim.sync(0)
    tick = stim.write(tick, LATENCY, 600)
    tick = stim.write(tick, WINDOW, 200)
    counts = [2, 4, 3, 1, 3, 2, 4, 1, 4, 2]
    switch_at = 3000
    for index, lanes in enumerate(counts):
        stim.write(switch_at - 1500, LANES, lanes - 1)
        stim.switch(switch_at - 1000, switch_at)
        switch_at += 8000 if index == 0 else 4000
    stim.traffic(500, switch_at, 0.03, 0.006)
    stim.validations(500, switch_at, 300)
    return 20000


# Decoder lock from every offset, then errors under traffic
def scenario_cmd_errors(stim):
    tick = 0
    for offset in range(16):
        if offset:
            tick = stim.reset(tick, 3)
        start = stim.sync(tick + offset)
        stim.read(start, ID)
        stim.read(start + FRAME, STATUS)
        stim.validate(start + 2 * FRAME)
        stim.tag = 0
        tick = start + 800

    # Traffic across the errors
    tick = stim.reset(tick, 3)
    start = stim.sync(tick + 9)
    stim.pixel(start + 10, 0, 0, 4)
    stim.traffic(start + 100, start + 40000, 0.02, 0.004)
    gap = 700
    stamp = start + 200
    for step in range(40):
        stamp = stim.validate(stamp + gap, phase=step % 16)
        if step == 5:
            stim.command(stamp + 100, [validate_frame(stim.tag % 64) ^ 0x0001])
            stim.tag += 1
        if step == 10:
            stamp = stim.command(stamp + 100, [opcode_frame(OP_WRITE, COMP_GAMMA),
                                               opcode_frame(OP_DATA, 0)])
            stamp = stim.read(stamp, COMP_GAMMA)
        if step == 14:
            stamp = stim.command(stamp + 100, [opcode_frame(OP_DATA, 0x55)])
        if step == 18:
            stamp = stim.command(stamp + 100, [opcode_frame(OP_RESERVED, 0x3C)])
        if step == 22:
            # Four CRC errors, one of them a VALIDATE, lose lock
            frames = [0xFFFF, validate_frame(stim.tag % 64) ^ 0x0002, 0xFFFF, 0xFFFF]
            stim.tag += 1
            stamp = stim.command(stamp + 100, frames)
            origin = stim.origin
            stamp = stim.sync(stamp + 48)
            stim.origin = origin
        if step == 26:
            stamp = stim.command(stamp + 100, [opcode_frame(OP_SWITCH), opcode_frame(OP_DATA, 1),
                                               validate_frame(stim.tag % 64)])
            stim.tag += 1
    tick = stamp + 5000
    for counter in (0, 2, 6, 7, 8, 9, 10, 11):
        tick = stim.read_counter(tick, GLOBAL | counter)


# Strobes stop, so the hang watchdog must fire
def scenario_hang(stim):
    stim.settings += ['strobe_stop 3000', 'hang_limit 20000', 'expect_hang 1']
    stim.sync(0)
    stim.traffic(400, 5000, 0.01, 0)
    stim.validations(400, 5000, 400)
    return 60000


# Short latency with compensations 600 ticks apart: each focal-plane
# VALIDATE right after a gamma one is complete first, yet must follow it
def scenario_order(stim):
    tick = stim.sync(0)
    tick = stim.write(tick, COMP_FOCAL, 600)
    tick = stim.write(tick, LATENCY, 100)
    tick = stim.write(tick, WINDOW, 300)
    stim.switch(tick, 1500)
    stim.traffic(1000, 30000, 0.05, 0.01)
    tick = 3000
    while tick < 28000:
        tick = stim.validate(tick, source=0)
        tick = stim.validate(tick, source=1)
        tick += 1000 + stim.rng.randrange(1000)
    return 20000


# VALIDATEs while no live epoch is in validated mode give no-epoch runs.
# The old validated epoch stays live for about L + W after the switch, so
# the refused VALIDATEs start well after that.
def scenario_noepoch(stim):
    tick = stim.sync(0)
    tick = stim.write(tick, MODE, 1)
    stim.switch(tick, 1500)
    stim.traffic(1000, 24000, 0.02, 0.005)
    tick = 8000
    while tick < 12000:
        tick = stim.validate(tick, source=stim.rng.randrange(2)) + 300
    tick = stim.write(13000, MODE, 0)
    stim.switch(tick, 14500)
    stim.validations(16000, 23000, 600)
    return 20000

SCENARIOS = {
    'tmr': scenario_tmr,
    'monitor': scenario_monitor,
    'registers': scenario_registers,
    'lanes': scenario_lanes,
    'cmd_errors': scenario_cmd_errors,
    'hang': scenario_hang,
    'order': scenario_order,
    'noepoch': scenario_noepoch,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('scenario', choices=sorted(SCENARIOS))
    parser.add_argument('seed', type=int)
    parser.add_argument('--dc', type=int, default=64)
    parser.add_argument('--sg', type=int, default=8)
    args = parser.parse_args()
    stim = Stimulus(args.seed, args.dc, args.sg)
    drain = SCENARIOS[args.scenario](stim)
    sys.stdout.write('# mel_stim.py %s %d\n' % (args.scenario, args.seed))
    stim.write_out(sys.stdout, drain)


if __name__ == '__main__':
    main()

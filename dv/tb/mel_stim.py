#!/usr/bin/env python3
"""Directed top-level stimulus: mel_stim.py <scenario> <seed> [--dc N --sg N]"""

import argparse
import glob
import importlib
import os
import random
import sys

from mel_crc import with_crc

FRAME = 16
OP_IDLE, OP_SYNC, OP_TS_RESET, OP_SWITCH, OP_WRITE, OP_READ, OP_REJECT, OP_DATA = range(8)
SYNC_PAYLOAD, IDLE_PAYLOAD = 0x73, 0xBC
LOCK_SYNCS, DECODE_DELAY, TS_RESET_DELAY, MIN_SWITCH_LEAD = 4, 5, 8, 64

# Register addresses
ID, STATUS, COMP_GAMMA, COMP_FOCAL, SVC_INTERVAL, SVC_MAX_DEFER, L2_HOLD = range(7)
MASK_ADDR, MASK_DATA, MON_SEL, MON_DATA_LO, MON_DATA_HI = 0x08, 0x09, 0x0A, 0x0B, 0x0C
HOT_LIMIT, HOT_INTERVAL = 0x07, 0x0D
LATENCY, WINDOW, MODE, LANES, DFE, SLICE_LEN, SELF_DELAY, SELF_HOLDOFF = range(0x10, 0x18)
ACTIVE = 0x08
GLOBAL = 0x200

# Bit positions in the packed configuration struct
EPOCH_CFG_W = 70
LATENCY_LSB = 58
WINDOW_LSB = 48
GLOBAL_LSB = 2 * EPOCH_CFG_W
CFG_W = GLOBAL_LSB + 72
SVC_INTERVAL_LSB = GLOBAL_LSB + 36
COMP_FOCAL_LSB = GLOBAL_LSB + 52
COMP_GAMMA_LSB = GLOBAL_LSB + 62


def opcode_frame(opcode, payload=0):
    return with_crc(opcode << 8 | payload)


def validate_frame(tag, source=0, phase=0):
    return with_crc(1 << 11 | source << 10 | phase << 6 | tag)


# Payload bits 7:6 must be zero, other values make a bad opcode
def reject_frame(tag, high=0):
    return opcode_frame(OP_REJECT, high << 6 | tag % 64)


SYNC = opcode_frame(OP_SYNC, SYNC_PAYLOAD)
IDLE = opcode_frame(OP_IDLE, IDLE_PAYLOAD)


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

    def writes(self, tick, settings):
        for addr, data in settings:
            tick = self.write(tick, addr, data)
        return tick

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

    # A VALIDATE with a CRC error, whose tag is lost
    def broken_validate(self, tick):
        end = self.command(tick, [validate_frame(self.tag % 64) ^ 0x0001])
        self.tag += 1
        return end

    def reject(self, tick, tag, high=0):
        return self.command(tick, [reject_frame(tag, high)])

    # REJECT in exactly the frame at tick, so its apply tick is known
    def reject_at(self, tick, tag):
        end = self.reject(tick, tag)
        if end != tick + FRAME:
            raise ValueError('frame at %d is taken, the REJECT went to %d' % (tick, end - FRAME))
        return end

    # Reject outcomes the testbench checks at the end, a count or (least, most)
    def expect(self, **counts):
        for name, value in sorted(counts.items()):
            text = '%d:%d' % value if isinstance(value, tuple) else '%d' % value
            self.settings.append('expect_%s %s' % (name, text))

    # A VALIDATE from either source with any phase
    def any_validate(self, tick):
        return self.validate(tick, self.rng.randrange(2), self.rng.randrange(16))

    # Particles and other records
    def pixel(self, tick, dc, addr, tot, extra=0, fine=0):
        if fine:
            line = 'P %d %d %d %d %d %d' % (tick, dc, addr, tot, extra, fine)
        else:
            line = 'P %d %d %d %d %d' % (tick, dc, addr, tot, extra)
        self.records.append((tick, line))
        self.end = max(self.end, tick + tot + extra + 4)

    def strip(self, tick, group, strip, tot, extra=0):
        self.records.append((tick, 'S %d %d %d %d %d' % (tick, group, strip, tot, extra)))
        self.end = max(self.end, tick + tot + extra + 4)

    # Source numbers as in hit words
    def sources(self):
        return list(range(self.num_dc)) + [64 + g for g in range(self.num_sg)]

    def upset(self, tick, copy, position):
        self.records.append((tick, 'U %d %d %d' % (tick, copy, position)))

    def reset(self, tick, cycles):
        self.records.append((tick, 'R %d %d' % (tick, cycles)))
        self.used = set()
        return tick + cycles + 2

    # Poisson arrival ticks before end. The generator is lazy, so the
    # caller's draws for a tick come before the next gap is drawn.
    def arrivals(self, start, end, rate):
        tick = start
        while rate > 0:
            tick += int(self.rng.expovariate(rate)) + 1
            if tick >= end:
                return
            yield tick

    def traffic(self, start, end, pixel_rate, strip_rate):
        for tick in self.arrivals(start, end, pixel_rate):
            self.pixel(tick, self.rng.randrange(self.num_dc), self.rng.randrange(256),
                       self.rng.randint(3, 120))
        for tick in self.arrivals(start, end, strip_rate):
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
    tick = stim.writes(tick, [(COMP_GAMMA, 20), (MON_SEL, GLOBAL | 12)])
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
    stim.upset(17000, 1, SVC_INTERVAL_LSB + 4)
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
    for addr in [COMP_GAMMA, COMP_FOCAL, SVC_INTERVAL, SVC_MAX_DEFER, L2_HOLD, HOT_LIMIT, HOT_INTERVAL] + list(range(0x10, 0x20)):
        stim.read(32008 + 96 * CFG_W + 700, addr)


# Service frames and counter sums
def scenario_monitor(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)

    # Masks of the next epoch, then the switch
    tick = stim.writes(tick, [
        (MASK_ADDR, 5 << 8 | 2),
        (MASK_DATA, 0x0020),
        (MASK_ADDR, (64 + 1) << 8),
        (MASK_DATA, 0x0008),
    ])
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
    stim.command(16000, [opcode_frame(OP_REJECT, 0xC0)])
    stim.command(20000, [opcode_frame(OP_DATA, 0x12)])
    stim.command(24000, [opcode_frame(OP_WRITE, COMP_GAMMA), opcode_frame(OP_DATA, 0), 0x0000])
    stim.command(28000, [opcode_frame(OP_SYNC, 0x00)])

    # Stop the frames, wait for the last one, then read every counter
    tick = stim.write(86000, SVC_INTERVAL, 0)
    tick += 6000
    for source in stim.sources():
        for counter in range(4):
            tick = stim.read_counter(tick, source << 2 | counter)
    for counter in range(16):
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
    writable = [COMP_GAMMA, COMP_FOCAL, SVC_MAX_DEFER, L2_HOLD, HOT_LIMIT, HOT_INTERVAL, MASK_ADDR,
                MON_SEL, LATENCY, WINDOW, MODE, LANES, DFE, SELF_DELAY, SELF_HOLDOFF]
    for pattern in (0xFFFF, 0x5A5A, 0xA5A5):
        for addr in writable:
            tick = stim.write(tick, addr, pattern)
            tick = stim.read(tick, addr)
        tick = stim.write(tick, SVC_INTERVAL, pattern)
        tick = stim.read(tick, SVC_INTERVAL)
        tick = stim.write(tick, SVC_INTERVAL, 0)
        for addr in range(0x18, 0x20):
            tick = stim.read(tick + FRAME, addr)
    tick = stim.write(tick, HOT_LIMIT, 0)

    # Clamp of SLICE_LEN
    for value in (100, 255, 256, 700, 1024, 1025, 2047, 512):
        tick = stim.write(tick, SLICE_LEN, value)
        tick = stim.read(tick, SLICE_LEN)

    # Shadow settings for the next epoch, after the patterns
    for addr, value in ((COMP_GAMMA, 0), (COMP_FOCAL, 0), (SVC_MAX_DEFER, 0x1000), (L2_HOLD, 0),
                        (LATENCY, 2000), (WINDOW, 300), (MODE, 0), (LANES, 0), (DFE, 320),
                        (SELF_DELAY, 4200), (SELF_HOLDOFF, 64)):
        tick = stim.write(tick, addr, value)

    # Read-only and unmapped writes are refused
    for addr in (ID, STATUS, MON_DATA_LO, MON_DATA_HI, 0x18, 0x1B, 0x1F, 0x0E, 0x0F,
                 0x21, 0x80, 0xFF):
        tick = stim.write(tick, addr, 0x0F0F)
    for addr in (ID, STATUS, 0x18, 0x1B, 0x1F, 0x0E):
        tick = stim.read(tick, addr)

    # Mask words of a double column and a strip group, both banks
    masks = [(5 << 8 | 2, 0x0020), (63 << 8 | 15, 0x8001), (0, 0x1234), ((64 + 1) << 8, 0xA5A5),
             ((64 + 1) << 8 | 1, 0x5A5A)]
    for addr, data in masks:
        tick = stim.writes(tick, [(MASK_ADDR, addr), (MASK_DATA, data)])
    for addr, _ in masks + [((64 + 1) << 8 | 5, 0), (72 << 8, 0), (127 << 8 | 3, 0)]:
        for bank in (0x80, 0):
            tick = stim.write(tick, MASK_ADDR, addr | bank)
            tick = stim.read(tick, MASK_DATA)
    tick = stim.writes(tick, [(MASK_ADDR, 72 << 8), (MASK_DATA, 0xFFFF)])

    # Switch, then refused writes, switch and reset while the shadow is locked
    tick = stim.read(tick, STATUS)
    switch_at = tick + 2000
    tick = stim.switch(tick, switch_at)
    tick = stim.read(tick + 200, STATUS)
    tick = stim.writes(tick, [(WINDOW, 77), (MASK_DATA, 0x7777), (COMP_GAMMA, 5)])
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
    tick = stim.writes(tick, [(LATENCY, 600), (WINDOW, 200)])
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
            stamp = stim.command(stamp + 100, [opcode_frame(OP_REJECT, 0xFC)])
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
        if step == 30:
            # Two switches back to back, so at least one is refused: the
            # first for its lead, or else the second for the lock it set
            stamp = stim.switch(stamp + 100, 0x8000)
            stamp = stim.switch(stamp, 0x8000)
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
    tick = stim.writes(tick, [(COMP_FOCAL, 600), (LATENCY, 100), (WINDOW, 300)])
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


# Sixteen VALIDATEs from `tick` on, each just after a hit of its own, which
# take every slot of the table. Returns the end of the last frame.
def hold_every_slot(stim, tick):
    for index in range(16):
        stim.pixel(stim.slot(tick) - 8, index % stim.num_dc, index, 4)
        tick = stim.validate(tick, source=index & 1)
    return tick


# Refusals of two kinds on one slot across a change to triggerless mode.
# Sixteen VALIDATEs at latency 0 and D_fe 1,023 hold every slot for about
# 1,040 ticks. A slice is refused first, then VALIDATEs (one tag lost on the
# line between two refused ones), then more slices, so the youngest slot
# opens its slice run before its VALIDATE run and must still send the
# VALIDATE run first.
def scenario_runs(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 0), (WINDOW, 20), (DFE, 1023)])
    stim.switch(tick, 800)

    # Epoch 0 (L 4,095, W 332) keeps the shadow locked up to about tick
    # 6,283, so the writes for the triggerless epoch must come after that
    tick = stim.writes(6400, [(MODE, 1), (SLICE_LEN, 256), (DFE, 100)])
    triggerless_at = 7000
    stim.switch(tick, triggerless_at)

    # Full table from about triggerless_at + 215 to triggerless_at + 989
    hold_every_slot(stim, triggerless_at - 50)

    # First slice is placed at triggerless_at + 372 and refused
    tick = stim.validate(triggerless_at + 380)
    tick = stim.command(tick, [validate_frame(stim.tag % 64) ^ 0x0001])
    stim.tag += 1
    tick = stim.validate(tick, source=1)

    # One more VALIDATE between the second and third refused slices, which
    # are placed at triggerless_at + 628 and + 884
    stim.validate(triggerless_at + 700)

    # Back to validated mode, which ends the slices. Epoch 1 is released
    # at about triggerless_at + 1,076.
    validated_at = triggerless_at + 5000
    tick = stim.writes(triggerless_at + 3000, [(MODE, 0), (DFE, 1023)])
    stim.switch(tick, validated_at)
    stim.traffic(800, validated_at + 3000, 0.01, 0.002)
    tick = validated_at + 600
    for index in range(6):
        tick = stim.validate(tick + 200, source=index & 1)

    # A VALIDATE run alone on the youngest slot. The read after it is
    # answered only if the run word closes the slot, since no event follows.
    tick = validated_at + 4000
    for index in range(17):
        tick = stim.validate(tick, source=index & 1)
    stim.read(tick + 1300, ID)
    return 10000


# Refusals of all three kinds on one slot. Sixteen strip-OR validations at
# SELF_DELAY = L and D_fe 1,023 claim their own strips and hold every slot
# for about 1,040 ticks. Two more strip pulses are refused, then a switch to
# triggerless mode gives two refused slices, and VALIDATEs in between are
# refused with no live validated epoch, one tag lost on the line between
# two of them. The youngest slot opens its self-validation run first and
# must send its runs in kind order.
def scenario_runs_three(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 2), (LATENCY, 100), (WINDOW, 50), (DFE, 1023),
                              (SELF_DELAY, 100), (SELF_HOLDOFF, 10)])
    stim.switch(tick, 1200)

    # Epoch 0 (L 4,095, W 332) is released about 5,500 ticks after the switch
    self_at = 8000
    triggerless_at = self_at + 380
    tick = stim.writes(7000, [(MODE, 1), (SLICE_LEN, 256), (DFE, 100)])
    stim.switch(tick, triggerless_at)

    # Slots from self_at + 5 on, full table from about self_at + 305 to + 1,040
    for index in range(18):
        pulse = self_at + 20 * index
        stim.strip(pulse, index % stim.num_sg, index, 10)
        stim.pixel(pulse - 5, index % stim.num_dc, index, 4)

    # Slices are placed at triggerless_at + 372 and + 628
    refused_lost_refused(stim, triggerless_at + 400)

    # Slices stream hits once the table has room again
    stim.traffic(triggerless_at + 1200, triggerless_at + 4000, 0.01, 0.002)
    return back_to_validated(stim, triggerless_at)


# A refused tag, a tag lost on the line and another refused tag
def refused_lost_refused(stim, at):
    tick = stim.validate(at)
    tick = stim.command(tick, [validate_frame(stim.tag % 64) ^ 0x0001])
    stim.tag += 1
    return stim.validate(tick, source=1)


# Back to validated mode at the end, because the test would otherwise end
# while slices are still in flight
def back_to_validated(stim, triggerless_at):
    validated_at = triggerless_at + 5000
    tick = stim.write(triggerless_at + 3000, MODE, 0)
    stim.switch(tick, validated_at)
    stim.read(validated_at + 100, STATUS)
    stim.validate(validated_at + 600)
    return 10000


# Refusals of a VALIDATE run and a slice run on one slot across a change
# from validated to triggerless mode. Sixteen VALIDATEs at latency 0 and
# D_fe 1,023 hold every slot for about 1,040 ticks. The first slice is
# refused before any VALIDATE, then refused, lost and refused tags, then
# more slices, and the VALIDATE run must still come first.
def scenario_runs_slices(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 0), (WINDOW, 20), (DFE, 1023)])
    stim.switch(tick, 800)

    # Epoch 0 (L 4,095, W 332) is released about 5,500 ticks after the switch
    triggerless_at = 8000
    tick = stim.writes(6600, [(MODE, 1), (SLICE_LEN, 256), (DFE, 100)])
    stim.switch(tick, triggerless_at)

    # Full table from about triggerless_at + 215 to triggerless_at + 989
    hold_every_slot(stim, triggerless_at - 50)

    # Slices are placed at triggerless_at + 372, + 628 and + 884
    refused_lost_refused(stim, triggerless_at + 400)
    stim.validate(triggerless_at + 700)

    stim.traffic(triggerless_at + 1500, triggerless_at + 4000, 0.01, 0.002)
    return back_to_validated(stim, triggerless_at)


# Timestamp resets with validations waiting in the table, one VALIDATE in
# the decoder across the restart and old-epoch windows still open. At
# latency 300 and D_fe 1,023 a slot waits about 740 ticks for its windows.
def scenario_ts_reset(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [
        (COMP_GAMMA, 20),
        (COMP_FOCAL, 50),
        (LATENCY, 300),
        (WINDOW, 1000),
        (DFE, 1023),
    ])
    stim.switch(tick, 1200)

    # The new timelines use their own latency and window
    tick = stim.writes(6000, [(LATENCY, 200), (WINDOW, 600)])

    # One lane keeps up with an event of about ten hits every 300 ticks
    stim.traffic(1300, 24000, 0.01, 0.002)
    tick = 6500
    for reset_near in (11000, 17000):
        while tick < reset_near - 300:
            tick = stim.any_validate(tick + stim.rng.randrange(150, 450))

        # A burst, then the reset between two VALIDATE frames
        for _ in range(4):
            tick = stim.any_validate(tick)
        frames = [validate_frame(stim.tag % 64, 1, 15), opcode_frame(OP_TS_RESET),
                  validate_frame((stim.tag + 1) % 64, 0, 3)]
        tick = stim.command(tick, frames)
        stim.tag += 2
        for _ in range(3):
            tick = stim.any_validate(tick)
        tick += 100

    while tick < 23000:
        tick = stim.any_validate(tick + stim.rng.randrange(150, 450))
    return 10000


# Bring-up at the earliest tick after a release. The SYNC frames start three
# ticks before the release, so the first frame check (the 16 bits ending at
# tick 12) already sees a whole SYNC, because its three leading bits are zero
# like the bits before tick 0. Lock comes on the fourth check at tick 60, and
# the frame from tick 61 is the first one decoded.
def early_lock(stim, release):
    return stim.sync(release - 3, LOCK_SYNCS)


# Traffic that leaves some sources alone around a tick
def quiet(stim, start, end, pixels=(), strips=()):
    def busy(record):
        fields = record[1].split()
        if not start <= record[0] < end or fields[0] not in 'PS':
            return False
        return int(fields[2]) in (pixels if fields[0] == 'P' else strips)
    stim.records = [record for record in stim.records if not busy(record)]


# Triggerless from the first command after a release. MODE goes into the
# shadow bank in the first decoded frame, and the next command makes that
# bank current, either as an epoch switch at the shortest lead or as a
# timestamp reset, which takes effect sooner. Returns the first tick of the
# triggerless epoch.
def triggerless_bring_up(stim, release, by_ts_reset):
    tick = early_lock(stim, release)
    tick = stim.write(tick, MODE, 1)
    if by_ts_reset:
        stim.command(tick, [opcode_frame(OP_TS_RESET)])
        return tick + FRAME - 1 + TS_RESET_DELAY
    start = tick + 3 * FRAME - 1 + DECODE_DELAY + MIN_SWITCH_LEAD
    stim.switch(tick, (start - release) & 0xFFFF)
    return start


# Hits through six slices of the first triggerless epoch after reset, on the
# first tick of the epoch and on both sides of the first slice boundary. The
# validated epoch before it keeps its last hits, which one VALIDATE claims.
# The test returns to validated mode so that no slice is left in flight.
def triggerless_first(stim, by_ts_reset):
    start = triggerless_bring_up(stim, 0, by_ts_reset)
    timeline = start if by_ts_reset else 0
    slice_len = 512
    end = start + 6 * slice_len
    stim.traffic(start - 150, end, 0.02, 0.004)
    quiet(stim, start - 20, start + slice_len + 20, pixels=(3, 4, 5), strips=(1,))
    for tick, dc in ((start - 1, 3), (start, 4), (start + slice_len - 1, 5),
                     (start + slice_len, 3)):
        stim.pixel(tick, dc, 100 + dc, 12)
    stim.strip(start, 1, 9, 8)
    stim.strip(start + slice_len - 1, 1, 20, 8)
    stim.strip(start + slice_len, 1, 21, 8)

    # The phase puts V at start - 1 + L, so the old epoch's last tick lies on
    # the late edge of the window
    target = start - 1 + 4095
    sent = stim.slot(target - 15)
    stim.validate(sent, phase=target - sent)

    back_at = start + 7500
    tick = stim.write(start + 6500, MODE, 0)
    stim.switch(tick, (back_at - timeline) & 0xFFFF)
    stim.traffic(end, back_at + 300, 0.02, 0.004)
    return 20000


def scenario_triggerless_switch(stim):
    return triggerless_first(stim, False)


def scenario_triggerless_ts_reset(stim):
    return triggerless_first(stim, True)


# A reset in the middle of traffic, with events on two lanes, service frames
# running, a register read on its way and an epoch switch accepted but not
# yet due. In the first cycle after the release a pixel and a strip are
# accepted, one more of each is stamped, and the line starts the earliest
# lock, so the first register read is decoded 76 ticks after the release.
def scenario_reset_traffic(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 600), (WINDOW, 300), (LANES, 1)])
    stim.switch(tick, 1500)
    stim.write(1700, SVC_INTERVAL, 700)

    # The old bank is released about 5,500 ticks after the switch
    reset_at = 9000
    tick = stim.write(7600, WINDOW, 100)
    stim.switch(tick, reset_at + 400)
    stim.traffic(1000, reset_at + 6000, 0.02, 0.004)
    stim.validations(1600, reset_at - 200, 250)
    stim.read(reset_at - 40, ID)

    release = stim.reset(reset_at, 3)
    stim.tag = 0
    quiet(stim, reset_at - 300, release + 100, pixels=(40, 41), strips=(3, 4))
    stim.pixel(release - 2, 40, 7, 0)
    stim.strip(release - 2, 3, 17, 0)
    stim.pixel(release, 41, 8, 6)
    stim.strip(release, 4, 18, 6)

    tick = early_lock(stim, release)
    for addr in (STATUS, ID, LATENCY, LANES + ACTIVE):
        tick = stim.read(tick, addr)

    # The first-cycle hits have T = 0 and the reset latency of 4,095
    stim.validations(tick, release + 3900, 300)
    tick = stim.validate(release + 4100)
    stim.validations(tick, release + 6000, 300)
    return 20000


# Timestamp resets in the middle of traffic with accesses on the first tick
# of the new timeline: a pixel and a strip stamped there and on the tick
# before, one of each accepted there, the frame after the TS_RESET frame
# reading STATUS, and a VALIDATE whose window reaches back across the
# restart. A switch right after the restart is refused, because the shadow
# is locked.
def scenario_ts_reset_edge(stim):
    latency, window = 200, 600
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, latency), (WINDOW, window)])
    stim.switch(tick, 1200)
    stim.traffic(1300, 20000, 0.01, 0.002)

    tick = 1400
    for reset_near in (8000, 15000):
        while tick < reset_near - 400:
            tick = stim.any_validate(tick + stim.rng.randrange(200, 450))
        frames = [validate_frame(stim.tag % 64, 1, 7), opcode_frame(OP_TS_RESET),
                  opcode_frame(OP_READ, STATUS), validate_frame((stim.tag + 1) % 64, 0, 2),
                  opcode_frame(OP_READ, LATENCY + ACTIVE), opcode_frame(OP_SWITCH),
                  opcode_frame(OP_DATA, 0), opcode_frame(OP_DATA, 0x80)]
        tick = stim.command(tick, frames)
        sent = tick - FRAME * len(frames)
        stim.tag += 2
        first = sent + 2 * FRAME - 1 + TS_RESET_DELAY

        quiet(stim, first - 400, first + 400, pixels=(10, 11, 12), strips=(2, 3, 4))
        stim.pixel(first, 10, 20, 10)
        stim.pixel(first + 1, 10, 21, 10)
        stim.pixel(first - 1, 11, 22, 10)
        stim.pixel(first - 12, 12, 23, 10)
        stim.strip(first, 2, 5, 10)
        stim.strip(first - 1, 3, 6, 10)
        stim.strip(first - 12, 4, 7, 10)

        # Window from -500 to 100 in the new timeline
        tick = stim.validate(first + latency + 100)
    while tick < 19500:
        tick = stim.any_validate(tick + stim.rng.randrange(200, 450))
    return 10000


# A service frame that reports the late-hit sum one cycle before, in the
# cycle of, and after a MON_DATA_LO read, and in the middle of and in the
# cycle of the MON_DATA_HI read that follows. Each round floods more than
# 2^16 late hits, waits for them to settle, lets nine frames take the
# rotation to the global group, and then places the global frame's build
# by the length of the SVC_INTERVAL that makes it due. The read pair after
# the frame returns what was counted since the clear.
def scenario_mon_service_clear(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)
    tick = stim.write(tick, MON_SEL, GLOBAL | 3)

    # Global frame built `offset` cycles after the request of the LO read
    # reaches the configuration unit, with the HI read one frame later
    groups = -(-(stim.num_dc + stim.num_sg) // 8)
    for offset in (-1, 0, 1, 8, 16):
        start = stim.slot(tick)
        flood_late_hits(stim, start, start + 2200)
        stim.write(start, SVC_INTERVAL, 600)
        stim.write(start + 600 * groups + 50, SVC_INTERVAL, 0)

        # Both requests reach the configuration unit five ticks after their
        # last bit, and the frame is built one cycle after it falls due
        write_at = stim.slot(start + 600 * groups + 350, 3)
        low_at = write_at + 13 * FRAME
        interval = (low_at + FRAME - 1) - (write_at + 3 * FRAME - 1) + offset - 1
        stim.write(write_at, SVC_INTERVAL, interval)
        tick = stim.read(low_at, MON_DATA_LO)
        tick = stim.read(tick, MON_DATA_HI)
        tick = stim.write(tick, SVC_INTERVAL, 0)
        tick = stim.read(tick, MON_DATA_LO)
        tick = stim.read(tick, MON_DATA_HI) + 200
    return 20000


# Late hits on every double column every other cycle, offered 400 ticks
# after their stamp against a D_fe of 320, with acceptances from start on
def flood_late_hits(stim, start, end, columns=None):
    offer = 4 + 2 + 400
    for dc in range(columns or stim.num_dc):
        for index, hit in enumerate(range(start - offer + dc % 2, end - offer, 2)):
            stim.pixel(hit, dc, index % 256, 4, 400)


# Bursts of eight VALIDATE pairs with the same V at a stalled two-lane output.
# Each pair claims the same 30 hits of double column 5, so its readout queue
# fills while the builder waits for the lanes, and every match vector must
# still turn into its event. A burst takes about 8,000 cycles to drain, and
# the next one waits for that, because hits held by queued matches would
# otherwise overflow the column.
def scenario_pairs(stim):
    stim.settings.append('lanes_stall 100')
    tick = stim.sync(0)
    tick = stim.writes(tick, [(COMP_FOCAL, FRAME), (WINDOW, 1000), (LANES, 1)])
    stim.switch(tick, 800)

    full_dc = 5 % stim.num_dc
    others = [dc for dc in range(stim.num_dc) if dc != full_dc]
    for burst in range(4):
        base = 2000 + 20000 * burst
        for index in range(30):
            stim.pixel(base + 15 * index, full_dc, 7 * index, stim.rng.randint(4, 30))
        for dc in others:
            if stim.rng.random() < 0.1:
                stim.pixel(base + stim.rng.randrange(600), dc, stim.rng.randrange(256), 10)
        for group in range(min(2, stim.num_sg)):
            stim.strip(base + stim.rng.randrange(600), group, stim.rng.randrange(32), 10)

        # Eight pairs: gamma, then focal one frame later with the same phase
        tick = base + 4600
        for _ in range(8):
            phase = stim.rng.randrange(16)
            tick = stim.validate(tick, source=0, phase=phase)
            tick = stim.validate(tick, source=1, phase=phase)
    return 20000


# A service frame that falls due while a run of sixteen 240-hit events
# leaves on one lane must go out once SVC_MAX_DEFER has passed, ahead of the
# remaining events. A counter read in the middle of the run only adds up
# when that frame has arrived first.
def scenario_defer(stim):
    stim.settings.append('reg_track 1')
    stim.write(1000, SVC_MAX_DEFER, 1000)
    first = defer_run(stim, 21000)
    due = first + 6000
    stim.write(due - 20000 - 3 * FRAME, SVC_INTERVAL, 20000)

    # The run lasts about 46,000 cycles
    stim.read_counter(due + 12000, 3 << 2)
    tick = stim.write(first + 52000, SVC_INTERVAL, 0)
    tick += 25000
    for dc in range(min(8, stim.num_dc)):
        tick = stim.read_counter(tick, dc << 2)
    for counter in (0, 1):
        tick = stim.read_counter(tick, GLOBAL | counter)
    return 30000


# Service frames that fall due while the previous frame is still leaving.
# Hits on every source and late hits keep every group's counters moving,
# and group frames of 19 words on one lane take longer than the interval,
# so each frame must be built as soon as the last word of the one before it
# has been accepted, and must carry only the counts up to then.
def scenario_svc_overlap(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 100), (WINDOW, 50)])
    stim.switch(tick, 1000)

    start = 2000
    phase = 9000
    end = start + 3 * phase
    for dc in range(stim.num_dc):
        for index, hit in enumerate(range(start + dc % 40, end, 40)):
            stim.pixel(hit, dc, (7 * index + dc) % 256, 8)
    for group in range(stim.num_sg):
        for index, hit in enumerate(range(start + 3 * group, end, 40)):
            stim.strip(hit, group, (5 * index + group) % 32, 6)
    for hit in range(start + 21, end, 50):
        stim.pixel(hit, 0, 255, 4, 400)

    for index, interval in enumerate((100, 150, 230)):
        at = start + phase * index + 200
        stim.write(at, SVC_INTERVAL, interval)
        stim.write(at + phase - 1200, SVC_INTERVAL, 0)
    return 20000


# Sixteen VALIDATEs that claim the same 240 hits, one frame apart, so a
# run of sixteen events leaves on one lane. Returns the tick of the first
# VALIDATE.
def defer_run(stim, base):
    tick = stim.sync(0)
    tick = stim.write(tick, WINDOW, 1023)
    stim.switch(tick, 700)
    for dc in range(min(8, stim.num_dc)):
        for index in range(30):
            stim.pixel(base + 20 * index + dc, dc, 8 * index + dc, 6)
    first = base + 4095 + 650
    tick = first
    for index in range(16):
        tick = stim.validate(tick, source=index & 1)
    return first


# With SVC_MAX_DEFER at 0xFFFF a frame is never overdue, while its wait
# count stops at 0xFFFF. Stalled strobes stretch the run of sixteen events
# past 2^16 cycles, with the frame falling due early in the run. Every slot
# is ready by then, so the frame must leave behind all sixteen events.
def scenario_defer_never(stim):
    stim.settings.append('reg_track 1')
    stim.settings.append('lanes_stall 200')
    stim.settings.append('svc_after_events 16')
    stim.write(1000, SVC_MAX_DEFER, 0xFFFF)
    first = defer_run(stim, 21000)
    due = first + 3000
    stim.write(due - 2000 - 3 * FRAME, SVC_INTERVAL, 2000)
    stim.write(due + 500, SVC_INTERVAL, 0)

    # The run lasts about 120,000 cycles
    tick = first + 140000
    for dc in range(min(8, stim.num_dc)):
        tick = stim.read_counter(tick, dc << 2)
    return 30000


# With SVC_MAX_DEFER at 0 a frame that falls due inside an event is overdue
# before the event ends, so it must go out at that event's end, ahead of
# the next one. Frames fall due every 3,001 cycles during the run.
def scenario_defer_zero(stim):
    stim.settings.append('reg_track 1')
    stim.write(1000, SVC_MAX_DEFER, 0)
    first = defer_run(stim, 21000)
    stim.write(first + 1500 - 3001 - 3 * FRAME, SVC_INTERVAL, 3001)
    tick = stim.write(first + 45000, SVC_INTERVAL, 0)
    tick += 8000
    for dc in range(min(8, stim.num_dc)):
        tick = stim.read_counter(tick, dc << 2)
    return 30000

# SVC_INTERVAL changed from one nonzero value to another, which keeps the
# count of due times: shorter, longer, shorter once the new interval has
# already passed since the last due time (due in the next cycle), longer,
# and shorter once passed again. Late hits fill a global counter some
# hundred cycles before the global frame after each change, and a
# MON_DATA_LO read of it meets the frame in its build cycle (a frame built
# early has cleared what the read expects) or one cycle after it (a frame
# built late still holds it). The hits stop well before the read, because
# the model counts late hits a few cycles ahead of the block.
def scenario_svc_interval(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)
    tick = stim.write(tick, MON_SEL, GLOBAL | 3)
    rotation = -(-(stim.num_dc + stim.num_sg) // 8) + 1
    dues = []
    state = {'last': 0, 'interval': 0}

    # Cycle in which a command whose last frame ends at `end` is carried out
    def carried(end):
        return end - 1 + DECODE_DELAY

    # The old interval holds through the write's own cycle
    def set_interval(start, interval):
        n = carried(stim.write(start, SVC_INTERVAL, interval))
        while state['interval'] and state['last'] + state['interval'] <= n:
            state['last'] += state['interval']
            dues.append(state['last'])
        if not state['interval']:
            state['last'] = n
        elif interval and state['last'] + interval <= n:
            state['last'] = n + 1 - interval
        state['interval'] = interval
        return n

    # Due times up to the frame before the next global frame
    def to_global_frame():
        while len(dues) % rotation != rotation - 1:
            state['last'] += state['interval']
            dues.append(state['last'])

    def pin(read_start, n):
        if carried(stim.read(read_start, MON_DATA_LO)) != n:
            raise ValueError('no free frame for a read in cycle %d' % n)
        flood_late_hits(stim, n - 1400, n - 400, columns=8)

    # Change `delay` cycles after a due time, with the next frame built
    # `offset` cycles before a read near `read_after` cycles after it
    def change(delay, read_after, offset):
        last = dues[-1]
        read_start = stim.slot(last + read_after)
        build = carried(read_start + FRAME) - offset
        frames = len(dues)
        set_interval(last + delay, build - 1 - last)
        if len(dues) != frames:
            raise ValueError('interval change after a due time')
        pin(read_start, build + offset)
        state['last'] = build - 1
        dues.append(build - 1)

    # Shorter once the new interval has passed, so the next frame falls due
    # at n + 1. The global frame is then due at n + 1 + (rotation - 1) *
    # interval, and the interval puts its build cycle on the read grid,
    # which is the write's.
    def at_once(delay, offset):
        start = stim.slot(dues[-1] + delay)
        interval = next(i for i in range(300, 316)
                        if (2 + (rotation - 1) * i + offset) % FRAME == 0)
        n = set_interval(start, interval)
        if state['last'] + interval != n + 1 or len(dues) % rotation:
            raise ValueError('interval change before the new interval had passed')
        to_global_frame()
        build = state['last'] + interval + 1
        pin(build + offset - DECODE_DELAY + 1 - FRAME, build + offset)
        state['last'] = build - 1
        dues.append(build - 1)

    set_interval(tick + 100, 700)
    to_global_frame()
    change(150, 450, 0)
    to_global_frame()
    change(200, 900, 1)
    at_once(560, 0)
    to_global_frame()
    change(100, 500, 1)
    at_once(380, 1)
    stim.write(dues[-1] + 200, SVC_INTERVAL, 0)
    return 20000


# Slips of 1 to 15 bits, dropped and repeated, while the host idles with
# SYNC and IDLE frames. The decoder must lose lock and find the frames again
# by itself. VALIDATEs sent while it hunts are lost and come back as a run
# in front of the next decoded one.
def scenario_slip(stim):
    tick = stim.sync(0)
    tick = stim.validate(tick + 300)

    # IDLE and SYNC with the wrong payload are bad opcodes
    tick = stim.command(tick, [opcode_frame(OP_IDLE, 0x00), opcode_frame(OP_SYNC, 0xB5)])

    for size in range(1, 16):
        for repeat in (False, True):
            tick = slip_while_idle(stim, tick, size, repeat)
            for _ in range(stim.rng.randrange(3)):
                tick = stim.validate(tick)
            tick = idle_mix(stim, tick, 24)
            for _ in range(2):
                tick = stim.validate(tick, phase=stim.rng.randrange(16))
    stim.traffic(500, tick, 0.005, 0.001)
    tick += 6000
    for counter in (0, 2, 6, 7, 9):
        tick = stim.read_counter(tick, GLOBAL | counter)
    return 20000


def idle_mix(stim, tick, count):
    for _ in range(count):
        stim.frame(tick, stim.rng.choice((SYNC, IDLE)))
        tick += FRAME
    return tick


# Idle frames with size bits dropped or repeated at a random point, written
# bit by bit, then the frame grid moves by the slip
def slip_while_idle(stim, tick, size, repeat):
    frames = [stim.rng.choice((SYNC, IDLE)) for _ in range(10)]
    sent = [value >> (FRAME - 1 - i) & 1 for value in frames for i in range(FRAME)]
    cut = FRAME * 2 + stim.rng.randrange(FRAME)
    if repeat:
        line = sent[:cut] + sent[cut - size:cut] + sent[cut:]
    else:
        line = sent[:cut] + sent[cut + size:]
    for offset, bit in enumerate(line):
        stim.records.append((tick + offset, 'B %d %d' % (tick + offset, bit)))
    tick += len(line)
    stim.end = max(stim.end, tick)
    stim.origin = tick
    return tick


# Counter reads while the late-hit sum grows by one for every double column
# every other cycle, so its low half carries between the two reads of a pair.
# The flood pauses around every MON_DATA_LO read, so the value read does not
# depend on how many cycles a late hit takes to reach its counter.
def scenario_mon_snapshot(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)

    # No snapshot yet, so the high half reads zero
    tick = stim.read(tick, MON_DATA_HI)
    tick = stim.write(tick, MON_SEL, GLOBAL | 3)

    rate = stim.num_dc // 2
    carry_gap = -(-0x10000 // rate) + 200
    start = tick + 200
    end = start + 2 * carry_gap + 3000
    lows = []

    def read_low(at):
        after = stim.read(at, MON_DATA_LO)
        lows.append(after - FRAME)
        return after

    # Pairs read back to back, pairs with more than 2^16 counts between the
    # halves and other reads in between, and a MON_SEL write between the
    # halves
    tick = start + 600
    for _ in range(6):
        tick = read_low(tick)
        tick = stim.read(tick, MON_DATA_HI)
        tick += FRAME * stim.rng.randrange(1, 8)
    for _ in range(2):
        low = read_low(tick)
        tick = stim.read(tick + carry_gap, MON_DATA_HI)
        stim.read(low + 600, ID)
        stim.read(low + 1200, MON_DATA_HI)
        tick = read_low(tick)
    tick = read_low(tick)
    tick = stim.write(tick, MON_SEL, GLOBAL | 0)
    tick = stim.read(tick, MON_DATA_HI)
    tick = read_low(tick)
    tick = stim.read(tick, MON_DATA_HI)
    tick = stim.write(tick, MON_SEL, GLOBAL | 3)
    tick = stim.read(tick, MON_DATA_HI)
    tick = read_low(end + 1000)
    stim.read(tick, MON_DATA_HI)

    # Late hits, offered 400 ticks after their stamp against a D_fe of 320
    offer = 4 + 2 + 400
    for dc in range(stim.num_dc):
        for index, hit in enumerate(range(start + dc % 2, end, 2)):
            if any(low - 16 <= hit + offer <= low + 48 for low in lows):
                continue
            stim.pixel(hit, dc, index % 256, 4, 400)
    return 10000

# Compensation writes up and down while VALIDATEs flow. Around each write a
# VALIDATE goes in the frame before it and one right after it, with hits on
# both inclusive window edges and one tick outside them. After a raise the
# next VALIDATE reaches back past the point that the old compensation let
# the horizon expire, and before a drop the last VALIDATE with the old value
# is still on its way to the table.
def scenario_compensation(stim):
    latency, window = 4095, 332
    tick = stim.sync(0)
    stim.traffic(1000, 62000, 0.01, 0.002)
    comp = [0, 0]
    hit = [0]

    def edge_hits(v):
        start = v - latency - window
        for offset in (-1, 0, window, window + 1):
            dc, addr = hit[0] % stim.num_dc, 128 + hit[0] // stim.num_dc % 128
            stim.pixel(start + offset, dc, addr, 10)
            hit[0] += 1
        stim.strip(start, hit[0] % stim.num_sg, 5, 12)
        stim.strip(start + window, hit[0] % stim.num_sg, 25, 12)

    def validate(at, source):
        phase = stim.rng.randrange(16)
        frame = stim.validate(at, source, phase) - FRAME
        edge_hits(frame + phase - comp[source])
        return frame + FRAME

    steps = [
        [(COMP_GAMMA, 800)],
        [(COMP_FOCAL, 1023)],
        [(COMP_GAMMA, 100)],
        [(COMP_FOCAL, 0)],
        [(COMP_GAMMA, 0), (COMP_FOCAL, 600)],
        [(COMP_FOCAL, 40), (COMP_GAMMA, 1000)],
        [(COMP_GAMMA, 0)],
    ]
    tick = 7000
    for writes in steps:
        for addr, value in writes:
            source = 1 if addr == COMP_FOCAL else 0
            tick = validate(tick, source)
            tick = stim.write(tick, addr, value)
            comp[source] = value
            tick = validate(tick, source)
            tick = validate(tick, 1 - source)
        stim.validations(tick, tick + 7000, 1500, source=stim.rng.randrange(2))
        tick += 7000
    return 20000


# One event past the 255-hit cap, then the counters of every source. Each
# source stays below its buffer depth, so the 8 + 2 build truncates too.
def capped_event(stim, pixel_rows, pixel_step, strip_rows, strip_step):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 400), (WINDOW, 1000)])
    stim.switch(tick, 1500)

    for i in range(pixel_rows):
        for dc in range(stim.num_dc):
            stim.pixel(2000 + pixel_step * i + dc % 16, dc, (7 * i + dc) % 256, 10)
    for i in range(strip_rows):
        for group in range(stim.num_sg):
            stim.strip(2005 + strip_step * i + group, group, 5 * i % 32, 10)
    tick = stim.validate(3360)

    tick = 10000
    for source in stim.sources():
        for counter in (0, 1, 3):
            tick = stim.read_counter(tick, source << 2 | counter)
    return 20000


# Strips 60 ticks apart keep fewer than eight clusters open
def scenario_truncation(stim):
    return capped_event(stim, 30, 30, 15, 60)


# Strips 30 ticks apart, so a strip group holds more than eight open clusters
def scenario_open_clusters(stim):
    return capped_event(stim, 28, 32, 30, 30)


# Validated mode into an off epoch and back. The off bank also masks pixel 32
# of double column 5 and uses two lanes. VALIDATEs after the first switch
# claim only the old validated epoch, with windows on both edges of its last
# tick and one wholly inside the off epoch, until the old bank is released.
# After that they are refused with the no-epoch reason. Around each switch,
# hits stamped on the last old tick and the first new tick, one accepted
# D_fe late and one a tick later, and old-index hits offered after the
# release are placed on quiet sources. Leaving the off epoch, its horizon
# follows the current tick, so only the D_fe wait holds the bank: a hit
# accepted D_fe late is still stored, and a switch, a write and a STATUS read
# land before the wait has passed.
def scenario_mode_off(stim):
    stim.settings.append('reg_track 1')
    edge_pixels = (3, 4, 6, 7, 8)
    edge_strips = (1, 2, 3)
    comp_focal = 16

    # VALIDATE placed so that V lands on a given tick
    def validate_at(v, source=0):
        comp = comp_focal if source else 0
        sent = stim.slot(v + comp - 15)
        phase = v + comp - sent
        if not 0 <= phase < 16:
            raise ValueError('no free frame for a VALIDATE at %d' % v)
        return stim.validate(sent, source, phase)

    # Epoch 1 is off, from 8,000 on
    off_at = 8000
    tick = stim.sync(0)
    tick = stim.writes(tick, [(COMP_FOCAL, comp_focal), (MODE, 3), (LANES, 1),
                              (MASK_ADDR, 5 << 8 | 2), (MASK_DATA, 1)])
    stim.switch(tick, off_at)
    back_at = 18000
    stim.traffic(500, back_at + 5000, 0.02, 0.004)
    for at in (off_at, back_at):
        quiet(stim, at - 500, at + 1200, pixels=edge_pixels, strips=edge_strips)

    # Last old tick and first new tick, and hits accepted D_fe late and one
    # tick later, on the quiet sources
    def switch_edge_hits(at, pixel, strip):
        stim.pixel(at - 1, 3, pixel, 10)
        stim.pixel(at, 4, pixel + 1, 10)
        stim.pixel(at - 1, 6, pixel + 2, 10, 308)
        stim.pixel(at - 1, 7, pixel + 3, 10, 309)
        stim.strip(at - 1, 1, strip, 8)
        stim.strip(at, 1, strip + 1, 8)
        stim.strip(at - 1, 3, 7, 10, 308)

    # Last tick of epoch 0 and first of the off epoch
    switch_edge_hits(off_at, 40, 10)

    # Epoch 0 is released at about 13,500, and these arrive after it
    stim.pixel(off_at - 2, 8, 44, 10, 7000)
    stim.strip(off_at - 2, 2, 12, 8, 7000)

    # Epoch 0 windows: open across the switch, then on the late edge, the
    # early edge and past the old epoch's end (L 4,095, W 332)
    stim.validations(4400, 11900, 300)
    validate_at(off_at - 1 + 4095)
    validate_at(off_at - 1 + 4095 + 332)
    validate_at(off_at + 40 + 4095 + 332)

    # Locked while epoch 0 is live
    stim.read(off_at + 1000, STATUS)
    stim.write(off_at + 1100, WINDOW, 100)
    stim.switch(off_at + 1300, back_at + 2000)
    stim.read(off_at + 7000, STATUS)

    # Off epoch alone: late, masked and stored hits, and no-epoch refusals
    stim.pixel(14000, 9, 50, 10, 400)
    stim.pixel(14500, 5, 32, 10)
    stim.pixel(14600, 5, 33, 10)
    stim.validations(15100, 15900, 250)

    # Back to validated mode at L 600, W 200 on one lane
    tick = stim.writes(16000, [(MODE, 0), (LANES, 0), (LATENCY, 600), (WINDOW, 200)])
    stim.switch(tick, back_at)

    # Last off tick and first tick of epoch 2, with off-index hits after the release
    switch_edge_hits(back_at, 60, 20)
    stim.pixel(back_at - 3, 8, 64, 10, 1000)
    stim.strip(back_at - 3, 2, 22, 8, 1000)

    # The off epoch is released at about 18,335. A switch and a write reach
    # the units before that, and STATUS is read on either side of it.
    tick = stim.switch(back_at + 160, back_at + 5000)
    stim.write(tick, WINDOW, 100)
    stim.read(back_at + 272, STATUS)
    stim.read(back_at + 400, STATUS)

    # Epoch 2 windows: late edge on its first tick, one that ends on the
    # last off tick, and the early edge on the last off tick
    validate_at(back_at + 600)
    validate_at(back_at + 599, source=1)
    validate_at(back_at + 799)
    stim.validations(back_at + 900, back_at + 5000, 300)

    # The lock is clear again
    tick = stim.write(back_at + 1500, WINDOW, 250)
    for addr in (WINDOW, WINDOW + ACTIVE, MODE + ACTIVE, LANES + ACTIVE):
        tick = stim.read(tick, addr)
    tick = back_at + 6000
    for mon_sel in (GLOBAL | 3, GLOBAL | 4, GLOBAL | 5, GLOBAL | 10, GLOBAL | 11, 4 << 2 | 2):
        tick = stim.read_counter(tick, mon_sel)
    return 20000


# Every global counter select, with a bad opcode and a CRC error to count
def scenario_counter_select(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)
    stim.traffic(500, 12000, 0.02, 0.004)
    stim.validations(500, 12000, 700)
    stim.command(3000, [opcode_frame(OP_REJECT, 0x80)])
    stim.command(5000, [SYNC ^ 0x0010])
    tick = 16000
    for counter in range(16):
        tick = stim.read_counter(tick, GLOBAL | counter)
    return 20000



# STATUS and the bank registers read in the ticks around a switch, the middle
# read in tick X - 1, where the register map gives the state of tick X. Every
# bank register gets a switch of its own that changes its field, so the two
# banks differ there. The epochs from 8,000 on are off or self-validating at
# short latency and D_fe, so each old bank is released within 300 ticks.
def scenario_status_edge(stim):
    tick = stim.sync(0)
    stim.switch(tick, 1621)
    for at in (1584, 1600, 1616):
        stim.read(at, STATUS)
    stim.read(1632, LATENCY)

    # Epoch 0 is released at about 7,100 and epoch 1 at about 13,500
    tick = stim.writes(7500, [(MODE, 3), (DFE, 40), (LATENCY, 100), (WINDOW, 50)])
    stim.switch(tick, 8000)

    first = {LATENCY: 100, WINDOW: 50, MODE: 3, LANES: 0, DFE: 40,
             SLICE_LEN: 512, SELF_DELAY: 4200, SELF_HOLDOFF: 64}
    other = {LATENCY: 200, WINDOW: 60, MODE: 2, LANES: 1, DFE: 60,
             SLICE_LEN: 300, SELF_DELAY: 100, SELF_HOLDOFF: 10}
    active = dict(first)
    start = 14000
    for step in range(16):
        field = LATENCY + step % 8
        register = field + (ACTIVE if step >= 8 else 0)
        value = other[field] if active[field] == first[field] else first[field]
        stim.write(start, field, value)
        frame = stim.slot(start + 200, 3)
        switch_at = frame + FRAME + 21
        stim.switch(start + 64, switch_at)
        for index in range(3):
            stim.read(frame + FRAME * index, register)
        active[field] = value
        start += 800
    return 3000

SCENARIOS = {
    'tmr': scenario_tmr,
    'monitor': scenario_monitor,
    'registers': scenario_registers,
    'lanes': scenario_lanes,
    'cmd_errors': scenario_cmd_errors,
    'hang': scenario_hang,
    'order': scenario_order,
    'noepoch': scenario_noepoch,
    'runs': scenario_runs,
    'runs_three': scenario_runs_three,
    'runs_slices': scenario_runs_slices,
    'ts_reset': scenario_ts_reset,
    'triggerless_switch': scenario_triggerless_switch,
    'triggerless_ts_reset': scenario_triggerless_ts_reset,
    'reset_traffic': scenario_reset_traffic,
    'ts_reset_edge': scenario_ts_reset_edge,
    'mon_service_clear': scenario_mon_service_clear,
    'pairs': scenario_pairs,
    'defer': scenario_defer,
    'svc_overlap': scenario_svc_overlap,
    'defer_never': scenario_defer_never,
    'defer_zero': scenario_defer_zero,
    'svc_interval': scenario_svc_interval,
    'slip': scenario_slip,
    'mon_snapshot': scenario_mon_snapshot,
    'compensation': scenario_compensation,
    'truncation': scenario_truncation,
    'open_clusters': scenario_open_clusters,
    'mode_off': scenario_mode_off,
    'counter_select': scenario_counter_select,
    'status_edge': scenario_status_edge,
}


# Scenarios kept in modules of their own (mel_stim_<topic>.py), each with a
# table named SCENARIOS or ending in _SCENARIOS. A module without one fails.
def load_scenario_modules():
    folder = os.path.dirname(os.path.abspath(__file__))
    for path in sorted(glob.glob(os.path.join(folder, 'mel_stim_*.py'))):
        name = os.path.splitext(os.path.basename(path))[0]
        module = importlib.import_module(name)
        tables = [value for key, value in vars(module).items()
                  if key.endswith('SCENARIOS') and isinstance(value, dict)]
        if not tables:
            raise ImportError('%s has no scenario table' % name)
        for table in tables:
            SCENARIOS.update(table)


def main():
    load_scenario_modules()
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


# 250 hits in 100 ticks, 25 on each of ten double columns
def backlog_burst(stim, start):
    for dc in [(7 * i) % stim.num_dc for i in range(10)]:
        for index in range(25):
            stim.pixel(start + 4 * index + dc % 4, dc, 10 * index + dc % 10,
                       stim.rng.randint(5, 40))


# Epoch switches and a timestamp reset while one lane is far behind. Twelve
# VALIDATEs claim the same 250 old-epoch hits (25 in each of ten double
# columns), so the lane needs about 3,000 cycles per event. A switch and a
# timestamp reset placed after the old bank's own bounds but while those
# events still wait are refused, because no source can queue the 300 hit
# copies that would let the later slots be broadcast early. Once the events
# are out, the next request is accepted.
def scenario_release_backlog(stim):
    def claims(start, count=12):
        tick = start
        for _ in range(count):
            tick = stim.validate(tick)
        return tick

    tick = stim.sync(0)
    tick = stim.write(tick, LATENCY, 1000)
    tick = stim.write(tick, WINDOW, 400)
    stim.switch(tick, 1200)

    # Epoch 0 at latency 4,095 and window 332: hits at 1,000 to 1,100 are
    # claimed by V from 5,195 to 5,427
    backlog_burst(stim, 1000)
    claims(5200)
    stim.switch(7500, 8000)
    stim.command(8500, [opcode_frame(OP_TS_RESET)])
    stim.read(9000, STATUS)

    # The last event leaves at about 42,000. Then a timestamp reset ends
    # epoch 1 (latency 1,000 and window 400), and twelve VALIDATEs after it
    # claim the epoch's last hits.
    backlog_burst(stim, 46000)
    reset_at = stim.command(46300, [opcode_frame(OP_TS_RESET)]) - FRAME
    new_origin = reset_at + 8
    claims(47120)
    stim.read(49000, STATUS)
    stim.switch(49500, 50500 - new_origin)
    stim.read(50000, STATUS)

    # Every request after the backlog is accepted again
    tick = stim.switch(88000, 89000 - new_origin)
    stim.read(tick + 100, STATUS)
    return 20000


SCENARIOS['release_backlog'] = scenario_release_backlog


# Six register reads while three 250-hit events leave on one lane. The framer
# takes replies only between events, so the first four fill the response
# queue and the fifth and sixth are dropped. The dropped MON_DATA_LO read
# still takes its snapshot, which the MON_DATA_HI read after the events
# returns.
def scenario_reply_queue_full(stim):
    stim.sync(0)

    # Epoch 0 at latency 4,095 and window 332
    backlog_burst(stim, 1000)
    tick = 5200
    for _ in range(3):
        tick = stim.validate(tick)

    # Reads behind the events
    stim.write(9300, MON_SEL, GLOBAL | 0)
    tick = 9500
    for addr in (ID, STATUS, MON_DATA_LO, ID, MON_DATA_LO, STATUS):
        tick = stim.read(tick, addr)

    # Snapshot of the dropped read, then a new selection
    tick = stim.write(16000, MON_SEL, 1 << 2)
    stim.read(tick, MON_DATA_HI)
    stim.read(tick + 100, MON_DATA_LO)
    return 20000


# Self-validation across switches that mask and unmask strip 5 of group 0.
# The strip OR of pin tick t is masked by the bank of the epoch current at t,
# while mode, SELF_DELAY and SELF_HOLDOFF come from the epoch current at
# t + 3, so a prompt 3 ticks or 1 tick before a switch is masked by the old
# bank and, when taken, delayed by the new one.
def scenario_self_mask_switch(stim):
    group_word = 64 << 8
    strip_5 = 1 << 5
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 2), (LATENCY, 100), (WINDOW, 50), (SELF_DELAY, 125),
                              (SELF_HOLDOFF, 10), (MASK_ADDR, group_word), (MASK_DATA, strip_5)])
    stim.switch(tick, 1200)
    stim.strip(3000, 0, 5, 20)
    stim.strip(3500, 0, 6, 20)

    # Unmasked from 9,000, first prompt at pin tick 8,997
    tick = stim.writes(7800, [(MASK_ADDR, group_word), (MASK_DATA, 0), (SELF_DELAY, 130)])
    stim.switch(tick, 9000)
    stim.strip(8996, 0, 5, 20)
    stim.strip(9200, 0, 5, 20)

    # Masked again from 12,000, first prompt at pin tick 11,999
    tick = stim.writes(10500, [(MASK_ADDR, group_word), (MASK_DATA, strip_5), (SELF_DELAY, 125)])
    stim.switch(tick, 12000)
    stim.strip(11998, 0, 5, 20)
    stim.strip(12300, 0, 5, 20)
    stim.strip(12600, 0, 6, 20)
    return 5000


SCENARIOS['reply_queue_full'] = scenario_reply_queue_full
SCENARIOS['self_mask_switch'] = scenario_self_mask_switch


# Requests near a release. Epoch 0 (latency 4,095, window 332) ends at the
# switch to X = 1,200, so its own bounds allow the release from tick 6,691.
# Forty old-epoch pixels stamped in the last ten ticks before X are claimed
# by a focal-plane VALIDATE with the largest compensation, framed at 6,624,
# which is complete when it is placed. The request reaches the
# reconfiguration unit about 80 ticks after the release is allowed and
# several hundred ticks before the event's trailer has left the lane, so the
# block may take or refuse it. The outcome shows on time_bus, and STATUS,
# counter 10 and the headers after it must follow.
def release_gap_setup(stim):
    tick = stim.sync(0)
    tick = stim.write(tick, COMP_FOCAL, 1023)
    stim.switch(tick, 1200)
    for index in range(40):
        stim.pixel(1190 + index % 10, index, 3 * index, stim.rng.randint(5, 40))

    # Surely refused, because the old bank's bounds have not passed
    stim.switch(3000, 3500)
    stim.validate(6624, source=1)


# Hits after the request, and a VALIDATE that claims them under the epoch
# that time_bus shows
def release_gap_after(stim, start):
    stim.read(start + 1500, STATUS)
    for index in range(8):
        stim.pixel(start + 100 + 7 * index, 2 * index, index, 20)
    stim.validate(start + 4300)
    stim.read(start + 4600, STATUS)


def scenario_release_gap(stim):
    release_gap_setup(stim)
    stim.switch(6720, 7000)
    release_gap_after(stim, 7000)
    return 6000


def scenario_release_gap_ts_reset(stim):
    release_gap_setup(stim)
    stim.command(6720, [opcode_frame(OP_TS_RESET)])
    release_gap_after(stim, 7000)
    return 6000


# The same request under an output backlog. Six VALIDATEs claim 250
# old-epoch hits, so one lane with stalled strobes needs about 3,500
# cycles per event and the last trailer leaves near 26,000. The switch
# reaches the reconfiguration unit at about 7,010, after every claiming
# slot is complete. STATUS is read only after the backlog, because while it
# drains the old bank may be released at any time after a refusal.
def scenario_release_gap_backlog(stim):
    stim.settings.append('lanes_stall 40')
    tick = stim.sync(0)
    stim.switch(tick, 1200)
    backlog_burst(stim, 1000)
    tick = 5200
    for _ in range(6):
        tick = stim.validate(tick)
    stim.switch(6950, 7300)
    release_gap_after(stim, 30000)
    return 8000


# Old-epoch hits accepted in the ticks around a release that the ports fix.
# Epoch 1 is off with D_fe 40, so after the switch at X = 8,011 its bank is
# released once D_fe + M_IN ticks have passed since X - 1, at 8,067 by the
# model's count. Eleven pixels stamped on X - 1 are accepted one per tick
# from 8,061 to 8,071 on their own double columns. Each is late while its
# epoch is live and a no-epoch discard from the release on, and global
# counters 3 and 5 are read once they have settled.
def scenario_release_edge(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 3), (DFE, 40)])
    stim.switch(tick, 1000)
    stim.switch(7000, 8011)
    for index in range(11):
        tot = 5
        stim.pixel(8010, 10 + index, index, tot, 8061 + index - 8010 - tot - 2)
    tick = stim.read_counter(9000, GLOBAL | 3)
    stim.read_counter(tick, GLOBAL | 5)
    return 3000


SCENARIOS['release_edge'] = scenario_release_edge
SCENARIOS['release_gap'] = scenario_release_gap
SCENARIOS['release_gap_ts_reset'] = scenario_release_gap_ts_reset
SCENARIOS['release_gap_backlog'] = scenario_release_gap_backlog


# VALIDATEs whose old-epoch window lies wholly after the old epoch's last
# tick while that epoch is still live. The chip claims that window like any
# other, so the slot is complete only at V - L + D_fe + M_IN of the old
# epoch, almost 600 ticks after the new epoch's window alone would allow.
# Service frames run back to back on four lanes, and the chip may send them
# until then.
#
# Epoch 1 has L 0, W 100 and epoch 2 L 600, W 200, both with D_fe 320.
# Epoch 3 has L 0, W 100, D_fe 600 and epoch 4 L 400, W 100, D_fe 320.
# Epochs 1 and 3 stay live for at least 1,156 ticks after their last tick,
# and every late VALIDATE below is complete before that.
def scenario_window_past_end(stim):
    stim.settings.append('reg_track 1')
    switches = (1000, 9000, 12000, 16000)
    banks = ([(LATENCY, 0), (WINDOW, 100), (LANES, 3)],
             [(LATENCY, 600), (WINDOW, 200)],
             [(LATENCY, 0), (WINDOW, 100), (DFE, 600)],
             [(LATENCY, 400), (DFE, 320)])
    writes_at = (None, 7700, 11400, 15100)

    tick = stim.sync(0)
    for at, bank, write_at in zip(switches, banks, writes_at):
        tick = stim.writes(tick if write_at is None else write_at, bank)
        stim.switch(tick, at)

    # Background VALIDATEs stop well before each raising switch, and tags
    # go out in line order
    stim.traffic(1500, 17400, 0.02, 0.004)
    background = ((2000, 8500), (10300, 15500))
    late = ((9000, (9360, 9712)), (16000, (16160, 16480)))
    for (start, end), (at, ticks) in zip(background, late):
        stim.validations(start, end, 500)

        # Hits of both epochs, one VALIDATE whose old window straddles the
        # switch, then the late ones. The new-epoch window of the second
        # late VALIDATE holds the new-epoch hits.
        for index in range(8):
            stim.pixel(at - 60 + 7 * index, 3 * index, index, 20)
            stim.pixel(at + 11 * index, 3 * index + 1, index, 20)
        stim.strip(at - 30, 1, 7, 15)
        stim.strip(at + 40, 2, 12, 15)
        stim.validate(at + 8)
        for v in ticks:
            stim.validate(v)

    # Frames back to back around both switches
    stim.write(8000, SVC_INTERVAL, 50)
    stim.write(10500, SVC_INTERVAL, 0)
    stim.write(15300, SVC_INTERVAL, 50)
    stim.write(17400, SVC_INTERVAL, 0)
    return 8000


SCENARIOS['window_past_end'] = scenario_window_past_end


# Requests in the ticks around a release that the ports fix. Each round ends
# the current epoch with a timestamp reset, and that epoch's own bound gives
# its release tick r: the D_fe + M_IN wait in mode off, the validated
# horizon bound at latency 0 or the self-validation bound at latency 300.
# Its D_fe or window puts one probe exactly on r + offset: a STATUS read, a
# shadow write, a switch or a timestamp reset. No validation claims the old
# epoch, so nothing else holds the release. Two old-index pixels stamped on
# the epoch's last tick are accepted on r - 1 and r.
def scenario_release_lock_edge(stim):
    # Ticks from the first frame of a command to the units, and to the first
    # tick after a timestamp reset
    one_frame, three_frames, reset_first = 20, 52, 23

    # Bank of the epoch to release, so that r + offset lands on the frame grid
    def bank(kind, offset):
        if kind == 'off':
            return [(MODE, 3), (LATENCY, 0), (WINDOW, 0), (DFE, 45 - offset)], 61 - offset
        if kind == 'validated':
            return [(MODE, 0), (LATENCY, 0), (WINDOW, 5 - offset), (DFE, 40)], 1069 - offset
        return [(MODE, 2), (LATENCY, 292), (WINDOW, 8 - offset), (DFE, 40)], 317 - offset

    def exact_slot(n, delay):
        start = n - delay
        if stim.slot(start) != start:
            raise ValueError('probe at %d is off the frame grid' % n)
        return start

    probes = [(kind, what, offset)
              for kind in ('off', 'validated', 'self')
              for what, offset in (('status', -1), ('status', 0), ('status', 1), ('status', 2),
                                   ('write', 0), ('write', 1), ('switch', 0), ('switch', 1),
                                   ('reset', 0), ('reset', 1))]

    tick = stim.sync(0)
    writes, bound = bank(*probes[0][::2])
    tick = stim.writes(tick, writes)
    start = stim.command(tick, [opcode_frame(OP_TS_RESET)]) - FRAME + reset_first
    clear = start + 4095 + 332 + 1056 + 2

    for index, (kind, what, offset) in enumerate(probes):
        if index + 1 < len(probes):
            writes, next_bound = bank(*probes[index + 1][::2])
            tick = stim.writes(clear + 8, writes)
        else:
            next_bound, tick = bound, clear + 8

        # The epoch with this probe's bank ends, and the next bank starts
        start = stim.command(tick, [opcode_frame(OP_TS_RESET)]) - FRAME + reset_first
        release = start + bound
        at = release + offset
        for dc, accepted in ((index % 4, release - 1), (4 + index % 4, release)):
            stim.pixel(start - 1, dc % stim.num_dc, index, 5, accepted - start - 6)

        if what == 'status':
            stim.read(exact_slot(at, one_frame), STATUS)
            clear = release + 2
        elif what == 'write':
            stim.write(exact_slot(at, three_frames), WINDOW, 0x100 + index)
            stim.read(release + 40, WINDOW)
            clear = release + 60
        elif what == 'switch':
            begins = at + 70
            stim.switch(exact_slot(at, three_frames), (begins - start) & 0xFFFF)
            clear = begins + next_bound + 2
        else:
            stim.command(exact_slot(at, one_frame), [opcode_frame(OP_TS_RESET)])
            clear = at + 3 + next_bound + 2
        stim.read(clear + 4, STATUS)
        bound = next_bound
    return 5000


SCENARIOS['release_lock_edge'] = scenario_release_lock_edge


# A switch between two triggerless epochs on different lane counts. Epoch 1
# has 1,024-tick slices, D_fe 1,023 and two lanes, epoch 2 has 256-tick
# slices, D_fe 40 and four lanes. The old epoch's slices are placed up to
# 1,040 ticks after their end, so after the switch they interleave with the
# new epoch's slices and the lane count goes back and forth with them. One
# old slice is placed on the same tick as the first new one and must go
# first, and the old epoch's last slice is cut short at the switch. VALIDATEs
# while no epoch is validated become run words, which change no lanes.
def scenario_slices_lane_flip(stim):
    first_at = 1000
    old_len, new_len = 1024, 256

    # The old slice that ends 728 ticks before the switch is placed with the
    # new epoch's first slice, 312 ticks after the switch
    switch_at = first_at + 6 * old_len - 1 + 728
    back_at = switch_at + 4000

    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 1), (SLICE_LEN, old_len), (DFE, 1023), (LANES, 1)])
    stim.switch(tick, first_at)

    # Epoch 0 (L 4,095, W 332) is released at about 6,483
    tick = stim.writes(6560, [(SLICE_LEN, new_len), (DFE, 40), (LANES, 3)])
    stim.switch(tick, switch_at)

    # Back to validated mode on one lane once epoch 1 is gone
    tick = stim.writes(switch_at + 2000, [(MODE, 0), (LANES, 0), (LATENCY, 600), (WINDOW, 200),
                                          (DFE, 320)])
    stim.switch(tick, back_at)

    stim.traffic(first_at + 200, back_at + 1500, 0.02, 0.004)

    # Both sides of the switch and of slice boundaries, on quiet sources
    tied_end = switch_at - 729
    edges = (tied_end, tied_end + 1, switch_at - 1, switch_at, switch_at + new_len - 1,
             switch_at + new_len)
    quiet(stim, tied_end - 1100, switch_at + new_len + 1100, pixels=(1, 2), strips=(1,))
    for index, hit in enumerate(edges):
        stim.pixel(hit, 1 + index % 2, 10 + index, 8)
        stim.strip(hit, 1, 3 * index, 6)

    # Old-epoch hits accepted D_fe late, after the switch
    stim.pixel(switch_at - 1, 2, 40, 8, 1023 - 8 - 2)
    stim.strip(switch_at - 1, 1, 30, 6, 1023 - 6 - 2)

    # Refused VALIDATEs around the switch, one tag lost on the line
    refused_lost_refused(stim, switch_at + 100)
    stim.validate(switch_at + 900)

    # Validated events after the switch back
    stim.validations(back_at + 700, back_at + 1400, 200)
    return 10000


SCENARIOS['slices_lane_flip'] = scenario_slices_lane_flip


# Runs whose tags cross the wrap from 63 to 0, at lane changes. After a
# switch to four lanes at latency 0 and D_fe 1,023, the first VALIDATE
# carries tag 40, so tags 0 to 39 leave as a lost run on the one lane in
# use, and its event then brings in the four lanes. Fifteen more VALIDATEs
# fill the table with windows that overlap by five ticks, and tags 56 to 63
# and 0 to 3 are refused or lost into one run of the youngest slot. After a
# switch back to one lane, a VALIDATE reports 62 lost tags from 4 across the
# wrap to 1, ahead of the event that changes the lanes.
def scenario_runs_tag_wrap(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 0), (WINDOW, 20), (DFE, 1023), (LANES, 3)])
    stim.switch(tick, 800)
    stim.traffic(600, 10600, 0.01, 0.002)

    # Sixteen slots, each hit on the edge of two windows
    stim.tag = 40
    tick = 960
    for index in range(16):
        stim.pixel(tick - 2, index % stim.num_dc, 100 + index, 6)
        tick = stim.validate(tick, source=0)

    # Refused, one lost on the line, refused
    for _ in range(8):
        tick = stim.validate(tick, source=1)
    refused_lost_refused(stim, tick)
    stim.validate(tick + 3 * FRAME)

    # Epoch 0 (L 4,095, W 332) is released at about 6,283
    tick = stim.writes(6400, [(LANES, 0), (LATENCY, 600), (WINDOW, 200), (DFE, 320)])
    stim.switch(tick, 7500)

    # Epoch 1 is released at about 8,580. A VALIDATE before that would claim
    # an epoch-1 window that completes only after the release.
    stim.tag += 62
    tick = stim.validate(8800, source=1)
    stim.validations(tick + 200, 10600, 300)
    return 10000


SCENARIOS['runs_tag_wrap'] = scenario_runs_tag_wrap


# Strict slot order across kinds. After a switch from validated mode to
# self-validation at SELF_DELAY 1,500 and latency 300, a strip pulse gives a
# slot whose window completes about 1,530 ticks later. The VALIDATEs that
# follow claim only the old validated epoch at latency 4,095 and are complete
# at once, yet each must wait behind the self-validations placed before it.
# Neither kind claims hits of the other's epoch.
def scenario_order_self_validate(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 2), (LATENCY, 300), (WINDOW, 100), (SELF_DELAY, 1500),
                              (SELF_HOLDOFF, 200)])
    stim.switch(tick, 1500)
    stim.traffic(400, 9000, 0.02, 0.0)

    # Strip pulses at a 350-tick pitch
    for index, pulse in enumerate(range(1600, 8000, 350)):
        stim.strip(pulse, index % stim.num_sg, index % 32, 12)

    # VALIDATEs between the pulses while epoch 0 is live. They stop about
    # 1,400 ticks before its release, which comes at about 6,983.
    tick = 4700
    while tick < 5600:
        tick = stim.any_validate(tick + stim.rng.randrange(40, 120))
    return 10000


SCENARIOS['order_self_validate'] = scenario_order_self_validate


# Strip pulses on every tick across a timestamp reset between two
# self-validation epochs. A pulse at pin tick t is decided by the epoch
# current at t + 3, so a pulse on the old epoch's last tick already takes
# the new delay, hold-off and timeline, while the old hold-off still runs
# on. Every taken pulse claims both epochs, the old one with windows that
# straddle the restart. Before that, a timestamp reset that arrives while a
# switch is pending is refused, and the switch still takes place at its tick.
def scenario_self_pulses_ts_reset(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 2), (LATENCY, 300), (WINDOW, 100), (DFE, 100),
                              (SELF_DELAY, 350), (SELF_HOLDOFF, 3)])
    tick = stim.switch(tick, 1000)
    tick = stim.command(tick + FRAME, [opcode_frame(OP_TS_RESET)])
    stim.read(tick, STATUS)
    stim.read(1100, STATUS)

    # Epoch 0 (L 4,095, W 332) is released at about 6,483
    tick = stim.writes(6600, [(LATENCY, 150), (WINDOW, 80), (DFE, 60), (SELF_DELAY, 200),
                              (SELF_HOLDOFF, 0), (LANES, 1)])
    first = stim.command(tick, [opcode_frame(OP_TS_RESET)]) - FRAME + 23
    stim.traffic(1200, first + 3000, 0.02, 0.002)
    quiet(stim, first - 1200, first + 400, strips=range(stim.num_sg))
    for index, pulse in enumerate(range(first - 10, first + 5)):
        stim.strip(pulse, index % stim.num_sg, index, 10)

    # The old epoch is held by the slots that claim it until their trailers
    # leave, at about first + 700, and the read comes well after that
    stim.read(first + 2000, STATUS)
    return 10000


SCENARIOS['self_pulses_ts_reset'] = scenario_self_pulses_ts_reset

# Switch whose X lies `lead` ticks after the tick in which the command
# reaches the reconfiguration unit. Returns X on the tick count.
def switch_lead(stim, tick, lead, base=0):
    start = stim.slot(tick, 3)
    at = start + 3 * FRAME - 1 + DECODE_DELAY + lead
    stim.switch(start, (at - base) & 0xFFFF)
    return at


# VALIDATE framed so that V lands on a given tick of the count
def validate_on(stim, v, source=0):
    sent = stim.slot(v - 15)
    if not 0 <= v - sent < 16:
        raise ValueError('no free frame for a VALIDATE at %d' % v)
    return stim.validate(sent, source, v - sent)


# Off epochs with D_fe 0, which the D_fe + M_IN wait alone releases 16
# ticks after X. Returns a tick about 1,500 ticks after the release of
# epoch 0 (L 4,095, W 332).
def off_epochs(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 3), (DFE, 0)])
    x = switch_lead(stim, tick, 300)
    return x + 7000


# Switch to the next off epoch with one STATUS read in the locked frame
# before X and one that reaches the configuration unit `after` ticks past
# X. Returns X and the first free tick, which is past the lock.
def off_switch(stim, tick, after, base=0):
    start = stim.slot(tick, 9)
    x = switch_lead(stim, start, 96 - after, base)
    stim.read(start + 3 * FRAME, STATUS)
    return x, stim.read(start + 8 * FRAME, STATUS)


# STATUS read from X + 10 to X + 25 around the release of an off epoch,
# which comes at X + 16. Bit 3 must drop for reads from X + 15 on and stay
# low, and bit 2 must clear for reads from X + 17 on.
def scenario_release_status(stim):
    tick = off_epochs(stim)
    for after in range(10, 26):
        _, tick = off_switch(stim, tick, after)
    stim.traffic(500, tick, 0.004, 0.001)
    return 10000


# More than 256 epochs, so the epoch number in STATUS and in the headers
# wraps. Each switch has a STATUS read in the locked frame before X and one
# well past the release. Epochs 255 and 256 are validated, and a VALIDATE
# in epoch 256 claims hits of both, so its header carries epoch number 0
# and its hits both indices. Epoch 128 starts with a timestamp reset.
def scenario_epoch_wrap(stim):
    tick = off_epochs(stim)
    stim.traffic(500, 46000, 0.004, 0.001)
    base = 0
    for epoch in range(2, 263):
        if epoch == 128:
            start = stim.slot(tick)
            stim.command(start, [opcode_frame(OP_TS_RESET)])
            base = start + FRAME - 1 + TS_RESET_DELAY
            stim.read(start + FRAME, STATUS)
            tick = stim.read(start + 2 * FRAME, STATUS)
            continue

        # Validated pair across the wrap
        if epoch == 255:
            tick = stim.writes(tick, [(MODE, 0), (LATENCY, 200), (WINDOW, 300), (DFE, 100)])
        elif epoch == 256:
            tick = stim.writes(tick, [(LATENCY, 300), (WINDOW, 200)])
        elif epoch == 257:
            tick = stim.writes(tick, [(MODE, 3), (DFE, 0)])
        x, tick = off_switch(stim, tick, 24, base)

        if epoch == 255:
            for index in range(6):
                stim.pixel(x + 120 + 40 * index, index, 10 + index, 12)
            stim.strip(x + 200, 0, 4, 10)
            validate_on(stim, x + 700)
            tick = x + 800
        elif epoch == 256:
            for index in range(8):
                stim.pixel(x - 80 + 10 * index, index, 40 + index, 12)
                stim.pixel(x + 10 * index, index, 60 + index, 12)
            stim.strip(x - 30, 1, 9, 10)
            stim.strip(x + 30, 1, 10, 10)
            validate_on(stim, x + 400)
            validate_on(stim, x + 520, source=1)

            # Epoch 255 is released about 1,560 ticks after X
            stim.read(x + 3000, STATUS)
            tick = x + 3200
        elif epoch == 257:
            tick = x + 3000
    return 20000


# Service frames every 350 cycles on stalled lanes while every epoch
# changes the lane count and SVC_MAX_DEFER moves between 0, small values
# and 0xFFFF. From the second switch on, eight VALIDATEs straddle X and
# claim the same 40 old-epoch hits, so a backlog of events on both lane
# counts holds the frames back, and the lanes change in the middle of it.
# The third boundary is a timestamp reset. STATUS and ID reads go in while
# the shadow is locked and once the old epoch is gone.
def scenario_svc_lanes(stim):
    stim.settings.append('reg_track 1')
    stim.settings.append('lanes_stall 24')
    stim.settings.append('lane_skew 7')
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 600), (WINDOW, 200), (SVC_MAX_DEFER, 300)])
    stim.write(tick, SVC_INTERVAL, 350)

    counts = [4, 1, 3, 2, 4, 1]
    defers = [0, 0xFFFF, 40, 0, 1000, 150]
    base = 0
    x = 3000
    quiet_from = 500
    for index, lanes in enumerate(counts):
        tick = stim.write(x - 1500, LANES, lanes - 1)
        if index == 2:
            start = stim.slot(x - 23)
            stim.command(start, [opcode_frame(OP_TS_RESET)])
            base = start + FRAME - 1 + TS_RESET_DELAY
            x = base
        else:
            stim.switch(tick, (x - base) & 0xFFFF)
        stim.read(x - 400 if index != 2 else x + 40, STATUS)

        # Backlog across the switch, VALIDATEs in tag order
        if index:
            for hit in range(40):
                stim.pixel(x - 900 + 10 * hit, hit % stim.num_dc, 100 + hit,
                           stim.rng.randint(4, 20))
            stim.validations(quiet_from, x - 300, 300)
            tick = stim.slot(x - 64)
            for _ in range(8):
                tick = stim.validate(tick, source=stim.rng.randrange(2))
            quiet_from = tick + 300

        # Epochs with L 600 and W 200 are released about 1,860 ticks after X
        stim.write(x + 2500, SVC_MAX_DEFER, defers[index])
        stim.read(x + 3300, STATUS)
        stim.read(x + 3400, ID)
        x += 9000 if index == 0 else 5000

    stim.traffic(500, x - 4000, 0.01, 0.003)
    stim.validations(quiet_from, x - 4000, 300)
    stim.write(x - 3000, SVC_INTERVAL, 0)
    return 20000


# Switch leads on both edges of the accepted range, from 63 to 32,768
# ticks, and STATUS after every refusal, after a switch cut short by a
# read, and after a lock loss. The last switch takes 32,767 ticks to come,
# and a timestamp reset on the way is refused.
def scenario_switch_lead(stim):
    tick = off_epochs(stim)
    stim.traffic(500, 44000, 0.004, 0.001)

    for lead in (63, 32768, 65535, 65536):
        switch_lead(stim, tick, lead)
        tick = stim.read(tick, STATUS)
    tick = stim.read_counter(tick, GLOBAL | 10)

    # A read cuts the switch short and is still carried out
    tick = stim.command(tick, [opcode_frame(OP_SWITCH), opcode_frame(OP_DATA, 0x40),
                               opcode_frame(OP_READ, STATUS)])
    tick = stim.read_counter(tick, GLOBAL | 8)

    # Four CRC errors lose lock, SYNC frames bring it back
    tick = stim.command(tick, [0xFFFF] * 4)
    tick = stim.sync(tick + 3 * FRAME)
    tick = stim.read(tick, STATUS)
    tick = stim.read_counter(tick, GLOBAL | 9)

    # Shortest lead, then the longest once the lock is clear
    _, tick = off_switch(stim, tick, 24)
    start = stim.slot(tick, 3)
    x = switch_lead(stim, start, 32767)
    tick = stim.read(start + 3 * FRAME, STATUS)
    tick = stim.command(tick + 2000, [opcode_frame(OP_TS_RESET)])
    tick = stim.read(tick, STATUS)
    stim.read(x - 40, STATUS)
    tick = stim.read(x + 40, STATUS)
    stim.read_counter(tick, GLOBAL | 10)
    return 10000


# Accesses that must change nothing: writes to read-only and unmapped
# addresses, writes to MON_DATA between a LO and a HI read, and mask and
# counter accesses to source numbers that this build does not have. A
# decoder that took the source number modulo the sources present would
# reach double column 0 and strip group 64 instead, so their mask words,
# hits and counters are checked as well.
def scenario_ignored_accesses(stim):
    tick = stim.sync(0)
    missing_dc = stim.num_dc if stim.num_dc < 64 else 72
    missing_sg = 64 + stim.num_sg if stim.num_sg < 8 else 72
    alias_dc = missing_dc % stim.num_dc
    alias_sg = 64 + (missing_sg - 64) % stim.num_sg

    # Read-only and unmapped writes, then reads of the same addresses
    tick = stim.write(tick, MON_SEL, GLOBAL | 11)
    tick = stim.read(tick, MON_DATA_LO)
    for addr in (MON_DATA_LO, MON_DATA_HI, ID, STATUS, LATENCY + ACTIVE, 0x0E, 0x0F, 0x21, 0xFF):
        tick = stim.write(tick, addr, 0xFFFF)
    for addr in (MON_DATA_HI, MON_DATA_LO, MON_DATA_HI, ID, STATUS, LATENCY + ACTIVE, 0x0E, 0x0F,
                 0x21, 0xFF):
        tick = stim.read(tick, addr)

    # Mask words of the missing sources, and the same words of their aliases
    for source in (missing_dc, missing_sg):
        tick = stim.writes(tick, [(MASK_ADDR, source << 8 | 1), (MASK_DATA, 0xFFFF)])
        for bank in (0x80, 0):
            tick = stim.write(tick, MASK_ADDR, source << 8 | bank | 1)
            tick = stim.read(tick, MASK_DATA)
    for source in (alias_dc, alias_sg):
        for bank in (0x80, 0):
            tick = stim.write(tick, MASK_ADDR, source << 8 | bank | 1)
            tick = stim.read(tick, MASK_DATA)
    tick = stim.read_counter(tick, GLOBAL | 11)

    # Hits of the alias words in the next epoch, which a wrong mask would drop
    tick = stim.writes(tick, [(LATENCY, 300), (WINDOW, 300)])
    x = switch_lead(stim, tick, 200)
    for index in range(16):
        stim.pixel(x + 100 + 9 * index, alias_dc, 16 + index, 10)
    stim.strip(x + 150, alias_sg - 64, 16, 10)
    stim.strip(x + 220, alias_sg - 64, 30, 10)
    tick = validate_on(stim, x + 600)

    # Counters of the missing sources read zero
    tick += 2000
    for source in (missing_dc, missing_sg):
        for counter in range(4):
            tick = stim.read_counter(tick, source << 2 | counter)
    tick = stim.read_counter(tick, alias_dc << 2)
    stim.read_counter(tick, alias_sg << 2)
    return 10000


SCENARIOS['switch_lead'] = scenario_switch_lead
SCENARIOS['ignored_accesses'] = scenario_ignored_accesses
SCENARIOS['epoch_wrap'] = scenario_epoch_wrap
SCENARIOS['release_status'] = scenario_release_status
SCENARIOS['svc_lanes'] = scenario_svc_lanes

# VALIDATEs whose old-epoch window lies wholly after the end of an epoch
# with L 0, W 20 and D_fe 1,023. The new epoch is validated with L 50 and
# W 60, so both claim new-epoch hits. Epoch 1 is released by its own bounds
# at X + L + W + 1,064 = 8,584, before either old window would be complete
# (V + D_fe + M_IN), and the release drops those claims, so each event goes
# once its new-epoch window is complete: at the release for V = 7,600 and
# at 8,178 for V = 7,892.
def scenario_old_claim_released(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 0), (WINDOW, 20), (DFE, 1023)])
    stim.switch(tick, 1000)

    # Epoch 0 is released at about 6,500
    tick = stim.writes(6700, [(LATENCY, 50), (WINDOW, 60), (DFE, 320)])
    stim.switch(tick, 7500)

    # Old-epoch hits before X, one VALIDATE that claims them, new-epoch
    # hits after X
    for index in range(8):
        stim.pixel(7470 + 3 * index, index % stim.num_dc, 20 + index, 10)
        stim.pixel(7505 + 5 * index, (index + 3) % stim.num_dc, 60 + index, 10)
    stim.strip(7512, 0, 4, 12)
    stim.strip(7530, stim.num_sg - 1, 9, 12)
    stim.validate(7488, phase=7)

    # Old windows [7,580, 7,600] and [7,872, 7,892]
    stim.validate(7600)
    stim.validate(7888, phase=4)
    stim.read(9200, STATUS)
    return 4000


SCENARIOS['old_claim_released'] = scenario_old_claim_released


# Requests inside the release gap on the 8 + 2 build. Epoch 0 (L 4,095,
# W 332) ends at the switch to X = 1,201, so its own bounds allow the
# release from tick 6,692. Without a backlog, forty old-epoch pixels
# stamped in the last ten ticks before X are claimed by a focal-plane
# VALIDATE with compensation 1,023 framed at 6,624, whose event leaves the
# one lane around 7,200. With a backlog, six VALIDATEs claim 240 old-epoch
# pixels while the strobes stall, and the last trailer leaves near 28,000.
# Each request below reaches its unit about 100 ticks into the gap, and
# the ports show its outcome: time_bus, a reply, the stream or a counter.
GAP_X = 1201
GAP_REQUEST = 6800
GAP_AFTER = (7800, 32000)


def gap_setup(stim, backlog, bank=()):
    tick = stim.sync(0)
    tick = stim.write(tick, COMP_FOCAL, 1023)
    tick = stim.writes(tick, [(LATENCY, 1000), (WINDOW, 300)] + list(bank))
    stim.switch(tick, GAP_X)
    if backlog:
        stim.settings.append('lanes_stall 40')
    gap_hold(stim, backlog)
    return GAP_AFTER[backlog]


# Old-epoch hits and the validations that hold the gap: one 40-hit event, or
# six 240-hit events behind it as a backlog
def gap_hold(stim, backlog):
    if backlog:
        for dc in range(stim.num_dc):
            for index in range(30):
                stim.pixel(1000 + 3 * index + dc % 3, dc, 8 * index + dc % 8, stim.rng.randint(5, 40))
        tick = 5200
        for _ in range(6):
            tick = stim.validate(tick)
    else:
        for index in range(40):
            stim.pixel(1190 + index % 10, index % stim.num_dc, 3 * index, stim.rng.randint(5, 40))
        stim.validate(6624, source=1)


# Service frames while a switch waits for its tick, then new-epoch hits and
# a VALIDATE that the epoch on time_bus judges
def gap_check_after(stim, after, epoch_hits=True):
    stim.read(after, STATUS)
    if epoch_hits:
        for index in range(8):
            stim.pixel(after + 100 + 7 * index, index % stim.num_dc, 100 + index, 20)
        stim.validate(after + 1300)
    stim.read(after + 1600, STATUS)


def scenario_gap_switch(stim, backlog=0):
    after = gap_setup(stim, backlog)
    stim.write(GAP_REQUEST - 600, SVC_INTERVAL, 100)
    stim.switch(GAP_REQUEST - 52, GAP_REQUEST + 1500)
    stim.write(GAP_REQUEST + 1700, SVC_INTERVAL, 0)
    gap_check_after(stim, after)
    return 6000


def scenario_gap_ts_reset(stim, backlog=0):
    after = gap_setup(stim, backlog)
    stim.command(GAP_REQUEST - 20, [opcode_frame(OP_TS_RESET)])
    gap_check_after(stim, after)
    return 6000


# A WINDOW write in the gap, read back once the gap has closed, with
# counter 11, and then judged by the next epoch: hits 50 and 250 ticks
# before the late edge of a VALIDATE's window fall inside it only when
# the window is 300 wide
def gap_write_judged(stim, after):
    stim.read(after, WINDOW)
    stim.read_counter(after + 100, GLOBAL | 11)
    x = after + 600
    stim.switch(after + 300, x)
    t = x + 200
    stim.pixel(t, 1, 7, 10)
    stim.pixel(t - 50, 2, 8, 10)
    stim.pixel(t - 250, 3, 9, 10)
    stim.strip(t - 250, 0, 3, 10)
    stim.validate(t + 1000)
    stim.read(t + 1400, STATUS)


def scenario_gap_window_write(stim, backlog=0):
    after = gap_setup(stim, backlog)
    stim.write(GAP_REQUEST - 52, WINDOW, 100)
    gap_write_judged(stim, after)
    return 6000


# MASK_ADDR before the gap, a MASK_DATA write of pixel 5 of double column 2
# inside it, the readback of the shadow bank after the gap, and a hit on
# that pixel in the next epoch, which is masked only when the write was
# carried out
def scenario_gap_mask_write(stim, backlog=0):
    after = gap_setup(stim, backlog)
    stim.write(GAP_REQUEST - 300, MASK_ADDR, 2 << 8)
    stim.write(GAP_REQUEST - 52, MASK_DATA, 1 << 5)
    stim.write(after, MASK_ADDR, 2 << 8)
    stim.read(after + 60, MASK_DATA)
    stim.read_counter(after + 100, GLOBAL | 11)
    x = after + 600
    stim.switch(after + 300, x)
    stim.pixel(x + 100, 2, 5, 10)
    stim.pixel(x + 110, 2, 6, 10)
    stim.validate(x + 1300)
    stim.read_counter(x + 1600, GLOBAL | 4)
    return 6000


# The next epoch is off, so a VALIDATE placed in the gap claims the old
# epoch alone. It gets an empty event while the old epoch is held and a
# no-epoch run once it is released. One VALIDATE before the gap surely gets
# an event and one after it surely a run.
def scenario_gap_validate_old_only(stim, backlog=0):
    after = gap_setup(stim, backlog, [(MODE, 3)])
    stim.validate(6400)
    stim.validate(GAP_REQUEST - 26, phase=3)
    stim.validate(after + 200)
    stim.read(after + 400, STATUS)
    return 6000


# STATUS, LATENCY (0x10) and MASK_DATA of the old index read in the gap.
# The old epoch's LATENCY is 4,095 and the active one 1,000, and the old
# mask word of double column 3 is clear while the active one masks pixel 9.
def scenario_gap_status_read(stim, backlog=0):
    after = gap_setup(stim, backlog, [(MASK_ADDR, 3 << 8), (MASK_DATA, 1 << 9)])
    stim.read(GAP_REQUEST - 20, STATUS)
    stim.read(GAP_REQUEST + 12, LATENCY)
    stim.read(GAP_REQUEST + 44, MASK_DATA)
    stim.read(GAP_REQUEST + 76, STATUS)
    stim.read(after, STATUS)
    stim.read(after + 40, LATENCY)
    stim.read(after + 80, MASK_DATA)
    return 6000


# A switch that reaches the reconfiguration unit in tick 6,692, the last
# tick before the gap opens, so it is refused, and a STATUS read before it
def scenario_gap_request_before(stim):
    gap_setup(stim, 0)
    stim.read(6592, STATUS)
    stim.switch(6640, 7000)
    gap_check_after(stim, 7800)
    return 6000


# A switch, a WINDOW write and a STATUS read after the last trailer has
# left, which the lock alone decides: the write is carried out and the
# switch is taken at 9,000
def scenario_gap_request_after(stim):
    after = gap_setup(stim, 0)
    stim.read(after, STATUS)
    stim.write(after + 100, WINDOW, 100)
    stim.read(after + 200, WINDOW)
    stim.switch(after + 300, 9000)
    gap_check_after(stim, 9100)
    return 6000


SCENARIOS['gap_request_before'] = scenario_gap_request_before
SCENARIOS['gap_request_after'] = scenario_gap_request_after

for kind in ('switch', 'ts_reset', 'window_write', 'mask_write', 'validate_old_only', 'status_read'):
    function = globals()['scenario_gap_' + kind]
    SCENARIOS['gap_' + kind] = function
    SCENARIOS['gap_' + kind + '_backlog'] = (lambda f: lambda stim: f(stim, 1))(function)


# A self-validation slot whose claim of the old epoch is dropped by the
# release. Epoch 1 (self-validation, L 1,000, W 100, D_fe 320) ends at the
# switch to X = 8,000, and epoch 2 (L 4,000, SELF_DELAY 4,100) takes the
# strip OR at 8,100. It claims epoch 1 over 11,100 to 11,200 and epoch 2
# over 8,100 to 8,200. Epoch 1 is released at r = 8,000 + 1,108 + 9 = 9,117,
# so its claim is dropped from 9,121 and the slot is complete then with the
# epoch-2 hits alone. Epoch 3 (validated, L 500, W 100) takes index 1 back at
# 9,600, and its hits stamped from 11,100 to 11,200 go only to the two
# VALIDATEs that claim them.
def scenario_self_claim_released(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 2), (LATENCY, 1000), (WINDOW, 100), (SELF_HOLDOFF, 1023)])
    stim.switch(tick, 1000)

    # Epoch 0 (L 4,095, W 332) is released at 6,491
    tick = stim.writes(6600, [(LATENCY, 4000), (SELF_DELAY, 4100)])
    stim.switch(tick, 8000)

    # Strip OR on pin tick 8,100, epoch-2 hits in and next to its window.
    # The hold-off of 1,023 ignores the prompts of the later strips.
    stim.strip(8099, 1, 20, 10)
    for dc, t in ((0, 8099), (1, 8100), (2, 8150), (3, 8200), (4, 8201)):
        stim.pixel(t, dc, 10 + dc, 12)
    stim.strip(8160, 0, 5, 15)
    stim.strip(8160, 0, 6, 9)
    stim.read(9200, STATUS)

    tick = stim.writes(9240, [(MODE, 0), (LATENCY, 500)])
    stim.switch(tick, 9600)

    # Epoch-3 hits where the dropped claim's window lies, and VALIDATEs with
    # windows [11,050, 11,150] and [11,100, 11,200]
    for dc, t in ((0, 11099), (1, 11100), (2, 11130), (3, 11150), (5, 11200), (6, 11201)):
        stim.pixel(t, dc, 30 + dc, 14)
    stim.strip(11150, 0, 3, 11)
    stim.strip(11150, 0, 4, 17)
    stim.strip(11190, 1, 28, 8)
    validate_on(stim, 11650)
    validate_on(stim, 11700, source=1)
    stim.read(14000, STATUS)
    return 4000


SCENARIOS['self_claim_released'] = scenario_self_claim_released

# VALIDATEs placed from r - 1 to r + 2 around a release that the bound fixes
# exactly, while the old epoch is the only one in validated mode. One placed
# up to r + 1 still claims it and gets an empty event, and one placed from
# r + 2 on finds no validated epoch and becomes a no-epoch run. Each round
# switches from an off epoch to a validated one (L 0, W 5, D_fe 40) and back,
# so r = X + 1,069, and a VALIDATE is placed 25 ticks after its first bit.
def scenario_validate_release_edge(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 3), (LATENCY, 0), (WINDOW, 5), (DFE, 40)])
    stim.switch(tick, 1000)

    # Epoch 0 (L 4,095, W 332) is released at 6,491
    start = 6600
    for offset in (-1, 0, 1, 2):
        tick = stim.write(start, MODE, 0)
        validated = stim.slot(tick, 3) + 3 * FRAME + DECODE_DELAY + MIN_SWITCH_LEAD + 20
        stim.switch(tick, validated)
        tick = stim.write(validated + 80, MODE, 3)
        earliest = stim.slot(tick, 3) + 3 * FRAME + DECODE_DELAY + MIN_SWITCH_LEAD + 20
        sent = stim.slot(earliest + 1069 + offset - 25)
        release = sent + 25 - offset
        stim.switch(tick, release - 1069)
        stim.validate(sent)
        start = release + 100
    return 3000


SCENARIOS['validate_release_edge'] = scenario_validate_release_edge


# Second-level reject
# The epoch after reset has latency 4,095 and window 332, so a VALIDATE
# framed at s with phase 0 claims the hits stamped from s - 4,427 to
# s - 4,095 and is complete when it is placed, at s + 25. A REJECT framed at
# s is applied at s + 22. A slot held for H ticks is therefore ready at
# s + 25 + H, and a REJECT applied before that is taken.
RESET_LATENCY, RESET_WINDOW = 4095, 332
PLACE_DELAY = FRAME - 1 + 8 + 2
APPLY_DELAY = FRAME - 1 + 7


# Pixels in the window of a VALIDATE framed at `sent` with phase 0
def window_pixels(stim, sent, columns, per_column, first=20, last=300):
    start = sent - RESET_LATENCY - RESET_WINDOW
    step = (last - first) // max(per_column - 1, 1)
    for dc in columns:
        for index in range(per_column):
            stim.pixel(start + first + step * index + dc % 4, dc % stim.num_dc,
                       (37 * index + 11 * dc) % 256, 8)


# VALIDATE at the first free frame from tick, with pixels in its window.
# Returns the frame tick and the tag.
def validate_with_hits(stim, tick, columns=(0, 1), per_column=2, source=0):
    sent = stim.slot(tick)
    window_pixels(stim, sent, columns, per_column)
    tag = stim.tag % 64
    stim.validate(sent, source)
    return sent, tag


# Drives four VALIDATEs under a 1,998-tick hold, each rejected from one
# frame after it up to the tick before its ready tick, one more rejected
# twice while an older held slot keeps it from starting, and kept
# VALIDATEs between them, with service frames running. Checks that every
# REJECT is taken and counted (twice for the doubled one), that each
# rejected slot gives one rejected Run word in place of its event, that the
# kept events leave whole behind the hold and that the hits of the skipped
# slots expire.
def scenario_reject_in_hold(stim):
    stim.settings.append('reg_track 1')
    hold = 1998
    tick = stim.sync(0)
    tick = stim.writes(tick, [(L2_HOLD, hold), (SVC_INTERVAL, 700)])
    stim.read(tick, L2_HOLD)

    # The REJECT 125 frames on is applied at s + 2,022, one tick before
    # the slot is ready
    start = 5000
    for index, frames in enumerate((1, 20, 80, 125)):
        sent, tag = validate_with_hits(stim, start, columns=(index, index + 4))
        validate_with_hits(stim, sent + 400, columns=(index + 1, index + 5))
        stim.reject_at(sent + FRAME * frames, tag)
        start += 3000

    # A rejected slot is ready at once, so the second REJECT finds it not
    # started only behind an older slot that still waits
    sent, _ = validate_with_hits(stim, start, columns=(1, 5), per_column=3)
    sent, tag = validate_with_hits(stim, sent + FRAME, columns=(2, 6), per_column=3)
    stim.reject_at(sent + 10 * FRAME, tag)
    stim.reject_at(sent + 40 * FRAME, tag)
    stim.expect(taken=6, late=0, unmatched=0, rejected_runs=5)
    return 10000


# Big events on one stalled lane, with windows that overlap so that the
# rejected slot shares hits with the slots before and after it
def backed_up_round(stim, start, rejected):
    first = stim.slot(start)
    sents = [first, first + 13 * FRAME, first + 26 * FRAME]
    base = first - RESET_LATENCY - RESET_WINDOW
    for dc in range(stim.num_dc):
        for index in range(14):
            stim.pixel(base + 4 + 14 * index + dc % 2, dc, 8 * index + dc, 10)
        for index in range(5):
            stim.pixel(base + 212 + 24 * index + dc % 2, dc, 120 + 8 * index + dc % 8, 10)
        for index in range(3):
            stim.pixel(base + 420 + 36 * index + dc % 2, dc, 170 + 8 * index + dc % 8, 10)
        for index in range(2):
            stim.pixel(base + 560 + 90 * index + dc % 2, dc, 200 + 8 * index + dc % 8, 10)

    # Hits that only the middle slot claims
    for dc in (6, 7):
        stim.pixel(base + 350, dc % stim.num_dc, 240, 10)
        stim.pixel(base + 390, dc % stim.num_dc, 241, 10)
    tags = []
    for sent in sents:
        tags.append(stim.tag % 64)
        stim.validate(sent)
    stim.reject_at(sents[rejected] + 20 * FRAME, tags[rejected])


# Drives a first event of 152 hits on one lane with stalled strobes and two
# VALIDATEs behind it that share its hits. The second slot is rejected
# 300 ticks after it is placed, when it is broadcast but waits for the
# builder, so the block may drain it. A second round rejects the third slot,
# whose broadcast the match-queue credits still hold back, so the block may
# skip it. Checks that each REJECT is decided as taken or late, that a
# taken slot leaves no hit or loss word and that the events around it keep
# exactly their own hits, with the counters against the model.
def scenario_reject_drain_backed_up(stim):
    stim.settings.append('lanes_stall 40')
    stim.sync(0)
    backed_up_round(stim, 5500, 1)
    backed_up_round(stim, 13500, 2)
    stim.expect(applied=2, unmatched=0)
    return 20000


# One slot per offset, each with its own hold, so that its REJECT 20 frames
# later is applied `offset` ticks after the hold ends
def reject_sweep(stim, offsets):
    stim.settings.append('reg_track 1')
    stim.sync(0)
    frames = 20
    start = 5000
    for index, offset in enumerate(offsets):
        hold = FRAME * frames + APPLY_DELAY - PLACE_DELAY - offset
        tick = stim.write(start, L2_HOLD, hold)
        sent, tag = validate_with_hits(stim, tick, columns=(index, index + 3))
        stim.reject_at(sent + FRAME * frames, tag)
        start += 1200


# Drives twenty slots whose REJECTs land from 4 ticks before to 15 ticks
# after their hold ends, across the ticks in which the broadcast fires.
# Checks that the four before the end are taken, that every REJECT is taken
# or late, and that a slot is either skipped, drained or sent whole, never
# broadcast and dropped (the events and expiry counts against the model).
def scenario_reject_sweep_fire(stim):
    reject_sweep(stim, range(-4, 16))
    stim.expect(applied=20, unmatched=0, taken=(4, 20))
    return 10000


# Drives 48 slots whose REJECTs land from the end of their hold to 47 ticks
# after it, across the builder's start of the slot and the strobe that
# takes the header, with the strobes of the lanes delayed at random so that
# the header's strobe moves against the REJECT. Checks that every REJECT is
# taken or late, that it is late once that strobe came by the apply tick
# plus two, and that the stream and the counters agree on which: a rejected
# Run word for each taken one and a whole event for each late one.
def scenario_reject_sweep_start(stim):
    stim.settings.append('lanes_stall 6')
    reject_sweep(stim, range(0, 48))
    stim.expect(applied=48, unmatched=0)
    return 10000


# Sixteen held VALIDATEs from `start`, one frame apart, that fill the table
def fill_table(stim, start, count=16):
    tags = []
    tick = start
    for index in range(count):
        sent, tag = validate_with_hits(stim, tick, columns=(index,), per_column=1)
        tags.append(tag)
        tick = sent + FRAME
    return tick, tags


# Drives sixteen VALIDATEs held for 4,000 ticks, three more refused into a
# busy run, and REJECTs of a refused tag, of a tag never sent and of a held
# tag, then the refused and the rejected tags again once every event has
# left. Checks that the refused and unknown tags are unmatched, the held one
# taken, and the rejected tag late after its Run word has gone.
def scenario_reject_busy_run_tag(stim):
    tick = stim.sync(0)
    stim.write(tick, L2_HOLD, 4000)
    start = 5000
    tick, _ = fill_table(stim, start)
    for _ in range(3):
        tick = stim.validate(tick)
    tick = stim.reject(tick + 100, 17)
    tick = stim.reject(tick, 40)
    stim.reject(tick, 3)
    tick = stim.reject(start + 7000, 17)
    stim.reject(tick, 3)
    stim.expect(taken=1, late=1, unmatched=3)
    return 10000


# Drives held VALIDATEs around tags lost on the line: a CRC error, a jump
# of the host's numbers over 62 tags, and a CRC error on a tag whose
# previous number still holds a slot. Checks that every lost tag is
# unmatched, that the lost tag leaves the older slot with the same tag
# alone, and that a rejected slot sends its Run word ahead of the lost run
# it carries.
def scenario_reject_lost_tag(stim):
    tick = stim.sync(0)
    stim.write(tick, L2_HOLD, 2500)
    start = 5000
    sent, _ = validate_with_hits(stim, start)
    tick = stim.broken_validate(sent + FRAME)
    sent, _ = validate_with_hits(stim, tick, columns=(2, 3))
    tick = stim.reject(sent + FRAME, 1)
    tick = stim.reject(tick, 0)

    # Tag 1 again reports tags 3 to 63 and 0 lost, then tag 2 is lost once more
    stim.tag = 64 + 1
    sent, _ = validate_with_hits(stim, tick, columns=(4, 5))
    tick = stim.reject(sent + FRAME, 5)
    tick = stim.broken_validate(tick)
    sent, _ = validate_with_hits(stim, tick, columns=(6, 7))
    tick = stim.reject(sent + FRAME, 2)
    stim.reject(tick, 3)
    stim.expect(taken=2, late=0, unmatched=3, rejected_runs=2)
    return 10000


# Drives REJECTs of tags whose headers have left: one while the 40 hits of
# the event still leave the lane, so its slot is still in use, one 3,000
# ticks later when the slot is long free, one of a second tag, and one
# after a lost run that skips that tag, with the first tag placed again
# under a hold. Checks that a sent tag is late however long ago it left,
# and that placing the tag again makes it taken.
def scenario_reject_sent_tag(stim):
    tick = stim.sync(0)
    start = 5000
    sent, _ = validate_with_hits(stim, start, columns=range(8), per_column=5)
    stim.reject_at(sent + 12 * FRAME, 0)
    stim.reject(sent + 3000, 0)
    sent, _ = validate_with_hits(stim, start + 4000, columns=(2, 3))
    stim.reject_at(sent + 10 * FRAME, 1)

    # Tag 0 again, with tags 2 to 63 lost on the line
    tick = stim.write(start + 5000, L2_HOLD, 2000)
    stim.tag = 64
    sent, _ = validate_with_hits(stim, tick, columns=(4, 5))
    tick = stim.reject(sent + FRAME, 0)
    stim.reject(tick, 1)
    stim.expect(taken=1, late=4, unmatched=0)
    return 10000


# Drives sixteen VALIDATEs held for 4,095 ticks after a first one held for
# 1,300, which leaves first and frees one slot. Tags 16 to 68 are refused
# meanwhile, so tag 69 (5 modulo 64) takes the free slot while tag 5 still
# waits, and a REJECT of tag 5 follows. Checks that the youngest slot with
# tag 5 is taken and the older event of tag 5 leaves whole.
def scenario_reject_tag_twice(stim):
    tick = stim.sync(0)
    start = 5000
    tick = stim.write(start - 3 * FRAME, L2_HOLD, 1300)
    sent, _ = validate_with_hits(stim, tick, columns=(0,), per_column=3)
    tick = stim.write(sent + FRAME, L2_HOLD, 4095)
    tick, _ = fill_table(stim, tick, 15)

    # Tags 16 to 68 while the table is full, and tag 69 once the first
    # slot has left at about start + 1,450
    for _ in range(16, 69):
        tick = stim.validate(tick)
    sent, _ = validate_with_hits(stim, start + 1700, columns=(5,), per_column=2)
    stim.reject(sent + 100, 5)
    stim.expect(taken=1, late=0, unmatched=0, rejected_runs=1)
    return 10000


# Drives sixteen VALIDATEs held for 4,095 ticks, then tags 16 to 69 refused
# because the table is full, then REJECTs of tags 5 and 6. Tag 69 is 5
# modulo 64 and its refusal clears the record of tag 5. Checks that the
# REJECT of tag 5 is unmatched while the older slot of tag 5 still waits,
# so its event leaves whole, and that tag 6 is taken.
def scenario_reject_refused_tag(stim):
    tick = stim.sync(0)
    stim.write(tick, L2_HOLD, 4095)
    start = 5000
    tick, _ = fill_table(stim, start)
    for _ in range(16, 70):
        tick = stim.validate(tick)
    tick = stim.reject(tick + 50, 5)
    stim.reject(tick, 6)
    stim.expect(taken=1, late=0, unmatched=1, rejected_runs=1)
    return 10000


# Drives VALIDATEs of tags 0 to 2, held for 3,000 ticks in the validated
# epoch 0, and strip pulses in the self-validation epoch after the switch
# that give self-validations 0 to 3, younger and still waiting for their
# windows. REJECTs of tags 0 to 3 follow. Then the same with slices: a
# validated epoch at latency 300 and a triggerless one after it, VALIDATEs
# of tags 0 to 2 again (tags 3 to 63 lost on the line) and slices 0 to 3
# waiting behind them. Checks that the VALIDATE slots are taken while the
# self-validation and slice events with the same numbers leave whole, and
# that tag 3, which only a self-validation or a slice carries, is unmatched.
def scenario_reject_self_number(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(MODE, 2), (LATENCY, 300), (WINDOW, 100), (SELF_DELAY, 1500),
                              (SELF_HOLDOFF, 200)])
    stim.switch(tick, 1500)
    stim.write(2000, L2_HOLD, 3000)

    # VALIDATE windows from 173 to 537, before the switch
    tick = 4600
    for index in range(3):
        sent, _ = validate_with_hits(stim, tick, columns=(index, index + 3))
        tick = sent + FRAME

    # Self-validation windows from t + 1,100 to t + 1,200
    for index, pulse in enumerate(range(4700, 5500, 250)):
        stim.strip(pulse, index % stim.num_sg, 3 + index, 10)
        stim.pixel(pulse + 1150, (index + 6) % stim.num_dc, 50 + index, 10)
        stim.strip(pulse + 1160, (index + 1) % stim.num_sg, 20 + index, 10)
    tick = 5300
    for tag in range(3):
        tick = stim.reject(tick, tag)
    stim.reject(5500, 3)

    # Epoch 0 is released at about 6,991 and epoch 1 at about 8,417. Epoch
    # 2 is validated at latency 300 and window 100, epoch 3 triggerless with
    # 256-tick slices, placed at 9,812 + 256 n.
    tick = stim.write(7200, MODE, 0)
    stim.switch(tick, 8000)
    tick = stim.writes(8600, [(MODE, 1), (SLICE_LEN, 256), (DFE, 40)])
    triggerless_at = 9500
    stim.switch(tick, triggerless_at)
    for index in range(12):
        stim.pixel(triggerless_at + 100 + 200 * index, index % stim.num_dc, 90 + index, 10)
    stim.tag = 64
    tick = 9700
    for index in range(3):
        sent = stim.slot(tick)
        stim.pixel(sent - 350, (index + 4) % stim.num_dc, 70 + index, 10)
        tick = stim.validate(sent)

    # Slice 2 is placed at 10,324, so slices 0 to 2 wait behind the held
    # VALIDATE slots when the REJECTs come
    tick = 10400
    for tag in (2, 1, 0):
        tick = stim.reject(tick, tag)
    stim.reject(10600, 3)

    # Back to validated mode, which ends the slices
    tick = stim.write(11200, MODE, 0)
    stim.switch(tick, 12000)
    stim.expect(taken=6, late=0, unmatched=2, rejected_runs=6)
    return 10000


# One event past the 255-hit cap, claimed by three VALIDATEs one frame
# apart: 31 pixels on each double column and 7 clusters on each strip
# group, which keeps the eight-entry cluster table from overflowing
def capped_round(stim, start, reject_after):
    first = stim.slot(start)
    base = first - RESET_LATENCY - RESET_WINDOW
    for dc in range(stim.num_dc):
        for index in range(31):
            stim.pixel(base + 40 + 9 * index + dc % 8, dc, (7 * index + dc) % 256, 10)
    for group in range(stim.num_sg):
        for index in range(7):
            stim.strip(base + 45 + 40 * index + group, group, 5 * index % 32, 10)
    tags = []
    for index in range(3):
        tags.append(stim.tag % 64)
        stim.validate(first + FRAME * index)
    stim.reject_at(first + FRAME + reject_after, tags[1])


# Drives an event past the 255-hit cap, claimed by three VALIDATEs of
# which the middle one is rejected, first under a 1,500-tick hold (the slot
# is skipped before its broadcast) and then without a hold while the first
# event still leaves (the slot is broadcast and may be drained). Checks
# that the rejected slot sends no hit or loss word and adds no truncated
# count, while both events around it are truncated exactly as the model
# expects.
def scenario_reject_truncated(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)
    stim.write(tick, L2_HOLD, 1500)
    capped_round(stim, 5500, 10 * FRAME)
    stim.write(8000, L2_HOLD, 0)
    capped_round(stim, 19000, 12 * FRAME)
    stim.expect(applied=2, unmatched=0, taken=(1, 2))
    return 20000


# Forty pixels in 80 ticks on double column 3 overflow its buffer, and a
# few pixels on the others, all claimed by two or three VALIDATEs
def overflow_round(stim, start, extra_per_column, count):
    first = stim.slot(start)
    base = first - RESET_LATENCY - RESET_WINDOW
    full_dc = 3 % stim.num_dc
    for index in range(40):
        stim.pixel(base + 60 + 2 * index, full_dc, index, 8)
    for dc in range(stim.num_dc):
        if dc == full_dc:
            continue
        for index in range(extra_per_column):
            stim.pixel(base + 40 + 11 * index + dc, dc, 3 * index + dc, 10)
    tags = []
    for index in range(count):
        tags.append(stim.tag % 64)
        stim.validate(first + FRAME * index)
    return first, tags


# Drives a window in which double column 3 drops eight of forty hits,
# claimed by a VALIDATE rejected under a 1,500-tick hold and a kept one,
# then a round without hold in which a big event is ahead and the second of
# three VALIDATEs is rejected after its broadcast. Checks that no rejected
# slot sends a loss word or sets the trailer's overflow flag, while the kept
# events carry the overflow count of the same drop records.
def scenario_reject_loss_words(stim):
    tick = stim.sync(0)
    stim.write(tick, L2_HOLD, 1500)
    first, tags = overflow_round(stim, 5500, 3, 2)
    stim.reject_at(first + 8 * FRAME, tags[0])
    stim.write(8000, L2_HOLD, 0)
    first, tags = overflow_round(stim, 13500, 20, 3)
    stim.reject_at(first + 15 * FRAME, tags[1])
    stim.expect(applied=2, unmatched=0, taken=(1, 2))
    return 20000


# Drives sixteen VALIDATEs held for 3,000 ticks that fill the table and
# claim only an old validated epoch at latency 0, whose release drops those
# claims. Refused, lost and, after the release, no-epoch tags then join one
# VALIDATE run on the youngest slot, and two strip pulses of the current
# self-validation epoch are refused into its self-validation run. That slot
# and the one before it are rejected, and so are a refused and a no-epoch
# tag. Checks that the rejected youngest slot sends its Run word and then
# its VALIDATE run (full, lost and no-epoch reasons) and self-validation run
# in kind order, and that the refused tags are unmatched.
def scenario_reject_with_runs(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 0), (WINDOW, 20), (DFE, 1023)])
    stim.switch(tick, 800)

    # Epoch 0 (L 4,095, W 332) is released at about 6,291 and epoch 1 at 8,084
    tick = stim.writes(6400, [(MODE, 2), (SELF_DELAY, 100), (SELF_HOLDOFF, 10)])
    stim.switch(tick, 7000)
    stim.write(tick, L2_HOLD, 3000)
    tick, tags = fill_table(stim, 7100)
    tick = stim.validate(tick)
    tick = stim.validate(tick)
    tick = stim.broken_validate(tick)
    stim.validate(tick)
    for index in range(2):
        stim.strip(7500 + 100 * index, index % stim.num_sg, 7 + index, 10)
    tick = stim.validate(8200)
    last = stim.tag - 1
    stim.validate(tick)
    tick = stim.reject(8400, tags[15])
    tick = stim.reject(tick, tags[14])
    tick = stim.reject(tick, 17)
    stim.reject(tick, last + 1)
    stim.expect(taken=2, late=0, unmatched=2, rejected_runs=2)
    return 10000


# Drives a switch at 6,000 to an epoch with latency 1,000, window 300 and
# two lanes under a 1,500-tick hold. A VALIDATE placed before the switch is
# rejected after it, and of two VALIDATEs that claim old-epoch and new-epoch
# hits the first is rejected. Checks that both REJECTs are taken, that the
# lanes change only at the kept event's header and not at the Run word
# before it, that the kept event carries the hits of both epochs, and that
# the old-epoch hits that only the rejected slot claimed expire with the
# release of the old epoch.
def scenario_reject_epoch_switch(stim):
    tick = stim.sync(0)
    tick = stim.writes(tick, [(LATENCY, 1000), (WINDOW, 300), (LANES, 1)])
    x = 6000
    stim.switch(tick, x)
    stim.write(2000, L2_HOLD, 1500)

    sent, tag = validate_with_hits(stim, 5000, columns=(0, 1), per_column=3)
    stim.reject(x + 200, tag)

    # Old windows [V - 4,427, V - 4,095] and new ones [V - 1,300, V - 1,000]
    first = stim.slot(10000)
    second = stim.slot(first + 100)
    for dc, t in ((2, first - 4400), (2, first - 4350), (3, second - 4400), (3, first - 4200),
                  (3, first - 4110), (4, second - 4120), (4, x - 1)):
        stim.pixel(t, dc % stim.num_dc, 10 + dc, 10)
    for dc, t in ((5, first - 1280), (5, first - 1220), (6, second - 1280), (6, first - 1010),
                  (7, second - 1010)):
        stim.pixel(t, dc % stim.num_dc, 20 + dc, 10)
    stim.strip(first - 4300, 0, 4, 10)
    stim.strip(second - 1150, 1, 9, 10)
    tag = stim.tag % 64
    stim.validate(first)
    stim.validate(second)
    stim.reject(second + 20 * FRAME, tag)
    stim.expect(taken=2, late=0, unmatched=0, rejected_runs=2)
    return 10000


# The release gap setup of the 8 + 2 build under a 3,000-tick hold: epoch 0
# (L 4,095, W 332) ends at the switch to X = 1,201, forty old-epoch pixels
# stamped in its last ten ticks are claimed by a focal-plane VALIDATE with
# compensation 1,023 framed at 6,624, and that slot alone holds the old
# epoch until its hold ends at 9,649. The old epoch's own bounds allow the
# release from 6,692. Returns the frame of the REJECT, applied at 6,742.
REJECT_GAP_FRAME = 6720


def reject_gap_setup(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)
    tick = stim.write(tick, COMP_FOCAL, 1023)
    tick = stim.writes(tick, [(LATENCY, 1000), (WINDOW, 300)])
    stim.switch(tick, GAP_X)
    stim.write(2000, L2_HOLD, 3000)
    for index in range(40):
        stim.pixel(1190 + index % 10, index % stim.num_dc, 3 * index, stim.rng.randint(5, 40))
    tag = stim.tag % 64
    stim.validate(6624, source=1)
    return tag


# Drives the slot that alone holds the old epoch, rejected inside its hold,
# STATUS reads in the two frames after the REJECT, inside the release gap
# that the skip opens, then STATUS reads, a switch and a VALIDATE of
# new-epoch hits well after its Run word. Checks that the skipped slot lets
# the old epoch go at once: the reads in the gap show it held or released,
# the later ones released, the switch is taken, the forty old-epoch hits
# are counted as expired and the next epoch judges the new hits.
def scenario_reject_release(stim):
    tag = reject_gap_setup(stim)
    tick = stim.reject_at(REJECT_GAP_FRAME, tag)
    tick = stim.read(tick, STATUS)
    stim.read(tick, STATUS)
    stim.read(7200, STATUS)
    stim.read(7400, STATUS)
    stim.switch(7500, 8500)
    gap_check_after(stim, 8700)
    stim.expect(taken=1, late=0, unmatched=0, rejected_runs=1)
    return 6000


# Drives the slot that alone holds the old epoch, rejected inside its hold,
# with service frames every 100 cycles and three switch requests: one in
# the frames right before the REJECT, which reaches the reconfiguration
# unit 18 ticks before the REJECT is applied, one in the frames right after
# it (46 ticks after), near the strobe that takes the Run word, and one 800
# ticks later. Checks that the first is refused, that time_bus, STATUS,
# counter 10 and the headers follow whichever outcome the second had, that
# the third is taken or refused by the lock accordingly, and that the Run
# word and the service frames keep the waiting rule.
def scenario_reject_switch_end_of_epoch(stim):
    tag = reject_gap_setup(stim)
    stim.write(REJECT_GAP_FRAME - 600, SVC_INTERVAL, 100)
    stim.switch(REJECT_GAP_FRAME - 3 * FRAME, 7700)
    stim.reject_at(REJECT_GAP_FRAME, tag)
    stim.switch(REJECT_GAP_FRAME + FRAME, 8000)
    stim.write(REJECT_GAP_FRAME + 1000, SVC_INTERVAL, 0)
    stim.switch(REJECT_GAP_FRAME + 800, 9000)
    gap_check_after(stim, 9300)
    stim.expect(taken=1, late=0, unmatched=0, rejected_runs=1)
    return 6000


# Drives held VALIDATEs on both sides of a timestamp reset: one before it,
# one framed right after the TS_RESET frame, whose V lies in the old
# timeline, and two in the new timeline, of which the last is kept. Checks
# that all three REJECTs are taken across the restart, that the hold keeps
# running on the internal timeline, and that the kept event claims the
# old-epoch hits with the old timeline's offset.
def scenario_reject_ts_reset(stim):
    tick = stim.sync(0)
    stim.write(tick, L2_HOLD, 2000)
    sent, first_tag = validate_with_hits(stim, 5000)
    reset_at = stim.slot(5200, 2)
    stim.command(reset_at, [opcode_frame(OP_TS_RESET)])
    window_pixels(stim, reset_at + FRAME, (2, 3), 2)
    crossing_tag = stim.tag % 64
    stim.validate(reset_at + FRAME)
    _, late_tag = validate_with_hits(stim, 5400, columns=(4, 5))
    validate_with_hits(stim, 5500, columns=(6, 7), per_column=3)
    tick = stim.reject(5600, first_tag)
    tick = stim.reject(tick, crossing_tag)
    stim.reject(tick, late_tag)
    stim.expect(taken=3, late=0, unmatched=0, rejected_runs=3)
    return 10000


# Drives sixteen VALIDATEs held for 3,000 ticks and a refused one, then a
# REJECT of the oldest slot, a VALIDATE once its Run word has left, one more
# refused, and REJECTs of a middle slot, of the youngest slot and of both
# refused tags. Checks that the rejected oldest slot leaves at once and
# frees its slot for the next VALIDATE, that the middle slot is taken and
# its Run word waits for the older events, that the youngest slot sends the
# busy run it collected after its Run word, and that the refused tags are
# unmatched.
def scenario_reject_table_full(stim):
    tick = stim.sync(0)
    stim.write(tick, L2_HOLD, 3000)
    start = stim.slot(5000)
    tick, tags = fill_table(stim, start)
    tick = stim.validate(tick)
    stim.reject_at(start + 20 * FRAME, tags[0])
    tick = stim.validate(start + 40 * FRAME)
    tick = stim.validate(tick)
    tick = stim.reject(tick, tags[8])
    tick = stim.reject(tick, 17)
    tick = stim.reject(tick, 16)
    stim.reject(tick, 18)
    stim.expect(taken=3, late=0, unmatched=2, rejected_runs=3)
    return 10000


# Drives eleven held slots, each rejected after a write that turns service
# frames on, with the interval chosen so that the frame is offered from 6
# ticks before to 4 ticks after the slot starts to wait (three ticks after
# the REJECT is applied). Checks that a frame offered before the slot waits
# goes ahead of its Run word and one offered after it yields, on an idle
# output, and that the REJECTs are taken.
def scenario_reject_service_frame(stim):
    stim.settings.append('reg_track 1')
    stim.settings.append('frame_first 1')
    tick = stim.sync(0)
    stim.write(tick, L2_HOLD, 3000)
    frames = 10
    start = 5000
    offsets = range(-6, 5)
    for offset in offsets:
        sent, tag = validate_with_hits(stim, start, per_column=1)
        write_at = stim.slot(sent + 10 * FRAME, 5 + frames)
        reject_at = write_at + 3 * FRAME + FRAME * frames
        waits = reject_at + APPLY_DELAY + 3
        offered = write_at + 3 * FRAME - 1 + DECODE_DELAY + 2
        stim.write(write_at, SVC_INTERVAL, waits + offset - offered)
        stim.reject_at(reject_at, tag)
        stim.write(reject_at + FRAME, SVC_INTERVAL, 0)
        start += 2000
    stim.expect(taken=len(offsets), late=0, unmatched=0)
    return 10000


# Drives held VALIDATEs and REJECTs with a CRC error, a good REJECT that
# breaks an open REG_WRITE, and a REJECT with a CRC error that breaks one,
# followed by a good REJECT of the same tag. Checks that the CRC errors
# discard their REJECTs, so the first event leaves whole, that the broken
# writes change nothing, and that the good REJECTs are taken, with the CRC
# and broken counters against the model.
def scenario_reject_crc_error(stim):
    tick = stim.sync(0)
    stim.write(tick, L2_HOLD, 2000)
    start = 5000
    sent, tag = validate_with_hits(stim, start)
    stim.command(sent + 5 * FRAME, [reject_frame(tag) ^ 0x0001])

    sent, tag = validate_with_hits(stim, start + 3000, columns=(2, 3))
    stim.command(sent + 5 * FRAME, [opcode_frame(OP_WRITE, COMP_GAMMA), opcode_frame(OP_DATA, 0),
                                    reject_frame(tag)])

    sent, tag = validate_with_hits(stim, start + 6000, columns=(4, 5))
    tick = stim.command(sent + 5 * FRAME, [opcode_frame(OP_WRITE, COMP_GAMMA),
                                           reject_frame(tag) ^ 0x0002])
    stim.reject(tick + 5 * FRAME, tag)
    stim.read(start + 9000, COMP_GAMMA)
    stim.expect(taken=2, late=0, unmatched=0, rejected_runs=2)
    return 10000


# Drives held VALIDATEs and REJECT frames with payload bits 7:6 at 1, 2 and
# 3, one of them inside an open REG_WRITE, and a good REJECT after a bad
# one. Checks that every frame with those bits set is a bad opcode and
# rejects nothing, so those events leave whole, and that the good REJECT is
# taken.
def scenario_reject_bad_bits(stim):
    tick = stim.sync(0)
    stim.write(tick, L2_HOLD, 2000)
    start = 5000
    sent, tag = validate_with_hits(stim, start)
    tick = sent + 5 * FRAME
    for high in (1, 2, 3):
        tick = stim.reject(tick, tag, high)

    sent, tag = validate_with_hits(stim, start + 3000, columns=(2, 3))
    tick = stim.reject(sent + 5 * FRAME, tag, 2)
    stim.reject(tick, tag)

    sent, tag = validate_with_hits(stim, start + 6000, columns=(4, 5))
    stim.command(sent + 5 * FRAME, [opcode_frame(OP_WRITE, COMP_GAMMA), reject_frame(tag, 1)])
    stim.expect(taken=1, late=0, unmatched=0, rejected_runs=1)
    return 10000


# Drives a VALIDATE in the frame before an L2_HOLD write of 0xF7D0 and one
# in the frame after it, while a switch keeps the shadow locked, then, once
# both have gone, a VALIDATE right before a write of 0 and one right after
# it, with readbacks of L2_HOLD and REJECTs 400 to 700 ticks after each
# pair. Checks that the lock refuses no L2_HOLD write, that the write keeps
# bits 11:0, that each VALIDATE is held by the value in force when it was
# placed (so the first and the last are late and the two held ones taken),
# and that a later write does not shorten a hold already running.
def scenario_l2_hold_write(stim):
    stim.settings.append('reg_track 1')
    tick = stim.sync(0)
    tick = stim.read(tick, L2_HOLD)
    tick = stim.write(tick, LATENCY, 4000)
    stim.switch(tick, 2000)
    start = 5000
    sent, before = validate_with_hits(stim, start)
    tick = stim.write(sent + FRAME, L2_HOLD, 0xF7D0)
    sent, after = validate_with_hits(stim, tick, columns=(2, 3))
    stim.read(sent + FRAME, L2_HOLD)
    tick = stim.reject(start + 400, before)
    stim.reject(tick, after)

    start += 3000
    sent, before = validate_with_hits(stim, start, columns=(4, 5))
    tick = stim.write(sent + FRAME, L2_HOLD, 0)
    sent, after = validate_with_hits(stim, tick, columns=(6, 7))
    stim.read(sent + FRAME, L2_HOLD)
    stim.reject(start + 200, before)
    stim.reject(start + 700, after)
    stim.expect(taken=2, late=2, unmatched=0, rejected_runs=2)
    return 10000


for name in ('in_hold', 'drain_backed_up', 'sweep_fire', 'sweep_start', 'busy_run_tag', 'lost_tag',
             'sent_tag', 'tag_twice', 'refused_tag', 'self_number', 'truncated', 'loss_words',
             'with_runs', 'epoch_switch', 'release', 'switch_end_of_epoch', 'ts_reset',
             'table_full', 'service_frame', 'crc_error', 'bad_bits'):
    SCENARIOS['reject_' + name] = globals()['scenario_reject_' + name]
SCENARIOS['l2_hold_write'] = scenario_l2_hold_write


if __name__ == '__main__':
    main()

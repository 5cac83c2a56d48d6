#!/usr/bin/env python3
import argparse
import random
from pathlib import Path

import galois

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
RS = galois.ReedSolomon(255, 223, field=GF, c=0)

IDLE, START, TERM, ERROR = 0x07, 0xFB, 0xFD, 0xFE
SH_DATA, SH_CTRL = 0b10, 0b01
PARITY_HEADERS = [0b00, 0b11, 0b11, 0b00]
TERM_TYPES = [0x87, 0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF]
CODES = {IDLE: 0x00, ERROR: 0x1E}
IDLE_LINE = SH_CTRL | 0x1E << 2
LATENCY = 10
BUF_DEPTH = 64
WRITE_DELAY = 3  # input cycle to buffer write
BOUND_MAX = 63  # largest bound the sideband field holds

# Expected-line modes
EXACT, SKIP, PRIME, IDLE_ONLY = 0, 1, 2, 3

IDLE_BLOCK = [(IDLE, 1)] * 8


# 64B/66B


def encode(block):
    data = [byte for byte, _ in block]
    ctrl = [flag for _, flag in block]
    codes = [CODES.get(data[i]) if ctrl[i] else None for i in range(8)]

    def fill(first, last):
        return all(codes[i] is not None for i in range(first, last))

    def code_field(first, last):
        return sum(codes[i] << (8 + 7 * i) for i in range(first, last))

    if not any(ctrl):
        return SH_DATA | sum(b << (8 * i) for i, b in enumerate(data)) << 2
    if fill(0, 8):
        payload = 0x1E | code_field(0, 8)
    elif ctrl == [1, 0, 0, 0, 0, 0, 0, 0] and data[0] == START:
        payload = 0x78 | sum(data[i] << (8 * i) for i in range(1, 8))
    elif ctrl == [1, 1, 1, 1, 1, 0, 0, 0] and data[4] == START and fill(0, 4):
        payload = 0x33 | code_field(0, 4) | sum(data[i] << (8 * i) for i in range(5, 8))
    else:
        payload = None
        for k in range(8):
            if ctrl[k] and data[k] == TERM and not any(ctrl[:k]) and fill(k + 1, 8):
                payload = TERM_TYPES[k] | sum(data[i] << (8 + 8 * i) for i in range(k)) | code_field(k + 1, 8)
        if payload is None:
            payload = 0x1E | sum(0x1E << (8 + 7 * i) for i in range(8))
    return SH_CTRL | payload << 2


def all_idle(block):
    return all(flag and byte == IDLE for byte, flag in block)


# SCRAMBLER AND CODEWORDS


class Scrambler:
    def __init__(self):
        self.state = (1 << 58) - 1  # bit 57 is the latest output

    def block(self, blk):
        payload = blk >> 2
        out = 0
        state = self.state
        for i in range(64):
            bit = ((payload >> i) ^ (state >> 19) ^ state) & 1
            state = (state >> 1) | (bit << 57)
            out |= bit << i
        self.state = state
        return (blk & 3) | out << 2


def message(blocks):
    bits = []
    for blk in blocks:
        bits.append(blk & 1)
        bits.extend((blk >> (2 + i)) & 1 for i in range(64))
    bits.extend([0] * (1760 - len(bits)))
    return [0, 0, 0] + [sum(bits[8 * n + b] << b for b in range(8)) for n in range(220)]


def parity_blocks(codewords):
    """Four parity blocks for each list of 27 blocks, encoded in one batch."""
    if not codewords:
        return []
    encoded = RS.encode(GF([message(blocks) for blocks in codewords]))
    result = []
    for row in encoded:
        parity = [int(s) for s in row[223:]]
        blocks = []
        for q in range(4):
            payload = sum(parity[8 * q + i] << (8 * i) for i in range(8))
            blocks.append(PARITY_HEADERS[q] | payload << 2)
        result.append(blocks)
    return result


# MAC CONTROL STAND-IN
# Builds blocks two per cycle, mirroring the codeword position and deletion
# deficit so that every /S/ block meets a zero deficit.


class Source:
    def __init__(self, rng):
        self.rng = rng
        self.blocks = []  # (block, sop, phase)
        self.chars = []
        self.sop = False
        self.pos = 0
        self.deficit = 0

    def push(self, block, sop=False):
        self.blocks.append((block, sop, self.pos))
        if all_idle(block) and self.deficit:
            self.deficit -= 1
        elif self.pos == 26:
            self.pos = 0
            self.deficit += 4
        else:
            self.pos += 1

    def char(self, byte, flag=0, sop=False):
        self.chars.append((byte, flag))
        self.sop = self.sop or sop
        if len(self.chars) == 8:
            self.push(self.chars, self.sop)
            self.chars = []
            self.sop = False

    def finish_block(self):
        while self.chars:
            self.char(IDLE, 1)

    def hold(self):
        self.finish_block()
        while self.deficit:
            self.push(IDLE_BLOCK)

    def odd_block(self):
        self.finish_block()
        kind = self.rng.randrange(3)
        if kind == 0:
            block = [(self.rng.choice([IDLE, ERROR]), 1) for _ in range(8)]
        elif kind == 1:
            block = [(0x9C, 1)] + [(IDLE, 1)] * 7
        else:
            block = [(ERROR, 1)] * 8
        self.push(block)

    def frame(self, length, lane4, errored=False):
        if self.deficit or len(self.chars) > (4 if lane4 else 0):
            self.hold()
        if lane4:
            while len(self.chars) < 4:
                self.char(IDLE, 1)
        self.char(START, 1, sop=True)
        body = [0x55, 0xD5, 0x55, 0x55, 0x00, self.rng.randrange(256), self.rng.randrange(256)]
        body += [self.rng.randrange(256) for _ in range(length)]
        cut = self.rng.randrange(8, len(body)) if errored else None
        for index, byte in enumerate(body):
            if index == cut:
                self.finish_with_error()
                return
            self.char(byte)
        self.char(TERM, 1)

    def finish_with_error(self):
        while self.chars:
            self.char(self.rng.randrange(256))
        self.push([(ERROR, 1)] * 8)

    def gap(self, count):
        for _ in range(count):
            self.char(IDLE, 1)

    def idle_cycles(self, cycles):
        self.finish_block()
        while len(self.blocks) % 2:
            self.push(IDLE_BLOCK)
        for _ in range(2 * cycles):
            self.push(IDLE_BLOCK)

    def data_run(self, cycles):
        self.finish_block()
        for _ in range(2 * cycles):
            self.push([(self.rng.randrange(256), 0) for _ in range(8)])

    def cycles(self):
        self.finish_block()
        if len(self.blocks) % 2:
            self.push(IDLE_BLOCK)
        return [self.blocks[i : i + 2] for i in range(0, len(self.blocks), 2)]


def traffic(rng, source, frames, style):
    for _ in range(frames):
        # Frame lengths count DA to FCS
        if style == "max":
            length = 2000
        elif rng.random() < 0.3:
            length = rng.randrange(64, 130)
        else:
            length = rng.randrange(64, 2001)
        source.frame(length, lane4=rng.random() < 0.5, errored=rng.random() < 0.05)
        source.gap(rng.randrange(9, 16) if style == "max" else rng.randrange(9, 40))
        if style != "max" and rng.random() < 0.05:
            source.odd_block()
        if style != "max" and rng.random() < 0.05:
            source.idle_cycles(rng.randrange(1, 40))


# SIDEBAND
# The bound sent with each /S/ is the largest deficit the frame reaches before
# the next /S/, which never exceeds MAC Control's P.


def sideband(cycles):
    flat = [entry for cycle in cycles for entry in cycle]
    pos = 0
    deficit = 0
    after = []
    for block, _, _ in flat:
        if all_idle(block) and deficit:
            deficit -= 1
        elif pos == 26:
            pos = 0
            deficit += 4
        else:
            pos += 1
        after.append(deficit)
    starts = [i for i, (_, sop, _) in enumerate(flat) if sop] + [len(flat)]
    bounds = {}
    # The last frame before the overflow run would take that run's deficit,
    # which no field holds and which would spill into the phase, so it is capped.
    # The buffer checks are off from the start of the run.
    for first, nxt in zip(starts, starts[1:]):
        bounds[first] = min(max(after[first:nxt]), BOUND_MAX)
    sides = []
    for i, (_, sop, phase) in enumerate(flat):
        sides.append((1 << 11 | phase << 6 | bounds[i]) if sop else 0)
    return sides


# PCS REFERENCE


def line_stream(cycles):
    """Kept blocks scrambled, the line blocks, and kept blocks per input cycle."""
    scrambler = Scrambler()
    kept = []
    kept_per_cycle = []
    pos = 0
    deficit = 0
    for cycle in cycles:
        count = 0
        for block, _, _ in cycle:
            if all_idle(block) and deficit:
                deficit -= 1
                continue
            kept.append(scrambler.block(encode(block)))
            count += 1
            if pos == 26:
                pos = 0
                deficit += 4
            else:
                pos += 1
        kept_per_cycle.append(count)

    codewords = [kept[start : start + 27] for start in range(0, len(kept) - 26, 27)]
    line = []
    for blocks, parity in zip(codewords, parity_blocks(codewords)):
        line += blocks + parity
    line += kept[len(codewords) * 27 :]
    return line, kept_per_cycle


def reads_at(line_cycle):
    return sum(1 for n in (2 * line_cycle, 2 * line_cycle + 1) if n % 31 < 27)


# SEGMENTS


def frame_middle(cycles, rng):
    starts = [c for c, cycle in enumerate(cycles) if any(sop for _, sop, _ in cycle)]
    long_frames = [c for c, nxt in zip(starts, starts[1:]) if nxt - c >= 40 and c > len(cycles) // 2]
    return rng.choice(long_frames) + 20


def build(rng, case):
    segments = []
    if case == "traffic":
        # The first segment is cut inside a frame by the next reset
        for style, frames, sweep, cut in (("mixed", 40, 40, True), ("max", 14, 256, False), ("mixed", 25, 24, False)):
            source = Source(rng)
            source.idle_cycles(rng.randrange(0, 8))
            traffic(rng, source, frames, style)
            cycles = source.cycles()
            if cut:
                cycles = cycles[: frame_middle(cycles, rng)]
            segments.append({"sweep": sweep, "cycles": cycles, "reset": 3, "overflow_at": None})
    elif case == "overflow":
        source = Source(rng)
        traffic(rng, source, 6, "mixed")
        source.hold()
        start = len(source.cycles())
        source.data_run(320)
        source.idle_cycles(60)
        segments.append({"sweep": 32, "cycles": source.cycles(), "reset": 3, "overflow_at": start})
        source = Source(rng)
        traffic(rng, source, 10, "mixed")
        segments.append({"sweep": 32, "cycles": source.cycles(), "reset": 3, "overflow_at": None})
    else:
        raise SystemExit(f"unknown case {case}")
    return segments


def hexblk(blocks):
    return f"{blocks[1] << 66 | blocks[0]:033x}"


def write(out, segments, tail):
    stim = []
    expect = []  # (mode, data, check_ctl, laser, fatal, evt)

    for index, seg in enumerate(segments):
        r0 = len(stim)
        for _ in range(seg["reset"]):
            stim.append(f"0 1 {0:016x} {0:02x} {0:016x} {0:02x} 000 000 0")
        for _ in range(seg["sweep"]):
            idle = "0707070707070707 ff"
            stim.append(f"1 1 {idle} {idle} 000 000 0")
        live = len(stim)
        cycles = seg["cycles"]
        # The idle tail after the last segment can cross a codeword end, so the
        # bound of the last frame must cover it as well
        tail_cycles = tail if index + 1 == len(segments) else 0
        sides = sideband(cycles + [[(IDLE_BLOCK, False, 0)] * 2] * tail_cycles)
        for c, cycle in enumerate(cycles):
            mode = 1 if seg["overflow_at"] is not None and c >= seg["overflow_at"] else 0
            fields = []
            for block, _, _ in cycle:
                data = sum(byte << (8 * i) for i, (byte, _) in enumerate(block))
                ctrl = sum(flag << i for i, (_, flag) in enumerate(block))
                fields.append(f"{data:016x} {ctrl:02x}")
            stim.append(f"1 0 {fields[0]} {fields[1]} {sides[2 * c]:03x} {sides[2 * c + 1]:03x} {mode}")
        end = len(stim) if index + 1 < len(segments) else len(stim) + tail
        if index + 1 == len(segments):
            for _ in range(tail):
                stim.append(f"1 0 {'0707070707070707 ff'} {'0707070707070707 ff'} 000 000 0")

        line, kept_per_cycle = line_stream(cycles)

        # Occupancy, to place an overflow
        overflow = None
        occupancy = 0
        high = 0
        for t in range(live, end):
            written = kept_per_cycle[t - WRITE_DELAY - live] if 0 <= t - WRITE_DELAY - live < len(cycles) else 0
            read = reads_at(t - live - (WRITE_DELAY + 1)) if t >= live + WRITE_DELAY + 1 else 0
            after = occupancy + written - read
            if after > BUF_DEPTH:
                overflow = t
                break
            occupancy = after
            high = max(high, occupancy)
        seg["high"] = high

        # Output of cycle t reflects inputs up to t - 1
        rows = {}
        for t in range(r0 + 1, end + 1):
            if t < live + LATENCY:
                rows[t] = [EXACT, f"{IDLE_LINE << 66 | IDLE_LINE:033x}", 1, 0, 0, 0]
                continue
            fatal = overflow is not None and t > overflow
            evt = overflow is not None and t == overflow + 1
            n = 2 * (t - live - LATENCY)
            if overflow is not None and t >= overflow + 2:
                mode = IDLE_ONLY if t >= overflow + 5 else PRIME
                rows[t] = [mode, "0" * 33, 1, 1, int(fatal), int(evt)]
            elif n + 1 < len(line):
                rows[t] = [EXACT, hexblk(line[n : n + 2]), 1, 1, int(fatal), int(evt)]
            else:
                rows[t] = [SKIP, "0" * 33, 1, 1, int(fatal), int(evt)]
        for t, row in rows.items():
            while len(expect) <= t:
                expect.append([SKIP, "0" * 33, 0, 0, 0, 0])
            expect[t] = row

    while len(expect) < len(stim):
        expect.append([SKIP, "0" * 33, 0, 0, 0, 0])
    expect = expect[: len(stim)]

    (out / "stim.txt").write_text("\n".join(stim) + "\n")
    (out / "expect.txt").write_text("\n".join(" ".join(str(v) for v in row) for row in expect) + "\n")
    return segments


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", default="traffic")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    segments = build(rng, args.case)
    write(args.out, segments, tail=40)
    for index, seg in enumerate(segments):
        print(f"segment {index}: {len(seg['cycles'])} cycles, modelled buffer high-water {seg['high']}")


if __name__ == "__main__":
    main()

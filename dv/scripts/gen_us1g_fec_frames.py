#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import random
import sys
import zlib

import galois
import numpy as np
from scapy.layers.l2 import Ether
from scapy.packet import Raw

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
RS = galois.ReedSolomon(255, 239, field=GF, c=0)
K = 239
PARITY = 16
T = 8

# Line figures of the 1.25 Gb/s format
UI_CYCLE = 16
UI_GROUP = 10
UI_TQ = 20
GAP = 12  # code-groups from a frame's last byte to the next start
BURST_GAP_TQ = 36 + 32 + 54  # G1, LASER_ON_1G and SYNC_TIME_1G at their reset values
MAX_FRAME = 2000
MIN_FRAME = 64
BROADCAST = 0x7FFF

FIRST, DATA_LAST, PARITY_BYTE, LAST, BAD = 1, 2, 4, 8, 16
EV_NONE, EV_CORR, EV_FAIL = 0, 1, 2


def crc8(data):
    crc = 0
    for byte in data:
        for i in range(8):
            feedback = ((crc >> 7) ^ (byte >> i)) & 1
            crc = ((crc << 1) & 0xFF) ^ (0x07 if feedback else 0)
    return crc


def preamble(llid):
    body = [0xD5, 0x55, 0x55, llid >> 8, llid & 0xFF]
    return [0x55] + body + [crc8(body)]


def ethernet(rng, length, mpcp=False):
    """DA to FCS of one frame, built by scapy, with zlib's FCS."""
    kind = 0x8808 if mpcp else rng.choice([0x0800, 0x86DD, 0x88B5])
    header = Ether(dst=bytes(rng.getrandbits(8) for _ in range(6)), src=bytes(rng.getrandbits(8) for _ in range(6)),
                   type=kind)
    payload = bytes(rng.getrandbits(8) for _ in range(length - 18))
    body = bytes(header / Raw(payload))
    assert len(body) == length - 4
    return list(body + zlib.crc32(body).to_bytes(4, "little"))


# FRAMES


class Block:
    def __init__(self, data):
        self.data = list(data)
        self.k = len(self.data)
        self.errors = []  # (position in the block, value)
        self.parity = []
        self.received = []
        self.count = 0
        self.corrected = None

    def place(self, rng, count, where="any"):
        size = self.k + PARITY
        if where == "parity":
            positions = rng.sample(range(self.k, size), count)
        elif where == "data" and self.k >= count:
            positions = rng.sample(range(self.k), count)
        elif where == "edges" and count >= 4:
            ends = sorted({0, self.k - 1, self.k, size - 1})
            positions = ends + rng.sample([p for p in range(size) if p not in ends], count - len(ends))
        elif where == "burst":
            first = rng.randrange(size - count + 1)
            positions = list(range(first, first + count))
        else:
            positions = rng.sample(range(size), count)
        self.errors = [(p, rng.randrange(1, 256)) for p in positions]

    @property
    def verdict(self):
        if not self.errors:
            return EV_NONE
        return EV_FAIL if self.count < 0 else EV_CORR


class Frame:
    """One frame as bat_us1g_pcs hands it on. cut ends it after that many line bytes with bad set,
    and tail moves the bad mark to a lone zero byte that many cycles after the latest byte."""

    def __init__(self, rng, length, llid, disc, fec, mpcp=False, bad=False, cut=None, tail=0, orphan=False):
        self.length = length
        self.llid = llid
        self.disc = disc
        self.fec = fec
        self.bad = bad or cut is not None or orphan
        self.cut = cut
        self.tail = tail
        self.orphan = orphan
        self.segment = 0
        self.start = 0
        self.last_cycle = 0
        self.ident = 0
        wire_llid = BROADCAST if disc else llid
        if orphan:
            self.protected = []
        elif length < MIN_FRAME:
            # the PCS marks a frame under 64 bytes bad, so its content does not matter
            self.protected = preamble(wire_llid) + [rng.getrandbits(8) for _ in range(length)]
        else:
            self.protected = preamble(wire_llid) + ethernet(rng, length, mpcp)
        self.loose = False  # on a line that breaks the gap
        self.blocks = []
        if fec and not orphan:
            for first in range(0, len(self.protected), K):
                self.blocks.append(Block(self.protected[first:first + K]))

    def layout(self):
        """Flags of every byte handed on, in order."""
        if self.orphan:
            return [FIRST | LAST | BAD]
        data = len(self.protected)
        flags = [0] * data + [PARITY_BYTE] * (PARITY * len(self.blocks))
        flags[0] |= FIRST
        flags[data - 1] |= DATA_LAST
        if self.cut is not None:
            flags = flags[:self.cut]
        if not self.tail:
            flags[-1] |= LAST | (BAD if self.bad else 0)
        return flags

    def values(self):
        """Bytes handed on, in the order of layout()."""
        if self.orphan:
            return [0]
        if not self.fec:
            return self.protected
        data = [byte for block in self.blocks for byte in block.received]
        return data + [byte for block in self.blocks for byte in block.received_parity]

    def output(self):
        """Bytes that must leave, and the bad mark."""
        data = []
        failed = False
        for block in self.blocks:
            if block.verdict == EV_CORR:
                data += block.corrected
            else:
                data += block.received
            failed |= block.verdict == EV_FAIL
        return (data if self.fec else self.protected), failed

    def context(self):
        return f"{self.llid:02x} {int(self.disc)} {self.start:010x} {int(self.fec)}"


def encode_frames(frames):
    """Parity by galois, in batches of one block length, then the errors."""
    groups = {}
    for frame in frames:
        for block in frame.blocks:
            groups.setdefault(block.k, []).append(block)
    for k, members in groups.items():
        codewords = RS.encode(GF(np.array([block.data for block in members], dtype=np.uint8)))
        for row, block in enumerate(members):
            block.parity = [int(s) for s in codewords[row, k:]]
    for frame in frames:
        for block in frame.blocks:
            word = block.data + block.parity
            for position, value in block.errors:
                word[position] ^= value
            block.received = word[:block.k]
            block.received_parity = word[block.k:]


def decode_chunk(words):
    decoded, counts = RS.decode(GF(np.array(words, dtype=np.uint8)), output="codeword", errors=True)
    return np.array(decoded, dtype=np.uint8), np.array(counts)


def decode_frames(frames, jobs):
    """galois' verdict and correction of every block beyond 8 errors. Up to 8 the code's distance
    decides, and the sent block is the answer."""
    groups = {}
    for frame in frames:
        for block in frame.blocks:
            if len(block.errors) > T:
                groups.setdefault(block.k, []).append(block)
            elif block.errors:
                block.count = len(block.errors)
                block.corrected = block.data
    work = []
    for members in groups.values():
        for first in range(0, len(members), 250):
            part = members[first:first + 250]
            work.append((part, [block.received + block.received_parity for block in part]))
    if not work:
        return
    decode_chunk(work[0][1][:1])
    if jobs > 1 and len(work) > 1:
        with multiprocessing.get_context("fork").Pool(jobs) as pool:
            results = pool.map(decode_chunk, [words for _, words in work])
    else:
        results = [decode_chunk(words) for _, words in work]
    for (part, _), (decoded, counts) in zip(work, results):
        for row, block in enumerate(part):
            block.count = int(counts[row])
            if block.count >= 0:
                block.corrected = [int(s) for s in decoded[row, :block.k]]


# LINE


class Line:
    """Places the code-groups of each burst on the 16-UI words. A byte is handed on in the
    cycle of the word that holds its last UI, the fixed delay of the PCS left out."""

    def __init__(self, rng):
        self.rng = rng
        self.base_tq = rng.getrandbits(32)
        self.ui = 16 * 4 + rng.randrange(16)
        self.cycles = {}
        self.resets = []
        self.segment = 0
        self.frames = []
        self.count = 0

    def cycle_of(self, group):
        return (self.ui + UI_GROUP * group + UI_GROUP - 1) // UI_CYCLE

    def arrival(self):
        ui = self.base_tq * UI_TQ + self.ui
        tq = (ui // UI_TQ) & 0xFFFFFFFF
        return (tq << 5) | (((ui % UI_TQ) // 4) << 2) | (ui % 4)

    def put(self, cycle, index, flags, frame):
        slot = self.cycles.setdefault(cycle, [])
        assert len(slot) < 2, "more than two bytes in one cycle"
        slot.append((index, flags, frame))

    def frame(self, frame, idle=0, tight=False):
        """The frame from its start, its gap and idle more ordered sets. A tight frame breaks the
        gap: the next start is at the first even position after its last parity byte or /T/."""
        frame.loose = tight
        frame.start = self.arrival()
        frame.segment = self.segment
        frame.ident = self.count
        self.count += 1
        group = 1
        last = None
        parity = 0
        frame.complete = []
        for index, flags in enumerate(frame.layout()):
            last = self.cycle_of(group)
            self.put(last, index, flags, frame)
            group += 1
            if flags & DATA_LAST and frame.fec:
                group += 2
            if flags & PARITY_BYTE:
                parity += 1
                if parity % PARITY == 0:
                    frame.complete.append(last)
        if frame.tail:
            last += frame.tail
            self.put(last, -1, LAST | BAD, frame)
        frame.last_cycle = last
        if frame.orphan:
            length = 2 * (GAP // 2 + 1)
        elif tight:
            data = len(frame.protected)
            length = data + 3 + PARITY * len(frame.blocks) if frame.fec else data + 2
            length += length % 2
        elif frame.fec:
            length = 22 + frame.length + PARITY * len(frame.blocks) + frame.length % 2
        else:
            length = 20 + frame.length + frame.length % 2
        self.ui += UI_GROUP * (length + 2 * idle)
        self.frames.append(frame)

    def burst_gap(self, tq=BURST_GAP_TQ):
        self.ui += tq * UI_TQ + self.rng.randrange(UI_TQ)

    def reset(self, start, cycles):
        """A reset from cycle start, with the next byte in the first cycle after it."""
        self.resets.append((start, cycles))
        self.segment += 1
        # drop what the reset cuts, and place the next frame's first byte in the cycle after it
        for cycle in [c for c in self.cycles if c >= start]:
            del self.cycles[cycle]
        for frame in self.frames:
            if frame.segment == self.segment - 1 and frame.last_cycle >= start:
                frame.lost = True
                frame.complete = [cycle for cycle in frame.complete if cycle < start]
        first = start + cycles
        self.ui = UI_CYCLE * first - UI_GROUP - UI_GROUP + 1 + self.rng.randrange(6)
        assert self.cycle_of(1) == first


# PLANS


def random_llid(rng):
    return rng.randrange(256)


def fec_frame(rng, length, llid, disc=False, errors=None, **options):
    """errors: a count per block, a callable giving one, or None for 0 to 8 at random."""
    frame = Frame(rng, length, llid, disc, True, **options)
    for index, block in enumerate(frame.blocks):
        if callable(errors):
            count = errors(rng, index)
        elif errors is None:
            count = rng.choice([0, 1, 2, 4, 7, 8, 8, rng.randrange(T + 1)])
        else:
            count = errors
        where = rng.choice(["any", "any", "parity", "data", "edges", "burst"])
        if count:
            block.place(rng, count, where)
    return frame


def plain_frame(rng, length, llid, disc=False, **options):
    return Frame(rng, length, llid, disc, False, **options)


def every_block_length(rng):
    """Frame lengths whose last block takes each length 1 to 239 once."""
    lengths = []
    for k in range(1, K + 1):
        blocks = [n for n in range(1, 10) if MIN_FRAME + 7 <= K * (n - 1) + k <= MAX_FRAME + 7]
        lengths.append(K * (rng.choice(blocks) - 1) + k - 7)
    rng.shuffle(lengths)
    return lengths


def plan_correct(rng, line, args):
    lengths = every_block_length(rng)
    lengths += [rng.randrange(MIN_FRAME, MAX_FRAME + 1) for _ in range(max(0, args.count - len(lengths)))]
    llid = random_llid(rng)
    for number, length in enumerate(lengths):
        if number % 40 == 39:
            line.burst_gap()
            llid = random_llid(rng)
        if number % 7 == 3:
            line.frame(plain_frame(rng, rng.randrange(MIN_FRAME, MAX_FRAME + 1), llid), rng.choice([0, 0, 3]))
        line.frame(fec_frame(rng, length, llid), rng.choice([0, 0, 0, 1, 5]))
    # every error count in parity only, in the shortest and longest blocks
    for count in range(1, T + 1):
        line.frame(fec_frame(rng, rng.choice([64, 232, 471]), llid,
                             errors=lambda rng, index, count=count: count), 0)
        frame = line.frames[-1]
        for block in frame.blocks:
            block.place(rng, count, "parity")


def plan_miscorrect(rng, line, args):
    """Codewords of 9 to 12 errors in frames of every length, most of them short to keep the run brief."""
    codewords = 0
    llid = random_llid(rng)
    while codewords < args.count:
        if rng.random() < 0.8:
            length = rng.randrange(MIN_FRAME, K - 7 + 1)
        else:
            length = rng.randrange(MIN_FRAME, MAX_FRAME + 1)
        frame = fec_frame(rng, length, llid, errors=lambda rng, index: rng.randrange(T + 1, T + 5))
        codewords += len(frame.blocks)
        line.frame(frame, 0)
        if frame.ident % 200 == 199:
            line.burst_gap()
            llid = random_llid(rng)


def all_errors(rng, index):
    return rng.randrange(1, T + 1)


def plan_budget(rng, line, args):
    """Back-to-back minimum FEC frames through a long burst, then rounds of a maximum FEC frame
    followed by minimum frames, every codeword with errors so that each verdict shows."""
    llid = random_llid(rng)
    for _ in range(args.count):
        line.frame(fec_frame(rng, MIN_FRAME, llid, errors=all_errors), 0)
    for round_number in range(args.rounds):
        line.burst_gap()
        llid = random_llid(rng)
        line.frame(fec_frame(rng, MAX_FRAME, llid, errors=all_errors), 0)
        follower = round_number % 3
        for _ in range(40):
            if follower == 0 or (follower == 2 and rng.random() < 0.5):
                line.frame(plain_frame(rng, MIN_FRAME, llid), 0)
            else:
                line.frame(fec_frame(rng, MIN_FRAME, llid, errors=all_errors), 0)
    # the fullest correction store, behind a plain maximum frame
    for _ in range(2):
        line.burst_gap()
        line.frame(plain_frame(rng, MAX_FRAME, llid), 0)
        for _ in range(40):
            line.frame(fec_frame(rng, MIN_FRAME, llid, errors=all_errors), 0)
    # back-to-back FEC frames under 64 bytes, bad and never decoded
    line.burst_gap()
    for number in range(200):
        line.frame(fec_frame(rng, 1 + number % (MIN_FRAME - 1), llid, errors=0, bad=True), 0, tight=number % 2 == 1)
    # lines that break the gap behind maximum frames of both kinds, against the queue bound only
    for kind in range(2):
        line.burst_gap()
        leader = fec_frame(rng, MAX_FRAME, llid, errors=all_errors) if kind else plain_frame(rng, MAX_FRAME, llid)
        line.frame(leader, 0, tight=True)
        for _ in range(40):
            line.frame(fec_frame(rng, MIN_FRAME, llid, errors=all_errors), 0, tight=True)
    # maximum frames of both kinds back to back
    line.burst_gap()
    for number in range(6):
        if number % 2:
            line.frame(plain_frame(rng, MAX_FRAME, llid), 0)
        else:
            line.frame(fec_frame(rng, MAX_FRAME, llid, errors=all_errors), 0)


def plan_mixed(rng, line, args):
    """Bursts of different links at the least gap, discovery bursts, PCS errors of every kind."""
    # a maximum FEC frame and a REPORT, then a discovery burst of another link at the least gap
    llid = random_llid(rng)
    line.frame(fec_frame(rng, MAX_FRAME, llid), 0)
    line.frame(fec_frame(rng, MIN_FRAME, llid, mpcp=True), 0)
    line.burst_gap()
    line.frame(plain_frame(rng, MIN_FRAME, (llid + 1) % 256, True, mpcp=True), 0)
    line.frame(fec_frame(rng, MIN_FRAME, (llid + 1) % 256, True, mpcp=True), 0)
    line.burst_gap()
    for burst in range(args.count):
        disc = burst % 4 == 3
        llid = random_llid(rng)
        frames = rng.randrange(1, 8)
        if burst % 5 == 0:
            line.frame(Frame(rng, 0, llid, disc or rng.random() < 0.5, rng.random() < 0.5, orphan=True), 0)
        for number in range(frames):
            fec = rng.random() < 0.5
            length = rng.choice([MIN_FRAME, MIN_FRAME + 1, MAX_FRAME, rng.randrange(MIN_FRAME, MAX_FRAME + 1)])
            choice = rng.random()
            if choice < 0.1:
                # a PCS error that leaves the frame whole, such as an invalid code-group or a /V/
                options = {"bad": True}
            elif choice < 0.2:
                # ended early, by the length limit or by the burst end
                whole = length + 7 + (PARITY * ((length + 7 + K - 1) // K) if fec else 0)
                options = {"cut": rng.randrange(1, whole), "tail": rng.choice([0, 0, 1, 3])}
            else:
                options = {}
            if fec:
                errors = 0 if options else None
                frame = fec_frame(rng, length, llid, disc, errors=errors, **options)
            else:
                frame = plain_frame(rng, length, llid, disc, **options)
            line.frame(frame, rng.choice([0, 0, 1, 4]))
        # the next burst at the least gap, and now and then one more ordered set
        line.burst_gap(BURST_GAP_TQ + rng.choice([0, 0, 1]))
    llid = random_llid(rng)
    # FEC frames under 64 bytes cut in their parity: no run is open, none is decoded
    for length in (1, 30, 56, 63):
        line.frame(fec_frame(rng, length, llid, errors=0, cut=length + 7 + rng.randrange(1, PARITY)), 0)
    line.burst_gap()
    # one block whose 15th parity byte is the last within the limit, and cuts at every 16th
    # parity byte, with errors in the blocks that are complete
    frame = fec_frame(rng, MIN_FRAME + rng.randrange(100), llid, errors=0)
    frame.cut = len(frame.protected) + PARITY - 1
    frame.bad = True
    line.frame(frame, 0)
    for blocks in range(1, 10):
        length = K * blocks - 7 - rng.randrange(min(K - 1, 100))
        length = max(MIN_FRAME, min(MAX_FRAME, length))
        frame = fec_frame(rng, length, llid, errors=all_errors)
        whole = len(frame.blocks)
        frame.cut = len(frame.protected) + PARITY * rng.randrange(1, whole + 1)
        frame.bad = True
        line.frame(frame, 0)


def plan_reset(rng, line, args):
    """Resets while frames arrive, wait for decoding and leave, each followed by a frame in its first cycle."""
    llid = random_llid(rng)
    # the first byte also comes in the first cycle after the reset at power-up
    line.ui = UI_CYCLE - 2 * UI_GROUP + 1 + rng.randrange(6) - UI_CYCLE
    assert line.cycle_of(1) == 0
    for number in range(args.count):
        for _ in range(rng.randrange(2, 6)):
            if rng.random() < 0.6:
                line.frame(fec_frame(rng, rng.randrange(MIN_FRAME, MAX_FRAME + 1), llid), 0)
            else:
                line.frame(plain_frame(rng, rng.randrange(MIN_FRAME, MAX_FRAME + 1), llid), 0)
        # reset inside the last frame, after its end while it is decoded, or during readout
        last = line.frames[-1]
        when = rng.choice([last.last_cycle - rng.randrange(1, 60), last.last_cycle + rng.randrange(1, 120),
                           last.last_cycle + rng.randrange(200, 1200)])
        line.reset(when, rng.choice([1, 1, 3, 16]))
        llid = random_llid(rng)
    line.frame(fec_frame(rng, MAX_FRAME, llid), 0)


PLANS = {
    "correct": plan_correct,
    "miscorrect": plan_miscorrect,
    "budget": plan_budget,
    "mixed": plan_mixed,
    "reset": plan_reset,
}


# FILES


def write(folder, line, mode):
    frames = [frame for frame in line.frames if not getattr(frame, "lost", False)]
    lost = [frame for frame in line.frames if getattr(frame, "lost", False)]
    end = max(line.cycles) + 1 if line.cycles else 1
    totals = {"frames": 0, "drops": 0, "corrected": 0, "symbols": 0, "failed": 0, "codewords": 0, "heavy": 0}

    values = {id(frame): frame.values() for frame in line.frames}
    with open(os.path.join(folder, "stim.txt"), "w") as out:
        resets = sorted(line.resets)
        for cycle in sorted(line.cycles):
            while resets and resets[0][0] <= cycle:
                out.write(f"R {resets[0][0]} {resets[0][1]}\n")
                resets.pop(0)
            items = line.cycles[cycle]
            words = [f"{values[id(frame)][index] if index >= 0 else 0:02x} {flags}" for index, flags, frame in items]
            words += ["00 0"] * (2 - len(items))
            frame = items[0][2]
            out.write(f"C {cycle} {len(items)} {' '.join(words)} {frame.context()}\n")
        for start, cycles in resets:
            out.write(f"R {start} {cycles}\n")

    with open(os.path.join(folder, "expect.txt"), "w") as out:
        out.write(f"M {mode} {end}\n")
        for frame in line.frames:
            # codewords of a frame that a reset cut may still show before the reset
            for index, (block, complete) in enumerate(zip(frame.blocks, frame.complete)):
                if frame.bad and block.errors and len(frame.protected) < 71:
                    sys.exit("a frame under 64 bytes must carry no symbol errors")
                if len(frame.protected) < 71:
                    continue
                read = min(K * (index + 1), len(frame.protected)) - 1
                out.write(f"E {frame.ident} {index} {block.verdict} {max(block.count, 0)} {complete} {read} "
                          f"{frame.segment} {len(block.errors)} {int(frame.loose)} {int(frame.bad)}\n")
                if getattr(frame, "lost", False):
                    continue
                totals["codewords"] += 1
                totals["heavy"] += len(block.errors) > T
                totals["corrected"] += block.verdict == EV_CORR
                totals["symbols"] += max(block.count, 0) if block.verdict == EV_CORR else 0
                totals["failed"] += block.verdict == EV_FAIL
            if getattr(frame, "lost", False):
                continue
            if frame.bad:
                out.write(f"D {frame.ident} {frame.last_cycle} {frame.llid:02x} {int(frame.disc)} {frame.segment}\n")
                totals["drops"] += 1
                continue
            data, failed = frame.output()
            out.write(f"F {frame.ident} {frame.last_cycle} {int(failed)} {frame.context()} {frame.segment} "
                      f"{len(data)} {''.join(f'{b:02x}' for b in data)}\n")
            totals["frames"] += 1
        out.write("Z " + " ".join(f"{totals[key]}" for key in
                                  ("frames", "drops", "corrected", "symbols", "failed", "codewords", "heavy")) + "\n")
    return end, totals, len(lost)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=sorted(PLANS), required=True)
    parser.add_argument("--count", type=int, default=300, help="frames, codewords, bursts or resets, by mode")
    parser.add_argument("--rounds", type=int, default=4, help="maximum frames with minimum frames behind")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + sorted(PLANS).index(args.mode))

    line = Line(rng)
    PLANS[args.mode](rng, line, args)
    encode_frames(line.frames)
    decode_frames(line.frames, max(1, min(args.jobs, os.cpu_count() or 1)))
    end, totals, lost = write(args.out, line, args.mode)
    print(f"{args.mode}: {len(line.frames)} frames ({lost} cut by resets), {totals['codewords']} codewords "
          f"({totals['heavy']} beyond 8 errors, {totals['failed']} failed), {end} cycles")


if __name__ == "__main__":
    main()

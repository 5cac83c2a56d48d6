#!/usr/bin/env python3
import argparse
import random
from pathlib import Path

import galois

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
RS = galois.ReedSolomon(255, 239, field=GF, c=0)

RS_K = 239
RS_PAR = 16
T = 8

# Verdicts of the decoder record
CLEAN, CORRECTED, FAILED = 0, 1, 2

# Byte cadences of the testbench driver
FULL, LINE, RANDOM = 0, 1, 2

STAGE_CYCLES = 48  # spacing of back-to-back codewords


# Shifts of the generator are codewords of weight 17. Errors on 9 to 12 of its
# taps leave a block within 8 of another codeword, which a decoder must take.
GENERATOR = [int(c) for c in RS.generator_poly.coeffs]


class Block:
    def __init__(self, rng, k, errors, parity_only=False, edges=False, near=False):
        self.k = k
        self.errors = errors
        self.gap = 0
        self.cadence = FULL
        self.reset_at = -1
        self.reset_cycles = 0
        self.abort_after = 0  # check bytes handed before an abort, 0 for a whole run
        message = [rng.randrange(256) for _ in range(k)]
        self.sent = [int(s) for s in RS.encode(GF(message))]
        self.received = list(self.sent)
        size = k + RS_PAR
        if near:
            shift = rng.randrange(k)
            first = size - len(GENERATOR) - shift
            taps = [(first + i, c) for i, c in enumerate(GENERATOR) if c]
            flips = rng.sample(taps, errors)
        else:
            if parity_only:
                places = rng.sample(range(k, size), errors)
            elif edges and errors >= 2:
                places = [0, size - 1] + rng.sample(range(1, size - 1), errors - 2)
            else:
                places = rng.sample(range(size), errors)
            flips = [(place, rng.randrange(1, 256)) for place in places]
        for place, value in flips:
            self.received[place] ^= value
        # Check bytes: the parity that galois gives the received data, XORed
        # into the received parity, which is the remainder of the received
        # block by the generator
        again = [int(s) for s in RS.encode(GF(self.received[:k]))]
        self.check = [a ^ r for a, r in zip(again[k:], self.received[k:])]
        if errors <= T:
            self.passed = True
            self.fixes = sorted((u, r ^ c) for u, (r, c) in enumerate(zip(self.received, self.sent)) if r != c)
        else:
            self.reference()

    def reference(self):
        """Verdict and corrections of galois's decoder, for blocks beyond the code's reach."""
        decoded, count = RS.decode(GF(self.received), output="codeword", errors=True)
        self.passed = int(count) >= 0
        self.fixes = []
        if self.passed:
            decoded = [int(s) for s in decoded]
            self.fixes = [(u, r ^ d) for u, (r, d) in enumerate(zip(self.received, decoded)) if r != d]
            if len(self.fixes) != int(count):
                raise SystemExit(f"galois reports {count} errors and changes {len(self.fixes)} bytes")

    def cycles(self):
        return RS_PAR // 2


def pick_length(rng):
    draw = rng.random()
    if draw < 0.2:
        return RS_K
    if draw < 0.3:
        return rng.randint(1, 16)
    return rng.randint(1, RS_K)


def random_block(rng, errors):
    parity_only = errors > 0 and errors <= T and rng.random() < 0.15
    edges = rng.random() < 0.1
    near = errors > T and rng.random() < 0.05
    block = Block(rng, pick_length(rng), errors, parity_only=parity_only, edges=edges, near=near)
    block.cadence = rng.choice([FULL, LINE, RANDOM])
    return block


# MODES


def pace(rng, blocks, largest=8):
    """Spaces the runs as a line can bring them: groups of up to largest blocks whose runs end
    about 10 cycles apart, as the parity of a long frame does, with each group given 48 cycles
    a block before the next. The queue then never holds more than a long frame's blocks."""
    index = 0
    while index < len(blocks):
        size = rng.randint(1, largest)
        group = blocks[index:index + size]
        group[0].gap = (38 * size + 40) if index else 0
        for block in group[1:]:
            block.gap = 2
        index += size


def plan_correct(rng, count):
    blocks = [random_block(rng, rng.randint(0, T)) for _ in range(count)]
    pace(rng, blocks)
    return blocks


def plan_miscorrect(rng, count):
    blocks = [random_block(rng, rng.randint(T + 1, T + 4)) for _ in range(count)]
    pace(rng, blocks)
    return blocks


def plan_backtoback(rng, count):
    """Blocks end exactly STAGE_CYCLES apart, so each stage gets a codeword at its budget."""
    blocks = []
    for _ in range(count):
        k = RS_K if rng.random() < 0.3 else rng.randint(1, RS_K)
        errors = rng.randint(0, T) if rng.random() < 0.9 else rng.randint(T + 1, T + 4)
        blocks.append(Block(rng, k, errors, parity_only=rng.random() < 0.1 and 0 < errors <= T))
    for index, block in enumerate(blocks):
        block.gap = STAGE_CYCLES - block.cycles() if index else 0
    return blocks


def plan_reset(rng, count):
    """Resets inside a block, between blocks and while earlier blocks are being solved."""
    blocks = plan_correct(rng, count)
    for block in blocks[3::7]:
        block.reset_at = rng.randint(0, block.cycles() + 100)
        block.reset_cycles = rng.randint(1, 4)
    return blocks


def plan_abort(rng, count):
    """Runs aborted after 1 to 15 check bytes, each followed by a whole run in the next cycle."""
    blocks = plan_correct(rng, count)
    aborts = 0
    for index, block in enumerate(blocks[:-1]):
        if blocks[index + 1].gap == 2 and rng.random() < 0.5:
            block.abort_after = 1 + aborts % 15
            blocks[index + 1].gap = 0
            aborts += 1
    return blocks


PLANS = {"correct": plan_correct, "miscorrect": plan_miscorrect, "backtoback": plan_backtoback, "reset": plan_reset,
         "abort": plan_abort}


def write(folder, mode, blocks):
    lines = [f"M {mode}"]
    for index, block in enumerate(blocks):
        lines.append(f"B {index} {block.k} {block.errors} {block.gap} {block.cadence} {block.reset_at} "
                     f"{block.reset_cycles} {block.abort_after}")
        lines.append("D " + "".join(f"{byte:02x}" for byte in block.check))
        verdict = (CLEAN if not block.fixes else CORRECTED) if block.passed else FAILED
        fixes = " ".join(f"{offset:02x} {value:02x}" for offset, value in block.fixes)
        lines.append(f"X {verdict} {len(block.fixes)} {fixes}".rstrip())
    Path(folder, "blocks.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=sorted(PLANS), required=True)
    parser.add_argument("--count", type=int, default=400, help="blocks")
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + sorted(PLANS).index(args.mode))

    blocks = PLANS[args.mode](rng, args.count)
    write(args.out, args.mode, blocks)
    heavy = [block for block in blocks if block.errors > T]
    wrong = sum(1 for block in heavy if block.passed)
    print(f"{args.mode}: {len(blocks)} blocks, {len(heavy)} beyond {T} errors, of which galois "
          f"miscorrects {wrong}")


if __name__ == "__main__":
    main()

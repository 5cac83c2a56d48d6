#!/usr/bin/env python3

import argparse
import os
import random

import galois

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
RS = galois.ReedSolomon(255, 223, field=GF, alpha=GF(2), c=0)

BK_DATA, BK_LAST_DATA, BK_PARITY = 0, 1, 2
EV_OK, EV_CORR, EV_FAIL = 0, 1, 2
PARITY_HEADERS = (0b00, 0b11, 0b11, 0b00)


def data_symbols(k):
    return (65 * k + 7) // 8


def encode(blocks):
    """Codeword mapping of the interface specification: parity blocks of k data blocks."""
    bits = []
    for block in blocks:
        bits.append(block & 1)
        bits.extend((block >> (2 + i)) & 1 for i in range(64))
    count = data_symbols(len(blocks))
    bits.extend([0] * (8 * count - len(bits)))
    message = [sum(bits[8 * n + b] << b for b in range(8)) for n in range(count)]
    parity = [int(s) for s in RS.encode(GF(message))[count:]]
    out = []
    for q in range(4):
        block = PARITY_HEADERS[q]
        for i in range(8):
            block |= parity[8 * q + i] << (2 + 8 * i)
        out.append(block)
    return out


def flip_symbol(data, parity, k, position, value):
    """XOR value into transmitted symbol position (0 is the first symbol on the line)."""
    count = data_symbols(k)
    if position >= count:
        q, i = divmod(position - count, 8)
        parity[q] ^= value << (2 + 8 * i)
        return
    for b in range(8):
        if (value >> b) & 1:
            block, offset = divmod(8 * position + b, 65)
            data[block] ^= 1 << (0 if offset == 0 else offset + 1)


def symbol_value(rng, k, position):
    """Nonzero error value that touches only transmitted bits."""
    count = data_symbols(k)
    mask = 0xFF
    if position == count - 1:
        mask = (1 << (8 - (8 * count - 65 * k))) - 1
    value = 0
    while value == 0:
        value = rng.randrange(1, 256) & mask
    return value


class Stream:
    def __init__(self, rng):
        self.rng = rng
        self.cycles = []  # [rst, slot0, slot1, tag]
        self.pending = []  # blocks of the cycle being filled
        self.tag = 0
        self.expected = []  # (cycle, block, bad, burst_start, burst_end)
        self.events = []  # (code, symbols)
        self.tags = []
        self.codewords = [0, 0, 0]

    def flush(self):
        while self.pending:
            pair = self.pending[:2]
            self.pending = self.pending[2:]
            while len(pair) < 2:
                pair.append(None)
            self.cycles.append([0, pair[0], pair[1], self.tag])

    def idle(self, count):
        self.flush()
        for _ in range(count):
            self.cycles.append([0, None, None, 0])

    def reset(self, count):
        self.flush()
        for _ in range(count):
            self.cycles.append([1, None, None, 0])

    def skip_slot(self):
        """Start the next block in slot 1."""
        self.flush()
        self.pending.append(None)

    def add(self, block, kind, cw_start, burst_start, burst_end, expect):
        if len(self.pending) == 2:
            self.flush()
        cycle = len(self.cycles)
        self.pending.append((block, kind, cw_start, burst_start, burst_end))
        if burst_start:
            self.tags.append((cycle, self.tag))
        if expect is not None:
            self.expected.append((cycle,) + expect)

    def burst(self, codewords, slot1=False, cut=None):
        """codewords: (k, errors, parity_only, header_flips) each, or a list of block kinds for a
        codeword framed wrongly, which must fail. cut: index of the last block of the last codeword."""
        self.flush()
        if slot1:
            self.skip_slot()
        self.tag = self.rng.getrandbits(108)
        plan = []
        for word in codewords:
            if isinstance(word, list):
                data = [(self.rng.getrandbits(64) << 2) | self.rng.choice((0b10, 0b01)) for _ in word]
                plan.append((data, data, word, 17))
                continue
            k, errors, parity_only, header_flips = word
            data = [(self.rng.getrandbits(64) << 2) | self.rng.choice((0b10, 0b01)) for _ in range(k)]
            parity = encode(data)
            rx_data = list(data)
            count = data_symbols(k)
            span = range(count, count + 32) if parity_only else range(count + 32)
            for position in self.rng.sample(list(span), errors):
                flip_symbol(rx_data, parity, k, position, symbol_value(self.rng, k, position))
            for b in self.rng.sample(range(k), min(header_flips, k)):
                rx_data[b] ^= 0b10
            kinds = [BK_DATA] * (k - 1) + [BK_LAST_DATA] + [BK_PARITY] * 4
            plan.append((data, rx_data + parity, kinds, errors))

        first = True
        for n, (data, received, kinds, errors) in enumerate(plan):
            last_cw = n == len(plan) - 1
            stop = len(kinds) - 1
            if cut is not None and last_cw:
                stop = cut
            passes = errors <= 16 and not (cut is not None and last_cw)
            ends_in_parity = last_cw and kinds[stop] == BK_PARITY
            for b in range(stop + 1):
                kind = kinds[b]
                end = last_cw and b == stop
                expect = None
                if kind != BK_PARITY:
                    out = data[b] if passes else received[b]
                    last = (end and kind != BK_PARITY) or (ends_in_parity and kind == BK_LAST_DATA)
                    expect = (out, 0 if passes else 1, 1 if first else 0, 1 if last else 0)
                self.add(received[b], kind, b == 0, first, end, expect)
                first = False
            if passes:
                code = EV_OK if errors == 0 else EV_CORR
                self.events.append((code, errors))
            else:
                code = EV_FAIL
                self.events.append((code, 0))
            self.codewords[code] += 1
        self.flush()

    def orphans(self, count):
        """Data blocks of a burst with no codeword start: they leave as received, marked bad."""
        self.flush()
        self.tag = self.rng.getrandbits(108)
        for b in range(count):
            block = (self.rng.getrandbits(64) << 2) | self.rng.choice((0b10, 0b01))
            end = b == count - 1
            self.add(block, BK_DATA, False, b == 0, end, (block, 1, int(b == 0), int(end)))
        self.flush()

    def write(self, folder):
        with open(os.path.join(folder, "us_fec_in.txt"), "w") as out:
            for rst, slot0, slot1, tag in self.cycles:
                words = [str(rst)]
                for slot in (slot0, slot1):
                    if slot is None:
                        words += ["0", "0", "0", "0", "0", "0"]
                    else:
                        block, kind, cw_start, burst_start, burst_end = slot
                        flags = [int(cw_start), int(burst_start), int(burst_end)]
                        words += ["1", str(kind)] + [str(flag) for flag in flags] + [f"{block:x}"]
                words.append(f"{tag:x}")
                out.write(" ".join(words) + "\n")
        with open(os.path.join(folder, "us_fec_exp.txt"), "w") as out:
            for cycle, block, bad, burst_start, burst_end in self.expected:
                out.write(f"{cycle} {block:x} {bad} {burst_start} {burst_end}\n")
        with open(os.path.join(folder, "us_fec_evt.txt"), "w") as out:
            for code, symbols in self.events:
                out.write(f"{code} {symbols}\n")
        with open(os.path.join(folder, "us_fec_tag.txt"), "w") as out:
            for cycle, tag in self.tags:
                out.write(f"{cycle} {tag:x}\n")


def random_codeword(rng, k):
    errors = rng.choice((0, 0, rng.randint(1, 16), 16))
    return (k, errors, False, rng.choice((0, 0, 1)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--long", type=int, default=210, help="codewords in the back-to-back burst")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stream = Stream(rng)

    stream.idle(4)

    # Short bursts, every last-codeword size class, both start slots
    for k_last in (1, 2, 7, 8, 9, 16, 26, 27):
        count = rng.randint(1, 3)
        words = [random_codeword(rng, 27) for _ in range(count - 1)] + [random_codeword(rng, k_last)]
        stream.burst(words, slot1=rng.random() < 0.3)
        stream.idle(rng.randint(10, 30))

    # Errors only in parity, in a shortened last codeword
    stream.burst([(27, 3, True, 0), (5, 16, True, 0)])
    stream.idle(12)

    # Back-to-back codewords at full rate
    words = [random_codeword(rng, 27) for _ in range(args.long - 1)]
    words.append(random_codeword(rng, rng.randint(1, 27)))
    stream.burst(words)
    stream.idle(15)

    # Beyond the correction limit
    words = [(27, rng.randint(17, 24), False, 0) for _ in range(6)] + [(rng.randint(1, 27), 17, False, 0)]
    stream.burst(words, slot1=True)
    stream.idle(20)

    # Cut inside the data, then inside the parity
    stream.burst([random_codeword(rng, 27), random_codeword(rng, 27)], cut=12)
    stream.idle(20)
    stream.burst([random_codeword(rng, 27), random_codeword(rng, 27)], cut=28)
    stream.idle(20)

    # Framing the burst receiver never sends: a codeword start inside a codeword,
    # a data block after the last, 28 data blocks, parity with no last data
    # block, and a burst with no codeword start
    stream.burst([[BK_DATA] * 10, random_codeword(rng, 27)])
    stream.idle(20)
    stream.burst([[BK_DATA] * 4 + [BK_LAST_DATA, BK_DATA] + [BK_PARITY] * 4])
    stream.idle(20)
    stream.burst([random_codeword(rng, 27), random_codeword(rng, 27), [BK_DATA] * 27 + [BK_PARITY] * 4,
                  [BK_DATA] * 27 + [BK_LAST_DATA] + [BK_PARITY] * 4, random_codeword(rng, 27)])
    stream.idle(20)
    stream.orphans(7)
    stream.idle(20)

    # Reset after the burst's last verdict but before its last blocks leave
    stream.burst([random_codeword(rng, 27), random_codeword(rng, 10)])
    stream.idle(52)
    stream.reset(3)
    stream.idle(5)
    stream.burst([random_codeword(rng, 27), random_codeword(rng, 3)])
    stream.idle(100)

    stream.write(args.out)
    print(f"cycles {len(stream.cycles)}, data blocks {len(stream.expected)}, "
          f"codewords ok {stream.codewords[0]} corrected {stream.codewords[1]} failed {stream.codewords[2]}")


if __name__ == "__main__":
    main()

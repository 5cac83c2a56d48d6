#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import random

import galois
import numpy as np

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
RS = galois.ReedSolomon(255, 223, field=GF, c=0)

CW_DATA = 27
RS_K = 223
RS_PAR = 32
T = 16

BK_DATA, BK_LAST_DATA, BK_PARITY = 0, 1, 2
EV_OK, EV_CORR, EV_FAIL = 0, 1, 2

# Decoder figures of the specification
LATENCY = 56  # cycles from input to output
REUSE_CYCLES = 17  # least spacing of the first pairs of two codewords in one lane
TAG_ENTRIES = 8  # bursts that can hold a tag
TAG_WINDOW = LATENCY - 2  # cycles before a burst's first block in which tagged bursts hold an entry
SPACING_BLOCKS = 34  # least distance to the codeword two places back that is decoded in full
PARITY_HEADERS = (0b00, 0b11, 0b11, 0b00)
MASK65 = (1 << 65) - 1


# CODEWORD MAPPING


def message_symbols(k):
    return (65 * k + 7) // 8


def reduce_block(block):
    return (block & 1) | ((block >> 2) << 1)


def blocks_to_symbols(blocks):
    """Transmitted message symbols 223 - S to 222, first symbol first."""
    stream = 0
    for index, block in enumerate(blocks):
        stream |= reduce_block(block) << (65 * index)
    count = message_symbols(len(blocks))
    return [(stream >> (8 * n)) & 0xFF for n in range(count)]


def symbols_to_blocks(symbols, templates):
    """Inverse mapping. Block bit 1 is not protected, so it is taken from the template."""
    stream = 0
    for n, symbol in enumerate(symbols):
        stream |= symbol << (8 * n)
    blocks = []
    for index, template in enumerate(templates):
        reduced = (stream >> (65 * index)) & MASK65
        blocks.append((reduced & 1) | (template & 2) | ((reduced >> 1) << 2))
    return blocks


def parity_blocks(parity, headers=PARITY_HEADERS):
    blocks = []
    for q in range(4):
        payload = 0
        for i in range(8):
            payload |= parity[8 * q + i] << (8 * i)
        blocks.append(headers[q] | (payload << 2))
    return blocks


def parity_symbols(blocks):
    return [(blocks[j // 8] >> (2 + 8 * (j % 8))) & 0xFF for j in range(RS_PAR)]


def encode(message_blocks):
    """Parity of k data blocks, from galois on the shortened code."""
    symbols = blocks_to_symbols(message_blocks)
    codeword = RS.encode(GF(symbols))
    return [int(s) for s in codeword[len(symbols):]]


def self_check(rng):
    """The shortened encoding must equal the full encoding with leading zero symbols."""
    blocks = [random_block(rng) for _ in range(5)]
    symbols = blocks_to_symbols(blocks)
    full = RS.encode(GF([0] * (RS_K - len(symbols)) + symbols))
    assert [int(s) for s in full[RS_K:]] == encode(blocks)
    assert symbols_to_blocks(symbols, blocks) == blocks
    parity = encode(blocks)
    assert parity_symbols(parity_blocks(parity)) == parity


# CODEWORDS


def random_block(rng):
    header = 0b10 if rng.random() < 0.75 else 0b01
    return header | (rng.getrandbits(64) << 2)


class Codeword:
    """One codeword as sent on the line.

    cut: the burst ends inside the data, which then carries whatever the line held.
    kinds: block kinds of a framing that the burst receiver never sends.
    stop: the burst is cut after this block of an encoded codeword.
    data_flips: data blocks whose unprotected header bit 1 is flipped on the line.
    """

    def __init__(self, rng, k, errors, parity_only=False, header_flips=0, cut=False, edges=False, kinds=None,
                 stop=None, data_flips=0):
        self.k = len(kinds) if kinds else k
        self.edges = edges
        self.cut = cut
        self.kinds = kinds
        self.stop = stop
        self.broken = cut or kinds is not None or stop is not None
        self.errors = 0 if (cut or kinds) else errors
        self.heavy = self.errors > T and not self.broken
        self.parity_only = parity_only
        self.header_flips = header_flips
        self.data_flips = data_flips
        self.sent = [random_block(rng) for _ in range(self.k)]
        self.parity_sent = []
        self.parity_received = []
        self.received = list(self.sent)
        if cut:
            # an unfinished codeword carries whatever the line held
            noisy = [block ^ (rng.getrandbits(66) & ~2) if rng.random() < 0.3 else block for block in self.sent]
            self.received = noisy

    @property
    def encoded(self):
        return not (self.cut or self.kinds)

    def corrupt(self, rng, parity):
        self.parity_sent = parity_blocks(parity)
        symbols = blocks_to_symbols(self.sent) + parity
        count = len(symbols)
        last_message = count - RS_PAR - 1
        pad = 8 * message_symbols(self.k) - 65 * self.k

        first = count - RS_PAR if self.parity_only else 0
        positions = rng.sample(range(first, count), self.errors)
        if self.edges:
            # both ends of the message and of the parity, the rest at random
            chosen = [0, last_message, count - RS_PAR, count - 1]
            others = [p for p in range(count) if p not in chosen]
            positions = chosen + rng.sample(others, self.errors - len(chosen))
        for position in positions:
            # pad bits of the last message symbol are never sent, so no error can land there
            mask = 0xFF >> pad if position == last_message else 0xFF
            value = 0
            while value == 0:
                value = rng.randrange(1, 256) & mask
            symbols[position] ^= value

        self.received = symbols_to_blocks(symbols[: count - RS_PAR], self.sent)
        for index in rng.sample(range(self.k), min(self.data_flips, self.k)):
            self.received[index] ^= 0b10
        headers = list(PARITY_HEADERS)
        for q in rng.sample(range(4), self.header_flips):
            headers[q] ^= rng.choice([1, 2, 3])
        self.parity_received = parity_blocks(symbols[count - RS_PAR :], headers)
        self.symbols_received = symbols

    def line(self):
        """Blocks and kinds as the burst receiver hands them on."""
        if self.kinds:
            return list(zip(self.received, self.kinds))
        kinds = [BK_DATA] * self.k
        if not self.cut or self.k == CW_DATA:
            kinds[-1] = BK_LAST_DATA
        blocks = list(zip(self.received, kinds)) + [(block, BK_PARITY) for block in self.parity_received]
        if self.stop is not None:
            blocks = blocks[: self.stop + 1]
        return blocks

    def expected(self, checked):
        """Expected data blocks, bad mark, event and corrected symbol count."""
        if self.broken:
            return self.received, True, EV_FAIL, 0
        if self.errors == 0:
            return self.sent, False, EV_OK, 0
        if self.errors <= T:
            return self.sent, False, EV_CORR, self.errors
        decoded, count = checked
        if count < 0:
            return self.received, True, EV_FAIL, 0
        # Another codeword lies within 16 symbols, so any bounded-distance decoder lands on it.
        data = symbols_to_blocks(decoded[: len(decoded) - RS_PAR], self.sent)
        return data, False, EV_CORR, count


def encode_all(codewords, rng):
    """Encodes with galois in batches of one length, then applies the errors."""
    groups = {}
    for codeword in codewords:
        if codeword.encoded:
            groups.setdefault(codeword.k, []).append(codeword)
    parities = {}
    for k, members in groups.items():
        messages = GF(np.array([blocks_to_symbols(c.sent) for c in members], dtype=np.uint8))
        encoded = RS.encode(messages)
        for row, codeword in enumerate(members):
            parities[id(codeword)] = [int(s) for s in encoded[row, messages.shape[1]:]]
    for codeword in codewords:
        if codeword.encoded:
            codeword.corrupt(rng, parities[id(codeword)])


def decode_chunk(chunk):
    received = GF(np.array(chunk, dtype=np.uint8))
    decoded, counts = RS.decode(received, output="codeword", errors=True)
    return np.array(decoded, dtype=np.uint8), np.array(counts)


def check_heavy(codewords, jobs):
    """Decodes every codeword beyond 16 errors with galois, grouped by length."""
    groups = {}
    for codeword in codewords:
        if codeword.heavy:
            groups.setdefault(codeword.k, []).append(codeword)
    work = []
    for members in groups.values():
        for first in range(0, len(members), 200):
            part = members[first : first + 200]
            work.append((part, [c.symbols_received for c in part]))
    if not work:
        return
    # compile galois' decoder once, before the processes are forked
    decode_chunk(work[0][1][:1])
    # galois takes about 10 ms a codeword here, so the work is spread over processes
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        results = pool.map(decode_chunk, [symbols for _, symbols in work])
    for (part, _), (decoded, counts) in zip(work, results):
        for row, codeword in enumerate(part):
            codeword.checked = ([int(s) for s in decoded[row]], int(counts[row]))


# BURSTS


class Burst:
    """Codewords of one burst. gap counts idle cycles before it, or with offset set, the
    burst starts exactly that many block slots after the previous one ends. orphans
    are data blocks of a burst with no codeword start."""

    def __init__(self, codewords, start_slot, gap, tag, offset=None, orphans=()):
        self.codewords = codewords
        self.start_slot = start_slot
        self.gap = gap
        self.tag = tag
        self.offset = offset
        self.orphans = orphans


class Reset:
    """Idle cycles, then a reset of the given length."""

    def __init__(self, gap, cycles):
        self.gap = gap
        self.cycles = cycles


def random_tag(rng):
    return (
        rng.randrange(256),
        rng.randrange(2),
        rng.getrandbits(32),
        rng.randrange(5),
        rng.randrange(33),
        rng.getrandbits(58),
    )


def error_count(rng, light_weights=True):
    if light_weights:
        return rng.choice([0, 0, 1, 2, 3, 8, 15, 16, 16, rng.randrange(0, 17)])
    return rng.randrange(17, 25)


def burst_of(rng, lengths, errors, gap, **options):
    codewords = [Codeword(rng, k, e, **options) for k, e in zip(lengths, errors)]
    return Burst(codewords, rng.randrange(2), gap, random_tag(rng))


def lengths_for(rng, codewords, last=None):
    lengths = [CW_DATA] * (codewords - 1)
    lengths.append(last if last is not None else rng.choice([CW_DATA, rng.randrange(1, CW_DATA + 1)]))
    return lengths


def plan_correct(rng, args):
    bursts = []
    total = 0
    while total < args.count:
        count = rng.choice([1, 1, 2, 3, 5, 9])
        lengths = lengths_for(rng, count)
        errors = [error_count(rng) for _ in lengths]
        flips = rng.choice([0, 0, 1, 4])
        bursts.append(burst_of(rng, lengths, errors, rng.randrange(1, 40), header_flips=flips))
        total += count
    # every error count at both ends of the code
    for errors in range(T + 1):
        bursts.append(burst_of(rng, [CW_DATA, 1], [errors, errors], rng.randrange(1, 8)))
    return bursts


def plan_miscorrect(rng, args):
    bursts = []
    heavy = 0
    while heavy < args.count:
        count = min(rng.choice([1, 2, 4, 8, 16]), args.count - heavy)
        lengths = lengths_for(rng, count)
        errors = []
        for _ in lengths:
            # one light codeword in five keeps the decoder switching between pass and fail
            errors.append(error_count(rng) if rng.random() < 0.2 else error_count(rng, False))
        heavy += sum(1 for e in errors if e > T)
        bursts.append(burst_of(rng, lengths, errors, rng.randrange(1, 24)))
    return bursts


def plan_latency(rng, args):
    bursts = []
    for _ in range(args.count):
        count = rng.choice([1, 1, 1, 2, 3])
        lengths = lengths_for(rng, count, rng.choice([1, 2, 13, 26, 27, None]))
        errors = [error_count(rng) if rng.random() < 0.85 else error_count(rng, False) for _ in lengths]
        gap = rng.choice([0, 0, 1, 2, 5, 30, 200])
        bursts.append(burst_of(rng, lengths, errors, gap))
    return bursts


def plan_backtoback(rng, args):
    bursts = []
    for count in (args.count, 3, args.count // 4):
        lengths = lengths_for(rng, count, rng.randrange(1, CW_DATA))
        errors = []
        for n in range(count):
            if n % 23 == 11:
                errors.append(error_count(rng, False))
            else:
                errors.append(rng.choice([1, 5, 9, 16, rng.randrange(1, 17)]))
        bursts.append(burst_of(rng, lengths, errors, 0))
    return bursts


def plan_shortened(rng, args):
    bursts = []
    for k in range(1, CW_DATA + 1):
        bursts.append(burst_of(rng, [k], [rng.randrange(1, T + 1)], rng.randrange(0, 6)))
        bursts.append(burst_of(rng, [k], [rng.randrange(1, T + 1)], rng.randrange(0, 6), parity_only=True))
        bursts.append(burst_of(rng, [CW_DATA, k], [rng.randrange(0, T + 1), T], 0))
        bursts.append(burst_of(rng, [k], [0], 1))
        bursts.append(burst_of(rng, [CW_DATA, CW_DATA, k], [3, 0, error_count(rng, False)], 2))
        bursts.append(burst_of(rng, [k], [rng.choice([4, 9, T])], 0, edges=True))
    bursts.append(burst_of(rng, [1], [T], 0, parity_only=True))
    bursts.append(burst_of(rng, [CW_DATA], [T], 0, parity_only=True))
    return bursts


def plan_cut(rng, args):
    bursts = []
    for n in range(args.count):
        full = rng.choice([0, 0, 1, 3])
        lengths = [CW_DATA] * full
        errors = [error_count(rng) for _ in lengths]
        burst = burst_of(rng, lengths, errors, rng.randrange(0, 20))
        burst.codewords.append(Codeword(rng, rng.randrange(1, CW_DATA), 0, cut=True))
        bursts.append(burst)
        if n % 3 == 0:
            bursts.append(burst_of(rng, [rng.randrange(1, CW_DATA + 1)], [error_count(rng)], rng.randrange(0, 20)))
    return bursts


def plan_reset(rng, args):
    plan = []
    for _ in range(args.count):
        for _ in range(rng.randrange(1, 4)):
            lengths = lengths_for(rng, rng.randrange(1, 6))
            plan.append(burst_of(rng, lengths, [error_count(rng) for _ in lengths], rng.randrange(0, 20)))
        # reset after a random number of cycles into the next burst
        lengths = lengths_for(rng, rng.randrange(2, 8))
        burst = burst_of(rng, lengths, [error_count(rng) for _ in lengths], 0)
        burst.reset_after = rng.randrange(1, 15 * len(lengths))
        plan.append(burst)
        # the next burst starts in the first cycle after the reset
        lengths = lengths_for(rng, rng.randrange(1, 4))
        plan.append(burst_of(rng, lengths, [error_count(rng) for _ in lengths], 0))
    lengths = lengths_for(rng, 3)
    plan.append(burst_of(rng, lengths, [error_count(rng) for _ in lengths], 10))
    return plan


def smoke_codeword(rng, k, **options):
    return Codeword(rng, k, rng.choice([0, 0, rng.randint(1, T), T]), data_flips=rng.choice([0, 0, 1]), **options)


def plan_smoke(rng, args):
    plan = []
    gap = 4
    # Short bursts, every last-codeword size class, both start slots
    for k_last in (1, 2, 7, 8, 9, 16, 26, 27):
        words = [smoke_codeword(rng, CW_DATA) for _ in range(rng.randint(1, 3) - 1)]
        words.append(smoke_codeword(rng, k_last))
        plan.append(Burst(words, int(rng.random() < 0.3), gap, random_tag(rng)))
        gap = rng.randint(10, 30)

    # Errors only in parity, in a shortened last codeword
    words = [Codeword(rng, CW_DATA, 3, parity_only=True), Codeword(rng, 5, T, parity_only=True)]
    plan.append(Burst(words, 0, gap, random_tag(rng)))

    # Back-to-back codewords at full rate
    words = [smoke_codeword(rng, CW_DATA) for _ in range(args.count - 1)]
    words.append(smoke_codeword(rng, rng.randint(1, CW_DATA)))
    plan.append(Burst(words, 0, 12, random_tag(rng)))

    # Beyond the correction limit
    words = [Codeword(rng, CW_DATA, rng.randint(17, 24)) for _ in range(6)]
    words.append(Codeword(rng, rng.randint(1, CW_DATA), 17))
    plan.append(Burst(words, 1, 15, random_tag(rng)))

    # Cut inside the data, then inside the parity
    for stop in (12, 28):
        words = [smoke_codeword(rng, CW_DATA), smoke_codeword(rng, CW_DATA, stop=stop)]
        plan.append(Burst(words, 0, 20, random_tag(rng)))

    # Framing the burst receiver never sends: a codeword start inside a codeword,
    # a data block after the last, 28 data blocks, parity with no last data
    # block, and a burst with no codeword start
    plan.append(Burst([Codeword(rng, 0, 0, kinds=[BK_DATA] * 10), smoke_codeword(rng, CW_DATA)], 0, 20,
                      random_tag(rng)))
    kinds = [BK_DATA] * 4 + [BK_LAST_DATA, BK_DATA] + [BK_PARITY] * 4
    plan.append(Burst([Codeword(rng, 0, 0, kinds=kinds)], 0, 20, random_tag(rng)))
    words = [smoke_codeword(rng, CW_DATA), smoke_codeword(rng, CW_DATA),
             Codeword(rng, 0, 0, kinds=[BK_DATA] * CW_DATA + [BK_PARITY] * 4),
             Codeword(rng, 0, 0, kinds=[BK_DATA] * CW_DATA + [BK_LAST_DATA] + [BK_PARITY] * 4),
             smoke_codeword(rng, CW_DATA)]
    plan.append(Burst(words, 0, 20, random_tag(rng)))
    plan.append(Burst([], 0, 20, random_tag(rng), orphans=[random_block(rng) for _ in range(7)]))

    # Reset after the burst's last verdict but before its last blocks leave
    plan.append(Burst([smoke_codeword(rng, CW_DATA), smoke_codeword(rng, 10)], 0, 20, random_tag(rng)))
    plan.append(Reset(52, 3))
    plan.append(Burst([smoke_codeword(rng, CW_DATA), smoke_codeword(rng, 3)], 0, 5, random_tag(rng)))
    return plan


def tight_errors(rng):
    return rng.choice([1, 5, 9, 15, T, T, rng.randrange(0, T + 1)])


def single(rng, k, offset):
    return Burst([Codeword(rng, k, tight_errors(rng))], 0, 0, random_tag(rng), offset=offset)


def plan_spacing(rng, args):
    """Codewords at the least spacing decoded in full, one block closer and one further."""
    plan = []
    for _ in range(args.count):
        for distance in (SPACING_BLOCKS - 1, SPACING_BLOCKS, SPACING_BLOCKS + 1):
            for slot in (0, 1):
                # first codeword alone in its burst, or the last of two
                lead = rng.random() < 0.4
                first_k = rng.randint(1, 12)
                second_k = rng.randint(1, min(12, distance - first_k - 8))
                second_at = rng.randint(first_k + 4, distance - second_k - 4)
                words = [Codeword(rng, CW_DATA, tight_errors(rng))] if lead else []
                words.append(Codeword(rng, first_k, tight_errors(rng)))
                plan.append(Burst(words, slot ^ int(lead), rng.randint(40, 60), random_tag(rng)))
                plan.append(single(rng, second_k, second_at - first_k - 4))
                third = Codeword(rng, rng.randint(1, CW_DATA), tight_errors(rng))
                plan.append(Burst([third], 0, 0, random_tag(rng), offset=distance - second_at - second_k - 4))

        # trains in which every codeword has the same distance to the one two places back
        for distance in (SPACING_BLOCKS - 1, SPACING_BLOCKS, SPACING_BLOCKS + 1):
            steps = (distance // 2, distance - distance // 2)
            plan.append(Burst([Codeword(rng, 1, tight_errors(rng))], rng.randrange(2), 50, random_tag(rng)))
            length = 5
            for n in range(24):
                step = steps[n % 2]
                k = rng.randint(1, min(steps) - 4)
                plan.append(single(rng, k, step - length))
                length = k + 4
    return plan


def cut_word(rng, k):
    return Codeword(rng, k, 0, cut=True)


def plan_overlap(rng, args):
    """Cut and colliding bursts closer than the decoder can take, which must be marked."""
    plan = []
    for _ in range(args.count):
        # A codeword cut after one to four blocks, then the next burst at once
        for cut, slot in ((1, 0), (2, 1), (3, 0), (3, 1), (4, 1), (4, 0)):
            words = [Codeword(rng, CW_DATA, tight_errors(rng)), cut_word(rng, cut)]
            plan.append(Burst(words, slot, rng.randint(40, 60), random_tag(rng)))
            count = rng.choice([1, 2])
            lengths = lengths_for(rng, count)
            plan.append(Burst([Codeword(rng, k, tight_errors(rng)) for k in lengths], 0, 0, random_tag(rng),
                              offset=0))

        # Bursts cut after a few blocks each, one after another, then whole ones
        for blocks in (2, 3, 4):
            plan.append(Burst([cut_word(rng, blocks)], 0, rng.randint(60, 80), random_tag(rng)))
            for _ in range(rng.randint(8, 12)):
                plan.append(Burst([cut_word(rng, blocks)], 0, 0, random_tag(rng), offset=blocks % 2))
            for _ in range(6):
                plan.append(single(rng, rng.randint(1, 8), rng.choice([0, 2])))
            # the tag FIFO drains at a fixed time after the run
            plan.append(Burst([Codeword(rng, rng.randint(1, CW_DATA), tight_errors(rng))], 0,
                              rng.randint(20, 40), random_tag(rng)))

        # Shortened codewords back to back at the least line spacing and closer
        for offset in (2, 0):
            plan.append(Burst([Codeword(rng, 1, tight_errors(rng))], rng.randrange(2), rng.randint(60, 80),
                              random_tag(rng)))
            for _ in range(rng.randint(10, 16)):
                plan.append(single(rng, rng.choice([1, 1, 2, 3, 5, 9]), offset))
    return plan


# Seeds the random stream of each mode, in the order the modes were added
MODE_SALT = ["backtoback", "correct", "cut", "latency", "miscorrect", "reset", "shortened", "smoke", "spacing",
             "overlap"]

PLANS = {
    "correct": plan_correct,
    "miscorrect": plan_miscorrect,
    "latency": plan_latency,
    "backtoback": plan_backtoback,
    "shortened": plan_shortened,
    "cut": plan_cut,
    "reset": plan_reset,
    "smoke": plan_smoke,
    "spacing": plan_spacing,
    "overlap": plan_overlap,
}


# SCHEDULE


def min_spacing_gap(starts, cycle, slot):
    """Idle cycles needed so that a codeword starting at (cycle, slot) keeps the 15.5-cycle rate.

    Two codewords apart must be at least 31 cycles, one apart at least 16 across a burst boundary.
    """
    need = 0
    if starts:
        need = max(need, starts[-1] + 16 - cycle)
    if len(starts) >= 2:
        need = max(need, starts[-2] + 31 - cycle)
    return max(0, need)


class Placed:
    """A block on the input: item fields, its cycle and slot."""

    def __init__(self, block, kind, cw_start, burst_start, owner, position):
        self.block = block
        self.kind = kind
        self.cw_start = cw_start
        self.burst_start = burst_start
        self.burst_end = False
        self.last_data = False
        self.owner = owner
        self.position = position
        self.cycle = None
        self.slot = None


def place(plan, reset_cycles):
    """Puts every block in its cycle and slot. Returns rows and the bursts as placed."""
    rows = []
    placed_bursts = []
    starts = []
    segment = 0
    cursor = 0  # next free block slot
    codeword_index = 0

    def grow(cycle):
        while len(rows) <= cycle:
            rows.append(["C", None, None, None])

    def next_cycle():
        return (cursor + 1) // 2

    rows_idle = 4
    grow(rows_idle - 1)
    cursor = 2 * rows_idle
    for item in plan:
        if isinstance(item, Reset):
            cycle = next_cycle() + item.gap
            grow(cycle - 1)
            del rows[cycle:]
            rows.extend([["R"]] * item.cycles)
            cursor = 2 * len(rows)
            starts.clear()
            segment += 1
            continue

        burst = item
        sequence = []
        for codeword in burst.codewords:
            for position, (block, kind) in enumerate(codeword.line()):
                sequence.append(Placed(block, kind, position == 0, False, codeword_index, position))
            codeword_index += 1
        if burst.orphans:
            burst.owner = -1 - len(placed_bursts)
            for position, block in enumerate(burst.orphans):
                sequence.append(Placed(block, BK_DATA, False, False, burst.owner, position))
        sequence[0].burst_start = True
        sequence[-1].burst_end = True
        data = [placed for placed in sequence if placed.kind != BK_PARITY]
        if data:
            data[-1].last_data = True

        if burst.offset is None:
            cycle = next_cycle() + burst.gap
            cycle += min_spacing_gap(starts, cycle, burst.start_slot)
            position = 2 * cycle + burst.start_slot
        else:
            position = cursor + burst.offset
        assert position >= cursor, "bursts overlap"
        for placed in sequence:
            placed.cycle, placed.slot = divmod(position, 2)
            grow(placed.cycle)
            rows[placed.cycle][1 + placed.slot] = placed
            if placed.cw_start:
                starts.append(placed.cycle)
            position += 1
        cursor = position
        first_cycle = sequence[0].cycle
        rows[first_cycle][3] = burst.tag

        # a reset in mid-burst drops the rest of it
        reset_after = getattr(burst, "reset_after", None)
        if reset_after is not None and reset_after < len(rows) - first_cycle:
            cut_at = first_cycle + reset_after
            del rows[cut_at:]
            sequence = [placed for placed in sequence if placed.cycle < cut_at]
            rows.extend([["R"]] * reset_cycles)
            cursor = 2 * len(rows)
            placed_bursts.append((burst, sequence, segment))
            starts.clear()
            segment += 1
            continue
        placed_bursts.append((burst, sequence, segment))
    grow(next_cycle() + 3)
    return rows, placed_bursts


def decoder_model(placed_bursts):
    """Which codewords get a lane and which bursts a tag, as the specification states.

    A burst whose first block enters while TAG_ENTRIES bursts with a tag entered in the
    TAG_WINDOW cycles before it has no tag, and none of its codewords is decoded. A
    codeword takes the lane that the latest decoded one did not take, and is decoded
    when its first pair comes REUSE_CYCLES or more after that lane's latest first pair
    and it does not end within its first cycle.
    """
    decoded = {}
    tagged = {}
    segment = None
    for burst, sequence, burst_segment in placed_bursts:
        if burst_segment != segment:
            segment = burst_segment
            tag_cycles = []
            last_pair = [None, None]
            lane = 1
        first = sequence[0].cycle
        held = sum(1 for cycle in tag_cycles if first - TAG_WINDOW <= cycle < first)
        has_tag = held < TAG_ENTRIES
        tagged[id(burst)] = has_tag
        if has_tag:
            tag_cycles.append(first)

        for placed in sequence:
            if not placed.cw_start:
                continue
            same_cycle = [p for p in sequence if p.owner == placed.owner and p.cycle == placed.cycle]
            ends_first = any(p.burst_end for p in same_cycle)
            pair = placed.cycle + placed.slot
            try_lane = 1 - lane
            free = last_pair[try_lane] is None or pair - last_pair[try_lane] >= REUSE_CYCLES
            admit = has_tag and free and not ends_first
            decoded[placed.owner] = admit
            if admit:
                lane = try_lane
                last_pair[lane] = pair
    return decoded, tagged


def schedule(plan, reset_cycles):
    """Places blocks in cycles. Returns cycle rows, expected blocks and expected events."""
    rows, placed_bursts = place(plan, reset_cycles)
    codewords = {}
    index = 0
    for item in plan:
        if isinstance(item, Burst):
            for codeword in item.codewords:
                codewords[index] = codeword
                index += 1
    decoded, tagged = decoder_model(placed_bursts)

    blocks_out = []
    events = []
    last_tag = None
    for burst, sequence, segment in placed_bursts:
        tag = burst.tag if tagged[id(burst)] else last_tag
        if tagged[id(burst)]:
            last_tag = burst.tag
        for placed in sequence:
            if placed.owner < 0:
                if placed.kind != BK_PARITY:
                    blocks_out.append((placed.owner, placed.cycle, placed.block, placed.block, placed.block, True,
                                       placed.burst_start, placed.last_data, tag, segment))
                continue
            codeword = codewords[placed.owner]
            if decoded[placed.owner]:
                data, bad, event, symbols = codeword.expected(getattr(codeword, "checked", None))
            else:
                data, bad, event, symbols = codeword.received, True, EV_FAIL, 0
            if placed.cw_start:
                events.append((placed.owner, event, symbols, codeword.heavy and decoded[placed.owner], segment))
            if placed.kind == BK_PARITY:
                continue
            blocks_out.append((placed.owner, placed.cycle, codeword.sent[placed.position],
                               codeword.received[placed.position], data[placed.position], bad, placed.burst_start,
                               placed.last_data, tag if placed.burst_start else None, segment))
    rows = [("R",) if row[0] == "R" else cycle_row(row) for row in rows]
    return rows, blocks_out, events, decoded


def cycle_row(row):
    """The tag is driven only in the cycle of a burst's first block."""
    slots = []
    for placed in row[1:3]:
        if placed is None:
            slots.append(None)
        else:
            slots.append((placed.block, placed.kind, placed.cw_start, placed.burst_start, placed.burst_end))
    return ("C", slots[0], slots[1], row[3])


# OUTPUT


def slot_text(item, rng):
    if item is None:
        # an empty slot carries junk to show that only valid is looked at
        return f"0 {rng.getrandbits(66):017x} {rng.randrange(3)} {rng.randrange(8)}"
    block, kind, cw_start, burst_start, burst_end = item[:5]
    flags = (int(cw_start) << 2) | (int(burst_start) << 1) | int(burst_end)
    return f"1 {block:017x} {kind} {flags}"


def tag_text(tag, rng):
    valid = tag is not None
    if not valid:
        tag = random_tag(rng)
    llid, disc, tq, fifth, lbit, seed = tag
    return f"{int(valid)} {llid:02x} {disc} {tq:08x} {fifth} {lbit} {seed:015x}"


def write(folder, rows, blocks_out, events, mode, rng):
    with open(os.path.join(folder, "stim.txt"), "w") as out:
        for row in rows:
            if row[0] == "R":
                out.write("R\n")
            else:
                out.write(f"C {slot_text(row[1], rng)} {slot_text(row[2], rng)} {tag_text(row[3], rng)}\n")
        out.write("Q\n")

    with open(os.path.join(folder, "expect.txt"), "w") as out:
        out.write(f"M {mode} {len(rows)}\n")
        for owner, cycle, sent, received, data, bad, start, end, tag, segment in blocks_out:
            if start:
                out.write(f"T {tag_text(tag, rng)[2:]}\n")
            out.write(f"B {owner} {cycle} {sent:017x} {received:017x} {data:017x} {int(bad)} {int(start)} {int(end)} {segment}\n")
        for owner, event, symbols, heavy, segment in events:
            out.write(f"E {owner} {event} {symbols} {int(heavy)} {segment}\n")
        out.write("Q\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=sorted(PLANS), required=True)
    parser.add_argument("--count", type=int, default=400, help="codewords, bursts or resets, by mode")
    parser.add_argument("--reset-cycles", type=int, default=3)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + MODE_SALT.index(args.mode))

    self_check(rng)
    plan = PLANS[args.mode](rng, args)
    bursts = [item for item in plan if isinstance(item, Burst)]
    flat = [codeword for burst in bursts for codeword in burst.codewords]
    encode_all(flat, rng)
    check_heavy(flat, max(1, min(args.jobs, os.cpu_count() or 1)))

    rows, blocks_out, events, decoded = schedule(plan, args.reset_cycles)
    write(args.out, rows, blocks_out, events, args.mode, rng)

    heavy = sum(1 for c in flat if c.heavy)
    marked = sum(1 for admitted in decoded.values() if not admitted)
    print(f"{args.mode}: {len(bursts)} bursts, {len(flat)} codewords ({heavy} beyond 16 errors, "
          f"{marked} left undecoded), {len(rows)} cycles")


if __name__ == "__main__":
    main()

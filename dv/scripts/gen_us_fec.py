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
    """One codeword as sent and received. kinds gives a codeword framed as the burst receiver never
    frames one (or, with orphan, blocks outside any codeword); stop ends it after that block."""

    def __init__(self, rng, k, errors, parity_only=False, header_flips=0, cut=False, edges=False,
                 data_flips=0, stop=None, kinds=None, orphan=False):
        self.k = k if kinds is None else sum(1 for kind in kinds if kind != BK_PARITY)
        self.edges = edges
        self.cut = cut
        self.kinds = kinds
        self.orphan = orphan
        self.stop = stop
        self.garbage = kinds is not None
        self.errors = 0 if cut or self.garbage else errors
        self.heavy = self.errors > T
        self.parity_only = parity_only
        self.header_flips = header_flips
        self.data_flips = data_flips
        count = k if kinds is None else len(kinds)
        self.sent = [random_block(rng) for _ in range(count)]
        self.parity_sent = []
        self.parity_received = []
        self.received = list(self.sent)
        if cut:
            # an unfinished codeword carries whatever the line held
            noisy = [block ^ (rng.getrandbits(66) & ~2) if rng.random() < 0.3 else block for block in self.sent]
            self.received = noisy

    @property
    def encoded(self):
        return not self.cut and not self.garbage

    @property
    def failed(self):
        """Framing alone fails it: cut, ended early or framed wrongly."""
        return self.cut or self.garbage or self.stop is not None

    def blocks(self):
        """The blocks on the line, each with its kind."""
        if self.garbage:
            return list(zip(self.received, self.kinds))
        kinds = [BK_DATA] * self.k
        if not self.cut or self.k == CW_DATA:
            kinds[-1] = BK_LAST_DATA
        blocks = list(zip(self.received, kinds)) + [(block, BK_PARITY) for block in self.parity_received]
        return blocks if self.stop is None else blocks[: self.stop + 1]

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
        headers = list(PARITY_HEADERS)
        for q in rng.sample(range(4), self.header_flips):
            headers[q] ^= rng.choice([1, 2, 3])
        self.parity_received = parity_blocks(symbols[count - RS_PAR :], headers)
        self.symbols_received = symbols
        if self.data_flips:
            # block bit 1 is not protected, and a passing codeword rebuilds it from bit 0
            for b in rng.sample(range(self.k), min(self.data_flips, self.k)):
                self.received[b] ^= 2

    def expected(self, checked):
        """Expected data blocks, bad mark, event and corrected symbol count."""
        if self.failed:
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
    """Codewords of one burst. It starts gap idle cycles after the burst before, in start_slot, and
    the older modes keep codewords spaced as well. after_blocks instead starts it that many free
    slots after the last block of the burst before, and after_cycles at slot 0 that many cycles
    after the cycle of that block, as the burst receiver starts a burst."""

    def __init__(self, codewords, start_slot, gap, tag, spaced=True, after_blocks=None, after_cycles=None,
                 slot=None):
        self.codewords = codewords
        self.start_slot = start_slot
        self.gap = gap
        self.tag = tag
        self.spaced = spaced
        self.after_blocks = after_blocks
        self.after_cycles = after_cycles
        self.slot = slot  # with after_blocks, one block later if that lands in the other slot


class Reset:
    """Reset rows, after idle cycles."""

    def __init__(self, idle, count):
        self.idle = idle
        self.count = count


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


def light_codeword(rng, k, **options):
    return Codeword(rng, k, rng.choice((0, 0, rng.randint(1, T), T)), **options)


def plan_smoke(rng, args):
    """The cases of the first decoder testbench: every last-codeword size class, errors in parity
    only, a long back-to-back burst, codewords beyond the limit, cuts in data and in parity, framing
    the burst receiver never sends, blocks outside any codeword, and a reset after a burst's last
    verdict but before its last blocks leave."""
    plan = []

    def burst(codewords, gap, slot1=False):
        plan.append(Burst(codewords, int(slot1), gap, random_tag(rng), spaced=False))

    def word(k, **options):
        return light_codeword(rng, k, data_flips=rng.choice((0, 0, 1)), **options)

    gap = 0
    for k_last in (1, 2, 7, 8, 9, 16, 26, 27):
        count = rng.randint(1, 3)
        burst([word(CW_DATA) for _ in range(count - 1)] + [word(k_last)], gap, rng.random() < 0.3)
        gap = rng.randint(10, 30)
    burst([Codeword(rng, CW_DATA, 3, parity_only=True), Codeword(rng, 5, T, parity_only=True)], gap)
    burst([word(CW_DATA) for _ in range(args.long - 1)] + [word(rng.randint(1, CW_DATA))], 12)
    heavy = [Codeword(rng, CW_DATA, rng.randint(17, 24)) for _ in range(6)]
    burst(heavy + [Codeword(rng, rng.randint(1, CW_DATA), 17)], 15, slot1=True)
    # cut inside the data, then inside the parity
    burst([word(CW_DATA), word(CW_DATA, stop=12)], 20)
    burst([word(CW_DATA), word(CW_DATA, stop=28)], 20)
    # a codeword start inside a codeword, a data block after the last, parity with no last data
    # block, 28 data blocks, and a burst with no codeword start
    burst([Codeword(rng, 0, 0, kinds=[BK_DATA] * 10), word(CW_DATA)], 20)
    burst([Codeword(rng, 0, 0, kinds=[BK_DATA] * 4 + [BK_LAST_DATA, BK_DATA] + [BK_PARITY] * 4)], 20)
    burst([word(CW_DATA), word(CW_DATA), Codeword(rng, 0, 0, kinds=[BK_DATA] * 27 + [BK_PARITY] * 4),
           Codeword(rng, 0, 0, kinds=[BK_DATA] * 27 + [BK_LAST_DATA] + [BK_PARITY] * 4), word(CW_DATA)], 20)
    burst([Codeword(rng, 0, 0, kinds=[BK_DATA] * 7, orphan=True)], 20)
    # reset after the burst's last verdict but before its last blocks leave
    burst([word(CW_DATA), word(10)], 20)
    plan.append(Reset(52, 3))
    burst([word(CW_DATA), word(3)], 5)
    return plan


def spaced_codeword(rng, k, heavy_share=0.1):
    errors = error_count(rng, rng.random() >= heavy_share)
    return Codeword(rng, k, errors)


def plan_spacing(rng, args):
    """Codeword starts two apart at 33, 34 and 35 blocks, the first of them in either slot, with
    errors. 34 blocks and more are decoded in full, 33 only when the first of the three starts in
    slot 0. Then chains at those spacings, and codewords two blocks after the one before."""
    plan = []

    def burst(codewords, **placement):
        plan.append(Burst(codewords, 0, 0, random_tag(rng), spaced=False, **placement))

    for _ in range(args.count):
        for spacing in (33, 34, 35):
            for slot in (0, 1):
                for after_full in (False, True):
                    # A, the last codeword of a burst, then B alone in a burst, then C
                    k_a = rng.randint(1, 8)
                    k_b = rng.randint(1, spacing - k_a - 8 - 1)
                    gap_ab = rng.randint(0, spacing - k_a - k_b - 8)
                    gap_bc = spacing - (k_a + 4 + gap_ab) - (k_b + 4)
                    first = [spaced_codeword(rng, CW_DATA)] if after_full else []
                    # the burst starts so that A lands in the slot asked for
                    a_slot = slot ^ (len(first) * 31 % 2)
                    plan.append(Burst(first + [spaced_codeword(rng, k_a)], a_slot, 40, random_tag(rng),
                                      spaced=False))
                    burst([spaced_codeword(rng, k_b)], after_blocks=gap_ab)
                    burst([spaced_codeword(rng, rng.randint(1, CW_DATA))], after_blocks=gap_bc)
    # chains: codeword starts alternately d and spacing - d blocks apart
    for spacing in (33, 34, 35):
        for slot in (0, 1):
            d = rng.randint(6, spacing - 6)
            plan.append(Burst([spaced_codeword(rng, 1)], slot, 40, random_tag(rng), spaced=False))
            length = 5
            for n in range(16):
                step, next_step = (spacing - d, d) if n % 2 == 0 else (d, spacing - d)
                k = rng.randint(1, next_step - 4)
                burst([spaced_codeword(rng, k)], after_blocks=step - length)
                length = k + 4
    # a codeword two blocks after the one before: a one-block cut codeword, then a burst
    for slot in (0, 1):
        for _ in range(4):
            plan.append(Burst([spaced_codeword(rng, CW_DATA)], slot, 40, random_tag(rng), spaced=False))
            burst([Codeword(rng, 1, 0, cut=True)], after_blocks=rng.randint(40, 45))
            burst([spaced_codeword(rng, rng.randint(1, CW_DATA))], after_blocks=1)
    # a codeword one block after a one-block codeword in slot 1, which shares its first pair and is
    # dropped although the other lane is free
    for _ in range(4):
        plan.append(Burst([spaced_codeword(rng, CW_DATA)], rng.randrange(2), 40, random_tag(rng), spaced=False))
        burst([Codeword(rng, 1, 0, cut=True)], after_blocks=rng.randint(40, 45), slot=1)
        burst([spaced_codeword(rng, rng.randint(1, CW_DATA))], after_blocks=0)
    return plan


def plan_overlap(rng, args):
    """Sequences of colliding and cut bursts as the burst receiver hands them over: runs of full
    codewords cut a few blocks into one and followed at once by a new burst, bursts of one cut block
    back to back, whole shortened codewords back to back, and a random mix."""
    plan = []

    def burst(codewords, **placement):
        plan.append(Burst(codewords, 0, 0, random_tag(rng), spaced=False, **placement))

    # a delimiter cuts a run of codewords f blocks into one, and the new burst starts in the next cycle
    for f in range(1, 7):
        for slot in (0, 1):
            run = [Codeword(rng, CW_DATA, rng.choice((0, 3, 20))) for _ in range(rng.randint(1, 4))]
            run.append(Codeword(rng, f, 0, cut=True))
            plan.append(Burst(run, slot, 40, random_tag(rng), spaced=False))
            burst([spaced_codeword(rng, 11, 0)], after_cycles=0)
            burst([spaced_codeword(rng, rng.randint(1, CW_DATA))], after_blocks=rng.randint(0, 40))
    # one-block and two-block cut bursts back to back, more than the tag FIFO holds
    plan.append(Burst([spaced_codeword(rng, 11, 0)], 0, 40, random_tag(rng), spaced=False))
    for _ in range(args.count // 4):
        burst([Codeword(rng, rng.randint(1, 3), 0, cut=True)], after_cycles=0)
    burst([spaced_codeword(rng, 11, 0)], after_cycles=0)
    # whole shortened codewords back to back, each ending its burst on parity
    plan.append(Burst([spaced_codeword(rng, 3, 0)], 0, 40, random_tag(rng), spaced=False))
    for _ in range(args.count // 4):
        burst([spaced_codeword(rng, rng.randint(1, 6), 0)], after_blocks=rng.randint(0, 3))
    # a random mix
    plan.append(Burst([spaced_codeword(rng, 5, 0)], 0, 40, random_tag(rng), spaced=False))
    for _ in range(args.count):
        shape = rng.random()
        if shape < 0.4:
            words = [spaced_codeword(rng, rng.randint(1, CW_DATA))]
        elif shape < 0.6:
            words = [spaced_codeword(rng, CW_DATA), spaced_codeword(rng, rng.randint(1, CW_DATA))]
        elif shape < 0.9:
            words = [Codeword(rng, rng.randint(1, CW_DATA), 0, cut=True)]
        else:
            words = [spaced_codeword(rng, CW_DATA), Codeword(rng, rng.randint(1, CW_DATA), 0, cut=True)]
        if rng.random() < 0.5:
            burst(words, after_cycles=rng.choice((0, 0, 1, 2, 5)))
        else:
            burst(words, after_blocks=rng.choice((0, 0, 1, 2, 3, 7, 12)))
    return plan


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

# Seeds of the random generator by mode, fixed so that adding a mode changes no other mode's cases
MODE_INDEX = {
    "backtoback": 0,
    "correct": 1,
    "cut": 2,
    "latency": 3,
    "miscorrect": 4,
    "reset": 5,
    "shortened": 6,
    "smoke": 7,
    "spacing": 8,
    "overlap": 9,
}


# DECODER RULES OF THE SPECIFICATION (units.rst, bat_us_fec)

REUSE = 17  # cycles between the first pairs of two codewords that one lane decodes
TAG_ENTRIES = 8
TAG_WINDOW = 54  # cycles before a burst's first block in which earlier bursts still hold tags


def lane_rule(codewords):
    """Marks each codeword dropped or not. A codeword's first pair is the cycle of its first block,
    plus one in slot 1. It takes the lane the codeword before it did not take when that lane's latest
    first pair is at least 17 cycles earlier and the codeword before it had an earlier first pair.
    Otherwise it takes the lane of the codeword before it, which is dropped."""
    segment = None
    for codeword in codewords:
        if codeword.segment != segment:
            segment = codeword.segment
            lane_pair = [None, None]
            lane = 1
            before = None
        pair = codeword.first_cycle + codeword.first_slot
        other = 1 - lane
        free = (lane_pair[other] is None or pair - lane_pair[other] >= REUSE) and (
            before is None or pair > before.first_cycle + before.first_slot)
        if free:
            lane = other
        else:
            before.dropped = True
            before.dropped_at = codeword.first_cycle
        lane_pair[lane] = pair
        before = codeword


def tag_rule(bursts):
    """A burst whose first block enters while eight bursts that entered in the 54 cycles before it
    hold tags gets none. Its blocks are marked bad and the tag output keeps the tag before."""
    segment = None
    last_tag = None
    for burst in bursts:
        if burst.segment != segment:
            segment = burst.segment
            holding = []
        holding = [cycle for cycle in holding if cycle >= burst.first_cycle - TAG_WINDOW]
        burst.tagless = len(holding) >= TAG_ENTRIES
        if burst.tagless:
            burst.tag_out = last_tag
        else:
            holding.append(burst.first_cycle)
            burst.tag_out = last_tag = burst.tag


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


def schedule(plan, reset_cycles):
    """Places blocks in cycles. Returns cycle rows, expected blocks and expected events."""
    rows = []
    starts = []
    placed_bursts = []
    placed_codewords = []
    placed_blocks = []
    segment = 0
    last_pos = None
    last_start = None

    def idle(count):
        for _ in range(count):
            rows.append(["C", None, None, None])

    def put(pos, item, tag):
        while len(rows) <= pos // 2:
            rows.append(["C", None, None, None])
        row = rows[pos // 2]
        assert row[0] == "C" and row[1 + pos % 2] is None, "two blocks in one slot"
        row[1 + pos % 2] = item
        if item[3]:
            row[3] = tag

    idle(4)
    for item in plan:
        if isinstance(item, Reset):
            idle(item.idle)
            for _ in range(item.count):
                rows.append(["R"])
            starts.clear()
            segment += 1
            last_pos = None
            last_start = None
            continue
        burst = item
        if burst.after_blocks is not None and last_pos is not None:
            pos = last_pos + 1 + burst.after_blocks
            if burst.slot is not None and pos % 2 != burst.slot:
                pos += 1
        elif burst.after_cycles is not None and last_pos is not None:
            pos = 2 * (last_pos // 2 + 1 + burst.after_cycles)
        else:
            idle(burst.gap)
            if burst.spaced:
                idle(min_spacing_gap(starts, len(rows), burst.start_slot))
            pos = 2 * len(rows) + burst.start_slot
        # the burst receiver never starts two codewords in one cycle
        if last_start is not None and pos // 2 == last_start // 2:
            pos += 1

        sequence = []
        for codeword in burst.codewords:
            for position, (block, kind) in enumerate(codeword.blocks()):
                cw_start = position == 0 and not codeword.orphan
                sequence.append([block, kind, cw_start, False, False, codeword, position])
        sequence[0][3] = True
        sequence[-1][4] = True
        # burst_end leaves with the last data block, or with the last data block of its codeword when
        # it ends on a parity block
        ends = sequence[-1]
        for entry in sequence:
            if ends[1] == BK_PARITY:
                moved = entry[5] is ends[5] and entry[1] == BK_LAST_DATA and not entry[5].orphan
            else:
                moved = entry is ends
            entry.append(moved)

        first_row = pos // 2
        burst.first_cycle = first_row
        burst.segment = segment
        placed_bursts.append(burst)
        own = []
        for entry in sequence:
            if entry[2]:
                assert last_start is None or pos // 2 != last_start // 2, "two codeword starts in a cycle"
                last_start = pos
            put(pos, entry, burst.tag)
            if entry[2] and burst.spaced:
                starts.append(pos // 2)
            own.append((entry, pos))
            pos += 1
        last_pos = pos - 1

        # a reset in mid-burst drops the rest of it
        reset_after = getattr(burst, "reset_after", None)
        rows_now = last_pos // 2 + 1
        reset_here = reset_after is not None and reset_after < rows_now - first_row
        if reset_here:
            cut_at = first_row + reset_after
            del rows[cut_at:]
            own = [(entry, p) for entry, p in own if p // 2 < cut_at]

        for entry, p in own:
            codeword = entry[5]
            if entry[6] == 0:
                codeword.first_cycle = p // 2
                codeword.first_slot = p % 2
                codeword.segment = segment
                codeword.burst = burst
                codeword.dropped = False
                codeword.owner = len(placed_codewords)
                placed_codewords.append(codeword)
            placed_blocks.append((entry, p // 2, burst, segment))

        if reset_here:
            for _ in range(reset_cycles):
                rows.append(["R"])
            starts.clear()
            segment += 1
            last_pos = None
            last_start = None
    idle(4)

    lane_rule([c for c in placed_codewords if not c.orphan])
    tag_rule(placed_bursts)

    blocks_out = []
    for entry, cycle, burst, segment in placed_blocks:
        block, kind, cw_start, burst_start, burst_end, codeword, position, moved = entry
        if kind == BK_PARITY:
            continue
        data, bad, _, _ = codeword.expected(getattr(codeword, "checked", None))
        out = data[position]
        if codeword.orphan or codeword.dropped or burst.tagless:
            out, bad = block, True
        owner = -1 if codeword.orphan else codeword.owner
        sent = codeword.sent[position]
        blocks_out.append((owner, cycle, sent, block, out, bad, burst_start, moved,
                           burst.tag_out if burst_start else None, segment))

    events = []
    for codeword in placed_codewords:
        if codeword.orphan:
            continue
        _, _, event, symbols = codeword.expected(getattr(codeword, "checked", None))
        if codeword.dropped:
            event, symbols = EV_FAIL, 0
        events.append((codeword.owner, event, symbols, codeword.heavy, codeword.segment, codeword.dropped,
                       getattr(codeword, "dropped_at", -1), codeword.first_cycle))
    rows = [tuple(row) if row[0] == "R" else ("C", row[1], row[2], row[3]) for row in rows]
    return rows, blocks_out, events, placed_bursts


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
        for owner, event, symbols, heavy, segment, dropped, dropped_at, first in events:
            out.write(f"E {owner} {event} {symbols} {int(heavy)} {segment} {int(dropped)} {dropped_at} {first}\n")
        out.write("Q\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=sorted(PLANS), required=True)
    parser.add_argument("--count", type=int, default=400, help="codewords, bursts, resets or groups, by mode")
    parser.add_argument("--long", type=int, default=210, help="codewords in the smoke mode's back-to-back burst")
    parser.add_argument("--reset-cycles", type=int, default=3)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + MODE_INDEX[args.mode])

    self_check(rng)
    plan = PLANS[args.mode](rng, args)
    flat = [codeword for item in plan if isinstance(item, Burst) for codeword in item.codewords]
    encode_all(flat, rng)
    check_heavy(flat, max(1, min(args.jobs, os.cpu_count() or 1)))

    rows, blocks_out, events, bursts = schedule(plan, args.reset_cycles)
    write(args.out, rows, blocks_out, events, args.mode, rng)

    heavy = sum(1 for c in flat if c.heavy)
    dropped = sum(1 for e in events if e[5])
    tagless = sum(1 for b in bursts if b.tagless)
    print(f"{args.mode}: {len(bursts)} bursts, {len(events)} codewords ({heavy} beyond 16 errors, {dropped} dropped), "
          f"{tagless} bursts without a tag, {len(rows)} cycles")


if __name__ == "__main__":
    main()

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
    def __init__(self, rng, k, errors, parity_only=False, header_flips=0, cut=False, edges=False):
        self.k = k
        self.edges = edges
        self.cut = cut
        self.errors = 0 if cut else errors
        self.heavy = self.errors > T
        self.parity_only = parity_only
        self.header_flips = header_flips
        self.sent = [random_block(rng) for _ in range(k)]
        self.parity_sent = []
        self.parity_received = []
        self.received = list(self.sent)
        if cut:
            # an unfinished codeword carries whatever the line held
            noisy = [block ^ (rng.getrandbits(66) & ~2) if rng.random() < 0.3 else block for block in self.sent]
            self.received = noisy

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

    def expected(self, checked):
        """Expected data blocks, bad mark, event and corrected symbol count."""
        if self.cut:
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
        if not codeword.cut:
            groups.setdefault(codeword.k, []).append(codeword)
    parities = {}
    for k, members in groups.items():
        messages = GF(np.array([blocks_to_symbols(c.sent) for c in members], dtype=np.uint8))
        encoded = RS.encode(messages)
        for row, codeword in enumerate(members):
            parities[id(codeword)] = [int(s) for s in encoded[row, messages.shape[1]:]]
    for codeword in codewords:
        if not codeword.cut:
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
    def __init__(self, codewords, start_slot, gap, tag):
        self.codewords = codewords
        self.start_slot = start_slot
        self.gap = gap
        self.tag = tag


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


PLANS = {
    "correct": plan_correct,
    "miscorrect": plan_miscorrect,
    "latency": plan_latency,
    "backtoback": plan_backtoback,
    "shortened": plan_shortened,
    "cut": plan_cut,
    "reset": plan_reset,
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


def cycle_row(slots, tag):
    """The tag is driven only in the cycle of the burst's first block."""
    starts = any(item is not None and item[3] for item in slots)
    return ("C", slots[0], slots[1], tag if starts else None)


def schedule(bursts, reset_cycles):
    """Places blocks in cycles. Returns cycle rows, expected blocks and expected events."""
    rows = []
    blocks_out = []
    events = []
    starts = []
    codeword_index = 0
    segment = 0

    def idle(count):
        for _ in range(count):
            rows.append(("C", None, None, None))

    idle(4)
    for burst in bursts:
        idle(burst.gap)
        slot = burst.start_slot
        idle(min_spacing_gap(starts, len(rows), slot))

        sequence = []
        for codeword in burst.codewords:
            kinds = [BK_DATA] * codeword.k
            if not codeword.cut or codeword.k == CW_DATA:
                kinds[-1] = BK_LAST_DATA
            blocks = [(block, kind) for block, kind in zip(codeword.received, kinds)]
            blocks += [(block, BK_PARITY) for block in codeword.parity_received]
            for position, (block, kind) in enumerate(blocks):
                sequence.append([block, kind, position == 0, False, False, codeword_index, position])
            codeword_index += 1
        sequence[0][3] = True
        sequence[-1][4] = True
        # burst_end moves from the last parity block to the last data block
        last_data = max(n for n, item in enumerate(sequence) if item[1] != BK_PARITY)
        sequence[last_data].append(True)
        for item in sequence[:last_data] + sequence[last_data + 1 :]:
            item.append(False)

        first_cycle = len(rows)
        cycle_slots = [None, None]
        placed = []
        for item in sequence:
            cycle_slots[slot] = item
            if item[2]:
                starts.append(len(rows))
            placed.append((item, len(rows)))
            slot ^= 1
            if slot == 0:
                rows.append(cycle_row(cycle_slots, burst.tag))
                cycle_slots = [None, None]
        if slot == 1:
            rows.append(cycle_row(cycle_slots, burst.tag))

        # a reset in mid-burst drops the rest of it
        reset_after = getattr(burst, "reset_after", None)
        reset_here = reset_after is not None and reset_after < len(rows) - first_cycle
        if reset_here:
            cut_at = first_cycle + reset_after
            del rows[cut_at:]
            placed = [(item, cycle) for item, cycle in placed if cycle < cut_at]

        by_codeword = {}
        for item, cycle in placed:
            by_codeword.setdefault(item[5], []).append((item, cycle))
        base = codeword_index - len(burst.codewords)
        for offset, codeword in enumerate(burst.codewords):
            owner = base + offset
            if owner not in by_codeword:
                continue
            data, bad, event, symbols = codeword.expected(getattr(codeword, "checked", None))
            for item, cycle in by_codeword[owner]:
                if item[1] == BK_PARITY:
                    continue
                position = item[6]
                blocks_out.append(
                    (owner, cycle, codeword.sent[position], codeword.received[position], data[position],
                     bad, item[3], item[7], burst.tag if item[3] else None, segment)
                )
            events.append((owner, event, symbols, codeword.heavy, segment))

        if reset_here:
            for _ in range(reset_cycles):
                rows.append(("R",))
            starts.clear()
            segment += 1
    idle(4)
    return rows, blocks_out, events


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
    rng = random.Random(args.seed * 7919 + sorted(PLANS).index(args.mode))

    self_check(rng)
    bursts = PLANS[args.mode](rng, args)
    flat = [codeword for burst in bursts for codeword in burst.codewords]
    encode_all(flat, rng)
    check_heavy(flat, max(1, min(args.jobs, os.cpu_count() or 1)))

    rows, blocks_out, events = schedule(bursts, args.reset_cycles)
    write(args.out, rows, blocks_out, events, args.mode, rng)

    heavy = sum(1 for c in flat if c.heavy)
    print(f"{args.mode}: {len(bursts)} bursts, {len(flat)} codewords ({heavy} beyond 16 errors), {len(rows)} cycles")


if __name__ == "__main__":
    main()

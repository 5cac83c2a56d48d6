#!/usr/bin/env python3
import argparse
import os
import random

import numpy as np

BLK = 66
WORD = 132
BITS_PER_TQ = 165
BITS_PER_FIFTH = 33
CW_DATA = 27
CW_PAR = 4
CW_BLKS = CW_DATA + CW_PAR
SWEEP_CYCLES = 256
DISC_SPAN = 12500  # a discovery window also covers the largest RTT

# Line patterns, bit 0 first
BURST_DELIM = 0x3_522B_AA45_E99C_7E50
BURST_END_DELIM = 0x2_2CE3_79BB_167C_A406
SYNC_PATTERN = 0x1_5555_5555_5555_5555
PARITY_HEADERS = (0b00, 0b11, 0b11, 0b00)
HEADER_TOL = 1  # parity header bit errors that still give an end delimiter the full tolerance
BARE_TOL = 2  # end delimiter bit errors accepted without parity headers before it
START_TOL = 3  # end delimiter bit errors accepted at codeword position 0 after parity headers

BK_DATA, BK_LAST_DATA, BK_PARITY = 0, 1, 2
EV_BURST_OK = 10
EV_BURST_MISSED = 11
EV_BURST_UNEXPECTED = 12
EV_BURST_CUT = 13
EV_BURST_DEREG = 14
EV_COLLISION = 15
BURST_EVENTS = (EV_BURST_OK, EV_BURST_MISSED, EV_BURST_UNEXPECTED, EV_BURST_CUT, EV_BURST_DEREG, EV_COLLISION)

# Slack in cycles for events whose exact cycle the specification leaves open
EVENT_SLACK = 64

# Fixed timing of the burst receiver, in cycles from the cycle whose word holds a given bit
FIRST_BLOCK_OUT = 11  # first block after the delimiter leaves, from the delimiter's first bit
RECEIVING_FROM = 6  # a burst holds the receiver reset off, from the delimiter's first bit
RECEIVING_UNTIL = 7  # and up to this many cycles after its end cycle
RX_RESET_CYCLES = 8

# The 1G receiver, which the testbench stands in for
UI_PER_TQ = 20
UI_PER_FIFTH = 4
UI_PER_WORD = 16
LASER_ON_1G = 4
SYNC_TIME_1G = 6
HOLD_FROM_1G = 11  # an accepted 1G burst holds the reset off, from the cycle with its first UI
SLOT_STAY = 9  # a 1G slot stays up to this many cycles after the first cycle past its limit
MISSED_1G = 10  # and a missed 1G window is counted in the cycle after that
HOLD_LIMIT_1G = 7  # a 1G burst at its limit holds the reset off up to this many cycles after that cycle
REPORT_ACCEPT, REPORT_UNEXPECTED, REPORT_DEREG, REPORT_CUT, REPORT_COLLISION, REPORT_END = range(6)

DEFAULT_CFG = {
    "laser_on": 32,
    "laser_off": 32,
    "sync_time": 50,
    "guard": 4,
    "win_tol": 2,
    "bd_tol": 4,
    "gate_lead": 625,
    "disc_period": 1_000_000,
    "disc_len": 200,
    "onu_timeout": 3_125_000,
    "ack_len": 100,
    "rx_reset_lead": 16,
    "us_seed": (1 << 58) - 1,
}

# Short burst overheads keep the delimiter and tolerance tests quick
SHORT_CFG = {"laser_on": 4, "sync_time": 6, "laser_off": 16, "guard": 4, "rx_reset_lead": 8}

# Windows packed as close as placement allows: LASER_OFF + GUARD is twice the largest tolerance used, and the
# receiver reset falls due 2 TQ after the latest end of the burst before, so it often waits for that burst
TIGHT_CFG = {"laser_off": 6, "guard": 2, "rx_reset_lead": 2}

# Largest arrival tolerance and a long receiver reset lead, with LASER_OFF + GUARD the largest term of the gap
WIDE_CFG = {"win_tol": 255, "rx_reset_lead": 2000, "laser_off": 2300}

# A short line with every scenario kind, windows all in the list from the start
SMOKE_CFG = {"laser_on": 4, "sync_time": 6, "laser_off": 4, "guard": 4, "win_tol": 2, "bd_tol": 4, "rx_reset_lead": 6}


def end_threshold(tol, position, header_errors):
    """Bit errors within which a block N at the given codeword position is taken for the end delimiter, after four
    blocks whose sync headers are header_errors bits from the parity headers."""
    if header_errors > HEADER_TOL:
        return min(tol, BARE_TOL)
    return min(tol, START_TOL) if position == 0 else tol


def to_bits(value, count=BLK):
    raw = np.frombuffer(value.to_bytes((count + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:count]


def flip(value, count, rng, width=BLK):
    for position in rng.sample(range(width), count):
        value ^= 1 << position
    return value


def grant_blocks(data_blocks):
    codewords = -(-data_blocks // CW_DATA)
    return data_blocks + CW_PAR * codewords + 2


def random_data_block(rng):
    return (0b10 if rng.random() < 0.75 else 0b01) | (rng.getrandbits(64) << 2)


def codeword_lengths(data_blocks):
    lengths = [CW_DATA] * (data_blocks // CW_DATA)
    if data_blocks % CW_DATA:
        lengths.append(data_blocks % CW_DATA)
    return lengths


def positional_kind(index):
    position = index % CW_BLKS
    if position < CW_DATA - 1:
        return BK_DATA, position == 0
    if position == CW_DATA - 1:
        return BK_LAST_DATA, False
    return BK_PARITY, False


class Line:
    """Builds the received bit stream, the stimulus commands and the expected outcome."""

    def __init__(self, args, rng, cfg):
        self.rng = rng
        self.cfg = dict(DEFAULT_CFG)
        self.cfg.update(cfg)
        self.tight = args.tight
        self.reset_room = self.cfg["rx_reset_lead"] if args.wide else 0  # keeps appends ahead of a long lead
        self.cfg["us_seed"] = rng.getrandbits(58)
        self.time_start = args.time_start
        self.writes = []
        self.sd_ranges = []
        self.commands = []
        self.resets = []
        self.expect = []
        self.tol_zones = []  # (first bit, last bit, bd_tol) in force
        self.found_bd = set()  # bits where a delimiter must be found
        self.ebd_checks = []  # (first block bit, blocks, bd_tol) that must not read as an end delimiter
        self.windows = 0
        self.windows1g = 0  # 1G windows of the segment, which number the 1G slots
        self.last_append = 0
        self.segment = 0
        self.segment_start = 0
        self.segment_ends = {}  # segment, cycle of the reset that ends it
        self.pulse_windows = []  # windows owed a receiver reset pulse
        self.receiving = []  # (segment, first cycle, last cycle) in which an accepted burst holds the pulse off
        self.origin = -self.time_start * BITS_PER_TQ
        self.cursor = self.time_start + (SWEEP_CYCLES * 4) // 5 + 200 + self.reset_room
        self.end_bit = 0
        self.counts = {}
        self.command(0, "G " + " ".join(f"{k}={v:x}" for k, v in self.cfg.items()))
        self.tol_start = 0
        self.tol_value = self.cfg["bd_tol"]

    # TIME

    def bit_at(self, tq):
        return self.origin + tq * BITS_PER_TQ

    def cycle_reaching(self, tq):
        """First cycle whose localTime is at or past tq."""
        fifths = 5 * (tq - self.time_start)
        return self.segment_start + max(0, -(-fifths // 4))

    def cycle_past(self, tq):
        """First cycle whose localTime is strictly past tq."""
        fifths = 5 * (tq - self.time_start)
        return self.segment_start + fifths // 4 + 1

    @staticmethod
    def cycle_of(bit):
        return bit // WORD

    def arrival(self, bit):
        bits = bit - self.origin
        tq = bits // BITS_PER_TQ
        rem = bits % BITS_PER_TQ
        return tq % (1 << 32), rem // BITS_PER_FIFTH, rem % BITS_PER_FIFTH

    # OUTPUT RECORDS

    def command(self, cycle, text):
        self.commands.append((cycle, len(self.commands), text))

    def event(self, kind, lo, hi):
        self.expect.append(("E", lo, f"E {kind} {lo} {hi}"))
        self.counts[kind] = self.counts.get(kind, 0) + 1

    def ignore(self, kinds, lo, hi):
        for kind in kinds:
            self.expect.append(("I", lo, f"I {kind} {lo} {hi}"))

    def ignore_output(self, lo, hi):
        self.expect.append(("O", lo, f"O {lo} {hi}"))

    def set_cfg(self, cycle, **values):
        for key, value in values.items():
            self.cfg[key] = value
        self.command(cycle, "G " + " ".join(f"{k}={v:x}" for k, v in values.items()))

    def quiet_change(self, **values):
        """Changes the configuration between windows, with no window in the list."""
        self.gap(100 + self.reset_room)
        bit = self.bit_at(self.cursor - 60 - self.reset_room)
        cycle = self.cycle_of(bit)
        self.set_cfg(cycle, **values)
        self.last_append = cycle + 1
        return bit

    def set_bd_tol(self, tol):
        bit = self.quiet_change(bd_tol=tol)
        self.tol_zones.append((self.tol_start, bit, self.tol_value))
        self.tol_start = bit
        self.tol_value = tol

    def set_active(self, cycle, llid, active):
        self.command(cycle, f"A {llid:x} {int(active)}")

    # WINDOWS

    def window(self, length, llid, disc=False, cancelled=False, gap=0, lead=None, span=DISC_SPAN, append=None,
               rate_1g=False, overhead=None):
        cfg = self.cfg
        start = self.cursor + gap
        if overhead is not None:
            bd = start + overhead
        elif rate_1g:
            bd = start + LASER_ON_1G + SYNC_TIME_1G
        else:
            bd = start + cfg["laser_on"] + cfg["sync_time"]
        stop = start + length + (span if disc else 0)
        if append is None:
            # bat_grant appends a window some hundreds of TQ before its start
            lead = lead or self.rng.randrange(60, 600)
            if self.reset_room:
                lead = max(lead, self.reset_room + self.rng.randrange(60, 600))
            append = max(self.last_append, self.cycle_reaching(start - lead), self.segment_start + SWEEP_CYCLES)
        assert append < self.cycle_reaching(start - cfg["rx_reset_lead"]) - 20
        self.last_append = append
        index = self.windows
        self.windows += 1
        self.command(
            append,
            f"W {start % (1 << 32):x} {bd % (1 << 32):x} {stop % (1 << 32):x} {llid:x} {int(disc)} {int(cancelled)}"
            f" {int(rate_1g)}",
        )
        pulse = {"segment": self.segment, "due": self.cycle_reaching(start - cfg["rx_reset_lead"]), "found": None,
                 "rate_1g": rate_1g, "found_lead": HOLD_FROM_1G if rate_1g else RECEIVING_FROM, "rise": None}
        self.pulse_windows.append(pulse)
        self.cursor = stop + cfg["laser_off"] + cfg["guard"]
        id1g = None
        if rate_1g:
            id1g = self.windows1g % 4
            self.windows1g += 1
        return {"index": index, "start": start, "bd": bd, "stop": stop, "llid": llid, "disc": disc, "append": append,
                "pulse": pulse, "rate_1g": rate_1g, "id1g": id1g, "cancelled": cancelled}

    def close_cycle(self, window):
        return self.cycle_past(window["stop"] + self.cfg["win_tol"])

    def missed(self, window):
        lo = self.close_cycle(window) - 1
        self.event(EV_BURST_MISSED, lo, lo + EVENT_SLACK)
        self.expect.append(("M", lo, f"M {window['llid']:x} {lo} {lo + EVENT_SLACK}"))

    def gap(self, tq):
        self.cursor += tq

    def noise(self, first, last):
        count = last - first
        raw = np.frombuffer(self.rng.randbytes(count // 8 + 1), dtype=np.uint8)
        self.writes.append((first, np.unpackbits(raw, bitorder="little")[:count].copy()))

    # RECEIVER RESET

    def found_in(self, window, bd_bit):
        """A delimiter in the window's zone, which makes its receiver reset pulse unnecessary."""
        pulse = window["pulse"]
        cycle = self.cycle_of(bd_bit)
        if pulse["found"] is None or cycle < pulse["found"]:
            pulse["found"] = cycle

    def hold_off(self, bd_bit, end_cycle):
        """An accepted burst, which the receiver reset waits for until its end cycle."""
        first = self.cycle_of(bd_bit) + RECEIVING_FROM
        self.receiving.append((self.segment, first, end_cycle + RECEIVING_UNTIL))

    def pulses(self):
        """Each window's pulse rises at its due cycle, or once the bursts that hold it off have ended. A burst
        found in the window leaves its pulse out, unless the window's rate differs from the rate in use."""
        for segment in range(self.segment + 1):
            spans = [(lo, hi) for seg, lo, hi in self.receiving if seg == segment]
            end = self.segment_ends.get(segment)
            previous = None
            rate = False
            for window in sorted((w for w in self.pulse_windows if w["segment"] == segment), key=lambda w: w["due"]):
                rise = window["due"]
                if previous is not None:
                    rise = max(rise, previous + RX_RESET_CYCLES + 1)
                moved = True
                while moved:
                    moved = False
                    for lo, hi in spans:
                        if lo <= rise <= hi:
                            rise = hi + 1
                            moved = True
                if (window["found"] is not None and window["found"] + window["found_lead"] <= rise
                        and window["rate_1g"] == rate):
                    continue
                if end is not None and rise > end:
                    continue
                assert end is None or rise + RX_RESET_CYCLES <= end, "a receiver reset pulse would meet the reset"
                assert window["rise"] is None or window["rise"] == rise, "a pulse the scenario relies on moved"
                self.expect.append(("P", rise, f"P {rise} {int(window['rate_1g'])}"))
                previous = rise
                rate = window["rate_1g"]

    # 1G RECEIVER

    def time_of(self, cycle):
        """localTime of a cycle in the current segment, in UI."""
        return self.time_start * UI_PER_TQ + UI_PER_WORD * (cycle - self.segment_start)

    def first_start(self, tq, ui=0):
        """A first start whose first UI arrives ui past TQ tq: its cycle, bit, arrival and decision cycle."""
        at = tq * UI_PER_TQ + ui - self.time_of(self.segment_start)
        cycle = self.segment_start + at // UI_PER_WORD
        bit = at % UI_PER_WORD
        total = tq * UI_PER_TQ + ui
        arrival = ((total // UI_PER_TQ) % (1 << 32), (total % UI_PER_TQ) // UI_PER_FIFTH, total % UI_PER_FIFTH)
        # The start's preamble byte 1 ends two words later from bit 13 on
        decide = cycle + (10 if bit >= 13 else 9)
        return {"cycle": cycle, "bit": bit, "arrival": arrival, "decide": decide}

    def report(self, cycle, kind, window=None, arrival=(0, 0, 0)):
        slot = window["id1g"] if window is not None else 0
        llid = window["llid"] if window is not None else 0
        self.command(cycle, f"R {kind} {slot} {llid:x} {arrival[0]:x} {arrival[1]} {arrival[2]}")

    def expect_slot(self, window):
        """The window's slot on the arm port, from a cycle by which it is surely popped to its last cycle."""
        tol = self.cfg["win_tol"]
        disc = window["disc"]
        acc_lo = window["start"] - tol if disc else window["bd"] - tol
        acc_hi = window["stop"] + tol if disc else window["bd"] + tol
        close = window["stop"] + tol
        reach = window["start"] if disc else min(window["bd"], window["stop"])
        lo = self.cycle_reaching(reach - tol - 4) + 12
        hi = self.close_cycle(window) + SLOT_STAY
        mask = (1 << 32) - 1
        self.expect.append(("H", lo, f"H {window['id1g']} {window['llid']:x} {int(disc)} {int(window['cancelled'])} "
                                     f"{acc_lo & mask:x} {acc_hi & mask:x} {close & mask:x} {lo} {hi}"))

    def missed_1g(self, window):
        at = self.close_cycle(window) + MISSED_1G
        self.event(EV_BURST_MISSED, at, at)
        self.expect.append(("M", at, f"M {window['llid']:x} {at} {at}"))

    def accept_1g(self, window, start, end_report=None):
        """An accepted first start. The burst holds the reset off to its end report or to its limit."""
        self.report(start["decide"], REPORT_ACCEPT, window, start["arrival"])
        self.event(EV_BURST_OK, start["decide"] + 1, start["decide"] + 1)
        pulse = window["pulse"]
        if pulse["found"] is None or start["cycle"] < pulse["found"]:
            pulse["found"] = start["cycle"]
        if end_report is not None:
            self.report(end_report, REPORT_END)
            last = end_report
        else:
            last = self.close_cycle(window) + HOLD_LIMIT_1G
        first = start["cycle"] + HOLD_FROM_1G
        if first <= last:
            self.receiving.append((self.segment, first, last))

    # BURSTS

    def lay(self, bit, value, count=BLK):
        self.writes.append((bit, to_bits(value, count)))
        self.end_bit = max(self.end_bit, bit + count)

    def burst(self, bd_bit, data_blocks, bd_errors=0, ebd_errors=0, sd_tail=None):
        """Lays one burst with its delimiter at bd_bit. Returns its blocks as they must leave."""
        cfg = self.cfg
        rng = self.rng
        sync_bits = cfg["sync_time"] * BITS_PER_TQ
        laser_bits = cfg["laser_on"] * BITS_PER_TQ
        sync_blocks = sync_bits // BLK
        for n in range(sync_blocks):
            self.lay(bd_bit - (sync_blocks - n) * BLK, SYNC_PATTERN)
        self.lay(bd_bit, flip(BURST_DELIM, bd_errors, rng))

        blocks = []
        at = bd_bit + BLK
        for length in codeword_lengths(data_blocks):
            for n in range(length):
                block = random_data_block(rng)
                kind = BK_LAST_DATA if n == length - 1 else BK_DATA
                blocks.append([block, kind, n == 0, False, False, at])
                self.lay(at, block)
                at += BLK
            for q in range(CW_PAR):
                block = PARITY_HEADERS[q] | (rng.getrandbits(64) << 2)
                blocks.append([block, BK_PARITY, False, False, False, at])
                self.lay(at, block)
                at += BLK
        blocks[0][3] = True
        blocks[-1][4] = True
        ebd = flip(BURST_END_DELIM, ebd_errors, rng)
        self.lay(at, ebd)
        end = at + BLK
        tail = sd_tail if sd_tail is not None else rng.randrange(0, cfg["laser_off"] * BITS_PER_TQ // 2 + 1)
        self.sd_ranges.append((bd_bit - sync_bits - laser_bits, end + tail))
        return {"bd_bit": bd_bit, "blocks": blocks, "end": end, "data_blocks": data_blocks, "ebd": ebd}

    def delimiter_taken(self, burst):
        """Whether the burst's end delimiter, as laid, ends its last codeword under the tolerance in force."""
        blocks = burst["blocks"]
        header_errors = sum(bin((blocks[q - CW_PAR][0] & 0b11) ^ PARITY_HEADERS[q]).count("1") for q in range(CW_PAR))
        errors = bin(burst["ebd"] ^ BURST_END_DELIM).count("1")
        return errors <= end_threshold(self.cfg["bd_tol"], len(blocks) % CW_BLKS, header_errors)

    def output(self, window, bd_bit, blocks, low=None, high=None, cut=False, want=None, trunc_word=None):
        """A burst leaving the receiver: exactly the given blocks, or with low and high any prefix of them of that
        many blocks. The first block leaves a fixed time after the delimiter's first bit. The end of a burst that is
        cut, or truncated at a later delimiter in the word at trunc_word, is settled from the line once it is built,
        and want names the end that the scenario means to reach."""
        tq, fifth, lbit = self.arrival(bd_bit)
        first = self.cycle_of(bd_bit) + FIRST_BLOCK_OUT
        tag = f"{window['llid']:x} {int(window['disc'])} {tq:x} {fifth} {lbit} {self.cfg['us_seed']:x}"
        record = {"first": first, "low": low, "high": high, "tag": tag, "blocks": blocks, "cut": cut,
                  "bd_bit": bd_bit, "limit": self.bit_at(window["stop"] + self.cfg["win_tol"]),
                  "tol": self.tol_value, "want": want, "trunc_word": trunc_word}
        self.expect.append(("S", first, record))

    def expect_burst(self, window, burst, cut_at=None, ebd_guard=None, want=None):
        """Records a burst that must leave with its tag, or, with cut_at, leave cut at that line bit. Blocks before
        the burst's end (ebd_guard of them for a cut burst, all by default) must not read as an end delimiter."""
        bd_bit = burst["bd_bit"]
        blocks = burst["blocks"]
        self.found_bd.add(bd_bit)
        self.found_in(window, bd_bit)
        if cut_at is None and want is None and not self.delimiter_taken(burst):
            # An end delimiter drawn at up to BD_TOL errors is lost at position 0 past the lower threshold there.
            # The full codeword before it is kept, and the unicast burst runs on to its limit.
            assert not window["disc"] and len(blocks) % CW_BLKS == 0
            cut_at = self.bit_at(window["stop"] + self.cfg["win_tol"])
            ebd_guard = len(blocks)
            want = ("after", len(blocks))
        if cut_at is None:
            assert want in (None, "normal")
            want = "normal"
            self.ebd_checks.append((bd_bit + BLK, len(blocks)))
            done = self.cycle_of(burst["end"] - 1)
            self.hold_off(bd_bit, done)
            self.event(EV_BURST_OK, self.cycle_of(bd_bit + BLK - 1), done + EVENT_SLACK)
        else:
            # Without an end delimiter the blocks run on until the cut, and their kinds and the last block are
            # settled from the line once it is built
            last = (cut_at - bd_bit) // BLK - 1
            assert last >= 0
            blocks = []
            for index in range(last + 1):
                kind, start = positional_kind(index)
                blocks.append([None, kind, start, index == 0, False, bd_bit + BLK * (index + 1)])
            assert cut_at == self.bit_at(window["stop"] + self.cfg["win_tol"])
            self.ebd_checks.append((bd_bit + BLK, last + 8 if ebd_guard is None else ebd_guard))
            close = self.close_cycle(window)
            self.hold_off(bd_bit, close)
            self.event(EV_BURST_OK, self.cycle_of(bd_bit + BLK - 1), close + EVENT_SLACK)
            self.event(EV_BURST_CUT, close - 1, close + EVENT_SLACK)
        self.output(window, bd_bit, blocks, cut=cut_at is not None, want=want)

    def expect_truncated(self, window, burst, later_bd_bit, exact=False, want=None, ebd_guard=None):
        """Records a discovery burst that a later delimiter truncates. It ends within a few blocks of the later
        delimiter, on a block that is not the first, second or third parity block by position. With exact, the
        blocks that it keeps are those of the specification's rule, settled from the line. Only the first
        ebd_guard blocks, if given, must not read as an end delimiter."""
        bd_bit = burst["bd_bit"]
        self.found_bd.add(bd_bit)
        self.found_in(window, bd_bit)
        reach = (later_bd_bit - bd_bit) // BLK
        low, high = max(1, reach - 20), reach + 8
        blocks = []
        for index in range(high):
            kind, start = positional_kind(index)
            blocks.append([None, kind, start, index == 0, False, bd_bit + BLK * (index + 1)])
        self.ebd_checks.append((bd_bit + BLK, high if ebd_guard is None else ebd_guard))
        self.hold_off(bd_bit, self.cycle_of(later_bd_bit))
        self.event(EV_BURST_OK, self.cycle_of(bd_bit + BLK - 1), self.cycle_of(bd_bit + BLK - 1) + EVENT_SLACK)
        if exact:
            word = self.cycle_of(later_bd_bit) * WORD
            self.output(window, bd_bit, blocks, cut=True, want=want, trunc_word=word)
        else:
            self.output(window, bd_bit, blocks, low, high)

    def expect_ended_at(self, window, burst, end, by_headers=False):
        """Records a burst whose last codeword ends at block end, the block N, with the four blocks before it as
        parity. N is an end delimiter, or with by_headers follows parity headers in a discovery burst, which counts
        as a cut. The burst holds the receiver reset off up to the cycle with the last bit of N, or up to the cut's
        end cycle when its window closes first."""
        bd_bit = burst["bd_bit"]
        blocks = [list(block) for block in burst["blocks"][:end]]
        for block in blocks:
            block[4] = False
        for index in range(end - CW_PAR, end):
            blocks[index][1] = BK_PARITY
        blocks[end - CW_PAR - 1][1] = BK_LAST_DATA
        blocks[-1][4] = True
        self.found_bd.add(bd_bit)
        self.found_in(window, bd_bit)
        self.ebd_checks.append((bd_bit + BLK, end))
        n_last = bd_bit + BLK * (end + 2) - 1
        done = self.cycle_of(n_last)
        if by_headers:
            limit = self.bit_at(window["stop"] + self.cfg["win_tol"])
            if n_last > limit:
                done = self.close_cycle(window)
            self.event(EV_BURST_CUT, self.cycle_of(n_last) - 1, done + EVENT_SLACK)
        self.hold_off(bd_bit, done)
        self.event(EV_BURST_OK, self.cycle_of(bd_bit + BLK - 1), done + EVENT_SLACK)
        self.output(window, bd_bit, blocks, want=("headers", end) if by_headers else "normal")

    # RESET

    def reset(self, cycle, length=3):
        self.resets.append((cycle, length))
        self.segment_ends[self.segment] = cycle
        self.segment += 1
        self.segment_start = cycle + length
        self.origin = self.segment_start * WORD - self.time_start * BITS_PER_TQ
        self.cursor = self.time_start + (SWEEP_CYCLES * 4) // 5 + 120 + self.reset_room
        self.last_append = 0
        self.windows1g = 0

    def abandon(self, lo, cycle):
        """Drops what the current segment would have shown from cycle lo on, for a reset at cycle."""
        self.ignore(BURST_EVENTS, lo, cycle + 4)
        self.ignore_output(lo, cycle + 4)
        self.expect = [item for item in self.expect if item[0] not in "EMSH" or item[1] < lo]
        held = [item for item in self.expect if item[0] == "H" and int(item[2].split()[-1]) >= lo]
        assert not held, "a 1G slot is held across the reset"
        self.commands = [command for command in self.commands if command[0] < cycle]
        self.end_bit = (cycle + 3) * WORD
        self.writes = [(bit, bits) for bit, bits in self.writes if bit + len(bits) <= cycle * WORD]
        self.sd_ranges = [(lo_bit, min(hi_bit, cycle * WORD)) for lo_bit, hi_bit in self.sd_ranges
                          if lo_bit < cycle * WORD]
        self.found_bd = {bit for bit in self.found_bd if bit + BLK <= cycle * WORD}
        self.ebd_checks = [(first, min(blocks, (cycle * WORD - first) // BLK)) for first, blocks in self.ebd_checks
                           if first + BLK <= cycle * WORD]


# SCENARIOS


def unicast_offset(line, window, rng, target=None, edge=None):
    """Delimiter bit for a burst landing within the tolerance of its window."""
    expected = line.bit_at(window["bd"])
    span = line.cfg["win_tol"] * BITS_PER_TQ
    if edge is not None:
        return expected + edge
    candidates = range(expected - span, expected + span + 1)
    if target is not None:
        candidates = [bit for bit in candidates if bit % WORD == target]
    return rng.choice(list(candidates))


def window_length(line, data_blocks):
    cfg = line.cfg
    return cfg["laser_on"] + cfg["sync_time"] + -(-2 * grant_blocks(data_blocks) // 5)


def normal(line, rng, llid, data_blocks=None, target=None, edge=None, ebd_errors=None):
    data_blocks = data_blocks or rng.choice([1, 2, 5, 13, 26, 27, 28, 40, 54, 55, 81])
    window = line.window(window_length(line, data_blocks), llid, gap=0 if line.tight else rng.randrange(0, 30))
    bd_bit = unicast_offset(line, window, rng, target, edge)
    tol = line.cfg["bd_tol"]
    burst = line.burst(bd_bit, data_blocks, tol if target is not None else rng.randrange(tol + 1),
                       rng.randrange(tol + 1) if ebd_errors is None else ebd_errors)
    line.expect_burst(window, burst)
    return window, burst


def lost_delimiter(line, rng, llid, target):
    """One error more than tolerated: nothing is found and the window is missed."""
    data_blocks = rng.choice([1, 9, 30])
    window = line.window(window_length(line, data_blocks), llid, gap=rng.randrange(0, 30))
    bd_bit = unicast_offset(line, window, rng, target)
    burst = line.burst(bd_bit, data_blocks, line.cfg["bd_tol"] + 1, 0)
    line.missed(window)
    # whether signal detect alone counts in a unicast window is left open
    line.ignore([EV_COLLISION], line.cycle_of(bd_bit - 2000), line.close_cycle(window) + EVENT_SLACK)
    return burst


def plan_delim(line, rng, args):
    llid = 0
    for tol in (0, 4, 8):
        line.set_bd_tol(tol)
        line.gap(40)
        offsets = list(range(WORD))
        rng.shuffle(offsets)
        for target in offsets:
            normal(line, rng, llid, rng.choice([1, 2, 3, 14, 27, 29]), target=target)
            llid = (llid + 1) % 256
        for target in rng.sample(range(WORD), 12):
            lost_delimiter(line, rng, llid, target)
            llid = (llid + 1) % 256
        # the end delimiter at the tolerance and one past it
        normal(line, rng, llid, 4, ebd_errors=tol)
        window = line.window(window_length(line, 4), llid)
        burst = line.burst(unicast_offset(line, window, rng), 4, 0, tol + 1)
        line.expect_burst(window, burst, cut_at=line.bit_at(window["stop"] + line.cfg["win_tol"]))
    line.set_bd_tol(4)


def plan_tolerance(line, rng, args):
    # data block counts whose line blocks D + 4C + 2 fall in every class mod 5, one and two codewords
    counts = {}
    for data_blocks in list(range(1, 27)) + list(range(28, 54)):
        group = counts.setdefault(grant_blocks(data_blocks) % 5, [])
        if len(group) < 2 and (not group or (group[0] < CW_DATA) != (data_blocks < CW_DATA)):
            group.append(data_blocks)
    llid = 7
    for tol in (255, 200, 254) if args.wide else (2, 1, 4):
        line.quiet_change(win_tol=tol)
        span = tol * BITS_PER_TQ
        for residue in range(5):
            for data_blocks in counts[residue]:
                for edge in (-span, span, -span + rng.randrange(1, 60), span - rng.randrange(1, 60)):
                    normal(line, rng, llid, data_blocks, edge=edge)
        # one bit past the tolerance on either side
        for edge in (span + 1, -span - 1):
            for data_blocks in (4, 5):
                window = line.window(window_length(line, data_blocks), llid, gap=5)
                bd_bit = unicast_offset(line, window, rng, edge=edge)
                burst = line.burst(bd_bit, data_blocks, rng.randrange(3), 0)
                line.found_bd.add(bd_bit)
                line.event(EV_BURST_UNEXPECTED, line.cycle_of(bd_bit + BLK - 1),
                           line.cycle_of(burst["end"]) + EVENT_SLACK)
                line.missed(window)
    line.quiet_change(win_tol=WIDE_CFG["win_tol"] if args.wide else 2)


def plan_windows(line, rng, args):
    cfg = line.cfg
    tol = cfg["win_tol"]

    for llid in (3, 4, 5):
        normal(line, rng, llid)

    # missed window
    window = line.window(window_length(line, 10), 0x21)
    line.missed(window)
    normal(line, rng, 0x22)

    # cancelled from the start, and cancelled while waiting in the list
    line.window(window_length(line, 10), 0x23, cancelled=True)
    # the GATE is cancelled as it would leave, at least GATE_LEAD ahead of the start
    window = line.window(window_length(line, 10), 0x24, lead=cfg["gate_lead"] + 300, gap=1000)
    flip_at = rng.randrange(window["append"] + 1, line.cycle_reaching(window["start"] - cfg["gate_lead"]))
    line.command(flip_at, f"X {window['index']}")
    normal(line, rng, 0x25)

    # unexpected burst in the gap between two windows
    line.gap(400)
    bd_bit = line.bit_at(line.cursor - 300) + rng.randrange(BITS_PER_TQ)
    burst = line.burst(bd_bit, 12, 0, 0)
    line.found_bd.add(bd_bit)
    line.event(EV_BURST_UNEXPECTED, line.cycle_of(bd_bit + BLK - 1), line.cycle_of(burst["end"]) + EVENT_SLACK)
    normal(line, rng, 0x26)

    # cut: the end delimiter is lost, and a burst that runs past its grant
    window = line.window(window_length(line, 20), 0x27)
    burst = line.burst(unicast_offset(line, window, rng), 20, 0, cfg["bd_tol"] + 3)
    line.expect_burst(window, burst, cut_at=line.bit_at(window["stop"] + tol))
    window = line.window(window_length(line, 20), 0x28)
    line.gap(40)
    burst = line.burst(unicast_offset(line, window, rng), 40 + (6 * tol if args.wide else 0), 0, 0)
    line.expect_burst(window, burst, cut_at=line.bit_at(window["stop"] + tol))

    # burst in the window of an LLID that is not active
    window = line.window(window_length(line, 8), 0x29)
    line.set_active(window["append"], 0x29, False)
    burst = line.burst(unicast_offset(line, window, rng), 8, 0, 0)
    line.found_bd.add(burst["bd_bit"])
    line.found_in(window, burst["bd_bit"])
    line.event(EV_BURST_DEREG, line.cycle_of(burst["bd_bit"] + BLK - 1), line.cycle_of(burst["end"]) + EVENT_SLACK)
    line.set_active(line.close_cycle(window) + 10, 0x29, True)
    normal(line, rng, 0x2A)
    normal(line, rng, 0x29)

    # discovery window with several bursts; its LLID field is not an active LLID
    line.set_active(line.cycle_reaching(line.cursor - 700), 0x00, False)
    window = line.window(cfg["disc_len"], 0x00, disc=True, gap=150)
    spacing = (cfg["laser_on"] + cfg["sync_time"] + 40 + cfg["laser_off"] + cfg["guard"]) * BITS_PER_TQ
    first = line.bit_at(window["start"] - tol) + 7
    for n, data_blocks in enumerate((3, 30, 8)):
        burst = line.burst(first + n * spacing + rng.randrange(500), data_blocks, rng.randrange(cfg["bd_tol"] + 1), 0)
        line.expect_burst(window, burst)
    late = line.bit_at(window["stop"]) - spacing
    burst = line.burst(late, 2, 0, 0)
    line.expect_burst(window, burst)

    # discovery window that stays empty
    line.window(cfg["disc_len"], 0x00, disc=True)

    # collision: a second burst starts inside the first and drowns the rest of it
    window = line.window(cfg["disc_len"], 0x00, disc=True)
    first = line.bit_at(window["bd"] + 500) + rng.randrange(BITS_PER_TQ)
    burst = line.burst(first, 300, 0, 0)
    overlap = first + BLK * 20 + rng.randrange(BLK)
    second = overlap + (cfg["laser_on"] + cfg["sync_time"]) * BITS_PER_TQ
    assert second + BLK < burst["end"]
    later = line.burst(second, 10, 0, 0)
    line.noise(later["end"], burst["end"] + BLK)
    line.found_in(window, first)
    line.hold_off(first, line.cycle_of(second))
    line.hold_off(second, line.cycle_of(later["end"] - 1))
    close = line.close_cycle(window)
    lo = line.cycle_of(first - 10)
    line.ignore([EV_BURST_OK, EV_BURST_CUT, EV_BURST_UNEXPECTED], lo, close + EVENT_SLACK)
    line.ignore_output(lo, close + EVENT_SLACK)
    line.event(EV_COLLISION, line.cycle_of(second), close + EVENT_SLACK)
    line.found_bd.add(first)
    line.found_bd.add(second)

    # collision: signal detect with no delimiter
    window = line.window(cfg["disc_len"], 0x00, disc=True)
    start = line.bit_at(window["bd"] + 900)
    line.burst(start, 15, 20, 20)
    line.event(EV_COLLISION, line.cycle_of(start - (cfg["laser_on"] + cfg["sync_time"]) * BITS_PER_TQ),
               line.close_cycle(window) + EVENT_SLACK)
    line.set_active(line.cycle_reaching(line.cursor), 0x00, True)

    for llid in (0x30, 0x31):
        normal(line, rng, llid)

    # reset in the middle of a burst, then traffic again
    window = line.window(window_length(line, 150), 0x32)
    burst = line.burst(unicast_offset(line, window, rng), 150, 0, 0)
    reset_cycle = line.cycle_of(burst["bd_bit"]) + rng.randrange(30, 60)
    line.found_bd.add(burst["bd_bit"])
    line.abandon(line.cycle_of(burst["bd_bit"]) - 4, reset_cycle)
    line.reset(reset_cycle)
    for llid in (0x40, 0x41, 0x42):
        normal(line, rng, llid)
    window = line.window(window_length(line, 10), 0x43)
    line.missed(window)


def smoke_scenario(line, rng):
    """Every scenario kind on one short line, with every window in the list from the start of the segment."""
    cfg = line.cfg
    tol = cfg["win_tol"]
    tol_bits = tol * BITS_PER_TQ
    bd_tol = cfg["bd_tol"]
    append = line.segment_start
    normal_bursts = []
    line.set_active(append, 250, False)
    line.cursor = line.time_start + 400

    def window(length, llid, **options):
        placed = line.window(length, llid, append=append, **options)
        line.gap(rng.randint(12, 30))
        return placed

    # every bit offset in the word, tolerated errors in both delimiters
    for offset in range(WORD):
        data_blocks = CW_DATA * rng.randint(1, 3) if offset % 9 == 0 else rng.randint(1, 70)
        placed = window(window_length(line, data_blocks), offset)
        bd_bit = unicast_offset(line, placed, rng, target=offset)
        burst = line.burst(bd_bit, data_blocks, rng.randint(0, bd_tol), rng.randint(0, bd_tol))
        line.expect_burst(placed, burst)
        normal_bursts.append(burst)

    # landing at the tolerance and one bit past it, at every block count mod 5
    for index in range(20):
        data_blocks = 10 + index
        placed = window(window_length(line, data_blocks), index)
        edge = (-tol_bits, tol_bits, tol_bits + 1, -tol_bits - 1)[index % 4]
        burst = line.burst(line.bit_at(placed["bd"]) + edge, data_blocks)
        if index % 4 < 2:
            line.expect_burst(placed, burst)
        else:
            line.found_bd.add(burst["bd_bit"])
            line.event(EV_BURST_UNEXPECTED, line.cycle_of(burst["bd_bit"] + BLK - 1),
                       line.cycle_of(burst["end"]) + EVENT_SLACK)
            line.missed(placed)

    # one bit error too many in the delimiter
    for _ in range(3):
        data_blocks = rng.randint(5, 40)
        placed = window(window_length(line, data_blocks), 200)
        burst = line.burst(line.bit_at(placed["bd"]) + rng.randint(0, 300), data_blocks, bd_tol + 1, 0)
        line.missed(placed)
        line.ignore([EV_COLLISION], line.cycle_of(burst["bd_bit"] - 2000), line.close_cycle(placed) + EVENT_SLACK)

    # no end delimiter, so the burst is cut at the window end
    for _ in range(3):
        data_blocks = rng.randint(20, 60)
        placed = window(window_length(line, data_blocks) + 6, 201)
        burst = line.burst(line.bit_at(placed["bd"]) + rng.randint(0, WORD - 1), data_blocks, 0, bd_tol + 3)
        line.expect_burst(placed, burst, cut_at=line.bit_at(placed["stop"] + tol))

    # bursts that run past their window and are cut inside their data, at each place of the limit in a word
    for index in range(12):
        data_blocks = rng.randint(40, 60)
        line.gap((index + 4 - (line.cursor + window_length(line, 20) + tol) % 4) % 4)
        placed = window(window_length(line, 20), 203)
        burst = line.burst(unicast_offset(line, placed, rng), data_blocks, 0, 0)
        line.expect_burst(placed, burst, cut_at=line.bit_at(placed["stop"] + tol), ebd_guard=len(burst["blocks"]),
                          want=("limit", None))

    # windows that close before the second block after the delimiter starts, in a discovery window and in a
    # unicast window that ends at its expected delimiter, the close at each place a TQ boundary has in a word
    for index in range(40):
        disc = index % 2 == 0
        length = 40 if disc else cfg["laser_on"] + cfg["sync_time"]
        line.gap((index // 10 + 4 - (line.cursor + length + tol) % 4) % 4)
        placed = window(length, 0 if disc else 202, disc=disc, span=0)
        close = line.bit_at(placed["stop"] + tol)
        burst = line.burst(close - (BLK + 1 + 7 * (index % 10)), 8, 0, bd_tol + 3)
        line.expect_burst(placed, burst, cut_at=close)

    # inactive LLID
    placed = window(window_length(line, 12), 250)
    burst = line.burst(line.bit_at(placed["bd"]) + 40, 12)
    line.found_bd.add(burst["bd_bit"])
    line.found_in(placed, burst["bd_bit"])
    line.event(EV_BURST_DEREG, line.cycle_of(burst["bd_bit"] + BLK - 1), line.cycle_of(burst["end"]) + EVENT_SLACK)

    # cancelled windows, one of them with a burst
    window(window_length(line, 12), 5, cancelled=True)
    placed = window(window_length(line, 12), 6, cancelled=True)
    burst = line.burst(line.bit_at(placed["bd"]) + 70, 12)
    line.found_bd.add(burst["bd_bit"])
    line.found_in(placed, burst["bd_bit"])
    line.event(EV_BURST_UNEXPECTED, line.cycle_of(burst["bd_bit"] + BLK - 1),
               line.cycle_of(burst["end"]) + EVENT_SLACK)

    # delimiter between windows
    burst = line.burst(line.bit_at(line.cursor + 10) + 3, 8)
    line.found_bd.add(burst["bd_bit"])
    line.event(EV_BURST_UNEXPECTED, line.cycle_of(burst["bd_bit"] + BLK - 1),
               line.cycle_of(burst["end"]) + EVENT_SLACK)
    line.gap(60)

    # missed window
    line.missed(window(window_length(line, 12), 10))

    # discovery window: three separate bursts, two that overlap, then signal detect with no delimiter
    placed = window(400, 0, disc=True, span=0)
    bd_bit = line.bit_at(placed["start"] + 20) + 17
    for index in range(3):
        data_blocks = 15 + 9 * index
        burst = line.burst(bd_bit, data_blocks, 1, 1)
        line.expect_burst(placed, burst)
        bd_bit += (window_length(line, data_blocks) + 12) * BITS_PER_TQ + 51
    older = line.burst(bd_bit, 40)
    later_bit = bd_bit + 30 * BLK + 7
    later = line.burst(later_bit, 20)
    line.expect_truncated(placed, older, later_bit)
    line.event(EV_COLLISION, line.cycle_of(later_bit), line.close_cycle(placed) + EVENT_SLACK)
    line.expect_burst(placed, later)
    start = later_bit + (window_length(line, 20) + 15) * BITS_PER_TQ
    line.sd_ranges.append((start, start + 3000))
    line.event(EV_COLLISION, line.cycle_of(start), line.close_cycle(placed) + EVENT_SLACK)

    # one ordinary burst after the discovery window
    placed = window(window_length(line, 30), 42)
    burst = line.burst(line.bit_at(placed["bd"]) + 99, 30, 2, 2)
    line.expect_burst(placed, burst)
    normal_bursts.append(burst)

    smoke_1g(line, rng, window)
    return normal_bursts


def smoke_1g(line, rng, window):
    """1G windows served from the same list: their slots on the arm port, the reports of the 1G receiver, misses
    at the limit, and a pulse back to 10G with delimiters and 1G decisions in each of its cycles."""
    cfg = line.cfg
    tol = cfg["win_tol"]
    lead = cfg["rx_reset_lead"]
    overhead = LASER_ON_1G + SYNC_TIME_1G

    def window1g(length, llid, **options):
        placed = window(length, llid, rate_1g=True, **options)
        line.expect_slot(placed)
        return placed

    def limit_cycle(placed):
        return line.close_cycle(placed)

    # No first start at all. The window's pulse takes the rate to 1G: a delimiter in the word before the pulse is
    # still found, and one in each of the next two words is not.
    placed = window1g(overhead + 40, 60)
    line.missed_1g(placed)
    rise = line.cycle_reaching(placed["start"] - lead)
    placed["pulse"]["rise"] = rise
    for cycle in range(rise - 1, rise + 2):
        bit = cycle * WORD + rng.randrange(0, WORD - BLK)
        line.lay(bit, BURST_DELIM)
        line.found_bd.add(bit)
        if cycle < rise:
            line.event(EV_BURST_UNEXPECTED, cycle, cycle + EVENT_SLACK)

    # on time, ending by lost lock or signal detect well inside the window
    placed = window1g(overhead + 80, 61)
    start = line.first_start(placed["bd"], rng.randrange(0, UI_PER_TQ * (tol + 1)))
    line.accept_1g(placed, start, end_report=start["decide"] + rng.randint(20, 60))

    # each UI of a word for the first start, early and late within the tolerance
    for ui in range(UI_PER_WORD):
        placed = window1g(overhead + 60, 62 + ui)
        offset = ui - tol * UI_PER_TQ if ui % 2 == 0 else tol * UI_PER_TQ - UI_PER_WORD + ui
        start = line.first_start(placed["bd"], offset)
        line.accept_1g(placed, start, end_report=start["decide"] + rng.randint(5, 30))

    # windows that end at their expected start: the last first start within the limit is decided in the 8th cycle
    # after the first cycle past it, one UI later it is unexpected, and the window is missed in the 10th
    for index in range(4):
        placed = window1g(overhead, 80 + index)
        limit = placed["stop"] + tol
        past = limit_cycle(placed)
        if index % 2 == 0:
            start = line.first_start(limit, 0)
            assert start["cycle"] == past - 1 and start["decide"] == past + 8
            line.accept_1g(placed, start)
        else:
            start = line.first_start(limit, 1)
            line.report(start["decide"], REPORT_UNEXPECTED)
            line.event(EV_BURST_UNEXPECTED, start["decide"] + 1, start["decide"] + 1)
            line.missed_1g(placed)

    # a first start in the window of an inactive LLID is counted once, not missed
    placed = window1g(overhead + 30, 250)
    start = line.first_start(placed["bd"], 3)
    line.report(start["decide"], REPORT_DEREG, placed)
    line.event(EV_BURST_DEREG, start["decide"] + 1, start["decide"] + 1)

    # a cancelled window is never missed, and a first start in it is unexpected
    placed = window1g(overhead + 30, 84, cancelled=True)
    start = line.first_start(placed["bd"], 7)
    line.report(start["decide"], REPORT_UNEXPECTED)
    line.event(EV_BURST_UNEXPECTED, start["decide"] + 1, start["decide"] + 1)

    # discovery: two bursts, a cut, a collision and nothing missed
    placed = window1g(300, 0, disc=True, span=0)
    first = line.first_start(placed["start"] + 30, 5)
    line.accept_1g(placed, first, end_report=first["decide"] + 80)
    second = line.first_start(placed["start"] + 150, 14)
    line.accept_1g(placed, second, end_report=second["decide"] + 40)
    line.report(second["decide"] + 20, REPORT_CUT, placed)
    line.event(EV_BURST_CUT, second["decide"] + 21, second["decide"] + 21)
    line.report(second["decide"] + 30, REPORT_COLLISION)
    line.event(EV_COLLISION, second["decide"] + 31, second["decide"] + 31)

    # A 1G burst held to its limit, then a 10G window whose pulse comes due 7 TQ after that limit. Its pulse takes
    # the rate back to 10G in the 8th cycle after the first cycle past the limit. A delimiter in each word from
    # the cycle before the pulse to its last cycle is not searched, and one in the word after the pulse is. The 1G
    # receiver decides a start in each of the pulse's first seven cycles.
    placed = window1g(overhead + 60, 90)
    start = line.first_start(placed["bd"], 9)
    line.accept_1g(placed, start)
    line.cursor = placed["stop"] + tol + 7 + lead
    tenth = window(window_length(line, 12), 91)
    rise = max(line.cycle_reaching(tenth["start"] - lead), limit_cycle(placed) + HOLD_LIMIT_1G + 1)
    tenth["pulse"]["rise"] = rise
    for cycle in range(rise - 1, rise + RX_RESET_CYCLES + 1):
        bit = cycle * WORD + rng.randrange(0, WORD - BLK)
        line.lay(bit, BURST_DELIM)
        line.found_bd.add(bit)
        if cycle == rise + RX_RESET_CYCLES:
            line.event(EV_BURST_UNEXPECTED, cycle, cycle + EVENT_SLACK)
    for cycle in range(rise, rise + RX_RESET_CYCLES - 1):
        line.report(cycle, REPORT_UNEXPECTED)
        line.event(EV_BURST_UNEXPECTED, cycle + 1, cycle + 1)
    burst = line.burst(line.bit_at(tenth["bd"]) + rng.randrange(0, WORD), 12)
    line.expect_burst(tenth, burst)

    # The same with the next pulse due before the hold at the limit ends, closer than placement allows, so that
    # it rises exactly in the 8th cycle after the first cycle past the limit
    line.gap(20)
    placed = window1g(overhead + 60, 92)
    start = line.first_start(placed["bd"], 2)
    line.accept_1g(placed, start)
    line.cursor = placed["stop"] + tol + 2 + lead
    tenth = window(window_length(line, 12), 93)
    tenth["pulse"]["rise"] = limit_cycle(placed) + HOLD_LIMIT_1G + 1
    line.missed(tenth)

    # A first start that lands while the pulse of its window waits behind the burst before leaves that pulse out
    # only when the window has the rate in use. Each window here starts where the one before ends and expects its
    # first start at once, so the start comes 11 cycles before the earlier burst's hold ends.
    for same_rate in (False, True):
        line.gap(30)
        if same_rate:
            before = window1g(overhead + 20, 96)
            line.accept_1g(before, line.first_start(before["bd"], 4))
        else:
            before = window(window_length(line, 20), 94)
            burst = line.burst(unicast_offset(line, before, rng), 40, 0, 0)
            line.expect_burst(before, burst, cut_at=line.bit_at(before["stop"] + tol),
                              ebd_guard=len(burst["blocks"]), want=("limit", None))
        line.cursor = before["stop"]
        placed = window(30, 95 + 2 * int(same_rate), rate_1g=True, overhead=0)
        line.expect_slot(placed)
        start = line.first_start(placed["bd"] - tol, 3)
        line.accept_1g(placed, start, end_report=start["decide"] + 20)


def plan_smoke(line, rng, args):
    layout = rng.getrandbits(32)
    bursts = smoke_scenario(line, random.Random(layout))

    # reset in mid-traffic some thousand cycles in, inside a burst, then the whole scenario again
    target = line.segment_start + rng.randint(1000, 6000)
    burst = next(b for b in bursts if line.cycle_of(b["bd_bit"]) >= target and b["data_blocks"] >= 20)
    reset_cycle = line.cycle_of(burst["bd_bit"]) + rng.randrange(8, 20)
    line.abandon(line.cycle_of(burst["bd_bit"]) - 4, reset_cycle)
    line.reset(reset_cycle)
    smoke_scenario(line, random.Random(layout))


def plan_cut(line, rng, args):
    """Bursts whose end delimiter is lost, cut with the close in the third or fourth parity block of the last
    codeword or in the block after it, at the first bit, the last bit and one between."""
    cfg = line.cfg
    tol = cfg["win_tol"]
    llid = 0x50
    for codewords in (1, 2):
        for last in (1, 2, 13, 22, 23, 24, 25, 26, 27):
            data_blocks = CW_DATA * (codewords - 1) + last
            blocks = data_blocks + CW_PAR * codewords
            for cut_block in (blocks - 2, blocks - 1, blocks):
                for into in (0, BLK - 1, rng.randrange(1, BLK - 1)):
                    # the arrival lands within the tolerance wherever the close falls
                    reach = BLK * (cut_block + 1) + into
                    length = round(reach / BITS_PER_TQ) + cfg["laser_on"] + cfg["sync_time"] - tol
                    window = line.window(length, llid, gap=rng.randrange(0, 30))
                    close = line.bit_at(window["stop"] + tol)
                    burst = line.burst(close - reach, data_blocks, rng.randrange(cfg["bd_tol"] + 1), cfg["bd_tol"] + 3)
                    line.expect_burst(window, burst, cut_at=close)
                    llid = llid + 1 if llid < 0x7F else 0x50


# BURST END SCENARIOS

SYMBOL_ERRORS_MAX = 16
LONGEST_GRANT = 0xFFFF  # the grant length field is 16 bits of TQ


def set_block(line, burst, index, value):
    burst["blocks"][index][0] = value
    line.lay(burst["blocks"][index][5], value)


def set_header(line, burst, index, header):
    set_block(line, burst, index, (burst["blocks"][index][0] & ~0b11) | header)


def symbol_bits(k, symbol):
    """Line bits of one transmitted symbol of a codeword of k data blocks, as (block in the codeword, bit in the
    block). Data symbols count from the first transmitted bit, and the 32 parity symbols follow them."""
    sent = -(-65 * k // 8)
    if symbol >= sent:
        q, i = divmod(symbol - sent, 8)
        return [(k + q, 2 + 8 * i + b) for b in range(8)]
    result = []
    for b in range(8):
        stream = 8 * symbol + b
        if stream < 65 * k:  # pad bits are never sent
            block, bit = divmod(stream, 65)
            result.append((block, 0 if bit == 0 else bit + 1))
    return result


def symbol_errors(line, burst, k, count, where, rng):
    """Flips count symbols of the burst's last codeword, in its data, its parity or both."""
    first = len(burst["blocks"]) - k - CW_PAR
    sent = -(-65 * k // 8)
    pool = {"data": range(sent), "parity": range(sent, sent + 32), "both": range(sent + 32)}[where]
    values = {}
    for symbol in rng.sample(list(pool), min(count, len(pool))):
        bits = symbol_bits(k, symbol)
        mask = 0
        while mask == 0:
            mask = rng.getrandbits(len(bits))
        for n, (block, bit) in enumerate(bits):
            if (mask >> n) & 1:
                index = first + block
                values[index] = values.get(index, burst["blocks"][index][0]) ^ (1 << bit)
    for index, value in values.items():
        set_block(line, burst, index, value)


def lose_end_delimiter(line, burst, rng, header=None):
    """Lays the end delimiter with more errors than tolerated, none of them in its sync header, or with the given
    header."""
    value = BURST_END_DELIM
    for position in rng.sample(range(2, BLK), line.cfg["bd_tol"] + 3):
        value ^= 1 << position
    if header is not None:
        value = (value & ~0b11) | header
    burst["ebd"] = value
    line.lay(burst["end"] - BLK, value)


def placed_window(line, rng, reach, llid, phase=None):
    """A unicast window whose limit falls reach line bits after a delimiter that lands within the tolerance.
    With phase, the limit takes that one of its four places in a 132-bit word."""
    cfg = line.cfg
    tol = cfg["win_tol"]
    length = round(reach / BITS_PER_TQ) + cfg["laser_on"] + cfg["sync_time"] - tol
    gap = 0 if line.tight else 4 * rng.randrange(0, 8)
    if phase is not None:
        gap += (phase - (line.cursor + length + tol)) % 4
    window = line.window(length, llid, gap=gap)
    return window, line.bit_at(window["stop"] + tol)


def plan_late_ebd(line, rng, args):
    """Intact end delimiters whose last bit lands d line bits past the limit, from both slots, at the four places
    the limit has in a word, so at four bit offsets of the delimiter for each d and slot."""
    bd_tol = line.cfg["bd_tol"]
    llid = 0x60
    for d in (-1, 0, 1, 65, 66, 131, 132, 197, 198):
        for k in (1, 2, 13, 24, 25, 26, 27):
            for phase in range(4):
                codewords = 1 + phase // 2
                data_blocks = CW_DATA * (codewords - 1) + k
                ebd_index = data_blocks + CW_PAR * codewords
                reach = BLK * ebd_index + 2 * BLK - 1 - d  # delimiter's first bit to the limit
                window, limit = placed_window(line, rng, reach, llid, phase)
                ebd_errors = 0 if phase % 2 == 0 else rng.randrange(bd_tol + 1)
                burst = line.burst(limit - reach, data_blocks, rng.randrange(bd_tol + 1), ebd_errors)
                assert burst["end"] - 1 == limit + d
                if not line.delimiter_taken(burst):
                    # lost at position 0, so the burst runs on to its limit after the full codeword, which is kept
                    # while its fourth parity block starts within the limit
                    want = ("after", ebd_index) if d < 2 * BLK else ("limit", None)
                    line.expect_burst(window, burst, cut_at=limit, ebd_guard=ebd_index, want=want)
                elif d <= 0:
                    line.expect_burst(window, burst, want="normal")
                elif d < 2 * BLK:
                    line.expect_burst(window, burst, cut_at=limit, ebd_guard=ebd_index, want=("ebd", ebd_index))
                else:
                    line.expect_burst(window, burst, cut_at=limit, ebd_guard=ebd_index, want=("limit", None))
                llid = llid + 1 if llid < 0x7F else 0x60


def lost_burst(line, rng, llid, codewords, k, after, errors=0, where="both", header=None, into=None):
    """A burst whose end delimiter is lost and whose limit falls in the block that many blocks past its last
    parity block (0: in the last parity block, -1: in the one before), at bit into of that block or anywhere."""
    data_blocks = CW_DATA * (codewords - 1) + k
    last_parity = data_blocks + CW_PAR * codewords - 1
    reach = BLK * (last_parity + after + 1) + (rng.randrange(BLK) if into is None else into)
    window, limit = placed_window(line, rng, reach, llid)
    burst = line.burst(limit - reach, data_blocks, rng.randrange(line.cfg["bd_tol"] + 1), 0)
    lose_end_delimiter(line, burst, rng, header)
    if errors:
        symbol_errors(line, burst, k, errors, where, rng)
    return window, burst, limit, last_parity + 1


def plan_lost_ebd(line, rng, args):
    """Bursts whose end delimiter is lost, with the limit 0 to 10 blocks past the last parity block, a grant of the
    largest length, symbol errors in the last codeword, and header errors that must not end a burst early."""
    bd_tol = line.cfg["bd_tol"]
    llid = 0x10
    variants = [(0, "both"), (rng.randint(1, SYMBOL_ERRORS_MAX), "data"),
                (rng.randint(1, SYMBOL_ERRORS_MAX), "parity"), (SYMBOL_ERRORS_MAX, "both")]
    for codewords, k in ((1, 1), (1, 2), (1, 13), (1, 24), (1, 25), (1, 26), (1, 27), (2, 1), (2, 26), (2, 27)):
        for after in (-1, 0, 1, 2, 3, 10, 11):
            for errors, where in variants:
                window, burst, limit, n = lost_burst(line, rng, llid, codewords, k, after, errors, where)
                if after < 0:
                    want = ("limit", None)
                elif k == CW_DATA and after == 0:
                    want = ("whole", n)
                elif k == CW_DATA:
                    want = ("after", n)
                else:
                    want = ("headers", n)
                line.expect_burst(window, burst, cut_at=limit, ebd_guard=n, want=want)
                llid = llid + 1 if llid < 0x3F else 0x10

    # the block after the parity reads 11, or a parity header is hit: the codeword is left unfinished. The limit
    # falls in that block, so that no block of the noise after it can complete the headers of a later end.
    for k in (1, 13, 26):
        window, burst, limit, n = lost_burst(line, rng, llid, 1, k, 1, header=0b11)
        line.expect_burst(window, burst, cut_at=limit, ebd_guard=n, want=("limit", None))
        window, burst, limit, n = lost_burst(line, rng, llid, 1, k, 1)
        set_header(line, burst, k + 1, rng.choice([0b01, 0b10]))
        line.expect_burst(window, burst, cut_at=limit, ebd_guard=n, want=("limit", None))

    # header errors in bursts with an intact end delimiter: one in a data block, three that complete the pattern
    # with the first parity block, and those three with a fourth in the second parity block, which ends the burst
    # early so that it shows as cut
    for codewords, k in ((1, 4), (1, 13), (1, 26), (2, 13)):
        data_blocks = CW_DATA * (codewords - 1) + k
        for errors in (1, 3, 4):
            window = line.window(window_length(line, data_blocks), llid, gap=rng.randrange(0, 30))
            burst = line.burst(unicast_offset(line, window, rng), data_blocks, 0, rng.randrange(bd_tol + 1))
            # in a two-codeword burst the full codeword's own first parity block completes the pattern
            p0 = CW_DATA if codewords == 2 else k
            if errors == 1:
                set_header(line, burst, rng.randrange(p0), rng.choice([0b00, 0b11]))
            else:
                for offset, header in zip((3, 2, 1), (0b00, 0b11, 0b11)):
                    set_header(line, burst, p0 - offset, header)
            if errors == 4:
                set_header(line, burst, p0 + 1, rng.choice([0b01, 0b10]))
                limit = line.bit_at(window["stop"] + line.cfg["win_tol"])
                line.expect_burst(window, burst, cut_at=limit, ebd_guard=len(burst["blocks"]),
                                  want=("headers", p0 + 1))
            else:
                line.expect_burst(window, burst, want="normal")
            llid = llid + 1 if llid < 0x3F else 0x10

    # grants of the largest length with a one-codeword burst at the earliest arrival, so the limit falls as far
    # past the last parity block as a window allows
    for tol in (2, 255):
        line.quiet_change(win_tol=tol)
        line.gap(4 * tol + 100)
        for k, errors in ((1, 0), (26, SYMBOL_ERRORS_MAX), (27, 0), (27, SYMBOL_ERRORS_MAX), (13, 5), (1, 16)):
            if tol == 255 and k != 13:
                continue
            # the window is in the list before it is popped, 4 TQ plus the tolerance ahead of its earliest delimiter
            window = line.window(LONGEST_GRANT, llid, gap=rng.randrange(0, 30), lead=2 * tol + 600)
            bd_bit = line.bit_at(window["bd"] - tol)
            burst = line.burst(bd_bit, k, rng.randrange(bd_tol + 1), 0)
            lose_end_delimiter(line, burst, rng)
            if errors:
                symbol_errors(line, burst, k, errors, "both", rng)
            limit = line.bit_at(window["stop"] + tol)
            n = len(burst["blocks"])
            print(f"lost_ebd: limit in the block {(limit - burst['end']) // BLK + 1} blocks past the last parity "
                  f"block (k {k}, WIN_TOL {tol})")
            want = ("after", n) if k == CW_DATA else ("headers", n)
            line.expect_burst(window, burst, cut_at=limit, ebd_guard=n, want=want)
            llid = llid + 1 if llid < 0x3F else 0x10
        line.quiet_change(win_tol=2)

    # a full last codeword with the limit on the first and on the last bit of its fourth parity block: the cut
    # keeps the whole codeword. The window before closes 255 TQ past its end.
    line.gap(4 * 255)
    for codewords in (1, 2, 3):
        for into in (0, BLK - 1):
            window, burst, limit, n = lost_burst(line, rng, llid, codewords, CW_DATA, 0, into=into)
            line.expect_burst(window, burst, cut_at=limit, ebd_guard=n, want=("whole", n))
            llid = llid + 1 if llid < 0x3F else 0x10


def payload_errors(value, count, rng):
    """Flips count bits of a block's payload, keeping its sync header."""
    for position in rng.sample(range(2, BLK), count):
        value ^= 1 << position
    return value


def parity_header_errors(line, burst, count, rng):
    """Flips count of the eight sync header bits of the burst's last four parity blocks."""
    first = len(burst["blocks"]) - CW_PAR
    for bit in rng.sample(range(2 * CW_PAR), count):
        index = first + bit // 2
        set_block(line, burst, index, burst["blocks"][index][0] ^ (1 << (bit % 2)))


def plan_end_rules(line, rng, args):
    """Which blocks are taken for the end delimiter, by their distance from it and the sync headers before them;
    bursts truncated by a later delimiter after a whole codeword; discovery bursts that end at their parity
    headers."""
    cfg = line.cfg
    llid = 0x10

    def next_llid():
        nonlocal llid
        llid = llid + 1 if llid < 0x3F else 0x10
        return llid

    def unicast(data_blocks, ebd_errors):
        window = line.window(window_length(line, data_blocks), next_llid(), gap=rng.randrange(0, 30))
        tol = cfg["bd_tol"]
        return window, line.burst(unicast_offset(line, window, rng), data_blocks, rng.randrange(tol + 1), ebd_errors)

    for tol in (8, 4, 2, 1):
        line.set_bd_tol(tol)
        line.gap(40)
        bare = min(tol, BARE_TOL)

        # data blocks at BD_TOL, one error past the bare tolerance and at it, at codeword positions 5 to 26 of a
        # full codeword and of a last one: only the bare tolerance, which BD_TOL caps, ends the burst there
        for errors in sorted({tol, bare, bare + 1}):
            for index in (5, rng.randrange(6, 26), 26, CW_BLKS + 5, CW_BLKS + rng.randrange(6, 13)):
                window, burst = unicast(40, rng.randrange(tol + 1))
                set_block(line, burst, index, payload_errors(BURST_END_DELIM, errors, rng))
                if errors <= bare:
                    line.expect_ended_at(window, burst, index)
                else:
                    line.expect_burst(window, burst, want="normal")

        # a data block at BD_TOL after a full codeword, where its parity headers precede it, ends the burst only
        # within the threshold of position 0
        for header_errors in (0, 1, 2):
            window, burst = unicast(40, rng.randrange(tol + 1))
            set_block(line, burst, CW_BLKS, payload_errors(BURST_END_DELIM, tol, rng))
            for bit in rng.sample(range(2 * CW_PAR), header_errors):
                index = CW_DATA + bit // 2
                set_block(line, burst, index, burst["blocks"][index][0] ^ (1 << (bit % 2)))
            if tol <= end_threshold(tol, 0, header_errors):
                line.expect_ended_at(window, burst, CW_BLKS)
            else:
                line.expect_burst(window, burst, want="normal")

        # the end delimiter at BD_TOL after intact parity headers and after one and two header errors, and at the
        # bare tolerance and one past it after two
        for data_blocks in (13, 27, 40):
            k = data_blocks % CW_DATA or CW_DATA
            for header_errors, errors in ((0, tol), (1, tol), (2, tol), (2, bare), (2, bare + 1)):
                window, burst = unicast(data_blocks, errors)
                parity_header_errors(line, burst, header_errors, rng)
                n = len(burst["blocks"])
                if errors <= end_threshold(tol, n % CW_BLKS, header_errors):
                    line.expect_burst(window, burst, want="normal")
                else:
                    # The burst stays open to its limit. The line after it may still show parity headers, which
                    # end the last codeword there but leave a unicast burst open.
                    limit = line.bit_at(window["stop"] + cfg["win_tol"])
                    line.expect_burst(window, burst, cut_at=limit, ebd_guard=n, want=("after", n))
    line.set_bd_tol(4)

    # a discovery burst whose end delimiter is lost ends at its parity headers and counts as cut, so a later
    # burst in the window that does not overlap it is not a collision
    laser_sync = (cfg["laser_on"] + cfg["sync_time"]) * BITS_PER_TQ
    for k in (1, 4, 13, 26, 27):
        window = line.window(700, 0x00, disc=True, span=0, gap=rng.randrange(0, 30))
        bd_bit = line.bit_at(window["start"] + 20) + rng.randrange(WORD)
        for _ in range(2):
            burst = line.burst(bd_bit, k, rng.randrange(5), 0, sd_tail=0)
            lose_end_delimiter(line, burst, rng)
            end = len(burst["blocks"])
            if k < CW_DATA:
                line.expect_ended_at(window, burst, end, by_headers=True)
            else:
                # a full codeword has no parity header end, so its burst stays open and runs on to the next
                # delimiter, which counts a collision
                later_bit = burst["end"] + laser_sync + rng.randrange(BLK)
                line.expect_truncated(window, burst, later_bit, exact=True, want=("after", end))
                line.event(EV_COLLISION, line.cycle_of(later_bit), line.close_cycle(window) + EVENT_SLACK)
            # the next laser starts right after the lost end delimiter
            bd_bit = burst["end"] + laser_sync + rng.randrange(BLK)
            if k == CW_DATA:
                # Random laser-on time can show parity headers, which would end this burst early and take the
                # collision away, so the ONU sends data blocks there. Their own generator keeps the stream of
                # the other scenarios unchanged.
                filler = random.Random(burst["end"])
                sync_start = bd_bit - cfg["sync_time"] * BITS_PER_TQ // BLK * BLK
                for at in range(burst["end"], sync_start, BLK):
                    line.lay(at, 0b10 | (filler.getrandbits(64) << 2))
        burst = line.burst(bd_bit, rng.randint(1, 30), rng.randrange(5), rng.randrange(5))
        line.expect_burst(window, burst)

    # the same near the window's limit, with the last bit of N before it, on it and past it, so that the next
    # window's receiver reset waits for the hold of the burst or of its cut
    for d in (200, 131, 66, 1, 0, -1, -66, -131):
        for phase in range(4):
            k = rng.choice((2, 13, 26))
            length = 120
            gap = 4 * rng.randrange(0, 2)
            gap += (phase - (line.cursor + gap + length + cfg["win_tol"])) % 4
            window = line.window(length, 0x00, disc=True, span=0, gap=gap)
            limit = line.bit_at(window["stop"] + cfg["win_tol"])
            n_last = limit - d
            bd_bit = n_last - BLK * (k + CW_PAR + 2) + 1
            burst = line.burst(bd_bit, k, rng.randrange(5), 0, sd_tail=0)
            lose_end_delimiter(line, burst, rng)
            line.expect_ended_at(window, burst, len(burst["blocks"]), by_headers=True)
            normal(line, rng, next_llid(), rng.randint(1, 30))

    # a discovery burst truncated by a later delimiter keeps a whole codeword when its latest kept block is a
    # fourth parity block, and otherwise ends before the parity
    for last_kept, want in ((61, ("whole", 62)), (123, ("whole", 124)), (59, ("limit", None)),
                            (29, ("limit", None)), (31, ("limit", None))):
        window = line.window(900, 0x00, disc=True, span=0, gap=rng.randrange(0, 30))
        bd_bit = line.bit_at(window["start"] + 20) + rng.randrange(WORD)
        burst = line.burst(bd_bit, 150, rng.randrange(5), 0)
        pairs = last_kept // 2
        word = ((bd_bit + 2 * BLK * pairs) // WORD + 1) * WORD
        later_bit = word + rng.randrange(WORD)
        later = line.burst(later_bit, 120, rng.randrange(5), rng.randrange(5))
        line.expect_truncated(window, burst, later_bit, exact=True, want=want)
        line.event(EV_COLLISION, line.cycle_of(later_bit), line.close_cycle(window) + EVENT_SLACK)
        line.expect_burst(window, later)


def plan_end_threshold(line, rng, args):
    """End delimiters and data blocks at the threshold of their codeword position and one error past it."""
    cfg = line.cfg
    llid = 0x40

    def unicast(data_blocks, ebd_errors):
        nonlocal llid
        llid = llid + 1 if llid < 0x7F else 0x40
        window = line.window(window_length(line, data_blocks), llid, gap=rng.randrange(0, 30))
        tol = cfg["bd_tol"]
        return window, line.burst(unicast_offset(line, window, rng), data_blocks, rng.randrange(tol + 1), ebd_errors)

    # The end delimiter at its threshold and one error past it, at position 0 after a full codeword and at
    # positions 5 to 30 after a shorter one, from both slots, after intact parity headers and one header error.
    # Its errors spare the sync header, so one past the threshold at positions 5 to 30 still ends the codeword by
    # intact parity headers.
    for tol in (8, 4, 2):
        line.set_bd_tol(tol)
        line.gap(40)
        short = (rng.randrange(1, 26, 2), rng.randrange(2, 27, 2))
        for data_blocks in (27, 54) + short + (CW_DATA + short[0],):
            for header_errors in (0, 1):
                n = data_blocks + CW_PAR * -(-data_blocks // CW_DATA)
                threshold = end_threshold(tol, n % CW_BLKS, header_errors)
                for errors in (threshold, threshold + 1):
                    window, burst = unicast(data_blocks, 0)
                    burst["ebd"] = payload_errors(BURST_END_DELIM, errors, rng)
                    line.lay(burst["end"] - BLK, burst["ebd"])
                    parity_header_errors(line, burst, header_errors, rng)
                    assert len(burst["blocks"]) == n
                    if errors <= threshold:
                        line.expect_burst(window, burst, want="normal")
                        continue
                    limit = line.bit_at(window["stop"] + cfg["win_tol"])
                    # Without intact parity headers the burst stays open to its limit, and the line after it may
                    # still end the last codeword there by parity headers
                    want = ("headers", n) if n % CW_BLKS and header_errors == 0 else ("after", n)
                    line.expect_burst(window, burst, cut_at=limit, ebd_guard=n, want=want)

        # a data block at position 0 after a full codeword within the threshold there ends the burst, which is the
        # residual early end that the rule accepts, and one error more does not
        for index in (CW_BLKS, 2 * CW_BLKS):
            for header_errors in (0, 1):
                threshold = end_threshold(tol, 0, header_errors)
                for errors in (threshold, threshold + 1):
                    window, burst = unicast(70, rng.randrange(tol + 1))
                    set_block(line, burst, index, payload_errors(BURST_END_DELIM, errors, rng))
                    for bit in rng.sample(range(2 * CW_PAR), header_errors):
                        parity = index - CW_PAR + bit // 2
                        set_block(line, burst, parity, burst["blocks"][parity][0] ^ (1 << (bit % 2)))
                    if errors <= threshold:
                        line.expect_ended_at(window, burst, index)
                    else:
                        line.expect_burst(window, burst, want="normal")
    line.set_bd_tol(4)


# CUT PAIRS

MIB_BURST_OK = 22
MIB_BURST_CUT = 24
PAIR_CFG = {"bd_tol": 8}  # the end delimiter and the delimiter after it can share up to 2 BD_TOL mismatches


def lay_bits(line, bit, values):
    line.writes.append((bit, values))
    line.end_bit = max(line.end_bit, bit + len(values))


def pair_shares(tol):
    """Overlaps s of an end delimiter's last bits with a delimiter's first bits that both patterns can share
    within tol bit errors each."""
    ebd = to_bits(BURST_END_DELIM)
    bd = to_bits(BURST_DELIM)
    return [s for s in range(1, BLK + 1) if int(np.count_nonzero(ebd[BLK - s :] != bd[:s])) <= 2 * tol]


def lay_shared(line, rng, n_bit, later_bit):
    """Lays an end delimiter at n_bit and over its last bits a delimiter at later_bit. The bits they share carry
    the mismatches of the two patterns, split at random so that each stays within BD_TOL of its own."""
    tol = line.cfg["bd_tol"]
    share = n_bit + BLK - later_bit
    ebd_ref = to_bits(BURST_END_DELIM)
    bd_ref = to_bits(BURST_DELIM)
    ebd = ebd_ref.copy()
    bd = bd_ref.copy()
    mismatches = [i for i in range(share) if ebd_ref[BLK - share + i] != bd_ref[i]]
    taken = rng.randint(max(0, len(mismatches) - tol), min(len(mismatches), tol))
    on_ebd = set(rng.sample(mismatches, taken))
    for i in mismatches:
        if i in on_ebd:
            ebd[BLK - share + i] = bd_ref[i]
        else:
            bd[i] = ebd_ref[BLK - share + i]
    assert np.count_nonzero(ebd != ebd_ref) <= tol and np.count_nonzero(bd != bd_ref) <= tol
    lay_bits(line, n_bit, ebd)
    lay_bits(line, later_bit, bd)


def lay_later(line, rng, later_bit, shared_with=None):
    """The later burst: its delimiter, over the end delimiter at shared_with if given, then data blocks whose
    headers can never complete parity headers, and its own signal detect."""
    if shared_with is None:
        line.lay(later_bit, BURST_DELIM)
    else:
        lay_shared(line, rng, shared_with, later_bit)
    blocks = 20
    for n in range(blocks):
        line.lay(later_bit + BLK * (n + 1), random_data_block(rng))
    line.sd_ranges.append((later_bit, later_bit + BLK * (blocks + 1)))


def link(line, lane, counter, llid, lo, hi):
    line.expect.append(("J", lo, f"J {lane} {counter} {llid:x} {lo} {hi}"))


def expect_opened(line, window, bd_bit, limit):
    """A delimiter accepted within the limit of a discovery window, with the burst cut at the limit. With no block
    within the limit, the burst passes nothing on."""
    if (limit - bd_bit) // BLK >= 1:
        line.expect_burst(window, {"bd_bit": bd_bit, "blocks": []}, cut_at=limit)
        return
    line.found_bd.add(bd_bit)
    line.found_in(window, bd_bit)
    close = line.close_cycle(window)
    line.hold_off(bd_bit, close)
    line.event(EV_BURST_OK, line.cycle_of(bd_bit + BLK - 1), close + EVENT_SLACK)
    line.event(EV_BURST_CUT, close - 1, close + EVENT_SLACK)


def expect_unexpected(line, window, bd_bit):
    line.found_bd.add(bd_bit)
    line.event(EV_BURST_UNEXPECTED, line.cycle_of(bd_bit + BLK - 1), line.close_cycle(window) + EVENT_SLACK)


def pair_burst(line, rng, window, limit, d, k):
    """A one-codeword burst of k data blocks whose end delimiter N has its last bit d line bits past the limit."""
    ebd_index = k + CW_PAR
    n_last = limit + d
    burst = line.burst(n_last + 1 - BLK * (ebd_index + 2), k, rng.randrange(line.cfg["bd_tol"] + 1), 0)
    assert burst["end"] - 1 == n_last and line.delimiter_taken(burst)
    return burst, ebd_index


def expect_ended(line, window, burst, ebd_index, limit, d):
    if d <= 0:
        line.expect_burst(window, burst, want="normal")
    else:
        line.expect_burst(window, burst, cut_at=limit, ebd_guard=ebd_index, want=("ebd", ebd_index))


def pair_kept(burst, index, later_bit):
    """Whether a delimiter at later_bit leaves the older burst its block index: the first block of that block's pair
    starts before the start of the delimiter's word plus 66 bits."""
    word = later_bit // WORD * WORD
    return burst["bd_bit"] + BLK * (2 * (index // 2) + 1) < word + BLK


def plan_cut_pair(line, rng, args):
    """Discovery windows with a burst X whose end delimiter ends d bits past the limit and a delimiter Y that
    starts within the limit over the last s bits of it, at each place of the limit in a word. When Y's word keeps
    the pair of X's end delimiter, both are cut, the second cut in the cycle after the first. Otherwise Y truncates
    X with a collision and only Y is cut. Then the same line in unicast windows, and Y right after X."""
    cfg = line.cfg
    tol = cfg["win_tol"]
    line.expect.append(("V", 0, "V"))
    shares = pair_shares(cfg["bd_tol"])
    cases = [(d, s) for s in shares for d in range(1, s)]
    rng.shuffle(cases)
    print(f"cut_pair: {len(cases)} overlaps at each of 4 limit places, overlaps {shares}")

    def disc_window(phase, k):
        length = 16 + -(-BLK * (k + CW_PAR + 2) // BITS_PER_TQ)
        gap = 40 + rng.randrange(0, 8)
        gap += (phase - (line.cursor + gap + length + tol)) % 4
        window = line.window(length, 0x00, disc=True, span=0, gap=gap)
        limit = line.bit_at(window["stop"] + tol)
        assert limit % WORD == 33 * phase
        return window, limit

    # overlapping pairs
    kept = dropped = 0
    for phase in range(4):
        for d, s in cases:
            k = rng.choice((1, 2, 3, 12, 25, 26))
            window, limit = disc_window(phase, k)
            burst, ebd_index = pair_burst(line, rng, window, limit, d, k)
            later_bit = burst["end"] - s
            assert later_bit <= limit
            lay_later(line, rng, later_bit, shared_with=burst["end"] - BLK)
            close = line.close_cycle(window)
            if pair_kept(burst, ebd_index, later_bit):
                expect_ended(line, window, burst, ebd_index, limit, d)
                line.expect.append(("D", close - 1, f"D {EV_BURST_CUT} {close - 1} {close + EVENT_SLACK}"))
                kept += 1
            else:
                # N is dropped with its pair before it is examined, so Y ends X as any delimiter inside a burst
                line.expect_truncated(window, burst, later_bit, exact=True, want=("limit", None), ebd_guard=ebd_index)
                line.event(EV_COLLISION, line.cycle_of(later_bit), close + EVENT_SLACK)
                dropped += 1
            expect_opened(line, window, later_bit, limit)
    print(f"cut_pair: end delimiter pair kept in {kept} windows, dropped in {dropped}")

    # Y right after X, within the limit or past it, with no collision
    for phase in range(4):
        for d in (-133, -67, -66, -1, 0, 1, 65, 66, 131):
            k = rng.choice((1, 3, 26))
            window, limit = disc_window(phase, k)
            burst, ebd_index = pair_burst(line, rng, window, limit, d, k)
            lay_later(line, rng, burst["end"])
            expect_ended(line, window, burst, ebd_index, limit, d)
            if burst["end"] <= limit:
                expect_opened(line, window, burst["end"], limit)
            else:
                expect_unexpected(line, window, burst["end"])

    # unicast windows: the second delimiter is unexpected, and X alone is cut, with its link events
    llid = 0x70
    widest = max(shares)
    for phase in range(4):
        for d, s in rng.sample(cases, 6) + [(1, 2), (widest - 1, widest)]:
            k = rng.choice((1, 3, 26))
            ebd_index = k + CW_PAR
            window, limit = placed_window(line, rng, BLK * (ebd_index + 2) - 1 - d, llid, phase)
            assert limit % WORD == 33 * phase
            burst, ebd_index = pair_burst(line, rng, window, limit, d, k)
            later_bit = burst["end"] - s
            lay_later(line, rng, later_bit, shared_with=burst["end"] - BLK)
            expect_ended(line, window, burst, ebd_index, limit, d)
            expect_unexpected(line, window, later_bit)
            close = line.close_cycle(window)
            link(line, 0, MIB_BURST_OK, llid, line.cycle_of(burst["bd_bit"] + BLK - 1), close + EVENT_SLACK)
            link(line, 2, MIB_BURST_CUT, llid, close - 1, close + EVENT_SLACK)
            llid = llid + 1 if llid < 0x7F else 0x70


PLANS = {"delim": plan_delim, "tolerance": plan_tolerance, "windows": plan_windows, "smoke": plan_smoke,
         "cut": plan_cut, "late_ebd": plan_late_ebd, "lost_ebd": plan_lost_ebd, "end_rules": plan_end_rules,
         "end_threshold": plan_end_threshold, "cut_pair": plan_cut_pair}
PLAN_CFG = {"smoke": SMOKE_CFG, "cut_pair": PAIR_CFG}
# Each mode keeps its own random stream, so a new mode does not change the others' stimulus
MODES = ["delim", "tolerance", "windows", "smoke", "cut", "late_ebd", "lost_ebd", "end_rules", "end_threshold",
         "cut_pair"]


# CHECKS


def distances(line_bits, pattern):
    ref = to_bits(pattern)
    count = len(line_bits) - BLK + 1
    result = np.zeros(count, dtype=np.uint8)
    for j in range(BLK):
        result += line_bits[j : j + count] != ref[j]
    return result


def check_line(line, bits):
    """The only delimiters within tolerance must be those the test lays on purpose. Returns the distance of every
    66-bit window from the end delimiter."""
    zones = line.tol_zones + [(line.tol_start, len(bits), line.tol_value)]
    bd = distances(bits, BURST_DELIM)
    tolerance = np.zeros(len(bd), dtype=np.uint8)
    for first, last, tol in zones:
        tolerance[max(0, first) : max(0, min(len(bd), last))] = tol
    hits = set(int(bit) for bit in np.nonzero(bd <= tolerance)[0])
    stray = hits - line.found_bd
    assert not stray, f"stray delimiters at line bits {sorted(stray)[:5]}"
    missing = line.found_bd - hits
    assert not missing, f"delimiters not within tolerance at {sorted(missing)[:5]}"

    ebd = distances(bits, BURST_END_DELIM)
    for first, blocks in line.ebd_checks:
        for index in range(blocks):
            at = first + index * BLK
            if at < len(ebd):
                assert not reads_as_end(bits, ebd, at, tolerance[at], index % CW_BLKS), \
                    f"a block at line bit {at} reads as an end delimiter"
    return ebd


def build(line, rng, pad_cycles):
    cycles = line.cycle_of(line.end_bit) + pad_cycles
    total = cycles * WORD
    bits = np.frombuffer(rng.randbytes(total // 8 + 1), dtype=np.uint8)
    bits = np.unpackbits(bits, bitorder="little")[:total].copy()
    for bit, values in line.writes:
        bits[bit : bit + len(values)] = values
    sd = np.zeros(cycles, dtype=np.uint8)
    for first, last in line.sd_ranges:
        sd[max(0, first // WORD) : min(cycles, (last + WORD - 1) // WORD)] = 1
    return cycles, bits, sd


def read_block(bits, at, binary):
    """The block at line bit at. A line of 0 and 1 only (binary) is packed in one step."""
    chunk = bits[at : at + BLK]
    if binary:
        return int.from_bytes(np.packbits(chunk, bitorder="little").tobytes(), "little")
    value = 0
    for i, bit in enumerate(chunk):
        value |= int(bit) << i
    return value


def block_header(bits, at):
    return int(bits[at]) | (int(bits[at + 1]) << 1)


def parity_header_distance(bits, at):
    """Bit errors of the sync headers of the four blocks before the block at line bit at, against the parity
    headers."""
    return sum(bin(block_header(bits, at - BLK * (CW_PAR - q)) ^ PARITY_HEADERS[q]).count("1")
               for q in range(CW_PAR))


def reads_as_end(bits, ebd, at, tol, position):
    """The block at line bit at, at that codeword position, is taken for the end delimiter: within the threshold
    that the sync headers of the four blocks before it give."""
    return ebd[at] <= end_threshold(tol, position, parity_header_distance(bits, at))


def find_end(bits, ebd, record, last_n):
    """The block N that ends the burst's last codeword, as the interface specification states it: the first block
    at codeword position 5 to 30, or 0 after a whole codeword, up to block last_n, that is an end delimiter or
    follows four parity headers without carrying 11 itself. Returns its index and whether it is an end delimiter."""
    bd_bit = record["bd_bit"]
    for index in range(1, last_n + 1):
        position = index % CW_BLKS
        if 0 < position <= CW_PAR:
            continue
        at = bd_bit + BLK * (index + 1)
        if reads_as_end(bits, ebd, at, record["tol"], position):
            return index, True
        headers = [block_header(bits, at - BLK * (CW_PAR - q)) for q in range(CW_PAR)]
        if position > CW_PAR and headers == list(PARITY_HEADERS) and block_header(bits, at) != 0b11:
            return index, False
    return None, False


def blocks_within(record):
    """Blocks that start no later than the limit, or for a burst truncated by a later delimiter the blocks it keeps:
    each pair whose first block starts before the start of the word with the later delimiter plus 66 bits."""
    bd_bit = record["bd_bit"]
    if record.get("trunc_word") is None:
        return (record["limit"] - bd_bit) // BLK
    # block 2i starts at bd_bit + 66 (2i + 1)
    pairs = -(-(record["trunc_word"] - bd_bit) // (2 * BLK))
    return 2 * pairs


def settle(record, bits, ebd):
    """Cuts a burst at its limit, or truncates it at a later delimiter. It ends on the codeword that N closes, or
    else on its latest block that it keeps and that is not the first, second or third parity block by position."""
    blocks = record["blocks"]
    within = blocks_within(record)
    # a cut examines the first block past the limit as N, a truncation only the blocks it keeps
    last_n = within if record.get("trunc_word") is None else within - 1
    end, is_ebd = find_end(bits, ebd, record, last_n)
    if end is not None:
        assert end <= len(blocks)
        del blocks[end:]
        for index in range(end - CW_PAR, end):
            blocks[index][1] = BK_PARITY
        blocks[end - CW_PAR - 1][1] = BK_LAST_DATA
    else:
        last = max(index for index in range(min(within, len(blocks)))
                   if blocks[index][1] != BK_PARITY or index % CW_BLKS == CW_BLKS - 1)
        del blocks[last + 1 :]
    blocks[-1][4] = True
    return end, is_ebd


def fill_blocks(line, bits, ebd):
    """Cut bursts run on into whatever the line holds, so their blocks are read back from it. Each burst with an
    intended end is checked against the end that the line gives, so that a scenario cannot drift from its purpose."""
    binary = int(bits.max(initial=0)) <= 1
    for item in line.expect:
        if item[0] != "S":
            continue
        record = item[2]
        for block in record["blocks"]:
            if block[0] is None:
                block[0] = read_block(bits, block[5], binary)
        want = record["want"]
        if not record["cut"]:
            if want is not None:
                end, is_ebd = find_end(bits, ebd, record, blocks_within(record))
                if want == "normal":
                    assert end == len(record["blocks"]) and is_ebd, \
                        f"burst at {record['bd_bit']} does not end normally"
                else:
                    assert want == ("headers", end) and not is_ebd, f"burst at {record['bd_bit']}: end {end}, {want}"
            continue
        count = len(record["blocks"])
        end, is_ebd = settle(record, bits, ebd)
        if want is None:
            continue
        kind, at = want
        if kind == "ebd":
            assert end == at and is_ebd, f"burst at {record['bd_bit']}: end {end}, expected the end delimiter at {at}"
        elif kind == "headers":
            assert end == at and not is_ebd, f"burst at {record['bd_bit']}: end {end}, expected headers at {at}"
        elif kind == "limit":
            assert end is None, f"burst at {record['bd_bit']}: ends at {end}, expected at its limit"
        elif kind == "after":
            assert end is None or end > at, f"burst at {record['bd_bit']}: ends at {end}, within its first {at}"
            assert count >= at
        elif kind == "whole":
            blocks = len(record["blocks"])
            assert end is None and blocks == at, f"burst at {record['bd_bit']}: {blocks} blocks, expected {at}"
            assert at % CW_BLKS == 0
        else:
            raise ValueError(f"unknown burst end {kind}")


def write(folder, line, cycles, bits, sd, mode):
    resets = {}
    for cycle, length in line.resets:
        for n in range(length):
            resets[cycle + n] = True
    segment_starts = [0] + [cycle + length for cycle, length in line.resets]

    commands = sorted(line.commands)
    words = np.packbits(np.concatenate([bits.reshape(cycles, WORD), np.zeros((cycles, 4), dtype=np.uint8)], axis=1),
                        axis=1, bitorder="little")
    with open(os.path.join(folder, "stim.txt"), "w") as out:
        index = 0
        segment = 0
        for cycle in range(cycles):
            while index < len(commands) and commands[index][0] <= cycle:
                out.write(commands[index][2] + "\n")
                index += 1
            while segment + 1 < len(segment_starts) and segment_starts[segment + 1] <= cycle:
                segment += 1
            if cycle in resets:
                out.write(f"L 0 0 {sd[cycle]} 0 0 {int.from_bytes(words[cycle].tobytes(), 'little'):033x}\n")
                continue
            local = cycle - segment_starts[segment]
            fifths = 5 * line.time_start + 4 * local
            tq = (fifths // 5) % (1 << 32)
            sweep = int(local < SWEEP_CYCLES)
            word = int.from_bytes(words[cycle].tobytes(), "little")
            out.write(f"L 1 {sweep} {sd[cycle]} {tq:08x} {fifths % 5} {word:033x}\n")
        out.write("Q\n")

    with open(os.path.join(folder, "expect.txt"), "w") as out:
        out.write(f"N {mode} {cycles}\n")
        for cycle, length in line.resets:
            out.write(f"R {cycle} {length}\n")
        for item in sorted(line.expect, key=lambda item: (item[1], item[0])):
            if item[0] != "S":
                out.write(item[2] + "\n")
                continue
            record = item[2]
            blocks = record["blocks"]
            loose = record["low"] is not None
            low = record["low"] if loose else len(blocks)
            high = record["high"] if loose else len(blocks)
            out.write(f"S {record['first']} {low} {high} {int(loose)} {record['tag']} {len(blocks)}\n")
            for block, kind, cw_start, burst_start, burst_end, at in blocks:
                flags = (int(cw_start) << 2) | (int(burst_start) << 1) | int(burst_end)
                out.write(f"K {block:017x} {kind} {flags} {(at + BLK - 1) // WORD}\n")
        out.write("Q\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=MODES, required=True)
    parser.add_argument("--short", action="store_true", help="short laser and sync times")
    parser.add_argument("--tight", action="store_true", help="windows packed at the placement minimum")
    parser.add_argument("--wide", action="store_true", help="largest arrival tolerance, long receiver reset lead")
    parser.add_argument("--time-start", type=lambda text: int(text, 0), default=0, help="localTime after reset, TQ")
    args = parser.parse_args()
    rng = random.Random(args.seed * 104729 + MODES.index(args.mode))

    cfg = dict(PLAN_CFG.get(args.mode, {}))
    if args.short:
        cfg.update(SHORT_CFG)
    if args.tight:
        cfg.update(TIGHT_CFG)
    if args.wide:
        cfg.update(WIDE_CFG)
    line = Line(args, rng, cfg)
    PLANS[args.mode](line, rng, args)
    line.gap(100)
    end = line.cycle_reaching(line.cursor) + 200
    line.end_bit = max(line.end_bit, end * WORD)
    line.pulses()
    cycles, bits, sd = build(line, rng, 8)
    ebd = check_line(line, bits)
    fill_blocks(line, bits, ebd)
    write(args.out, line, cycles, bits, sd, args.mode)
    counts = ", ".join(f"{kind}:{count}" for kind, count in sorted(line.counts.items()))
    print(f"{args.mode}: {cycles} cycles, {line.windows} windows, events {counts}")


if __name__ == "__main__":
    main()

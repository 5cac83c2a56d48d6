#!/usr/bin/env python3
import argparse
import os
import random

WORD = 16
UI_PER_TQ = 20
UI_PER_FIFTH = 4
FIFTHS_PER_CYCLE = 4
START_TOL = 3
END_TOL = 1
FRAME_CAP = 2008
FRAME_BYTES_MIN = 71
ORPHAN_RUN = 16
FEC_BLOCK = 239
OUT_LATENCY = 8  # bytes leave this many cycles after the word holding their last UI
END_REPORT = 7  # the end of an accepted burst is reported this many cycles after its end cycle
RESET_CYCLES = 8
STRIKES_LOST = 4  # the fourth strike loses lock
GOOD_RUN = 4  # valid code-groups that take one strike away

# 8B/10B
# Sub-blocks as the standard writes them, a first, negative running disparity
SIX = ["100111", "011101", "101101", "110001", "110101", "101001", "011001", "111000",
       "111001", "100101", "010101", "110100", "001101", "101100", "011100", "010111",
       "011011", "100011", "010011", "110010", "001011", "101010", "011010", "111010",
       "110011", "100110", "010110", "110110", "001110", "101110", "011110", "101011"]
FOUR = ["1011", "1001", "0101", "1100", "1101", "1010", "0110", "1110"]
FOUR_K = ["1011", "0110", "1010", "1100", "1101", "0101", "1001", "0111"]
K28_5, K27_7, K28_2, K29_7, K23_7, K30_7 = 0xBC, 0xFB, 0x5C, 0xFD, 0xF7, 0xFE
SPECIALS = (K28_5, K27_7, K28_2, K29_7, K23_7, K30_7)


def bits_of(text):
    return [int(c) for c in text]


def flip(bits):
    return [1 - b for b in bits]


def sub_rd(bits, rd):
    balance = 2 * sum(bits) - len(bits)
    if balance:
        return 1 if balance > 0 else 0
    if bits in ([0, 0, 0, 1, 1, 1], [0, 0, 1, 1]):
        return 1
    if bits in ([1, 1, 1, 0, 0, 0], [1, 1, 0, 0]):
        return 0
    return rd


def encode(value, control, rd):
    """Code-group as a list of bits, a first, and the running disparity after it (1 positive)."""
    x, y = value & 31, value >> 5
    six = bits_of("001111" if control and x == 28 else SIX[x])
    if rd and (sum(six) != 3 or six == [1, 1, 1, 0, 0, 0]):
        six = flip(six)
    rd = sub_rd(six, rd)
    alternate = not control and y == 7 and ((not rd and x in (17, 18, 20)) or (rd and x in (11, 13, 14)))
    four = bits_of("0111" if alternate else (FOUR_K[y] if control else FOUR[y]))
    if rd and (control or sum(four) != 2 or four == [1, 1, 0, 0]):
        four = flip(four)
    rd = sub_rd(four, rd)
    return six + four, rd


def rd_after(bits, rd):
    return sub_rd(bits[6:], sub_rd(bits[:6], rd))


def to_int(bits):
    return sum(b << i for i, b in enumerate(bits))


def build_table():
    table = {}
    for column in (0, 1):
        for value in range(256):
            group = to_int(encode(value, False, column)[0])
            entry = table.setdefault(group, [value, False, set()])
            assert entry[0] == value and not entry[1]
            entry[2].add(column)
        for value in SPECIALS:
            group = to_int(encode(value, True, column)[0])
            entry = table.setdefault(group, [value, True, set()])
            assert entry[0] == value and entry[1]
            entry[2].add(column)
    return table


TABLE = build_table()
PLAIN_START = encode(K27_7, True, 0)[0] + sum((encode(b, False, 0)[0] for b in (0x55, 0xD5, 0x55, 0x55)), [])
FEC_START = encode(K28_2, True, 0)[0] + sum((encode(b, False, 0)[0] for b in (0x55, 0xD5, 0x55, 0x55)), [])
TERM_EXTEND = encode(K29_7, True, 0)[0] + encode(K23_7, True, 1 - 1)[0]
assert to_int(TERM_EXTEND[:10]) == to_int(bits_of("1011101000")) and TERM_EXTEND[10:] == bits_of("1110101000")
assert sum(a != b for a, b in zip(PLAIN_START, FEC_START)) == 7


def distance(a, b):
    return sum(x != y for x, y in zip(a, b))


TOP_BIT = bytes(byte >> 7 for byte in range(256))
NOISE_CHUNK = 1 << 20  # UI a draw


# LINE MODEL
# A line is one list of UI, bit i of cycle k at index 16 k + i, built burst by
# burst on top of noise or a dark line.
class Line:
    def __init__(self, rng, cycles):
        self.rng = rng
        self.ui = [0] * (cycles * WORD)
        self.sd = [0] * cycles
        self.sent = []  # frames as sent, for the end-to-end check

    def noise(self, first, count):
        end = min(first + count, len(self.ui))
        if first < 0:
            for i in range(first, end):
                self.ui[i] = self.rng.getrandbits(1)
        else:
            # One 32-bit draw a UI, of which getrandbits(1) keeps the top bit. A
            # wide draw takes the same words from the generator, lowest first.
            for lo in range(first, end, NOISE_CHUNK):
                hi = min(lo + NOISE_CHUNK, end)
                words = self.rng.getrandbits(32 * (hi - lo)).to_bytes(4 * (hi - lo), "little")
                self.ui[lo:hi] = words[3::4].translate(TOP_BIT)

    def put(self, at, bits):
        self.ui[at:at + len(bits)] = bits
        return at + len(bits)


class Burst:
    """Code-groups of one burst from its first /I/; positions are counted from there."""

    def __init__(self):
        self.groups = []  # (bits, role) with role 'idle', 'start', 'byte', 'delim', 'parity'
        self.rd = 0
        self.frames = []

    def special(self, value, role="delim"):
        bits, self.rd = encode(value, True, self.rd)
        self.groups.append((bits, role))

    def byte(self, value, role="byte"):
        bits, self.rd = encode(value, False, self.rd)
        self.groups.append((bits, role))

    def send(self, value, role, errprop):
        """A byte, or /V/ in its place in the column of the running disparity."""
        if errprop:
            self.special(K30_7, role)
        else:
            self.byte(value, role)

    def idle(self, count=1):
        for _ in range(count):
            positive = self.rd
            self.special(K28_5, "idle")
            self.byte(0xC5 if positive else 0x50, "idle")

    def frame(self, payload, fec, gap=5, llid=0, parity=None, rng=None, errprop=()):
        """payload is DA to FCS. The preamble is bytes 1 to 7 of the LLID preamble. errprop holds
        positions from the start code-group whose byte is sent as /V/."""
        assert len(self.groups) % 2 == 0
        preamble = [0x55, 0xD5, 0x55, 0x55, 0x80 | (llid >> 8 & 0x7F), llid & 0xFF, 0x5A]
        data = preamble + list(payload)
        index = len(self.groups)
        self.special(K28_2 if fec else K27_7, "start")
        for at, value in enumerate(data, 1):
            self.send(value, "byte", at in errprop)
        if fec:
            self.special(K29_7)
            self.special(K23_7)
            blocks = (len(data) + FEC_BLOCK - 1) // FEC_BLOCK
            parity = parity if parity is not None else [rng.getrandbits(8) for _ in range(16 * blocks)]
            for at, value in enumerate(parity, len(data) + 3):
                self.send(value, "parity", at in errprop)
        self.special(K29_7)
        self.special(K23_7)
        if len(self.groups) % 2:
            self.special(K23_7)
        self.idle(gap)
        self.frames.append({"index": index, "data": data, "fec": fec, "parity": parity if fec else [],
                            "errprop": tuple(errprop)})
        return self.frames[-1]

    def bits(self):
        return sum((bits for bits, _ in self.groups), [])


# RECEIVER MODEL
# A word-by-word model of the receiver as the interface specification and the
# unit notes state it. Word k is the receiver word of cycle k. A byte leaves in
# cycle k + 8 for the word k that held its last UI, a burst end is reported in
# the 7th cycle after its end cycle, and a first start is decided in the cycle
# in which its preamble byte 1 leaves, from the slots armed in that cycle.
PREAMBLE = (0x55, 0xD5, 0x55, 0x55)
SD_DECIDE = 6  # the signal detect collision is decided this many cycles after the fall
LOST_FEEDBACK = 5  # a lock lost at word k is known to the gearbox at word k + 5


class Receiver:
    def __init__(self, line, control, now0):
        self.line = line
        self.control = control  # per cycle: (rate, rx_reset, arm slots)
        self.now0 = now0
        self.cycles = len(line.sd)

    def now_ui(self, cycle):
        return (self.now0 + FIFTHS_PER_CYCLE * cycle) * UI_PER_FIFTH

    def examined(self, k):
        rate, reset, _, sweep = self.control[k]
        return rate and not reset and not sweep and self.line.sd[k]

    def on(self, k):
        rate, reset, _, sweep = self.control[k]
        return rate and not reset and not sweep

    def swept(self, first, last):
        """i_rst_n is low in a cycle from first to last."""
        return any(self.control[c][3] for c in range(max(first, 0), min(last + 1, self.cycles)))

    def clear_align(self):
        self.lock = False
        self.left = 0
        self.even = False
        self.burst = 0
        self.start_pending = False
        self.start_rd = 0
        self.shadow = None
        self.epoch += 1

    def window(self, start, word_ok):
        # 10 UI from an absolute index, or None when a word under it was not examined
        if start < 0 or not word_ok[start // WORD] or not word_ok[(start + 9) // WORD]:
            return None
        return self.line.ui[start:start + 10]

    # ALIGNMENT AND GEARBOX
    def gearbox(self, k):
        # i_rst_n clears the stage in the cycle that reads a word and in the
        # cycle that takes its code-groups
        if self.swept(k, k):
            self.clear_align()
        record = self.gearbox_word(k)
        if self.swept(k + 1, k + 1):
            self.clear_align()
            for _ in record["groups"]:
                self.sequence.pop()
            record.update(start=False, finish=False, sd_rise=False, sd_fall=False, groups=[])
        return record

    def gearbox_word(self, k):
        ui = self.line.ui
        word_ok = self.word_ok
        ex = word_ok[k]
        lost_now = (k - LOST_FEEDBACK) in self.lost_words

        found = None
        if ex:
            for q in range(WORD):
                p = WORD * k + q
                k3, d2, k2, d1, k1 = (self.window(p - 9 - 10 * i, word_ok) for i in range(5))
                if None in (k3, d2, k2, d1, k1):
                    continue
                unit = lambda kk, dd: ((kk == self.k_n and dd in (self.d56, self.d162_p))
                                       or (kk == self.k_p and dd in (self.d56, self.d162_n)))
                if unit(k2, d2) and unit(k1, d1) and k3 in (self.k_n, self.k_p):
                    found = q
                    break

        # A lock found in the words between a lost lock and its report takes
        # over in the word of the report, as if the search had run in them
        relock = lost_now and found is None and self.shadow is not None and ex
        if relock:
            left, even, burst = self.shadow["left"], self.shadow["even"], self.burst ^ 1
        else:
            left, even, burst = self.left, self.even, self.burst
        take = (self.lock and ex) or relock
        groups = []
        if take:
            for n in range(2 if left >= 4 else 1):
                first = WORD * k - left + 10 * n
                raw = ui[first:first + 10]
                groups.append({"raw": raw, "even": even if n == 0 else not even, "burst": burst,
                               "rel": -left + 10 * n, "word": k})
        record = {"k": k, "start": self.start_pending or relock,
                  "rd": self.shadow["rd"] if relock else self.start_rd, "finish": self.lock and not ex,
                  "sd_rise": bool(ex and not (k > 0 and word_ok[k - 1])),
                  "sd_fall": bool(self.on(k) and k > 0 and self.on(k - 1) and word_ok[k - 1] and not ex),
                  "groups": groups}
        self.start_pending = False

        def lock_state(q):
            p = WORD * k + q
            rd = 1 if ui[p - 9:p + 1] == self.k_n else 0
            if q <= 5:
                # the idle code-group after the third K28.5 is skipped but
                # still moves the running disparity
                return 5 - q, True, rd_after(ui[p + 1:p + 11], rd)
            return 15 - q, False, rd

        def advanced(left, even):
            return (left - 4, even) if left >= 4 else (left + 6, not even)

        if found is not None and (not self.lock or lost_now):
            self.lock = True
            self.start_pending = True
            self.burst ^= 1
            self.left, self.even, self.start_rd = lock_state(found)
        elif relock:
            self.lock = True
            self.burst ^= 1
            self.left, self.even = advanced(left, even)
        elif lost_now or (self.lock and not ex):
            self.lock = False
        elif take:
            self.left, self.even = advanced(self.left, self.even)

        # The shadow: the gearbox as a lock at the newest pattern of the last
        # LOST_FEEDBACK - 1 words would run it
        if found is not None:
            left, even, rd = lock_state(found)
            self.shadow = {"left": left, "even": even, "rd": rd, "age": 1}
        elif self.shadow is not None:
            sh = self.shadow
            if not ex or sh["age"] >= LOST_FEEDBACK - 1:
                self.shadow = None
            else:
                for n in range(2 if sh["left"] >= 4 else 1):
                    first = WORD * k - sh["left"] + 10 * n
                    sh["rd"] = rd_after(ui[first:first + 10], sh["rd"])
                sh["left"], sh["even"] = advanced(sh["left"], sh["even"])
                sh["age"] += 1
        for g in groups:
            g["index"] = len(self.sequence)
            g["burst"] = (self.epoch, g["burst"])
            self.sequence.append(g)
        return record

    def follower(self, g, n):
        i = g["index"] + n
        if i >= len(self.sequence) or self.sequence[i]["burst"] != g["burst"]:
            return None
        return self.sequence[i]

    def start_kind(self, g):
        if g is None or not g["even"]:
            return None
        chain = [g] + [self.follower(g, n) for n in range(1, 5)]
        if None in chain:
            return None
        bits = sum((c["raw"] for c in chain), [])
        if distance(bits, PLAIN_START) <= START_TOL:
            return "plain"
        if distance(bits, FEC_START) <= START_TOL:
            return "fec"
        return None

    def term(self, g):
        n = self.follower(g, 1) if g else None
        if n is None:
            return False
        pair = g["raw"] + n["raw"]
        return distance(pair, TERM_EXTEND) <= END_TOL or distance(pair, flip(TERM_EXTEND)) <= END_TOL

    @staticmethod
    def classify(g, rd):
        entry = TABLE.get(to_int(g["raw"]))
        columns = entry[2] if entry else set()
        if rd not in columns:
            other = (1 - rd) in columns
            return "invalid", (entry[0] if other and not entry[1] else 0)
        if entry[1]:
            if entry[0] == K28_5 and not g["even"]:
                return "invalid", 0
            return entry[0], 0
        return "data", entry[0]

    @staticmethod
    def is_comma(g):
        entry = TABLE.get(to_int(g["raw"]))
        return bool(entry and entry[1] and entry[0] == K28_5)

    def run(self):
        self.word_ok = [self.examined(k) for k in range(self.cycles)]
        self.k_n = encode(K28_5, True, 0)[0]
        self.k_p = encode(K28_5, True, 1)[0]
        self.d56 = encode(0xC5, False, 0)[0]
        self.d162_n = encode(0x50, False, 0)[0]
        self.d162_p = encode(0x50, False, 1)[0]
        self.epoch = 0
        self.clear_align()
        self.lost_words = set()
        self.sequence = []
        self.words = {}
        self.cells = {}  # per output cycle: items and markers for the output stage
        self.st = {"alive": False, "rd": 0, "strikes": 0, "good": 0, "frame": "out", "keep": False, "run": 0,
                   "orphan": False, "seen": False}
        for k in range(self.cycles + 5):
            if k < self.cycles:
                self.words[k] = self.gearbox(k)
            if 0 <= k - 4 < self.cycles:
                self.delineate(self.words[k - 4])
        return self.output()

    # DELINEATION
    def cell(self, c):
        return self.cells.setdefault(c, {"items": [], "new_burst": False, "burst_end": None, "sd_fall": None})

    def delineate(self, record):
        st = self.st
        k = record["k"]
        if self.swept(k, k + 6):
            # the word never reaches the delineation, whose state i_rst_n clears
            st.update(alive=False, rd=0, strikes=0, good=0, frame="out", keep=False, run=0, orphan=False,
                      seen=False)
            return
        if self.swept(k + 7, k + OUT_LATENCY):
            cell = {"items": [], "new_burst": False, "burst_end": None, "sd_fall": None}
        else:
            cell = self.cell(k + OUT_LATENCY)
        items = cell["items"]
        base = self.now_ui(k)
        if record["sd_rise"]:
            st["seen"] = False
        if record["start"]:
            st.update(alive=True, rd=record["rd"], strikes=0, good=0, frame="out", keep=False, run=0, orphan=False)
            cell["new_burst"] = True
        latest = None  # item of this word holding the open frame's latest byte

        def byte_item(g, data, **flags):
            nonlocal latest
            own = base + g["rel"]
            item = {"kind": "byte", "data": data, "first": 0, "data_last": 0, "parity": 0, "last": 0, "bad": 0,
                    "invalid": 0, "coll": 0, "own": own, "next": own + 10}
            item.update(flags)
            items.append(item)
            latest = item
            return item

        def end_frame(coll, here=None):
            # last with bad on the latest byte of this cycle, else on a zero byte
            if latest is not None:
                latest.update(last=1, bad=1)
                if coll:
                    latest["coll"] = "self" if latest is here else "end"
            else:
                items.append({"kind": "carrier", "data": 0, "first": 0, "data_last": 0, "parity": 0, "last": 1,
                              "bad": 1, "invalid": 0, "coll": "end" if coll else 0})
            st["frame"] = "out"

        def end_orphan(previous):
            # the run's byte leaves with its last code-group
            item = {"kind": "orphan", "data": 0, "first": 1, "data_last": 0, "parity": 0, "last": 1, "bad": 1,
                    "invalid": 0, "coll": 0}
            if previous is not None and previous["word"] != k:
                self.cell(previous["word"] + OUT_LATENCY)["items"].append(item)
            else:
                items.append(item)
            st.update(orphan=False, run=0)

        def burst_over(lost, here=None):
            if st["frame"] != "out":
                end_frame(lost and not st["coll"], here)
            elif st["orphan"]:
                end_orphan(None)
            st.update(alive=False, frame="out", keep=False, run=0, orphan=False)
            # a burst that ends in the word it starts with has nothing to report
            if not record["start"] and not self.swept(k + END_REPORT, k + END_REPORT):
                self.cell(k + END_REPORT)["burst_end"] = base

        for g in record["groups"]:
            if not st["alive"]:
                break
            previous = self.sequence[g["index"] - 1] if g["index"] > 0 else None
            kind = self.start_kind(g) if st["frame"] == "out" else None
            if kind:
                if st["orphan"]:
                    end_orphan(previous)
                st.update(frame="start", left=4, fec=kind == "fec", start=base + g["rel"], seen=True, keep=False,
                          run=0, count=0, block=0, blocks=0, bad=False, coll=False, sent=False)
                self.strike(False)
                continue
            if st["frame"] == "start":
                index = 4 - st["left"]
                item = byte_item(g, PREAMBLE[index], first=int(index == 0))
                if index == 0:
                    item.update(start=st["start"], fec=int(st["fec"]))
                st["count"] += 1
                st["block"] += 1
                st["left"] -= 1
                self.strike(False)
                if st["left"] == 0:
                    st["rd"] = 1 if st["fec"] else 0
                    st["frame"] = "fec_data" if st["fec"] else "plain"
                    self.look_ahead(g, item)
                continue

            kind, data = self.classify(g, st["rd"])
            st["rd"] = rd_after(g["raw"], st["rd"])
            lost = self.strike(kind == "invalid")
            comma_even = self.is_comma(g) and g["even"]
            frame = st["frame"]
            latest_before = latest
            if frame == "out":
                if comma_even:
                    if st["orphan"]:
                        end_orphan(previous)
                    st.update(keep=False, run=0)
                elif not st["keep"]:
                    if kind == "data":
                        st["run"] = min(st["run"] + 1, ORPHAN_RUN)
                        if st["run"] == ORPHAN_RUN:
                            st["orphan"] = True
                    else:
                        st["run"] = 0
            elif frame == "plain":
                if comma_even:
                    end_frame(not st["coll"])
                    st["coll"] = True
                    st.update(keep=True, run=0)
                elif kind == K29_7:
                    st["frame"] = "out"
                else:
                    st["count"] += 1
                    coll = 0
                    if kind != "data":
                        st["bad"] = True
                        coll = 0 if st["coll"] else "self"
                        st["coll"] = True
                    item = byte_item(g, data, invalid=int(kind == "invalid"), coll=coll)
                    if st["count"] == FRAME_CAP:
                        item.update(last=1, bad=1, next=item["own"])
                        st.update(frame="out", keep=True)
                    else:
                        self.look_ahead(g, item)
            elif frame == "fec_data":
                if self.term(g):
                    st["frame"] = "fec_ext"
                    st["parity"] = 16 * (st["blocks"] + (st["block"] != 0))
                else:
                    if kind == K30_7:
                        st["bad"] = True
                    item = byte_item(g, data, invalid=int(kind == "invalid"))
                    st["count"] += 1
                    st["block"] += 1
                    if st["block"] == FEC_BLOCK:
                        st["block"] = 0
                        st["blocks"] += 1
                    if st["count"] == FRAME_CAP:
                        item.update(last=1, bad=1, next=item["own"])
                        st.update(frame="out", keep=True)
                    else:
                        self.look_ahead(g, item)
            elif frame == "fec_ext":
                st["frame"] = "fec_par"
            else:
                if kind == K30_7:
                    st["bad"] = True
                item = byte_item(g, data, parity=1, invalid=int(kind == "invalid"))
                st["parity"] -= 1
                if st["parity"] == 0:
                    item.update(last=1, bad=int(st["bad"] or st["count"] < FRAME_BYTES_MIN), next=item["own"])
                    st["frame"] = "out"
            if lost:
                self.lost_words.add(k)
                burst_over(True, latest if latest is not latest_before else None)
                break

        if record["finish"] and st["alive"]:
            burst_over(False)
        if record["sd_fall"] and not self.swept(k - 1, k + SD_DECIDE):
            self.cell(k + SD_DECIDE)["sd_fall"] = (base, not st["seen"])

    def strike(self, invalid):
        st = self.st
        if invalid:
            st["strikes"] += 1
            st["good"] = 0
        elif st["strikes"]:
            st["good"] += 1
            if st["good"] == GOOD_RUN:
                st["strikes"] -= 1
                st["good"] = 0
        if st["strikes"] == STRIKES_LOST:
            st["strikes"] = st["good"] = 0
            return True
        return False

    def look_ahead(self, g, item):
        """Marks the byte that the next code-group ends: /T/ after a plain frame's
        last byte, /T/ /R/ after an FEC frame's data."""
        st = self.st
        y = self.follower(g, 1)
        if y is None:
            return
        if st["frame"] == "plain":
            if self.classify(y, st["rd"])[0] == K29_7:
                item.update(last=1, data_last=1, bad=int(st["bad"] or st["count"] < FRAME_BYTES_MIN))
        elif self.term(y):
            item.update(data_last=1, next=item["own"] + 30)

    # OUTPUT STAGE
    def output(self):
        out = {}
        flags = [False] * 4
        gate = {"verdict": "none", "accepted": False}
        for c in range(self.cycles):
            cell = self.cells.get(c)
            slots = self.control[c][2]
            o = {"bytes": [], "ctx": None, "evt": {}, "code_err": 0}
            if self.swept(c, c):
                gate = {"verdict": "none", "accepted": False}
                flags = [False] * 4
                continue
            if cell:
                self.output_cycle(c, cell, slots, gate, flags, o)
            ids = {s["id"] for s in slots if s is not None}
            flags = [flags[i] and i in ids for i in range(4)]
            if o["bytes"] or o["evt"] or o["code_err"]:
                out[c] = o
        return out

    def output_cycle(self, c, cell, slots, gate, flags, o):
        if cell["new_burst"]:
            gate.update(verdict="undecided", accepted=False)
        if cell["burst_end"] is not None and gate["accepted"]:
            o["evt"]["burst_end"] = cell["burst_end"]
        if cell["sd_fall"] is not None:
            fall, unseen = cell["sd_fall"]
            for s in slots:
                if (s is not None and unseen and s["disc"] and s["acc_lo"] * UI_PER_TQ <= fall
                        and fall <= s["close"] * UI_PER_TQ):
                    o["evt"]["collision"] = True
        for item in cell["items"]:
            if gate["verdict"] == "discarded":
                break
            if item["kind"] == "orphan":
                acc = gate["verdict"] == "accepted"
                o["bytes"].append(item)
                o["ctx"] = (gate["llid"] if acc else 0, int(gate["disc"]) if acc else 1, 0, 0)
                continue
            if gate["verdict"] == "undecided" and item["first"]:
                start = item["start"]
                match = None
                for s in slots:
                    if (s is not None and s["acc_lo"] * UI_PER_TQ <= start <= s["acc_hi"] * UI_PER_TQ
                            and start <= s["close"] * UI_PER_TQ):
                        match = s
                if match is None:
                    o["evt"]["unexpected"] = True
                    gate["verdict"] = "discarded"
                elif not match["disc"] and not match["active"]:
                    o["evt"]["dereg"] = (match["id"], match["llid"])
                    gate["verdict"] = "discarded"
                elif match["cancelled"] or (not match["disc"] and flags[match["id"]]):
                    o["evt"]["unexpected"] = True
                    gate["verdict"] = "discarded"
                else:
                    o["evt"]["accept"] = (match["id"], match["llid"], start)
                    if not match["disc"]:
                        flags[match["id"]] = True
                    gate.update(verdict="accepted", accepted=True, id=match["id"], llid=match["llid"],
                                disc=match["disc"], limit=match["close"] * UI_PER_TQ)
                if gate["verdict"] != "accepted":
                    break
            if gate["verdict"] != "accepted":
                continue
            limit = gate["limit"]
            if item["first"] and item["start"] > limit:
                o["evt"]["cut"] = (gate["id"], gate["llid"])
                gate["verdict"] = "discarded"
                break
            if item["kind"] == "byte" and item["own"] > limit:
                # a frame whose start is within the limit and preamble byte 1 is not
                assert item["first"]
                o["bytes"].append({"data": 0, "first": 1, "data_last": 0, "parity": 0, "last": 1, "bad": 1})
                o["ctx"] = (gate["llid"], int(gate["disc"]), item["start"], item["fec"])
                o["evt"]["cut"] = (gate["id"], gate["llid"])
                gate["verdict"] = "discarded"
                break
            b = {key: item[key] for key in ("data", "first", "data_last", "parity", "last", "bad")}
            cut = item["kind"] == "byte" and item["next"] > limit
            if cut:
                b.update(last=1, bad=1)
            o["bytes"].append(b)
            if item["first"]:
                o["ctx"] = (gate["llid"], int(gate["disc"]), item["start"], item["fec"])
            o["code_err"] += item["invalid"]
            if gate["disc"] and (item["coll"] == "self" or (item["coll"] == "end" and not cut)):
                o["evt"]["collision"] = True
            if cut:
                o["evt"]["cut"] = (gate["id"], gate["llid"])
                gate["verdict"] = "discarded"
                break
        assert len(o["bytes"]) <= 2, f"cycle {c}: {len(o['bytes'])} bytes"


# SCENARIOS
class Bench:
    """A line, its windows and receiver control, built scenario by scenario."""

    def __init__(self, rng, cycles, tq0=1000, laser_on=2, sync_time=4, win_tol=2, lead=10):
        self.rng = rng
        self.cycles = cycles
        self.line = Line(rng, cycles)
        self.line.noise(0, cycles * WORD)
        self.now0 = tq0 * 5
        self.laser_on = laser_on
        self.sync_time = sync_time
        self.win_tol = win_tol
        self.lead = lead
        self.windows = []
        self.rate = [1] * cycles
        self.reset = [0] * cycles
        self.sweep = [0] * cycles  # i_rst_n low
        self.expected = []  # (line UI of a first start, event, present)
        self.spans = []
        self.orphans = []

    def ui_of_tq(self, tq):
        return tq * UI_PER_TQ - self.now0 * UI_PER_FIFTH  # index into the line

    def window(self, start, length, llid=1, disc=False, cancelled=False, active=True, pulse=True,
               inactive_from=None, tol=None, sync=None):
        tol = self.win_tol if tol is None else tol
        sync = self.sync_time if sync is None else sync
        bd = start + self.laser_on + sync
        stop = start + length
        w = {"start": start, "stop": stop, "bd": bd, "llid": llid, "disc": disc, "cancelled": cancelled,
             "active": active, "inactive_from": inactive_from, "id": len(self.windows) % 4, "tol": tol,
             "sync": sync, "acc_lo": (start if disc else bd) - tol, "acc_hi": (stop if disc else bd) + tol,
             "close": stop + tol}
        self.windows.append(w)
        if pulse:
            c = self.ui_of_tq(start - self.lead) // WORD
            for i in range(c, min(c + RESET_CYCLES, self.cycles)):
                self.reset[i] = 1
        return w

    def expect(self, start_ui, event, present=True):
        """An outcome that the specification gives for the first start at line UI start_ui: it is
        decided in the cycle in which its preamble byte 1 leaves."""
        self.expected.append((start_ui, event, present))

    def expect_span(self, first_cycle, last_cycle, event, present=True):
        """An event that must come, or must not, in a span of cycles."""
        self.spans.append((first_cycle, last_cycle, event, present))

    def expect_orphan(self, first_cycle, last_cycle, present=True):
        """The byte of an orphan run, which has no start time, must leave in a span of cycles, or not."""
        self.orphans.append((first_cycle, last_cycle, present))

    def check_expected(self, out, label):
        for first_cycle, last_cycle, present in self.orphans:
            got = any(b["first"] and b["last"] and b["bad"] and out[c]["ctx"][2] == 0
                      for c in range(first_cycle, last_cycle + 1) if c in out for b in out[c]["bytes"])
            assert got == present, f"{label}: orphan run {'missing' if present else 'unexpected'} in cycles " \
                f"{first_cycle} to {last_cycle}"
        for first_cycle, last_cycle, event, present in self.spans:
            got = any(event in out.get(c, {"evt": {}})["evt"] for c in range(first_cycle, last_cycle + 1))
            assert got == present, f"{label}: {event} {'missing' if present else 'unexpected'} in cycles " \
                f"{first_cycle} to {last_cycle}"
        for start_ui, event, present in self.expected:
            c = (start_ui + 19) // WORD + OUT_LATENCY
            assert c - start_ui // WORD <= 10, f"{label}: a decision later than 10 cycles"
            got = event in out.get(c, {"evt": {}})["evt"]
            assert got == present, f"{label}: {event} {'missing' if present else 'unexpected'} in cycle {c}"

    def burst(self, w, skew=0, frames=(), errors=(), sd_after=3, dark_after=True, tail=None, start_ui=None):
        """A burst for window w whose first start arrives skew UI after the expected one. frames holds
        (length, fec, gap) or callables; errors are UI offsets from the first /I/ that are flipped."""
        sync = w["sync"] if w else self.sync_time
        first_idle = (self.ui_of_tq(w["bd"] - sync) + skew) if start_ui is None else start_ui
        laser = first_idle - self.laser_on * UI_PER_TQ
        b = Burst()
        b.idle(sync)
        sent = []
        for spec in frames:
            if callable(spec):
                sent.append(spec(b))
                continue
            length, fec, gap = spec
            payload = [self.rng.getrandbits(8) for _ in range(length)]
            sent.append(b.frame(payload, fec, gap, llid=w["llid"] if w else 0, rng=self.rng))
        bits = b.bits()
        if tail:
            bits += tail
        self.line.noise(laser, first_idle - laser)
        end = self.line.put(first_idle, bits)
        for e in errors:
            self.line.ui[first_idle + e] ^= 1
        sd_on = laser // WORD
        sd_off = end // WORD + sd_after
        for c in range(max(sd_on, 0), min(sd_off, self.cycles)):
            self.line.sd[c] = 1
        for f in sent:
            f["arrival"] = first_idle + f["index"] * 10 + self.now0 * UI_PER_FIFTH
        first = first_idle + sent[0]["index"] * 10 if sent else None
        return {"frames": sent, "first_idle": first_idle, "end": end, "sd_off": sd_off, "burst": b,
                "first": first}

    def control(self):
        """Per cycle (rate, rx_reset, arm slots), slots as bat_us_sync arms them: from the pop up to the
        9th cycle after the first cycle past the limit, marked closed in the last 5 of them."""
        rows = []
        swept = [0]  # cycles of i_rst_n before each cycle
        for value in self.sweep:
            swept.append(swept[-1] + value)
        # Cycles in which each window is armed, in window order. The time in
        # TQ, (now0 + 4 c) // 5, reaches the arming time from the cycle found here.
        armed = [[] for _ in range(self.cycles)]
        for w in self.windows:
            past = (w["close"] * 5 - self.now0 + FIFTHS_PER_CYCLE) // FIFTHS_PER_CYCLE  # first cycle past
            first = -((self.now0 - 5 * (w["acc_lo"] - 4 - w["tol"])) // FIFTHS_PER_CYCLE)
            for c in range(max(first, w.get("arm_from", 0), 0), min(past + 10, self.cycles)):
                armed[c].append((w, past))
        for c in range(self.cycles):
            slots = []
            for w, past in armed[c]:
                w.setdefault("armed", c)
                # i_rst_n empties the window list too
                if swept[c + 1] != swept[w["armed"]]:
                    continue
                active = w["active"] and (w["inactive_from"] is None or c < w["inactive_from"])
                slots.append(dict(w, valid=1, closed=int(c >= past + 5), active=active))
            slots = (slots + [None, None])[:2]
            rows.append((self.rate[c], self.reset[c], slots, self.sweep[c]))
        return rows


def write(folder, bench, out):
    control = bench.control()
    with open(os.path.join(folder, "stim.txt"), "w") as f:
        f.write(f"{bench.cycles} {(bench.now0 // 5) % 2**32} {bench.now0 % 5}\n")
        for c in range(bench.cycles):
            word = to_int(bench.line.ui[c * WORD:(c + 1) * WORD])
            rate, reset, slots, sweep = control[c]
            fields = [f"{word:04x}", str(rate), str(reset), str(bench.line.sd[c]), str(sweep)]
            for s in slots:
                if s is None:
                    fields += ["0"] * 10
                else:
                    fields += [str(x) for x in (1, s["id"], s["llid"], int(s["disc"]), int(s["cancelled"]),
                                                s["acc_lo"] % 2**32, s["acc_hi"] % 2**32, s["close"] % 2**32,
                                                s["closed"], int(s["active"]))]
            f.write(" ".join(fields) + "\n")

    def lt(ui):
        tq, rest = divmod(ui, UI_PER_TQ)
        return f"{tq % 2**32} {rest // UI_PER_FIFTH} {rest % UI_PER_FIFTH}"

    count = 0
    with open(os.path.join(folder, "expect.txt"), "w") as f:
        for c in sorted(out):
            o = out[c]
            if c >= bench.cycles or not (o["bytes"] or o["evt"] or o["code_err"]):
                continue
            count += 1
            fields = [str(c)]
            for i in range(2):
                b = o["bytes"][i] if i < len(o["bytes"]) else None
                if b is None:
                    fields += ["0"] * 7
                else:
                    fields += [str(x) for x in (1, b["data"], b["first"], b["data_last"], b["parity"], b["last"],
                                                b["bad"])]
            ctx = o["ctx"] if any(b["first"] for b in o["bytes"]) else None
            fields += ["1", str(ctx[0]), str(ctx[1]), lt(ctx[2]) if ctx[3] or ctx[2] else "0 0 0",
                       str(ctx[3])] if ctx else ["0", "0", "0", "0 0 0", "0"]
            e = o["evt"]
            fields += [str(int(k in e)) for k in ("accept", "unexpected", "dereg", "cut", "collision", "burst_end")]
            ident = e.get("accept") or e.get("dereg") or e.get("cut")
            fields += [str(ident[0]), str(ident[1])] if ident else ["0", "0"]
            fields += [lt(e["accept"][2])] if "accept" in e else ["0 0 0"]
            if "burst_end" in e:
                tq, rest = divmod(e["burst_end"] // UI_PER_FIFTH, 5)
                fields += [f"{tq % 2**32} {rest}"]
            else:
                fields += ["0 0"]
            fields += [str(o["code_err"])]
            f.write(" ".join(fields) + "\n")
    return count


def delivered(out):
    """Frames as the receiver model leaves them: (cycle of first byte, bytes, flags)."""
    frames = []
    current = None
    for c in sorted(out):
        for b in out[c]["bytes"]:
            if b["first"]:
                current = {"cycle": c, "data": [], "parity": [], "ctx": out[c]["ctx"], "data_last": None}
            if b["parity"]:
                current["parity"].append(b["data"])
            else:
                current["data"].append(b["data"])
            if b["data_last"]:
                current["data_last"] = len(current["data"])
            if b["last"]:
                current["bad"] = b["bad"]
                frames.append(current)
                current = None
    return frames


def check_line(out, good, lost, label, exact=False, kept=()):
    """Frames of the line model that must leave whole and good with their start time, and frames that
    must not leave good. With exact set, nothing else may leave good. Kept frames carry code errors
    that only the decoder sees, so they must leave, not bad, with their length."""
    got = {f["ctx"][2]: f for f in delivered(out) if not f["bad"]}
    for s in kept:
        g = got.get(s["arrival"])
        assert g is not None, f"{label}: frame starting at UI {s['arrival']} did not leave"
        assert len(g["data"]) == len(s["data"]), f"{label}: length differs in the frame at UI {s['arrival']}"
    for s in good:
        g = got.get(s["arrival"])
        assert g is not None, f"{label}: frame starting at UI {s['arrival']} did not leave good"
        assert g["data"] == s["data"], f"{label}: bytes differ in the frame at UI {s['arrival']}"
        assert g["parity"] == s["parity"], f"{label}: parity differs in the frame at UI {s['arrival']}"
        assert g["ctx"][3] == int(s["fec"]), f"{label}: frame kind differs at UI {s['arrival']}"
    for s in lost:
        g = got.get(s["arrival"])
        assert g is None or g["data"] != s["data"], f"{label}: frame at UI {s['arrival']} left good"
    if exact:
        assert len(got) == len(good), f"{label}: {len(got)} good frames left, {len(good)} expected"


def check_marked(out, marked, label):
    """Frames sent with /V/ in place of some bytes. Each must leave whole, every /V/ as byte 0x00,
    with bad on its last byte."""
    got = {f["ctx"][2]: f for f in delivered(out)}
    for s in marked:
        g = got.get(s["arrival"])
        assert g is not None, f"{label}: frame starting at UI {s['arrival']} did not leave"
        sent = s["data"] + [None, None] + s["parity"]
        bytes_in = [0 if at in s["errprop"] else value for at, value in enumerate(sent, 1)]
        assert g["data"] == bytes_in[:len(s["data"])], f"{label}: bytes differ in the frame at UI {s['arrival']}"
        assert g["parity"] == bytes_in[len(s["data"]) + 2:], \
            f"{label}: parity differs in the frame at UI {s['arrival']}"
        assert g["bad"], f"{label}: frame at UI {s['arrival']} with /V/ at {s['errprop']} left without bad"


# PAYLOADS
# Bytes whose code-groups come near the start patterns or /T/ /R/
NEAR_START = [0x5C, 0x55, 0xD5, 0x55, 0x55, 0xFB, 0x55, 0xD5, 0x55, 0x55]
NEAR_TERM = [0x3D, 0xF7, 0xBD, 0xF7, 0xF2, 0x17, 0x5D, 0xF7, 0xDD, 0xF7, 0xED, 0x17, 0xBC, 0x5C, 0xFB, 0xFD, 0xFE]


def tricky(rng, length):
    payload = [rng.getrandbits(8) for _ in range(length)]
    for at in range(3, length - 20, 29):
        pattern = NEAR_START if (at // 29) % 2 else NEAR_TERM
        payload[at:at + len(pattern)] = pattern
    return payload[:length]


def near_starts(r):
    """Even positions inside the frames of a burst whose 50 UI lie within the start tolerance."""
    groups = [bits for bits, _ in r["burst"].groups]
    count = 0
    for f in r["frames"]:
        for p in range(f["index"] + 6, f["index"] + len(f["data"]) - 4, 2):
            bits = sum(groups[p:p + 5], [])
            if min(distance(bits, PLAIN_START), distance(bits, FEC_START)) <= START_TOL:
                count += 1
    return count


class Plan:
    """Windows laid out one after another."""

    def __init__(self, bench, gap=24):
        self.bench = bench
        self.next = bench.now0 // 5 + 20
        self.gap = gap

    def window(self, frame_tq, **options):
        sync = options.get("sync") or self.bench.sync_time
        return self.window_length(self.bench.laser_on + sync + frame_tq, **options)

    def window_length(self, length, **options):
        w = self.bench.window(self.next, length, **options)
        self.next += max(length, 0) + self.gap + 4 * max(options.get("tol") or 0, 0)
        return w


def frame_tq(lengths_fec):
    total = 0
    for length, fec in lengths_fec:
        blocks = (length + 7 + FEC_BLOCK - 1) // FEC_BLOCK
        total += (length + 22 + 16 * blocks if fec else length + 20) // 2 + 2
    return total


def skew_for_phase(bench, w, phase):
    """Skew that puts the first UI of the first start at a given bit of its word."""
    at = bench.ui_of_tq(w["bd"])
    return (phase - at) % WORD


def mode_payload(rng, bench):
    plan = Plan(bench)
    sent = []
    near = 0
    for phase in range(WORD):
        for fec in (False, True):
            lengths = [rng.choice([64, 65, 100, 232, 233, 300]) for _ in range(2)]
            w = plan.window(frame_tq([(n, fec) for n in lengths]) + 4, llid=1 + phase)
            frames = [lambda b, n=n, fec=fec: b.frame(tricky(rng, n), fec, 5, rng=rng) for n in lengths]
            r = bench.burst(w, skew=skew_for_phase(bench, w, phase), frames=frames)
            sent += r["frames"]
            near += near_starts(r)
    # The payloads must hold the case of the review, data within the start
    # tolerance at even positions inside frames
    assert near >= 2 * WORD, f"payload: only {near} start patterns in payload"
    for fec in (False, True):
        w = plan.window(frame_tq([(2000, fec), (64, fec)]) + 4, llid=77)
        r = bench.burst(w, skew=-7, frames=[(2000, fec, 5), (64, fec, 9)])
        sent += r["frames"]
    w = plan.window(frame_tq([(478 - 7, True), (479 - 7, True)]) + 4, llid=3, disc=True)
    r = bench.burst(w, skew=3, frames=[(478 - 7, True, 5), (479 - 7, True, 5)])
    sent += r["frames"]
    return sent, []


# Code violations that leave the running disparity as the code-group they replace does
VIOLATION = {1: bits_of("1111001010"), 0: bits_of("0000110101")}


def violate(bench, r, group):
    rd = 0
    for bits, _ in r["burst"].groups[:group]:
        rd = rd_after(bits, rd)
    bench.line.put(r["first_idle"] + group * 10, VIOLATION[rd_after(r["burst"].groups[group][0], rd)])


def mode_lock(rng, bench):
    plan = Plan(bench)
    clean = []
    # Single errors at every UI of a gap from the /R/ after /T/ to the next
    # start, and three strikes that heal
    for position in range(0, 130):
        w = plan.window(frame_tq([(64, False), (64, True)]) + 4)
        r = bench.burst(w, skew=position % 7, frames=[(64, False, 6), (64, True, 6)])
        gap = r["frames"][0]["index"] + 73
        bench.line.ui[r["first_idle"] + gap * 10 + position] ^= 1
        clean += r["frames"]
    for spacing in (0, 3, 8):
        w = plan.window(frame_tq([(64, False), (64, False)]) + 8)
        r = bench.burst(w, skew=1, frames=[(64, False, 12), (64, False, 6)])
        gap = r["frames"][0]["index"] + 74
        for strike in range(3):
            violate(bench, r, gap + strike * (1 + spacing))
        clean += r["frames"]
    # Four strikes in a gap lose lock: the rest of the burst relocks and is unexpected
    w = plan.window(frame_tq([(64, False), (64, False)]) + 8)
    r = bench.burst(w, skew=5, frames=[(64, False, 10), (64, False, 6)])
    gap = r["frames"][0]["index"] + 84
    for strike in range(4):
        violate(bench, r, gap + strike)
    clean.append(r["frames"][0])
    lost = [r["frames"][1]]
    # Four strikes with three valid code-groups between them lose lock, with
    # four between they heal one by one
    for between in (3, 4):
        w = plan.window(frame_tq([(64, False), (64, False)]) + 16)
        r = bench.burst(w, skew=13, frames=[(64, False, 16), (64, False, 6)])
        gap = r["frames"][0]["index"] + 74
        for strike in range(4):
            violate(bench, r, gap + strike * (between + 1))
        clean.append(r["frames"][0])
        (lost if between == 3 else clean).append(r["frames"][1])
    # Lock lost inside frames of a unicast and a discovery burst
    for disc in (False, True):
        for fec in (False, True):
            w = plan.window(frame_tq([(100, fec), (64, fec)]) + 8, disc=disc)
            r = bench.burst(w, skew=9, frames=[(100, fec, 6), (64, fec, 6)])
            at = r["frames"][0]["index"] + 40
            for strike in range(4):
                violate(bench, r, at + 2 * strike)
            # A discovery window takes the rest of the burst as a new one
            lost += r["frames"][:1] if disc else r["frames"]
    # Noise after the laser goes off with signal detect still high, then a
    # second burst in the same discovery window
    w = plan.window(2 * frame_tq([(64, False)]) + 60, disc=True)
    r = bench.burst(w, skew=0, frames=[(64, False, 6)], sd_after=12)
    clean += r["frames"]
    r2 = bench.burst(w, start_ui=r["end"] + 40 * UI_PER_TQ + 7, frames=[(80, True, 6)])
    clean += r2["frames"]
    # Lock at every bit of the word, then three violations right before the
    # first start. A strike from the idle code-group that a lock at bit 0 to 5
    # skips would make them four, and the burst would lose its first frame.
    for phase in range(WORD):
        w = plan.window(frame_tq([(64, False)]) + 4, sync=5, llid=40 + phase)
        skew = (phase - 49 - bench.ui_of_tq(w["bd"] - 5)) % WORD
        r = bench.burst(w, skew=skew, frames=[(64, False, 6)])
        for group in (7, 8, 9):
            violate(bench, r, group)
        clean += r["frames"]
        bench.expect(r["first"], "accept")
    # Code violations and disparity errors in gaps and frames
    for fec in (False, True):
        w = plan.window(frame_tq([(120, fec)] * 3) + 8, llid=9)
        r = bench.burst(w, skew=2, frames=[(120, fec, 8)] * 3)
        for f in r["frames"][:2]:
            bench.line.ui[r["first_idle"] + (f["index"] + 30) * 10 + rng.randrange(10)] ^= 1
        clean.append(r["frames"][2])
        if not fec:
            lost += r["frames"][:2]
    return clean, lost


def mode_relock(rng, bench):
    """Lock lost by four strikes at the end of one burst of a discovery
    window, and a second burst right after them with the least sync time. Its
    /I/ start at bit 1 to 31 from the word of the fourth strike, so that its
    /S/ ends in the 5th to 7th word after that word."""
    plan = Plan(bench)
    clean = []
    invalid = (bits_of("0000000000"), bits_of("1111111111"))
    probe = Burst()
    probe.idle(bench.sync_time)
    probe.frame([0] * 64, False, 6)
    length = len(probe.bits())
    for start_bit in range(1, 2 * WORD):
        for fec in (False, True):
            w = plan.window(2 * frame_tq([(64, fec)]) + 20, disc=True, llid=60 + start_bit)
            # The fourth strike ends at bit last of its word
            last = min(start_bit - 1, WORD - 1)
            skew = (last - bench.ui_of_tq(w["bd"] - w["sync"]) - length - 39) % WORD
            r = bench.burst(w, skew=skew, frames=[(64, False, 6)], sd_after=12)
            lost_word = (r["end"] + 39) // WORD
            assert (r["end"] + 39) % WORD == last
            r2 = bench.burst(w, start_ui=WORD * lost_word + start_bit, frames=[(64, fec, 6)])
            for strike in range(4):
                bench.line.put(r["end"] + 10 * strike, invalid[strike % 2])
            assert (r2["first"] + 9) // WORD in (lost_word + 5, lost_word + 6, lost_word + 7)
            clean += r["frames"] + r2["frames"]
            bench.expect(r["first"], "accept")
            bench.expect(r2["first"], "accept")
    lost = relock_dark_word(bench, plan, invalid, length, clean)
    relock_two_alignments(bench, plan, clean)
    return clean, lost


def relock_dark_word(bench, plan, invalid, length, clean):
    """Signal detect low for one word from the 1st to the 5th after the word of
    the fourth strike. The search does not run in that word, so no lock before
    it carries over, and the second burst is found only by a lock on three /I/
    after it: its second /I/ must begin after that word."""
    lost = []
    for start_bit in (4, 20, 28):
        for dark in range(1, LOST_FEEDBACK + 1):
            fec = (start_bit // 4 + dark) % 2 == 1
            w = plan.window(2 * frame_tq([(64, fec)]) + 20, disc=True, llid=100 + 8 * dark + start_bit // 4)
            last = min(start_bit - 1, WORD - 1)
            skew = (last - bench.ui_of_tq(w["bd"] - w["sync"]) - length - 39) % WORD
            r = bench.burst(w, skew=skew, frames=[(64, False, 6)], sd_after=12)
            lost_word = (r["end"] + 39) // WORD
            r2 = bench.burst(w, start_ui=WORD * lost_word + start_bit, frames=[(64, fec, 6)])
            for strike in range(4):
                bench.line.put(r["end"] + 10 * strike, invalid[strike % 2])
            bench.line.sd[lost_word + dark] = 0
            found = start_bit + UI_PER_TQ >= WORD * (dark + 1)
            clean += r["frames"]
            (clean if found else lost).extend(r2["frames"])
            bench.expect(r["first"], "accept")
            bench.expect(r2["first"], "accept", found)
            bench.expect(r2["first"], "unexpected", False)
            # The first burst's start came since signal detect rose, so the
            # short fall counts nothing. A second burst whose start was missed
            # counts a collision when its signal detect falls.
            fall = lost_word + dark
            bench.expect_span(fall + SD_DECIDE, fall + SD_DECIDE, "collision", False)
            bench.expect_span(r2["sd_off"] + SD_DECIDE, r2["sd_off"] + SD_DECIDE, "collision", not found)
    return lost


def old_grid_loss(bench, r, group):
    """Last UI of the code-group that makes the fourth strike when the line is
    read on the code-group grid of burst r from its code-group group on."""
    rd = 0
    for bits, _ in r["burst"].groups[:group]:
        rd = rd_after(bits, rd)
    strikes = good = 0
    for _ in range(64):
        at = r["first_idle"] + 10 * group
        raw = bench.line.ui[at:at + 10]
        entry = TABLE.get(to_int(raw))
        invalid = entry is None or rd not in entry[2] or (entry[1] and entry[0] == K28_5 and group % 2 == 1)
        rd = rd_after(raw, rd)
        if invalid:
            strikes += 1
            good = 0
        elif strikes:
            good += 1
            if good == GOOD_RUN:
                strikes -= 1
                good = 0
        if strikes == STRIKES_LOST:
            return at + 9
        group += 1
    raise AssertionError("relock: the old grid never loses lock")


def relock_two_alignments(bench, plan, clean):
    """Two discovery bursts that overlap the end of a first one at other
    alignments. The /I/ of the second break the first burst's grid and lose its
    lock in word w, and its newest lock ends in word w + 1 or w + 2. The third
    burst cuts the second off, and its third K28.5 ends in word w + 5, the word
    in which the loss arrives. The newer lock wins, so the third burst is
    accepted with its frame."""
    second = Burst()
    second.idle(12)
    second_bits = second.bits()
    for offset in (3, 7):
        for pick in (0, -1):
            fec = pick == -1
            w = plan.window(2 * frame_tq([(64, fec)]) + 20, disc=True, llid=160 + 2 * offset - pick)
            r = bench.burst(w, skew=offset, frames=[(64, False, 6)], sd_after=12)
            y = r["end"] - 4 * UI_PER_TQ + offset
            bench.line.put(y, second_bits)
            lost_ui = old_grid_loss(bench, r, (y - r["first_idle"]) // 10)
            lost_word = lost_ui // WORD
            choices = []
            for x in range(WORD * lost_word + 31, WORD * lost_word + 47):
                locks = [y + 49 + UI_PER_TQ * j for j in range(12) if y + 49 + UI_PER_TQ * j < x]
                if (x - y) % 10 and locks and locks[-1] // WORD in range(lost_word + 1, lost_word + 5):
                    choices.append(x)
            assert choices, "relock: no place for the third burst"
            x = choices[pick]
            assert x - y <= len(second_bits)
            assert (x + 49) // WORD == lost_word + LOST_FEEDBACK
            r3 = bench.burst(w, start_ui=x, frames=[(64, fec, 6)])
            bench.line.put(y, second_bits[:x - y])
            clean += r["frames"] + r3["frames"]
            bench.expect(r["first"], "accept")
            bench.expect(r3["first"], "accept")
            bench.expect(r3["first"], "unexpected", False)


def mode_delimiters(rng, bench):
    plan = Plan(bench)
    good, lost, kept = [], [], []
    # Every single bit error in the 50 UI of each start, then random patterns of
    # two and three. The errored start is the burst's first. An FEC frame then
    # takes three code violations right after its start, which one strike from
    # the start would turn into lost lock.
    for fec in (False, True):
        cases = [[at] for at in range(50)] + [rng.sample(range(50), n) for n in (2, 3) for _ in range(10)]
        for errors in cases:
            w = plan.window(frame_tq([(64, fec)] * 2) + 6)
            r = bench.burst(w, skew=rng.randrange(-20, 21), frames=[(64, fec, 6)] * 2)
            f = r["frames"][0]
            for at in errors:
                bench.line.ui[r["first"] + at] ^= 1
            if fec:
                for group in range(5, 8):
                    violate(bench, r, f["index"] + group)
                kept.append(f)
            else:
                good.append(f)
            good.append(r["frames"][1])
            bench.expect(r["first"], "accept")
    # Starts of later frames with 0 to 4 bit errors
    for fec in (False, True):
        for errors in range(5):
            for trial in range(3):
                w = plan.window(frame_tq([(64, fec)] * 3) + 6)
                r = bench.burst(w, skew=rng.randrange(20), frames=[(64, fec, 6)] * 3)
                f = r["frames"][1]
                for at in rng.sample(range(10 if trial == 0 else 50), errors):
                    bench.line.ui[r["first_idle"] + f["index"] * 10 + at] ^= 1
                good.append(r["frames"][0])
                (lost if errors == 4 else good).append(f)
    # End of the data with each single bit error in /T/ /R/ and with two
    for at in list(range(20)) + [(0, 11), (5, 15), (2, 3)]:
        w = plan.window(frame_tq([(70, True)] * 3) + 6)
        r = bench.burst(w, skew=rng.randrange(20), frames=[(70, True, 6)] * 3)
        f = r["frames"][0]
        end = r["first_idle"] + (f["index"] + 1 + len(f["data"])) * 10
        for bit in (at if isinstance(at, tuple) else (at,)):
            bench.line.ui[end + bit] ^= 1
        (lost if isinstance(at, tuple) else good).append(f)
        good.append(r["frames"][2])
    return good, lost, kept


def mode_start(rng, bench):
    plan = Plan(bench)
    good, lost = [], []
    lose = lambda r, n: [r["first_idle"] + r["frames"][n]["index"] * 10 + b for b in (0, 3, 6, 9)]
    # Orphans: in an accepted unicast burst, in a discovery burst, before the first start
    for disc in (False, True):
        w = plan.window(frame_tq([(64, False)] * 3) + 6, disc=disc, llid=5)
        r = bench.burst(w, skew=4, frames=[(64, False, 6)] * 3)
        for at in lose(r, 1):
            bench.line.ui[at] ^= 1
        good += [r["frames"][0], r["frames"][2]]
        lost.append(r["frames"][1])
    w = plan.window(frame_tq([(64, False)] * 2) + 6, llid=6)
    r = bench.burst(w, skew=4, frames=[(64, True, 6)] * 2)
    for at in lose(r, 0):
        bench.line.ui[at] ^= 1
    # A discarded burst with a lost start: nothing leaves
    w = plan.window(frame_tq([(64, False)] * 2) + 6, llid=7)
    r = bench.burst(w, skew=80, frames=[(64, False, 6)] * 2)
    for at in lose(r, 1):
        bench.line.ui[at] ^= 1
    lost += r["frames"]
    # An orphan whose gap lost its commas, so a start ends it
    w = plan.window(frame_tq([(64, False)] * 3) + 6, llid=8)
    r = bench.burst(w, skew=11, frames=[(64, False, 6)] * 3)
    for at in lose(r, 1):
        bench.line.ui[at] ^= 1
    f = r["frames"][1]
    for g in range(f["index"] + 75, f["index"] + 84, 2):
        bench.line.ui[r["first_idle"] + g * 10 + 2] ^= 1
    # Runs of 15 and 16 data code-groups in a gap, only the second an orphan run
    for count in (15, 16):
        def gap_run(b, count=count):
            f = b.frame([rng.getrandbits(8) for _ in range(64)], False, 2, llid=12)
            b.special(K23_7)
            b.special(K23_7)
            for _ in range(count):
                b.byte(rng.getrandbits(8))
            if len(b.groups) % 2:
                b.special(K23_7)
            b.idle(4)
            return f
        w = plan.window(frame_tq([(64, False)] * 2) + 20, llid=12)
        r = bench.burst(w, skew=rng.randrange(WORD), frames=[gap_run, (64, False, 6)])
        good += r["frames"]
        bench.expect(r["first"], "accept")
        second = r["first"] + 10 * (r["frames"][1]["index"] - r["frames"][0]["index"])
        bench.expect_orphan(r["first"] // WORD, second // WORD + OUT_LATENCY, present=count == ORPHAN_RUN)

    # Frames past the length limit, short and longest frames
    for fec in (False, True):
        w = plan.window(frame_tq([(2001, fec), (63, fec), (2000, fec)]) + 8, llid=10)
        r = bench.burst(w, skew=6, frames=[(2001, fec, 6), (63, fec, 6), (2000, fec, 6)])
        lost += r["frames"][:2]
        good.append(r["frames"][2])
    # A first start with 4 bit errors: later starts are late and unexpected
    w = plan.window(frame_tq([(64, False)] * 2) + 6, llid=11)
    r = bench.burst(w, skew=0, frames=[(64, True, 6)] * 2)
    for at in (1, 12, 23, 34):
        bench.line.ui[r["first_idle"] + r["frames"][0]["index"] * 10 + at] ^= 1
    lost += r["frames"]
    return good, lost


def mode_timing(rng, bench):
    plan = Plan(bench)
    tol = bench.win_tol * UI_PER_TQ
    # Tolerance edges of unicast windows
    good, lost = [], []
    for skew in (-tol - 1, -tol, tol, tol + 1):
        w = plan.window(frame_tq([(64, False)]) + 6 + 3, llid=20)
        r = bench.burst(w, skew=skew, frames=[(64, False, 6)])
        (good if abs(skew) <= tol else lost).extend(r["frames"])
    # Inactive LLID, cancelled window, inactive LLID in a discovery window
    for options in ({"active": False}, {"cancelled": True}, {"active": False, "disc": True}):
        w = plan.window(frame_tq([(64, True)]) + 6, llid=21, **options)
        r = bench.burst(w, skew=3, frames=[(64, True, 6)])
        (good if options.get("disc") else lost).extend(r["frames"])
    # Cuts: a frame across the limit, a start past it, a start just within it
    for extra in (-30, -10, -2, 0, 1):
        w = plan.window(frame_tq([(64, False), (64, False)]) + extra, llid=22)
        bench.burst(w, skew=rng.randrange(16), frames=[(64, False, 6), (64, False, 6)])
    w = plan.window(4, llid=23, disc=True)
    bench.burst(w, skew=0, frames=[(64, True, 6)])
    # Signal detect falls inside a frame
    for fec in (False, True):
        w = plan.window(frame_tq([(200, fec)]) + 6, llid=24)
        r = bench.burst(w, skew=5, frames=[(200, fec, 6)])
        for c in range(r["first_idle"] // WORD + 40, r["sd_off"]):
            bench.line.sd[c] = 0
    # Discovery: signal detect without a start, code errors inside plain frames
    w = plan.window(80, disc=True)
    first = bench.ui_of_tq(w["start"] + 4) // WORD
    for c in range(first, first + 30):
        bench.line.sd[c] = 1
    w = plan.window(frame_tq([(64, False)] * 2) + 6, disc=True)
    r = bench.burst(w, skew=0, frames=[(64, False, 6)] * 2)
    bench.line.ui[r["first_idle"] + (r["frames"][0]["index"] + 20) * 10 + 3] ^= 1
    bench.line.ui[r["first_idle"] + (r["frames"][0]["index"] + 30) * 10 + 3] ^= 1
    # A receiver reset pulse and the 10G rate in the middle of bursts
    w = plan.window(frame_tq([(300, False)]) + 6, llid=25)
    r = bench.burst(w, skew=2, frames=[(300, False, 6)])
    c = r["first_idle"] // WORD + 120
    for i in range(c, c + RESET_CYCLES):
        bench.reset[i] = 1
    w = plan.window(frame_tq([(300, True)]) + 6, llid=26)
    r = bench.burst(w, skew=2, frames=[(300, True, 6)])
    for i in range(r["first_idle"] // WORD - 20, r["end"] // WORD + 20):
        bench.rate[i] = 0
    # Starts at every bit of a word
    for phase in range(WORD):
        w = plan.window(frame_tq([(64, phase % 2 == 1)]) + 6, llid=30 + phase)
        r = bench.burst(w, skew=skew_for_phase(bench, w, phase), frames=[(64, phase % 2 == 1, 6)])
        good += r["frames"]
    timing_windows(rng, bench, plan, good, lost)
    return good, lost


def limit_window(bench, plan, group, delta, frames, **options):
    """A unicast window whose limit lies delta UI before the first UI of the code-group that is group
    code-groups after the burst's first start."""
    skew = (delta - 10 * group) % UI_PER_TQ
    whole = (skew + 10 * group - delta) // UI_PER_TQ
    w = plan.window_length(whole - bench.win_tol + bench.laser_on + bench.sync_time, **options)
    r = bench.burst(w, skew=skew, frames=frames)
    assert bench.ui_of_tq(w["close"]) == r["first"] + 10 * group - delta
    return w, r


def timing_windows(rng, bench, plan, good, lost):
    # On-time first starts at tolerances 0 to 3, at every bit of the word that
    # a TQ boundary reaches, and within the tolerance at the others
    for tol in range(4):
        for phase in range(WORD):
            skew = 0
            if phase % 4 == 0:
                while bench.ui_of_tq(plan.next + bench.laser_on + bench.sync_time) % WORD != phase:
                    plan.next += 1
            elif tol == 0:
                continue
            w = plan.window(frame_tq([(64, False)]) + 6, tol=tol, llid=50 + phase)
            if phase % 4:
                skew = skew_for_phase(bench, w, phase)
            r = bench.burst(w, skew=skew, frames=[(64, False, 6)])
            good += r["frames"]
            bench.expect(r["first"], "accept")

    # Both edges of a discovery span, whose upper edge is its limit. A start at
    # the limit has no byte of its own, one 10 UI before has only preamble byte 1.
    for where, offset, event in (("acc_lo", -1, "unexpected"), ("acc_lo", 0, "accept"),
                                 ("close", -10, "accept"), ("close", 0, "accept"), ("close", 1, "unexpected")):
        w = plan.window(frame_tq([(64, False)]) + 20, disc=True, llid=61, pulse=False)
        first = bench.ui_of_tq(w[where]) + offset
        r = bench.burst(w, start_ui=first - bench.sync_time * UI_PER_TQ, frames=[(64, False, 6)])
        (good if where == "acc_lo" and offset == 0 else lost).extend(r["frames"])
        bench.expect(r["first"], event)
        bench.expect(r["first"], "cut", present=where == "close" and offset <= 0)

    # The limit at each UI around the ends of frames of both kinds: the /T/ of
    # a plain frame, the first and the 16th parity byte of an FEC frame with
    # one block, and preamble byte 1 and the start of a first frame
    cases = [(False, 72, delta) for delta in range(21)]
    cases += [(True, 89, delta) for delta in range(21)]
    cases += [(True, 74, delta) for delta in range(31)]
    cases += [(False, 1, delta) for delta in range(11)]
    cases += [(False, 0, delta) for delta in (0, 1)]
    # The start of a second frame at the limit and 1 UI past it
    for fec in (False, True):
        for delta in (0, 1):
            second = 104 if fec else 86
            w, r = limit_window(bench, plan, second, delta, [(64, fec, 6)] * 2, llid=62)
            assert r["frames"][1]["index"] - r["frames"][0]["index"] == second
            good.append(r["frames"][0])
            lost.append(r["frames"][1])
            bench.expect(r["first"], "accept")
            c = (r["first"] + 10 * second) // WORD
            bench.expect_span(c, c + OUT_LATENCY + 3, "cut")
    # The cases above, then the limit on or 1 UI before each edge at every TQ
    # boundary of a word, since an edge is rounded to TQ by where it lies in its word
    aligned = [(fec, group, delta, align) for align in range(0, WORD, 4)
               for fec, group in ((False, 72), (True, 89), (True, 74), (False, 1)) for delta in (0, 1)]
    for fec, group, delta, align in [case + (None,) for case in cases] + aligned:
        while align is not None and bench.ui_of_tq(plan.next) % WORD != align:
            plan.next += 1
        w, r = limit_window(bench, plan, group, delta, [(64, fec, 6)], llid=62)
        f = r["frames"][0]
        complete = group != 0 and delta == 0 and group in (72, 89)
        (good if complete else lost).append(f)
        decided = "unexpected" if group == 0 and delta > 0 else "accept"
        bench.expect(r["first"], decided)
        c = (r["first"] + 10 * group) // WORD
        bench.expect_span(c - 4, c + OUT_LATENCY + 1, "cut", present=not complete and decided == "accept")

    # An LLID deregistered in each cycle around the decision
    for d in (-2, -1, 0, 1, 2):
        w = plan.window(frame_tq([(64, False)]) + 6, llid=63)
        r = bench.burst(w, skew=rng.randrange(WORD), frames=[(64, False, 6)])
        w["inactive_from"] = (r["first"] + 19) // WORD + OUT_LATENCY + d
        (lost if d <= 0 else good).extend(r["frames"])
        bench.expect(r["first"], "dereg" if d <= 0 else "accept")

    # Signal detect seen low in each cycle from the start to preamble byte 5.
    # A start counts only with all of its 50 UI before the fall.
    for phase in (0, 12, 13, 15):
        for disc in (False, True):
            w0 = plan.window(frame_tq([(64, False)]) + 6, disc=disc, llid=64)
            first = bench.ui_of_tq(w0["bd"]) + skew_for_phase(bench, w0, phase)
            for c in range(first // WORD, (first + 59) // WORD + 1):
                w = w0 if c == first // WORD else plan.window(frame_tq([(64, False)]) + 6, disc=disc, llid=64)
                skew = skew_for_phase(bench, w, phase)
                r = bench.burst(w, skew=skew, frames=[(64, False, 6)])
                c = c - first // WORD + r["first"] // WORD
                for i in range(c, r["sd_off"]):
                    bench.line.sd[i] = 0
                counted = (r["first"] + 49) // WORD < c
                lost += r["frames"]
                bench.expect(r["first"], "accept", present=counted)
                if disc:
                    bench.expect_span(c, c + OUT_LATENCY, "collision", present=not counted)

    # Signal detect with no start falling in the cycles around both edges of a
    # discovery window, one of them at the edge itself
    for where in ("acc_lo", "close"):
        for step in (-1, 0, 1):
            offset = -bench.win_tol if where == "acc_lo" else 40 + bench.win_tol
            while bench.ui_of_tq(plan.next + offset) % WORD:
                plan.next += 1
            w = plan.window_length(40, disc=True, llid=67, pulse=False)
            fall = bench.ui_of_tq(w[where]) // WORD + step
            for i in range(fall - 20, fall):
                bench.line.sd[i] = 1
            inside = bench.ui_of_tq(w["acc_lo"]) <= fall * WORD <= bench.ui_of_tq(w["close"])
            bench.expect_span(fall + SD_DECIDE, fall + SD_DECIDE, "collision", present=inside)

    # A K28.5 ends a discovery frame early at the limit and just past it. Past
    # the limit it is no part of the frame, which is cut with no collision.
    for delta, align in ((d, a) for d in (0, 1, 5, 10) for a in range(0, WORD, 4)):
        while bench.ui_of_tq(plan.next) % WORD != align:
            plan.next += 1
        w, r = limit_window(bench, plan, 30, delta, [(64, False, 6)], disc=True, llid=68)
        bench.line.put(r["first"] + 300, encode(K28_5, True, 0)[0])
        lost += r["frames"]
        c = (r["first"] + 300) // WORD
        bench.expect_span(c - 2, c + OUT_LATENCY + 2, "collision", present=delta == 0)
        bench.expect_span(c - 2, c + OUT_LATENCY + 2, "cut", present=delta > 0)

    # The rate falls in the middle of a frame of each kind
    for fec in (False, True):
        w = plan.window(frame_tq([(200, fec)]) + 6, llid=66)
        r = bench.burst(w, skew=rng.randrange(WORD), frames=[(200, fec, 6)])
        fall = (r["first"] + 600) // WORD
        for i in range(fall, r["sd_off"] + 4):
            bench.rate[i] = 0
        lost += r["frames"]
        bench.expect(r["first"], "accept")
        bench.expect_span(fall + END_REPORT, fall + END_REPORT, "burst_end")

    # A second burst in a unicast window that accepted one, after a signal
    # detect dip a few code-groups into the first frame
    w = plan.window(frame_tq([(64, False)] * 2) + 30, tol=20, llid=65)
    r = bench.burst(w, frames=[(64, False, 6)])
    dip = (r["first"] + 60) // WORD + 1
    r2 = bench.burst(w, start_ui=(dip + 2) * WORD + 3, frames=[(64, False, 6)])
    for i in (dip, dip + 1):
        bench.line.sd[i] = 0
    lost += r["frames"] + r2["frames"]
    bench.expect(r["first"], "accept")
    bench.expect(r2["first"], "unexpected")


def mode_reset(rng, bench):
    plan = Plan(bench)
    good, lost = [], []

    def sweep(first, count):
        for c in range(first, first + count):
            bench.sweep[c] = 1

    # i_rst_n in the sync time after the lock, inside the first frame, in the
    # cycle of the first decision, and in a long gap after the first frame. What
    # follows is a new burst whose first start comes late.
    for where, count in (("sync", 1), ("frame", 3), ("frame", 9), ("decision", 1), ("gap", 2)):
        for fec in (False, True):
            gap = 20 if where == "gap" else 6
            w = plan.window(frame_tq([(200, fec)] * 2) + gap, llid=80)
            r = bench.burst(w, skew=rng.randrange(WORD), frames=[(200, fec, gap)] * 2)
            f0, f1 = r["frames"]
            if where == "sync":
                at = (r["first"] - 20) // WORD
            elif where == "frame":
                at = (r["first"] + 10 * rng.randrange(20, 150)) // WORD
            elif where == "decision":
                at = (r["first"] + 19) // WORD + OUT_LATENCY
            else:
                at = (r["first"] + 10 * (f1["index"] - f0["index"] - 20)) // WORD
            sweep(at, count)
            (good if where == "gap" else lost).append(f0)
            lost.append(f1)
            bench.expect(r["first"], "accept", present=where in ("frame", "gap"))
            bench.expect(r["first"] + 10 * (f1["index"] - f0["index"]), "unexpected")

    # A window armed after i_rst_n whose sync time starts in the first cycle
    # after it, then an ordinary window
    for fec in (False, True):
        w = plan.window(frame_tq([(64, fec)] * 2) + 6, llid=81)
        first_idle = bench.ui_of_tq(w["bd"] - bench.sync_time)
        skew = -(first_idle % WORD)
        end = (first_idle + skew) // WORD
        sweep(end - 4, 4)
        w["arm_from"] = end
        r = bench.burst(w, skew=skew, frames=[(64, fec, 6)] * 2)
        good += r["frames"]
        bench.expect(r["first"], "accept")
        w = plan.window(frame_tq([(64, fec)] * 2) + 6, llid=82)
        r = bench.burst(w, skew=rng.randrange(WORD), frames=[(64, fec, 6)] * 2)
        good += r["frames"]
        bench.expect(r["first"], "accept")
    return good, lost


def mode_errprop(rng, bench):
    """/V/ in place of one byte of a frame, in the column of the running
    disparity. FEC frames of one, two and nine blocks take it at their first,
    a middle and their last parity byte, and with two blocks also at the last
    parity byte of block 0 and the first of block 1. As controls, FEC and
    plain frames take it at preamble byte 5, in the middle of the data and at
    the last FCS byte. Each such frame is bad, and the clean frame before or
    behind it in its burst is good."""
    plan = Plan(bench)
    good, lost, marked = [], [], []
    cases = []
    for length in (64, 232, 326):
        m = length + 7
        blocks = (m + FEC_BLOCK - 1) // FEC_BLOCK
        first, last = m + 3, m + 2 + 16 * blocks
        parity = [first, first + 7, last] + ([first + 15, first + 16] if blocks > 1 else [])
        cases += [(length, True, at) for at in parity + [5, m // 2, m]]
    cases.append((2000, True, 2007 + 2 + 16 * 9))
    cases += [(length, False, at) for length in (64, 326) for at in (5, (length + 7) // 2, length + 7)]
    for index, (length, fec, at) in enumerate(cases):
        for behind in (False, True):
            w = plan.window(frame_tq([(length, fec), (64, fec)]) + 6, llid=90 + index % 8)
            payload = [rng.getrandbits(8) for _ in range(length)]
            errored = lambda b, payload=payload, fec=fec, at=at, llid=w["llid"]: b.frame(
                payload, fec, 6, llid=llid, rng=rng, errprop=(at,))
            frames = [(64, fec, 6), errored] if behind else [errored, (64, fec, 6)]
            r = bench.burst(w, skew=rng.randrange(WORD), frames=frames)
            f, clean = (r["frames"][1], r["frames"][0]) if behind else r["frames"]
            marked.append(f)
            lost.append(f)
            good.append(clean)
            bench.expect(r["first"], "accept")
    # In a discovery window a /V/ in the parity counts no collision
    w = plan.window(frame_tq([(64, True)] * 2) + 6, disc=True, llid=98)
    errored = lambda b: b.frame([rng.getrandbits(8) for _ in range(64)], True, 6, llid=98, rng=rng,
                                errprop=(71 + 3 + 7,))
    r = bench.burst(w, skew=rng.randrange(WORD), frames=[errored, (64, True, 6)])
    marked.append(r["frames"][0])
    lost.append(r["frames"][0])
    good.append(r["frames"][1])
    bench.expect(r["first"], "accept")
    bench.expect_span(r["first"] // WORD, r["sd_off"] + SD_DECIDE + OUT_LATENCY, "collision", present=False)
    return good, lost, (), marked


MODES = {
    "payload": (mode_payload, 1),
    "lock": (mode_lock, 0),
    "relock": (mode_relock, 1),
    "delimiters": (mode_delimiters, 0),
    "start": (mode_start, 0),
    "timing": (mode_timing, 0),
    "reset": (mode_reset, 0),
    "errprop": (mode_errprop, 1),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=sorted(MODES), default="payload")
    parser.add_argument("--tq0", type=int, default=1000)
    parser.add_argument("--cycles", type=int, default=0)
    options = parser.parse_args()
    rng = random.Random(f"{options.mode}-{options.seed}")

    mode, clean = MODES[options.mode]
    # The line is sized after a dry run of the layout
    probe = Bench(random.Random(0), 1 << 22, tq0=options.tq0)
    mode(random.Random(f"{options.mode}-{options.seed}"), probe)
    rng = random.Random(f"{options.mode}-{options.seed}")
    last = max(w["close"] for w in probe.windows) + 60
    cycles = options.cycles or (last * 5 - probe.now0) // FIFTHS_PER_CYCLE

    bench = Bench(random.Random(f"noise-{options.seed}"), cycles, tq0=options.tq0)
    sent = mode(rng, bench)
    receiver = Receiver(bench.line, bench.control(), bench.now0)
    out = receiver.run()
    good, lost = sent[:2]
    check_line(out, good, lost, options.mode, exact=clean, kept=sent[2] if len(sent) > 2 else ())
    check_marked(out, sent[3] if len(sent) > 3 else (), options.mode)
    bench.check_expected(out, options.mode)
    for c, o in out.items():
        if "accept" in o["evt"]:
            assert "burst_end" not in o["evt"], f"cycle {c}: a burst ends with its accept"
            first_word = (o["evt"]["accept"][2] - bench.now0 * UI_PER_FIFTH) // WORD
            assert 9 <= c - first_word <= 10, f"cycle {c}: accept {c - first_word} cycles after its start"
    os.makedirs(options.out, exist_ok=True)
    active = write(options.out, bench, out)
    frames = delivered(out)
    events = {}
    for o in out.values():
        for key in o["evt"]:
            events[key] = events.get(key, 0) + 1
    print(f"{options.mode} seed {options.seed}: {cycles} cycles, {len(bench.windows)} windows, "
          f"{sum(not f['bad'] for f in frames)} good and {sum(f['bad'] for f in frames)} dropped frames, "
          f"{active} active cycles, events {dict(sorted(events.items()))}")


if __name__ == "__main__":
    main()

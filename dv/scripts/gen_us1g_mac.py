#!/usr/bin/env python3
import argparse
import copy
import os
import random
import zlib

from scapy.layers.l2 import Ether
from scapy.packet import Raw

BROADCAST = 0x7FFF
MPCP_DA = "01:80:c2:00:00:01"
MPCP_TYPE = 0x8808
OPC_GATE, OPC_REPORT, OPC_REG_REQ, OPC_REGISTER, OPC_REG_ACK = 2, 3, 4, 5, 6
KIND = {OPC_REPORT: 0, OPC_REG_REQ: 1, OPC_REG_ACK: 2}
MIN_FRAME, MAX_FRAME = 64, 2000
FCS_BYTES = 4
BEAT_BYTES = 16
FIFO_BEATS = 256  # committed and open beats, the read stage included
MAX_BEATS = -(-(MAX_FRAME - FCS_BYTES) // BEAT_BYTES)
MIN_BEATS = -(-(MIN_FRAME - FCS_BYTES) // BEAT_BYTES)
OUTCOME_DELAY = 4  # outcome after the cycle of the last byte
FIRST_BEAT_DELAY = 2  # first beat offered after the commit
UI_PER_FIFTH, UI_PER_TQ = 4, 20
ROUNDING_EDGE = (9, 10, 11)  # UI past a TQ on either side of the rounding step

CLIENT, MPCP, CRC8, LLID, FCS, MPCP_DROP, OVERFLOW = range(7)


def crc8(data):
    """Preamble CRC-8 as the interface specification gives it."""
    crc = 0
    for byte in data:
        for i in range(8):
            feedback = ((crc >> 7) ^ (byte >> i)) & 1
            crc = ((crc << 1) & 0xFF) ^ (0x07 if feedback else 0)
    return crc


assert crc8([0xD5, 0x55, 0x55, 0x00, 0x00]) == 0xE0
assert crc8([0xD5, 0x55, 0x55, 0x7F, 0xFF]) == 0xD1


def preamble(llid):
    body = [0xD5, 0x55, 0x55, llid >> 8, llid & 0xFF]
    return [0x55] + body + [crc8(body)]


def with_fcs(body):
    return list(body) + list(zlib.crc32(bytes(body)).to_bytes(4, "little"))


def random_mac(rng):
    return bytes([rng.getrandbits(8) & 0xFE] + [rng.getrandbits(8) for _ in range(5)])


def client_body(rng, length):
    kind = rng.choice([0x0800, 0x86DD, 0x88B5, 0x0806])
    header = Ether(dst=random_mac(rng), src=random_mac(rng), type=kind)
    payload = bytes(rng.getrandbits(8) for _ in range(length - FCS_BYTES - 14))
    body = bytes(header / Raw(payload))
    assert len(body) == length - FCS_BYTES
    return body


def mpcp_body(opcode, timestamp, fields, source):
    data = opcode.to_bytes(2, "big") + timestamp.to_bytes(4, "big") + bytes(fields)
    body = bytes(Ether(dst=MPCP_DA, src=source, type=MPCP_TYPE) / Raw(data))
    return body + bytes(60 - len(body))


class Frame:
    def __init__(self, body, llid, disc, wire_llid=None):
        self.ident = None  # order in which it is sent
        self.llid = llid
        self.disc = disc
        wire = (BROADCAST if disc else llid) if wire_llid is None else wire_llid
        self.pre = preamble(wire)
        self.wire = with_fcs(body)
        self.bad = False
        self.start = (0, 0, 0)  # tq, fifth, UI
        self.message = None
        self.outcomes = []
        self.last_cycle = None
        self.first_cycle = None

    def corrupt_crc8(self, rng):
        position = rng.randrange(1, 7)
        self.pre[position] ^= 1 << rng.randrange(8)

    def corrupt_fcs(self, rng):
        position = rng.randrange(len(self.wire))
        self.wire[position] ^= 1 << rng.randrange(8)

    def line_bytes(self):
        return self.pre + self.wire

    def beats(self):
        return -(-(len(self.wire) - FCS_BYTES) // BEAT_BYTES)

    def check(self):
        """Outcome by the check order of the unit notes, from the bytes sent."""
        expected = BROADCAST if self.disc else self.llid
        body = bytes(self.wire[:-FCS_BYTES])
        if crc8(self.pre[1:6]) != self.pre[6]:
            return CRC8
        if (self.pre[4] << 8 | self.pre[5]) != expected:
            return LLID
        if zlib.crc32(body).to_bytes(4, "little") != bytes(self.wire[-FCS_BYTES:]):
            return FCS
        if int.from_bytes(body[12:14], "big") == MPCP_TYPE:
            opcode = int.from_bytes(body[14:16], "big")
            if opcode not in KIND or self.bad:
                return MPCP_DROP
            return MPCP
        return CLIENT

    def parse(self):
        """The message fields as the interface specification lays them out."""
        body = bytes(self.wire)
        opcode = int.from_bytes(body[14:16], "big")
        timestamp = int.from_bytes(body[16:20], "big")
        tq, fifth, ui = self.start
        offset = fifth * UI_PER_FIFTH + ui
        arrival = (tq + (1 if offset >= UI_PER_TQ // 2 else 0)) & 0xFFFFFFFF
        message = dict(kind=KIND[opcode], mac=body[6:12].hex(), rtt=(arrival - timestamp) & 0xFFFF, flags=0,
                       pending=0, port=0, report=0, offset=offset)
        if opcode == OPC_REPORT:
            message["report"] = int.from_bytes(body[22:26], "big")
        elif opcode == OPC_REG_REQ:
            message["flags"], message["pending"] = body[20], body[21]
        else:
            message["flags"], message["port"] = body[20], int.from_bytes(body[21:23], "big")
        return message


class Consumer:
    """Beats taken by a client with the given ready, when each beat is offered as late
    (lazy) or as early (eager) as the unit notes allow."""

    def __init__(self, lazy):
        self.lazy = lazy
        self.queue = []  # [commit cycle, beats left, first beat still to go]
        self.cycle = 0
        self.taken_last = None
        self.level = 0

    def add(self, commit, beats):
        self.queue.append([commit, beats, True])
        self.level += beats

    def clear(self, cycle):
        self.queue = []
        self.level = 0
        self.taken_last = None
        self.cycle = cycle

    def advance(self, cycle, ready):
        while self.cycle < cycle:
            c = self.cycle
            self.cycle += 1
            if not self.queue or not ready[c]:
                continue
            commit, beats, first = self.queue[0]
            if self.lazy:
                offered = max(commit + FIRST_BEAT_DELAY if first else 0,
                              self.taken_last + 1 if self.taken_last is not None else 0)
            else:
                offered = commit
            if c < offered:
                continue
            self.taken_last = c
            self.level -= 1
            self.queue[0][1] -= 1
            self.queue[0][2] = False
            if self.queue[0][1] == 0:
                self.queue.pop(0)


class Plan:
    def __init__(self, rng, mode):
        self.rng = rng
        self.mode = mode
        self.lines = []  # per cycle: rst_n, ready, slot 0, slot 1, context
        self.ready = []
        self.frames = []
        self.lazy = Consumer(lazy=True)
        self.eager = Consumer(lazy=False)
        self.in_reset = False
        self.ready_low_run = 0
        self.ready_mode = "high"
        self.lazy_level = 0
        self.exact = False  # every outcome must be known

    # READY AND CYCLES
    def next_ready(self):
        if self.ready_mode == "high":
            return 1
        if self.ready_mode == "low":
            return 0
        if self.ready_low_run > 0:
            self.ready_low_run -= 1
            return 0
        if self.rng.random() < 0.08:
            self.ready_low_run = self.rng.randrange(1, 40)
            return 0
        return 1 if self.rng.random() < 0.8 else 0

    def emit(self, slots=(), context=None, rst_n=1):
        ready = self.next_ready()
        self.ready.append(ready)
        self.lines.append((rst_n, ready, list(slots), context))

    def idle(self, cycles):
        for _ in range(cycles):
            self.emit()

    @property
    def cycle(self):
        return len(self.lines)

    # FRAMES
    def context(self, disc=None):
        rng = self.rng
        llid = rng.randrange(256)
        disc = rng.random() < 0.2 if disc is None else disc
        return llid, disc

    def new_frame(self, body, llid, disc, wire_llid=None):
        frame = Frame(body, llid, disc, wire_llid)
        rng = self.rng
        if rng.random() < 0.15:
            tq = rng.choice([0xFFFFFFFF - rng.randrange(20000), rng.randrange(20000)])
        else:
            tq = rng.getrandbits(32)
        offset = rng.choice(ROUNDING_EDGE) if rng.random() < 0.25 else rng.randrange(UI_PER_TQ)
        frame.start = (tq, *divmod(offset, UI_PER_FIFTH))
        return frame

    def client(self, length=None, disc=None, beats=None):
        rng = self.rng
        if beats is not None:
            low = max(MIN_FRAME - FCS_BYTES, (beats - 1) * BEAT_BYTES + 1)
            high = min(MAX_FRAME - FCS_BYTES, beats * BEAT_BYTES)
            length = rng.randint(low, high) + FCS_BYTES
        if length is None:
            length = rng.choice([MIN_FRAME, MIN_FRAME + 1, MAX_FRAME, rng.randrange(MIN_FRAME, 200),
                                 rng.randrange(MIN_FRAME, MAX_FRAME + 1)])
        llid, disc = self.context(disc)
        return self.new_frame(client_body(rng, length), llid, disc)

    def mpcp(self, opcode=None, disc=None):
        rng = self.rng
        if opcode is None:
            opcode = rng.choice([OPC_REPORT, OPC_REPORT, OPC_REG_REQ, OPC_REG_ACK, OPC_GATE, OPC_REGISTER, 0x0007,
                                 0x1234])
        llid, disc = self.context(disc)
        if opcode == OPC_REG_REQ and rng.random() < 0.7:
            disc = True
        frame = self.new_frame(b"", llid, disc)
        tq = frame.start[0]
        # Timestamps an ONU of 0 to 20 km would send, and some far off
        if rng.random() < 0.8:
            timestamp = (tq - rng.randrange(0, 13000)) & 0xFFFFFFFF
        else:
            timestamp = rng.getrandbits(32)
        if opcode == OPC_REPORT:
            fields = [1, 1] + list(rng.getrandbits(32).to_bytes(4, "big"))
        elif opcode == OPC_REG_REQ:
            fields = [rng.choice([1, 3]), rng.randrange(256)]
        elif opcode == OPC_REG_ACK:
            fields = [rng.choice([0, 1])] + list(rng.getrandbits(16).to_bytes(2, "big")) + [0, rng.randrange(256)]
        else:
            fields = [rng.getrandbits(8) for _ in range(rng.randrange(0, 30))]
        body = mpcp_body(opcode, timestamp, fields, random_mac(rng))
        frame.wire = with_fcs(body)
        return frame

    def spoil(self, frame, rates):
        """Preamble, LLID, FCS and decoder-mark faults at the given rates."""
        rng = self.rng
        if rng.random() < rates.get("crc8", 0):
            frame.corrupt_crc8(rng)
        if rng.random() < rates.get("llid", 0):
            wrong = rng.choice([BROADCAST, rng.randrange(256), 0x0100 | frame.llid, frame.llid])
            if frame.disc and wrong == BROADCAST:
                wrong = frame.llid
            if not frame.disc and wrong == frame.llid:
                wrong = (frame.llid + 1) & 0xFF
            frame.pre = preamble(wrong)
        if rng.random() < rates.get("fcs", 0):
            frame.corrupt_fcs(rng)
        frame.bad = rng.random() < rates.get("bad", 0)

    def send(self, frame, gaps=0.1, singles=0.1):
        """Bytes two a cycle from preamble byte 1, with empty and one-byte cycles."""
        rng = self.rng
        data = frame.line_bytes()
        context = (frame.llid, int(frame.disc), *frame.start)
        at = 0
        frame.ident = len(self.frames)
        frame.first_cycle = self.cycle
        while at < len(data):
            if at > 0 and rng.random() < gaps:
                self.emit()
                continue
            take = 1 if (rng.random() < singles or at + 1 == len(data)) else 2
            slots = []
            for i in range(take):
                flags = 0
                if at == 0:
                    flags |= 1
                if at == len(data) - 1:
                    flags |= 2 | (4 if frame.bad else 0)
                slots.append((data[at], flags))
                at += 1
            self.emit(slots, context if slots[0][1] & 1 else None)
        frame.last_cycle = self.cycle - 1
        self.decide(frame)
        self.frames.append(frame)

    def cut(self, frame, at_byte, hold):
        """Sends the first at_byte bytes and then holds reset for hold cycles."""
        data = frame.line_bytes()
        context = (frame.llid, int(frame.disc), *frame.start)
        frame.ident = len(self.frames)
        frame.first_cycle = self.cycle
        for at in range(0, at_byte, 2):
            slots = [(data[at], 1 if at == 0 else 0)]
            if at + 1 < at_byte:
                slots.append((data[at + 1], 0))
            self.emit(slots, context if at == 0 else None)
        for _ in range(hold):
            self.emit(rst_n=0)
        frame.outcomes = []
        self.frames.append(frame)
        self.lazy.clear(self.cycle)
        self.eager.clear(self.cycle)

    # OUTCOMES
    def decide(self, frame):
        reason = frame.check()
        decision = frame.last_cycle + OUTCOME_DELAY - 1
        commit = frame.last_cycle + OUTCOME_DELAY + 1
        if reason != CLIENT:
            frame.outcomes = [reason]
        else:
            # The lazy client leaves the most beats in the FIFO at the frame's
            # first byte, and the eager one the fewest at its decision. Ready
            # not yet drawn counts as high for the eager one, on a copy, unless
            # the client is held stalled past the decision.
            ahead = copy.deepcopy(self.eager)
            future = 0 if self.ready_mode == "low" else 1
            ahead.advance(decision, self.ready + [future] * (decision - len(self.ready)))
            beats = frame.beats()
            high = self.lazy_level
            low = ahead.level
            if high + beats <= FIFO_BEATS:
                frame.outcomes = [CLIENT]
            elif low + beats > FIFO_BEATS:
                frame.outcomes = [OVERFLOW]
            else:
                frame.outcomes = [CLIENT, OVERFLOW]
                assert not self.exact, f"frame {frame.ident}: outcome open between {low} and {high} beats"

            if CLIENT in frame.outcomes:
                self.lazy.add(commit, beats)
            if frame.outcomes == [CLIENT]:
                self.eager.add(commit, beats)
        if frame.outcomes == [MPCP]:
            frame.message = frame.parse()

    def level(self):
        """Beats in the unit now, with the latest offers the notes allow."""
        self.lazy.advance(self.cycle, self.ready)
        self.eager.advance(self.cycle, self.ready)
        return self.lazy.level

    def drain(self):
        self.ready_mode = "high"
        while self.level() or self.eager.level:
            self.idle(16)

    def frame_out(self, frame, gaps=0.1, singles=0.1):
        self.lazy.advance(self.cycle, self.ready)
        self.lazy_level = self.lazy.level
        self.send(frame, gaps, singles)


# MODES


def run_checks(plan, count):
    rng = plan.rng
    plan.ready_mode = "random"
    rates = dict(crc8=0.08, llid=0.08, fcs=0.1, bad=0.1)
    plan.idle(5)
    for _ in range(count):
        frame = plan.mpcp() if rng.random() < 0.3 else plan.client()
        plan.spoil(frame, rates)
        plan.frame_out(frame, gaps=rng.choice([0, 0.05, 0.3]), singles=rng.choice([0, 0.05, 0.3]))
        plan.idle(rng.choice([0, 0, 1, 2, rng.randrange(0, 50)]))


def run_mpcp(plan, count):
    rng = plan.rng
    plan.ready_mode = "random"
    rates = dict(crc8=0.03, llid=0.03, fcs=0.05, bad=0.1)
    plan.idle(5)
    for _ in range(count):
        frame = plan.mpcp() if rng.random() < 0.8 else plan.client(length=MIN_FRAME)
        plan.spoil(frame, rates)
        plan.frame_out(frame, gaps=0.05, singles=0.05)
        plan.idle(rng.choice([0, 0, 3]))


def run_backtoback(plan, count):
    rng = plan.rng
    plan.ready_mode = "high"
    plan.idle(5)
    for index in range(count):
        if index % 50 == 49:
            plan.ready_mode = rng.choice(["high", "random"])
        length = MAX_FRAME if rng.random() < 0.05 else MIN_FRAME + rng.choice([0, 0, 1, 2, 3])
        frame = plan.mpcp(OPC_REPORT) if rng.random() < 0.3 else plan.client(length)
        plan.spoil(frame, dict(fcs=0.02, bad=0.05))
        plan.frame_out(frame, gaps=0, singles=0)


def run_overflow(plan, count):
    rng = plan.rng
    rates = dict(crc8=0.05, llid=0.05, fcs=0.05, bad=0.1)
    plan.exact = True
    plan.idle(5)
    for _ in range(count):
        # Fill with the client stalled, so that the level is exact
        plan.ready_mode = "low"
        while True:
            room = FIFO_BEATS - plan.level()
            if room <= MAX_BEATS:
                break
            if rng.random() < 0.15:
                frame = plan.mpcp()
                plan.spoil(frame, rates)
            else:
                frame = plan.client(beats=rng.randint(MIN_BEATS, min(MAX_BEATS, room - MIN_BEATS)))
                if rng.random() < 0.2:
                    plan.spoil(frame, rates)
            plan.frame_out(frame, gaps=0.05, singles=0.05)
            plan.idle(rng.choice([0, 2, 10]))

        # One beat too many, then exactly the room left
        if room < MAX_BEATS:
            plan.frame_out(plan.client(beats=room + 1))
            plan.idle(rng.choice([0, 2]))
        plan.frame_out(plan.client(beats=room))
        plan.idle(rng.choice([0, 2]))
        assert plan.level() == FIFO_BEATS

        # MPCP frames pass a full FIFO, client frames are dropped
        full = [plan.mpcp(OPC_REPORT), plan.mpcp(OPC_REG_ACK), plan.mpcp(rng.choice([OPC_GATE, 0x0007, 0x1234])),
                plan.mpcp(OPC_REG_REQ), plan.client(beats=MIN_BEATS), plan.client()]
        rng.shuffle(full)
        for frame in full:
            plan.frame_out(frame, gaps=0.05, singles=0.05)
            plan.idle(rng.choice([0, 1, 5]))
        assert plan.level() == FIFO_BEATS

        # Frames that fit while the client drains at random
        plan.idle(OUTCOME_DELAY)
        plan.ready_mode = "random"
        for _ in range(rng.randrange(2, 8)):
            frame = plan.client()
            while plan.level() + frame.beats() > FIFO_BEATS:
                plan.idle(16)
            plan.frame_out(frame, gaps=0.05, singles=0.05)
        plan.drain()


def run_reset(plan, count):
    rng = plan.rng
    plan.ready_mode = "random"
    rates = dict(crc8=0.05, llid=0.05, fcs=0.05, bad=0.1)
    plan.idle(5)
    for _ in range(count):
        for _ in range(rng.randrange(1, 6)):
            frame = plan.mpcp() if rng.random() < 0.3 else plan.client()
            plan.spoil(frame, rates)
            plan.frame_out(frame, gaps=0.05, singles=0.05)
            plan.idle(rng.choice([0, 1, 5]))
        # Reset in mid-frame, well clear of the last frame's outcome
        frame = plan.client(length=rng.randrange(200, MAX_FRAME + 1))
        plan.idle(OUTCOME_DELAY + 2)
        plan.cut(frame, rng.randrange(12, len(frame.line_bytes()) - 2), rng.randrange(1, 4))
        # A frame may start in the first cycle after the reset
        if rng.random() < 0.5:
            plan.idle(rng.randrange(1, 20))


MODES = dict(checks=run_checks, mpcp=run_mpcp, backtoback=run_backtoback, overflow=run_overflow, reset=run_reset)


# FILES


def slot_text(slot):
    if slot is None:
        return "000"
    value, flags = slot
    word = 1 << 11 | value << 3 | (flags & 1) << 2 | (flags >> 1 & 1) << 1 | (flags >> 2 & 1)
    return f"{word:03x}"


def write(plan, folder, seed):
    with open(os.path.join(folder, "stim.txt"), "w") as out:
        out.write(f"# generated by gen_us1g_mac.py, mode {plan.mode}, seed {seed}\n")
        for rst_n, ready, slots, context in plan.lines:
            slots = slots + [None] * (2 - len(slots))
            llid, disc, tq, fifth, ui = context if context else (0, 0, 0, 0, 0)
            out.write(f"{rst_n} {ready} {slot_text(slots[0])} {slot_text(slots[1])} {llid:02x} {disc} {tq:08x} "
                      f"{fifth} {ui}\n")
    with open(os.path.join(folder, "expect.txt"), "w") as out:
        out.write(f"# generated by gen_us1g_mac.py, mode {plan.mode}, seed {seed}\n")
        out.write(f"mode {plan.mode}\n")
        out.write(f"cycles {len(plan.lines)}\n")
        for frame in plan.frames:
            if not frame.outcomes:
                out.write(f"frame {frame.ident} none\n")
                continue
            client = bytes(frame.wire[:-FCS_BYTES]).hex()
            reasons = ",".join(str(reason) for reason in frame.outcomes)
            out.write(f"frame {frame.ident} {frame.last_cycle + OUTCOME_DELAY} {reasons} {frame.llid} "
                      f"{int(frame.disc)} {int(frame.bad)} {len(client) // 2} {client}\n")
            if frame.message:
                m = frame.message
                out.write(f"msg {frame.ident} {m['kind']} {m['mac']} {m['rtt']} {m['flags']} {m['pending']} "
                          f"{m['port']} {m['report']} {m['offset']}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=sorted(MODES), required=True)
    parser.add_argument("--count", type=int, default=200, help="frames, fill rounds or resets, by mode")
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + sorted(MODES).index(args.mode))
    plan = Plan(rng, args.mode)
    for _ in range(3):
        plan.emit(rst_n=0)
    MODES[args.mode](plan, args.count)
    plan.idle(FIFO_BEATS * 2 + 100)
    plan.ready_mode = "high"
    plan.idle(FIFO_BEATS + 40)
    os.makedirs(args.out, exist_ok=True)
    write(plan, args.out, args.seed)


if __name__ == "__main__":
    main()

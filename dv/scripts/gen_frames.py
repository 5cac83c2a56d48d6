#!/usr/bin/env python3
"""Writes client frames, MPCP frames and FCS cases with scapy and zlib."""

import argparse
import os
import random
import struct
import zlib

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

MPCP_DA = "01:80:c2:00:00:01"


def mac(value):
    return ":".join(f"{(value >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))


def client_frame(rng, length):
    """A frame of length bytes from DA to payload, FCS not included."""
    src = mac(0x020000000000 | rng.getrandbits(40))
    dst = mac(0x020000000000 | rng.getrandbits(40))
    kind = rng.randrange(4)
    if kind == 0:
        packet = Ether(src=src, dst=dst) / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(sport=1234, dport=5678)
    elif kind == 1:
        packet = Ether(src=src, dst=dst) / Dot1Q(vlan=rng.randrange(1, 4095)) / IPv6() / TCP()
    elif kind == 2:
        packet = Ether(src=src, dst=dst) / ARP(psrc="10.0.0.3", pdst="10.0.0.4")
    else:
        packet = Ether(src=src, dst=dst, type=0x88B5)
    raw = bytes(packet)
    if len(raw) < length:
        raw += bytes(rng.getrandbits(8) for _ in range(length - len(raw)))
    return raw[:length]


def mpcp_frame(sa, opcode, timestamp, fields):
    packet = Ether(dst=MPCP_DA, src=mac(sa), type=0x8808) / Raw(struct.pack(">HI", opcode, timestamp) + fields)
    raw = bytes(packet)
    return raw + bytes(60 - len(raw))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for the frames_* files")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=64)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    prefix = os.path.join(args.out, "frames")

    lengths = [14, 59, 60, 61, 63, 64, 65, 1514, 1996] + [rng.randrange(60, 1997) for _ in range(args.count)]
    frames = [client_frame(rng, n) for n in lengths]
    with open(prefix + "_client.hex", "w") as out:
        out.write("# client frames, DA to payload\n")
        for frame in frames:
            out.write(frame.hex() + "\n")

    with open(prefix + "_fcs.txt", "w") as out:
        for frame in frames:
            out.write(f"{frame.hex()} {zlib.crc32(frame):08x}\n")

    cases = []
    for _ in range(max(4, args.count // 8)):
        sa = 0x020000000000 | rng.getrandbits(40)
        ts = rng.getrandbits(32)
        queued = rng.getrandbits(32)
        port = rng.randrange(256)
        sync = rng.randrange(1, 200)
        cases.append((sa, 3, ts, struct.pack(">BBI", 1, 1, queued)))
        cases.append((sa, 4, ts, struct.pack(">BB", rng.choice([1, 3]), rng.randrange(1, 17))))
        cases.append((sa, 6, ts, struct.pack(">BHH", 1, port, sync)))
    with open(prefix + "_mpcp.txt", "w") as out:
        for sa, opcode, ts, fields in cases:
            frame = mpcp_frame(sa, opcode, ts, fields)
            out.write(f"{sa:012x} {opcode} {ts:08x} {fields.hex()} {frame.hex()}\n")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
import argparse
import random
import zlib
from pathlib import Path

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Dot1Q, Ether

# The testbench finds the edge cases by their index, so keep this order
SPECIAL_LENGTHS = [14, 33, 59, 60, 61, 63, 64, 1996, 1997, 2100]
CLIENT_MIN = 60
CLIENT_MAX = 1996


def unicast_mac(rng):
    value = 0x020000000000 | rng.getrandbits(40)
    return ":".join(f"{(value >> shift) & 0xFF:02x}" for shift in range(40, -8, -8))


def client_frame(rng, length):
    header = Ether(src=unicast_mac(rng), dst=unicast_mac(rng))
    kind = rng.randrange(5)
    if kind == 0:
        packet = header / IP(src="192.0.2.1", dst="192.0.2.2") / UDP(sport=rng.randrange(1024, 65536), dport=4789)
    elif kind == 1:
        packet = header / IP(src="192.0.2.3", dst="192.0.2.4") / TCP(sport=rng.randrange(1024, 65536), dport=80)
    elif kind == 2:
        packet = header / Dot1Q(vlan=rng.randrange(1, 4095)) / IPv6(src="2001:db8::1", dst="2001:db8::2") / UDP()
    elif kind == 3:
        packet = header / ARP(psrc="192.0.2.5", pdst="192.0.2.6")
    else:
        header.type = 0x88B5
        packet = header
    raw = bytes(packet)[:length]
    return raw + bytes(rng.getrandbits(8) for _ in range(length - len(raw)))


def padded_crc(frame):
    return zlib.crc32(frame + bytes(max(0, 60 - len(frame))))


def write_frames(folder, rng, count, longest):
    lengths = list(SPECIAL_LENGTHS)
    lengths += [rng.randint(CLIENT_MIN, CLIENT_MAX) for _ in range(count)]
    lengths += [CLIENT_MAX] * longest
    frames = [client_frame(rng, length) for length in lengths]

    folder = Path(folder)
    with open(folder / "ds_frames.hex", "w") as out:
        out.write("# client frames from DA to payload\n")
        for frame in frames:
            out.write(frame.hex() + "\n")

    # Header line, then the length and zlib CRC-32 of each frame padded to 60 bytes
    with open(folder / "ds_frames_fcs.txt", "w") as out:
        out.write(f"{len(SPECIAL_LENGTHS)} {count} {longest}\n")
        for frame in frames:
            out.write(f"{len(frame)} {padded_crc(frame):08x}\n")
    return frames


def arguments(parser):
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200, help="random frames of 60 to 1996 bytes")
    parser.add_argument("--longest", type=int, default=0, help="frames of 1996 bytes after the random ones")


def main():
    parser = argparse.ArgumentParser()
    arguments(parser)
    args = parser.parse_args()
    write_frames(args.out, random.Random(args.seed), args.count, args.longest)


if __name__ == "__main__":
    main()

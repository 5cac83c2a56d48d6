#!/usr/bin/env python3
import argparse
import random
import sys
from pathlib import Path

import galois
import numpy as np

import gen_ds_frames

CW_DATA = 27
BLOCK_BITS = 65
MESSAGE_BITS = CW_DATA * BLOCK_BITS
SYMBOLS = (MESSAGE_BITS + 7) // 8
FIRST_SYMBOL = 223 - SYMBOLS
PARITY_HEADERS = [0b00, 0b11, 0b11, 0b00]
SAMPLES = 8
KNOWN_FILE = Path(__file__).resolve().parent.parent / "tests" / "cases" / "ds_rs_known.hex"

FIELD = galois.GF(2**8, irreducible_poly=0x11D)
CODE = galois.ReedSolomon(255, 223, field=FIELD, alpha=FIELD(2), c=0)


def message_bits(blocks):
    bits = []
    for block in blocks:
        bits.append(block & 1)
        bits += [(block >> bit) & 1 for bit in range(2, 66)]
    return bits


def message(bits):
    symbols = np.zeros(223, dtype=int)
    for index, bit in enumerate(bits):
        if bit:
            symbols[FIRST_SYMBOL + index // 8] |= 1 << (index % 8)
    return symbols


def parity_blocks(parity):
    blocks = []
    for q in range(4):
        payload = 0
        for i in range(8):
            payload |= int(parity[8 * q + i]) << (8 * i)
        blocks.append(payload << 2 | PARITY_HEADERS[q])
    return blocks


def encode(blocks):
    codeword = CODE.encode(FIELD(message(message_bits(blocks))))
    return list(blocks) + parity_blocks(codeword[223:])


def known_codewords():
    idle = 0x1E << 2 | 0b01
    counting = [(0x0101010101010101 * index) << 2 | 0b10 for index in range(CW_DATA)]
    return [encode([idle] * CW_DATA), encode(counting)]


def random_codeword(rng):
    blocks = []
    for _ in range(CW_DATA):
        header = rng.choice([0b01, 0b10])
        blocks.append(rng.getrandbits(64) << 2 | header)
    return encode(blocks)


def write_blocks(path, codewords):
    with open(path, "w") as out:
        for number, codeword in enumerate(codewords):
            out.write(f"// codeword {number}: 27 data blocks, then 4 parity blocks\n")
            for block in codeword:
                out.write(f"{block:017x}\n")


def read_blocks(path):
    values = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//"):
            values.append(int(line, 16))
    return values


def write_matrix(path):
    # Parity is linear in the message bits, so the testbench XORs one row per set bit
    units = np.zeros((MESSAGE_BITS, 223), dtype=int)
    for index in range(MESSAGE_BITS):
        units[index, FIRST_SYMBOL + index // 8] = 1 << (index % 8)
    parity = np.array(CODE.encode(FIELD(units))[:, 223:])
    with open(path, "w") as out:
        for row in parity:
            value = 0
            for symbol, byte in enumerate(row):
                value |= int(byte) << (8 * symbol)
            out.write(f"{value:064x}\n")


def main():
    parser = argparse.ArgumentParser()
    gen_ds_frames.arguments(parser)
    parser.add_argument("--write-known", action="store_true", help="rewrite the committed known codewords")
    args = parser.parse_args()

    known = known_codewords()
    if args.write_known:
        write_blocks(KNOWN_FILE, known)
        return 0
    if read_blocks(KNOWN_FILE) != [block for codeword in known for block in codeword]:
        print(f"{KNOWN_FILE} no longer matches the codewords computed here", file=sys.stderr)
        return 1

    rng = random.Random(args.seed)
    out = Path(args.out)
    samples = known + [random_codeword(rng) for _ in range(SAMPLES - len(known))]
    write_blocks(out / "ds_rs_samples.hex", samples)
    write_matrix(out / "ds_rs_matrix.hex")
    gen_ds_frames.write_frames(out, rng, args.count, args.longest)
    return 0


if __name__ == "__main__":
    sys.exit(main())

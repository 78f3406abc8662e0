#!/usr/bin/env python3
"""Reference product encoder and stimulus writer for the encoder testbench."""

import argparse
import random
import sys

CODES = {
    0: dict(n=64, k=57, m=6, poly=0b1000011, t=1),
    1: dict(n=128, k=120, m=7, poly=0b10001001, t=1),
    2: dict(n=256, k=239, m=8, poly=0b100011101, t=2),
}

KIND_DESC = 0x01
KIND_INPUT = 0x20
KIND_EXPECT = 0x30
KIND_BLOCK = 0x40
KIND_MEASURE = 0x50
KIND_RESET = 0x60
KIND_END = 0xFF


def gf_mul(a, b, m, poly):
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a >> m:
            a ^= poly
    return product


def poly_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
    return product


def minimal_polynomial(element, m, poly):
    # product of (x + c) over the conjugates c, coefficients in GF(2^m)
    conjugates = []
    c = element
    while c not in conjugates:
        conjugates.append(c)
        c = gf_mul(c, c, m, poly)
    coeffs = [1]
    for c in conjugates:
        shifted = [0] + coeffs
        scaled = [gf_mul(x, c, m, poly) for x in coeffs] + [0]
        coeffs = [a ^ b for a, b in zip(shifted, scaled)]
    assert all(x in (0, 1) for x in coeffs)
    return sum(bit << i for i, bit in enumerate(coeffs))


def generator(code):
    spec = CODES[code]
    alpha = 2
    g = minimal_polynomial(alpha, spec["m"], spec["poly"])
    if spec["t"] == 2:
        alpha3 = gf_mul(gf_mul(alpha, alpha, spec["m"], spec["poly"]), alpha, spec["m"], spec["poly"])
        g = poly_mul(g, minimal_polynomial(alpha3, spec["m"], spec["poly"]))
    return g


GENERATORS = {code: generator(code) for code in CODES}


def encode_line(data, code):
    """Systematic line: position 0 is the highest power, then parity, then the extension bit."""
    spec = CODES[code]
    n, k = spec["n"], spec["k"]
    g = GENERATORS[code]
    degree = n - 1 - k
    assert g.bit_length() - 1 == degree
    value = 0
    for bit in data:
        value = (value << 1) | bit
    value <<= degree
    for shift in range(value.bit_length() - 1, degree - 1, -1):
        if (value >> shift) & 1:
            value ^= g << (shift - degree)
    parity = [(value >> (degree - 1 - i)) & 1 for i in range(degree)]
    line = list(data) + parity
    line.append(sum(line) & 1)
    return line


def product_encode(user_bits, row_code, col_code):
    rows, cols = CODES[col_code], CODES[row_code]
    k_r, n_r, k_c, n_c = cols["k"], cols["n"], rows["k"], rows["n"]
    array = [[0] * n_r for _ in range(n_c)]
    for r in range(k_c):
        array[r] = encode_line(user_bits[r * k_r:(r + 1) * k_r], row_code)
    for c in range(n_r):
        column = encode_line([array[r][c] for r in range(k_c)], col_code)
        for r in range(n_c):
            array[r][c] = column[r]
    return array


def output_beats(array, stride, offset):
    n_c, n_r = len(array), len(array[0])
    beats = []
    for i in range(n_c):
        row = array[(offset + stride * i) % n_c]
        for b in range(n_r // 64):
            word = sum(bit << j for j, bit in enumerate(row[64 * b:64 * b + 64]))
            beats.append(word)
    return beats


def user_bit_count(desc):
    return CODES[desc["row"]]["k"] * CODES[desc["col"]]["k"]


def frame_stream(stream, descs):
    """Blocks seen by a receiver that follows the encoder framing rules.

    stream holds ('beat', data, user, last) and ('reset', skip_to) entries.
    Returns a list of (descriptor index, user bits, framing error)."""
    blocks = []
    next_desc = 0
    current = None

    def close(framing):
        nonlocal current
        index, bits, expected = current
        bits = bits[:expected] + [0] * (expected - len(bits))
        blocks.append((index, bits, framing))
        current = None

    position = 0
    while position < len(stream):
        entry = stream[position]
        if entry[0] == "reset":
            current = None
            next_desc = entry[1]
            position += 1
            continue
        _, data, user, last = entry
        if current is not None and user:
            close(True)
            continue
        if current is None:
            position += 1
            if not user:
                continue
            current = (next_desc, [], user_bit_count(descs[next_desc]))
            next_desc += 1
        else:
            position += 1
        index, bits, expected = current
        bits.extend((data >> j) & 1 for j in range(64))
        if len(bits) >= expected:
            close(not last)
        elif last:
            close(True)
    return blocks


def block_beats(bits):
    words = []
    for b in range(0, len(bits), 64):
        chunk = bits[b:b + 64]
        words.append(sum(bit << j for j, bit in enumerate(chunk)))
    return words


def build(seed):
    rng = random.Random(seed)
    descs = []
    stream = []
    measure = None
    tag = 0x100

    def new_desc(row, col, stride=None, offset=None):
        nonlocal tag
        desc = dict(row=row, col=col,
                    stride=stride if stride is not None else rng.randrange(1, 256, 2),
                    offset=offset if offset is not None else rng.randrange(256),
                    tag=tag)
        tag += 1
        descs.append(desc)
        return desc

    def send(desc, style="normal", extra=0):
        count = user_bit_count(desc)
        bits = [rng.getrandbits(1) for _ in range(count)]
        words = block_beats(bits)
        beats = len(words)
        if style == "short_last":
            words = words[:rng.randrange(1, beats)]
        elif style == "short_user":
            words = words[:rng.randrange(1, beats)]
        elif style == "long":
            words = words + [rng.getrandbits(64) for _ in range(extra)]
        for b, word in enumerate(words):
            user = b == 0
            if style == "normal":
                last = b == beats - 1
            elif style == "short_last":
                last = b == len(words) - 1
            elif style == "short_user":
                last = False
            else:
                last = extra > 0 and b == len(words) - 1
            stream.append(("beat", word, user, last))

    def junk(count):
        for _ in range(count):
            stream.append(("beat", rng.getrandbits(64), False, rng.random() < 0.3))

    # back-to-back (256,239)-squared blocks, first on unwritten buffers
    junk(3)
    first_measured = len(descs)
    for _ in range(3):
        send(new_desc(2, 2))
    measure = (first_measured, 3)

    # every code pair, back to back with changing modes
    pairs = [(r, c) for r in range(3) for c in range(3) if (r, c) != (2, 2)]
    rng.shuffle(pairs)
    for index, (r, c) in enumerate(pairs):
        stride = 1 if index == 0 else (255 if index == 1 else None)
        offset = 0 if index == 0 else None
        send(new_desc(r, c, stride, offset))

    # framing errors
    send(new_desc(0, 2), "short_last")
    send(new_desc(1, 0), "short_user")
    send(new_desc(0, 1), "long", extra=3)
    junk(2)
    send(new_desc(0, 0), "long", extra=0)
    send(new_desc(1, 1))
    send(new_desc(0, 0), "short_last")
    junk(4)
    send(new_desc(2, 0))

    # reset in the middle of a block, with the source still sending its tail
    cut = new_desc(1, 2)
    before = len(stream)
    send(cut)
    split = before + rng.randrange(5, 60)
    tail = [("beat", e[1], False, e[3]) for e in stream[split:]]
    del stream[split:]
    stream.append(("reset", len(descs)))
    stream.extend(tail)
    send(new_desc(0, 0))
    send(new_desc(2, 1))
    send(new_desc(0, 2), "short_user")
    send(new_desc(1, 1))
    return descs, stream, measure


def write_vectors(path, seed):
    descs, stream, measure = build(seed)
    blocks = frame_stream(stream, descs)
    by_desc = {index: (bits, framing) for index, bits, framing in blocks}
    lines = []

    def emit(kind, value):
        lines.append(f"{kind:02x}{value & ((1 << 64) - 1):016x}")

    emit(KIND_MEASURE, measure[0] | (measure[1] << 16))
    for index, desc in enumerate(descs):
        framing = by_desc.get(index, (None, False))[1]
        emit(KIND_DESC, desc["row"] | (desc["col"] << 2) | (desc["stride"] << 8) |
             (desc["offset"] << 16) | (desc["tag"] << 24) | (int(framing) << 40))
    for entry in stream:
        if entry[0] == "reset":
            emit(KIND_RESET, entry[1])
        else:
            _, data, user, last = entry
            emit(KIND_INPUT | int(user) | (int(last) << 1), data)
    for index in sorted(by_desc):
        desc = descs[index]
        bits, framing = by_desc[index]
        array = product_encode(bits, desc["row"], desc["col"])
        beats = output_beats(array, desc["stride"], desc["offset"])
        emit(KIND_BLOCK, index)
        for b, word in enumerate(beats):
            flags = (1 if b == 0 else 0) | (2 if b == len(beats) - 1 else 0)
            emit(KIND_EXPECT | flags, word)
    emit(KIND_END, 0)
    with open(path, "w") as handle:
        handle.write(f"// generated by dv/encoder/encoder_vectors.py --seed {seed}\n")
        handle.write("\n".join(lines) + "\n")
    return descs, blocks


def cross_check():
    import galois
    for code, spec in CODES.items():
        bch = galois.BCH(spec["n"] - 1, spec["k"])
        rng = random.Random(code)
        for _ in range(20):
            data = [rng.getrandbits(1) for _ in range(spec["k"])]
            expected = [int(x) for x in bch.encode(galois.GF2(data))]
            line = encode_line(data, code)
            if line[:-1] != expected or sum(line) % 2:
                raise SystemExit(f"encode_line disagrees with galois for code {code}")
    print("encode_line agrees with galois on every code")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="dv/tests/cases/encoder_blocks.hex")
    parser.add_argument("--cross-check", action="store_true")
    args = parser.parse_args()
    if args.cross_check:
        cross_check()
        return
    descs, blocks = write_vectors(args.out, args.seed)
    print(f"{len(descs)} descriptors, {len(blocks)} blocks, "
          f"{sum(1 for b in blocks if b[2])} with framing errors", file=sys.stderr)


if __name__ == "__main__":
    main()

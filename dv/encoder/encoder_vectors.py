#!/usr/bin/env python3
"""Reference product encoder and stimulus writer for the encoder testbench."""

import argparse
import math
import os
import random
import sys

# numpy gets one OpenBLAS thread, because a thread per core, the default,
# spins after import for up to a second of processor time in all
os.environ["OPENBLAS_NUM_THREADS"] = "1"

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import vx_model as model  # noqa: E402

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


def model_desc(desc):
    """Encoder descriptor in the model's terms, with the pushed stride and offset."""
    return dict(row_code=desc["row"], col_code=desc["col"], row_short=desc["row_short"],
                col_short=desc["col_short"], depth_code=desc["depth"],
                depth_short=desc["depth_short"], stride=desc["stride"], offset=desc["offset"],
                tag=desc["tag"])


def user_bit_count(desc):
    return model.user_bit_count(model_desc(desc))


def queued_fields(desc):
    """Stride and offset as the register block queues them: reduced modulo n_c',
    and for a 3D block split into a row part and a plane part."""
    n_c = CODES[desc["col"]]["n"] - 8 * desc["col_short"]
    if desc["depth"]:
        return dict(stride=desc["stride"] % n_c, offset=desc["offset"] % n_c,
                    stride_planes=desc["stride"] // n_c, offset_planes=desc["offset"] // n_c)
    return dict(stride=desc["stride"] % n_c, offset=desc["offset"] % n_c, stride_planes=0,
                offset_planes=0)


def encode_short_line(data, code, shortening):
    """Shortened line: the parent line of s leading zeros, without them."""
    return encode_line([0] * (8 * shortening) + [int(bit) for bit in data], code)[8 * shortening:]


def check_3d_codeword(codeword, user_bits, desc):
    """Every row, column and depth line of the model's codeword against this
    file's own line encoder, and the user bits in place."""
    n_d, n_c, n_r = codeword.shape
    k_d, k_c, k_r = user_bits.shape
    if not np.array_equal(codeword[:k_d, :k_c, :k_r], user_bits):
        raise SystemExit("model codeword does not hold the user bits")
    rows = codeword.reshape(n_d * n_c, n_r).tolist()
    columns = codeword.transpose(0, 2, 1).reshape(n_d * n_r, n_c).tolist()
    depth_lines = codeword.transpose(1, 2, 0).reshape(n_c * n_r, n_d).tolist()
    lines = [(line, desc["row"], desc["row_short"]) for line in rows]
    lines += [(line, desc["col"], desc["col_short"]) for line in columns]
    lines += [(line, model.DEPTH_CODES[desc["depth"]], desc["depth_short"]) for line in depth_lines]
    for line, code, shortening in lines:
        k = CODES[code]["k"] - 8 * shortening
        if encode_short_line(line[:k], code, shortening) != line:
            raise SystemExit("model codeword has a line that is not a codeword")


def expected_beats(desc, bits):
    """Output words of one block. A 2D block is encoded here, a 3D block by the
    model's 3D encoder and checked line by line."""
    if not desc["depth"]:
        array = product_encode(bits, desc["row"], desc["col"])
        return output_beats(array, desc["stride"], desc["offset"])
    mdesc = model_desc(desc)
    user_bits = np.asarray(bits, dtype=np.uint8).reshape(model.user_shape(mdesc))
    codeword = model.encode_block(user_bits, mdesc)
    check_3d_codeword(codeword, user_bits, desc)
    return [beat["tdata"] for beat in model.encoder_output_beats(codeword, mdesc)]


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
        desc = dict(row=row, col=col, row_short=0, col_short=0, depth=0, depth_short=0,
                    stride=stride if stride is not None else rng.randrange(1, 256, 2),
                    offset=offset if offset is not None else rng.randrange(256),
                    tag=tag)
        tag += 1
        descs.append(desc)
        return desc

    # shape n_r' x n_c' x n_d', a dimension of 64 being (128,120) shortened by 8
    # units, and 40, 48 and 32 being (64,57) shortened by 3, 2 and 4 units
    dimension = {64: (1, 8), 48: (0, 2), 40: (0, 3), 32: (0, 4)}

    def new_3d_desc(shape, stride=None, offset=None):
        nonlocal tag
        n_r, n_c, n_d = shape
        lines = n_c * n_d
        if stride is None:
            stride = rng.choice([s for s in range(1, 256, 2) if math.gcd(s, lines) == 1])
        desc = dict(row=dimension[n_r][0], row_short=dimension[n_r][1],
                    col=dimension[n_c][0], col_short=dimension[n_c][1],
                    depth=dimension[n_d][0] + 1, depth_short=dimension[n_d][1],
                    stride=stride, offset=offset if offset is not None else rng.randrange(256),
                    tag=tag)
        refused = model.push_refusals(model_desc(desc), decoder=False)
        assert not refused, refused
        assert model.block_shape(model_desc(desc)) == (n_d, n_c, n_r)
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

    # 3D blocks of every test shape, between 2D blocks
    send(new_3d_desc((40, 40, 40)))
    send(new_desc(1, 1))
    send(new_3d_desc((48, 40, 32), stride=253, offset=255))
    send(new_3d_desc((32, 32, 64), stride=1, offset=0))
    send(new_desc(0, 2))
    send(new_3d_desc((64, 32, 32), stride=255, offset=255))

    # 3D blocks on buffers that (256,239)-squared blocks of random data left
    # full, so that the parity planes of the last plane step read stale bits
    send(new_desc(2, 2))
    send(new_desc(2, 2))
    send(new_3d_desc((40, 40, 40), stride=247))
    send(new_3d_desc((48, 40, 32), offset=0))

    # framing errors on 3D blocks
    send(new_3d_desc((40, 40, 40)), "short_last")
    send(new_3d_desc((64, 32, 32)), "long", extra=2)
    send(new_desc(1, 0))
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
        queued = queued_fields(desc)
        emit(KIND_DESC, desc["row"] | (desc["col"] << 2) | (queued["stride"] << 8) |
             (queued["offset"] << 16) | (desc["tag"] << 24) | (int(framing) << 40) |
             (desc["depth"] << 41) | (desc["row_short"] << 43) | (desc["col_short"] << 48) |
             (desc["depth_short"] << 53) | (queued["stride_planes"] << 58) |
             (queued["offset_planes"] << 61))
    for entry in stream:
        if entry[0] == "reset":
            emit(KIND_RESET, entry[1])
        else:
            _, data, user, last = entry
            emit(KIND_INPUT | int(user) | (int(last) << 1), data)
    for index in sorted(by_desc):
        desc = descs[index]
        bits, framing = by_desc[index]
        beats = expected_beats(desc, bits)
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

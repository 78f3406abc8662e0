#!/usr/bin/env python3
import argparse
import os
import sys
import zlib
from pathlib import Path

# numpy gets one OpenBLAS thread, because a thread per core, the default,
# spins after import for up to a second of processor time in all
os.environ["OPENBLAS_NUM_THREADS"] = "1"

import numpy as np  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import vx_model as model  # noqa: E402

WORD_BITS = 104
KIND_SHIFT = 96
KIND_LINE = 0x01
KIND_IN = 0x02
KIND_OUT = 0x03
KIND_REPORT = 0x04
KIND_RESET = 0x05
KIND_ENABLE = 0x0E
KIND_END = 0xFF

LLR_BITS = 6
COUNT_BITS = 24
ENGINE_OUT_DELAY = 5
LLR_MAX = model.LLR_MAX
TAIL = model.ENGINE_STAGE_TAIL
LANES = model.LANES
AMPLITUDE = 8


def slot_cycles(code, p, shortening=0):
    return max(model.line_n(code, shortening) // LANES, 1 << p)


def engine_latency(slot):
    return 3 * (slot + TAIL) + ENGINE_OUT_DELAY


def stage_windows(code, p, shortening=0):
    # W_A to W_D of the engine enable count rule
    beats = model.line_n(code, shortening) // LANES
    patterns = 1 << p
    return [beats + 5, patterns + 11, max(patterns + 2, beats + 1), beats + 5]


# line settings and soft values


def line(
    code,
    p,
    R,
    E,
    rng,
    first_half=None,
    skip_en=None,
    skip_threshold=None,
    alpha=None,
    beta=None,
    stale_ext=False,
    shortening=0,
):
    if first_half is None:
        first_half = bool(rng.integers(0, 4) == 0)
    # the array returns zero extrinsics in half-iteration 0
    if first_half and not stale_ext:
        E = np.zeros_like(R)
    return {
        "code": code,
        "p": p,
        "skip_en": bool(rng.integers(0, 2)) if skip_en is None else bool(skip_en),
        "skip_threshold": int(rng.integers(0, 16)) if skip_threshold is None else int(skip_threshold),
        "alpha": int(rng.integers(0, 16)) if alpha is None else int(alpha),
        "beta": int(rng.integers(0, 16)) if beta is None else int(beta),
        "first_half": bool(first_half),
        "shortening": int(shortening),
        "R": np.asarray(R, dtype=np.int64),
        "E": np.asarray(E, dtype=np.int64),
    }


def codeword(rng, code, shortening=0):
    k = model.line_k(code, shortening)
    return model.encode_line(rng.integers(0, 2, k), code, shortening).astype(np.int64)


def channel(rng, bits, sigma):
    soft = AMPLITUDE * (1 - 2 * bits) + rng.normal(0.0, sigma * AMPLITUDE, bits.size)
    return np.clip(np.rint(soft), -LLR_MAX, LLR_MAX).astype(np.int64)


def extrinsic(rng, bits):
    n = bits.size
    mode = rng.integers(0, 4)
    if mode == 0:
        return np.zeros(n, dtype=np.int64)
    if mode == 1:
        return rng.integers(-LLR_MAX, LLR_MAX + 1, n)
    if mode == 2:
        return rng.integers(-4, 5, n)
    # mostly agreeing with the codeword, as after a good half-iteration
    value = (1 - 2 * bits) * rng.integers(0, 16, n) + rng.integers(-6, 7, n)
    return np.clip(value, -LLR_MAX, LLR_MAX)


def noisy_line(rng, code, p, sigma, shortening=0, **settings):
    bits = codeword(rng, code, shortening)
    return line(code, p, channel(rng, bits, sigma), extrinsic(rng, bits), rng, shortening=shortening, **settings)


# cases


def case_random(rng, code, p, count):
    sigmas = (0.0, 0.3, 0.45, 0.6, 0.8, 1.1)
    lines = []
    for i in range(count):
        if i % 7 == 6:
            n = model.CODES[code].n
            R = rng.integers(-LLR_MAX, LLR_MAX + 1, n)
            lines.append(line(code, p, R, rng.integers(-LLR_MAX, LLR_MAX + 1, n), rng))
        else:
            lines.append(noisy_line(rng, code, p, sigmas[rng.integers(0, len(sigmas))]))
    return lines


def case_extension_error(rng):
    lines = []
    for code in (0, 1, 2):
        n = model.CODES[code].n
        for p in (3, 4, 5):
            for _ in range(3):
                bits = codeword(rng, code)
                magnitude = rng.integers(12, LLR_MAX + 1, n)
                weak = rng.choice(n - 1, size=6, replace=False)
                magnitude[weak] = rng.integers(1, 9, 6)
                magnitude[n - 1] = rng.integers(10, 21)
                R = (1 - 2 * bits) * magnitude
                R[n - 1] = -R[n - 1]
                lines.append(line(code, p, R, np.zeros(n), rng, first_half=True, skip_en=True))
    return lines


def case_all_31(rng):
    lines = []
    for code in (0, 1, 2):
        n = model.CODES[code].n
        for p in (3, 4, 5):
            # random signs
            R = LLR_MAX * (1 - 2 * rng.integers(0, 2, n))
            lines.append(line(code, p, R, np.zeros(n), rng, first_half=True))
            # codewords with a few sign errors
            for errors in (0, 1, 2, 3):
                bits = codeword(rng, code)
                R = LLR_MAX * (1 - 2 * bits)
                R[rng.choice(n, size=errors, replace=False)] *= -1
                lines.append(line(code, p, R, np.zeros(n), rng, first_half=True, skip_en=False))
            # extrinsic that saturates R' at the same magnitude
            bits = codeword(rng, code)
            R = (1 - 2 * bits) * rng.integers(1, LLR_MAX + 1, n)
            E = (1 - 2 * bits) * LLR_MAX
            flip = rng.choice(n, size=2, replace=False)
            R[flip] *= -1
            E[flip] *= -1
            lines.append(line(code, p, R, E, rng, first_half=False))
    return lines


def pattern_corrections(result_bits, hard, least, p, n):

    corrections = []
    for index in range(result_bits.shape[0]):
        flips = {int(least[k]) for k in range(p) if (index >> k) & 1}
        changed = set(np.nonzero(result_bits[index] != hard)[0].tolist())
        corrections.append((changed ^ flips) - {n - 1})
    return corrections


def case_same_correction(rng):
    lines = []
    for code in (0, 1, 2):
        n = model.CODES[code].n
        for p in (3, 4, 5):
            found = 0
            for _ in range(400):
                bits = codeword(rng, code)
                R = channel(rng, bits, 0.15)
                position = rng.integers(0, n - 1)
                R[position] = -R[position]
                # the extension position as one of the least reliable makes
                # pattern pairs that differ only in its flip
                if rng.integers(0, 2):
                    R[n - 1] = rng.integers(-1, 2)
                    low = rng.choice(n - 1, size=p - 1, replace=False)
                    R[low] = (1 - 2 * bits[low]) * rng.integers(1, 4, p - 1)
                else:
                    low = rng.choice(n - 1, size=p, replace=False)
                    R[low] = (1 - 2 * bits[low]) * rng.integers(0, 4, p)
                candidate = line(code, p, R, np.zeros(n), rng, first_half=True, skip_en=False)
                batch = model.decode_lines(R[None, :], np.zeros((1, n)), code, p, first_half=True)
                corrections = pattern_corrections(
                    batch.pattern_bits[0], batch.hard[0], batch.least_reliable[0], p, n
                )
                valid = batch.pattern_valid[0]
                shared = sum(
                    1
                    for i in range((1 << p) - 1)
                    if valid[i] and valid[i + 1] and corrections[i] & corrections[i + 1]
                )
                if shared:
                    lines.append(candidate)
                    found += 1
                if found == 3:
                    break
            assert found == 3, "no line with shared corrections"
    return lines


def case_equal_reliabilities(rng, shortenings=None, ps=(3, 4, 5)):
    lines = []
    for code in (0, 1, 2):
        for shortening in (0,) if shortenings is None else shortenings[code]:
            lines.extend(equal_reliability_lines(rng, code, shortening, ps))
    return lines


def equal_reliability_lines(rng, code, shortening, ps):
    lines = []
    n = model.line_n(code, shortening)
    for p in ps:
        for mode in range(4):
            bits = codeword(rng, code, shortening)
            if mode == 0:
                magnitude = np.full(n, rng.integers(1, 8))
            elif mode == 1:
                magnitude = rng.integers(2, 4, n)
            elif mode == 2:
                magnitude = rng.integers(10, 30, n)
                magnitude[rng.choice(n, size=8, replace=False)] = 1
            else:
                magnitude = rng.integers(10, 30, n)
                magnitude[rng.choice(n, size=4, replace=False)] = 2
                magnitude[rng.choice(n, size=4, replace=False)] = 3
            R = (1 - 2 * bits) * magnitude
            errors = rng.choice(n, size=rng.integers(1, 4), replace=False)
            R[errors] *= -1
            lines.append(line(code, p, R, np.zeros(n), rng, first_half=True, skip_en=False, shortening=shortening))
    return lines


def syndrome_vector(code, position):
    if code.t == 1:
        return int(code.element[position])
    return int(code.element[position]) | (int(code.element_cubed[position]) << 8)


def preimage(code, target, excluded):
    # hard error positions whose (S1, S3) is target, by elimination over GF(2)
    basis = {}
    for position in range(code.n - 1):
        if position in excluded:
            continue
        vector = syndrome_vector(code, position)
        mask = 1 << position
        for bit in sorted(basis, reverse=True):
            if (vector >> bit) & 1:
                vector ^= basis[bit][0]
                mask ^= basis[bit][1]
        if vector:
            basis[vector.bit_length() - 1] = (vector, mask)
    mask = 0
    for bit in sorted(basis, reverse=True):
        if (target >> bit) & 1:
            target ^= basis[bit][0]
            mask ^= basis[bit][1]
    assert target == 0
    return [j for j in range(code.n - 1) if (mask >> j) & 1]


def failing_lines(rng, code_id, shortening, p, tries, wanted):
    # Every pattern fails. The extension position among the least reliable
    # halves the distinct pattern syndromes that all have to fail.
    parent = model.CODES[code_id]
    code = parent.shortened(shortening) if shortening else parent
    n = code.n
    bases = np.arange(1 << 16) if code.t == 2 else np.arange(1 << code.m)
    patterns = np.arange(1 << p)
    lines = []
    for _ in range(tries):
        low = list(rng.choice(n - 1, size=p - 1, replace=False)) + [n - 1]
        s1 = np.repeat((bases & 0xFF)[:, None], patterns.size, axis=1)
        s3 = np.repeat((bases >> 8)[:, None], patterns.size, axis=1)
        for k, position in enumerate(low[:-1]):
            flip = ((patterns >> k) & 1).astype(bool)
            s1 = s1 ^ np.where(flip, int(code.element[position]), 0)[None, :]
            s3 = s3 ^ np.where(flip, int(code.element_cubed[position]), 0)[None, :]
        ok, _, _ = model.solve(s1, s3, code)
        failing = np.nonzero(~ok.any(axis=1))[0]
        if failing.size == 0:
            continue
        base = int(failing[rng.integers(0, failing.size)])
        errors = preimage(code, base, set(low))
        bits = codeword(rng, code_id, shortening)
        R = (1 - 2 * bits) * rng.integers(8, LLR_MAX + 1, n)
        R[errors] *= -1
        for k, position in enumerate(low):
            R[position] = (1 - 2 * bits[position]) * (k + 1)
        R[n - 1] = 0
        entry = line(code_id, p, R, np.zeros(n), rng, first_half=True, skip_en=False, shortening=shortening)
        result = model.decode_line(R, np.zeros(n), entry)
        assert result.decision_index is None
        lines.append(entry)
        if len(lines) == wanted:
            break
    return lines


def case_beta_fallback(rng):
    lines = []
    for p in (3, 4, 5):
        found = failing_lines(rng, 2, 0, p, tries=64, wanted=4 if p < 5 else 2)
        assert found, "no line without a valid candidate for p={}".format(p)
        lines += found
    return lines


def case_erased(rng):
    lines = []
    for code in (0, 1, 2):
        n = model.CODES[code].n
        for p in (3, 4, 5):
            zero = np.zeros(n, dtype=np.int64)
            lines.append(line(code, p, zero, zero, rng, first_half=True, skip_en=False))
            lines.append(line(code, p, zero, zero, rng, first_half=False, skip_en=True, skip_threshold=0))
            lines.append(line(code, p, zero, rng.integers(-LLR_MAX, LLR_MAX + 1, n), rng, first_half=False))
    return lines


def case_skip_mix(rng):
    lines = []
    for code in (0, 1, 2):
        n = model.CODES[code].n
        for p in (3, 4, 5):
            threshold = int(rng.integers(3, 10))
            run_kind = True
            for _ in range(8):
                run_kind = not run_kind
                for _ in range(rng.integers(1, 5)):
                    bits = codeword(rng, code)
                    if run_kind:
                        R = (1 - 2 * bits) * rng.integers(threshold, LLR_MAX + 1, n)
                        skip_en = rng.integers(0, 5) != 0
                    else:
                        R = channel(rng, bits, 0.6)
                        skip_en = True
                    lines.append(
                        line(code, p, R, np.zeros(n), rng, first_half=True, skip_en=skip_en, skip_threshold=threshold)
                    )
    return lines


def case_reduced_p(rng):
    lines = []
    for code, high, low in ((0, 5, 3), (0, 4, 3), (1, 5, 3), (2, 5, 3), (1, 4, 3)):
        for p in (high, low):
            for _ in range(8):
                lines.append(noisy_line(rng, code, p, 0.5))
    return lines


def case_mixed_codes(rng):
    lines = []
    for settings in (((0, 5), (1, 5), (2, 3), (2, 4), (2, 5)), ((0, 4), (1, 3), (1, 4))):
        for _ in range(32):
            code, p = settings[rng.integers(0, len(settings))]
            lines.append(noisy_line(rng, code, p, (0.3, 0.6, 0.9)[rng.integers(0, 3)]))
    return lines


def case_wrong_sign(rng):
    lines = []
    for code in (0, 1, 2):
        n = model.CODES[code].n
        for p in (3, 4, 5):
            for mode in range(3):
                bits = codeword(rng, code)
                sign = 1 - 2 * bits
                R = sign * LLR_MAX
                E = sign * rng.integers(0, LLR_MAX + 1, n)
                wrong = rng.choice(n, size=rng.integers(1, 5), replace=False)
                R[wrong] = -R[wrong]
                if mode == 0:
                    E[wrong] = -R[wrong]
                elif mode == 1:
                    E[wrong] = R[wrong]
                else:
                    E = -R
                lines.append(line(code, p, R, E, rng, first_half=False))
    return lines


def case_first_half(rng):
    lines = []
    for code in (0, 1, 2):
        n = model.CODES[code].n
        for p in (3, 4, 5):
            for _ in range(3):
                bits = codeword(rng, code)
                R = channel(rng, bits, 0.6)
                E = rng.integers(-LLR_MAX, LLR_MAX + 1, n)
                lines.append(line(code, p, R, E, rng, first_half=True, stale_ext=True))
    return lines


def case_reset(rng, earliest, latest):
    lines = [noisy_line(rng, 1, 4, 0.5) for _ in range(12)]
    lines.append({"reset": (int(rng.integers(earliest, latest)), int(rng.integers(1, 4)))})
    lines.extend(noisy_line(rng, 1, 4, 0.5) for _ in range(12))
    lines.extend(noisy_line(rng, 0, 3, 0.5) for _ in range(6))
    return lines


# shortened lines

# one unit, an odd number of words and the maximum of each parent code
SHORTENINGS = {0: (1, 3, 4), 1: (1, 5, 8), 2: (1, 7, 16)}


def case_short_random(rng, code, p, count):
    sigmas = (0.0, 0.3, 0.45, 0.6, 0.8)
    lines = []
    for shortening in SHORTENINGS[code]:
        n = model.line_n(code, shortening)
        for i in range(count):
            if i % 7 == 6:
                R = rng.integers(-LLR_MAX, LLR_MAX + 1, n)
                E = rng.integers(-LLR_MAX, LLR_MAX + 1, n)
                lines.append(line(code, p, R, E, rng, shortening=shortening))
            else:
                sigma = sigmas[rng.integers(0, len(sigmas))]
                lines.append(noisy_line(rng, code, p, sigma, shortening=shortening))
    return lines


def dropped_locator_line(rng, code, shortening, p, weak_errors):
    # pattern 0 names a dropped position, which the parent code would have corrected
    short = model.CODES[code].shortened(shortening)
    n = short.n
    for _ in range(4000):
        bits = codeword(rng, code, shortening)
        errors = rng.choice(n - 1, size=short.t + 1, replace=False)
        hard = bits.copy()
        hard[errors] ^= 1
        s1, s3, _ = model.syndromes(hard, short)
        parent_ok, _, _ = model.solve(s1, s3, short.parent)
        short_ok, _, _ = model.solve(s1, s3, short)
        if not parent_ok or short_ok:
            continue
        R = (1 - 2 * hard) * rng.integers(10, LLR_MAX + 1, n)
        if weak_errors:
            R[errors] = (1 - 2 * hard[errors]) * rng.integers(1, 4, errors.size)
        else:
            weak = rng.choice(np.setdiff1d(np.arange(n), errors), size=p, replace=False)
            R[weak] = (1 - 2 * hard[weak]) * rng.integers(1, 4, p)
        entry = line(code, p, R, np.zeros(n), rng, first_half=True, skip_en=False, shortening=shortening)
        result = model.decode_line(R, np.zeros(n), entry)
        assert not result.candidates[0].valid
        return entry
    raise AssertionError("no dropped locator for code {} shortening {}".format(code, shortening))


def case_short_dropped_locator(rng):
    lines = []
    for code, shortenings in SHORTENINGS.items():
        for shortening in shortenings:
            for p in (3, 5):
                for weak_errors in (True, False):
                    lines.append(dropped_locator_line(rng, code, shortening, p, weak_errors))
    return lines


def case_short_beta(rng):
    lines = []
    for code_id, shortenings in SHORTENINGS.items():
        found = 0
        for shortening in shortenings:
            for p in (3, 4, 5):
                code_lines = failing_lines(rng, code_id, shortening, p, tries=48, wanted=2)
                found += len(code_lines)
                lines += code_lines
        assert found > 0, "no shortened line of code {} without a valid candidate".format(code_id)
    return lines


def case_short_mixed(rng):
    lines = []
    # equal S of 32, so the lines run back to back
    for settings in (
        ((2, 5, 0), (2, 5, 1), (2, 5, 7), (2, 5, 16), (1, 5, 1), (1, 5, 8), (0, 5, 3), (0, 5, 0)),
        ((2, 3, 16), (1, 3, 0), (1, 3, 1), (1, 3, 5), (0, 3, 1), (2, 3, 1), (2, 4, 7)),
    ):
        for _ in range(32):
            code, p, shortening = settings[rng.integers(0, len(settings))]
            sigma = (0.3, 0.6, 0.9)[rng.integers(0, 3)]
            lines.append(noisy_line(rng, code, p, sigma, shortening=shortening))
    return lines


CASES = {}
for _code, _n in ((0, 64), (1, 128), (2, 256)):
    for _p in (3, 4, 5):
        CASES["random_n{}_p{}".format(_n, _p)] = (
            lambda rng, code=_code, p=_p: case_random(rng, code, p, (256, 192, 128)[code])
        )
CASES.update(
    {
        "extension_error": case_extension_error,
        "all_31": case_all_31,
        "same_correction": case_same_correction,
        "equal_reliabilities": case_equal_reliabilities,
        "beta_fallback": case_beta_fallback,
        "erased": case_erased,
        "skip_mix": case_skip_mix,
        "reduced_p": case_reduced_p,
        "mixed_codes": case_mixed_codes,
        "wrong_sign": case_wrong_sign,
        "first_half": case_first_half,
        "reset_intake": lambda rng: case_reset(rng, 1, 16),
        "reset": lambda rng: case_reset(rng, 20, 60),
        "reset_output": lambda rng: case_reset(rng, engine_latency(16), engine_latency(16) + 17),
        "short_dropped_locator": case_short_dropped_locator,
        "short_beta": case_short_beta,
        "short_equal_reliabilities": lambda rng: case_equal_reliabilities(rng, SHORTENINGS, (3, 5)),
        "short_mixed": case_short_mixed,
    }
)
for _code, _n in ((0, 64), (1, 128), (2, 256)):
    for _p in (3, 5):
        CASES["short_random_n{}_p{}".format(_n, _p)] = lambda rng, code=_code, p=_p: case_short_random(rng, code, p, 16)


# packing


def pack_cfg(entry):
    value = entry["shortening"]
    value = (value << 2) | entry["code"]
    value = (value << 3) | entry["p"]
    value = (value << 1) | int(entry["skip_en"])
    value = (value << 5) | entry["skip_threshold"]
    value = (value << 4) | entry["alpha"]
    value = (value << 4) | entry["beta"]
    value = (value << 1) | int(entry["first_half"])
    return value


def pack_lanes(values, bits):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << bits) - 1)) << (bits * lane)
    return word


def pack_report(result):
    value = int(result.codeword)
    value = (value << 1) | int(result.skip_eligible)
    value = (value << 1) | int(result.skipped)
    return (value << 9) | result.diff_count


def record(kind, payload):
    assert payload < (1 << KIND_SHIFT)
    return (kind << KIND_SHIFT) | payload


def uses_stage(entry, stage):
    return stage in (0, 3) or not entry["skipped"]


def window_union(segment):
    # cycles covered by the stage windows of lines started back to back
    slot = segment[0]["slot"]
    covered = [set() for _ in range(4)]
    for i, entry in enumerate(segment):
        for stage, window in enumerate(stage_windows(entry["code"], entry["p"], entry["shortening"])):
            if uses_stage(entry, stage):
                covered[stage].update(range(i * slot, i * slot + window))
    return [len(stage_cycles) for stage_cycles in covered]


def closed_form(segment):
    # the sum over gaps of the engine enable count rule
    slot = segment[0]["slot"]
    counts = []
    first = segment[0]
    for stage, window in enumerate(stage_windows(first["code"], first["p"], first["shortening"])):
        slots = [i for i, entry in enumerate(segment) if uses_stage(entry, stage)]
        counts.append(
            window + sum(min((after - before) * slot, window) for before, after in zip(slots, slots[1:]))
            if slots
            else 0
        )
    return counts


def add_segment(enables, segment):
    union = window_union(segment)
    code = segment[0]["code"]
    p = segment[0]["p"]
    shortening = segment[0]["shortening"]
    if all(entry["code"] == code and entry["p"] == p and entry["shortening"] == shortening for entry in segment):
        formula = closed_form(segment)
        assert formula == union, "closed form {} against window union {}".format(formula, union)
        n = model.line_n(code, shortening)
        windows = list(model.stage_windows(n, p))
        assert windows == stage_windows(code, p, shortening), "model windows {} against {}".format(
            windows, stage_windows(code, p, shortening)
        )
        # every engine of a half-iteration taking these lines
        skipped = np.array([entry["skipped"] for entry in segment])
        model_total = model.half_enable_cycles(
            model.NUM_ENGINES * len(segment), n, p, np.repeat(skipped, model.NUM_ENGINES)
        )
        assert model_total == model.NUM_ENGINES * sum(union), "model enable count {} against {}".format(
            model_total, model.NUM_ENGINES * sum(union)
        )
    return [x + y for x, y in zip(enables, union)]


def build(entries, rng):
    words = []
    enables = [0, 0, 0, 0]
    segment = []
    previous = None
    lines = 0
    beats = 0
    for entry in entries:
        if "reset" in entry:
            offset, length = entry["reset"]
            words.append(record(KIND_RESET, (length << 16) | offset))
            # only lines after the reset count
            enables = [0, 0, 0, 0]
            segment = []
            previous = None
            continue
        code = entry["code"]
        n = model.line_n(code, entry["shortening"])
        assert entry["R"].size == n and entry["E"].size == n
        slot = slot_cycles(code, entry["p"], entry["shortening"])
        result = model.decode_line(entry["R"], entry["E"], entry)
        if previous is None:
            delta = 0
        elif slot == previous["slot"]:
            delta = slot
        else:
            report = engine_latency(previous["slot"]) + previous["beats"]
            delta = report + int(rng.integers(0, 4))
        if previous is not None and delta != slot:
            enables = add_segment(enables, segment)
            segment = []
        info = {
            "code": code,
            "p": entry["p"],
            "shortening": entry["shortening"],
            "slot": slot,
            "beats": n // LANES,
            "skipped": bool(result.skipped),
        }
        segment.append(info)
        previous = info
        words.append(record(KIND_LINE, (pack_cfg(entry) << 16) | delta))
        R = entry["R"]
        E = entry["E"]
        for b in range(n // LANES):
            lanes = slice(LANES * b, LANES * (b + 1))
            llr = pack_lanes(R[lanes], LLR_BITS)
            ext = pack_lanes(E[lanes], LLR_BITS)
            words.append(record(KIND_IN, (llr << (LANES * LLR_BITS)) | ext))
        for b in range(n // LANES):
            lanes = slice(LANES * b, LANES * (b + 1))
            decision = pack_lanes(result.decision[lanes], 1)
            ext = pack_lanes(result.ext[lanes], LLR_BITS)
            words.append(record(KIND_OUT, (decision << (LANES * LLR_BITS)) | ext))
        words.append(record(KIND_REPORT, pack_report(result)))
        lines += 1
        beats += n // LANES
    if segment:
        enables = add_segment(enables, segment)
    payload = 0
    for stage, count in enumerate(enables):
        assert count < (1 << COUNT_BITS)
        payload |= count << (COUNT_BITS * stage)
    words.append(record(KIND_ENABLE, payload))
    words.append(record(KIND_END, 0))
    return words, lines, beats


def case_seed(name):
    return zlib.crc32(name.encode()) & 0xFFFF


def main():
    parser = argparse.ArgumentParser(description="Write the engine vectors of one case.")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=None, help="default: fixed for each case")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    seed = case_seed(args.case) if args.seed is None else args.seed
    rng = np.random.default_rng(seed)
    entries = CASES[args.case](rng)
    words, lines, beats = build(entries, rng)
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    first_line = "written by dv/engine/write_engine_vectors.py --case {} --seed {}".format(args.case, seed)
    model.write_memh(args.out, words, WORD_BITS, first_line)
    print("{}: {} lines, {} beats, seed {}".format(args.case, lines, beats, seed))


if __name__ == "__main__":
    main()

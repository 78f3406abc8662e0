import os
import sys
import unittest

# galois evaluates polynomials in parallel numba loops, and OpenBLAS starts a
# thread per core. On the small arrays of these tests the idle threads spin
# for several times the processor time of the work itself, so both run on one
# thread. galois compiles its functions for each field on first use, which
# takes longer than running them here, so they are compiled unoptimized.
os.environ["NUMBA_NUM_THREADS"] = "1"
os.environ["NUMBA_OPT"] = "0"
os.environ["OPENBLAS_NUM_THREADS"] = "1"

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import chase_float  # noqa: E402
import vx_model as model  # noqa: E402

try:
    import galois
except ImportError:
    galois = None

GALOIS_LENGTHS = {0: (63, 57), 1: (127, 120), 2: (255, 239)}
_bch_cache = {}

# none, one unit, an odd number of words and the maximum for each parent code
SHORTENINGS = {0: (0, 1, 3, 4), 1: (0, 1, 5, 8), 2: (0, 1, 7, 16)}


def bch_of(code):
    if code not in _bch_cache:
        c = model.CODES[code]
        field = galois.GF(2**c.m, irreducible_poly=c.poly)
        n, k = GALOIS_LENGTHS[code]
        _bch_cache[code] = (field, galois.BCH(n, k, extension_field=field, alpha=field(2)))
    return _bch_cache[code]


def clamp(value):
    return max(-31, min(31, value))


def reference_line(R, E, code, p, skip_en, skip_threshold, alpha, beta, first_half, shortening=0):
    """Chase-II line decoding written directly from the rules, with galois
    as the algebraic decoder. galois takes a shortened word by its length."""
    _, bch = bch_of(code)
    n = model.CODES[code].n - 8 * shortening
    soft = [clamp(int(R[j]) + (0 if first_half else int(E[j]))) for j in range(n)]
    y = [1 if s < 0 else 0 for s in soft]
    r = [abs(s) for s in soft]
    order = sorted(range(n), key=lambda j: (r[j], j))[: model.MAX_LRP]

    hard_ok = not bch.detect(galois.GF2(y[: n - 1])) and sum(y) % 2 == 0
    eligible = hard_ok and r[order[0]] >= skip_threshold
    sign = [1 - 2 * bit for bit in y]
    if eligible and skip_en:
        return dict(decision=y, ext=[2 * beta * s for s in sign], codeword=True, eligible=True, skipped=True, index=None, metrics=None)

    patterns = []
    for i in range(1 << p):
        z = list(y)
        for k in range(p):
            if (i >> k) & 1:
                z[order[k]] ^= 1
        patterns.append(z[: n - 1])
    decoded, errors = bch.decode(galois.GF2(patterns), output="codeword", errors=True)
    decoded = np.asarray(decoded).tolist()
    candidates = []
    for i in range(1 << p):
        if errors[i] < 0:
            candidates.append(None)
            continue
        x = decoded[i]
        x.append(sum(x) % 2)
        metric = sum(r[j] for j in range(n) if x[j] != y[j])
        candidates.append((x, metric))

    valid = [(i, c) for i, c in enumerate(candidates) if c is not None]
    if not valid:
        return dict(decision=y, ext=[2 * beta * s for s in sign], codeword=False, eligible=eligible, skipped=False, index=None, metrics=[None] * len(candidates))
    best_index, (best, best_metric) = min(valid, key=lambda item: (item[1][1], item[0]))
    d = [1 - 2 * bit for bit in best]
    ext = []
    competitors = []
    for j in range(n):
        others = [c[1] for _, c in valid if c[0][j] != best[j]]
        if others:
            mc = min(others)
            v = (mc - best_metric) * d[j] - soft[j]
            ext.append(clamp((alpha * v + 8) // 16))
            competitors.append(mc)
        else:
            ext.append(2 * beta * d[j])
            competitors.append(None)
    return dict(
        decision=best,
        ext=ext,
        codeword=True,
        eligible=eligible,
        skipped=False,
        index=best_index,
        metric=best_metric,
        competitors=competitors,
        metrics=[c[1] if c is not None else None for c in candidates],
    )


def codeword_soft(bits, magnitude=20):
    return np.where(np.asarray(bits) == 1, -magnitude, magnitude).astype(np.int64)


def line_cfg(code, p=4, skip_en=0, skip_threshold=0, alpha=8, beta=3, first_half=1, shortening=0):
    return dict(code=code, p=p, skip_en=skip_en, skip_threshold=skip_threshold, alpha=alpha, beta=beta, first_half=first_half, shortening=shortening)


def block_desc(code, **fields):
    desc = dict(model.DEFAULT_DESCRIPTOR)
    desc.update(
        row_code=code,
        col_code=code,
        max_half_iters=8,
        p=4,
        reduced_p=3,
        early_term_en=1,
        skip_en=1,
        reduce_en=1,
        reduce_threshold=8,
        skip_threshold=16,
        alpha_table=[2, 3, 5, 7, 9, 11, 13, 15],
        beta_table=[0, 1, 1, 2, 2, 3, 3, 3],
        tag=0x5A5A,
    )
    desc.update(fields)
    return desc


def random_codeword_block(code, rng, row_code=None, row_short=0, col_short=0):
    row_code = code if row_code is None else row_code
    enc = dict(row_code=row_code, col_code=code, stride=1, offset=0, row_short=row_short, col_short=col_short)
    user = rng.integers(0, 2, (model.line_k(code, col_short), model.line_k(row_code, row_short)))
    return user, model.encode_block(user, enc)


def shortened_errors(rng, n, count, lines):
    """lines rows of n zeros with count ones each, below the extension bit."""
    errors = np.zeros((lines, n), dtype=np.uint8)
    for row in range(lines):
        errors[row, rng.choice(n - 1, count, replace=False)] = 1
    return errors


@unittest.skipIf(galois is None, "galois is required")
class GaloisChecks(unittest.TestCase):
    def test_field_tables(self):
        for code, c in model.CODES.items():
            field, _ = bch_of(code)
            alpha = field(2)
            for j in range(0, c.n - 1, 7):
                self.assertEqual(int(alpha ** (c.n - 2 - j)), int(c.element[j]))
                self.assertEqual(int(alpha ** (3 * (c.n - 2 - j))), int(c.element_cubed[j]))

    def test_encoding(self):
        rng = np.random.default_rng(1)
        for code in model.CODES:
            _, bch = bch_of(code)
            c = model.CODES[code]
            data = rng.integers(0, 2, (40, c.k))
            ours = model.encode_lines(data, code)
            theirs = np.array(bch.encode(galois.GF2(data)), dtype=np.uint8)
            self.assertTrue(np.array_equal(ours[:, : c.n - 1], theirs), code)
            self.assertTrue(np.all(ours.sum(axis=1) % 2 == 0), code)
            self.assertTrue(np.array_equal(model.encode_line(data[0], code), ours[0]))

    def test_generator(self):
        for code in model.CODES:
            _, bch = bch_of(code)
            coefficients = [int(v) for v in bch.generator_poly.coeffs]
            self.assertEqual(coefficients, model.CODES[code].generator[::-1])

    def test_syndromes(self):
        rng = np.random.default_rng(2)
        for code in model.CODES:
            field, _ = bch_of(code)
            c = model.CODES[code]
            alpha = field(2)
            for _ in range(30):
                bits = rng.integers(0, 2, c.n)
                poly = galois.Poly(field(bits[: c.n - 1]))
                s1, s3, parity = model.syndromes(bits, code)
                self.assertEqual(s1, int(poly(alpha)))
                if c.t == 2:
                    self.assertEqual(s3, int(poly(alpha**3)))
                else:
                    self.assertEqual(s3, 0)
                self.assertEqual(parity, int(bits.sum() % 2))

    def test_hard_decoding(self):
        rng = np.random.default_rng(3)
        for code in model.CODES:
            _, bch = bch_of(code)
            c = model.CODES[code]
            for errors in range(c.t + 2):
                data = rng.integers(0, 2, (60, c.k))
                words = model.encode_lines(data, code)
                received = words.copy()
                for row in range(received.shape[0]):
                    received[row, rng.choice(c.n - 1, errors, replace=False)] ^= 1
                ours, ok = model.hard_decode_lines(received, code)
                theirs, count = bch.decode(galois.GF2(received[:, : c.n - 1]), output="codeword", errors=True)
                theirs = np.array(theirs, dtype=np.uint8)
                self.assertTrue(np.array_equal(ok, np.asarray(count) >= 0), (code, errors))
                self.assertTrue(np.array_equal(ours[ok, : c.n - 1], theirs[ok]), (code, errors))
                if errors <= c.t:
                    self.assertTrue(np.array_equal(ours, words), (code, errors))

    def test_shortened_encoding(self):
        rng = np.random.default_rng(30)
        field_checked = 0
        for code, shortenings in SHORTENINGS.items():
            field, bch = bch_of(code)
            c = model.CODES[code]
            for shortening in shortenings:
                short = c.shortened(shortening)
                self.assertEqual((short.n, short.k, short.d), (c.n - 8 * shortening, c.k - 8 * shortening, c.d))
                data = rng.integers(0, 2, (40, short.k))
                ours = model.encode_lines(data, code, shortening)
                theirs = np.array(bch.encode(galois.GF2(data)), dtype=np.uint8)
                self.assertEqual(theirs.shape[1], short.n - 1)
                self.assertTrue(np.array_equal(ours[:, : short.n - 1], theirs), (code, shortening))
                self.assertTrue(np.all(ours.sum(axis=1) % 2 == 0), (code, shortening))
                self.assertTrue(model.is_codeword_lines(ours, code, shortening).all())

                # X(j) = alpha^(n'-2-j) and syndromes against the polynomial
                alpha = field(2)
                for j in range(0, short.n - 1, 5):
                    self.assertEqual(int(short.element[j]), int(alpha ** (short.n - 2 - j)))
                    field_checked += 1
                bits = rng.integers(0, 2, short.n)
                poly = galois.Poly(field(bits[: short.n - 1]))
                s1, s3, _ = model.syndromes(bits, code, shortening)
                self.assertEqual(s1, int(poly(alpha)))
                self.assertEqual(s3, int(poly(alpha**3)) if c.t == 2 else 0)
        self.assertGreater(field_checked, 0)

    def test_shortened_hard_decoding(self):
        rng = np.random.default_rng(31)
        dropped_failures = 0
        for code, shortenings in SHORTENINGS.items():
            _, bch = bch_of(code)
            c = model.CODES[code]
            for shortening in shortenings:
                short = c.shortened(shortening)
                for errors in range(c.t + 3):
                    # galois takes about 10 ms for a word it cannot decode
                    data = rng.integers(0, 2, (60 if errors <= c.t else 24, short.k))
                    words = model.encode_lines(data, code, shortening)
                    received = words ^ shortened_errors(rng, short.n, errors, words.shape[0])
                    ours, ok = model.hard_decode_lines(received, code, shortening)
                    theirs, count = bch.decode(galois.GF2(received[:, : short.n - 1]), output="codeword", errors=True)
                    theirs = np.array(theirs, dtype=np.uint8)
                    label = (code, shortening, errors)
                    self.assertTrue(np.array_equal(ok, np.asarray(count) >= 0), label)
                    self.assertTrue(np.array_equal(ours[ok, : short.n - 1], theirs[ok]), label)
                    self.assertTrue(model.is_codeword_lines(ours[ok], code, shortening).all(), label)
                    if errors <= c.t:
                        self.assertTrue(ok.all(), label)
                        self.assertTrue(np.array_equal(ours, words), label)

                    # the parent decoder corrects these in the dropped zeros instead
                    padded = np.concatenate([np.zeros((received.shape[0], 8 * shortening), dtype=np.uint8), received], axis=1)
                    parent, parent_ok = model.hard_decode_lines(padded, code)
                    in_dropped = parent_ok & parent[:, : 8 * shortening].any(axis=1)
                    self.assertTrue(np.all(~ok[in_dropped]), label)
                    self.assertTrue(np.array_equal(ok, parent_ok & ~in_dropped), label)
                    dropped_failures += int(in_dropped.sum())
        self.assertGreater(dropped_failures, 0)

    def test_shortened_lines_against_reference(self):
        rng = np.random.default_rng(32)
        checked = 0
        for code, shortenings in SHORTENINGS.items():
            for shortening in shortenings[1:]:
                n = model.line_n(code, shortening)
                for trial in range(6):
                    p = 3 + trial % 3
                    _, word = random_codeword_block(code, rng, row_short=shortening, col_short=0)
                    bits = word[0]
                    spread = 4 if trial % 2 else 31
                    R = codeword_soft(bits, 1) * rng.integers(0, spread + 1, n)
                    R[rng.random(n) < 0.05] *= -1
                    E = rng.integers(-12, 13, n)
                    cfg = line_cfg(code, p=p, skip_en=trial % 4 == 0, skip_threshold=int(rng.integers(0, 4)), alpha=int(rng.integers(0, 16)), beta=int(rng.integers(0, 16)), first_half=trial % 3 == 0, shortening=shortening)
                    ours = model.decode_line(R, E, cfg)
                    theirs = reference_line(R, E, code, p, cfg["skip_en"], cfg["skip_threshold"], cfg["alpha"], cfg["beta"], cfg["first_half"], shortening)
                    label = (code, shortening, trial)
                    self.assertEqual(ours.decision.tolist(), theirs["decision"], label)
                    self.assertEqual(ours.ext.tolist(), theirs["ext"], label)
                    self.assertEqual(ours.codeword, theirs["codeword"], label)
                    self.assertEqual(ours.skip_eligible, theirs["eligible"], label)
                    self.assertEqual(ours.decision_index, theirs["index"], label)
                    if theirs["metrics"] is not None:
                        self.assertEqual([cand.metric for cand in ours.candidates], theirs["metrics"], label)
                    if theirs["index"] is not None:
                        self.assertEqual(ours.competitor, theirs["competitors"], label)
                    checked += 1
        self.assertEqual(checked, 54)

    def test_lines_against_reference(self):
        rng = np.random.default_rng(4)
        checked = 0
        for code in model.CODES:
            c = model.CODES[code]
            for trial in range(24):
                p = 3 + trial % 3
                _, word = random_codeword_block(code, rng)
                bits = word[0]
                # small alphabets make equal reliabilities and metrics common
                spread = 4 if trial % 2 else 31
                R = codeword_soft(bits, 1) * rng.integers(0, spread + 1, c.n)
                R[rng.random(c.n) < 0.04] *= -1
                E = rng.integers(-12, 13, c.n)
                cfg = line_cfg(code, p=p, skip_en=trial % 4 == 0, skip_threshold=int(rng.integers(0, 4)), alpha=int(rng.integers(0, 16)), beta=int(rng.integers(0, 16)), first_half=trial % 3 == 0)
                ours = model.decode_line(R, E, cfg)
                theirs = reference_line(R, E, code, p, cfg["skip_en"], cfg["skip_threshold"], cfg["alpha"], cfg["beta"], cfg["first_half"])
                self.assertEqual(ours.decision.tolist(), theirs["decision"], (code, trial))
                self.assertEqual(ours.ext.tolist(), theirs["ext"], (code, trial))
                self.assertEqual(ours.codeword, theirs["codeword"])
                self.assertEqual(ours.skipped, theirs["skipped"])
                self.assertEqual(ours.skip_eligible, theirs["eligible"])
                self.assertEqual(ours.decision_index, theirs["index"])
                if theirs["metrics"] is not None:
                    self.assertEqual([cand.metric for cand in ours.candidates], theirs["metrics"])
                if theirs["index"] is not None:
                    self.assertEqual(ours.competitor, theirs["competitors"])
                    self.assertEqual(ours.decision_metric, theirs["metric"])
                checked += 1
        self.assertEqual(checked, 72)

    def test_every_pattern_failing(self):
        rng = np.random.default_rng(5)
        c = model.CODES[2]
        found = 0
        for _ in range(200):
            _, word = random_codeword_block(2, rng)
            R = codeword_soft(word[0], 20)
            R[rng.choice(c.n - 1, 9, replace=False)] *= -1
            R[:5] = np.where(R[:5] < 0, -1, 1)
            line = model.decode_line(R, np.zeros(c.n, dtype=np.int64), line_cfg(2, p=3, beta=5))
            if any(cand.valid for cand in line.candidates):
                continue
            reference = reference_line(R, np.zeros(c.n), 2, 3, 0, 0, 8, 5, True)
            self.assertIsNone(reference["index"])
            hard = (R < 0).astype(int)
            self.assertEqual(line.decision.tolist(), hard.tolist())
            self.assertEqual(line.ext.tolist(), (10 * (1 - 2 * hard)).tolist())
            self.assertFalse(line.codeword)
            self.assertIsNone(line.decision_index)
            self.assertTrue(all(value is None for value in line.competitor))
            found += 1
        self.assertGreater(found, 0)


class LineRules(unittest.TestCase):
    def test_extension_error_by_pattern_zero(self):
        rng = np.random.default_rng(6)
        for code, c in model.CODES.items():
            word = model.encode_line(rng.integers(0, 2, c.k), code)
            R = codeword_soft(word, 20)
            weak = [3, 10, 20, 30, 40]
            R[weak] = np.sign(R[weak]) * 4
            R[c.n - 1] = -R[c.n - 1] // 2
            line = model.decode_line(R, np.zeros(c.n, dtype=np.int64), line_cfg(code, p=4))
            self.assertNotIn(c.n - 1, line.least_reliable)
            self.assertEqual(line.decision.tolist(), word.tolist())
            self.assertEqual(line.decision_index, 0)
            self.assertEqual(line.candidates[0].changed, (c.n - 1,))
            self.assertEqual(line.decision_metric, 10)

    def test_all_reliabilities_saturated(self):
        rng = np.random.default_rng(7)
        c = model.CODES[2]
        word = model.encode_line(rng.integers(0, 2, c.k), 2)
        R = codeword_soft(word, 31)
        R[[50, 120]] *= -1
        E = codeword_soft(word, 31)
        E[[50, 120]] *= -1
        line = model.decode_line(R, E, line_cfg(2, p=5, alpha=15, first_half=0))
        self.assertEqual(line.least_reliable, (0, 1, 2, 3, 4))
        self.assertEqual(line.decision.tolist(), word.tolist())
        self.assertEqual(line.decision_metric, 62)
        metrics = [cand.metric for cand in line.candidates if cand.valid]
        self.assertTrue(all(metric <= 248 for metric in metrics))
        for j, competitor in enumerate(line.competitor):
            d = 1 - 2 * int(word[j])
            if competitor is None:
                self.assertEqual(int(line.ext[j]), 6 * d)
            else:
                self.assertGreater(competitor, 62)
                v = (competitor - 62) * d - int(line.soft_input[j])
                self.assertEqual(int(line.ext[j]), max(-31, min(31, (15 * v + 8) // 16)))
                self.assertEqual(np.sign(int(line.ext[j])) * d >= 0, True)

    def test_equal_reliabilities(self):
        c = model.CODES[0]
        word = model.encode_line(np.zeros(c.k, dtype=np.uint8), 0)
        R = codeword_soft(word, 5)
        R[0] = -5
        line = model.decode_line(R, np.zeros(c.n, dtype=np.int64), line_cfg(0, p=3))
        self.assertEqual(line.least_reliable, (0, 1, 2, 3, 4))
        self.assertEqual(line.candidates[0].metric, 5)
        self.assertEqual(line.candidates[1].metric, 5)
        self.assertEqual(line.candidates[1].changed, (0,))
        self.assertEqual(line.decision_index, 0)
        self.assertEqual(line.decision.tolist(), word.tolist())

    def test_fully_erased_line(self):
        for code, c in model.CODES.items():
            R = np.zeros(c.n, dtype=np.int64)
            line = model.decode_line(R, R, line_cfg(code, p=4, skip_en=1, skip_threshold=1, alpha=9, beta=2))
            self.assertFalse(line.skip_eligible)
            self.assertTrue(line.codeword)
            self.assertEqual(line.decision.tolist(), [0] * c.n)
            self.assertEqual(line.least_reliable, (0, 1, 2, 3, 4))
            self.assertEqual(line.decision_index, 0)
            self.assertEqual(line.decision_metric, 0)
            for j in range(c.n):
                expected = 0 if line.competitor[j] is not None else 4
                self.assertEqual(int(line.ext[j]), expected)
            if galois is not None:
                reference = reference_line(R, R, code, 4, 1, 1, 9, 2, True)
                self.assertEqual(line.ext.tolist(), reference["ext"])

    def test_skipping(self):
        rng = np.random.default_rng(8)
        for code, c in model.CODES.items():
            word = model.encode_line(rng.integers(0, 2, c.k), code)
            R = codeword_soft(word, 20)
            R[7] = np.sign(R[7]) * 12
            for skip_en, threshold, eligible in ((1, 12, True), (0, 12, True), (1, 13, False)):
                line = model.decode_line(R, np.zeros(c.n, dtype=np.int64), line_cfg(code, skip_en=skip_en, skip_threshold=threshold, beta=7))
                self.assertEqual(line.skip_eligible, eligible)
                self.assertEqual(line.skipped, eligible and bool(skip_en))
                self.assertTrue(line.codeword)
                self.assertEqual(line.decision.tolist(), word.tolist())
                if line.skipped:
                    self.assertEqual(line.candidates, [])
                    self.assertEqual(line.ext.tolist(), (14 * (1 - 2 * word.astype(int))).tolist())
                else:
                    self.assertEqual(line.decision_index, 0)

    def test_extrinsic_rounding(self):
        c = model.CODES[0]
        word = model.encode_line(np.zeros(c.k, dtype=np.uint8), 0)
        R = codeword_soft(word, 9)
        R[2] = -1
        line = model.decode_line(R, np.zeros(c.n, dtype=np.int64), line_cfg(0, p=3, alpha=5))
        self.assertEqual(line.decision.tolist(), word.tolist())
        for j, competitor in enumerate(line.competitor):
            if competitor is not None:
                v = (competitor - line.decision_metric) - int(line.soft_input[j])
                self.assertEqual(int(line.ext[j]), int(np.floor((5 * v + 8) / 16)))


class FloatModel(unittest.TestCase):
    def test_matches_fixed_point_without_saturation(self):
        rng = np.random.default_rng(21)
        compared = 0
        for code, c in model.CODES.items():
            for p in (3, 4, 5):
                _, word = random_codeword_block(code, rng)
                R = codeword_soft(word[:12], 1) * rng.integers(1, 9, (12, c.n))
                R[rng.random(R.shape) < 0.03] *= -1
                batch = model.decode_lines(R, np.zeros_like(R), code, p, alpha=16 - 1, first_half=True)
                decision, weight, any_valid = chase_float.decode_lines(R.astype(float), code, p)
                self.assertTrue(np.array_equal(decision, batch.decision))
                self.assertTrue(np.array_equal(any_valid, batch.any_valid))
                for line in range(R.shape[0]):
                    result = model.line_result(batch, line)
                    for j, competitor in enumerate(result.competitor):
                        if competitor is None:
                            self.assertTrue(np.isnan(weight[line, j]))
                        else:
                            d = 1 - 2 * int(result.decision[j])
                            self.assertEqual(weight[line, j], (competitor - result.decision_metric) * d - int(R[line, j]))
                            compared += 1
        self.assertGreater(compared, 0)


def union_enable_cycles(num_lines, n, p, skipped):
    """Enable count by marking the enabled cycles of every stage, each line's
    stage X starting X (S + 16) + g S cycles into the half-iteration."""
    slot = max(n // 8, 1 << p)
    slots = (num_lines + 15) // 16
    windows = {"A": n // 8 + 5, "B": (1 << p) + 11, "C": max((1 << p) + 2, n // 8 + 1), "D": n // 8 + 5}
    total = 0
    for engine in range(16):
        for number, stage in enumerate("ABCD"):
            enabled = set()
            for g in range(slots):
                if 16 * g + engine >= num_lines:
                    continue
                if stage in "BC" and skipped[16 * g + engine]:
                    continue
                begin = number * (slot + 16) + g * slot
                enabled.update(range(begin, begin + windows[stage]))
            total += len(enabled)
    return total


class BlockRules(unittest.TestCase):
    def test_enable_count(self):
        rng = np.random.default_rng(9)
        for num_lines, n, p in ((64, 64, 5), (128, 128, 3), (256, 256, 4), (64, 256, 5)):
            for density in (0.0, 0.3, 0.8, 1.0):
                skipped = rng.random(num_lines) < density
                self.assertEqual(model.half_enable_cycles(num_lines, n, p, skipped), union_enable_cycles(num_lines, n, p, skipped))
        self.assertEqual(model.half_enable_cycles(256, 256, 4, np.zeros(256, dtype=bool)), 16 * (517 + 432 + 513 + 517))
        self.assertEqual(model.half_enable_cycles(256, 256, 3, np.zeros(256, dtype=bool)), 16 * (517 + 304 + 513 + 517))
        self.assertEqual(model.half_enable_cycles(64, 64, 5, np.zeros(64, dtype=bool)), 16 * (52 + 139 + 130 + 52))

    def test_enable_count_shortened(self):
        rng = np.random.default_rng(33)
        for num_lines, n, p in ((56, 56, 3), (40, 64, 5), (88, 120, 4), (248, 136, 5), (200, 248, 3), (8, 128, 3)):
            for density in (0.0, 0.4, 1.0):
                skipped = rng.random(num_lines) < density
                self.assertEqual(model.half_enable_cycles(num_lines, n, p, skipped), union_enable_cycles(num_lines, n, p, skipped))

        # 56 lines of 56: S = 8, engines 0 to 7 take four lines, engines 8 to 15 three
        windows = model.stage_windows(56, 3)
        self.assertEqual(windows, (12, 19, 10, 12))
        per_line = [sum(min(8, w) for w in windows)] * 2
        four = sum(w + 3 * min(8, w) for w in windows)
        three = sum(w + 2 * min(8, w) for w in windows)
        self.assertLess(per_line[0], four)
        self.assertEqual(model.half_enable_cycles(56, 56, 3, np.zeros(56, dtype=bool)), 8 * four + 8 * three)

    def test_stage_enable_gaps(self):
        used = np.array([1, 1, 0, 0, 1, 0, 1], dtype=bool)
        self.assertEqual(model.stage_enable_cycles(used, 32, 27), 27 + 27 + 27 + 27)
        self.assertEqual(model.stage_enable_cycles(used, 32, 43), 43 + 32 + 43 + 43)
        self.assertEqual(model.stage_enable_cycles(used, 8, 13), 13 + 8 + 13 + 13)
        self.assertEqual(model.stage_enable_cycles(np.zeros(5, dtype=bool), 32, 27), 0)
        self.assertEqual(model.stage_windows(256, 4), (37, 27, 33, 37))
        self.assertEqual(model.stage_windows(64, 5), (13, 43, 34, 13))

    def test_clean_block_zero_iterations(self):
        rng = np.random.default_rng(10)
        for code in model.CODES:
            _, word = random_codeword_block(code, rng)
            llr = codeword_soft(word, 20)
            erased = np.zeros(word.shape, dtype=bool)
            result = model.decode_block(llr, erased, block_desc(code))
            self.assertEqual(result.half_iters, 0)
            self.assertTrue(result.success)
            self.assertTrue(np.array_equal(result.decisions, word))
            self.assertEqual((result.enable_cycles, result.corrected_bits, result.fail_row_map, result.fail_col_map), (0, 0, 0, 0))
            full = model.decode_block(llr, erased, block_desc(code, early_term_en=0, max_half_iters=3))
            self.assertEqual(full.half_iters, 3)
            self.assertTrue(full.success)
            self.assertTrue(np.array_equal(full.decisions, word))
            self.assertGreater(full.enable_cycles, 0)
            none = model.decode_block(llr, erased, block_desc(code, early_term_en=0, max_half_iters=0))
            self.assertEqual((none.half_iters, none.success, none.enable_cycles), (0, True, 0))

    def test_noisy_block_converges(self):
        rng = np.random.default_rng(11)
        user, word = random_codeword_block(0, rng)
        received = 1.0 - 2.0 * word + 0.5 * rng.standard_normal(word.shape)
        llr = np.clip(np.rint(6 * received), -31, 31).astype(np.int64)
        self.assertGreater(int(((llr < 0) != word).sum()), 40)
        result = model.decode_block(llr, np.zeros(word.shape, dtype=bool), block_desc(0))
        self.assertTrue(result.success)
        self.assertTrue(np.array_equal(result.user_bits, user))
        self.assertEqual(result.corrected_bits, int(((llr < 0) != word).sum()))
        self.assertEqual(result.enable_cycles, sum(h.enable_cycles for h in result.halves))
        self.assertEqual(result.corrected_bits, int(result.halves[-1].diff_count.sum()))
        self.assertFalse(result.halves[-1].ext_stored and result.half_iters == 8)

    def test_saturated_wrong_sign(self):
        rng = np.random.default_rng(22)
        user, word = random_codeword_block(0, rng)
        llr = codeword_soft(word, 12)
        for row, column in ((1, 2), (10, 40), (33, 7), (50, 63), (63, 20)):
            llr[row, column] = 31 if word[row, column] else -31
        result = model.decode_block(llr, np.zeros(word.shape, dtype=bool), block_desc(0))
        self.assertTrue(result.success)
        self.assertTrue(np.array_equal(result.decisions, word))
        self.assertEqual(result.corrected_bits, 5)
        for half in result.halves:
            self.assertTrue(np.all(np.abs(half.extrinsics) <= 31))

    def test_one_erased_row(self):
        rng = np.random.default_rng(12)
        user, word = random_codeword_block(2, rng)
        llr = codeword_soft(word, 20)
        erased = np.zeros(word.shape, dtype=bool)
        erased[17] = True
        llr[erased] = 0
        result = model.decode_block(llr, erased, block_desc(2))
        self.assertFalse(result.erasure_overload)
        self.assertTrue(result.success)
        self.assertEqual(result.erasure_count, 256)
        self.assertTrue(np.array_equal(result.decisions, word))
        self.assertGreater(result.half_iters, 0)

    def test_eight_erased_rows(self):
        rng = np.random.default_rng(13)
        _, word = random_codeword_block(2, rng)
        llr = codeword_soft(word, 20)
        erased = np.zeros(word.shape, dtype=bool)
        dead = [3, 40, 41, 100, 150, 200, 254, 255]
        erased[dead] = True
        llr[erased] = 0
        result = model.decode_block(llr, erased, block_desc(2))
        self.assertTrue(result.erasure_overload)
        self.assertFalse(result.success)
        self.assertEqual(result.fail_col_map, (1 << 256) - 1)
        for row in dead:
            self.assertTrue((result.fail_row_map >> row) & 1)
        self.assertEqual(result.fail_row_count, bin(result.fail_row_map).count("1"))
        self.assertEqual(result.erasure_count, 8 * 256)

    def test_shortened_block(self):
        rng = np.random.default_rng(34)
        for row_code, col_code, row_short, col_short in ((2, 1, 3, 5), (0, 0, 1, 4), (1, 2, 8, 7)):
            desc = block_desc(col_code, row_code=row_code, row_short=row_short, col_short=col_short, stride=5, offset=3)
            n_r, n_c = model.line_n(row_code, row_short), model.line_n(col_code, col_short)
            user, word = random_codeword_block(col_code, rng, row_code=row_code, row_short=row_short, col_short=col_short)
            self.assertEqual(word.shape, (n_c, n_r))
            self.assertTrue(model.is_codeword_lines(word, row_code, row_short).all())
            self.assertTrue(model.is_codeword_lines(word.T, col_code, col_short).all())
            llr = codeword_soft(word, 12)
            flips = [(int(rng.integers(0, n_c)), int(rng.integers(0, n_r))) for _ in range(6)]
            for row, column in flips:
                llr[row, column] = -llr[row, column] // 4
            result = model.decode_block(llr, np.zeros(word.shape, dtype=bool), desc)
            self.assertTrue(result.success)
            self.assertTrue(np.array_equal(result.user_bits, user))
            self.assertEqual(result.fail_row_map | result.fail_col_map, 0)
            self.assertEqual(result.corrected_bits, int(((llr < 0) != word).sum()))
            expected = sum(model.half_enable_cycles(h.skipped.size, n_r if h.dimension == "row" else n_c, h.p, h.skipped) for h in result.halves)
            self.assertEqual(result.enable_cycles, expected)

            # a line that cannot decode is marked at its shortened index
            broken = llr.copy()
            broken[n_c - 1, :] = 0
            broken[n_c - 1, 1 : 1 + 2 * model.CODES[row_code].t + 1] = -20
            failing = model.decode_block(broken, np.zeros(word.shape, dtype=bool), block_desc(col_code, row_code=row_code, row_short=row_short, col_short=col_short, max_half_iters=0))
            self.assertEqual(failing.fail_row_map >> n_c, 0)
            self.assertEqual(failing.fail_col_map >> n_r, 0)
            self.assertTrue((failing.fail_row_map >> (n_c - 1)) & 1)

    def test_shortened_overload_uses_parent_distance(self):
        # (256,239) rows shortened to 128 and (64,57) columns shortened to 40
        erased = np.zeros((40, 128), dtype=bool)
        erased[0:4, 0:6] = True
        heavy, stuck, overload = model.erasure_state(erased, model.CODES[2].shortened(16), model.CODES[0].shortened(3))
        self.assertEqual((int(heavy.sum()), int(stuck.sum()), overload), (4, 6, True))
        erased[0:4, 5] = False
        heavy, stuck, overload = model.erasure_state(erased, model.CODES[2].shortened(16), model.CODES[0].shortened(3))
        self.assertEqual((int(heavy.sum()), overload), (0, False))

    def test_dropped_locator_fails_pattern(self):
        # one error whose t=1 locator names a dropped position: pattern 0 fails
        c = model.CODES[0]
        short = c.shortened(3)
        word = model.encode_line(np.zeros(short.k, dtype=np.uint8), 0, 3)
        other = next(j for j in range(7, short.n - 1) if c.position_of[int(short.element[6]) ^ int(short.element[j])] < 24)
        received = word.copy()
        received[[6, other]] ^= 1
        s1, _, _ = model.syndromes(received, 0, 3)
        self.assertEqual(int(short.position_of[s1]), -1)
        self.assertFalse(model.hard_decode_lines(received[None, :], 0, 3)[1][0])
        R = codeword_soft(received, 20)
        R[6] = np.sign(R[6]) * 2
        line = model.decode_line(R, np.zeros(short.n, dtype=np.int64), line_cfg(0, p=3, shortening=3))
        self.assertFalse(line.candidates[0].valid)
        self.assertTrue(line.candidates[1].valid)

    def test_descriptor_fields_required(self):
        desc = block_desc(0)
        del desc["skip_threshold"]
        with self.assertRaises(KeyError):
            model.decode_block(np.zeros((64, 64), dtype=np.int64), np.zeros((64, 64), dtype=bool), desc)

    def test_baseline_descriptor(self):
        desc = block_desc(0)
        baseline = model.baseline_descriptor(desc)
        self.assertEqual(baseline, dict(desc, early_term_en=0))
        self.assertEqual(desc["early_term_en"], 1)

        # a clean block runs every half-iteration and still skips its lines
        rng = np.random.default_rng(3)
        _, word = random_codeword_block(0, rng)
        result = model.decode_block(codeword_soft(word), np.zeros(word.shape, dtype=bool), baseline)
        self.assertEqual(result.half_iters, 8)
        self.assertTrue(all(half.skipped.all() for half in result.halves))

    def test_erased_block(self):
        for code, c in model.CODES.items():
            llr = np.zeros((c.n, c.n), dtype=np.int64)
            erased = np.ones(llr.shape, dtype=bool)
            result = model.decode_block(llr, erased, block_desc(code))
            self.assertEqual(result.half_iters, 0)
            self.assertTrue(result.erasure_overload)
            self.assertFalse(result.success)
            self.assertEqual((result.fail_row_count, result.fail_col_count), (c.n, c.n))
            self.assertEqual(result.erasure_count, c.n * c.n)

    def test_scattered_erasures(self):
        rng = np.random.default_rng(14)
        _, word = random_codeword_block(2, rng)
        llr = codeword_soft(word, 20)
        erased = np.zeros(word.shape, dtype=bool)
        columns = rng.permutation(256)
        rows = rng.permutation(256)
        for i in range(6):
            erased[rows[i], columns[6 * i : 6 * i + 6]] = True
            erased[rows[6 + 6 * i : 12 + 6 * i], columns[36 + i]] = True
        llr[erased] = 0
        heavy, stuck, overload = model.erasure_state(erased, 2, 2)
        self.assertEqual((int(heavy.sum()), int(stuck.sum()), overload), (6, 0, False))
        result = model.decode_block(llr, erased, block_desc(2))
        self.assertFalse(result.erasure_overload)
        self.assertTrue(result.success)
        self.assertTrue(np.array_equal(result.decisions, word))
        self.assertEqual(result.erasure_count, 72)

    def test_overload_rule_counts_heavy_rows_only(self):
        erased = np.zeros((64, 64), dtype=bool)
        erased[0:4, 0:4] = True
        heavy, stuck, overload = model.erasure_state(erased, 0, 0)
        self.assertEqual((int(heavy.sum()), int(stuck.sum()), overload), (4, 4, True))
        erased[0:4, 0:4] = False
        erased[0:4, 0:3] = True
        heavy, stuck, overload = model.erasure_state(erased, 0, 0)
        self.assertEqual((int(heavy.sum()), overload), (0, False))

    def test_overload_marks_dead_rows_only(self):
        rng = np.random.default_rng(24)
        _, word = random_codeword_block(0, rng)
        llr = codeword_soft(word, 20)
        erased = np.zeros(word.shape, dtype=bool)
        erased[0:4, 0:4] = True
        erased[10, 20:25] = True
        erased[11, [0, 1, 30, 31, 32]] = True
        erased[12, [0, 1, 2, 3, 40]] = True
        llr[erased] = 0
        heavy, stuck, overload = model.erasure_state(erased, 0, 0)
        self.assertEqual(np.flatnonzero(heavy).tolist(), [0, 1, 2, 3, 10, 11, 12])
        self.assertEqual(np.flatnonzero(stuck).tolist(), [0, 1, 2, 3])
        self.assertTrue(overload)
        self.assertEqual(np.flatnonzero(model.dead_rows(erased, stuck, 0)).tolist(), [0, 1, 2, 3, 12])

        # every line decodes, so the maps hold exactly the dead rows and stuck columns
        result = model.decode_block(llr, erased, block_desc(0))
        self.assertTrue(np.array_equal(result.decisions, word))
        self.assertTrue(result.halves[-1].row_valid.all() and result.halves[-1].col_valid.all())
        self.assertTrue(result.erasure_overload)
        self.assertFalse(result.success)
        self.assertEqual(result.fail_row_map, 0x100F)
        self.assertEqual(result.fail_col_map, 0xF)
        self.assertEqual((result.fail_row_count, result.fail_col_count), (5, 4))

    def test_overload_map_adds_invalid_lines(self):
        rng = np.random.default_rng(25)
        _, word = random_codeword_block(0, rng)
        llr = codeword_soft(word, 20)
        llr[30, [40, 41, 42]] *= -1
        erased = np.zeros(word.shape, dtype=bool)
        erased[0:4, 0:4] = True
        erased[10, 20:25] = True
        llr[erased] = 0
        result = model.decode_block(llr, erased, block_desc(0, max_half_iters=1, early_term_en=0))
        last = result.halves[-1]
        self.assertTrue(last.row_valid.all())
        self.assertEqual(np.flatnonzero(~last.col_valid).tolist(), [16, 40, 41, 42])
        self.assertEqual(result.fail_row_map, 0xF)
        self.assertEqual(result.fail_col_map, (0x7 << 40) | (1 << 16) | 0xF)

    def test_staggered_heavy_rows(self):
        # rows 1 to 4 hold three erasures each in the stuck columns, so only row 0 is dead
        rng = np.random.default_rng(26)
        _, word = random_codeword_block(0, rng)
        llr = codeword_soft(word, 20)
        erased = np.zeros(word.shape, dtype=bool)
        erased[0, [0, 1, 2, 3]] = True
        for row, columns in ((1, [0, 1, 2, 10]), (2, [1, 2, 3, 11]), (3, [2, 3, 0, 12]), (4, [3, 0, 1, 13])):
            erased[row, columns] = True
        llr[erased] = 0
        heavy, stuck, overload = model.erasure_state(erased, 0, 0)
        self.assertEqual(np.flatnonzero(heavy).tolist(), [0, 1, 2, 3, 4])
        self.assertEqual(np.flatnonzero(stuck).tolist(), [0, 1, 2, 3])
        dead = model.dead_rows(erased, stuck, 0)
        self.assertEqual(np.flatnonzero(dead).tolist(), [0])
        self.assertFalse(model.dead_cols(erased, dead, 0).any())
        self.assertFalse(overload)
        result = model.decode_block(llr, erased, block_desc(0))
        self.assertFalse(result.erasure_overload)
        self.assertTrue(result.success)
        self.assertTrue(np.array_equal(result.decisions, word))
        self.assertEqual((result.fail_row_map, result.fail_col_map), (0, 0))

    def test_dead_columns_need_dead_rows(self):
        # (64,57) rows against (256,239) columns, where a dead column needs six dead rows
        erased = np.zeros((256, 64), dtype=bool)
        erased[0:6, 0:4] = True
        heavy, stuck, overload = model.erasure_state(erased, 0, 2)
        self.assertEqual((int(heavy.sum()), int(stuck.sum()), overload), (6, 4, True))

        # four dead rows and four staggered heavy rows keep four columns stuck but none dead
        erased[4:6] = False
        for row, columns in ((4, [0, 1, 2, 20]), (5, [1, 2, 3, 21]), (6, [2, 3, 0, 22]), (7, [3, 0, 1, 23])):
            erased[row, columns] = True
        heavy, stuck, overload = model.erasure_state(erased, 0, 2)
        dead = model.dead_rows(erased, stuck, 0)
        self.assertEqual((int(heavy.sum()), int(stuck.sum()), np.flatnonzero(dead).tolist()), (8, 4, [0, 1, 2, 3]))
        self.assertFalse(model.dead_cols(erased, dead, 2).any())
        self.assertFalse(overload)

    def test_reduction_counts_both_dimensions(self):
        rng = np.random.default_rng(15)
        _, word = random_codeword_block(2, rng)
        other = model.encode_line(np.eye(1, 239, 30, dtype=np.uint8)[0], 2)
        changed = word.copy()
        changed[9] ^= other
        llr = codeword_soft(changed, 20)
        weight = int(other.sum())
        for threshold, expected_p in ((weight - 1, 4), (weight, 3)):
            result = model.decode_block(llr, np.zeros(word.shape, dtype=bool), block_desc(2, reduce_threshold=threshold, max_half_iters=2, early_term_en=0))
            first = result.halves[0]
            self.assertTrue(first.row_valid.all())
            self.assertEqual(first.failing, weight)
            self.assertEqual(result.halves[1].p, expected_p)
        off = model.decode_block(llr, np.zeros(word.shape, dtype=bool), block_desc(2, reduce_threshold=weight, reduce_en=0, max_half_iters=2))
        self.assertEqual(off.halves[1].p, 4)

    def test_reduction_changes_slot(self):
        rng = np.random.default_rng(16)
        _, word = random_codeword_block(0, rng)
        llr = codeword_soft(word, 9)
        llr[5, 7] = -llr[5, 7] // 3
        desc = block_desc(0, p=5, reduced_p=3, reduce_threshold=0, early_term_en=0, skip_en=0, max_half_iters=2)
        result = model.decode_block(llr, np.zeros(word.shape, dtype=bool), desc)
        self.assertEqual([h.p for h in result.halves], [5, 3])
        self.assertEqual(result.halves[0].enable_cycles, 16 * (2 * (13 + 3 * 13) + (43 + 3 * 32) + (34 + 3 * 32)))
        self.assertEqual(result.halves[1].enable_cycles, 16 * (2 * (13 + 3 * 8) + (19 + 3 * 8) + (10 + 3 * 8)))

    def test_reduction_in_long_lines(self):
        # the slot stays at 32 cycles, only stage B shrinks from 27 to 19 cycles a line
        rng = np.random.default_rng(23)
        _, word = random_codeword_block(2, rng)
        llr = codeword_soft(word, 9)
        llr[5, 7] = -llr[5, 7] // 3
        desc = block_desc(2, p=4, reduced_p=3, reduce_threshold=0, early_term_en=0, skip_en=0, max_half_iters=2)
        result = model.decode_block(llr, np.zeros(word.shape, dtype=bool), desc)
        self.assertEqual([h.p for h in result.halves], [4, 3])
        self.assertEqual(result.halves[0].enable_cycles - result.halves[1].enable_cycles, 16 * (27 + 15 * 27 - (19 + 15 * 19)))


class Streams(unittest.TestCase):
    def test_interleave(self):
        for n_c in (64, 128, 256):
            for stride, offset in ((1, 0), (3, 5), (255, 17), (37, 200)):
                rows = model.interleave_rows(dict(stride=stride, offset=offset), n_c)
                self.assertEqual(sorted(rows), list(range(n_c)))
                self.assertEqual(rows[1], (offset + stride) % n_c)

    def test_shortened_interleave_and_refusals(self):
        desc = block_desc(1, row_code=2, col_short=1, stride=169, offset=250)
        rows = model.interleave_rows(desc, 120)
        self.assertEqual(sorted(rows), list(range(120)))
        self.assertEqual(rows[:2], [10, 59])
        self.assertEqual(model.queued_interleave(desc), (49, 10))
        self.assertEqual(model.push_refusals(desc), [])
        self.assertEqual(model.push_refusals(dict(desc, stride=45)), ["stride"])
        self.assertEqual(model.push_refusals(dict(desc, stride=3)), ["stride"])
        self.assertEqual(model.push_refusals(block_desc(2, col_short=7, stride=5)), ["stride"])
        self.assertEqual(model.push_refusals(block_desc(2, col_short=7, stride=3)), [])
        self.assertEqual(model.push_refusals(block_desc(2, row_short=17)), ["row_short"])
        self.assertEqual(model.push_refusals(block_desc(0, col_short=4)), [])
        self.assertEqual(model.push_refusals(block_desc(0, col_short=5)), ["col_short"])
        self.assertEqual(model.push_refusals(block_desc(0, stride=2)), ["stride"])
        self.assertEqual(model.push_refusals(dict(row_code=3, col_code=1, col_short=8, stride=1), decoder=False), ["row_code"])
        for code, c in model.CODES.items():
            for col_short in range(c.short_max + 1):
                n_c = c.n - 8 * col_short
                primes = [q for q in (3, 5, 7, 11, 13, 17, 19, 23, 29, 31) if (n_c // 8) % q == 0]
                for stride in range(256):
                    refusals = model.push_refusals(dict(row_code=2, col_code=code, col_short=col_short, stride=stride), decoder=False)
                    expected = stride % 2 == 0 or any(stride % q == 0 for q in primes)
                    self.assertEqual(refusals, ["stride"] if expected else [], (n_c, stride))

    def test_shortened_llr_stream(self):
        rng = np.random.default_rng(35)
        desc = block_desc(1, row_code=2, row_short=1, col_short=3, stride=7, offset=9)
        n_c, n_r = 104, 248
        soft = rng.integers(-64, 64, (n_c, n_r))
        erased = rng.random(soft.shape) < 0.05
        filler = rng.integers(0, 256, (n_c, 8))
        beats = model.llr_stream_beats(soft, erased, desc, filler=filler)
        self.assertEqual(len(beats), n_c * 16)
        order = model.interleave_rows(desc, n_c)
        last = beats[15]["tdata"]
        self.assertEqual((last >> 64) & 0xFF, int(filler[order[0], 0]))
        self.assertEqual(beats[16]["tdata"] & 0x7F, int(soft[order[1], 0]) & 0x7F)
        llr, flags, framing = model.llr_block_from_beats(beats, desc)
        self.assertFalse(framing)
        self.assertTrue(np.array_equal(flags, erased))
        self.assertEqual(int(flags.sum()), int(erased.sum()))
        self.assertTrue(np.array_equal(llr, np.where(erased, 0, np.clip(soft, -31, 31))))

        # cut in the second line, inside and past its last whole beat
        for count, kept in ((16 + 3, 48), (16 + 16, 248)):
            cut = [dict(b) for b in beats[:count]]
            cut[-1]["tlast"] = 1
            llr, flags, framing = model.llr_block_from_beats(cut, desc)
            self.assertTrue(framing)
            self.assertTrue(np.array_equal(flags[order[1], :kept], erased[order[1], :kept]))
            self.assertTrue(flags[order[1], kept:].all())
            self.assertTrue(flags[order[2:]].all())
            self.assertEqual(int(flags.sum()), int(erased[order[:2]].sum()) - int(erased[order[1], kept:].sum()) + (n_r - kept) + (n_c - 2) * n_r)

    def test_shortened_output_and_encoder_streams(self):
        rng = np.random.default_rng(36)
        enc = dict(row_code=2, col_code=0, row_short=1, col_short=1, stride=3, offset=60, tag=5)
        user, word = random_codeword_block(0, rng, row_code=2, row_short=1, col_short=1)
        self.assertEqual(user.shape, (49, 231))
        count = (49 * 231 + 63) // 64
        self.assertEqual(model.user_beat_count(2, 0, 1, 1), count)
        beats = model.encoder_input_beats(user)
        self.assertEqual(len(beats), count)
        bits, framing = model.encoder_user_bits_from_beats(beats, enc)
        self.assertFalse(framing)
        self.assertTrue(np.array_equal(bits, user))
        self.assertTrue(np.array_equal(model.encode_block(bits, enc), word))
        out = model.encoder_output_beats(word, enc)
        self.assertEqual(len(out), 56 * 4)
        self.assertEqual((out[0]["tuser"], out[-1]["tlast"], sum(b["tuser"] for b in out)), (1, 1, 1))
        order = model.interleave_rows(enc, 56)
        self.assertEqual(order[:2], [4, 7])
        line = model.unpack_bits([b["tdata"] for b in out[4:8]], 256)
        self.assertTrue(np.array_equal(line[:248], word[7]))
        self.assertEqual(out[7]["tdata"] >> 56, 0)

        desc = block_desc(0, row_code=2, row_short=1, col_short=1)
        result = model.decode_block(codeword_soft(word, 20), np.zeros(word.shape, dtype=bool), desc)
        decoded = model.decoded_output_beats(result)
        self.assertEqual(len(decoded), count + 11)
        self.assertTrue(np.array_equal(model.unpack_bits([b["tdata"] for b in decoded[:count]], user.size).reshape(user.shape), user))

    def test_product_encoder(self):
        rng = np.random.default_rng(17)
        for row_code in model.CODES:
            for col_code in model.CODES:
                user, word = random_codeword_block(col_code, rng, row_code=row_code)
                self.assertTrue(np.array_equal(word[: user.shape[0], : user.shape[1]], user))
                self.assertTrue(model.is_codeword_lines(word, row_code).all())
                self.assertTrue(model.is_codeword_lines(word.T, col_code).all())

    def test_llr_stream(self):
        rng = np.random.default_rng(18)
        desc = block_desc(0, row_code=1, stride=7, offset=9)
        soft = rng.integers(-64, 64, (64, 128))
        erased = rng.random(soft.shape) < 0.05
        beats = model.llr_stream_beats(soft, erased, desc)
        self.assertEqual(len(beats), 512)
        self.assertEqual((beats[0]["tuser"], beats[-1]["tlast"], sum(b["tuser"] for b in beats)), (1, 1, 1))
        first = beats[0]["tdata"]
        self.assertEqual(first & 0x7F, int(soft[9, 0]) & 0x7F)
        self.assertEqual((first >> 15) & 1, int(erased[9, 1]))
        llr, flags, framing = model.llr_block_from_beats(beats, desc)
        self.assertFalse(framing)
        self.assertTrue(np.array_equal(flags, erased))
        self.assertTrue(np.array_equal(llr, np.where(erased, 0, np.clip(soft, -31, 31))))

        # short by tlast, short by a new marker, long
        cut = [dict(b) for b in beats[:100]]
        cut[-1]["tlast"] = 1
        llr, flags, framing = model.llr_block_from_beats(cut, desc)
        self.assertTrue(framing)
        order = model.interleave_rows(desc, 64)
        self.assertTrue(np.array_equal(flags[order[:12]], erased[order[:12]]))
        self.assertTrue(np.array_equal(flags[order[12], :64], erased[order[12], :64]))
        self.assertTrue(flags[order[12], 64:].all())
        self.assertTrue(flags[order[13:]].all())
        self.assertTrue(np.all(llr[order[13:]] == 0))
        blocks = model.split_blocks([dict(tdata=1, tuser=0, tlast=0)] + beats[:300] + beats)
        self.assertEqual([len(b) for b in blocks], [300, 512])
        self.assertTrue(model.llr_block_from_beats(blocks[0], desc)[2])
        self.assertFalse(model.llr_block_from_beats(blocks[1], desc)[2])
        longer = [dict(b) for b in beats] + [dict(tdata=0, tuser=0, tlast=1)]
        longer[511]["tlast"] = 0
        llr, flags, framing = model.llr_block_from_beats(longer, desc)
        self.assertTrue(framing)
        self.assertTrue(np.array_equal(flags, erased))

    def test_output_beats(self):
        rng = np.random.default_rng(19)
        user, word = random_codeword_block(0, rng)
        llr = codeword_soft(word, 9)
        llr[3, 3] = -llr[3, 3]
        result = model.decode_block(llr, np.zeros(word.shape, dtype=bool), block_desc(0, tag=0x1234))
        beats = model.decoded_output_beats(result)
        self.assertEqual(len(beats), 51 + 11)
        self.assertEqual([b["tuser"] for b in beats[:2]], [1, 0])
        self.assertTrue(all(b["tuser"] == 2 for b in beats[51:]))
        self.assertEqual([b["tlast"] for b in beats].count(1), 1)
        self.assertEqual(beats[-1]["tlast"], 1)
        bits = model.unpack_bits([b["tdata"] for b in beats[:51]], 3249)
        self.assertTrue(np.array_equal(bits.reshape(57, 57), user))
        self.assertEqual(beats[50]["tdata"] >> (3249 % 64), 0)
        status = [b["tdata"] for b in beats[51:]]
        self.assertEqual(status[0] & 0xFFFF, 0x1234)
        self.assertEqual((status[0] >> 16) & 0xF, result.half_iters)
        self.assertEqual((status[0] >> 20) & 1, 1)
        self.assertEqual(status[0] >> 32, result.corrected_bits)
        self.assertEqual(status[2], result.enable_cycles)
        self.assertEqual(model.status_from_words(status), result.status())
        registers = model.last_status_registers(result.status())
        self.assertEqual(len(registers), 22)
        self.assertEqual(registers[5], result.enable_cycles >> 32)

        marked = dict(result.status(), fail_row_map=(1 << 255) | 1, fail_col_map=1 << 64, fail_row_count=2, fail_col_count=1)
        words = model.status_words(marked)
        self.assertEqual((words[3], words[6], words[7], words[8]), (1, 1 << 63, 0, 1))
        self.assertEqual((words[1] >> 32) & 0x1FF, 2)
        self.assertEqual((words[1] >> 48) & 0x1FF, 1)

    def test_encoder_streams(self):
        rng = np.random.default_rng(20)
        enc = dict(row_code=2, col_code=0, stride=3, offset=1, tag=5)
        user, word = random_codeword_block(0, rng, row_code=2)
        beats = model.encoder_input_beats(user)
        self.assertEqual(len(beats), (239 * 57 + 63) // 64)
        bits, framing = model.encoder_user_bits_from_beats(beats, enc)
        self.assertFalse(framing)
        self.assertTrue(np.array_equal(bits, user))
        short = [dict(b) for b in beats[:10]]
        short[-1]["tlast"] = 1
        bits, framing = model.encoder_user_bits_from_beats(short, enc)
        self.assertTrue(framing)
        self.assertEqual(int(bits.ravel()[640:].sum()), 0)
        out = model.encoder_output_beats(word, enc)
        self.assertEqual(len(out), 64 * 4)
        self.assertEqual((out[0]["tuser"], out[-1]["tlast"]), (1, 1))
        line = model.unpack_bits([b["tdata"] for b in out[4:8]], 256)
        self.assertTrue(np.array_equal(line, word[4]))


def noisy_block(rng, code, sigma, scale=6, row_code=None, row_short=0, col_short=0):
    _, word = random_codeword_block(code, rng, row_code=row_code, row_short=row_short, col_short=col_short)
    received = 1.0 - 2.0 * word + sigma * rng.standard_normal(word.shape)
    return word, np.clip(np.rint(scale * received), -31, 31).astype(np.int64)


def frame_values(beats, desc, n_c, n_r):
    """T in row order read back from return beats lane by lane."""
    per_line = -(-n_r // 16)
    values = np.full((n_c, n_r), 99, dtype=np.int64)
    for line, row in enumerate(model.interleave_rows(desc, n_c)):
        for position in range(n_r):
            lane = (beats[line * per_line + position // 16]["tdata"] >> (8 * (position % 16))) & 0xFF
            values[row, position] = lane - 128 if lane & 0x40 else lane
    return values


class ReturnFrames(unittest.TestCase):
    def setUp(self):
        rng = np.random.default_rng(41)
        self.word, self.llr = noisy_block(rng, 0, 0.9)
        self.erased = np.zeros(self.word.shape, dtype=bool)
        tables = dict(alpha_table=[12, 14, 15, 15, 15, 15, 15, 15], beta_table=[6, 7, 8, 8, 9, 9, 10, 10])
        self.desc = block_desc(0, early_term_en=0, return_en=1, stride=5, offset=3, **tables)

    def decode(self, **fields):
        return model.decode_block(self.llr, self.erased, dict(self.desc, **fields))

    def test_limits(self):
        code, p = model.CODES[0], self.desc["p"]
        line = dict(p=p, skip_en=1, skip_threshold=self.desc["skip_threshold"])
        alpha, beta = self.desc["alpha_table"], self.desc["beta_table"]

        # the first two half-iterations by hand, rows then columns
        first = model.decode_lines(self.llr, None, code, first_half=True, alpha=alpha[0], beta=beta[0], **line)
        second = model.decode_lines(self.llr.T, first.ext.T, code, alpha=alpha[1], beta=beta[1], **line)
        w0, w1 = first.ext, second.ext.T

        zero = self.decode(max_half_iters=0)
        self.assertEqual((zero.half_iters, zero.success, zero.return_frame), (0, False, True))
        self.assertTrue(np.array_equal(zero.return_values, np.zeros(self.word.shape)))
        one = self.decode(max_half_iters=1)
        self.assertEqual((one.half_iters, one.success, one.return_frame), (1, False, True))
        self.assertTrue(np.array_equal(one.return_values, w0))
        two = self.decode(max_half_iters=2)
        self.assertEqual((two.half_iters, two.success, two.return_frame), (2, False, True))
        self.assertTrue(np.array_equal(two.return_values, np.clip(w0 + w1, -31, 31)))
        self.assertGreater(int((np.abs(w0 + w1) > 31).sum()), 0)

        # at eight the last allowed half-iteration, whose extrinsics are otherwise not stored, counts
        eight = self.decode(max_half_iters=8)
        self.assertEqual((eight.half_iters, eight.success, eight.return_frame), (8, False, True))
        self.assertTrue(eight.halves[-1].ext_stored)
        expected = np.clip(eight.halves[7].extrinsics + eight.halves[6].extrinsics, -31, 31)
        self.assertTrue(np.array_equal(eight.return_values, expected))
        self.assertFalse(np.array_equal(eight.return_values, np.clip(eight.halves[6].extrinsics + eight.halves[5].extrinsics, -31, 31)))

        # the bit changes nothing else of the decoding
        off = self.decode(max_half_iters=8, return_en=0)
        self.assertFalse(off.halves[-1].ext_stored or off.return_frame)
        self.assertIsNone(off.return_values)
        self.assertEqual(dict(off.status(), return_frame=1), eight.status())
        self.assertTrue(np.array_equal(off.decisions, eight.decisions))
        for a, b in zip(off.halves, eight.halves):
            self.assertTrue(np.array_equal(a.extrinsics, b.extrinsics))
        self.assertEqual(model.return_beats(off, self.desc), [])

    def test_status_bit(self):
        eight = self.decode(max_half_iters=3)
        words = model.status_words(eight.status())
        self.assertEqual((words[0] >> 23) & 1, 1)
        self.assertEqual(model.status_from_words(words), eight.status())
        self.assertEqual(model.last_status_registers(eight.status())[0] >> 23 & 1, 1)
        off = self.decode(max_half_iters=3, return_en=0)
        self.assertEqual(model.status_words(off.status())[0], words[0] & ~(1 << 23))

    def test_no_frame_on_success(self):
        rng = np.random.default_rng(42)
        _, word = random_codeword_block(1, rng)
        clean = codeword_soft(word, 12)
        llr = clean.copy()
        llr[5, 7] = -llr[5, 7] // 3
        for fields in (dict(), dict(early_term_en=0), dict(max_half_iters=0, early_term_en=0)):
            desc = block_desc(1, return_en=1, **fields)
            channel = clean if fields.get("max_half_iters") == 0 else llr
            result = model.decode_block(channel, np.zeros(word.shape, dtype=bool), desc)
            self.assertTrue(result.success, fields)
            self.assertFalse(result.return_frame)
            self.assertIsNone(result.return_values)
            self.assertEqual(model.return_beats(result, desc), [])
            self.assertEqual((model.status_words(result.status())[0] >> 23) & 1, 0)

    def test_overload_zero_iteration_exit(self):
        # eight erased rows whose codeword bits are zero, so every line is a codeword at loading
        rng = np.random.default_rng(43)
        user = rng.integers(0, 2, (57, 57))
        user[:8] = 0
        word = model.encode_block(user, dict(row_code=0, col_code=0))
        llr = codeword_soft(word, 20)
        erased = np.zeros(word.shape, dtype=bool)
        erased[:8] = True
        llr[erased] = 0
        result = model.decode_block(llr, erased, block_desc(0, return_en=1))
        self.assertTrue(result.erasure_overload)
        self.assertEqual((result.half_iters, result.success), (0, False))
        self.assertEqual(result.return_frame, True)
        self.assertTrue(np.array_equal(result.return_values, np.zeros(word.shape)))

    def test_shortened_odd_frame(self):
        # (64,57) rows shortened to 56 and (128,120) columns to 104, seven and thirteen words
        rng = np.random.default_rng(44)
        desc = block_desc(1, row_code=0, row_short=1, col_short=3, stride=3, offset=101, early_term_en=0, max_half_iters=3, return_en=1)
        n_c, n_r = 104, 56
        word, llr = noisy_block(rng, 1, 0.9, row_code=0, row_short=1, col_short=3)
        self.assertEqual(word.shape, (n_c, n_r))
        result = model.decode_block(llr, np.zeros(word.shape, dtype=bool), desc)
        self.assertTrue(result.return_frame)
        self.assertEqual(result.return_values.shape, (n_c, n_r))
        beats = model.return_beats(result, desc)
        self.assertEqual(len(beats), n_c * 4)
        self.assertEqual([b["tuser"] for b in beats].count(1), 1)
        self.assertEqual([b["tlast"] for b in beats].count(1), 1)
        self.assertEqual((beats[0]["tuser"], beats[-1]["tlast"]), (1, 1))
        for index, beat in enumerate(beats):
            lanes = beat["tdata"].to_bytes(16, "little")
            self.assertTrue(all(lane & 0x80 == 0 for lane in lanes))
            if index % 4 == 3:
                self.assertEqual(lanes[8:], bytes(8))
        self.assertTrue(np.array_equal(frame_values(beats, desc, n_c, n_r), result.return_values))
        self.assertEqual(model.interleave_rows(desc, n_c)[:2], [101, 0])
        expected = np.clip(result.halves[2].extrinsics + result.halves[1].extrinsics, -31, 31)
        self.assertTrue(np.array_equal(result.return_values, expected))



def hint_desc(row_code=0, col_code=0, tracks=1, **fields):
    desc = block_desc(col_code, row_code=row_code, hint_en=1, tracks_minus_one=tracks - 1)
    desc.update(fields)
    return desc


def cells(erased):
    return {(int(row), int(column)) for row, column in np.argwhere(erased)}


def span(row, columns):
    return {(row, column) for column in columns}


def scalar_hints(records, n_c, n_r, tracks, stride, offset):
    """Hinted positions formed one position at a time from the rules."""
    erased = np.zeros((n_c, n_r), dtype=bool)
    for line in range(n_c):
        row = (offset + stride * line) % n_c
        for column in range(n_r):
            along = (line // tracks) * n_r + column
            for mask, first, last in records:
                if (mask >> (line % tracks)) & 1 and first <= along <= last:
                    erased[row, column] = True
    return erased


def record_word(tracks, first, last):
    return tracks + first * 2**32 + last * 2**48


class HintMap(unittest.TestCase):
    def check(self, records, desc, expected):
        erased = model.hint_erasures(records, desc)
        n_c, n_r = model.col_code_of(desc).n, model.row_code_of(desc).n
        self.assertEqual(erased.shape, (n_c, n_r))
        self.assertEqual(cells(erased), expected)
        reference = scalar_hints(records, n_c, n_r, desc["tracks_minus_one"] + 1, desc["stride"], desc["offset"])
        self.assertTrue(np.array_equal(erased, reference))

    def test_one_track_across_line_end(self):
        # lines 1 and 2 are rows 8 and 11
        desc = hint_desc(tracks=1, stride=3, offset=5)
        self.check([(1, 70, 130)], desc, span(8, range(6, 64)) | span(11, range(0, 3)))

    def test_seven_tracks(self):
        # track 3 wraps from line 3 to line 10, skipping the lines of the other tracks
        desc = hint_desc(tracks=7)
        expected = span(3, range(60, 64)) | span(10, range(0, 3)) | span(0, (0, 1)) | span(6, (0, 1))
        self.check([(1 << 3, 60, 66), (0b1000001, 0, 1)], desc, expected)

    def test_thirty_two_tracks(self):
        desc = hint_desc(tracks=32)
        expected = span(31, range(64)) | span(63, range(64)) | {(32, 0)}
        self.check([(1 << 31, 0, 127), (1, 64, 64)], desc, expected)

    def test_whole_track_mask(self):
        # L = 778 is column 10 of the lines of group 12, of which only lines 60 to 63 exist
        desc = hint_desc(tracks=5)
        expected = {(row, column) for row in range(5) for column in range(64)}
        expected |= {(row, 10) for row in range(60, 64)}
        self.check([(0xFFFFFFFF, 0, 63), (0xFFFFFFFF, 778, 778)], desc, expected)

    def test_records_that_erase_nothing(self):
        self.check([(0xFFFFFFFF, 11, 10)], hint_desc(tracks=3), set())
        self.check([(1 << 7, 0, 0xFFFF), (0xFFFFFF00, 0, 0xFFFF)], hint_desc(tracks=7), set())
        self.check([(0xFFFFFFFE, 0, 0xFFFF)], hint_desc(tracks=1), set())
        self.check([], hint_desc(tracks=1), set())

    def test_odd_word_count(self):
        # 56 positions a line, so L = 56 is the first position of line 1
        desc = hint_desc(tracks=1, row_short=1)
        expected = span(0, range(50, 56)) | span(1, range(0, 5)) | {(2, 0)}
        self.check([(1, 50, 60), (1, 112, 112)], desc, expected)

        # the ignored lanes carry erased fillers and are neither positions nor hinted
        soft = np.full((64, 56), 5, dtype=np.int64)
        filler = np.full((64, 8), 0xFF, dtype=np.uint8)
        beats = model.llr_stream_beats(soft, np.zeros(soft.shape, dtype=bool), desc, filler=filler)
        self.assertEqual(len(beats), 64 * 4)
        view = model.formatter_view(beats, desc, {"records": [(1, 50, 60), (1, 112, 112)]})
        self.assertEqual(view["erased"].shape, (64, 56))
        self.assertEqual(view["hinted_count"], 12)
        self.assertEqual(int(view["erased"].sum()), 12)
        self.assertEqual(int((view["llr"] == 5).sum()), 64 * 56 - 12)

    def test_shortened_block(self):
        # 128 positions and 32 lines, line i is row (7 + 5i) mod 32
        desc = hint_desc(row_code=2, col_code=0, tracks=3, row_short=16, col_short=4, stride=5, offset=7)
        expected = span(7, range(100, 128)) | span(17, range(100, 128))
        expected |= span(22, range(128)) | span(0, range(128))
        expected |= span(5, range(45)) | span(15, range(45))
        self.check([(0b101, 100, 300)], desc, expected)
        self.assertEqual(len(expected), 402)

    def test_random_records(self):
        rng = np.random.default_rng(60)
        for row_code, col_code, row_short, col_short in ((0, 0, 0, 0), (1, 0, 3, 1), (2, 1, 7, 5), (0, 2, 1, 16)):
            n_c = model.line_n(col_code, col_short)
            stride = int(rng.choice([s for s in range(1, 64, 2) if np.gcd(s, n_c) == 1]))
            tracks = int(rng.integers(1, 33))
            desc = hint_desc(row_code, col_code, tracks, row_short=row_short, col_short=col_short, stride=stride, offset=int(rng.integers(0, 256)))
            records = []
            for _ in range(8):
                first = int(rng.integers(0, 1 << 12))
                records.append((int(rng.integers(0, 1 << 32)), first, min(first + int(rng.integers(-20, 400)), 0xFFFF)))
            n_r = model.line_n(row_code, row_short)
            reference = scalar_hints(records, n_c, n_r, tracks, stride, desc["offset"])
            self.assertTrue(np.array_equal(model.hint_erasures(records, desc), reference))


class HintLoading(unittest.TestCase):
    def test_flagged_and_hinted_count_once(self):
        # line 0 and columns 0 to 35 of line 1 are hinted, columns 30 to 39 of line 1 flagged
        desc = hint_desc(tracks=1)
        rng = np.random.default_rng(61)
        _, word = random_codeword_block(0, rng)
        soft = codeword_soft(word, 20)
        flagged = np.zeros(word.shape, dtype=bool)
        flagged[1, 30:40] = True
        beats = model.llr_stream_beats(soft, flagged, desc)
        view = model.formatter_view(beats, desc, {"records": [(1, 0, 99)]})
        self.assertEqual(view["hinted_count"], 94)
        self.assertEqual(int(view["erased"].sum()), 104)
        self.assertEqual(cells(view["erased"]), span(0, range(64)) | span(1, range(40)))
        self.assertTrue(np.all(view["llr"][view["erased"]] == 0))
        self.assertTrue(np.array_equal(view["llr"][2:], soft[2:]))
        self.assertFalse(view["framing_error"])
        result = model.decode_block(view["llr"], view["erased"], dict(desc, hinted_count=view["hinted_count"]))
        self.assertEqual((result.erasure_count, result.hinted_count), (104, 94))
        self.assertTrue(result.success)
        self.assertTrue(np.array_equal(result.decisions, word))

    def test_fill_positions_not_counted(self):
        # tlast on beat 39 brings lines 0 to 9, the rest of the block is fill
        desc = hint_desc(tracks=1, stride=3, offset=1)
        soft = np.full((64, 64), 7, dtype=np.int64)
        beats = model.llr_stream_beats(soft, np.zeros(soft.shape, dtype=bool), desc)[:40]
        beats[-1] = dict(beats[-1], tlast=1)
        view = model.formatter_view(beats, desc, {"records": [(1, 0, 64 * 20 - 1), (1, 64 * 30, 64 * 30 + 5)]})
        self.assertTrue(view["framing_error"])
        self.assertEqual(view["hinted_count"], 640)
        self.assertTrue(view["erased"].all())
        self.assertTrue(np.all(view["llr"] == 0))

        # a cut by the next block's marker fills in the same way
        cut = model.llr_stream_beats(soft, np.zeros(soft.shape, dtype=bool), desc)[:40]
        view = model.formatter_view(cut, desc, {"records": [(1, 0, 64 * 20 - 1)]})
        self.assertEqual((view["framing_error"], view["hinted_count"]), (True, 640))

    def test_overload_by_hints_alone(self):
        # lines 0 to 7 are rows 2, 7, ..., 37
        rng = np.random.default_rng(62)
        _, word = random_codeword_block(2, rng)
        soft = codeword_soft(word, 12)
        soft[100, [3, 90]] *= -1
        desc = hint_desc(row_code=2, col_code=2, tracks=1, stride=5, offset=2, max_half_iters=2)
        rows = [2 + 5 * i for i in range(8)]
        flagged = np.zeros(word.shape, dtype=bool)
        flagged[rows] = True

        hinted_view = model.formatter_view(model.llr_stream_beats(soft, np.zeros(word.shape, dtype=bool), desc), desc, {"records": [(1, 0, 8 * 256 - 1)]})
        flagged_view = model.formatter_view(model.llr_stream_beats(soft, flagged, desc), desc)
        self.assertEqual(hinted_view["hinted_count"], 2048)
        self.assertEqual(flagged_view["hinted_count"], 0)
        self.assertTrue(np.array_equal(hinted_view["erased"], flagged))
        self.assertTrue(np.array_equal(hinted_view["llr"], flagged_view["llr"]))

        hinted = model.decode_block(hinted_view["llr"], hinted_view["erased"], dict(desc, hinted_count=2048))
        plain = model.decode_block(flagged_view["llr"], flagged_view["erased"], desc)
        self.assertTrue(hinted.erasure_overload)
        self.assertFalse(hinted.success)
        self.assertEqual(hinted.erasure_count, 2048)
        self.assertEqual(hinted.fail_row_map & sum(1 << row for row in rows), sum(1 << row for row in rows))
        self.assertEqual(hinted.fail_col_count, 256)
        self.assertTrue(np.array_equal(hinted.decisions, plain.decisions))
        expected = dict(plain.status(), hinted_count=2048)
        self.assertEqual(hinted.status(), expected)
        self.assertEqual(model.status_words(hinted.status())[2] >> 32, 2048)


class HintFormats(unittest.TestCase):
    def test_list_beats(self):
        records = [(0x80000001, 0x0102, 0x0304), (0x10, 7, 6)]
        beats = model.hint_list_beats(0x1234, records)
        self.assertEqual(beats, [
            {"tdata": 0x21234, "tuser": 1, "tlast": 0},
            {"tdata": 0x0304010280000001, "tuser": 0, "tlast": 0},
            {"tdata": 0x0006000700000010, "tuser": 0, "tlast": 1},
        ])
        self.assertEqual(model.hint_list_beats(5, [])[0], {"tdata": 5, "tuser": 1, "tlast": 1})
        self.assertEqual([b["tlast"] for b in model.hint_list_beats(5, records, last_at=0)], [1, 0, 0])
        self.assertEqual([b["tlast"] for b in model.hint_list_beats(5, records, last_at=-1)], [0, 0, 0])
        self.assertEqual(model.hint_list_beats(5, records, count=9)[0]["tdata"], 0x90005)
        long_list = model.hint_list_beats(5, records, extra=2)
        self.assertEqual([(b["tuser"], b["tlast"]) for b in long_list], [(1, 0), (0, 0), (0, 0), (0, 0), (0, 1)])
        self.assertEqual(long_list[1], beats[1])
        self.assertEqual(long_list[2]["tdata"], beats[2]["tdata"])
        self.assertEqual(long_list[3]["tdata"], record_word(0xFFFFFFFF, 0, 0xFFFF))

    def test_status_fields(self):
        status = {name: 0 for name in model.STATUS_FIELDS}
        status.update(hint_framing=1, hinted_count=0x1ABCD)
        words = model.status_words(status)
        self.assertEqual(words[0], 1 << 24)
        self.assertEqual(words[2], 0x1ABCD << 32)
        self.assertEqual(sum(words[1:2] + words[3:]), 0)
        self.assertEqual(model.status_from_words(words), status)
        registers = model.last_status_registers(status)
        self.assertEqual((registers[0], registers[4], registers[5]), (1 << 24, 0, 0x1ABCD))

        status.update(hint_framing=0, hint_mismatch=1, hinted_count=0)
        self.assertEqual(model.status_words(status)[0], 1 << 25)
        self.assertEqual(model.last_status_registers(status)[0], 1 << 25)

    def test_decode_block_takes_hint_fields(self):
        rng = np.random.default_rng(63)
        _, word = random_codeword_block(0, rng)
        llr = codeword_soft(word, 20)
        erased = np.zeros(word.shape, dtype=bool)
        erased[3, :5] = True
        llr[erased] = 0
        desc = hint_desc(tracks=4)
        result = model.decode_block(llr, erased, dict(desc, hint_framing=1, hint_mismatch=1, hinted_count=5))
        self.assertEqual((result.hint_framing, result.hint_mismatch, result.hinted_count), (True, True, 5))
        words = model.status_words(result.status())
        self.assertEqual((words[0] >> 24) & 3, 3)
        self.assertEqual(words[2] >> 32, 5)
        beats = model.decoded_output_beats(result)
        self.assertEqual(beats[-STATUS_TAIL]["tdata"], words[0])
        with self.assertRaises(AssertionError):
            model.decode_block(llr, erased, dict(desc, hinted_count=6))

    def test_descriptor(self):
        desc = block_desc(1, row_code=2, max_half_iters=8, p=4, reduced_p=3, early_term_en=1, skip_en=0, reduce_en=1,
                          return_en=1, row_short=3, col_short=2, hint_en=1, tracks_minus_one=6, stride=9, offset=0x21,
                          tag=0xBEEF, reduce_threshold=8, skip_threshold=16)
        registers = model.dec_descriptor_registers(desc)
        self.assertEqual(registers[0], 0x443D3486)
        self.assertEqual(registers[1], 0xBEEF2109)
        self.assertEqual(registers[2], 0x06100008)
        self.assertEqual(registers[3], 0xFDB97532)
        self.assertEqual(registers[4], 0x33322110)
        plain = model.dec_descriptor_registers(dict(desc, hint_en=0, tracks_minus_one=0))
        self.assertEqual([a ^ b for a, b in zip(registers, plain)], [1 << 30, 0, 6 << 24, 0, 0])
        self.assertEqual(model.dec_descriptor_registers(dict(desc, tracks_minus_one=31))[2] >> 24, 31)
        self.assertEqual(model.DESCRIPTOR_OPTIONS["hint_en"], 0)
        self.assertEqual(model.DESCRIPTOR_OPTIONS["tracks_minus_one"], 0)

        # hints refuse no push
        for hint_en, tracks in ((0, 0), (1, 0), (1, 31)):
            self.assertEqual(model.push_refusals(dict(desc, hint_en=hint_en, tracks_minus_one=tracks)), [])

    def test_without_hints_unchanged(self):
        rng = np.random.default_rng(64)
        desc = block_desc(1, row_code=0, row_short=1, col_short=3, stride=3, offset=101, max_half_iters=3)
        word, llr = noisy_block(rng, 1, 0.9, row_code=0, row_short=1, col_short=3)
        flagged = np.zeros(word.shape, dtype=bool)
        flagged[4, 10:20] = True
        beats = model.llr_stream_beats(llr, flagged, desc)
        old = model.llr_block_from_beats(beats, desc)
        source = model.HintInput(model.hint_list_beats(desc["tag"], [(0xFFFFFFFF, 0, 0xFFFF)]))
        taken = source.take(desc)
        self.assertEqual(taken, {"records": [], "hint_framing": False, "hint_mismatch": False, "beats_taken": 0})
        self.assertEqual(source.position, 0)
        for hints in (None, taken):
            view = model.formatter_view(beats, dict(desc, tracks_minus_one=5), hints)
            self.assertTrue(np.array_equal(view["llr"], old[0]))
            self.assertTrue(np.array_equal(view["erased"], old[1]))
            self.assertEqual((view["framing_error"], view["hinted_count"], view["hint_framing"], view["hint_mismatch"]), (old[2], 0, False, False))
        before = model.decode_block(old[0], old[1], desc)
        after = model.decode_block(view["llr"], view["erased"], dict(desc, hint_en=0, tracks_minus_one=5, hinted_count=0))
        self.assertEqual(before.status(), after.status())
        self.assertTrue(np.array_equal(before.decisions, after.decisions))
        self.assertEqual((before.hint_framing, before.hint_mismatch, before.hinted_count), (False, False, 0))
        words = model.status_words(before.status())
        self.assertEqual(((words[0] >> 24) & 3, words[2] >> 32), (0, 0))


STATUS_TAIL = model.STATUS_BEATS

A, B, C = 0x0A0A, 0x0B0B, 0x0C0C
RECORDS_A = [(1, 0, 3), (2, 4, 9)]
RECORDS_B = [(4, 10, 20)]
RECORDS_C = [(8, 1, 1), (16, 2, 2), (32, 3, 3)]


def with_hints(tag):
    return hint_desc(tracks=8, tag=tag)


def without_hints(tag):
    return hint_desc(tracks=8, tag=tag, hint_en=0)


def taken(records=(), framing=False, mismatch=False, beats=0):
    return {"records": list(records), "hint_framing": framing, "hint_mismatch": mismatch, "beats_taken": beats}


class HintPairing(unittest.TestCase):
    def run_blocks(self, beats, blocks, expected):
        source = model.HintInput(beats)
        for desc, result in zip(blocks, expected):
            self.assertEqual(source.take(desc), result)
        return source

    def test_matching_lists(self):
        beats = model.hint_list_beats(A, RECORDS_A) + model.hint_list_beats(B, RECORDS_B) + model.hint_list_beats(C, [])
        source = self.run_blocks(beats, [with_hints(A), with_hints(B), with_hints(C)], [
            taken(RECORDS_A, beats=3), taken(RECORDS_B, beats=2), taken(beats=1)])
        self.assertEqual(source.position, 6)

    def test_mismatch_keeps_header(self):
        # the header of B waits through a block without hints, its records stay on the port
        beats = model.hint_list_beats(B, RECORDS_B) + model.hint_list_beats(C, RECORDS_C)
        source = self.run_blocks(beats, [with_hints(A), without_hints(A), with_hints(C), with_hints(B), with_hints(C)], [
            taken(mismatch=True, beats=1), taken(), taken(mismatch=True), taken(RECORDS_B, beats=1), taken(RECORDS_C, beats=4)])
        self.assertEqual(source.position, len(beats))

    def test_count_above_eight(self):
        records = [(1 << i, i, i + 1) for i in range(10)]
        beats = model.hint_list_beats(A, records) + model.hint_list_beats(B, RECORDS_B)
        self.assertEqual(beats[0]["tdata"] >> 16, 10)
        self.run_blocks(beats, [with_hints(A), with_hints(B)], [taken(records[:8], framing=True, beats=11), taken(RECORDS_B, beats=2)])

    def test_early_tlast(self):
        beats = model.hint_list_beats(A, RECORDS_C, last_at=1) + model.hint_list_beats(B, RECORDS_B)
        beats += model.hint_list_beats(C, RECORDS_C, last_at=0)
        self.run_blocks(beats, [with_hints(A), with_hints(B), with_hints(C)], [
            taken(RECORDS_C, framing=True, beats=4), taken(RECORDS_B, beats=2), taken(RECORDS_C, framing=True, beats=4)])

        # an early tlast is an error also when the last counted beat carries one
        beats = model.hint_list_beats(A, RECORDS_C) + model.hint_list_beats(B, RECORDS_B)
        beats[2] = dict(beats[2], tlast=1)
        self.run_blocks(beats, [with_hints(A), with_hints(B)], [taken(RECORDS_C, framing=True, beats=4), taken(RECORDS_B, beats=2)])

    def test_missing_tlast(self):
        # the long list ends at its counted records, the rest is dropped by the next block with hints
        beats = model.hint_list_beats(A, RECORDS_A, extra=2) + model.hint_list_beats(B, RECORDS_B, last_at=-1)
        beats += model.hint_list_beats(C, [], last_at=-1) + model.hint_list_beats(A, RECORDS_A)
        blocks = [with_hints(A), without_hints(B), without_hints(C), with_hints(B), with_hints(C), with_hints(A)]
        self.run_blocks(beats, blocks, [
            taken(RECORDS_A, framing=True, beats=3), taken(), taken(), taken(RECORDS_B, framing=True, beats=4),
            taken(framing=True, beats=1), taken(RECORDS_A, beats=3)])

    def test_cut_by_header(self):
        # A counts three records but brings one, the header of B cuts it and waits for the next block with hints
        beats = model.hint_list_beats(A, RECORDS_A[:1], count=3, last_at=-1) + model.hint_list_beats(B, RECORDS_B)
        beats += model.hint_list_beats(C, RECORDS_C)
        source = self.run_blocks(beats, [with_hints(A)], [taken(RECORDS_A[:1], framing=True, beats=3)])
        self.assertEqual((source.position, source.header), (3, beats[2]))
        self.run_blocks(beats, [with_hints(A), without_hints(B), with_hints(C), with_hints(B), with_hints(C)], [
            taken(RECORDS_A[:1], framing=True, beats=3), taken(), taken(mismatch=True), taken(RECORDS_B, beats=1),
            taken(RECORDS_C, beats=4)])

        # a cut at the first record leaves no record
        beats = model.hint_list_beats(A, [], count=2, last_at=-1) + model.hint_list_beats(B, RECORDS_B)
        self.run_blocks(beats, [with_hints(A), with_hints(B)], [taken(framing=True, beats=2), taken(RECORDS_B, beats=1)])

    def test_stray_beats_dropped(self):
        stray = [{"tdata": record_word(0xFFFFFFFF, 0, 0xFFFF), "tuser": 0, "tlast": last} for last in (0, 1, 0)]
        beats = stray + model.hint_list_beats(A, RECORDS_A) + stray[:1] + model.hint_list_beats(B, RECORDS_B)
        self.run_blocks(beats, [without_hints(C), with_hints(A), with_hints(B)], [
            taken(), taken(RECORDS_A, beats=6), taken(RECORDS_B, beats=3)])

    def test_reset_in_list(self):
        # beats 0 and 1 of list A had transferred, and the block is sent again after the reset
        beats = model.hint_list_beats(A, RECORDS_C) + model.hint_list_beats(B, RECORDS_B) + model.hint_list_beats(C, RECORDS_A)
        source = self.run_blocks(beats, [with_hints(A)], [taken(RECORDS_C, beats=4)])
        source.reset(2)
        self.assertEqual((source.position, source.header), (2, None))
        for desc, result in zip([with_hints(A), with_hints(B), with_hints(C)], [
                taken(mismatch=True, beats=3), taken(RECORDS_B, beats=1), taken(RECORDS_A, beats=3)]):
            self.assertEqual(source.take(desc), result)

    def test_reset_between_list_and_block(self):
        beats = model.hint_list_beats(A, RECORDS_A) + model.hint_list_beats(B, RECORDS_B) + model.hint_list_beats(C, RECORDS_C)
        source = self.run_blocks(beats, [with_hints(A)], [taken(RECORDS_A, beats=3)])
        source.reset(3)
        for desc, result in zip([without_hints(C), with_hints(A), with_hints(B), with_hints(C)], [
                taken(), taken(mismatch=True, beats=1), taken(RECORDS_B, beats=1), taken(RECORDS_C, beats=4)]):
            self.assertEqual(source.take(desc), result)

    def test_reset_discards_kept_header(self):
        # the header of B was kept after a mismatch, and the reset drops it with its record
        beats = model.hint_list_beats(B, RECORDS_B) + model.hint_list_beats(C, RECORDS_C)
        source = self.run_blocks(beats, [with_hints(A)], [taken(mismatch=True, beats=1)])
        source.reset(1)
        self.assertIsNone(source.header)
        self.assertEqual(source.take(with_hints(B)), taken(mismatch=True, beats=2))
        self.assertEqual(source.take(with_hints(C)), taken(RECORDS_C, beats=3))

    def test_exhausted_stream(self):
        beats = model.hint_list_beats(A, RECORDS_A)
        source = model.HintInput(beats[:2])
        with self.assertRaises(model.HintStreamError):
            source.take(with_hints(A))
        self.assertEqual((source.position, source.header), (0, None))

        # a mismatch is resolved by its header alone, also by a kept one
        source = model.HintInput(beats[:1])
        self.assertEqual(source.take(with_hints(B)), taken(mismatch=True, beats=1))
        self.assertEqual(source.take(without_hints(B)), taken())
        self.assertEqual(source.take(with_hints(B)), taken(mismatch=True))
        with self.assertRaises(model.HintStreamError):
            source.take(with_hints(A))
        self.assertEqual((source.position, source.header), (1, beats[0]))
        with self.assertRaises(model.HintStreamError):
            model.HintInput([]).take(with_hints(A))

    def test_list_into_block(self):
        # a list taken by the input unit reaches the status record of its block
        rng = np.random.default_rng(65)
        _, word = random_codeword_block(0, rng)
        soft = codeword_soft(word, 20)
        desc = hint_desc(tracks=2, stride=7, offset=3, tag=A)
        hints = model.HintInput(model.hint_list_beats(A, [(2, 0, 4)], last_at=0)).take(desc)
        self.assertEqual(hints, taken([(2, 0, 4)], framing=True, beats=2))
        view = model.formatter_view(model.llr_stream_beats(soft, np.zeros(word.shape, dtype=bool), desc), desc, hints)
        self.assertEqual(cells(view["erased"]), span(10, range(5)))
        load = {name: view[name] for name in ("framing_error", "hint_framing", "hint_mismatch", "hinted_count")}
        result = model.decode_block(view["llr"], view["erased"], dict(desc, **load))
        self.assertTrue(result.success)
        status = model.status_from_words(model.status_words(result.status()))
        self.assertEqual((status["hint_framing"], status["hint_mismatch"], status["hinted_count"], status["erasure_count"]), (1, 0, 5, 5))


def row_desc(code, rows, **fields):
    desc = block_desc(code, row_only=1, row_map=sum(1 << row for row in rows), max_half_iters=1)
    desc.update(fields)
    return desc


def rows_of(row_map):
    return [row for row in range(row_map.bit_length()) if (row_map >> row) & 1]


def load(soft, erased, desc, hints=None):
    view = model.formatter_view(model.llr_stream_beats(soft, erased, desc), desc, hints)
    loaded = dict(desc, framing_error=view["framing_error"], hinted_count=view["hinted_count"])
    return view, model.decode_block(view["llr"], view["erased"], loaded)


def compacted_enable_cycles(listed, n, p, skipped):
    """Enable count by marking cycles, the k-th group that holds a listed row in slot k."""
    slot = max(n // 8, 1 << p)
    windows = {"A": n // 8 + 5, "B": (1 << p) + 11, "C": max((1 << p) + 2, n // 8 + 1), "D": n // 8 + 5}
    groups = [g for g in range(-(-len(listed) // 16)) if any(listed[16 * g : 16 * g + 16])]
    total = 0
    for engine in range(16):
        for number, stage in enumerate("ABCD"):
            enabled = set()
            for k, g in enumerate(groups):
                row = 16 * g + engine
                if row >= len(listed) or not listed[row] or (stage in "BC" and skipped[row]):
                    continue
                begin = number * (slot + 16) + k * slot
                enabled.update(range(begin, begin + windows[stage]))
            total += len(enabled)
    return total


class RowOnly(unittest.TestCase):
    def test_refusals(self):
        desc = row_desc(2, [0, 100, 255], stride=2, offset=7)
        self.assertEqual(model.push_refusals(desc), [])
        self.assertEqual(model.push_refusals(dict(desc, stride=6, max_half_iters=0)), [])
        self.assertEqual(model.push_refusals(dict(desc, return_en=1)), ["row_only_return"])
        for limit in (2, 8):
            self.assertEqual(model.push_refusals(dict(desc, max_half_iters=limit)), ["row_only_half_iters"])
        self.assertEqual(model.push_refusals(dict(desc, max_half_iters=9)), ["max_half_iters", "row_only_half_iters"])
        self.assertEqual(model.push_refusals(dict(desc, row_map=0)), ["row_map_empty"])
        self.assertEqual(model.push_refusals(dict(desc, col_short=1)), ["row_map_range"])
        self.assertEqual(model.push_refusals(dict(desc, col_short=1, row_map=1 << 247)), [])
        self.assertEqual(model.push_refusals(dict(desc, col_code=0, row_map=1 << 64)), ["row_map_range"])
        self.assertEqual(model.push_refusals(dict(desc, col_code=0, col_short=3, row_map=(1 << 39) | (1 << 40))), ["row_map_range"])
        self.assertEqual(model.push_refusals(dict(desc, p=6, return_en=1)), ["p", "row_only_return"])
        self.assertEqual(model.push_refusals(dict(desc, row_short=17)), ["row_short"])
        self.assertEqual(model.push_refusals(dict(desc, col_code=3)), ["col_code"])
        with self.assertRaises(ValueError):
            model.decode_block(np.zeros((256, 256), dtype=np.int64), np.zeros((256, 256), dtype=bool), dict(desc, row_map=0))

        # without the row-only bit the map is ignored and the stride is checked as before
        plain = dict(desc, row_only=0, stride=3)
        self.assertEqual(model.push_refusals(dict(plain, row_map=0, max_half_iters=8, return_en=1)), [])
        self.assertEqual(model.push_refusals(dict(plain, stride=2)), ["stride"])

    def test_descriptor_registers(self):
        rows = [0, 31, 32, 100, 255]
        desc = row_desc(2, rows)
        registers = model.dec_descriptor_registers(desc)
        self.assertEqual(registers[0] ^ model.dec_descriptor_registers(dict(desc, row_only=0))[0], 1 << 31)
        self.assertEqual(model.dec_descriptor_registers(dict(desc, row_only=0)), model.dec_descriptor_registers(dict(desc, row_only=0, row_map=0)))
        words = model.dec_row_map_registers(desc)
        self.assertEqual(words, [0x80000001, 1, 0, 1 << 4, 0, 0, 0, 1 << 31])
        self.assertEqual(model.dec_row_map_registers(block_desc(2)), [0] * 8)
        self.assertEqual(model.DESCRIPTOR_OPTIONS["row_only"], 0)

    def test_r15_erased_rows(self):
        # one to six fully erased listed rows of a (256,239) frame beside clean ones
        rng = np.random.default_rng(70)
        _, word = random_codeword_block(2, rng)
        soft = codeword_soft(word, 20)
        candidates = [3, 17, 40, 90, 130, 131, 200, 250, 251, 255]
        for count in range(1, 7):
            erased_rows = [int(row) for row in rng.choice(candidates, count, replace=False)]
            clean_rows = [row for row in (5, 64, 160, 254) if row not in erased_rows]
            desc = row_desc(2, sorted(erased_rows + clean_rows), early_term_en=1)
            erased = np.zeros(word.shape, dtype=bool)
            erased[erased_rows] = True
            view, result = load(soft, erased, desc)
            self.assertEqual(result.half_iters, 1)
            self.assertFalse(result.success or result.rows_valid or result.erasure_overload)
            self.assertEqual(result.fail_row_map, sum(1 << row for row in erased_rows))
            self.assertEqual(result.fail_row_count, count)
            self.assertEqual((result.fail_col_map, result.fail_col_count), (0, 0))
            self.assertEqual(result.erasure_count, 256 * count)
            self.assertTrue(model.counts_failed(result))
            for row in clean_rows:
                self.assertTrue(np.array_equal(result.decisions[row], word[row]))

            # the released rule counts the erased rows against the columns, an overload at six
            self.assertEqual(model.erasure_state(view["erased"], 2, 2)[2], count == 6)

        # the erased rows alone, with no half-iteration allowed
        desc = row_desc(2, erased_rows, max_half_iters=0)
        _, result = load(soft, erased, desc)
        self.assertEqual((result.half_iters, result.enable_cycles, result.fail_row_map), (0, 0, sum(1 << row for row in erased_rows)))
        self.assertFalse(result.rows_valid or result.erasure_overload)

    def test_dead_rows_need_row_distance(self):
        # d_r - 1 erasures leave a (64,57) row decodable, d_r make it dead
        rng = np.random.default_rng(71)
        _, word = random_codeword_block(0, rng)
        soft = codeword_soft(word, 20)
        erased = np.zeros(word.shape, dtype=bool)
        erased[10, :3] = True
        erased[20, :4] = True
        erased[30, 60:64] = True
        _, result = load(soft, erased, row_desc(0, [10, 20, 30, 40]))
        self.assertEqual(result.fail_row_map, (1 << 20) | (1 << 30))
        self.assertEqual(result.erasure_count, 11)
        self.assertTrue(np.array_equal(result.decisions[10], word[10]))
        self.assertEqual(int(result.dead_rows.sum()), 2)
        self.assertFalse(result.stuck_cols.any() or result.dead_cols.any())

    def test_parity_rows_only(self):
        # R16: no data beat, the first status beat carries the first-beat marker
        rng = np.random.default_rng(72)
        for code, col_short, rows in ((2, 0, [250]), (0, 1, [49, 50, 55]), (1, 5, [80, 87])):
            desc = row_desc(code, rows, col_short=col_short)
            n_c = model.line_n(code, col_short)
            _, word = random_codeword_block(code, rng, col_short=col_short)
            self.assertEqual(word.shape[0], n_c)
            view, result = load(codeword_soft(word, 20), np.zeros(word.shape, dtype=bool), desc)
            self.assertEqual(result.user_bits.size, 0)
            self.assertEqual(model.decoded_data_beats(desc), 0)
            beats = model.decoded_output_beats(result)
            self.assertEqual(len(beats), STATUS_TAIL)
            self.assertEqual([beat["tuser"] for beat in beats], [3] + [2] * (STATUS_TAIL - 1))
            self.assertEqual((result.half_iters, result.rows_valid), (0, True))
            self.assertTrue(np.array_equal(result.decisions[rows], word[rows]))

    def test_decoded_data_of_listed_rows(self):
        rng = np.random.default_rng(73)
        _, word = random_codeword_block(0, rng, col_short=1)
        rows = [0, 7, 48, 49, 55]
        desc = row_desc(0, rows, col_short=1, stride=4)
        soft = codeword_soft(word, 15)
        soft[7, 5] = 3 if word[7, 5] else -3
        _, result = load(soft, np.zeros(word.shape, dtype=bool), desc)
        self.assertEqual((result.half_iters, result.corrected_bits, result.rows_valid), (1, 1, True))
        self.assertEqual(result.user_bits.shape, (3, 57))
        beats = model.decoded_output_beats(result)
        count = model.decoded_data_beats(desc)
        self.assertEqual(count, 3)
        self.assertEqual(len(beats), count + STATUS_TAIL)
        self.assertEqual([beat["tuser"] for beat in beats[:2]], [1, 0])
        bits = model.unpack_bits([beat["tdata"] for beat in beats[:count]], 3 * 57)
        self.assertTrue(np.array_equal(bits.reshape(3, 57), word[[0, 7, 48], :57]))
        self.assertEqual(beats[count - 1]["tdata"] >> (3 * 57 - 128), 0)
        status = model.status_from_words([beat["tdata"] for beat in beats[count:]])
        self.assertEqual(status, result.status())
        self.assertEqual((status["row_only"], status["rows_valid"], status["success"]), (1, 1, 0))
        self.assertEqual((model.status_words(status)[0] >> 26) & 3, 3)
        self.assertFalse(model.counts_failed(status))

    def test_rows_valid_after_the_half_iteration(self):
        # a (256,239) line that no pattern decodes fails, the others decode
        rng = np.random.default_rng(74)
        code = model.CODES[2]
        zero = np.zeros(code.n, dtype=np.uint8)
        for _ in range(4000):
            line = codeword_soft(zero, 10) + rng.integers(-16, 6, code.n)
            batch = model.decode_lines(np.clip(line, -31, 31)[None, :], None, 2, 3, first_half=True)
            if not batch.codeword[0]:
                break
        else:
            self.fail("no undecodable line found")
        _, word = random_codeword_block(2, rng)
        word[60] = 0
        soft = codeword_soft(word, 12)
        soft[60] = np.clip(line, -31, 31)
        soft[100, [4, 77]] *= -1
        desc = row_desc(2, [60, 100, 101], p=3, skip_threshold=0, early_term_en=1)
        _, result = load(soft, np.zeros(word.shape, dtype=bool), desc)
        self.assertEqual(result.half_iters, 1)
        self.assertEqual(result.fail_row_map, 1 << 60)
        self.assertFalse(result.rows_valid)
        self.assertTrue(model.counts_failed(result))
        self.assertTrue(np.array_equal(result.decisions[100], word[100]))
        _, valid = load(soft, np.zeros(word.shape, dtype=bool), dict(desc, row_map=(1 << 100) | (1 << 101)))
        self.assertTrue(valid.rows_valid and not valid.success and not model.counts_failed(valid))
        self.assertEqual(valid.corrected_bits, 2)

        # limit 0 reports the load check
        _, held = load(soft, np.zeros(word.shape, dtype=bool), dict(desc, row_map=(1 << 100) | (1 << 101), max_half_iters=0))
        self.assertEqual((held.half_iters, held.rows_valid, held.fail_row_map, held.corrected_bits), (0, False, 1 << 100, 0))

    def test_zero_iteration_exit(self):
        rng = np.random.default_rng(75)
        _, word = random_codeword_block(1, rng)
        soft = codeword_soft(word, 9)
        rows = [2, 3, 64, 127]
        _, result = load(soft, np.zeros(word.shape, dtype=bool), row_desc(1, rows, early_term_en=1))
        self.assertEqual((result.half_iters, result.enable_cycles, result.corrected_bits), (0, 0, 0))
        self.assertTrue(result.rows_valid and not result.success)
        self.assertTrue(np.array_equal(result.user_bits, word[[2, 3, 64], :120]))
        self.assertEqual(result.halves, [])
        _, full = load(soft, np.zeros(word.shape, dtype=bool), row_desc(1, rows, early_term_en=0))
        self.assertEqual(full.half_iters, 1)
        self.assertTrue(full.rows_valid)
        self.assertGreater(full.enable_cycles, 0)

        # a clean frame with a dead row runs its half-iteration
        erased = np.zeros(word.shape, dtype=bool)
        erased[64, 10:14] = True
        soft[64, 10:14] = 0
        _, dead = load(soft, erased, row_desc(1, rows, early_term_en=1))
        self.assertEqual((dead.half_iters, dead.fail_row_map, dead.rows_valid), (1, 1 << 64, False))

    def test_skipping_and_enable_count(self):
        rng = np.random.default_rng(76)
        _, word = random_codeword_block(2, rng)
        soft = codeword_soft(word, 10)
        noisy = [1, 33, 34, 200]
        for row in noisy:
            soft[row, rng.choice(256, 2, replace=False)] = rng.integers(-2, 3, 2)
        rows = [0, 1, 15, 16, 33, 34, 100, 200, 255]
        desc = row_desc(2, rows, early_term_en=0, skip_threshold=5)
        _, result = load(soft, np.zeros(word.shape, dtype=bool), desc)
        half = result.halves[0]
        self.assertEqual(rows_of(model.bits_to_int(half.skipped)), [0, 15, 16, 100, 255])
        self.assertEqual(result.enable_cycles, compacted_enable_cycles(result.listed, 256, 4, half.skipped))
        _, baseline = load(soft, np.zeros(word.shape, dtype=bool), dict(desc, skip_en=0))
        self.assertFalse(baseline.halves[0].skipped.any())
        self.assertGreater(baseline.enable_cycles, result.enable_cycles)
        self.assertEqual(baseline.enable_cycles, compacted_enable_cycles(result.listed, 256, 4, baseline.halves[0].skipped))
        self.assertTrue(np.array_equal(baseline.decisions, result.decisions))

        # every row listed counts as a row half-iteration of the whole block
        for n_c, n, p in ((256, 256, 4), (56, 64, 5), (120, 248, 3)):
            skipped = rng.random(n_c) < 0.4
            listed = np.ones(n_c, dtype=bool)
            self.assertEqual(model.row_only_enable_cycles(listed, n, p, skipped), model.half_enable_cycles(n_c, n, p, skipped))
        for _ in range(20):
            listed = rng.random(256) < rng.uniform(0.01, 0.5)
            skipped = listed & (rng.random(256) < 0.5)
            p = int(rng.integers(3, 6))
            self.assertEqual(model.row_only_enable_cycles(listed, 128, p, skipped), compacted_enable_cycles(listed, 128, p, skipped))
        self.assertEqual(list(model.dispatched_groups(np.isin(np.arange(256), [3, 40, 47, 250]))), [0, 2, 15])

    def test_frame_stream(self):
        rng = np.random.default_rng(77)
        rows = [1, 9, 10, 60, 99]
        desc = row_desc(1, rows, row_code=2, row_short=1, col_short=3, stride=2, offset=200)
        n_c, n_r = 104, 248
        soft = rng.integers(-64, 64, (n_c, n_r))
        erased = rng.random(soft.shape) < 0.05
        beats = model.llr_stream_beats(soft, erased, desc, filler=rng.integers(0, 256, (n_c, 8)))
        self.assertEqual(len(beats), 5 * 16)
        self.assertEqual((beats[0]["tuser"], beats[-1]["tlast"], sum(b["tuser"] for b in beats)), (1, 1, 1))
        self.assertEqual(beats[16]["tdata"] & 0x7F, int(soft[9, 0]) & 0x7F)
        llr, flags, framing = model.llr_block_from_beats(beats, desc)
        self.assertFalse(framing)
        self.assertTrue(np.array_equal(flags[rows], erased[rows]))
        self.assertFalse(np.delete(flags, rows, axis=0).any())
        self.assertTrue(np.array_equal(llr[rows], np.where(erased[rows], 0, np.clip(soft[rows], -31, 31))))
        self.assertFalse(np.delete(llr, rows, axis=0).any())

        # an early tlast in the third line erases the rest of the listed rows only
        cut = [dict(beat) for beat in beats[:2 * 16 + 4]]
        cut[-1]["tlast"] = 1
        _, flags, framing = model.llr_block_from_beats(cut, desc)
        self.assertTrue(framing)
        self.assertTrue(flags[10, 64:].all() and flags[[60, 99]].all())
        self.assertEqual(int(flags.sum()), int(erased[[1, 9]].sum()) + int(erased[10, :64].sum()) + (n_r - 64) + 2 * n_r)

        # a frame of the whole block's length is long
        whole = model.llr_stream_beats(soft, erased, dict(desc, row_only=0, stride=3))
        self.assertTrue(model.llr_block_from_beats(whole, desc)[2])

    def test_hints_count_frame_lines(self):
        # frame line i is on track i mod 2, so track 1 holds rows 9 and 60
        rng = np.random.default_rng(78)
        _, word = random_codeword_block(0, rng)
        rows = [1, 9, 10, 60, 63]
        desc = row_desc(0, rows, hint_en=1, tracks_minus_one=1)
        hinted = model.hint_erasures([(2, 62, 66)], desc)
        self.assertEqual(cells(hinted), span(9, range(62, 64)) | span(60, range(0, 3)))
        flagged = np.zeros(word.shape, dtype=bool)
        flagged[9, 62] = True
        view, result = load(codeword_soft(word, 20), flagged, desc, {"records": [(2, 62, 66), (1, 0, 4 * 64)]})
        self.assertEqual(view["hinted_count"], 5 + 3 * 64 - 1)
        self.assertEqual(result.erasure_count, 5 + 3 * 64)
        self.assertTrue(np.array_equal(result.decisions[[9, 60]], word[[9, 60]]))
        self.assertEqual(result.fail_row_map, (1 << 1) | (1 << 10) | (1 << 63))
        self.assertEqual((result.hinted_count, result.erasure_overload), (view["hinted_count"], False))

    def test_unlisted_rows_not_read(self):
        rng = np.random.default_rng(79)
        _, word = random_codeword_block(2, rng)
        soft = codeword_soft(word, 8) + rng.integers(-10, 11, word.shape)
        rows = [7, 130, 131]
        desc = row_desc(2, rows, early_term_en=0)
        llr = model.formatter_llr(soft, np.zeros(word.shape, dtype=bool))
        first = model.decode_block(llr, np.zeros(word.shape, dtype=bool), desc)
        other = llr.copy()
        other[np.delete(np.arange(256), rows)] = -5
        erased = np.zeros(word.shape, dtype=bool)
        erased[0] = True
        other[0] = 0
        second = model.decode_block(other, erased, desc)
        self.assertEqual(first.status(), second.status())
        self.assertTrue(np.array_equal(first.decisions, second.decisions))
        self.assertFalse(first.decisions[np.delete(np.arange(256), rows)].any())

    def test_without_row_only_unchanged(self):
        rng = np.random.default_rng(80)
        desc = block_desc(1, row_code=0, row_short=1, col_short=3, stride=3, offset=101, max_half_iters=3)
        word, llr = noisy_block(rng, 1, 0.9, row_code=0, row_short=1, col_short=3)
        flagged = np.zeros(word.shape, dtype=bool)
        flagged[4, 10:20] = True
        staged = dict(desc, row_map=(1 << 4) | (1 << 50))
        beats = model.llr_stream_beats(llr, flagged, desc)
        self.assertEqual(model.llr_stream_beats(llr, flagged, staged), beats)
        before = model.decode_block(*model.llr_block_from_beats(beats, desc)[:2], desc)
        after = model.decode_block(*model.llr_block_from_beats(beats, staged)[:2], dict(staged, row_only=0))
        self.assertEqual(before.status(), after.status())
        self.assertEqual((before.row_only, before.rows_valid), (False, False))
        self.assertTrue(np.array_equal(before.decisions, after.decisions))
        self.assertEqual(model.decoded_output_beats(before), model.decoded_output_beats(after))
        self.assertEqual((model.status_words(before.status())[0] >> 26) & 3, 0)
        self.assertEqual(model.counts_failed(before), not before.success)
        self.assertEqual(model.decoded_data_beats(desc), model.user_beat_count(0, 1, 1, 3))


# third dimension

# (n_d, n_c, n_r): row code, column code, depth code field, row, column and depth shortening
SHAPES_3D = {
    (40, 40, 40): (0, 0, 1, 3, 3, 3),
    (48, 40, 32): (0, 0, 1, 4, 3, 2),
    (32, 32, 64): (1, 0, 1, 8, 4, 4),
    (64, 32, 32): (0, 0, 2, 4, 4, 8),
}


def desc_3d(shape, **fields):
    """Decoder descriptor of a block of SHAPES_3D."""
    row_code, col_code, depth_code, row_short, col_short, depth_short = SHAPES_3D[shape]
    desc = block_desc(col_code, row_code=row_code, row_short=row_short, col_short=col_short, depth_code=depth_code, depth_short=depth_short, stride=1)
    desc.update(fields)
    return desc


def enc_desc_3d(shape, **fields):
    desc = desc_3d(shape)
    enc = {name: desc[name] for name in ("row_code", "col_code", "row_short", "col_short", "depth_code", "depth_short", "stride", "offset")}
    enc.update(fields)
    return enc


def random_block_3d(shape, rng):
    enc = enc_desc_3d(shape)
    user = rng.integers(0, 2, model.user_shape(enc)).astype(np.uint8)
    return user, model.encode_block(user, enc)


def codes_3d(desc):
    return {"row": model.row_code_of(desc), "col": model.col_code_of(desc), "depth": model.depth_code_of(desc)}


@unittest.skipIf(galois is None, "galois is required")
class ThirdDimensionCodes(unittest.TestCase):
    def test_every_line_a_codeword(self):
        rng = np.random.default_rng(60)
        for shape in SHAPES_3D:
            desc = desc_3d(shape)
            user, word = random_block_3d(shape, rng)
            self.assertEqual(word.shape, shape)
            self.assertTrue(np.array_equal(word[: user.shape[0], : user.shape[1], : user.shape[2]], user))
            for dimension, code in codes_3d(desc).items():
                lines = model.lines_of(word, dimension)
                _, bch = bch_of(code.field_code)
                self.assertEqual(lines.shape[1], code.n)
                self.assertFalse(np.asarray(bch.detect(galois.GF2(lines[:, : code.n - 1]))).any(), (shape, dimension))
                self.assertTrue(np.all(lines.sum(axis=1) % 2 == 0), (shape, dimension))

    def test_depth_lines_hard_decode(self):
        rng = np.random.default_rng(61)
        for shape in SHAPES_3D:
            desc = desc_3d(shape)
            _, word = random_block_3d(shape, rng)
            code = model.depth_code_of(desc)
            _, bch = bch_of(code.field_code)
            lines = model.lines_of(word, "depth")
            received = lines ^ shortened_errors(rng, code.n, 1, lines.shape[0])
            ours, ok = model.hard_decode_lines(received, code)
            theirs = np.array(bch.decode(galois.GF2(received[:, : code.n - 1])), dtype=np.uint8)
            self.assertTrue(ok.all(), shape)
            self.assertTrue(np.array_equal(ours, lines), shape)
            self.assertTrue(np.array_equal(theirs, lines[:, : code.k]), shape)


def noisy_block_3d(shape, rng, sigma, scale=6):
    user, word = random_block_3d(shape, rng)
    received = 1.0 - 2.0 * word + sigma * rng.standard_normal(word.shape)
    return user, word, np.clip(np.rint(scale * received), -31, 31).astype(np.int64)


def galois_validity(bits, desc):
    """Codeword flags of rows (n_d, n_c), columns (n_d, n_r) and depth lines
    (n_c, n_r) of a hard 3D block, from galois and the extension parity."""
    n_d, n_c, n_r = bits.shape
    lines = {
        "row": (bits.reshape(n_d * n_c, n_r), (n_d, n_c)),
        "col": (np.swapaxes(bits, 1, 2).reshape(n_d * n_r, n_c), (n_d, n_r)),
        "depth": (np.moveaxis(bits, 0, 2).reshape(n_c * n_r, n_d), (n_c, n_r)),
    }
    fields = {"row": desc["row_code"], "col": desc["col_code"], "depth": desc["depth_code"] - 1}
    valid = {}
    for dimension, (words, shape) in lines.items():
        n = words.shape[1]
        _, bch = bch_of(fields[dimension])
        detected = np.asarray(bch.detect(galois.GF2(words[:, : n - 1])))
        valid[dimension] = (~detected & (words.sum(axis=1) % 2 == 0)).reshape(shape)
    return valid


def bit_map(flags):
    return sum(1 << int(i) for i in np.flatnonzero(flags))


def slot_lines(shape, dimension):
    """The lines of each slot, engine by engine, None for an idle engine."""
    n_d, n_c, n_r = shape
    slots = []
    if dimension == "depth":
        for group in range(n_c // 2):
            for step in range(n_r // 8):
                slots.append([(2 * group + e // 8, 8 * step + e % 8) for e in range(16)])
        return slots
    per_plane = n_c if dimension == "row" else n_r
    for z in range(n_d):
        for group in range(-(-per_plane // 16)):
            slots.append([(z, 16 * group + e) if 16 * group + e < per_plane else None for e in range(16)])
    return slots


def marked_enable_cycles_3d(shape, dimension, p, skipped):
    """Enable count of a 3D half-iteration by marking cycles, skipped being a
    dict from line coordinates to the skip flag."""
    n = {"row": shape[2], "col": shape[1], "depth": shape[0]}[dimension]
    slot = max(n // 8, 1 << p)
    windows = {"A": n // 8 + 5, "B": (1 << p) + 11, "C": max((1 << p) + 2, n // 8 + 1), "D": n // 8 + 5}
    slots = slot_lines(shape, dimension)
    total = 0
    for engine in range(16):
        for number, stage in enumerate("ABCD"):
            enabled = set()
            for k, lines in enumerate(slots):
                line = lines[engine]
                if line is None or (stage in "BC" and skipped[line]):
                    continue
                begin = number * (slot + 16) + k * slot
                enabled.update(range(begin, begin + windows[stage]))
            total += len(enabled)
    return total


def peeling_by_loops(erased, d_r, d_c, d_d):
    """The 3D overload rule taken one line at a time."""
    n_d, n_c, n_r = erased.shape
    heavy = {(z, r) for z in range(n_d) for r in range(n_c) if erased[z, r, :].sum() >= d_r}
    stuck_cols = {(z, c) for z in range(n_d) for c in range(n_r) if sum(erased[z, r, c] for r in range(n_c) if (z, r) in heavy) >= d_c}
    stuck_depth = {(r, c) for r in range(n_c) for c in range(n_r) if sum(erased[z, r, c] for z in range(n_d) if (z, r) in heavy) >= d_d}
    dead_rows = set()
    for z, r in heavy:
        if sum(erased[z, r, c] for c in range(n_r) if (z, c) in stuck_cols and (r, c) in stuck_depth) >= d_r:
            dead_rows.add((z, r))
    dead_cols = {(z, c) for z in range(n_d) for c in range(n_r) if sum(erased[z, r, c] for r in range(n_c) if (z, r) in dead_rows) >= d_c}
    dead_depth = {(r, c) for r in range(n_c) for c in range(n_r) if sum(erased[z, r, c] for z in range(n_d) if (z, r) in dead_rows) >= d_d}
    overload = len(dead_rows) >= d_c * d_d and len(dead_cols) >= d_r * d_d and len(dead_depth) >= d_r * d_c
    return dead_rows, dead_cols, dead_depth, overload


def cells_of(flags):
    return {tuple(int(v) for v in index) for index in np.argwhere(flags)}


def weight_four_support(code):
    """Positions of a weight-4 codeword of a t=1 code, three below n-1 and
    the extension."""
    for i in range(code.n - 1):
        for j in range(i + 1, code.n - 1):
            k = int(code.position_of[int(code.element[i]) ^ int(code.element[j])])
            if k > j:
                return [i, j, k, code.n - 1]
    raise AssertionError("no weight-4 codeword")


def lanes_of_frame(beats, lines, n_r):
    """Lane bytes of a frame, (lines, n_r) in stream order."""
    per_line = -(-n_r // 16)
    assert len(beats) == lines * per_line
    lanes = np.zeros((lines, n_r), dtype=np.int64)
    for line in range(lines):
        for position in range(n_r):
            lanes[line, position] = (beats[line * per_line + position // 16]["tdata"] >> (8 * (position % 16))) & 0xFF
    return lanes


class ThirdDimension(unittest.TestCase):
    def test_refusals(self):
        accepted = desc_3d((40, 40, 40))
        self.assertEqual(model.push_refusals(accepted), [])
        self.assertEqual(model.block_shape(accepted), (40, 40, 40))
        self.assertEqual(model.user_shape(accepted), (33, 33, 33))
        self.assertEqual(model.user_bit_count(accepted), 35937)
        for stride, refused in ((3, False), (7, False), (2, True), (5, True), (15, True), (25, True), (255, True), (253, False)):
            self.assertEqual(model.push_refusals(dict(accepted, stride=stride)), ["stride"] if refused else [], stride)

        # 48 planes and 40 rows: n_d'/8 = 6 and n_c'/8 = 5
        shape = desc_3d((48, 40, 32))
        self.assertEqual([stride for stride in range(1, 40, 2) if not model.push_refusals(dict(shape, stride=stride))], [1, 7, 11, 13, 17, 19, 23, 29, 31, 37])

        # size: 64 x 32 x 32 holds exactly 65,536 positions
        self.assertEqual(model.push_refusals(desc_3d((64, 32, 32))), [])
        self.assertEqual(model.push_refusals(desc_3d((64, 32, 32), col_short=0)), ["block_size"])
        self.assertEqual(model.push_refusals(desc_3d((32, 32, 64), depth_code=2, depth_short=0)), ["block_size"])
        for shortening in range(17):
            self.assertIn("block_size", model.push_refusals(desc_3d((40, 40, 40), depth_code=3, depth_short=shortening)))

        # depth shortening in range only with a depth code
        self.assertEqual(model.push_refusals(desc_3d((40, 40, 40), depth_short=5)), ["depth_short"])
        self.assertEqual(model.push_refusals(desc_3d((40, 40, 40), depth_code=0, depth_short=31)), [])
        self.assertEqual(model.push_refusals(desc_3d((40, 40, 40), depth_code=4)), ["depth_code"])

        # row-only with a depth code
        row_only = desc_3d((40, 40, 40), row_only=1, row_map=3, max_half_iters=1)
        self.assertEqual(model.push_refusals(row_only), ["row_only_depth"])
        self.assertEqual(model.row_only_refusals(row_only), ["row_only_depth"])
        with self.assertRaises(ValueError):
            model.decode_block(np.zeros((40, 40, 40), dtype=np.int64), np.zeros((40, 40, 40), dtype=bool), row_only)

        # the encoder takes the size, shortening and stride rules
        enc = enc_desc_3d((48, 40, 32))
        self.assertEqual(model.push_refusals(enc, decoder=False), [])
        self.assertEqual(model.push_refusals(dict(enc, stride=3), decoder=False), ["stride"])
        self.assertEqual(model.push_refusals(dict(enc, depth_short=5), decoder=False), ["depth_short"])
        self.assertEqual(model.push_refusals(dict(enc, depth_short=5, stride=5), decoder=False), ["depth_short", "stride"])
        self.assertEqual(model.push_refusals(dict(enc, depth_code=2, depth_short=0), decoder=False), ["block_size"])
        with self.assertRaises(ValueError):
            model.encode_block(np.zeros((44, 33, 25), dtype=np.uint8), dict(enc, stride=3))
        with self.assertRaises(ValueError):
            model.decode_block(np.zeros((48, 40, 32), dtype=np.int64), np.zeros((48, 40, 32), dtype=bool), desc_3d((48, 40, 32), stride=5))

    def test_registers(self):
        desc = desc_3d((64, 32, 32), reduce_threshold=1023, skip_threshold=31, tracks_minus_one=31)
        registers = model.dec_descriptor_registers(desc)
        self.assertEqual((registers[2] >> 30, (registers[2] >> 10) & 0x1F), (2, 8))
        self.assertEqual(registers[2] & 0x3FF, 1023)
        self.assertEqual(registers[2] & ~((3 << 30) | (0x1F << 10)), model.dec_descriptor_registers(dict(desc, depth_code=0, depth_short=0))[2])
        enc = enc_desc_3d((40, 40, 40), stride=7, offset=200, tag=0xBEEF)
        self.assertEqual(model.enc_descriptor_registers(enc), [1 << 30 | 3 << 25 | 3 << 20 | 3 << 10, 7 | 200 << 8 | 0xBEEF << 16])
        self.assertEqual(model.enc_descriptor_registers(dict(enc, depth_code=0, depth_short=0))[0], 3 << 25 | 3 << 20)

    def test_dispatch_order(self):
        for shape in SHAPES_3D:
            n_d, n_c, n_r = shape
            expected_slots = {"row": n_d * -(-n_c // 16), "col": n_d * -(-n_r // 16), "depth": (n_c // 2) * (n_r // 8)}
            for dimension in model.DIMENSIONS:
                dispatch = model.dispatch_lines(shape, dimension)
                slots = slot_lines(shape, dimension)
                self.assertEqual(dispatch.slots, expected_slots[dimension])
                self.assertEqual(len(slots), dispatch.slots)
                order = [(k, e, line) for k, lines in enumerate(slots) for e, line in enumerate(lines) if line is not None]
                self.assertEqual([(int(k), int(e)) for k, e in zip(dispatch.slot, dispatch.engine)], [(k, e) for k, e, _ in order])
                self.assertEqual([tuple(int(v) for v in pair) for pair in dispatch.coordinates], [line for _, _, line in order])
                second = n_c if dimension == "row" else n_r
                self.assertEqual(list(dispatch.line), [a * second + b for a, b in dispatch.coordinates] if dimension != "depth" else [r * n_r + c for r, c in dispatch.coordinates])
                self.assertEqual(sorted(dispatch.line), list(range({"row": n_d * n_c, "col": n_d * n_r, "depth": n_c * n_r}[dimension])))

        # 40 rows a plane: the third group of each plane holds eight rows
        dispatch = model.dispatch_lines((40, 40, 40), "row")
        self.assertEqual(dispatch.slots, 120)
        self.assertEqual(int((dispatch.slot == 2).sum()), 8)
        self.assertEqual(int(dispatch.slot[40]), 3)

    def test_round_trips(self):
        rng = np.random.default_rng(62)
        for shape in SHAPES_3D:
            for p in (3, 5):
                user, word, llr = noisy_block_3d(shape, rng, 0.5)
                desc = desc_3d(shape, p=p, reduced_p=3)
                result = model.decode_block(llr, np.zeros(shape, dtype=bool), desc)
                label = (shape, p)
                self.assertTrue(result.success, label)
                self.assertGreater(result.half_iters, 0, label)
                self.assertTrue(np.array_equal(result.decisions, word), label)
                self.assertTrue(np.array_equal(result.user_bits, user), label)
                self.assertEqual(result.corrected_bits, int(((llr < 0) != word).sum()), label)
                self.assertEqual([half.dimension for half in result.halves], [("row", "col", "depth")[h % 3] for h in range(result.half_iters)])
                self.assertEqual((result.third_dimension, result.fail_depth_count, result.fail_plane_map), (True, 0, 0))
                beats = model.decoded_output_beats(result)
                data = model.decoded_data_beats(desc)
                self.assertEqual(data, -(-user.size // 64))
                self.assertEqual(len(beats), data + 12)
                bits = model.unpack_bits([b["tdata"] for b in beats[:data]], user.size)
                self.assertTrue(np.array_equal(bits, user.ravel()), label)

    def test_streams_end_to_end(self):
        rng = np.random.default_rng(63)
        for shape, stride, offset in (((40, 40, 40), 3, 77), ((48, 40, 32), 13, 255), ((32, 32, 64), 1, 0)):
            enc = enc_desc_3d(shape, stride=stride, offset=offset, tag=0x3D)
            desc = desc_3d(shape, stride=stride, offset=offset)
            n_d, n_c, n_r = shape
            user = rng.integers(0, 2, model.user_shape(enc)).astype(np.uint8)

            # encoder input and output
            inputs = model.encoder_input_beats(user)
            self.assertEqual(len(inputs), -(-user.size // 64))
            taken, framing = model.encoder_user_bits_from_beats(inputs, enc)
            self.assertFalse(framing)
            self.assertTrue(np.array_equal(taken, user))
            word = model.encode_block(taken, enc)
            out = model.encoder_output_beats(word, enc)
            per_line = -(-n_r // 64)
            self.assertEqual(len(out), n_d * n_c * per_line)
            self.assertEqual((out[0]["tuser"], out[-1]["tlast"]), (1, 1))
            received = np.zeros(word.shape, dtype=np.uint8)
            for line in range(n_d * n_c):
                flat = (offset + stride * line) % (n_d * n_c)
                received[flat // n_c, flat % n_c] = model.unpack_bits([b["tdata"] for b in out[line * per_line : (line + 1) * per_line]], n_r)
            self.assertTrue(np.array_equal(received, word), shape)

            # channel, LLR input and decoder
            soft = np.clip(np.rint(6 * (1.0 - 2.0 * received + 0.5 * rng.standard_normal(shape))), -64, 63).astype(np.int64)
            erased = rng.random(shape) < 0.01
            filler = rng.integers(0, 256, (n_d, n_c, 8)).astype(np.uint8)
            beats = model.llr_stream_beats(soft, erased, desc, filler=filler)
            lanes = lanes_of_frame(beats, n_d * n_c, n_r)
            for line in (0, 1, n_d * n_c - 1):
                flat = (offset + stride * line) % (n_d * n_c)
                z, r = divmod(flat, n_c)
                self.assertTrue(np.array_equal(lanes[line], (soft[z, r] & 0x7F) | np.where(erased[z, r], 0x80, 0)))
            view = model.formatter_view(beats, desc)
            self.assertFalse(view["framing_error"])
            self.assertTrue(np.array_equal(view["erased"], erased))
            self.assertTrue(np.array_equal(view["llr"], np.where(erased, 0, np.clip(soft, -31, 31))))
            result = model.decode_block(view["llr"], view["erased"], dict(desc, framing_error=view["framing_error"]))
            self.assertTrue(result.success, shape)
            decoded = model.decoded_output_beats(result)
            data = model.decoded_data_beats(desc)
            self.assertTrue(np.array_equal(model.unpack_bits([b["tdata"] for b in decoded[:data]], user.size).reshape(user.shape), user))

            # a short frame leaves the rest erased
            cut = [dict(b) for b in beats[:100]]
            cut[-1]["tlast"] = 1
            view = model.formatter_view(cut, desc)
            self.assertTrue(view["framing_error"])
            lines_in = -(-100 // -(-n_r // 16))
            missing = [(offset + stride * line) % (n_d * n_c) for line in range(lines_in, n_d * n_c)]
            self.assertTrue(view["erased"].reshape(-1, n_r)[missing].all())

    def test_return_frames(self):
        rng = np.random.default_rng(64)
        shape = (40, 40, 40)
        _, word, llr = noisy_block_3d(shape, rng, 0.95)
        desc = desc_3d(shape, early_term_en=0, return_en=1, stride=7, offset=5, alpha_table=[12, 14, 15, 15, 15, 15, 15, 15], beta_table=[6, 7, 8, 8, 9, 9, 10, 10])
        erased = np.zeros(shape, dtype=bool)
        full = model.decode_block(llr, erased, dict(desc, max_half_iters=8))
        self.assertFalse(full.success)
        extrinsics = [half.extrinsics for half in full.halves]
        for limit in (0, 1, 2, 3, 4, 8):
            result = model.decode_block(llr, erased, dict(desc, max_half_iters=limit))
            self.assertEqual((result.half_iters, result.return_frame), (limit, True))
            expected = np.zeros(shape, dtype=np.int64)
            for h in range(max(0, limit - 2), limit):
                expected += extrinsics[h]
            expected = np.clip(expected, -31, 31)
            self.assertTrue(np.array_equal(result.return_values, expected), limit)
            beats = model.return_beats(result, desc)
            lanes = lanes_of_frame(beats, 1600, 40)
            values = np.where(lanes & 0x40, lanes - 128, lanes)
            flat = [(5 + 7 * line) % 1600 for line in range(1600)]
            self.assertTrue(np.array_equal(values, expected.reshape(1600, 40)[flat]), limit)
            self.assertFalse((lanes & 0x80).any())
        self.assertGreater(int((np.abs(extrinsics[6] + extrinsics[7]) > 31).sum()), 0)

        # no frame on success
        _, _, clean = noisy_block_3d(shape, rng, 0.4)
        done = model.decode_block(clean, erased, dict(desc, early_term_en=1))
        self.assertTrue(done.success and not done.return_frame)
        self.assertEqual(model.return_beats(done, desc), [])

    def test_clean_block_zero_iterations(self):
        rng = np.random.default_rng(65)
        for shape in SHAPES_3D:
            _, word = random_block_3d(shape, rng)
            llr = codeword_soft(word, 20)
            erased = np.zeros(shape, dtype=bool)
            result = model.decode_block(llr, erased, desc_3d(shape))
            self.assertEqual((result.half_iters, result.success, result.enable_cycles, result.corrected_bits), (0, True, 0, 0))
            self.assertTrue(np.array_equal(result.decisions, word))
            words = model.status_words(result.status())
            self.assertEqual(len(words), 12)
            self.assertEqual((words[0] >> 28) & 1, 1)
            self.assertEqual((words[1] >> 20, words[11]), (0, 0))

            # one error anywhere leaves the zero-iteration exit
            flipped = llr.copy()
            flipped[1, 2, 3] = -flipped[1, 2, 3]
            one = model.decode_block(flipped, erased, desc_3d(shape))
            self.assertTrue(one.success)
            self.assertGreater(one.half_iters, 0)
            self.assertEqual(one.corrected_bits, 1)

    def test_load_check_status(self):
        rng = np.random.default_rng(66)
        shape = (48, 40, 32)
        _, word = random_block_3d(shape, rng)
        llr = codeword_soft(word, 10)
        for z, r, c in ((0, 0, 0), (5, 7, 9), (5, 8, 9), (47, 39, 31), (20, 3, 30)):
            llr[z, r, c] = -llr[z, r, c]

        # a row codeword added to row (30, 10) fails four columns of plane 30 and no row
        support = weight_four_support(model.row_code_of(desc_3d(shape)))
        llr[30, 10, support] = -llr[30, 10, support]
        result = model.decode_block(llr, np.zeros(shape, dtype=bool), desc_3d(shape, max_half_iters=0))
        self.assertEqual(result.half_iters, 0)
        self.assertFalse(result.success)
        valid = galois_validity((llr < 0).astype(np.uint8), desc_3d(shape))
        self.assertEqual((result.fail_row_count, result.fail_col_count, result.fail_depth_count), (5, 8, 9))
        self.assertEqual(result.fail_plane_map, (1 << 0) | (1 << 5) | (1 << 20) | (1 << 30) | (1 << 47))
        self.check_status(result, valid)

    def check_status(self, result, valid):
        fail_rows, fail_cols, fail_depth = ~valid["row"], ~valid["col"], ~valid["depth"]
        self.assertEqual(result.fail_row_count, int(fail_rows.sum()))
        self.assertEqual(result.fail_col_count, int(fail_cols.sum()))
        self.assertEqual(result.fail_depth_count, int(fail_depth.sum()))
        self.assertEqual(result.fail_row_map, bit_map(fail_rows.any(axis=0)))
        self.assertEqual(result.fail_col_map, bit_map(fail_cols.any(axis=0)))
        self.assertEqual(result.fail_plane_map, bit_map(fail_rows.any(axis=1) | fail_cols.any(axis=1)))

        # beats and registers
        words = model.status_words(result.status())
        self.assertEqual(len(words), 12)
        self.assertEqual((words[0] >> 28) & 1, 1)
        self.assertEqual((words[1] >> 20) & 0xFFF, result.fail_depth_count)
        self.assertEqual((words[1] >> 32) & 0xFFF, result.fail_row_count)
        self.assertEqual((words[1] >> 48) & 0xFFF, result.fail_col_count)
        self.assertEqual(words[3] | words[4] << 64, result.fail_row_map)
        self.assertEqual(words[7] | words[8] << 64, result.fail_col_map)
        self.assertEqual(words[11], result.fail_plane_map)
        self.assertEqual(model.status_from_words(words), result.status())
        registers = model.last_status_registers(result.status())
        self.assertEqual(len(registers), 24)
        self.assertEqual((registers[22], registers[23]), (result.fail_plane_map & 0xFFFFFFFF, result.fail_plane_map >> 32))
        self.assertEqual(model.last_status_range(result.status()), registers)
        beats = model.decoded_output_beats(result)
        self.assertEqual([b["tuser"] for b in beats[-12:]], [2] * 12)
        self.assertEqual([b["tlast"] for b in beats], [0] * (len(beats) - 1) + [1])
        self.assertEqual([b["tdata"] for b in beats[-12:]], words)

    def test_failing_status_maps(self):
        rng = np.random.default_rng(67)
        for shape in ((40, 40, 40), (64, 32, 32)):
            _, word, llr = noisy_block_3d(shape, rng, 0.9)
            result = model.decode_block(llr, np.zeros(shape, dtype=bool), desc_3d(shape))
            self.assertFalse(result.success or result.erasure_overload)
            self.assertGreater(result.fail_row_count + result.fail_col_count + result.fail_depth_count, 0)
            self.check_status(result, galois_validity(result.decisions, desc_3d(shape)))

    def test_half_iterations(self):
        rng = np.random.default_rng(68)
        shape = (32, 32, 64)
        _, word, llr = noisy_block_3d(shape, rng, 0.6)
        desc = desc_3d(shape, p=5, reduced_p=3, reduce_threshold=500, skip_threshold=6)
        result = model.decode_block(llr, np.zeros(shape, dtype=bool), desc, details=True)
        self.assertGreaterEqual(result.half_iters, 4)
        codes = codes_3d(desc)
        previous = np.zeros(shape, dtype=np.int64)
        reduced = False
        for half in result.halves:
            h = half.index
            dimension = ("row", "col", "depth")[h % 3]
            self.assertEqual(half.dimension, dimension)
            self.assertEqual(half.p, 3 if reduced else 5)

            # the lines by hand in their natural order, reading the extrinsics of h-1
            n_d, n_c, n_r = shape
            views = {
                "row": lambda a: a.reshape(n_d * n_c, n_r),
                "col": lambda a: np.swapaxes(a, 1, 2).reshape(n_d * n_r, n_c),
                "depth": lambda a: np.moveaxis(a, 0, 2).reshape(n_c * n_r, n_d),
            }
            view = views[dimension]
            batch = model.decode_lines(view(llr), view(previous), codes[dimension], half.p, skip_en=True, skip_threshold=6, alpha=desc["alpha_table"][h], beta=desc["beta_table"][h], first_half=(h == 0))
            self.assertTrue(np.array_equal(view(half.decisions), batch.decision), h)
            self.assertTrue(np.array_equal(view(half.extrinsics), batch.ext), h)
            line = half.dispatch.line
            for name in ("codeword", "skip_eligible", "skipped", "diff_count"):
                self.assertTrue(np.array_equal(getattr(half, name), getattr(batch, name)[line]), (h, name))
            self.assertEqual([entry.decision.tolist() for entry in half.lines[:20]], batch.decision[line[:20]].tolist())

            # validity, reduction and the enable count
            valid = galois_validity(half.decisions, desc)
            self.assertTrue(np.array_equal(half.row_valid, valid["row"]))
            self.assertTrue(np.array_equal(half.col_valid, valid["col"]))
            self.assertTrue(np.array_equal(half.depth_valid, valid["depth"]))
            failing = sum(int((~flags).sum()) for flags in valid.values())
            self.assertEqual(half.failing, failing)
            skipped = {tuple(int(v) for v in pair): bool(flag) for pair, flag in zip(half.dispatch.coordinates, half.skipped)}
            self.assertEqual(half.enable_cycles, marked_enable_cycles_3d(shape, dimension, half.p, skipped), h)
            reduced = reduced or failing <= 500
            previous = half.extrinsics
        self.assertTrue(any(half.skipped.any() for half in result.halves))
        self.assertTrue(any(half.p == 3 for half in result.halves))
        self.assertTrue(result.success)
        self.assertEqual(result.enable_cycles, sum(half.enable_cycles for half in result.halves))

    def test_enable_count_half_groups(self):
        # 40 rows and 40 columns a plane leave engines 8 to 15 idle in every third slot
        rng = np.random.default_rng(69)
        shape = (40, 40, 40)
        for dimension in model.DIMENSIONS:
            dispatch = model.dispatch_lines(shape, dimension)
            for density in (0.0, 0.5, 1.0):
                skipped = rng.random(dispatch.line.size) < density
                by_line = {tuple(int(v) for v in pair): bool(flag) for pair, flag in zip(dispatch.coordinates, skipped)}
                for p in (3, 5):
                    self.assertEqual(model.dispatch_enable_cycles(dispatch, 40, p, skipped), marked_enable_cycles_3d(shape, dimension, p, by_line), (dimension, density, p))

    def test_r19_scattered_erasures(self):
        rng = np.random.default_rng(70)
        shape = (40, 40, 40)
        desc = desc_3d(shape)
        codes = codes_3d(desc)
        for block in range(40):
            _, word = random_block_3d(shape, rng)
            erased = rng.random(shape) < 0.025
            llr = np.where(erased, 0, codeword_soft(word, 12))
            state = model.erasure_state_3d(erased, codes["row"], codes["col"], codes["depth"])
            self.assertFalse(state.overload, block)
            self.assertGreater(int(state.heavy_rows.sum()), 0)
            result = model.decode_block(llr, erased, desc)
            self.assertTrue(result.success and not result.erasure_overload, block)
            self.assertTrue(np.array_equal(result.decisions, word), block)

    def test_r19_erased_box(self):
        rng = np.random.default_rng(71)
        shape = (40, 40, 40)
        desc = desc_3d(shape)
        _, word = random_block_3d(shape, rng)
        erased = np.zeros(shape, dtype=bool)
        erased[10:14, 20:24, 30:34] = True
        llr = np.where(erased, 0, codeword_soft(word, 12))
        result = model.decode_block(llr, erased, desc)
        self.assertTrue(result.erasure_overload)
        self.assertFalse(result.success)
        self.assertEqual((result.fail_row_count, result.fail_col_count, result.fail_depth_count), (16, 16, 16))
        self.assertEqual((result.fail_row_map, result.fail_col_map, result.fail_plane_map), (0xF << 20, 0xF << 30, 0xF << 10))
        self.assertEqual(cells_of(result.dead_rows), {(z, r) for z in range(10, 14) for r in range(20, 24)})
        self.assertEqual(cells_of(result.dead_depth), {(r, c) for r in range(20, 24) for c in range(30, 34)})

        # the all-zero block is a codeword at load, so it leaves at once and reports the dead lines
        zero = model.decode_block(np.where(erased, 0, 12), erased, desc)
        self.assertEqual((zero.half_iters, zero.success, zero.erasure_overload), (0, False, True))
        self.assertEqual((zero.fail_row_count, zero.fail_col_count, zero.fail_depth_count, zero.fail_plane_map), (16, 16, 16, 0xF << 10))

        # a box one plane thinner has three erasures in every column
        thin = erased.copy()
        thin[13] = False
        self.assertFalse(model.decode_block(np.where(thin, 0, codeword_soft(word, 12)), thin, desc).erasure_overload)

    def test_r19_erased_plane(self):
        rng = np.random.default_rng(72)
        for shape in ((40, 40, 40), (64, 32, 32)):
            desc = desc_3d(shape)
            _, word = random_block_3d(shape, rng)
            for name, index in (("plane", np.s_[7, :, :]), ("row slab", np.s_[:, 7, :]), ("column slab", np.s_[:, :, 7])):
                erased = np.zeros(shape, dtype=bool)
                erased[index] = True
                llr = np.where(erased, 0, codeword_soft(word, 12))
                result = model.decode_block(llr, erased, desc)
                label = (shape, name)
                self.assertFalse(result.erasure_overload, label)
                self.assertTrue(result.success, label)
                self.assertTrue(np.array_equal(result.decisions, word), label)

    def test_hidden_codeword_is_overload(self):
        shape = (40, 40, 40)
        desc = desc_3d(shape)
        codes = codes_3d(desc)
        supports = {dimension: weight_four_support(code) for dimension, code in codes.items()}
        erased = np.zeros(shape, dtype=bool)
        erased[np.ix_(supports["depth"], supports["col"], supports["row"])] = True

        # the product of three weight-4 lines is a codeword hidden in the erasures
        hidden = erased.astype(np.uint8)
        self.assertTrue(all(flags.all() for flags in galois_validity(hidden, desc).values()))
        state = model.erasure_state_3d(erased, codes["row"], codes["col"], codes["depth"])
        self.assertTrue(state.overload)
        self.assertEqual((int(state.dead_rows.sum()), int(state.dead_cols.sum()), int(state.dead_depth.sum())), (16, 16, 16))

    def test_dead_rows_below_threshold(self):
        # 7 dead rows beside 16 dead columns and 20 dead depth lines
        shape = (40, 40, 40)
        codes = codes_3d(desc_3d(shape))
        erased = np.zeros(shape, dtype=bool)
        erased[0, 0:4, 0:16] = True
        erased[1:4, 0, 0:16] = True
        for r in range(1, 4):
            erased[1:4, r, 4 * (r - 1) : 4 * r] = True
        erased[1:4, 0:4, 16:20] = True
        erased[0, 0, 16:20] = True
        state = model.erasure_state_3d(erased, codes["row"], codes["col"], codes["depth"])
        self.assertEqual((int(state.dead_rows.sum()), int(state.dead_cols.sum()), int(state.dead_depth.sum())), (7, 16, 20))
        self.assertFalse(state.overload)
        dead_rows, dead_cols, dead_depth, overload = peeling_by_loops(erased, 4, 4, 4)
        self.assertEqual((cells_of(state.dead_rows), cells_of(state.dead_cols), cells_of(state.dead_depth), overload), (dead_rows, dead_cols, dead_depth, False))

    def test_peeling_rule(self):
        rng = np.random.default_rng(73)
        shape = (40, 40, 40)
        codes = codes_3d(desc_3d(shape))
        patterns = []
        for density in (0.025, 0.08, 0.2):
            patterns.append(rng.random(shape) < density)
        box = np.zeros(shape, dtype=bool)
        box[0:5, 3:7, 35:40] = True
        patterns.append(box | (rng.random(shape) < 0.03))
        staggered = np.zeros(shape, dtype=bool)
        for k in range(6):
            staggered[2 * k : 2 * k + 4, k : k + 4, 3 * k : 3 * k + 4] = True
        patterns.append(staggered)
        overloads = 0
        for index, erased in enumerate(patterns):
            state = model.erasure_state_3d(erased, codes["row"], codes["col"], codes["depth"])
            dead_rows, dead_cols, dead_depth, overload = peeling_by_loops(erased, 4, 4, 4)
            self.assertEqual(cells_of(state.dead_rows), dead_rows, index)
            self.assertEqual(cells_of(state.dead_cols), dead_cols, index)
            self.assertEqual(cells_of(state.dead_depth), dead_depth, index)
            self.assertEqual(state.overload, overload, index)
            overloads += overload
        self.assertGreater(overloads, 0)
        self.assertLess(overloads, len(patterns))

    def test_hints(self):
        shape = (32, 32, 64)
        desc = desc_3d(shape, hint_en=1, tracks_minus_one=6, stride=9, offset=100)
        records = [(0b1010011, 500, 4000), (1 << 6, 0, 0xFFFF), (0xFFFFFFFF, 9000, 9010)]
        erased = model.hint_erasures(records, desc)
        self.assertEqual(erased.shape, shape)
        reference = scalar_hints(records, 1024, 64, 7, 9, 100).reshape(shape)
        self.assertTrue(np.array_equal(erased, reference))
        self.assertGreater(int(erased.sum()), 0)

        soft = np.full(shape, 6, dtype=np.int64)
        view = model.formatter_view(model.llr_stream_beats(soft, np.zeros(shape, dtype=bool), desc), desc, {"records": records})
        self.assertTrue(np.array_equal(view["erased"], reference))
        self.assertEqual(view["hinted_count"], int(reference.sum()))

    def test_two_dimensions_unchanged(self):
        rng = np.random.default_rng(74)
        word, llr = noisy_block(rng, 0, 0.8)
        erased = rng.random(word.shape) < 0.02
        llr = np.where(erased, 0, llr)
        plain = block_desc(0, return_en=1, stride=3, offset=5)
        ignored = dict(plain, depth_code=0, depth_short=31)
        a = model.decode_block(llr, erased, plain)
        b = model.decode_block(llr, erased, ignored)
        self.assertEqual(a.status(), b.status())
        self.assertTrue(np.array_equal(a.decisions, b.decisions))
        self.assertEqual(model.decoded_output_beats(a), model.decoded_output_beats(b))
        self.assertEqual(model.return_beats(a, plain), model.return_beats(b, ignored))
        self.assertEqual(model.push_refusals(ignored), [])
        self.assertEqual(model.dec_descriptor_registers(plain), model.dec_descriptor_registers(dict(ignored, depth_short=0)))
        self.assertEqual(model.block_shape(ignored), (64, 64))

        status = a.status()
        self.assertEqual((status["third_dimension"], status["fail_depth_count"], status["fail_plane_map"]), (0, 0, 0))
        words = model.status_words(status)
        self.assertEqual(len(words), 11)
        self.assertEqual(model.decoded_output_beats(a)[-11]["tuser"], 2)
        self.assertEqual((words[0] >> 28) & 1, 0)
        self.assertEqual((words[1] >> 20) & 0xFFF, 0)
        self.assertEqual(len(model.last_status_registers(status)), 22)
        self.assertEqual(model.last_status_range(status)[22:], [0, 0])
        legacy = {name: value for name, value in status.items() if name not in model.STATUS_OPTIONS}
        self.assertEqual(model.status_words(legacy), words)
        self.assertEqual(model.status_from_words(words), status)


def main():
    suite = unittest.defaultTestLoader.loadTestsFromModule(sys.modules[__name__])
    result = unittest.TextTestRunner(verbosity=2).run(suite)
    failed = len(result.failures) + len(result.errors) + len(result.skipped) + len(result.unexpectedSuccesses)
    passed = result.testsRun - failed
    print("{} passed, {} failed".format(passed, failed))
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())

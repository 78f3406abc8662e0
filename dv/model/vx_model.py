"""Bit-exact transaction-level model of the Vauxite-TPC decoder and encoder.

Array conventions: a block is an (n_c, n_r) array in row order, element
[row, column], and a block with a depth code an (n_d, n_c, n_r) array,
element [plane, row, column]. Bit values are uint8 0/1, soft values are
plain ints.
Maps of failing lines are Python ints, bit i standing for line i.
"""

import math
from dataclasses import dataclass, field
from typing import Optional

import numpy as np

LLR_MAX = 31
MAX_LRP = 5
MAX_HALF_ITERS = 8
NUM_ENGINES = 16
LANES = 8
ENGINE_STAGE_TAIL = 16
NO_METRIC = 1 << 12

# status beats: field, beat, lowest bit, width
STATUS_LAYOUT = (
    ("tag", 0, 0, 16),
    ("half_iters", 0, 16, 4),
    ("success", 0, 20, 1),
    ("erasure_overload", 0, 21, 1),
    ("framing_error", 0, 22, 1),
    ("return_frame", 0, 23, 1),
    ("hint_framing", 0, 24, 1),
    ("hint_mismatch", 0, 25, 1),
    ("row_only", 0, 26, 1),
    ("rows_valid", 0, 27, 1),
    ("third_dimension", 0, 28, 1),
    ("corrected_bits", 0, 32, 17),
    ("erasure_count", 1, 0, 17),
    ("fail_depth_count", 1, 20, 12),
    ("fail_row_count", 1, 32, 12),
    ("fail_col_count", 1, 48, 12),
    ("enable_cycles", 2, 0, 32),
    ("hinted_count", 2, 32, 17),
    ("fail_row_map", 3, 0, 256),
    ("fail_col_map", 7, 0, 256),
    ("fail_plane_map", 11, 0, 64),
)
STATUS_FIELDS = tuple(name for name, _, _, _ in STATUS_LAYOUT)
STATUS_BEATS = 11
STATUS_BEATS_3D = 12
LAST_STATUS_REGISTERS = 2 * STATUS_BEATS_3D

# a 2D status record may leave these out
STATUS_OPTIONS = ("third_dimension", "fail_depth_count", "fail_plane_map")
OUT_BEAT_BITS = 64
IN_LANES = 16
SHORT_UNIT = 8

# third dimension
MAX_POSITIONS = 1 << 16
DEPTH_CODES = {1: 0, 2: 1, 3: 2}

# row map of a row-only block
MAX_ROWS = 256
ROW_MAP_REGISTERS = 8

# hint input
HINT_RECORDS = 8
HINT_COUNT_MAX = 15
MAX_TRACKS = 32


class Code:
    """Extended BCH component code with its field tables. A shortened code
    shares the field tables of its parent and keeps the parent's d."""

    def __init__(self, field_code, n, k, m, t, d, poly):
        self.field_code = field_code
        self.n = n
        self.k = k
        self.m = m
        self.t = t
        self.d = d
        self.poly = poly
        self.q = (1 << m) - 1
        self.shortening = 0
        self.parent = self
        self._shortened = {0: self}

        # field tables
        self.exp = np.zeros(2 * self.q, dtype=np.int64)
        self.log = np.full(1 << m, -1, dtype=np.int64)
        value = 1
        for i in range(self.q):
            self.exp[i] = value
            self.exp[i + self.q] = value
            self.log[value] = i
            value <<= 1
            if value >> m:
                value ^= poly
        assert len(set(self.exp[: self.q].tolist())) == self.q

        # position elements
        positions = np.arange(n - 1)
        self.element = self.exp[(n - 2 - positions) % self.q].copy()
        self.element_cubed = self.exp[(3 * (n - 2 - positions)) % self.q].copy()
        self.position_of = np.full(1 << m, -1, dtype=np.int64)
        self.position_of[self.element] = positions

        # quadratic roots of y^2 + y = c
        self.trace = np.array([self._trace(c) for c in range(1 << m)], dtype=np.int64)
        self.quadratic_root = np.full(1 << m, -1, dtype=np.int64)
        for y in range(1 << m):
            c = self.mul(y, y) ^ y
            if self.quadratic_root[c] < 0:
                self.quadratic_root[c] = y

        # generator and systematic parity rows
        self.generator = self._generator()
        self.parity_matrix = self._parity_matrix()

    @property
    def short_max(self):
        return self.n // (2 * SHORT_UNIT)

    def shortened(self, shortening):
        """The code with the first 8 * shortening data positions dropped."""
        shortening = int(shortening)
        parent = self.parent
        if self is not parent:
            return parent.shortened(self.shortening + shortening)
        if not 0 <= shortening <= parent.short_max:
            raise ValueError("shortening {} outside 0..{} for n={}".format(shortening, parent.short_max, parent.n))
        if shortening not in parent._shortened:
            parent._shortened[shortening] = ShortenedCode(parent, shortening)
        return parent._shortened[shortening]

    def mul(self, a, b):
        a = np.asarray(a, dtype=np.int64)
        b = np.asarray(b, dtype=np.int64)
        product = self.exp[(self.log[a] + self.log[b]) % self.q]
        return np.where((a == 0) | (b == 0), 0, product)

    def div(self, a, b):
        a = np.asarray(a, dtype=np.int64)
        b = np.asarray(b, dtype=np.int64)
        quotient = self.exp[(self.log[a] - self.log[b]) % self.q]
        return np.where(a == 0, 0, quotient)

    def cube(self, a):
        a = np.asarray(a, dtype=np.int64)
        return np.where(a == 0, 0, self.exp[(3 * self.log[a]) % self.q])

    def _trace(self, c):
        total = 0
        value = c
        for _ in range(self.m):
            total ^= value
            value = int(self.mul(value, value))
        assert total in (0, 1)
        return total

    def _minimal_poly(self, exponent):
        conjugates = []
        e = exponent % self.q
        while e not in conjugates:
            conjugates.append(e)
            e = (2 * e) % self.q
        # coefficients over the field, lowest power first
        coefficients = [1]
        for e in conjugates:
            root = int(self.exp[e])
            shifted = [0] + coefficients
            scaled = [int(self.mul(root, c)) for c in coefficients] + [0]
            coefficients = [a ^ b for a, b in zip(shifted, scaled)]
        assert all(c in (0, 1) for c in coefficients)
        return coefficients

    def _generator(self):
        generator = self._minimal_poly(1)
        if self.t == 2:
            other = self._minimal_poly(3)
            product = [0] * (len(generator) + len(other) - 1)
            for i, a in enumerate(generator):
                for j, b in enumerate(other):
                    product[i + j] ^= a & b
            generator = product
        assert len(generator) - 1 == self.n - 1 - self.k
        return generator

    def _parity_matrix(self):
        # row i holds x^(n-2-i) mod g, parity position k+q being x^(n-2-k-q)
        degree = self.n - 1 - self.k
        remainders = []
        current = [1] + [0] * (degree - 1)
        for _ in range(self.n - 1):
            remainders.append(current)
            top = current[degree - 1]
            current = [0] + current[: degree - 1]
            if top:
                current = [a ^ b for a, b in zip(current, self.generator[:degree])]
        matrix = np.zeros((self.k, degree), dtype=np.uint8)
        for i in range(self.k):
            remainder = remainders[self.n - 2 - i]
            for q in range(degree):
                matrix[i, q] = remainder[degree - 1 - q]
        return matrix


class ShortenedCode(Code):
    """Parent code without its first s = 8 * shortening positions. Position j
    keeps the element of parent position j + s, so X(j) = alpha^(n'-2-j)."""

    def __init__(self, parent, shortening):
        dropped = SHORT_UNIT * shortening
        self.field_code = parent.field_code
        self.n = parent.n - dropped
        self.k = parent.k - dropped
        self.m = parent.m
        self.t = parent.t
        self.d = parent.d
        self.poly = parent.poly
        self.q = parent.q
        self.shortening = shortening
        self.parent = parent
        self.exp = parent.exp
        self.log = parent.log
        self.trace = parent.trace
        self.quadratic_root = parent.quadratic_root
        self.generator = parent.generator
        self.element = parent.element[dropped:].copy()
        self.element_cubed = parent.element_cubed[dropped:].copy()
        self.parity_matrix = parent.parity_matrix[dropped:].copy()

        # elements of dropped positions name no position
        self.position_of = np.where(parent.position_of >= dropped, parent.position_of - dropped, -1)


CODES = {
    0: Code(0, 64, 57, 6, 1, 4, 0b1000011),
    1: Code(1, 128, 120, 7, 1, 4, 0b10001001),
    2: Code(2, 256, 239, 8, 2, 6, 0b100011101),
}


def _code(code, shortening=0):
    code = code if isinstance(code, Code) else CODES[int(code)]
    return code.shortened(shortening) if shortening else code


def line_n(code, shortening=0):
    return _code(code, shortening).n


def line_k(code, shortening=0):
    return _code(code, shortening).k


# component encoding and syndromes


def encode_lines(data_bits, code, shortening=0):
    """Systematic encoding of an (L, k) array of data bits into (L, n)."""
    code = _code(code, shortening)
    data = np.asarray(data_bits, dtype=np.uint8) & 1
    parity = (data.astype(np.int64) @ code.parity_matrix.astype(np.int64)) & 1
    body = np.concatenate([data, parity.astype(np.uint8)], axis=-1)
    extension = body.sum(axis=-1, keepdims=True) & 1
    return np.concatenate([body, extension.astype(np.uint8)], axis=-1)


def encode_line(data_bits, code, shortening=0):
    return encode_lines(np.asarray(data_bits)[None, :], code, shortening)[0]


def syndromes_lines(bits, code, shortening=0):
    """S1, S3 (zero for t=1) and parity of an (L, n) array of hard lines."""
    code = _code(code, shortening)
    bits = np.asarray(bits, dtype=np.uint8)
    body = bits[..., : code.n - 1].astype(bool)
    s1 = np.bitwise_xor.reduce(np.where(body, code.element, 0), axis=-1)
    if code.t == 2:
        s3 = np.bitwise_xor.reduce(np.where(body, code.element_cubed, 0), axis=-1)
    else:
        s3 = np.zeros_like(s1)
    parity = bits.sum(axis=-1).astype(np.int64) & 1
    return s1, s3, parity


def syndromes(bits, code, shortening=0):
    s1, s3, parity = syndromes_lines(np.asarray(bits)[None, :], code, shortening)
    return int(s1[0]), int(s3[0]), int(parity[0])


def is_codeword_lines(bits, code, shortening=0):
    s1, s3, parity = syndromes_lines(bits, code, shortening)
    return (s1 == 0) & (s3 == 0) & (parity == 0)


def solve(s1, s3, code, shortening=0):
    """Solver over arrays of syndromes.

    Returns (ok, first, second), the positions -1 where absent. A locator
    that names a dropped position of a shortened code fails the pattern.
    """
    code = _code(code, shortening)
    s1 = np.asarray(s1, dtype=np.int64)
    s3 = np.asarray(s3, dtype=np.int64)
    first = np.where(s1 != 0, code.position_of[s1], -1)
    second = np.full_like(s1, -1)
    if code.t == 1:
        ok = (s1 == 0) | (first >= 0)
        return ok, np.where(ok, first, -1), second

    ok = np.ones(s1.shape, dtype=bool)
    s1_cubed = code.cube(s1)
    two_errors = (s1 != 0) & (s3 != s1_cubed)
    ok &= ~((s1 == 0) & (s3 != 0))
    ok &= ~((s1 != 0) & ~two_errors & (first < 0))
    c = code.div(s3, np.where(s1 == 0, 1, s1_cubed)) ^ 1
    c = np.where(two_errors, c, 0)
    solvable = code.trace[c] == 0
    ok &= ~(two_errors & ~solvable)
    y0 = code.quadratic_root[np.where(solvable, c, 0)]
    locator0 = code.mul(s1, y0)
    locator1 = code.mul(s1, y0 ^ 1)
    use_two = two_errors & solvable
    first = np.where(use_two, code.position_of[locator0], first)
    second = np.where(use_two, code.position_of[locator1], second)
    ok &= ~(use_two & ((first < 0) | (second < 0)))
    first = np.where(ok, first, -1)
    second = np.where(ok, second, -1)
    return ok, first, second


def hard_decode_lines(bits, code, shortening=0):
    """Algebraic decoding of hard lines: corrections below n-1, then the
    extension bit recomputed. Returns (decoded, ok)."""
    code = _code(code, shortening)
    bits = np.array(bits, dtype=np.uint8)
    s1, s3, _ = syndromes_lines(bits, code)
    ok, first, second = solve(s1, s3, code)
    rows = np.arange(bits.shape[0])
    for position in (first, second):
        mask = position >= 0
        bits[rows[mask], position[mask]] ^= 1
    bits[:, code.n - 1] = bits[:, : code.n - 1].sum(axis=1) & 1
    return bits, ok


# chase decoding of lines


@dataclass
class LineConfig:
    code: int
    p: int
    skip_en: bool = False
    skip_threshold: int = 0
    alpha: int = 0
    beta: int = 0
    first_half: bool = False
    shortening: int = 0


_NO_DEFAULT = object()


def _config_value(cfg, name, default=_NO_DEFAULT):
    if isinstance(cfg, dict):
        return cfg[name] if default is _NO_DEFAULT else cfg.get(name, default)
    return getattr(cfg, name) if default is _NO_DEFAULT else getattr(cfg, name, default)


def saturate(value):
    return np.clip(value, -LLR_MAX, LLR_MAX)


@dataclass
class LineBatch:
    """Results of decoding L lines at once."""

    soft_input: np.ndarray
    hard: np.ndarray
    reliability: np.ndarray
    least_reliable: np.ndarray
    decision: np.ndarray
    ext: np.ndarray
    codeword: np.ndarray
    skip_eligible: np.ndarray
    skipped: np.ndarray
    diff_count: np.ndarray
    any_valid: np.ndarray
    pattern_valid: np.ndarray
    pattern_bits: np.ndarray
    pattern_metric: np.ndarray
    decision_index: np.ndarray
    decision_metric: np.ndarray
    competitor: np.ndarray


def decode_lines(R, E, code, p, skip_en=False, skip_threshold=0, alpha=0, beta=0, first_half=False, shortening=0):
    """Decode an (L, n) set of lines of one half-iteration."""
    code = _code(code, shortening)
    n = code.n
    R = np.asarray(R, dtype=np.int64)
    E = np.zeros_like(R) if first_half else np.asarray(E, dtype=np.int64)
    assert R.shape[-1] == n and 3 <= p <= MAX_LRP
    num_lines = R.shape[0]
    rows = np.arange(num_lines)
    num_patterns = 1 << p

    # soft input and hard line
    soft = saturate(R + E)
    hard = (soft < 0).astype(np.uint8)
    reliability = np.abs(soft)
    channel_hard = (R < 0).astype(np.uint8)

    # least reliable positions, ties to the lower position
    order = np.argsort(reliability, axis=1, kind="stable")
    least = order[:, :MAX_LRP]

    # base syndrome and skipping
    s1, s3, parity = syndromes_lines(hard, code)
    hard_codeword = (s1 == 0) & (s3 == 0) & (parity == 0)
    skip_eligible = hard_codeword & (reliability[rows, least[:, 0]] >= skip_threshold)
    skipped = skip_eligible & bool(skip_en)

    # pattern syndromes
    pattern_index = np.arange(num_patterns)
    flip = ((pattern_index[:, None] >> np.arange(p)[None, :]) & 1).astype(bool)
    pattern_s1 = np.repeat(s1[:, None], num_patterns, axis=1)
    pattern_s3 = np.repeat(s3[:, None], num_patterns, axis=1)
    for k in range(p):
        position = least[:, k]
        below = position < n - 1
        safe = np.where(below, position, 0)
        contribution1 = np.where(below, code.element[safe], 0)
        contribution3 = np.where(below, code.element_cubed[safe], 0) if code.t == 2 else 0 * contribution1
        pattern_s1 ^= np.where(flip[None, :, k], contribution1[:, None], 0)
        pattern_s3 ^= np.where(flip[None, :, k], contribution3[:, None], 0)

    # solver and candidates
    valid, first, second = solve(pattern_s1, pattern_s3, code)
    bits = np.repeat(hard[:, None, :], num_patterns, axis=1)
    line_index = np.repeat(rows[:, None], num_patterns, axis=1)
    pattern_grid = np.repeat(pattern_index[None, :], num_lines, axis=0)
    for k in range(p):
        patterns = pattern_index[flip[:, k]]
        bits[rows[:, None], patterns[None, :], least[:, k][:, None]] ^= 1
    for correction in (first, second):
        mask = correction >= 0
        bits[line_index[mask], pattern_grid[mask], correction[mask]] ^= 1
    bits[:, :, n - 1] = bits[:, :, : n - 1].sum(axis=2, dtype=np.uint8) & 1
    changed = bits != hard[:, None, :]
    metric = np.einsum("lpn,ln->lp", changed, reliability)
    valid &= ~skipped[:, None]
    metric = np.where(valid, metric, NO_METRIC)

    # decision, lowest pattern index on equal metrics
    any_valid = valid.any(axis=1)
    decision_index = np.argmin(metric, axis=1)
    decision_metric = metric[rows, decision_index]
    use_candidate = any_valid & ~skipped
    decision = np.where(use_candidate[:, None], bits[rows, decision_index], hard)

    # competitors, taking patterns in rising metric so the first that differs is the least
    by_metric = np.argsort(metric, axis=1, kind="stable")
    competitor = np.full(decision.shape, NO_METRIC, dtype=np.int64)
    for rank in range(num_patterns):
        index = by_metric[:, rank]
        differs = (bits[rows, index] != decision) & valid[rows, index][:, None]
        competitor = np.where(differs & (competitor == NO_METRIC), metric[rows, index][:, None], competitor)
    has_competitor = (competitor < NO_METRIC) & use_candidate[:, None]
    sign = 1 - 2 * decision.astype(np.int64)
    v = (competitor - decision_metric[:, None]) * sign - soft
    scaled = saturate((alpha * v + 8) >> 4)
    ext = np.where(has_competitor, scaled, 2 * beta * sign)

    codeword = use_candidate | skipped
    diff_count = (decision != channel_hard).sum(axis=1)
    return LineBatch(
        soft_input=soft,
        hard=hard,
        reliability=reliability,
        least_reliable=least,
        decision=decision.astype(np.uint8),
        ext=ext.astype(np.int64),
        codeword=codeword,
        skip_eligible=skip_eligible,
        skipped=skipped,
        diff_count=diff_count,
        any_valid=use_candidate,
        pattern_valid=valid,
        pattern_bits=bits,
        pattern_metric=metric,
        decision_index=np.where(use_candidate, decision_index, -1),
        decision_metric=np.where(use_candidate, decision_metric, -1),
        competitor=np.where(has_competitor, competitor, -1),
    )


@dataclass
class Candidate:
    index: int
    valid: bool
    changed: tuple
    metric: Optional[int]


@dataclass
class LineResult:
    decision: np.ndarray
    ext: np.ndarray
    codeword: bool
    skip_eligible: bool
    skipped: bool
    diff_count: int
    soft_input: np.ndarray
    least_reliable: tuple
    candidates: list
    decision_index: Optional[int]
    decision_metric: Optional[int]
    competitor: list


def line_result(batch, line):
    """Unpack line `line` of a LineBatch with its debugging fields."""
    hard = batch.hard[line]
    candidates = []
    if not batch.skipped[line]:
        for index in range(batch.pattern_bits.shape[1]):
            valid = bool(batch.pattern_valid[line, index])
            changed = tuple(int(j) for j in np.nonzero(batch.pattern_bits[line, index] != hard)[0]) if valid else ()
            metric = int(batch.pattern_metric[line, index]) if valid else None
            candidates.append(Candidate(index, valid, changed, metric))
    use_candidate = bool(batch.any_valid[line])
    return LineResult(
        decision=batch.decision[line].copy(),
        ext=batch.ext[line].copy(),
        codeword=bool(batch.codeword[line]),
        skip_eligible=bool(batch.skip_eligible[line]),
        skipped=bool(batch.skipped[line]),
        diff_count=int(batch.diff_count[line]),
        soft_input=batch.soft_input[line].copy(),
        least_reliable=tuple(int(j) for j in batch.least_reliable[line]),
        candidates=candidates,
        decision_index=int(batch.decision_index[line]) if use_candidate else None,
        decision_metric=int(batch.decision_metric[line]) if use_candidate else None,
        competitor=[int(c) if c >= 0 else None for c in batch.competitor[line]],
    )


def decode_line(R, E, cfg):
    """Decode one line. cfg holds code, p, skip_en, skip_threshold, alpha,
    beta, first_half and optionally shortening (a dict or an object)."""
    batch = decode_lines(
        np.asarray(R)[None, :],
        np.asarray(E)[None, :],
        _config_value(cfg, "code"),
        int(_config_value(cfg, "p")),
        skip_en=bool(_config_value(cfg, "skip_en")),
        skip_threshold=int(_config_value(cfg, "skip_threshold")),
        alpha=int(_config_value(cfg, "alpha")),
        beta=int(_config_value(cfg, "beta")),
        first_half=bool(_config_value(cfg, "first_half")),
        shortening=int(_config_value(cfg, "shortening", 0)),
    )
    return line_result(batch, 0)


# engine enable count


def stage_windows(n, p):
    """Window lengths of stages A to D for lines of length n at p."""
    beats = n // LANES
    patterns = 1 << p
    return (beats + 5, patterns + 11, max(patterns + 2, beats + 1), beats + 5)


def stage_enable_cycles(used, slot, window):
    """Cycles in the union of the windows of the used slots of one stage."""
    lines = np.flatnonzero(np.asarray(used, dtype=bool))
    if lines.size == 0:
        return 0
    gaps = np.diff(lines) * slot
    return int(np.minimum(gaps, window).sum()) + window


def half_enable_cycles(num_lines, n, p, skipped):
    """Enable count of one half-iteration over every engine and stage. When
    num_lines is an odd multiple of 8, engines 8 to 15 have no line in the
    last slot and count nothing there."""
    slot = max(n // LANES, 1 << p)
    skipped = np.asarray(skipped, dtype=bool)
    assert skipped.size == num_lines and num_lines % LANES == 0
    window_a, window_b, window_c, window_d = stage_windows(n, p)
    total = 0
    for engine in range(NUM_ENGINES):
        working = ~skipped[engine::NUM_ENGINES]
        every = np.ones(working.size, dtype=bool)
        total += stage_enable_cycles(every, slot, window_a)
        total += stage_enable_cycles(working, slot, window_b)
        total += stage_enable_cycles(working, slot, window_c)
        total += stage_enable_cycles(every, slot, window_d)
    return total


# block decoding

DEFAULT_DESCRIPTOR = {
    "row_code": 2,
    "col_code": 2,
    "max_half_iters": 8,
    "p": 4,
    "reduced_p": 3,
    "early_term_en": 1,
    "skip_en": 1,
    "reduce_en": 1,
    "stride": 1,
    "offset": 0,
    "tag": 0,
    "reduce_threshold": 0,
    "skip_threshold": 0,
    "alpha_table": [0] * MAX_HALF_ITERS,
    "beta_table": [0] * MAX_HALF_ITERS,
}

# fields that a descriptor may leave out, with the value they then take
DESCRIPTOR_OPTIONS = {
    "row_short": 0,
    "col_short": 0,
    "return_en": 0,
    "hint_en": 0,
    "tracks_minus_one": 0,
    "row_only": 0,
    "row_map": 0,
    "depth_code": 0,
    "depth_short": 0,
}


def row_code_of(desc):
    return _code(desc["row_code"], desc.get("row_short", 0))


def col_code_of(desc):
    return _code(desc["col_code"], desc.get("col_short", 0))


def is_3d(desc):
    """The descriptor has a depth code (register field not 0)."""
    return int(desc.get("depth_code", 0)) != 0


def depth_code_of(desc):
    """The shortened depth code of a 3D descriptor, None for a 2D one."""
    if not is_3d(desc):
        return None
    return _code(DEPTH_CODES[int(desc["depth_code"])], desc.get("depth_short", 0))


def block_shape(desc):
    """(n_d', n_c', n_r') of a 3D descriptor, (n_c', n_r') of a 2D one."""
    shape = (col_code_of(desc).n, row_code_of(desc).n)
    return (depth_code_of(desc).n,) + shape if is_3d(desc) else shape


def user_shape(desc):
    """(k_d', k_c', k_r') of a 3D descriptor, (k_c', k_r') of a 2D one."""
    shape = (col_code_of(desc).k, row_code_of(desc).k)
    return (depth_code_of(desc).k,) + shape if is_3d(desc) else shape


def flat_row_count(desc):
    """Rows of the array, n_d' n_c' for a 3D descriptor. Flat row z n_c' + r
    is row r of plane z."""
    shape = block_shape(desc)
    return shape[0] * shape[1] if len(shape) == 3 else shape[0]


def user_bit_count(desc):
    return int(np.prod(user_shape(desc)))


# lines of a 3D block

DIMENSIONS = ("row", "col", "depth")


def half_dimension(h):
    """Dimension of half-iteration h of a 3D block."""
    return DIMENSIONS[h % 3]


def lines_of(array, dimension):
    """(L, n') lines of one dimension of an (n_d, n_c, n_r) array, in line
    order: row (z, r) is line z n_c + r, column (z, c) line z n_r + c and
    depth line (r, c) line r n_r + c. Position j is the column, the row and
    the plane index."""
    array = np.asarray(array)
    n_d, n_c, n_r = array.shape
    if dimension == "row":
        return array.reshape(n_d * n_c, n_r)
    if dimension == "col":
        return array.transpose(0, 2, 1).reshape(n_d * n_r, n_c)
    assert dimension == "depth"
    return array.transpose(1, 2, 0).reshape(n_c * n_r, n_d)


def array_of_lines(lines, dimension, shape):
    """The (n_d, n_c, n_r) array of lines in line order, inverse of lines_of."""
    lines = np.asarray(lines)
    n_d, n_c, n_r = shape
    if dimension == "row":
        array = lines.reshape(n_d, n_c, n_r)
    elif dimension == "col":
        array = lines.reshape(n_d, n_r, n_c).transpose(0, 2, 1)
    else:
        assert dimension == "depth"
        array = lines.reshape(n_c, n_r, n_d).transpose(2, 0, 1)
    return np.ascontiguousarray(array)


@dataclass
class Dispatch:
    """The lines of one dimension of a 3D block in the order of their
    dispatch to the engines. line holds the line index (as in lines_of),
    coordinates the (z, r), (z, c) or (r, c) pair, slot and engine the
    slot and engine that take the line."""

    dimension: str
    line: np.ndarray
    coordinates: np.ndarray
    slot: np.ndarray
    engine: np.ndarray
    slots: int


def dispatch_lines(shape, dimension):
    """Dispatch of the lines of one dimension of an (n_d, n_c, n_r) block.
    Rows and columns go in plane-major groups of sixteen that never cross a
    plane, the last group of a plane holding eight lines when the lines of a
    plane are an odd multiple of eight. Depth line (2 group + e div 8,
    8 step + e mod 8) goes to engine e in slot (group, step), group outer."""
    n_d, n_c, n_r = shape
    if dimension in ("row", "col"):
        per_plane = n_c if dimension == "row" else n_r
        groups = -(-per_plane // NUM_ENGINES)
        plane, index = np.divmod(np.arange(n_d * per_plane), per_plane)
        slot = plane * groups + index // NUM_ENGINES
        engine = index % NUM_ENGINES
        line = np.arange(n_d * per_plane)
        coordinates = np.stack([plane, index], axis=1)
        return Dispatch(dimension, line, coordinates, slot, engine, n_d * groups)

    assert dimension == "depth" and n_c % 2 == 0 and n_r % LANES == 0
    steps = n_r // LANES
    slots = (n_c // 2) * steps
    slot = np.repeat(np.arange(slots), NUM_ENGINES)
    engine = np.tile(np.arange(NUM_ENGINES), slots)
    group, step = np.divmod(slot, steps)
    row = 2 * group + engine // LANES
    column = LANES * step + engine % LANES
    return Dispatch(dimension, row * n_r + column, np.stack([row, column], axis=1), slot, engine, slots)


def slot_enable_cycles(present, working, n, p):
    """Enable count of one half-iteration from (slots, 16) arrays of the
    engines that hold a line and of those that also run stages B and C."""
    slot = max(n // LANES, 1 << p)
    window_a, window_b, window_c, window_d = stage_windows(n, p)
    total = 0
    for engine in range(NUM_ENGINES):
        total += stage_enable_cycles(present[:, engine], slot, window_a)
        total += stage_enable_cycles(working[:, engine], slot, window_b)
        total += stage_enable_cycles(working[:, engine], slot, window_c)
        total += stage_enable_cycles(present[:, engine], slot, window_d)
    return total


def dispatch_enable_cycles(dispatch, n, p, skipped):
    """Enable count of a 3D half-iteration, skipped given per line in
    dispatch order and n being the length of the half-iteration's lines."""
    skipped = np.asarray(skipped, dtype=bool)
    assert skipped.shape == dispatch.slot.shape
    present = np.zeros((dispatch.slots, NUM_ENGINES), dtype=bool)
    working = np.zeros((dispatch.slots, NUM_ENGINES), dtype=bool)
    present[dispatch.slot, dispatch.engine] = True
    working[dispatch.slot, dispatch.engine] = ~skipped
    return slot_enable_cycles(present, working, n, p)


@dataclass
class HalfIteration:
    index: int
    dimension: str
    p: int
    alpha: int
    beta: int
    decisions: np.ndarray
    extrinsics: np.ndarray
    ext_stored: bool
    codeword: np.ndarray
    skip_eligible: np.ndarray
    skipped: np.ndarray
    diff_count: np.ndarray
    row_valid: np.ndarray
    col_valid: np.ndarray
    failing: int
    enable_cycles: int
    lines: Optional[list] = None
    depth_valid: Optional[np.ndarray] = None
    dispatch: Optional[Dispatch] = None


@dataclass
class BlockResult:
    tag: int
    half_iters: int
    success: bool
    erasure_overload: bool
    framing_error: bool
    corrected_bits: int
    erasure_count: int
    fail_row_count: int
    fail_col_count: int
    fail_row_map: int
    fail_col_map: int
    enable_cycles: int
    decisions: np.ndarray
    user_bits: np.ndarray
    halves: list = field(default_factory=list)
    heavy_rows: Optional[np.ndarray] = None
    stuck_cols: Optional[np.ndarray] = None
    dead_rows: Optional[np.ndarray] = None
    dead_cols: Optional[np.ndarray] = None
    load_row_valid: Optional[np.ndarray] = None
    load_col_valid: Optional[np.ndarray] = None
    return_frame: bool = False
    return_values: Optional[np.ndarray] = None
    hint_framing: bool = False
    hint_mismatch: bool = False
    hinted_count: int = 0
    row_only: bool = False
    rows_valid: bool = False
    listed: Optional[np.ndarray] = None
    third_dimension: bool = False
    fail_depth_count: int = 0
    fail_plane_map: int = 0
    stuck_depth: Optional[np.ndarray] = None
    dead_depth: Optional[np.ndarray] = None
    load_depth_valid: Optional[np.ndarray] = None

    def status(self):
        return {name: int(getattr(self, name)) for name in STATUS_FIELDS}


def bits_to_int(mask):
    value = 0
    for i, bit in enumerate(np.asarray(mask, dtype=bool)):
        if bit:
            value |= 1 << i
    return value


def erasure_state(erased, row_code, col_code):
    """Heavy rows, stuck columns and the overload flag."""
    row_code = _code(row_code)
    col_code = _code(col_code)
    erased = np.asarray(erased, dtype=bool)
    heavy_rows = erased.sum(axis=1) >= row_code.d
    in_heavy = (erased & heavy_rows[:, None]).sum(axis=0)
    stuck_cols = in_heavy >= col_code.d
    dead = dead_cols(erased, dead_rows(erased, stuck_cols, row_code), col_code)
    overload = int(dead.sum()) >= row_code.d
    return heavy_rows, stuck_cols, overload


def dead_rows(erased, stuck_cols, row_code):
    """Rows with at least d_r erasures in stuck columns."""
    erased = np.asarray(erased, dtype=bool)
    return (erased & np.asarray(stuck_cols, dtype=bool)[None, :]).sum(axis=1) >= _code(row_code).d


def dead_cols(erased, dead, col_code):
    """Columns with at least d_c erasures in dead rows."""
    erased = np.asarray(erased, dtype=bool)
    return (erased & np.asarray(dead, dtype=bool)[:, None]).sum(axis=0) >= _code(col_code).d


def array_validity(decisions, row_code, col_code):
    rows = is_codeword_lines(decisions, row_code)
    cols = is_codeword_lines(decisions.T, col_code)
    return rows, cols


def decode_block(llr, erased, desc, details=False):
    """Decode one block. llr is (n_c, n_r) in row order, saturated, with
    erased positions 0. desc holds the dec_desc_t fields and the load results
    framing_error, hint_framing, hint_mismatch and hinted_count, which are 0
    when absent. Hinted positions must already be erased in erased. A
    row-only descriptor reads only the rows of its map. A 3D descriptor takes
    (n_d, n_c, n_r) arrays."""
    missing = [name for name in DEFAULT_DESCRIPTOR if name not in desc]
    if missing:
        raise KeyError("descriptor fields missing: " + ", ".join(missing))
    row_code = row_code_of(desc)
    col_code = col_code_of(desc)
    llr = np.asarray(llr, dtype=np.int64)
    erased = np.asarray(erased, dtype=bool)
    if is_3d(desc):
        return _decode_block_3d(llr, erased, desc, details)
    assert llr.shape == (col_code.n, row_code.n)
    assert np.all(np.abs(llr) <= LLR_MAX) and np.all(llr[erased] == 0)
    if is_row_only(desc):
        return _decode_rows(llr, erased, desc, details)
    max_half_iters = int(desc["max_half_iters"])
    assert 0 <= max_half_iters <= MAX_HALF_ITERS
    early_term = bool(desc["early_term_en"])
    return_en = bool(desc.get("return_en", 0))
    hinted_count = int(desc.get("hinted_count", 0))
    assert 0 <= hinted_count <= int(erased.sum())

    # loading
    channel_hard = (llr < 0).astype(np.uint8)
    heavy_rows, stuck_cols, overload = erasure_state(erased, row_code, col_code)
    dead = dead_rows(erased, stuck_cols, row_code)
    dead_columns = dead_cols(erased, dead, col_code)
    row_valid, col_valid = array_validity(channel_hard, row_code, col_code)
    load_row_valid, load_col_valid = row_valid, col_valid
    converged = bool(row_valid.all() and col_valid.all())

    decisions = channel_hard.copy()
    ext = np.zeros_like(llr)
    halves = []
    enable_cycles = 0
    reduced = False
    half_iters = 0
    last_diff = None

    if max_half_iters > 0 and not (early_term and converged):
        for h in range(max_half_iters):
            p = int(desc["reduced_p"]) if reduced else int(desc["p"])
            alpha = int(desc["alpha_table"][h])
            beta = int(desc["beta_table"][h])
            is_row = h % 2 == 0
            code = row_code if is_row else col_code
            R = llr if is_row else llr.T
            E = ext if is_row else ext.T
            batch = decode_lines(
                R,
                E,
                code,
                p,
                skip_en=bool(desc["skip_en"]),
                skip_threshold=int(desc["skip_threshold"]),
                alpha=alpha,
                beta=beta,
                first_half=(h == 0),
            )
            decisions = batch.decision if is_row else batch.decision.T
            decisions = np.ascontiguousarray(decisions)
            new_ext = batch.ext if is_row else batch.ext.T
            # the return frame may need the extrinsics of the last allowed half-iteration
            ext_stored = h < max_half_iters - 1 or return_en
            if ext_stored:
                ext = np.ascontiguousarray(new_ext)

            # convergence
            row_valid, col_valid = array_validity(decisions, row_code, col_code)
            reported = row_valid if is_row else col_valid
            assert np.array_equal(reported, batch.codeword)
            failing = int((~row_valid).sum() + (~col_valid).sum())
            converged = failing == 0

            cycles = half_enable_cycles(R.shape[0], code.n, p, batch.skipped)
            enable_cycles += cycles
            last_diff = batch.diff_count
            halves.append(
                HalfIteration(
                    index=h,
                    dimension="row" if is_row else "col",
                    p=p,
                    alpha=alpha,
                    beta=beta,
                    decisions=decisions.copy(),
                    extrinsics=np.ascontiguousarray(new_ext).copy(),
                    ext_stored=ext_stored,
                    codeword=batch.codeword.copy(),
                    skip_eligible=batch.skip_eligible.copy(),
                    skipped=batch.skipped.copy(),
                    diff_count=batch.diff_count.copy(),
                    row_valid=row_valid.copy(),
                    col_valid=col_valid.copy(),
                    failing=failing,
                    enable_cycles=cycles,
                    lines=[line_result(batch, i) for i in range(R.shape[0])] if details else None,
                )
            )
            half_iters = h + 1

            if desc["reduce_en"] and failing <= int(desc["reduce_threshold"]):
                reduced = True
            if early_term and converged:
                break

    # status
    fail_rows = ~row_valid
    fail_cols = ~col_valid
    if overload:
        fail_rows = fail_rows | dead
        fail_cols = fail_cols | dead_columns
    corrected = int(last_diff.sum()) if last_diff is not None else 0
    assert corrected == int((decisions != channel_hard).sum())
    success = bool(converged and not overload)
    returned = return_en and not success
    return BlockResult(
        tag=int(desc["tag"]),
        half_iters=half_iters,
        success=success,
        erasure_overload=bool(overload),
        framing_error=bool(desc.get("framing_error", False)),
        corrected_bits=corrected,
        erasure_count=int(erased.sum()),
        fail_row_count=int(fail_rows.sum()),
        fail_col_count=int(fail_cols.sum()),
        fail_row_map=bits_to_int(fail_rows),
        fail_col_map=bits_to_int(fail_cols),
        enable_cycles=enable_cycles,
        decisions=decisions,
        user_bits=decisions[: col_code.k, : row_code.k].copy(),
        halves=halves,
        heavy_rows=heavy_rows,
        stuck_cols=stuck_cols,
        dead_rows=dead,
        dead_cols=dead_columns,
        load_row_valid=load_row_valid,
        load_col_valid=load_col_valid,
        return_frame=returned,
        return_values=return_values(halves, llr.shape) if returned else None,
        hint_framing=bool(desc.get("hint_framing", False)),
        hint_mismatch=bool(desc.get("hint_mismatch", False)),
        hinted_count=hinted_count,
    )


# 3D block decoding


@dataclass
class ErasureState:
    """Lines of the 3D peeling rule. Rows and columns are indexed (z, r) and
    (z, c), depth lines (r, c)."""

    heavy_rows: np.ndarray
    stuck_cols: np.ndarray
    stuck_depth: np.ndarray
    dead_rows: np.ndarray
    dead_cols: np.ndarray
    dead_depth: np.ndarray
    overload: bool


def erasure_state_3d(erased, row_code, col_code, depth_code):
    """The erasure overload rule of a 3D block with the parent distances."""
    d_r, d_c, d_d = _code(row_code).d, _code(col_code).d, _code(depth_code).d
    erased = np.asarray(erased, dtype=bool)
    heavy = erased.sum(axis=2) >= d_r
    in_heavy = erased & heavy[:, :, None]
    stuck_cols = in_heavy.sum(axis=1) >= d_c
    stuck_depth = in_heavy.sum(axis=0) >= d_d
    both_stuck = stuck_cols[:, None, :] & stuck_depth[None, :, :]
    dead = (erased & both_stuck).sum(axis=2) >= d_r
    in_dead = erased & dead[:, :, None]
    dead_columns = in_dead.sum(axis=1) >= d_c
    dead_depth = in_dead.sum(axis=0) >= d_d
    overload = int(dead.sum()) >= d_c * d_d and int(dead_columns.sum()) >= d_r * d_d and int(dead_depth.sum()) >= d_r * d_c
    return ErasureState(heavy, stuck_cols, stuck_depth, dead, dead_columns, dead_depth, bool(overload))


def block_validity(decisions, codes):
    """Codeword flags of every line of a 3D block: rows (n_d, n_c), columns
    (n_d, n_r) and depth lines (n_c, n_r)."""
    n_d, n_c, n_r = decisions.shape
    shapes = {"row": (n_d, n_c), "col": (n_d, n_r), "depth": (n_c, n_r)}
    return {dimension: is_codeword_lines(lines_of(decisions, dimension), codes[dimension]).reshape(shapes[dimension]) for dimension in DIMENSIONS}


def _decode_block_3d(llr, erased, desc, details):
    refused = push_refusals(desc)
    if refused:
        raise ValueError("a push of this descriptor is refused: " + ", ".join(refused))
    codes = {"row": row_code_of(desc), "col": col_code_of(desc), "depth": depth_code_of(desc)}
    shape = block_shape(desc)
    llr = np.asarray(llr, dtype=np.int64)
    erased = np.asarray(erased, dtype=bool)
    assert llr.shape == shape and erased.shape == shape
    assert np.all(np.abs(llr) <= LLR_MAX) and np.all(llr[erased] == 0)
    max_half_iters = int(desc["max_half_iters"])
    assert 0 <= max_half_iters <= MAX_HALF_ITERS
    early_term = bool(desc["early_term_en"])
    return_en = bool(desc.get("return_en", 0))
    hinted_count = int(desc.get("hinted_count", 0))
    assert 0 <= hinted_count <= int(erased.sum())

    # loading
    channel_hard = (llr < 0).astype(np.uint8)
    state = erasure_state_3d(erased, codes["row"], codes["col"], codes["depth"])
    valid = block_validity(channel_hard, codes)
    load_valid = valid
    converged = all(bool(flags.all()) for flags in valid.values())

    decisions = channel_hard.copy()
    ext = np.zeros_like(llr)
    halves = []
    enable_cycles = 0
    reduced = False
    last_diff = None

    if max_half_iters > 0 and not (early_term and converged):
        for h in range(max_half_iters):
            p = int(desc["reduced_p"]) if reduced else int(desc["p"])
            alpha = int(desc["alpha_table"][h])
            beta = int(desc["beta_table"][h])
            dimension = half_dimension(h)
            code = codes[dimension]
            dispatch = dispatch_lines(shape, dimension)
            batch = decode_lines(
                lines_of(llr, dimension)[dispatch.line],
                lines_of(ext, dimension)[dispatch.line],
                code,
                p,
                skip_en=bool(desc["skip_en"]),
                skip_threshold=int(desc["skip_threshold"]),
                alpha=alpha,
                beta=beta,
                first_half=(h == 0),
            )

            def to_array(values):
                lines = np.empty_like(values)
                lines[dispatch.line] = values
                return array_of_lines(lines, dimension, shape)

            decisions = to_array(batch.decision)
            new_ext = to_array(batch.ext)
            ext_stored = h < max_half_iters - 1 or return_en
            if ext_stored:
                ext = new_ext

            # convergence over the three dimensions
            valid = block_validity(decisions, codes)
            assert np.array_equal(valid[dimension].ravel()[dispatch.line], batch.codeword)
            failing = sum(int((~flags).sum()) for flags in valid.values())
            converged = failing == 0

            cycles = dispatch_enable_cycles(dispatch, code.n, p, batch.skipped)
            enable_cycles += cycles
            last_diff = batch.diff_count
            halves.append(
                HalfIteration(
                    index=h,
                    dimension=dimension,
                    p=p,
                    alpha=alpha,
                    beta=beta,
                    decisions=decisions.copy(),
                    extrinsics=new_ext.copy(),
                    ext_stored=ext_stored,
                    codeword=batch.codeword.copy(),
                    skip_eligible=batch.skip_eligible.copy(),
                    skipped=batch.skipped.copy(),
                    diff_count=batch.diff_count.copy(),
                    row_valid=valid["row"].copy(),
                    col_valid=valid["col"].copy(),
                    failing=failing,
                    enable_cycles=cycles,
                    lines=[line_result(batch, i) for i in range(dispatch.line.size)] if details else None,
                    depth_valid=valid["depth"].copy(),
                    dispatch=dispatch,
                )
            )

            if desc["reduce_en"] and failing <= int(desc["reduce_threshold"]):
                reduced = True
            if early_term and converged:
                break

    # status, with the dead lines in place of the failing ones in overload
    if state.overload:
        fail_rows, fail_cols, fail_depth = state.dead_rows, state.dead_cols, state.dead_depth
    else:
        fail_rows, fail_cols, fail_depth = ~valid["row"], ~valid["col"], ~valid["depth"]
    corrected = int(last_diff.sum()) if last_diff is not None else 0
    assert corrected == int((decisions != channel_hard).sum())
    success = bool(converged and not state.overload)
    returned = return_en and not success
    k_d, k_c, k_r = user_shape(desc)
    return BlockResult(
        tag=int(desc["tag"]),
        half_iters=len(halves),
        success=success,
        erasure_overload=state.overload,
        framing_error=bool(desc.get("framing_error", False)),
        corrected_bits=corrected,
        erasure_count=int(erased.sum()),
        fail_row_count=int(fail_rows.sum()),
        fail_col_count=int(fail_cols.sum()),
        fail_row_map=bits_to_int(fail_rows.any(axis=0)),
        fail_col_map=bits_to_int(fail_cols.any(axis=0)),
        enable_cycles=enable_cycles,
        decisions=decisions,
        user_bits=decisions[:k_d, :k_c, :k_r].copy(),
        halves=halves,
        heavy_rows=state.heavy_rows,
        stuck_cols=state.stuck_cols,
        dead_rows=state.dead_rows,
        dead_cols=state.dead_cols,
        load_row_valid=load_valid["row"],
        load_col_valid=load_valid["col"],
        return_frame=returned,
        return_values=return_values(halves, shape) if returned else None,
        hint_framing=bool(desc.get("hint_framing", False)),
        hint_mismatch=bool(desc.get("hint_mismatch", False)),
        hinted_count=hinted_count,
        third_dimension=True,
        fail_depth_count=int(fail_depth.sum()),
        fail_plane_map=bits_to_int(fail_rows.any(axis=1) | fail_cols.any(axis=1)),
        stuck_depth=state.stuck_depth,
        dead_depth=state.dead_depth,
        load_depth_valid=load_valid["depth"],
    )


# row-only re-decode


def is_row_only(desc):
    return bool(int(desc.get("row_only", 0)))


def listed_rows(desc):
    """Rows of a row-only descriptor's map in increasing order."""
    row_map = int(desc.get("row_map", 0))
    return [row for row in range(row_map.bit_length()) if (row_map >> row) & 1]


def row_only_refusals(desc):
    """Fields of a row-only descriptor that refuse its push."""
    reasons = []
    if int(desc.get("return_en", 0)):
        reasons.append("row_only_return")
    if int(desc["max_half_iters"]) > 1:
        reasons.append("row_only_half_iters")
    row_map = int(desc.get("row_map", 0))
    if row_map == 0:
        reasons.append("row_map_empty")
    code, shortening = int(desc["col_code"]), int(desc.get("col_short", 0))
    if code in CODES and 0 <= shortening <= CODES[code].short_max and row_map >> line_n(code, shortening):
        reasons.append("row_map_range")
    if is_3d(desc):
        reasons.append("row_only_depth")
    return reasons


def dispatched_groups(listed):
    """Row groups of sixteen that hold a listed row, in the order of their slots."""
    listed = np.asarray(listed, dtype=bool)
    groups = -(-listed.size // NUM_ENGINES)
    padded = np.zeros(groups * NUM_ENGINES, dtype=bool)
    padded[: listed.size] = listed
    return np.flatnonzero(padded.reshape(groups, NUM_ENGINES).any(axis=1))


def row_only_enable_cycles(listed, n, p, skipped):
    """Enable count of the row half-iteration of a row-only block. The groups
    that hold a listed row take consecutive slots, and an engine whose row
    of a group is not listed has no line in that slot. listed and skipped
    hold one entry per row of the block."""
    slot = max(n // LANES, 1 << p)
    listed = np.asarray(listed, dtype=bool)
    skipped = np.asarray(skipped, dtype=bool)
    assert listed.shape == skipped.shape and not (skipped & ~listed).any()
    groups = dispatched_groups(listed)
    rows = groups[:, None] * NUM_ENGINES + np.arange(NUM_ENGINES)[None, :]
    inside = rows < listed.size
    safe = np.where(inside, rows, 0)
    present = inside & listed[safe]
    working = present & ~skipped[safe]
    window_a, window_b, window_c, window_d = stage_windows(n, p)
    total = 0
    for engine in range(NUM_ENGINES):
        total += stage_enable_cycles(present[:, engine], slot, window_a)
        total += stage_enable_cycles(working[:, engine], slot, window_b)
        total += stage_enable_cycles(working[:, engine], slot, window_c)
        total += stage_enable_cycles(present[:, engine], slot, window_d)
    return total


def _decode_rows(llr, erased, desc, details):
    """A row-only block: the listed rows alone, at most one row half-iteration.
    Rows that the map does not list read as zero and are never decoded."""
    refused = row_only_refusals(desc)
    if refused:
        raise ValueError("a push of this descriptor is refused: " + ", ".join(refused))
    row_code = row_code_of(desc)
    n_c, n_r = llr.shape
    rows = np.array(listed_rows(desc), dtype=np.int64)
    listed = np.zeros(n_c, dtype=bool)
    listed[rows] = True
    erased = erased & listed[:, None]
    llr = np.where(listed[:, None], llr, 0)
    hinted_count = int(desc.get("hinted_count", 0))
    assert 0 <= hinted_count <= int(erased.sum())

    # load-time check over the listed rows, with dead rows from the row erasures alone
    channel_hard = (llr < 0).astype(np.uint8)
    dead = listed & (erased.sum(axis=1) >= row_code.d)
    load_valid = np.ones(n_c, dtype=bool)
    load_valid[rows] = is_codeword_lines(channel_hard[rows], row_code)
    clean = bool(load_valid.all() and not dead.any())

    decisions = channel_hard.copy()
    valid = load_valid
    halves = []
    enable_cycles = 0
    corrected = 0
    if int(desc["max_half_iters"]) > 0 and not (desc["early_term_en"] and clean):
        p = int(desc["p"])
        alpha = int(desc["alpha_table"][0])
        beta = int(desc["beta_table"][0])
        batch = decode_lines(
            llr[rows],
            None,
            row_code,
            p,
            skip_en=bool(desc["skip_en"]),
            skip_threshold=int(desc["skip_threshold"]),
            alpha=alpha,
            beta=beta,
            first_half=True,
        )
        decisions[rows] = batch.decision
        assert np.array_equal(batch.codeword, is_codeword_lines(batch.decision, row_code))
        valid = np.ones(n_c, dtype=bool)
        valid[rows] = batch.codeword

        def per_row(values, fill):
            out = np.full(n_c, fill, dtype=np.asarray(values).dtype)
            out[rows] = values
            return out

        extrinsics = np.zeros(llr.shape, dtype=np.int64)
        extrinsics[rows] = batch.ext
        skipped = per_row(batch.skipped, False)
        enable_cycles = row_only_enable_cycles(listed, n_r, p, skipped)
        corrected = int(batch.diff_count.sum())
        lines = None
        if details:
            lines = [None] * n_c
            for index, row in enumerate(rows):
                lines[row] = line_result(batch, index)
        halves.append(
            HalfIteration(
                index=0,
                dimension="row",
                p=p,
                alpha=alpha,
                beta=beta,
                decisions=decisions.copy(),
                extrinsics=extrinsics,
                ext_stored=False,
                codeword=per_row(batch.codeword, False),
                skip_eligible=per_row(batch.skip_eligible, False),
                skipped=skipped,
                diff_count=per_row(batch.diff_count, 0),
                row_valid=valid.copy(),
                col_valid=None,
                failing=int((~valid).sum()),
                enable_cycles=enable_cycles,
                lines=lines,
            )
        )

    # status, with the columns neither checked nor reported
    fail_rows = ~valid | dead
    assert corrected == int((decisions != channel_hard).sum())
    user_rows = rows[rows < col_code_of(desc).k]
    no_columns = np.zeros(n_r, dtype=bool)
    return BlockResult(
        tag=int(desc["tag"]),
        half_iters=len(halves),
        success=False,
        erasure_overload=False,
        framing_error=bool(desc.get("framing_error", False)),
        corrected_bits=corrected,
        erasure_count=int(erased.sum()),
        fail_row_count=int(fail_rows.sum()),
        fail_col_count=0,
        fail_row_map=bits_to_int(fail_rows),
        fail_col_map=0,
        enable_cycles=enable_cycles,
        decisions=decisions,
        user_bits=decisions[user_rows, : row_code.k].copy(),
        halves=halves,
        heavy_rows=dead.copy(),
        stuck_cols=no_columns,
        dead_rows=dead,
        dead_cols=no_columns.copy(),
        load_row_valid=load_valid,
        load_col_valid=None,
        hint_framing=bool(desc.get("hint_framing", False)),
        hint_mismatch=bool(desc.get("hint_mismatch", False)),
        hinted_count=hinted_count,
        row_only=True,
        rows_valid=not bool(fail_rows.any()),
        listed=listed,
    )


def counts_failed(result):
    """The block is counted by STAT_DEC_FAILED and sets IRQ_STATUS.DEC_FAIL."""
    status = result.status() if hasattr(result, "status") else result
    return not status["rows_valid"] if status["row_only"] else not status["success"]


def return_values(halves, shape):
    """T of a return frame in row order: the extrinsics of the last two
    half-iterations run, added and saturated, which for a 2D block are the
    last row and the last column half-iteration. A half-iteration that did
    not run adds 0."""
    total = np.zeros(shape, dtype=np.int64)
    for half in halves[-2:]:
        total += half.extrinsics
    return saturate(total)


def baseline_descriptor(desc):
    """The power baseline, which is the given descriptor with early
    termination off. Line skipping and pattern reduction stay as given."""
    return {**desc, "early_term_en": 0}


# encoding of blocks


def encode_block(user_bits, enc_desc):
    """Product encoding of a (k_c, k_r) array of user bits into (n_c, n_r),
    or of (k_d, k_c, k_r) into (n_d, n_c, n_r) for a 3D descriptor."""
    row_code = row_code_of(enc_desc)
    col_code = col_code_of(enc_desc)
    user_bits = np.asarray(user_bits, dtype=np.uint8)
    if is_3d(enc_desc):
        return _encode_block_3d(user_bits, enc_desc)
    assert user_bits.shape == (col_code.k, row_code.k)
    rows = encode_lines(user_bits, row_code)
    block = encode_lines(rows.T, col_code).T
    return np.ascontiguousarray(block)


def _encode_block_3d(user_bits, enc_desc):
    refused = push_refusals(enc_desc, decoder=False)
    if refused:
        raise ValueError("a push of this descriptor is refused: " + ", ".join(refused))
    row_code, col_code, depth_code = row_code_of(enc_desc), col_code_of(enc_desc), depth_code_of(enc_desc)
    k_d, k_c, k_r = user_shape(enc_desc)
    n_d, n_c, n_r = block_shape(enc_desc)
    assert user_bits.shape == (k_d, k_c, k_r)

    # rows of the data planes, then their columns, then every depth line
    rows = encode_lines(user_bits.reshape(k_d * k_c, k_r), row_code).reshape(k_d, k_c, n_r)
    columns = encode_lines(rows.transpose(0, 2, 1).reshape(k_d * n_r, k_c), col_code)
    planes = columns.reshape(k_d, n_r, n_c).transpose(0, 2, 1)
    depth = encode_lines(planes.transpose(1, 2, 0).reshape(n_c * n_r, k_d), depth_code)
    return array_of_lines(depth, "depth", (n_d, n_c, n_r))


# stream formats


def interleave_rows(desc, n_c):
    """Row of every line on a stream, in stream order. For a 3D block n_c is
    the number of flat rows n_d' n_c'."""
    stride, offset = int(desc["stride"]) % n_c, int(desc["offset"]) % n_c
    assert math.gcd(stride, n_c) == 1
    return [(offset + stride * i) % n_c for i in range(n_c)]


def frame_rows(desc, n_c=None):
    """Row of every line of a decoder block on the LLR input: the listed rows
    in increasing order for a row-only block, the interleave otherwise."""
    if is_row_only(desc):
        return listed_rows(desc)
    return interleave_rows(desc, flat_row_count(desc) if n_c is None else n_c)


def queued_interleave(desc):
    """Stride and offset as the register block writes them into a queue."""
    n_c = col_code_of(desc).n
    return int(desc["stride"]) % n_c, int(desc["offset"]) % n_c


def push_refusals(desc, decoder=True):
    """Reasons for which a push of desc is refused, empty when it is taken.
    A full queue is not judged here."""
    reasons = []
    codes = {}
    for dimension in ("row", "col"):
        code = int(desc[dimension + "_code"])
        shortening = int(desc.get(dimension + "_short", 0))
        if code not in CODES:
            reasons.append(dimension + "_code")
        elif not 0 <= shortening <= CODES[code].short_max:
            reasons.append(dimension + "_short")
        else:
            codes[dimension] = CODES[code].shortened(shortening)

    # the depth shortening is ignored without a depth code
    depth = int(desc.get("depth_code", 0))
    if depth:
        shortening = int(desc.get("depth_short", 0))
        if depth not in DEPTH_CODES:
            reasons.append("depth_code")
        elif not 0 <= shortening <= CODES[DEPTH_CODES[depth]].short_max:
            reasons.append("depth_short")
        else:
            codes["depth"] = CODES[DEPTH_CODES[depth]].shortened(shortening)
        if len(codes) == 3 and codes["row"].n * codes["col"].n * codes["depth"].n > MAX_POSITIONS:
            reasons.append("block_size")

    if decoder:
        p = int(desc["p"])
        if not 3 <= p <= MAX_LRP:
            reasons.append("p")
        if not 3 <= int(desc["reduced_p"]) <= p:
            reasons.append("reduced_p")
        if int(desc["max_half_iters"]) > MAX_HALF_ITERS:
            reasons.append("max_half_iters")

    # a row-only block has no interleave, so its stride is not checked
    if decoder and is_row_only(desc):
        return reasons + row_only_refusals(desc)

    # without valid codes only the odd stride and the valid lengths can be checked
    stride = int(desc["stride"])
    lines = codes["col"].n if "col" in codes else 2
    if "depth" in codes:
        lines *= codes["depth"].n
    if math.gcd(stride, lines) != 1:
        reasons.append("stride")
    return reasons


# DEC_DESC0 to DEC_DESC4: register, field, lowest bit, width
DEC_DESC_LAYOUT = (
    (0, "row_code", 0, 2),
    (0, "col_code", 2, 2),
    (0, "max_half_iters", 4, 4),
    (0, "p", 8, 3),
    (0, "reduced_p", 12, 3),
    (0, "early_term_en", 16, 1),
    (0, "skip_en", 17, 1),
    (0, "reduce_en", 18, 1),
    (0, "return_en", 19, 1),
    (0, "row_short", 20, 5),
    (0, "col_short", 25, 5),
    (0, "hint_en", 30, 1),
    (0, "row_only", 31, 1),
    (1, "stride", 0, 8),
    (1, "offset", 8, 8),
    (1, "tag", 16, 16),
    (2, "reduce_threshold", 0, 10),
    (2, "depth_short", 10, 5),
    (2, "skip_threshold", 16, 5),
    (2, "tracks_minus_one", 24, 5),
    (2, "depth_code", 30, 2),
)

# ENC_DESC0 and ENC_DESC1: register, field, lowest bit, width
ENC_DESC_LAYOUT = (
    (0, "row_code", 0, 2),
    (0, "col_code", 2, 2),
    (0, "depth_short", 10, 5),
    (0, "row_short", 20, 5),
    (0, "col_short", 25, 5),
    (0, "depth_code", 30, 2),
    (1, "stride", 0, 8),
    (1, "offset", 8, 8),
    (1, "tag", 16, 16),
)

# encoder descriptor fields that may be left out
ENC_DESCRIPTOR_OPTIONS = {"row_short": 0, "col_short": 0, "depth_code": 0, "depth_short": 0, "tag": 0}


def dec_descriptor_registers(desc):
    """DEC_DESC0 to DEC_DESC4 for a decoder descriptor."""
    registers = [0] * 5
    for register, name, low, width in DEC_DESC_LAYOUT:
        value = int(desc[name] if name not in DESCRIPTOR_OPTIONS else desc.get(name, DESCRIPTOR_OPTIONS[name]))
        assert 0 <= value < 1 << width, name
        registers[register] |= value << low
    for register, name in ((3, "alpha_table"), (4, "beta_table")):
        for h, value in enumerate(desc[name]):
            assert 0 <= int(value) < 16 and h < MAX_HALF_ITERS, name
            registers[register] |= int(value) << (4 * h)
    return registers


def enc_descriptor_registers(enc_desc):
    """ENC_DESC0 and ENC_DESC1 for an encoder descriptor."""
    registers = [0] * 2
    for register, name, low, width in ENC_DESC_LAYOUT:
        value = int(enc_desc[name] if name not in ENC_DESCRIPTOR_OPTIONS else enc_desc.get(name, ENC_DESCRIPTOR_OPTIONS[name]))
        assert 0 <= value < 1 << width, name
        registers[register] |= value << low
    return registers


def dec_row_map_registers(desc):
    """DEC_ROW_MAP0 to DEC_ROW_MAP7, bit k of register w listing row 32w+k."""
    row_map = int(desc.get("row_map", 0))
    assert 0 <= row_map < 1 << MAX_ROWS
    return [(row_map >> (32 * word)) & 0xFFFFFFFF for word in range(ROW_MAP_REGISTERS)]


def _beat(data, user, last):
    return {"tdata": int(data), "tuser": int(user), "tlast": int(last)}


def formatter_llr(soft, erased):
    """Array contents written by the formatter for a stream soft value."""
    soft = np.asarray(soft, dtype=np.int64)
    return np.where(np.asarray(erased, dtype=bool), 0, saturate(soft))


def llr_beats_per_line(n_r):
    return (n_r + IN_LANES - 1) // IN_LANES


def llr_stream_beats(soft, erased, desc, filler=None):
    """LLR input beats of one block. soft is (n_c, n_r) in row order with
    7-bit signed values (-64..63), erased a boolean array of the same shape.
    Every line starts on a new beat. When n_r/8 is odd, lanes 8 to 15 of the
    last beat of each line carry filler (raw lane bytes, (n_c, 8) in row
    order, zero when None), which the formatter ignores. A row-only block
    sends its listed rows only. A 3D block is given as (n_d, n_c, n_r) and
    its filler as (n_d, n_c, 8), and its lines are flat rows."""
    soft = np.asarray(soft, dtype=np.int64)
    n_r = soft.shape[-1]
    soft = soft.reshape(-1, n_r)
    erased = np.asarray(erased, dtype=bool).reshape(soft.shape)
    assert np.all((soft >= -64) & (soft <= 63))
    order = frame_rows(desc, soft.shape[0])
    line_lanes = IN_LANES * llr_beats_per_line(n_r)
    lanes = np.zeros((len(order), line_lanes), dtype=np.uint8)
    lanes[:, :n_r] = (soft[order] & 0x7F) | np.where(erased[order], 0x80, 0)
    if filler is not None and line_lanes > n_r:
        lanes[:, n_r:] = np.asarray(filler, dtype=np.uint8).reshape(soft.shape[0], -1)[order]
    raw = lanes.tobytes()
    count = lanes.size // IN_LANES
    beats = []
    for index in range(count):
        data = int.from_bytes(raw[IN_LANES * index : IN_LANES * (index + 1)], "little")
        beats.append(_beat(data, index == 0, index == count - 1))
    return beats


def return_frame_beats(values, desc):
    """Return output beats of a frame of T values given in row order. The
    frame has the layout of an LLR input block with every erasure bit zero,
    and lanes 8 to 15 of the last beat of a line are zero when n_r'/8 is odd."""
    values = np.asarray(values, dtype=np.int64)
    assert np.all(np.abs(values) <= LLR_MAX)
    return llr_stream_beats(values, np.zeros(values.shape, dtype=bool), desc)


def return_beats(result, desc):
    """The return frame of a decoded block, empty when it sends none."""
    if not result.return_frame:
        return []
    return return_frame_beats(result.return_values, desc)


def split_blocks(beats):
    """Split an input stream into blocks at every start marker. Beats before
    the first marker are dropped."""
    blocks = []
    for beat in beats:
        if beat["tuser"]:
            blocks.append([])
        if blocks:
            blocks[-1].append(beat)
    return blocks


def _take_block(beats, expected):
    """Beats taken for one block, and its framing error. beats run from the
    block's start marker up to the next marker."""
    taken = []
    for beat in beats[:expected]:
        taken.append(beat)
        if beat["tlast"]:
            break
    short = len(taken) < expected
    long_block = not short and not taken[-1]["tlast"]
    return taken, short or long_block


def _formatter_lanes(beats, desc):
    """llr, erased, framing_error, received and flagged of one block, the
    arrays in row order."""
    n_r, n_c = row_code_of(desc).n, flat_row_count(desc)
    line_lanes = IN_LANES * llr_beats_per_line(n_r)
    order = np.array(frame_rows(desc, n_c), dtype=np.int64)
    lines = order.size
    taken, framing_error = _take_block(beats, lines * line_lanes // IN_LANES)
    raw = b"".join((beat["tdata"] & ((1 << (8 * IN_LANES)) - 1)).to_bytes(IN_LANES, "little") for beat in taken)
    lanes = np.frombuffer(raw, dtype=np.uint8).astype(np.int64)
    flagged = (lanes & 0x80) != 0
    value = lanes & 0x7F
    value = np.where(value & 0x40, value - 0x80, value)
    value = np.where(flagged, 0, saturate(value))

    # lanes in stream order, lanes past the line's n_r dropped
    received = np.zeros(lines * line_lanes, dtype=bool)
    received[: lanes.size] = True
    stream_value = np.zeros(lines * line_lanes, dtype=np.int64)
    stream_value[: lanes.size] = value
    stream_flag = np.zeros(lines * line_lanes, dtype=bool)
    stream_flag[: lanes.size] = flagged
    received = received.reshape(lines, line_lanes)[:, :n_r]
    stream_value = stream_value.reshape(lines, line_lanes)[:, :n_r]
    stream_flag = stream_flag.reshape(lines, line_lanes)[:, :n_r]

    # rows that a row-only block does not list are no part of it
    llr = np.zeros((n_c, n_r), dtype=np.int64)
    erased = np.zeros((n_c, n_r), dtype=bool)
    arrived = np.zeros((n_c, n_r), dtype=bool)
    flags = np.zeros((n_c, n_r), dtype=bool)
    llr[order] = np.where(received, stream_value, 0)
    erased[order] = np.where(received, stream_flag, True)
    arrived[order] = received
    flags[order] = stream_flag & received
    shape = block_shape(desc)
    return llr.reshape(shape), erased.reshape(shape), framing_error, arrived.reshape(shape), flags.reshape(shape)


def llr_block_from_beats(beats, desc):
    """Formatter view of one block: (llr, erased, framing_error) in row order.
    Positions that a short block did not bring are erased. The rows that a
    row-only block does not list are 0 and not erased."""
    llr, erased, framing_error, _, _ = _formatter_lanes(beats, desc)
    return llr, erased, framing_error


# hint input

ALL_TRACKS = (1 << MAX_TRACKS) - 1


def hint_header(tag, count):
    return (int(tag) & 0xFFFF) | int(count) << 16


def hint_record(tracks, first, last):
    assert 0 <= tracks < 1 << MAX_TRACKS and 0 <= first < 1 << 16 and 0 <= last < 1 << 16
    return int(tracks) | int(first) << 32 | int(last) << 48


def hint_record_fields(data):
    return (int(data) & 0xFFFFFFFF, (int(data) >> 32) & 0xFFFF, (int(data) >> 48) & 0xFFFF)


def hint_list_beats(tag, records, count=None, last_at=None, extra=0):
    """Beats of one hint list: a header, then a beat per record and extra
    further records without tuser. tlast goes on the last beat, or on beat
    last_at (the header being beat 0), or nowhere when last_at is -1.
    The extra records erase every position of every track, so that a list
    end taken too late shows in the block."""
    count = len(records) if count is None else int(count)
    assert 0 <= tag <= 0xFFFF and 0 <= count <= HINT_COUNT_MAX
    beats = [_beat(hint_header(tag, count), 1, 0)]
    beats += [_beat(hint_record(*record), 0, 0) for record in records]
    beats += [_beat(hint_record(ALL_TRACKS, 0, 0xFFFF), 0, 0) for _ in range(extra)]
    if last_at is None:
        last_at = len(beats) - 1
    if last_at != -1:
        assert 0 <= last_at < len(beats)
        beats[last_at]["tlast"] = 1
    return beats


class HintStreamError(ValueError):
    """The hint stream ended before the list of a block with hints was
    resolved, which is an error of the vectors, not of the design."""


class HintInput:
    """Pairing of hint lists with blocks at the input unit. take(desc) is
    called for every block in the order in which the blocks start on the
    LLR input."""

    def __init__(self, beats):
        self.beats = list(beats)
        self.position = 0
        self.header = None
        self.take_start = 0

    def _next(self):
        if self.position >= len(self.beats):
            raise HintStreamError("hint stream ends at beat {} before a list is resolved".format(self.position))
        beat = self.beats[self.position]
        self.position += 1
        return beat

    def take(self, desc):
        start, kept = self.position, self.header
        self.take_start = start
        result = {"records": [], "hint_framing": False, "hint_mismatch": False, "beats_taken": 0}
        if not int(desc.get("hint_en", 0)):
            return result
        try:
            self._take_list(desc, result)
        except HintStreamError:
            self.position, self.header = start, kept
            raise
        result["beats_taken"] = self.position - start
        return result

    def _take_list(self, desc, result):
        # header, kept from an earlier block or sought
        header = self.header
        self.header = None
        while header is None:
            beat = self._next()
            if beat["tuser"]:
                header = beat

        if header["tdata"] & 0xFFFF != int(desc["tag"]) & 0xFFFF:
            self.header = header
            result["hint_mismatch"] = True
            return

        # records, the last counted beat being the header for a count of 0
        count = (header["tdata"] >> 16) & 0xF
        framing = count > HINT_RECORDS or bool(header["tlast"]) != (count == 0)
        for index in range(count):
            beat = self._next()
            if beat["tuser"]:
                # a cutting header transfers and waits for the next block with hints
                self.header = beat
                framing = True
                break
            if index < HINT_RECORDS:
                result["records"].append(hint_record_fields(beat["tdata"]))
            if bool(beat["tlast"]) != (index == count - 1):
                framing = True
        result["hint_framing"] = framing

    def reset(self, position):
        """A reset with beat `position` the first one not yet transferred.
        Beats from there are dropped up to a header by the next take."""
        # The dropped beats are counted in the next take, because the port
        # drops them only while the next block with hints waits for its list.
        assert self.take_start <= position <= len(self.beats)
        self.position = int(position)
        self.header = None


def hint_erasures(records, desc):
    """Positions erased by hint records, (n_c', n_r') in row order or
    (n_d', n_c', n_r') for a 3D block. Line i counts the lines of the block on
    the LLR input, the listed rows of a row-only block."""
    n_r, n_c = row_code_of(desc).n, flat_row_count(desc)
    tracks = int(desc.get("tracks_minus_one", 0)) + 1
    assert 1 <= tracks <= MAX_TRACKS
    order = frame_rows(desc, n_c)
    line = np.arange(len(order))[:, None]
    along = (line // tracks) * n_r + np.arange(n_r)[None, :]
    track = np.broadcast_to(line % tracks, along.shape)
    hinted = np.zeros((len(order), n_r), dtype=bool)
    for mask, first, last in records:
        selected = ((int(mask) >> track) & 1).astype(bool)
        hinted |= selected & (along >= int(first)) & (along <= int(last))
    erased = np.zeros((n_c, n_r), dtype=bool)
    erased[order] = hinted
    return erased.reshape(block_shape(desc))


def formatter_view(beats, desc, hints=None):
    """Input unit view of one block's LLR beats with the result of
    HintInput.take for it."""
    llr, erased, framing_error, arrived, flagged = _formatter_lanes(beats, desc)
    hints = hints or {}
    records = hints.get("records", [])
    assert not records or int(desc.get("hint_en", 0))
    hinted = hint_erasures(records, desc)
    erased = erased | hinted
    return {
        "llr": np.where(erased, 0, llr),
        "erased": erased,
        "framing_error": framing_error,
        "hinted_count": int((hinted & arrived & ~flagged).sum()),
        "hint_framing": bool(hints.get("hint_framing", False)),
        "hint_mismatch": bool(hints.get("hint_mismatch", False)),
    }


def user_beat_count(row_code, col_code, row_short=0, col_short=0):
    bits = line_k(row_code, row_short) * line_k(col_code, col_short)
    return (bits + OUT_BEAT_BITS - 1) // OUT_BEAT_BITS


def decoded_data_beats(desc):
    """Data beats of a decoder block, k_r' bits for each of its rows below
    k_c', in each plane below k_d' for a 3D block."""
    k_r, k_c = row_code_of(desc).k, col_code_of(desc).k
    if is_3d(desc):
        return (user_bit_count(desc) + OUT_BEAT_BITS - 1) // OUT_BEAT_BITS
    rows = sum(1 for row in listed_rows(desc) if row < k_c) if is_row_only(desc) else k_c
    return (rows * k_r + OUT_BEAT_BITS - 1) // OUT_BEAT_BITS


def pack_bits(bits, width=OUT_BEAT_BITS):
    """Pack a flat bit sequence into words from bit 0, last word zero padded."""
    assert width % 8 == 0
    bits = np.asarray(bits, dtype=np.uint8).ravel() & 1
    count = (bits.size + width - 1) // width
    padded = np.zeros(count * width, dtype=np.uint8)
    padded[: bits.size] = bits
    raw = np.packbits(padded, bitorder="little").tobytes()
    size = width // 8
    return [int.from_bytes(raw[size * i : size * (i + 1)], "little") for i in range(count)]


def unpack_bits(words, count, width=OUT_BEAT_BITS):
    assert width % 8 == 0
    mask = (1 << width) - 1
    raw = b"".join((int(word) & mask).to_bytes(width // 8, "little") for word in words)
    return np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")[:count].copy()


def status_beat_count(status):
    """Beats of a status record, twelve for a 3D block."""
    return STATUS_BEATS_3D if int(status.get("third_dimension", 0)) else STATUS_BEATS


def status_words(status):
    """The 64-bit status beats of a status record, eleven for a 2D block and
    twelve for a 3D block, whose beat 11 is the plane map."""
    beats = status_beat_count(status)
    words = [0] * beats
    for name, beat, low, width in STATUS_LAYOUT:
        value = int(status.get(name, 0) if name in STATUS_OPTIONS else status[name])
        assert 0 <= value < (1 << width), name
        if beat >= beats:
            assert value == 0, name
            continue
        for chunk in range((width + OUT_BEAT_BITS - 1) // OUT_BEAT_BITS):
            part = (value >> (OUT_BEAT_BITS * chunk)) & ((1 << OUT_BEAT_BITS) - 1)
            words[beat + chunk] |= part << low
    return words


def status_from_words(words):
    """The status record of eleven or twelve beats, the plane map being 0
    without a twelfth."""
    status = {}
    for name, beat, low, width in STATUS_LAYOUT:
        value = 0
        for chunk in range((width + OUT_BEAT_BITS - 1) // OUT_BEAT_BITS):
            if beat + chunk < len(words):
                value |= (int(words[beat + chunk]) >> low) << (OUT_BEAT_BITS * chunk)
        status[name] = value & ((1 << width) - 1)
    return status


def last_status_registers(status):
    """LAST_STATUS0 to LAST_STATUS21 for a 2D status record, to LAST_STATUS23
    for a 3D one."""
    registers = []
    for word in status_words(status):
        registers.append(word & 0xFFFFFFFF)
        registers.append(word >> 32)
    return registers


def last_status_range(status):
    """LAST_STATUS0 to LAST_STATUS23 after a block, 22 and 23 being 0 after a
    2D block."""
    registers = last_status_registers(status)
    return registers + [0] * (LAST_STATUS_REGISTERS - len(registers))


def decoded_output_beats(result):
    """Decoded output of one block: data beats, then the status beats.
    tuser bit 0 marks the first beat of the block and bit 1 every status beat."""
    status = result.status() if hasattr(result, "status") else result["status"]
    user_bits = result.user_bits if hasattr(result, "user_bits") else result["user_bits"]
    words = pack_bits(user_bits)
    beats = [_beat(word, 1 if i == 0 else 0, 0) for i, word in enumerate(words)]
    status = status_words(status)
    beats += [_beat(word, 2, i == len(status) - 1) for i, word in enumerate(status)]

    # a block without data beats marks its first status beat as its first beat
    beats[0]["tuser"] |= 1
    return beats


def encoder_input_beats(user_bits):
    """Encoder input beats of (k_c', k_r') or (k_d', k_c', k_r') user bits."""
    words = pack_bits(user_bits)
    return [_beat(word, i == 0, i == len(words) - 1) for i, word in enumerate(words)]


def encoder_user_bits_from_beats(beats, enc_desc):
    """Encoder view of one block: (user_bits, framing_error). Missing user
    bits are zero."""
    count = user_bit_count(enc_desc)
    expected = (count + OUT_BEAT_BITS - 1) // OUT_BEAT_BITS
    taken, framing_error = _take_block(beats, expected)
    words = [beat["tdata"] for beat in taken]
    words += [0] * (expected - len(words))
    bits = unpack_bits(words, count).reshape(user_shape(enc_desc))
    return bits, framing_error


def encoder_output_beats(codeword, enc_desc):
    """Coded lines in channel order, bit k of beat b of a line being
    position 64b+k. The lines of a 3D block are its flat rows."""
    codeword = np.asarray(codeword, dtype=np.uint8)
    codeword = codeword.reshape(-1, codeword.shape[-1])
    n_c = codeword.shape[0]
    beats = []
    for row in interleave_rows(enc_desc, n_c):
        beats.extend(_beat(word, 0, 0) for word in pack_bits(codeword[row]))
    beats[0]["tuser"] = 1
    beats[-1]["tlast"] = 1
    return beats


def write_memh(path, words, width, first_line):
    """Write words as hex for $readmemh, with a comment as the first line."""
    digits = (width + 3) // 4
    with open(path, "w") as handle:
        handle.write("// " + first_line + "\n")
        for word in words:
            handle.write(format(int(word), "0{}x".format(digits)) + "\n")

#!/usr/bin/env python3
"""Write the $readmemh vectors of the top-level tests from the reference model."""

import argparse
import copy
import math
import multiprocessing
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import vx_model as model  # noqa: E402

NONE = 0xFFFFFFFF
BLOCK_BUDGET = 7587
CHANNEL_SCALE = 8
SHORT_UNIT = 8
ODD_PRIMES = (3, 5, 7, 11, 13, 17, 19, 23, 29, 31)

KIND_USER = 0x01
KIND_LAST = 0x02
KIND_END = 0x04
KIND_RESET = 0x10

# streams on which a reset can be triggered
STREAM_LLR = 0
STREAM_DEC_OUT = 1
STREAM_ENC_IN = 2
STREAM_ENC_OUT = 3
STREAM_RET = 4
STREAM_HINT = 5

# per-block flags for the cover points
FLAG_EARLY_EXIT = 1 << 0
FLAG_ZERO_EXIT = 1 << 1
FLAG_NOT_CONVERGED = 1 << 2
FLAG_REDUCED = 1 << 3
FLAG_SKIPPED = 1 << 4
FLAG_OVERLOAD = 1 << 5
FLAG_EARLY_TLAST = 1 << 6
FLAG_CUT_BY_TUSER = 1 << 7
FLAG_MISSING_TLAST = 1 << 8
FLAG_LONG = 1 << 9
FLAG_STRAY_BEFORE = 1 << 10
FLAG_SUCCESS = 1 << 11
FLAG_CODES_SHIFT = 16
FLAG_ROW_SHORT = 1 << 20
FLAG_COL_SHORT = 1 << 21
FLAG_ROW_ODD = 1 << 22
FLAG_COL_ODD = 1 << 23
FLAG_SIZE_CHANGE = 1 << 24
FLAG_RETURN_EN = 1 << 25
FLAG_RETURN_FRAME = 1 << 26
FLAG_ROW_ONLY = 1 << 27
FLAG_ROWS_VALID = 1 << 28
FLAG_NO_DATA = 1 << 29
FLAG_DEAD_ROW = 1 << 30
FLAG_THIRD = 1 << 12
FLAG_DEPTH_SHORT = 1 << 13
FLAG_DEPTH_ODD = 1 << 14
FLAG_DEPTH_LONG = 1 << 15
FLAG_NO_DRAIN = 1 << 31

# hint beat marks: dropped while the input unit seeks a header, and a delay
# before the beat in which the LLR input must stall
HINT_DROP = 1 << 0
HINT_STALL = 1 << 1
HINT_DELAY_SHIFT = 8

# per-block hint flags
HINT_ENABLED = 1 << 0
HINT_MATCHED = 1 << 1
HINT_MISMATCH = 1 << 2
HINT_FRAMING = 1 << 3
HINT_COUNT_HIGH = 1 << 4
HINT_EARLY_TLAST = 1 << 5
HINT_MISSING_TLAST = 1 << 6
HINT_CUT = 1 << 7
HINT_OVERLOAD = 1 << 8
HINT_TRACKS_32 = 1 << 9
HINT_BOUND = 1 << 10
HINT_HINTED = 1 << 11
HINT_CASES = {
    "count": HINT_COUNT_HIGH,
    "early tlast": HINT_EARLY_TLAST,
    "missing tlast": HINT_MISSING_TLAST,
    "cut": HINT_CUT,
}

# refused push rows
REFUSED_DECODER = 0
REFUSED_ENCODER = 1
REASON_SHORTENING = 1
REASON_STRIDE = 2
REASON_OTHER = 4
REASON_ROW_ONLY = 8
ROW_ONLY_REFUSALS = {"row_only_return", "row_only_half_iters", "row_map_empty", "row_map_range"}
ERROR_DEC_INVALID = 1 << 1
# depth code field: 0 no depth code, then the parent code plus one
DEPTH_PARENT = {1: 0, 2: 1, 3: 2}
MAX_POSITIONS = 1 << 16
ERROR_ENC_INVALID = 1 << 3

RECOMMENDED = {
    "max_half_iters": 8,
    "p": 4,
    "reduced_p": 3,
    "early_term_en": 1,
    "skip_en": 1,
    "reduce_en": 1,
    "stride": 1,
    "offset": 0,
    "reduce_threshold": 8,
    "skip_threshold": 2,
    "alpha_table": [3, 5, 7, 9, 11, 13, 15, 15],
    "beta_table": [1, 1, 2, 2, 3, 3, 4, 4],
}

# plan word offsets, mirrored in the testbench
PLAN_WORDS = (
    "num_llr",
    "num_dec_blocks",
    "num_out",
    "num_engine",
    "num_enc_blocks",
    "num_enc_in",
    "num_enc_out",
    "loop",
    "num_resets",
    "measure_first",
    "measure_count",
    "watchdog",
    "llr_valid_percent",
    "dec_ready_percent",
    "enc_valid_percent",
    "enc_ready_percent",
    "block_budget",
    "stat_dec_blocks",
    "stat_dec_failed",
    "stat_enc_blocks",
    "stat_half_iters",
    "stat_corrected",
    "stat_dec_framing",
    "stat_enable_lo",
    "stat_enable_hi",
    "num_noise",
    "irq_status",
    "irq_enable",
    "register_checks",
    "shadow_races",
    "power_blocks",
    "power_enable",
    "baseline_enable",
    "enc_framing_tag",
    "enable_reads",
    "refused_pushes",
    "rate_groups",
    "num_ret",
    "stat_returned",
    "ret_ready_percent",
    "ret_hold_frame",
    "ret_hold_cycles",
    "ret_loop",
    "dec_holds",
    "num_hint",
    "hint_valid_percent",
    "stat_hinted",
    "hint_pairs",
    "hint_final",
    "hint_bound_min",
    "power_limit",
)


def code_length(code):
    return model.CODES[code].n


# shortened geometry of a descriptor
def short_max(code):
    return code_length(code) // (2 * SHORT_UNIT)


def line_length(code, short=0):
    return code_length(code) - SHORT_UNIT * short


def data_length(code, short=0):
    return model.CODES[code].k - SHORT_UNIT * short


def block_shape(desc):
    """Rows and columns of the block, n_c' by n_r'."""
    return (line_length(desc["col_code"], desc.get("col_short", 0)),
            line_length(desc["row_code"], desc.get("row_short", 0)))


def user_shape(desc):
    return (data_length(desc["col_code"], desc.get("col_short", 0)),
            data_length(desc["row_code"], desc.get("row_short", 0)))


def is_3d(desc):
    return bool(desc.get("depth_code", 0))


def depth_length(desc):
    return line_length(DEPTH_PARENT[desc["depth_code"]], desc.get("depth_short", 0))


def depth_data_length(desc):
    return data_length(DEPTH_PARENT[desc["depth_code"]], desc.get("depth_short", 0))


def array_shape(desc):
    """(n_d', n_c', n_r') of a 3D block, (n_c', n_r') of a 2D one."""
    if is_3d(desc):
        return (depth_length(desc),) + block_shape(desc)
    return block_shape(desc)


def user_array_shape(desc):
    if is_3d(desc):
        return (depth_data_length(desc),) + user_shape(desc)
    return user_shape(desc)


def flat_rows(desc):
    """Lines of the block on the streams, n_d' n_c' for a 3D block."""
    shape = array_shape(desc)
    return shape[0] * shape[1] if is_3d(desc) else shape[0]


def line_in_beats(desc):
    return -(-block_shape(desc)[1] // model.IN_LANES)


def row_only(desc):
    return bool(desc.get("row_only", 0))


def listed_mask(desc):
    """Rows of the block that its frame carries, every row unless row-only."""
    n_c = flat_rows(desc)
    if not row_only(desc):
        return np.ones(n_c, dtype=bool)
    return np.array([(desc["row_map"] >> row) & 1 for row in range(n_c)], dtype=bool)


def llr_block_beats(desc):
    return len(line_rows(desc)) * line_in_beats(desc)


def line_out_beats(desc):
    return -(-block_shape(desc)[1] // model.OUT_BEAT_BITS)


def enc_out_beat_count(desc):
    return flat_rows(desc) * line_out_beats(desc)


def user_beats(desc):
    if is_3d(desc):
        return -(-int(np.prod(user_array_shape(desc))) // model.OUT_BEAT_BITS)
    rows, columns = user_shape(desc)
    if row_only(desc):
        rows = int(listed_mask(desc)[:rows].sum())
    return -(-rows * columns // model.OUT_BEAT_BITS)


def line_rows(desc):
    """Row of every line on a stream, stride and offset taken modulo n_c',
    or the listed rows of a row-only block in increasing order. The lines of a
    3D block are its flat rows."""
    n_c = flat_rows(desc)
    if row_only(desc):
        return [int(row) for row in np.flatnonzero(listed_mask(desc))]
    stride = desc["stride"] % n_c
    offset = desc["offset"] % n_c
    return [(offset + stride * i) % n_c for i in range(n_c)]


def stride_allowed(stride, n_c):
    if stride % 2 == 0:
        return False
    return all(stride % prime or (n_c // SHORT_UNIT) % prime for prime in ODD_PRIMES)


def refusal(desc, decoder=True):
    """Why a push of this descriptor is refused, as REASON_* bits, or 0."""
    reasons = 0
    if desc["row_code"] > 2 or desc["col_code"] > 2:
        return REASON_OTHER
    rows_only = decoder and row_only(desc)
    if is_3d(desc):
        return refusal_3d(desc, decoder)
    if desc.get("row_short", 0) > short_max(desc["row_code"]) or desc.get("col_short", 0) > short_max(desc["col_code"]):
        reasons |= REASON_SHORTENING
    elif rows_only:
        if desc["row_map"] == 0 or desc["row_map"] >> block_shape(desc)[0]:
            reasons |= REASON_ROW_ONLY
    elif not stride_allowed(desc["stride"], block_shape(desc)[0]):
        reasons |= REASON_STRIDE
    if decoder and not (3 <= desc["p"] <= 5 and 3 <= desc["reduced_p"] <= desc["p"] and desc["max_half_iters"] <= 8):
        reasons |= REASON_OTHER
    if rows_only and (desc.get("return_en", 0) or desc["max_half_iters"] > 1):
        reasons |= REASON_ROW_ONLY
    return reasons


def refusal_3d(desc, decoder=True):
    """Refusal of a descriptor with a depth code: the size of the block, the
    depth shortening, a stride against the n_d' n_c' lines and the row-only bit."""
    reasons = 0
    depth_parent = DEPTH_PARENT[desc["depth_code"]]
    shortenings = ((desc["row_code"], desc.get("row_short", 0)), (desc["col_code"], desc.get("col_short", 0)),
                   (depth_parent, desc.get("depth_short", 0)))
    if any(short > short_max(code) for code, short in shortenings):
        reasons |= REASON_SHORTENING
    else:
        n_d, n_c, n_r = array_shape(desc)
        if n_d * n_c * n_r > MAX_POSITIONS:
            reasons |= REASON_OTHER
        # a row-only descriptor's stride is not checked
        rows_only = decoder and row_only(desc)
        if not rows_only and not (stride_allowed(desc["stride"], n_c) and stride_allowed(desc["stride"], n_d)):
            reasons |= REASON_STRIDE
    if decoder and not (3 <= desc["p"] <= 5 and 3 <= desc["reduced_p"] <= desc["p"] and desc["max_half_iters"] <= 8):
        reasons |= REASON_OTHER
    if decoder and row_only(desc):
        reasons |= REASON_ROW_ONLY
    return reasons


def shortened(desc):
    return desc.get("row_short", 0) or desc.get("col_short", 0)


# a lower limit on half-iterations, for narrowing a fault down
half_iteration_limit = None

# every accepted descriptor written unshortened, for running the tests of shortened codes on a design without them
shortening_off = False

# processes that decode the blocks of a long test
workers = 1
PARALLEL_BLOCKS = 16


def dec_descriptor(row_code, col_code, tag, **fields):
    desc = dict(RECOMMENDED, row_code=row_code, col_code=col_code, tag=tag)
    desc.update(fields)
    if shortening_off:
        desc.update(row_short=0, col_short=0)
    if half_iteration_limit is not None:
        desc["max_half_iters"] = min(desc["max_half_iters"], half_iteration_limit)
    return desc


def enc_descriptor(row_code, col_code, tag, stride=1, offset=0, row_short=0, col_short=0):
    if shortening_off:
        row_short = col_short = 0
    return {"row_code": row_code, "col_code": col_code, "tag": tag, "stride": stride, "offset": offset,
            "row_short": row_short, "col_short": col_short}


# Record layouts of the vector files and of the descriptor registers, each
# field as (name, bits) from the top bit down, the same list as the packed
# structs of the testbench. Reserved fields are written as 0.
ENGINE_EXT_BITS = 6
DEC_DESC0_FIELDS = (
    ("row_only", 1), ("hint_en", 1), ("col_short", 5), ("row_short", 5), ("return_en", 1), ("reduce_en", 1),
    ("skip_en", 1), ("early_term_en", 1), ("reserved_15", 1), ("reduced_p", 3), ("reserved_11", 1), ("p", 3),
    ("max_half_iters", 4), ("col_code", 2), ("row_code", 2),
)
DESC_INTERLEAVE_FIELDS = (("tag", 16), ("offset", 8), ("stride", 8))
DEC_DESC2_FIELDS = (
    ("depth_code", 2), ("reserved_29", 1), ("tracks_minus_one", 5), ("reserved_23", 3), ("skip_threshold", 5),
    ("reserved_15", 1), ("depth_short", 5), ("reduce_threshold", 10),
)
DEC_DESC_WORDS_FIELDS = (("desc4", 32), ("desc3", 32), ("desc2", 32), ("desc1", 32), ("desc0", 32))
ENC_DESC0_FIELDS = (
    ("depth_code", 2), ("col_short", 5), ("row_short", 5), ("reserved_19", 5), ("depth_short", 5),
    ("reserved_9", 6), ("col_code", 2), ("row_code", 2),
)
ENC_DESC_WORDS_FIELDS = (("desc1", 32), ("desc0", 32))
LLR_FIELDS = (("kind", 8), ("data", 128))
DEC_BLOCK_FIELDS = (("engine_count", 32), ("engine_start", 32), ("out_count", 32), ("out_start", 32))
DEC_OUT_FIELDS = (("reserved_67", 1), ("last", 1), ("user", 2), ("data", 64))
ENGINE_OUT_FIELDS = (("decision", model.LANES), ("ext", model.LANES * ENGINE_EXT_BITS))
ENGINE_FIELDS = (
    ("reserved_927", 14), ("depth", 1), ("column", 1), ("valid", model.NUM_ENGINES),
    ("engine", model.NUM_ENGINES * (model.LANES + model.LANES * ENGINE_EXT_BITS)),
)
ENC_BLOCK_FIELDS = (("out_count", 32), ("out_start", 32), ("in_count", 32), ("in_start", 32))
ENC_IN_FIELDS = (("event_tag", 16), ("reserved_67", 1), ("event_beat", 1), ("last", 1), ("user", 1), ("data", 64))
ENC_OUT_FIELDS = (("reserved_67", 2), ("last", 1), ("user", 1), ("data", 64))
RESET_FIELDS = (
    ("hint_limit", 32), ("enc_first", 32), ("dec_first", 32), ("reserved_63", 21), ("drain", 1), ("apb", 1),
    ("tail", 1), ("stream", 8), ("beat", 32),
)
RET_BLOCK_FIELDS = (("channel", 32), ("next_round", 32), ("count", 32), ("start", 32))
RET_OUT_FIELDS = (("last", 1), ("user", 1), ("data", 128))
DEC_HOLD_FIELDS = (("steady", 1), ("limit", 32), ("shortest", 32))
HINT_IN_FIELDS = (("delay", 24), ("marks", 6), ("last", 1), ("user", 1), ("data", 64))
HINT_BLOCK_FIELDS = (("start", 32), ("flags", 32), ("take_end", 32))
HINT_PAIR_FIELDS = (("plain", 32), ("hinted", 32))
REFUSED_FIELDS = (("error", 8), ("reasons", 4), ("kind", 4), ("enc", 64), ("dec", 160))
RATE_FIELDS = (("estimate", 32), ("user_bits", 32), ("count", 16), ("first", 16))
ENC_PUSH_FIELDS = (("early", 1), ("llr_gate", 1), ("beat", 30))


def record_bits(fields):
    return sum(width for _, width in fields)


def field_low(fields, name):
    """Lowest bit of a field in its record."""
    low = record_bits(fields)
    for field, width in fields:
        low -= width
        if field == name:
            return low
    raise KeyError(name)


def pack(fields, values):
    """One record from its field values."""
    row = 0
    for name, width in fields:
        value = 0 if name.startswith("reserved") else int(values[name])
        assert 0 <= value < 1 << width, (name, value)
        row = row << width | value
    return row


ENGINE_OUT_BITS = record_bits(ENGINE_OUT_FIELDS)
ENGINE_DECISION_LOW = field_low(ENGINE_OUT_FIELDS, "decision")
DEC_OPTIONAL = {"return_en": 0, "row_short": 0, "col_short": 0, "hint_en": 0, "row_only": 0, "tracks_minus_one": 0,
                "depth_short": 0, "depth_code": 0}
ENC_OPTIONAL = {"row_short": 0, "col_short": 0, "depth_short": 0, "depth_code": 0}


def scale_word(table):
    return sum(value << (4 * h) for h, value in enumerate(table))


def row_map_word(desc):
    """DEC_ROW_MAP7 to DEC_ROW_MAP0 as one word, 0 for a block that is not row-only."""
    if not row_only(desc):
        return 0
    words = model.dec_row_map_registers(desc)
    return sum(word << (32 * index) for index, word in enumerate(words))


def dec_registers(desc):
    values = {**DEC_OPTIONAL, **desc}
    registers = [
        pack(DEC_DESC0_FIELDS, values),
        pack(DESC_INTERLEAVE_FIELDS, values),
        pack(DEC_DESC2_FIELDS, values),
        scale_word(desc["alpha_table"]),
        scale_word(desc["beta_table"]),
    ]
    if desc["row_code"] < 3 and desc["col_code"] < 3 and desc["max_half_iters"] <= 8:
        assert registers == model.dec_descriptor_registers(desc), desc
    return registers


def enc_registers(desc):
    values = {**ENC_OPTIONAL, **desc}
    return [pack(ENC_DESC0_FIELDS, values), pack(DESC_INTERLEAVE_FIELDS, values)]


def dec_desc_row(desc):
    return pack(DEC_DESC_WORDS_FIELDS, dict(zip(("desc0", "desc1", "desc2", "desc3", "desc4"), dec_registers(desc))))


def enc_desc_row(desc):
    return pack(ENC_DESC_WORDS_FIELDS, dict(zip(("desc0", "desc1"), enc_registers(desc))))


def sigma_for(row_code, col_code, ebn0_db, row_short=0, col_short=0):
    rate = (data_length(row_code, row_short) * data_length(col_code, col_short)
            / (line_length(row_code, row_short) * line_length(col_code, col_short)))
    return math.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))


def desc_sigma(desc, ebn0_db):
    if is_3d(desc):
        rate = np.prod(user_array_shape(desc)) / np.prod(array_shape(desc))
        return math.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))
    return sigma_for(desc["row_code"], desc["col_code"], ebn0_db, desc.get("row_short", 0), desc.get("col_short", 0))


def random_codeword(row_code, col_code, rng, row_short=0, col_short=0):
    shape = {"row_code": row_code, "col_code": col_code, "row_short": row_short, "col_short": col_short}
    user = rng.integers(0, 2, user_shape(shape)).astype(np.uint8)
    codeword = model.encode_block(user, shape)
    assert codeword.shape == block_shape(shape), (codeword.shape, shape)
    return user, codeword


def desc_codeword(desc, rng):
    if is_3d(desc):
        user = rng.integers(0, 2, user_array_shape(desc)).astype(np.uint8)
        codeword = model.encode_block(user, desc)
        assert codeword.shape == array_shape(desc), (codeword.shape, desc)
        return user, codeword
    return random_codeword(desc["row_code"], desc["col_code"], rng, desc.get("row_short", 0), desc.get("col_short", 0))


def noisy_soft(codeword, sigma, rng):
    """7-bit stream values of BPSK over AWGN, eight soft units per unit of amplitude."""
    noise = np.rint(CHANNEL_SCALE * sigma * rng.standard_normal(codeword.shape)).astype(np.int64)
    return np.clip(CHANNEL_SCALE * (1 - 2 * codeword.astype(np.int64)) + noise, -64, 63)


def llr_beats(soft, erased, desc, garbage=None):
    """LLR input beats of one block. Every line starts on a new beat, and the
    lanes past the end of a line carry random values and erasure flags when a
    generator is given."""
    soft = np.asarray(soft, dtype=np.int64)
    erased = np.asarray(erased, dtype=bool)
    assert soft.shape == array_shape(desc), (soft.shape, desc)
    n_r = soft.shape[-1]
    soft = soft.reshape(-1, n_r)
    erased = erased.reshape(soft.shape)
    assert np.all((soft >= -64) & (soft <= 63))
    width = line_in_beats(desc) * model.IN_LANES
    rows = line_rows(desc)
    lanes = np.zeros((len(rows), width), dtype=np.uint8)
    lanes[:, :n_r] = ((soft[rows] & 0x7F) | np.where(erased[rows], 0x80, 0)).astype(np.uint8)
    if width > n_r and garbage is not None:
        lanes[:, n_r:] = garbage.integers(0, 256, (len(rows), width - n_r), dtype=np.uint8)
    raw = lanes.tobytes()
    count = len(rows) * width // model.IN_LANES
    size = model.IN_LANES
    return [
        {"tdata": int.from_bytes(raw[size * i : size * (i + 1)], "little"), "tuser": int(i == 0), "tlast": int(i == count - 1)}
        for i in range(count)
    ]


def encoder_out_beats(codeword, desc):
    """Coded lines in channel order, each line starting on a new beat."""
    codeword = np.asarray(codeword).reshape(-1, np.asarray(codeword).shape[-1])
    beats = []
    for row in line_rows(desc):
        beats.extend({"tdata": word, "tuser": 0, "tlast": 0} for word in model.pack_bits(codeword[row]))
    beats[0]["tuser"] = 1
    beats[-1]["tlast"] = 1
    return beats


def engine_words(result):
    """Engine output beats of a decoded block in schedule order, with the
    engines that must be valid. The last group of a half-iteration over an
    odd multiple of eight lines has engines 0 to 7 only. A row-only block
    dispatches only the groups that hold a listed row, and only the engines
    of listed rows are valid."""
    words = []
    lanes = np.arange(model.LANES)
    for half in result.halves:
        column = half.dimension != "row"
        decisions = half.decisions.T if column else half.decisions
        extrinsics = half.extrinsics.T if column else half.extrinsics
        lines, length = decisions.shape
        groups = -(-lines // model.NUM_ENGINES)
        padded = groups * model.NUM_ENGINES
        present = np.zeros(padded, dtype=bool)
        present[:lines] = result.listed if result.row_only else True
        if padded != lines:
            decisions = np.concatenate([decisions, np.zeros((padded - lines, length), dtype=decisions.dtype)])
            extrinsics = np.concatenate([extrinsics, np.zeros((padded - lines, length), dtype=extrinsics.dtype)])
        present = present.reshape(groups, model.NUM_ENGINES)
        engine_masks = [sum(1 << int(engine) for engine in np.flatnonzero(row)) for row in present]
        engine_mask = (1 << ENGINE_OUT_BITS) - 1
        lane_masks = [sum(engine_mask << (ENGINE_OUT_BITS * int(engine)) for engine in np.flatnonzero(row)) for row in present]
        shape = (groups, model.NUM_ENGINES, length // model.LANES, model.LANES)
        ext = (extrinsics.astype(np.int64) & 0x3F).astype(np.uint64).reshape(shape)
        bits = decisions.astype(np.uint64).reshape(shape)
        shifts = (ENGINE_EXT_BITS * lanes).astype(np.uint64)
        decision_shifts = (ENGINE_DECISION_LOW + lanes).astype(np.uint64)
        lane_bits = (ext << shifts).sum(axis=3) | (bits << decision_shifts).sum(axis=3)

        # 56 bits of each engine, engine 0 lowest, as seven bytes each
        ordered = np.ascontiguousarray(lane_bits.transpose(0, 2, 1)).astype("<u8")
        raw = ordered.view(np.uint8).reshape(shape[0], shape[2], model.NUM_ENGINES, 8)[..., :7].tobytes()
        size = 7 * model.NUM_ENGINES
        for index in range(shape[0] * shape[2]):
            group = index // shape[2]
            if not engine_masks[group]:
                continue
            word = int.from_bytes(raw[size * index : size * (index + 1)], "little")
            word &= lane_masks[group]
            fields = {"depth": 0, "column": int(column), "valid": engine_masks[group], "engine": word}
            words.append(pack(ENGINE_FIELDS, fields))
    return words


def half_lines(array, dimension):
    """Lines of one dimension of an (n_d', n_c', n_r') array: row (z, r) is
    line z n_c' + r, column (z, c) line z n_r' + c and depth line (r, c) line
    r n_r' + c, position j of a line being the column, the row or the plane."""
    n_d, n_c, n_r = array.shape
    if dimension == "row":
        return array.reshape(n_d * n_c, n_r)
    if dimension == "col":
        return array.transpose(0, 2, 1).reshape(n_d * n_r, n_c)
    return array.transpose(1, 2, 0).reshape(n_c * n_r, n_d)


def dispatch_3d(shape, dimension):
    """Slot and engine of every line of one dimension, in the line order of
    half_lines. Rows and columns go in groups of sixteen lines of one plane,
    plane after plane, and a plane whose lines are an odd multiple of eight
    ends with a group of eight. Depth line (2 g + e div 8, 8 s + e mod 8)
    goes to engine e in slot (g, s), g outer."""
    n_d, n_c, n_r = shape
    engines = model.NUM_ENGINES
    if dimension in ("row", "col"):
        per_plane = n_c if dimension == "row" else n_r
        groups = -(-per_plane // engines)
        plane, index = np.divmod(np.arange(n_d * per_plane), per_plane)
        return plane * groups + index // engines, index % engines, n_d * groups
    row, column = np.divmod(np.arange(n_c * n_r), n_r)
    steps = n_r // model.LANES
    slot = (row // 2) * steps + column // model.LANES
    engine = (row % 2) * model.LANES + column % model.LANES
    return slot, engine, (n_c // 2) * steps


def engine_words_3d(result, desc):
    """Engine output beats of a 3D block in schedule order, slot after slot
    and beat after beat, lane k of beat s being position 8 s + k of the line."""
    shape = array_shape(desc)
    words = []
    lanes = np.arange(model.LANES)
    for half in result.halves:
        dimension = {"row": "row", "column": "col", "col": "col", "depth": "depth"}[half.dimension]
        decisions = half_lines(np.asarray(half.decisions).reshape(shape), dimension)
        extrinsics = half_lines(np.asarray(half.extrinsics).reshape(shape), dimension)
        slot, engine, slots = dispatch_3d(shape, dimension)
        beats = decisions.shape[1] // model.LANES
        ext = (extrinsics.astype(np.int64) & 0x3F).astype(np.uint64).reshape(-1, beats, model.LANES)
        bits = decisions.astype(np.uint64).reshape(-1, beats, model.LANES)
        values = (ext << (ENGINE_EXT_BITS * lanes).astype(np.uint64)).sum(axis=2) | (
            bits << (ENGINE_DECISION_LOW + lanes).astype(np.uint64)
        ).sum(axis=2)
        grid = np.zeros((slots, beats, model.NUM_ENGINES), dtype="<u8")
        grid[slot, :, engine] = values
        present = np.zeros((slots, model.NUM_ENGINES), dtype=bool)
        present[slot, engine] = True
        flags = {"column": int(dimension == "col"), "depth": int(dimension == "depth")}
        raw = grid.view(np.uint8).reshape(slots, beats, model.NUM_ENGINES, 8)[..., :7].tobytes()
        size = 7 * model.NUM_ENGINES
        for group in range(slots):
            mask = sum(1 << int(e) for e in np.flatnonzero(present[group]))
            for beat in range(beats):
                index = group * beats + beat
                word = int.from_bytes(raw[size * index : size * (index + 1)], "little")
                words.append(pack(ENGINE_FIELDS, {**flags, "valid": mask, "engine": word}))
    return words


def overload_3d(erased, desc):
    """The 3D peeling rule on an (n_d', n_c', n_r') erasure array: dead rows
    (z, r), dead columns (z, c), dead depth lines (r, c) and the overload."""
    erased = np.asarray(erased, dtype=bool)
    d_r = model.CODES[desc["row_code"]].d
    d_c = model.CODES[desc["col_code"]].d
    d_d = model.CODES[DEPTH_PARENT[desc["depth_code"]]].d
    heavy = erased.sum(axis=2) >= d_r
    in_heavy = erased & heavy[:, :, None]
    stuck_columns = in_heavy.sum(axis=1) >= d_c
    stuck_depth = in_heavy.sum(axis=0) >= d_d
    both = stuck_columns[:, None, :] & stuck_depth[None, :, :]
    dead_rows = (erased & both).sum(axis=2) >= d_r
    in_dead = erased & dead_rows[:, :, None]
    dead_columns = in_dead.sum(axis=1) >= d_c
    dead_depth = in_dead.sum(axis=0) >= d_d
    overload = (dead_rows.sum() >= d_c * d_d and dead_columns.sum() >= d_r * d_d
                and dead_depth.sum() >= d_r * d_c)
    return dead_rows, dead_columns, dead_depth, bool(overload)


def decode_job(job):
    llr, erased, desc, keep_arrays = job
    result = model.decode_block(llr, erased, desc)
    if not keep_arrays:
        # the arrays of every half-iteration are only needed for the engine beats
        for half in result.halves:
            half.decisions = None
            half.extrinsics = None
    return result


def decode_all(jobs):
    if workers > 1 and len(jobs) >= PARALLEL_BLOCKS:
        with multiprocessing.get_context("fork").Pool(workers) as pool:
            return pool.map(decode_job, jobs, chunksize=4)
    return [decode_job(job) for job in jobs]


def framing_flags(beats, desc):
    """Framing case of one block, from its beats up to the next start marker."""
    expected = llr_block_beats(desc)
    ends = [i for i, beat in enumerate(beats[:expected]) if beat["tlast"]]
    if ends and ends[0] + 1 < expected:
        return FLAG_EARLY_TLAST
    if len(beats) < expected:
        return FLAG_CUT_BY_TUSER
    if not beats[expected - 1]["tlast"]:
        return FLAG_LONG if len(beats) > expected else FLAG_MISSING_TLAST
    return FLAG_LONG if len(beats) > expected else 0


def block_flags(result, desc):
    flags = (desc["row_code"] | desc["col_code"] << 2) << FLAG_CODES_SHIFT
    converged = bool(result.halves) and result.halves[-1].failing == 0
    if result.row_only:
        converged = result.rows_valid
    if result.success:
        flags |= FLAG_SUCCESS
    if desc["early_term_en"] and 0 < result.half_iters < desc["max_half_iters"] and converged:
        flags |= FLAG_EARLY_EXIT
    if result.half_iters == 0 and desc["max_half_iters"] > 0:
        flags |= FLAG_ZERO_EXIT
    if result.half_iters == desc["max_half_iters"] > 0 and not converged:
        flags |= FLAG_NOT_CONVERGED
    if any(half.p != desc["p"] for half in result.halves):
        flags |= FLAG_REDUCED
    if any(half.skipped.any() for half in result.halves):
        flags |= FLAG_SKIPPED
    if result.erasure_overload:
        flags |= FLAG_OVERLOAD
    n_c, n_r = block_shape(desc)
    if desc.get("row_short", 0):
        flags |= FLAG_ROW_SHORT
    if desc.get("col_short", 0):
        flags |= FLAG_COL_SHORT
    if n_r // SHORT_UNIT % 2:
        flags |= FLAG_ROW_ODD
    if n_c // SHORT_UNIT % 2:
        flags |= FLAG_COL_ODD
    if desc.get("return_en", 0):
        flags |= FLAG_RETURN_EN
    if result.return_frame:
        flags |= FLAG_RETURN_FRAME
    if is_3d(desc):
        flags |= FLAG_THIRD
        if desc.get("depth_short", 0):
            flags |= FLAG_DEPTH_SHORT
        if depth_length(desc) // SHORT_UNIT % 2:
            flags |= FLAG_DEPTH_ODD
        if desc["depth_code"] == 2:
            flags |= FLAG_DEPTH_LONG
    if result.row_only:
        flags |= FLAG_ROW_ONLY
        if result.rows_valid:
            flags |= FLAG_ROWS_VALID
        if not user_beats(desc):
            flags |= FLAG_NO_DATA
        if result.dead_rows.any():
            flags |= FLAG_DEAD_ROW
    return flags


class Case:
    def __init__(self, name):
        self.name = name
        self.llr = []
        self.dec_descs = []
        self.dec_results = []
        self.enc_descs = []
        self.enc_in = []
        self.enc_out = []
        self.enc_in_blocks = []
        self.enc_framing_tag = NONE
        self.enable_reads = 0
        self.noise = []
        self.loop_blocks = []
        self.loop = 0
        self.resets = []
        self.first_after_reset = 0
        self.enc_first_after_reset = 0
        self.block_llr_start = []
        self.block_framing = []
        self.irq_enable = 0
        self.register_checks = 0
        self.shadow_races = 0
        self.power_blocks = 0
        self.power_limit = 0
        self.engine_check = True
        self.measure = (NONE, 0)
        self.watchdog = 200000
        self.percents = (70, 70, 70, 70)
        self.refused = []
        self.rate_groups = []
        self.ret_ready = 70
        self.ret_hold = (NONE, 0)
        # blocks whose decoded output is held until their frame is sent, and blocks taken at full ready
        self.dec_holds = set()
        self.dec_steady = set()
        # blocks whose first llr beat must come at an edge before the last status beat of the block ahead
        self.no_drain = set()
        # a block whose frame forms the next round of the read channel: block -> (next block, channel block)
        self.loop_links = {}
        self.garbage = np.random.default_rng(zlib.crc32(name.encode()))

        # hint stream, the framing case built into each block's list, and the pairing from the model
        self.hint = []
        self.hint_cases = {}
        self.hint_percent = 70
        self.hint_pairs = []
        self.hint_bound = set()
        # blocks of hint_bound whose first llr beat the testbench must check, 0 for at least one
        self.hint_bound_min = 0
        self.hint_takes = []
        self.hint_limits = []
        self.hint_overload = []
        self.hint_ends = []
        self.hint_final = 0

    # hint stream
    def add_hint_beats(self, beats, drop=False, delay=0, stall=False):
        start = len(self.hint)
        for index, beat in enumerate(beats):
            marks = (HINT_DROP if drop else 0) | (HINT_STALL if stall and index == 0 else 0)
            self.hint.append(dict(beat, marks=marks, delay=delay if index == 0 else 0))
        return start

    def add_hint_list(self, tag, records, count=None, last_at=None, extra=0, delay=0, stall=False):
        """One list, with its first beat offered only after delay cycles."""
        return self.add_hint_beats(model.hint_list_beats(tag, records, count, last_at, extra), delay=delay, stall=stall)

    def add_stray_hints(self, count, rng):
        """Beats without tuser, which the input unit drops while it seeks a header."""
        beats = [{"tdata": int(rng.integers(0, 1 << 63)), "tuser": 0, "tlast": int(rng.random() < 0.3)}
                 for _ in range(count)]
        return self.add_hint_beats(beats, drop=True)

    def hint_last_block(self, reset):
        """Last block whose list the input unit surely takes before a reset, or
        None for every block of the section. The hint source stops at that
        list, so the reset finds the hint input at a known beat."""
        if reset is None or reset["drain"]:
            return None
        stream, block, _ = reset["at"]
        if "hint_block" in reset:
            return reset["hint_block"]
        if stream in (STREAM_LLR, STREAM_DEC_OUT, STREAM_RET):
            return block
        return None

    def hint_pass(self):
        """The model's take of every block and the hint beat at every reset.
        Blocks past the last one of a section that takes its list before the
        reset are lost, and so is every block with hints behind them."""
        hint_input = model.HintInput(self.hint)
        takes = [None] * len(self.dec_descs)
        self.hint_ends = [NONE] * len(self.dec_descs)
        limits = []
        bounds = [0] + [reset["dec_first"] for reset in self.resets] + [len(self.dec_descs)]
        for section, (first, end) in enumerate(zip(bounds, bounds[1:])):
            reset = self.resets[section] if section < len(self.resets) else None
            last = self.hint_last_block(reset)
            trigger = reset["at"][2] + 1 if reset is not None and reset["at"][0] == STREAM_HINT else None
            stalled = False
            for block in range(first, end):
                desc = self.dec_descs[block]
                if not desc.get("hint_en", 0):
                    if not stalled:
                        takes[block] = hint_input.take(desc)
                        self.hint_ends[block] = hint_input.position
                    continue
                if stalled or (last is not None and block > last):
                    stalled = True
                    continue
                if trigger is None:
                    takes[block] = hint_input.take(desc)
                    self.hint_ends[block] = hint_input.position
                    continue
                saved = copy.deepcopy(hint_input)
                try:
                    take = hint_input.take(desc)
                except model.HintStreamError:
                    take = None
                if take is None or hint_input.position > trigger:
                    hint_input = saved
                    stalled = True
                    continue
                takes[block] = take
                self.hint_ends[block] = hint_input.position
            if reset is not None:
                if trigger is None:
                    assert reset["at"][0] not in (STREAM_ENC_IN, STREAM_ENC_OUT) or last is not None or not any(
                        desc.get("hint_en", 0) for desc in self.dec_descs[first:end]
                    ), (self.name, "an encoder trigger needs the last block that takes its list")
                    limit = hint_input.position
                else:
                    limit = trigger
                hint_input.reset(limit)
                limits.append(limit)
        self.hint_final = hint_input.position
        return takes, limits

    # decoder blocks on the LLR stream
    def add_llr_beats(self, beats):
        for beat in beats:
            kind = (KIND_USER if beat["tuser"] else 0) | (KIND_LAST if beat["tlast"] else 0)
            self.llr.append((kind, beat["tdata"]))

    def add_block(self, soft, erased, desc, garbage=True):
        beats = llr_beats(soft, erased, desc, self.garbage if garbage else None)

        # the model must read back what the stream carries, whatever the ignored lanes hold
        llr, erased_read, framing_error = model.llr_block_from_beats(beats, desc)
        listed = listed_mask(desc).reshape(array_shape(desc)[:-1] + (1,))
        sent = model.formatter_llr(soft, erased)
        assert not framing_error and np.array_equal(erased_read, erased & listed), (self.name, desc["tag"])
        assert np.array_equal(llr, np.where(listed, sent, 0)), (self.name, desc["tag"])
        self.block_llr_start.append(len(self.llr))
        self.add_llr_beats(beats)
        self.dec_descs.append(desc)
        return beats

    def mark_reset(self, at, tail=1, apb=0, drain=0, hint_block=None):
        """Reset just after beat offset of block on stream (at), ahead of the blocks that follow.

        With tail set the sources offer the rest of a cut block after the reset, with apb
        set the reset waits for an APB access in flight, and with drain set it waits until
        every output beat of the blocks before it has been taken. A reset on the hint
        stream is given as (STREAM_HINT, None, beat).
        """
        self.llr.append((KIND_RESET, 0))
        self.first_after_reset = len(self.dec_descs)
        self.enc_first_after_reset = len(self.enc_descs)
        self.resets.append(
            {"at": at, "tail": tail, "apb": apb, "drain": drain, "dec_first": self.first_after_reset,
             "enc_first": self.enc_first_after_reset, "marker": len(self.llr) - 1}
        )
        if hint_block is not None:
            self.resets[-1]["hint_block"] = hint_block

    def decode_stream(self):
        """Model view of every decoder block, split at the start markers of each section."""
        sections = [[]]
        positions = [[]]
        for position, (kind, data) in enumerate(self.llr):
            if kind == KIND_RESET:
                sections.append([])
                positions.append([])
            else:
                sections[-1].append({"tdata": data, "tuser": kind & KIND_USER, "tlast": (kind >> 1) & 1})
                positions[-1].append(position)
        blocks = []
        self.block_framing = []
        for section, section_positions in zip(sections, positions):
            section_blocks = model.split_blocks(section)
            stray = len(section) - sum(len(beats) for beats in section_blocks)
            start = stray
            for index, beats in enumerate(section_blocks):
                desc = self.dec_descs[len(blocks) + index]
                flags = framing_flags(beats, desc)
                if index == 0 and stray:
                    flags |= FLAG_STRAY_BEFORE
                self.block_framing.append(flags)

                # the beat at which the input unit ends the block, none for a block cut by a start marker
                expected = llr_block_beats(desc)
                ends = [i for i, beat in enumerate(beats[:expected]) if beat["tlast"]]
                taken = ends[0] + 1 if ends else min(len(beats), expected)
                if ends or taken == expected:
                    position = section_positions[start + taken - 1]
                    kind, data = self.llr[position]
                    self.llr[position] = (kind | KIND_END, data)
                start += len(beats)
            blocks.extend(section_blocks)
        assert len(blocks) == len(self.dec_descs), (self.name, len(blocks), len(self.dec_descs))
        self.hint_takes, self.hint_limits = self.hint_pass()
        jobs = []
        self.hint_overload = []
        for index, (beats, desc) in enumerate(zip(blocks, self.dec_descs)):
            take = self.hint_takes[index]
            view = model.formatter_view(beats, desc, take)
            llr, erased, framing_error = model.llr_block_from_beats(beats, desc)
            if not take or not take["records"]:
                assert np.array_equal(view["llr"], llr) and np.array_equal(view["erased"], erased), (self.name, index)
            if is_3d(desc):
                self.hint_overload.append(overload_3d(view["erased"], desc)[3] and not overload_3d(erased, desc)[3])
                jobs.append((view["llr"], view["erased"], dict(desc, framing_error=view["framing_error"],
                            hinted_count=view["hinted_count"], hint_framing=view["hint_framing"],
                            hint_mismatch=view["hint_mismatch"]), self.engine_check))
                continue
            self.hint_overload.append(
                not row_only(desc)
                and view["erased"].sum() > erased.sum()
                and model.erasure_state(view["erased"], model.row_code_of(desc), model.col_code_of(desc))[2]
                and not model.erasure_state(erased, model.row_code_of(desc), model.col_code_of(desc))[2]
            )
            loaded = dict(desc, framing_error=view["framing_error"], hinted_count=view["hinted_count"],
                          hint_framing=view["hint_framing"], hint_mismatch=view["hint_mismatch"])
            jobs.append((view["llr"], view["erased"], loaded, self.engine_check))
        self.dec_results = decode_all(jobs)

        # the model's 3D overload against the peeling rule worked out here
        for (_, erased, desc, _), result in zip(jobs, self.dec_results):
            if is_3d(desc):
                assert overload_3d(erased, desc)[3] == bool(result.erasure_overload), (self.name, desc["tag"])
        for index, desc in enumerate(self.dec_descs):
            if index in self.hint_cases and self.hint_takes[index] and not self.hint_takes[index]["hint_mismatch"]:
                assert self.hint_takes[index]["hint_framing"], (self.name, index, self.hint_cases[index])

    # encoder blocks
    def add_encoder_block(self, user, desc):
        self.enc_descs.append(desc)
        assert user.shape == user_array_shape(desc), (self.name, user.shape, desc)
        beats = model.encoder_input_beats(user)
        assert len(beats) == user_beats(desc)
        self.enc_in_blocks.append((len(self.enc_in), len(beats)))
        self.enc_in.extend(beats)
        codeword = model.encode_block(user, desc)
        beats = encoder_out_beats(codeword, desc)
        assert beats == model.encoder_output_beats(codeword, desc), (self.name, desc["tag"])
        self.enc_out.extend(beats)
        return codeword

    def encode_stream(self, beats, descs):
        """Encoder blocks of a raw input stream, split at its start markers.

        The beat that decides a framing error carries an event mark, which the
        testbench takes as the earliest point at which ERROR.ENC_FRAMING can be set.
        """
        blocks = model.split_blocks(beats)
        assert len(blocks) == len(descs), (self.name, len(blocks), len(descs))
        stray = len(beats) - sum(len(block) for block in blocks)
        marked = [dict(beat, event=0) for beat in beats]
        base = len(self.enc_in)
        start = stray
        for index, (block, desc) in enumerate(zip(blocks, descs)):
            expected = user_beats(desc)
            user, framing_error = model.encoder_user_bits_from_beats(block, desc)
            ends = [i for i, beat in enumerate(block[:expected]) if beat["tlast"]]
            if ends and ends[0] + 1 < expected:
                event = start + ends[0]
            elif len(block) < expected:
                assert index + 1 < len(blocks), "a short last block is never ended"
                event = start + len(block)
            elif not block[expected - 1]["tlast"]:
                event = start + expected - 1
            else:
                event = None
            assert framing_error == (event is not None), (self.name, index)
            if event is not None:
                marked[event]["event"] = 1
                marked[event]["event_tag"] = desc["tag"]
                self.enc_framing_tag = desc["tag"]
            self.enc_descs.append(desc)
            self.enc_in_blocks.append((base + start, len(block)))
            codeword = model.encode_block(user, desc)
            self.enc_out.extend(encoder_out_beats(codeword, desc))
            start += len(block)
        self.enc_in.extend(marked)

    def add_loop_block(self, row_code, desc, enc_desc, ebn0_db, rng):
        """Encoder output through the testbench read channel into the decoder."""
        self.add_loop(desc, enc_desc, gaussian_noise(rng, sigma_for(row_code, row_code, ebn0_db)), rng)

    def add_loop(self, desc, enc_desc, make_noise, rng):
        """A loop block of any size. The read channel takes one noise sample
        for every bit of an encoder beat, so a line has ceil(n_r'/64) x 64
        samples, of which those past n_r'-1 reach only ignored lanes."""
        user = rng.integers(0, 2, user_array_shape(enc_desc)).astype(np.uint8)
        codeword = self.add_encoder_block(user, enc_desc)
        shape = array_shape(enc_desc)
        n_c, n_r = flat_rows(enc_desc), shape[-1]
        assert array_shape(desc) == shape and line_rows(desc) == line_rows(enc_desc)
        codeword = codeword.reshape(n_c, n_r)
        width = line_out_beats(enc_desc) * model.OUT_BEAT_BITS
        noise = np.clip(np.rint(make_noise(codeword)).astype(np.int64), -64, 63)
        assert noise.shape == (n_c * width,)
        soft = np.zeros((n_c, n_r), dtype=np.int64)
        for line, row in enumerate(line_rows(enc_desc)):
            sample = noise[line * width : line * width + n_r]
            soft[row] = np.clip(CHANNEL_SCALE * (1 - 2 * codeword[row].astype(np.int64)) + sample, -31, 31)
        self.noise.extend(int(value) for value in noise)
        self.dec_descs.append(desc)
        soft = soft.reshape(shape)
        codeword = codeword.reshape(shape)
        erased = np.zeros(shape, dtype=bool)
        self.loop_blocks.append((soft, erased, desc))
        return codeword

    def hint_rows(self):
        """Per block: the hint beats of its take, start and end, and the flags of the cover points."""
        rows = []
        for index, (desc, result) in enumerate(zip(self.dec_descs, self.dec_results)):
            take = self.hint_takes[index] if self.hint_takes else None
            flags = 0
            end = start = NONE
            if take is not None:
                end = self.hint_ends[index]
                start = end - take["beats_taken"]
            if desc.get("hint_en", 0):
                flags |= HINT_ENABLED
                if take is not None:
                    if take["hint_mismatch"]:
                        flags |= HINT_MISMATCH
                    else:
                        flags |= HINT_MATCHED
                    if take["hint_framing"]:
                        flags |= HINT_FRAMING | HINT_CASES.get(self.hint_cases.get(index), 0)
                    if take["records"] and desc.get("tracks_minus_one", 0) == 31:
                        flags |= HINT_TRACKS_32
            if self.hint_overload and self.hint_overload[index]:
                flags |= HINT_OVERLOAD
            if result.hinted_count:
                flags |= HINT_HINTED
            if index in self.hint_bound:
                assert take is not None and take["beats_taken"], (self.name, index)
                flags |= HINT_BOUND
            rows.append(pack(HINT_BLOCK_FIELDS, {"take_end": end, "flags": flags, "start": start}))
        return rows

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        header = f"generated by dv/tb/write_vectors.py for {self.name}"
        out_words = []
        engine = []
        table = []
        post = self.dec_results[self.first_after_reset :]
        for result, desc in zip(self.dec_results, self.dec_descs):
            beats = model.decoded_output_beats(result)
            if not self.engine_check:
                words = []
            elif is_3d(desc):
                words = engine_words_3d(result, desc)
            else:
                words = engine_words(result)
            table.append({"out_start": len(out_words), "out_count": len(beats), "engine_start": len(engine),
                          "engine_count": len(words)})
            out_words.extend(pack(DEC_OUT_FIELDS, {"data": beat["tdata"], "user": beat["tuser"], "last": beat["tlast"]})
                             for beat in beats)
            engine.extend(words)

        # return frames, and for a loop the llr beats of the next round and of its channel block
        ret_words = []
        ret_table = []
        for index, (result, desc) in enumerate(zip(self.dec_results, self.dec_descs)):
            beats = model.return_beats(result, desc)
            derived = channel = NONE
            if index in self.loop_links:
                target, source = self.loop_links[index]
                assert beats, (self.name, index)
                derived, channel = self.block_llr_start[target], self.block_llr_start[source]
            ret_table.append({"start": len(ret_words), "count": len(beats), "next_round": derived, "channel": channel})
            ret_words.extend(pack(RET_OUT_FIELDS, {"data": beat["tdata"], "user": beat["tuser"], "last": beat["tlast"]})
                             for beat in beats)

        # a hold outlasts the frame that the block would send, and ends in an error past its limit
        hold_rows = []
        for index, desc in enumerate(self.dec_descs):
            row = {"steady": int(index in self.dec_steady), "limit": 0, "shortest": 0}
            if index in self.dec_holds:
                beats = llr_block_beats(desc)
                row.update(shortest=beats + 64, limit=2 * beats + 3000)
            hold_rows.append(pack(DEC_HOLD_FIELDS, row))

        enc_table = []
        out_start = 0
        for desc, (in_start, in_count) in zip(self.enc_descs, self.enc_in_blocks):
            out_count = enc_out_beat_count(desc)
            enc_table.append(dict(in_start=in_start, in_count=in_count, out_start=out_start, out_count=out_count))
            out_start += out_count
        assert out_start == len(self.enc_out)
        assert sum(count for _, count in self.enc_in_blocks) <= len(self.enc_in)

        # one row per reset, whose trigger beat must lie in the traffic before it
        reset_rows = []
        dec_first = enc_first = 0
        for reset, hint_limit in zip(self.resets, self.hint_limits or [0] * len(self.resets)):
            stream, block, offset = reset["at"]
            if stream == STREAM_HINT:
                beat = offset
                assert beat < len(self.hint), (self.name, reset)
            elif stream == STREAM_LLR:
                beat = self.block_llr_start[block] + offset
                assert beat < reset["marker"], (self.name, reset)
            elif stream == STREAM_DEC_OUT:
                beat = table[block]["out_start"] + offset
                assert offset < table[block]["out_count"], (self.name, reset)
            elif stream == STREAM_RET:
                beat = ret_table[block]["start"] + offset
                assert offset < ret_table[block]["count"], (self.name, reset)
            elif stream == STREAM_ENC_IN:
                beat = enc_table[block]["in_start"] + offset
                assert offset < enc_table[block]["in_count"], (self.name, reset)
            else:
                beat = enc_table[block]["out_start"] + offset
                assert offset < enc_table[block]["out_count"], (self.name, reset)
            if stream == STREAM_HINT:
                pass
            elif stream in (STREAM_LLR, STREAM_DEC_OUT, STREAM_RET):
                assert dec_first <= block < reset["dec_first"], (self.name, reset)
            else:
                assert enc_first <= block < reset["enc_first"], (self.name, reset)
            dec_first, enc_first = reset["dec_first"], reset["enc_first"]
            reset_rows.append(pack(RESET_FIELDS, {
                "beat": beat, "stream": stream, "tail": reset["tail"], "apb": reset["apb"], "drain": reset["drain"],
                "dec_first": dec_first, "enc_first": enc_first, "hint_limit": hint_limit,
            }))

        flags = []
        previous = None
        for result, desc, framing in zip(self.dec_results, self.dec_descs, self.block_framing or [0] * len(self.dec_descs)):
            flags.append(block_flags(result, desc) | framing)
            if previous is not None and array_shape(desc) != previous:
                flags[-1] |= FLAG_SIZE_CHANGE
            if len(flags) - 1 in self.no_drain:
                flags[-1] |= FLAG_NO_DRAIN
            previous = array_shape(desc)

        power_enable = sum(result.enable_cycles for result in self.dec_results[: self.power_blocks])
        baseline_enable = sum(result.enable_cycles for result in self.dec_results[self.power_blocks :])
        if not self.power_blocks:
            power_enable = baseline_enable = 0

        post_enc = self.enc_descs[self.enc_first_after_reset :]
        enable = sum(result.enable_cycles for result in post)
        failed = sum(1 for result in post if model.counts_failed(result))
        stats = {
            "stat_dec_blocks": len(post),
            "stat_dec_failed": failed,
            "stat_enc_blocks": len(post_enc),
            "stat_half_iters": sum(result.half_iters for result in post),
            "stat_corrected": sum(result.corrected_bits for result in post),
            "stat_dec_framing": sum(1 for result in post if result.framing_error),
            "stat_returned": sum(1 for result in post if result.return_frame),
            "stat_hinted": sum(1 for result in post if result.hinted_count),
            "stat_enable_lo": enable & NONE,
            "stat_enable_hi": enable >> 32,
            "irq_status": (1 if post else 0)
            | (2 if failed else 0)
            | (4 if post_enc else 0)
            | (8 if self.enc_framing_tag != NONE else 0),
        }
        plan = {
            "num_llr": len(self.llr),
            "num_dec_blocks": len(self.dec_descs),
            "num_out": len(out_words),
            "num_engine": len(engine),
            "num_enc_blocks": len(self.enc_descs),
            "num_enc_in": len(self.enc_in),
            "num_enc_out": len(self.enc_out),
            "loop": self.loop,
            "num_resets": len(self.resets),
            "measure_first": self.measure[0],
            "measure_count": self.measure[1],
            "watchdog": self.watchdog,
            "llr_valid_percent": self.percents[0],
            "dec_ready_percent": self.percents[1],
            "enc_valid_percent": self.percents[2],
            "enc_ready_percent": self.percents[3],
            "block_budget": BLOCK_BUDGET,
            "num_noise": len(self.noise),
            "irq_enable": self.irq_enable,
            "register_checks": self.register_checks,
            "shadow_races": self.shadow_races,
            "power_blocks": self.power_blocks,
            "power_enable": power_enable,
            "baseline_enable": baseline_enable,
            "enc_framing_tag": self.enc_framing_tag,
            "enable_reads": self.enable_reads,
            "refused_pushes": len(self.refused),
            "rate_groups": len(self.rate_groups),
            "num_ret": len(ret_words),
            "ret_ready_percent": self.ret_ready,
            "ret_hold_frame": self.ret_hold[0],
            "ret_hold_cycles": self.ret_hold[1],
            "ret_loop": int(bool(self.loop_links)),
            "dec_holds": len(self.dec_holds),
            "num_hint": len(self.hint),
            "hint_valid_percent": self.hint_percent,
            "hint_pairs": len(self.hint_pairs),
            "hint_final": self.hint_final,
            "hint_bound_min": self.hint_bound_min,
            "power_limit": self.power_limit,
            **stats,
        }
        assert self.hint_bound_min <= len(self.hint_bound), self.name
        model.write_memh(os.path.join(folder, "plan.hex"), [plan[name] for name in PLAN_WORDS], 32, header)
        model.write_memh(
            os.path.join(folder, "llr_in.hex"),
            [pack(LLR_FIELDS, {"kind": kind, "data": data}) for kind, data in self.llr] or [0],
            record_bits(LLR_FIELDS),
            header,
        )
        dec_descs = [dec_desc_row(desc) for desc in self.dec_descs]
        model.write_memh(os.path.join(folder, "dec_desc.hex"), dec_descs, record_bits(DEC_DESC_WORDS_FIELDS), header)
        model.write_memh(os.path.join(folder, "dec_row_map.hex"), [row_map_word(desc) for desc in self.dec_descs],
                         model.MAX_ROWS, header)
        model.write_memh(os.path.join(folder, "reset.hex"), reset_rows or [0], record_bits(RESET_FIELDS), header)
        model.write_memh(os.path.join(folder, "dec_block.hex"), [pack(DEC_BLOCK_FIELDS, row) for row in table],
                         record_bits(DEC_BLOCK_FIELDS), header)
        model.write_memh(os.path.join(folder, "dec_flags.hex"), flags, 32, header)
        ret_rows = [pack(RET_BLOCK_FIELDS, row) for row in ret_table]
        model.write_memh(os.path.join(folder, "ret_block.hex"), ret_rows or [0], record_bits(RET_BLOCK_FIELDS), header)
        model.write_memh(os.path.join(folder, "ret_out.hex"), ret_words or [0], record_bits(RET_OUT_FIELDS), header)
        model.write_memh(os.path.join(folder, "dec_hold.hex"), hold_rows or [0], record_bits(DEC_HOLD_FIELDS), header)
        enc_rows = [pack(ENC_BLOCK_FIELDS, row) for row in enc_table]
        model.write_memh(os.path.join(folder, "enc_block.hex"), enc_rows or [0], record_bits(ENC_BLOCK_FIELDS), header)
        model.write_memh(os.path.join(folder, "dec_out.hex"), out_words, record_bits(DEC_OUT_FIELDS), header)
        model.write_memh(os.path.join(folder, "engine.hex"), engine or [0], record_bits(ENGINE_FIELDS), header)
        enc_descs = [enc_desc_row(desc) for desc in self.enc_descs]
        model.write_memh(os.path.join(folder, "enc_desc.hex"), enc_descs or [0], record_bits(ENC_DESC_WORDS_FIELDS),
                         header)
        model.write_memh(
            os.path.join(folder, "enc_in.hex"),
            [
                pack(ENC_IN_FIELDS, {"data": beat["tdata"], "user": beat["tuser"], "last": beat["tlast"],
                                     "event_beat": beat.get("event", 0), "event_tag": beat.get("event_tag", 0)})
                for beat in self.enc_in
            ]
            or [0],
            record_bits(ENC_IN_FIELDS),
            header,
        )
        model.write_memh(
            os.path.join(folder, "enc_out.hex"),
            [pack(ENC_OUT_FIELDS, {"data": beat["tdata"], "user": beat["tuser"], "last": beat["tlast"]})
             for beat in self.enc_out] or [0],
            record_bits(ENC_OUT_FIELDS),
            header,
        )
        model.write_memh(os.path.join(folder, "noise.hex"), [value & 0xFF for value in self.noise] or [0], 8, header)
        refused_rows = []
        for kind, desc, reasons in self.refused:
            row = {"kind": kind, "reasons": reasons, "dec": 0, "enc": 0}
            if kind == REFUSED_DECODER:
                row.update(dec=dec_desc_row(desc), error=ERROR_DEC_INVALID)
            else:
                row.update(enc=enc_desc_row(desc), error=ERROR_ENC_INVALID)
            refused_rows.append(pack(REFUSED_FIELDS, row))
        model.write_memh(os.path.join(folder, "refused.hex"), refused_rows or [0], record_bits(REFUSED_FIELDS), header)
        refused_maps = [row_map_word(desc) if kind == REFUSED_DECODER else 0 for kind, desc, _ in self.refused]
        model.write_memh(os.path.join(folder, "refused_map.hex"), refused_maps or [0], model.MAX_ROWS, header)
        model.write_memh(
            os.path.join(folder, "hint_in.hex"),
            [pack(HINT_IN_FIELDS, {"data": beat["tdata"], "user": beat["tuser"], "last": beat["tlast"],
                                   "marks": beat["marks"], "delay": beat["delay"]}) for beat in self.hint] or [0],
            record_bits(HINT_IN_FIELDS),
            header,
        )
        model.write_memh(os.path.join(folder, "hint_block.hex"), self.hint_rows() or [0],
                         record_bits(HINT_BLOCK_FIELDS), header)
        pair_rows = [pack(HINT_PAIR_FIELDS, {"hinted": hinted, "plain": plain}) for hinted, plain in self.hint_pairs]
        model.write_memh(os.path.join(folder, "hint_pair.hex"), pair_rows or [0], record_bits(HINT_PAIR_FIELDS), header)
        # a rate group's figure holds the user bits in its low word and the schedule estimate above
        rate_rows = []
        for first, count, figure in self.rate_groups:
            rate_rows.append(pack(RATE_FIELDS, {"first": first, "count": count, "user_bits": figure & NONE,
                                                "estimate": figure >> 32}))
        model.write_memh(os.path.join(folder, "rate.hex"), rate_rows or [0], record_bits(RATE_FIELDS), header)
        summary = ", ".join(f"{result.tag:04x}:{result.half_iters}{outcome(result)}" for result in self.dec_results[:40])
        if len(self.dec_results) > 40:
            failed = sum(1 for result in self.dec_results if model.counts_failed(result))
            summary += f" and {len(self.dec_results) - 40} more, {failed} of all failed"
        print(f"{self.name}: {len(self.dec_results)} decoder blocks ({summary}), {len(self.enc_descs)} encoder blocks")
        if self.power_blocks and baseline_enable:
            print(f"{self.name}: model enable count {power_enable} against {baseline_enable} for the baseline, "
                  f"ratio {power_enable / baseline_enable:.4f}")


def outcome(result):
    """s or f for success, v or i for the rows of a row-only block, r for a return frame."""
    if result.row_only:
        return "v" if result.rows_valid else "i"
    return ("s" if result.success else "f") + ("r" if result.return_frame else "")


def find_noisy(row_code, col_code, desc, ebn0_db, rng, low, high, need_success=True, erased=None, tries=40):
    """A noisy block whose model decoding runs low to high half-iterations."""
    for _ in range(tries):
        _, codeword = random_codeword(row_code, col_code, rng)
        soft = noisy_soft(codeword, sigma_for(row_code, col_code, ebn0_db), rng)
        if erased is None:
            erased_now = np.zeros(soft.shape, dtype=bool)
        else:
            erased_now = erased
        llr = model.formatter_llr(soft, erased_now)
        result = model.decode_block(llr, erased_now, desc)
        if half_iteration_limit is not None:
            return soft, erased_now
        if low <= result.half_iters <= high and (result.success or not need_success):
            return soft, erased_now
    raise SystemExit(f"no block with {low} to {high} half-iterations for {desc}")


def clean_soft(codeword, rng):
    magnitude = rng.integers(5, 64, codeword.shape)
    return np.where(codeword == 1, -magnitude, np.minimum(magnitude, 63))


def case_smoke():
    rng = np.random.default_rng(101)
    case = Case("top_smoke")
    _, codeword = random_codeword(0, 0, rng)
    case.add_block(clean_soft(codeword, rng), np.zeros(codeword.shape, dtype=bool), dec_descriptor(0, 0, 0x0100))
    desc = dec_descriptor(0, 0, 0x0101)
    soft, erased = find_noisy(0, 0, desc, 3.0, rng, 2, 6)
    case.add_block(soft, erased, desc)
    case.decode_stream()
    assert case.dec_results[0].half_iters == 0 and case.dec_results[0].success
    assert half_iteration_limit is not None or case.dec_results[1].success
    return case


def case_modes():
    rng = np.random.default_rng(202)
    case = Case("top_modes")
    settings = [
        (0, 0, dict(max_half_iters=8, p=3, reduced_p=3, early_term_en=1, skip_en=0, reduce_en=0), 4.0),
        (0, 1, dict(max_half_iters=1, p=4, early_term_en=0, skip_en=1, reduce_en=1, stride=3, offset=9), 4.0),
        (0, 2, dict(max_half_iters=0, p=5, reduced_p=4, stride=5, offset=200), 4.5),
        (1, 0, dict(p=5, reduced_p=3, reduce_threshold=20, stride=7, offset=3), 4.5),
        (1, 1, dict(p=4, early_term_en=0, skip_en=0, reduce_en=1, reduce_threshold=1023, stride=9, offset=100), 4.5),
        (1, 2, dict(max_half_iters=1, p=3, reduced_p=3, stride=255, offset=1), 4.5),
        (2, 0, dict(p=5, reduced_p=5, skip_threshold=6, stride=11, offset=60), 4.5),
        (2, 1, dict(max_half_iters=0, early_term_en=0, stride=13, offset=2), 4.5),
        (2, 2, dict(p=4, skip_en=1, reduce_en=1, stride=253, offset=17), 4.5),
    ]
    for index, (row_code, col_code, fields, ebn0_db) in enumerate(settings):
        tables = {
            "alpha_table": [int(value) for value in rng.integers(0, 16, 8)],
            "beta_table": [int(value) for value in rng.integers(0, 16, 8)],
        }
        if index % 3 == 0:
            tables = {}
        desc = dec_descriptor(row_code, col_code, 0x0200 + index, **tables, **fields)
        _, codeword = random_codeword(row_code, col_code, rng)
        soft = noisy_soft(codeword, sigma_for(row_code, col_code, ebn0_db), rng)
        case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
    for index, (row_code, col_code, stride, offset) in enumerate([(0, 0, 1, 0), (1, 2, 5, 7), (2, 1, 3, 250)]):
        user, _ = random_codeword(row_code, col_code, rng)
        case.add_encoder_block(user, enc_descriptor(row_code, col_code, 0x0280 + index, stride, offset))
    case.decode_stream()
    case.irq_enable = 0x7
    case.watchdog = 400000
    return case


def case_erasures():
    rng = np.random.default_rng(303)
    case = Case("top_erasures")
    n = 64

    # one dead row
    erased = np.zeros((n, n), dtype=bool)
    erased[17] = True
    desc = dec_descriptor(0, 0, 0x0300)
    soft, _ = find_noisy(0, 0, desc, 4.0, rng, 1, 8, erased=erased)
    case.add_block(soft, erased, desc)

    # eight dead rows, then a dead block
    erased = np.zeros((n, n), dtype=bool)
    erased[[3, 4, 5, 6, 40, 41, 42, 43]] = True
    _, codeword = random_codeword(0, 0, rng)
    case.add_block(clean_soft(codeword, rng), erased, dec_descriptor(0, 0, 0x0301))
    erased = np.ones((n, n), dtype=bool)
    case.add_block(clean_soft(codeword, rng), erased, dec_descriptor(0, 0, 0x0302, early_term_en=0, max_half_iters=2))

    # six heavy rows and six heavy columns, each erasure alone in its crossing line
    erased = np.zeros((n, n), dtype=bool)
    for i, row in enumerate([2, 11, 20, 29, 38, 47]):
        erased[row, [4 * i + j for j in range(4)]] = True
    for i, column in enumerate([30, 35, 40, 45, 50, 55]):
        erased[[50 + 2 * j + (i % 2) for j in range(4)], column] = True
    _, codeword = random_codeword(0, 0, rng)
    case.add_block(clean_soft(codeword, rng), erased, dec_descriptor(0, 0, 0x0303))

    # saturated values of the wrong sign
    _, codeword = random_codeword(0, 0, rng)
    soft = np.where(codeword == 1, -64, 63)
    for row, column in [(5, 9), (22, 40), (48, 63), (63, 2)]:
        soft[row, column] = 63 if codeword[row, column] else -64
    case.add_block(soft, np.zeros((n, n), dtype=bool), dec_descriptor(0, 0, 0x0304))

    # a dead row of a larger block
    erased = np.zeros((128, 128), dtype=bool)
    erased[100] = True
    desc = dec_descriptor(1, 1, 0x0305, stride=5, offset=30)
    soft, _ = find_noisy(1, 1, desc, 4.5, rng, 1, 8, erased=erased)
    case.add_block(soft, erased, desc)

    case.decode_stream()
    results = case.dec_results
    assert half_iteration_limit is not None or results[0].success and not results[0].erasure_overload
    assert results[1].erasure_overload and not results[1].success
    assert results[2].erasure_overload and not results[2].success
    assert not results[3].erasure_overload
    return case


def case_erasure_marking():
    """Overloaded blocks with dead rows beside heavy rows whose erasures lie outside the stuck columns."""
    rng = np.random.default_rng(1313)
    case = Case("top_erasure_marking")
    patterns = []

    # (64,57): rows 0 to 3 and 12 dead, rows 10 and 11 heavy only
    erased = np.zeros((64, 64), dtype=bool)
    erased[0:4, 0:4] = True
    erased[10, 20:25] = True
    erased[11, [0, 1, 30, 31, 32]] = True
    erased[12, [0, 1, 2, 3, 40]] = True
    patterns.append((0, 0, erased, dict()))

    # (128,120) with noise and an interleave
    erased = np.zeros((128, 128), dtype=bool)
    erased[np.ix_([40, 41, 42, 43, 90], [64, 65, 66, 67, 68])] = True
    erased[7, [3, 9, 27, 81, 120]] = True
    erased[100, [64, 65, 66, 10, 11, 12]] = True
    patterns.append((1, 1, erased, dict(stride=9, offset=31)))

    # (256,239): six dead rows on six stuck columns, a heavy row of eight erasures elsewhere
    erased = np.zeros((256, 256), dtype=bool)
    erased[np.ix_([50, 51, 52, 53, 54, 55], [100, 101, 102, 103, 104, 105])] = True
    erased[200, 10:18] = True
    erased[201, [100, 101, 102, 103, 104, 30, 31, 32]] = True
    erased[202, [100, 101, 102, 103, 104, 105, 250]] = True
    patterns.append((2, 2, erased, dict(stride=37, offset=5)))

    # rows of (128,120) and columns of (256,239), early termination off
    erased = np.zeros((256, 128), dtype=bool)
    erased[np.ix_(range(20, 26), [60, 61, 62, 63])] = True
    erased[100, 0:5] = True
    erased[101, [60, 61, 62, 10, 11]] = True
    patterns.append((1, 2, erased, dict(early_term_en=0, max_half_iters=3, stride=5, offset=77)))

    for index, (row_code, col_code, erased, fields) in enumerate(patterns):
        desc = dec_descriptor(row_code, col_code, 0x0F00 + index, **fields)
        _, codeword = random_codeword(row_code, col_code, rng)
        soft = noisy_soft(codeword, sigma_for(row_code, col_code, 5.0), rng) if index % 2 else clean_soft(codeword, rng)
        case.add_block(soft, erased, desc)
    case.decode_stream()

    # heavy rows outside the dead rows decode and stay unmarked, which marking every heavy row would miss
    for result in case.dec_results:
        assert result.erasure_overload and not result.success, hex(result.tag)
        marked = np.array([(result.fail_row_map >> row) & 1 for row in range(result.heavy_rows.size)], dtype=bool)
        assert np.array_equal(marked & result.heavy_rows & ~result.dead_rows, np.zeros_like(marked)) or (
            half_iteration_limit is not None
        ), hex(result.tag)
        assert (result.heavy_rows & ~result.dead_rows).any() and result.dead_rows.any(), hex(result.tag)
        assert np.array_equal(marked & result.dead_rows, result.dead_rows), hex(result.tag)
    case.irq_enable = 0x7
    case.watchdog = 300000
    return case


def case_erasure_staggered():
    """Heavy rows staggered over stuck columns, which leave those columns short of dead rows."""
    rng = np.random.default_rng(1414)
    case = Case("top_erasure_staggered")
    staggered = ([0, 1, 2], [1, 2, 3], [2, 3, 0], [3, 0, 1])
    patterns = []

    # one dead row, four stuck columns and no dead column: no overload
    erased = np.zeros((64, 64), dtype=bool)
    erased[9, 40:44] = True
    for index, columns in enumerate(staggered):
        erased[20 + index, [40 + column for column in columns] + [5 + index]] = True
    patterns.append((0, 0, erased, dict(stride=3, offset=7)))

    # (64,57) rows on (256,239) columns: four dead rows are two short of a dead column
    erased = np.zeros((256, 64), dtype=bool)
    erased[100:104, 8:12] = True
    for index, columns in enumerate(staggered):
        erased[150 + index, [8 + column for column in columns] + [30 + index]] = True
    patterns.append((0, 2, erased, dict(stride=11, offset=60)))

    # an overload whose maps hold the dead columns 0 to 3 but not the stuck columns 10 to 13
    erased = np.zeros((64, 64), dtype=bool)
    erased[0:4, 0:4] = True
    erased[8, 10:14] = True
    for index, columns in enumerate(staggered):
        erased[30 + index, [10 + column for column in columns] + [50 + index]] = True
    patterns.append((0, 0, erased, dict(early_term_en=0, max_half_iters=4)))

    for index, (row_code, col_code, erased, fields) in enumerate(patterns):
        desc = dec_descriptor(row_code, col_code, 0x0F10 + index, **fields)
        _, codeword = random_codeword(row_code, col_code, rng)
        case.add_block(clean_soft(codeword, rng), erased, desc)
    case.decode_stream()

    results = case.dec_results
    for result in results:
        assert result.stuck_cols.sum() >= 4 and not np.array_equal(result.stuck_cols, result.dead_cols), hex(result.tag)
    assert not results[0].erasure_overload and not results[1].erasure_overload
    assert results[2].erasure_overload and np.flatnonzero(results[2].dead_cols).tolist() == [0, 1, 2, 3]
    assert half_iteration_limit is not None or results[2].fail_col_map == 0xF
    case.irq_enable = 0x7
    case.watchdog = 300000
    return case


def case_framing():
    rng = np.random.default_rng(404)
    case = Case("top_framing")
    zeros = np.zeros((64, 64), dtype=bool)

    def block_beats(tag):
        _, codeword = random_codeword(0, 0, rng)
        soft = noisy_soft(codeword, sigma_for(0, 0, 4.0), rng)
        desc = dec_descriptor(0, 0, tag, stride=3, offset=tag & 0x3F)
        case.dec_descs.append(desc)
        return model.llr_stream_beats(soft, zeros, desc)

    def stray(count):
        return [{"tdata": int(rng.integers(0, 1 << 62)) << 64, "tuser": 0, "tlast": 0} for _ in range(count)]

    case.add_llr_beats(stray(5))
    case.add_llr_beats(block_beats(0x0400))

    # early tlast
    beats = block_beats(0x0401)[:100]
    beats[-1]["tlast"] = 1
    case.add_llr_beats(beats)

    # start marker inside a block
    case.add_llr_beats(block_beats(0x0402)[:150])
    case.add_llr_beats(block_beats(0x0403))

    # long block, surplus beats end with tlast, then stray beats
    beats = block_beats(0x0404)
    beats[-1]["tlast"] = 0
    surplus = stray(10)
    surplus[-1]["tlast"] = 1
    case.add_llr_beats(beats + surplus + stray(3))

    # missing tlast
    beats = block_beats(0x0405)
    beats[-1]["tlast"] = 0
    case.add_llr_beats(beats)

    _, codeword = random_codeword(1, 1, rng)
    desc = dec_descriptor(1, 1, 0x0406)
    case.add_block(noisy_soft(codeword, sigma_for(1, 1, 4.5), rng), np.zeros((128, 128), dtype=bool), desc)
    case.decode_stream()
    framing = [result.framing_error for result in case.dec_results]
    assert framing == [False, True, True, False, True, True, False], framing
    return case


def codeword_pattern(code, rng):
    """Positions below n-1 of a minimum-weight codeword whose extension bit is 0."""
    weight = code.d if code.d % 2 == 0 else code.d + 1
    for _ in range(100):
        chosen = [int(j) for j in rng.choice(code.n - 1, weight - code.t, replace=False)]
        line = np.zeros(code.n, dtype=np.uint8)
        line[chosen] = 1
        s1, s3, _ = model.syndromes(line, code)
        ok, first, second = (int(value) for value in model.solve(s1, s3, code))
        solved = [j for j in (first, second) if j >= 0]
        if not ok or len(solved) != code.t or set(solved) & set(chosen):
            continue
        line[solved] = 1
        if model.is_codeword_lines(line[np.newaxis, :], code)[0]:
            return sorted(chosen + solved)
    raise SystemExit(f"no codeword of weight {weight} for n={code.n}")


def case_extension():
    """Clean blocks with wrong extension bits in a few rows and a few columns.

    The wrong bits of the columns lie in row n-1, where they form a codeword, so
    the first row half-iteration keeps them and the first column half-iteration
    meets each one as a single error in its extension position.
    """
    rng = np.random.default_rng(909)
    case = Case("top_extension")
    wrong = 20
    expected = []
    for index, code in enumerate([0, 1, 2]):
        n = code_length(code)
        rows = sorted(int(r) for r in rng.choice(n - 1, 3, replace=False))
        columns = codeword_pattern(model.CODES[code], rng)
        for early in (1, 0):
            _, codeword = random_codeword(code, code, rng)
            magnitude = rng.integers(8, 17, codeword.shape)
            sign = 1 - 2 * codeword.astype(np.int64)
            soft = sign * magnitude
            for row in rows:
                soft[row, n - 1] = -sign[row, n - 1] * wrong
            for column in columns:
                soft[n - 1, column] = -sign[n - 1, column] * wrong
            tag = 0x0B00 + 2 * index + (1 - early)
            stride = 4 * index + 2 * early + 1
            desc = dec_descriptor(code, code, tag, early_term_en=early, stride=stride, offset=(3 * tag) & 0xFF)
            erased = np.zeros(soft.shape, dtype=bool)
            case.add_block(soft, erased, desc)
            expected.append((soft, erased, desc, codeword, rows, columns))
    case.decode_stream()

    # the wrong bits stay outside L0..L4 of every line that decodes them
    for soft, erased, desc, codeword, rows, columns in expected:
        n = codeword.shape[0]
        result = model.decode_block(model.formatter_llr(soft, erased), erased, desc, details=True)
        if half_iteration_limit is not None:
            continue
        first, second = result.halves[0], result.halves[1]
        for row in rows:
            assert n - 1 not in first.lines[row].least_reliable, (desc["tag"], row)
            assert first.decisions[row, n - 1] == codeword[row, n - 1], (desc["tag"], row)
        for column in columns:
            assert column not in first.lines[n - 1].least_reliable, (desc["tag"], column)
            assert first.decisions[n - 1, column] != codeword[n - 1, column], (desc["tag"], column)
            assert n - 1 not in second.lines[column].least_reliable, (desc["tag"], column)
        assert second.dimension == "col"
        assert result.success and np.array_equal(result.decisions, codeword), desc["tag"]
        assert not desc["early_term_en"] or result.half_iters < desc["max_half_iters"], desc["tag"]
    case.irq_enable = 0x7
    case.watchdog = 300000
    return case


def case_encoder_framing():
    rng = np.random.default_rng(1010)
    case = Case("top_encoder_framing")
    beats = []
    descs = []

    def block(row_code, col_code, stride=1, offset=0):
        desc = enc_descriptor(row_code, col_code, 0x0C00 + len(descs), stride, offset)
        descs.append(desc)
        user, _ = random_codeword(row_code, col_code, rng)
        return model.encoder_input_beats(user)

    def stray(count):
        return [{"tdata": int(rng.integers(0, 1 << 63)), "tuser": 0, "tlast": 0} for _ in range(count)]

    beats += stray(3)
    beats += block(0, 0, 3, 5)

    # early tlast
    cut = block(1, 0, 5, 1)[:40]
    cut[-1]["tlast"] = 1
    beats += cut

    # start marker inside a block
    beats += block(0, 1, 7, 2)[:30]
    beats += block(0, 0)

    # long block, surplus beats end with tlast, then stray beats
    long_block = block(0, 0, 9, 60)
    long_block[-1]["tlast"] = 0
    surplus = stray(6)
    surplus[-1]["tlast"] = 1
    beats += long_block + surplus + stray(4)

    # missing tlast
    missing = block(1, 1, 11, 100)
    missing[-1]["tlast"] = 0
    beats += missing

    beats += block(2, 0, 13, 7)
    case.encode_stream(beats, descs)
    framing = [model.encoder_user_bits_from_beats(b, d)[1] for b, d in zip(model.split_blocks(beats), descs)]
    assert framing == [False, True, True, False, True, True, False], framing
    assert case.enc_framing_tag == descs[5]["tag"]

    # one decoder block keeps the decoded side busy meanwhile
    desc = dec_descriptor(0, 0, 0x0C80, stride=5, offset=9)
    _, codeword = random_codeword(0, 0, rng)
    case.add_block(clean_soft(codeword, rng), np.zeros(codeword.shape, dtype=bool), desc)
    case.decode_stream()
    case.irq_enable = 0x8
    case.percents = (80, 70, 75, 60)
    case.watchdog = 200000
    return case


def case_stats():
    rng = np.random.default_rng(1111)
    case = Case("top_stats")

    def noisy(row_code, col_code, tag, ebn0_db, **fields):
        desc = dec_descriptor(row_code, col_code, tag, **fields)
        _, codeword = random_codeword(row_code, col_code, rng)
        soft = noisy_soft(codeword, sigma_for(row_code, col_code, ebn0_db), rng)
        return soft, desc

    soft, desc = noisy(0, 0, 0x0D00, 3.5, stride=3, offset=1)
    case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
    soft, desc = noisy(1, 1, 0x0D01, 4.5, p=5, reduced_p=3, stride=5, offset=20)
    case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)

    # a block that cannot converge in two half-iterations
    desc = dec_descriptor(0, 0, 0x0D02, max_half_iters=2, skip_en=0)
    soft, erased = find_noisy(0, 0, desc, 1.5, rng, 2, 2, need_success=False)
    case.add_block(soft, erased, desc)

    # early tlast
    soft, desc = noisy(0, 1, 0x0D03, 4.0, stride=7, offset=3)
    beats = model.llr_stream_beats(soft, np.zeros(soft.shape, dtype=bool), desc)[:300]
    beats[-1]["tlast"] = 1
    case.block_llr_start.append(len(case.llr))
    case.add_llr_beats(beats)
    case.dec_descs.append(desc)

    # erasure overload
    erased = np.zeros((64, 64), dtype=bool)
    erased[[8, 9, 10, 11, 50, 51, 52, 53]] = True
    _, codeword = random_codeword(0, 0, rng)
    case.add_block(clean_soft(codeword, rng), erased, dec_descriptor(0, 0, 0x0D04, early_term_en=0, max_half_iters=3))

    soft, desc = noisy(2, 2, 0x0D05, 4.5, stride=9, offset=77)
    case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
    soft, desc = noisy(1, 0, 0x0D06, 4.5, early_term_en=0, max_half_iters=4, skip_en=0, reduce_en=0)
    case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
    _, codeword = random_codeword(1, 2, rng)
    case.add_block(clean_soft(codeword, rng), np.zeros(codeword.shape, dtype=bool), dec_descriptor(1, 2, 0x0D07))

    for index, (row_code, col_code) in enumerate([(0, 0), (2, 1), (1, 1)]):
        user, _ = random_codeword(row_code, col_code, rng)
        case.add_encoder_block(user, enc_descriptor(row_code, col_code, 0x0D80 + index, 2 * index + 3, index))
    case.decode_stream()
    results = case.dec_results
    assert half_iteration_limit is not None or not results[2].success
    assert results[3].framing_error and results[4].erasure_overload and not results[4].success
    assert sum(result.corrected_bits for result in results) > 0
    case.enable_reads = 6
    case.irq_enable = 0x7
    case.percents = (85, 70, 70, 70)
    case.watchdog = 250000
    return case


def reset_case(name, seed, tag_base, reset_at, tail=1, pre_encoder=2, post_encoder=3):
    """Blocks before a reset at a given beat of one stream, then ten blocks with distinct descriptors."""
    rng = np.random.default_rng(seed)
    case = Case(name)
    for index in range(5):
        desc = dec_descriptor(0, 0, tag_base + index, stride=2 * index + 1, offset=5 * index)
        _, codeword = random_codeword(0, 0, rng)
        soft = noisy_soft(codeword, sigma_for(0, 0, 3.5), rng)
        case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
    encoder_modes = [(0, 0), (1, 2), (2, 1), (0, 1), (1, 1), (2, 0), (0, 0), (1, 0)]
    for index in range(pre_encoder):
        row_code, col_code = encoder_modes[index]
        user, _ = random_codeword(row_code, col_code, rng)
        case.add_encoder_block(user, enc_descriptor(row_code, col_code, tag_base + 0x80 + index, 3, index))
    case.mark_reset(reset_at, tail)
    modes = [(0, 0), (1, 1), (0, 1), (1, 0), (0, 0), (1, 1), (0, 0), (1, 0), (0, 1), (0, 0)]
    for index, (row_code, col_code) in enumerate(modes):
        fields = dict(
            stride=2 * index + 1,
            offset=7 * index,
            p=3 + index % 3,
            reduced_p=3,
            early_term_en=int(index != 4),
            skip_en=index % 2,
            reduce_en=int(index % 3 == 1),
        )
        desc = dec_descriptor(row_code, col_code, tag_base + 0x10 + index, **fields)
        _, codeword = random_codeword(row_code, col_code, rng)
        soft = noisy_soft(codeword, sigma_for(row_code, col_code, 4.5), rng)
        case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
    for index in range(post_encoder):
        row_code, col_code = encoder_modes[-1 - index]
        user, _ = random_codeword(row_code, col_code, rng)
        case.add_encoder_block(user, enc_descriptor(row_code, col_code, tag_base + 0x90 + index, 5, 3 * index))
    case.irq_enable = 0x7
    case.decode_stream()
    case.percents = (80, 50, 70, 70)
    case.watchdog = 300000
    return case


def case_apb():
    rng = np.random.default_rng(808)
    case = Case("top_apb")
    modes = [(0, 0), (0, 1), (1, 0), (0, 0), (0, 2), (0, 0), (1, 1)]
    for index, (row_code, col_code) in enumerate(modes):
        desc = dec_descriptor(row_code, col_code, 0x0800 + index, stride=4 * index + 1, offset=3 * index)
        _, codeword = random_codeword(row_code, col_code, rng)
        soft = noisy_soft(codeword, sigma_for(row_code, col_code, 4.0), rng)
        case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
    for index, (row_code, col_code) in enumerate([(0, 0), (1, 0), (0, 1), (2, 2), (0, 0), (1, 1)]):
        user, _ = random_codeword(row_code, col_code, rng)
        case.add_encoder_block(user, enc_descriptor(row_code, col_code, 0x0880 + index, 2 * index + 1, index))
    case.decode_stream()
    case.register_checks = 1
    case.shadow_races = 2
    case.irq_enable = 0xF
    case.percents = (80, 60, 80, 60)
    case.watchdog = 300000
    return case


def case_power(blocks):
    """The blocks of the model's power figure, with the power features on and then as the baseline."""
    import figures

    case = Case("top_power")
    ebn0_db = 4.9
    seed = 2
    rng = np.random.default_rng(seed)
    sigma = figures.noise_sigma(2, ebn0_db)
    channel_blocks = []
    for _ in range(blocks):
        _, word = figures.random_block(2, rng)
        _, fixed = figures.channel(word, sigma, rng, figures.CHANNEL_SCALE)
        channel_blocks.append(fixed)
    erased = np.zeros(channel_blocks[0].shape, dtype=bool)
    for index, soft in enumerate(channel_blocks):
        case.add_block(soft, erased, dict(figures.POWER_DESCRIPTOR, tag=0xA000 + index))
    for index, soft in enumerate(channel_blocks):
        desc = model.baseline_descriptor(dict(figures.POWER_DESCRIPTOR, tag=0xB000 + index))
        case.add_block(soft, erased, desc)

    # engine beats of 400 blocks would not fit the testbench, and other tests compare them
    case.engine_check = False
    case.decode_stream()
    case.power_blocks = blocks
    case.power_limit = round(100 * figures.POWER_LIMIT)
    case.percents = (95, 95, 70, 70)
    case.watchdog = 120000 + 9000 * 2 * blocks
    return case


def case_power_reduction():
    """Noisy (256,239)-squared blocks with pattern reduction on, then the same blocks with it off."""
    rng = np.random.default_rng(1212)
    case = Case("top_power_reduction")
    settings = [
        dict(p=5, reduced_p=3, reduce_threshold=1023, early_term_en=0, max_half_iters=4),
        dict(p=4, reduced_p=3, reduce_threshold=1023, early_term_en=0, max_half_iters=3, skip_en=0),
        dict(p=5, reduced_p=4, reduce_threshold=40, early_term_en=0, max_half_iters=6, stride=7, offset=30),
        dict(p=5, reduced_p=3, early_term_en=0, max_half_iters=8, stride=3, offset=100),
        dict(p=4, reduced_p=3, early_term_en=0, max_half_iters=8, skip_en=0, stride=255, offset=9),
        dict(p=5, reduced_p=3, reduce_threshold=200, early_term_en=0, max_half_iters=5, stride=17, offset=250),
    ]
    blocks = []
    for index, fields in enumerate(settings):
        _, codeword = random_codeword(2, 2, rng)
        soft = noisy_soft(codeword, sigma_for(2, 2, 4.3), rng)
        blocks.append((soft, fields))
    zeros = np.zeros((256, 256), dtype=bool)
    for index, (soft, fields) in enumerate(blocks):
        case.add_block(soft, zeros, dec_descriptor(2, 2, 0x0E00 + index, **fields))
    for index, (soft, fields) in enumerate(blocks):
        case.add_block(soft, zeros, dec_descriptor(2, 2, 0x0E80 + index, **dict(fields, reduce_en=0)))
    case.decode_stream()

    # reduction engages in every block and lowers its enable count
    count = len(blocks)
    for reduced, full, fields in zip(case.dec_results[:count], case.dec_results[count:], settings):
        assert reduced.half_iters == full.half_iters, hex(reduced.tag)
        if half_iteration_limit is None:
            assert any(half.p != fields["p"] for half in reduced.halves), hex(reduced.tag)
            assert reduced.enable_cycles < full.enable_cycles, hex(reduced.tag)
    case.power_blocks = count
    case.percents = (90, 90, 70, 70)
    case.watchdog = 120000 + 9000 * 2 * count
    return case


def case_throughput(name, seed, tag_base, blocks, percents):
    rng = np.random.default_rng(seed)
    case = Case(name)
    for index in range(blocks):
        desc = dec_descriptor(2, 2, tag_base + index, early_term_en=0, stride=2 * index + 1, offset=index)
        _, codeword = random_codeword(2, 2, rng)
        soft = noisy_soft(codeword, sigma_for(2, 2, 4.5), rng)
        case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
    case.decode_stream()
    assert half_iteration_limit is not None or all(result.half_iters == 8 for result in case.dec_results)
    case.measure = (2, blocks - 2)
    case.percents = percents
    case.watchdog = 120000 + 9000 * blocks
    return case


def finish_loop(case):
    """Decode the loop blocks, and check that the stream formats carry them unchanged."""
    case.dec_results = decode_all([(soft, erased, desc, True) for soft, erased, desc in case.loop_blocks])
    for soft, erased, desc in case.loop_blocks:
        beats = llr_beats(soft, erased, desc, case.garbage)
        llr, erased_again, framing_error = model.llr_block_from_beats(beats, desc)
        assert np.array_equal(llr, soft) and not erased_again.any() and not framing_error, (case.name, desc["tag"])


def case_loop():
    rng = np.random.default_rng(707)
    case = Case("top_loop")
    case.loop = 1
    for index, (code, ebn0_db) in enumerate([(0, 4.0), (1, 4.5), (2, 4.5)]):
        stride = [5, 9, 37][index]
        offset = [1, 64, 200][index]
        desc = dec_descriptor(code, code, 0x0700 + index, stride=stride, offset=offset)
        enc_desc = enc_descriptor(code, code, 0x0780 + index, stride, offset)
        case.add_loop_block(code, desc, enc_desc, ebn0_db, rng)
    finish_loop(case)
    case.watchdog = 200000
    return case


# shortenings of each parent code: none, one unit, the maximum and an odd multiple of eight
SHORT_CHOICES = {0: (0, 1, 4, 3), 1: (0, 1, 8, 5), 2: (0, 1, 16, 7)}


def allowed_stride(rng, n_c):
    while True:
        stride = int(rng.integers(0, 128)) * 2 + 1
        if stride_allowed(stride, n_c):
            return stride


def short_descriptor(rng, row_code, col_code, row_short, col_short, tag, **fields):
    n_c = line_length(col_code, col_short)
    fields.setdefault("stride", allowed_stride(rng, n_c))
    fields.setdefault("offset", int(rng.integers(0, 256)))
    return dec_descriptor(row_code, col_code, tag, row_short=row_short, col_short=col_short, **fields)


def short_encoder(rng, row_code, col_code, row_short, col_short, tag):
    n_c = line_length(col_code, col_short)
    return enc_descriptor(row_code, col_code, tag, allowed_stride(rng, n_c), int(rng.integers(0, 256)), row_short, col_short)


def add_noisy(case, desc, ebn0_db, rng, erased=None):
    _, codeword = desc_codeword(desc, rng)
    soft = noisy_soft(codeword, desc_sigma(desc, ebn0_db), rng)
    if erased is None:
        erased = np.zeros(soft.shape, dtype=bool)
    case.add_block(soft, erased, desc)
    return codeword


def add_encoder(case, enc_desc, rng):
    user = rng.integers(0, 2, user_array_shape(enc_desc)).astype(np.uint8)
    return case.add_encoder_block(user, enc_desc)


def case_short_codes():
    """Every parent code at every kind of shortening, rows and columns shortened differently."""
    rng = np.random.default_rng(1601)
    case = Case("top_short_codes")
    tag = 0x1600
    for code in (0, 1, 2):
        choices = SHORT_CHOICES[code]
        for index, row_short in enumerate(choices):
            col_short = choices[(index + 1) % len(choices)]
            fields = dict(p=3 + index % 3, reduced_p=3, skip_en=index % 2, reduce_en=int(index == 2))
            desc = short_descriptor(rng, code, code, row_short, col_short, tag, **fields)
            add_noisy(case, desc, 4.5, rng)
            tag += 1

    # rows and columns of different parent codes
    for row_code, col_code, row_short, col_short in [(0, 2, 3, 7), (2, 0, 16, 1), (1, 2, 5, 16), (2, 1, 7, 8)]:
        desc = short_descriptor(rng, row_code, col_code, row_short, col_short, tag)
        add_noisy(case, desc, 4.5, rng)
        tag += 1
    for code in (0, 1, 2):
        for index, row_short in enumerate(SHORT_CHOICES[code][1:]):
            col_short = SHORT_CHOICES[code][1:][(index + 1) % 3]
            add_encoder(case, short_encoder(rng, code, code, row_short, col_short, 0x1680 + 3 * code + index), rng)
    case.decode_stream()
    assert shortening_off or all(shortened(desc) for desc in case.dec_descs[1:])
    case.irq_enable = 0x7
    case.watchdog = 500000
    return case


def spread_noise(rng, order, spacing):
    """A quiet channel with one wrong-sign value in every line and, through
    the permutation, in every column."""

    def make(codeword):
        n_c, n_r = codeword.shape
        width = -(-n_r // model.OUT_BEAT_BITS) * model.OUT_BEAT_BITS
        noise = rng.integers(-3, 4, (n_c, width))
        shift = int(rng.integers(0, n_r))
        for line, row in enumerate(order):
            column = (spacing * row + shift) % n_r
            sign = 1 - 2 * int(codeword[row, column])
            noise[line, column] = -sign * int(rng.integers(10, 14))
        return noise.reshape(-1)

    return make


def gaussian_noise(rng, sigma):
    def make(codeword):
        n_c, n_r = codeword.shape
        width = -(-n_r // model.OUT_BEAT_BITS) * model.OUT_BEAT_BITS
        return CHANNEL_SCALE * sigma * rng.standard_normal(n_c * width)

    return make


def loop_pair(rng, row_code, col_code, row_short, col_short, tag, **fields):
    desc = short_descriptor(rng, row_code, col_code, row_short, col_short, tag, **fields)
    enc_desc = enc_descriptor(row_code, col_code, tag | 0x80, desc["stride"], desc["offset"], row_short, col_short)
    return desc, enc_desc


def case_short_r10():
    """Odd word counts through the encoder and the decoder, every row and column checked."""
    rng = np.random.default_rng(1602)
    case = Case("top_short_r10")
    case.loop = 1
    tag = 0x1700
    blocks = [
        (2, 2, 1, 1, "spread"),
        (2, 2, 1, 1, "noise"),
        (1, 1, 1, 1, "spread"),
        (0, 0, 1, 1, "spread"),
        (0, 0, 3, 3, "noise"),
        (2, 0, 1, 3, "spread"),
        (0, 2, 1, 1, "noise"),
        (1, 2, 5, 7, "spread"),
        (2, 1, 7, 1, "noise"),
    ]
    for row_code, col_code, row_short, col_short, kind in blocks:
        desc, enc_desc = loop_pair(rng, row_code, col_code, row_short, col_short, tag, early_term_en=int(kind == "noise"))
        if kind == "spread":
            n_c, n_r = block_shape(desc)
            spacing = next(value for value in (1, 3, 5, 7, 11, 13) if math.gcd(value, n_r) == 1)
            make = spread_noise(rng, line_rows(desc), spacing)
        else:
            make = gaussian_noise(rng, desc_sigma(desc, 4.5))
        case.add_loop(desc, enc_desc, make, rng)
        tag += 1
    finish_loop(case)

    # the blocks with one error in every row decode in full
    for (row_code, col_code, row_short, col_short, kind), result in zip(blocks, case.dec_results):
        if kind == "spread" and half_iteration_limit is None:
            assert result.success and result.corrected_bits >= block_shape(result_desc(case, result))[0], hex(result.tag)
    case.irq_enable = 0x7
    case.watchdog = 400000
    return case


def result_desc(case, result):
    return next(desc for desc in case.dec_descs if desc["tag"] == result.tag)


def case_short_loop():
    rng = np.random.default_rng(1603)
    case = Case("top_short_loop")
    case.loop = 1
    modes = [(0, 1, 2, 3), (1, 0, 8, 4), (2, 2, 16, 16), (2, 1, 5, 1), (0, 2, 1, 9), (1, 2, 0, 1), (2, 0, 3, 0)]
    for index, (row_code, col_code, row_short, col_short) in enumerate(modes):
        desc, enc_desc = loop_pair(rng, row_code, col_code, row_short, col_short, 0x1800 + index, p=3 + index % 3)
        case.add_loop(desc, enc_desc, gaussian_noise(rng, desc_sigma(desc, 4.5)), rng)
    finish_loop(case)
    case.watchdog = 400000
    return case


def case_short_mixed():
    """Back-to-back blocks of changing size, with the descriptors queued ahead."""
    rng = np.random.default_rng(1604)
    case = Case("top_short_mixed")
    modes = [
        (2, 2, 1, 7), (0, 0, 3, 0), (0, 0, 0, 3), (1, 2, 8, 1), (2, 0, 16, 4), (0, 1, 1, 1),
        (1, 1, 5, 5), (2, 2, 0, 0), (0, 2, 4, 16), (1, 0, 0, 1), (2, 1, 7, 8), (0, 0, 1, 1),
    ]
    for index, (row_code, col_code, row_short, col_short) in enumerate(modes):
        fields = dict(p=3 + index % 3, reduced_p=3, max_half_iters=[8, 4, 6, 8][index % 4])
        desc = short_descriptor(rng, row_code, col_code, row_short, col_short, 0x1900 + index, **fields)
        add_noisy(case, desc, 4.0 if index % 3 else 5.0, rng)
    for index, (row_code, col_code, row_short, col_short) in enumerate(modes[::2]):
        add_encoder(case, short_encoder(rng, row_code, col_code, row_short, col_short, 0x1980 + index), rng)
    case.decode_stream()
    changes = sum(1 for a, b in zip(case.dec_descs, case.dec_descs[1:]) if block_shape(a) != block_shape(b))
    assert shortening_off or changes == len(modes) - 1
    case.percents = (95, 95, 95, 95)
    case.irq_enable = 0x7
    case.watchdog = 500000
    return case


def case_short_refused():
    """Pushes refused for their shortening or stride, then accepted ones that wrap stride and offset."""
    rng = np.random.default_rng(1605)
    case = Case("top_short_refused")
    base = dec_descriptor(1, 1, 0x1A00)
    decoder = []
    for code in (0, 1, 2):
        decoder.append(dict(base, row_code=code, row_short=short_max(code) + 1))
        decoder.append(dict(base, col_code=code, col_short=short_max(code) + 1))
    decoder.append(dict(base, row_code=2, row_short=31))

    # strides against n_c', one odd prime of n_c'/8 each, and an even one
    for col_code, col_short, stride in [
        (1, 1, 3), (2, 7, 5), (2, 1, 4), (2, 1, 31), (2, 1, 93), (0, 1, 7), (2, 3, 29),
        (2, 15, 51), (1, 3, 13), (1, 5, 11), (2, 13, 19), (2, 9, 23), (1, 2, 35), (0, 3, 125),
    ]:
        decoder.append(dict(base, col_code=col_code, col_short=col_short, stride=stride, row_short=1))
    for index, desc in enumerate(decoder):
        desc = dict(desc, tag=0x1A00 + index)
        reasons = refusal(desc)
        assert reasons in (REASON_SHORTENING, REASON_STRIDE) and model.push_refusals(desc), (desc, reasons)
        case.refused.append((REFUSED_DECODER, desc, reasons))
    encoder = [
        (0, 1, 1, 0, 5, 0),
        (1, 0, 1, 0, 0, 5),
        (2, 2, 1, 0, 17, 0),
        (2, 2, 1, 0, 0, 17),
        (1, 1, 3, 0, 0, 1),
        (0, 2, 5, 0, 0, 7),
        (0, 2, 6, 0, 0, 1),
        (2, 2, 93, 0, 2, 1),
    ]
    for index, (row_code, col_code, stride, offset, row_short, col_short) in enumerate(encoder):
        desc = {"row_code": row_code, "col_code": col_code, "tag": 0x1A40 + index, "stride": stride,
                "offset": offset, "row_short": row_short, "col_short": col_short}
        reasons = refusal(desc, decoder=False)
        assert reasons in (REASON_SHORTENING, REASON_STRIDE) and model.push_refusals(desc, decoder=False), (desc, reasons)
        case.refused.append((REFUSED_ENCODER, desc, reasons))

    # accepted at the limits of the rules
    accepted = [
        (2, 1, 0, 1, dict(stride=131, offset=250)),
        (2, 2, 16, 7, dict(stride=3, offset=201)),
        (0, 2, 4, 1, dict(stride=255, offset=248)),
        (1, 1, 8, 8, dict(stride=193, offset=255)),
        (0, 0, 4, 3, dict(stride=253, offset=41)),
    ]
    for index, (row_code, col_code, row_short, col_short, fields) in enumerate(accepted):
        desc = dec_descriptor(row_code, col_code, 0x1A80 + index, row_short=row_short, col_short=col_short, **fields)
        assert refusal(desc) == 0 and not model.push_refusals(desc), desc
        add_noisy(case, desc, 4.5, rng)
    for index, (row_code, col_code, row_short, col_short, fields) in enumerate(accepted[:3]):
        enc_desc = enc_descriptor(row_code, col_code, 0x1AC0 + index, fields["stride"], fields["offset"], row_short, col_short)
        add_encoder(case, enc_desc, rng)
    case.decode_stream()
    case.irq_enable = 0xF
    case.watchdog = 300000
    return case


def case_short_corners():
    """A dead row and saturated wrong signs in shortened blocks, and a reset inside a shortened block."""
    rng = np.random.default_rng(1606)
    case = Case("top_short_corners")
    tag = 0x1B00

    # blocks before the reset, the second cut on the llr input
    for row_code, col_code, row_short, col_short in [(2, 1, 1, 1), (1, 2, 1, 7)]:
        desc = short_descriptor(rng, row_code, col_code, row_short, col_short, tag)
        add_noisy(case, desc, 4.5, rng)
        tag += 1
    add_encoder(case, short_encoder(rng, 2, 1, 1, 1, 0x1B80), rng)
    add_encoder(case, short_encoder(rng, 1, 2, 5, 7, 0x1B81), rng)
    case.mark_reset((STREAM_LLR, 1, int(rng.integers(40, 400))), tail=1)

    # a fully erased row in the half-empty last row group, which is no overload
    desc = short_descriptor(rng, 2, 1, 1, 1, tag)
    n_c, n_r = block_shape(desc)
    erased = np.zeros((n_c, n_r), dtype=bool)
    erased[n_c - 3] = True
    add_noisy(case, desc, 5.0, rng, erased)
    tag += 1

    # saturated values, a few of the wrong sign in the last row group and the last column word
    for row_code, col_code, row_short, col_short in [(0, 0, 1, 3), (2, 2, 7, 1)]:
        desc = short_descriptor(rng, row_code, col_code, row_short, col_short, tag)
        _, codeword = desc_codeword(desc, rng)
        n_c, n_r = codeword.shape
        soft = np.where(codeword == 1, -64, 63)
        for row, column in [(n_c - 1, n_r - 1), (n_c - 5, n_r - 8), (n_c - 8, 3), (2, n_r - 2)]:
            soft[row, column] = 63 if codeword[row, column] else -64
        case.add_block(soft, np.zeros((n_c, n_r), dtype=bool), desc)
        tag += 1

    for row_code, col_code, row_short, col_short in [(1, 1, 5, 1), (0, 2, 1, 1), (2, 0, 3, 4)]:
        desc = short_descriptor(rng, row_code, col_code, row_short, col_short, tag)
        add_noisy(case, desc, 4.5, rng)
        tag += 1
    add_encoder(case, short_encoder(rng, 0, 2, 3, 1, 0x1B82), rng)
    add_encoder(case, short_encoder(rng, 2, 0, 7, 3, 0x1B83), rng)
    case.decode_stream()
    results = case.dec_results
    assert not results[2].erasure_overload
    assert half_iteration_limit is not None or all(result.success for result in results[3:5])
    case.irq_enable = 0x7
    case.percents = (80, 60, 70, 70)
    case.watchdog = 400000
    return case


def schedule_estimate(desc):
    """Cycles of a block at its half-iteration limit, from the schedule:
    (g - 1) S + n'/8 + read latency + engine latency in each half-iteration."""
    n_c, n_r = block_shape(desc)
    total = 0
    for half in range(desc["max_half_iters"]):
        n, lines = (n_r, n_c) if half % 2 == 0 else (n_c, n_r)
        slot = max(n // model.LANES, 1 << desc["p"])
        groups = -(-lines // model.NUM_ENGINES)
        latency = 1 + 3 * (slot + model.ENGINE_STAGE_TAIL) + 4
        total += (groups - 1) * slot + n // model.LANES + 5 + latency
    return total


def case_short_rate():
    """Cycles per block of shortened modes at eight half-iterations, streams not limiting."""
    rng = np.random.default_rng(1607)
    case = Case("top_short_rate")
    blocks = 4
    tag = 0x1C00
    for code in (0, 1, 2):
        for short in SHORT_CHOICES[code][1::2]:
            for p in (3, 5):
                first = len(case.dec_descs)
                for _ in range(blocks):
                    fields = dict(p=p, reduced_p=3, early_term_en=0, skip_en=0, reduce_en=0, max_half_iters=8)
                    desc = short_descriptor(rng, code, code, short, short, tag, **fields)
                    add_noisy(case, desc, 4.0, rng)
                    tag += 1
                rows, columns = user_shape(desc)
                case.rate_groups.append((first + 1, blocks - 1, rows * columns | schedule_estimate(desc) << 32))
    case.decode_stream()
    assert half_iteration_limit is not None or all(result.half_iters == 8 for result in case.dec_results)
    case.percents = (95, 95, 90, 90)
    case.watchdog = 120000 + 6000 * len(case.dec_descs)
    return case


def case_short_encoder():
    """Encoder blocks of odd multiples of eight after large blocks, so that the
    transposition buffers hold stale data of other blocks."""
    rng = np.random.default_rng(1608)
    case = Case("top_short_encoder")
    tag = 0x1D00
    modes = [
        (2, 2, 0, 0), (2, 2, 0, 0),
        (0, 0, 1, 1), (0, 0, 3, 3), (1, 1, 1, 1), (1, 1, 5, 5), (2, 2, 1, 1), (2, 2, 7, 7),
        (2, 2, 0, 0),
        (0, 2, 1, 7), (2, 0, 7, 1), (1, 2, 5, 1), (2, 1, 1, 5), (0, 1, 3, 1), (1, 0, 1, 3),
    ]
    for row_code, col_code, row_short, col_short in modes:
        add_encoder(case, short_encoder(rng, row_code, col_code, row_short, col_short, tag), rng)
        tag += 1

    # one decoder block keeps the decoded side busy meanwhile
    desc = short_descriptor(rng, 0, 0, 1, 1, 0x1DF0)
    add_noisy(case, desc, 5.0, rng)
    case.decode_stream()
    case.irq_enable = 0x4
    case.percents = (80, 80, 85, 80)
    case.watchdog = 300000
    return case


# return path


def add_failing(case, desc, ebn0_db, rng, erased=None, tries=60):
    """A noisy block that the model decodes without success."""
    n_c, n_r = block_shape(desc)
    erased = np.zeros((n_c, n_r), dtype=bool) if erased is None else erased
    for _ in range(tries):
        _, codeword = desc_codeword(desc, rng)
        soft = noisy_soft(codeword, desc_sigma(desc, ebn0_db), rng)
        result = model.decode_block(model.formatter_llr(soft, erased), erased, desc)
        if not result.success or half_iteration_limit is not None:
            case.add_block(soft, erased, desc)
            return soft
    raise SystemExit(f"no failing block at {ebn0_db} dB for {desc}")


def add_succeeding(case, desc, ebn0_db, rng, tries=60):
    for _ in range(tries):
        _, codeword = desc_codeword(desc, rng)
        soft = noisy_soft(codeword, desc_sigma(desc, ebn0_db), rng)
        erased = np.zeros(soft.shape, dtype=bool)
        result = model.decode_block(model.formatter_llr(soft, erased), erased, desc)
        if result.success or half_iteration_limit is not None:
            case.add_block(soft, erased, desc)
            return soft
    raise SystemExit(f"no succeeding block at {ebn0_db} dB for {desc}")


def add_eight_halves(case, row_code, col_code, tag, rng):
    """A block that runs eight half-iterations with the return off, leaving
    both extrinsic copies written."""
    desc = dec_descriptor(row_code, col_code, tag, early_term_en=0, max_half_iters=8, stride=3, offset=tag & 0x3F)
    add_noisy(case, desc, 3.5, rng)


def return_descriptor(rng, row_code, col_code, tag, row_short=0, col_short=0, **fields):
    return short_descriptor(rng, row_code, col_code, row_short, col_short, tag, return_en=1, **fields)


def check_frames(case, expected):
    """Half-iterations run and the frame of every block, None for no frame."""
    for result, (half_iters, frame) in zip(case.dec_results, expected):
        if half_iteration_limit is not None:
            return
        assert half_iters is None or result.half_iters == half_iters, (case.name, hex(result.tag), result.half_iters)
        assert result.return_frame == (frame is not None), (case.name, hex(result.tag))
        if frame == "zero":
            assert not result.return_values.any(), (case.name, hex(result.tag))


def case_return_r9():
    """Return frames after limits 0, 1, 2 and 8, after an overloaded block that
    took the zero-iteration exit and after an early tlast, each behind a block
    that ran eight half-iterations with the return off, then the first block
    after a reset."""
    rng = np.random.default_rng(1701)
    case = Case("top_return_r9")
    tag = 0x2000
    expected = []

    def previous(row_code=0, col_code=0):
        nonlocal tag
        add_eight_halves(case, row_code, col_code, tag, rng)
        expected.append((8, None))
        tag += 1

    for row_code, col_code, limit, ebn0_db in [(0, 0, 0, 3.0), (0, 0, 1, 3.0), (0, 0, 2, 2.5), (1, 1, 8, 2.0)]:
        previous(row_code, col_code)
        desc = return_descriptor(rng, row_code, col_code, tag, max_half_iters=limit, early_term_en=int(limit == 8))
        add_failing(case, desc, ebn0_db, rng)
        expected.append((limit, "zero" if limit == 0 else "frame"))
        tag += 1

    # eight erased rows whose codeword bits are zero: every line is a codeword at loading
    previous()
    desc = return_descriptor(rng, 0, 0, tag, max_half_iters=8, early_term_en=1)
    user = rng.integers(0, 2, user_shape(desc)).astype(np.uint8)
    rows = np.sort(rng.choice(user.shape[0], 8, replace=False))
    user[rows] = 0
    codeword = model.encode_block(user, desc)
    erased = np.zeros(codeword.shape, dtype=bool)
    erased[rows] = True
    case.add_block(clean_soft(codeword, rng), erased, desc)
    expected.append((0, "zero"))
    tag += 1

    # an early tlast after 25 lines, the rest erased
    previous()
    desc = return_descriptor(rng, 0, 0, tag, max_half_iters=3)
    _, codeword = desc_codeword(desc, rng)
    beats = model.llr_stream_beats(noisy_soft(codeword, desc_sigma(desc, 3.5), rng), np.zeros(codeword.shape, dtype=bool), desc)
    beats = beats[: 25 * line_in_beats(desc)]
    beats[-1]["tlast"] = 1
    case.block_llr_start.append(len(case.llr))
    case.add_llr_beats(beats)
    case.dec_descs.append(desc)
    expected.append((None, "frame"))
    tag += 1

    # the copies hold this block's extrinsics when the reset comes
    previous()
    case.mark_reset((STREAM_LLR, len(case.dec_descs) - 1, 0), tail=0, drain=1)
    for limit in (1, 2):
        desc = return_descriptor(rng, 0, 0, tag, max_half_iters=limit, early_term_en=0)
        add_failing(case, desc, 3.0, rng)
        expected.append((limit, "frame"))
        tag += 1
    case.decode_stream()
    check_frames(case, expected)
    assert half_iteration_limit is not None or case.dec_results[11].framing_error and case.dec_results[9].erasure_overload
    case.irq_enable = 0x7
    case.percents = (85, 70, 70, 70)
    case.watchdog = 300000
    return case


def case_return_success():
    """Blocks with the return enabled that succeed, and failing blocks without it."""
    rng = np.random.default_rng(1702)
    case = Case("top_return_success")
    tag = 0x2100
    expected = []
    for row_code, col_code, fields in [
        (0, 0, dict()),
        (1, 1, dict(early_term_en=0)),
        (0, 1, dict(max_half_iters=2, early_term_en=0)),
    ]:
        add_succeeding(case, return_descriptor(rng, row_code, col_code, tag, **fields), 4.5, rng)
        expected.append((None, None))
        tag += 1

    # clean blocks: the zero-iteration exit and a limit of 0
    for fields in (dict(), dict(max_half_iters=0, early_term_en=0)):
        desc = return_descriptor(rng, 1, 0, tag, **fields)
        _, codeword = desc_codeword(desc, rng)
        case.add_block(clean_soft(codeword, rng), np.zeros(codeword.shape, dtype=bool), desc)
        expected.append((0, None))
        tag += 1

    # failing blocks without the bit around one with it
    for row_code, col_code, limit, return_en in [(0, 0, 1, 0), (0, 0, 2, 1), (1, 0, 3, 0), (0, 0, 0, 0)]:
        desc = short_descriptor(rng, row_code, col_code, 0, 0, tag, max_half_iters=limit, early_term_en=0, return_en=return_en)
        add_failing(case, desc, 2.5, rng)
        expected.append((limit, "frame" if return_en else None))
        tag += 1
    add_succeeding(case, return_descriptor(rng, 2, 0, tag), 4.5, rng)
    expected.append((None, None))
    case.decode_stream()
    check_frames(case, expected)
    case.irq_enable = 0x7
    case.watchdog = 300000
    return case


def case_return_short():
    """Return frames of shortened blocks with odd word counts in both dimensions."""
    rng = np.random.default_rng(1703)
    case = Case("top_return_short")
    tag = 0x2200
    expected = []
    for row_code, col_code, row_short, col_short, limit, ebn0_db in [
        (0, 0, 1, 1, 2, 2.5),
        (0, 1, 3, 3, 1, 3.0),
        (2, 1, 1, 5, 3, 2.5),
        (1, 2, 1, 7, 8, 2.0),
        (0, 0, 3, 1, 0, 3.0),
    ]:
        desc = return_descriptor(rng, row_code, col_code, tag, row_short, col_short, max_half_iters=limit,
                                 early_term_en=int(limit == 8))
        n_c, n_r = block_shape(desc)
        assert shortening_off or (n_c // SHORT_UNIT % 2 and n_r // SHORT_UNIT % 2), desc
        add_failing(case, desc, ebn0_db, rng)
        expected.append((limit, "zero" if limit == 0 else "frame"))
        tag += 1
    case.decode_stream()
    check_frames(case, expected)
    case.irq_enable = 0x7
    case.watchdog = 300000
    return case


def case_return_backpressure():
    """Random ready on the return output, then a hold of tready longer than a block."""
    rng = np.random.default_rng(1704)
    case = Case("top_return_backpressure")
    tag = 0x2300
    for index in range(9):
        row_code, col_code = [(0, 0), (1, 0), (0, 1)][index % 3]
        desc = return_descriptor(rng, row_code, col_code, tag, max_half_iters=2 + index % 3, early_term_en=index % 2)
        add_failing(case, desc, 2.5, rng)
        tag += 1
    case.decode_stream()
    assert half_iteration_limit is not None or all(result.return_frame for result in case.dec_results)

    # every block from the held frame on sends a frame, so the three buffers stay taken
    case.ret_hold = (1, 30000)
    case.ret_ready = 35
    case.percents = (90, 60, 70, 70)
    case.irq_enable = 0x7
    case.watchdog = 400000
    return case


def case_return_reset():
    """A reset in the middle of a return frame, then blocks checked."""
    rng = np.random.default_rng(1705)
    case = Case("top_return_reset")
    tag = 0x2400
    for index in range(5):
        desc = return_descriptor(rng, 0, 0, tag, max_half_iters=[2, 3, 8, 1, 2][index], early_term_en=0)
        add_failing(case, desc, 2.5, rng)
        tag += 1
    case.mark_reset((STREAM_RET, 2, int(rng.integers(20, 200))), tail=1)
    for index, (row_code, col_code) in enumerate([(0, 0), (1, 1), (0, 1), (1, 0), (0, 0)]):
        desc = return_descriptor(rng, row_code, col_code, tag, max_half_iters=[3, 8, 2, 8, 1][index])
        if index % 2:
            add_succeeding(case, desc, 4.5, rng)
        else:
            add_failing(case, desc, 2.5, rng)
        tag += 1
    case.decode_stream()
    assert half_iteration_limit is not None or all(result.return_frame for result in case.dec_results[:5])
    case.irq_enable = 0x7
    case.percents = (80, 60, 70, 70)
    case.ret_ready = 60
    case.watchdog = 300000
    return case


def sign7(lanes):
    return np.where(lanes & 0x40, lanes.astype(np.int64) - 128, lanes.astype(np.int64))


def beat_lanes(beat):
    return np.frombuffer(beat["tdata"].to_bytes(model.IN_LANES, "little"), dtype=np.uint8)


def next_round_beats(channel, frame, desc):
    """The read channel's next block, lane by lane as the testbench forms it:
    the channel value as the formatter takes it (0 when erased, saturated
    otherwise) plus the returned value, saturated, with the erasure bit and
    the lanes past the end of a line zero."""
    n_r = block_shape(desc)[1]
    per_line = line_in_beats(desc)
    assert len(channel) == len(frame)
    beats = []
    for index, (source, returned) in enumerate(zip(channel, frame)):
        lanes = beat_lanes(source)
        value = np.where(lanes & 0x80, 0, np.clip(sign7(lanes & 0x7F), -model.LLR_MAX, model.LLR_MAX))
        total = np.clip(value + sign7(beat_lanes(returned)), -model.LLR_MAX, model.LLR_MAX)
        inside = model.IN_LANES * (index % per_line) + np.arange(model.IN_LANES) < n_r
        data = np.where(inside, total & 0x7F, 0).astype(np.uint8)
        beats.append({"tdata": int.from_bytes(data.tobytes(), "little"), "tuser": source["tuser"], "tlast": source["tlast"]})
    return beats


def case_return_loop():
    """Turbo equalization through the testbench's read channel: each round's
    frame and the channel values form the next round of the block."""
    rng = np.random.default_rng(1706)
    case = Case("top_return_loop")
    rounds = 3
    chains = []
    for index, (code, limit, ebn0_db) in enumerate([(0, 2, 3.0), (1, 3, 3.0)]):
        zeros = None
        for _ in range(200):
            desc = return_descriptor(rng, code, code, 0x2500 + 16 * index, max_half_iters=limit, early_term_en=1)
            _, codeword = desc_codeword(desc, rng)
            channel = noisy_soft(codeword, desc_sigma(desc, ebn0_db), rng)
            zeros = np.zeros(channel.shape, dtype=bool)
            llr = model.formatter_llr(channel, zeros)
            softs, results = [channel], []
            for step in range(rounds):
                soft = softs[-1]
                results.append(model.decode_block(model.formatter_llr(soft, zeros), zeros, dict(desc, tag=desc["tag"] + step)))
                if results[-1].success:
                    break
                softs.append(np.clip(llr + results[-1].return_values, -model.LLR_MAX, model.LLR_MAX))
            if len(results) == rounds and not results[0].success and not results[1].success:
                break
        else:
            raise SystemExit(f"no block for {rounds} rounds of the loop with code {code}")
        chains.append((desc, softs[:rounds], zeros))

    # rounds of all chains in turn, so that a frame arrives before its next round is sent
    first = {}
    for step in range(rounds):
        for index, (desc, softs, zeros) in enumerate(chains):
            block = len(case.dec_descs)
            if step == 0:
                first[index] = block
            else:
                case.loop_links[block - len(chains)] = (block, first[index])
            case.add_block(softs[step], zeros, dict(desc, tag=desc["tag"] + step), garbage=step == 0)
    case.decode_stream()

    # the lane rule on the beats gives the model's next rounds
    starts = case.block_llr_start + [len(case.llr)]
    beats_of = lambda block: [{"tdata": data, "tuser": kind & KIND_USER, "tlast": (kind >> 1) & 1}
                              for kind, data in case.llr[starts[block]:starts[block + 1]]]
    order = []
    for block, (target, source) in sorted(case.loop_links.items()):
        frame = model.return_beats(case.dec_results[block], case.dec_descs[block])
        formed = next_round_beats(beats_of(source), frame, case.dec_descs[block])
        assert [beat["tdata"] for beat in formed] == [beat["tdata"] for beat in beats_of(target)], (block, target)
        order.append(starts[target])
    assert order == sorted(order)
    for block in range(len(chains), len(case.dec_descs)):
        assert half_iteration_limit is not None or not case.dec_results[block - len(chains)].success
    case.irq_enable = 0x7
    case.percents = (90, 70, 70, 70)
    case.ret_ready = 70
    case.watchdog = 300000
    return case


def case_return_throughput():
    """(256,239)-squared blocks at eight half-iterations that fail and send a frame, 10% stalls on every stream."""
    rng = np.random.default_rng(1707)
    case = Case("top_return_throughput")
    blocks = 6
    for index in range(blocks):
        desc = dec_descriptor(2, 2, 0x2600 + index, early_term_en=0, stride=2 * index + 1, offset=index, return_en=1)
        add_failing(case, desc, 3.0, rng, tries=4)
    case.decode_stream()
    assert half_iteration_limit is not None or all(
        result.half_iters == 8 and result.return_frame for result in case.dec_results)
    case.measure = (2, blocks - 2)
    case.percents = (90, 90, 90, 90)
    case.ret_ready = 90
    case.watchdog = 120000 + 12000 * blocks
    return case


def case_return_dec_held():
    """Decoded outputs held for longer than a whole frame with the return output
    ready, at full ready and then at random ready after each release."""
    rng = np.random.default_rng(1708)
    case = Case("top_return_dec_held")
    tag = 0x2700
    expected = []
    large = dict(row_code=2, col_code=2, row_short=0, col_short=0)
    small = dict(row_code=0, col_code=0, row_short=3, col_short=3)
    for shape, limit, held, steady in [
        (large, 2, True, True),
        (small, 3, True, True),
        (large, 3, True, True),
        (small, 1, True, True),
        (dict(small, row_short=1, col_short=1), 8, True, True),
        (small, 2, True, False),
        (large, 1, True, False),
        (small, 2, True, False),
        (small, 3, True, False),
        (dict(small, row_short=1, col_short=1), 8, False, False),
    ]:
        desc = return_descriptor(rng, shape["row_code"], shape["col_code"], tag, shape["row_short"], shape["col_short"],
                                 max_half_iters=limit, early_term_en=int(limit == 8))
        if limit == 8:
            add_succeeding(case, desc, 5.0, rng)
            expected.append((None, None))
        else:
            add_failing(case, desc, 3.0 if shape is large else 2.5, rng)
            expected.append((limit, "frame"))
        if held:
            case.dec_holds.add(len(case.dec_descs) - 1)
        if steady:
            case.dec_steady.add(len(case.dec_descs) - 1)
        tag += 1
    case.decode_stream()
    check_frames(case, expected)
    case.irq_enable = 0x7
    case.percents = (95, 50, 70, 70)
    case.ret_ready = 50
    case.watchdog = 150000
    return case


def hint_descriptor(row_code, col_code, tag, tracks=1, **fields):
    return dec_descriptor(row_code, col_code, tag, hint_en=1, tracks_minus_one=tracks - 1, **fields)


def add_hinted(case, desc, ebn0_db, rng, records, erased=None, **list_options):
    """A noisy block behind its hint list."""
    case.add_hint_list(desc["tag"], records, **list_options)
    return add_noisy(case, desc, ebn0_db, rng, erased)


def hint_case(name, percents=(80, 70, 70, 70), hint_percent=70, watchdog=150000):
    case = Case(name)
    case.percents = percents
    case.hint_percent = hint_percent
    case.watchdog = watchdog
    case.irq_enable = 0x7
    return case


def expected_hints(case, block, records):
    """Hinted positions and erasures of a block from the records alone, against the model's status."""
    desc = case.dec_descs[block]
    beats = blocks_of(case)[block]
    _, flagged, _ = model.llr_block_from_beats(beats, desc)
    hinted = np.zeros(block_shape(desc), dtype=bool)
    n_r = block_shape(desc)[1]
    tracks = desc.get("tracks_minus_one", 0) + 1
    rows = line_rows(desc)
    for mask, first, last in records:
        for line in range(len(rows)):
            if not mask >> (line % tracks) & 1:
                continue
            for position in range(n_r):
                if first <= (line // tracks) * n_r + position <= last:
                    hinted[rows[line], position] = True
    result = case.dec_results[block]
    assert result.hinted_count == int((hinted & ~flagged).sum()), (case.name, block, result.hinted_count)
    assert result.erasure_count == int((hinted | flagged).sum()), (case.name, block, result.erasure_count)
    return result


def blocks_of(case):
    """LLR beats of every block, split as the model splits them."""
    sections = [[]]
    for kind, data in case.llr:
        if kind == KIND_RESET:
            sections.append([])
        else:
            sections[-1].append({"tdata": data, "tuser": kind & KIND_USER, "tlast": (kind >> 1) & 1})
    return [beats for section in sections for beats in model.split_blocks(section)]


def case_hint_positions():
    """Track counts of 1, 7 and 32, intervals across lines and tracks, whole tracks, empty and full lists."""
    rng = np.random.default_rng(2801)
    case = hint_case("top_hint_positions")
    tag = 0x2800
    settings = [
        # an interval across the end of line 0, mask bits past T, an empty interval
        (1, dict(stride=3, offset=5), [(1, 50, 70), (0xFFFFFFFE, 0, 4095), (1, 100, 90)]),
        # track 3 of 7 from line 3 into line 17, track 0 in the last line, tracks 0 and 6 beyond the block
        (7, dict(stride=9, offset=40), [(1 << 3, 60, 130), (1, 9 * 64 + 60, 9 * 64 + 70), (0x41, 575, 700)]),
        # a whole track of 32 (lines 5 and 37), short stretches of tracks 31 and 0
        (32, dict(stride=61, offset=2), [(1 << 5, 0, 0xFFFF), (1 << 31, 10, 20), (1 << 31, 64 + 5, 64 + 9), (1, 127, 128)]),
        # an empty list
        (4, dict(stride=1, offset=0), []),
        # eight records over two tracks
        (2, dict(stride=7, offset=11), [(1, 0, 2), (2, 60, 62), (3, 200, 201), (1, 1000, 1002), (2, 2047, 2047),
                                        (0xFFFFFFFF, 513, 513), (2, 1500, 1400), (1, 1984, 1990)]),
        # lines 0 and 1 met at their ends, and an interval past the last line
        (1, dict(stride=5, offset=63), [(1, 63, 64), (1, 5000, 6000), (1, 4095, 4095)]),
    ]
    for index, (tracks, fields, records) in enumerate(settings):
        desc = hint_descriptor(0, 0, tag, tracks, max_half_iters=4, **fields)
        add_hinted(case, desc, 4.5, rng, records)
        tag += 1
        if index == 2:
            add_noisy(case, dec_descriptor(0, 0, tag, stride=3, offset=9), 4.5, rng)
            tag += 1
    case.decode_stream()
    hinted = [block for block, desc in enumerate(case.dec_descs) if desc.get("hint_en")]
    for block, (_, _, records) in zip(hinted, settings):
        result = expected_hints(case, block, records)
        assert not result.hint_framing and not result.hint_mismatch and not result.erasure_overload, block
    counts = [case.dec_results[block].hinted_count for block in hinted]
    assert counts[3] == 0 and min(counts[:3]) > 0 and counts[4] > 0 and counts[5] == 3, counts
    return case


def case_hint_large():
    """(256,239)-squared blocks with hints on seven and on 32 tracks."""
    rng = np.random.default_rng(2802)
    case = hint_case("top_hint_large", watchdog=200000)
    records = [(0b1010101, 100, 140), (1 << 6, 8000, 8100), (0xFFFFFFFF, 9000, 9003), (1 << 2, 9210, 9300)]
    desc = hint_descriptor(2, 2, 0x2810, 7, max_half_iters=3, stride=9, offset=33)
    add_hinted(case, desc, 4.5, rng, records)
    records = [(1 << track, 40 * track, 40 * track + 30) for track in range(0, 32, 4)]
    desc = hint_descriptor(2, 2, 0x2811, 32, max_half_iters=2, stride=255, offset=200)
    add_hinted(case, desc, 4.5, rng, records)
    case.decode_stream()
    for block, records in ((0, case.hint[1:5]), (1, case.hint[6:14])):
        result = expected_hints(case, block, [model.hint_record_fields(beat["tdata"]) for beat in records])
        assert result.hinted_count > 0 and not result.erasure_overload, block
    return case


def case_hint_short():
    """Hints on shortened blocks with odd word counts, whose ignored lanes carry random flags. The
    first and the last block decode with their hints, the second is an erasure overload."""
    rng = np.random.default_rng(2803)
    case = hint_case("top_hint_short")
    settings = [
        # (256,239)x(128,120) shortened to 248 by 120 on 5 tracks: tracks 0, 2 and 4 across the end of their
        # first line, track 4 across its lines 5 and 6 (lines 29 and 34), two positions of the first line of
        # every track with mask bits past T, and the last line of track 4 into a line past the block
        (2, 1, 1, 1, 5, [(0b10101, 245, 250), (1 << 4, 6 * 248 - 4, 6 * 248 + 3), (0xFFFFFFFF, 100, 101),
                         (1 << 4, 23 * 248 + 245, 24 * 248 + 5)]),
        # (64,57)-squared shortened to 40 by 40 on 3 tracks: tracks 0 to 2 from position 20 of their first
        # line to the end of their second, six heavy rows over 20 stuck columns, an overload
        (0, 0, 3, 3, 3, [(0b111, 20, 2 * 40 - 1), (1 << 2, 0, 0)]),
        # (128,120)x(64,57) shortened to 88 by 56 on 32 tracks: every track across the end of its first
        # line, tracks 24 to 31 into a line past the block, track 31 up to past its only line and track
        # 23 into line 55, the last
        (1, 0, 5, 1, 32, [(0xFFFFFFFF, 87, 88), (1 << 31, 84, 95), (1 << 23, 86, 88)]),
    ]
    tag = 0x2820
    for row_code, col_code, row_short, col_short, tracks, records in settings:
        desc = short_descriptor(rng, row_code, col_code, row_short, col_short, tag, hint_en=1,
                                tracks_minus_one=tracks - 1, max_half_iters=4)
        add_hinted(case, desc, 4.5, rng, records)
        tag += 1
    case.decode_stream()
    results = [expected_hints(case, block, records) for block, (*_, records) in enumerate(settings)]
    for block, result in enumerate(results):
        assert result.hinted_count > 0 and not result.hint_framing and not result.hint_mismatch, block
    if not shortening_off:
        assert [result.hinted_count for result in results] == [39, 181, 60], [r.hinted_count for r in results]
        assert [result.erasure_overload for result in results] == [False, True, False]
        assert half_iteration_limit is not None or results[0].success and results[2].success
    return case


def case_hint_flagged():
    """Hints over positions whose erasure flag is set, and over the missing positions of a short block."""
    rng = np.random.default_rng(2804)
    case = hint_case("top_hint_flagged")
    desc = hint_descriptor(0, 0, 0x2830, 1, stride=3, offset=1)
    rows = line_rows(desc)
    erased = np.zeros((64, 64), dtype=bool)
    erased[rows[2], 10:40] = True
    erased[rows[5], :] = True
    erased[rows[9], 0:3] = True
    records = [(1, 2 * 64 + 30, 2 * 64 + 50), (1, 5 * 64 + 20, 5 * 64 + 30), (1, 9 * 64, 9 * 64 + 1)]
    add_hinted(case, desc, 4.5, rng, records, erased)

    # every hinted position already flagged
    desc = hint_descriptor(0, 0, 0x2831, 1, stride=5, offset=7)
    erased = np.zeros((64, 64), dtype=bool)
    erased[line_rows(desc)[7], 0:20] = True
    add_hinted(case, desc, 4.5, rng, [(1, 7 * 64 + 5, 7 * 64 + 15)], erased)

    # a block cut by an early tlast after 25 lines, hinted across the cut
    desc = hint_descriptor(0, 0, 0x2832, 1, stride=7, offset=0)
    case.add_hint_list(desc["tag"], [(1, 24 * 64 + 50, 26 * 64 + 10), (1, 40 * 64, 40 * 64 + 63)])
    _, codeword = desc_codeword(desc, rng)
    soft = noisy_soft(codeword, desc_sigma(desc, 4.5), rng)
    beats = llr_beats(soft, np.zeros((64, 64), dtype=bool), desc, case.garbage)[: 25 * 4]
    beats[-1]["tlast"] = 1
    case.add_llr_beats(beats)
    case.dec_descs.append(desc)
    add_noisy(case, dec_descriptor(0, 0, 0x2833, stride=3, offset=2), 4.5, rng)
    case.decode_stream()
    first = expected_hints(case, 0, records)
    assert 0 < first.hinted_count < 21 + 11 + 2, first.hinted_count
    second = expected_hints(case, 1, [(1, 7 * 64 + 5, 7 * 64 + 15)])
    assert second.hinted_count == 0 and second.erasure_count == 20
    third = case.dec_results[2]
    assert third.framing_error and third.hinted_count == 14, third.hinted_count
    return case


def case_hint_overload():
    """Erasure overloads that the hints cause, alone and together with erasure flags."""
    rng = np.random.default_rng(2805)
    case = hint_case("top_hint_overload")

    # four whole lines of a (64,57)-squared block
    desc = hint_descriptor(0, 0, 0x2840, 1, stride=3, offset=4)
    add_hinted(case, desc, 4.5, rng, [(1, 64, 4 * 64 + 63)])

    # four tracks of 32 in a (128,120)-squared block, sixteen whole lines
    desc = hint_descriptor(1, 1, 0x2841, 32, stride=5, offset=9)
    add_hinted(case, desc, 4.5, rng, [(0xF0, 0, 0xFFFF)])

    # two flagged lines and two hinted ones, neither enough alone
    desc = hint_descriptor(0, 0, 0x2842, 2, stride=1, offset=0)
    erased = np.zeros((64, 64), dtype=bool)
    erased[[10, 20]] = True
    add_hinted(case, desc, 4.5, rng, [(1, 64 * 7, 64 * 8 - 1), (2, 64 * 12, 64 * 13 - 1)], erased)

    # an ordinary hinted block after the overloads
    desc = hint_descriptor(0, 0, 0x2843, 3, stride=11, offset=3)
    add_hinted(case, desc, 4.5, rng, [(0b110, 100, 140)])
    case.decode_stream()
    for block in range(3):
        result = case.dec_results[block]
        assert result.erasure_overload and not result.success and case.hint_overload[block], block
    assert not case.dec_results[3].erasure_overload
    return case


def case_hint_mismatch():
    """A block whose list the servo never sends, a block without hints, then the list's owner."""
    rng = np.random.default_rng(2806)
    case = hint_case("top_hint_mismatch")
    add_hinted(case, hint_descriptor(0, 0, 0x2850, 3), 4.5, rng, [(0b101, 20, 90)])
    add_noisy(case, hint_descriptor(0, 0, 0x2851, 3, stride=3, offset=3), 4.5, rng)
    add_noisy(case, dec_descriptor(0, 1, 0x2852, stride=5), 4.5, rng)
    add_hinted(case, hint_descriptor(0, 0, 0x2853, 5, stride=7, offset=30), 4.5, rng, [(0b11111, 300, 340)])
    add_hinted(case, hint_descriptor(0, 0, 0x2854, 1, stride=9), 4.5, rng, [(1, 1000, 1020)])
    case.decode_stream()
    results = case.dec_results
    assert [result.hint_mismatch for result in results] == [False, True, False, False, False]
    assert results[1].hinted_count == 0 and not results[1].hint_framing
    assert results[3].hinted_count > 0 and results[4].hinted_count > 0
    return case


def hint_reset_case(name, seed, tag, cut):
    """R13: a reset in mid-list or between a list and its block, with the servo
    and the read channel still sending. The read channel sends the block whose
    list was cut again after the reset, and the servo goes on with the rest."""
    rng = np.random.default_rng(seed)
    case = hint_case(name, percents=(85, 70, 70, 70), hint_percent=80)
    descs = [hint_descriptor(0, 0, tag + index, 1 + 3 * index, stride=2 * index + 1, offset=index) for index in range(8)]
    lists = [[(0b1011, 40 * index, 40 * index + 25), (1 << (index % 4), 700, 720), (1, 64 * index, 64 * index + 5)]
             for index in range(8)]
    starts = []
    for index in range(3):
        starts.append(case.add_hint_list(descs[index]["tag"], lists[index]))
        add_noisy(case, descs[index], 4.5, rng)
    starts.append(case.add_hint_list(descs[3]["tag"], lists[3]))
    add_noisy(case, descs[3], 4.5, rng)
    trigger = starts[3] + 2 if cut else starts[3] + len(lists[3])
    case.mark_reset((STREAM_HINT, None, trigger), tail=1, apb=0)
    for beat in case.hint[trigger + 1 :]:
        beat["marks"] |= HINT_DROP

    # block 3 again, then the blocks whose lists follow, one of them without hints
    add_noisy(case, descs[3], 4.5, rng)
    add_noisy(case, dec_descriptor(1, 0, tag + 0x20, stride=3), 4.5, rng)
    for index in range(4, 7):
        case.add_hint_list(descs[index]["tag"], lists[index])
        add_noisy(case, descs[index], 4.5, rng)
    case.decode_stream()
    results = case.dec_results[case.first_after_reset :]
    assert case.hint_ends[3] == (NONE if cut else trigger + 1), (name, case.hint_ends[3])
    assert [result.hint_mismatch for result in results] == [True, False, False, False, False], name
    assert results[0].hinted_count == 0 and all(result.hinted_count for result in results[2:])
    return case


def case_hint_no_tlast():
    """R14: a list without tlast, then blocks without hints, then a block with hints."""
    rng = np.random.default_rng(2807)
    case = hint_case("top_hint_r14_no_tlast")
    desc = hint_descriptor(0, 0, 0x2860, 2, stride=3)
    case.add_hint_list(desc["tag"], [(1, 10, 20), (2, 30, 40), (3, 2000, 2010)], last_at=-1)
    case.add_hint_beats(model.hint_list_beats(0, [], extra=2)[1:], drop=True)
    case.hint_cases[0] = "missing tlast"
    add_noisy(case, desc, 4.5, rng)
    for index in range(3):
        add_noisy(case, dec_descriptor(index % 2, 0, 0x2861 + index, stride=5), 4.5, rng)

    # a count of 0 without tlast on its header
    desc = hint_descriptor(0, 0, 0x2864, 1, stride=7)
    case.add_hint_list(desc["tag"], [], last_at=-1)
    case.hint_cases[4] = "missing tlast"
    add_noisy(case, desc, 4.5, rng)
    add_hinted(case, hint_descriptor(0, 0, 0x2865, 4, stride=9), 4.5, rng, [(0b1001, 64, 200)])
    case.decode_stream()
    results = case.dec_results
    assert [result.hint_framing for result in results] == [True, False, False, False, True, False]
    assert results[0].hinted_count > 0 and results[5].hinted_count > 0 and results[4].hinted_count == 0
    return case


def case_hint_cut():
    """R14: lists cut by the header of the next one, with and without a block between."""
    rng = np.random.default_rng(2808)
    case = hint_case("top_hint_r14_cut")
    first = hint_descriptor(0, 0, 0x2870, 1, stride=3)
    second = hint_descriptor(0, 0, 0x2871, 2, stride=5)
    third = hint_descriptor(0, 0, 0x2872, 3, stride=7)
    case.add_hint_beats(model.hint_list_beats(first["tag"], [(1, 5, 10), (1, 70, 75), (1, 0, 4095), (1, 0, 4095)],
                                              extra=1)[:3])
    case.add_hint_beats(model.hint_list_beats(second["tag"], [(3, 300, 320), (3, 0, 4095)])[:2])
    case.add_hint_list(third["tag"], [(0b111, 500, 510)])
    case.hint_cases[0] = case.hint_cases[2] = "cut"
    add_noisy(case, first, 4.5, rng)
    add_noisy(case, dec_descriptor(1, 1, 0x2873, stride=3), 4.5, rng)
    add_noisy(case, second, 4.5, rng)
    add_noisy(case, third, 4.5, rng)
    case.decode_stream()
    results = case.dec_results
    assert [result.hint_framing for result in results] == [True, False, True, False]
    assert not any(result.hint_mismatch for result in results)
    expected_hints(case, 0, [(1, 5, 10), (1, 70, 75)])
    expected_hints(case, 2, [(3, 300, 320)])
    expected_hints(case, 3, [(0b111, 500, 510)])
    return case


def case_hint_early_tlast():
    """R14: tlast on a record before the last counted one and on the header of a list with records."""
    rng = np.random.default_rng(2809)
    case = hint_case("top_hint_r14_early_tlast")
    records = [(1, 5, 10), (1, 100, 120), (1, 700, 710), (1, 2000, 2003)]
    add_hinted(case, hint_descriptor(0, 0, 0x2880, 1, stride=3), 4.5, rng, records, last_at=2)
    add_hinted(case, hint_descriptor(0, 0, 0x2881, 2, stride=5), 4.5, rng, [(2, 64, 127), (1, 9, 9)], last_at=0)
    add_hinted(case, hint_descriptor(0, 0, 0x2882, 1, stride=7), 4.5, rng, [(1, 300, 310)])
    case.hint_cases[0] = case.hint_cases[1] = "early tlast"
    case.decode_stream()
    results = case.dec_results
    assert [result.hint_framing for result in results] == [True, True, False]
    expected_hints(case, 0, records)
    expected_hints(case, 1, [(2, 64, 127), (1, 9, 9)])
    return case


def case_hint_count():
    """R14: counts above eight, whose records past the eighth would erase the whole block."""
    rng = np.random.default_rng(2810)
    case = hint_case("top_hint_r14_count")
    records = [(1 << (index % 3), 100 * index, 100 * index + 7) for index in range(8)]
    add_hinted(case, hint_descriptor(0, 0, 0x2890, 3, stride=3), 4.5, rng, records, count=9, extra=1)
    add_hinted(case, hint_descriptor(0, 0, 0x2891, 3, stride=5), 4.5, rng, records, count=15, extra=7)
    add_hinted(case, hint_descriptor(0, 0, 0x2892, 3, stride=7), 4.5, rng, records[:2])
    case.hint_cases[0] = case.hint_cases[1] = "count"
    case.decode_stream()
    results = case.dec_results
    assert [result.hint_framing for result in results] == [True, True, False]
    expected_hints(case, 0, records)
    expected_hints(case, 1, records)
    return case


def case_hint_r17():
    """R17: blocks with hints load in as many cycles as without them, with the
    source never stalling. The second pair has at least d_r stuck columns, by
    hints in one block and by erasure flags in the other."""
    rng = np.random.default_rng(2811)
    case = hint_case("top_hint_r17", percents=(100, 100, 70, 70), hint_percent=100)

    # no half-iteration, so that a buffer is always free and only the load sets the pace
    fields = dict(max_half_iters=0, stride=3, offset=1)
    add_noisy(case, dec_descriptor(0, 0, 0x28A0, **fields), 5.0, rng)
    for hinted_tag, plain_tag, records in ((0x28A1, 0x28A3, [(1, 70, 90), (1, 700, 720)]),
                                           (0x28A5, 0x28A7, [(1, 64, 4 * 64 + 63)])):
        desc = hint_descriptor(0, 0, hinted_tag, 1, **fields)
        _, codeword = desc_codeword(desc, rng)
        soft = noisy_soft(codeword, desc_sigma(desc, 5.0), rng)
        case.add_hint_list(hinted_tag, records)
        case.add_block(soft, np.zeros((64, 64), dtype=bool), desc)
        case.hint_bound.add(len(case.dec_descs) - 1)
        add_noisy(case, dec_descriptor(0, 0, hinted_tag + 1, **fields), 5.0, rng)
        plain = dec_descriptor(0, 0, plain_tag, **fields)
        erased = model.hint_erasures(records, desc) if len(records) == 1 else np.zeros((64, 64), dtype=bool)
        case.add_block(soft, erased, plain)
        case.hint_pairs.append((len(case.dec_descs) - 3, len(case.dec_descs) - 1))
        add_noisy(case, dec_descriptor(0, 0, plain_tag + 1, **fields), 5.0, rng)
    case.decode_stream()
    results = case.dec_results
    assert results[1].hinted_count > 0 and not results[1].erasure_overload and not results[3].erasure_count
    assert results[5].erasure_overload and results[7].erasure_overload
    assert results[5].erasure_count == results[7].erasure_count == 4 * 64
    return case


def case_hint_back_to_back():
    """Blocks with and without hints back to back, every descriptor queued ahead, no drain between them.
    The decoded output is always ready and the first eight blocks run no half-iteration, so that each
    block is sent while the next one loads and every block with hints finds a buffer free for the bound
    of its first llr beat. The last two blocks, whose output no bound waits for, run one half-iteration."""
    rng = np.random.default_rng(2812)
    case = hint_case("top_hint_back_to_back", percents=(100, 100, 70, 70), hint_percent=100)
    tag = 0x28B0
    for index, hinted in enumerate([True, False, True, True, False, False, True, False, True, True]):
        fields = dict(max_half_iters=int(index >= 8), stride=2 * index + 1, offset=index)
        if index == 6:
            desc = short_descriptor(rng, 0, 0, 3, 3, tag, hint_en=1, tracks_minus_one=2, **fields)
        elif hinted:
            desc = hint_descriptor(0, 0, tag, 1 + index, **fields)
        else:
            desc = dec_descriptor(0, 0, tag, **fields)
        if hinted:
            case.add_hint_list(tag, [(0xFFFF, 30 * index, 30 * index + 20)])
            case.hint_bound.add(len(case.dec_descs))
        add_noisy(case, desc, 4.5, rng)
        tag += 1
    case.decode_stream()
    assert all(result.hinted_count for result, desc in zip(case.dec_results, case.dec_descs) if desc.get("hint_en"))
    assert half_iteration_limit is not None or [result.half_iters for result in case.dec_results] == [0] * 8 + [1, 1]
    # every block with hints but one must be checked against the bound
    case.hint_bound_min = len(case.hint_bound) - 1
    return case


def case_hint_servo_hold():
    """A servo that holds its list back for longer than a block, before the header and within the list."""
    rng = np.random.default_rng(2813)
    case = hint_case("top_hint_servo_hold", percents=(90, 80, 70, 70), hint_percent=90)
    add_noisy(case, dec_descriptor(0, 0, 0x28C0, stride=3), 4.5, rng)
    desc = hint_descriptor(0, 0, 0x28C1, 2, stride=5)
    case.add_hint_list(desc["tag"], [(3, 100, 180)], delay=2500, stall=True)
    add_noisy(case, desc, 4.5, rng)
    desc = hint_descriptor(0, 0, 0x28C2, 4, stride=7)
    beats = model.hint_list_beats(desc["tag"], [(1, 10, 20), (0b1100, 200, 260), (2, 900, 950)])
    case.add_hint_beats(beats[:2])
    case.add_hint_beats(beats[2:], delay=1500, stall=True)
    add_noisy(case, desc, 4.5, rng)
    add_noisy(case, dec_descriptor(1, 0, 0x28C3, stride=9), 4.5, rng)
    case.decode_stream()
    assert all(result.hinted_count for result in case.dec_results[1:3])
    return case


def case_hint_reset_first_cycle():
    """A reset in mid-list, then a hint beat, an llr beat and an APB read in the first cycle after it."""
    rng = np.random.default_rng(2814)
    case = hint_case("top_hint_reset_first_cycle", percents=(90, 70, 70, 70), hint_percent=90)
    for index in range(2):
        add_hinted(case, hint_descriptor(0, 0, 0x28D0 + index, 3, stride=3 + 2 * index), 4.5, rng,
                   [(0b11, 50 + 10 * index, 90)])
    desc = hint_descriptor(0, 0, 0x28D2, 3, stride=7)
    start = case.add_hint_list(desc["tag"], [(1, 5, 6), (2, 7, 8), (4, 9, 10), (7, 11, 12), (1, 0, 4095)])
    add_noisy(case, desc, 4.5, rng)
    case.mark_reset((STREAM_HINT, None, start + 3), tail=1)
    for beat in case.hint[start + 4 :]:
        beat["marks"] |= HINT_DROP

    # the servo goes on with the lists of the blocks after the reset
    for index in range(4):
        records = [(0b101, 400 + 20 * index, 430 + 20 * index)]
        add_hinted(case, hint_descriptor(0, index % 2, 0x28E0 + index, 2 + index, stride=5), 4.5, rng, records)
    case.decode_stream()
    results = case.dec_results[case.first_after_reset :]
    assert not any(result.hint_mismatch or result.hint_framing for result in results)
    assert all(result.hinted_count for result in results)
    return case


def case_hint_throughput():
    """(256,239)-squared blocks at eight half-iterations, each with a list of one record, stalls on every stream."""
    rng = np.random.default_rng(2815)
    case = hint_case("top_hint_throughput", percents=(90, 90, 90, 90), hint_percent=90)
    blocks = 6
    for index in range(blocks):
        desc = hint_descriptor(2, 2, 0x28F0 + index, 1 + 5 * index, early_term_en=0, stride=2 * index + 1,
                               offset=index)
        add_hinted(case, desc, 4.5, rng, [(1 << index, 256 * index, 256 * index + 40)])
    case.decode_stream()
    assert half_iteration_limit is not None or all(
        result.half_iters == 8 and result.hinted_count for result in case.dec_results)
    case.measure = (2, blocks - 2)
    case.ret_ready = 90
    case.watchdog = 120000 + 9000 * blocks
    return case


# row-only re-decode


def row_descriptor(row_code, col_code, tag, rows, **fields):
    """A row-only descriptor listing rows, with one half-iteration unless fields say otherwise."""
    fields.setdefault("max_half_iters", 1)
    return dec_descriptor(row_code, col_code, tag, row_only=1, row_map=sum(1 << int(row) for row in rows), **fields)


def short_rows(rng, row_code, col_code, row_short, col_short, tag, rows, **fields):
    """A row-only descriptor of a shortened block, with a stride and offset that it ignores."""
    fields.setdefault("stride", int(rng.integers(0, 256)))
    fields.setdefault("offset", int(rng.integers(0, 256)))
    return row_descriptor(row_code, col_code, tag, rows, row_short=row_short, col_short=col_short, **fields)


def group_rows(n_c, group):
    return [row for row in range(16 * group, 16 * group + 16) if row < n_c]


def spread_rows(rng, n_c, count):
    """One row in each of count different groups."""
    groups = rng.choice(-(-n_c // 16), count, replace=False)
    return sorted(int(rng.choice(group_rows(n_c, int(group)))) for group in groups)


def add_frame(case, desc, ebn0_db, rng, erased=None):
    """The listed rows of a product codeword on a noisy channel, or a clean one for ebn0_db None."""
    _, codeword = desc_codeword(desc, rng)
    soft = clean_soft(codeword, rng) if ebn0_db is None else noisy_soft(codeword, desc_sigma(desc, ebn0_db), rng)
    case.add_block(soft, np.zeros(soft.shape, dtype=bool) if erased is None else erased, desc)
    return codeword, soft


def framed_beats(case, ebn0_db, rng, desc):
    """The beats of a noisy block without erasures, taken as the next block, for a test to cut or extend."""
    _, codeword = desc_codeword(desc, rng)
    soft = noisy_soft(codeword, desc_sigma(desc, ebn0_db), rng)
    case.block_llr_start.append(len(case.llr))
    case.dec_descs.append(desc)
    return llr_beats(soft, np.zeros(soft.shape, dtype=bool), desc, case.garbage)


def add_frame_where(case, desc, ebn0_db, rng, rows_valid, tries=200):
    """A noisy frame whose listed rows end valid or not, as asked."""
    for _ in range(tries):
        _, codeword = desc_codeword(desc, rng)
        soft = noisy_soft(codeword, desc_sigma(desc, ebn0_db), rng)
        erased = np.zeros(soft.shape, dtype=bool)
        result = model.decode_block(model.formatter_llr(soft, erased), erased, desc)
        if result.rows_valid == rows_valid or half_iteration_limit is not None:
            case.add_block(soft, erased, desc)
            return codeword
    raise SystemExit(f"no frame with rows valid {rows_valid} at {ebn0_db} dB for {desc}")


def check_row_results(case, expected):
    """Half-iterations and rows valid of every row-only block, None where any value will do."""
    for result, (half_iters, rows_valid) in zip(case.dec_results, expected):
        if not result.row_only:
            continue
        assert not result.success and not result.erasure_overload, (case.name, hex(result.tag))
        assert result.fail_col_map == result.fail_col_count == 0, (case.name, hex(result.tag))
        assert not result.return_frame, (case.name, hex(result.tag))
        if half_iteration_limit is not None:
            continue
        assert half_iters is None or result.half_iters == half_iters, (case.name, hex(result.tag), result.half_iters)
        assert rows_valid is None or result.rows_valid == rows_valid, (case.name, hex(result.tag))


def case_row_maps():
    """Maps of one row, of rows in different groups, of a whole group and of every row, for each code."""
    rng = np.random.default_rng(3001)
    case = Case("top_row_maps")
    tag = 0x3000
    for row_code, col_code in [(0, 0), (1, 1), (2, 2), (0, 2), (2, 1)]:
        n_c = line_length(col_code)
        maps = [
            [int(rng.integers(0, n_c))],
            spread_rows(rng, n_c, 4),
            group_rows(n_c, int(rng.integers(0, n_c // 16))),
            list(range(n_c)),
        ]
        for index, rows in enumerate(maps):
            fields = dict(p=3 + index % 3, stride=int(rng.integers(0, 256)), offset=int(rng.integers(0, 256)),
                          early_term_en=int(index != 3), skip_en=index % 2)
            add_frame(case, row_descriptor(row_code, col_code, tag, rows, **fields), 4.5, rng)
            tag += 1
        add_noisy(case, dec_descriptor(row_code, col_code, tag, stride=3, offset=tag & 0xFF), 4.5, rng)
        tag += 1
    case.decode_stream()
    check_row_results(case, [(None, None)] * len(case.dec_descs))

    # the groups of rows in different groups each take a slot of their own
    for result, desc in zip(case.dec_results, case.dec_descs):
        if result.row_only:
            groups = model.dispatched_groups(result.listed)
            assert len(groups) == len({row // 16 for row in line_rows(desc)}), hex(result.tag)
    case.irq_enable = 0x7
    case.watchdog = 400000
    return case


def case_row_short():
    """Row-only frames of shortened codes with odd word counts, among them the half-empty last row group."""
    rng = np.random.default_rng(3002)
    case = Case("top_row_short")
    tag = 0x3040
    for row_code, col_code, row_short, col_short in [(0, 0, 1, 1), (1, 1, 1, 3), (2, 2, 1, 7), (2, 0, 3, 1), (0, 2, 3, 3)]:
        n_c = line_length(col_code, col_short)
        last = -(-n_c // 16) - 1
        maps = [
            [n_c - 3],
            group_rows(n_c, last),
            spread_rows(rng, n_c, 3) + [n_c - 1],
            list(range(n_c)),
        ]
        for index, rows in enumerate(maps):
            desc = short_rows(rng, row_code, col_code, row_short, col_short, tag, sorted(set(rows)),
                              p=3 + index % 3, early_term_en=int(index % 2 == 0))
            if not shortening_off:
                n_r = block_shape(desc)[1]
                assert (n_r // SHORT_UNIT) % 2 and (n_c // SHORT_UNIT) % 2 and len(group_rows(n_c, last)) == 8, desc
            add_frame(case, desc, 4.5, rng)
            tag += 1
    case.decode_stream()
    check_row_results(case, [(None, None)] * len(case.dec_descs))
    case.irq_enable = 0x7
    case.watchdog = 400000
    return case


def case_row_parity():
    """R16: maps of parity rows only, whose block has no data beat, between blocks that have them."""
    rng = np.random.default_rng(3003)
    case = Case("top_row_parity")
    tag = 0x3080
    settings = [
        (0, 0, 0, 0, list(range(57, 64))),
        (1, 1, 0, 0, [127]),
        (2, 2, 0, 0, [250]),
        (2, 2, 0, 1, [231, 240, 247]),
        (0, 0, 1, 3, [33, 39]),
        (1, 2, 5, 7, [183, 199]),
    ]
    expected = []
    for index, (row_code, col_code, row_short, col_short, rows) in enumerate(settings):
        desc = short_rows(rng, row_code, col_code, row_short, col_short, tag, rows, early_term_en=index % 2)
        add_frame(case, desc, None if index % 2 else 5.0, rng)
        expected.append((None, None))
        tag += 1
        if index % 2:
            # a block with data beats between, row-only or not
            if index == 3:
                add_noisy(case, dec_descriptor(row_code, col_code, tag, stride=3), 4.5, rng)
            else:
                add_frame(case, row_descriptor(row_code, col_code, tag, [0, 1]), 4.5, rng)
            expected.append((None, None))
            tag += 1

    # a dead parity row last, so that DEC_FAIL is set only at the end
    desc = row_descriptor(2, 2, tag, [239, 255])
    erased = np.zeros((256, 256), dtype=bool)
    erased[255, 100:106] = True
    add_frame(case, desc, None, rng, erased)
    expected.append((1, False))
    case.decode_stream()
    check_row_results(case, expected)
    for result, desc in zip(case.dec_results, case.dec_descs):
        beats = model.decoded_output_beats(result)
        if result.row_only and all(row >= user_shape(desc)[0] for row in line_rows(desc)):
            assert shortening_off or (len(beats) == model.STATUS_BEATS and beats[0]["tuser"] == 3), hex(result.tag)
        else:
            assert beats[0]["tuser"] == 1 and len(beats) > model.STATUS_BEATS, hex(result.tag)
    no_data = sum(1 for result, desc in zip(case.dec_results, case.dec_descs) if block_flags(result, desc) & FLAG_NO_DATA)
    assert shortening_off or no_data == len(settings) + 1, no_data
    case.irq_enable = 0x7
    case.watchdog = 200000
    return case


def case_row_r15():
    """R15: one to six fully erased listed rows of a (256,239) frame fail, and no overload is declared."""
    rng = np.random.default_rng(3004)
    case = Case("top_row_r15")
    tag = 0x30C0
    _, codeword = random_codeword(2, 2, rng)
    erased_sets = []
    for count in range(1, 7):
        erased_rows = spread_rows(rng, 256, count)
        clean_rows = [row for row in (2, 99, 180, 251) if row not in erased_rows]
        erased = np.zeros((256, 256), dtype=bool)
        erased[erased_rows] = True
        desc = row_descriptor(2, 2, tag, sorted(erased_rows + clean_rows), early_term_en=1)
        case.add_block(clean_soft(codeword, rng), erased, desc)
        erased_sets.append(erased_rows)
        tag += 1

    # the six erased rows alone, with one half-iteration and with none
    for limit in (1, 0):
        case.add_block(clean_soft(codeword, rng), erased, row_descriptor(2, 2, tag, erased_rows, max_half_iters=limit))
        erased_sets.append(erased_rows)
        tag += 1

    # six rows erased by a hint list, the first of them flagged in part as well
    rows = [10, 20, 30, 40, 50, 60, 100, 200]
    flagged = np.zeros((256, 256), dtype=bool)
    flagged[10, :40] = True
    case.add_hint_list(tag, [(1, 0, 6 * 256 - 1)])
    case.add_block(clean_soft(codeword, rng), flagged, row_descriptor(2, 2, tag, rows, hint_en=1, stride=2))
    erased_sets.append(rows[:6])
    case.decode_stream()

    check_row_results(case, [(1, False)] * 7 + [(0, False), (1, False)])
    for index, (result, desc, erased_rows) in enumerate(zip(case.dec_results, case.dec_descs, erased_sets)):
        assert result.fail_row_map == sum(1 << row for row in erased_rows), hex(result.tag)
        assert result.erasure_count == 256 * len(erased_rows), hex(result.tag)

        # the released rule would count the erased rows against the columns, an overload at six
        erased = np.zeros((256, 256), dtype=bool)
        erased[erased_rows] = True
        assert model.erasure_state(erased, 2, 2)[2] == (len(erased_rows) == 6), hex(result.tag)
    assert case.dec_results[-1].hinted_count == 6 * 256 - 40
    case.hint_percent = 90
    case.irq_enable = 0x7
    case.watchdog = 200000
    return case


def case_row_r18():
    """R18: rows valid set and clear in different frames, a row-only block never a success."""
    rng = np.random.default_rng(3005)
    case = Case("top_row_r18")
    tag = 0x3100
    expected = []

    # blocks that set no DEC_FAIL come first
    add_frame_where(case, row_descriptor(2, 2, tag, spread_rows(rng, 256, 6)), 4.5, rng, True)
    expected.append((1, True))
    add_frame(case, row_descriptor(1, 1, tag + 1, [5, 6, 7, 120]), None, rng)
    expected.append((0, True))
    add_succeeding(case, dec_descriptor(0, 0, tag + 2, stride=5), 4.5, rng)
    expected.append((None, None))
    add_frame_where(case, row_descriptor(0, 0, tag + 3, list(range(0, 64, 3))), 4.0, rng, True)
    expected.append((1, True))

    # then frames whose rows do not all decode, beside ones that do
    add_frame_where(case, row_descriptor(2, 2, tag + 4, spread_rows(rng, 256, 10), p=3), 2.5, rng, False)
    expected.append((1, False))
    add_frame_where(case, row_descriptor(1, 2, tag + 5, [0, 17, 100, 255]), 5.0, rng, True)
    expected.append((1, True))
    add_failing(case, dec_descriptor(0, 0, tag + 6, max_half_iters=2, early_term_en=0, stride=7), 2.0, rng)
    expected.append((2, None))
    add_frame_where(case, row_descriptor(0, 1, tag + 7, [1, 2, 3, 4], max_half_iters=0), 2.0, rng, False)
    expected.append((0, False))
    add_frame_where(case, row_descriptor(2, 0, tag + 8, [0, 63]), 5.0, rng, True)
    expected.append((1, True))
    case.decode_stream()
    check_row_results(case, expected)
    results = case.dec_results
    assert half_iteration_limit is not None or [model.counts_failed(result) for result in results] == [
        False, False, False, False, True, False, True, True, False]
    assert all(block_flags(result, desc) & FLAG_ROW_ONLY for result, desc in zip(results, case.dec_descs)
               if result.row_only)
    case.irq_enable = 0x7
    case.watchdog = 200000
    return case


def case_row_zero_exit():
    """The zero-iteration exit of clean listed rows, and the frames that do not take it."""
    rng = np.random.default_rng(3006)
    case = Case("top_row_zero_exit")
    tag = 0x3140
    expected = []
    for row_code, col_code, row_short, col_short, rows in [
        (0, 0, 0, 0, [3, 17, 40, 63]),
        (2, 2, 0, 0, group_rows(256, 9)),
        (1, 2, 0, 0, list(range(256))),
        (2, 1, 1, 3, [0, 50, 96, 97, 100, 103]),
    ]:
        add_frame(case, short_rows(rng, row_code, col_code, row_short, col_short, tag, rows), None, rng)
        expected.append((0, True))
        tag += 1

    # early termination off, then a limit of 0 on a noisy channel
    add_frame(case, row_descriptor(2, 2, tag, [1, 2, 200], early_term_en=0), None, rng)
    expected.append((1, True))
    add_frame_where(case, row_descriptor(0, 0, tag + 1, [8, 9, 10], max_half_iters=0, early_term_en=0), 2.5, rng, False)
    expected.append((0, False))

    # a dead listed row keeps a clean frame from the exit, five erasures of zero bits do not
    desc = row_descriptor(1, 1, tag + 2, [4, 64, 65])
    erased = np.zeros((128, 128), dtype=bool)
    erased[64, 20:24] = True
    add_frame(case, desc, None, rng, erased)
    expected.append((1, False))
    desc = row_descriptor(2, 2, tag + 3, [30, 31])
    _, codeword = desc_codeword(desc, rng)
    erased = np.zeros((256, 256), dtype=bool)
    erased[31, np.flatnonzero(codeword[31] == 0)[:5]] = True
    case.add_block(clean_soft(codeword, rng), erased, desc)
    expected.append((0, True))
    case.decode_stream()
    check_row_results(case, expected)
    for result in case.dec_results:
        if result.half_iters == 0:
            assert result.enable_cycles == result.corrected_bits == 0, hex(result.tag)
    assert case.dec_results[-1].erasure_count == 5
    case.irq_enable = 0x7
    case.watchdog = 200000
    return case


def case_row_skipping():
    """Line skipping in row-only frames, then the same frames with skipping off."""
    rng = np.random.default_rng(3007)
    case = Case("top_row_skipping")
    frames = []
    maps = [(0, list(range(0, 64, 2))), (1, spread_rows(rng, 128, 8)), (2, group_rows(256, 3) + [200, 201]), (2, list(range(256)))]
    for index, (code, rows) in enumerate(maps):
        # clean rows, whose values are at least 5, are skipped and the noisy ones not
        desc = row_descriptor(code, code, 0x3180 + index, rows, early_term_en=0, skip_threshold=5, p=3 + index % 3)
        _, codeword = desc_codeword(desc, rng)
        soft = clean_soft(codeword, rng)
        noisy = noisy_soft(codeword, desc_sigma(desc, 4.0), rng)
        half = rows[::2]
        soft[half] = noisy[half]
        frames.append((soft, desc))
    for soft, desc in frames:
        case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
    for soft, desc in frames:
        case.add_block(soft, np.zeros(soft.shape, dtype=bool), dict(desc, skip_en=0, tag=desc["tag"] | 0x40))
    case.decode_stream()
    count = len(frames)
    check_row_results(case, [(1, None)] * 2 * count)
    for skipping, full in zip(case.dec_results[:count], case.dec_results[count:]):
        assert np.array_equal(skipping.decisions, full.decisions), hex(skipping.tag)
        if half_iteration_limit is None:
            assert skipping.halves[0].skipped.any() and not full.halves[0].skipped.any(), hex(skipping.tag)
            assert skipping.enable_cycles < full.enable_cycles, hex(skipping.tag)
    case.power_blocks = count
    case.irq_enable = 0x7
    case.watchdog = 200000
    return case


def case_row_mixed():
    """Row-only frames between blocks of other modes, back to back, with hints, return frames and backpressure."""
    rng = np.random.default_rng(3008)
    case = hint_case("top_row_mixed", percents=(90, 40, 80, 60), hint_percent=80, watchdog=600000)
    case.ret_ready = 60
    tag = 0x3200
    expected = []

    def rows_frame(desc, ebn0_db, records=None, erased=None):
        nonlocal tag
        if records is not None:
            case.add_hint_list(desc["tag"], records)
        add_frame(case, desc, ebn0_db, rng, erased)
        expected.append((None, None))
        tag += 1

    def block(desc, failing=False, records=None):
        nonlocal tag
        if records is not None:
            case.add_hint_list(desc["tag"], records)
        if failing:
            add_failing(case, desc, 2.5, rng)
        else:
            add_noisy(case, desc, 4.5, rng)
        expected.append((None, None))
        tag += 1

    block(hint_descriptor(2, 2, tag, 4, stride=7, offset=3), records=[(0b101, 300, 700)])
    rows_frame(row_descriptor(2, 2, tag, spread_rows(rng, 256, 5), hint_en=1, tracks_minus_one=2), 4.5,
               records=[(0b010, 0, 200), (1, 256 + 10, 256 + 30)])
    block(return_descriptor(rng, 0, 0, tag, 1, 1, max_half_iters=2, early_term_en=0), failing=True)
    rows_frame(row_descriptor(0, 0, tag, [60, 61, 63]), 4.5)
    block(dec_descriptor(1, 0, tag, stride=9, offset=40))
    rows_frame(row_descriptor(1, 1, tag, list(range(128)), hint_en=1, tracks_minus_one=7), 4.5,
               records=[(0xFF, 5, 7), (1 << 3, 1000, 1010)])
    block(return_descriptor(rng, 0, 1, tag, max_half_iters=1), failing=True)
    desc = short_rows(rng, 2, 1, 1, 1, tag, [0, 33, 119])
    erased = np.zeros(block_shape(desc), dtype=bool)
    erased[119, 3:10] = True
    rows_frame(desc, 4.5, erased=erased)
    block(dec_descriptor(2, 2, tag, stride=255, offset=9, max_half_iters=4))
    rows_frame(row_descriptor(0, 2, tag, [128]), 4.5)
    block(hint_descriptor(1, 1, tag, 2, stride=5), records=[(3, 64, 90)])
    rows_frame(row_descriptor(2, 2, tag, group_rows(256, 15), early_term_en=1), None)
    block(short_descriptor(rng, 0, 1, 3, 1, tag))
    for index, (row_code, col_code) in enumerate([(0, 0), (1, 2), (0, 1)]):
        user, _ = random_codeword(row_code, col_code, rng)
        case.add_encoder_block(user, enc_descriptor(row_code, col_code, 0x3280 + index, 2 * index + 1, index))
    case.decode_stream()
    check_row_results(case, expected)
    results = case.dec_results
    assert sum(result.row_only for result in results) == 6 and sum(result.return_frame for result in results) == 2 or (
        half_iteration_limit is not None)
    assert results[1].hinted_count and results[5].hinted_count and results[7].dead_rows.any()
    for block, records in ((1, [(0b010, 0, 200), (1, 256 + 10, 256 + 30)]), (5, [(0xFF, 5, 7), (1 << 3, 1000, 1010)])):
        expected_hints(case, block, records)
    return case


def case_row_reset():
    """Resets in the middle of a row-only frame and in the status of a frame without data beats."""
    rng = np.random.default_rng(3009)
    case = hint_case("top_row_reset", percents=(85, 70, 70, 70), hint_percent=90, watchdog=300000)
    tag = 0x3300
    add_noisy(case, dec_descriptor(0, 0, tag, stride=3), 4.5, rng)
    add_frame(case, row_descriptor(2, 2, tag + 1, spread_rows(rng, 256, 10)), 4.5, rng)
    case.add_hint_list(tag + 2, [(1, 70, 90)])
    add_frame(case, row_descriptor(1, 1, tag + 2, list(range(20, 60)), hint_en=1), 4.5, rng)
    add_noisy(case, dec_descriptor(0, 1, tag + 3, stride=5), 4.5, rng)
    for index, (row_code, col_code) in enumerate([(0, 0), (1, 0)]):
        user, _ = random_codeword(row_code, col_code, rng)
        case.add_encoder_block(user, enc_descriptor(row_code, col_code, 0x3380 + index, 3, index))

    # the rest of the cut frame is offered through the reset, so an llr beat comes in the first cycle after it
    case.mark_reset((STREAM_LLR, 2, int(rng.integers(20, 300))), tail=1)
    case.add_hint_list(tag + 4, [(1, 10, 20)])
    add_frame(case, row_descriptor(1, 1, tag + 4, [0, 1, 2], hint_en=1), 4.5, rng)
    add_noisy(case, dec_descriptor(1, 1, tag + 5, stride=7), 4.5, rng)
    add_frame(case, row_descriptor(2, 2, tag + 6, [240, 250]), 4.5, rng)
    add_frame(case, row_descriptor(0, 0, tag + 7, list(range(64))), 4.5, rng)
    user, _ = random_codeword(0, 1, rng)
    case.add_encoder_block(user, enc_descriptor(0, 1, 0x3390, 5, 1))

    # a reset in the status beats of the frame of parity rows
    case.mark_reset((STREAM_DEC_OUT, 6, 4), tail=0)
    add_frame(case, row_descriptor(2, 2, tag + 8, [9, 10]), 4.5, rng)
    add_noisy(case, dec_descriptor(0, 0, tag + 9, stride=9), 4.5, rng)
    add_frame(case, row_descriptor(0, 2, tag + 10, [1, 255]), 4.5, rng)
    user, _ = random_codeword(1, 1, rng)
    case.add_encoder_block(user, enc_descriptor(1, 1, 0x3391, 3, 2))
    case.decode_stream()
    check_row_results(case, [(None, None)] * len(case.dec_descs))
    assert not user_beats(case.dec_descs[6]) and case.dec_results[4].hinted_count
    return case


def case_row_rewrite():
    """The failing rows of a (256,239)-squared block are written again and read as a row-only frame,
    from the same codeword with fresh noise, and the rows of that frame that fail are read once more."""
    rng = np.random.default_rng(3010)
    case = Case("top_row_rewrite")
    ebn0_db = 4.4
    chain = None
    zeros = np.zeros((256, 256), dtype=bool)
    for _ in range(40):
        desc = dec_descriptor(2, 2, 0x3400, max_half_iters=4, stride=5, offset=11)
        _, codeword = desc_codeword(desc, rng)
        soft = noisy_soft(codeword, desc_sigma(desc, ebn0_db), rng)
        first = model.decode_block(model.formatter_llr(soft, zeros), zeros, desc)
        limited = half_iteration_limit is not None
        if not limited and (first.success or first.erasure_overload or not 0 < first.fail_row_count <= 48):
            continue
        chain = [(soft, desc, first)]
        for step, p in ((1, 3), (2, 4)):
            # a cap on the half-iterations can leave no failing row, and row 0 then stands in
            rewrite = dec_descriptor(2, 2, 0x3400 + step, row_only=1, row_map=chain[-1][2].fail_row_map or 1,
                                     max_half_iters=1, p=p)
            fresh = noisy_soft(codeword, desc_sigma(desc, ebn0_db), rng)
            chain.append((fresh, rewrite, model.decode_block(model.formatter_llr(fresh, zeros), zeros, rewrite)))
            if chain[-1][2].rows_valid:
                break
        if len(chain) == 3 or limited:
            break
    else:
        raise SystemExit("no (256,239)-squared block whose first rewrite leaves failing rows")
    for soft, desc, _ in chain:
        case.add_block(soft, zeros, desc)
    add_noisy(case, dec_descriptor(0, 0, 0x3410, stride=3), 4.5, rng)
    case.decode_stream()

    # each frame lists exactly the rows that the block before it reported failing
    results = case.dec_results
    if half_iteration_limit is None:
        for before, after, desc in zip(results, results[1:3], case.dec_descs[1:3]):
            assert desc["row_map"] == before.fail_row_map and after.row_only, hex(after.tag)
        assert results[1].fail_row_count and not results[0].success
    case.irq_enable = 0x7
    case.watchdog = 200000
    return case


def case_row_refused():
    """Every refused push of a row-only descriptor, then row-only blocks at the limits of the rules."""
    rng = np.random.default_rng(3011)
    case = Case("top_row_refused")
    base = row_descriptor(1, 1, 0x3500, [0, 5])
    refused = [dict(base, return_en=1), dict(base, row_code=2, col_code=2, return_en=1, row_map=1 << 255)]
    refused += [dict(base, max_half_iters=limit) for limit in (2, 5, 8, 9, 15)]
    refused += [dict(base, row_map=0), dict(base, row_map=0, return_en=1, max_half_iters=2)]
    for col_code, col_short, row in [(0, 0, 64), (1, 0, 128), (1, 0, 255), (2, 1, 248), (0, 3, 40), (2, 7, 200), (1, 5, 88)]:
        refused.append(dict(base, col_code=col_code, col_short=col_short, row_map=(1 << row) | 1))
    refused.append(dict(base, row_map=(1 << 256) - 1))
    refused += [dict(base, p=6, return_en=1), dict(base, col_short=9, max_half_iters=3), dict(base, row_code=3)]
    for index, desc in enumerate(refused):
        desc = dict(desc, tag=0x3500 + index)
        reasons = refusal(desc)
        assert reasons and model.push_refusals(desc), desc
        assert bool(reasons & REASON_ROW_ONLY) == bool(ROW_ONLY_REFUSALS & set(model.push_refusals(desc))), desc
        case.refused.append((REFUSED_DECODER, desc, reasons))

    # accepted: strides that a block with an interleave could not use, the last row, no half-iteration
    accepted = [
        dict(stride=2, offset=255),
        dict(stride=0, offset=0, col_short=1, row_map=(1 << 119) | (1 << 3)),
        dict(stride=3, col_short=1, row_map=(1 << 119) | 1, max_half_iters=0),
        dict(stride=128, row_map=(1 << 128) - 1),
        dict(row_code=2, col_code=0, col_short=4, stride=5, row_map=1 << 31),
    ]
    for index, fields in enumerate(accepted):
        desc = dict(base, tag=0x3540 + index, **fields)
        if shortening_off:
            desc.update(row_short=0, col_short=0)
        assert refusal(desc) == 0 and not model.push_refusals(desc), desc
        add_frame(case, desc, 4.5, rng)
    add_noisy(case, dec_descriptor(0, 0, 0x3550, stride=3), 4.5, rng)
    case.decode_stream()
    case.irq_enable = 0xF
    case.watchdog = 200000
    return case


def case_row_framing():
    """Framing errors of row-only frames, whose length is the number of listed rows."""
    rng = np.random.default_rng(3012)
    case = Case("top_row_framing")
    tag = 0x3600

    # early tlast in the third of five lines
    beats = framed_beats(case, 4.5, rng, row_descriptor(0, 0, tag, [1, 2, 30, 31, 60]))[: 2 * 4 + 2]
    beats[-1]["tlast"] = 1
    case.add_llr_beats(beats)

    # a start marker after two of six lines of a shortened frame with odd word counts
    case.add_llr_beats(framed_beats(case, 4.5, rng, short_rows(rng, 2, 1, 1, 1, tag + 1, [0, 8, 16, 24, 100, 119]))[: 2 * 16])

    # a frame as long as its whole block, then one without tlast
    beats = framed_beats(case, 4.5, rng, row_descriptor(1, 1, tag + 2, list(range(16))))
    beats[-1]["tlast"] = 0
    surplus = [{"tdata": int(rng.integers(0, 1 << 62)), "tuser": 0, "tlast": 0} for _ in range(128 * 8 - len(beats))]
    surplus[-1]["tlast"] = 1
    case.add_llr_beats(beats + surplus)
    beats = framed_beats(case, 4.5, rng, row_descriptor(2, 2, tag + 3, [7, 77, 177]))
    beats[-1]["tlast"] = 0
    case.add_llr_beats(beats)

    add_frame(case, row_descriptor(0, 0, tag + 4, [10, 11]), 4.5, rng)
    add_noisy(case, dec_descriptor(1, 0, tag + 5, stride=3), 4.5, rng)
    case.decode_stream()
    results = case.dec_results
    assert [result.framing_error for result in results] == [True, True, True, True, False, False]

    # the rest of a short frame is erased in its listed rows, which are then dead
    cut = (1 << 30) | (1 << 31) | (1 << 60)
    assert results[0].erasure_count == 32 + 2 * 64 and results[0].fail_row_map & cut == cut
    assert results[1].erasure_count == 4 * block_shape(case.dec_descs[1])[1]
    case.irq_enable = 0x7
    case.watchdog = 200000
    return case


# 3D blocks, n_r' x n_c' x n_d': row code and shortening, column code and
# shortening, depth code field and depth shortening
SHAPES_3D = {
    "40x40x40": (0, 3, 0, 3, 1, 3),
    "48x40x32": (0, 2, 0, 3, 1, 4),
    "32x32x64": (0, 4, 0, 4, 2, 8),
    "64x32x32": (1, 8, 0, 4, 1, 4),
}


def check_shapes_3d():
    """Each shape's name gives n_r' x n_c' x n_d', n_c' is an odd multiple of 8
    in one shape and a multiple of 16 in another, and the (128,120) code
    shortened to 64 is used for the rows and for the depth lines."""
    long_code = set()
    columns = set()
    for shape, (row_code, row_short, col_code, col_short, depth_code, depth_short) in SHAPES_3D.items():
        desc = {"row_code": row_code, "row_short": row_short, "col_code": col_code, "col_short": col_short,
                "depth_code": depth_code, "depth_short": depth_short}
        n_d, n_c, n_r = array_shape(desc)
        assert shape == f"{n_r}x{n_c}x{n_d}", shape
        assert max(row_code, col_code, DEPTH_PARENT[depth_code]) <= 1 and n_d * n_c * n_r <= MAX_POSITIONS, shape
        columns.add(n_c // SHORT_UNIT % 2)
        if row_code == 1:
            long_code.add("row")
        if DEPTH_PARENT[depth_code] == 1:
            long_code.add("depth")
        for code, short in ((row_code, row_short), (col_code, col_short), (DEPTH_PARENT[depth_code], depth_short)):
            assert code == 0 or line_length(code, short) == 64, shape
    assert columns == {0, 1} and long_code == {"row", "depth"}


def stride_3d(rng, desc):
    """An odd stride coprime with the n_d' n_c' lines of a 3D block."""
    n_d, n_c, _ = array_shape(desc)
    while True:
        stride = int(rng.integers(0, 128)) * 2 + 1
        if stride_allowed(stride, n_c) and stride_allowed(stride, n_d):
            return stride


def descriptor_3d(shape, tag, rng, **fields):
    """A decoder descriptor of one of the 3D shapes. The shapes need their
    shortening, so --no-shortening leaves them as they are."""
    row_code, row_short, col_code, col_short, depth_code, depth_short = SHAPES_3D[shape]
    desc = dict(RECOMMENDED, row_code=row_code, col_code=col_code, tag=tag, row_short=row_short,
                col_short=col_short, depth_code=depth_code, depth_short=depth_short)
    if "stride" not in fields:
        desc["stride"] = stride_3d(rng, desc)
    desc.setdefault("offset", int(rng.integers(0, 256)))
    desc.update(fields)
    if half_iteration_limit is not None:
        desc["max_half_iters"] = min(desc["max_half_iters"], half_iteration_limit)
    assert refusal(desc) == 0 and not model.push_refusals(desc), desc
    return desc


def encoder_3d(desc, tag):
    enc_desc = {name: desc[name] for name in ("row_code", "col_code", "stride", "offset", "row_short", "col_short",
                                              "depth_code", "depth_short")}
    enc_desc["tag"] = tag
    assert refusal(enc_desc, decoder=False) == 0 and not model.push_refusals(enc_desc, decoder=False), enc_desc
    return enc_desc


def add_3d(case, desc, ebn0_db, rng, erased=None, low=0, high=8, success=None, tries=12):
    """A noisy 3D block whose model decoding runs low to high half-iterations,
    and succeeds or fails as asked (either when success is None)."""
    for _ in range(tries):
        _, codeword = desc_codeword(desc, rng)
        soft = noisy_soft(codeword, desc_sigma(desc, ebn0_db), rng)
        erased_now = np.zeros(soft.shape, dtype=bool) if erased is None else erased
        result = model.decode_block(model.formatter_llr(soft, erased_now), erased_now, desc)
        if half_iteration_limit is not None or (
                low <= result.half_iters <= high and (success is None or bool(result.success) == success)):
            case.add_block(soft, erased_now, desc)
            return codeword
    raise SystemExit(f"{case.name}: no 3D block of {low} to {high} half-iterations at {ebn0_db} dB for {desc}")


def add_clean_3d(case, desc, rng, erased=None):
    _, codeword = desc_codeword(desc, rng)
    soft = clean_soft(codeword, rng)
    case.add_block(soft, np.zeros(soft.shape, dtype=bool) if erased is None else erased, desc)
    return codeword


def decoded_user(result, desc):
    """User bits of the decoded output of a block, in the order of the interface."""
    beats = model.decoded_output_beats(result)[: user_beats(desc)]
    count = int(np.prod(user_array_shape(desc)))
    return model.unpack_bits([beat["tdata"] for beat in beats], count).reshape(user_array_shape(desc))


def case_3d_shapes():
    """The four 3D shapes at p = 3 and p = 5, noisy enough for several half-iterations."""
    check_shapes_3d()
    rng = np.random.default_rng(3101)
    case = Case("top_3d_shapes")
    tag = 0x3D00
    for shape in SHAPES_3D:
        for p in (3, 5):
            desc = descriptor_3d(shape, tag, rng, p=p, reduced_p=3)
            add_3d(case, desc, 3.5, rng, low=3, high=8, success=True)
            tag += 1
    case.decode_stream()
    results = case.dec_results
    assert half_iteration_limit is not None or all(result.success and result.half_iters >= 3 for result in results)
    case.irq_enable = 0x7
    case.watchdog = 1500000
    return case


def case_3d_loop():
    """Encoder output of every 3D shape through the read channel into the decoder."""
    rng = np.random.default_rng(3102)
    case = Case("top_3d_loop")
    case.loop = 1
    for index, shape in enumerate(SHAPES_3D):
        desc = descriptor_3d(shape, 0x3D10 + index, rng, p=3 + index % 3)
        enc_desc = encoder_3d(desc, 0x3D90 + index)
        codeword = case.add_loop(desc, enc_desc, gaussian_noise(rng, desc_sigma(desc, 3.5)), rng)
        assert codeword.shape == array_shape(desc)
    finish_loop(case)
    for (soft, _, desc), result in zip(case.loop_blocks, case.dec_results):
        assert half_iteration_limit is not None or result.success, (case.name, desc["tag"])
    case.watchdog = 1500000
    return case


def case_3d_clean():
    """Clean 3D blocks leave after zero half-iterations with their data unchanged."""
    rng = np.random.default_rng(3103)
    case = Case("top_3d_clean")
    user_bits = []
    for index, shape in enumerate(SHAPES_3D):
        desc = descriptor_3d(shape, 0x3D20 + index, rng, p=3 + index % 3, skip_en=index % 2)
        user = rng.integers(0, 2, user_array_shape(desc)).astype(np.uint8)
        codeword = model.encode_block(user, desc)
        case.add_block(clean_soft(codeword, rng), np.zeros(codeword.shape, dtype=bool), desc)
        user_bits.append(user)
    case.decode_stream()
    for user, desc, result in zip(user_bits, case.dec_descs, case.dec_results):
        assert result.half_iters == 0 and result.success and result.corrected_bits == 0, desc["tag"]
        assert np.array_equal(decoded_user(result, desc), user), desc["tag"]
    case.irq_enable = 0x7
    case.watchdog = 400000
    return case


def case_3d_plane():
    """A fully erased plane, a data plane and the extension plane, decodes."""
    rng = np.random.default_rng(3104)
    case = Case("top_3d_plane")
    for index, (shape, plane) in enumerate([("40x40x40", 7), ("64x32x32", 31), ("32x32x64", 0)]):
        desc = descriptor_3d(shape, 0x3D30 + index, rng)
        erased = np.zeros(array_shape(desc), dtype=bool)
        erased[plane] = True
        add_3d(case, desc, 5.0, rng, erased=erased, success=True)
    case.decode_stream()
    assert all(not result.erasure_overload for result in case.dec_results)
    assert half_iteration_limit is not None or all(result.success for result in case.dec_results)
    case.irq_enable = 0x7
    case.watchdog = 600000
    return case


def case_3d_erasures():
    """Scattered erasures at about 2.5% decode without overload, and an erased 4 x 4 x 4 box is an overload."""
    rng = np.random.default_rng(3105)
    case = Case("top_3d_erasures")
    tag = 0x3D40
    for shape in ("40x40x40", "40x40x40", "48x40x32", "64x32x32"):
        desc = descriptor_3d(shape, tag, rng)
        erased = rng.random(array_shape(desc)) < 0.025
        assert 0.02 <= erased.mean() <= 0.03 and not overload_3d(erased, desc)[3]

        # the rule first planned counted lines with four erasures against the thresholds of 16
        if shape == "40x40x40":
            assert all((erased.sum(axis=axis) >= 4).sum() >= 16 for axis in range(3)), tag
        add_3d(case, desc, 5.0, rng, erased=erased, success=True)
        tag += 1
    for shape, corner in [("40x40x40", (3, 17, 30)), ("32x32x64", (60, 28, 0))]:
        desc = descriptor_3d(shape, tag, rng)
        erased = np.zeros(array_shape(desc), dtype=bool)
        z, r, c = corner
        erased[z : z + 4, r : r + 4, c : c + 4] = True
        assert overload_3d(erased, desc)[3]
        add_3d(case, desc, 5.0, rng, erased=erased)
        tag += 1
    case.decode_stream()
    overloads = [bool(result.erasure_overload) for result in case.dec_results]
    assert overloads == [False] * 4 + [True] * 2, overloads
    assert half_iteration_limit is not None or all(result.success for result in case.dec_results[:4])
    assert all(not result.success for result in case.dec_results[4:])
    case.irq_enable = 0x7
    case.watchdog = 800000
    return case


def failing_depth_line(rng, desc, codeword, soft, tries=4000):
    """Put three strong wrong signs on a depth line, so that no test pattern of
    the line gives a codeword of the shortened depth code on the channel
    values. Returns the depth line (r, c)."""
    n_d, n_c, n_r = codeword.shape
    rows, columns = rng.integers(0, n_c, tries), rng.integers(0, n_r, tries)
    lines = soft[:, rows, columns].T.copy()
    for index in range(tries):
        planes = rng.choice(n_d, 3, replace=False)
        lines[index, planes] = np.where(codeword[planes, rows[index], columns[index]] == 1, 40, -40)
    erased = np.zeros(lines.shape, dtype=bool)
    batch = model.decode_lines(model.formatter_llr(lines, erased), np.zeros(lines.shape, dtype=np.int64),
                               DEPTH_PARENT[desc["depth_code"]], desc["p"], shortening=desc.get("depth_short", 0))
    failing = np.flatnonzero(~batch.any_valid)
    if not failing.size:
        raise SystemExit(f"no depth line without a valid pattern for {desc}")
    index = int(failing[0])
    soft[:, rows[index], columns[index]] = lines[index]
    return int(rows[index]), int(columns[index])


def case_3d_corners():
    """A fully erased row, a depth line on which every test pattern fails, and
    saturated inputs of the wrong sign."""
    rng = np.random.default_rng(3106)
    case = Case("top_3d_corners")
    tag = 0x3D50

    # a fully erased flat row in the half-empty last row group of a plane
    desc = descriptor_3d("40x40x40", tag, rng)
    erased = np.zeros(array_shape(desc), dtype=bool)
    erased[21, 38] = True
    add_3d(case, desc, 5.0, rng, erased=erased, success=True)
    tag += 1

    # a depth line whose every pattern fails on the channel values
    for shape in ("48x40x32", "32x32x64"):
        desc = descriptor_3d(shape, tag, rng, p=3)
        _, codeword = desc_codeword(desc, rng)
        soft = noisy_soft(codeword, desc_sigma(desc, 5.0), rng)
        failing_depth_line(rng, desc, codeword, soft)
        case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
        tag += 1

    # saturated values, a few of the wrong sign on planes, rows and columns at the edges
    for shape in ("40x40x40", "64x32x32"):
        desc = descriptor_3d(shape, tag, rng)
        _, codeword = desc_codeword(desc, rng)
        n_d, n_c, n_r = codeword.shape
        soft = np.where(codeword == 1, -64, 63)
        for z, r, c in [(n_d - 1, n_c - 1, n_r - 1), (0, 0, 0), (n_d - 8, 5, n_r - 8), (9, n_c - 3, 2)]:
            soft[z, r, c] = 63 if codeword[z, r, c] else -64
        case.add_block(soft, np.zeros(soft.shape, dtype=bool), desc)
        tag += 1
    case.decode_stream()
    results = case.dec_results
    assert not results[0].erasure_overload and results[0].erasure_count == 40
    assert half_iteration_limit is not None or (results[0].success and results[3].success and results[4].success)

    # the engines meet a depth line without a valid candidate, and the wrong signs are corrected
    for result in results[1:3]:
        assert half_iteration_limit is not None or any(
            not half.codeword.all() for half in result.halves if half.dimension == "depth"), result.tag
    for result in results[3:5]:
        assert half_iteration_limit is not None or (result.half_iters > 0 and result.corrected_bits == 4), result.tag
    case.irq_enable = 0x7
    case.watchdog = 800000
    return case


def case_3d_return():
    """Return frames of failing 3D blocks, and a 3D block that succeeds with the return enabled."""
    rng = np.random.default_rng(3107)
    case = Case("top_3d_return")
    tag = 0x3D60
    for shape, limit in [("40x40x40", 1), ("48x40x32", 2), ("32x32x64", 3), ("64x32x32", 8)]:
        desc = descriptor_3d(shape, tag, rng, return_en=1, max_half_iters=limit)
        add_3d(case, desc, 1.5, rng, success=False)
        tag += 1
    desc = descriptor_3d("40x40x40", tag, rng, return_en=1)
    add_3d(case, desc, 5.0, rng, success=True)
    desc = descriptor_3d("48x40x32", tag + 1, rng, return_en=1, max_half_iters=0)
    add_3d(case, desc, 3.0, rng, success=False)
    case.decode_stream()
    frames = [bool(result.return_frame) for result in case.dec_results]
    assert half_iteration_limit is not None or frames == [True] * 4 + [False, True], frames

    # failing blocks run to their limits
    runs = [result.half_iters for result in case.dec_results]
    assert half_iteration_limit is not None or (runs[:4] == [1, 2, 3, 8] and runs[5] == 0), runs
    case.ret_ready = 60
    case.irq_enable = 0x7
    case.watchdog = 1000000
    return case


def case_3d_hint():
    """Hint lists on 3D blocks, whose line index counts the n_d' n_c' lines of the frame."""
    rng = np.random.default_rng(3108)
    case = hint_case("top_3d_hint", watchdog=900000)
    tag = 0x3D70
    settings = [
        ("40x40x40", 1, [(1, 40 * 100 + 3, 40 * 100 + 39), (1, 1599 * 40, 1599 * 40 + 39)]),
        ("64x32x32", 4, [(0x5, 64 * 10, 64 * 13 + 20), (0x8, 0, 63)]),
        ("32x32x64", 32, [(1 << 31, 0, 0xFFFF), (0x3, 32 * 40, 32 * 41)]),
    ]
    for shape, tracks, records in settings:
        desc = descriptor_3d(shape, tag, rng, hint_en=1, tracks_minus_one=tracks - 1)
        case.add_hint_list(tag, records)
        _, codeword = desc_codeword(desc, rng)
        case.add_block(noisy_soft(codeword, desc_sigma(desc, 4.5), rng), np.zeros(codeword.shape, dtype=bool), desc)
        tag += 1
    desc = descriptor_3d("48x40x32", tag, rng)
    add_3d(case, desc, 4.5, rng)
    case.decode_stream()
    hinted = [result.hinted_count for result in case.dec_results]
    assert all(count > 0 for count in hinted[:3]) and hinted[3] == 0, hinted
    assert all(not result.hint_framing and not result.hint_mismatch for result in case.dec_results)

    # hinted positions from the records alone
    for block, (shape, tracks, records) in enumerate(settings):
        desc = case.dec_descs[block]
        n_r = array_shape(desc)[-1]
        lines = line_rows(desc)
        hinted_here = np.zeros((flat_rows(desc), n_r), dtype=bool)
        for mask, first, last in records:
            for line, flat in enumerate(lines):
                track, base = line % tracks, (line // tracks) * n_r
                if mask >> track & 1:
                    along = base + np.arange(n_r)
                    hinted_here[flat] |= (along >= first) & (along <= last)
        assert case.dec_results[block].hinted_count == int(hinted_here.sum()), (block, case.dec_results[block].hinted_count)
    return case


def case_3d_maps():
    """Status maps and counts of failing 3D blocks: at the limit, after zero
    half-iterations and in an erasure overload."""
    rng = np.random.default_rng(3109)
    case = Case("top_3d_maps")
    tag = 0x3D80
    for shape, limit in [("40x40x40", 2), ("48x40x32", 4), ("64x32x32", 5), ("32x32x64", 6)]:
        desc = descriptor_3d(shape, tag, rng, max_half_iters=limit)
        add_3d(case, desc, 2.0, rng, success=False)
        tag += 1
    desc = descriptor_3d("40x40x40", tag, rng, max_half_iters=0)
    add_3d(case, desc, 3.0, rng, success=False)
    tag += 1
    boxes = []
    for shape, corner in [("48x40x32", (10, 20, 30)), ("40x40x40", (30, 0, 36))]:
        desc = descriptor_3d(shape, tag, rng)
        erased = np.zeros(array_shape(desc), dtype=bool)
        z, r, c = corner
        erased[z : z + 5, r : r + 4, c : c + 4] = True
        boxes.append(erased)
        add_3d(case, desc, 4.0, rng, erased=erased)
        tag += 1
    case.decode_stream()
    results = case.dec_results
    assert all(not result.success for result in results)
    for result in results[:5]:
        assert (result.fail_row_map or result.fail_col_map) and result.fail_plane_map, result.tag
        assert result.fail_row_count + result.fail_col_count + result.fail_depth_count > 0
    assert results[4].half_iters == 0
    assert any(result.fail_row_count > bin(result.fail_row_map).count("1") for result in results[:5])
    assert any(result.fail_col_count > bin(result.fail_col_map).count("1") for result in results[:5])
    assert all(result.fail_depth_count for result in results[:5])

    # an overload reports its dead lines, checked against the peeling rule here
    for erased, desc, result in zip(boxes, case.dec_descs[5:], results[5:]):
        dead_rows, dead_columns, dead_depth, overload = overload_3d(erased, desc)
        assert overload and result.erasure_overload
        assert (result.fail_row_count, result.fail_col_count, result.fail_depth_count) == (
            int(dead_rows.sum()), int(dead_columns.sum()), int(dead_depth.sum())), result.tag
        assert result.fail_row_map == model.bits_to_int(dead_rows.any(axis=0))
        assert result.fail_col_map == model.bits_to_int(dead_columns.any(axis=0))
        assert result.fail_plane_map == model.bits_to_int(dead_rows.any(axis=1) | dead_columns.any(axis=1))
    case.irq_enable = 0x7
    case.watchdog = 900000
    return case


def case_3d_mixed():
    """2D, shortened and 3D blocks back to back with no drain, on the decoder
    and the encoder, with backpressure on every stream."""
    rng = np.random.default_rng(3110)
    case = Case("top_3d_mixed")
    tag = 0x3DA0
    order = ["2d", "40x40x40", "short", "64x32x32", "3d_return", "2d", "32x32x64", "48x40x32", "short"]
    for index, kind in enumerate(order):
        if kind == "2d":
            desc = dec_descriptor(index % 3, (index + 1) % 3, tag, stride=3, offset=index, p=4)
            add_noisy(case, desc, 4.5, rng)
        elif kind == "short":
            desc = short_descriptor(rng, 2, 1, 7, 3, tag, p=5)
            add_noisy(case, desc, 4.5, rng)
        elif kind == "3d_return":
            desc = descriptor_3d("40x40x40", tag, rng, return_en=1, max_half_iters=3)
            add_3d(case, desc, 1.5, rng, success=False)
        else:
            desc = descriptor_3d(kind, tag, rng, p=3 + index % 3)
            add_3d(case, desc, 4.0, rng)
        tag += 1
    encoders = [dict(enc_descriptor(0, 0, 0x3DE0, 3, 4), depth_short=31), None, short_encoder(rng, 1, 2, 3, 5, 0x3DE2),
                None, enc_descriptor(2, 2, 0x3DE4, 1, 0), None]
    for index, enc_desc in enumerate(encoders):
        if enc_desc is None:
            shape = list(SHAPES_3D)[index % 4]
            enc_desc = encoder_3d(descriptor_3d(shape, 0, rng), 0x3DE0 + index)
        add_encoder(case, enc_desc, rng)
    case.decode_stream()
    assert any(result.return_frame for result in case.dec_results)

    # each change between 2D and 3D must find the block ahead still on its way
    kinds = [is_3d(desc) for desc in case.dec_descs]
    case.no_drain = {index for index in range(1, len(kinds)) if kinds[index] != kinds[index - 1]}
    assert len(case.no_drain) == 6
    case.percents = (75, 60, 75, 60)
    case.ret_ready = 55
    case.irq_enable = 0x7
    case.watchdog = 2000000
    return case


def case_3d_reset():
    """A reset inside a 3D block on the LLR input, with the rest of the block
    and an APB access offered in the first cycle after it."""
    rng = np.random.default_rng(3111)
    case = Case("top_3d_reset")
    tag = 0x3DC0
    for shape in ("40x40x40", "64x32x32"):
        add_3d(case, descriptor_3d(shape, tag, rng), 4.0, rng)
        tag += 1
    add_noisy(case, dec_descriptor(0, 0, tag, stride=5), 4.5, rng)
    tag += 1
    add_encoder(case, encoder_3d(descriptor_3d("48x40x32", 0, rng), 0x3DF0), rng)
    add_encoder(case, encoder_3d(descriptor_3d("32x32x64", 0, rng), 0x3DF1), rng)
    desc = descriptor_3d("32x32x64", tag, rng)
    add_3d(case, desc, 4.0, rng)
    tag += 1
    case.mark_reset((STREAM_LLR, 3, int(rng.integers(1000, 3000))), tail=1, apb=1)
    assert is_3d(case.dec_descs[3]) and case.resets[-1]["at"][2] < llr_block_beats(case.dec_descs[3])

    # after the reset, 3D and 2D blocks on both sides
    for shape in ("48x40x32", "40x40x40"):
        add_3d(case, descriptor_3d(shape, tag, rng, p=3), 4.0, rng)
        tag += 1
    add_noisy(case, short_descriptor(rng, 1, 0, 5, 1, tag), 4.5, rng)
    add_encoder(case, encoder_3d(descriptor_3d("64x32x32", 0, rng), 0x3DF2), rng)
    add_encoder(case, enc_descriptor(1, 1, 0x3DF3, 7, 9), rng)
    case.decode_stream()
    case.irq_enable = 0x7
    case.watchdog = 1500000
    return case


def case_3d_refused():
    """Every refusal of a 3D descriptor, on the decoder and the encoder, then
    accepted 3D blocks at the limits of the rules."""
    rng = np.random.default_rng(3112)
    case = Case("top_3d_refused")
    base = dict(RECOMMENDED, row_code=0, col_code=0, row_short=3, col_short=3, depth_code=1, depth_short=3,
                stride=1, offset=0)
    decoder = [
        # more than 65,536 positions, 56 x 40 x 32 being the smallest such shape
        dict(base, row_short=0, col_short=0, depth_short=0),
        dict(base, depth_code=2, depth_short=7),
        dict(base, depth_code=3, depth_short=16),
        dict(base, row_code=1, row_short=7, col_short=0, depth_short=4),
        dict(base, row_short=1, depth_short=4),
        # depth shortening out of range
        dict(base, depth_short=5),
        dict(base, row_short=4, col_short=4, depth_code=2, depth_short=9),
        dict(base, depth_short=31),
        # strides against n_d' n_c': even, and odd primes of n_d'/8 and of n_c'/8
        dict(base, stride=2),
        dict(base, col_short=4, stride=5),
        dict(base, row_short=4, col_short=4, depth_short=2, stride=3),
        dict(base, row_short=4, col_short=2, depth_short=4, stride=75),
        dict(base, row_short=4, col_short=4, depth_code=2, depth_short=8, stride=128),
        # row-only with a depth code
        dict(base, row_only=1, max_half_iters=1, row_map=0x3),
    ]
    rules = ["block_size"] * 5 + ["depth_short"] * 3 + ["stride"] * 5 + ["row_only_depth"]
    for index, (desc, rule) in enumerate(zip(decoder, rules)):
        desc = dict(desc, tag=0x3E00 + index)
        reasons = refusal(desc)
        assert reasons and model.push_refusals(desc) == [rule], (desc, reasons)
        case.refused.append((REFUSED_DECODER, desc, reasons))
    encoder = [
        dict(base, row_short=0, col_short=0, depth_short=0),
        dict(base, depth_code=3),
        dict(base, row_short=1, depth_short=4),
        dict(base, depth_short=6),
        dict(base, stride=4),
        dict(base, col_short=4, depth_short=2, stride=3),
        dict(base, row_short=4, col_short=2, depth_short=3, stride=15),
    ]
    rules = ["block_size"] * 3 + ["depth_short"] + ["stride"] * 3
    for index, (desc, rule) in enumerate(zip(encoder, rules)):
        desc = {name: desc[name] for name in ("row_code", "col_code", "stride", "offset", "row_short", "col_short",
                                              "depth_code", "depth_short")}
        desc["tag"] = 0x3E40 + index
        reasons = refusal(desc, decoder=False)
        assert reasons and model.push_refusals(desc, decoder=False) == [rule], (desc, reasons)
        case.refused.append((REFUSED_ENCODER, desc, reasons))
    assert min(int(np.prod(array_shape(desc))) for kind, desc, reasons in case.refused
               if model.push_refusals(desc, decoder=kind == REFUSED_DECODER) == ["block_size"]) == 56 * 40 * 32

    # accepted at the limits: the largest strides and offsets, and 65,536 positions
    accepted = [("32x32x64", dict(stride=255, offset=255)), ("64x32x32", dict(stride=253, offset=254)),
                ("40x40x40", dict(stride=1, offset=0)), ("48x40x32", dict(stride=7, offset=129))]
    for index, (shape, fields) in enumerate(accepted):
        desc = descriptor_3d(shape, 0x3E80 + index, rng, **fields)
        add_3d(case, desc, 4.5, rng)
    add_encoder(case, encoder_3d(descriptor_3d("32x32x64", 0, rng, stride=255, offset=255), 0x3EC0), rng)
    add_noisy(case, dec_descriptor(1, 1, 0x3E90, stride=3, depth_short=31), 4.5, rng)
    case.decode_stream()
    case.irq_enable = 0xF
    case.watchdog = 900000
    return case


def schedule_estimate_3d(desc):
    """Cycles of a 3D block at its half-iteration limit, as schedule_estimate
    with each half-iteration's own line length and slots."""
    shape = array_shape(desc)
    total = 0
    for half in range(desc["max_half_iters"]):
        dimension = ("row", "col", "depth")[half % 3]
        n = {"row": shape[2], "col": shape[1], "depth": shape[0]}[dimension]
        slots = dispatch_3d(shape, dimension)[2]
        slot = max(n // model.LANES, 1 << desc["p"])
        latency = 1 + 3 * (slot + model.ENGINE_STAGE_TAIL) + 4
        total += (slots - 1) * slot + n // model.LANES + 5 + latency
    return total


def case_3d_rate():
    """Cycles per block of the 3D shapes at eight half-iterations, streams not limiting."""
    rng = np.random.default_rng(3113)
    case = Case("top_3d_rate")
    blocks = 3
    tag = 0x3F00
    for shape in SHAPES_3D:
        for p in (3, 5):
            first = len(case.dec_descs)
            for _ in range(blocks):
                fields = dict(p=p, reduced_p=3, early_term_en=0, skip_en=0, reduce_en=0, max_half_iters=8)
                desc = descriptor_3d(shape, tag, rng, **fields)
                _, codeword = desc_codeword(desc, rng)
                case.add_block(noisy_soft(codeword, desc_sigma(desc, 3.0), rng), np.zeros(codeword.shape, dtype=bool),
                               desc)
                tag += 1
            bits = int(np.prod(user_array_shape(desc)))
            case.rate_groups.append((first + 1, blocks - 1, bits | schedule_estimate_3d(desc) << 32))
    case.decode_stream()
    assert half_iteration_limit is not None or all(result.half_iters == 8 for result in case.dec_results)
    case.percents = (100, 100, 90, 90)
    case.watchdog = 300000 + 60000 * len(case.dec_descs)
    return case


def missing_positions(beats, desc):
    """Positions of a block that its beats up to an early end do not bring,
    counted from the line layout alone."""
    n_r = array_shape(desc)[-1]
    per_line = line_in_beats(desc)
    lines, partial = divmod(len(beats), per_line)
    brought = lines * n_r + min(partial * model.IN_LANES, n_r)
    return int(np.prod(array_shape(desc))) - brought


def case_3d_framing():
    """Short, cut, long and unended 3D blocks, each followed by a block without a framing case."""
    rng = np.random.default_rng(3114)
    case = Case("top_3d_framing")
    tag = 0x4000

    def stray(count):
        return [{"tdata": int(rng.integers(0, 1 << 62)) << 64, "tuser": 0, "tlast": 0} for _ in range(count)]

    # early tlast in the middle of a line, twenty lines before the end
    desc = descriptor_3d("40x40x40", tag, rng)
    beats = framed_beats(case, 4.0, rng, desc)
    short = beats[: len(beats) - 20 * line_in_beats(desc) - 2]
    short[-1]["tlast"] = 1
    case.add_llr_beats(short)
    missing = [missing_positions(short, desc)]
    add_noisy(case, dec_descriptor(0, 0, tag + 1, stride=5, offset=7), 4.5, rng)

    # start marker in the middle of a line, half way through the block
    desc = descriptor_3d("48x40x32", tag + 2, rng)
    beats = framed_beats(case, 4.0, rng, desc)
    cut = beats[: len(beats) // 2 + 1]
    case.add_llr_beats(cut)
    missing.append(missing_positions(cut, desc))
    add_3d(case, descriptor_3d("64x32x32", tag + 3, rng), 4.0, rng, success=True)

    # long block, surplus beats end with tlast, then stray beats
    desc = descriptor_3d("32x32x64", tag + 4, rng)
    beats = framed_beats(case, 4.0, rng, desc)
    beats[-1]["tlast"] = 0
    surplus = stray(12)
    surplus[-1]["tlast"] = 1
    case.add_llr_beats(beats + surplus + stray(3))
    add_noisy(case, short_descriptor(rng, 1, 2, 3, 5, tag + 5, p=4), 4.5, rng)

    # missing tlast, right before the next start marker
    desc = descriptor_3d("40x40x40", tag + 6, rng)
    beats = framed_beats(case, 4.0, rng, desc)
    beats[-1]["tlast"] = 0
    case.add_llr_beats(beats)
    add_3d(case, descriptor_3d("48x40x32", tag + 7, rng), 4.0, rng, success=True)

    # early tlast after one line and one beat, an erasure overload
    desc = descriptor_3d("64x32x32", tag + 8, rng)
    short = framed_beats(case, 4.0, rng, desc)[: line_in_beats(desc) + 1]
    short[-1]["tlast"] = 1
    case.add_llr_beats(short)
    missing.append(missing_positions(short, desc))
    add_noisy(case, dec_descriptor(1, 1, tag + 9, stride=3, offset=11), 4.5, rng)
    case.decode_stream()

    results = case.dec_results
    assert [result.framing_error for result in results] == [True, False] * 5
    framed = [case.block_framing[index] for index in range(0, 10, 2)]
    assert framed == [FLAG_EARLY_TLAST, FLAG_CUT_BY_TUSER, FLAG_LONG, FLAG_MISSING_TLAST, FLAG_EARLY_TLAST], framed

    # the positions that a short block lacks enter as erasures, and the surplus of a long one as nothing
    assert [results[index].erasure_count for index in (0, 2, 8)] == missing, missing
    assert results[4].erasure_count == 0 and results[6].erasure_count == 0
    assert results[8].erasure_overload and not results[0].erasure_overload
    case.irq_enable = 0x7
    case.watchdog = 1200000
    return case


def load_hold(erased, desc):
    """Cycles of s_llr_tready low for the load checks of a block, with the
    dead row pass when enough lines are stuck."""
    d_r = model.row_code_of(desc).d
    if is_3d(desc):
        state = model.erasure_state_3d(erased, model.row_code_of(desc), model.col_code_of(desc),
                                       model.depth_code_of(desc))
        stuck = state.stuck_cols.sum() >= d_r and state.stuck_depth.sum() >= d_r
    else:
        stuck = model.erasure_state(erased, model.row_code_of(desc), model.col_code_of(desc))[1].sum() >= d_r
    return flat_rows(desc) + 11 if stuck else 6


LLR_HOLD_FIELDS = (("timed", 1), ("cycles", 31))


class InputHoldCase(Case):
    """A case whose llr_hold.hex gives the cycles of s_llr_tready low after the
    beat that ends each decoder block, 0 for a block that is not timed. The
    hold of a block with a framing case must be timed, while that of any
    other block may wait for a descriptor or a buffer."""

    def __init__(self, name):
        super().__init__(name)
        self.llr_holds = []
        self.llr_timed = set()

    def input_holds(self):
        """A short block is completed at one beat per cycle before its load
        hold. A block cut by a start marker ends at the marker, and the held
        marker then takes one more cycle for its descriptor. When the marker
        also carries tlast, its own block is completed and held at once, so
        the cut block's row covers both and the one-beat block has none. The
        last block has no row, because the input stays closed once the queue
        is empty."""
        assert not self.resets, self.name
        beats = [{"tdata": data, "tuser": kind & KIND_USER, "tlast": (kind >> 1) & 1} for kind, data in self.llr]
        blocks = model.split_blocks(beats)
        own = []
        for block, desc in zip(blocks, self.dec_descs):
            expected = llr_block_beats(desc)
            ends = [i for i, beat in enumerate(block[:expected]) if beat["tlast"]]
            taken = ends[0] + 1 if ends else min(len(block), expected)
            erased = model.llr_block_from_beats(block, desc)[1]
            own.append((expected - taken + load_hold(erased, desc), not ends and taken < expected))
            if taken < expected:
                self.llr_timed.add(len(own) - 1)
        self.llr_holds = [0 if row_only(desc) else cycles for desc, (cycles, _) in zip(self.dec_descs, own)]
        for index, (cycles, cut) in enumerate(own):
            if not cut:
                continue
            self.llr_holds[index] += 1
            if blocks[index + 1][0]["tlast"]:
                self.llr_holds[index] += own[index + 1][0]
                self.llr_holds[index + 1] = 0
        if self.llr_holds:
            self.llr_holds[-1] = 0
        return self.llr_holds

    def write(self, folder):
        super().write(folder)
        rows = [pack(LLR_HOLD_FIELDS, {"cycles": cycles, "timed": int(index in self.llr_timed and cycles != 0)})
                for index, cycles in enumerate(self.llr_holds)]
        model.write_memh(os.path.join(folder, "llr_hold.hex"), rows or [0], record_bits(LLR_HOLD_FIELDS),
                         f"generated by dv/tb/write_vectors.py for {self.name}")


def case_3d_framing_edges():
    """Stray beats ahead of 3D blocks, a held start marker with tlast, and the
    input hold after short 3D blocks. Every block decodes in a few
    half-iterations at p = 3, so that a buffer is free at the end of each
    block with a framing case."""
    rng = np.random.default_rng(3117)
    case = InputHoldCase("top_3d_framing_edges")
    tag = 0x40A0

    def quick_3d(shape, tag, max_half_iters=4):
        return descriptor_3d(shape, tag, rng, p=3, max_half_iters=max_half_iters)

    def stray(count, ends=()):
        return [{"tdata": int(rng.integers(0, 1 << 63)) << 64 | int(rng.integers(0, 1 << 63)), "tuser": 0,
                 "tlast": int(index in ends)} for index in range(count)]

    # stray beats ahead of the first block, offered before any descriptor is queued
    case.add_llr_beats(stray(7, ends=(2, 6)))
    add_3d(case, quick_3d("40x40x40", tag), 6.0, rng, low=1, high=4, success=True)

    # stray beats between a 2D block and a 3D block
    add_noisy(case, dec_descriptor(0, 0, tag + 1, stride=5, offset=9), 4.5, rng)
    case.add_llr_beats(stray(5, ends=(0, 3)))
    add_3d(case, quick_3d("64x32x32", tag + 2), 6.0, rng, low=1, high=4, success=True)

    # early tlast three lines and one beat before the end, without the pass, then stray beats
    desc = quick_3d("48x40x32", tag + 3)
    short = framed_beats(case, 4.5, rng, desc)[: llr_block_beats(desc) - 3 * line_in_beats(desc) - 1]
    short[-1]["tlast"] = 1
    case.add_llr_beats(short + stray(4, ends=(1,)))
    add_3d(case, quick_3d("40x40x40", tag + 4), 6.0, rng, low=1, high=4, success=True)

    # early tlast at three fifths of the block, with the pass
    desc = quick_3d("32x32x64", tag + 5, max_half_iters=2)
    short = framed_beats(case, 4.5, rng, desc)[: llr_block_beats(desc) * 3 // 5]
    short[-1]["tlast"] = 1
    case.add_llr_beats(short)

    # a 2D block cut by the held start marker of a 3D block
    case.add_llr_beats(framed_beats(case, 4.5, rng, dec_descriptor(0, 0, tag + 6, stride=3, offset=1, max_half_iters=2))[:100])
    add_3d(case, quick_3d("64x32x32", tag + 7), 6.0, rng, low=1, high=4, success=True)

    # a 3D block cut by a held start marker that carries tlast, a block of one beat
    case.add_llr_beats(framed_beats(case, 4.5, rng, quick_3d("48x40x32", tag + 8, max_half_iters=2))[:1900])
    beat = framed_beats(case, 4.5, rng, quick_3d("40x40x40", tag + 9, max_half_iters=2))[0]
    beat["tlast"] = 1
    case.add_llr_beats([beat])
    add_3d(case, quick_3d("32x32x64", tag + 10), 6.0, rng, low=1, high=4, success=True)
    add_noisy(case, dec_descriptor(1, 1, tag + 11, stride=7, offset=3), 4.5, rng)
    case.decode_stream()
    holds = case.input_holds()

    results = case.dec_results
    framing = [result.framing_error for result in results]
    assert framing == [False] * 3 + [True, False, True, True, False, True, True, False, False], framing
    flags = [case.block_framing[index] & (FLAG_EARLY_TLAST | FLAG_CUT_BY_TUSER | FLAG_STRAY_BEFORE)
             for index in range(len(results))]
    assert flags == [FLAG_STRAY_BEFORE, 0, 0, FLAG_EARLY_TLAST, 0, FLAG_EARLY_TLAST, FLAG_CUT_BY_TUSER, 0,
                     FLAG_CUT_BY_TUSER, FLAG_EARLY_TLAST, 0, 0], flags

    # stray beats bring no erasure, and the one-beat block is erased past its first beat
    assert all(results[index].erasure_count == 0 for index in (0, 1, 2, 4, 7, 10, 11))
    one_beat = case.dec_descs[9]
    assert results[9].erasure_count == int(np.prod(array_shape(one_beat))) - model.IN_LANES
    assert results[9].erasure_overload

    # the short blocks' holds, without and with the pass
    descs = case.dec_descs
    assert holds[3] == 3 * line_in_beats(descs[3]) + 1 + 6, holds[3]
    beats = llr_block_beats(descs[5])
    assert holds[5] == beats - beats * 3 // 5 + flat_rows(descs[5]) + 11, holds[5]
    assert holds[6] == llr_block_beats(descs[6]) - 100 + 64 + 11 + 1, holds[6]
    cut = llr_block_beats(descs[8]) - 1900 + flat_rows(descs[8]) + 11
    assert holds[8] == cut + 1 + llr_block_beats(one_beat) - 1 + flat_rows(one_beat) + 11 and holds[9] == 0, holds
    case.percents = (85, 90, 70, 70)
    case.irq_enable = 0x7
    case.watchdog = 400000
    return case


def case_3d_return_depth():
    """Return frames of failing 3D blocks whose last two half-iterations are
    a depth and a row half-iteration, at limits of 4 and 7."""
    rng = np.random.default_rng(3115)
    case = Case("top_3d_return_depth")
    tag = 0x4040
    limits = [("40x40x40", 4), ("64x32x32", 4), ("48x40x32", 7), ("32x32x64", 7)]
    for shape, limit in limits:
        desc = descriptor_3d(shape, tag, rng, return_en=1, max_half_iters=limit)
        add_3d(case, desc, 1.5, rng, success=False)
        tag += 1
    case.decode_stream()
    if half_iteration_limit is None:
        for (_, limit), result, desc in zip(limits, case.dec_results, case.dec_descs):
            assert result.return_frame and result.half_iters == limit, (desc["tag"], result.half_iters)
            halves = result.halves
            assert [half.dimension for half in halves[-2:]] == ["depth", "row"], desc["tag"]

            # the frame holds the depth and the row extrinsics, and no other pair gives the same values
            expected = np.clip(halves[-1].extrinsics + halves[-2].extrinsics, -model.LLR_MAX, model.LLR_MAX)
            assert np.array_equal(result.return_values, expected), desc["tag"]
            assert model.return_beats(result, desc) == llr_beats(expected, np.zeros(expected.shape, dtype=bool), desc)
            for first, second in ((-1, -3), (-2, -3)):
                other = np.clip(halves[first].extrinsics + halves[second].extrinsics, -model.LLR_MAX, model.LLR_MAX)
                assert not np.array_equal(other, expected), desc["tag"]
    case.ret_ready = 60
    case.irq_enable = 0x7
    case.watchdog = 1000000
    return case


ENC_FLAGS_FIELDS = (("reserved_31", 30), ("reset_cut", 1), ("no_drain", 1))


class EncoderOrderCase(Case):
    """A case whose enc_flags.hex marks the encoder blocks that must take
    their first input beat before the edge of the last output beat of the
    block ahead, and those that a reset must find part way through their
    input or output."""

    def __init__(self, name):
        super().__init__(name)
        self.enc_no_drain = set()
        self.enc_reset_cut = set()

    def write(self, folder):
        super().write(folder)
        rows = [pack(ENC_FLAGS_FIELDS, {"no_drain": index in self.enc_no_drain,
                                        "reset_cut": index in self.enc_reset_cut})
                for index in range(len(self.enc_descs))]
        model.write_memh(os.path.join(folder, "enc_flags.hex"), rows or [0], record_bits(ENC_FLAGS_FIELDS),
                         f"generated by dv/tb/write_vectors.py for {self.name}")


def case_3d_encoder_mixed():
    """2D and 3D encoder blocks back to back, each change of kind starting
    before the block ahead has left, under backpressure."""
    rng = np.random.default_rng(3116)
    case = EncoderOrderCase("top_3d_encoder_mixed")
    tag = 0x4080
    order = ["40x40x40", (2, 2), "64x32x32", "32x32x64", (1, 1), "48x40x32", (2, 1, 5, 3), "40x40x40", (1, 2)]
    for index, kind in enumerate(order):
        if isinstance(kind, str):
            enc_desc = encoder_3d(descriptor_3d(kind, 0, rng), tag + index)
        elif len(kind) == 4:
            enc_desc = short_encoder(rng, *kind, tag + index)
        else:
            enc_desc = enc_descriptor(*kind, tag + index, 2 * int(rng.integers(0, 128)) + 1, int(rng.integers(0, 256)))
        if index == 4:
            enc_desc["depth_short"] = 31
        add_encoder(case, enc_desc, rng)
    kinds = [is_3d(desc) for desc in case.enc_descs]
    case.enc_no_drain = {index for index in range(1, len(kinds)) if kinds[index] != kinds[index - 1]}
    assert len(case.enc_no_drain) == 7

    # one decoder block keeps the decoded side busy meanwhile
    desc = dec_descriptor(0, 0, tag + 0x20, stride=7, offset=2)
    _, codeword = random_codeword(0, 0, rng)
    case.add_block(clean_soft(codeword, rng), np.zeros(codeword.shape, dtype=bool), desc)
    case.decode_stream()
    case.percents = (80, 70, 80, 60)
    case.irq_enable = 0x4
    case.watchdog = 600000
    return case


def case_3d_encoder_reset():
    """A reset inside the input of a 3D encoder block and one inside the output
    of another, with decoder blocks on both sides, then 2D and 3D encoder
    blocks that must leave exactly as the model has them."""
    rng = np.random.default_rng(3117)
    case = EncoderOrderCase("top_3d_encoder_reset")
    tag = 0x40C0
    enc_tag = 0x40E0

    # reset inside the input of a 3D block
    add_noisy(case, dec_descriptor(0, 0, tag, stride=3, offset=1), 4.5, rng)
    add_3d(case, descriptor_3d("48x40x32", tag + 1, rng, p=3), 4.0, rng)
    add_encoder(case, enc_descriptor(1, 0, enc_tag, 5, 2), rng)
    add_encoder(case, encoder_3d(descriptor_3d("40x40x40", 0, rng), enc_tag + 1), rng)
    cut = len(case.enc_descs) - 1
    beats = user_beats(case.enc_descs[cut])
    case.mark_reset((STREAM_ENC_IN, cut, int(rng.integers(beats // 4, 3 * beats // 4))), tail=1)
    case.enc_reset_cut.add(cut)

    # Reset inside the output of a 3D block. The row pass of the 3D block
    # behind it takes about 2,500 cycles, so an early cut also finds that
    # block part way through its input.
    add_noisy(case, short_descriptor(rng, 1, 0, 5, 1, tag + 2), 4.5, rng)
    add_noisy(case, dec_descriptor(0, 1, tag + 3, stride=7, offset=4), 4.5, rng)
    add_encoder(case, short_encoder(rng, 0, 1, 1, 3, enc_tag + 2), rng)
    add_encoder(case, encoder_3d(descriptor_3d("32x32x64", 0, rng), enc_tag + 3), rng)
    add_encoder(case, encoder_3d(descriptor_3d("64x32x32", 0, rng), enc_tag + 4), rng)
    cut = len(case.enc_descs) - 2
    case.mark_reset((STREAM_ENC_OUT, cut, int(rng.integers(48, 144))), tail=1, apb=1)
    case.enc_reset_cut.update((cut, cut + 1))
    assert all(is_3d(case.enc_descs[block]) for block in case.enc_reset_cut)

    # after the resets, every change between 2D and 3D without a drain
    first = len(case.enc_descs)
    order = [(1, 1), "64x32x32", (1, 2, 3, 5), "40x40x40", (0, 0)]
    for index, kind in enumerate(order):
        if isinstance(kind, str):
            enc_desc = encoder_3d(descriptor_3d(kind, 0, rng), enc_tag + 8 + index)
        elif len(kind) == 4:
            enc_desc = short_encoder(rng, *kind, enc_tag + 8 + index)
        else:
            enc_desc = enc_descriptor(*kind, enc_tag + 8 + index, 2 * int(rng.integers(0, 32)) + 1,
                                      int(rng.integers(0, 256)))
        add_encoder(case, enc_desc, rng)
    kinds = [is_3d(desc) for desc in case.enc_descs]
    case.enc_no_drain = {index for index in range(first + 1, len(kinds)) if kinds[index] != kinds[index - 1]}
    assert len(case.enc_no_drain) == 4
    add_noisy(case, dec_descriptor(1, 1, tag + 4, stride=9, offset=3, p=4), 4.5, rng)
    add_3d(case, descriptor_3d("32x32x64", tag + 5, rng, p=3), 4.0, rng)
    add_noisy(case, short_descriptor(rng, 0, 0, 1, 1, tag + 6), 4.5, rng)
    case.decode_stream()
    case.percents = (80, 60, 75, 60)
    case.irq_enable = 0x7
    case.watchdog = 600000
    return case


def case_start_state(index):
    """One noisy (64,57)-squared block, run at a start seed of its own."""
    rng = np.random.default_rng(3100 + index)
    case = Case(f"top_start_state_{index}")
    desc = dec_descriptor(0, 0, 0x3100 + index)
    soft, erased = find_noisy(0, 0, desc, 3.0, rng, 2, 6)
    case.add_block(soft, erased, desc)
    case.decode_stream()
    assert half_iteration_limit is not None or case.dec_results[0].success
    case.watchdog = 20000
    return case


CASES = {
    "top_smoke": case_smoke,
    "top_modes": case_modes,
    "top_erasures": case_erasures,
    "top_framing": case_framing,
    "top_reset": lambda: reset_case("top_reset", 505, 0x0500, (STREAM_DEC_OUT, 1, 25), tail=0),
    "top_reset_input": lambda: reset_case("top_reset_input", 515, 0x0520, (STREAM_LLR, 2, 100)),
    "top_reset_encoder": lambda: reset_case(
        "top_reset_encoder", 525, 0x0540, (STREAM_ENC_OUT, 1, 30), pre_encoder=3, post_encoder=4
    ),
    "top_reset_encoder_input": lambda: reset_case(
        "top_reset_encoder_input", 535, 0x0560, (STREAM_ENC_IN, 2, 20), pre_encoder=4, post_encoder=4
    ),
    "top_apb": case_apb,
    "top_power": lambda: case_power(200),
    "top_power_reduction": case_power_reduction,
    "top_throughput": lambda: case_throughput("top_throughput", 606, 0x0600, 6, (90, 90, 90, 90)),
    "top_throughput_heavy": lambda: case_throughput("top_throughput_heavy", 616, 0x0610, 6, (70, 30, 70, 70)),
    "top_erasure_marking": case_erasure_marking,
    "top_erasure_staggered": case_erasure_staggered,
    "top_loop": case_loop,
    "top_extension": case_extension,
    "top_encoder_framing": case_encoder_framing,
    "top_stats": case_stats,
    "top_short_codes": case_short_codes,
    "top_short_r10": case_short_r10,
    "top_short_loop": case_short_loop,
    "top_short_mixed": case_short_mixed,
    "top_short_refused": case_short_refused,
    "top_short_corners": case_short_corners,
    "top_short_rate": case_short_rate,
    "top_short_encoder": case_short_encoder,
    "top_return_r9": case_return_r9,
    "top_return_success": case_return_success,
    "top_return_short": case_return_short,
    "top_return_backpressure": case_return_backpressure,
    "top_return_reset": case_return_reset,
    "top_return_loop": case_return_loop,
    "top_return_throughput": case_return_throughput,
    "top_return_dec_held": case_return_dec_held,
    "top_hint_positions": case_hint_positions,
    "top_hint_large": case_hint_large,
    "top_hint_short": case_hint_short,
    "top_hint_flagged": case_hint_flagged,
    "top_hint_overload": case_hint_overload,
    "top_hint_mismatch": case_hint_mismatch,
    "top_hint_r13_mid": lambda: hint_reset_case("top_hint_r13_mid", 2816, 0x2900, cut=True),
    "top_hint_r13_between": lambda: hint_reset_case("top_hint_r13_between", 2817, 0x2940, cut=False),
    "top_hint_r14_no_tlast": case_hint_no_tlast,
    "top_hint_r14_cut": case_hint_cut,
    "top_hint_r14_early_tlast": case_hint_early_tlast,
    "top_hint_r14_count": case_hint_count,
    "top_hint_r17": case_hint_r17,
    "top_hint_back_to_back": case_hint_back_to_back,
    "top_hint_servo_hold": case_hint_servo_hold,
    "top_hint_reset_first_cycle": case_hint_reset_first_cycle,
    "top_hint_throughput": case_hint_throughput,
    "top_row_maps": case_row_maps,
    "top_row_short": case_row_short,
    "top_row_parity": case_row_parity,
    "top_row_r15": case_row_r15,
    "top_row_r18": case_row_r18,
    "top_row_zero_exit": case_row_zero_exit,
    "top_row_skipping": case_row_skipping,
    "top_row_mixed": case_row_mixed,
    "top_row_reset": case_row_reset,
    "top_row_rewrite": case_row_rewrite,
    "top_row_refused": case_row_refused,
    "top_row_framing": case_row_framing,
    "top_3d_shapes": case_3d_shapes,
    "top_3d_loop": case_3d_loop,
    "top_3d_clean": case_3d_clean,
    "top_3d_plane": case_3d_plane,
    "top_3d_erasures": case_3d_erasures,
    "top_3d_corners": case_3d_corners,
    "top_3d_return": case_3d_return,
    "top_3d_hint": case_3d_hint,
    "top_3d_maps": case_3d_maps,
    "top_3d_mixed": case_3d_mixed,
    "top_3d_reset": case_3d_reset,
    "top_3d_refused": case_3d_refused,
    "top_3d_rate": case_3d_rate,
    "top_3d_framing": case_3d_framing,
    "top_3d_framing_edges": case_3d_framing_edges,
    "top_3d_return_depth": case_3d_return_depth,
    "top_3d_encoder_mixed": case_3d_encoder_mixed,
    "top_3d_encoder_reset": case_3d_encoder_reset,
    "top_start_state_1": lambda: case_start_state(1),
    "top_start_state_2": lambda: case_start_state(2),
    "top_start_state_3": lambda: case_start_state(3),
    "top_start_state_4": lambda: case_start_state(4),
    "top_start_state_5": lambda: case_start_state(5),
    "top_start_state_6": lambda: case_start_state(6),
    "top_start_state_7": lambda: case_start_state(7),
    "top_start_state_8": lambda: case_start_state(8),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="output folder, one subfolder per test")
    parser.add_argument("--case", action="append", choices=sorted(CASES), help="write only these tests")
    parser.add_argument("--max-half-iters", type=int, help="cap every decoder descriptor")
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1), help="decoding processes")
    parser.add_argument("--no-shortening", action="store_true", help="write every accepted descriptor unshortened")
    args = parser.parse_args()
    global half_iteration_limit, workers, shortening_off
    half_iteration_limit = args.max_half_iters
    shortening_off = args.no_shortening
    workers = max(1, args.jobs)
    for name in args.case or CASES:
        CASES[name]().write(os.path.join(args.folder, name))


if __name__ == "__main__":
    main()

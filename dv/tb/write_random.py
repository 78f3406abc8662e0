#!/usr/bin/env python3
"""Write the vectors of the random top-level tests and of the encoder stall test from the reference model."""

import argparse
import concurrent.futures
import os
import sys

# numpy gets one OpenBLAS thread, because a thread per core, the default,
# spins after import for up to a second of processor time in all
os.environ["OPENBLAS_NUM_THREADS"] = "1"

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import write_vectors as vectors  # noqa: E402

model = vectors.model
NONE = vectors.NONE
QUEUE_DEPTH = 4

# stress.hex words, mirrored in the testbench
STRESS_WORDS = (
    "percent_period",
    "llr_valid_low",
    "dec_ready_low",
    "enc_valid_low",
    "enc_ready_low",
    "llr_valid_high",
    "dec_ready_high",
    "enc_valid_high",
    "enc_ready_high",
    "full_pushes",
    "read_period",
    "queue_checks",
    "ret_ready_low",
    "ret_ready_high",
    "hint_valid_low",
    "hint_valid_high",
)

# registered tests: name, seed and simulated cycle budget. Seed 6 draws no reset.
CI_TESTS = [(f"top_random_{seed}", seed) for seed in (1, 2, 3, 4, 5, 7, 8, 9)]
CI_BUDGET = 300000
REGRESSION_BUDGET = 300000
SEED_BASE = 0x5EED0000

EBN0_CHOICES = (None, 7.0, 5.5, 4.5, 4.0, 3.5, 3.0, 2.0, 1.0)
EBN0_WEIGHTS = (0.15, 0.1, 0.15, 0.2, 0.15, 0.1, 0.07, 0.05, 0.03)
HALF_ITER_WEIGHTS = np.array([1, 1, 1, 1, 1, 2, 2, 2, 5]) / 16
STRIDE_CHOICES = (1, 3, 5, 255)
# share of blocks with shortened codes, which take the place of unshortened ones within the cycle budget
SHORT_PROBABILITY = 0.3
EARLY = 1 << vectors.field_low(vectors.ENC_PUSH_FIELDS, "early")

# LLR framing cases and resets come from a generator of their own, so that a seed keeps its blocks
EVENT_STREAM = 1
FRAMING_PROBABILITY = 0.08
FRAMING_CASES = ("early tlast", "late tlast", "missing tlast", "start marker")
RESET_PROBABILITY = 0.05
SECTION_BLOCKS = 2
STRAY_PROBABILITY = 0.15

# The return enable comes from a third generator, so that a seed keeps its blocks and events.
RETURN_STREAM = 2
RETURN_PROBABILITY = 0.33

# Hints come from a fourth generator, for the same reason. A block with hints
# takes a list that may have a framing case, stray beats before its header, or
# no list at all, and a reset may fall on the hint stream instead of its drawn
# trigger.
HINT_STREAM = 3
HINT_PROBABILITY = 0.33
HINT_EVENT_PROBABILITY = 0.25
HINT_EVENTS = ("count", "early tlast", "missing tlast", "cut", "stray", "no list")
HINT_RESET_PROBABILITY = 0.35

# Row-only frames come from a fifth generator and start at seed 5, so that
# seeds 1 to 4 keep every block. The first block of a seed is never row-only,
# because the testbench draws its invalid pushes from it.
ROW_STREAM = 4
ROW_FIRST_SEED = 5
ROW_PROBABILITY = 0.15
ROW_MAPS = ("one", "spread", "group", "scattered", "parity", "every")
ROW_MAP_WEIGHTS = (0.15, 0.25, 0.15, 0.25, 0.1, 0.1)

# 3D blocks come from a sixth generator and start at seed 8, so that seeds 1
# to 7 keep every block. A 3D block takes the place of a drawn block that is
# neither the first nor row-only, with a shape of (64,57) shortened by 0 to 4
# units or (128,120) shortened by 8 in each dimension and at most 65,536
# positions, and its own channel and erasures.
THIRD_STREAM = 5
THIRD_FIRST_SEED = 8
THIRD_PROBABILITY = 0.12
THIRD_DIMENSIONS = ((0, 0), (0, 1), (0, 2), (0, 3), (0, 4), (1, 8))
THIRD_ERASURES = ("none", "scattered", "plane", "box")
THIRD_ERASURE_WEIGHTS = (0.5, 0.25, 0.15, 0.1)

# 3D encoder blocks come from a seventh generator and start at seed 9, so that
# seeds 1 to 8 keep every block. A 3D encoder block takes the place of a drawn
# encoder block other than the first, with a shape drawn as for the decoder and
# its own user data.
ENCODER_THIRD_STREAM = 6
ENCODER_THIRD_FIRST_SEED = 9
ENCODER_THIRD_PROBABILITY = 0.4


def estimate_cycles(desc, rates):
    """Rough simulated cycles of one decoder block, for sizing a test."""
    n_c, n_r = vectors.block_shape(desc)
    load = vectors.llr_block_beats(desc) * 100 // max(rates[0], 1)
    if vectors.is_3d(desc):
        unload = (vectors.user_beats(desc) + 12) * 100 // max(rates[1], 1)
        return max(load, vectors.schedule_estimate_3d(desc), unload) + 200
    decode = 0
    if vectors.row_only(desc):
        n_c = model.NUM_ENGINES * len(model.dispatched_groups(vectors.listed_mask(desc)))
    for half in range(desc["max_half_iters"]):
        n, lines = (n_r, n_c) if half % 2 == 0 else (n_c, n_r)
        slot = max(n // model.LANES, 1 << desc["p"])
        decode += -(-lines // model.NUM_ENGINES) * slot + 3 * (slot + 16)
    unload = (vectors.user_beats(desc) + 11) * 100 // max(rates[1], 1)
    return max(load, decode, unload) + 200


def random_tables(rng):
    if rng.random() < 0.4:
        return {}
    return {
        "alpha_table": [int(value) for value in rng.integers(0, 16, 8)],
        "beta_table": [int(value) for value in rng.integers(0, 16, 8)],
    }


def random_shortening(rng, row_code, col_code):
    """Shortening of both dimensions on a share of blocks, at least one of them shortened."""
    if rng.random() >= SHORT_PROBABILITY:
        return {"row_short": 0, "col_short": 0}
    row_short = int(rng.integers(0, vectors.short_max(row_code) + 1))
    col_short = int(rng.integers(0 if row_short else 1, vectors.short_max(col_code) + 1))
    if vectors.shortening_off:
        return {"row_short": 0, "col_short": 0}
    return {"row_short": row_short, "col_short": col_short}


def mode_name(desc):
    name = f"{desc['row_code']}{desc['col_code']}"
    if vectors.shortened(desc):
        name += f"/{desc['row_short']}.{desc['col_short']}"
    return name


def allowed_stride(rng, stride, n_c):
    """The drawn stride, or an odd one drawn again until it is coprime with n_c'."""
    while not vectors.stride_allowed(stride, n_c):
        stride = 2 * int(rng.integers(0, 128)) + 1
    return stride


def random_descriptor(rng, tag):
    row_code, col_code = (int(code) for code in rng.choice(3, 2, p=[0.45, 0.35, 0.2]))
    shortening = random_shortening(rng, row_code, col_code)
    n_c = vectors.line_length(col_code, shortening["col_short"])
    p = int(rng.integers(3, 6))
    fields = dict(
        max_half_iters=int(rng.choice(9, p=HALF_ITER_WEIGHTS)),
        p=p,
        reduced_p=int(rng.integers(3, p + 1)),
        early_term_en=int(rng.random() < 0.7),
        skip_en=int(rng.random() < 0.6),
        reduce_en=int(rng.random() < 0.6),
        stride=allowed_stride(
            rng, int(rng.choice(STRIDE_CHOICES)) if rng.random() < 0.3 else 2 * int(rng.integers(0, 128)) + 1, n_c
        ),
        offset=int(rng.integers(0, 256)),
        reduce_threshold=int(rng.choice([0, 1, 4, 8, 20, 1023])) if rng.random() < 0.5 else int(rng.integers(0, 1024)),
        skip_threshold=int(rng.integers(0, 8)) if rng.random() < 0.8 else int(rng.integers(0, 32)),
        **random_tables(rng),
        **shortening,
    )
    return vectors.dec_descriptor(row_code, col_code, tag, **fields)


def row_only_fields(rows, desc):
    """Turn a drawn descriptor into a row-only one with a map of one of the kinds."""
    n_c = vectors.block_shape(desc)[0]
    k_c = vectors.user_shape(desc)[0]
    kind = ROW_MAPS[int(rows.choice(len(ROW_MAPS), p=ROW_MAP_WEIGHTS))]
    if kind == "one":
        listed = [int(rows.integers(0, n_c))]
    elif kind == "spread":
        listed = vectors.spread_rows(rows, n_c, int(rows.integers(2, min(8, -(-n_c // 16)) + 1)))
    elif kind == "group":
        listed = vectors.group_rows(n_c, int(rows.integers(0, -(-n_c // 16))))
    elif kind == "scattered":
        listed = [int(row) for row in np.flatnonzero(rows.random(n_c) < rows.uniform(0.05, 0.5))] or [0]
    elif kind == "parity":
        listed = sorted(int(row) for row in rows.choice(np.arange(k_c, n_c), int(rows.integers(1, 5)), replace=False))
    else:
        listed = list(range(n_c))
    desc.update(row_only=1, row_map=sum(1 << row for row in listed), max_half_iters=int(rows.random() < 0.8))
    return kind


def third_descriptor(third, desc):
    """Turn a drawn descriptor into a 3D one of a drawn shape, keeping its
    decoding fields, with a stride coprime with its n_d' n_c' lines."""
    while True:
        dimensions = [THIRD_DIMENSIONS[int(index)] for index in third.integers(0, len(THIRD_DIMENSIONS), 3)]
        lengths = [vectors.line_length(code, short) for code, short in dimensions]
        if np.prod(lengths) <= vectors.MAX_POSITIONS:
            break
    (row_code, row_short), (col_code, col_short), (depth_parent, depth_short) = dimensions
    desc.update(row_code=row_code, row_short=row_short, col_code=col_code, col_short=col_short,
                depth_code=depth_parent + 1, depth_short=depth_short, offset=int(third.integers(0, 256)))
    desc["stride"] = vectors.stride_3d(third, desc)
    assert vectors.refusal(desc) == 0 and not model.push_refusals(desc), desc
    return "x".join(str(length) for length in lengths)


def third_block(third, desc):
    """Channel and erasures of a 3D block: none, scattered, a whole plane or a box of 4 x 4 x 4."""
    _, codeword = vectors.desc_codeword(desc, third)
    ebn0_db = EBN0_CHOICES[int(third.choice(len(EBN0_CHOICES), p=EBN0_WEIGHTS))]
    if ebn0_db is None:
        soft = vectors.clean_soft(codeword, third)
    else:
        soft = vectors.noisy_soft(codeword, vectors.desc_sigma(desc, ebn0_db), third)
    erased = np.zeros(codeword.shape, dtype=bool)
    kind = THIRD_ERASURES[int(third.choice(len(THIRD_ERASURES), p=THIRD_ERASURE_WEIGHTS))]
    n_d, n_c, n_r = codeword.shape
    if kind == "scattered":
        erased = third.random(codeword.shape) < third.uniform(0.005, 0.03)
    elif kind == "plane":
        erased[int(third.integers(0, n_d))] = True
    elif kind == "box":
        z, r, c = (int(third.integers(0, length - 3)) for length in (n_d, n_c, n_r))
        erased[z : z + 4, r : r + 4, c : c + 4] = True
    return soft, erased, kind


def third_encoder(generator, enc_desc):
    """User data and descriptor of a 3D encoder block of a drawn shape, which
    keeps the tag of the drawn 2D descriptor."""
    while True:
        dimensions = [THIRD_DIMENSIONS[int(index)] for index in generator.integers(0, len(THIRD_DIMENSIONS), 3)]
        lengths = [vectors.line_length(code, short) for code, short in dimensions]
        if np.prod(lengths) <= vectors.MAX_POSITIONS:
            break
    (row_code, row_short), (col_code, col_short), (depth_parent, depth_short) = dimensions
    desc = dict(enc_desc, row_code=row_code, row_short=row_short, col_code=col_code, col_short=col_short,
                depth_code=depth_parent + 1, depth_short=depth_short, offset=int(generator.integers(0, 256)))
    desc["stride"] = vectors.stride_3d(generator, desc)
    assert vectors.refusal(desc, decoder=False) == 0 and not model.push_refusals(desc, decoder=False), desc
    user = generator.integers(0, 2, vectors.user_array_shape(desc)).astype(np.uint8)
    return user, desc


def random_erasures(rng, desc):
    """No erasures, scattered ones, dead rows or columns, or an overload."""
    row = model.CODES[desc["row_code"]]
    col = model.CODES[desc["col_code"]]
    n_c, n_r = vectors.block_shape(desc)
    erased = np.zeros((n_c, n_r), dtype=bool)
    kind = rng.choice(["none", "scattered", "rows", "columns", "overload"], p=[0.45, 0.2, 0.15, 0.1, 0.1])
    if kind == "scattered":
        erased = rng.random(erased.shape) < rng.uniform(0.002, 0.05)
    elif kind == "rows":
        erased[rng.choice(n_c, int(rng.integers(1, 2 * col.d + 1)), replace=False)] = True
    elif kind == "columns":
        erased[:, rng.choice(n_r, int(rng.integers(1, row.d)), replace=False)] = True
    elif kind == "overload":
        if rng.random() < 0.5:
            erased[:, rng.choice(n_r, int(rng.integers(row.d, 2 * row.d + 1)), replace=False)] = True
        else:
            rows = rng.choice(n_c, int(rng.integers(col.d, 3 * col.d)), replace=False)
            columns = rng.choice(n_r, int(rng.integers(row.d, 3 * row.d)), replace=False)
            erased[np.ix_(rows, columns)] = True
            erased |= rng.random(erased.shape) < 0.01
    return erased, str(kind)


def random_channel(rng, desc):
    _, codeword = vectors.desc_codeword(desc, rng)
    ebn0_db = EBN0_CHOICES[int(rng.choice(len(EBN0_CHOICES), p=EBN0_WEIGHTS))]
    if ebn0_db is None:
        return vectors.clean_soft(codeword, rng)
    sigma = vectors.desc_sigma(desc, ebn0_db)
    return vectors.noisy_soft(codeword, sigma, rng)


def random_rates(rng):
    """Lower and upper percent of each stream, drawn again every period."""
    low = [int(value) for value in rng.integers(15, 80, 4)]
    high = [int(rng.integers(value, 101)) for value in low]
    return low, high


def stray_beats(events, count):
    return [{"tdata": int.from_bytes(events.bytes(16), "little"), "tuser": 0, "tlast": 0} for _ in range(count)]


def framed_beats(events, beats, framing, line_beats, held):
    """The LLR beats of a block with one framing case."""
    expected = len(beats)
    if framing in ("early tlast", "start marker"):
        if events.random() < 0.3:
            kept = int(events.choice([1, line_beats, expected - line_beats, expected - 1]))
        else:
            kept = int(events.integers(1, expected))

        # A first beat held behind a cut block must not carry tlast, because the
        # ports would not show when that block takes its descriptor.
        shortest = 2 if held and framing == "early tlast" else 1
        beats = beats[: max(shortest, min(kept, expected - 1))]
        beats[-1]["tlast"] = int(framing == "early tlast")
        return beats
    beats[-1]["tlast"] = 0
    if framing == "late tlast":
        surplus = stray_beats(events, int(events.integers(1, 25)))
        surplus[-1]["tlast"] = int(events.random() < 0.8)
        beats += surplus
    return beats


def reset_point(events, case, dec_blocks, enc_blocks):
    """Stream, block and beat of a reset among the last blocks before it."""
    streams = [vectors.STREAM_LLR, vectors.STREAM_DEC_OUT]
    if enc_blocks:
        streams += [vectors.STREAM_ENC_IN, vectors.STREAM_ENC_OUT]
    stream = streams[int(events.integers(len(streams)))]
    if stream in (vectors.STREAM_LLR, vectors.STREAM_DEC_OUT):
        block = dec_blocks[-1 - int(events.integers(min(3, len(dec_blocks))))]
        desc = case.dec_descs[block]
        if stream == vectors.STREAM_LLR:
            starts = case.block_llr_start + [len(case.llr)]
            count = starts[block + 1] - starts[block]
        else:
            count = vectors.user_beats(desc) + model.STATUS_BEATS
    else:
        block = enc_blocks[-1 - int(events.integers(min(2, len(enc_blocks))))]
        desc = case.enc_descs[block]
        if stream == vectors.STREAM_ENC_IN:
            count = case.enc_in_blocks[block][1]
        else:
            count = vectors.enc_out_beat_count(desc)
    return stream, block, int(events.integers(count))


def random_records(hints, desc):
    """Up to eight records over the tracks of a block, mostly short intervals."""
    n_r = vectors.block_shape(desc)[1]
    tracks = desc["tracks_minus_one"] + 1
    length = -(-len(vectors.line_rows(desc)) // tracks) * n_r
    records = []
    for _ in range(int(hints.choice(9, p=[0.1, 0.3, 0.2, 0.1, 0.08, 0.06, 0.06, 0.05, 0.05]))):
        kind = hints.random()
        if kind < 0.2:
            mask = 1 << int(hints.integers(0, tracks))
        elif kind < 0.3:
            mask = (1 << model.MAX_TRACKS) - 1
        else:
            mask = int(hints.integers(0, 1 << model.MAX_TRACKS))
        first = int(hints.integers(0, length + n_r))
        if hints.random() < 0.1:
            last = int(hints.integers(0, first + 1)) - 1
        elif hints.random() < 0.05:
            last = 0xFFFF
        else:
            last = first + int(hints.integers(0, 2 * n_r))
        records.append((mask, min(first, 0xFFFF), max(0, min(last, 0xFFFF))))
    return records


def section_hints(hints, case, first, end):
    """The hint lists of the blocks of a section, some with a framing case or none at all."""
    hinted = [block for block in range(first, end) if case.dec_descs[block].get("hint_en", 0)]
    previous = None
    for position, block in enumerate(hinted):
        desc = case.dec_descs[block]
        records = random_records(hints, desc)
        event = None
        if hints.random() < HINT_EVENT_PROBABILITY:
            event = HINT_EVENTS[int(hints.integers(len(HINT_EVENTS)))]
            # a cut or a missing list needs a later list to end it, and never twice in a row
            if event in ("cut", "no list") and (position + 1 == len(hinted) or previous == "no list"):
                event = "stray"

        # a cut list must meet the header of the next one
        if previous == "cut":
            event = None
        previous = event
        if event == "no list":
            continue
        if event == "stray":
            case.add_stray_hints(int(hints.integers(1, 5)), hints)
        if event == "count":
            extra = int(hints.integers(max(1, 9 - len(records)), model.HINT_COUNT_MAX + 1 - len(records)))
            case.add_hint_list(desc["tag"], records + [(int(hints.integers(0, 1 << model.MAX_TRACKS)), 0, 0xFFFF)] * extra)
        elif event == "early tlast" and records:
            case.add_hint_list(desc["tag"], records, last_at=int(hints.integers(0, len(records))))
        elif event == "missing tlast":
            surplus = int(hints.integers(0, 3))
            case.add_hint_list(desc["tag"], records, last_at=-1)
            if surplus:
                case.add_stray_hints(surplus, hints)
        elif event == "cut" and records:
            kept = int(hints.integers(0, len(records)))
            case.add_hint_beats(model.hint_list_beats(desc["tag"], records, last_at=-1)[: kept + 1])
        else:
            if event in ("early tlast", "cut"):
                event = None
            case.add_hint_list(desc["tag"], records)
        if event in vectors.HINT_CASES:
            case.hint_cases[block] = event


def hint_reset(hints, case, first, end):
    """Stop the hint stream of a section where the reset finds it, or move the
    trigger of the reset onto a beat of one of the last lists. The servo goes
    on with the rest of a cut list, which the design drops."""
    reset = case.resets[-1]
    candidates = [block for block in range(max(first, end - 3), end) if case.dec_descs[block].get("hint_en", 0)]
    if candidates and hints.random() < HINT_RESET_PROBABILITY:
        saved = dict(reset)
        reset["hint_block"] = end - 1
        takes, _ = case.hint_pass()
        reset.clear()
        reset.update(saved)
        ranges = [(case.hint_ends[block] - takes[block]["beats_taken"], case.hint_ends[block])
                  for block in candidates if takes[block] is not None and takes[block]["beats_taken"]]
        if ranges:
            start, stop = ranges[int(hints.integers(len(ranges)))]
            beat = int(hints.integers(start, stop))
            reset["at"] = (vectors.STREAM_HINT, None, beat)
            reset.pop("hint_block", None)
            _, limits = case.hint_pass()
            tail = []
            for hint in case.hint[limits[-1] : stop]:
                if hint["tuser"]:
                    break
                tail.append(dict(hint, marks=hint["marks"] | vectors.HINT_DROP))
            case.hint = case.hint[: limits[-1]] + tail
            return
    _, limits = case.hint_pass()
    case.hint = case.hint[: limits[-1]]


def case_random(name, seed, budget, registered=False):
    rng = np.random.default_rng(SEED_BASE + seed)
    events = np.random.default_rng([SEED_BASE + seed, EVENT_STREAM])
    returns = np.random.default_rng([SEED_BASE + seed, RETURN_STREAM])
    hints = np.random.default_rng([SEED_BASE + seed, HINT_STREAM])
    rows = np.random.default_rng([SEED_BASE + seed, ROW_STREAM]) if seed >= ROW_FIRST_SEED else None
    third = np.random.default_rng([SEED_BASE + seed, THIRD_STREAM]) if seed >= THIRD_FIRST_SEED else None
    encoder_third = None
    if seed >= ENCODER_THIRD_FIRST_SEED:
        encoder_third = np.random.default_rng([SEED_BASE + seed, ENCODER_THIRD_STREAM])
    case = vectors.Case(name)
    low, high = random_rates(rng)
    mean_rates = [(a + b) // 2 for a, b in zip(low, high)]
    used = 0
    tags = rng.permutation(1 << 16)[:64]
    blocks = []
    while used < budget and len(blocks) < 60:
        desc = random_descriptor(rng, int(tags[len(blocks)]))
        row_kind = None
        if rows is not None and blocks and rows.random() < ROW_PROBABILITY:
            row_kind = row_only_fields(rows, desc)
        third_shape = None
        if third is not None and blocks and row_kind is None and third.random() < THIRD_PROBABILITY:
            third_shape = third_descriptor(third, desc)
        if len(blocks) >= 4 and used + estimate_cycles(desc, mean_rates) > budget:
            break
        erased, kind = random_erasures(rng, desc) if third_shape is None else (None, None)
        desc["return_en"] = int(returns.random() < RETURN_PROBABILITY and row_kind is None)
        if row_kind is not None:
            kind = f"rows_{row_kind}+{kind}"
        if hints.random() < HINT_PROBABILITY:
            desc.update(hint_en=1, tracks_minus_one=int(hints.integers(0, model.MAX_TRACKS)))
        if third_shape is not None:
            soft, erased, third_kind = third_block(third, desc)
            kind = f"3d_{third_shape}+{third_kind}"
            blocks.append((soft, erased, desc, kind))
        else:
            blocks.append((random_channel(rng, desc), erased, desc, kind))
        used += estimate_cycles(desc, mean_rates)

    # encoder blocks beside the decoder blocks
    encoder_blocks = int(rng.integers(4, 11))
    encoders = []
    for index in range(encoder_blocks):
        row_code, col_code = (int(code) for code in rng.choice(3, 2, p=[0.5, 0.3, 0.2]))
        shortening = random_shortening(rng, row_code, col_code)
        user, _ = vectors.random_codeword(row_code, col_code, rng, shortening["row_short"], shortening["col_short"])
        n_c = vectors.line_length(col_code, shortening["col_short"])
        stride = allowed_stride(rng, 2 * int(rng.integers(0, 128)) + 1, n_c)
        tag = int(tags[63 - index])
        enc_desc = vectors.enc_descriptor(row_code, col_code, tag, stride, int(rng.integers(0, 256)), **shortening)
        if encoder_third is not None and index and encoder_third.random() < ENCODER_THIRD_PROBABILITY:
            user, enc_desc = third_encoder(encoder_third, enc_desc)
        encoders.append((user, enc_desc))

    # sections between resets, each with at least two decoder blocks
    draws = events.random(len(blocks))
    bounds = [0]
    for index in range(SECTION_BLOCKS, len(blocks) - SECTION_BLOCKS + 1):
        if index - bounds[-1] >= SECTION_BLOCKS and draws[index] < RESET_PROBABILITY:
            bounds.append(index)
    bounds.append(len(blocks))
    encoder_sections = np.sort(events.integers(0, len(bounds) - 1, encoder_blocks))

    kinds = []
    gates = {}
    checked = []
    for section, (first, end) in enumerate(zip(bounds, bounds[1:])):
        if events.random() < STRAY_PROBABILITY:
            case.add_llr_beats(stray_beats(events, int(events.integers(1, 9))))
        held = False
        for index in range(first, end):
            soft, erased, desc, kind = blocks[index]
            beats = vectors.llr_beats(soft, erased, desc, case.garbage)
            framing = None
            if events.random() < FRAMING_PROBABILITY:
                # the last block of a section must end without the next start marker
                choices = FRAMING_CASES
                if index + 1 == end:
                    choices = ("early tlast", "missing tlast")
                framing = choices[int(events.integers(len(choices)))]
                line_beats = vectors.line_in_beats(desc)
                beats = framed_beats(events, beats, framing, line_beats, held)
                kind += "/" + framing.replace(" ", "_")
            held = framing == "start marker"
            case.block_llr_start.append(len(case.llr))
            case.add_llr_beats(beats)
            case.dec_descs.append(desc)
            kinds.append(kind)
        enc_first = len(case.enc_descs)
        for user, enc_desc in (encoders[i] for i in np.flatnonzero(encoder_sections == section)):
            case.add_encoder_block(user, enc_desc)
        if end < len(blocks):
            # The last encoder blocks of a section wait for its last decoder blocks, which
            # keeps both directions busy when the reset comes.
            for block in range(max(enc_first, len(case.enc_descs) - 2), len(case.enc_descs)):
                gates[block] = case.block_llr_start[max(first, end - 2)]
            at = reset_point(events, case, list(range(first, end)), list(range(enc_first, len(case.enc_descs))))
            section_hints(hints, case, first, end)

            # an encoder trigger can only count on the lists taken before the llr gate
            gate_block = max(first, end - 2) - 1 if at[0] in (vectors.STREAM_ENC_IN, vectors.STREAM_ENC_OUT) else None
            case.mark_reset(at, tail=int(events.random() < 0.5), apb=int(events.random() < 0.5), hint_block=gate_block)
            hint_reset(hints, case, first, end)

            # blocks that are surely sent before the reset, whatever the timing
            checked += range(first, end - 4)
        else:
            section_hints(hints, case, first, end)
            checked += range(first, end)
    case.decode_stream()

    # one round of refused pushes is sure to find room at the start of a section of five blocks
    rounds = sum(1 for first, end in zip(bounds, bounds[1:]) if end - first > QUEUE_DEPTH)
    ret_low = int(returns.integers(50, 91))
    ret_high = int(returns.integers(ret_low, 101))
    case.ret_ready = (ret_low + ret_high) // 2
    hint_low = int(hints.integers(30, 91))
    hint_high = int(hints.integers(hint_low, 101))
    case.hint_percent = (hint_low + hint_high) // 2
    case.irq_enable = int(rng.integers(0, 16))
    case.percents = tuple(mean_rates)
    case.watchdog = 4 * used + 100000
    case.stress = {
        "percent_period": int(rng.choice([0, 16, 100, 700])),
        **{f"{stream}_low": value for stream, value in zip(("llr_valid", "dec_ready", "enc_valid", "enc_ready"), low)},
        **{f"{stream}_high": value for stream, value in zip(("llr_valid", "dec_ready", "enc_valid", "enc_ready"), high)},
        "full_pushes": min(int(rng.integers(2, 7)), max(1, (len(case.dec_descs) - 4) // 3), rounds),
        "read_period": int(rng.choice([50, 200, 600])),
        "queue_checks": 1,
        "ret_ready_low": ret_low,
        "ret_ready_high": ret_high,
        "hint_valid_low": hint_low,
        "hint_valid_high": hint_high,
    }
    case.enc_push_delays = [
        NONE if rng.random() < 0.7 else int(rng.choice([0, 1, 2, 5, 30, EARLY + 2, EARLY + 6]))
        for _ in range(encoder_blocks)
    ]
    for block, beat in gates.items():
        case.enc_push_delays[block] = vectors.pack(vectors.ENC_PUSH_FIELDS, {"early": 0, "llr_gate": 1, "beat": beat})
    results = case.dec_results
    summary = " ".join(
        f"{mode_name(desc)}:{result.half_iters}{vectors.outcome(result)}:{kind}"
        for desc, result, kind in zip(case.dec_descs, results, kinds)
    )
    framing = sum(1 for result in results if result.framing_error)
    frames = sum(1 for result in results if result.return_frame)
    row_blocks = sum(1 for result in results if result.row_only)
    hinted = sum(1 for result in results if result.hinted_count)
    hint_framing = sum(1 for result in results if result.hint_framing)
    mismatches = sum(1 for result in results if result.hint_mismatch)
    hint_resets = sum(1 for reset in case.resets if reset["at"][0] == vectors.STREAM_HINT)
    rows_text = f", {row_blocks} row-only blocks" if rows is not None else ""
    if third is not None:
        rows_text += f", {sum(1 for desc in case.dec_descs if vectors.is_3d(desc))} 3D blocks"
    if encoder_third is not None:
        rows_text += f", {sum(1 for desc in case.enc_descs if vectors.is_3d(desc))} 3D encoder blocks"
    print(f"{name}: seed {seed}, about {used} cycles, {len(case.resets)} resets ({hint_resets} on the hint input), "
          f"{framing} framing errors, {frames} return frames, {hinted} blocks hinted, {hint_framing} hint framing "
          f"errors, {mismatches} hint mismatches{rows_text}, {summary}")
    if registered:
        sent = sum(1 for block in checked if results[block].framing_error)
        assert case.resets and sent, f"{name} has no reset or no framing error that is sure to be sent"
        if rows is not None:
            assert any(results[block].row_only for block in checked), f"{name} sends no row-only block for sure"
        if third is not None:
            assert any(vectors.is_3d(case.dec_descs[block]) for block in checked), f"{name} sends no 3D block for sure"
        if encoder_third is not None:
            # every encoder block after the last reset is sent
            last_section = case.enc_descs[case.enc_first_after_reset :]
            assert any(vectors.is_3d(desc) for desc in last_section), f"{name} sends no 3D encoder block for sure"
    markers = sum(1 for block in checked if kinds[block].endswith("/start_marker"))
    return case, markers


def case_encoder_stall():
    """Encoder input offered before its descriptor, pushes during stalls, bursts back to back."""
    rng = np.random.default_rng(1212)
    case = vectors.Case("top_encoder_stall")
    modes = [(0, 0), (0, 0), (1, 0), (0, 0), (0, 1), (2, 0), (0, 0), (0, 0), (1, 1), (0, 2), (0, 0), (2, 2)]
    modes += [(0, 0)] * 8

    # Push delays in cycles of a first beat stalled, and NONE to push as soon
    # as the queue has room. EARLY + k pushes once the source is k beats
    # before the block's first beat, which puts the push around the end of
    # the block before.
    delays = [3, 0, 1, 2, NONE, NONE, NONE, 17, 5, NONE, 100, 1]
    delays += [EARLY + beats for beats in (1, 2, 3, 4, 5, 6, 8, 12)]
    for index, (row_code, col_code) in enumerate(modes):
        user, _ = vectors.random_codeword(row_code, col_code, rng)
        stride = 2 * int(rng.integers(0, 128)) + 1
        desc = vectors.enc_descriptor(row_code, col_code, 0x0E80 + index, stride, int(rng.integers(0, 256)))
        case.add_encoder_block(user, desc)

    # one decoder block to keep the decoded side busy
    desc = vectors.dec_descriptor(0, 1, 0x0E00, stride=7, offset=3)
    _, codeword = vectors.random_codeword(0, 1, rng)
    case.add_block(vectors.clean_soft(codeword, rng), np.zeros(codeword.shape, dtype=bool), desc)
    case.decode_stream()
    case.enc_push_delays = delays
    case.irq_enable = 0x4
    case.percents = (80, 80, 100, 100)
    case.watchdog = 200000
    case.stress = {name: 0 for name in STRESS_WORDS}
    case.stress.update(
        percent_period=400,
        llr_valid_low=80,
        llr_valid_high=80,
        dec_ready_low=80,
        dec_ready_high=80,
        enc_valid_low=100,
        enc_valid_high=100,
        enc_ready_low=20,
        enc_ready_high=100,
        queue_checks=1,
        ret_ready_low=100,
        ret_ready_high=100,
        hint_valid_low=100,
        hint_valid_high=100,
    )
    return case


def write_case(case, folder):
    path = os.path.join(folder, case.name)
    case.write(path)
    header = f"generated by dv/tb/write_random.py for {case.name}"
    model.write_memh(os.path.join(path, "stress.hex"), [case.stress[name] for name in STRESS_WORDS], 32, header)
    model.write_memh(os.path.join(path, "enc_push.hex"), case.enc_push_delays or [NONE],
                     vectors.record_bits(vectors.ENC_PUSH_FIELDS), header)


def write_random(folder, name, seed, budget, registered, shortening_off=False):
    vectors.shortening_off = shortening_off
    case, markers = case_random(name, seed, budget, registered)
    write_case(case, folder)
    return markers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="output folder, one subfolder per test")
    parser.add_argument("--seeds", type=int, help="write N random tests and their test list instead")
    parser.add_argument("--first-seed", type=int, default=1, help="seed of the first of the N tests")
    parser.add_argument("--tests", help="test list to write for --seeds")
    parser.add_argument("--budget", type=int, help="simulated cycles of one seed")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--no-shortening", action="store_true", help="write every descriptor unshortened")
    args = parser.parse_args()
    vectors.shortening_off = args.no_shortening
    if args.seeds is not None:
        jobs = [(f"random_{seed}", seed) for seed in range(args.first_seed, args.first_seed + args.seeds)]
        budget = args.budget or REGRESSION_BUDGET
    else:
        jobs = list(CI_TESTS)
        budget = args.budget or CI_BUDGET
        write_case(case_encoder_stall(), args.folder)
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        registered = args.seeds is None
        work = [(args.folder, name, seed, budget, registered, args.no_shortening) for name, seed in jobs]
        markers = list(pool.map(write_random, *zip(*work)))
    if registered:
        assert sum(markers), "no registered seed has a start marker inside a block that is sure to be sent"
    if args.tests:
        with open(args.tests, "w") as handle:
            for name, _ in jobs:
                handle.write(f"{name} dv/tb/tb_tpc.f tb_tpc +case={name} +vectors={args.folder}\n")


if __name__ == "__main__":
    main()

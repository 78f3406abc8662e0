#!/usr/bin/env python3
"""Write the vectors of the random top-level tests and of the encoder stall test from the reference model."""

import argparse
import concurrent.futures
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import write_vectors as vectors  # noqa: E402

model = vectors.model
NONE = vectors.NONE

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
)

# registered tests: name, seed and simulated cycle budget
CI_TESTS = [(f"top_random_{seed}", seed) for seed in range(1, 5)]
CI_BUDGET = 300000
REGRESSION_BUDGET = 300000
SEED_BASE = 0x5EED0000

EBN0_CHOICES = (None, 7.0, 5.5, 4.5, 4.0, 3.5, 3.0, 2.0, 1.0)
EBN0_WEIGHTS = (0.15, 0.1, 0.15, 0.2, 0.15, 0.1, 0.07, 0.05, 0.03)
HALF_ITER_WEIGHTS = np.array([1, 1, 1, 1, 1, 2, 2, 2, 5]) / 16
STRIDE_CHOICES = (1, 3, 5, 255)
EARLY = 1 << 31


def estimate_cycles(desc, rates):
    """Rough simulated cycles of one decoder block, for sizing a test."""
    n_r = vectors.code_length(desc["row_code"])
    n_c = vectors.code_length(desc["col_code"])
    load = n_r * n_c // 16 * 100 // max(rates[0], 1)
    decode = 0
    for half in range(desc["max_half_iters"]):
        n, lines = (n_r, n_c) if half % 2 == 0 else (n_c, n_r)
        slot = max(n // model.LANES, 1 << desc["p"])
        decode += lines // model.NUM_ENGINES * slot + 3 * (slot + 16)
    unload = (model.user_beat_count(desc["row_code"], desc["col_code"]) + 11) * 100 // max(rates[1], 1)
    return max(load, decode, unload) + 200


def random_tables(rng):
    if rng.random() < 0.4:
        return {}
    return {
        "alpha_table": [int(value) for value in rng.integers(0, 16, 8)],
        "beta_table": [int(value) for value in rng.integers(0, 16, 8)],
    }


def random_descriptor(rng, tag):
    row_code, col_code = (int(code) for code in rng.choice(3, 2, p=[0.45, 0.35, 0.2]))
    p = int(rng.integers(3, 6))
    fields = dict(
        max_half_iters=int(rng.choice(9, p=HALF_ITER_WEIGHTS)),
        p=p,
        reduced_p=int(rng.integers(3, p + 1)),
        early_term_en=int(rng.random() < 0.7),
        skip_en=int(rng.random() < 0.6),
        reduce_en=int(rng.random() < 0.6),
        stride=int(rng.choice(STRIDE_CHOICES)) if rng.random() < 0.3 else 2 * int(rng.integers(0, 128)) + 1,
        offset=int(rng.integers(0, 256)),
        reduce_threshold=int(rng.choice([0, 1, 4, 8, 20, 1023])) if rng.random() < 0.5 else int(rng.integers(0, 1024)),
        skip_threshold=int(rng.integers(0, 8)) if rng.random() < 0.8 else int(rng.integers(0, 32)),
        **random_tables(rng),
    )
    return vectors.dec_descriptor(row_code, col_code, tag, **fields)


def random_erasures(rng, desc):
    """No erasures, scattered ones, dead rows or columns, or an overload."""
    row = model.CODES[desc["row_code"]]
    col = model.CODES[desc["col_code"]]
    erased = np.zeros((col.n, row.n), dtype=bool)
    kind = rng.choice(["none", "scattered", "rows", "columns", "overload"], p=[0.45, 0.2, 0.15, 0.1, 0.1])
    if kind == "scattered":
        erased = rng.random(erased.shape) < rng.uniform(0.002, 0.05)
    elif kind == "rows":
        erased[rng.choice(col.n, int(rng.integers(1, 2 * col.d + 1)), replace=False)] = True
    elif kind == "columns":
        erased[:, rng.choice(row.n, int(rng.integers(1, row.d)), replace=False)] = True
    elif kind == "overload":
        if rng.random() < 0.5:
            erased[:, rng.choice(row.n, int(rng.integers(row.d, 2 * row.d + 1)), replace=False)] = True
        else:
            rows = rng.choice(col.n, int(rng.integers(col.d, 3 * col.d)), replace=False)
            columns = rng.choice(row.n, int(rng.integers(row.d, 3 * row.d)), replace=False)
            erased[np.ix_(rows, columns)] = True
            erased |= rng.random(erased.shape) < 0.01
    return erased, str(kind)


def random_channel(rng, desc):
    _, codeword = vectors.random_codeword(desc["row_code"], desc["col_code"], rng)
    ebn0_db = EBN0_CHOICES[int(rng.choice(len(EBN0_CHOICES), p=EBN0_WEIGHTS))]
    if ebn0_db is None:
        return vectors.clean_soft(codeword, rng)
    sigma = vectors.sigma_for(desc["row_code"], desc["col_code"], ebn0_db)
    return vectors.noisy_soft(codeword, sigma, rng)


def random_rates(rng):
    """Lower and upper percent of each stream, drawn again every period."""
    low = [int(value) for value in rng.integers(15, 80, 4)]
    high = [int(rng.integers(value, 101)) for value in low]
    return low, high


def case_random(name, seed, budget):
    rng = np.random.default_rng(SEED_BASE + seed)
    case = vectors.Case(name)
    low, high = random_rates(rng)
    mean_rates = [(a + b) // 2 for a, b in zip(low, high)]
    used = 0
    tags = rng.permutation(1 << 16)[:64]
    kinds = []
    while used < budget and len(case.dec_descs) < 60:
        desc = random_descriptor(rng, int(tags[len(case.dec_descs)]))
        if len(case.dec_descs) >= 4 and used + estimate_cycles(desc, mean_rates) > budget:
            break
        erased, kind = random_erasures(rng, desc)
        case.add_block(random_channel(rng, desc), erased, desc)
        kinds.append(kind)
        used += estimate_cycles(desc, mean_rates)

    # encoder blocks beside the decoder blocks
    encoder_blocks = int(rng.integers(4, 11))
    for index in range(encoder_blocks):
        row_code, col_code = (int(code) for code in rng.choice(3, 2, p=[0.5, 0.3, 0.2]))
        user, _ = vectors.random_codeword(row_code, col_code, rng)
        stride = 2 * int(rng.integers(0, 128)) + 1
        tag = int(tags[63 - index])
        case.add_encoder_block(user, vectors.enc_descriptor(row_code, col_code, tag, stride, int(rng.integers(0, 256))))
    case.decode_stream()

    case.irq_enable = int(rng.integers(0, 16))
    case.percents = tuple(mean_rates)
    case.watchdog = 4 * used + 100000
    case.stress = {
        "percent_period": int(rng.choice([0, 16, 100, 700])),
        **{f"{stream}_low": value for stream, value in zip(("llr_valid", "dec_ready", "enc_valid", "enc_ready"), low)},
        **{f"{stream}_high": value for stream, value in zip(("llr_valid", "dec_ready", "enc_valid", "enc_ready"), high)},
        "full_pushes": min(int(rng.integers(2, 7)), max(1, (len(case.dec_descs) - 4) // 3)),
        "read_period": int(rng.choice([50, 200, 600])),
        "queue_checks": 1,
    }
    case.enc_push_delays = [
        NONE if rng.random() < 0.7 else int(rng.choice([0, 1, 2, 5, 30, EARLY + 2, EARLY + 6]))
        for _ in range(encoder_blocks)
    ]
    results = case.dec_results
    summary = " ".join(
        f"{desc['row_code']}{desc['col_code']}:{result.half_iters}{'s' if result.success else 'f'}:{kind}"
        for desc, result, kind in zip(case.dec_descs, results, kinds)
    )
    print(f"{name}: seed {seed}, about {used} cycles, {summary}")
    return case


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
    )
    return case


def write_case(case, folder):
    path = os.path.join(folder, case.name)
    case.write(path)
    header = f"generated by dv/tb/write_random.py for {case.name}"
    model.write_memh(os.path.join(path, "stress.hex"), [case.stress[name] for name in STRESS_WORDS], 32, header)
    model.write_memh(os.path.join(path, "enc_push.hex"), case.enc_push_delays or [NONE], 32, header)


def write_random(folder, name, seed, budget):
    write_case(case_random(name, seed, budget), folder)
    return name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="output folder, one subfolder per test")
    parser.add_argument("--seeds", type=int, help="write N random tests and their test list instead")
    parser.add_argument("--first-seed", type=int, default=1, help="seed of the first of the N tests")
    parser.add_argument("--tests", help="test list to write for --seeds")
    parser.add_argument("--budget", type=int, help="simulated cycles of one seed")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    if args.seeds is not None:
        jobs = [(f"random_{seed}", seed) for seed in range(args.first_seed, args.first_seed + args.seeds)]
        budget = args.budget or REGRESSION_BUDGET
    else:
        jobs = list(CI_TESTS)
        budget = args.budget or CI_BUDGET
        write_case(case_encoder_stall(), args.folder)
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(write_random, *zip(*[(args.folder, name, seed, budget) for name, seed in jobs])))
    if args.tests:
        with open(args.tests, "w") as handle:
            for name, _ in jobs:
                handle.write(f"{name} dv/tb/tb_tpc.f tb_tpc +case={name} +vectors={args.folder}\n")


if __name__ == "__main__":
    main()

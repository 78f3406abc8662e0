import argparse
import json
import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import chase_float  # noqa: E402
import vx_model as model  # noqa: E402

# channel LLR in soft units per unit of BPSK amplitude
CHANNEL_SCALE = 8.0

RECOMMENDED = {
    "max_half_iters": 8,
    "p": 4,
    "reduced_p": 3,
    "early_term_en": 1,
    "skip_en": 1,
    "reduce_en": 1,
    "stride": 1,
    "offset": 0,
    "tag": 0,
    "reduce_threshold": 8,
    "skip_threshold": 2,
    "alpha_table": [3, 5, 7, 9, 11, 13, 15, 15],
    "beta_table": [1, 1, 2, 2, 3, 3, 4, 4],
}

GAP_DESCRIPTOR = dict(RECOMMENDED, row_code=0, col_code=0)
POWER_DESCRIPTOR = dict(RECOMMENDED, row_code=2, col_code=2)

# highest enable ratio of the power target
POWER_LIMIT = 0.35

# real tables of the floating-point reference, beta in units of BPSK amplitude
FLOAT_TABLES = {
    "matched": None,
    "classic": ([0.2, 0.3, 0.5, 0.7, 0.9, 1.0, 1.0, 1.0], [0.2, 0.4, 0.6, 0.8, 1.0, 1.0, 1.0, 1.0]),
}

def noise_sigma(code, ebn0_db):
    c = model.CODES[code]
    rate = (c.k / c.n) ** 2
    return math.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))


def channel(codeword, sigma, rng, scale):
    """BPSK over AWGN: real channel values and the 6-bit quantized LLRs."""
    received = (1.0 - 2.0 * codeword) + sigma * rng.standard_normal(codeword.shape)
    real = received * scale
    fixed = np.clip(np.rint(real), -model.LLR_MAX, model.LLR_MAX).astype(np.int64)
    return real, fixed


def random_block(code, rng):
    c = model.CODES[code]
    user = rng.integers(0, 2, (c.k, c.k)).astype(np.uint8)
    return user, model.encode_block(user, {"row_code": code, "col_code": code})


def float_tables(desc, scale):
    """Real alpha and beta tables of every floating-point reference, beta in
    channel units. The matched one takes the values of the descriptor."""
    tables = {}
    for name, table in FLOAT_TABLES.items():
        if table is None:
            alpha = [a / 16.0 for a in desc["alpha_table"]]
            beta = [2.0 * b for b in desc["beta_table"]]
        else:
            alpha = list(table[0])
            beta = [b * scale for b in table[1]]
        tables[name] = (alpha, beta)
    return tables


def ber_point(ebn0_db, blocks, seed, desc, scale):
    rng = np.random.default_rng(seed)
    code = desc["row_code"]
    sigma = noise_sigma(code, ebn0_db)
    tables = float_tables(desc, scale)
    names = ["fixed"] + ["float_" + name for name in tables]
    errors = dict.fromkeys(names, 0)
    failed = dict.fromkeys(names, 0)
    bits = 0
    for _ in range(blocks):
        user, word = random_block(code, rng)
        real, fixed = channel(word, sigma, rng, scale)
        k = user.shape[0]
        outputs = {"fixed": model.decode_block(fixed, np.zeros(word.shape, dtype=bool), desc).user_bits}
        for name, (alpha, beta) in tables.items():
            decisions, _, _ = chase_float.decode_block(real, code, code, alpha, beta, p=desc["p"], max_half_iters=desc["max_half_iters"])
            outputs["float_" + name] = decisions[:k, :k]
        for name, output in outputs.items():
            wrong = int((output != user).sum())
            errors[name] += wrong
            failed[name] += int(wrong > 0)
        bits += user.size
    return {
        "ebn0": ebn0_db,
        "blocks": blocks,
        "bits": bits,
        "errors": errors,
        "block_errors": failed,
        "ber": {name: errors[name] / bits for name in errors},
    }


def crossing(points, name, target):
    """Eb/N0 where the BER of `name` falls through target, interpolated in
    log BER between the two points around it."""
    ordered = sorted(points, key=lambda point: point["ebn0"])
    for low, high in zip(ordered, ordered[1:]):
        ber_low = low["ber"][name]
        ber_high = high["ber"][name]
        if ber_low >= target > ber_high:
            if ber_high == 0:
                return None
            fraction = (math.log10(ber_low) - math.log10(target)) / (math.log10(ber_low) - math.log10(ber_high))
            return low["ebn0"] + fraction * (high["ebn0"] - low["ebn0"])
    return None


def run_gap(args):
    desc = dict(GAP_DESCRIPTOR)
    points = []
    for index, ebn0 in enumerate(args.ebn0):
        start = time.time()
        point = ber_point(ebn0, args.blocks, args.seed + index, desc, args.scale)
        point["seconds"] = round(time.time() - start, 1)
        points.append(point)
        print(json.dumps(point), flush=True)
    fixed = crossing(points, "fixed", 1e-5)
    references = {name: crossing(points, name, 1e-5) for name in points[0]["ber"] if name != "fixed"}
    known = [value for value in references.values() if value is not None]
    floating = min(known) if len(known) == len(references) else None
    summary = {
        "figure": "gap",
        "scale": args.scale,
        "descriptor": desc,
        "points": points,
        "ebn0_fixed": fixed,
        "ebn0_float": references,
        "gap_db": None if fixed is None or floating is None else fixed - floating,
    }
    print("fixed {} dB, float {} dB, gap {} dB".format(fixed, floating, summary["gap_db"]))
    return summary


def power_point(ebn0_db, blocks, seed, scale):
    desc = dict(POWER_DESCRIPTOR)
    rng = np.random.default_rng(seed)
    sigma = noise_sigma(2, ebn0_db)
    totals = dict.fromkeys(["enable", "baseline", "half_iters", "lines", "skipped", "reduced_halves", "halves", "zero_exit", "failed", "bit_errors"], 0)
    for _ in range(blocks):
        user, word = random_block(2, rng)
        _, fixed = channel(word, sigma, rng, scale)
        erased = np.zeros(word.shape, dtype=bool)
        result = model.decode_block(fixed, erased, desc)
        baseline = model.decode_block(fixed, erased, model.baseline_descriptor(desc))
        totals["enable"] += result.enable_cycles
        totals["baseline"] += baseline.enable_cycles
        totals["half_iters"] += result.half_iters
        totals["zero_exit"] += int(result.half_iters == 0)
        totals["failed"] += int(not result.success)
        totals["bit_errors"] += int((result.user_bits != user).sum())
        for half in result.halves:
            totals["halves"] += 1
            totals["lines"] += half.skipped.size
            totals["skipped"] += int(half.skipped.sum())
            totals["reduced_halves"] += int(half.p != desc["p"])
    return {
        "ebn0": ebn0_db,
        "blocks": blocks,
        "totals": totals,
        "mean_half_iters": totals["half_iters"] / blocks,
        "ratio": totals["enable"] / totals["baseline"],
        "skip_rate": totals["skipped"] / max(totals["lines"], 1),
        "reduced_rate": totals["reduced_halves"] / max(totals["halves"], 1),
    }


def run_power(args):
    """The figure is taken at the lowest Eb/N0 of the ladder at which the
    mean number of half-iterations is at most three."""
    points = []
    for index, ebn0 in enumerate(sorted(args.ebn0)):
        start = time.time()
        point = power_point(ebn0, args.blocks, args.seed + index, args.scale)
        point["seconds"] = round(time.time() - start, 1)
        points.append(point)
        print(json.dumps(point), flush=True)
    chosen = next((point for point in points if point["mean_half_iters"] <= 3.0), None)
    summary = {"figure": "power", "scale": args.scale, "descriptor": POWER_DESCRIPTOR, "limit": POWER_LIMIT, "points": points, "chosen": chosen}
    if chosen is None:
        print("no point of the ladder averages at most three half-iterations")
    else:
        print("Eb/N0 {} dB, mean half-iterations {:.3f}, enable ratio {:.4f} ({} against {} cycles), skip rate {:.4f}, reduced half-iterations {:.4f}".format(chosen["ebn0"], chosen["mean_half_iters"], chosen["ratio"], chosen["totals"]["enable"], chosen["totals"]["baseline"], chosen["skip_rate"], chosen["reduced_rate"]))
    return summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("figure", choices=["gap", "power"])
    parser.add_argument("--ebn0", type=float, nargs="+")
    parser.add_argument("--blocks", type=int)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=float, default=CHANNEL_SCALE)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.figure == "gap":
        args.ebn0 = args.ebn0 or [3.2, 3.35, 3.5, 3.65, 3.8]
        args.blocks = args.blocks or 6000
        summary = run_gap(args)
    else:
        args.ebn0 = args.ebn0 or [4.8, 4.9, 5.0]
        args.blocks = args.blocks or 200
        summary = run_power(args)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, args.figure + ".json"), "w") as handle:
        json.dump(summary, handle, indent=1)
    if args.figure == "gap" and summary["gap_db"] is None:
        return 1
    if args.figure == "power" and summary["chosen"] is None:
        return 1
    if args.figure == "power" and summary["chosen"]["ratio"] > POWER_LIMIT:
        ratio = summary["chosen"]["ratio"]
        print("power target missed: enable ratio {:.2%} against at most {:.0%}, {:.2f} points above".format(ratio, POWER_LIMIT, 100 * (ratio - POWER_LIMIT)))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

"""Floating-point Chase-II turbo product decoder, the reference for the
coding-gain comparison. It uses the test patterns, solver and schedule of
the fixed-point model, with real soft values and no saturation or rounding.
"""

import numpy as np

import vx_model as model


def decode_lines(soft, code, p):
    """Chase-II decoding of an (L, n) array of real soft inputs.

    Returns (decision, weight, any_valid): weight is the unscaled
    extrinsic (competitor metric - decision metric) d - R', NaN where the
    position has no competitor.
    """
    code = model.CODES[code] if not isinstance(code, model.Code) else code
    n = code.n
    soft = np.asarray(soft, dtype=np.float64)
    num_lines = soft.shape[0]
    rows = np.arange(num_lines)
    num_patterns = 1 << p
    hard = (soft < 0).astype(np.uint8)
    reliability = np.abs(soft)
    least = np.argsort(reliability, axis=1, kind="stable")[:, :p]

    # pattern syndromes
    s1, s3, _ = model.syndromes_lines(hard, code)
    pattern_index = np.arange(num_patterns)
    flip = ((pattern_index[:, None] >> np.arange(p)[None, :]) & 1).astype(bool)
    pattern_s1 = np.repeat(s1[:, None], num_patterns, axis=1)
    pattern_s3 = np.repeat(s3[:, None], num_patterns, axis=1)
    for k in range(p):
        position = least[:, k]
        below = position < n - 1
        safe = np.where(below, position, 0)
        pattern_s1 ^= np.where(flip[None, :, k] & below[:, None], code.element[safe][:, None], 0)
        if code.t == 2:
            pattern_s3 ^= np.where(flip[None, :, k] & below[:, None], code.element_cubed[safe][:, None], 0)

    # candidates
    valid, first, second = model.solve(pattern_s1, pattern_s3, code)
    bits = np.repeat(hard[:, None, :], num_patterns, axis=1)
    line_index = np.repeat(rows[:, None], num_patterns, axis=1)
    pattern_grid = np.repeat(pattern_index[None, :], num_lines, axis=0)
    for k in range(p):
        patterns = pattern_index[flip[:, k]]
        bits[rows[:, None], patterns[None, :], least[:, k][:, None]] ^= 1
    for correction in (first, second):
        mask = correction >= 0
        bits[line_index[mask], pattern_grid[mask], correction[mask]] ^= 1
    bits[:, :, n - 1] = bits[:, :, : n - 1].sum(axis=2) & 1
    metric = ((bits != hard[:, None, :]) * reliability[:, None, :]).sum(axis=2)
    metric = np.where(valid, metric, np.inf)

    # decision and competitors
    any_valid = valid.any(axis=1)
    best = np.argmin(metric, axis=1)
    best_metric = metric[rows, best]
    decision = np.where(any_valid[:, None], bits[rows, best], hard)
    differs = bits != decision[:, None, :]
    competitor = np.where(differs, metric[:, :, None], np.inf).min(axis=1)
    sign = 1.0 - 2.0 * decision
    with np.errstate(invalid="ignore"):
        weight = (competitor - best_metric[:, None]) * sign - soft
    weight = np.where(np.isfinite(competitor) & any_valid[:, None], weight, np.nan)
    return decision.astype(np.uint8), weight, any_valid


def decode_block(llr, row_code, col_code, alpha, beta, p=4, max_half_iters=8, early_term=True):
    """Decode one block of real channel values in row order. alpha and beta
    are real tables of eight entries, beta in channel units.

    Returns (decisions, half_iters, success).
    """
    row = model.CODES[row_code]
    col = model.CODES[col_code]
    llr = np.asarray(llr, dtype=np.float64)
    decisions = (llr < 0).astype(np.uint8)
    if early_term and model.is_codeword_lines(decisions, row).all() and model.is_codeword_lines(decisions.T, col).all():
        return decisions, 0, True
    ext = np.zeros_like(llr)
    success = False
    half_iters = 0
    for h in range(max_half_iters):
        is_row = h % 2 == 0
        R = llr if is_row else llr.T
        E = ext if is_row else ext.T
        decision, weight, _ = decode_lines(R + E, row if is_row else col, p)
        sign = 1.0 - 2.0 * decision
        new_ext = np.where(np.isnan(weight), beta[h] * sign, alpha[h] * weight)
        decisions = decision if is_row else decision.T
        ext = new_ext if is_row else new_ext.T
        half_iters = h + 1
        success = bool(model.is_codeword_lines(decisions, row).all() and model.is_codeword_lines(decisions.T, col).all())
        if early_term and success:
            break
    return np.ascontiguousarray(decisions), half_iters, success

"""Plain per-check-node decoders for cross-checks of the vectorized models.

``decode`` is written line by line from the Decoder arithmetic section of the
specification and shares no code with nh_model.fixed, so the two can
disagree. ``decode_float`` does the same for nh_model.floatnms.
"""

import numpy as np


def sat(x):
    return min(max(x, -63), 63)


def sgn(x):
    return 1 if x < 0 else 0


def decode(code, llr, max_iters):
    z = code.z
    post = [int(v) for v in llr]
    cols = [[c for c in range(code.n_b) if code.enable[r][c]] for r in range(code.m_b)]
    old = {(r, node, c): 0 for r in range(code.m_b) for node in range(z) for c in cols[r]}

    for i in range(1, max_iters + 1):
        clean = True
        for r in range(code.m_b):
            for node in range(z):
                var = {c: c * z + (node + int(code.shift[r][c])) % z for c in cols[r]}
                read = {c: post[var[c]] for c in cols[r]}
                if sum(sgn(read[c]) for c in cols[r]) % 2:
                    clean = False

                q = {c: sat(read[c] - old[(r, node, c)]) for c in cols[r]}
                min1 = min(abs(q[c]) for c in cols[r])
                idx = min(c for c in cols[r] if abs(q[c]) == min1)
                min2 = min(abs(q[c]) for c in cols[r] if c != idx)
                m1 = min(max(min1 - 1, 0), 31)
                m2 = min(max(min2 - 1, 0), 31)
                product = sum(sgn(q[c]) for c in cols[r]) % 2

                for c in cols[r]:
                    m = m2 if c == idx else m1
                    new = -m if product ^ sgn(q[c]) else m
                    post[var[c]] = sat(q[c] + new)
                    old[(r, node, c)] = new
                    if sgn(post[var[c]]) != sgn(read[c]):
                        clean = False
        if clean or i == max_iters:
            return [sgn(v) for v in post], i, clean


def decode_float(code, llr, max_iters, alpha=0.75):
    """Layered normalized min-sum in float32 scalars, stopping on a zero syndrome."""
    z = code.z
    alpha = np.float32(alpha)
    post = [np.float32(v) for v in llr]
    cols = [[c for c in range(code.n_b) if code.enable[r][c]] for r in range(code.m_b)]
    old = {(r, node, c): np.float32(0) for r in range(code.m_b) for node in range(z) for c in cols[r]}

    for i in range(1, max_iters + 1):
        for r in range(code.m_b):
            for node in range(z):
                var = {c: c * z + (node + int(code.shift[r][c])) % z for c in cols[r]}
                q = {c: post[var[c]] - old[(r, node, c)] for c in cols[r]}
                for c in cols[r]:
                    others = [abs(q[d]) for d in cols[r] if d != c]
                    sign = np.float32(1) if sum(q[d] < 0 for d in cols[r] if d != c) % 2 == 0 else np.float32(-1)
                    old[(r, node, c)] = alpha * min(others) * sign
                for c in cols[r]:
                    post[var[c]] = q[c] + old[(r, node, c)]
        bits = [1 if v < 0 else 0 for v in post]
        if not code.syndrome(np.array(bits, dtype=np.uint8)).any() or i == max_iters:
            return bits, i, not code.syndrome(np.array(bits, dtype=np.uint8)).any()

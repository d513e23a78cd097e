"""Floating-point layered normalized min-sum decoder, the accuracy reference."""

import numpy as np

from .fixed import BatchResult, first_true

ALPHA = 0.75
FAR = 1e30


def decode_batch(code, llr, max_iters, alpha=ALPHA):
    """Decode real-valued LLRs of shape (batch, n) with normalized min-sum.

    Rows are processed in order 0 to m_b - 1 as in the fixed-point decoder.
    The new message is alpha times the smallest other magnitude, with no
    quantization or saturation. A codeword stops after the first iteration
    whose hard decisions have a zero syndrome, or after max_iters.
    """
    llr = np.atleast_2d(np.asarray(llr, dtype=np.float32))
    if llr.shape[1] != code.n:
        raise ValueError("llr length is not n")
    if max_iters < 1:
        raise ValueError("max_iters must be at least 1")
    batch = llr.shape[0]
    z = code.z
    alpha = np.float32(alpha)
    flat = [v.ravel() for v in code.variables]
    weights = [len(c) for c in code.columns]

    post = np.ascontiguousarray(llr.T)
    msg = [np.zeros((w, z, batch), dtype=np.float32) for w in weights]
    live = np.arange(batch)

    bits = np.zeros((batch, code.n), dtype=np.uint8)
    iters = np.full(batch, max_iters, dtype=np.int64)
    converged = np.zeros(batch, dtype=bool)

    for it in range(1, max_iters + 1):
        if not live.size:
            break

        for r, (var, w) in enumerate(zip(flat, weights)):
            q = post[var].reshape(w, z, -1) - msg[r]
            neg = q < 0
            mag = np.abs(q)
            min1 = mag.min(axis=0)
            at_first = first_true(mag == min1)
            min2 = (mag + at_first * np.float32(FAR)).min(axis=0)
            product = np.bitwise_xor.reduce(neg, axis=0)
            sign = np.float32(1.0) - np.float32(2.0) * (neg ^ product)
            pick = at_first.astype(np.float32)
            new = alpha * (min1 * (np.float32(1.0) - pick) + min2 * pick) * sign
            post[var] = (q + new).reshape(w * z, -1)
            msg[r] = new

        # syndrome of the hard decisions
        hard = post < 0
        clean = np.ones(live.size, dtype=bool)
        for var, w in zip(flat, weights):
            clean &= ~np.bitwise_xor.reduce(hard[var].reshape(w, z, -1), axis=0).any(axis=0)

        done = clean if it < max_iters else np.ones(live.size, dtype=bool)
        if done.any():
            out = live[done]
            bits[out] = hard[:, done].T
            iters[out] = it
            converged[out] = clean[done]
            keep = ~done
            live = live[keep]
            post = np.ascontiguousarray(post[:, keep])
            msg = [np.ascontiguousarray(mm[:, :, keep]) for mm in msg]

    return BatchResult(bits, iters, converged)


def decode(code, llr, max_iters, alpha=ALPHA):
    """Decode one codeword of real LLRs; returns a fixed.Result."""
    return decode_batch(code, np.asarray(llr)[None], max_iters, alpha)[0]

"""BPSK over AWGN, the 4-bit LLR quantizer and decoder inputs with puncturing and shortening."""

import numpy as np

from .cut import transmitted_positions

LLR_MIN = -8
LLR_MAX = 7

# Quantizer steps per unit of channel LLR. It is fixed, as in a DSP whose gain
# is set for the operating point rather than tracked per burst. We chose it
# once, as the lowest fixed-point FER of the rate-0.81 code at z=256 and
# 3.05 dB over 4,000 codewords among 0.75, 1.0, 1.25, 1.5 and 2.0 (accuracy.py
# --tune 3.05 --words 4000 gave 0.999, 0.135, 0.012, 0.013 and 0.184).
SCALE = 1.25


def sigma(ebn0_db, rate):
    """Noise standard deviation per real dimension for unit-energy BPSK."""
    return float(np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))))


def bpsk_awgn(rng, bits, ebn0_db, rate):
    """Channel LLRs 2y/sigma^2 for bits sent as +1 (bit 0) and -1 (bit 1)."""
    sd = sigma(ebn0_db, rate)
    bits = np.asarray(bits)
    y = 1.0 - 2.0 * bits + rng.normal(0.0, sd, size=bits.shape)
    return (2.0 / sd**2) * y


def quantize(llr, scale=SCALE):
    """Round llr * scale to the nearest integer (halves up) and saturate to -8..7."""
    q = np.floor(np.asarray(llr) * scale + 0.5)
    return np.clip(q, LLR_MIN, LLR_MAX).astype(np.int8)


def decoder_input(tx_llr, n, k, p, s):
    """Decoder input of length n from the LLRs of the transmitted positions.

    ``tx_llr`` holds n - p - s values in transmission order. Punctured
    positions read 0 and shortened ones +7. Works on a batch in the last axis.
    """
    tx_llr = np.asarray(tx_llr)
    pos = transmitted_positions(n, k, p, s)
    if tx_llr.shape[-1] != len(pos):
        raise ValueError(f"expected {len(pos)} transmitted LLRs, got {tx_llr.shape[-1]}")
    out = np.zeros(tx_llr.shape[:-1] + (n,), dtype=np.int8)
    out[..., k - s:k] = LLR_MAX
    out[..., pos] = tx_llr
    return out


def random_info(rng, code, s=0, batch=None):
    """Random information bits with the last s (shortened) bits at 0."""
    shape = (code.k,) if batch is None else (batch, code.k)
    info = rng.integers(0, 2, size=shape, dtype=np.uint8)
    if s:
        info[..., code.k - s:] = 0
    return info


def noisy_input(rng, code, cw, ebn0_db, p=0, s=0, scale=SCALE):
    """Quantized decoder input for codeword(s) cw sent with puncturing p and shortening s.

    Eb/N0 counts the information bits actually carried, so the rate is
    (k - s) / (n - p - s).
    """
    cw = np.asarray(cw, dtype=np.uint8)
    pos = transmitted_positions(code.n, code.k, p, s)
    rate = (code.k - s) / len(pos)
    tx = quantize(bpsk_awgn(rng, cw[..., pos], ebn0_db, rate), scale)
    return decoder_input(tx, code.n, code.k, p, s)

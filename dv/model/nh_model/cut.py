"""Codeword cut of a burst payload, as in the Codeword cut section of the specification."""

from dataclasses import dataclass

import numpy as np

LANES = 144


@dataclass(frozen=True)
class Cut:
    """How a payload of ``words`` 144-bit words splits into codewords.

    ``full`` codewords carry ``n_tx = n - p - s`` bits each. ``remainder`` is
    the bit count left after them. When it is over ``n - k`` it forms one more
    codeword with shortening ``s_last``, otherwise it is padding and
    ``s_last`` equals ``s``. ``count`` is the number of codewords.
    """

    n: int
    k: int
    p: int
    s: int
    words: int
    n_tx: int
    full: int
    remainder: int
    count: int
    s_last: int

    @property
    def extra(self):
        """Whether the remainder forms a shortened last codeword."""
        return self.count > self.full

    @property
    def valid(self):
        """Whether a grant with this cut is accepted (p + s below k, count above 0)."""
        return self.p + self.s < self.k and self.count > 0

    def shortening(self, index):
        """Effective shortening of codeword ``index``."""
        if not 0 <= index < self.count:
            raise IndexError("codeword index out of range")
        return self.s_last if self.extra and index == self.count - 1 else self.s

    def start(self, index):
        """Payload bit at which codeword ``index`` begins."""
        return index * self.n_tx

    def length(self, index):
        """Payload bits carried by codeword ``index``."""
        return self.n - self.p - self.shortening(index)

    def info_bits(self, index):
        """Information bits delivered for codeword ``index`` (punctured ones included)."""
        return self.k - self.shortening(index)


def cut(n, k, p, s, words):
    """Cut a payload of ``words`` 144-bit words for a code of length n and dimension k."""
    total = LANES * words
    n_tx = n - p - s
    if n_tx <= 0:
        return Cut(n, k, p, s, words, n_tx, 0, total, 0, s)
    full, remainder = divmod(total, n_tx)
    if remainder > n - k:
        return Cut(n, k, p, s, words, n_tx, full, remainder, full + 1, n - p - remainder)
    return Cut(n, k, p, s, words, n_tx, full, remainder, full, s)


def transmitted_positions(n, k, p, s):
    """Codeword positions in transmission order: p to k - s - 1, then k to n - 1."""
    return np.concatenate([np.arange(p, k - s), np.arange(k, n)])


def positions(c, index):
    """Transmitted codeword positions of codeword ``index`` of cut ``c``."""
    return transmitted_positions(c.n, c.k, c.p, c.shortening(index))

"""Reference models of the Niihau-FEC decoder: codes, codeword cut, channel and decoders.

Modules:

* ``codes``: ``Code``, ``r81(z)``, ``r50(z)``, ``random_code``, encoding and syndrome
* ``cut``: ``cut(n, k, p, s, words)`` and the transmitted positions
* ``channel``: BPSK over AWGN, the 4-bit quantizer, decoder inputs
* ``fixed``: the bit-exact fixed-point decoder, ``decode(code, llr, max_iters)``
* ``floatnms``: floating-point normalized min-sum, the accuracy reference
"""

from . import channel, codes, cut, fixed, floatnms

__all__ = ["channel", "codes", "cut", "fixed", "floatnms"]

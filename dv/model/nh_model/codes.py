"""Quasi-cyclic LDPC codes of the team: base graphs, lifting, encoding and syndrome."""

import json
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"
Z_REF = 256


@dataclass
class Code:
    """A lifted quasi-cyclic code as the decoder sees it.

    ``enable[r, c]`` and ``shift[r, c]`` describe block row ``r`` and block
    column ``c``. Check node ``t`` of row ``r`` connects to variable
    ``c * z + (t + shift[r, c]) % z`` of every enabled column, as in the
    Decoder arithmetic section of the interface specification. ``n`` and
    ``k`` are the codeword and information lengths, ``columns[r]`` lists the
    enabled columns of row ``r`` in ascending order, and ``variables[r]`` is
    the (weight, z) array of the variables of its check nodes.

    ``encode`` needs the dual-diagonal parity part of IEEE 802.11n in the last
    ``m_b`` columns (see ``dual_diagonal``) or an identity staircase there
    (see ``staircase``). Codes without either can still be decoded and
    checked with ``syndrome``.
    """

    name: str
    m_b: int
    n_b: int
    z: int
    enable: np.ndarray
    shift: np.ndarray
    middle_row: int = -1
    _h: np.ndarray = field(default=None, repr=False, compare=False)

    def __post_init__(self):
        self.enable = np.asarray(self.enable, dtype=bool)
        self.shift = np.where(self.enable, np.asarray(self.shift, dtype=np.int64), 0)
        if self.enable.shape != (self.m_b, self.n_b) or self.shift.shape != (self.m_b, self.n_b):
            raise ValueError("base graph shape does not match m_b x n_b")
        if np.any(self.shift < 0) or np.any(self.shift >= self.z):
            raise ValueError("shift out of range for z")
        self.columns = [np.flatnonzero(self.enable[r]) for r in range(self.m_b)]
        lanes = np.arange(self.z)
        self.variables = [c[:, None] * self.z + (lanes[None, :] + self.shift[r, c][:, None]) % self.z
                          for r, c in enumerate(self.columns)]

    @property
    def n(self):
        return self.n_b * self.z

    @property
    def k(self):
        return (self.n_b - self.m_b) * self.z

    @property
    def row_weights(self):
        return self.enable.sum(axis=1)

    @property
    def H(self):
        """Parity-check matrix as a dense np.uint8 array of (m_b * z, n)."""
        if self._h is None:
            h = np.zeros((self.m_b * self.z, self.n), dtype=np.uint8)
            for r, var in enumerate(self.variables):
                checks = r * self.z + np.arange(self.z)
                h[np.repeat(checks, len(var)), var.T.ravel()] = 1
            self._h = h
        return self._h

    def H_gf2(self):
        """Parity-check matrix over GF(2) from the galois package."""
        # galois is imported here, because its import costs every simulation
        # about 1.5 s of CPU and only the model's own checks use it
        import galois

        return galois.GF2(self.H)

    def base_matrix(self):
        """Base graph with -1 for a zero block and the shift otherwise."""
        return np.where(self.enable, self.shift, -1)

    def dual_diagonal(self):
        """Whether the last m_b columns have the IEEE 802.11n parity structure."""
        m, kb = self.m_b, self.n_b - self.m_b
        if not 0 < self.middle_row < m - 1:
            return False
        want = np.zeros((m, m), dtype=bool)
        want[[0, self.middle_row, m - 1], 0] = True
        for j in range(1, m):
            want[j - 1, j] = want[j, j] = True
        sh = self.shift[:, kb:]
        return (np.array_equal(self.enable[:, kb:], want)
                and sh[0, 0] == sh[m - 1, 0] and sh[self.middle_row, 0] == 0
                and not np.any(sh[:, 1:][want[:, 1:]]))

    def staircase(self):
        """Whether parity column j of the last m_b is enabled in rows j and j + 1 only, with shift 0."""
        m, kb = self.m_b, self.n_b - self.m_b
        want = np.zeros((m, m), dtype=bool)
        for j in range(m):
            want[j:j + 2, j] = True
        return np.array_equal(self.enable[:, kb:], want) and not np.any(self.shift[:, kb:])

    def encode(self, info):
        """Systematic codeword(s) for info bits of shape (k,) or (batch, k), np.uint8."""
        stairs = self.staircase()
        if not stairs and not self.dual_diagonal():
            raise ValueError(f"code {self.name} has neither a dual-diagonal nor a staircase parity part")
        info = np.asarray(info, dtype=np.uint8)
        single = info.ndim == 1
        info = np.atleast_2d(info)
        batch = info.shape[0]
        if info.shape[1] != self.k:
            raise ValueError("info length is not k")
        m, kb, z = self.m_b, self.n_b - self.m_b, self.z
        blocks = info.reshape(batch, kb, z)
        lanes = np.arange(z)

        # row sums of the information part
        lam = np.zeros((batch, m, z), dtype=np.uint8)
        for r in range(m):
            for c in self.columns[r][self.columns[r] < kb]:
                lam[:, r] ^= blocks[:, c, (lanes + self.shift[r, c]) % z]

        # Row r of a staircase checks parity blocks r - 1 and r, so each
        # parity block is the running sum of the row sums.
        if stairs:
            parity = np.bitwise_xor.accumulate(lam, axis=1)
            cw = np.concatenate([info, parity.reshape(batch, m * z)], axis=1)
            return cw[0] if single else cw

        # back substitution
        a = self.shift[0, kb]
        parity = np.zeros((batch, m, z), dtype=np.uint8)
        parity[:, 0] = np.bitwise_xor.reduce(lam, axis=1)
        p0_rot = parity[:, 0, (lanes + a) % z]
        parity[:, 1] = lam[:, 0] ^ p0_rot
        for r in range(1, m - 1):
            parity[:, r + 1] = lam[:, r] ^ parity[:, r]
            if r == self.middle_row:
                parity[:, r + 1] ^= parity[:, 0]

        cw = np.concatenate([info, parity.reshape(batch, m * z)], axis=1)
        return cw[0] if single else cw

    def syndrome(self, cw):
        """Syndrome of hard bits, shape (m_b * z,) or (batch, m_b * z), zero for a codeword."""
        cw = np.asarray(cw, dtype=np.uint8)
        single = cw.ndim == 1
        cw = np.atleast_2d(cw)
        s = np.stack([np.bitwise_xor.reduce(cw[:, var], axis=1) for var in self.variables], axis=1)
        s = s.reshape(cw.shape[0], self.m_b * self.z)
        return s[0] if single else s


def from_base(name, base, z, z_ref=Z_REF, middle_row=-1):
    """Lift a -1/shift base matrix defined at z_ref to z, with shifts reduced as h mod z."""
    base = np.asarray(base)
    if z_ref % z:
        raise ValueError("z must divide z_ref")
    enable = base >= 0
    shift = np.where(enable, base % z, 0)
    return Code(name, base.shape[0], base.shape[1], z, enable, shift, middle_row)


def load(name, z):
    """Code `name` from its committed base graph in the test cases, lifted to z."""
    record = json.loads((CASES / f"{name}.json").read_text())
    return from_base(record["name"], record["base"], z, record["z_ref"], record["middle_row"])


def r81(z=256):
    """The team's rate-0.81 code: 12 x 64 base graph, K = 52z, N = 64z.

    Shifts are defined at z = 256 and reduced as h mod z, so the code has no
    4-cycle at any z from 16 to 256.
    """
    return load("r81", z)


def r50(z=256):
    """The team's rate-1/2 code for puncturing and shortening: 8 x 16 base graph.

    Its first two columns have degree 6 and are the ones to puncture
    (p = 2z gives rate 0.57). Shifts are reduced as for r81.
    """
    return load("r50", z)


def random_code(rng, m_b, n_b, z, max_weight=24, name="random"):
    """A random dual-diagonal code with row weights from 2 to max_weight.

    Information columns get degree 2 to 4 where the row weight bound allows it,
    so n_b must leave room for them. The code has no girth guarantee and is
    meant for decoder tests.
    """
    if not 4 <= m_b < n_b:
        raise ValueError("need 4 <= m_b < n_b")
    kb = n_b - m_b
    middle = int(rng.integers(1, m_b - 1))
    enable = np.zeros((m_b, n_b), dtype=bool)
    shift = np.zeros((m_b, n_b), dtype=np.int64)
    enable[[0, middle, m_b - 1], kb] = True
    shift[[0, m_b - 1], kb] = int(rng.integers(1, z))
    for j in range(1, m_b):
        enable[j - 1, kb + j] = enable[j, kb + j] = True
    for c in range(kb):
        room = np.flatnonzero(enable.sum(axis=1) < max_weight)
        if len(room) < 2:
            raise ValueError("row weight bound too small for n_b")
        degree = int(rng.integers(2, min(4, len(room)) + 1))
        rows = rng.choice(room, size=degree, replace=False)
        enable[rows, c] = True
        shift[rows, c] = rng.integers(0, z, size=degree)
    return Code(name, m_b, n_b, z, enable, shift, middle)


def staircase_code(rng, m_b, n_b, z, degree=3, name="staircase"):
    """A code with an identity staircase in the parity columns and degree entries in every information column.

    Shifts are drawn at Z_REF and reduced as h mod z, so the same rng state
    gives the same graph at every z. Each information column takes the
    rows that have the fewest entries so far, ties broken at random.
    """
    kb = n_b - m_b
    base = -np.ones((m_b, n_b), dtype=np.int64)
    for j in range(m_b):
        base[j:j + 2, kb + j] = 0
    weight = np.zeros(m_b)
    for c in range(kb):
        rows = np.argsort(weight + rng.random(m_b) * 0.5)[:degree]
        weight[rows] += 1
        base[rows, c] = rng.integers(0, Z_REF, size=degree)
    return from_base(name, base, z)


def has_four_cycle(code):
    """True when the lifted graph has a cycle of length 4."""
    for r1 in range(code.m_b):
        for r2 in range(r1 + 1, code.m_b):
            both = np.flatnonzero(code.enable[r1] & code.enable[r2])
            d = (code.shift[r1, both] - code.shift[r2, both]) % code.z
            if len(np.unique(d)) < len(d):
                return True
    return False


def check_with_galois(code, codewords):
    """H c = 0 over GF(2) for each codeword, computed with galois."""
    import galois

    h = code.H_gf2()
    return [not np.any(h @ galois.GF2(np.asarray(c, dtype=np.uint8))) for c in codewords]

import numpy as np
import pytest

import literal
from nh_model import channel, codes, cut, floatnms


def test_specification_example_padding():
    c = cut.cut(4096, 3328, 0, 128, 60)
    assert (c.n_tx, c.full, c.remainder, c.count) == (3968, 2, 704, 2)
    assert not c.extra and c.s_last == 128


def test_specification_example_short_last_codeword():
    c = cut.cut(4096, 3328, 0, 128, 61)
    assert (c.full, c.remainder, c.count, c.s_last) == (2, 848, 3, 3248)
    assert c.shortening(2) == 3248 and c.shortening(1) == 128
    last = cut.positions(c, 2)
    assert len(last) == 848
    assert np.sum(last < 3328) == 80
    assert c.info_bits(2) == 80


def test_remainder_exactly_parity_length_is_padding():
    n, k = 1024, 512
    c = cut.cut(n, k, 0, 16, 7)
    assert c.count == 1 and c.remainder == 7 * 144 - 1008
    assert cut.cut(n, k, 0, 0, 1).count == 0
    assert not cut.cut(n, k, 0, 0, 1).valid


@pytest.mark.parametrize("seed_name", ["cut-random-a", "cut-random-b"])
def test_random_cuts_cover_the_payload(seed_name):
    rng = np.random.default_rng(list(seed_name.encode()))
    for _ in range(500):
        z = int(rng.choice([16, 64, 256]))
        n_b = int(rng.integers(8, 65))
        m_b = int(rng.integers(4, min(12, n_b - 1) + 1))
        n, k = n_b * z, (n_b - m_b) * z
        p = int(rng.integers(0, k // 4))
        s = int(rng.integers(0, k - p))
        c = cut.cut(n, k, p, s, int(rng.integers(1, 400)))
        used = sum(c.length(i) for i in range(c.count))
        assert used <= 144 * c.words
        assert 144 * c.words - used == (0 if c.extra else c.remainder)
        if c.extra:
            assert c.remainder > n - k and c.length(c.count - 1) == c.remainder
            assert c.s_last >= s
        for i in range(c.count):
            assert len(cut.positions(c, i)) == c.length(i)
            assert c.start(i) == i * c.n_tx


def test_transmitted_positions_order():
    pos = cut.transmitted_positions(20, 12, 2, 3)
    assert pos.tolist() == [2, 3, 4, 5, 6, 7, 8, 12, 13, 14, 15, 16, 17, 18, 19]


def test_quantizer_rounds_and_saturates():
    q = channel.quantize(np.array([-100.0, -8.6, -7.5, -0.5, -0.49, 0.49, 0.5, 6.49, 6.5, 100.0]), 1.0)
    assert q.tolist() == [-8, -8, -7, 0, 0, 0, 1, 6, 7, 7]
    assert q.dtype == np.int8
    assert channel.quantize(np.array([2.0]), 0.5).tolist() == [1]


def test_decoder_input_places_positions():
    n, k, p, s = 20, 12, 2, 3
    tx = np.arange(1, n - p - s + 1) % 7 - 3
    out = channel.decoder_input(tx, n, k, p, s)
    assert out[:p].tolist() == [0, 0]
    assert out[k - s:k].tolist() == [7, 7, 7]
    assert out[cut.transmitted_positions(n, k, p, s)].tolist() == tx.tolist()


def test_channel_statistics():
    rng = np.random.default_rng(5)
    ebn0, rate = 3.0, 0.8125
    sd = channel.sigma(ebn0, rate)
    assert sd == pytest.approx(np.sqrt(1 / (2 * rate * 10 ** 0.3)))
    llr = channel.bpsk_awgn(rng, np.zeros(200000, dtype=np.uint8), ebn0, rate)
    mean = 2 / sd**2
    assert llr.mean() == pytest.approx(mean, rel=0.01)
    assert llr.var() == pytest.approx(2 * mean, rel=0.02)


def test_float_decoder_corrects_and_stops():
    rng = np.random.default_rng(6)
    code = codes.r81(64)
    cw = code.encode(channel.random_info(rng, code, batch=10))
    clean = floatnms.decode_batch(code, np.where(cw == 1, -5.0, 5.0), 10)
    assert np.all(clean.iters == 1) and clean.converged.all()
    llr = channel.bpsk_awgn(rng, cw, 4.5, code.k / code.n)
    result = floatnms.decode_batch(code, llr, 16)
    assert np.any((llr < 0) != cw)
    assert result.converged.all() and np.array_equal(result.bits, cw)


def test_float_decoder_one_row_by_hand():
    # Row 0 joins columns 0 to 2 with zero shifts. With inputs 2, -3 and 5 and
    # alpha 0.75, column 0 gets -2.25 (posterior -0.25) and column 1 gets +1.5
    # (posterior -1.5), so both decide 1 after one iteration.
    base = np.array([[0, 0, 0, -1, -1], [-1, -1, 0, 0, -1], [-1, -1, -1, 0, 0]])
    code = codes.from_base("hand", base, 16)
    llr = np.zeros((1, code.n))
    llr[0, 0:16], llr[0, 16:32], llr[0, 32:48] = 2.0, -3.0, 5.0
    llr[0, 48:] = 10.0
    result = floatnms.decode_batch(code, llr, 1)
    assert result.bits[0, :32].tolist() == [1] * 32
    assert not result.bits[0, 32:].any()
    assert result.iters[0] == 1 and result.converged[0]


@pytest.mark.parametrize("ebn0_db", [2.0, 3.0])
def test_float_decoder_matches_literal_reading(ebn0_db):
    rng = np.random.default_rng(int(ebn0_db * 10) + 100)
    code = codes.r81(16)
    cw = code.encode(channel.random_info(rng, code, batch=4))
    llr = channel.bpsk_awgn(rng, cw, ebn0_db, code.k / code.n).astype(np.float32)
    batch = floatnms.decode_batch(code, llr, 6)
    for i in range(len(llr)):
        bits, iters, converged = literal.decode_float(code, llr[i], 6)
        assert (batch.iters[i], batch.converged[i]) == (iters, converged)
        assert np.array_equal(batch.bits[i], np.array(bits, dtype=np.uint8))

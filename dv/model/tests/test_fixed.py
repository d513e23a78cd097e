import numpy as np
import pytest

import literal
from nh_model import channel, codes, fixed


def noisy_inputs(rng, code, count, ebn0_db):
    cw = code.encode(channel.random_info(rng, code, batch=count))
    return cw, channel.noisy_input(rng, code, cw, ebn0_db)


def assert_same(result, expected):
    bits, iters, converged = expected
    assert result.iters == iters
    assert result.converged == converged
    assert np.array_equal(result.bits, np.array(bits, dtype=np.uint8))


@pytest.mark.parametrize("ebn0_db", [1.5, 2.5, 3.5])
def test_matches_literal_reading_on_r81(ebn0_db):
    rng = np.random.default_rng(int(ebn0_db * 10))
    code = codes.r81(16)
    _, llr = noisy_inputs(rng, code, 6, ebn0_db)
    batch = fixed.decode_batch(code, llr, 10)
    for i, word in enumerate(llr):
        assert_same(batch[i], literal.decode(code, word, 10))


@pytest.mark.parametrize("seed_name", ["literal-random-a", "literal-random-b"])
def test_matches_literal_reading_on_random_codes(seed_name):
    rng = np.random.default_rng(list(seed_name.encode()))
    for _ in range(6):
        m_b = int(rng.integers(4, 13))
        code = codes.random_code(rng, m_b, int(rng.integers(m_b + 2, 3 * m_b)), 16)
        llr = rng.integers(-8, 8, size=(2, code.n)).astype(np.int8)
        iters = int(rng.integers(1, 9))
        batch = fixed.decode_batch(code, llr, iters)
        for i, word in enumerate(llr):
            assert_same(batch[i], literal.decode(code, word, iters))


def test_matches_literal_reading_with_ties_and_saturation():
    # Values from a small set make equal magnitudes common, and +-7 inputs
    # drive posteriors into saturation within a few iterations.
    rng = np.random.default_rng(list(b"ties-and-saturation"))
    code = codes.r50(16)
    llr = rng.choice(np.array([-7, -1, 0, 1, 7], dtype=np.int8), size=(4, code.n))
    batch = fixed.decode_batch(code, llr, 12)
    for i, word in enumerate(llr):
        assert_same(batch[i], literal.decode(code, word, 12))


def test_clean_codeword_stops_after_one_iteration():
    rng = np.random.default_rng(11)
    code = codes.r81(32)
    cw = code.encode(channel.random_info(rng, code))
    llr = np.where(cw == 1, -7, 7).astype(np.int8)
    result = fixed.decode(code, llr, 16)
    assert (result.iters, result.converged) == (1, True)
    assert np.array_equal(result.bits, cw)


def test_all_zero_input_is_clean():
    code = codes.r50(16)
    result = fixed.decode(code, np.zeros(code.n, dtype=np.int8), 5)
    assert (result.iters, result.converged) == (1, True)
    assert not result.bits.any()


def test_noisy_codewords_are_corrected():
    rng = np.random.default_rng(12)
    code = codes.r81(64)
    cw, llr = noisy_inputs(rng, code, 20, 4.5)
    assert np.any((llr < 0) != cw)
    result = fixed.decode_batch(code, llr, 16)
    assert result.converged.all()
    assert np.array_equal(result.bits, cw)
    assert not code.syndrome(result.bits).any()


def test_batch_equals_single():
    rng = np.random.default_rng(13)
    code = codes.r81(16)
    _, llr = noisy_inputs(rng, code, 12, 3.0)
    batch = fixed.decode_batch(code, llr, 8)
    assert 0 < batch.converged.sum() < len(llr)
    for i, word in enumerate(llr):
        single = fixed.decode(code, word, 8)
        assert single.iters == batch.iters[i] and single.converged == batch.converged[i]
        assert np.array_equal(single.bits, batch.bits[i])


def test_cap_result_is_prefix_of_longer_run():
    # A codeword that is still running at n iterations must give the same
    # result as a run stopped by a cap of n.
    rng = np.random.default_rng(14)
    code = codes.r81(16)
    _, llr = noisy_inputs(rng, code, 8, 1.5)
    long_run = fixed.decode_batch(code, llr, 20)
    for i in np.flatnonzero(long_run.iters > 5):
        short = fixed.decode(code, llr[i], 5)
        assert short.iters == 5 and not short.converged
        assert_same(short, literal.decode(code, llr[i], 5))


def test_converged_output_has_zero_syndrome():
    rng = np.random.default_rng(15)
    code = codes.r81(16)
    _, llr = noisy_inputs(rng, code, 40, 2.5)
    result = fixed.decode_batch(code, llr, 16)
    assert result.converged.any()
    assert not code.syndrome(result.bits[result.converged]).any()


def test_punctured_and_shortened_input():
    rng = np.random.default_rng(16)
    code = codes.r50(64)
    p, s = 2 * 64, 100
    cw = code.encode(channel.random_info(rng, code, s=s, batch=10))
    llr = channel.noisy_input(rng, code, cw, 3.0, p=p, s=s)
    assert not llr[:, :p].any()
    assert np.all(llr[:, code.k - s:code.k] == 7)
    result = fixed.decode_batch(code, llr, 20)
    assert result.converged.all()
    assert np.array_equal(result.bits, cw)


def test_input_range_checked():
    code = codes.r50(16)
    with pytest.raises(ValueError):
        fixed.decode(code, np.full(code.n, 8), 4)
    with pytest.raises(ValueError):
        fixed.decode(code, np.zeros(code.n - 1, dtype=int), 4)


def test_corrected_bits_counts_transmitted_positions():
    code = codes.r50(16)
    llr = np.full(code.n, 3, dtype=np.int8)
    bits = np.zeros(code.n, dtype=np.uint8)
    p, s = 16, 20
    bits[[0, 5, p, code.k - s - 1, code.k - s, code.k, code.n - 1]] = 1
    assert fixed.corrected_bits(code, llr, bits, p, s) == 4

import json
import subprocess
import sys

import galois
import numpy as np
import pytest

from nh_model import channel, codes

Z_SIZES = [16, 32, 64, 128, 256]


@pytest.mark.parametrize("name", ["r81", "r50"])
def test_committed_base_graphs_match_generator(name, tmp_path):
    script = codes.CASES / "gen_codes.py"
    subprocess.run([sys.executable, str(script), str(tmp_path)], check=True, capture_output=True)
    assert (tmp_path / f"{name}.json").read_text() == (codes.CASES / f"{name}.json").read_text()


def test_r81_geometry():
    code = codes.r81(256)
    assert (code.m_b, code.n_b, code.z) == (12, 64, 256)
    assert (code.n, code.k) == (16384, 13312)
    assert code.k / code.n == 0.8125
    assert 2 <= code.row_weights.min() and code.row_weights.max() <= 24
    assert code.dual_diagonal()


def test_r50_geometry():
    code = codes.r50(64)
    assert (code.m_b, code.n_b) == (8, 16)
    assert (code.n, code.k) == (1024, 512)
    assert 2 <= code.row_weights.min() and code.row_weights.max() <= 24
    assert code.dual_diagonal()


@pytest.mark.parametrize("name", ["r81", "r50"])
@pytest.mark.parametrize("z", Z_SIZES)
def test_no_four_cycles(name, z):
    assert not codes.has_four_cycle(codes.load(name, z))


def test_four_cycle_check_finds_one():
    base = -np.ones((4, 6), dtype=int)
    base[0, 0], base[0, 1], base[1, 0], base[1, 1] = 3, 5, 7, 9
    base[2:, 2:] = 0
    assert codes.has_four_cycle(codes.from_base("loop", base, 16))


@pytest.mark.parametrize("z", Z_SIZES)
def test_shift_rule_is_mod_z(z):
    record = json.loads((codes.CASES / "r81.json").read_text())
    base = np.array(record["base"])
    code = codes.r81(z)
    assert np.array_equal(code.base_matrix(), np.where(base >= 0, base % z, -1))


@pytest.mark.parametrize("name", ["r81", "r50"])
@pytest.mark.parametrize("z", Z_SIZES)
def test_encode_gives_codewords(name, z):
    rng = np.random.default_rng(z)
    code = codes.load(name, z)
    info = channel.random_info(rng, code, batch=8)
    cw = code.encode(info)
    assert cw.dtype == np.uint8 and cw.shape == (8, code.n)
    assert np.array_equal(cw[:, :code.k], info)
    assert not code.syndrome(cw).any()


@pytest.mark.parametrize("name", ["r81", "r50"])
@pytest.mark.parametrize("z", [16, 32])
def test_encode_checked_with_galois(name, z):
    rng = np.random.default_rng(7)
    code = codes.load(name, z)
    cw = code.encode(channel.random_info(rng, code, batch=4))
    assert all(codes.check_with_galois(code, cw))

    # a full-rank H makes the systematic encoding unique
    assert np.linalg.matrix_rank(code.H_gf2()) == code.m_b * z


def test_syndrome_matches_galois_on_noise():
    rng = np.random.default_rng(3)
    code = codes.r50(16)
    word = rng.integers(0, 2, code.n, dtype=np.uint8)
    expected = code.H_gf2() @ galois.GF2(word)
    assert np.array_equal(code.syndrome(word), np.asarray(expected, dtype=np.uint8))


def test_single_bit_error_is_detected():
    rng = np.random.default_rng(4)
    code = codes.r81(64)
    cw = code.encode(channel.random_info(rng, code))
    for pos in rng.choice(code.n, 20, replace=False):
        bad = cw.copy()
        bad[pos] ^= 1
        assert code.syndrome(bad).any()


@pytest.mark.parametrize("seed_name", ["random-code-a", "random-code-b", "random-code-c"])
def test_random_codes_encode(seed_name):
    rng = np.random.default_rng(list(seed_name.encode()))
    for _ in range(10):
        m_b = int(rng.integers(4, 13))
        n_b = int(rng.integers(m_b + 2, min(64, 5 * m_b) + 1))
        z = int(rng.choice([16, 32, 64]))
        code = codes.random_code(rng, m_b, n_b, z)
        assert 2 <= code.row_weights.min() and code.row_weights.max() <= 24
        cw = code.encode(channel.random_info(rng, code, batch=3))
        assert not code.syndrome(cw).any()
    assert all(codes.check_with_galois(code, cw))


@pytest.mark.parametrize("z", [16, 64, 256])
def test_staircase_code_encodes(z):
    code = codes.staircase_code(np.random.default_rng(list(b"staircase")), 12, 64, z)
    assert code.staircase() and not code.dual_diagonal()
    assert np.all(code.enable[:, :code.n_b - code.m_b].sum(axis=0) == 3)
    assert 2 <= code.row_weights.min() and code.row_weights.max() <= 24
    rng = np.random.default_rng(z)
    cw = code.encode(channel.random_info(rng, code, batch=3))
    assert not code.syndrome(cw).any()
    if z == 16:
        assert all(codes.check_with_galois(code, cw))


def test_bad_shift_refused():
    base = np.zeros((4, 8), dtype=int)
    with pytest.raises(ValueError):
        codes.Code("bad", 4, 8, 16, base >= 0, base + 16)

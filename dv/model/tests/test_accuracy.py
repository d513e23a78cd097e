import pytest

import accuracy


def test_crossing_interpolates_in_log_fer():
    low = {"ebn0": 3.0, "fer": 0.02}
    high = {"ebn0": 3.1, "fer": 0.005}
    assert accuracy.crossing(low, high) == pytest.approx(3.05)


def test_crossing_at_a_measured_point():
    low = {"ebn0": 2.9, "fer": 0.01}
    high = {"ebn0": 2.95, "fer": 0.001}
    assert accuracy.crossing(low, high) == pytest.approx(2.9)


def test_grid_points():
    assert accuracy.grid(61) == 3.05
    assert accuracy.grid(58) == 2.9

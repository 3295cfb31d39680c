import pytest

from jtp.model.jtp_model import BuildConfig
from jtp_top import run_jtp

# builds at the corners of the parameter ranges that the other tests leave out (links 8 to 16,
# even, and top-K depth 4 to 8), and between them, so every link count and every depth is built
CORNERS = {
    "l8_k8": BuildConfig(8, 8),
    "l16_k4": BuildConfig(16, 4),
    "l10_k5": BuildConfig(10, 5),
    "l12_k7": BuildConfig(12, 7),
    "l14_k5": BuildConfig(14, 5),
}
SEEDS = {"l8_k8": 231, "l16_k4": 233, "l10_k5": 235, "l12_k7": 237, "l14_k5": 239}


@pytest.mark.parametrize("build", list(CORNERS))
def test_corner_random(build):
    run_jtp("test_jtp_top_random", "random_traffic", CORNERS[build], seed=SEEDS[build])


@pytest.mark.parametrize("build", list(CORNERS))
def test_corner_cases(build):
    run_jtp("test_jtp_top_processing", "all_cases", CORNERS[build])


@pytest.mark.parametrize("build", list(CORNERS))
def test_corner_strobes(build):
    run_jtp("test_jtp_top_strobes", "strobe_runs", CORNERS[build])


@pytest.mark.parametrize("build", list(CORNERS))
def test_corner_registers(build):
    run_jtp("test_jtp_top_registers", "reset_values", CORNERS[build])

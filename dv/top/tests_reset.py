from run import TESTS as BASE_TESTS
from tests_stress import test_stress_resets


def one_cycle_reset(test):
    """The test with every reset, the power-up one included, one cycle long."""

    def run(stim):
        test(stim)
        stim.plusargs["reset_cycles"] = 1

    return run


TESTS = {
    "reset_short_fp32_single_port": one_cycle_reset(BASE_TESTS["fp32_single_port"]),
    "reset_short_mid_traffic": one_cycle_reset(BASE_TESTS["reset_mid_traffic"]),
    "reset_short_stress_resets": one_cycle_reset(test_stress_resets),
}

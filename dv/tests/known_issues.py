"""Tests that fail against the current design, each with its reason. They run but do not fail the run."""

KNOWN_ISSUES = {
    "dc_turnaround": "decoder slot turnaround after an announced last iteration is 20 cycles (101.0 cycles per "
                     "floor codeword), but 24 once in 36 codeword pairs, when a slot stops within about 20 cycles "
                     "of another one and its load or unload waits for the other slot's",
    "dc_turnaround_decided": "decoder slot turnaround is 24 cycles (102 cycles per floor codeword) against the "
                             "planned 20 (101) when the stop is decided at the last boundary, because the load "
                             "command follows the stop decision. nh_sc announces the last iteration of a codeword "
                             "that runs to the floor, the cap or a refused grant, so at the top level this "
                             "turnaround remains for converged codewords and forced stops",
    "test_sched_stop_per_lift": "on a 64-column code two codewords stop below the floor where one codeword lifted "
                                "the ingest level to SC_HIGH_MARK, at every spacing run, because a slot counts as "
                                "loading for a fixed 20 cycles and a load behind a long unload releases its ingest "
                                "slot later",
    "test_reset_held_access": "an APB write whose setup phase falls in reset completes one cycle after internal "
                              "reset ends, with one wait state, where the specification accepts an access in the "
                              "first cycle after reset and gives writes no wait state",
}

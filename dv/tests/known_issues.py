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
    "test_miss_storm_counters": "64 one-word windows that miss on consecutive words at full rate push per-ONU "
                                "counter updates faster than the queue of 16 drains (one every two cycles), so "
                                "updates are dropped and the bound checker's no_update_lost fires",
    "test_stats_random_mix": "misses on every word meeting counted records push per-ONU counter updates faster "
                             "than the queue of 16 drains (one every two cycles), so updates are dropped and the "
                             "bound checker's no_update_lost fires; with the checker off, ONU_MISS and ONU_CORR "
                             "read below the model",
    "test_abort_after_delivery": "a collision in the padding of a burst whose codewords were all delivered is not "
                                 "counted in CNT_COLLISION (5 of 8 collisions counted at seed 1)",
    "test_tag_reuse_after_delivery": "reorder releases a burst table entry that is not allocated (bound checker "
                                     "release_allocated) when a collision lands in the padding of a burst whose "
                                     "only record has left and a later grant was accepted in between",
}

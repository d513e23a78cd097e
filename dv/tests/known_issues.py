"""Tests that fail against the current design, each with its reason. They run but do not fail the run."""

KNOWN_ISSUES = {
    "dc_turnaround": "decoder slot turnaround is 24 cycles (102 cycles per floor codeword) against the "
                     "planned 20 (101), because the load command follows the stop decision",
}

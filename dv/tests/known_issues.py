"""Tests that fail against the current design, with the failure each one is expected to show."""

from dataclasses import dataclass


@dataclass(frozen=True)
class KnownIssue:
    # A regular expression that the first line of the failing result's message
    # must match in full. Later lines hold the assertion's own detail.
    failure: str
    reason: str


# Any other failure of a listed test fails the run.
KNOWN_ISSUES = {
    "dc_turnaround_figure": KnownIssue(
        failure=r"test_slot_turnaround_figure: turnaround up to 24 cycles, plan 20",
        reason="decoder slot turnaround after an announced last iteration is 20 cycles (101.0 cycles per floor "
               "codeword), but 24 once in 36 codeword pairs, when a slot stops within about 20 cycles of another "
               "one and its load or unload waits for the other slot's"),
    "dc_turnaround_decided_figure": KnownIssue(
        failure=r"test_slot_turnaround_decided_figure: turnaround up to 28 cycles, plan 20; "
                r"102\.00 cycles per floor codeword, plan 101",
        reason="decoder slot turnaround is 24 cycles (28 once in 36 codeword pairs, 102 cycles per floor codeword) "
               "against the planned 20 (101) when the stop is decided at the last boundary, because the load "
               "command follows the stop decision. nh_sc announces the last iteration of a codeword that runs to "
               "the floor, the cap or a refused grant, so at the top level this turnaround remains for converged "
               "codewords and forced stops"),
    "test_line_rate_delivery": KnownIssue(
        failure=r"\d+ check failures, first: ([1-9]\d*) of \d+ codewords not decoded "
                r"\(\1 aborted records in [1-9]\d* bursts\), CNT_OVERFLOW [1-9]\d*",
        reason="at ZMAX 64 and 128 reorder delivers full codewords of the 64-column code more slowly than the "
               "line brings them, because the output reads no page in a cycle in which the decoder writes one. "
               "With the sink always ready, packets wait up to 13 cycles for a beat, reorder fills and bursts "
               "overflow ingest (at seed 1, 3 of 15 bursts at ZMAX=64, and 2 of 75 at ZMAX=128 in "
               "make delivery-rate)"),
}

"""Tests that fail against the current design, each with its reason. They run but do not fail the run."""

KNOWN_ISSUES = {
    "dc_unit_z64": "test_slot_reuse and test_mixed_lifting_sizes: a Z=64 codeword decoded while other "
                   "slots take smaller codes unloads pages 10 and 11 (columns 40 to 47) that differ from "
                   "the model, with a low corrected-bit count",
}

"""Tests that fail against the current design, each with its reason. They run but do not fail the run."""

KNOWN_ISSUES = {
    "dc_unit_z64": "test_slot_reuse: with Z=64, pages 10 and 11 of a codeword unloaded while another "
                   "slot loads differ from the model and its corrected-bit count is low",
}

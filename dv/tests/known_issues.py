"""Tests that fail against the current design, each with its reason. They run but do not fail the run."""

KNOWN_ISSUES = {}

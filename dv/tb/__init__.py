"""Top-level cocotb environment of Niihau-FEC."""

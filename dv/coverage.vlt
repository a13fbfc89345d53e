`verilator_config

// Coverage exclusions. Each entry carries its reason on the line above it.

// Cover points that no configuration of the regression can reach, one a line
// as "point NAME REASON". dv/coverage_report.py reads these lines.
// point bry_unpack_sva.c_b_full At most MaxOutstanding (64) writes are open and the subordinate port holds one response while BREADY is low, so the B queue (QueueDepth 64) never holds more than 63

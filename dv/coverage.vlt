`verilator_config

// Coverage exclusions. Each entry carries its reason on the line above it.

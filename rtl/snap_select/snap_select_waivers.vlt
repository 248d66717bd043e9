`verilator_config
// Lint waivers for snap-select, each with its reason.

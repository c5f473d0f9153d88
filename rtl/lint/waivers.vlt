`verilator_config
// Lint waivers for verilator -Wall, each with its reason

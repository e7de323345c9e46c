`verilator_config
// Lint waivers of the shipped builds, each with its reason

`verilator_config
// Lint waivers. Each names the rule, the files and the reason.

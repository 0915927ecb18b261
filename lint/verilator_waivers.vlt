`verilator_config
// Lint waivers of Itasca-ESW for Verilator -Wall. Each waiver names one rule, one file and,
// where the cause is a single construct, its lines, with the reason in a comment above it.

`verilator_config

// Waive unused include constants
// Every module includes the shared size and code files whole and reads only
// the constants it needs. The waiver matches the BZA_ prefix of those
// constants alone, so a module's own unused localparams are still reported.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'BZA_*'"

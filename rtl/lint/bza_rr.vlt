`verilator_config

// Waive unused include constants
// Every module includes the shared size and code files whole and reads only
// the constants it needs. The waiver matches the BZA_ prefix of those
// constants alone, so a module's own unused localparams are still reported.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'BZA_*'"

// Waive the decode kind at the decoder
// Hard and soft decodes run the same arithmetic, and the loader has already
// mapped the channel values, so the decoder takes the kind only with the
// start handshake.
lint_off -rule UNUSEDSIGNAL -file "*/bza_rr_ldpc.v" -match "Signal is not used: 'ld_start_soft'"

`verilator_config

// Waive unused include constants
// Every module includes the shared size and code files whole and reads only
// the constants it needs. The waiver matches the BZA_ prefix of those
// constants alone, so a module's own unused localparams are still reported.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'BZA_*'"

// Waive the aligned low bits in the scanner
// P2L_BUF and every L2P_BASE are 4 KiB aligned and SB_PAGES is a multiple of
// 32, so the scanner and its checker read only the bits above those.
lint_off -rule UNUSEDSIGNAL -file "*/bza_gc_scan.v" -match "Bits of signal are not used: 'cr_sb_pages'[4:0]"
lint_off -rule UNUSEDSIGNAL -file "*/bza_gc_scan.v" -match "Bits of signal are not used: 'cr_p2l_buf'[11:0]"
lint_off -rule UNUSEDSIGNAL -file "*/bza_gc_scan_chk.sv" -match "Bits of signal are not used: 'cr_p2l_buf'[11:0]"
lint_off -rule UNUSEDSIGNAL -file "*/bza_gc_scan.v" -match "Bits of signal are not used: 'cr_l2p_base'*"

// Waive the scanner's queue status
// Room in the beat and mover queues is reserved before each read, so their
// readies and counts are read only by the checker.
lint_off -rule UNUSEDSIGNAL -file "*/bza_gc_scan.v" -match "Signal is not used: 'unused_status'"

`verilator_config

// Interface fields kept for checkers, software-visible copies and other
// configurations; a given link's consumer may leave some of them unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bdg_*_if.sv"

// Package constants shared with the register header and the testbenches
lint_off -rule UNUSEDPARAM -file "*rtl/common/bdg_pkg.sv"

// The combiner's record port and the record inside its link share a name
lint_off -rule VARHIDDEN -file "*rtl/common/bdg_cmb_rec_if.sv"

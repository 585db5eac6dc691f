`verilator_config
// The package holds constants for every unit and the register header, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/gfh_pkg.sv"
// Package functions take whole records and use only some fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gfh_pkg.sv"
// Each section table instance leaves the port of the other direction open (DL has no section list, UL no counts).
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/gfh_top.sv"
// A size parameter takes the name of the package constant it defaults to, so formal builds can shrink it without other edits.
lint_off -rule VARHIDDEN -file "*rtl/jb/gfh_*.sv" -match "*NPRB_MAX*"

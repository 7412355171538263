`verilator_config

// the package carries constants and helpers for every unit and testbench,
// so a build of part of the design leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/common/rkb_pkg.sv"

// capacity_ok takes the whole event control word but reads only some fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rkb_pkg.sv" -match "*'ctrl'*"

// the disable iff clause of the assertion macros samples the reset, and
// that counts as synchronous use of an asynchronous reset
lint_off -rule SYNCASYNCNET

// the abort field of casc_mark_t keeps the name of the interface specification
lint_off -rule SYMRSVDWORD -file "*rtl/common/rkb_pkg.sv" -match "*'abort'*"

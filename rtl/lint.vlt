`verilator_config
// Package constants and struct fields serve every unit; any one unit uses few of them
lint_off -rule UNUSEDPARAM -file "*/rtl/common/qh_pkg.sv"
// Interfaces carry signals that some modports leave unused
lint_off -rule UNUSEDSIGNAL -file "*/rtl/common/qh_*_if.sv"

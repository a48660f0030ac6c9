`verilator_config
// Package constants and struct fields serve every unit; any one unit uses few of them
lint_off -rule UNUSEDPARAM -file "*qh_pkg.sv"
// Interfaces carry signals that some modports leave unused
lint_off -rule UNUSEDSIGNAL -file "*qh_*_if.sv"
lint_off -rule UNDRIVEN -file "*qh_*_if.sv"
// Every unit reads only its own fields of the configuration struct
lint_off -rule UNUSEDSIGNAL -file "*" -match "*Bits of signal are not used: 'cfg'*"
// Interface members are always reached through the interface port, never by a bare name
lint_off -rule VARHIDDEN -file "*qh_*_if.sv"
// The admission builder takes a whole message entry and copies only the packet fields
lint_off -rule UNUSEDSIGNAL -file "*qh_tx_seg.sv" -match "*function variable are not used: 'm'*"
// Miss-slot flags come up to qh_ctx only for its bound checker
lint_off -rule UNUSEDSIGNAL -file "*qh_ctx.sv" -match "*Signal is not used: 'slot_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*qh_ctx.sv" -match "*Signal is not used: 'slot_need_gather'*"
lint_off -rule UNUSEDSIGNAL -file "*qh_ctx.sv" -match "*Signal is not used: 'slot_wb_open'*"

`verilator_config
// Package parameters serve every unit, and each unit reads only some of them
lint_off -rule UNUSEDPARAM -file "*/mvu_pkg.sv"
// The bank functions take a whole group number and use only the bits that pick a bank or an address
lint_off -rule UNUSEDSIGNAL -file "*/mvu_pkg.sv" -match "*function variable*"

`verilator_config
// Package parameters serve every unit, and each unit reads only some of them
lint_off -rule UNUSEDPARAM -file "*/mvu_pkg.sv"
// The bank functions take a whole group number and use only the bits that pick a bank or an address
lint_off -rule UNUSEDSIGNAL -file "*/mvu_pkg.sv" -match "*function variable*"
// huge is the 2 MiB flag of the translation response; the generated C++ never uses it as a keyword
lint_off -rule SYMRSVDWORD -file "*/mvu_pkg.sv" -match "*huge*"
// The units gate their ready and valid outputs with rst_ni so that nothing is offered in reset
lint_off -rule SYNCASYNCNET -file "*/mvu_fifo.sv"

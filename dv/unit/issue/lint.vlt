`verilator_config
// Linting one unit alone against the shared package reports package constants
// and helpers that only other units use, and struct fields named by the
// interface (huge) that happen to be C++ words.
lint_off -rule UNUSEDPARAM -file "*/mvu_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/mvu_pkg.sv"
lint_off -rule SYMRSVDWORD -file "*/mvu_pkg.sv"
// The assertion macros sample rst_ni in disable iff, which Verilator counts as
// a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET

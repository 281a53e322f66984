`verilator_config
// The assertion macros disable on the asynchronous reset, which Verilator
// counts as a synchronous use of the reset net. Both uses are intended.
lint_off -rule SYNCASYNCNET

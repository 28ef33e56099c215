`verilator_config

// Assertions sample rst_ni synchronously in their disable iff clauses while
// the flops use it as an asynchronous reset. That is intended.
lint_off -rule SYNCASYNCNET

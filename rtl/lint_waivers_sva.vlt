`verilator_config
// Checkers read the reset through disable iff, which is a synchronous use of
// the net that the design flops use asynchronously.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

`verilator_config
// The assertion macros use rst_ni in disable iff while the logic uses it as
// an asynchronous reset. The assertion use is simulation only.
lint_off -rule SYNCASYNCNET

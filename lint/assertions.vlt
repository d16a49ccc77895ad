`verilator_config

// Concurrent assertions read the reset in disable iff, which Verilator takes for a reset that is
// also used as data. Only the lint pass that keeps the assertions reads this file; the reset pass
// leaves them out and still reports a real mix of synchronous and asynchronous use.
lint_off -rule SYNCASYNCNET

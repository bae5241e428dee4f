`verilator_config
// Lint waivers for the whole design; every waiver states its reason.
// Checker modules bound to the units sample the asynchronous reset in their disable-iff
// clauses, which is reported as a reset used both asynchronously and synchronously.
lint_off -rule SYNCASYNCNET

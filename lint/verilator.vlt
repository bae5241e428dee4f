`verilator_config
// Lint waivers for the whole design; every waiver states its reason.
// Checker modules bound to the units sample the asynchronous reset in their disable-iff
// clauses, which is reported as a reset used both asynchronously and synchronously.
lint_off -rule SYNCASYNCNET
// The scheduler does not yet use the large-send fields of the charge and the availability
// event (queue hold, segment state, context credits); they are defined in the interface.
lint_off -rule UNUSEDSIGNAL -file "*rtl/txsched/ebt_txsched_func.sv" -match "*'charge'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/txsched/ebt_txsched_queue.sv" -match "*'avail'*"
// The scheduler does not yet take the contexts freed by queue operations; txdma drives the
// wire.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/ebt_nic.sv" -match "*'txdma_txsched_ctx_free'*"

// Lint waivers for Verilator
`verilator_config
lint_off -rule SYNCASYNCNET -file "*rtl/common/apl_rst_sync.v" -match "*sync_chain_q*" // The last stage of the synchronizer chain drives asynchronous resets while the earlier stages feed it as data, as every reset synchronizer does

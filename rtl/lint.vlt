// Lint waivers for Verilator
`verilator_config
lint_off -rule SYNCASYNCNET -file "*rtl/common/apl_rst_sync.v" -match "*sync_chain_q*" // The last stage of the synchronizer chain drives asynchronous resets while the earlier stages feed it as data, as every reset synchronizer does
lint_off -rule SYNCASYNCNET -file "*dv/checkers/*_chk.sv" // A checker's disable iff samples the asynchronous reset on the clock to stop its assertions during reset, which is a read in simulation only and builds no flop

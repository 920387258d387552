`verilator_config

// the include files hold the localparams of every unit, and each module uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// the synchronizer's output flop drives the asynchronous reset of the core, which is its purpose
lint_off -rule SYNCASYNCNET -file "*rtl/evr_rst_sync.v" -match "*"

`verilator_config

// the include files hold the localparams of every unit, and each module uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// the synchronizer's output flop drives the asynchronous reset of the core, which is its purpose
lint_off -rule SYNCASYNCNET -file "*rtl/evr_rst_sync.v" -match "*"

// observation nets that the testbench reads by name (main integrator, pwm load strobe)
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'pid_integ'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'dpwm_load'*"

// the commit strobe has no consumer until the bank-switch recompute is built
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'regs_commit'*"

// compensator state, protection events and the hiccup count wait for the shadow, telemetry and
// register units that read them
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'pid_dstate'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'pid_saterr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'prot_fault_evt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'prot_phase_fault_evt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'prot_hiccup_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'prot_warn'*"
// shadow outputs whose consumers (the main's rollback, the fault latches, status and telemetry)
// take them when those units are wired to the shadow, and the voted command, which tests read
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'rpr_*"

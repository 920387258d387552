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

// a window sum shifted right by its length fits the sample width, so its upper bits are zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_tlm_meter.v" -match "*'vout_mean'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_tlm_meter.v" -match "*'iout_mean'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_tlm_meter.v" -match "*'pout_mean'*"

// telemetry read data has no reader until the bus decode serves the telemetry addresses
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'tlm_rdata'*"

// the frame count is observed by the bound checker only
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_adc_if.v" -match "*'frame_count'*"

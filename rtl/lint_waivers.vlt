`verilator_config

// the include files hold the localparams of every unit, and each module uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// the synchronizer's output flop drives the asynchronous reset of the core, which is its purpose
lint_off -rule SYNCASYNCNET -file "*rtl/evr_rst_sync.v" -match "*"

// observation nets that the testbench reads by name (main integrator, pwm load strobe,
// saturation error)
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'pid_integ'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'dpwm_load'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'pid_saterr'*"

// the voted command and its strobe, which the testbench reads by name and which the minimal
// build ties to 0
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'rpr_duty_s7'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'rpr_vld_s7'*"

// a window sum shifted right by its length fits the sample width, so its upper bits are zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_tlm_meter.v" -match "*'vout_mean'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_tlm_meter.v" -match "*'iout_mean'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_tlm_meter.v" -match "*'pout_mean'*"

// the frame count is observed by the bound checker only
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_adc_if.v" -match "*'frame_count'*"

// fields and nets read only by the shadow or the transient engine, which the minimal build
// leaves out
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'cfg_tre_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'cfg_rpr_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'cfg_s*_lo'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'cfg_s*_up'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'cfg_next_skp_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'pid_dstate'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'pid_guard'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'regs_commit'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'phmgr_dvid_up'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'rpr_err_lo'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_top.v" -match "*'rpr_err_up'*"

// the copies of the compensator's stage strobes reload every clock, so a copy that differs is
// repaired at the next edge and its mismatch is left unreported
lint_off -rule UNUSEDSIGNAL -file "*rtl/evr_pid.v" -match "*'strobe_mismatch'*"

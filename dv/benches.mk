# cocotb benches: NAME_TOP, NAME_FILES (file lists or sources), NAME_TEST (test module
# under dv/), NAME_PARAMS and NAME_DEFINES (NAME=VALUE each, decimal values), NAME_SEED,
# NAME_RANDOM_INIT (1: registers of NAME_TOP start from a random state drawn
# from the seed) and optionally NAME_TIMEOUT in wall-clock seconds

BENCHES += tmr_reg
tmr_reg_TOP := evr_tmr_reg
tmr_reg_FILES := rtl/evr_tmr_copy.v rtl/evr_tmr_reg.v
tmr_reg_TEST := dv/unit/tmr_reg/test_tmr_reg.py
tmr_reg_PARAMS := WIDTH=12 RESET_VALUE=2651
tmr_reg_SEED := 11
tmr_reg_RANDOM_INIT := 1

# python tests of the testbench models, run by pytest
PYTEST_BENCHES += model
model_DIR := dv/model

# top-level targets on the plant: soft start, load step, latency, pulse rules
BENCHES += targets
targets_TOP := evr_top
targets_FILES := rtl/evr_default.f
targets_TEST := dv/top/test_targets.py
targets_SEED := 3
targets_RANDOM_INIT := 1
targets_TIMEOUT := 1500

BENCHES += adc_if
adc_if_TOP := evr_adc_if
adc_if_FILES := rtl/evr_adc_if_track.v rtl/evr_adc_if_repeat.v rtl/evr_adc_if_xchk.v rtl/evr_adc_if.v
adc_if_TEST := dv/unit/adc_if/test_adc_if.py
adc_if_PARAMS := PHASES=8
adc_if_DEFINES :=
adc_if_SEED := 17
adc_if_RANDOM_INIT := 1

BENCHES += adc_if_2ph
adc_if_2ph_TOP := evr_adc_if
adc_if_2ph_FILES := $(adc_if_FILES)
adc_if_2ph_TEST := dv/unit/adc_if/test_adc_if.py
adc_if_2ph_PARAMS := PHASES=2
adc_if_2ph_DEFINES :=
adc_if_2ph_SEED := 19
adc_if_2ph_RANDOM_INIT := 1

BENCHES += pid
pid_TOP := evr_pid
pid_FILES := +incdir+rtl/include rtl/evr_recip_rom.v rtl/evr_pid.v
pid_TEST := dv/unit/pid/test_pid.py
pid_SEED := 23
pid_RANDOM_INIT := 1

BENCHES += dpwm
dpwm_TOP := evr_dpwm
dpwm_FILES := +incdir+rtl/include rtl/evr_dpwm_ch.v rtl/evr_dpwm.v
dpwm_TEST := dv/unit/dpwm/test_dpwm.py
dpwm_PARAMS := PHASES=8
dpwm_SEED := 23
dpwm_RANDOM_INIT := 1

BENCHES += dpwm_2ph
dpwm_2ph_TOP := evr_dpwm
dpwm_2ph_FILES := $(dpwm_FILES)
dpwm_2ph_TEST := dv/unit/dpwm/test_dpwm.py
dpwm_2ph_PARAMS := PHASES=2
dpwm_2ph_SEED := 29
dpwm_2ph_RANDOM_INIT := 1
BENCHES += prot
prot_TOP := evr_prot
prot_FILES := rtl/evr_tmr_copy.v rtl/evr_tmr_reg.v rtl/evr_prot.v
prot_TEST := dv/unit/prot/test_prot.py
prot_PARAMS := PHASES=8
prot_SEED := 21
prot_RANDOM_INIT := 1

BENCHES += prot_2ph
prot_2ph_TOP := evr_prot
prot_2ph_FILES := $(prot_FILES)
prot_2ph_TEST := dv/unit/prot/test_prot.py
prot_2ph_PARAMS := PHASES=2
prot_2ph_SEED := 22
prot_2ph_RANDOM_INIT := 1

BENCHES += phmgr
phmgr_TOP := evr_phmgr
phmgr_FILES := rtl/evr_tmr_copy.v rtl/evr_tmr_reg.v rtl/evr_phmgr.v
phmgr_TEST := dv/unit/phmgr/test_phmgr.py
phmgr_PARAMS := PHASES=8
phmgr_SEED := 23
phmgr_RANDOM_INIT := 1

BENCHES += phmgr_2ph
phmgr_2ph_TOP := evr_phmgr
phmgr_2ph_FILES := $(phmgr_FILES)
phmgr_2ph_TEST := dv/unit/phmgr/test_phmgr.py
phmgr_2ph_PARAMS := PHASES=2
phmgr_2ph_SEED := 24
phmgr_2ph_RANDOM_INIT := 1

# cocotb benches: NAME_TOP, NAME_FILES (file lists or sources), NAME_TEST (test module
# under dv/), NAME_PARAMS and NAME_DEFINES (NAME=VALUE each, decimal values), NAME_SEED,
# NAME_RANDOM_INIT (1: registers of NAME_TOP start from a random state drawn
# from the seed), and optionally NAME_TIMEOUT in wall-clock seconds,
# NAME_ENV (NAME=VALUE each) for the environment of the test and NAME_PARTS,
# groups of tests (names joined by commas) that run as benches of their own
# beside one more part with every other test of the module. NAME_REST_LAST := 1
# starts that rest part only after the others, so its tests can read their results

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
targets_PARTS := test_saturation_overload,test_saturation_dvid_step test_load_step,test_soft_start

# the same targets on the minimal build
BENCHES += targets_min
targets_min_TOP := evr_top
targets_min_FILES := rtl/evr_minimal.f
targets_min_TEST := dv/top/test_targets.py
targets_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
targets_min_SEED := 4
targets_min_RANDOM_INIT := 1
targets_min_TIMEOUT := 1500
targets_min_PARTS := $(targets_PARTS)

BENCHES += pid
pid_TOP := evr_pid
pid_FILES := +incdir+rtl/include rtl/evr_tmr_copy.v rtl/evr_tmr_reg.v rtl/evr_recip_rom.v rtl/evr_wguard.v rtl/evr_pid_writer.v \
  rtl/evr_ff_factor.v rtl/evr_pid_ff.v rtl/evr_pid_out.v rtl/evr_pid_check.v rtl/evr_pid.v
pid_TEST := dv/unit/pid/test_pid.py
pid_SEED := 23
pid_RANDOM_INIT := 1

# upsets of the checked registers, with the bound checker turned off
BENCHES += pid_upsets
pid_upsets_TOP := evr_pid_upset_tb
pid_upsets_FILES := $(pid_FILES) dv/unit/pid/evr_pid_upset_tb.v
pid_upsets_TEST := dv/unit/pid/test_pid_upsets.py
pid_upsets_SEED := 29
pid_upsets_RANDOM_INIT := 1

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

BENCHES += top_regs
top_regs_TOP := evr_top
top_regs_FILES := rtl/evr_default.f
top_regs_TEST := dv/top/test_regs_top.py
top_regs_SEED := 5

BENCHES += top_regs_min
top_regs_min_TOP := evr_top
top_regs_min_FILES := rtl/evr_minimal.f
top_regs_min_TEST := dv/top/test_regs_top.py
top_regs_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
top_regs_min_SEED := 6

BENCHES += top_resets
top_resets_TOP := evr_top
top_resets_FILES := rtl/evr_default.f
top_resets_TEST := dv/top/test_resets.py
top_resets_SEED := 7

BENCHES += top_resets_rand
top_resets_rand_TOP := evr_top
top_resets_rand_FILES := rtl/evr_default.f
top_resets_rand_TEST := dv/top/test_resets.py
top_resets_rand_SEED := 13
top_resets_rand_RANDOM_INIT := 1

BENCHES += top_resets_min
top_resets_min_TOP := evr_top
top_resets_min_FILES := rtl/evr_minimal.f
top_resets_min_TEST := dv/top/test_resets.py
top_resets_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
top_resets_min_SEED := 8

BENCHES += top_prot
top_prot_TOP := evr_top
top_prot_FILES := rtl/evr_default.f
top_prot_TEST := dv/top/test_prot_top.py
top_prot_SEED := 9

BENCHES += top_prot_min
top_prot_min_TOP := evr_top
top_prot_min_FILES := rtl/evr_minimal.f
top_prot_min_TEST := dv/top/test_prot_top.py
top_prot_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
top_prot_min_SEED := 10

# random protection traffic against the model: every fault kind in latch or
# hiccup mode, clears, enable toggles and a core reset in mid-sequence
BENCHES += prot_random
prot_random_TOP := evr_top
prot_random_FILES := rtl/evr_default.f
prot_random_TEST := dv/top/test_prot_random.py
prot_random_SEED := 83

BENCHES += prot_random_min
prot_random_min_TOP := evr_top
prot_random_min_FILES := rtl/evr_minimal.f
prot_random_min_TEST := dv/top/test_prot_random.py
prot_random_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
prot_random_min_SEED := 84

BENCHES += top_random
top_random_TOP := evr_top
top_random_FILES := rtl/evr_default.f
top_random_TEST := dv/top/test_random.py
top_random_SEED := 11

BENCHES += top_random_min
top_random_min_TOP := evr_top
top_random_min_FILES := rtl/evr_minimal.f
top_random_min_TEST := dv/top/test_random.py
top_random_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
top_random_min_SEED := 12

# the software header against the register include and the specification
PYTEST_BENCHES += header
header_DIR := dv/scripts/check_header.py

BENCHES += regs
regs_TOP := evr_regs
regs_FILES := +incdir+rtl/include rtl/evr_tmr_copy.v rtl/evr_tmr_reg.v rtl/evr_regs_copy.v rtl/evr_regs_word.v \
  rtl/evr_regs_sig.v rtl/evr_regs_scrub.v rtl/evr_regs_cfg.v rtl/evr_regs_decode.v \
  rtl/evr_regs_status.v rtl/evr_regs_fields.v rtl/evr_regs.v
regs_TEST := dv/unit/regs/test_regs.py
regs_PARAMS := PHASES=8 HAS_RPR=1 HAS_TRE=1
regs_SEED := 31
regs_RANDOM_INIT := 1
regs_DEFINES := EVR_COPY_DEPOSITS

BENCHES += regs_minimal
regs_minimal_TOP := evr_regs
regs_minimal_FILES := $(regs_FILES)
regs_minimal_TEST := dv/unit/regs/test_regs.py
regs_minimal_PARAMS := PHASES=8 HAS_RPR=0 HAS_TRE=0
regs_minimal_SEED := 32
regs_minimal_RANDOM_INIT := 1
regs_minimal_DEFINES := EVR_COPY_DEPOSITS

BENCHES += regs_2ph
regs_2ph_TOP := evr_regs
regs_2ph_FILES := $(regs_FILES)
regs_2ph_TEST := dv/unit/regs/test_regs.py
regs_2ph_PARAMS := PHASES=2 HAS_RPR=1 HAS_TRE=1
regs_2ph_SEED := 33
regs_2ph_RANDOM_INIT := 1
regs_2ph_DEFINES := EVR_COPY_DEPOSITS

# phase management on the plant: the phase-switch target and rotation
BENCHES += phases
phases_TOP := evr_top
phases_FILES := rtl/evr_default.f
phases_TEST := dv/top/test_phases.py
phases_SEED := 41
phases_TIMEOUT := 3600
phases_PARTS := test_phase_switch_ramp test_phase_switch_slow_ramp

BENCHES += phases_min
phases_min_TOP := evr_top
phases_min_FILES := rtl/evr_minimal.f
phases_min_TEST := dv/top/test_phases.py
phases_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
phases_min_SEED := 42
phases_min_TIMEOUT := 3600
phases_min_PARTS := $(phases_PARTS)

# a rotation waits one PWM counter cycle after a present or swap
BENCHES += phase_rotation
phase_rotation_TOP := evr_top
phase_rotation_FILES := rtl/evr_default.f
phase_rotation_TEST := dv/top/test_phase_rotation.py
phase_rotation_SEED := 47
phase_rotation_TIMEOUT := 1500

# phase OCP with management, a fast upward DVID from one phase, and a DVID
# ramp that crosses the drop levels during a load release
BENCHES += phase_events
phase_events_TOP := evr_top
phase_events_FILES := rtl/evr_default.f
phase_events_TEST := dv/top/test_phase_events.py
phase_events_SEED := 45
phase_events_TIMEOUT := 1500
phase_events_PARTS := test_fast_dvid_up_from_one_phase

BENCHES += phase_events_min
phase_events_min_TOP := evr_top
phase_events_min_FILES := rtl/evr_minimal.f
phase_events_min_TEST := dv/top/test_phase_events.py
phase_events_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
phase_events_min_SEED := 46
phase_events_min_TIMEOUT := 1500

# transient engine: the load-step target from eight and from one phase, and a
# commit during an override
BENCHES += transient
transient_TOP := evr_top
transient_FILES := rtl/evr_default.f
transient_TEST := dv/top/test_transient.py
transient_SEED := 43
transient_TIMEOUT := 1500

# hiccup sequencing, configuration upsets and telemetry at the top level
BENCHES += top_hiccup
top_hiccup_TOP := evr_top
top_hiccup_FILES := rtl/evr_default.f
top_hiccup_TEST := dv/top/test_hiccup_top.py
top_hiccup_SEED := 41

BENCHES += top_hiccup_min
top_hiccup_min_TOP := evr_top
top_hiccup_min_FILES := rtl/evr_minimal.f
top_hiccup_min_TEST := dv/top/test_hiccup_top.py
top_hiccup_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
top_hiccup_min_SEED := 42

BENCHES += top_config
top_config_TOP := evr_top
top_config_FILES := rtl/evr_default.f
top_config_TEST := dv/top/test_config_top.py
top_config_SEED := 43
top_config_DEFINES := EVR_COPY_DEPOSITS

BENCHES += top_config_min
top_config_min_TOP := evr_top
top_config_min_FILES := rtl/evr_minimal.f
top_config_min_TEST := dv/top/test_config_top.py
top_config_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
top_config_min_SEED := 44
top_config_min_DEFINES := EVR_COPY_DEPOSITS

BENCHES += top_tlm
top_tlm_TOP := evr_top
top_tlm_FILES := rtl/evr_default.f
top_tlm_TEST := dv/top/test_tlm_top.py
top_tlm_SEED := 45
top_tlm_DEFINES := EVR_COPY_DEPOSITS

BENCHES += top_tlm_min
top_tlm_min_TOP := evr_top
top_tlm_min_FILES := rtl/evr_minimal.f
top_tlm_min_TEST := dv/top/test_tlm_top.py
top_tlm_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
top_tlm_min_SEED := 46
top_tlm_min_DEFINES := EVR_COPY_DEPOSITS

BENCHES += rpr
rpr_TOP := evr_rpr
rpr_FILES := +incdir+rtl/include rtl/evr_tmr_copy.v rtl/evr_tmr_reg.v rtl/evr_recip_rom.v rtl/evr_ff_factor.v \
  rtl/evr_rpr_ff.v rtl/evr_rpr_anchor.v rtl/evr_wguard.v rtl/evr_rpr_step.v rtl/evr_rpr_chan.v rtl/evr_rpr_vote.v rtl/evr_rpr.v
rpr_TEST := dv/unit/rpr/test_rpr.py
rpr_SEED := 41
rpr_RANDOM_INIT := 1

# the shadow at the top level on the plant: fault-free load step and commit, main upset, latency
BENCHES += rpr_top
rpr_top_TOP := evr_top
rpr_top_FILES := rtl/evr_default.f
rpr_top_TEST := dv/top/test_rpr_top.py
rpr_top_SEED := 43
rpr_top_RANDOM_INIT := 1
rpr_top_TIMEOUT := 900
rpr_top_DEFINES := EVR_PID_DEPOSITS

# upset campaign against an upset-free twin, spread over a load step, phase
# moves, steady load and DVID ramps. It runs for hours in one simulation, so
# each seed is split into UPSET_SHARES benches (NAME.1 to NAME.N), each with
# its own bring-up and its share of the seed's draws, left out of make test
# and run under make -j by its own target (make upsets, make upsets_second),
# whose merge gives the figures. UPSET_SMOKE=N runs only the first N upsets
# of each condition in every share, for a short check of the split.
UPSET_SHARES ?= 8
UPSET_SMOKE ?=
UPSET_CAMPAIGNS := upsets upsets_second
upsets_SEED := 47
upsets_TIMEOUT := 7200

# the second set of draws gives the margin of the first; its figures are
# reported and not held to the target
upsets_second_SEED := 59
upsets_second_TIMEOUT := 7200

upset_shares = $(addprefix $(1).,$(shell seq $(UPSET_SHARES)))

define upset_share_bench
SLOW_BENCHES += $(1).$(2)
BENCHES += $(1).$(2)
$(1).$(2)_TOP := evr_upset_tb
$(1).$(2)_FILES := rtl/evr_default.f dv/top/evr_upset_tb.v
$(1).$(2)_TEST := dv/top/test_upsets.py
$(1).$(2)_SEED := $($(1)_SEED)
$(1).$(2)_TIMEOUT := $($(1)_TIMEOUT)
$(1).$(2)_ENV := EVR_UPSET_SHARE=$(2) EVR_UPSET_SHARES=$(UPSET_SHARES) $(if $(UPSET_SMOKE),EVR_UPSET_LIMIT=$(UPSET_SMOKE))
endef
$(foreach c,$(UPSET_CAMPAIGNS),$(foreach k,$(shell seq $(UPSET_SHARES)),$(eval $(call upset_share_bench,$(c),$(k)))))

# loop corners: the error and Vin codes at their rails with the integrator
# clamped, rotation with a faulted phase, every count on a current ramp with
# the presented set against the model, and saturation recovery on the plant
# against the independent closed loop of the tuning script
BENCHES += loop_corners
loop_corners_TOP := evr_top
loop_corners_FILES := rtl/evr_default.f
loop_corners_TEST := dv/top/test_loop_corners.py
loop_corners_SEED := 51
loop_corners_TIMEOUT := 1500

BENCHES += loop_corners_min
loop_corners_min_TOP := evr_top
loop_corners_min_FILES := rtl/evr_minimal.f
loop_corners_min_TEST := dv/top/test_loop_corners.py
loop_corners_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
loop_corners_min_SEED := 52
loop_corners_min_TIMEOUT := 1500

# the transient engine against the model on the plant: the load-step target
# from eight and from one phase, a DVID ramp that crosses the drop levels
# during an all-off release, the same ramp alone, a commit and a fault drop during an override,
# a shadow upset that inverts the bounds, a channel offset that puts the
# main command outside the bounds, and no healthy phase left during all-on
BENCHES += transient_loop
transient_loop_TOP := evr_top
transient_loop_FILES := rtl/evr_default.f
transient_loop_TEST := dv/top/test_transient_loop.py
transient_loop_SEED := 53
transient_loop_TIMEOUT := 1500
transient_loop_PARTS := test_load_step_one_against_model \
  test_dvid_shed_during_release_override,test_dvid_ramp_alone_starts_no_override

# upsets of the main's error capture just after edge 0, at steady load and on
# the first update of a 0 to 150 A step: no override that the model does not
# start, and the load-step limits kept. The minimal build has neither the
# shadow channels nor the transient engine, so the bench runs on the default
# build only
BENCHES += transient_upsets
transient_upsets_TOP := evr_top
transient_upsets_FILES := rtl/evr_default.f
transient_upsets_TEST := dv/top/test_transient_upsets.py
transient_upsets_SEED := 57
transient_upsets_TIMEOUT := 1500
transient_upsets_DEFINES := EVR_CAPTURE_DEPOSITS

# the end of a DVID ramp at both slew limits, up and down, on the plant
BENCHES += dvid_end
dvid_end_TOP := evr_top
dvid_end_FILES := rtl/evr_default.f
dvid_end_TEST := dv/top/test_dvid_end.py
dvid_end_SEED := 61
dvid_end_TIMEOUT := 1800
dvid_end_PARTS := test_slow_up_ramp_end test_slow_down_ramp_end

# resets in mid-traffic: converter strobes around a core reset, a core reset
# and a bus reset while a commit is pending
BENCHES += reset_traffic
reset_traffic_TOP := evr_top
reset_traffic_FILES := rtl/evr_default.f
reset_traffic_TEST := dv/top/test_reset_traffic.py
reset_traffic_SEED := 55

BENCHES += reset_traffic_min
reset_traffic_min_TOP := evr_top
reset_traffic_min_FILES := rtl/evr_minimal.f
reset_traffic_min_TEST := dv/top/test_reset_traffic.py
reset_traffic_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
reset_traffic_min_SEED := 56

# the low counts of the phase-switch ramp with the offsets, periods, on-times
# and inductor currents of every move; a short run for study, outside make test
SLOW_BENCHES += phases_low phases_low_min
BENCHES += phases_low
phases_low_TOP := evr_top
phases_low_FILES := rtl/evr_default.f
phases_low_TEST := dv/top/test_phases_low.py
phases_low_SEED := 41
phases_low_TIMEOUT := 1500

BENCHES += phases_low_min
phases_low_min_TOP := evr_top
phases_low_min_FILES := rtl/evr_minimal.f
phases_low_min_TEST := dv/top/test_phases_low.py
phases_low_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
phases_low_min_SEED := 42
phases_low_min_TIMEOUT := 1500

# unit behaviour at the top level against the model: the reference unit with
# its triplicated registers
BENCHES += units_ref
units_ref_TOP := evr_top
units_ref_FILES := rtl/evr_default.f
units_ref_TEST := dv/top/test_units_ref.py
units_ref_SEED := 61

# the ADC interface at the top level: frame schedule, total current, range
# and rail warnings, random tag faults
BENCHES += units_adc
units_adc_TOP := evr_top
units_adc_FILES := rtl/evr_default.f
units_adc_TEST := dv/top/test_units_adc.py
units_adc_SEED := 63

# telemetry at the top level: reads from reset, long windows and window
# changes, updates closer than a frame
BENCHES += units_tlm
units_tlm_TOP := evr_top
units_tlm_FILES := rtl/evr_default.f
units_tlm_TEST := dv/top/test_units_tlm.py
units_tlm_SEED := 65
units_tlm_TIMEOUT := 1500

# protection at the top level: detection counts, per-phase runs, signed
# limits, arming, UVLO hysteresis and upsets in its triplicated registers
BENCHES += units_prot
units_prot_TOP := evr_top
units_prot_FILES := rtl/evr_default.f
units_prot_TEST := dv/top/test_units_prot.py
units_prot_SEED := 67
units_prot_TIMEOUT := 1500

# the phase manager at the top level: hysteresis and dwell, MANAGE changes
# and replacement, random traffic, upsets in its triplicated registers and
# its two timers at saturation
BENCHES += units_phmgr
units_phmgr_TOP := evr_top
units_phmgr_FILES := rtl/evr_default.f
units_phmgr_TEST := dv/top/test_units_phmgr.py
units_phmgr_SEED := 69
units_phmgr_TIMEOUT := 1500

# current balance at the top level: trims against the model under random
# traffic, and the cycle-by-cycle and diode-emulation flags
BENCHES += units_bal
units_bal_TOP := evr_top
units_bal_FILES := rtl/evr_default.f
units_bal_TEST := dv/top/test_units_bal.py
units_bal_SEED := 71

# the transient engine at the top level against the model: thresholds,
# timeout, exit, blanking, re-arm, ramp allowance, abort and random traces
BENCHES += units_tre
units_tre_TOP := evr_top
units_tre_FILES := rtl/evr_default.f
units_tre_TEST := dv/top/test_units_tre.py
units_tre_SEED := 73

# corners of the re-anchor and of the rejection run that the other benches
# do not reach
BENCHES += units_cover
units_cover_TOP := evr_top
units_cover_FILES := rtl/evr_default.f
units_cover_TEST := dv/top/test_units_cover.py
units_cover_SEED := 75

# a load step of 30 A per phase from one, two, four and eight fixed phases,
# each on the bank of its count, against the load-step limits
BENCHES += banks
banks_TOP := evr_top
banks_FILES := rtl/evr_default.f
banks_TEST := dv/top/test_banks.py
banks_SEED := 61
banks_TIMEOUT := 1500

BENCHES += banks_min
banks_min_TOP := evr_top
banks_min_FILES := rtl/evr_minimal.f
banks_min_TEST := dv/top/test_banks.py
banks_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
banks_min_SEED := 62
banks_min_TIMEOUT := 1500

# current conversions lost or returned with a wrong tag, with one active
# phase and with several: one WARN.TAG each, and the mismatch count; lost,
# late and wrongly tagged conversions, chosen and drawn on fixed seeds, with
# every WARN.TAG pulse and every phase register read against the model
BENCHES += adc_warnings
adc_warnings_TOP := evr_top
adc_warnings_FILES := rtl/evr_default.f
adc_warnings_TEST := dv/top/test_adc_warnings.py
adc_warnings_SEED := 63
adc_warnings_TIMEOUT := 1500

# DVID ramps of 100 mV at 1 and 40 mV/us, up and down, at 100 A on the
# plant: overshoot, counter-swing and settling after the ramp
BENCHES += dvid
dvid_TOP := evr_top
dvid_FILES := rtl/evr_default.f
dvid_TEST := dv/top/test_dvid.py
dvid_SEED := 65
dvid_TIMEOUT := 1500

# the drop share at the top against the model: the stretch of a moved
# offset, the raise held to DMAX, a raise cancelled by an add and a rotation
# that waits for the raised period
BENCHES += drop_share
drop_share_TOP := evr_top
drop_share_FILES := rtl/evr_default.f
drop_share_TEST := dv/top/test_drop_share.py
drop_share_SEED := 67

# pulse ends at the top: the fine code of a pulse that an override ends, an
# add that ends a drop-share raise, period ends in a counter cycle that
# takes a larger period, and stops that latch at a period-start rise edge
BENCHES += pwm_ends
pwm_ends_TOP := evr_top
pwm_ends_FILES := rtl/evr_default.f
pwm_ends_TEST := dv/top/test_pwm_ends.py
pwm_ends_SEED := 89

BENCHES += pwm_ends_min
pwm_ends_min_TOP := evr_top
pwm_ends_min_FILES := rtl/evr_minimal.f
pwm_ends_min_TEST := dv/top/test_pwm_ends.py
pwm_ends_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
pwm_ends_min_SEED := 90

# a kill, a phase fault and an INSTALLED clear latched at the edge of a
# waiting rise and of a fired rise under all-on
BENCHES += stop_edges
stop_edges_TOP := evr_top
stop_edges_FILES := rtl/evr_default.f
stop_edges_TEST := dv/top/test_stop_edges.py
stop_edges_SEED := 95

# the minimal build has no transient engine, so it runs the waiting rises only
BENCHES += stop_edges_min
stop_edges_min_TOP := evr_top
stop_edges_min_FILES := rtl/evr_minimal.f
stop_edges_min_TEST := dv/top/test_stop_edges.py
stop_edges_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
stop_edges_min_SEED := 96
stop_edges_min_ENV := COCOTB_TEST_FILTER='^test_stop_edges\.test_waiting_rise_'

# PWM period rules at the top: a shorter period past held offsets, and
# commits refused for minimum times above the period
BENCHES += pwm_rules
pwm_rules_TOP := evr_top
pwm_rules_FILES := rtl/evr_default.f
pwm_rules_TEST := dv/top/test_pwm_rules.py
pwm_rules_SEED := 69
pwm_rules_TIMEOUT := 1200

# current sharing on the mismatched board: after a load step, and the phase
# peaks on the phase-switch ramp
BENCHES += sharing
sharing_TOP := evr_top
sharing_FILES := rtl/evr_default.f
sharing_TEST := dv/top/test_sharing.py
sharing_SEED := 71
sharing_TIMEOUT := 1500

# current sharing on the mismatched board at a load level inside every count
# from one to eight and back, 500 us each; it runs for 40 minutes or more, so it
# is left out of make test and run as make test BENCH=sharing_moves
SLOW_BENCHES += sharing_moves
BENCHES += sharing_moves
sharing_moves_TOP := evr_top
sharing_moves_FILES := rtl/evr_default.f
sharing_moves_TEST := dv/top/test_sharing_moves.py
sharing_moves_SEED := 73
sharing_moves_TIMEOUT := 5400

# the shadow and its configuration at the top level: upsets in one copy of the
# applied words that the main and the shadow both read, a bank switch while a
# copy of the new set differs (with a drop, a load step on the plant and a
# drop that gives way to a transient event), and a shadow upset while a write
# waits
BENCHES += rpr_cfg
rpr_cfg_TOP := evr_top
rpr_cfg_FILES := rtl/evr_default.f
rpr_cfg_TEST := dv/top/test_rpr_cfg.py
rpr_cfg_SEED := 61
rpr_cfg_DEFINES := EVR_COPY_DEPOSITS
rpr_cfg_TIMEOUT := 900

# the main compensator's state check at the top level: an upset in each
# covered register, reported and repaired against the model with its shadow,
# and a fault-free run without a state error
BENCHES += pid_state
pid_state_TOP := evr_top
pid_state_FILES := rtl/evr_default.f
pid_state_TEST := dv/top/test_pid_state.py
pid_state_SEED := 67
pid_state_TIMEOUT := 900
pid_state_DEFINES := EVR_PID_DEPOSITS

# the windup guard rules on scripted ramps, overrides, soft start and soft stop
BENCHES += guard
guard_TOP := evr_top
guard_FILES := rtl/evr_default.f
guard_TEST := dv/top/test_guard.py
guard_SEED := 83
guard_TIMEOUT := 1200

# the captured error and Vin codes of the main and of each shadow channel
# upset in steady regulation against an upset-free twin, the move of the
# command after a state-error repair, and the latency of the same runs. Like
# the upset campaign it copies every register between the twins, which the
# coverage build does not make visible, and it runs for about seven minutes,
# so it is left out of make test and run as make test BENCH=shadow_inputs
SLOW_BENCHES += shadow_inputs
BENCHES += shadow_inputs
shadow_inputs_TOP := evr_upset_tb
shadow_inputs_FILES := rtl/evr_default.f dv/top/evr_upset_tb.v
shadow_inputs_TEST := dv/top/test_shadow_inputs.py
shadow_inputs_SEED := 79
shadow_inputs_TIMEOUT := 1800

# a phase add, a drop and a fault drop whose bank set has one differing copy,
# which land with their bank switch once the set is repaired, and a faulted
# phase that is replaced during that wait
BENCHES += bank_hold
bank_hold_TOP := evr_top
bank_hold_FILES := rtl/evr_default.f
bank_hold_TEST := dv/top/test_bank_hold.py
bank_hold_SEED := 81
bank_hold_DEFINES := EVR_COPY_DEPOSITS
bank_hold_TIMEOUT := 900

BENCHES += bank_hold_min
bank_hold_min_TOP := evr_top
bank_hold_min_FILES := rtl/evr_minimal.f
bank_hold_min_TEST := dv/top/test_bank_hold.py
bank_hold_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
bank_hold_min_SEED := 82
bank_hold_min_DEFINES := EVR_COPY_DEPOSITS
bank_hold_min_TIMEOUT := 900

# the two-phase build at the top level: phase management and a phase fault
BENCHES += units_2ph
units_2ph_TOP := evr_top
units_2ph_FILES := rtl/evr_default.f
units_2ph_TEST := dv/top/test_units_2ph.py
units_2ph_PARAMS := EVR_PHASES=2
units_2ph_SEED := 77

# one upset of a shadow channel's input copies after earlier rollbacks, of a
# channel's majority error or guard flag, or of the transient engine's state:
# no lock, at most one rejection, no override; and a pair that stops agreeing
# is re-anchored (about 9 minutes)
BENCHES += shadow_recovery
shadow_recovery_TOP := evr_top
shadow_recovery_FILES := rtl/evr_default.f
shadow_recovery_TEST := dv/top/test_shadow_recovery.py
shadow_recovery_SEED := 61
shadow_recovery_TIMEOUT := 1500

# the 0 to 240 A step of the banks bench and the 0 to 150 A step of the targets
# bench, each at 52 instants of the PWM counter cycle (every clock of the slot)
# from an output settled to within 1 mV. A fresh reset and soft start per
# instant makes it a long run, so it is left out of make test and run as
# make test BENCH=step_sweep with -j8. Each step runs in eight parts, and the
# rest part joins their figures after them
SLOW_BENCHES += step_sweep step_sweep_min
BENCHES += step_sweep
step_sweep_TOP := evr_top
step_sweep_FILES := rtl/evr_default.f
step_sweep_TEST := dv/top/test_step_sweep.py
step_sweep_SEED := 61
step_sweep_TIMEOUT := 2700
step_sweep_PARTS := $(foreach step,240a 150a,$(addprefix test_sweep_$(step)_part,0 1 2 3 4 5 6 7))
step_sweep_REST_LAST := 1

BENCHES += step_sweep_min
step_sweep_min_TOP := evr_top
step_sweep_min_FILES := rtl/evr_minimal.f
step_sweep_min_TEST := dv/top/test_step_sweep.py
step_sweep_min_PARAMS := EVR_HAS_RPR=0 EVR_HAS_TRE=0
step_sweep_min_SEED := 62
step_sweep_min_TIMEOUT := 2700
step_sweep_min_PARTS := $(step_sweep_PARTS)
step_sweep_min_REST_LAST := 1

# Estuary-VR

Estuary-VR is a digital controller for an eight-phase buck regulator on a
300 A, 0.40 to 1.20 V accelerator core rail. It samples the output error at
20.8 MS/s, runs a gain-scheduled PID compensator with Vin feed-forward, checks
every command against a reduced-precision shadow compensator, and drives eight
interleaved trailing-edge PWM channels with a 3.0 ns coarse step and a
93.75 ps fine step to an external delay cell. The supervisory state is
triplicated and voted per bit, and the stored configuration is held in two
copies with a 32-bit signature per set and scrubbed continuously. The RTL is
Verilog-2005 for a single 333 MHz clock on ASAP7.

```
                 +----------+   applied configuration   +------------------+
  APB3 <-------> | evr_regs |-------------------------->|    every unit    |
                 +----------+                           +------------------+
                   ^      ^ telemetry read data
                   |   evr_tlm <-- events, Vout, Iout
  ADC pins ---> evr_adc_if --e--> evr_pid --> evr_rpr --> evr_bal --> evr_dpwm --> PWM, enable, fine
                  |  |  |  |         ^ rollback  ^                  ^  ^  ^
                  |  |  |  +----> evr_tre -------+ hold, preset     |  |  | all-on, all-off
                  |  |  +--Itot--> evr_ref --> DAC code             |  |  |
                  |  +--Vout, Vin, T, I --> evr_prot ---------------+  |  kill, low side
                  +-----------------------------> evr_phmgr ---------+ mask, offsets, bank
```

## Documents

| File | Content |
| --- | --- |
| `doc/interface.rst` | the specification: ports, pin timing, formats, pipeline, ordering, faults, register map, the shadow, the phase manager, the transient engine, telemetry |
| `doc/architecture.rst` | the design as built, with the nets between the units |
| `doc/design_review.rst` | review cases, fixes and the tests that cover them |
| `syn/README.rst` | synthesis and layout: constraints, flow settings and results |
| `tools/README.rst` | the simulator, synthesis, layout and equivalence tools, their versions and the step each runs |
| `sw/evr_regs.h` | register header for software, generated from `rtl/include/evr_regmap.vh` and checked against it |

## Features

| Unit | Built |
| --- | --- |
| `evr_regs` | APB3 slave with zero wait states; shadow set with a parity bit per word, and two active copies of the global set, eight banks and the derated set, with the derived shadow-channel coefficients and a 32-bit signature per set; atomic commit at an update boundary, which waits during a transient override and is refused (`WARN.CFG_ERR`) when a shadow word fails its parity or MIN_ON + MIN_OFF exceed the period; continuous scrub that rewrites a bad copy or signature and raises the configuration fault; applied registers that load only agreeing copies, with a bank switch put off as a whole while the new set has differing copies; every applied word that the main compensator and the shadow both read triplicated and voted; status, write-one-to-clear, interrupt, telemetry read port |
| `evr_adc_if` | frame timer; error, Vout, Vin, temperature and pipelined round-robin current conversions; timeouts, current samples matched at their learnt latency and then by tag, with one warning per lost or wrong conversion; error cross-check, repetition and range warnings; total current |
| `evr_ref` | soft-start, DVID and soft-stop ramps with 16 fraction bits; load line; DAC code; all held in triplicated registers |
| `evr_pid` | PID with filtered derivative, 36-bit integrator, back-calculation anti-windup from the clamp of P + I, integrator, output and duty clamps, Vin feed-forward from an interpolated constant table; integrator writers in priority (start value, shadow rollback, which also loads the derivative state and previous error, transient hand-back preset, continuity recompute at a commit or bank switch, accumulate); transient hold; a parity bit per register group of the main state and the reciprocal path, checked every clock, whose mismatch raises `WARN.STATE` and requests the repair from the shadow |
| `evr_rpr` | two shadow channels with 10-bit coefficients and 20-bit integrators in interval arithmetic, each with its own filter, anti-windup, clamps and feed-forward, kept apart in synthesis; bounds with guard, rejection of inverted or wide pairs, vote, check of the main integrator and derivative state while a channel command is clamped, rollback of the main state after three violations or on a state error of the main, lock with the derated set, re-anchoring only while the main agrees with both channel pairs within the fine band; updates 9 to 23 clocks apart; voter state, rollback request, repair state and fault pulses triplicated |
| `evr_phmgr` | phase count from the filtered total current with per-count hysteresis and dwell; changes staged and announced on the bank select one update ahead; slot offsets from the 1/N table; rotation, which waits one PWM counter cycle after a change; faulted-phase replacement; all-in on a transient event or a fast upward DVID; state triplicated |
| `evr_tre` | load-step detection from the error level and two-sample slope; all-on and all-off overrides with timeout and exit levels, all-on ended at a total-current ceiling below the total OCP level; hand-back preset from the charge delivered; blanking |
| `evr_bal` | per-phase current-sharing trim of up to 6%, proportional and integral, with the integral held at the limit and cleared while a phase is inactive; cycle-by-cycle positive and negative limits; diode emulation |
| `evr_dpwm` | eight trailing-edge channels with 9-bit coarse count, 5-bit fine code and 2-bit sigma-delta dither; minimum on and off times; period, offset and mask changes at period starts, glitch-free when the period shrinks under a held offset; drop share, which raises the next on-time of the kept channels at a phase drop by the volt-seconds that carry their share of the total current through the phase inductance (`PWM_PERIOD.IND`), limited to DMAX; all-on and all-off; override priority |
| `evr_prot` | run-state sequencer, OVP with low-side discharge and negative limit, UVP, total and per-phase OCP, over-temperature, UVLO, ADC, configuration, shadow and no-phase faults; latch or hiccup per fault with retry count and limit; power good; all state triplicated |
| `evr_tlm` | block averages of Vout, Iout and Pout over 2^k updates, peaks, 48-bit energy through a 24-bit pre-accumulator, 16-entry timestamped fault log behind a RAM wrapper, eight saturating upset and event counters |
| `evr_top` | both build options (default, and minimal without `evr_rpr` and `evr_tre`), reset synchronizers, enable-pin synchronizer |

## Measured results

Plant figures are on the plant at 12 V in, 0.75 V out, 100 nH per phase,
3 mF and 0.1 mOhm ESR, with the reset configuration unless the row says
otherwise.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Load step 0 to 150 A at 1 A/ns, eight fixed phases, peak deviation | 45 mV | 36.3 mV (minimal build 36.2 mV) | `make test BENCH=targets` (`targets_min`) |
| Deviation 30 us after that step | 1% (7.5 mV) | 3.3 mV (minimal build 2.1 mV) | `make test BENCH=targets` (`targets_min`) |
| Load step of 30 A per phase on 1, 2, 4 and 8 fixed phases, each on the reset bank of its count, peak and 30 us figures | 45 mV, 7.5 mV | 1 phase 26.7 mV, 17.1 mV (missed); 2 phases 22.9 mV, 4.8 mV; 4 phases 31.5 mV, 3.6 mV; 8 phases (240 A) 53.6 mV (missed), 4.0 mV; minimal build 24.8/16.3, 23.4/4.6, 32.1/3.4, 53.6/4.3 mV; no violation or rejection of the shadow with any bank | `make test BENCH=banks` (`banks_min`) |
| Load step with the transient engine on, from eight phases | 45 mV, 7.5 mV after 30 us | 32.3 mV, 4.6 mV | `make test BENCH=transient` |
| Load step with the transient engine on, from one phase | 45 mV, 7.5 mV after 30 us | 26.7 mV, 3.8 mV | `make test BENCH=transient` |
| Step from 150 A to the rated 300 A with the transient engine on | no fault | no fault, peak phase current 51.8 A against the 55 A phase OCP level | `make test BENCH=transient` |
| Phase add or drop during a 5 to 300 A ramp | 8 mV each | worst 4.27 mV at the 5 to 4 drop at 109.1 A (minimal build 6.02 mV at the 2 to 1 drop at 19.6 A); the test is listed because phase 0 reaches 45.8 A against the 45 A cycle-by-cycle level on the same ramp | `make test BENCH=phases` (`phases_min`) |
| Rotation over a long run at 40 A, two phases active | every installed phase takes a share, no double or short pulse | 46 to 62 pulses per phase, no count change, 0 pulse-rule findings | `make test BENCH=phases` |
| ADC-to-PWM latency, every update of a run | 10 clocks | 9 clocks on 1687 of 1687 updates (minimal build 8) | `make test BENCH=targets` (`targets_min`) |
| Soft start 0 to 0.75 V at 5 mV/us | no overshoot past the OV limit (0.9 V) | peak 0.7501 V, power good 4.96 us after the target | `make test BENCH=targets` |
| Minimum on and off times, one pulse per period, fixed phases | no finding | 0 findings in 660 pulses | `make test BENCH=targets` |
| Integrator inside its clamp through overload and a large DVID step | always | 0 updates outside in 9962 | `make test BENCH=targets` |
| End of a DVID ramp at 100 A, 40 mV/us, with the shadow on | overshoot 30 mV, counter-swing 10 mV, settled in 10 us (upward); 15 mV, 10 mV, 10 us (downward) | upward 30.8 mV, 10.7 mV, 21.4 us (missed); downward 8.3 mV, 5.9 mV, 2.0 us | `make test BENCH=dvid` |
| End of a DVID ramp at 100 A, 1 mV/us | 3 mV, 3 mV, 10 us | upward 0.0 mV, 0.8 mV, 0 us; downward 1.0 mV, 0.4 mV, 0 us | `make test BENCH=dvid` |
| Fault-free runs of the shadow (saturation, bank switch, commit, DVID, soft start, hand-back, update spacing of 9 to 23 clocks) | no violation, no rejection | none in the `rpr` bench, in `rpr_top`, `rpr_cfg`, `banks` and over the 14 phase changes of `phases::test_phase_switch_ramp`; 0 rejections in 40 random fault-free runs of the model with the re-anchor by agreement | `make test BENCH="rpr rpr_top rpr_cfg banks phases model"` |
| Upsets in `evr_pid`, `evr_rpr` and `evr_phmgr` masked or detected within two updates, 300 upsets on the seed of the target | 98% | 100% (141 masked, 71 masked and flagged, 88 detected, 0 missed) over 5,002 flip-flop bits; 100 during a load step, 100 around phase moves, 50 at steady load, 50 in DVID ramps | `make upsets` |
| The same on a second seed | no target | 100% (145 masked, 64 masked and flagged, 91 detected), worst 1.82 mV, on the design before the phase-manager, PWM, balance and current-ADC changes of this release | `make test BENCH=upsets_second` |
| Worst Vout deviation from the upset-free run, over the 300 upsets of the target | 20 mV | 3.61 mV (`u_pid.kd_eprev_s1` bit 12, during the phase-move ramp) | `make upsets` |
| Return within 1% (7.5 mV) of the upset-free run | 10 us | no upset moved Vout by 7.5 mV | `make upsets` |
| Setup slack at 3.0 ns, slow corner, ideal clock, default build | 0 ps or more | +22.6 ps (met), 139,572 cells, 22,473 flops, 21,019 um2, on the design before the last change of the current-ADC tracker | `make synth` |
| Setup slack, minimal build | 0 ps or more | +37.9 ps (met) on an earlier design (see `syn/README.rst`); not synthesized as delivered | `make synth SYNTH_BUILD=minimal` |
| Storage kept apart by synthesis | three copies per TMR bit; copy A, copy B, derived pairs, signatures and the two shadow channels apart | passed on the design of the default-build row above, with both shadow channels kept as instances of their own | `make synth` |
| Place and route of each of the eleven units at 3.0 ns, slow and fast corners | every net routed, no router DRC violation, setup and hold slack of 0 ps or more at both corners | not run on this design; `evr_ref` alone under the split port budgets: 0 unrouted nets, 0 DRC, setup +303.1 ps slow, +455.1 ps fast, hold +86.1 ps and +40.2 ps, equivalence proved; the figures of the other units come from an earlier design | `make pnr-ref` (each unit by `make pnr-UNIT`) |
| Formal proofs at two phases | proved | TMR masking, shutdown fault to kill, kill to PWM low, commit atomicity: all four proved by k-induction (the commit proof took 11 min) | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows: 26 killed, 2 proved equivalent by eqy (M06, M19), 2 waived with their reasons (M21, M24) | `make mutants` |
| Line and branch coverage, both builds and the unit benches merged | 90% of lines and of branches | 98.5% of lines (644 of 654), 98.8% of branches (792 of 802), on the final commit | `make coverage` |
| Cover points of the five corner cases and the four invariants | every bin hit | every bin of the ten cover points hit | `make coverage` |

### Upset campaign

`make upsets` runs two copies of `evr_top` side by side in one simulation
(`dv/top/evr_upset_tb.v`), each on its own plant, with the bus, enable pin and
resets shared. The first copy is the upset-free run. Its bound checkers stay
on, while those of the upset copy are turned off. One bit at a time is
inverted in the second copy, at the end of a clock drawn at random. Register
and bit are drawn uniformly over the flip-flop bits of `evr_pid`, `evr_rpr`
and `evr_phmgr`, which the test lists by elaborating the design. The 300
upsets are spread over the conditions in which the checked state moves: 100
during a 0 to 150 A load step and its 30 us recovery, 100 around the six phase
moves of a 10 to 100 to 10 A ramp, 50 at a steady 100 A and 50 during DVID
ramps. The seed fixes the condition as well as the register, bit and clock.
`make test BENCH=upsets_second` runs the same campaign on a second seed, so
the margin can be seen. Only the first seed is the target. Each run takes
about 27 minutes, so neither is part of `make test` or `make ci`.

| Outcome | Rule |
| --- | --- |
| masked | `cmd_duty`, `pwm_o`, `pwm_en_o`, `fine_o`, `dac_code_o`, `pgood_o` and `fault_n_o` equal those of the upset-free copy in every clock of the window |
| masked and flagged | masked, and a check fired as well (a TMR mismatch, a rejected bound pair or a state error) |
| detected | `irq_o`, enabled for every `FAULT` bit and for `WARN.VIOLATION`, `REJECT`, `ROLLBACK`, `TMR` and `STATE`, is high by edge 0 of the third update after the upset |
| missed | an output differs and no detection came in time |

The window lasts 12 us, or ends earlier once every register outside
`evr_tlm` equals its twin and the plants agree. The Vout deviation is taken
against the upset-free plant, and the return time is the last clock at which
it exceeds 7.5 mV. The upset copy is then loaded with the whole register state
and plant of the upset-free copy. A window without a deposit after every 50th
upset checks that load, and the run fails if the copies part in it. The
figures for each upset are written under `build/upsets/`.

A second table of the same run puts 25 upsets each into the applied
configuration words, the state of `evr_ref` and the TMR copies of `evr_prot`
and `evr_phmgr`. It has no target and shows what the rest of the supervisory
state does under an upset. In the run of the target the applied words gave 24 of 25 masked or detected (one missed, bit 12 of the applied `DVID_SLEW` word during a DVID ramp, 0.88 mV), and the `evr_ref` state and the TMR copies 25 of 25 each, all masked and flagged. The run took 38 minutes beside other jobs.

### Coverage

`make coverage` builds one Verilator model per distinct top, parameter set and
define set, and the benches of that model share it. Only the top module of the
bench is public, with the few lower registers and nets that the tests read or
deposit into listed in `dv/coverage/public.vlt`, and long functions are split
so that the C++ files compile in parallel (`COV_BUILD_JOBS`, 4 by default).
With every signal public the C++ build of one model had taken about 26
minutes. Verilator places one line point at the head of each block of
statements, so the line figure counts blocks, not every source line. Line and
branch points are merged over the instances and parameterizations that share a
source line. The bound checkers, the wrapper of the pid upset bench, the
generated 1/k table of the transient engine and one unreachable decode arm are
excluded, each with its reason, in `dv/coverage/exclusions.txt`. The cover points are cocotb-coverage points
sampled in the tests that make each case, and every bin must be hit by some
bench.

| Cover point | Bins | Sampled in |
| --- | --- | --- |
| DVID ramp crossing a shed level during a load release | a count drop while the DAC code moves | `phase_events` |
| error code at the ADC rail while the integrator is clamped | 255, -256 | every top-level bench with the loop check |
| shadow upset that inverts the bounds | lower bound above upper | `rpr_top` |
| commit during a transient override | COMMIT written while `tre_active` is high | `transient` |
| OCP on the last active phase | replaced by an idle phase, none left | `phase_events` |
| command clamp | DMIN, DMAX | the loop check |
| integrator clamp | IMIN, IMAX | the loop check |
| minimum on and off times | within one clock of MIN_ON, of MIN_OFF | the pulse checks on the plant |
| vote of an out-of-bounds command | replaced | `rpr` |
| no PWM on a disabled or faulted phase | disabled beside a pulsing phase, after its OCP | the pulse checks, `phase_events` |

## Building and testing

The test command is `make ci`, which runs `make lint test elab coverage formal
mutants`. `.ci/run` installs what the flow needs (Debian packages and a Python
virtual environment under `build/venv` from `dv/requirements.txt`) and calls
`make ci`. A run of `.ci/run` on a fresh clone with an empty HOME took
42 min 20 s on 8 cores and failed on the mutant report (M24) and on coverage,
both described under known issues. After they were mended, `make ci` on the
final commit, in that clone with an empty HOME, passed in 37 min 42 s on 8
cores: lint and elab clean on both builds, 632 tests passed and 13 failed,
all listed, four proofs, 30 mutant rows (26 killed, 2 proved equivalent, 2
waived) and coverage of 98.5% of lines and 98.8% of branches with every
cover-point bin hit.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and the minimal build; waivers with reasons are in `rtl/lint_waivers.vlt` |
| `make test` | every cocotb bench of `dv/benches.mk` on the simulator, with the bound checkers of `rtl/evr_sva.f` compiled in; `make test BENCH=name` runs one |
| `make elab` | the synthesis tool's lint on both builds, refusing latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv` (deliberate test bugs, never a switch in the product), each on a copy of the RTL against its bench; a row that survives passes only with its eqy proof in `dv/equiv/` or a waiver |
| `make formal` | the SymbiYosys proofs of `dv/formal/` at two phases; each property is also a concurrent assertion in `rtl/sva/` |
| `make upsets` | the upset campaign on the seed of the target, about half an hour, not part of `make test` or `make ci`; `make test BENCH=upsets_second` runs it on the second seed |
| `make test BENCH=phases_low` | the 1-2-3 adds and 3-2-1 drops of the phase-switch ramp in about a minute (`phases_low_min` on the minimal build), with the offsets, periods, on-times and inductor currents around every move in `build/results/phases_low/low_counts.json`; not part of `make test` |
| `make coverage` | the benches of `make test` under Verilator with line and branch coverage, merged, with the cover points of `dv/lib/cover_points.py`; it fails below 90% of lines or branches, on a bin that no bench hit, or on a failed test that is not listed; summary in `build/coverage/summary.txt` |
| `make synth` | synthesis of the default build at the slow corner, timing, and the netlist check of the kept storage |
| `make pnr` | synthesis, place and route at the slow and fast corners and the equivalence check of each of the eleven units, then the netlist of `make synth` on the simulator from an unknown start; not part of `make ci` |

A test that fails and is listed in `dv/known_failures.txt` is reported but
does not fail the run. The tool-specific commands are in `tools/`.

The testbench is cocotb 2.1 with cocotbext-apb and cocotb-coverage. The
transaction-level model `dv/model/evr_model.py` (with the shadow in
`dv/model/rpr_model.py`, hiccup and the configuration copies in
`dv/model/supervisor_model.py` and telemetry in `dv/model/tlm_model.py`) and
the NumPy plant `dv/model/plant.py` are written from the specification.

## Known issues

Each line is a feature not yet built, a missed target or check, a failing
test, or a weakness found, with its reason. The block is not released while
this list holds missed targets and open review rows.

- Failing tests, each listed in `dv/known_failures.txt` with its reason: `banks::test_step_one_phase`, `banks::test_step_eight_phases`, `banks_min::test_step_one_phase`, `banks_min::test_step_eight_phases`, `sharing::test_shares_after_load_step`, `sharing::test_ramp_phase_peaks`, `dvid::test_up_fastest`, `dvid_end::test_fast_up_ramp_end`, `phases::test_phase_switch_ramp`, `transient_loop::test_dvid_shed_during_release_override`, `transient_loop::test_shadow_upset_inverts_bounds`, `transient_loop::test_shadow_offset_forces_violations` and `units_tlm::test_close_updates` (`make test`, 632 passed and 13 failed on the final commit).
- Load steps of 30 A per phase: from one phase the output is still 17.1 mV from its target 30 us after the step (minimal build 16.3 mV) against 7.5 mV, and from eight phases (240 A) the peak is 53.6 mV against 45 mV (`make test BENCH=banks`, `banks_min`). The reset banks of two to seven phases are scaled from the eight-phase bank and the one-phase bank holds the eight-phase values, so the one-phase loop is slow. The 0 to 150 A target from eight phases is met.
- Current sharing on the mismatched board of the plant: 500 us after power good at 60 A a phase is up to 3.35 A from the mean, and 500 us after a step to 240 A up to 2.68 A, against the half trim step plus 0.5 A that the specification states, and on the 5 to 300 A ramp phase 0 peaks at 45.6 A against the 45 A cycle-by-cycle level (`make test BENCH=sharing`). On the matched plant of the phase-switch ramp phase 0 reaches 45.8 A, which fails `phases::test_phase_switch_ramp` although every move meets 8 mV.
- The cause of the slot-0 excess is found but not removed (DR-52): a slot whose offset is a multiple of the 16-clock frame sees the command at the same point of the output ripple in every period and carries more current. The integral trim removes the steady part only.
- End of a 40 mV/us upward DVID ramp at 100 A: overshoot 30.8 mV, counter-swing 10.7 mV and settling 21.4 us against 30 mV, 10 mV and 10 us (`make test BENCH=dvid`). With the shadow off the same ramp gives 27.9 mV, 9.4 mV and 20.0 us (`make test BENCH=dvid_end`). The other three ramp ends meet their bounds.
- Corner case of a DVID ramp that crosses a shed level during a load release (`transient_loop::test_dvid_shed_during_release_override`): the output ends 0.07 mV from 0.65 V, but a second, all-on override brings phases back and the count ends at 3 where the test expects 1.
- `transient_loop::test_shadow_upset_inverts_bounds` and `test_shadow_offset_forces_violations` fail with the re-anchor by agreement, the state-error repair and the P + I rules: the channel upset of the first is never seen and no rejection is counted, and in the second the main command lies outside the bounds on two of the three violations. Whether the tests or the shadow are at fault has not been found. The same corner case is made by `rpr_top::test_shadow_upset_inverts_bounds`, which passes.
- `units_tlm::test_close_updates` lets the error converter change its latency by 13 clocks between two conversions, which is outside the update spacing of the specification, and the bound checker of `evr_pid` stops it. The test must be changed.
- `make coverage` failed in the first fresh-clone run of `make ci`: eight tests failed under Verilator only, because the registers of `evr_pid` and the shadow-word parity bits that they reach by name were not public in the coverage build, and the wrapper of the pid upset bench was neither listed nor excluded. Both were mended (`dv/coverage/public.vlt`, `dv/coverage/exclusions.txt`), and `make ci` on the final commit passed.
- Mutant row M24 (the slot index of a phase that leaves, in `evr_phmgr`) survives `units_phmgr` and is waived with its reason, not proved; it is the second waiver beside M21. Row M30 left the table because its line is gone, and M34 was drawn in its place and is killed.
- The unit benches of `evr_pid`, `evr_dpwm` and `evr_regs` still check against models of their own in `dv/unit/` beside the one model in `dv/model/`.
- `make ci` took 37 min 42 s on 8 cores on the final commit (42 min 20 s in the fresh-clone run before it), against the aim of half an hour. Coverage, the mutant runs and the commit proof (11 min) run in parallel after the benches.
- The five coverage points reached by no bench before (dwell and rotation timer saturation, rejection-run saturation, the vote with both bounds past the held command, re-anchor below IMIN) have no test or exclusion of their own, and a bench for the crossed-limit re-anchor (`units_cover`) was not checked against them.
- Cases of the removed unit benches that no bench makes now: the two-phase parameter sets of the removed units, free-timing strobes of `evr_bal`, random protection traffic with hiccup, the hand-back preset at its extremes and a difference in two TMR copies (see the verification section of `doc/architecture.rst`).
- Review row DR-50 is open: the captured error code, the captured Vin code and the run, hold and active flags are single registers that the main and both shadow channels read, so an upset there moves all three alike with no violation until the next sample. The same `err_s0` load limits the timing of the shadow's edge-1 products.
- The shadow's held-state check passes an upset of up to 192 duty LSB in the main integrator or 74 in its derivative state while a command is held (error at -256, reset bank), and a later re-anchor takes it into both channels (`rpr::test_held_upset_bound`). The parity check of `evr_pid` reports such an upset and the shadow repairs it.
- A state-error repair that waits across a rejected pair restores a main state that carries the error (DR-48). It needs two upsets.
- A repair after an upset that changed no command (for example `kd_eprev_s1` after its last read) moves the command by up to half the pair width plus GUARD (DR-45).
- An upset of a single-copy applied word, bit 12 of `DVID_SLEW` during a DVID ramp, was missed in the extra table of the upset campaign (0.88 mV). Only the applied words that the main and the shadow both read, and OV, OCP, OCP_PHASE, ADC_CFG, OV_END and PHASE_CFG, are voted.
- The voted command register and the path after it to the PWM are single copies.
- Current ADC: after a lost conversion, a sample whose wrong tag names the lost phase sets the learnt latency two clocks long, every later sample then consumes the start before its own, and cause TAG follows after `ADC_CFG.TAG_LIMIT` samples. Found by reasoning, no test. Until the first sample after reset the match is by tag alone, so a wrong tag there still counts twice. "Exactly one warning per conversion" is checked through the model, the mismatch count and APB polling, which cannot tell one warning pulse from two.
- A bank switch put off because the new set has differing copies lets the phase count run up to 12 updates (minimal build 9) ahead of its bank (DR-49).
- Drop share: a kept phase that is replaced for a fault before its raised period loses its raise. At light load the first shed, 8 to 7 phases 20 us after power good, still moves the output by 12.3 mV while it settles from soft start (`make test BENCH=phases_low`; no requirement covers it).
- `make synth` was run on the design before the last change of the current-ADC tracker (+22.6 ps), and `make synth SYNTH_BUILD=minimal` on an earlier design (+37.9 ps). Neither was run on the design as delivered.
- Layout: `make pnr` was not run on this design. The port budgets of `syn/pnr/evr_unit.sdc` now split the period at every net between two units, but only `evr_ref` was laid out under them. The per-unit figures of the other ten units come from an earlier design, `evr_top` is not laid out, and the routed equivalence check runs with registers free, so it shows behaviour at the ports and not separate storage copies (`make synth` checks those).
- `rtl/evr_pid.v` holds about 850 lines of logic, past the 600-line split rule.
- The review of the changed rules (DR-44 to DR-53) was made while their RTL was being written, not before it.
- `sharing_moves` (shares at every phase count of the ramp, about an hour) has not finished a run.
- Scripts hold about 2,190 lines. Only the two duplicated parts were removed.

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
| `syn/README.rst` | synthesis constraints and results |
| `tools/README.rst` | the simulator and synthesis tools, their versions and the step each runs |
| `sw/evr_regs.h` | register header for software, generated from `rtl/include/evr_regmap.vh` and checked against it |

## Features

| Unit | Built |
| --- | --- |
| `evr_regs` | APB3 slave with zero wait states; shadow set and two active copies of the global set, eight banks and the derated set, with the derived shadow-channel coefficients and a 32-bit signature per set; atomic commit at an update boundary, which waits during a transient override; continuous scrub that rewrites a bad copy or signature and raises the configuration fault; applied registers that load only agreeing copies, the bank chosen from the bank select or lock, with the next values for the continuity recompute; status, write-one-to-clear, interrupt, telemetry read port |
| `evr_adc_if` | frame timer; error, Vout, Vin, temperature and pipelined round-robin current conversions; timeouts, tag matching with recovery from lost conversions, error cross-check, repetition and range warnings; total current |
| `evr_ref` | soft-start, DVID and soft-stop ramps with 16 fraction bits; load line; DAC code; all held in triplicated registers |
| `evr_pid` | PID with filtered derivative, 36-bit integrator, back-calculation anti-windup, integrator, output and duty clamps, Vin feed-forward from an interpolated constant table; integrator writers in priority (start value, shadow rollback, which also loads the derivative state and previous error, transient hand-back preset, continuity recompute at a commit or bank switch, accumulate); transient hold |
| `evr_rpr` | two shadow channels with 10-bit coefficients and 20-bit integrators in interval arithmetic, each with its own filter, anti-windup, clamps and feed-forward; bounds with guard, rejection of inverted or wide pairs with a width limit scaled by the feed-forward factor, vote, check of the main integrator and derivative state while a channel command is clamped, rollback of the main state after three violations, lock with the derated set, re-anchoring; voter state, rollback request and fault pulses triplicated |
| `evr_phmgr` | phase count from the filtered total current with per-count hysteresis and dwell; changes staged and announced on the bank select one update ahead; slot offsets from the 1/N table; rotation; faulted-phase replacement; all-in on a transient event or a fast upward DVID; state triplicated |
| `evr_tre` | load-step detection from the error level and two-sample slope; all-on and all-off overrides with timeout and exit levels; hand-back preset from the charge delivered; blanking |
| `evr_bal` | per-phase current-sharing trim of up to 6%; cycle-by-cycle positive and negative limits; diode emulation |
| `evr_dpwm` | eight trailing-edge channels with 9-bit coarse count, 5-bit fine code and 2-bit sigma-delta dither; minimum on and off times; period, offset and mask changes at period starts; all-on and all-off; override priority |
| `evr_prot` | run-state sequencer, OVP with low-side discharge and negative limit, UVP, total and per-phase OCP, over-temperature, UVLO, ADC, configuration, shadow and no-phase faults; latch or hiccup per fault with retry count and limit; power good; all state triplicated |
| `evr_tlm` | block averages of Vout, Iout and Pout over 2^k updates, peaks, 48-bit energy through a 24-bit pre-accumulator, 16-entry timestamped fault log behind a RAM wrapper, eight saturating upset and event counters |
| `evr_top` | both build options (default, and minimal without `evr_rpr` and `evr_tre`), reset synchronizers, enable-pin synchronizer |

## Measured results

Plant figures are on the plant at 12 V in, 0.75 V out, 100 nH per phase,
3 mF and 0.1 mOhm ESR, with the reset configuration unless the row says
otherwise.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Load step 0 to 150 A at 1 A/ns, eight fixed phases, peak deviation | 45 mV | 36.5 mV (minimal build 35.8 mV) | `make test BENCH=targets` (`targets_min`) |
| Deviation 30 us after that step | 1% (7.5 mV) | 2.2 mV (minimal build 2.8 mV) | `make test BENCH=targets` (`targets_min`) |
| Load step with the transient engine on, from eight phases | 45 mV, 7.5 mV after 30 us | 31.9 mV, 6.5 mV | `make test BENCH=transient` |
| Rotation over a long run at 40 A, two phases active | every installed phase takes a share, no double or short pulse | 45 to 62 pulses per phase, no count change, 0 pulse-rule findings | `make test BENCH=phases` |
| Load step with the transient engine on, from one phase | 45 mV, 7.5 mV after 30 us | 27.0 mV, 5.4 mV, with the reset apply level of 20 codes | `make test BENCH=transient` |
| Load step with the transient engine on, every command against the model, on the scripted converters | 45 mV, 7.5 mV after 30 us | eight phases 27.1 mV, 4.5 mV; one phase 37.7 mV, 7.98 mV (missed) | `make test BENCH=transient_loop` |
| Phase add or drop during a 5 to 300 A ramp | 8 mV each | worst 10.56 mV at the 2 to 1 drop (missed; minimal build 10.63 mV) | `make test BENCH=phases` (`phases_min`) |
| ADC-to-PWM latency, every update of a run | 10 clocks | 9 clocks on 1687 of 1687 updates (minimal build 8) | `make test BENCH=targets` (`targets_min`) |
| Soft start 0 to 0.75 V at 5 mV/us | no overshoot past the OV limit (0.9 V) | peak 0.7502 V, power good 4.96 us after the target | `make test BENCH=targets` |
| Minimum on and off times, one pulse per period, fixed phases | no finding | 0 findings in 675 pulses | `make test BENCH=targets` |
| Integrator inside its clamp through overload and a large DVID step | always | 0 updates outside in 9962 | `make test BENCH=targets` |
| Recovery from the output clamp against the independent closed loop of `dv/model/loop_tuning.py`, overload and release | back in the 1% band as predicted | 39.7 us and 2.1 us, predicted 39.3 us and 1.9 us, largest difference 2.9 mV (minimal build 2.1 mV); the DVID windows are not compared because the negative current limit tri-stated stages, which that loop does not model | `make test BENCH=loop_corners` (`loop_corners_min`) |
| Fault-free runs of the shadow (saturation, bank switch, commit, DVID, soft start, hand-back) | no violation, no rejection | none in the `rpr` bench and in `rpr_top::test_fault_free_step_and_commit` | `make test BENCH="rpr rpr_top"` |
| Upsets in `evr_pid`, `evr_rpr` and `evr_phmgr` masked or detected within two updates | 98% of 300 | 98.0% (213 masked, 77 masked and flagged, 4 detected, 6 missed) | `make upsets` |
| Worst Vout deviation from the upset-free run, over the same 300 upsets | 20 mV | 0.77 mV (`u_rpr.recip_next` bit 13) | `make upsets` |
| Return within 1% (7.5 mV) of the upset-free run | 10 us | no upset moved Vout by 7.5 mV | `make upsets` |
| Setup slack at 3.0 ns, slow corner, ideal clock, default build | 0 ps or more | -89.0 ps on 47 endpoints, all in the `evr_dpwm` path from the period register to a channel's fine code (missed, see known issues); 115,368 cells, 19,681 flops, 17,425 um2 | `make synth` |
| Setup slack, minimal build | 0 ps or more | +46.9 ps (met); 81,866 cells, 14,678 flops, 12,508 um2 | `make synth SYNTH_BUILD=minimal` |
| Storage kept apart by synthesis | three copies per TMR bit; copy A, copy B, derived pairs, signatures apart | 42 TMR registers (601 bits, 1,803 flops); 250 word copies, 90 derived-pair copies and 10 signatures, each one flop per defined bit | `make synth` |
| Formal proofs at two phases | proved | TMR masking, shutdown fault to kill, kill to PWM low, commit atomicity: all four proved by k-induction | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows: 27 killed, 2 proved equivalent by eqy (M06, M19), 1 waived with its reason (M21) | `make mutants` |
| Line and branch coverage | 90% | not measured on the integrated design (see known issues) | `make coverage` |

### Upset campaign

`make upsets` runs two copies of `evr_top` side by side in one simulation
(`dv/top/evr_upset_tb.v`), each on its own plant, with the bus, enable pin and
resets shared. After soft start the load ramps to 100 A and the loop settles.
Then one bit at a time is inverted in the second copy, at the end of a clock
drawn at random within the update. Register and bit are drawn uniformly over
the 4,464 flip-flop bits of `evr_pid`, `evr_rpr` and `evr_phmgr`, which the
test lists by elaborating the design. The first copy is the upset-free run.
Its bound checkers stay on, while those of the upset copy are turned off.

| Outcome | Rule |
| --- | --- |
| masked | `cmd_duty`, `pwm_o`, `pwm_en_o`, `fine_o`, `dac_code_o`, `pgood_o` and `fault_n_o` equal those of the upset-free copy in every clock of the window |
| masked and flagged | masked, and a check fired as well (a TMR mismatch or a rejected bound pair) |
| detected | `irq_o`, enabled for every `FAULT` bit and for `WARN.VIOLATION`, `REJECT`, `ROLLBACK` and `TMR`, is high by edge 0 of the third update after the upset |
| missed | an output differs and no detection came in time |

The window lasts 12 us, or ends earlier once every register outside
`evr_tlm` equals its twin and the plants agree. The Vout deviation is taken
against the upset-free plant, and the return time is the last clock at which
it exceeds 7.5 mV. The upset copy is then loaded with the whole register state
and plant of the upset-free copy. A window without a deposit after every 50th
upset checks that load, and the run fails if the copies part in it. The
figures for each upset are written to `build/upsets/upsets_each.json`.

Six upsets were missed. Five are low bits of the main state, which move the
command by less than the guard of the shadow bounds, so no violation is
raised: bits 1 and 5 of `u_pid.saterr`, bits 14 and 22 of `u_pid.dstate` and
bit 13 of `u_pid.integ`. None of them moved Vout by more than 0.34 mV. The
sixth, bit 0 of the stage strobe `u_pid.vld_s3`, changed `cmd_duty` four
clocks later without changing a PWM output.
The register, bit and clock of each upset are fixed by the seed, but the state
that each one meets depends on the timing of the whole run, so a change to the
test changes some outcomes.

## Building and testing

The test command is `make ci`, which runs `make lint test elab mutants
formal`. `.ci/run` installs what the flow needs (Debian packages and a Python
virtual environment under `build/venv` from `dv/requirements.txt`) and calls
`make ci`. A run of `.ci/run` on a fresh clone with an empty HOME took 14 min 53 s and 15 min 13 s in two runs on 8 cores, most of it in the mutant runs and the commit-atomicity proof.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and the minimal build; waivers with reasons are in `rtl/lint_waivers.vlt` |
| `make test` | every cocotb bench of `dv/benches.mk` on the simulator, with the bound checkers of `rtl/evr_sva.f` compiled in; `make test BENCH=name` runs one |
| `make elab` | the synthesis tool's lint on both builds, refusing latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each on a copy of the RTL against its bench; a row that survives passes only with its eqy proof in `dv/equiv/` or a waiver |
| `make formal` | the SymbiYosys proofs of `dv/formal/` at two phases; each property is also a concurrent assertion in `rtl/sva/` |
| `make upsets` | the upset campaign, which takes about five minutes and is therefore not part of `make test` or `make ci` |
| `make coverage` | the same benches under Verilator with line and branch coverage, summary in `build/coverage/summary.txt` |
| `make synth` | synthesis of the default build at the slow corner, timing, and the netlist check of the kept storage |

A test that fails and is listed in `dv/known_failures.txt` is reported but
does not fail the run. The tool-specific commands are in `tools/`.

The testbench is cocotb 2.1 with cocotbext-apb and cocotb-coverage. The
transaction-level model `dv/model/evr_model.py` (with the shadow in
`dv/model/rpr_model.py`, hiccup and the configuration copies in
`dv/model/supervisor_model.py` and telemetry in `dv/model/tlm_model.py`) and
the NumPy plant `dv/model/plant.py` are written from the specification.

## Known issues

Each line is a feature not yet built, a missed target or check, a failing
test, or a weakness found, with its reason.

- Missed target: a phase drop moves the output by up to 10.56 mV (2 to 1 phases at 19.6 A; minimal build 10.63 mV at 3 to 2) against the 8 mV limit. Every bank holds the reset coefficients, so the one-phase bank has no values of its own, and since a running PWM channel starts one period per counter cycle, a slot that moves later gives one longer period with one pulse, which carries less charge. Before that PWM rule (which removed a second pulse in the period of an offset change) the worst move was 8.74 mV.
- Failing tests, each listed in `dv/known_failures.txt`: `phases::test_phase_switch_ramp` and `phases_min::test_phase_switch_ramp` (the missed phase-switch target above), `top_tlm::test_clear_at_update_edge` and `top_tlm_min::test_clear_at_update_edge` (below), `transient_loop::test_load_step_one_against_model` and `transient_loop::test_dvid_shed_during_release_override` (below).
- Missed target on one bench: the 0 to 150 A step from one phase with the transient engine on, run on the scripted converters of `dv/lib/evr_env.py` with every command checked against the model, moves the output by up to 37.7 mV, most of it an overshoot when all-on fires the eight phases, and 30 us after the step the output is still 7.98 mV away against 7.5 mV (`make test BENCH=transient_loop`). The `transient` bench, whose converters have other latencies, measures 5.4 mV. The commands equal the model's, so the margin depends on the loop and the engine settings, not on the RTL.
- With `TRE_RELEASE` at 10 codes, a load release from 100 A to 10 A during a DVID ramp from 0.75 V to 0.65 V at 5 mV/us starts an all-off override, and after each hand-back and its 64 blanking updates the error is still past the release level, so eleven all-off overrides and one all-on follow within 50 us. Because all-off tri-states the phases, the low sides cannot pull the output down, and the rail ends 21.9 mV above 0.65 V with five phases active instead of one (`transient_loop::test_dvid_shed_during_release_override`, listed). Every command equals the model's, so this follows from the specified release detection and blanking, which take no account of a falling reference. The run does not separate that from the slow pull-down of the loop between the overrides.
- Six of the 300 upsets were missed (see the upset campaign above), so the campaign meets its 98% target with no upset to spare: low bits of the main saturation error, derivative state and integrator, which move the command by less than the shadow's guard, and the stage strobe `u_pid.vld_s3`, which changed the command word without a detection. Every upset was made at a steady 100 A, none during a load step, a phase move or a DVID ramp. The run before the slot-offset step register of `evr_phmgr` lost its constant top bit drew from 4,467 bits and reached 99.0% with three misses, all low state bits. Two earlier runs, before the rollback request and the fault pulses of the shadow were triplicated, drew other bits: one reached 97.67% and missed a spurious rollback request, which moved Vout by 41.7 mV, and the next reached 98.33% but a spurious `FAULT.RPR_STOP` stopped the rail (390.7 mV). Both were single flops then.
- Missed target: setup slack of the default build is -89.0 ps at the slow corner (`make synth`, 47 failing endpoints, total -3,121.3 ps). Every failing endpoint is in `evr_dpwm`, on the path from the period register through the offset compare, the period start and the distance to the next period start to the fine code, last-clock flag, low count and enable of the channels. In five runs made while other units changed and `evr_dpwm` did not, the worst slack of that path ranged from -121.6 ps to +32.0 ps, so its result follows how synthesis trades area elsewhere and a fix must leave it a wide margin.
- `make synth SYNTH_BUILD=minimal` meets timing but its netlist check fails on `u_prot.u_event`, whose two shadow fault events are constant without `evr_rpr`, so each copy keeps 17 of its 19 flip-flops.
- Not measured: line and branch coverage of the integrated design. The Verilator build of one bench with every register public took about 26 minutes for `evr_regs` alone, so `make coverage` was run only on unit benches (`evr_regs` 100%, `evr_rpr` 98.4% of lines, the `adc_if`, `bal`, `dpwm`, `ref`, `tmr_reg` and `pid` benches 100%), and coverage is not part of `make ci`.
- `make ci` took about 15 minutes on 8 cores in two fresh-clone runs, over the ten-minute aim for the per-landing checks: the mutant rows wait for their benches' own runs, and the eqy proof of M06 (about 4.6 minutes) and the commit-atomicity proof (about 5 minutes) are the longest single steps.
- Not run: place and route at both corners, equivalence of the routed netlist, and a test of the synthesized netlist (`make pnr` does not exist yet).
- Deviation: besides the fine band, the shadow is re-anchored from the main when the pair is wider than half the width limit and contains the main, and on every vote that finds the main inside while a channel command is clamped. The requirement re-anchors only within the fine band. Without the first rule a fault-free run with a large error held below saturation widens the pair until it is rejected (6 of 40 random runs of the model). Without the second the channel integrators part behind the clamp by about 1300 duty LSB at the error rail, and an upset of the main integrator inside that spread is taken into both channels when the clamp releases (DR-32).
- While a command is clamped, an upset of the main integrator smaller than one update's spread of the channel integrators plus GUARD (about 130 + 64 duty LSB at the error rail with the reset bank), or of the derivative state smaller than GUARD, passes the state check and is loaded into both channels by the re-anchor of that update. Found by reasoning, not by a test.
- DR-21: the cycle-by-cycle current limit and phase OCP use one level, so under all-on a limited phase latches its `PHASE_FAULT`. Not fixed; the transient engine is off at reset.
- DR-23: an upset in an applied `ADC_CFG` or `OCP_PHASE` word can latch `FAULT.ADC` or a phase fault within one update, because those checks have no second sample. Not fixed.
- DR-25: the main and both shadow channels read the same applied limit registers, so an upset in IMAX reaches all three without a violation. Not fixed.
- DR-26, DR-27, DR-28 (bank mixing while a copy is bad, unequal converter latency, a shadow upset while a write waits): not fixed, see `doc/design_review.rst`.
- Synthesis joins 160 register bits of the lower and upper shadow channels that hold equal values, so an upset there moves both bounds together. The voted command register and the path after it to the PWM are single copies.
- `top_tlm::test_clear_at_update_edge` fails on both builds: a `TLM_CTRL.CLEAR` whose access edge is an edge 0 drops that update from the peaks, the first window and the energy, where the specification counts it.
- Current ADC: with one active phase, a lost conversion is absorbed by the next start of the same phase without a warning when the timeout exceeds the latency by two or more. A wrong tag that names the next phase gives two tag warnings.
- Current balance is proportional only, so about 5% of the open-loop imbalance remains at 0.75 V. With a 20 us dwell and gain 8 a phase can reach the phase OCP level at 210 A before the trim acts.
- PWM: a period change that leaves a held offset at or above the new period delays or skips that channel's pulse once. With MIN_ON + MIN_OFF above the period no pulse is produced.
- A few field names of `rtl/include/evr_regmap.vh` differ from the specification's (`PWM_MIN` ON and OFF for MIN_ON and MIN_OFF, `DUTY_LIMIT` MIN and MAX for DMIN and DMAX). The header check maps them.
- The mutant draw skips reset branches, whose values are constants; the rows drawn before that rule (M06, M19, M21) are reset values of registers written before they are read, kept and handled by proof.

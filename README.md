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
| `evr_regs` | APB3 slave with zero wait states; shadow set and two active copies of the global set, eight banks and the derated set, with the derived shadow-channel coefficients and a 32-bit signature per set; atomic commit at an update boundary, which waits during a transient override; continuous scrub that rewrites a bad copy or signature and raises the configuration fault; applied registers that load only agreeing copies, the bank chosen from the bank select or lock, with the next values for the continuity recompute; status, write-one-to-clear, interrupt, telemetry read port |
| `evr_adc_if` | frame timer; error, Vout, Vin, temperature and pipelined round-robin current conversions; timeouts, tag matching with recovery from lost conversions, error cross-check, repetition and range warnings; total current |
| `evr_ref` | soft-start, DVID and soft-stop ramps with 16 fraction bits; load line; DAC code; all held in triplicated registers |
| `evr_pid` | PID with filtered derivative, 36-bit integrator, back-calculation anti-windup, integrator, output and duty clamps, Vin feed-forward from an interpolated constant table; integrator writers in priority (start value, shadow rollback, which also loads the derivative state and previous error, transient hand-back preset, continuity recompute at a commit or bank switch, accumulate); transient hold |
| `evr_rpr` | two shadow channels with 10-bit coefficients and 20-bit integrators in interval arithmetic, each with its own filter, anti-windup, clamps and feed-forward; bounds with guard, rejection of inverted or wide pairs with a width limit scaled by the feed-forward factor, vote, check of the main integrator and derivative state while a channel command is clamped, rollback of the main state after three violations, lock with the derated set, re-anchoring; voter state, rollback request and fault pulses triplicated |
| `evr_phmgr` | phase count from the filtered total current with per-count hysteresis and dwell; changes staged and announced on the bank select one update ahead; slot offsets from the 1/N table; rotation; faulted-phase replacement; all-in on a transient event or a fast upward DVID; state triplicated |
| `evr_tre` | load-step detection from the error level and two-sample slope; all-on and all-off overrides with timeout and exit levels; hand-back preset from the charge delivered; blanking |
| `evr_bal` | per-phase current-sharing trim of up to 6%; cycle-by-cycle positive and negative limits; diode emulation |
| `evr_dpwm` | eight trailing-edge channels with 9-bit coarse count, 5-bit fine code and 2-bit sigma-delta dither; minimum on and off times; period, offset and mask changes at period starts; drop share, which raises the next on-time of the kept channels at a phase drop; all-on and all-off; override priority |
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
| Load step with the transient engine on, from one phase | 45 mV, 7.5 mV after 30 us | 26.4 mV, 3.3 mV, with the reset apply level of 20 codes | `make test BENCH=transient` |
| Load step with the transient engine on, every command against the model, on the scripted converters | 45 mV, 7.5 mV after 30 us | eight phases 27.1 mV, 4.5 mV; one phase 28.3 mV, 4.0 mV | `make test BENCH=transient_loop` |
| Phase add or drop during a 5 to 300 A ramp | 8 mV each | worst 8.32 mV at the 4 to 3 drop at 79.2 A (missed; minimal build 9.42 mV at the 2 to 1 drop at 19.6 A); adds at most 5.79 mV | `make test BENCH=phases` (`phases_min`) |
| ADC-to-PWM latency, every update of a run | 10 clocks | 9 clocks on 1687 of 1687 updates (minimal build 8) | `make test BENCH=targets` (`targets_min`) |
| Soft start 0 to 0.75 V at 5 mV/us | no overshoot past the OV limit (0.9 V) | peak 0.7502 V, power good 4.96 us after the target | `make test BENCH=targets` |
| Minimum on and off times, one pulse per period, fixed phases | no finding | 0 findings in 675 pulses | `make test BENCH=targets` |
| Integrator inside its clamp through overload and a large DVID step | always | 0 updates outside in 9962 | `make test BENCH=targets` |
| Recovery from the output clamp against the independent closed loop of `dv/model/loop_tuning.py`, overload and release | back in the 1% band as predicted | 39.7 us and 2.1 us, predicted 39.3 us and 1.9 us, largest difference 2.9 mV (minimal build 2.1 mV); the DVID windows are not compared because the negative current limit tri-stated stages, which that loop does not model | `make test BENCH=loop_corners` (`loop_corners_min`) |
| Fault-free runs of the shadow (saturation, bank switch, commit, DVID, soft start, hand-back) | no violation, no rejection | none in the `rpr` bench, in `rpr_top::test_fault_free_step_and_commit` and over the 14 phase changes of `phases::test_phase_switch_ramp` | `make test BENCH="rpr rpr_top phases"` |
| Upsets in `evr_pid`, `evr_rpr` and `evr_phmgr` masked or detected within two updates | 98% of 300 | 97.67% (217 masked, 76 masked and flagged, 7 missed; missed, see known issues) | `make upsets` |
| Worst Vout deviation from the upset-free run, over the same 300 upsets | 20 mV | 0.60 mV (`u_pid.kd_eprev_s1` bit 7) | `make upsets` |
| Return within 1% (7.5 mV) of the upset-free run | 10 us | no upset moved Vout by 7.5 mV | `make upsets` |
| Setup slack at 3.0 ns, slow corner, ideal clock, default build | 0 ps or more | -147.8 ps on 21 endpoints, all in the `evr_dpwm` path from the period register to a channel's fine code (missed, see known issues); 123,235 cells, 20,521 flops, 18,602 um2 | `make synth` |
| Setup slack, minimal build | 0 ps or more | +46.9 ps (met) on the design before the drop share, the all-on rule and the last shadow and configuration changes; not synthesized since | `make synth SYNTH_BUILD=minimal` |
| Storage kept apart by synthesis | three copies per TMR bit; copy A, copy B, derived pairs, signatures apart | 49 TMR registers (709 bits, 2,127 flops); 250 word copies, 90 derived-pair copies and 10 signatures, each one flop per defined bit | `make synth` |
| Place and route of each of the eleven units at 3.0 ns, slow and fast corners | every net routed, no router DRC violation, setup and hold slack of 0 ps or more at both corners | all 11 units met: 0 unrouted nets, 0 wiring faults and 0 DRC violations in each; worst setup slack +291.8 ps (`evr_ref`, slow corner), worst hold slack +31.5 ps (`evr_regs`, fast corner) | `make pnr` (each unit by `make pnr-UNIT`) |
| Routed netlist of each unit against its RTL | proved equal | 11 of 11 proved | `make pnr` (each unit by `make pnr-UNIT`) |
| Synthesized netlist of the default build, every register starting unknown | every output known after reset | every output known and at its reset level after 20 clocks of reset, and known in each of the 40 clocks after release | `make pnr-netlist` |
| Soft start of that netlist on the plant at 40 mV/us | DAC codes of the model, no overshoot past the OV limit, power good | every DAC code as the model, peak 0.7649 V, power good 23.8 us after the enable, no unknown output | `make pnr-netlist` |
| Formal proofs at two phases | proved | TMR masking, shutdown fault to kill, kill to PWM low, commit atomicity: all four proved by k-induction | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows: 27 killed, 2 proved equivalent by eqy (M06, M19), 1 waived with its reason (M21) | `make mutants` |
| Line and branch coverage, both builds and the unit benches merged | 90% of lines and of branches | 99.8% of lines (834 of 836), 99.5% of branches (621 of 624) (on an earlier design, see known issues) | `make coverage` |
| Cover points of the five corner cases and the four invariants | every bin hit | 16 of 16 bins hit | `make coverage` |

### Upset campaign

`make upsets` runs two copies of `evr_top` side by side in one simulation
(`dv/top/evr_upset_tb.v`), each on its own plant, with the bus, enable pin and
resets shared. After soft start the load ramps to 100 A and the loop settles.
Then one bit at a time is inverted in the second copy, at the end of a clock
drawn at random within the update. Register and bit are drawn uniformly over
the 4,496 flip-flop bits of `evr_pid`, `evr_rpr` and `evr_phmgr`, which the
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

Seven upsets were missed (see known issues), all low bits of the main state or
of its reciprocal path, which move the command by less than the guard of the
shadow bounds, so no violation is raised. None moved Vout by more than 0.6 mV.
The register, bit and clock of each upset are fixed by the seed, but the state
that each one meets depends on the timing of the whole run, so a change to the
test changes some outcomes.

### Coverage

`make coverage` builds one Verilator model per distinct top, parameter set and
define set, and the benches of that model share it. Only the top module of the
bench is public, with the few lower registers and nets that the tests read or
deposit into listed in `dv/coverage/public.vlt`, and long functions are split
so that the C++ files compile in parallel (`COV_BUILD_JOBS`, 3 by default).
With every signal public the C++ build of one model had taken about 26
minutes. Verilator places one line point at the head of each block of
statements, so the line figure counts blocks, not every source line. Line and
branch points are merged over the instances and parameterizations that share a
source line. The bound checkers and one
unreachable decode arm are excluded, each with its reason, in
`dv/coverage/exclusions.txt`. The cover points are cocotb-coverage points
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

The test command is `make ci`, which runs `make lint test elab mutants
formal`. `.ci/run` installs what the flow needs (Debian packages and a Python
virtual environment under `build/venv` from `dv/requirements.txt`) and calls
`make ci`. A run of `.ci/run` on a fresh clone with an empty HOME took 15 min 23 s on 8 cores, while a synthesis ran beside it for part of the run (675 tests passed and 4 failed, all listed; 30 mutant rows; four proofs). Every unit now runs at the top level, so the aim for `make ci` is half an hour.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and the minimal build; waivers with reasons are in `rtl/lint_waivers.vlt` |
| `make test` | every cocotb bench of `dv/benches.mk` on the simulator, with the bound checkers of `rtl/evr_sva.f` compiled in; `make test BENCH=name` runs one |
| `make elab` | the synthesis tool's lint on both builds, refusing latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each on a copy of the RTL against its bench; a row that survives passes only with its eqy proof in `dv/equiv/` or a waiver |
| `make formal` | the SymbiYosys proofs of `dv/formal/` at two phases; each property is also a concurrent assertion in `rtl/sva/` |
| `make upsets` | the upset campaign, which takes about five minutes and is therefore not part of `make test` or `make ci` |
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
test, or a weakness found, with its reason.

- Missed target: a phase drop moves the output by up to 8.32 mV (4 to 3 phases at 79.2 A; minimal build 9.42 mV at 2 to 1) against the 8 mV limit. At a drop the kept PWM channels take over the on-time of the dropped phases (drop share), which at 12 V in and 0.75 V out carries about one ripple current in total (7 to 8.5 A), while the dropped phase carries 10 to 25 A at the reset drop levels. The loop covers the rest, and every bank holds the reset coefficients. The drops from 8 down to 2 phases dip by 4.1 to 8.3 mV, 2 to 3.5 us after the drop, on both builds. The one-phase loop is slow, so at the 2 to 1 drop of the minimal build the output first dips by 3.4 mV and then rises through the whole 15 us window to 9.42 mV. The worst move shifts by about 1 mV with small changes of timing elsewhere in the run. A first attempt on the bank side gave each bank its own reset values from a table generated by `dv/model/loop_tuning.py`. Stiffer reset banks for fewer phases (the eight-phase bank scaled toward 8/N, which holds the crossover, see `dv/model/loop_tuning.py`) brought the 3 to 2 and 2 to 1 drops to 3.1 to 3.9 mV and the drops from 8 down to 3 phases to 5.7 to 7.8 mV, but they are not used. With two or more phases they drove the phase currents apart faster than the balance trim shares them, and in three of five ramp runs a phase crossed the 50 A phase OCP level, after which the count could not reach 8 and the rail ended with no healthy phase. A stiffer one-phase bank (1.5 to 7.7 times) made the 150 A step from one phase in `transient` peak at 38.6 to 66.7 mV instead of 27.0 mV, or latched phases by phase OCP. Every bank therefore still resets to the eight-phase values.
- On the phase-switch ramp with the eight-phase bank the phase in slot 0 carries 10 to 12 A more than the others after each add (45.7 A peaks against 33 to 36 A at 119 A on four phases, read from the plant in a run of the `phases` bench), which leaves about 4 A to the 50 A phase OCP level.
- Drop share at light load: in the first shed at 5 A each dropped phase carries far less than the ripple current, so the share overshoots and the output rises after the drops from 7 down to 1 phase by up to 5.8 mV (minimal build 7.2 mV, `make test BENCH=phases_low`). The first drop, 8 to 7 phases 20 us after power good, dips by 14.8 mV while the output still settles from soft start. No requirement covers these drops.
- `make coverage` was run on an earlier design, before these changes (the drop share, the all-on rule, the level re-arm and ramp allowance, the rollback changes, the voted applied words), and not since. Its figures in the table above are from that design.
- Failing tests, each listed in `dv/known_failures.txt`: `phases::test_phase_switch_ramp` and `phases_min::test_phase_switch_ramp` (the missed phase-switch target above), `transient_loop::test_dvid_shed_during_release_override` (below) and `transient::test_step_to_rated_load` (DR-21, below).
- With `TRE_RELEASE` at 10 codes, a load release from 100 A to 10 A during a DVID ramp from 0.75 V to 0.65 V at 5 mV/us starts one all-off override, the count sheds to one phase, and 50 us after the commit the output is still 9.6 mV from 0.65 V against 6.5 mV (1%) (`transient_loop::test_dvid_shed_during_release_override`, listed). After the override the one-phase loop tracks the ramp 10 to 20 codes behind, undershoots to about 635 mV when the ramp ends and recovers slowly, which the engine does not change.
- The transient engine sees the reference only through the DVID flag of the phase manager, which raises the apply level by `TRE_APPLY.LAG` during an upward ramp faster than `DVID_FAST`. A slower ramp, or a downward ramp, whose tracking lag alone exceeds a level starts one override when it crosses the level (the level re-arm stops it from repeating), so the levels must stay above the lag of those ramps. Two ramps have been run on the plant at 100 A: 5 mV/us down with the release level at 10 codes (`transient_loop::test_dvid_ramp_alone_starts_no_override`, error within 3 codes) and 40 mV/us up with the reset apply levels (`transient_loop::test_fast_dvid_up_ramp_starts_no_override`).
- After that 40 mV/us upward ramp from 0.75 V to 0.85 V at 100 A, with eight fixed phases and the reset bank, the output overshoots to 891.4 mV against an `OV.LIMIT` of 900 mV, and the error stays beyond -20 codes for about 15 us before the output comes within 1% at 30 us (`transient_loop::test_fast_dvid_up_ramp_starts_no_override`). No override starts. The overshoot comes from the integrator that carried the ramp, and no test bounds it.
- Missed target: 7 of the 300 upsets were missed, 97.67% masked or detected against 98% (`make upsets`, 4,496 bits). All seven are low bits of the main state or of its reciprocal path (`u_pid.saterr` bit 4, `u_pid.kd_eprev_s1` bit 7, `u_pid.integ` bits 14 and 16, `u_pid.recip_step_s1` bit 3, `u_pid.recip_s0` bit 7, `u_pid.recip_next` bit 8), which move the command by less than the guard of the shadow bounds and Vout by at most 0.6 mV. Every upset was made at a steady 100 A, none during a load step, a phase move or a DVID ramp. The register, bit and clock of each upset are fixed by the seed, but the state each meets depends on the whole run, so earlier designs of this day drew other outcomes: 97.33% (8 missed, two of them the then single-copy stage strobes `u_pid.vld_s1` and `u_pid.vld_s4`, which are now triplicated), 99.0% (3 missed), 98.0% (6 missed), and before the rollback request and the fault pulses of the shadow were triplicated 97.67% with a spurious rollback request that moved Vout by 41.7 mV and 98.33% with a spurious `FAULT.RPR_STOP` that stopped the rail.
- Missed target: setup slack of the default build is -147.8 ps at the slow corner (`make synth`, 21 failing endpoints, total -1,330.7 ps), all in `evr_dpwm`, on the path from the period register through the offset bounds and the period-end test to the fine code of the channels. The run before the stage strobes of `evr_pid` were triplicated gave -83.6 ps (28 endpoints, 25 in `evr_dpwm`, 2 in `evr_rpr`, 1 in `evr_pid`), which shows how far the synthesis result of that path moves with changes elsewhere. The synthesis estimate of the laid-out block meets the clock with 38 ps to spare, and every unit meets both corners after layout (`make pnr`), but the path needs an RTL fix with a wide margin.
- `make synth SYNTH_BUILD=minimal` met timing on the design before the drop share, but its netlist check failed on `u_prot.u_event`, whose two shadow fault events are constant without `evr_rpr`, so each copy keeps 17 of its 19 flip-flops. It was not run on the final design.
- `make coverage` is not part of `make ci`. One run of `make -j2 coverage COV_BUILD_JOBS=1` took 52 minutes on the 8-core machine while other jobs ran on it, with 24 verilated models whose builds add up to 45 minutes and 43 bench runs that add up to 46 minutes. A second run with the models already built took 21 minutes. It joins `make ci` once a run is shown to take about 12 minutes on 8 cores, which keeps `make ci` within its half-hour aim.
- Five coverage points are reached by no bench (`make coverage`): the saturation of the dwell timer and of the rotation timer in `evr_phmgr`, which needs a run without a phase move or a rotation for longer than the timer range, the saturation of the rejection run in the shadow voter, which needs more consecutive rejections than the run counter holds, the vote case in which the lower bound is above the held command and the upper bound below it, and the re-anchor of a shadow channel to a main integrator below the channel's IMIN.
- Layout is done unit by unit. `evr_top` is not laid out, and a net between two units is timed in each unit only against the port budgets of `syn/pnr/evr_unit.sdc`, which do not add up to the period, so the joined design is not shown to meet the clock. `evr_regs` alone has 55,954 cells and was laid out whole.
- The equivalence check of each routed unit runs with registers free (mode replace), because a job that pairs registers by name stopped without an answer. It shows equal behaviour at the unit's ports, not that every storage copy stays a flip-flop of its own. `make synth` checks that on the whole netlist.
- The per-unit figures were measured by `make pnr-UNIT` and `make pnr-netlist`, the steps that `make pnr` runs in turn. One run of `make pnr` over all eleven units has not been made. `make pnr PNR_UNITS="ref tre"` ran the target itself from start to end and passed, with the same figures for both units. The steps took about 80 minutes in all on 3 cores, of which the equivalence check of `evr_regs` took 25 and the netlist soft start 16.
- Deviation: besides the fine band, the shadow is re-anchored from the main when the pair is wider than half the width limit and contains the main, and on every vote that finds the main inside while a channel command is clamped. The requirement re-anchors only within the fine band. Without the first rule a fault-free run with a large error held below saturation widens the pair until it is rejected (6 of 40 random runs of the model). Without the second the channel integrators part behind the clamp by about 1300 duty LSB at the error rail, and an upset of the main integrator inside that spread is taken into both channels when the clamp releases (DR-32).
- While a command is clamped, an upset of the main integrator smaller than one update's spread of the channel integrators plus GUARD (about 130 + 64 duty LSB at the error rail with the reset bank), or of the derivative state smaller than GUARD, passes the state check and is loaded into both channels by the re-anchor of that update. Found by reasoning, not by a test.
- DR-21 is fixed only in part. The cycle-by-cycle limit has its own level, and under a transient all-on a phase whose end flag is high is now held low until a sample of its current is back at or below that level. On the plant a 150 to 300 A step at 1 A/ns, with the transient engine on and eight fixed phases, no longer removes a phase (peak phase current 50.7 A, no `PHASE_FAULT`), but it latches `FAULT.OCP` 279 clocks after the step (`transient::test_step_to_rated_load`, listed). The 80-clock all-on raises every phase from about 19 A to about the 45 A reset level of `OCP_PHASE.CBC`, and eight phases there sum to more than the 350 A reset level of `OCP.LIMIT`. The same test passed in one run with `OCP_PHASE.CBC` written to 40 A (peak phase current 47.3 A), so the reset levels, not the PWM, decide the remaining failure. A run with `OCP.LIMIT` raised to 380 A latched `PHASE_FAULT` of phase 4 instead, and two tests written for the 350 A level failed, so the reset levels were not changed. The transient engine is off at reset.
- DR-25: the main and both shadow channels read the same applied limit registers, so an upset in IMAX reaches all three without a violation. Not fixed.
- DR-26, DR-27, DR-28 (bank mixing while a copy is bad, unequal converter latency, a shadow upset while a write waits): not fixed, see `doc/design_review.rst`.
- DR-35, DR-36 and DR-40 are open and come from a review of the specification, which found a drop share lost at a rotation or kept through an add, the additive drop-share factor, and the raised on-time that bypasses DMAX (see `doc/design_review.rst`). DR-33, DR-34, DR-37, DR-38 and DR-39 from the same review are fixed.
- On an update that announces a recompute and rejects the shadow pair, the re-anchor of edge 8 is lost, because the channels take at the next edge 0 the recompute value formed at edge 5 from their state before the re-anchor. The pair is repaired one update later, at the cost of one more unchecked command (`rpr::test_dr37_lock_exit_rejected_pair` allows three rejected votes in a row for this reason).
- Synthesis joins 160 register bits of the lower and upper shadow channels that hold equal values, so an upset there moves both bounds together. The voted command register and the path after it to the PWM are single copies.
- Current ADC: with one active phase, a lost conversion is absorbed by the next start of the same phase without a warning when the timeout exceeds the latency by two or more. A wrong tag that names the next phase gives two tag warnings.
- Current balance is proportional only, so about 5% of the open-loop imbalance remains at 0.75 V. With a 20 us dwell and gain 8 a phase can reach the phase OCP level at 210 A before the trim acts.
- PWM: a period change that leaves a held offset at or above the new period delays or skips that channel's pulse once. With MIN_ON + MIN_OFF above the period no pulse is produced.
- A few field names of `rtl/include/evr_regmap.vh` differ from the specification's (`PWM_MIN` ON and OFF for MIN_ON and MIN_OFF, `DUTY_LIMIT` MIN and MAX for DMIN and DMAX). The header check maps them.
- The mutant draw skips reset branches, whose values are constants; the rows drawn before that rule (M06, M19, M21) are reset values of registers written before they are read, kept and handled by proof.

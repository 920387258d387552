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
| Upsets in `evr_pid`, `evr_rpr` and `evr_phmgr` masked or detected within two updates | 98% of 300 | 99.0% (214 masked, 77 masked and flagged, 6 detected, 3 missed) | `make upsets` |
| Worst Vout deviation from the upset-free run, over the same 300 upsets | 20 mV | 1.48 mV (`u_pid.alpha_dhh_s1` bit 26) | `make upsets` |
| Return within 1% (7.5 mV) of the upset-free run | 10 us | no upset moved Vout by 7.5 mV | `make upsets` |
| Setup slack at 3.0 ns, slow corner, ideal clock, default build | 0 ps or more | -36.3 ps in the `evr_bal` average multiply and -22.0 ps in the `evr_dpwm` fine codes, 21 failing endpoints (missed, see known issues); 122,725 cells, 20,222 flops, 18,449 um2 | `make synth` |
| Setup slack, minimal build | 0 ps or more | -93.3 ps in the `evr_bal` average multiply (missed) | `make synth SYNTH_BUILD=minimal` |
| Storage kept apart by synthesis | three copies per TMR bit; copy A, copy B, derived pairs, signatures apart | 46 TMR registers (680 bits, 2,040 flops); 250 word copies, 90 derived-pair copies and 10 signatures, each one flop per defined bit | `make synth` |
| Formal proofs at two phases | proved | TMR masking, shutdown fault to kill, kill to PWM low, commit atomicity: all four proved by k-induction | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows: 27 killed, 2 proved equivalent by eqy (M06, M19), 1 waived with its reason (M21) | `make mutants` |
| Line and branch coverage | 90% | not measured on the integrated design (see known issues) | `make coverage` |

### Upset campaign

`make upsets` runs two copies of `evr_top` side by side in one simulation
(`dv/top/evr_upset_tb.v`), each on its own plant, with the bus, enable pin and
resets shared. After soft start the load ramps to 100 A and the loop settles.
Then one bit at a time is inverted in the second copy, at the end of a clock
drawn at random within the update. Register and bit are drawn uniformly over
the 4,467 flip-flop bits of `evr_pid`, `evr_rpr` and `evr_phmgr`, which the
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

Three upsets were missed, each a low bit of the main state that moves the
command by less than the guard of the shadow bounds, so no violation is
raised: bit 2 of `u_pid.saterr` (0.4 duty LSB through the anti-windup
gain), bit 19 of `u_pid.dstate` (8 duty LSB) and bit 10 of
`u_pid.integ` (1/64 duty LSB). None moved Vout by more than 0.36 mV.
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
| `make test BENCH=phases_low` | the 1-2-3 adds and 3-2-1 drops of the phase-switch ramp in about a minute (`phases_low_min` on the minimal build), with the offsets, periods, on-times and inductor currents around every move in `build/results/phases_low/low_counts.json`; not part of `make test` |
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

- Missed target: a phase drop moves the output by up to 8.32 mV (4 to 3 phases at 79.2 A; minimal build 9.42 mV at 2 to 1) against the 8 mV limit. At a drop the kept PWM channels take over the on-time of the dropped phases (drop share), which at 12 V in and 0.75 V out carries about one ripple current in total (7 to 8.5 A), while the dropped phase carries 10 to 25 A at the reset drop levels. The loop covers the rest, and every bank holds the reset coefficients. The drops from 8 down to 2 phases dip by 4.1 to 8.3 mV, 2 to 3.5 us after the drop, on both builds. The one-phase loop is slow, so at the 2 to 1 drop of the minimal build the output first dips by 3.4 mV and then rises through the whole 15 us window to 9.42 mV. The worst move shifts by about 1 mV with small changes of timing elsewhere in the run. A first attempt on the bank side gave each bank its own reset values from a table generated by `dv/model/loop_tuning.py`. Stiffer reset banks for fewer phases (the eight-phase bank scaled toward 8/N, which holds the crossover, see `dv/model/loop_tuning.py`) brought the 3 to 2 and 2 to 1 drops to 3.1 to 3.9 mV and the drops from 8 down to 3 phases to 5.7 to 7.8 mV, but they are not used. With two or more phases they drove the phase currents apart faster than the balance trim shares them, and in three of five ramp runs a phase crossed the 50 A phase OCP level, after which the count could not reach 8 and the rail ended with no healthy phase. A stiffer one-phase bank (1.5 to 7.7 times) made the 150 A step from one phase in `transient` peak at 38.6 to 66.7 mV instead of 27.0 mV, or latched phases by phase OCP. Every bank therefore still resets to the eight-phase values.
- On the phase-switch ramp with the eight-phase bank the phase in slot 0 carries 10 to 12 A more than the others after each add (45.7 A peaks against 33 to 36 A at 119 A on four phases, read from the plant in a run of the `phases` bench), which leaves about 4 A to the 50 A phase OCP level.
- Drop share at light load: in the first shed at 5 A each dropped phase carries far less than the ripple current, so the share overshoots and the output rises after the drops from 7 down to 1 phase by up to 5.8 mV (minimal build 7.2 mV, `make test BENCH=phases_low`). The first drop, 8 to 7 phases 20 us after power good, dips by 14.8 mV while the output still settles from soft start. No requirement covers these drops.
- Not rerun since the drop share and the all-on rule for the end flag were added to `evr_dpwm`: `make coverage` of the `dpwm` bench, and `make mutants` apart from the `dpwm` rows M20 and M22, which are killed.
- Missed target: setup slack of the minimal build is -93.3 ps in the `evr_bal` average multiply. Two restructurings of that path made the default build worse and were reverted.
- Failing tests, each listed in `dv/known_failures.txt`: `phases::test_phase_switch_ramp` and `phases_min::test_phase_switch_ramp` (the missed phase-switch target above), `transient_loop::test_dvid_shed_during_release_override` (below) and `transient::test_step_to_rated_load` (DR-21, below).
- With `TRE_RELEASE` at 10 codes, a load release from 100 A to 10 A during a DVID ramp from 0.75 V to 0.65 V at 5 mV/us starts one all-off override, the count sheds to one phase, and 50 us after the commit the output is still 9.6 mV from 0.65 V against 6.5 mV (1%) (`transient_loop::test_dvid_shed_during_release_override`, listed). After the override the one-phase loop tracks the ramp 10 to 20 codes behind, undershoots to about 635 mV when the ramp ends and recovers slowly, which the engine does not change.
- The transient engine does not see the reference. A DVID ramp whose tracking lag alone exceeds a level starts one override when it crosses the level (the level re-arm stops it from repeating), so the levels must stay above the lag of the fastest ramp in use. Only the 5 mV/us ramp at 100 A with the release level at 10 codes has been run (`transient_loop::test_dvid_ramp_alone_starts_no_override`, error within 3 codes).
- Three of the 300 upsets were missed (see the upset campaign above): low bits of the main saturation error, derivative state and integrator, which move the command by less than the shadow's guard. Every upset was made at a steady 100 A, none during a load step, a phase move or a DVID ramp. Two earlier runs of the campaign during this change, before the rollback request and the fault pulses were triplicated, drew other bits: one reached 97.67% and missed a spurious rollback request, which moved Vout by 41.7 mV, and the next reached 98.33% but a spurious `FAULT.RPR_STOP` stopped the rail (390.7 mV). Both were single flops then.
- Missed target: setup slack of the default build is -36.3 ps at the slow corner (21 failing endpoints, total -217.9 ps). Of the 20 worst endpoints one is in the `evr_bal` average multiply and 19 are channel fine codes of `evr_dpwm`, down to -22.0 ps, on paths from the period register through the offset reduction and the period-end test. Synthesis results of this design move by more than 200 ps from changes elsewhere: the base design before the all-on rule met the clock with +96.9 ps (`evr_dpwm` +132.6 ps), the same design with only the one-gate all-on rule gave -148.4 ps (`evr_dpwm` -116.1 ps), and the `evr_bal` path, which none of these changes touched, ranged from +96.9 to -148.4 ps. The channels now compare their offset with bounds that already hold the count or the clocks to the wrap, which gave the best of the measured runs. The minimal build was not synthesized again.
- Not measured: line and branch coverage of the integrated design. The Verilator build of one bench with every register public took about 26 minutes for `evr_regs` alone, so `make coverage` was run only on unit benches (`evr_regs` 100%, `evr_rpr` 98.4% of lines, the `adc_if`, `bal`, `dpwm`, `ref`, `tmr_reg` and `pid` benches 100%), and coverage is not part of `make ci`.
- `make ci` took about 15 minutes on 8 cores in two fresh-clone runs, over the ten-minute aim for the per-landing checks: the mutant rows wait for their benches' own runs, and the eqy proof of M06 (about 4.6 minutes) and the commit-atomicity proof (about 5 minutes) are the longest single steps.
- Not run: place and route at both corners, equivalence of the routed netlist, and a test of the synthesized netlist (`make pnr` does not exist yet).
- Deviation: besides the fine band, the shadow is re-anchored from the main when the pair is wider than half the width limit and contains the main, and on every vote that finds the main inside while a channel command is clamped. The requirement re-anchors only within the fine band. Without the first rule a fault-free run with a large error held below saturation widens the pair until it is rejected (6 of 40 random runs of the model). Without the second the channel integrators part behind the clamp by about 1300 duty LSB at the error rail, and an upset of the main integrator inside that spread is taken into both channels when the clamp releases (DR-32).
- While a command is clamped, an upset of the main integrator smaller than one update's spread of the channel integrators plus GUARD (about 130 + 64 duty LSB at the error rail with the reset bank), or of the derivative state smaller than GUARD, passes the state check and is loaded into both channels by the re-anchor of that update. Found by reasoning, not by a test.
- DR-21 is fixed only in part. The cycle-by-cycle limit has its own level, and under a transient all-on a phase whose end flag is high is now held low until a sample of its current is back at or below that level. On the plant a 150 to 300 A step at 1 A/ns, with the transient engine on and eight fixed phases, no longer removes a phase (peak phase current 50.7 A, no `PHASE_FAULT`), but it latches `FAULT.OCP` 279 clocks after the step (`transient::test_step_to_rated_load`, listed). The 80-clock all-on raises every phase from about 19 A to about the 45 A reset level of `OCP_PHASE.CBC`, and eight phases there sum to more than the 350 A reset level of `OCP.LIMIT`. The same test passed in one run with `OCP_PHASE.CBC` written to 40 A (peak phase current 47.3 A), so the reset levels, not the PWM, decide the remaining failure. They were not changed. The transient engine is off at reset.
- DR-25: the main and both shadow channels read the same applied limit registers, so an upset in IMAX reaches all three without a violation. Not fixed.
- DR-26, DR-27, DR-28 (bank mixing while a copy is bad, unequal converter latency, a shadow upset while a write waits): not fixed, see `doc/design_review.rst`.
- Synthesis joins 160 register bits of the lower and upper shadow channels that hold equal values, so an upset there moves both bounds together. The voted command register and the path after it to the PWM are single copies.
- Current ADC: with one active phase, a lost conversion is absorbed by the next start of the same phase without a warning when the timeout exceeds the latency by two or more. A wrong tag that names the next phase gives two tag warnings.
- Current balance is proportional only, so about 5% of the open-loop imbalance remains at 0.75 V. With a 20 us dwell and gain 8 a phase can reach the phase OCP level at 210 A before the trim acts.
- PWM: a period change that leaves a held offset at or above the new period delays or skips that channel's pulse once. With MIN_ON + MIN_OFF above the period no pulse is produced.
- A few field names of `rtl/include/evr_regmap.vh` differ from the specification's (`PWM_MIN` ON and OFF for MIN_ON and MIN_OFF, `DUTY_LIMIT` MIN and MAX for DMIN and DMAX). The header check maps them.
- The mutant draw skips reset branches, whose values are constants; the rows drawn before that rule (M06, M19, M21) are reset values of registers written before they are read, kept and handled by proof.

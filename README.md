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
| `evr_pid` | PID with filtered derivative, 36-bit integrator, back-calculation anti-windup, integrator, output and duty clamps, Vin feed-forward from an interpolated constant table; integrator writers in priority (start value, shadow rollback, transient hand-back preset, continuity recompute at a commit or bank switch, accumulate); transient hold |
| `evr_rpr` | two shadow channels with 10-bit coefficients and 20-bit integrators in interval arithmetic, each with its own filter, anti-windup, clamps and feed-forward; bounds with guard, rejection of inverted or wide pairs with a width limit scaled by the feed-forward factor, vote, rollback after three violations, lock with the derated set, re-anchoring; voter state triplicated |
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
| Phase add or drop during a 5 to 300 A ramp | 8 mV each | worst 10.56 mV at the 2 to 1 drop (missed; minimal build 10.63 mV) | `make test BENCH=phases` (`phases_min`) |
| ADC-to-PWM latency, every update of a run | 10 clocks | 9 clocks on 1687 of 1687 updates (minimal build 8) | `make test BENCH=targets` (`targets_min`) |
| Soft start 0 to 0.75 V at 5 mV/us | no overshoot past the OV limit (0.9 V) | peak 0.7502 V, power good 4.96 us after the target | `make test BENCH=targets` |
| Minimum on and off times, one pulse per period, fixed phases | no finding | 0 findings in 675 pulses | `make test BENCH=targets` |
| Integrator inside its clamp through overload and a large DVID step | always | 0 updates outside in 9962 | `make test BENCH=targets` |
| Fault-free runs of the shadow (saturation, bank switch, commit, DVID, soft start, hand-back) | no violation, no rejection | none in the `rpr` bench and in `rpr_top::test_fault_free_step_and_commit` | `make test BENCH="rpr rpr_top"` |
| Upsets in `evr_pid`, `evr_rpr` and `evr_phmgr` masked or detected within two updates | 98% of 300 | 99.3% (200 masked, 89 masked and flagged, 9 detected, 2 missed) | `make upsets` |
| Worst Vout deviation from the upset-free run, over the same 300 upsets | 20 mV | 0.41 mV (`u_pid.err_prev` bit 4) | `make upsets` |
| Return within 1% (7.5 mV) of the upset-free run | 10 us | no upset moved Vout by 7.5 mV | `make upsets` |
| Setup slack at 3.0 ns, slow corner, ideal clock, default build | 0 ps or more | +18.0 ps; 114,050 cells, 19,361 flops, 17,175 um2 | `make synth` |
| Setup slack, minimal build | 0 ps or more | -93.3 ps in the `evr_bal` average multiply (missed) | `make synth SYNTH_BUILD=minimal` |
| Storage kept apart by synthesis | three copies per TMR bit; copy A, copy B, derived pairs, signatures apart | 40 TMR registers (599 bits, 1,797 flops); 250 word copies, 90 derived-pair copies and 10 signatures, each one flop per defined bit | `make synth` |
| Place and route of each of the eleven units at 3.0 ns, slow and fast corners | every net routed, no router DRC violation, setup and hold slack of 0 ps or more at both corners | all 11 units met: 0 unrouted nets, 0 wiring faults and 0 DRC violations in each; worst setup slack +291.8 ps (`evr_ref`, slow corner), worst hold slack +31.5 ps (`evr_regs`, fast corner) | `make pnr` (each unit by `make pnr-UNIT`) |
| Routed netlist of each unit against its RTL | proved equal | 11 of 11 proved | `make pnr` (each unit by `make pnr-UNIT`) |
| Synthesized netlist of the default build, every register starting unknown | every output known after reset | every output known and at its reset level after 20 clocks of reset, and known in each of the 40 clocks after release | `make pnr-netlist` |
| Soft start of that netlist on the plant at 40 mV/us | DAC codes of the model, no overshoot past the OV limit, power good | every DAC code as the model, peak 0.7649 V, power good 23.8 us after the enable, no unknown output | `make pnr-netlist` |
| Formal proofs at two phases | proved | TMR masking, shutdown fault to kill, kill to PWM low, commit atomicity: all four proved by k-induction | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows: 27 killed, 2 proved equivalent by eqy (M06, M19), 1 waived with its reason (M21) | `make mutants` |
| Line and branch coverage | 90% | not measured on the integrated design (see known issues) | `make coverage` |

### Upset campaign

`make upsets` runs two copies of `evr_top` side by side in one simulation
(`dv/top/evr_upset_tb.v`), each on its own plant, with the bus, enable pin and
resets shared. After soft start the load ramps to 100 A and the loop settles.
Then one bit at a time is inverted in the second copy, at the end of a clock
drawn at random within the update. Register and bit are drawn uniformly over
the 4,345 flip-flop bits of `evr_pid`, `evr_rpr` and `evr_phmgr`, which the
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

Two upsets were missed. Bit 14 of `u_pid.u_writer.base_o`, the integrator
base, is a fraction bit worth a quarter of a duty LSB. It moves the integrator
and the command by far less than the guard of the shadow bounds, so no
violation is raised, and it moved Vout by 0.05 mV. Setting `u_pid.vld_s5`
between updates gives one extra command strobe. It changes `cmd_duty` for a
few clocks, while the PWM outputs and Vout stay equal to the upset-free run.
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

- Missed target: a phase drop moves the output by up to 10.56 mV (2 to 1 phases at 19.6 A; minimal build 10.63 mV at 3 to 2) against the 8 mV limit. Every bank holds the reset coefficients, so the one-phase bank has no values of its own, and since a running PWM channel starts one period per counter cycle, a slot that moves later gives one longer period with one pulse, which carries less charge. Before that PWM rule (which removed a second pulse in the period of an offset change) the worst move was 8.74 mV.
- Missed target: setup slack of the minimal build is -93.3 ps in the `evr_bal` average multiply. Two restructurings of that path made the default build worse and were reverted.
- Failing tests, each listed in `dv/known_failures.txt`: `phases::test_phase_switch_ramp` and `phases_min::test_phase_switch_ramp` (the missed phase-switch target above), `top_tlm::test_clear_at_update_edge` and `top_tlm_min::test_clear_at_update_edge` (below), `rpr::test_main_upset_in_saturation`, `rpr::test_main_dstate_upset` and `rpr_top::test_main_integrator_upset` (below).
- Two of the 300 upsets were missed (see the upset campaign above): a fraction bit of the integrator base, which the shadow's guard cannot see, and an extra command strobe, which changes `cmd_duty` for a few clocks but not the PWM. Every upset was made at a steady 100 A, none during a load step, a phase move or a DVID ramp.
- Not measured: line and branch coverage of the integrated design. The Verilator build of one bench with every register public took about 26 minutes for `evr_regs` alone, so `make coverage` was run only on unit benches (`evr_regs` 100%, `evr_rpr` 98.4% of lines, the `adc_if`, `bal`, `dpwm`, `ref`, `tmr_reg` and `pid` benches 100%), and coverage is not part of `make ci`.
- `make ci` took about 15 minutes on 8 cores in two fresh-clone runs, over the ten-minute aim for the per-landing checks: the mutant rows wait for their benches' own runs, and the eqy proof of M06 (about 4.6 minutes) and the commit-atomicity proof (about 5 minutes) are the longest single steps.
- Layout is done unit by unit. `evr_top` is not laid out, and a net between two units is timed in each unit only against the port budgets of `syn/pnr/evr_unit.sdc`, which do not add up to the period, so the joined design is not shown to meet the clock. `evr_regs` alone has 55,954 cells and was laid out whole.
- The equivalence check of each routed unit runs with registers free (mode replace), because a job that pairs registers by name stopped without an answer. It shows equal behaviour at the unit's ports, not that every storage copy stays a flip-flop of its own. `make synth` checks that on the whole netlist.
- The per-unit figures were measured by `make pnr-UNIT` and `make pnr-netlist`, the steps that `make pnr` runs in turn. One run of `make pnr` over all eleven units has not been made. `make pnr PNR_UNITS="ref tre"` ran the target itself from start to end and passed, with the same figures for both units. The steps took about 80 minutes in all on 3 cores, of which the equivalence check of `evr_regs` took 25 and the netlist soft start 16.
- Deviation: besides the fine band, the shadow is re-anchored from the main when the pair is wider than half the width limit and contains the main. The requirement re-anchors only within the fine band. Without the rule a fault-free run with a large error held below saturation widens the pair until it is rejected (6 of 40 random runs of the model).
- DR-21: the cycle-by-cycle current limit and phase OCP use one level, so under all-on a limited phase latches its `PHASE_FAULT`. Not fixed; the transient engine is off at reset.
- DR-23: an upset in an applied `ADC_CFG` or `OCP_PHASE` word can latch `FAULT.ADC` or a phase fault within one update, because those checks have no second sample. Not fixed.
- DR-24: one upset in the main derivative state or previous error leads to lock, because a rollback restores only the integrator (`rpr::test_main_dstate_upset`, listed).
- DR-25: the main and both shadow channels read the same applied limit registers, so an upset in IMAX reaches all three without a violation. Not fixed.
- DR-26, DR-27, DR-28 (bank mixing while a copy is bad, unequal converter latency, a shadow upset while a write waits): not fixed, see `doc/design_review.rst`.
- A main-integrator upset while the command is held in the output clamp is copied into the shadow by the re-anchor on release and is never flagged (`rpr::test_main_upset_in_saturation`, listed). The specification names no deposit target for the main integrator at the top, so `rpr_top::test_main_integrator_upset` deposits into a net that does not reach the register (listed).
- Synthesis joins 160 register bits of the lower and upper shadow channels that hold equal values, so an upset there moves both bounds together. The voted command register and the path after it to the PWM are single copies.
- `top_tlm::test_clear_at_update_edge` fails on both builds: a `TLM_CTRL.CLEAR` whose access edge is an edge 0 drops that update from the peaks, the first window and the energy, where the specification counts it.
- Current ADC: with one active phase, a lost conversion is absorbed by the next start of the same phase without a warning when the timeout exceeds the latency by two or more. A wrong tag that names the next phase gives two tag warnings.
- Current balance is proportional only, so about 5% of the open-loop imbalance remains at 0.75 V. With a 20 us dwell and gain 8 a phase can reach the phase OCP level at 210 A before the trim acts.
- PWM: a period change that leaves a held offset at or above the new period delays or skips that channel's pulse once. With MIN_ON + MIN_OFF above the period no pulse is produced.
- A few field names of `rtl/include/evr_regmap.vh` differ from the specification's (`PWM_MIN` ON and OFF for MIN_ON and MIN_OFF, `DUTY_LIMIT` MIN and MAX for DMIN and DMAX). The header check maps them.
- The mutant draw skips reset branches, whose values are constants; the rows drawn before that rule (M06, M19, M21) are reset values of registers written before they are read, kept and handled by proof.

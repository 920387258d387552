# Estuary-VR

Estuary-VR is a digital controller for an eight-phase buck regulator on a
300 A, 0.40 to 1.20 V accelerator core rail. It samples the output error at
20.8 MS/s, runs a gain-scheduled PID compensator with Vin feed-forward, and
drives eight interleaved trailing-edge PWM channels with a 3.0 ns coarse step
and a 93.75 ps fine step to an external delay cell. The supervisory state is
triplicated and voted per bit, and the loop reads its configuration through
applied registers that reload once per update. The RTL is Verilog-2005 for a
single 333 MHz clock on ASAP7.

```
                 +----------+   applied configuration   +------------------+
  APB3 <-------> | evr_regs |-------------------------->|    every unit    |
                 +----------+                           +------------------+
                      ^ status
  ADC pins ---> evr_adc_if --error--> evr_pid --command--> evr_bal --> evr_dpwm --> PWM, enable, fine
                  |   |   |                                  ^            ^   ^
                  |   |   +--Itot--> evr_ref --> DAC code    |            |   |
                  |   +--Vout, Vin, T, I --> evr_prot -------|------------+   | kill, low side
                  +--------------------------> evr_phmgr ----+----------------+ mask, offsets
```

## Documents

| File | Content |
| --- | --- |
| `doc/interface.rst` | the specification: ports, pin timing, formats, pipeline, ordering, faults, register map |
| `doc/architecture.rst` | the design as built |
| `doc/design_review.rst` | review cases, fixes and the tests that cover them |
| `syn/README.rst` | synthesis constraints and results |
| `tools/README.rst` | the simulator and synthesis tools, their versions and the step each runs |
| `sw/evr_regs.h` | register header for software, generated from `rtl/include/evr_regmap.vh` and checked against it |

## Features built

| Unit | Built now |
| --- | --- |
| `evr_regs` | APB3 slave with zero wait states; shadow set and two active copies of the global set, eight banks and the derated set, with the derived shadow-channel pairs and a 32-bit signature per set; atomic commit at an update boundary, held during a transient override; continuous scrub that rewrites a bad copy or signature and raises the configuration fault; applied registers that load only agreeing copies, with the set chosen from the bank select or lock and the next values for the recompute; clean-shadow refresh; status, write-one-to-clear, interrupt, telemetry read port; error answers during core reset |
| `evr_adc_if` | frame timer; error, Vout, Vin, temperature and pipelined round-robin current conversions; timeouts, tag matching with recovery from lost conversions, error cross-check, repetition and range warnings; total current |
| `evr_ref` | soft-start, DVID and soft-stop ramps with 16 fraction bits; load line; DAC code; all held in triplicated registers |
| `evr_pid` | PID with filtered derivative, 36-bit integrator, back-calculation anti-windup, integrator, output and duty clamps, Vin feed-forward from an interpolated constant table; bit exact to the specification |
| `evr_bal` | per-phase current-sharing trim of up to 6%; cycle-by-cycle positive and negative limits; diode emulation |
| `evr_dpwm` | eight trailing-edge channels with 9-bit coarse count, 5-bit fine code and 2-bit sigma-delta dither; minimum on and off times; glitch-free period, offset and mask changes; override priority |
| `evr_prot` | run-state sequencer, OVP with low-side discharge and negative limit, UVP, total and per-phase OCP, over-temperature, UVLO with hysteresis, ADC fault; latches and clear rules; power good; all state triplicated |
| `evr_phmgr` | phase count from the filtered total current with per-count hysteresis and dwell; changes staged and announced on the bank select one update ahead; slot offsets from the 1/N table; rotation; faulted-phase replacement; all-in on a transient event or a fast upward DVID; fixed phases with management off; state triplicated |
| `evr_phmgr` | fixed phases from the installed mask, faulted phases removed, slot offsets from the 1/N table; state triplicated |
| `evr_tlm` | block averages of Vout, Iout and Pout over 2^k updates, peaks, 48-bit energy through a 24-bit pre-accumulator, 16-entry timestamped fault log, eight saturating upset and event counters |
| `evr_top` | both build options, reset synchronizers, enable-pin synchronizer |

## Measured results

All figures are on the plant at 12 V in, 0.75 V out, 100 nH per phase,
3 mF and 0.1 mOhm ESR, with eight phases and the reset configuration.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Load step 0 to 150 A at 1 A/ns, peak deviation | 45 mV | 35.8 mV | `make test BENCH=targets` |
| Deviation 30 us after the step | 1% (7.5 mV) | 2.8 mV | `make test BENCH=targets` |
| ADC-to-PWM latency, every update of a run | 10 clocks | 8 clocks (1687 updates) | `make test BENCH=targets` |
| Soft start 0 to 0.75 V at 5 mV/us | no overshoot past the OV limit (0.9 V) | peak 0.7498 V, power good 4.96 us after the target | `make test BENCH=targets` |
| Minimum on and off times, one pulse per period | no finding | 0 findings in 678 pulses | `make test BENCH=targets` |
| Minimal build, the same four runs | as above | the same figures | `make test BENCH=targets_min` |
| Setup slack at 3.0 ns, slow corner, ideal clock | 0 ps or more | +32.9 ps, 50,801 cells, 9,834 flops, 8,015 um2 | `make synth` |
| TMR copies kept by synthesis | three per TMR bit | 25 registers, 419 bits, 1,257 flops | `make synth` |
| Line and branch coverage | 90% (gate not yet applied) | lines 77.3%, branches 94.8%; every file but `evr_regs` at 98% or more | `make coverage` |
| Upsets in `evr_pid`, `evr_rpr` and `evr_phmgr` masked or detected within two updates | 98% of 300 | 99.3% (200 masked, 89 masked and flagged, 9 detected, 2 missed) | `make upsets` |
| Worst Vout deviation from the upset-free run, over the same 300 upsets | 20 mV | 0.41 mV (`u_pid.err_prev` bit 4) | `make upsets` |
| Return within 1% (7.5 mV) of the upset-free run | 10 us | no upset moved Vout by 7.5 mV | `make upsets` |
| Mutants | every row killed, at most two waived | 22 rows drawn so far: 18 killed, 4 survive | `make mutants` |

The phase-switch target needs units that are not built yet and was not
measured.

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

The test command is `make ci`, which runs `make lint test elab`. `.ci/run`
installs what the flow needs (Debian packages and a Python virtual environment
under `build/venv` from `dv/requirements.txt`) and calls `make ci`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and the minimal build; waivers with reasons are in `rtl/lint_waivers.vlt` |
| `make test` | every cocotb bench of `dv/benches.mk` on the simulator, with the bound checkers of `rtl/evr_sva.f` compiled in; `make test BENCH=name` runs one |
| `make elab` | the synthesis tool's lint on both builds, refusing latches, loops, undriven and multiply driven nets |
| `make coverage` | the same benches under Verilator with line and branch coverage, summary in `build/coverage/summary.txt` |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each on a copy of the RTL against its bench |
| `make synth` | synthesis of the default build at the slow corner, timing and the TMR netlist check |
| `make upsets` | the upset campaign, which takes about five minutes and is therefore not part of `make test` or `make ci` |

A test that fails and is listed in `dv/known_failures.txt` is reported but
does not fail the run. The tool-specific commands are in `tools/`.

The testbench is cocotb 2.1 with cocotbext-apb and cocotb-coverage. The
transaction-level model `dv/model/evr_model.py` and the NumPy plant
`dv/model/plant.py` are written from the specification.

## Known issues

Each line is a feature not yet built, a missed target or check, or a
weakness found, with its reason.

- Not built: `evr_rpr` (reduced-precision shadow, bound check, vote, rollback and lock). It is the next step after phase management; the minimal build is therefore the same logic as the default build for now.
- Not built: `evr_tre` (transient engine with all-on, all-off and the integrator preset at hand-back).
- Not built: `evr_tlm` (averages, peaks, energy, fault log, upset counters). Its registers decode and read 0, and `TLM_CTRL` is read-write.
- `top_random::test_phase_offsets` fails: the top-level model presents a change of the installed phases at the old timing (N + 3 clocks after it) instead of staging it at the next edge 0 and presenting it with its bank one update later. The model's phase manager has not yet been brought to the specification.
- Phase management is built in `evr_phmgr` but its configuration fields (`PHASE_CFG.MANAGE` and `ROTATE`, `PH_TIMING`, `PH_FILTER`, `DVID_FAST`, `PH_THRESH`) reach it at their reset values, and the transient apply event is tied low, until `evr_regs` and `evr_tre` drive them. `phmgr_no_phase` has no consumer in `evr_prot` yet.
- `evr_tlm` is built and passes its unit bench, but at the top nothing reads `tlm_rdata` yet: the bus decode still answers the telemetry and log addresses with 0, and `TLM_CTRL.CLEAR` does not reach the unit. Its window input is held at the reset value 8, and the fault-event, scrub-repair and shadow nets that feed the log and counters are tied low until those units drive them. Only `UPSET_PROT`, `UPSET_PHMGR`, the averages, peaks, energy and `TIMESTAMP` count at the top.
- Not built: phase management (adding and dropping phases from current, hysteresis, dwell, rotation, replacing a faulted phase, bank switching). With phase management off a phase OCP latches the rail, as specified for fixed phases.
- Not built: the continuity recompute of the integrator at a commit or bank switch. The command can step when new coefficients are committed while regulating.
- Not built: hiccup mode. `FAULT_MODE` is stored but every fault latches.
- Not wired: `regs_cfg_fault` has no input on `evr_prot` yet, so `FAULT.CFG` is never raised at the top level. The scrubber and its fault pulse are tested in the `regs` bench.
- Not run: formal proofs (commit atomicity, fault to PWM off within two clocks, TMR masking) at two phases. The properties exist only as concurrent assertions in the bound checkers.
- Not run: place and route at both corners, equivalence of the netlist, and a test of the synthesized netlist. The synthesis slack is an estimate with an ideal clock.
- Not measured: the phase-switch target (needs phase management).
- Mutants: `make mutants` runs 22 of the 30 rows (the other 8 belong to units not built) and 4 survive, each a changed reset value of a register that is written before it is read: M06 (`evr_adc_if`), M14 (`evr_phmgr`), M19 (`evr_bal`) and M21 (`evr_dpwm`). M21 was shown equivalent by a two-phase miter proof outside the repository, not by eqy or mcy. With four survivors and two waivers allowed, the target fails, so it is not part of `make ci` yet. Its rows keep their old text, and a row's line number follows that text when lines above it move.
- Coverage: the constant functions that build the mask, reset and signature tables of `evr_regs_cfg` are now excluded from line coverage by pragmas, because they run at elaboration only. `make coverage` has not been run since, and the 90% gate is not applied yet.
- DR-05 and DR-18 have unit deposit tests in the `regs` bench; the top-level runs that show no trip after such a deposit are not written yet.
- DR-15: synthesis keeps the TMR copies, but it merged other duplicated storage in the last run: active coefficient bits with the derived shadow coefficients, and the PWM duty registers with the `DUTY` status register. Copy A, copy B, the derived pairs and each signature are now separate `evr_regs_copy` instances marked to keep their hierarchy, but `make synth` has not been run on them and its netlist check does not count them yet.
- Current ADC: with one active phase, a lost conversion is absorbed by the next start of the same phase without a warning when the timeout exceeds the latency by two or more. A wrong tag that names the next phase gives two tag warnings.
- Current balance is proportional only, so about 5% of the open-loop imbalance remains at 0.75 V. Its trim range of 6% is the requirement's.
- The reset coefficients leave 4.3 dB of gain-reduction margin with one phase. The one-phase bank needs its own values before phase management is used.
- PWM: a period change that leaves a held offset at or above the new period delays or skips that channel's pulse once. With MIN_ON + MIN_OFF above the period no pulse is produced.
- A few field names of `rtl/include/evr_regmap.vh` differ from the specification's (`PWM_MIN` ON and OFF for MIN_ON and MIN_OFF, `DUTY_LIMIT` MIN and MAX for DMIN and DMAX). The header check maps them.
- The Python virtual environment is rebuilt when `dv/requirements.txt` is newer than its stamp, which disturbs make runs that share it.

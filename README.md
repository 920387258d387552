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
| `evr_regs` | APB3 slave with zero wait states; shadow set with a parity bit per word, and two active copies of the global set, eight banks and the derated set, with the derived shadow-channel coefficients and a 32-bit signature per set; atomic commit at an update boundary, which waits during a transient override and is refused (`WARN.CFG_ERR`) when a shadow word fails its parity or MIN_ON + MIN_OFF exceed the period; continuous scrub that rewrites a bad copy or signature and raises the configuration fault; applied registers that load only agreeing copies, with a bank switch put off as a whole while the new set has differing copies, which restarts the scrub pass at that set so the switch lands at most two updates late; every applied word that the main compensator and the shadow both read triplicated and voted; status, write-one-to-clear, interrupt, telemetry read port |
| `evr_adc_if` | frame timer; error, Vout, Vin, temperature and pipelined round-robin current conversions; timeouts; current samples matched by age and tag, with a learnt latency that moves only when two samples agree, a held verdict at one active phase, conversions late by whole rounds taken as late, one warning per lost or wrong conversion and a mismatch count per phase; error cross-check, repetition and range warnings; total current |
| `evr_ref` | soft-start, DVID and soft-stop ramps with 16 fraction bits, the distance to the target registered every clock; load line; DAC code; all held in triplicated registers |
| `evr_pid` | PID with filtered derivative, 36-bit integrator, back-calculation anti-windup from the clamp of P + I, integrator, output and duty clamps, Vin feed-forward from an interpolated constant table; integrator writers in priority (start value, shadow rollback, which also loads the derivative state and previous error, transient hand-back preset, continuity recompute at a commit or bank switch, accumulate); a windup guard (`evr_wguard`, the same module in each shadow channel) that cuts the integral step to one eighth on the updates at which the reference ramps and on those whose error keeps the sign left by a ramp or a hand-back, the two signs kept apart and each ended by its own rule, with the bit that the cut step drops carried to the next marked step and the guard state restored by the rollback and copied into the channels; transient hold; a parity bit per register group of the main state and the reciprocal path and a residue modulo 3 for each of the four duty product pieces, checked every clock, whose mismatch raises `WARN.STATE` and requests the repair from the shadow |
| `evr_rpr` | two shadow channels with 10-bit coefficients and 20-bit integrators in interval arithmetic, each capturing its own error and Vin codes from the converter pins and copying the run and hold flags, each with its own filter, anti-windup, windup guard, clamps and feed-forward, kept apart in synthesis; the two channels' copies of the error and Vin codes, the run and hold flags and the guard marks compared, a difference rejecting the pair; each channel's re-anchor and recompute terms from its own majority of the three error captures; bounds with guard, rejection of inverted or wide pairs, vote, a pair that stays inside but not close for two votes re-anchored as a rejection, check of the main integrator and derivative state while a channel command is clamped, rollback of the main state after three violations or on a state error of the main, lock with the derated set, re-anchoring only while the main agrees with both channel pairs within the fine band; updates 9 to 23 clocks apart; voter state, rollback request, repair state and fault pulses triplicated |
| `evr_phmgr` | phase count from the filtered total current with per-count hysteresis and dwell; changes staged and announced on the bank select one update ahead, and held with a put-off bank switch so that count and bank land on one update, a waiting change being withdrawn at a phase fault, a transient override or an all-in request; slot offsets from the 1/N table; rotation, which waits one PWM counter cycle after a change; faulted-phase replacement; all-in on a transient event or a fast upward DVID; state triplicated |
| `evr_tre` | load-step detection from the error level and two-sample slope, on the majority of the main's and both shadow channels' error captures, with the stored codes, flags and override state triplicated; all-on and all-off overrides with timeout and exit levels, all-on ended at a total-current ceiling below the total OCP level; hand-back preset from the charge delivered; blanking |
| `evr_bal` | per-phase current-sharing trim of up to 6%, proportional and integral, with the integral held at the limit and cleared while a phase is inactive; cycle-by-cycle positive and negative limits; diode emulation |
| `evr_dpwm` | eight trailing-edge channels with 9-bit coarse count, 5-bit fine code and 2-bit sigma-delta dither; minimum on and off times; period, offset and mask changes at period starts, glitch-free when the period shrinks under a held offset; the counter and the estimate of a period end in the next counter cycle both take the period from one registered copy; fine code 0 on a pulse that a kill, a phase fault or a removal stops, which the channel sees one clock ahead, and no rise and no new enable at the edge at which such a stop latches; drop share, which raises the next on-time of the kept channels at a phase drop by the volt-seconds that carry their share of the total current through the phase inductance (`PWM_PERIOD.IND`), limited to DMAX; all-on and all-off; override priority |
| `evr_prot` | run-state sequencer, OVP with low-side discharge and negative limit, UVP, total and per-phase OCP, over-temperature, UVLO, ADC, configuration, shadow and no-phase faults; latch or hiccup per fault with retry count and limit; power good; the fault pin from a triplicated register; all state triplicated |
| `evr_tlm` | block averages of Vout, Iout and Pout over 2^k updates, peaks, 48-bit energy through a 24-bit pre-accumulator, 16-entry timestamped fault log behind a RAM wrapper, eight saturating upset and event counters |
| `evr_top` | both build options (default, and minimal without `evr_rpr` and `evr_tre`), reset synchronizers, enable-pin synchronizer |

## Measured results

Plant figures are on the plant at 12 V in, 0.75 V out, 100 nH and 0.3 mOhm
per phase, 3 mF and 0.1 mOhm ESR, with the reset configuration unless the row
says otherwise.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Load step 0 to 150 A at 1 A/ns, eight fixed phases, peak deviation | 45 mV | 36.3 mV (minimal build 36.2 mV) at the step instant of the bench | `make test BENCH=targets` (`targets_min`) |
| The same step at 52 instants, one at each clock of the 52-clock PWM slot, each from an output settled within 1 mV, worst peak and worst deviation 30 us after the step | 45 mV, 7.5 mV | 37.7 mV (34.4 to 37.7 mV over the instants) and 3.4 mV; minimal build 37.4 mV (34.7 to 37.4 mV) and 3.4 mV | `make test BENCH=step_sweep` (`step_sweep_min`) |
| Deviation 30 us after that step | 1% (7.5 mV) | 3.3 mV (minimal build 2.1 mV) | `make test BENCH=targets` (`targets_min`) |
| Load step of 30 A per phase on 1, 2, 4 and 8 fixed phases, each on the reset bank of its count, peak and 30 us figures | 45 mV, 7.5 mV | 1 phase 23.0 mV, 3.4 mV; 2 phases 22.9 mV, 4.8 mV; 4 phases 31.5 mV, 3.6 mV; 8 phases (240 A) 53.6 mV (missed, at the step instant of the bench, from an output not yet settled), 4.0 mV; minimal build 21.1/2.7, 23.4/4.6, 32.1/3.4, 53.6/4.3 mV; no violation or rejection of the shadow with any bank | `make test BENCH=banks` (`banks_min`) |
| Load step 0 to 240 A at 1 A/ns, eight fixed phases, reset configuration, at the same 52 instants, each from an output settled within 1 mV | 45 mV, 7.5 mV after 30 us | worst 60.4 mV (missed at every instant, 54.5 to 60.4 mV) and 5.0 mV; minimal build 60.2 mV (54.6 to 60.2 mV) and 4.9 mV | `make test BENCH=step_sweep` (`step_sweep_min`) |
| Load step with the transient engine on, from eight phases | 45 mV, 7.5 mV after 30 us | 32.3 mV, 5.0 mV | `make test BENCH=transient` |
| Load step with the transient engine on, from one phase | 45 mV, 7.5 mV after 30 us | 29.7 mV, 5.6 mV | `make test BENCH=transient` |
| Step from 150 A to the rated 300 A with the transient engine on | no fault | no fault | `make test BENCH=transient` |
| Phase add or drop during a 5 to 300 A ramp | 8 mV each | worst 4.29 mV at the 1 to 2 add at 28.2 A (minimal build 4.66 mV at the 7 to 6 drop at 168.8 A) and highest phase current 44.3 A (minimal build 44.0 A) in the bench, whose ramps take 480 us each with a dwell of 20 us. The 1.2 ms ramps with the reset `PH_TIMING` and `BAL`, from the ramp start of `test_phase_switch_slow_ramp`: worst 5.67 mV at the 2 to 1 drop at 20.0 A (minimal build 5.20 mV at the 3 to 2 drop at 50.3 A), highest phase current 47.2 A (minimal build 46.2 A). Over 26 starts of those ramps one update apart over the 416-clock counter period, run outside the project's benches on the RTL as delivered: worst 5.67 mV, at the 2 to 1 drop of the falling ramp (default build only). An earlier sweep of the same starts on the design at `f516791`, whose RTL is the same, gave 9.18 mV at the 2 to 1 drop at 20.2 A in one run, which the rerun did not reproduce (see known issues), 6.0 mV in the others and 7.29 mV in the minimal build, and highest phase currents of 47.2 A on the rising and 46.5 A on the falling ramp (minimal build 45.9 A and 48.3 A). Each phase current is the highest of the stated runs and not a bound, so the 45 A cycle-by-cycle limit acts on both ramps | `make test BENCH=phases` (`phases_min`); the sweeps outside the project's benches |
| Rotation over a long run at 40 A, two phases active | every installed phase takes a share, no double or short pulse | 46 to 62 pulses per phase, no count change, 0 pulse-rule findings | `make test BENCH=phases` |
| ADC-to-PWM latency, every update of a run | 10 clocks | 9 clocks on 1687 of 1687 updates (minimal build 8) | `make test BENCH=targets` (`targets_min`) |
| Soft start 0 to 0.75 V at 5 mV/us | no overshoot past the OV limit (0.9 V) | peak 0.7501 V, power good 4.96 us after the target | `make test BENCH=targets` |
| Minimum on and off times, one pulse per period, fixed phases | no finding | 0 findings in 660 pulses | `make test BENCH=targets` |
| Integrator inside its clamp through overload and a large DVID step | always | 0 updates outside in 9962 | `make test BENCH=targets` |
| End of a DVID ramp at 100 A, 40 mV/us, with the shadow on | overshoot 30 mV, counter-swing 10 mV, settled in 10 us (upward); 15 mV, 13 mV, 12 us (downward) | worst over the commit instants of the sweep: upward 28.8 mV, 8.4 mV, 3.7 us; downward 10.9 mV, 11.5 mV, 11.3 us. The sweep has a commit at every update of eight successive 416-clock counter periods from 40 us after a soft start at 100 A, as in the bench (every clock of the first period on the downward ramp), and at every update of one period 90 us, 400 us and 1 ms after a step from 0 to 100 A at 1 A/ns. It ran on the design at `f516791`, whose RTL is the same as delivered. A rerun of the 78 downward commits after the step, on the RTL as delivered with the step 76 us after power good, gave at most 9.1 mV, 11.5 mV and 11.2 us, 17 of them above 10 us | `make test BENCH=dvid` at one instant; the sweep in runs of a copy of the bench with the commit delayed, outside the project's benches |
| End of a DVID ramp at 100 A, 1 mV/us | 3 mV, 3 mV, 10 us | worst over a commit at every update of one counter period after the soft start and 90 us after the step: upward 2.5 mV, 0.5 mV, 0 us; downward 2.3 mV, 0.4 mV, 0 us, on the design at `f516791` as in the row above | `make test BENCH=dvid` at one instant; the sweep outside the project's benches |
| DVID ramp from 0.75 V to 0.65 V crossing a shed level during a 100 to 10 A load release (required corner case) | settles on one phase within 6.5 mV of 0.65 V, commands equal to the model | one all-off override, the count ends at 1, the output ends 1.1 mV from 0.65 V, 2669 updates equal to the model | `make test BENCH=transient_loop` |
| Fixed-point PID against a float64 lfilter of the same difference equation, out of saturation, the guard's cut step on marked updates included | 2 LSB | worst 1.000 LSB (feed-forward off) and 1.256 LSB (on) through DVID ramps, overrides and hand-backs, 2,208 and 2,168 updates of which 1,400 and 1,448 marked, with the marks from the model; 1.000 and 1.256 LSB with the reference held | `make test BENCH=pid` |
| Fault-free runs of the shadow (saturation, bank switch, commit, DVID, soft start, hand-back, update spacing of 9 to 23 clocks) | no violation, no rejection | none in the `rpr` bench, in `rpr_top`, `rpr_cfg`, `banks` and over the phase changes of `phases::test_phase_switch_ramp` | `make test BENCH="rpr rpr_top rpr_cfg banks phases"` |
| Upsets in the main and shadow captures of the error and Vin codes and in the channel copies of the run and hold flags (sign bit and bit 7 of each error capture, bit 9 of each Vin capture) | masked or detected within two updates | 19 of 19 masked or detected (main captures 3 detected and 2 masked, channel captures 10 masked and flagged with `WARN.REJECT` and 4 masked), worst Vout move 0.35 mV, latency 9 clocks, on the design of the shadow copy check before its merge with the changed windup guard; `shadow_inputs` was not run on the design as delivered | `make test BENCH=shadow_inputs` |
| One upset of a shadow channel's copy of the error code (4 error conditions), Vin code, run or hold flag after two rollbacks, of one channel's majority error, of a guard flag copy, a channel integrator moved 40 or 60 duty LSB toward the main, and one copy of the transient engine's state | no lock, at most one rejection, no override | every case met: no lock and no violation, one rejection for each upset error capture and at most one for the other copies, the moved channel re-anchored by the second vote, no override | `make test BENCH=shadow_recovery` |
| Sign bit and top magnitude bit of the main's error capture inverted just after edge 0, at a steady load and on the first update of a 0 to 150 A step | no spurious override, load-step target kept | no override at steady load, the step's all-on as in the model, 39.3 mV peak and 5.2 mV after 30 us | `make test BENCH=transient_upsets` |
| Random protection traffic (OVP, UVP, total and per-phase OCP, over-temperature, UVLO, ADC timeout, each latch or hiccup, with clears, enable toggles and a core reset), three seeds per build | run state, fault pins, PWM kill, low sides, power good and registers equal to the model every clock | all three seeds of each build equal to the model; a copy with latch and hiccup swapped failed on all three | `make test BENCH=prot_random` (`prot_random_min`) |
| Command move of a state-error repair after an upset that changed no command (`u_pid.kd_eprev_s1` after its last read) | half the pair width plus GUARD | at most 2 duty LSB against a bound of 110.5 over 6 repairs, on an earlier design | `make test BENCH=shadow_inputs` |
| Current conversions lost, late and wrongly tagged at random, eight and two active phases, 60 each | every accepted sample equal to the model by phase, one warning per lost or wrong conversion | every phase-register read equal to the model, 41 and 46 `WARN.TAG` pulses equal to the model | `make test BENCH=adc_warnings` |
| Add or drop while the new bank set has a differing copy | count and bank on one update | both on one update, 2 updates late (minimal build 1), a phase fault in the wait not delayed | `make test BENCH="bank_hold bank_hold_min"` |
| Upsets in `evr_pid`, `evr_rpr` and `evr_phmgr` masked or detected within two updates, 300 upsets on the seed of the target | 98% | 100% (161 masked, 80 masked and flagged, 59 detected, 0 missed) over 5,973 flip-flop bits, on the design as delivered (commit `5d2d1d5`), in 35 min with six of the eight shares at a time beside the step sweep | `make upsets` |
| The same on a second seed | no target | 100% (150 masked, 79 masked and flagged, 71 detected, 0 missed) over 5,973 flip-flop bits, worst 3.92 mV (`u_pid.integ_inc_s2` bit 11, during the phase-move ramp, detected), no return needed, the three extra tables 25 of 25 each, on the design before the PWM and protection changes of this release (commit `716623a`; `evr_pid`, `evr_rpr` and `evr_phmgr` are unchanged since), in 27 min with four of the eight shares at a time | `make upsets_second` |
| Worst Vout deviation from the upset-free run, over the 300 upsets of the target | 20 mV | 2.57 mV (`u_pid.u_ff.u_factor.recip_drop_s2` bit 10, during the phase-move ramp, detected); 3.92 mV on the second seed (commit `716623a`) | `make upsets` (`upsets_second`) |
| Return within 1% (7.5 mV) of the upset-free run | 10 us | no upset moved Vout by 7.5 mV | `make upsets` |
| Setup slack at 3.0 ns, slow corner, ideal clock, default build | 0 ps or more | +62.1 ps (met), 150,274 cells, 23,928 flops, 22,605 um2, on commit `df8de4f`, whose RTL is the RTL as delivered | `make synth` |
| Setup slack, minimal build | 0 ps or more | +24.3 ps (met), 107,861 cells, 17,557 flops, on commit `df8de4f` | `make synth SYNTH_BUILD=minimal` |
| Storage kept apart by synthesis | three copies per TMR bit; copy A, copy B, derived pairs, signatures and the two shadow channels with their own captures apart | passed on both builds, on commit `df8de4f` | `make synth` (`SYNTH_BUILD=minimal`) |
| Place and route of each of the eleven units at 3.0 ns, slow and fast corners | every net routed, no router DRC violation, setup and hold slack of 0 ps or more at both corners | all eleven passed: 0 unrouted nets, 0 DRC violations, worst setup +126.1 ps slow (`evr_regs`), worst hold +27.3 ps fast (`evr_dpwm`), every routed netlist equivalent at its ports, and the netlist of `make synth` passed the test from an unknown start; one run of `make pnr` on commit `df8de4f`, whose RTL is the RTL as delivered (18 min 33 s, three cores per layout on a machine of 8 with no other large job); no ECO or metal change is applied and the tree holds no script of one; figures by unit in `syn/README.rst` | `make pnr` (`make pnr-UNIT`) |
| Formal proofs at two phases | proved | TMR masking, shutdown fault to kill, kill to PWM low with no rise and no new enable at the edge at which a stop latches, commit atomicity: all four proved by k-induction | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 32 rows: 28 killed, 2 proved equivalent by eqy (M06, M19), 2 waived with their reasons (M21, M24), in the fresh-clone run of `.ci/run` | `make mutants` |
| Line and branch coverage, both builds and the unit benches merged | 90% of lines and of branches | 98.9% of lines (748 of 756), 99.2% of branches (859 of 866) in the fresh-clone run of `.ci/run` | `make coverage` |
| Cover points of the five corner cases and the four invariants | every bin hit | every bin of the ten cover points hit | `make coverage` |

### Upset campaign

`make upsets` runs two copies of `evr_top` side by side in each simulation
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
`make upsets_second` runs the same campaign on a second seed, so the margin
can be seen. Only the first seed is the target. Neither is part of `make test`
or `make ci`.

The campaign of one seed runs as eight shares by default (`UPSET_SHARES`),
each a simulation of its own with its own power-up, so `make upsets -j8` runs
a seed on eight cores. Every share draws the whole set of the seed. The upsets,
ordered by condition and then by index, are dealt to the shares in turn, so
the draws do not depend on the number of shares. A share writes one line per
finished upset to `build/sim/upsets.N/upsets.jsonl`. The merge draws the set
again from the elaborated design and fails on a missing, crashed or timed-out
share, on a line that does not parse, on a share whose draws differ from that
set and on a share that ran fewer upsets than it was given. It then gives the
share masked or detected within two updates, the worst Vout move and the
longest return over the 300 upsets, and fails the seed of the target where a
figure misses its target. `UPSET_SMOKE=N` stops every share after the first N
upsets of each condition, as a short check of the split. Such a run always
fails, because it does not make the 300 upsets.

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
and plant of the upset-free copy. A window without a deposit at the start of
every share and after every 50th upset of a share checks that load, and the run fails if the copies part in it. The
figures for each upset are written under `build/upsets/`.

A second table of the same run puts 25 upsets each into the applied
configuration words, the state of `evr_ref` and the TMR copies of `evr_prot`
and `evr_phmgr`. It has no target and shows what the rest of the supervisory
state does under an upset. In the run of the target on the design as
delivered the applied words gave 24 of 25 masked or detected (one missed,
bit 12 of the applied `DVID_SLEW` word during a DVID ramp, 0.53 mV), and the
`evr_ref` state and the TMR copies 25 of 25 each, all masked and flagged.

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
`make ci`. A run of `.ci/run` on a fresh clone with an empty HOME, at commit
`551dbaa` (the RTL, tests and scripts as delivered), passed in 36 min on 8
cores with no other job running. Lint and elab were clean on both builds, `make test` gave 1105 passed
and 4 failed, all listed, the four proofs passed, the mutant report passed (28
killed, 2 proved equivalent, 2 waived) and coverage reached 98.9% of lines and
99.2% of branches with every cover-point bin hit.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and the minimal build; waivers with reasons are in `rtl/lint_waivers.vlt` |
| `make test` | every cocotb bench of `dv/benches.mk` on the simulator, with the bound checkers of `rtl/evr_sva.f` compiled in, and the parts of a split bench side by side under `-j`; `make test BENCH=name` runs one |
| `make elab` | the synthesis tool's lint on both builds, refusing latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv` (deliberate test bugs, never a switch in the product), each on a copy of the RTL against its bench; a row that survives passes only with its eqy proof in `dv/equiv/` or a waiver |
| `make formal` | the SymbiYosys proofs of `dv/formal/` at two phases; each property is also a concurrent assertion in `rtl/sva/` |
| `make upsets` | the upset campaign on the seed of the target in parallel shares, run with `-j8`, and the merge of their figures; `UPSET_SHARES` sets the number of shares and `UPSET_SMOKE=N` runs N upsets of each condition per share; not part of `make test` or `make ci` |
| `make upsets_second` | the same campaign on the second seed, whose figures are not held to the target |
| `make test BENCH=phases_low` | the 1-2-3 adds and 3-2-1 drops of the phase-switch ramp in about a minute (`phases_low_min` on the minimal build), with the offsets, periods, on-times and inductor currents around every move in `build/results/phases_low/low_counts.json`; not part of `make test` |
| `make test BENCH=step_sweep` | the 0 to 240 A and 0 to 150 A steps of `banks` and `targets` at 52 step instants (each clock of the PWM slot), each from its own soft start and an output settled within 1 mV, in eight parts per step and a join of their figures into `build/results/step_sweep/`; run with `-j8` (49 min beside other work), `step_sweep_min` on the minimal build; not part of `make test` |
| `make coverage` | the benches of `make test` under Verilator with line and branch coverage, merged, with the cover points of `dv/lib/cover_points.py`; it fails below 90% of lines or branches, on a bin that no bench hit, or on a failed test that is not listed; summary in `build/coverage/summary.txt` |
| `make synth` | synthesis of the default build at the slow corner, timing, and the netlist check of the kept storage |
| `make pnr` | synthesis, place and route at the slow and fast corners and the equivalence check of each of the eleven units, then the netlist of `make synth` on the simulator from an unknown start; not part of `make ci` |

A test that fails and is listed in `dv/known_failures.txt` is reported but
does not fail the run. The tool-specific commands are in `tools/`.

The longest benches run in parts, so that `make ci` does not wait on one long
simulation at its end. Where `dv/benches.mk` gives a bench `NAME_PARTS`, each
group of tests runs as a simulation of its own (`NAME.1`, `NAME.2` and so on),
and one more part runs every other test of the module, so a test added later
is never left out. The results of the parts are joined under the bench's own
name, which the summary, `dv/known_failures.txt`, `make test BENCH=NAME` and
the mutant runs use as before. Under `make coverage` the parts share the
model of their bench. `targets`, `targets_min`, `transient_loop` and
`dvid_end` run in three parts, and `phases`, `phases_min` and `phase_events`
in two.

The testbench is cocotb 2.1 with cocotbext-apb and cocotb-coverage. The
transaction-level model `dv/model/evr_model.py` (with the shadow in
`dv/model/rpr_model.py`, the windup guard in `dv/model/windup_guard.py`,
hiccup, the configuration copies and the per-clock view of `evr_regs` in
`dv/model/supervisor_model.py` and telemetry in `dv/model/tlm_model.py`) and
the NumPy plant `dv/model/plant.py` are written from the specification. The
top-level benches check against it, and so do the four unit benches kept for
the hardest units (`evr_pid`, `evr_rpr`, `evr_dpwm` and `evr_regs`), which
have no model of their own.

## Known issues

Each line is a feature not yet built, a missed target or check, a failing
test, or a weakness found, with its reason. The block is not released while
this list holds missed targets and open review rows.

- Failing tests, each listed in `dv/known_failures.txt` with its reason: `banks::test_step_eight_phases`, `banks_min::test_step_eight_phases`, `sharing::test_shares_after_load_step` and `sharing::test_ramp_phase_peaks` (`make test` in the fresh-clone run of `.ci/run`: 1105 passed and 4 failed). Outside `make test`, the eight 240 A parts of `step_sweep` and of `step_sweep_min` fail and are listed too.
- Load step of 240 A on eight fixed phases with the reset configuration: over 52 step instants, one at each clock of the PWM slot, from an output settled within 1 mV, the peak is 54.5 to 60.4 mV (minimal build 54.6 to 60.2 mV) against 45 mV (`make test BENCH=step_sweep`, `step_sweep_min`, whose 240 A parts are listed in `dv/known_failures.txt`). The `banks` bench gives 53.6 mV at its own instant, from an output that has not yet settled (about 3 mV above the setpoint 40 us after power good). The 52 instants take each clock of the slot once, in one slot each, so 60.4 mV is the worst of these instants and not a bound over the 416 instants of the counter cycle; a run outside the project's benches saw up to 61.1 mV (minimal build 60.7 mV). The loop model finds no eight-phase bank inside the phase and gain margins that brings the step under 45 mV without phase currents past the OCP levels. The 0 to 150 A target from eight phases is met at every instant.
- The one-phase bank (bank 0) holds a KD of 1.2 times the eight-phase KD because the derivative state it builds before a step from one phase is carried through the all-on override to eight phases. A step with the transient engine on from one phase gives 29.7 mV and 5.6 mV after 30 us (`make test BENCH=transient`), within its bounds but closer to them than with the earlier bank.
- Current sharing on the mismatched board of the plant (DR-52): 500 us after power good at 60 A a phase is up to 3.4 A from the mean, and on the 5 to 300 A ramp a phase peaks at 45.2 A against the 45 A cycle-by-cycle level (`make test BENCH=sharing`). On the reset period of 26 frames an error sample taken within about four clocks of a phase's rising edge sees the valley of the output ripple, and the command formed from it reaches the PWM registers inside that phase's pulse and sets its trailing edge. At eight phases this favours slots 0, 3, 4 and 7, whose trims sit at -24 to -54 on average (slot 4 at the -61 limit part of the time) against the -4 to +4 that the board's mismatch needs. Holding the duty word from the rising edge made it worse; offsets rounded to the frame plus 8 clocks passed the ramp but not the load step and depart from the 360/N interleave. On the matched plant a phase passes the 45 A cycle-by-cycle level on both 1.2 ms phase-switch ramps, rising and falling, in both builds, so the limit acts in normal operation there (figures under the phase add or drop row of the measured results, DR-111). A study on the loop model with the error quantizer chose a correction, a subtractive dither on the DAC code and a ripple canceller, which leaves a slot spread of at most 69 duty LSB on the loop model against 494 without it (`make test BENCH=model`, `dv/model/slot_spread.py`). It is specified under "Error correction" and reviewed (DR-96 to DR-99, no test yet), but not built, so the sharing tests still fail.
- Phase drop on a slow falling ramp: an earlier sweep of 26 ramp starts on the design at `f516791` (1.2 ms falling 300 to 5 A ramp, default build, reset `PH_TIMING` and `BAL`, runs outside the project's benches) gave one run in which the 2 to 1 drop at 20.2 A took the output 9.18 mV below its level before the drop, against the required 8 mV, with the dropped phase at 18.9 A and the kept one at 2.4 A before it. A rerun of the same 26 starts on the same RTL gave at most 5.67 mV (the start that `phases::test_phase_switch_slow_ramp` runs) and splits of at most 8.0 A to 13.1 A before the drop, so that run was not reproduced and its cause was not found. The trace of the rerun shows the mechanism of the split: the integral balance trims carried from three phases (phase 0 at the -61 limit with an integral of -42.8 trim steps, phase 1 at +19.5) were still unwinding at the 2 to 1 drop about 120 us later, because they held the slot bias of the offsets at three phases. A restart of the integral trims at their mean at every count change was specified, reviewed (DR-131 to DR-137) and built, but it lowered the worst drop over 24 starts only to 5.42 mV and took phase 0 of `phases_min` to 48.6 A against the 45 A cycle-by-cycle level, so it was withdrawn (DR-138, open). The slot bias itself is what the unbuilt error correction is meant to remove.
- The error correction of the specification is not built. The RTL has none of its registers or nets, `PHASE_CFG` bits 12 and 13 are reserved and read as 0, and its changes to the compensator, shadow, rollback, state check, register map and testbench nets are held back from those sections of the specification until its RTL is written.
- Windup guard, review rows DR-65 to DR-84: the rules of DR-65 to DR-77 and DR-79 to DR-82 are fixed in the specification, the RTL of both builds and the model, with the tests named in the design review (separate ramp and hand-back guards, ramp flags only while the reference moves, a ramp guard that ends 128 updates after the ramp without its sign, a seen ramp guard kept across one code of dither, the carry of the cut step, the float bound on marked updates with marks from the model, and the guard word restored by the rollback majority and copied into the channels at every edge 8 outside lock). The float check gives at most 1.000 LSB (feed-forward off) and 1.256 LSB (on) on marked updates. The float bound reads "the same difference equation" as the compensator's equation with the guard's cut step, an lfilter with Ki or Ki/8 per run of equal marks; that reading is the project's and has not been confirmed by the customer (DR-77). Open (DR-78): every update of a DVID ramp is cut, so on a long fast ramp (0.40 V to 1.20 V at 40 mV/us, a plant run outside the project's benches) the lag grows to about 59 codes, above the apply level of the transient engine during a fast upward ramp, and settling to 1% takes about 35 us; marking only after the landing instead gave 30.84 mV of overshoot on the 40 mV/us upward ramp of `make test BENCH=dvid` against 30 mV. An upset of a channel's guard word is restored at the next edge 8, but the integrator offset that one wrong mark leaves stays inside the bounds and outside the fine band for about 11 updates with no re-anchor and no report (model at bank 2 under a hand-back guard, DR-81). Open (DR-83): a ramp guard that has seen its sign has no timeout, so a dither of -1 and 0 after a ramp holds it and marks every -1. Open (DR-84): outside lock the channels copy the main's guard word at edge 8 even on a violation, so one upset of the main's error capture after a ramp can clear the ramp guard in all three words. The guard raises the counter-swing of the 40 mV/us downward DVID ramp, whose worst over commit instants is in the measured results. A load release during a downward ramp in the minimal build left the guard set (DR-75, fixed by ending the guard on an unmatched error past 32 codes).
- Current ADC, cases the match cannot tell apart (stated under "Current-tag match" of the specification): with one active phase a rise of the converter latency by 2m clocks is counted as m lost conversions, so a rise of 2 x `ADC_CFG.TAG_LIMIT` clocks or more raises cause TAG; m lost conversions in a row, m a multiple of the number of active phases, are taken as one late conversion, and the match stays m starts behind; a lost conversion followed by a sample tagged with the lost phase gives one warning, and that phase holds the wrongly tagged code until its next sample. With one phase a single loss is warned one sample later than before. Review row DR-61 is open: one lost conversion together with a latency step at one active phase moves the learnt latency with no warning, and later adds by current can raise cause TAG.
- The transient engine detects on the majority of the main's and both shadow channels' error captures and holds its stored codes, flags and override state in triplicated registers (DR-62, DR-88). Its current samples, charge sum and preset pipeline are single registers, and an upset there moves one hand-back preset, which the main and both channels take alike. Upsets of the main's capture at steady load and on the first update of a 0 to 150 A step start no spurious override and keep the step at 39.35 mV peak and 5.24 mV after 30 us (`make test BENCH=transient_upsets`). `tre_active`, the update strobe and the Vin strobe are single nets that the main and both shadow channels read alike.
- With coefficient words above 130816, a negative ALPHA or KAW, or KAW above 1.0, fault-free votes can be inside but not close, and every second such vote is a stale rejection with `WARN.REJECT` (DR-91, stated under "Bounds and vote"). Such banks are not refused, and no unit case runs one.
- The shadow's held-state check passes an upset of up to 192 duty LSB in the main integrator or 74 in its derivative state while a command is held (error at -256, reset bank), and a later re-anchor takes it into both channels (`rpr::test_held_upset_bound`). The parity check of `evr_pid` reports such an upset and the shadow repairs it.
- A state-error repair that waits across a rejected pair restores a main state that carries the error (DR-48). It needs two upsets.
- The repair move after an upset that changed no command is bounded by half the pair width plus GUARD (DR-45). The test reached pairs of up to 143 duty LSB only, so the bound was not approached.
- The voted command register and the path after it to the PWM are single copies. Only the applied words that the main and the shadow both read, and OV, OCP, OCP_PHASE, ADC_CFG, OV_END and PHASE_CFG, are voted (on the design as delivered the target seed missed one of its 25 upsets of the applied words, bit 12 of `DVID_SLEW` during a DVID ramp, 0.53 mV, and the second seed, on commit `716623a`, none).
- Bank hold: a second upset in the put-off set after the restarted scrub pass has read the word waits for a normal pass, up to two passes; each restart can add one pass to the scrub bound of the other sets; a waiting all-in set that loses a phase to a fault is withdrawn and the all-in request is not raised again; a waiting set equal to the full set is not withdrawn by an all-off override.
- PWM: a kill and a phase fault in the same clock keep `pwm_en_o` of the faulted phase high for one clock, because the kill ranks first. For the same reason a faulted or uninstalled phase that is still in the active mask holds its low side on during an OVP discharge until the mask drops it. No rule says which MIN_ON a running pulse keeps when a commit raises it, so a raise of MIN_ON during a pulse of a period shortened by an offset move can hold that pulse across the next period start (DR-103, open, no test yet).
- Drop share: a kept channel whose `pwm_en_o` is low at the drop takes the stretch term of its offset move although its period is not stretched, so its raised word can fall below its duty word (DR-106, open, no test yet).
- Drop share: a kept phase that is replaced for a fault before its raised period loses its raise. At light load the first shed, 8 to 7 phases 20 us after power good, moves the output by 12.3 mV while it settles from soft start (no requirement covers it), while the 1 to 2 to 3 adds and the 3 to 2 to 1 drops move it by 3.6 mV at most (minimal build 12.3 mV and 4.1 mV; `make test BENCH=phases_low`, `phases_low_min`).
- `shadow_inputs` (the deposits into the captures and the repair move, about 6 minutes) runs outside `make test` and `make coverage`, because it copies every register between the twins and the coverage build makes only a few lower registers public.
- Cases of the removed unit benches that no bench makes now: free-timing strobes of `evr_bal` (the top-level pins cannot make them), two-phase parameter sets of `evr_adc_if`, `evr_bal`, `evr_prot` and `evr_tlm` (the top-level bench `units_2ph` makes phase moves and a replaced phase at two phases), a current tag that names the next phase, the hand-back preset sum at the end of its range, and samples dropped after 256.
- Random protection traffic (`make test BENCH=prot_random`, `prot_random_min`, three seeds of 16 episodes each) draws OVP, UVP, total and per-phase OCP, over-temperature, UVLO and ADC timeouts only. ADC cross-check and tag faults, the configuration, shadow and no-phase faults, phase management and configuration changes while a fault is set are not drawn. The end of soft start, the stop on enable low and the end of soft stop are taken from the design and checked only to be allowed moves of the sequencer, and the latch of `FAULT.ADC` may come one edge late, because the specification does not give the edge at which it takes the timeout cause.
- The protection benches `top_prot`, `prot_random`, `top_hiccup`, `units_prot` and `units_phmgr` (with their minimal builds where they exist) drive an error code of 0, so `pwm_o` never switches in them, and their checks that `pwm_o` is low after a kill or a phase fault cannot see a pulse that rises at the stop. A stop at a rise edge is checked by `pwm_ends`, `stop_edges`, the `dpwm` unit bench, the bound checker of the channel and the proof of `make formal`.
- Mutant rows M21 and M24 are waived with their reasons, not proved.
- Layout: `evr_top` itself is not laid out. `make pnr` lays out the eleven units one by one from one configuration and one constraint file, and the paths between units are timed as one only by `make synth` on the whole netlist.
- Timing margin: synthesis meets the clock in both builds (`make synth` on commit `df8de4f`, default +62.1 ps with 5 ps spare in the layout estimate, minimal +24.3 ps with 23 ps spare), but endpoints of both builds lie within 100 ps of the clock: the parity of the edge-2 group of `evr_pid` from the Ki term in the default build, and `paddr` to `prdata` in the minimal build. Results move by more than 100 ps between runs in which only another unit changed (`syn/README.rst`), and the Kp, Ki and Kp' products on the error capture of a shadow channel would need another copy of the capture for a firm margin.
- The review of the changed rules (DR-44 to DR-64) was made while the first RTL of the same rules was being written, not before it, and that of the first windup guard (DR-65 to DR-74) after its RTL. The changed guard rules (DR-76 to DR-84) were reviewed from the specification before their RTL, but the rule that a held update leaves the carry of the cut step at 0 was added after that review, to settle a case between the model and the RTL, and was not reviewed. The review of the shadow's copy check, majority error and stale pair (DR-86 to DR-92) was made from the specification before the RTL was committed, but a first draft of that RTL had already been written. The restructure of the integral step of `evr_pid` (both increments summed, the mark picking one) was written at the top with no separate review, as a change of structure only, and ran against the pid bench, synthesis and the fresh-clone run. The rule that a kill, a phase fault or a removal gives the stopped pulse fine code 0 even where the duty count would end it at that edge was written with its RTL and reviewed after it (DR-112 to DR-116), and so was the registered `fault_n_o`. The estimate of a period end in the next counter cycle was reviewed before its RTL (DR-100 to DR-104), and so was the rule that a stop latching at a rise edge keeps the channel low (DR-117 to DR-121). That `pwm_en_o` does not rise at any edge at which a stop arrives, also at a period start without a pulse, was written into the specification after its RTL, when a review of the RTL found that it already held the enable low there (DR-122). The text that followed was reviewed twice from the requirements (DR-123 to DR-127) while the model and the unit test were being changed to it.
- Review rows with no covering test yet: DR-102 (a shrink of P committed during a pulse, covered only by the unit benches' comparison with the model), DR-105 (the rollback counter at a lock exit with a joined repair), DR-107 to DR-111 (the `OT.WARN` clock, the `ADC_CAUSE` clear, UVLO with OFF above ON, the discharge in hiccup, the falling-ramp phase current) DR-116 (a kill during all-on), DR-123 and DR-127 (the OVP discharge low side of a faulted or uninstalled phase, and the one clock of tri-state at the discharge start), and the parts of DR-129 that name the kill's extra enable clock, a change of `OCP_NEG`, a repeat sample and a phase outside the active mask in the negative-limit timing of the discharge.
- `sharing_moves` (shares at every phase count of the ramp, about an hour) has not finished a run.
- CI time: the fresh-clone run of `.ci/run` at `551dbaa` took 36 min on 8 cores against the aim of half an hour. The two 1.2 ms ramp parts of `phases` and `phases_min` (about 2.8 ms of simulated time each, in `make test` and again in `make coverage`) are the longest simulations; the run before they were added took 18 min.
- Scripts in `dv/scripts/` and `tools/` hold 1,907 lines (2,059 with `tools/README.rst`, by `wc -l`), against an aim of about half the 2,296 before the last cut.

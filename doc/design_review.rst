=============
Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan and who worked concrete cases through it. A
second set of cases was later found by reading the plan and the requirements.
Rows DR-21 to DR-31 come from a review of the changed architecture (the
shadow, phase management, the transient engine and configuration
integrity), made from the requirements, the plan and the specification only,
and from the top-level runs. Row DR-32 comes from a unit test of the shadow.
Rows DR-33 to DR-40 come from a review of the drop share, the level re-arm,
the rollback of the derivative state, the held-state check and the voted
applied words, made from the requirements, the specification and the README
only, with an averaged model of the plant for DR-33. Row DR-41 comes from a
unit test of the shadow lock exit, row DR-42 from the upset campaign and row
DR-43 from a top-level run of a DVID ramp on the plant. Rows DR-44 to DR-53
come from a review of the changed rules of the state check, the shadow
re-anchor and repair, the update spacing, the voted shared words, refused
commits, the bank hold, the timed current-tag match, the drop share, the
integral balance trim and the all-on ceiling, made from the requirements and
the changed sections of the specification only. That review was made while
the RTL of the same rules was being written, not before it. Rows DR-54 to
DR-64 come from a review of three changed rules (the bank hold of DR-49, the
current-tag match of DR-46 and the shadow's own captures of DR-50), made from
the requirements and the changed specification text only. The first RTL of
each rule was written while that review ran, and the fixes of rows DR-54 to
DR-61 came after it. Rows DR-65 to DR-74 come from a review of the windup
guard, made from the requirements and the specification without the RTL.
Their cases were run through the guard's reference model, and those of
DR-65 and DR-72 also through the compensator and shadow models in open
loop. Rows DR-76 to DR-84 come from a review of the changed guard rules
(separate ramp and hand-back guards, the carry of the cut step, the float
bound and the restored guard state) and from its re-check of the revised
text, made from the requirements and the changed specification only, with a
separate implementation of the compensator equations and the project's
plant model driven by it. Rows DR-96 to DR-99 come from a review of the
error correction (the dither on the DAC code and the ripple canceller), made
from the requirements and the changed specification text only, before any
RTL of it was written. Their cases were worked from the specification's
formulas, and the DVID ramps were also run on the plant with a compensator
written independently from the changed equations. The error correction is not
built, and its changes to the other sections of the specification are held
back until its RTL is written, so a fix of DR-96 to DR-99 that names another
section than "Error correction" is not in that section yet.
Rows DR-86 to DR-92 come from a review of the engine's detection on
the majority of the error captures and of the shadow's copy check, majority
error and stale pair, made from the requirements and the changed
specification text only. A first RTL of the shadow rules had been drafted
but was neither committed nor read in that review, and it was changed for
DR-86 and DR-87. Rows DR-93 and DR-94 come from top-level runs of single
upsets in a shadow channel. Rows DR-100 to DR-104 come from a review of the
estimate of a period end in the next counter cycle, made from the
requirements and the changed "PWM timing" text only, before its RTL was
written. Rows DR-105 to DR-111 come from a review of rules that were stated
in the specification without a change of RTL (counters, the compensator's
``DUTY`` and feed-forward, the PWM while ``pwm_en_o`` is low, drop share,
the transient engine's detection, ADC checks and protection). Rows DR-112 to
DR-116 come from a review of the fine code of a pulse that a kill, a phase
fault or a removal stops, made after its RTL was written, and of the
registered ``fault_n_o``. Rows DR-117 to DR-121 come from a review of the
rule that a stop latching at a rise edge keeps the channel low, made from
the requirements and the changed "PWM timing", "PWM" and "Transient
overrides" text only, before the RTL of the rule was committed. Row DR-122
comes from a review of that RTL against the specification after it was
written, and rows DR-123 to DR-127 from two reviews of the text that
followed, made from the requirements and the changed text only. Rows
DR-128 to DR-130 come from the timing of the negative-limit state in the
OVP discharge, which a late update in a copy of the RTL showed no test
could see, and from two reviews of the text that states it, made from the
requirements and the changed "Detection timing" text only. No RTL changed
for them. Rows DR-131 to DR-135 come from a review of the restart of the
integral balance trims at a change of the phase count, made from the
requirements and the changed "Trim" text only. A draft of the RTL of the
first wording had been written in a copy outside the project and run on the
plant in part, with no figure kept. Rows DR-136 and DR-137 come from a
re-check of the revised text, made from the same documents while a draft of
its RTL was written. The fixes of DR-136 and DR-137 are the re-check's own
wording and were not reviewed again. Row DR-138 comes from the top-level
benches run on the RTL of the revised rule, after which the restart was
withdrawn, so the fixes of DR-131 to DR-137 other than that of DR-135 are
not in the specification. A row whose fix reads
"none yet" or begins with "Open" is open.
Each row below is a failing case against the plan as it then stood, the fix
that the architecture now carries, and the test or run that covers it. "Not
yet written" and "no test yet" mark a row whose covering test does not exist
yet. Those rows are also in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Steady regulation from an ideal source repeats the Vin, temperature and
       error codes every frame, so stuck-code counters expire and the rail
       latches off.
     - high
     - Repetition only sets a warning. An ADC fault needs a timeout, repeated
       tag mismatches or a failed error cross-check in REGULATE.
     - ``top_prot::test_steady_regulation_no_adc_fault``,
       ``top_prot::test_repetition_warns``
   * - DR-02
     - A Vin brown-out to 0 V pins the Vin code at 0 and the error code at
       its rail, latches an ADC fault, and UVLO never restarts the rail.
     - medium
     - Vin below the UVLO level is UVLO, never an ADC fault. An error code at
       its rail is saturation.
     - ``top_prot::test_uvlo_brown_out``
   * - DR-03
     - A 0 to 150 A step after shedding to one phase clips that phase at
       about 64 A while phase moves are frozen, and the output reaches UVP.
       An upward DVID at 40 mV/us has the same problem.
     - high
     - A transient apply event or a fast upward DVID brings in every healthy
       phase at once. All-on outranks shed. The full-count bank lands with
       the full mask on the next update (DR-22 changed the landing from the
       hand-back).
     - ``transient::test_load_step_from_one_phase``,
       ``phase_events::test_fast_dvid_up_from_one_phase``
   * - DR-04
     - A commit of a new Kp with an unchanged bank select leaves the main on
       the old Kp while the shadows take the new one, and the loop locks with
       no upset. A commit right after an announced bank switch makes the
       command jump.
     - high
     - The loop reads applied registers that reload from the active set at
       every update, so a commit or a bank change reaches every consumer on
       one update, and the frame before it is used for the continuity
       recompute.
     - ``top_regs::test_commit_atomicity``,
       ``top_random::test_commit_while_regulating``,
       ``top_random::test_commit_on_bank_switch``,
       ``rpr::test_dr04_commit_with_bank_switch``; commit atomicity is also
       proved at two phases by ``make formal`` (job ``commit``)
   * - DR-05
     - An upset in copy A of the OV limit trips OVP long before the scrubber
       reaches it, and an upset in a per-update coefficient register is
       never corrected.
     - high
     - Applied registers load each word only where copy A equals copy B and
       reload every update.
     - ``regs::test_applied_keeps_value``,
       ``regs::test_scrub_single_copy``, ``regs::test_scrub_signature``,
       ``regs::test_applied_limit_deposit``; at the top
       ``top_config::test_ov_copy_a_upset``,
       ``top_config::test_copy_b_and_signature_upsets``,
       ``top_config::test_kp_copy_upsets_never_reach_loop`` and
       ``top_config::test_both_copies_corrupted``, on both builds
   * - DR-06
     - In saturation the lower shadow channel subtracts a rounded-down
       command, ends above the main, and the pair is rejected on every later
       update.
     - high
     - Interval arithmetic: each product takes its rounded coefficient by the
       sign of its own operand, and a subtracted term is taken from the other
       channel.
     - ``rpr::test_dr06_saturation_rounded_terms``,
       ``rpr::test_saturation_rails``, ``targets::test_saturation_overload``
       with no violation or rejection
   * - DR-07
     - The sign bit of the upper channel's integrator flips. The bounds stay
       inverted forever because re-anchoring needed the main inside them, so
       a later main upset passes unchecked.
     - high
     - A rejected pair re-anchors both channels from the main on the same
       update. Persistent rejection raises the RPR fault.
     - ``rpr::test_dr07_inverted_bounds_then_main_upset``,
       ``rpr_top::test_shadow_upset_inverts_bounds``,
       ``transient_loop::test_shadow_upset_inverts_bounds`` (bounds and
       votes against the model)
   * - DR-08
     - With one active phase and seven idle, phase OCP removes the active
       phase, the total current reads zero, no phase is added and the output
       collapses. A removal on the update of an announced add also switches
       to a bank the integrator was not recomputed for.
     - high
     - A faulted phase is replaced in its slot by an idle healthy phase with
       the count unchanged. The count drops only when none is idle, through
       the normal announce. The rail shuts down when none is healthy.
     - ``units_phmgr::test_manage_toggle_and_replacement``,
       ``loop_corners::test_rotation_order_and_faulted_phase`` and ``a_count_follows_bank`` of ``evr_phmgr_chk``;
       ``phase_events::test_ocp_on_last_active_phase`` and
       ``phase_events::test_ocp_on_one_of_two_then_none`` at the top
   * - DR-09
     - In lock a shadow upset makes the pair too wide, so the checker passes
       the distrusted main. The lock flags are single copies and leaving lock
       needs enable low.
     - medium
     - Voter state is triplicated. In lock a rejected pair holds the last
       command and repairs the channel farther from it. Persistent rejection
       in lock shuts down. Lock ends by commit, and the RPR fault clears with
       enable high.
     - ``rpr::test_dr09_lock_shadow_upset_and_stop``,
       ``rpr::test_lock_exit_reanchored``
   * - DR-10
     - One current conversion per frame refreshes a phase only every 384 ns
       at eight phases, so under all-on a phase rises 43 A between samples
       and the cycle-by-cycle limit is blind.
     - high
     - The current ADC converts one phase every two clocks, round-robin over
       the active phases, so each is sampled every frame.
     - ``units_adc::test_frame_schedule_and_total_current``
   * - DR-11
     - The integrator add and a programmable clamp are two carry chains in
       one stage, and the derivative multiply and add are another.
     - medium
     - The clamp compares run in parallel with the add. The recursive
       products are formed before the sample arrives.
     - ``make synth``: worst setup slack +32.9 ps at the slow corner with an
       ideal clock; layout not yet run
   * - DR-12
     - Counting the capture edge, the path was ten registers, exactly the
       limit.
     - medium
     - The code is captured with its valid strobe at edge 0. Latency is
       measured at the top.
     - ``targets::test_update_latency`` (8 clocks on every update)
   * - DR-13
     - The energy accumulator wraps after 2.35 s at 360 W.
     - medium
     - A fractional pre-accumulator and a 48-bit register whose LSB keeps it
       from wrapping within a year at 360 W.
     - ``units_tlm::test_energy_carry_and_wrap`` (near full power against
       the model, the high half latched across a carry into bit 32, the wrap
       at 2^48, each from a deposit a few carries below it);
       ``top_tlm::test_energy_on_plant`` against the plant's integral of
       Vout times the inductor currents
   * - DR-14
     - A drop from four to three phases lands just after a leading edge and
       tri-states the phase after 6 ns, below the minimum on-time. Rotation
       does the same.
     - medium
     - Removals by the phase manager take effect at each channel's next
       period start. Only a fault kill and a faulted-phase removal may end a
       pulse early.
     - ``dpwm::test_period_and_offset_changes``,
       ``dpwm::test_mask_and_switch``, the minimum-time assertions of
       ``evr_dpwm_ch_chk``, ``targets::test_pulse_rules``
   * - DR-15
     - Synthesis merges the three TMR copies, which share clock, reset and
       next value, into one flop and the voter into a wire. RTL upset tests,
       the formal proof and equivalence checking all still pass.
     - high
     - Each copy is its own ``evr_tmr_copy`` instance, and each
       configuration copy and signature its own ``evr_regs_copy``
       instance, both marked to keep their hierarchy.
     - ``make synth`` counts three full copies in all 40 TMR registers of
       the netlist, and one flop per defined bit in copy A, copy B, both
       copies of every derived pair and every stored signature; an upset
       test on the netlist is not yet written
   * - DR-16
     - An upset in the high bits of the held reference moves the DAC by
       hundreds of millivolts. The error, both shadow channels and the ADC
       cross-check all follow the corrupted reference, so nothing detects it.
     - high
     - The reference, its ramp state and the DAC code are held in TMR
       registers.
     - ``units_ref::test_reference_tmr_upsets``
   * - DR-17
     - An upset in the single-copy shadow set is carried into both active
       copies and the signature by the next commit, so the scrubber never
       sees it.
     - high
     - While no software write awaits a commit the shadow set is refreshed
       from the active set every clock. The write flag is triplicated.
     - ``regs::test_shadow_refresh_deposit`` and
       ``top_config::test_shadow_deposit_refreshed``; the bound checker
       compares the shadow set at the falling edge, so a deposit after a
       falling edge is refreshed before it is checked
   * - DR-18
     - An upset in an applied UV limit register trips UVP on the next sample
       and latches a healthy rail off. UVLO and over-temperature have the
       same exposure.
     - high
     - UVP, over-temperature and UVLO need at least two consecutive samples,
       which span two updates, while an applied-register upset lasts one.
     - the two-sample minimum by ``units_prot::test_detection_counts``; one
       update of a deposited UV, OT and UVLO limit by
       ``regs::test_applied_limit_deposit``; no trip at the top by
       ``top_config::test_applied_limit_deposits``
   * - DR-19
     - An OVP discharge holds every low side on with no end, the output
       inductance rings with the capacitance, and the phase current passes
       the negative limit by far.
     - medium
     - During the discharge a phase below the negative limit is tri-stated
       until its current decays. The discharge ends at ``OV_END``.
     - ``top_prot::test_ovp_latch_and_discharge``
   * - DR-20
     - ``presetn`` asserted just before a clock edge during a configuration
       write changes the write enable inside the setup window of core
       registers that are still clocked.
     - medium
     - Both edges of ``presetn`` are synchronized before it gates the bus
       side.
     - ``regs::test_bus_reset``, ``top_resets::test_bus_reset_mid_regulation``;
       the race itself cannot be shown in RTL simulation, and the
       synchronizer is structural
   * - DR-21
     - Under all-on a phase passes the cycle-by-cycle limit and stays above
       it for about 15 samples while its current falls, and phase OCP uses
       the same level, so every limited phase latches its ``PHASE_FAULT``
       and the rail ends in ``FAULT.NO_PHASE``.
     - high
     - The cycle-by-cycle limit has its own level, ``OCP_PHASE.CBC``, and a
       fired phase whose end flag is high stays low until the flag falls.
       All-on also ends once the total current passes a ceiling a quarter of
       ``OCP.LIMIT`` below that level. The reset levels keep CBC plus the
       rise between two samples below the phase OCP level (45 A + 7.4 A
       against 55 A), eight phases at CBC below total OCP (360 A against
       400 A) and the rated load at or below the ceiling (300 A).
     - ``transient::test_allon_limited_phase_keeps_running`` (about 30
       samples between the two levels under all-on, the limited phase held
       low, no fault); ``dpwm::test_allon_limit_holds_off``; the end flag
       against the level in ``units_bal::test_cycle_limits_and_diode``;
       ``transient::test_step_to_rated_load`` (150 to 300 A under all-on,
       no fault)
   * - DR-22
     - The bank was held during a transient override while the recompute
       flag stayed high, so every held update took the recompute writer and
       the integrator drifted by the gain difference times the error.
     - high
     - A bank change is applied on the update that presents it, also during
       an override. Only a commit waits for the hand-back.
     - ``regs::test_override_holds_commit``,
       ``transient::test_commit_during_override``
   * - DR-23
     - An upset in the applied ``ADC_CFG`` word shortens the timeout for the
       rest of the update, and a timeout has no sample count, so
       ``FAULT.ADC`` latches. An upset in the applied phase OCP limit can
       latch ``PHASE_FAULT`` within one update.
     - high
     - The applied words of ``OV``, ``OCP``, ``OCP_PHASE`` and ``ADC_CFG``,
       whose checks can complete within one update, are triplicated and
       voted per bit, and a copy that differs sets ``WARN.TMR``. Detection
       timing is unchanged.
     - ``regs::test_voted_applied_deposit``;
       ``top_prot::test_applied_word_upsets`` (one copy of each word held at
       values that every sample violates, no trip, then a phase OCP that
       latches on time) and ``top_prot::test_timeout_with_upset_copy``
       (a lost conversion still times out at the committed timeout), on
       both builds
   * - DR-24
     - One upset in the main derivative state or previous error gives three
       violations, a rollback, three more and lock, because a rollback
       restores only the integrator.
     - high
     - A rollback also loads the main derivative state (the channel
       midpoint, saturated to the main format) and the previous error (the
       lower channel's), and both channels take the same derivative
       midpoint.
     - ``rpr::test_main_dstate_upset``, ``rpr::test_main_err_prev_upset``,
       ``pid::test_rollback_restores_state``,
       ``rpr_top::test_main_dstate_upset``
   * - DR-25
     - The main and both shadow channels read the same applied limit
       registers, so an upset in the sign of IMAX drives all three
       integrators to the same wrong value and no violation is raised.
     - high
     - Every applied word that the main compensator and the shadow channels
       both read (``FF``, ``DUTY_LIMIT``, ``INTEG_START``, and IMAX, IMIN,
       UMAX and UMIN in the applied and next bank registers) is
       triplicated and voted per bit, as are the registers that select the
       bank, so a single upset is masked and sets ``WARN.TMR``.
     - ``regs::test_shared_words_voted``,
       ``rpr_cfg::test_shared_word_upsets_masked`` (sign or top bit and a
       second high bit of one copy of each word, every command against the
       model)
   * - DR-26
     - A bank switch while one word of the new set has differing copies
       keeps that word of the old bank while its derived shadow pair loads,
       so the main and the shadow disagree until the scrub repair, which
       then changes the word without a recompute.
     - medium
     - A set whose copies differ in any word is not switched to. Every next
       word keeps the applied set until the scrubber has repaired the new
       set, and the switch then comes with ``regs_recompute``.
     - ``regs::test_dr26_bank_switch_waits_for_repair``,
       ``rpr_cfg::test_bank_switch_waits_for_repair`` (a drop from four
       phases to three at the top, against the model)
   * - DR-27
     - The specification allows a different latency for each conversion,
       so two updates can come fewer than nine clocks apart, and the
       recompute, re-anchor and rollback assume 16.
     - medium
     - The latency of the error converter may change by up to 7 clocks from
       one conversion to the next, so edges 0 are 9 to 23 clocks apart. The
       shadow ends its work on an update at edge 8, including the recompute
       value of a re-anchor, and a state-error repair after the vote is
       requested only up to the edge before the next edge 0.
     - ``rpr::test_dr27_update_spacing`` (spacings of 9 to 23 clocks, changed
       on every update, with re-anchors, recomputes, rollbacks and repairs,
       bit exact against the model); ``rpr_top::test_varying_converter_latency``
       at the top
   * - DR-28
     - A shadow upset while a software write waits for its commit is
       committed into both copies, and the first scrub pass takes the
       signature mismatch as a signature repair.
     - medium
     - Every shadow word holds a parity bit, checked at the landing edge. A
       parity error refuses the commit, sets ``WARN.CFG_ERR`` and discards
       the shadow writes, and no copy or signature changes.
     - ``regs::test_dr28_shadow_upset_refuses_commit``,
       ``rpr_cfg::test_shadow_upset_refuses_commit``
   * - DR-29
     - The reset apply level of 40 error codes (50 mV) lies above the 45 mV
       load-step target, so the transient engine fires too late from one
       phase.
     - medium
     - Reset apply level of 20 codes; the minimal build has no all-in on a
       load step and is run with fixed phases.
     - ``transient::test_load_step_from_one_phase``
   * - DR-30
     - A pair that widens at a low Vin (the feed-forward factor up to four)
       passes the width limit, so a fault-free brown-out raised
       ``FAULT.RPR``.
     - medium
     - The width limit is scaled by the feed-forward factor below the
       nominal Vin.
     - ``top_prot::test_uvlo_brown_out``, ``rpr::test_random_bit_exact``
   * - DR-31
     - A lock entered outside REGULATE raised no ``FAULT.RPR`` because the
       fault pulses were limited to REGULATE.
     - medium
     - The voter checks every update and raises the pulses in every run
       state.
     - ``rpr::test_main_upset_rollback_and_lock``
   * - DR-32
     - An upset of 512 duty LSB in the main integrator while the error is at
       its rail and the command is held in the output clamp leaves the
       command unchanged. The channel integrators have parted behind the
       clamp by about 1300 duty LSB, so the upset also lies inside them, and
       the re-anchor after the clamp releases takes it into both channels.
     - high
     - While either channel's command is held, the main integrator and
       derivative state are checked against the channel pairs widened by
       GUARD. The re-anchor needs agreement of the command and of the state
       within the channel pairs widened by FINE, which a fault-free main
       meets on every update, so every pair is one update wide, also behind
       the clamp. An upset passes only inside the state pair widened by
       GUARD, at most 192 duty LSB in I and 74 in D with the error held at
       -256 and the reset bank, and is then taken into both channels.
     - ``rpr::test_main_upset_in_saturation``,
       ``rpr::test_main_dstate_upset_in_saturation``,
       ``rpr::test_held_upset_bound``,
       ``test_held_integrator_check`` of ``dv/model/test_rpr_model.py``,
       ``rpr_top::test_held_integrator_upset_at_release``,
       ``transient_loop::test_shadow_offset_forces_violations`` (a channel
       offset of 400 duty LSB, whose third violation falls on a held vote
       with the main command inside the bounds)
   * - DR-33
     - An upward DVID ramp at 40 mV/us, the top of the required range, moves
       the reference by 1.92 mV per update. With the reset bank the integrator
       follows that only at an error of about 21 codes (8.5 duty LSB per update
       at 0.2254 mV per duty LSB and a KI of 0.408), above the reset apply
       level of 20 codes that applies once ``TRE_CFG.EN`` is set, although the
       specification asks for levels above the lag of the fastest ramp. In an
       averaged model of the plant (eight phases, reset bank, 3 codes at 5
       mV/us as in the top-level run) the error peaks at 22 codes, one all-on
       of 80 clocks starts, and the output rises to about 50 mV above the
       reference instead of about 15 mV. The apply level then stays disarmed
       for the rest of the ramp, and the two-sample change of a 0 to 150 A step
       at 1 A/ns peaks near 9 codes against the reset slope level of 24, so a
       load step during the ramp is not caught by its slope condition either.
     - medium
     - The apply level is raised by ``TRE_APPLY.LAG`` (reset 16 codes) while
       the DVID flag of the phase manager is set, which is while the reference
       ramps up faster than ``DVID_FAST``, and afterwards until the error has
       been inside the apply exit level. A load step on top of the lag still
       starts an all-on. The specification gives the lag of the reset bank
       (about 0.52 codes per mV/us).
     - ``units_tre::test_ramp_allowance_and_abort``;
       ``transient_loop::test_fast_dvid_up_ramp_starts_no_override`` (0.75 to
       0.85 V at 40 mV/us on the plant at 100 A)
   * - DR-34
     - Lock exit is a bank switch from set 8 to the count's bank with
       ``regs_recompute`` high, and the vote of the landing update always
       requests a rollback. The rollback outranks the recompute in the main and
       in both channels, so the new bank starts from the channel integrator
       midpoint formed under set 8, and the command steps by about (KP - KP of
       set 8) x e / 64 duty LSB. With set 8 derated to a KP of 1081, bank 7 at
       2162 and an error of 8 codes, the command steps by 135 duty LSB, where
       the recompute leaves only the integral step and the change of the
       derivative state. A third violation on an update that announces a phase
       move or carries a landed commit breaks the continuity the same way.
     - medium
     - A rollback requested on an announcing update (``regs_recompute`` high
       at edge 3) carries the midpoint of the channel recompute values,
       ((R_lo + R_up) >>> 1) << 16, as its integrator, in the main and in
       both channels. The midpoint is registered at edge 6 from the R_x of
       edge 5 and selected at edge 7. The derivative state and the previous
       error are replaced as before.
     - ``rpr::test_dr34_lock_exit_continuous``,
       ``rpr::test_dr34_rollback_on_bank_switch``,
       ``rpr::test_lock_exit_reanchored``
   * - DR-35
     - With ``MANAGE`` and ``ROTATE`` set, a rotation that falls due while a
       drop is wanted waits and lands at the edge 0 after the present. At a
       drop from two phases to one, phase 0 is kept in slot 0 with its raise
       pending for the next counter wrap, and one update later the rotation
       swaps phase 0 out and phase 1 in at offset 0. With P at 416 the counter
       wraps once in 26 updates, so the wrap comes after the swap unless it
       falls between the present and the swap. Phase 0 is then inactive at its
       raised period, phase 1 switches at D, and the whole drop share is lost.
       The replacement of a faulted kept phase loses its share the same way. An
       all-in or an add presented before a kept channel's next period start
       leaves the raise pending instead, and that channel delivers about n / m
       times its on-time while the full set switches again.
     - medium
     - The rotate rule waits until the dwell count D is at least
       ((P + 15) >> 4) + 1, so every kept channel has started its raised period
       before a swap reaches it. A clock in which the count of the mask rises
       cancels every pending raise and the raise of a raised period in
       progress. A kept phase replaced for a fault before its raised period
       still loses its raise, which is stated in the specification.
     - ``dpwm::test_dr35_raise_cancelled_by_add``,
       ``phase_rotation::test_rotation_waits_for_raised_period``
   * - DR-36
     - The drop share adds the share term and the stretch term, although the
       stretch should scale the raised on-time. At a drop from eight phases to
       one (``PHASE_CFG.INSTALLED`` committed to phase 3 with ``MANAGE`` clear)
       phase 3 moves from offset 156 to 0, so its raised period lasts 260
       clocks. F is 1792 - 96 = 1696 and the on-time is 7.6 D, where eight
       phases would have delivered 8 D x 260 / 416 = 5 D in that time. At the
       26 clocks of 0.75 V from 12 V the pulse lasts 198 clocks instead of 130,
       which puts about 23 A more into the phase. Moves by current are off by
       up to a quarter of D with two kept phases.
     - low
     - The drop share was redesigned. The share is now the on-time that
       raises each kept phase current by I (n - m) / (n m) through the phase
       inductance (``PWM_PERIOD.IND``) at the present Vin, which does not
       depend on the period length, and the stretch term multiplies the duty
       word alone, so the raised on-time is D (P + d) / P plus the share.
     - ``dpwm::test_dr36_stretch_scales_duty``
   * - DR-37
     - The vote that ends lock requests a rollback from the channel state at
       edge 6, and because it is made as outside lock it also re-anchors both
       channels at edge 8 when the pair is rejected or when the main is inside
       and close, past half the width limit or held. At the next edge 0 the
       main loads the old channel midpoint while the channels take the midpoint
       of their re-anchored state, which is the main's, although the
       specification states that both take the same midpoints. In lock the pair
       parts behind the clamp by up to about 1300 duty LSB, so a lock exit at
       the error rail leaves the main up to about 650 LSB from both channels.
       The held-state check then fails on the next updates, and the three
       violations end in a rollback with ``WARN.ROLLBACK`` that opens the
       relock window.
     - low
     - The lock-exit vote either re-anchors or requests the rollback. A
       rejected pair is re-anchored and the rollback stays owed (bit 0 of the
       voter state) to the next vote under the same rule. Otherwise the
       rollback is requested and no channel is re-anchored.
     - ``rpr::test_dr37_lock_exit_rejected_pair``,
       ``rpr::test_lock_exit_reanchored``
   * - DR-38
     - The voted applied words were chosen as those whose checks complete
       within one update, but two single-copy applied words have effects that
       outlast the update. A flip of bit 11 of ``OV_END`` (200 to 2248) during
       an OVP discharge ends the discharge at the next Vout sample, and it does
       not restart before OVP is cleared. A flip that clears the ``INSTALLED``
       bit of an active phase tri-states it at the next clock, which can cut
       its pulse below MIN_ON, and at the next edge 0 the phase manager
       replaces the phase, or with every phase active stages a drop that is
       presented after the word has reloaded. A flip that clears ``MANAGE``
       stages the full fixed set the same way. None of these sets a warning.
     - low
     - The applied ``OV_END`` and ``PHASE_CFG`` words are triplicated and
       voted per bit like ``OV``, ``OCP``, ``OCP_PHASE`` and ``ADC_CFG``, 24
       more bits, and a copy that differs sets ``WARN.TMR``.
     - ``regs::test_voted_applied_deposit``,
       ``top_prot::test_applied_word_upsets`` (one copy of ``PHASE_CFG`` held
       at 0 for two updates, every phase stays enabled) and
       ``top_prot::test_discharge_with_upset_ov_end`` (one copy of ``OV_END``
       held at 4095 during an OVP discharge, which goes on until Vout falls
       below the committed level)
   * - DR-39
     - The vote table re-anchors an inside main when U - L > WIDTH >> 1, while
       the bounds stage registers half as U - L > limit >> 1, with limit =
       (WIDTH x max(f, 16384)) >> 14, and the reasoning for the bounds cuts the
       growth at half the limit. The two differ below the nominal Vin. At the
       UVLO level of 8.0 V f is 24576 and half the limit is 2304, so a
       fault-free pair 2000 LSB wide with the main inside is re-anchored by the
       table and not by the half flag. A model written from one section fails
       against the other.
     - low
     - The vote table now uses the half flag, which the RTL and the shadow
       model already implemented.
     - ``rpr::test_dr39_half_width_below_nominal_vin``
   * - DR-40
     - The raised on-time of the drop share is limited by the period and
       MIN_OFF only, so it can pass DMAX. With ``DUTY_LIMIT.DMAX`` set to 5000
       (39 clocks, about 1.5 times the 0.75 V duty word of 3328) as a
       maximum-duty limit, a drop from two phases to one gives the kept phase 2
       x 3328 = 6656, a pulse of 52 clocks against a duty clamp of 39. The duty
       word respects its clamp, but the pulse does not.
     - low
     - The raised word is min(max(D + 4R, 0), max(D, DMAX)) with the applied
       DMAX, which evr_dpwm takes as an input, and the on-time rule with its
       MIN_ON and period less MIN_OFF limits applies to it.
     - ``dpwm::test_dr40_raise_within_dmax``
   * - DR-41
     - On an update that announces a recompute and rejects the shadow pair,
       the re-anchor of edge 8 is lost, because the channels take at the next
       edge 0 the recompute value formed at edge 5 from their state before the
       re-anchor. The pair is rejected once more, and one more command passes
       unchecked (a lock exit with a channel upset gave up to three rejected
       votes in a row).
     - low
     - A re-anchor also loads the recompute value formed from the anchored
       state (today R_x = clamp(clamp(P_x + I_x) - P'_other), see DR-43),
       computed from edge 5 to edge 7 beside the vote. A re-anchor in lock
       copies R_x with the rest of the channel.
     - ``rpr::test_dr37_lock_exit_rejected_pair`` (exactly one rejected
       vote), ``rpr::test_dr41_reanchor_on_announcing_update``
   * - DR-42
     - Seven of 300 upsets in the campaign were missed: low bits of the main
       integrator, the saturation error, ``kd_eprev_s1`` and the reciprocal
       path (``recip_s0``, ``recip_step_s1``, ``recip_next``). Each moves the
       command by less than the guard of the shadow bounds, so no violation is
       raised, and the main carries the wrong state on.
     - medium
     - Every register of evr_pid and its blocks, except the triplicated
       stage strobes, belongs to a parity group whose bit loads from the
       values written and is compared every clock. A mismatch raises
       ``pid_state_err`` with the next command strobe, which sets
       ``WARN.STATE`` and, in the default build, requests a rollback from the
       shadow.
     - ``pid::test_state_check_quiet_on_every_writer``,
       ``pid_upsets::test_state_check_sees_upsets``,
       ``pid::test_rollback_restores_state``,
       ``pid_state::test_state_upsets_reported_and_repaired`` (every
       register of the table at the top, repair against the model),
       ``pid_state::test_fault_free_state_check_quiet``; ``make upsets``
   * - DR-43
     - After an upward DVID ramp at 40 mV/us from 0.75 V to 0.85 V at 100 A
       the derivative term drives u below UMIN for about 25 updates. The
       back-calculation took the clamp error of P + I + D and raised the
       integrator by about 3200 duty LSB against a negative error, so the
       output rose to 891.4 mV against an ``OV.LIMIT`` of 900 mV and stayed
       beyond 20 codes of error for about 15 us.
     - medium
     - The anti-windup input is the clamp error of P + I only, and the
       continuity recompute starts from the clamp of P + I instead of the
       clamped command less D, in the main and in both shadow channels. The
       recompute had the same fault: a phase drop that landed after a release
       override while D held u at UMIN raised the integrator by 355 duty LSB.
       The end of a ramp is bounded at both slew limits under "DVID
       transitions".
     - ``dvid_end`` (four ramps, with ``RPR_CFG.EN`` clear),
       ``dvid::test_up_fastest`` (shadow on, listed: the 40 mV/us upward ramp
       still misses its bounds), ``dvid::test_up_slowest``,
       ``dvid::test_down_fastest``, ``dvid::test_down_slowest``
   * - DR-44
     - The parity bit of each group of the main state loads in the same clock
       as the group from the values written, so an XOR tree of up to 38
       inputs follows the edge-3 integrator add and clamp and each edge-1
       multiply, against a stage budget of one multiply or one add.
     - medium
     - Each edge-1 register has a parity bit of its own, which keeps the tree
       after a multiply short. The unit alone met the clock by +16.4 ps in a
       synthesis run of evr_pid. The whole design is timed by ``make synth``.
       The parity of the two edge-5 duty pieces of 18 x 8 bits still
       followed their multipliers and was the deepest path of the design
       (+13.2 ps). The product is now taken in four pieces of 9 x 8 bits,
       and each piece is checked by a residue modulo 3 formed from the
       operands, so no tree follows a multiplier.
     - ``make synth`` (see the README for the figure of the design as
       delivered), ``pid_upsets::test_state_check_sees_upsets`` (residue
       registers and pieces included)
   * - DR-45
     - An upset in a pipeline register after its last read of the update
       (``kd_eprev_s1`` after edge 2) changes no command but raises
       ``pid_state_err``, and the repair replaces the main state with the
       shadow's, which moves the command.
     - low
     - Accepted. The specification bounds the move of such a repair by half
       the pair width plus GUARD.
     - ``pid_upsets::test_state_check_sees_upsets`` (every covered register
       reported), ``shadow_inputs::test_state_repair_move`` (the move of the
       first command after the repair against the upset-free twin, in steady
       regulation and in a load step)
   * - DR-46
     - "ADC interfaces" let the latency of every converter change from one
       conversion to the next, while the timed match of the current ADC needs
       a steady latency. With eight phases and a current latency that steps
       from 6 to 8 clocks, each sample found the next start at the learnt age,
       was discarded as a wrong conversion and dropped its own start as lost,
       so no sample was accepted again and cause TAG raised the ADC fault.
       With that fixed by the older-start match, a lost conversion followed
       by a sample whose wrong tag names the lost phase set the learnt
       latency two clocks long, and every later sample was discarded as a
       wrong conversion until cause TAG stopped the rail.
     - high
     - A sample whose timed start carries another phase answers an older
       outstanding start of its tag's phase by tag. Such a sample only sets a
       candidate, and the learnt latency moves when the next sample agrees on
       the same age, or at once after a match with no start at the learnt
       age. A wrong conversion charges its start instead of removing it, so a
       later sample can still answer it with no second count, and the first
       sample after reset is matched to one of the two oldest starts. With
       two or more active phases a conversion late by whole rounds is taken
       as late. A single lost or wrongly tagged conversion then gives exactly
       one ``WARN.TAG`` and a late one none, and the match is on the right
       start again from the second sample after it. With one active phase a
       late conversion is told from lost ones by the next sample (DR-59),
       and a lost first conversion counts nothing. The pairs of events that
       cannot be told apart, and the reading the block takes, are given under
       "Current-tag match" in the specification. The update-spacing rule covers the error
       converter only.
     - ``units_adc::test_current_latency_rise``,
       ``model::test_latency_rise_answers_older_start``,
       ``adc_warnings::test_one_phase_lost_and_wrong``,
       ``adc_warnings::test_several_phases_lost_and_wrong``,
       ``adc_warnings::test_three_phases_next_tag``,
       ``adc_warnings::test_one_phase_lost_count``,
       ``adc_warnings::test_next_tag_count``,
       ``adc_warnings::test_lost_then_tag_of_lost_phase`` (and ``_two``),
       ``adc_warnings::test_random_faults_eight_phases``,
       ``adc_warnings::test_random_faults_two_phases`` (60 random lost, late
       and wrongly tagged conversions each, every accepted sample against
       the model by phase, ``WARN.TAG`` pulses counted),
       ``adc_warnings::test_first_sample_wrong_tag``,
       ``adc_warnings::test_first_conversion_lost``,
       ``adc_warnings::test_late_by_whole_rounds_two_phases``,
       ``adc_warnings::test_late_by_whole_rounds_four_phases``, and the
       model cases ``test_late_by_whole_rounds_counts_nothing``,
       ``test_lost_whole_round_taken_as_late``,
       ``test_untimed_match_takes_a_charged_start`` and
       ``test_lost_first_conversion_with_one_phase_then_phases_added``
   * - DR-47
     - The claim that every rule holds for update spacings of 9 to 23 clocks
       also covered units whose rules count 16-clock frames (the Vin division
       of the drop share, the slope of the transient engine, the frame
       cross-check), which no test ran at those spacings.
     - medium
     - The claim is limited to the pipeline, the main compensator and the
       shadow, which the tests run at those spacings.
     - ``rpr::test_dr27_update_spacing``,
       ``rpr_top::test_varying_converter_latency``
   * - DR-48
     - A rejected pair with a state-error repair pending is re-anchored from a
       main that holds the error, so the repair at the next vote restores the
       upset value.
     - low
     - Accepted, because it needs two upsets (a main upset does not reject the
       pair). The specification states it.
     - no test
   * - DR-49
     - A bank switch put off while the new set has differing copies lets the
       phase count change on its own update while the bank follows only after
       the scrubber has repaired the set, so the rule that each add or drop
       lands with its bank switch is broken for that time.
     - low
     - Fixed. evr_regs raises ``regs_bank_hold`` from each edge 2 that puts
       a switch off, and the phase manager presents no staged set while it
       is high, so the add or the drop and its bank land together once the
       set is repaired. The repair comes within two updates (DR-54), a
       commit ends the wait, and the removal of a faulted phase waits in the
       same way (DR-55).
     - ``regs::test_dr26_bank_switch_waits_for_repair`` (the hold flag),
       ``regs::test_put_off_switch_restarts_scrub``,
       ``rpr_cfg::test_load_step_with_put_off_bank`` (a held all-in set),
       ``rpr_cfg::test_bank_switch_waits_for_repair`` (a held drop, with
       the repair edge from the restarted scrub pass of the model),
       ``model::test_put_off_restart_timing``,
       ``model::test_edge2_restarts_once_per_put_off_set`` and the
       assertion ``a_count_with_bank`` of the phase-manager checker
   * - DR-50
     - The main and both channels read single registers outside evr_regs
       that no vote covers: the captured error code, the captured Vin code
       and the run, hold and active flags. An upset of the top bit of the Vin
       code changes the feed-forward factor of all three alike, so the command
       moves with no violation until the next Vin sample.
     - medium
     - Each shadow channel captures the error and Vin codes from the pins
       itself, with the capture rule of evr_adc_if, and copies the run and
       hold flags, all kept apart in synthesis. An upset in the main's codes
       then moves the main alone and is a violation, and one in a channel's
       copy is a rejection or is masked. The previous error that a
       re-anchor or a rollback loads is a majority of the three captures.
       The storage check of ``make synth`` counts each channel's copies.
     - ``shadow_inputs::test_main_capture_upsets`` and
       ``shadow_inputs::test_shadow_capture_upsets`` (sign bit and bit 7 of
       every error capture, bit 9 of every Vin capture, and the run and hold
       copies, against an upset-free twin; ``make test
       BENCH=shadow_inputs``, outside ``make test``), and ``rpr``,
       ``rpr_top`` and the other shadow benches fault-free
   * - DR-51
     - The drop-share raise lifts the kept phases in one period while the
       dropped phase, tri-stated, still delivers its decaying current through
       the low-side diode, about 14 uC at a 4 to 3 drop at 80 A, which lifts
       the 3 mF output by about 4.7 mV.
     - medium
     - Measured, not spread: drops show an early overshoot of 3.6 to 4.9 mV
       about 100 clocks after the present, inside the 8 mV target.
     - ``phases::test_phase_switch_ramp``, ``phases_min::test_phase_switch_ramp``
   * - DR-52
     - The excess of some slots is left to the balance trim, which spends part
       of its 6% reach on it and shows the excess again after every add until
       the trims leave their limit. On the reset period an error sample taken
       within about four clocks of a phase's rising edge sees the valley of
       the output ripple, and the command formed from it reaches the PWM
       registers at edge 9 of its update, inside the pulse of that phase,
       where it sets the trailing edge. At eight phases this is so for slots
       0, 3, 4 and 7. On the waveform of the 60 A case of the sharing test
       those commands are 50 to 300 duty LSB above the others, and the trims
       of the four slots sit between -24 and -54 on average, with slot 4 at
       the -61 limit in part of the time, against the -4 to +4 that the
       board's mismatch needs.
     - medium
     - Open. The integral trim removes the steady part only. The error
       correction of the specification ("Error correction": a subtractive
       dither on the DAC code and a ripple canceller) takes the slot bias out
       of the command, with a slot spread on the loop model of at most 69
       duty LSB against 494 without it. Its RTL is not written.
     - ``sharing::test_shares_after_load_step``,
       ``sharing::test_ramp_phase_peaks`` (both listed)
   * - DR-53
     - A commit refused at its landing edge discards every shadow write since
       the last landing, and the shadow-word parity and minimum-time checks
       of all shadow words feed the landing enable in one clock.
     - low
     - Accepted as specified: software writes its changes again. The depth
       of the landing enable is timed by ``make synth``.
     - ``regs::test_min_times_refuse_commit``,
       ``regs::test_dr28_shadow_upset_refuses_commit``,
       ``pwm_rules::test_min_times_above_period_refused``
   * - DR-54
     - Two phases at light load, copy B of word 0 of set 7 upset just after
       the scrubber read it. A 0 to 150 A step raises an all-in request, the
       full set is staged, and its switch is put off until the next pass
       repairs the set, up to 12 updates, so for about 7 updates after the
       hand-back only two phases switch. A drop that was already waiting when
       the step came outranks the all-in rule and lands after the step. The
       same wait held a move by current in lock while set 8 had a differing
       copy, and a fixed-set change.
     - medium
     - Fixed. An edge 2 that puts a switch off restarts the scrub pass at the
       selected set (once per put-off set), so the set is rewritten 17
       clocks later (12 in the minimal build) and the switch lands at most
       two updates late, inside the override. A waiting set that was not
       staged for a fault and differs from the healthy set is withdrawn when
       ``tre_active`` is high or an all-in request is pending, and the all-in
       rule stages the full set at that edge.
     - ``rpr_cfg::test_load_step_with_put_off_bank`` (copy of bank 7 upset
       at the all-in announce: rewrite 17 clocks after the put-off edge 2,
       eight phases and bank 7 on one update two updates late, 26.7 mV
       peak), ``rpr_cfg::test_waiting_drop_gives_way_to_all_in``,
       ``regs::test_put_off_switch_restarts_scrub`` (rewrite time and switch
       edge at three spacings), ``model::test_put_off_restart_timing``,
       ``model::test_restart_drops_other_rewrites``,
       ``model::test_upset_after_put_off_edge``,
       ``model::test_edge2_restarts_once_per_put_off_set``, and the
       assertions ``a_jump_at_new_hold``, ``a_jump_to_set`` and
       ``a_withdraw_when_due``
   * - DR-55
     - Phase OCP at four phases with no idle phase while set 2 has a
       differing copy: the fault drop was presented at once, so the count
       fell and the bank of four phases stayed applied for up to 12 updates,
       against the rule that each add or drop lands with its bank switch. A
       phase of a waiting add that faulted before the present joined the
       mask and was replaced only at the next edge 0.
     - low
     - Fixed. Every staged set waits with its bank switch, the removal of a
       faulted phase included, and the faulted phase is tri-stated from the
       protection unit in the meantime, so the count and the bank always
       land together, at most two updates late (DR-54). A waiting set is
       withdrawn when one of its own phases faults.
     - the assertions ``a_count_with_bank`` (now without an exception) and
       ``a_withdraw_rule``, and ``model::test_put_off_restart_timing`` for
       the repair time of the put-off set, ``bank_hold::test_fault_replaces_during_wait``
       (a phase OCP while an add waits) and
       ``bank_hold::test_fault_drop_waits_with_bank`` (a fault drop with no
       idle phase), each also in ``bank_hold_min``
   * - DR-56
     - The bound of 12 updates (192 clocks) for the wait held only for
       updates 16 clocks apart. At the allowed 9-clock spacing the 186 clocks
       are 21 updates.
     - low
     - Fixed. The bound is given in clocks and in updates over the 9 to 23
       clock spacing: the switch is made 18 to 40 clocks after the put-off
       edge 2 (13 to 35 in the minimal build), one or two updates late.
     - ``regs::test_put_off_switch_restarts_scrub`` and
       ``regs_minimal::test_put_off_switch_restarts_scrub`` at 16, 9 and
       the rewrite time plus one clock of spacing,
       ``model::test_put_off_restart_timing`` (both builds) and
       ``model::test_restarts_match_stepped_scrubber`` (the bound of two
       passes and three clocks, one pass more per restart)
   * - DR-57
     - The flag that marks a set staged for a fault was not listed as
       triplicated, and a 0 to 1 upset of it would present a waiting add or
       drop without its bank switch.
     - low
     - The flag and the staged set already sat in one triplicated register
       with the other phase-manager state and are now listed in "Timers and
       flags". The flag no longer decides a present, only a withdraw.
     - ``units_phmgr::test_phase_manager_tmr_upsets``, which flips random
       bits of one copy of every triplicated phase-manager register, the
       staged set included, the TMR proof of ``evr_tmr_reg``, and
       ``model::test_edge2_restarts_once_per_put_off_set`` for the set held
       at the last edge 2
   * - DR-58
     - With two active phases and the tag of phase 1 stuck at 0, every
       phase-1 code is a wrong conversion and every phase-0 sample clears the
       consecutive-mismatch count, which never passes 1. Over 80 starts this
       gave 40 ``WARN.TAG`` and no cause, and no phase-1 sample was stored, so
       the phase OCP of phase 1 was blind and the balance trim and Itot used a
       stale value. Eight active phases behave the same.
     - medium
     - Fixed. Every mismatch also counts against the phase of its start, an
       accepted sample clears only the count of its tag's phase, and a phase
       count that reaches ``ADC_CFG.TAG_LIMIT`` raises cause TAG, so a stuck
       tag is caught within ``ADC_CFG.TAG_LIMIT`` rounds. The per-phase sums
       are taken in the clock after the sample, beside the lost count.
     - ``model::test_stuck_tag_raises_cause_within_the_limit_in_rounds``,
       ``model::test_phase_count_of_each_mismatch``,
       ``adc_warnings::test_stuck_tag_two_phases``,
       ``adc_warnings::test_stuck_tag_eight_phases``
   * - DR-59
     - With one active phase and a converter latency of 3, one conversion 8
       clocks late whose following codes come back one clock apart until
       they catch up was matched by its sample to the start at the learnt
       age. The four starts before it counted as lost, which reached the
       reset ``ADC_CFG.TAG_LIMIT`` of 4 and stopped the rail. A conversion 2
       clocks late gave one ``WARN.TAG`` and left the match one start ahead.
       A rise of the latency by 2m clocks gives the same first sample as m
       lost conversions.
     - high
     - Fixed for the late conversion. A sample at the learnt age that passes
       over uncharged starts all of its own phase answers the oldest of them
       and holds its verdict. The next sample settles it at the clock rate
       with no search: a catch-up code arrives one clock later, finds no
       start at the learnt age and is matched untimed, while after lost
       conversions the next sample is timed again and answers its own start,
       and the starts it passes over count as lost. A rise of the latency by
       2m clocks with one active phase cannot be told from m lost
       conversions and is still counted as m lost, so a rise of 2 x
       ``ADC_CFG.TAG_LIMIT`` clocks or more raises cause TAG. This stays a
       known weakness, stated under "Current-tag match".
     - ``model::test_late_conversion_with_one_phase_holds_its_verdict``,
       ``model::test_lost_conversions_in_a_row_with_one_phase``,
       ``adc_warnings::test_late_conversion_one_phase``
   * - DR-60
     - The current-tag match used N both for ``EVR_PHASES`` ("a tag of N or
       more") and for the number of active phases in its event table. With
       the active mask {0, 5}, reading N as the active count made every code
       tagged 5 a miss.
     - low
     - Fixed. A tag of ``EVR_PHASES`` or more matches no start, and n is the
       number of active phases.
     - the specification only
   * - DR-61
     - With one active phase and a latency of 2, one lost conversion
       together with a latency step to 3 leaves no start at the learnt age,
       so the untimed rule answers the lost start and sets the latency to 5
       with no ``WARN.TAG``. Every later sample answers the start before its
       own. Each later add of a phase by current gives wrong conversions and
       moves the learnt latency further away. Traced with the reference
       model, the add to three phases leaves it at 7 clocks and the add to
       four phases raises cause TAG at the reset ``ADC_CFG.TAG_LIMIT`` of 4.
     - medium
     - Open, kept in the known issues. It needs two events at once, while
       the specification brings the match back after any single event, and
       it only raises the ADC fault, which stops the rail, at a later add.
       A rule that lets the first sample of a phase that has just entered
       the active mask answer the oldest start of that phase and set the
       learnt latency would end the lag at the first add. It changes the
       current-tag match that the model and the current-ADC tests check in
       every event pair, and it is not specified or built.
     - no test
   * - DR-62
     - With the loop regulating at an error near zero, bit 7 of the main's
       captured error code ``u_adc_if.err_s0_q`` inverted just after edge 0
       reaches evr_tre at edge 1 as 128 codes, above the reset detection
       level, so the transient engine can start an all-on override that
       lasts until its exit check and whose charge the hand-back preset
       carries into the integrator. "Shadow inputs" says only that the
       engine may start an override.
     - medium
     - Fixed. The engine detects on the bitwise majority of the main's
       capture and both channels' own captures (``rpr_err_lo``,
       ``rpr_err_up``), so one upset capture is outvoted, with the same
       compare edge and latency. The engine's own registers are covered by
       DR-88.
     - ``transient_upsets::test_capture_upsets_at_steady_load``,
       ``transient_upsets::test_sign_upset_at_load_step`` and
       ``transient_upsets::test_top_bit_upset_at_load_step`` (the main's
       capture at steady load and on the first update of a 0 to 150 A step,
       against the model: no spurious override, 39.35 mV peak and 5.24 mV
       after 30 us), ``shadow_inputs::test_main_capture_upsets``, and
       ``transient``, ``transient_loop`` and ``units_tre`` fault-free
   * - DR-63
     - The register that holds ``adc_vin_code_i`` in the clock of the Vin
       strobe was neither named nor said to be per channel. Shared, one
       upset in that clock would move both channels' ``vin_s0`` alike.
     - low
     - Each channel registers the pin code itself (``vin_code`` of
       evr_rpr_chan), so an upset there moves one channel only. The register
       is not in "Testbench nets".
     - ``shadow_inputs::test_shadow_capture_upsets`` covers ``vin_s0``
       only
   * - DR-64
     - The channel copies of the run and hold flags were said to be read at
       edges 1 to 6 while the writer table still chose the writer at edge 0
       from the unit inputs, so the outcome of an upset of a copy could not
       be predicted.
     - low
     - Fixed in the specification. Both copies load from ``prot_loop_run``
       and ``tre_active`` at edge 0, and an upset of one changes only that
       channel's writer or hold for one update.
     - ``shadow_inputs::test_shadow_capture_upsets`` (the run and hold copies
       of each channel)
   * - DR-65
     - With the eight-phase reset bank (KP 2162, KI 6683, KD 22954, ALPHA
       125823), the integrator at 10000 duty LSB and no clamp acting, an
       upward DVID ramp with an error of 3 codes marks every update. The
       command then leaves a float64 lfilter evaluation of
       Kp + Ki/(1 - z^-1) + Kd(1 - z^-1)/(1 - alpha z^-1) by 2.1 duty LSB on
       the second update and by 107 duty LSB after 100 updates. A single
       marked update with an error of 6 already leaves it by 2.14 duty LSB.
       The requirements ask for 2 LSB whenever the PID is out of saturation,
       and "Main compensator" states the bound only for updates that the
       windup guard does not mark.
     - high
     - Fixed in the specification ("Main compensator"). The bound is stated
       for every update out of saturation, marked updates included, against
       a float64 evaluation whose integral step is Ki e / 2^14 or
       Ki e / 2^17 by the mark. The cut step carries the bit that its shift
       drops into the next marked step, so the integrator stays within
       2^-17 duty LSB of the exact sum of its steps.
     - ``pid::test_float_guard_ff_off``, ``pid::test_float_guard_ff_on``
       (through DVID ramps, overrides and hand-backs, marks from the model;
       largest difference 1.000 LSB and 1.256 LSB on marked updates)
   * - DR-66
     - In REGULATE with ``DVID_SLEW`` at 0 and a VID that differs from the
       reference, the reference is held, but the ramp flag compares
       ``ref_value`` with VID << 16 and is set on every update. Every update
       is marked for as long as the setting stays, so the integral gain is
       one eighth with no ramp in progress. With an odd Ki x e the floor of
       the cut step loses 2^-17 duty LSB per update, which reaches 2 duty LSB
       against an unrounded Ki / 8 integrator after 262144 updates (12.6 ms).
       A held reference carries no capacitor charge, which is the reason the
       guard gives for a mark.
     - medium
     - Fixed in the specification ("Windup guard"). A ramp flag is set only
       when ``DVID_SLEW`` is not 0, that is on the updates at which the
       reference moves, so a held reference marks no update.
     - ``test_windup_guard::test_slew_of_zero_sets_no_ramp_flag``,
       ``guard::test_held_reference_marks_nothing``
   * - DR-67
     - An upward ramp whose error stays at 0 or above after the reference
       lands (errors 3 and 2 during the ramp, then 1 and four times 0) leaves
       G negative with S clear, and the guard stays set for as long as the
       error does not go below zero. The next negative error of any cause,
       such as a load release below the transient detection level long
       after the ramp, is marked (errors -6, -4 and -2 all took one eighth of
       the step), so the integrator follows the release at one eighth of its
       rate. The guard is described as covering only the error that the ramp
       leaves.
     - medium
     - Fixed in the specification ("Windup guard"). A ramp guard that has
       seen no error of its sign ends on the 128th update after the ramp.
     - ``test_windup_guard::test_ramp_guard_without_a_swing_ends_on_the_128th_update``,
       ``guard::test_ramp_guard_without_a_swing_ends``
   * - DR-68
     - A hand-back with e[H] = 0 sets G to none and, because S' is 1, also
       clears a sign that a ramp left pending. The all-on exit at
       e <= ``TRE_EXIT.APPLY`` (8 at reset) makes e[H] = 0 a likely value.
       The errors -2, -3 and -1 that follow while the output still carries
       the charge of the override are not marked, although "Hand-back
       preset" says the guard keeps the integrator from following the error
       that the event leaves until it has come back to the reference.
     - medium
     - The ramp guard and the hand-back guard are kept apart, so a hand-back
       no longer clears a ramp's sign. A hand-back with e[H] = 0 still
       guards no sign: the override ends once the error is inside its exit
       level and the preset already moves the integrator by the charge of
       the event, so the errors that follow take the full step
       ("Windup guard").
     - ``test_windup_guard::test_handback_at_zero_error_keeps_a_pending_ramp_guard``,
       ``guard::test_handback_at_zero_keeps_the_ramp_guard``
   * - DR-69
     - A load step during an upward ramp hands back with e > 0, which
       replaces the ramp's negative sign by the positive one with S set. When
       the ramp lands while that sign is still guarded, the first error below
       zero clears the guard, and the ramp row cannot load the negative sign
       again because the ramp flag is already low. With errors 2 (ramp), 5
       (hand-back), 3 and 1 (ramp), then -3 and -2 after the landing, the
       overshoot is not marked. The specification says the ramp guards its
       own sign again after a hand-back guard clears, which holds only while
       the ramp still runs.
     - medium
     - Fixed in the specification ("Windup guard"). The hand-back guard
       neither replaces nor clears the ramp guard, so the ramp's sign stays
       guarded after the landing.
     - ``test_windup_guard::test_handback_during_a_ramp_leaves_the_ramp_sign``,
       ``guard::test_load_step_during_a_ramp_keeps_the_ramp_sign``
   * - DR-70
     - An upward ramp that a new VID below the reference reverses before it
       lands keeps G negative, because the ramp row loads a sign only while G
       is none. The downward ramp's positive sign is never guarded. With
       errors 3 and 2 (up), -2 and -3 (down), -1 (landing), then 2 and 3, the
       undershoot after the downward ramp is not marked.
     - medium
     - Fixed in the specification ("Windup guard"). On every update with a
       ramp flag the ramp guard takes the sign of the present direction.
     - ``test_windup_guard::test_reversed_ramp_guards_its_own_direction``,
       ``guard::test_reversed_ramp_guards_its_own_direction``
   * - DR-71
     - The ramp flags need REGULATE, so no update of the soft-start or
       soft-stop ramp is marked by a ramp, although its error is the same
       capacitor charge, and the overshoot at the end of soft start is not
       guarded. SOFT_STOP keeps the G and S left by REGULATE. After an
       upward ramp that landed without overshoot (DR-67), every soft-stop
       update with an error below zero is marked (errors -2, -3 and -3),
       while the same soft stop without that ramp before it takes the full
       step, so the soft-stop response depends on the last DVID ramp.
     - medium
     - Outside REGULATE both guards clear and no update is marked, so soft
       stop no longer keeps a guard from REGULATE. The soft-start ramp is not
       guarded, because its integrator must climb from ``INTEG_START`` to the
       steady duty of ``VID`` and its capacitor current at the reset
       ``SS_SLEW`` is 15 A, an eighth of that of a 40 mV/us DVID ramp
       ("Windup guard").
     - ``test_windup_guard::test_soft_stop_does_not_keep_a_guard_left_by_regulate``,
       ``guard::test_soft_start_and_soft_stop_mark_nothing``
   * - DR-72
     - With the loop at e = 0, an upset that sets ``u_writer.guard_pos`` of
       the main is reported by the guard parity group, and the repair is a
       rollback, which leaves G and S as they are. The main keeps a positive
       sign that neither channel holds. In open loop with the eight-phase
       reset bank, ``RPR_GUARD.GUARD`` 64 and ``RPR_CFG.FINE`` 16, followed
       by 300 updates at e = 3, the main marked all 300 and the channels
       none, the pair was re-anchored onto the main on every update (case
       close), and the main duty ended 321 LSB below the upset-free run with
       no violation. The same upset in the lower channel's guard stayed for
       300 updates and was hidden by the re-anchors, which do not copy G and
       S either. "State check" expects a reported upset to be repaired from
       the shadow.
     - medium
     - Fixed in the specification ("Windup guard", "Re-anchor", "Bounds and
       vote"). The guard state is one 12-bit word. A rollback loads the
       bitwise majority of the main's and both channels' words into all
       three, and outside lock both channels load the main's word, sampled
       at edge 4, at every edge 8.
     - ``pid_state::test_guard_upsets_restored``,
       ``test_windup_guard::test_rollback_word_is_the_majority_and_loads_all_three``,
       and the channel words checked after every update in ``rpr``
   * - DR-73
     - G is held in two flip-flops, ``guard_neg`` and ``guard_pos``. One
       upset of the clear one while a sign is set leaves both high, and the
       specification gives no meaning to that code, so the outcome of that
       upset cannot be predicted from it.
     - low
     - Fixed in the specification ("Windup guard"). Each guard is held as an
       active flag and a sign flag, and a field that is not read loads 0,
       so every code of the word has a meaning.
     - ``test_windup_guard::test_every_word_has_a_meaning``,
       ``pid_state::test_guard_upsets_restored`` (every bit of every field)
   * - DR-74
     - The cut step of both channels brackets the main's (Ki * e) >>> 1 for
       every KI from -131072 to -130473, from -3000 to 2999 and from 130471
       to 131071 and every error code, including the words above 511 x 256
       whose upper word is held at 511. The unit test of the cut step draws
       KI only up to 511 x 256, so the held upper word is not tried.
     - low
     - Fixed in the model bench. The cut-step test draws every KI word,
       those with the upper word held at 511 included, with a carry of 0 and
       of 1.
     - ``test_windup_guard::test_cut_main_step_lies_between_the_channel_steps``
   * - DR-75
     - In the minimal build a load release from 100 A to 10 A during a
       downward DVID ramp leaves the positive sign guarded after the ramp,
       because the release holds the error on the negative side. The
       undershoot that follows once the integrator has worked off the
       release is then integrated at one eighth, and the output is still
       11.3 mV from 0.70 V 100 us after the release against 7 mV.
     - high
     - An unmatched error of more than 32 codes clears the guard, as a change
       of side does ("Windup guard"). A band of 16 codes also cleared the
       guard of a 40 mV/us upward ramp at its landing and raised the
       counter-swing to 10.99 mV against 10 mV.
     - ``phase_events_min::test_dvid_crossing_shed_during_release``,
       ``test_windup_guard::test_far_error_on_the_other_side_ends_a_ramp_guard``
   * - DR-76
     - The float bound started from I[m], D[m] and e[m] but left out the
       anti-windup input w[m + 1] = s[m]. With the eight-phase reset bank,
       IMIN 0, I = 1 duty LSB, D = 2000 and e[m-1] = -3, update m clamps I at
       0 with s[m] = 101, and update m + 1 (e = 0, no clamp) gives a duty of
       2929 against 2918.99 from the evaluation, 10 LSB apart, and the gap
       stays in the integrator.
     - medium
     - Fixed in the specification ("Main compensator"). The evaluation
       starts from s[m] as well and adds Kaw w[n] / 2^14, with w[m + 1] =
       s[m].
     - ``pid::test_float_after_saturation`` (duty 2929 against 2929.087)
   * - DR-77
     - The bound took the mark, the writer, the hold and f of the design, so a
       guard fault that marks one extra update would be evaluated with the
       same wrong mark and pass. Reading "the same difference equation" as
       the switched equation of the guard had not been recorded as a
       decision.
     - medium
     - Fixed in the specification ("Main compensator"). The mark, writer,
       hold and f come from the rules of the specification for the same
       inputs, never from the design, and the reading of the same
       difference equation as the one with the guard's step, an lfilter
       with Ki or Ki/8 per run of equal marks, is stated with its reason.
       That reading is not confirmed by the customer and is listed in the
       known issues.
     - ``pid::test_float_guard_ff_off``, ``pid::test_float_guard_ff_on``
       (marks from the model; no mutant that marks an extra update was run)
   * - DR-78
     - Every update of a ramp is cut, so the integrator cannot follow the
       steady duty through a long ramp. On a plant run from 0.40 V to
       1.20 V at 40 mV/us and 100 A the lag reaches 59 codes at the landing
       (26 without the guard), the band ends the ramp guard at once, 1%
       settling takes 35.3 us, and for 139 updates the error is above the
       36-code apply level of a fast upward ramp, so an enabled transient
       engine would start an all-on during the ramp. A 10 mV/us ramp of
       100 mV lands 300 duty LSB behind.
     - medium
     - Open. No fix in this change. The cut during the ramp was chosen on the
       DVID benches of the 100 mV table. With the ramp updates left unmarked
       and marking only after the landing, ``make test BENCH=dvid`` gave
       30.84 mV of overshoot on the 40 mV/us upward ramp against 30 mV
       (counter-swing 3.41 mV) and 8.33 mV and 5.38 mV on the downward one,
       so that variant misses the upward bound. A fix has to keep the
       100 mV table and bound the lag of a long ramp.
     - no test yet (a top-level DVID run from 0.40 V to 1.20 V and back at
       40 mV/us and 100 A with the engine enabled)
   * - DR-79
     - One code of dither at the zero crossing ended a ramp guard before the
       swing it covers. After an upward ramp the errors 3, 1, 0, -1, 0, -2,
       -5, -9 and -12 gave a match at -1, a clear at 0, and the full step
       from -2 on.
     - low
     - Fixed in the specification ("Windup guard"). A ramp guard that has
       seen its sign ends only when the error leaves that side for two
       updates in a row or by 2 codes or more.
     - ``test_windup_guard::test_one_code_of_dither_at_the_crossing_keeps_a_seen_guard``,
       ``guard::test_one_code_of_dither_keeps_a_seen_ramp_guard``
   * - DR-80
     - "Testbench nets" said that a deposit into a guard state word is read
       at the next edge 1, which does not hold for a channel word that a
       re-anchor replaces at edge 8 or for the main's word that a rollback
       replaces at edge 0.
     - low
     - Fixed in the specification ("Testbench nets"). The window of each
       word is given apart.
     - ``pid_state::test_guard_upsets_restored`` (deposits after edge 2 and
       after edge 10)
   * - DR-81
     - An upset of a channel's guard flop was repaired only by a close vote.
       With bank 2 (KI 17195) under a positive hand-back guard, clearing
       ``back_active`` of the lower channel after edge 8 of H and e = +25
       puts the lower integrator 22.7 duty LSB above the main at H + 1,
       outside FINE, so no re-anchor follows, and the gap grows to about 43
       at H + 2 with no report.
     - low
     - Fixed in the specification ("Windup guard", "Re-anchor"). Outside
       lock both channels load the main's word at edge 8 of every update,
       whatever the vote, so a channel word is restored on the update that
       reads it. The integrator offset that the one wrong mark leaves is not
       closed by this: in the model at bank 2 it stays 23 to 16 duty LSB for
       11 updates, each vote inside and not close, with no re-anchor and no
       report, because a re-anchor needs agreement within FINE. That part is
       open, with the other channel offsets that no re-anchor closes.
     - ``pid_state::test_guard_upsets_restored``,
       ``test_windup_guard::test_channel_words_take_the_main_word_at_every_update_outside_lock``
   * - DR-82
     - The architecture did not list ``pid_guard``, ``rpr_rollback_guard`` or
       ``cfg_dvid_slew`` among the nets of evr_rpr, and its evr_pid_writer
       text still said that the mark only selects the shift at edge 2.
     - low
     - Fixed in the architecture ("Unit interfaces" and the evr_pid
       blocks).
     - none, documents only
   * - DR-83
     - The 128-update timeout of a ramp guard applies only while
       ``ramp_seen`` is clear, and the seen state ends only after two
       non-matching updates in a row or a crossing of 2 codes, so it has no
       bound. After an upward ramp the errors -3, -2, -1, 0, -1, 0, -1, 0
       and so on hold the negative guard for as long as that dither lasts,
       and every -1 is marked. A held guard integrates negative errors at
       one eighth and 0 or +1 at the full step, so the mean error settles
       on the guarded side, which feeds the dither that holds the guard. A
       later load release below the transient level is then integrated at
       one eighth with no end. The reviewed plant run settled at 0 and did
       not show this dither.
     - low
     - Open. No fix in this change.
     - no test yet
   * - DR-84
     - Outside lock both channels load the main's guard word at edge 8 of
       every update, whatever the vote, so a word that the main forms from a
       wrong input is copied into both channels before a rollback can outvote
       it. With e = +3 steady after an upward ramp (negative ramp guard,
       seen clear), bit 8 of ``u_adc_if.err_s0_q`` inverted between edge 0
       and edge 1 of update n makes the main see -253, which matches and
       sets seen, while both channels count wait + 1. The vote is a
       violation, and edge 8 still copies the main's word. At n + 1 the
       error of +3 is a crossing in all three words and clears the guard,
       so the rollback of the third violation takes the majority of three
       cleared words and the later overshoot takes the full step. Parity
       does not see the upset, because the word was written consistently
       from the wrong e.
     - low
     - Open. No fix in this change.
     - no test yet
   * - DR-86
     - The majority error ev of the re-anchor and recompute was one value
       that fed the proportional terms of both channels' anchored s_x and
       R_x and the anchored ep. With the eight-phase reset bank at e = 0,
       bit 8 of ev inverted between edge 2 and edge 6 of a close update
       loaded ep = -256 into both channels, so de = +256 on the next update
       put both D words near 91000 and both commands at UMAX while the main
       stayed near 4096. Three violations passed mid = 26000 and the
       rollback took the main to the corrupted midpoint. A rough closed loop
       on the plant took Vout 369 mV high.
     - high
     - Fixed. Each channel forms its own ev_x and takes from it every term
       of its own anchored values and recompute value, the other channel's
       words included, so one upset of a majority reaches one channel only.
       The anchored ep and ``rpr_rollback_err`` come from majorities of
       their own ("Shadow inputs", "Integrator writers", "Re-anchor").
     - ``shadow_recovery::test_majority_error_upset`` (bit 8 of each
       channel's ev_x after edge 2 of a close update at errors of 2 and -2
       codes: at most one rejection and no violation; no run on an
       announcing update or against an upset-free twin)
   * - DR-87
     - The copy check left out the windup guard flag copies of each channel.
       At e = -256 with the command held below UMIN, ``handback_s0`` of the
       lower channel set between edge 0 and edge 1 marks that channel alone,
       which leaves I_lo 90 to 235 duty LSB above the main over the banks,
       past GUARD, so the vote is a violation, against "never a violation".
     - medium
     - Fixed. The copy check compares the two channels' marks at edge 2,
       which stand for the guard flag copies and the guard state of each
       channel, because in a fault-free run both mark exactly the main's
       updates.
     - ``shadow_recovery::test_guard_flag_upset`` (``handback_s0`` of
       each channel at the error rail with the command held: one rejection
       and no violation), listed as failing until DR-89 is closed
   * - DR-88
     - The majority closed DR-62 for the capture only. The engine's stored
       codes e[n-1] and e[n-2], its armed and ramp flags, its blanking count
       and its override state stayed single registers. At e = 0 and the
       reset slope levels of 24, bit 8 of e[n-2] inverted at any time in the
       16 clocks before edge 1 starts an all-on by slope, and bits 5 to 7
       start an all-off.
     - medium
     - Fixed. The stored codes and flags, the override state, its clock
       count and the blanking count are held in two triplicated registers
       ("Detection"). The current samples and the preset pipeline stay
       single, and an upset there moves one preset (listed in the known
       issues).
     - ``shadow_recovery::test_engine_state_upset`` (bits 5 to 8 of each
       stored code and the flags and state in one copy, at e = 0: no
       override)
   * - DR-89
     - The re-anchor after a copy-check rejection did not load the channel's
       windup guard state, which the upset capture had already moved at
       edge 1. With a hand-back guard set, bit 8 of ``u_lower.err_s0``
       cleared the lower channel's guard, so every second later vote was a
       stale rejection while the main's guard held.
     - low
     - Fixed with the guard state that both channels copy from the main at
       every edge 8 outside lock ("Windup guard"). Before that copy the
       check of the marks rejected every update whose marks differed.
     - ``shadow_recovery::test_guard_flag_upset`` (hand-back flag copy of
       each channel at e = -256 and +255: one rejection)
   * - DR-90
     - The table of "Shadow inputs" still gave edge 3 (P'_x) as a read of
       ``err_s0``, which the copy check at edge 1 would not cover.
     - low
     - Fixed in the specification. ``err_s0`` is read at edge 1 only.
     - the specification only
   * - DR-91
     - The stale rule rested on a fault-free main being close on every vote,
       which does not hold for coefficient words above 130816, where the
       upper shadow word is held at 511. At KD = 131071 and an error rising
       5 codes per update, the main's D is about 20 duty LSB above D_up, and
       every second vote is a stale rejection with ``WARN.REJECT``.
     - low
     - Stated. "Bounds and vote" gives the range in which the shadow is
       close by design and the stale rejections outside it, which pass m
       and never reach ``FAULT.RPR``. Such banks are not refused.
     - ``rpr::test_dr91_stale_rejections_outside_range`` and
       ``model::test_stale_rejections_outside_the_coefficient_range``
   * - DR-92
     - The engine needs both channel captures, but nothing said what it reads
       with the engine and without the shadow, which is not a shipped build.
     - low
     - Fixed. It reads ``adc_err_s0`` alone ("Detection").
     - lint of that parameter set, run by hand (not a make target)
   * - DR-93
     - One upset of a shadow channel's error capture between edge 0 and
       edge 1 that moved the channel onto its output clamp short of
       inverting the pair left the main outside the bounds, so the vote was
       a violation, and after two earlier rollbacks it entered lock. Other
       captures gave two rejections, because the re-anchor formed the other
       channel's saturation error and both recompute values from the upset
       channel's P, or passed with no count. A cleared run copy of one
       channel entered lock the same way.
     - high
     - Fixed. The two channels' copies of the error code, the Vin code, the
       run and hold flags and the guard mark are compared where they are
       read, and a difference rejects the pair, whatever its bounds. The
       re-anchor takes its proportional terms from the majority error
       (DR-86), so one upset of a channel copy gives one rejection and never
       a violation outside lock.
     - ``shadow_recovery::test_capture_upset_after_rollbacks`` (sign and
       top magnitude bits of each channel's capture at four error
       conditions), ``shadow_recovery::test_copy_upset_after_rollbacks``
   * - DR-94
     - A channel integrator moved toward the main by 40 duty LSB by an
       upset left the main inside its bounds but outside the fine band, so
       no vote re-anchored or counted anything for about 27 updates, until
       the outward rounding had widened the pair back over the main.
     - medium
     - Fixed. A second vote in a row that is inside but not close, with no
       repair and no exit rollback, is a stale rejection that re-anchors
       both channels from the main ("Bounds and vote").
     - ``shadow_recovery::test_channel_moved_toward_main_is_reanchored``
       (40 and 60 duty LSB, upper and lower channel)
   * - DR-96
     - The integral step of the corrected error, (((Ki·e) << 8) - Ki·y) >>> 6
       (>>> 9 when marked), drops its low bits toward minus infinity on every
       update, while (Ki·e) << 2 was exact. With e at 0, DITHER set and y
       running through the offset words, the integrator loses 0.400 of
       2^-16 duty LSB per update on average at banks 1 to 7 (bank 0, KI
       8192, is exact), so the duty is 2 LSB from a float64 evaluation after
       about 15.7 ms of unsaturated regulation, and the requirement of 2 LSB
       out of saturation is not met.
     - medium
     - The step carries its dropped bits in two parts, the guard's carry h
       (bit 8 of the remainder, 2^-17 duty LSB) and kc (bits 7 to 0, in
       units of 2^-25 duty LSB). Both are added to the next step, marked or
       not, so the sum of the steps stays within 2^-16 duty LSB of the exact
       sum, less 2^-17 for each written base or held update that drops h. kc
       is its own parity group, 0 after a start-value update and held on a
       held update ("Main compensator"). The channels round outward and are
       unchanged.
     - no test yet: the float check of the main over 20 ms of steady
       regulation with DITHER and CANCEL set, at banks 2 and 7
   * - DR-97
     - An upset of a channel's capture of the correction word (or of its
       previous correction) that moves the channel toward the main by more
       than GUARD without inverting the pair gives a violation, which the
       outcome table left out. Bank 7, e = 0, y[n-1] = 0, y[n] = 102: bit 6
       of ``u_lower.corr_s0`` inverted between edge 0 and edge 1 gives y =
       38, the lower command rises by 99 duty LSB, L is m + 31 and U about
       m + 68, so mid (about m + 50) is passed for one update. The band is
       bit 6 of y at banks 0 and 5 to 7 and bit 5 at banks 1 to 4 on a
       steady pair.
     - medium
     - The outcome table under "Upsets" of "Error correction" now gives the
       violation: one violation with mid passed, and the pair closes on the
       next update, so no rollback follows. A violation is a detection.
     - no test yet: every bit of both channels' ``corr_s0`` and
       ``corr_prev`` at e = 0 with y of +-102 and +-205, at banks 2 and 7,
       against an upset-free twin
   * - DR-98
     - At an error rail the converter clips the code, so it does not carry
       the dither offset, but y still subtracted o(a) and c. With the code
       held at -256 or +255, x jitters by up to 0.8 LSB from the dither and
       up to 1 LSB from c, D takes kicks of Kd/64 x 1.6 LSB per update from
       dy alone (574 duty LSB at bank 7 to 1476 at bank 2), and leaves the
       rail with a random residue of about 205 (bank 7) to 527 (bank 2) duty
       LSB rms, where the design without correction holds 0. This is the
       corner case of codes at the window rail while the integrator is
       clamped.
     - low
     - The main and each channel capture y as 0 when the code at the pins
       is at a rail ("Correction word"), with the rail test beside the
       capture, so the latency is unchanged.
     - no test yet: the rail corner case at every bank with DITHER and
       CANCEL set, D and the command against the model through the release
       from the rail
   * - DR-99
     - The integral step and the rollback words are also changed by the
       carry of the windup guard's cut step, and the shadow recompute by a
       majority error for P'_x. The specification of the correction did
       not state them together: P'_x took each channel's own y, so with the
       majority error in place an upset of the lower channel's ``corr_s0``
       on an announcing update still reached R_up through P'_lo.
     - low
     - Open until the correction is built. In the text held back with it,
       k[n] is stated once with both carries ("Main compensator"). The
       guard's carry h keeps bit 8 of the remainder by its own rules, and kc
       the bits below it (DR-96). P'_x takes y through yv, the bitwise
       majority of the three captures of y at edge 3, formed without a
       register ("Integrator writers" of the shadow). The rollback carries
       every word of both, ``rpr_rollback_corr`` and ``rpr_rollback_guard``
       ("Integrator writers", "Bounds and vote"). A majority error for P'_x
       and the anchored P is not part of this specification, so P'_x takes
       e[n] and yv.
     - no test yet: the tests of the guard, the rollback and the re-anchor
       on the model of the combined specification
   * - DR-100
     - The period-end estimate took the applied ``PWM_PERIOD`` of one clock
       earlier while the counter took the applied value of the wrap clock.
       With four phases, P 64 committed to 32 in the clock before the wrap,
       MIN_ON/MIN_OFF 1/31 and a channel at offset 48 pulsing at DMAX, the
       last high clock came one clock short of MIN_OFF before the next start.
     - low
     - The counter takes its P at the wrap from the same registered
       ``PWM_PERIOD`` that the estimate uses ("PWM timing").
     - ``model::test_counter_takes_the_registered_period_at_its_wrap``;
       ``pwm_ends::test_wrap_to_larger_period``
   * - DR-101
     - The clock in which the counter takes a committed P was not stated, so
       a commit landing at count P - 1 could be modelled either way.
     - low
     - "PWM timing" states that at the edge that ends count P - 1 the counter
       loads 0 and takes the P of that clock, the registered field.
     - ``model::test_counter_takes_the_registered_period_at_its_wrap``, and
       the ``dpwm`` benches against the model every clock
   * - DR-102
     - Whether the limit of a running pulse is decided once or every clock
       was open. Fixed at the rise, a shrink of P from 416 to 64 committed
       mid-pulse would hold a pulse across four period starts.
     - medium
     - The last-high decision of every clock uses the period end of that
       clock, and L of the on-time rule is the length to that end.
     - the ``dpwm`` benches against the model every clock; no directed test
       of a shrink committed mid-pulse yet
   * - DR-103
     - A commit that raises MIN_ON while a pulse of a period shortened by an
       offset move runs (two phases to one, P 416, a 208-clock period,
       PWM_MIN 250/150) holds the pulse to the new MIN_ON, across the next
       period start.
     - medium
     - Open. No rule says which MIN_ON a running pulse keeps. Proposed: a
       pulse keeps the MIN_ON of its rising clock.
     - no test yet
   * - DR-104
     - "These fields" took in P, and the floor at 32 was stated twice.
     - low
     - The registered field is named once as the P of a clock, and the floor
       is given in "PWM" only.
     - wording only
   * - DR-105
     - ``ROLLBACKS`` was stated as counting a rollback with
       ``WARN.ROLLBACK`` but not the rollback of a lock exit, while a
       state-error repair that joins a lock exit raises ``WARN.ROLLBACK``.
     - medium
     - The counter table names its source, ``rpr_rollback_evt``, and says a
       lock exit counts only when a repair joins it. The register map reads
       "rollbacks that raised ``WARN.ROLLBACK``".
     - no test yet: a lock exit with and without a joined repair
   * - DR-106
     - A kept channel whose ``pwm_en_o`` is low at a drop gets the stretch
       term S although its period is not stretched, so its raised word can
       fall below D (drop 8 to 7 at 20 A, d = -22 gives R = -15).
     - medium
     - Open. The formula applies to such a channel as written, and the
       purpose of S is stated for channels with ``pwm_en_o`` high only.
       Proposed: take o_old as o_new for such a channel, so S is 0.
     - no test yet
   * - DR-107
     - The clock of ``OT.WARN`` that a temperature sample is compared with,
       and whether the first sample after reset can warn, were open.
     - low
     - ``OT.WARN`` as it stands in the clock after the capture, and the
       first sample counts as following one that was not above.
     - no test yet
   * - DR-108
     - A cause raised at the edge at which ``ADC_CAUSE`` clears could be
       lost, leaving ``FAULT.ADC`` set with no cause.
     - low
     - A cause that enters at the clearing edge is kept.
     - no test yet
   * - DR-109
     - ``UVLO.OFF`` above ``UVLO.ON`` is not allowed but not refused, and the
       outcome with Vin between them was not given.
     - low
     - The outcome is stated: the UVLO state changes after every
       ``UVLO.COUNT`` samples.
     - no test yet
   * - DR-110
     - "Hiccup" started the OVP discharge at every OVP trip, while
       "Detection timing" keeps it from starting when another shutdown fault
       latches at the same edge.
     - low
     - "Hiccup" refers to the same exception.
     - no test yet
   * - DR-111
     - The phase currents at the rated load in "Cycle-by-cycle limits and
       diode emulation" are measured figures, not a rule.
     - low
     - None. The figures give the margin to ``OCP_PHASE.CBC`` that a reader
       of the limit needs, and the falling-ramp overshoot past it is in the
       known-issues list of the README.
     - no test yet: the peak phase current of the falling 300 to 5 A ramp
       against ``OCP_PHASE.CBC``
   * - DR-112
     - A kill or a phase fault that latches, or an ``INSTALLED`` bit that
       clears, at the edge at which a channel rises lets ``pwm_o`` rise for
       one clock on a phase that is faulted from that edge.
     - medium
     - "PWM timing" states that such a stop keeps ``pwm_o`` low at that
       edge for every kind of rise and that an enable that was low does not
       rise there. The channel gates its rise and its enable with the stops
       of the next edge.
     - ``pwm_ends::test_kill_at_rise_edge``,
       ``pwm_ends::test_phase_fault_at_rise_edge``,
       ``pwm_ends::test_installed_clear_at_rise_edge`` and
       ``pwm_ends::test_kill_at_first_rise_edge``, also on
       ``pwm_ends_min``. The waiting rise is covered by
       ``stop_edges::test_waiting_rise_kill``,
       ``test_waiting_rise_phase_fault`` and ``test_waiting_rise_installed``,
       also on ``stop_edges_min``, and the fired rise under all-on by
       ``stop_edges::test_fired_rise_kill``, ``test_fired_rise_phase_fault``,
       ``test_fired_rise_installed`` and ``test_fired_rise_shed_kill``.
   * - DR-113
     - "Only a fault kill and the removal of a faulted phase may end a pulse
       before MIN_ON" left out the clearing of ``INSTALLED``, which the
       override list and "Applied registers" let cut a pulse.
     - medium
     - The sentence names the clearing of ``INSTALLED``, and the minimum
       times are stated for pulses that no kill, fault or removal ends.
     - ``pwm_ends::test_killed_pulse_fine_code``
   * - DR-114
     - "A switch-off that arrives in a pulse's last high clock changes
       neither that pulse nor its fine code" contradicted fine code 0 for a
       kill at that edge.
     - low
     - The sentence excludes a kill.
     - ``pwm_ends::test_killed_pulse_fine_code``
   * - DR-115
     - The extra ``pwm_en_o`` clock after a killed pulse was explained by a
       delay-cell extension that fine code 0 no longer gives.
     - low
     - The clock is kept, as after every falling edge, and the reason is
       dropped.
     - ``dpwm::test_kill_enable_after_pulse``
   * - DR-116
     - A kill during all-on read as ending the fired pulse at MIN_ON.
     - low
     - "Transient overrides" states that a kill, a phase fault or a removal
       ends it at the next edge.
     - no test yet
   * - DR-117
     - The new rule let a period start at the stop's latch edge begin, while
       "a period start at which the channel is and stays inactive does not
       count" let an idle channel whose offset moves ahead start a second
       period in the same counter cycle.
     - medium
     - Such a start counts as one at which the channel becomes active, so it
       is the channel's one period start in that counter cycle and steps the
       dither accumulator.
     - ``dpwm::test_stop_at_rise_edges``, also on ``dpwm_2ph``
   * - DR-118
     - "Transient overrides" still let a fired channel rise, and its
       ``pwm_en_o`` rise, at the edge at which a stop latches.
     - medium
     - The fired rise and the fired enable name that edge as an exception.
     - ``stop_edges::test_fired_rise_kill``, ``test_fired_rise_phase_fault``,
       ``test_fired_rise_installed`` and ``test_fired_rise_shed_kill``;
       ``dpwm::test_stop_at_rise_edges``
   * - DR-119
     - The rule did not say whether a channel stopped by a cleared
       ``INSTALLED`` bit may start again in the same period once the bit is
       set again.
     - medium
     - A kill, a phase fault or a cleared ``INSTALLED`` bit leaves the
       channel inactive for the rest of its period, even if the cause goes
       away sooner.
     - ``dpwm::test_stop_at_rise_edges`` (causes held for 1, 3 and 5 clocks)
   * - DR-120
     - ``fine_o`` at the edge of a rise that the stop suppresses was not
       stated.
     - low
     - ``fine_o`` does not change at that edge.
     - ``pwm_ends::test_kill_at_rise_edge`` and the other tests of DR-112;
       ``dpwm::test_stop_at_rise_edges``
   * - DR-121
     - After a kill that suppresses a first rise, the override list did not
       say whether an OVP discharge enables the low side of a phase whose
       ``pwm_en_o`` was low.
     - low
     - From the edge after the kill latches, ``pwm_en_o`` is high on the
       discharge phases also where it was low before.
     - ``dpwm::test_stop_at_rise_edges`` (idle and shed channels);
       ``pwm_ends::test_kill_at_rise_edge``
   * - DR-122
     - An idle channel whose period start makes it active without a pulse
       (duty word below MIN_ON x 128) raised ``pwm_en_o`` for one clock on a
       phase that a stop arriving at that edge faults, because the rule held
       the enable low only at an edge at which the channel would rise. The
       RTL already kept it low there, and the model did not.
     - medium
     - ``pwm_en_o`` does not rise at any edge at which a stop arrives, also
       at such a period start ("PWM timing").
     - ``dpwm::test_stop_at_a_start_without_a_pulse``, also on ``dpwm_2ph``,
       and ``model::test_stop_at_a_start_without_a_pulse``
   * - DR-123
     - During an OVP discharge it was open whether a phase that is faulted or
       not installed, and still in the mask, keeps its low side on, and which
       mask (presented, registered by evr_dpwm, or the channel's own place)
       ends its low side.
     - medium
     - "Protection and sequencing" states that the kill ranks first, so such
       a phase holds its low side on while ``phmgr_mask`` as presented holds
       it, and ``pwm_en_o`` follows the mask of the clock before each edge.
       The README lists the low side on a faulted phase among the known
       issues.
     - no test yet
   * - DR-124
     - "At every edge at which such a stop latches, also at a period start at
       which the channel would become active without a pulse" read as two
       conditions, so the enable would never rise at a start without a
       pulse.
     - medium
     - The sentence states one condition and gives the start without a pulse
       as an example of it.
     - ``dpwm::test_stop_at_a_start_without_a_pulse``, also on ``dpwm_2ph``,
       and ``model::test_stop_at_a_start_without_a_pulse``
   * - DR-125
     - A second stop latching while one was present, a start in a clock with
       a stop present, and a start counted at a stop's arrival while "a
       period start at which the channel is and stays inactive does not
       count" were not decided by the text.
     - low
     - A stop arrives only where no stop of the channel was present in the
       clock before, a start in a clock with a stop present makes no channel
       active, and the one-start rule names the start at a stop's arrival as
       its exception, at which the channel stays inactive.
     - ``dpwm::test_stop_at_rise_edges``, also on ``dpwm_2ph``
   * - DR-126
     - Wording: the stops were not tied to the channel, the dither clause
       read as if an inactive start did not step it, the fine code clause
       gave no reason, and "stopped" in "Transient overrides" names six
       causes where the stop rule means three.
     - low
     - "PWM timing" defines a stop of a channel, the dither clause reads
       "like every period start", ``fine_o`` holds because no pulse starts,
       and "Transient overrides" names the three causes. The older sentences
       that list the stops in their own words give the same outcome and were
       left as written.
     - wording only, no behaviour changed
   * - DR-127
     - The OVP discharge "starts at the latch", but a phase whose
       ``pwm_en_o`` falls at the latch edge turns its low side on only at
       the next edge.
     - low
     - "Protection and sequencing" states the one clock of tri-state at the
       discharge start.
     - no test yet
   * - DR-128
     - The specification did not give the clock at which ``pwm_en_o`` of a
       phase in the OVP discharge follows its current sample against the
       negative limit, and the tests checked the level two frames after a
       change, so an update one clock late passed every test.
     - medium
     - "Detection timing" states that the state is updated at the edge that
       judges each accepted current sample and that ``pwm_en_o`` follows it
       at the next edge, so a sample acts at the second edge after its
       capture.
     - ``units_prot::test_discharge_negative_limit_timing`` and
       ``units_prot::test_discharge_starts_with_negative_limit_state``
   * - DR-129
     - The first wording clashed with the clock of high ``pwm_en_o`` after a
       pulse that the kill ended, did not decide a sample judged at the
       latch edge, did not say which samples count, which ``OCP_NEG`` a
       sample is compared with, the state after reset or that of a phase
       outside the active mask.
     - medium
     - The text names accepted samples and repeats, the ``OCP_NEG`` applied
       in the clock after the capture, no phase tri-stated after reset, the
       state kept outside the mask, the edge after the latch as the first at
       which the state acts, and the kill's extra clock as taking
       precedence.
     - a state set before the latch by
       ``units_prot::test_discharge_starts_with_negative_limit_state``; no
       test yet of the kill's extra clock (``pwm_o`` never switches in that
       bench), a change of ``OCP_NEG``, a repeat or a phase outside the mask
   * - DR-130
     - The revised text gave the kill's precedence no object, left "the next
       sample" after a new ``OCP_NEG`` without a reference edge, chose the
       phases by the state it defines, and stated the second-edge rule also
       for samples whose second edge is at or before the latch.
     - low
     - The kill's extra clock is tied to the clock after ``pwm_o`` falls, a
       new ``OCP_NEG`` acts from the first sample captured at or after the
       edge 0 that applies it, the phases are those in the mask while the
       discharge runs, and a sample acts at the later of its second edge and
       the edge after the latch.
     - wording only, no behaviour changed
   * - DR-131
     - The first wording set every integral trim to 0 at a count change.
       Nothing holds the mean of the integral trims at 0 (the sum of the
       errors is about N times the half step whatever the trims are), and
       the hold lets it drift, for example to about -13 trim steps after a 7
       to 8 add at 230 A. Clearing then steps every duty by the command times
       that mean over 1024 (+1.3%, about 9.5 mV before the loop acts). With
       GAIN at IGAIN + 1 or more the mean climbs to the limit and the clear
       steps every trim by L.
     - high
     - The kept phases restart at the mean of their integral trims, so only
       their differences are cleared.
     - ``model::test_balance_count_change_restarts_every_integral_at_the_mean``,
       ``model::test_balance_drop_restarts_at_the_mean_of_kept_phases``,
       ``phases::test_phase_switch_slow_ramp``
   * - DR-132
     - A new set that keeps the count also moves phases to other offsets: a
       phase faults at count 7, the idle phase 7 replaces it in place, then
       ``MANAGE`` is cleared and the fixed rule presents the healthy mask in
       index order with count 7. Phases 3 to 7 change offset and no integral
       trim restarts. Rotation followed by a removal of an idle phase from
       ``PHASE_CFG.INSTALLED`` gives the same.
     - medium
     - None, because the restart is withdrawn (DR-138). A restart on a
       present would have needed a present strobe from the phase manager.
     - not applicable
   * - DR-133
     - The changed text said "count" without a signal. ``phmgr_bank`` also
       holds a count and changes at the announce, one update before any
       offset moves. A drop of the phase in the highest slot keeps the slots
       of the kept phases and changes only their offsets.
     - low
     - The text names ``phmgr_count`` and speaks of offsets.
     - wording only
   * - DR-134
     - The summary of the balance in the architecture said only that the
       integral trim is cleared for an inactive phase.
     - low
     - The architecture states the restart and where the mean is formed.
     - wording only
   * - DR-135
     - The zero of the integral trim was given as 0.6 kHz with GAIN 8 and
       2.6 kHz with GAIN 6, where the formula of the same paragraph gives
       2^-10 / 48 ns = 20.3 krad/s (3.2 kHz) and 0.8 kHz. The integral trims
       rebuild the slot bias after every restart at that rate.
     - low
     - The figures are 3.2 kHz and 0.8 kHz.
     - wording only
   * - DR-136
     - The revised text restarted every active phase at the mean over the
       active phases. At an add the added phase then took the mean, against
       "starts from 0 when it is added", and the kept phases lost
       sum / count of their sum: at a 6 to 7 add with six kept phases at
       q = -5000 the mean trim stepped by +2.57 trim steps.
     - medium
     - Only the kept phases (active at this edge 8 and at the one before)
       restart, at the mean of the kept phases with R[K] for K kept phases,
       and an added phase stays at 0 at that edge.
     - ``model::test_balance_count_change_restarts_every_integral_at_the_mean``
   * - DR-137
     - "keeps their mean" is exact only to one LSB of q_k, because R[n] is
       rounded up and the shift rounds down: six kept phases at q = -5120
       restart at -5121 and every trim moves from -20 to -21.
     - low
     - The text says the mean is kept to within one LSB of q_k, so the mean
       trim moves by less than one trim step while no kept trim is at -L or
       L.
     - ``model::test_balance_drop_restarts_at_the_mean_of_kept_phases``
       (rounding of a negative sum)
   * - DR-138
     - With the restart built, the 480 us ramp of ``phases_min`` took phase 0
       to 48.6 A against the 45 A cycle-by-cycle level. Phase 0 keeps offset
       0 at every count, so the integral trim that held the bias of its slot
       was restarted at the mean at every add and could not rebuild within
       the 20 us dwell. Over 24 starts of the 1.2 ms falling ramp the restart
       lowered the worst 2 to 1 drop only from 5.67 mV to 5.42 mV.
     - high
     - Open. The restart is withdrawn and the integral trims carry over a
       count change as before. The slot bias that they hold is the cause
       that the error correction of the specification ("Error correction")
       is meant to remove.
     - ``phases_min::test_phase_switch_ramp`` (passes without the restart)

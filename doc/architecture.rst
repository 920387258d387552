=========================
Estuary-VR architecture
=========================

Estuary-VR regulates one core rail through up to eight interleaved buck
phases. The error ADC is started every 16 clocks, and within ten clocks of
each sample the main compensator has produced a duty command, checked it
against a reduced-precision shadow, and loaded it into the PWM registers. The
main compensator also checks its own registers by parity, and in the default
build a state error restores its state from the shadow. The supervisory state
of the protection unit, the phase manager and the shadow voter is triplicated
and voted per bit. The configuration is
held as a shadow set for software and an active set in two copies with a
signature per set, which a scrubber compares continuously, and the loop reads
only applied registers that reload from agreeing copies once per update. The
applied words that the main compensator and the shadow both read are
triplicated and voted.

.. code-block:: text

                 +---------+   applied cfg   +----------------------------+
   APB  <------> | evr_regs|---------------->| all units                  |
                 +---------+                 +----------------------------+
                      ^ status                     |
   ADC pins --> evr_adc_if --e--> evr_pid --> evr_rpr --> evr_bal --> evr_dpwm --> pwm, en, fine
                 |  |  |   |         ^  rollback   ^                  ^ ^  ^
                 |  |  |   +-----> evr_tre --------+-- hold, preset   | |  | all-on, all-off
                 |  |  +--Itot--> evr_ref --> DAC                     | |  |
                 |  +--Vout, Vin, T, I --> evr_prot ------------------+ |  kill, low side
                 +--------------------------> evr_phmgr ----------------+  mask, offsets, bank
   events --> evr_tlm --> read data --> evr_regs

The shadow compensator (evr_rpr) and its voter sit between evr_pid and the
current-balance stage (evr_bal), the transient engine (evr_tre) beside
evr_pid, and telemetry (evr_tlm) beside evr_regs. The minimal build leaves
out evr_rpr and evr_tre.

Units
=====

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Main state
   * - evr_regs
     - APB3 slave, shadow and active configuration in two copies with a
       signature per set, commit check and commit, scrub, applied registers,
       status, interrupt
     - shadow set with a parity bit per word, copies A and B, signatures,
       applied and next registers (the shared words triplicated), scrub
       position, sticky status
   * - evr_adc_if
     - frame timer, conversion starts, capture, timeout, timed and tag match
       of current samples, cross-check, repetition and range checks, total
       current
     - latest samples, outstanding conversions with their charged flags,
       learnt current latency and its candidates, counters
   * - evr_ref
     - reference ramps, DVID slew, load line, DAC code
     - reference with 16 fraction bits
   * - evr_pid
     - main compensator, anti-windup, clamps, Vin feed-forward, integrator
       writers (start value, rollback, hand-back preset, continuity
       recompute), transient hold, parity state check
     - 36-bit integrator, derivative state, previous error, saturation error,
       pending rollback, parity bits
   * - evr_rpr
     - two reduced-precision shadow channels in interval arithmetic, bounds,
       bound and state check, vote, agreement and re-anchor, rollback,
       state-error repair, lock
     - channel integrators, derivative states, errors and recompute values,
       triplicated voter and repair state
   * - evr_phmgr
     - phase count from the filtered total current with hysteresis and
       dwell, announce on the bank select, slot offsets from the 1/N table,
       rotation after one PWM counter cycle, faulted-phase replacement,
       all-in
     - triplicated mask, count, staged set, offsets, timers, filter
   * - evr_tre
     - load-step detection from the error level and slope, all-on and
       all-off overrides, all-on ceiling on Itot, hand-back preset from the
       charge delivered
     - override state, timers, charge sum, blanking count
   * - evr_prot
     - run-state sequencer, fault detection and latches, OVP discharge,
       power good
     - triplicated state, latches, counters
   * - evr_bal
     - per-phase proportional and integral current-sharing trim,
       cycle-by-cycle limit and diode emulation flags
     - current filters, integral trims, trims
   * - evr_dpwm
     - period counter, eight trailing-edge channels with fine code and
       dither, minimum times, overrides, drop share from Itot, the Vin code
       and ``PWM_PERIOD.IND``, limited to DMAX
     - counter, offset bounds formed a clock ahead, per-channel duty,
       timing and accumulator, serial reciprocals of P and Vin
   * - evr_tlm
     - averages, peaks, energy, fault log, upset and event counters,
       telemetry read data
     - window sums, pre-accumulator, 48-bit energy, 16-entry log, counters
   * - evr_top
     - instances, reset synchronizers, build options
     - none of its own

Shared cells sit behind wrappers in their own files: ``evr_rst_sync`` for the
core reset, ``evr_sync2`` for the enable pin and for ``presetn``, and
``evr_tmr_reg``, which holds three copies (each its own ``evr_tmr_copy``
instance, so synthesis cannot merge them), votes them per bit, rewrites every
copy with the voted value each clock and flags a mismatch. The fault log sits
behind ``evr_ram16``, a 16-word wrapper with one write port and an
asynchronous read port that maps to flops. No SRAM macro is used. The
configuration is kept in flops because it is read at every update.

Unit interfaces
===============

The nets below connect the units inside ``evr_top``. Each is named after the
unit that drives it. Timing is given in edges of the update pipeline, and
``adc_upd`` is high in the clock before edge 0. A pulse is one clock wide.
Nets that already connected the units before phase management, the shadow,
the transient engine, telemetry and the scrubber keep their names.

Phase manager
-------------

.. list-table::
   :header-rows: 1

   * - Net
     - Width
     - To
     - Meaning
   * - ``phmgr_bank``
     - 4
     - evr_regs
     - bank select: the count that the next edge 0 applies. It changes at
       the edge 0 of an announce, one update before ``phmgr_count``, and
       equals ``phmgr_count`` otherwise
   * - ``phmgr_count``, ``phmgr_mask``, ``phmgr_offset``
     - 4, N, 9N
     - all
     - active count, mask and slot offsets, changing together at edge 0
   * - ``phmgr_no_phase``
     - 1
     - evr_prot
     - high while no healthy phase is left
   * - ``phmgr_dvid_up``
     - 1
     - evr_tre
     - the DVID flag U, loaded at each edge 0 with the up condition, which
       raises the apply level of the transient engine
   * - ``phmgr_tmr_err``
     - 1
     - evr_regs, evr_tlm
     - mismatch between the copies of a triplicated register

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Net
     - Width
     - To
     - Meaning
   * - ``cfg_*``
     - field
     - every unit
     - applied registers, one net per field of the global set, of the
       selected bank and of the shadow coefficients of that bank
       (``cfg_skp_lo``, ``cfg_skp_up`` and so on for KP, KI, KD, ALPHA,
       KAW), loaded at edge 0
   * - ``regs_recompute``
     - 1
     - evr_pid, evr_rpr
     - high from edge 2 of an update to its last clock when the next words
       load from the selected set at that edge 2 and that set differs from
       the set of the applied bank words, or a commit has landed since the
       next words last loaded from the copies
   * - ``cfg_next_kp``, ``cfg_next_imax``, ``cfg_next_imin``,
       ``cfg_next_skp_lo``, ``cfg_next_skp_up``
     - 18, 18, 18, 10, 10
     - evr_pid, evr_rpr
     - the values that the next edge 0 loads, registered, valid while
       ``regs_recompute`` is high
   * - ``regs_installed_next``
     - N
     - evr_dpwm
     - the ``PHASE_CFG.INSTALLED`` bits that the applied register holds
       after the next edge, taken from the D side of its voted copies
   * - ``regs_cfg_fault``
     - 1
     - evr_prot
     - pulse: the scrubber found copy A, copy B and the signature of a set
       all disagreeing
   * - ``regs_scrub_repair``
     - 1
     - evr_tlm
     - pulse: a copy or a signature rewritten by the scrubber
   * - ``regs_tlm_rd``, ``regs_tlm_clear``
     - 1, 1
     - evr_tlm
     - read of a telemetry address in its access phase; write of one to
       ``TLM_CTRL.CLEAR``
   * - ``tlm_rdata``
     - 32
     - evr_regs
     - telemetry read data for ``paddr``, decoded in the access phase

Compensator, shadow and vote
----------------------------

.. list-table::
   :header-rows: 1

   * - Net
     - Width
     - To
     - Meaning
   * - ``pid_duty_s6``, ``pid_vld_s6``
     - 16, 1
     - evr_rpr
     - main command after edge 6 and its strobe
   * - ``pid_state_err``
     - 1
     - evr_rpr, evr_regs
     - pulse with ``pid_vld_s6``: a parity group of evr_pid started to
       mismatch since the previous edge 6. It sets ``WARN.STATE`` and, in
       the default build, requests the state-error repair
   * - ``pid_integ``, ``pid_dstate``
     - 36, 34
     - evr_rpr, evr_tre
     - main integrator and derivative state, sampled by the shadow at edge 4
       for the state check, the agreement and a re-anchor. The shadow forms
       the anchored saturation error itself, so ``pid_saterr`` is an
       observation net only
   * - ``rpr_err_lo``, ``rpr_err_up``
     - 9, 9
     - evr_tre
     - the error code as each shadow channel captured it at edge 0, which
       the transient engine votes with ``adc_err_s0``
   * - ``adc_upd_s0``, ``prot_loop_run``, ``regs_commit``
     - 1 each
     - evr_rpr
     - the clock after edge 0, the loop run state, and the clock after an
       edge 0 at which a commit landed (lock exit)
   * - ``adc_err_code_i``, ``adc_vin_code_i``, ``adc_vin_vld``,
       ``adc_err_s0``
     - 9, 10, 1, 9
     - evr_rpr
     - converter codes at the pins, which each shadow channel captures
       itself, the Vin strobe of evr_adc_if one clock after its capture, and
       the main's captured error code for the majorities of the previous
       error
   * - ``rpr_duty_s7``, ``rpr_vld_s7``
     - 16, 1
     - evr_bal
     - voted command after edge 7 and its strobe. In the minimal build the
       main command goes to evr_bal one clock earlier
   * - ``pid_guard``
     - 12
     - evr_rpr
     - the main's windup guard state word, sampled by the shadow at edge 4
       for the channels' copy at edge 8 and read in the clock of a rollback
       request for the majority
   * - ``cfg_dvid_slew``
     - 18
     - evr_pid, evr_rpr
     - applied ``DVID_SLEW``, so that the guard sets a ramp flag only while
       the reference moves
   * - ``rpr_rollback``, ``rpr_rollback_integ``, ``rpr_rollback_dstate``,
       ``rpr_rollback_err``, ``rpr_rollback_guard``
     - 1, 36, 34, 9, 12
     - evr_pid
     - integrator, derivative state and previous error loaded from the shadow
       midpoint, and the majority of the three guard state words, requested
       at the vote or by a state-error repair before the next edge 0, which
       applies them in the main
   * - ``rpr_lock``
     - 1
     - evr_regs
     - lock: the applied bank registers take the derated set, announced like
       a bank change
   * - ``rpr_violation``, ``rpr_reject``, ``rpr_rollback_evt``,
       ``rpr_lock_evt``, ``rpr_stop``
     - 1 each
     - evr_regs, evr_prot, evr_tlm
     - pulses for the ``WARN`` bits, ``FAULT.RPR``, ``FAULT.RPR_STOP`` and
       the counters. ``rpr_lock_evt`` marks lock entry and persistent
       rejection alike, so ``LOCKS`` counts it only together with
       ``rpr_lock``
   * - ``rpr_tmr_err``
     - 1
     - evr_regs, evr_tlm
     - mismatch in the voter's triplicated state, rollback request, repair
       state or fault pulses

Transient engine
----------------

.. list-table::
   :header-rows: 1

   * - Net
     - Width
     - To
     - Meaning
   * - ``tre_allon``, ``tre_alloff``
     - 1, 1
     - evr_dpwm
     - all-on and all-off overrides
   * - ``tre_active``
     - 1
     - evr_pid, evr_rpr, evr_phmgr, evr_regs
     - an override is in progress: integrators hold, phase moves hold, a
       pending commit waits, ``STATUS.OVERRIDE``
   * - ``tre_apply``
     - 1
     - evr_phmgr
     - pulse: an apply event, every healthy phase is brought in
   * - ``tre_handback``, ``tre_preset``
     - 1, 36
     - evr_pid, evr_rpr
     - high with ``adc_upd`` before the hand-back update, with the main
       integrator preset
   * - ``tre_warn``
     - 1
     - evr_regs
     - pulse for ``WARN.TRANSIENT``

Protection and telemetry
------------------------

.. list-table::
   :header-rows: 1

   * - Net
     - Width
     - To
     - Meaning
   * - ``prot_kill_next``, ``prot_phase_fault_next``
     - 1, N
     - evr_dpwm
     - the kill and the ``PHASE_FAULT`` bits as they will be after the next
       edge, from the D side of the fault and phase-fault registers
   * - ``prot_fault_evt``, ``prot_phase_fault_evt``
     - 11, N
     - evr_tlm
     - pulses: the ``FAULT`` and ``PHASE_FAULT`` bits that latched in this
       clock, for the fault log
   * - ``prot_hiccup_count``
     - 4
     - evr_regs
     - ``HICCUP_COUNT``
   * - ``prot_warn``
     - 3
     - evr_regs
     - pulses for ``WARN.OT``, ``WARN.UVLO`` and ``WARN.HICCUP``

In the minimal build the nets of evr_rpr and evr_tre are tied low, and
``cfg_next_skp_*`` and the shadow coefficients are not generated.
``pid_state_err`` then only sets ``WARN.STATE``, and the main state is not
repaired.

Pipeline
========

The main path is one pipeline, counted in clock edges from edge 0, the edge
at which the error code is captured with its valid strobe. The applied
registers and the feed-forward factor load at the same edge, so every stage of
one update sees one configuration.

.. list-table::
   :header-rows: 1

   * - Edge
     - Work
     - Unit
   * - 0
     - capture error code; load applied registers and the reciprocal of Vin;
       step the reference
     - evr_adc_if, evr_regs, evr_pid, evr_ref
   * - 1
     - product pieces of Kp·e, Ki·e, Kd·e, Kd·e[n-1], Kaw·s, alpha·D;
       integrator room to its limits
     - evr_pid
   * - 2
     - integrator increment, derivative partial sums, clamp room;
       feed-forward factor; DAC code
     - evr_pid, evr_ref
   * - 3
     - integrator and derivative state written
     - evr_pid
   * - 4
     - P + I + D and P + I, each with its room to the output limits
     - evr_pid
   * - 5
     - output clamp, feed-forward product pieces, saturation error from the
       clamp of P + I
     - evr_pid
   * - 6
     - duty sum and clamp, main command, state-error pulse
     - evr_pid
   * - 7
     - shadow vote: voted command
     - evr_rpr
   * - 8
     - per-phase balance trim, shadow re-anchor
     - evr_bal, evr_rpr
   * - 9
     - PWM registers loaded
     - evr_dpwm

A stage holds at most one multiply of about 18 by 10 bits, or one
carry-propagate add of up to 38 bits with a small mux. A full 18 by 18
multiply in one stage missed the 3.0 ns clock at the slow corner in
synthesis, so the products are formed in pieces and summed a stage later.
The phase average of ``evr_bal`` multiplies the 21-bit current sum by the
17-bit reciprocal of the phase count in nine slices of at most two
reciprocal bits, loaded at edge 5 and summed at edge 6, because products of
eight and nine bits missed the clock by up to 61 ps. The recursive terms
(alpha·D and Kaw·s) depend only on state that the previous update has
written by its edge 5, so they are formed ahead of time. The
clamps compare the operands of the add they limit in parallel rather than its
result. The reciprocal of Vin comes from a 61-entry constant table with
linear interpolation, recomputed once per frame off the update path. No
divide operator is used. The slot offsets use a constant table of 1/N. The
step P x R[N] is formed for all eight counts from the period and the count
only selects one, because a lookup followed by a full multiply behind the
voter of the staged count did not fit one clock.

The shadow channels compute beside the main from edge 1 and have their
bounds ready at edge 6, so the vote costs one edge and the latency is nine
clocks in the default build, one inside the limit of ten. The minimal build
has no vote, so its balance trim is at edge 7 and its PWM load at edge 8.

Edge 0 follows the error valid strobe, and the latency of the error converter
may change by up to 7 clocks from one conversion to the next, so consecutive
edges 0 are 9 to 23 clocks apart and the spacing may change on every update.
The pipeline, the main compensator and the shadow keep every rule at every
spacing in that range, because the last work of an update that the next one
reads, the shadow re-anchor at edge 8, is complete before the next edge 0. The
drop share, the slope of the transient engine, the error cross-check and
telemetry time count frames of 16 clocks and are specified for updates 16
clocks apart.

Main compensator
================

evr_pid keeps the products of edge 1, the integrator and derivative paths and
the recursion state itself, and places the rest of the work in four blocks.

.. list-table::
   :header-rows: 1

   * - Block
     - Instance
     - Work
   * - ``evr_pid_ff``
     - ``u_ff``
     - Vin capture, and the reciprocal table, interpolation and feed-forward
       factor in an ``evr_ff_factor`` instance
   * - ``evr_pid_out``
     - ``u_out``
     - room from P to the output limits, P + I + D and P + I, output clamp,
       saturation error, duty product and clamp, main command
   * - ``evr_pid_writer``
     - ``u_writer``
     - integrator writers, the windup guard in an ``evr_wguard`` instance
       with the carry of the cut step, pending rollback, continuity
       recompute
   * - ``evr_pid_check``
     - ``u_check``
     - parity bits of the state check and the ``pid_state_err`` pulse

Each block forms the parity of its own share of every group from the values
it writes and from its registers, and evr_pid combines the shares, so a group
may span several blocks.

The anti-windup input is the clamp error of P + I alone, and the continuity
recompute at a bank switch or commit starts from the clamp of P + I less the
new P and keeps the derivative state out as well. A derivative kick that
drives u into the output clamp, as at the end of a fast DVID ramp or at a load
step, therefore neither winds the integrator against the error nor moves it at
a switch. v = P + I is formed at edge 4 beside u with its own room to UMAX
and UMIN, and its clamp serves the saturation error at edge 5 and the
recompute from edge 5 to edge 7.

The windup guard cuts the integral step to one eighth on the updates at which
the reference ramps in REGULATE and while the error keeps the sign that a
ramp or a hand-back left. Most of that error is charge on the output
capacitance that the phases work off once the reference stops or the
override ends, and an integrator that follows it at the full Ki swings the
output past the reference afterwards. The rule is one module,
``evr_wguard``, instanced as ``u_guard`` in ``u_writer`` and in the
``evr_rpr_step`` of each shadow channel. It keeps the sign of a ramp and the
sign of a hand-back apart in one 12-bit state word. The flags load at edge 0
beside the error capture, and the word and the mark of the update at edge 1
beside the Ki product. The mark selects the shift of the registered product
in front of the edge-2 add, and the writer adds the carried bit of the cut
step there as a carry-in, so the latency is unchanged. The lowest bit of
Ki x e is the AND of the operands' lowest bits, so the carry needs no
product. The flags, the word and the mark with the carry each have a parity
bit of their own in ``u_writer``. A rollback loads the majority of the
main's and both channels' words into all three at edge 0, and outside lock
both channels load the main's word at edge 8 of every update.

Every register of evr_pid and of its blocks, except the triplicated
stage strobes, belongs to a parity group whose even parity bit loads with the
group and is compared with it in every clock. A group is followed on its own
and reports only the clock in which it starts to mismatch, so a group that
stays wrong cannot hide a later upset in another, and one upset gives one
pulse on ``pid_state_err``, with the next ``pid_vld_s6``. Every writer loads the
parity of what it writes, so the check never fires in a fault-free run. The
parity trees sit after the logic that forms their registers, so no add or
multiply is added to a stage, and each edge-1 product register has a parity
bit of its own to keep its tree at most six levels deep. The duty product of
edge 5 is held in four pieces of 9 x 8 bits, which are checked by residues
modulo 3 instead, formed from the multiplier operands, because a parity tree
behind the duty multipliers was the deepest path of the design. The applied settings
are checked in evr_regs and are not covered. A testbench that deposits into
the covered registers defines ``EVR_PID_DEPOSITS``, which leaves out the
checker assertions that compare register contents with the values written.

Shadow and vote
===============

evr_rpr holds two compensators with 10-bit coefficients and 20-bit
integrators, the lower channel rounding toward minus infinity and the upper
toward plus infinity. Each product takes its coefficient word by the sign of
its own operand, and a subtracted term comes from the other channel, so the
main command lies between the two channel commands in a fault-free run. The
saturation error of a channel is formed from its own integrator and the other
channel's P, and its recompute value from the clamp of its own P + I less the
other channel's new P, both as in the main. Each channel captures the error
and Vin codes from the converter pins itself, on the strobes that evr_adc_if
accepts, keeps its own copy of the run and hold flags, and forms its own
feed-forward factor through its own instance of the reciprocal table
(``evr_rpr_ff``, which holds an ``evr_ff_factor`` as the main does). An upset in a code or flag that the main reads therefore
moves the main alone. A second copy of the error capture feeds the two SKD
products, so that the load of the code at edge 1 is split over two
registers. The unit is kept as its own hierarchy so that synthesis
cannot share these paths with the main. Each channel is an ``evr_rpr_chan``
instance that synthesis also keeps apart, because many registers of the two
channels load equal values, and merged they would move both bounds together
on one upset. The recompute value, the re-anchor values and the check of the
main state against the channel's pair sit in ``evr_rpr_anchor`` inside each
channel, and the edge-1 products of the integrator and derivative, their
edge-2 sums and the channel's windup guard sit in ``evr_rpr_step``. Each
channel runs the windup guard of the main (its own ``evr_wguard``) on its own
captures of the guard flags and its own error capture, and a marked update shifts the
channel's Ki product by 9 instead of 6, so both channels mark the updates that
the main marks and the cut main step stays inside the pair. The main's captured error code enters only the bitwise majorities
that give the previous error of a re-anchor and of a rollback and each
channel's own majority error, from which the channel forms every
proportional term of its recompute and re-anchor values, the other channel's
words included. The two channels' copies of the error code, the Vin code, the
run and hold flags and the guard mark are compared where they are read, and
a difference rejects the pair, so one upset copy is a rejection and never a
violation. The width limit takes the smaller of the two channel factors. The voter state (the violation
and rejection runs, the rollback count, the relock window and the lock flag)
is one ``evr_tmr_reg``, and the rollback request, the two fault pulses and
the repair state are three more. A rollback is a request that the main takes
as the base of its next accumulate, together with a derivative state and a
previous error that replace its own, and lock selects the derated set through
the bank select of evr_regs, so it reaches every compensator through the
normal recompute frame.

A re-anchor loads both channels at edge 8 from the main integrator and
derivative state sampled at edge 4, each with its own rounding, and replaces
the recompute value of each channel with one formed from the loaded state.
Apart from a rejected pair, which is re-anchored so that a channel upset does
not leave it rejected, the channels are re-anchored only when the main agrees
with the shadow. The main agrees when its command lies within the channel
commands widened by ``RPR_CFG.FINE`` and its integrator and derivative state
lie within the channel pairs widened by FINE. The state terms are compared at
edge 4 beside the state check against the pairs widened by GUARD, which
applies while a channel command is held. A fault-free main agrees on every
update, so every pair starts from the one re-anchored on the update before
and is one update wide. A second vote in a row that finds the main inside its
bounds but not in agreement is taken as a stale rejection and re-anchors both
channels, so a channel that an upset moved toward the main by less than
``RPR_GUARD.GUARD`` does not stay apart from it. A vote that requests a
rollback re-anchors no channel.

evr_rpr answers ``pid_state_err`` with the repair of a rollback. The vote of
the update takes a pulse that arrives up to its edge 7. After a vote that
leaves the request open (voter enabled and outside lock, pair not rejected,
no rollback requested), a later pulse sets ``rpr_rollback`` and the rollback
values at the edge that samples it, up to the clock before the next edge 0.
The repair raises ``WARN.ROLLBACK`` and steps ``ROLLBACKS`` but leaves the
four counts of the voter unchanged, so a repaired upset never leads to lock.
It joins the rollback of a third violation or a lock exit, waits for the next
vote after a rejected pair, and is dropped in lock, at lock entry, with
``RPR_CFG.EN`` clear, or when a request is already set. The repair outranks a
hand-back preset and a recompute at the edge 0 that takes it.

Phase management and the transient engine
==========================================

evr_phmgr decides at every edge 0 and stages a new set one update ahead. The
staged count drives the bank select, so evr_regs loads the new bank at the
edge 0 that presents the new mask and offsets, and the compensators
recompute their integrators in the frame between. A present is held back
while evr_regs puts the bank switch off for a set with differing copies, for
every staged set, so the count and the bank always land together, and a
faulted phase is tri-stated from the protection unit in the meantime. A
waiting set is withdrawn when one of its phases faults, and a set that was
not staged for a fault is also withdrawn when a phase of the presented set
faults, or when a transient override or an all-in request finds it differing
from the healthy set, so neither a fault nor the all-in rule waits for the
repair. Rotation and the replacement of a faulted phase work in place and
keep the count. A due rotation also waits until one PWM counter cycle has
passed since the last present or swap, so that every channel kept by a drop
has started its raised period before it can be swapped out. The offsets come
from a two-stage pipeline instead of a walk over the phases. The first stage
multiplies the period by the odd factors of the 1/count table, and the second
picks the step by the count and takes one multiply per slot.

At a drop from n to m phases evr_dpwm raises the next period of every kept
channel by the on-time that lifts its current by Itot (n - m) / (n m)
through the phase inductance ``PWM_PERIOD.IND`` at the present Vin, plus a
stretch term for a period that the offset change lengthens or shortens. The
reciprocals of the Vin code and of the period are divided out one bit per
clock, and the products are formed in slices a stage apart, so the share
stays off the critical paths. The raised word never takes a pulse past
``DUTY_LIMIT.DMAX`` or the period less MIN_OFF. A clock in which the count
rises cancels every pending raise, and a phase replaced for a fault before its
raised period loses its raise.

evr_tre compares each error sample with its apply and release levels and
with the two-sample slope at edge 1. The sample is the bitwise majority of
the main's capture and the two shadow channels' own captures, so one upset
capture cannot start an override, and the stored codes, the level and ramp
flags and the override state with its counts are held in triplicated
registers. A level that has started an override is
armed again only by a sample back inside its exit level, so an error that
stays out does not restart it after every blanking. While the phase
manager's DVID flag is set, and until the error has come back inside the
apply exit level after it clears, the apply level is raised by
``TRE_APPLY.LAG``, so the lag of a fast upward ramp does not start an
all-on. The raised level is one add on the applied field ahead of the
compare. An override drives the all-on or all-off
input of every PWM channel, holds the integrators and the phase manager's
moves, and makes a pending commit wait. The hand-back preset adds the gain
times the mean change of the total current over the event to the integrator
held at its start, with the mean taken through a constant table of 1/k.

An all-on also ends at edge 1 of an update whose total current exceeds the
ceiling ``OCP.LIMIT`` - (``OCP.LIMIT`` >>> 2), so an all-on that starts from a
high load cannot carry Itot into total OCP. At the reset levels the ceiling
(300 A) equals the rated load and lies below the total OCP level of 400 A.
Eight phases at the cycle-by-cycle level of 45 A also stay below that level,
and the phase OCP level of 55 A leaves room for the rise of a phase after its
cycle-by-cycle limit fires.

Current balance
===============

The balance trim of a phase is a proportional term plus an integral trim.
The integral trim accumulates the filtered difference between the phase
current and the mean, shifted by ``BAL.IGAIN`` (0 turns it off). It is held
while the sum of the two terms is at the trim limit in the direction of the
difference and is cleared for an inactive phase, so it removes what the
proportional trim leaves without winding up.

Telemetry
=========

evr_tlm runs its own short pipeline beside the main one, off ``adc_upd``. It
takes Vout and Itot at edge 1, forms the 12 by 12 bit power product at edge 2
(a negative current gives zero, so only the magnitude bits enter the
multiplier), adds it into the 39-bit window sum and the 24-bit
pre-accumulator at edge 3, and increments the 48-bit energy register with the
carry at edge 4. Each of these stages holds one multiply or one add. The
averages are the window sums shifted by k, so no divider is needed, and the
window length is latched at the first update of each window. Every stage
register holds the work of one update, and the window length travels with
the last update of a window to the power average, so updates in consecutive
clocks (an error conversion that answers late followed by one that answers
early) are summed correctly.

The fault log writes one entry per clock with a latch event into the slot
named by a 4-bit ring pointer. Its entries are not reset. A slot at or above
the entry count reads zero, which gives the reset value of the registers
without clearing the array. Each counter is its own ``evr_tlm_counter``
instance with a 32-bit saturating increment. The read data is a mux on
``paddr`` in the access phase, and a read of ``ENERGY_LO`` copies the high
half into a holding register for the following read of ``ENERGY_HI``.

Configuration path
==================

Software writes the shadow set and then ``COMMIT``. The commit lands at the
next edge 0, when copy A, copy B and the signature of every set load in one
clock. Each stored word sits in an ``evr_regs_word`` instance, which holds the
shadow word with an even parity bit over its defined bits and the two copies,
and each copy and each signature is its own ``evr_regs_copy`` instance kept by
synthesis as a separate hierarchy, so the copies cannot be merged.
``evr_regs_cfg`` holds the ten sets (the global set and banks 0 to 8, each
bank with the derived shadow-channel pairs of its coefficients), the applied
registers and the next-value registers. The reset words of the sets are a
constant table in ``evr_bank_resets.vh``, which ``dv/model/loop_tuning.py
--write-resets`` generates with its own KP, KI and KD for the bank of each
phase count and its own ALPHA for bank 0. ``evr_regs_sig`` keeps the stored
signatures and a signature of the shadow set, and ``evr_regs_scrub`` walks the
copies. ``evr_regs_decode`` decodes the APB address, judges each transfer and
drives the read multiplexer. ``evr_regs_status`` holds the live registers, the warning and
interrupt logic and the live read values, and ``evr_regs_fields`` splits the
applied and next words into the fields that the units read. ``evr_regs``
itself holds the triplicated commit flags and connects these blocks.

A commit is refused at the edge at which it would land when the shadow set
gives MIN_ON + MIN_OFF above the period (each as the PWM acts on it) or a
shadow word fails its parity check. A refused commit clears ``COMMIT.PENDING``
and the flag of a waiting write, changes no copy, signature or applied word,
pulses neither ``regs_commit`` nor ``regs_recompute``, and sets
``WARN.CFG_ERR`` at the next edge. The shadow set is then refreshed from copy
A, so software must write its changes again.

The signature of the shadow set is not computed by a walk after ``COMMIT``,
because a walk of 44 words for the global set does not fit between a late
``COMMIT`` and the next edge 0. The MISR is linear, so a shadow write instead
adds the change of its word, advanced by the number of words that follow it
in the set. The advance is a product with a power of the companion matrix,
formed from six constant stages selected by the bits of the shift. The three
low stages are applied in the clock after the write and the three high ones
in the next, because six in series do not fit one clock, and the shadow
signature takes the change at the second edge after the write. ``COMMIT``
takes at least two clocks after the last write and lands at a later edge, so
the signature is always ready at the landing, and the refresh of the shadow
set stays off until then.

At every edge 0 the applied global words load copy A where the copies agree.
The applied ``OV``, ``OCP``, ``OCP_PHASE``, ``ADC_CFG``, ``OV_END`` and
``PHASE_CFG`` words are ``evr_tmr_reg`` instances that hold only the defined
bits of their word, because a single upset in them could complete a check
within one update or leave an effect that outlasts it. ``FF``,
``DUTY_LIMIT``, ``INTEG_START`` and the bank IMAX, IMIN, UMAX and UMIN, in
the applied and in the next-value register, are voted the same way, because
the main compensator and both shadow channels read them, and an upset in a
single copy would move all three alike without a violation. The registers
that select the bank, the strobes of edges 1 and 2, the landed flag and
``regs_recompute`` are triplicated for the same reason. The coefficient words
go to the main only and the derived pairs to the channels only, so an upset
in them is judged by the voter.

The bank words take one more stage. The set is chosen at edge 1 from
``phmgr_bank`` and ``rpr_lock``. At edge 2 the next words load copy A of that
set only if copy A equals copy B in every word of it, the derived pairs
included, and otherwise keep the applied words and their set. A bank switch
to a set whose copies differ is therefore put off as a whole until the
scrubber has repaired the set, and the main words and the derived pairs
always come from one set. Edge 0 loads the next words. While a switch is
put off, the triplicated ``regs_bank_hold`` flag, loaded at edge 2, keeps
the phase manager from presenting its staged set, so an add or a drop waits
with its bank and both land on one update after the repair. The edge 2 that
first puts a switch to a set off also sends the scrubber to the first word
of that set, so the repair takes one set and three clocks (17 clocks, 12 in
the minimal build) instead of up to two passes, and the wait is at most two
updates over the whole update spacing. ``cfg_next_*`` are
these next words, so the compensators recompute their integrators from
exactly the values that the next edge 0 loads, and no 9:1 set multiplexer
sits in front of a multiplier.
While no software write awaits a commit, the shadow set is refreshed from copy
A where the copies agree, so an upset in it cannot be committed later.

The scrubber reads one word of each copy per clock through a 170:1
multiplexer, compacts the two copies in two MISRs, compares them with the
stored signature at the end of each set, and rewrites a whole copy or the
signature one clock after the comparison. A commit landing restarts the walk
at set 0 and a put-off bank switch at the selected set, and both drop the
words in flight, so no comparison mixes words read before and after a
rewrite.

Protection
==========

evr_prot counts consecutive out-of-limit samples for each fault and latches
the fault in triplicated registers, which in the minimal build leave out the
two shadow fault bits. A latched shutdown fault drives the kill
input of the PWM combinationally from the voted latches, so the PWM goes low
at the next edge. The PWM also reads the kill, the phase faults and the
installed bits that the next edge will latch, so a pulse that one of them
ends gets fine code 0 at the edge that starts its last high clock. UVP,
over-temperature and UVLO need at least two samples, so an upset in an
applied limit register, which lasts one update, cannot trip them. The applied words of OVP, total and phase OCP and the ADC checks are
voted in ``evr_regs_cfg``. During an OVP discharge the low sides stay on,
each phase is tri-stated while its current is below the negative limit, and
the discharge ends at ``OV_END``.

evr_adc_if matches a current sample by time before it matches by tag. It
keeps a learnt latency, and a sample that arrives while an outstanding start
has that age answers that start when the tag names its phase. Otherwise an
older start of the tag's phase answers it, or the sample is discarded and
its start is charged, which counts the mismatch once and keeps the start for
a later sample. A match to an older start only proposes a new latency, which
is taken when the next sample agrees, so one lost conversion followed by a
tag that names the lost phase cannot move it. Samples with no start at the
learnt age answer the oldest start of their tag and set the latency at once,
and the first sample after reset looks at the two oldest starts only. With a
converter of fixed latency each lost conversion and each wrong tag therefore
counts exactly one mismatch, also with one active phase. There a sample that
would pass over starts of its own phase answers the oldest of them and holds
its verdict for one sample. The catch-up codes after a late conversion come
one clock apart and are matched untimed, so the late conversion counts
nothing, while a next sample at the learnt age counts the passed starts as
lost. Besides the consecutive count, every phase keeps a count of its own
mismatches that only its own accepted samples clear, so a tag stuck on the
value of another phase still raises cause TAG. All outstanding starts are
compared in parallel in the clock of the valid strobe. The tag arrives late
in that clock, so every pick that depends on it (the oldest match, the oldest
uncharged match and the oldest match younger than the start at the learnt
latency, with the flags of the timed rule) is formed for each tag value from
registers, and the tag only selects one set. The learnt latency and both
candidates are held as the start time that has that age in the current clock,
which advances with the tick, so every start compares its own start time and
no age is formed in front of the rules. The picks are one-hot vectors over the
starts seen from the oldest. The read pointer and the count that follow each
pick, and the ring positions of the two starts that a sample can charge, are
formed beside the match rules, which then select one of them. The count of
lost starts and the per-phase counts are summed in the clock after the valid
strobe, beside the mismatch count.

Verification
============

One transaction-level model of the block, ``dv/model/``, is written from the
specification: ``evr_model.py`` holds the controller (registers, compensator,
reference, phase manager, transient engine, balance, ADC checks and
protection), ``pwm_model.py`` the PWM channels clock by clock with the drop
share, ``rpr_model.py`` the shadow, ``supervisor_model.py`` hiccup, the
configuration copies and evr_regs clock by clock, and ``tlm_model.py``
telemetry. Its own pytest bench (``model``) runs in ``make test``. The
cocotb benches of ``dv/top/`` drive ``evr_top`` through its pins, replay the
recorded stimulus into the model and compare every command, phase command,
register read and pin rule with it. They also read or deposit into the nets
of ``evr_top`` that the specification lists for the testbench.

Every unit runs at the top level. A unit has a testbench of its own only
where its arithmetic or its state space is too deep to reach through the
pins in reasonable time:

.. list-table::
   :header-rows: 1

   * - Bench
     - Unit
     - Reason
   * - ``pid``
     - evr_pid
     - the fixed-point compensator bit exact against the compensator of the
       model at the ports of evr_pid (``PidUnit``), over random coefficients
       and every integrator writer, and against the float64 ``lfilter`` form
       of the same difference equation, out of saturation within 2 LSB
   * - ``pid_upsets``
     - evr_pid
     - an upset in every register and parity bit of the state check, in
       random clocks, with exactly one state-error pulse each, and the bound
       checker turned off
   * - ``rpr``
     - evr_rpr
     - the interval arithmetic of both shadow channels, the vote, agreement,
       rollback, state-error repair, lock and re-anchor over random and
       corner operands, update spacings of 9 to 23 clocks and the held upset
       bound, which the loop at the top reaches only in a few states. The
       outputs are checked against ``ShadowModel`` of ``rpr_model.py``, and
       the main compensator's nets that the bench drives come from
       ``PidUnit``
   * - ``dpwm``, ``dpwm_2ph``
     - evr_dpwm
     - every channel edge, fine code, dither step and override against the
       channel model of ``pwm_model.py`` (``DpwmUnit``) at eight and at two
       phases
   * - ``regs``, ``regs_minimal``, ``regs_2ph``
     - evr_regs
     - every register, copy, signature and scrub step of the three
       parameter sets, with deposits into single copies, checked in every
       clock against ``RegisterBlock`` of ``supervisor_model.py``, which
       takes the signature, the scrub verdict, the minimum-time refusal and
       the derived shadow words from the same functions as the configuration
       image and the register file of the model

The other units are tested at the top level. Each bench below holds the cases
of a former unit bench that no other top-level bench made, against the model
or, where it names one, a rule of the specification computed in the test:

.. list-table::
   :header-rows: 1

   * - Bench
     - Unit
     - Cases
   * - ``units_adc``
     - evr_adc_if
     - start schedule and round-robin over installed masks, IOUT and IPHk
       reads at both signs and the rails, range and rail warnings, random
       lost conversions and wrong tags at eight and one phase
   * - ``units_ref``
     - evr_ref, evr_tmr_reg
     - soft start, DVID, soft stop, load line, both DAC clamps and zero
       slews, every REF, DAC and ``dac_code_o`` value; single-copy upsets
       in every triplicated register of the unit, also in the clock before
       a load
   * - ``units_prot``
     - evr_prot
     - detection counts with minimum and saturation, per-phase runs,
       signed limits, arming, UVLO hysteresis, the negative limit of the
       OVP discharge and the clock at which ``pwm_en_o`` follows it, upsets
       in every triplicated register
   * - ``units_phmgr``
     - evr_phmgr
     - hysteresis band and dwell, MANAGE changes, replacement and faults,
       random traffic, upsets in every triplicated register, two copies of
       the rotation timer that differ from the third and outvote it, the
       dwell count and the rotation timer held at 65535 after a deposit near
       the top
   * - ``units_bal``
     - evr_bal
     - trims under random currents, gains, limits and masks, the
       cycle-by-cycle and diode-emulation flags
   * - ``units_tre``
     - evr_tre
     - each detection condition at its threshold, timeout, exit, blanking,
       re-arm, ramp allowance, abort, random traces, a core reset during an
       override and during the wait for its hand-back, the hand-back preset
       after overrides of 4095 clocks (256 samples) at ``TRE_CFG.GAIN`` 255
       and 0 and after short overrides
   * - ``units_tlm``
     - evr_tlm
     - reads from reset, windows up to 2^12 updates and changes within a
       window, updates 9 clocks apart (the closest spacing), the energy
       carry into the high half and the wrap at 2^48 from deposits
   * - ``units_2ph``
     - evr_phmgr
     - the build with ``EVR_PHASES`` at 2: a shed to one phase, an add back
       to two, and a phase OCP on the active phase that the idle phase
       replaces, with every command and presented set against the model at
       two phases
   * - ``units_cover``
     - evr_rpr
     - re-anchors with crossed integrator limits, and a rejection run that
       saturates at 511 and raises ``FAULT.RPR`` once, two coverage points
       that no other bench reached

The other top-level benches are listed below. A bench with a ``_min`` twin
also runs on the minimal build.

.. list-table::
   :header-rows: 1

   * - Bench
     - Cases
   * - ``targets``, ``targets_min``
     - soft start, load step, latency and pulse rules against the targets
   * - ``top_regs``, ``top_regs_min``, ``top_config``, ``top_config_min``
     - registers, commits and configuration upsets through the bus
   * - ``top_resets``, ``top_resets_rand``, ``top_resets_min``,
       ``reset_traffic``, ``reset_traffic_min``
     - resets, also from a random register state and in mid-traffic
   * - ``top_prot``, ``top_prot_min``, ``top_hiccup``, ``top_hiccup_min``
     - ADC checks, protection and hiccup
   * - ``prot_random``, ``prot_random_min``
     - random protection traffic on fixed seeds, with every fault kind in
       latch or hiccup mode, retries, clears, enable toggles and a core reset
       in mid-sequence, against the model clock by clock, and the fault log
   * - ``top_random``, ``top_random_min``
     - the compensator, clamps, feed-forward, offsets, balance trim and
       commits in scripted and random traffic against the model
   * - ``top_tlm``, ``top_tlm_min``
     - averages, energy, fault log and counters
   * - ``phases``, ``phases_min``, ``phase_events``, ``phase_events_min``
     - the phase-switch target, rotation, phase OCP with management and DVID
       ramps across the drop levels
   * - ``phase_rotation``
     - a rotation that waits one PWM counter cycle after a present or swap
   * - ``phases_low``, ``phases_low_min``
     - offsets, periods, on-times and inductor currents of every move at the
       low counts, for study
   * - ``loop_corners``, ``loop_corners_min``
     - rail codes with the integrator clamped, rotation with a faulted
       phase, every count on a current ramp, saturation recovery
   * - ``banks``, ``banks_min``
     - a load step from one, two, four and eight fixed phases, each on the
       bank of its count
   * - ``transient``, ``transient_loop``
     - the transient engine on the plant against the load-step target and
       the model
   * - ``transient_upsets``
     - the sign bit and the top magnitude bit of the main's error capture
       inverted just after edge 0, at steady load and on the first update
       of a 0 to 150 A step, against the model and the load-step target
   * - ``dvid``, ``dvid_end``
     - the end of DVID ramps at 1 and 40 mV/us, up and down
   * - ``drop_share``
     - the stretch of a moved offset, the raise held to DMAX, a raise
       cancelled by an add and a rotation that waits for the raised period
   * - ``pwm_rules``
     - a shorter period past held offsets and commits refused for minimum
       times above the period
   * - ``sharing``, ``sharing_moves``
     - current sharing on a mismatched board after a load step, on the
       phase-switch ramp and at a level inside every count
   * - ``adc_warnings``
     - lost conversions and wrong tags with one and with several active
       phases; lost, late and wrongly tagged conversions, chosen and drawn
       on fixed seeds at two and eight phases and on the first sample after
       reset; conversions late by whole rounds at one, two and four phases,
       with every ``WARN.TAG`` pulse recovered from ``irq_o`` and every
       phase register read against the model; the tag of one phase stuck at
       another phase's value at two and eight phases, which must raise cause
       TAG within ``ADC_CFG.TAG_LIMIT`` rounds
   * - ``rpr_top``
     - the shadow on the plant with a load step and a commit, main upsets,
       a held integrator upset at the release of the clamp, latency and a
       converter of varying latency; a main integrator moved below IMIN by
       a two-bit upset that the parity check cannot see, re-anchored into
       both channels at IMIN, and in lock a pair inverted around the held
       command
   * - ``rpr_cfg``
     - upsets in one copy of the shared applied words, a bank switch to a
       set with a differing copy and a shadow upset while a write waits
   * - ``pid_state``
     - an upset in each covered register of evr_pid, reported and repaired
       against the model, and a fault-free run without a state error
   * - ``bank_hold``, ``bank_hold_min``
     - a phase add, a drop and a fault drop that wait with a put-off bank
       switch, and a faulted phase replaced during that wait
   * - ``upsets``, ``upsets_second``
     - the upset campaign against an upset-free twin
   * - ``shadow_inputs``
     - upsets in the captured error and Vin codes of the main and of each
       shadow channel, and the command move of a state-error repair, against
       an upset-free twin, with the latency of the same runs

``upsets``, ``upsets_second``, ``shadow_inputs``, ``phases_low``,
``phases_low_min`` and ``sharing_moves`` run for a long time and are left out
of ``make test``. The twin benches also copy every register from one twin to
the other, which the coverage build does not make visible.

Cases of the former unit benches that the earlier top-level benches already
made stay there: timeouts, lost conversions, tags, cross-check, repetition
and unsolicited strobes in ``top_prot``, hiccup in ``top_hiccup``, the
averages, energy, log and counters in ``top_tlm``, rotation and the count
ramp in ``loop_corners`` and ``phases``, the all-in events in
``phase_events``, and the load-step hand-back in ``transient_loop``.
Resets in mid-traffic are made by ``top_resets`` and ``reset_traffic``.

These cases of the former unit benches are made by no bench: the two-phase
parameter sets of evr_adc_if, evr_bal, evr_prot and evr_tlm, and of evr_phmgr
beyond the moves and the replacement of ``units_2ph``; update and command strobes and
settings changing in arbitrary clocks of evr_bal, which the pins cannot
produce; a current tag that names the next phase; the hand-back preset with the
sum of current differences at the end of its 22-bit range, and samples
dropped after the count has reached 256, which needs updates closer than 16
clocks for the whole override.

Coverage
--------

``make coverage`` runs the same benches under Verilator with line and branch
coverage. Benches with the same top, parameters and defines share one model,
and the top-level builds all define ``EVR_COPY_DEPOSITS``, which only turns
off the checker assertion that a deposit into a configuration copy fires, so
the default and the minimal build are one model each: 61 benches share 13
models (counted from the bench list of ``dv/benches.mk``). Each model is a make target of its own, so the models build side by
side before the runs that need them. Under ``make -j`` the C++ compile of a
model takes its jobs from the make job server, and without ``-j`` it runs
``COV_BUILD_JOBS`` (4) jobs of its own. ``make ci`` starts the formal proofs
and the coverage models first and every bench list in the order of the
benches' wall-clock limits, highest first, so that the longest runs do not
start last. The figures and the cover points are in the README. The generated
table of ``evr_tre_recip_rom.v`` is excluded, with its reason in
``dv/coverage/exclusions.txt``, because its line points count the override
lengths that the benches made.

Reset and clocking
==================

``rst_n`` resets the core asynchronously and is released through a two-flop
synchronizer. ``presetn`` is synchronized on both edges and only gates the bus
side of the APB slave, so its assertion cannot race a configuration write.
While the core is in reset the slave answers every transfer with an error.
The enable pin is synchronized by two flops before it is ANDed with the
software enable.

References
==========

The shadow compensator applies reduced-precision redundancy as described in
Low-Power Fault Tolerance for Spacecraft FPGA-Based Numerical Computing
(doctoral dissertation), Chapter II, section E, "Reduced Precision Redundancy
(RPR)", which also compares it with triple modular redundancy. The parallel
signature of the stored configuration follows Merging BIST and Configurable
Computing Technology to Improve Availability in Space Applications, section
4, "SEU Prevention Strategies", parts 3 and 4 on signature analysis with an
LFSR. Their FPGA circuits, sizes and radiation figures are not used.

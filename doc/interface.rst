=========================
Estuary-VR interface
=========================

Estuary-VR is a digital controller for one core rail fed by up to eight
interleaved buck phases. The error ADC is sampled once per frame of 16 clocks,
the main compensator turns each sample into a duty command within ten clocks,
and eight trailing-edge PWM channels with an external fine-delay cell drive the
smart power stages. This document specifies what is seen at the ports and
registers of ``evr_top``. It is the reference for the testbench and for
software.

The power stages, the delay cells, the reference DAC and all ADCs are outside
the block. They are described here only as far as their digital interfaces go.

Clock and resets
================

There is one clock, ``clk``, at 333.33 MHz (3.0 ns). The APB slave runs on it
too. Every output is driven from a flip-flop or from the per-bit majority of
three flip-flops that load together (``pgood_o``, ``dac_code_o`` and
``fault_n_o``), except ``pready``, ``pslverr`` and ``prdata``, which are
decoded in the access phase.

There are two asynchronous active-low resets.

.. list-table::
   :header-rows: 1

   * - Reset
     - Scope
     - Effect
   * - ``rst_n``
     - the whole controller
     - Asserted asynchronously, released on the second rising clock edge
       after deassertion. While asserted: every phase tri-stated
       (``pwm_o`` and ``pwm_en_o`` low), ``dac_code_o`` zero, ``pgood_o``
       low, ``irq_o`` low, ``fault_n_o`` high, all configuration at its reset
       value, run state OFF.
   * - ``presetn``
     - APB slave bus side only
     - Both edges pass through a two-flop synchronizer, so the bus side enters
       and leaves reset two clocks after ``presetn`` changes. While it is in
       reset the slave ignores ``psel``. Regulation, configuration and status
       are untouched.

While ``rst_n`` is asserted, and until its synchronizer releases the core, the
slave completes every transfer at once with ``pslverr`` high, ``prdata`` zero
and no side effect. A transfer whose access phase falls in the first clock
after the core is released is served normally. While the bus side is in reset
the slave drives ``pready`` high, ``pslverr`` low and ``prdata`` zero, and no
transfer has an effect. A transfer that is in its access phase in the clock in
which the synchronized ``presetn`` enters reset is dropped with no effect.
The first access phase after the synchronized ``presetn`` leaves reset is
served normally.

Only reset release of ``rst_n`` is synchronized, because the core must be
forced off at once. Both edges of ``presetn`` are synchronized, because its
assertion must not race a configuration write that the core clocks in.

Ports
=====

``EVR_PHASES`` (N) is the number of phases, 8 by default and 2 in the formal
harness. ``EVR_HAS_RPR`` and ``EVR_HAS_TRE`` are 1 in the default build and 0
in the minimal build, which leaves out the reduced-precision shadow and the
transient engine.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Reset
     - Meaning
   * - ``clk``
     - in
     - 1
     -
     - clock, 3.0 ns
   * - ``rst_n``
     - in
     - 1
     -
     - core reset, asynchronous, active low
   * - ``presetn``
     - in
     - 1
     -
     - APB reset, bus side only
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     -
     - APB3
   * - ``paddr``
     - in
     - 12
     -
     - byte address, word aligned
   * - ``pwdata``
     - in
     - 32
     -
     - APB write data
   * - ``prdata``
     - out
     - 32
     - 0
     - APB read data, valid in the access phase
   * - ``pready``
     - out
     - 1
     - 1
     - always high, no wait states
   * - ``pslverr``
     - out
     - 1
     - 0
     - transfer error, in the access phase
   * - ``en_pin_i``
     - in
     - 1
     -
     - asynchronous enable pin, synchronized and ANDed with ``CTRL.EN``
   * - ``adc_err_start_o``
     - out
     - 1
     - 0
     - error ADC conversion start
   * - ``adc_err_code_i``
     - in
     - 9
     -
     - signed error code, 1.25 mV per LSB, positive when the output is
       below the reference
   * - ``adc_err_valid_i``
     - in
     - 1
     -
     - error code valid
   * - ``adc_vout_start_o``
     - out
     - 1
     - 0
     - Vout ADC conversion start
   * - ``adc_vout_code_i``
     - in
     - 12
     -
     - unsigned, 0.5 mV per LSB
   * - ``adc_vout_valid_i``
     - in
     - 1
     -
     - Vout code valid
   * - ``adc_vin_start_o``
     - out
     - 1
     - 0
     - Vin ADC conversion start
   * - ``adc_vin_code_i``
     - in
     - 10
     -
     - unsigned, 20 mV per LSB
   * - ``adc_vin_valid_i``
     - in
     - 1
     -
     - Vin code valid
   * - ``adc_iph_start_o``
     - out
     - 1
     - 0
     - phase-current conversion start, at most one every two clocks
   * - ``adc_iph_sel_o``
     - out
     - 3
     - 0
     - phase to convert, valid with the start
   * - ``adc_iph_code_i``
     - in
     - 10
     -
     - signed, 0.125 A per LSB
   * - ``adc_iph_tag_i``
     - in
     - 3
     -
     - phase that was converted
   * - ``adc_iph_valid_i``
     - in
     - 1
     -
     - current code valid
   * - ``adc_temp_start_o``
     - out
     - 1
     - 0
     - temperature ADC conversion start
   * - ``adc_temp_code_i``
     - in
     - 10
     -
     - unsigned, 0.25 degC per LSB, code 0 at -40 degC
   * - ``adc_temp_valid_i``
     - in
     - 1
     -
     - temperature code valid
   * - ``dac_code_o``
     - out
     - 12
     - 0
     - reference DAC code, 0.5 mV per LSB
   * - ``pwm_o``
     - out
     - N
     - 0
     - PWM per phase, 1 turns the high side on, 0 the low side
   * - ``pwm_en_o``
     - out
     - N
     - 0
     - power-stage enable per phase, 0 is tri-state (both FETs off)
   * - ``fine_o``
     - out
     - 5N
     - 0
     - fine trailing-edge code per phase, phase k at bits [5k+4:5k]
   * - ``pgood_o``
     - out
     - 1
     - 0
     - power good
   * - ``irq_o``
     - out
     - 1
     - 0
     - interrupt, level, active high
   * - ``fault_n_o``
     - out
     - 1
     - 1
     - low while any bit of ``FAULT`` is set, changing at the edge at which
       ``FAULT`` changes

ADC interfaces
--------------

All ADC interfaces are synchronous to ``clk``. A start is a one-clock pulse.
The converter samples its input at the rising edge at which its start is high
and returns the code with a one-clock valid strobe L clocks later, where
1 <= L <= ``ADC_CFG.TIMEOUT``. The L of the error converter may change from
one conversion to the next by at most the change given under "Update
spacing". The block captures a code in the clock of its valid strobe. A valid
strobe with no conversion of that ADC outstanding is ignored.

The frame is 16 clocks. The frame counter runs freely from reset release,
and the first frame begins at the first clock edge after release. At frame
count 0 the block pulses the starts of the error, Vout, Vin and temperature
ADCs. The current ADC is pipelined and gets a start at every even
frame count (eight per frame), round-robin over the active phases in index
order, with ``adc_iph_sel_o`` naming the phase. No current start is issued
while no phase is active. After reset the first phase served is the lowest
active one. Current codes return in the order of their starts,
each with the tag of its phase. The L of the current converter may change by
any amount from one conversion to the next, within that order.

The converters are modelled in the testbench with these transfer functions,
each clamped to its code range and rounded to the nearest code:

.. list-table::
   :header-rows: 1

   * - ADC
     - Code
   * - error
     - (Vdac - Vout) / 1.25 mV, -256 to 255, with Vdac the DAC output at the
       sampling edge
   * - Vout
     - Vout / 0.5 mV, 0 to 4095
   * - Vin
     - Vin / 20 mV, 0 to 1023
   * - current
     - I / 0.125 A, -512 to 511, tag equal to ``adc_iph_sel_o`` at the start
   * - temperature
     - (T + 40 degC) / 0.25 degC, 0 to 1023

Reference DAC
-------------

``dac_code_o`` is the reference in 0.5 mV steps. The DAC output is taken as
settled in the clock after the code changes. The code changes at most once
per update, at edge 2 (see the update pipeline).

Power stages and delay cells
----------------------------

.. list-table::
   :header-rows: 1

   * - ``pwm_en_o[k]``
     - ``pwm_o[k]``
     - Stage k
   * - 0
     - x
     - tri-state: both FETs off, the inductor current flows through a body
       diode and decays to zero
   * - 1
     - 1
     - high side on, switch node at Vin
   * - 1
     - 0
     - low side on, switch node at 0 V

The delay cell of phase k stretches the falling edge of ``pwm_o[k]`` by
``fine_o[k]`` x 93.75 ps. The code used is the one that ``fine_o[k]`` holds in
the last clock in which ``pwm_o[k]`` is high. The rising edge is not delayed.
The on-time of a pulse is therefore the number of clocks for which ``pwm_o[k]``
is high, times 3.0 ns, plus the fine code times 93.75 ps.

Numeric formats
===============

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format
   * - error code e
     - 9
     - signed integer, 1.25 mV per LSB
   * - Vout code
     - 12
     - unsigned integer, 0.5 mV per LSB
   * - Vin code
     - 10
     - unsigned integer, 20 mV per LSB
   * - phase current
     - 10
     - signed integer, 0.125 A per LSB
   * - total current
     - 13
     - signed integer, 0.125 A per LSB
   * - temperature
     - 10
     - unsigned integer, 0.25 degC per LSB, 0 at -40 degC
   * - reference R
     - 28
     - unsigned, 12 integer bits of DAC code and 16 fraction bits
   * - slew step
     - 18
     - unsigned, DAC codes x 2^-16 per update (1 mV/us is 6291, 40 mV/us
       is 251658)
   * - load line
     - 9
     - unsigned, 1/1024 mOhm per LSB, 0 to 256
   * - duty word
     - 16
     - on-time in units of 3.0 ns / 128 = 23.4375 ps: bits [15:7] coarse
       (3.0 ns), [6:2] fine (93.75 ps), [1:0] dither
   * - Kp, Kd
     - 18
     - signed Q12.6, duty LSB per error LSB
   * - Ki, Kaw
     - 18
     - signed Q4.14
   * - alpha
     - 18
     - signed Q1.17, derivative filter pole
   * - integrator I
     - 36
     - signed Q20.16, duty LSB
   * - derivative state D
     - 34
     - signed Q18.16, duty LSB
   * - compensator sum u
     - 38
     - signed Q22.16, duty LSB at the nominal Vin
   * - IMAX, IMIN, INTEG_START
     - 18
     - signed integer, duty LSB
   * - UMAX, UMIN
     - 16
     - unsigned integer, duty LSB
   * - feed-forward factor f
     - 16
     - unsigned Q2.14, 1.0 is 16384
   * - shadow coefficients, shadow integrator
     - 10, 20
     - signed, same binary point as the main quantity less the dropped
       low bits (see Reduced-precision shadow)

The compensator works in duty LSBs at the nominal input voltage ``FF.VIN_NOM``.
The feed-forward factor scales that to the present Vin, and the result is the
duty word.

Update pipeline
===============

An update starts at edge 0, the rising clock edge at which the error code is
captured together with its valid strobe. Update n is the one started by the
nth error sample. Every frame-level event (commit, applied-register load, bank
switch, phase change, transient hand-back, rollback) is clocked at edge 0 of
an update, so each one is applied on exactly one update.

The stage strobes of the main compensator, from edge 1 to the command strobe
at edge 6, are held in one triplicated register. Every copy reloads on every
clock, so a copy that differs is repaired at the next edge, and its mismatch
is not reported.

.. list-table::
   :header-rows: 1

   * - Edge
     - Work
   * - 0
     - error code captured; applied registers, reciprocal of Vin and a
       landing commit loaded; reference stepped
   * - 1
     - product pieces of Kp·e, Ki·e, Kd·e, Kd·e[n-1], Kaw·s[n-1] and
       alpha·D[n-1]; shadow products; integrator room to its limits; rail
       and range flags
   * - 2
     - integrator increment, derivative partial sums, output-clamp room;
       feed-forward factor; DAC code loaded
   * - 3
     - integrator and derivative state written
   * - 4
     - u = P + I + D and its room to UMAX and UMIN; v = P + I and its room
       to UMAX and UMIN
   * - 5
     - output clamp, feed-forward product pieces, saturation error kept
   * - 6
     - duty sum and duty clamp: main command loaded; shadow bounds loaded
   * - 7
     - shadow vote: voted command loaded
   * - 8
     - per-phase balance trim
   * - 9
     - PWM registers loaded

The table is that of the default build. The minimal build has no vote, so
its balance trim is at edge 7 and its PWM load at edge 8. The balance stage
loads its trimmed command at the edge after the command strobe it receives,
which is ``rpr_vld_s7`` in the default build and ``pid_vld_s6`` in the
minimal build. The shadow's own stages are listed under "Reduced-precision
shadow".

The latency from the error valid strobe to the PWM register load is measured
at the top as the number of clock edges from the edge that samples
``adc_err_valid_i`` high to the edge that loads the PWM registers, which is
the edge before the internal strobe ``u_dpwm.dpwm_load_o`` is first seen high.
The limit is ten clocks. The default build takes nine and the minimal build
eight.

The testbench may read these internal nets of ``evr_top`` by name:
``adc_upd`` (high in the clock before edge 0), ``adc_err_s0``,
``pid_duty_s6`` and ``pid_vld_s6`` (the main command and its one-clock strobe
after edge 6), ``pid_state_err`` (see State check), ``cmd_duty`` and ``cmd_vld`` (the command into the PWM),
``dpwm_load``, ``prot_run``, ``pid_integ`` (the main integrator, read only;
the register that a deposit must reach is named under "Testbench nets" of the
shadow), the
transient nets ``tre_allon``, ``tre_alloff``, ``tre_active``,
``tre_handback`` and ``tre_preset`` (0 in the minimal build), and the
three copies ``u_copy0.q``, ``u_copy1.q``, ``u_copy2.q`` of every
``evr_tmr_reg`` instance.

Update spacing
--------------

Edge 0 follows the error valid strobe, so the spacing of two updates is 16
clocks plus the change of the error conversion latency between them. The
latency of the error converter may change from one conversion to the next by
up to 7 clocks in either direction, within 1 <= L <= ``ADC_CFG.TIMEOUT``, so
two consecutive edges 0 are between 9 and 23 clocks apart, and the spacing
may change on every update. The update pipeline from edge 0 to the PWM load,
the main compensator and the shadow hold every rule of this specification at
every spacing in that range. The last work of an update that the next one
reads is the shadow re-anchor at edge 8, so a rollback request, a recompute
value and the re-anchored channel state are all complete before the next
edge 0. Rules of other units that count frames of 16 clocks (the drop share,
the two-sample slope of the transient engine, the error cross-check and
telemetry time) are given for updates 16 clocks apart. A larger change of
latency is outside the specification.

Ordering on one update
----------------------

The integrator has several writers. On one update the first that applies
supplies the integrator, as set out under Integrator writers:

#. run state not SOFT_START, REGULATE or SOFT_STOP: the start value
#. shadow rollback requested during the previous frame
#. transient hand-back preset
#. bank-switch or commit recompute for continuity
#. the previous integrator with the normal accumulate

A transient override suppresses the accumulate of writers 2 to 5 but does not
change which of them applies.

The integrator, the shadow integrators, the phase manager's moves and a
pending commit all sample ``tre_active`` in the clock in which ``adc_upd`` is
high. An override that starts on update S is therefore seen by updates S + 1
to H - 1, where H is the hand-back update, and not by S or H. Update S
accumulates its own sample before the override starts.

A commit requested by software lands at edge 0 of the next update, or, while
a transient override is active, at edge 0 of the hand-back update. The
applied registers load at every edge 0 from the active set as it stood before
that edge, so a commit reaches the compensator, the shadow channels and the
protection exactly one update after it lands. A bank change announced by the
phase manager behaves the same way. A fault latches on the clock of its
detection, whatever the update phase, and outranks every update event.

Main compensator
================

The compensator is bit exact to the following equations. All shifts are
arithmetic and round toward minus infinity. ``sat_k`` saturates to the k-bit
signed range, and clamp(x, lo, hi) is min(max(x, lo), hi), which gives hi
when lo exceeds hi.

.. code-block:: text

   de[n] = e[n] - e[n-1]
   P[n]  = (Kp * e[n]) << 10
   D[n]  = sat34(((alpha * D[n-1]) >>> 17) + ((Kd * de[n]) << 10))
   k[n]  = (Ki * e[n]) << 2                  unmarked update
   k[n]  = ((Ki * e[n]) + c[n]) >>> 1        marked update
   h[n]  = ((Ki * e[n]) + c[n]) & 1,  or c[n] on an unmarked update
   I[n]  = clamp(B[n] + k[n] + ((Kaw * w[n]) << 2), IMIN << 16, IMAX << 16)
   u[n]  = P[n] + I[n] + D[n]
   uc[n] = clamp(u[n], UMIN << 16, UMAX << 16)
   v[n]  = P[n] + I[n]
   s[n]  = sat18((clamp(v[n], UMIN << 16, UMAX << 16) - v[n]) >>> 16)
   uf[n] = uc[n] >>> 14
   duty[n] = clamp((uf[n] * f) >> 16, DMIN, DMAX)

On an ordinary update the integrator base B[n] is I[n-1] and the anti-windup
input w[n] is s[n-1]. The integrator writers below replace both. The integral
step k[n] is cut to one eighth on an update that the windup guard marks (see
Windup guard). The shift of the cut step drops the lowest bit of
Ki * e[n] + c[n], and the carry h[n] keeps that bit for the next marked
update. c[n] is h[n-1] on an update that takes the accumulate writer and is
not held, and 0 on every other update, and h resets to 0. A held update
takes no Ki term, so Ki * e[n] counts as 0 in k[n] and in h[n] alike, and
h[n] is 0 after it. The
anti-windup input is the clamp error of P + I only. A derivative kick that
drives u into the output clamp, as at the end of a fast DVID ramp or at a load
step, therefore does not wind the integrator against the error, while an
integrator that runs into the clamp behind a held error is still pulled back.
Two fraction
bits of the clamped sum reach the feed-forward multiply, so the rounding error
of the duty stays below 2 LSB for every factor up to 4.0. e[n-1] is updated on
every update and resets to 0. If UMIN exceeds UMAX the output clamp gives
UMAX, and likewise for DMIN and DMAX and for the integrator limits.

Out of saturation the path from e to u is linear. Over a run of unmarked
updates its transfer function is
Kp + Ki/(1 - z^-1) + Kd(1 - z^-1)/(1 - alpha z^-1), and over a run of marked
updates Ki/8 takes the place of Ki. Whenever the compensator is out of
saturation, marked updates included, the duty stays within 2 LSB of a
float64 evaluation of the same difference equation, times f/16384.

The same difference equation is read as the one given above, with the
integral step that the windup guard sets on each update, because the guard
is part of the compensator's equation and not a saturation. The evaluation
starts from the state held after some update m (I[m], D[m], e[m] and s[m],
which are exact binary fractions and integers) and forms every later update
n without rounding, in duty LSB:

.. code-block:: text

   P[n] = Kp e[n] / 64
   k[n] = Ki e[n] / 2^14,  or Ki e[n] / 2^17 on a marked update
   D[n] = alpha D[n-1] / 2^17 + Kd (e[n] - e[n-1]) / 64
   I[n] = B[n] + k[n] + Kaw w[n] / 2^14
   duty = (P[n] + I[n] + D[n]) f / 16384

The mark, the writer, the hold and f are those that this specification gives
for the same inputs (the rules of Windup guard, Integrator writers, Transient
hold and Feed-forward), never values read from the design. w[n] is s[n-1] on
an accumulate update and 0 on a written base as above, so w[m + 1] = s[m]
can be nonzero and every later w is 0. A base written by a writer other than
the accumulate is taken as that writer gives it, and a held update takes
k[n] = 0, w[n] = 0 and D[n] = D[n-1]. Over a run of updates with the same
mark and no writer, hold or w other than the accumulate, this is an lfilter
of the transfer function above with Ki or Ki/8, its state carried into the
next run. The bound holds for every update n such that no clamp or
saturation acted on any update from m + 1 to n: the integrator clamp, the
saturation of D, the output clamp, a nonzero s[m + 1] to s[n] (the clamp of
P + I) and the duty clamp. The carry keeps the integrator within 2^-17 duty
LSB of the exact sum of its steps however many updates are marked, so the
marked updates add no rounding error that builds up.

Integrator writers
------------------

The writer of update n is chosen at its edge 0 from the inputs held in the
clock of ``adc_upd``. The first row that applies decides.

.. list-table::
   :header-rows: 1

   * - Writer
     - Applies when
     - Effect on update n
   * - start value
     - the run state is not SOFT_START, REGULATE or SOFT_STOP
     - I[n] = clamp(INTEG_START << 16, IMIN << 16, IMAX << 16), D[n] = 0,
       s[n] = 0, no accumulate
   * - shadow rollback
     - a rollback request is pending
     - B[n] = the requested integrator, w[n] = 0, and D[n-1], e[n-1] and
       the guard state replaced by the requested derivative state, error and
       guard state
   * - transient hand-back
     - ``tre_handback`` is high
     - B[n] = ``tre_preset``, w[n] = 0
   * - continuity recompute
     - ``regs_recompute`` is high
     - B[n] = R[n-1], w[n] = 0
   * - accumulate
     - none of the above
     - B[n] = I[n-1], w[n] = s[n-1]

A pulse on ``rpr_rollback`` records a rollback request together with the
values on ``rpr_rollback_integ``, ``rpr_rollback_dstate``,
``rpr_rollback_err`` and ``rpr_rollback_guard`` in the same clock. The
request is taken at the next edge 0, which includes the edge 0 right after a
pulse in the clock of ``adc_upd``, and a later pulse before that edge
replaces all four values. A request that loses to the start value is dropped
as a whole. ``rpr_rollback_integ`` and ``tre_preset`` are 36-bit signed
values in the integrator format, ``rpr_rollback_dstate`` is a 34-bit signed
value in the derivative-state format, ``rpr_rollback_err`` is an error code
and ``rpr_rollback_guard`` is a guard state word (see Windup guard). Every base
passes through the integrator clamp, so I[n] stays within the limits whatever
value a writer supplies. The saturation error s[n-1] belongs to a command that
was formed from another integrator, so it is not carried into a written base.

A rollback replaces the derivative state and the previous error together with
the integrator. The derivative state decays only by alpha per update, so an
upset in it, or in e[n-1], which the next de[n] carries into it, would keep the
command outside the shadow bounds for many updates after an integrator-only
rollback. The replaced D[n-1] and e[n-1] are used by update n as on any other
update, including the transient hold, which keeps the replaced D[n-1].

Windup guard
------------

The error during a DVID ramp, and the error left after a transient override,
come mostly from the charge of the output capacitance, which the phases work
off by themselves once the reference stops or the override ends. An
integrator that follows such an error at the full Ki winds away from the
steady duty, and the output then swings past the reference the other way.
The windup guard therefore marks the updates that carry such an error, and a
marked update takes one eighth of the usual integral step, as given by k[n]
above.

The guard acts only in REGULATE. Four flags are sampled in the clock of
``adc_upd`` and loaded at edge 0. ``ref_value`` is the reference before it
moves at that edge 0, and ``VID`` and ``DVID_SLEW`` are the applied values.

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
   * - regulate
     - the run state is REGULATE
   * - ramp up
     - the run state is REGULATE, ``DVID_SLEW`` is not 0 and ``ref_value``
       is below ``VID`` << 16
   * - ramp down
     - the run state is REGULATE, ``DVID_SLEW`` is not 0 and ``ref_value``
       is above ``VID`` << 16
   * - hand-back
     - ``tre_handback`` is high

A ramp flag is therefore set exactly on the updates at which the reference
moves (see Reference). A ``DVID_SLEW`` of 0 holds the reference where it
stands and sets neither flag, so a reference held away from ``VID`` marks no
update, and a guard left by an earlier ramp ends by the rules below.

The guard keeps the sign left by a ramp and the sign left by a hand-back
apart, so that each ends by its own rule. Its state is one 12-bit word,
which is also the value that the rollback and the re-anchor carry:

.. list-table::
   :header-rows: 1

   * - Bits
     - Register
     - Meaning
   * - [11]
     - ``ramp_active``
     - a ramp guard is held
   * - [10]
     - ``ramp_neg``
     - the ramp guard's sign is negative (after an upward ramp) when set,
       positive when clear
   * - [9]
     - ``ramp_seen``
     - an error of the ramp guard's sign has been seen since the ramp ended
   * - [8:2]
     - ``ramp_wait``
     - while ``ramp_seen`` is clear, updates since the ramp ended without an
       error of the guard's sign. While ``ramp_seen`` is set, 1 when the
       last update did not match and 0 when it did
   * - [1]
     - ``back_active``
     - a hand-back guard is held
   * - [0]
     - ``back_neg``
     - the hand-back guard's sign is negative when set, positive when clear

``ramp_neg``, ``ramp_seen`` and ``ramp_wait`` are read only while
``ramp_active`` is set, and ``back_neg`` only while ``back_active`` is set.
While ``ramp_seen`` is set, a ``ramp_wait`` other than 0 is read as 1. Every
write loads 0 into a field that is not read, so every code of the word has a
meaning, and a fault-free run never holds a nonzero field that is not read.
Reset clears the word.

At edge 1 of update n, with e = e[n], the ramp guard matches when
``ramp_active`` is set and either ``ramp_neg`` is set and e < 0 or
``ramp_neg`` is clear and e > 0. It is crossed when ``ramp_active`` is set and
e is 2 codes or more on the other side (e >= 2 with ``ramp_neg`` set, e <= -2
with it clear). The hand-back guard matches in the same way with
``back_active`` and ``back_neg``. All three use the word as it stands before
edge 1. The ramp guard then loads from the first row that applies:

.. list-table::
   :header-rows: 1

   * - Condition
     - Ramp guard after edge 1
   * - regulate clear
     - cleared
   * - ramp up or ramp down
     - active, negative for ramp up and positive for ramp down, seen clear,
       wait 0
   * - the ramp guard matches
     - kept, seen set, wait 0
   * - ``ramp_active`` clear
     - cleared
   * - \|e\| above 32 codes
     - cleared
   * - ``ramp_seen`` set, and the guard is crossed or ``ramp_wait`` is not 0
     - cleared
   * - ``ramp_seen`` set
     - kept, wait 1
   * - ``ramp_wait`` at 127
     - cleared
   * - otherwise
     - kept, wait + 1

and the hand-back guard from the first row that applies:

.. list-table::
   :header-rows: 1

   * - Condition
     - Hand-back guard after edge 1
   * - regulate clear
     - cleared
   * - hand-back
     - active when e is not 0, negative when e < 0
   * - the hand-back guard matches
     - kept
   * - otherwise
     - cleared

Update n is marked when regulate is set and at least one of these holds: a
ramp flag is set, the ramp guard matches, the hand-back guard matches, or the
hand-back flag is set and e is not 0.

During a ramp every integral step is therefore cut. After the ramp, the sign
against it (negative after an upward ramp, positive after a downward one)
stays guarded until the error has been on that side and leaves it, for two
updates in a row or by 2 codes or more. A sample near a phase's rising edge
can read one code off (see Current balance), so a single update at 0 or one
code over at the zero crossing does not end the guard before the swing it is
meant to cover. An error
of more than 32 codes on the other side comes from a load event and not from
the charge of the ramp, so it ends the guard as well. The lag of a 40 mV/us
ramp at its landing passes 16 codes, so the band is wider. Without this a
load release during a downward ramp leaves the positive sign guarded, and the
undershoot after the integrator has worked off the release recovers at one
eighth of the rate. A ramp guard that has seen no error of its sign ends on
the 128th update after the ramp (6.1 us at 16 clocks), so a ramp that lands
without a swing past the reference, with the error staying on the ramp's own
side or at 0, leaves no guard behind. A new ramp guards the sign of its own
direction, also when it reverses a ramp that has not landed.

A hand-back guards the sign of the error that the override left, until the
error reaches zero or the other side. It neither replaces nor clears the
guard of a ramp, so a load step during a ramp leaves the ramp's sign guarded
after the landing. A hand-back with an error of 0 guards no sign. The
override ends once the error is back inside its exit level and the preset
already moves the integrator by the charge of the event, so no sign is left
to attribute to the override, and the errors that follow take the full step.
Because a marked update still integrates, a steady error of a guarded sign is
worked off at one eighth of the rate and cannot hold the output away from the
reference.

Outside REGULATE no update is marked and both guards are cleared at every
edge 1. The soft-start ramp starts from ``INTEG_START`` and must carry the
integrator up to the steady duty of ``VID``, which is most of its rise, so a
cut step would hold the output behind the reference for the whole ramp. Its
capacitor current at the reset ``SS_SLEW`` of 5 mV/us is 15 A, an eighth of
that of a 40 mV/us DVID ramp. The soft stop takes the output to zero and is
followed by no regulation, so it has no swing to guard, and it does not keep
a guard left by REGULATE.

The guard only scales the Ki term. The writer, the anti-windup term and the
transient hold are as described above. A held update takes no Ki term, and
the guard steps on it as on any other update. The mark and the carry are
loaded at edge 1 together with the Ki product and applied to the integrator
increment at edge 2, so the latency is unchanged. The lowest bit of Ki x e is
the AND of the lowest bits of Ki and e, so the carry needs no product. The
carry belongs to the main only, because each shadow channel rounds its cut
step outward instead (see Channel arithmetic).

The guard state is restored with the loop state. The main's word is
``pid_guard``. A rollback loads ``rpr_rollback_guard`` into the word of the
main and of both channels at the edge 0 that takes it. That value is the
bitwise majority of the main's word and the two channels' words (see "Bounds
and vote" of the shadow), so an upset of any one word is outvoted. Where the
channels differ from each other, as after an upset in one of them, each bit
that differs takes the main's value. Outside lock, both channels load the
main's word as sampled at edge 4 at edge 8 of every update, whatever the
vote, so a channel word that differs from the main's is restored on the
update that reads it even where the vote re-anchors no other channel state.
In lock the main is not trusted, and a re-anchor copies the other channel's
word. A recompute and a
hand-back preset leave the word to the rules of edge 1. The carry is not
restored: the update that takes a rollback has c = 0 as for every written
base. The mark is loaded at every edge 1 and read at edge 2 only.

Transient hold
--------------

While ``tre_active`` is high in the clock of ``adc_upd``, update n holds the
loop state. The writer is still chosen as above, but the Ki and Kaw terms are
left out, so I[n] = clamp(B[n], IMIN << 16, IMAX << 16), and the derivative
state is kept, D[n] = D[n-1]. The start value outranks the hold. The previous
error e[n-1] is still updated, so the first update after the override sees
the difference from the last sample taken during it.

The command of a held update is formed as usual from P[n], the held I[n] and
D[n], the output clamp and the feed-forward factor, and s[n] is computed from
P[n] and the held I[n]. The PWM does not use that command while the override lasts, but the shadow
voter checks it like any other.

Continuity recompute
--------------------

A commit or a bank change reaches the applied registers at edge 0 of the
update after the one that announces it. When the next edge 0 will load the
bank registers from another set or from a commit, evr_regs raises
``regs_recompute`` from edge 2 of the announcing update n to its last clock
and presents the values that will be loaded on ``cfg_next_kp``,
``cfg_next_imax`` and ``cfg_next_imin`` (Kp', IMAX' and IMIN' below). In
the spare clocks of that frame evr_pid forms

.. code-block:: text

   vc[n] = clamp(v[n], UMIN << 16, UMAX << 16)
   R[n]  = clamp(vc[n] - ((Kp' * e[n]) << 10), IMIN' << 16, IMAX' << 16)

and update n+1, if no writer above applies, takes B[n+1] = R[n] with
w[n+1] = 0. The anti-windup input is zero because vc[n] already holds the
clamp of P + I. The derivative state D[n] is kept, and like the anti-windup
the recompute leaves it out, so a switch that lands while a derivative kick
holds u in the output clamp does not move the integrator by the kick. Every
term has 16 fraction bits and only left shifts occur, so R[n] is exact. With
the same error on both updates and R[n] inside the new limits, u[n+1] - u[n]
is the new integral step plus the change of the derivative state, as on an
update without a switch, and u[n+1] - uc[n] is the same whenever u[n] is
inside the output clamp.

.. list-table::
   :header-rows: 1

   * - Edge
     - Recompute work
   * - 4 of update n
     - v[n] = P[n] + I[n] beside its room to UMAX and UMIN
   * - 5
     - vc[n], and Kp' x e[n] with ``cfg_next_kp`` as held in that clock
   * - 6
     - room from vc[n] to IMAX' << 16 and to IMIN' << 16
   * - 7
     - R[n] with its clamp, ``cfg_next_imax`` and ``cfg_next_imin`` as held in
       the clocks before edges 6 and 7
   * - 0 of update n+1
     - B[n+1] chosen, ``regs_recompute`` sampled in the clock of ``adc_upd``

R[n] is formed on every update, and it is used only when ``regs_recompute``
is high in the clock of ``adc_upd``. ``cfg_next_*`` must therefore be valid
from the clock before edge 5 until edge 7.

A shadow rollback outranks the recompute. When a rollback is requested on an
announcing update (at a lock exit, or at a third violation on an update that
announces a bank change or carries a landed commit), evr_rpr forms the
requested integrator from its own recompute values instead of its integrator
midpoint (see "Bounds and vote" of the shadow), so the command stays
continuous across the switch here too.

Feed-forward
------------

With ``FF.EN`` low, f is 16384. Otherwise f = min((VIN_NOM x r) >> 10, 65535),
where r approximates 2^24 / v from a constant table with linear
interpolation:

.. code-block:: text

   v = max(vin_code, 64)
   j = (v - 64) >> 4            t = (v - 64) & 15
   T[j] = floor(2^24 / (64 + 16 j) + 1/2)      j = 0 .. 60
   r = T[j] - (((T[j] - T[j+1]) * t) >> 4)

The interpolated reciprocal r loads at edge 0 of every update, computed from
the Vin code that was held at edge 0 of the previous update. The factor f is
then formed with the ``FF`` settings applied for the present update. The
first update after reset has no previous update, and its f is 16384. From
the second update on, r comes from the Vin code held at the previous edge 0,
which is 0 (v acts as 64) if no Vin code had been taken by then.
Table indexes 60 to 63 are never addressed.

Outputs
-------

The previous error loads at edge 1, and also at edge 0 of a rollback update,
which loads the requested error. The run state, the Vin code and the
writer inputs are sampled at edge 0. Every output below is 0 from reset until
the first update loads it.

.. list-table::
   :header-rows: 1

   * - Net
     - Width
     - Content
     - Loads at
   * - ``pid_integ``
     - 36
     - I[n], signed Q20.16
     - edge 3
   * - ``pid_dstate``
     - 34
     - D[n], signed Q18.16; on a rollback update the requested derivative
       state from edge 0 to edge 3
     - edge 3, and edge 0 of a rollback update
   * - ``pid_saterr``
     - 18
     - s[n], signed duty LSB
     - edge 5
   * - ``pid_guard``
     - 12
     - the windup guard state word (see Windup guard)
     - edge 1, and edge 0 of a rollback update
   * - ``pid_duty_s6``
     - 16
     - duty[n]
     - edge 6
   * - ``pid_vld_s6``
     - 1
     - high for one clock after the edge that loads ``pid_duty_s6``
     - edge 6
   * - ``pid_state_err``
     - 1
     - state error, see State check
     - edge 6

State check
-----------

Every register of evr_pid and of the blocks inside it, except the
triplicated stage strobes, belongs to one parity group in the table below. Each group has
one parity bit, which loads in the same clock as the group's registers from
the even parity of the values written into them, and resets with them to the
parity of their reset values. In every clock the parity of the registers as
they stand is compared with the bit, so any single-bit change of a covered
register, or of a parity bit, is a mismatch from the clock after the change
until the group is next written. A write always loads the parity of what it
writes, so the check never fires in a fault-free run, whichever writer
(start value, rollback, hand-back preset, recompute, hold or accumulate)
supplies the state.

The duty product of edge 5 is held in four pieces, the high and the low nine
bits of the clamped command u (with its two fraction bits) each times the
high and the low byte of f. The pieces are checked by a residue modulo 3
instead of a parity bit. Each piece is a group of its own with a 2-bit
residue register, which loads with the piece from the product of the
residues of its two operands and resets to 0. In every clock the residue of
the piece as it stands is compared with the register. A single-bit change of
a piece moves its value by a power of two, which is never a multiple of 3,
and a single-bit change of a residue register leaves a code that differs
from the residue of the piece, so either is a mismatch with the same timing
as a parity group.

A mismatch appears in a clock when a group mismatches in that clock and did
not in the clock before. Each group is followed on its own, so a group that
stays wrong does not hide a later upset in another group. ``pid_state_err`` is high in the clock
after edge 6 of update n, together with ``pid_vld_s6``, when a mismatch
appeared in a clock from the clock after edge 6 of update n-1 to the clock
before edge 6 of update n. It is therefore a one-clock pulse, at most one per
update, and one upset gives one pulse. An upset that stays in a register until
the group is rewritten is reported once, on the first edge 6 after it.

In the default build evr_rpr takes ``pid_state_err`` as the request for a
rollback (see the shadow's timing), so the main integrator, derivative state
and previous error restart from the shadow, as after three violations. Every
pulse sets ``WARN.STATE``. In the minimal build, which has no shadow, a state
error sets ``WARN.STATE`` only, and the state is not repaired.

The groups and their registers, named as they sit under ``u_pid`` in
``evr_top``. The feed-forward block is ``u_ff``, with the reciprocal and
factor registers in its ``u_factor``, the output block ``u_out`` and the
writer block ``u_writer``.

.. list-table::
   :header-rows: 1

   * - Group
     - Written at
     - Registers
   * - edge 0
     - every edge 0
     - ``run_s0``, ``u_ff.vin_s0``, ``u_ff.u_factor.recip_s0``,
       ``u_ff.u_factor.recip_ok_s0``
   * - previous error
     - edge 1, and edge 0 of a rollback update
     - ``err_prev``
   * - edge 1, each register a group of its own
     - every edge 1
     - ``kp_e_s1``, ``ki_e_s1``, ``kd_e_s1``, ``kd_eprev_s1``,
       ``kaw_shi_s1``, ``kaw_slo_s1``, ``alpha_dhh_s1``, ``alpha_dhl_s1``,
       ``alpha_dlh_s1``, ``alpha_dll_s1``, ``iroom_hi_s1``, ``iroom_lo_s1``,
       ``u_ff.u_factor.ffprod_hi_s1``, ``u_ff.u_factor.ffprod_lo_s1``,
       ``u_crossed_s1``, ``d_crossed_s1``, ``u_ff.u_factor.recip_base_s1``,
       ``u_ff.u_factor.recip_step_s1``, ``u_ff.u_factor.recip_frac_s1``
   * - edge 2
     - every edge 2
     - ``u_ff.u_factor.factor_s2``, ``integ_inc_s2``, ``dpart_hi_s2``,
       ``dpart_lo_s2``, ``dfit_s2``, ``dfit_up_s2``, ``dfit_down_s2``,
       ``u_out.proom_hi_s2``, ``u_out.proom_lo_s2``,
       ``u_ff.u_factor.recip_base_s2``, ``u_ff.u_factor.recip_drop_s2``
   * - edge 3
     - every edge 3
     - ``integ``, ``u_ff.u_factor.recip_next``,
       ``u_ff.u_factor.recip_next_ok``
   * - derivative state
     - edge 3, and edge 0 of a rollback update
     - ``dstate``
   * - edge 4
     - every edge 4
     - ``u_out.u_s4``, ``u_out.u_above_s4``, ``u_out.u_under_s4``,
       ``u_out.v_s4``, ``u_out.vroom_hi_s4``, ``u_out.vroom_lo_s4``,
       ``u_out.v_under_s4``
   * - edge 5
     - every edge 5
     - ``u_out.saterr``
   * - duty pieces, each piece and its residue a group of its own
     - every edge 5
     - ``u_out.duty_hh_s5``, ``u_out.duty_hh_res_s5``, ``u_out.duty_hl_s5``,
       ``u_out.duty_hl_res_s5``, ``u_out.duty_lh_s5``,
       ``u_out.duty_lh_res_s5``, ``u_out.duty_ll_s5``,
       ``u_out.duty_ll_res_s5``
   * - command
     - every edge 6
     - ``u_out.duty_s6_o``
   * - writer base
     - every edge 0
     - ``u_writer.base_o``, ``u_writer.ki_on_o``, ``u_writer.kaw_on_o``
   * - rollback request
     - a pulse on ``rpr_rollback`` outside the clock of ``adc_upd``, and
       every edge 0
     - ``u_writer.rollback_pending``
   * - rollback values
     - a pulse on ``rpr_rollback`` outside the clock of ``adc_upd``, and
       every edge 0, which clears them
     - ``u_writer.rollback_value``, ``u_writer.rollback_dstate``,
       ``u_writer.rollback_err``, ``u_writer.rollback_guard``
   * - recompute
     - edges 5, 6 and 7
     - ``u_writer.diff_s5``, ``u_writer.kpe_s5`` (edge 5),
       ``u_writer.room_hi_s6``, ``u_writer.room_lo_s6`` (edge 6),
       ``u_writer.recompute_o`` (edge 7), one parity bit per edge
   * - guard flags
     - every edge 0
     - ``u_writer.u_guard.regulate_s0``, ``u_writer.u_guard.ramp_up_s0``,
       ``u_writer.u_guard.ramp_down_s0``, ``u_writer.u_guard.handback_s0``
   * - guard state
     - every edge 1, and edge 0 of a rollback update
     - ``u_writer.u_guard.ramp_active``, ``u_writer.u_guard.ramp_neg``,
       ``u_writer.u_guard.ramp_seen``, ``u_writer.u_guard.ramp_wait``,
       ``u_writer.u_guard.back_active``, ``u_writer.u_guard.back_neg``
   * - guard mark
     - every edge 1
     - ``u_writer.u_guard.mark_s1``, ``u_writer.ki_carry``,
       ``u_writer.ki_round_s1`` (the bit added to a marked step at edge 2)

Not covered are the stage strobes, whose three copies are voted, the
registers of the check itself (the mismatch of the clock before and the
pending flag), the applied settings and next-bank values, which evr_regs holds
and checks, and the inputs from other units. The reciprocal table and the
multipliers are logic and hold no state. A pipeline register that is upset
after its last read of the update (for example ``kd_eprev_s1`` after edge 2)
changes no command, and it is still reported. Its repair replaces the main
state with the shadow's midpoint state, so the next command moves from the
main's path to the midpoint command, by at most half the width of the pair
plus ``RPR_GUARD.GUARD``, because a main command outside the bounds would
already have been replaced by the midpoint.

A testbench that deposits upsets into these registers defines
``EVR_PID_DEPOSITS``, which leaves out the checks of the bound checker of
evr_pid that compare register contents with the values written. The checks
of the strobes, of the applied settings and of the pulse timing stay in.

The parity tree of a group sits after the logic that forms its registers, so
no carry-propagate add or multiply is added to a stage, and the latency is
unchanged. The edge-1 registers each take a parity bit of their own, so that
the tree after each product is at most six levels deep. The residues of the
duty pieces are formed from the multiplier operands, so no tree follows the
edge-5 products. The parity bits are ``u_pid.u_check.parity``, one bit for
each parity group above the writer's, and ``u_pid.u_writer.parity``.

Reference
=========

The reference R moves at edge 0 of every update according to the run state.

.. list-table::
   :header-rows: 1

   * - Run state
     - Reference
   * - OFF, HICCUP, FAULT
     - R = 0
   * - SOFT_START
     - toward VID << 16 by ``SS_SLEW`` per update, landing exactly on it
   * - REGULATE
     - toward VID << 16 by ``DVID_SLEW`` per update, up or down, landing
       exactly on it
   * - SOFT_STOP
     - toward 0 by ``SD_SLEW`` per update, landing exactly on 0

SOFT_START ends when R equals the target, and SOFT_STOP ends when R is zero.
If R is above the target at the start of SOFT_START it moves down by the same
step. The droop (Itot x LOADLINE) >>> 12 is registered at edge 1, with Itot as
loaded at edge 0, and at edge 2 the DAC code loads
clamp(R[27:16] - droop, 0, 4095). An update taken in OFF, HICCUP or FAULT loads DAC code 0 at its edge 2,
whatever the droop. In SOFT_STOP with R at zero the droop still applies. A
``DVID_SLEW`` of 0 holds R, while an ``SS_SLEW`` or ``SD_SLEW`` of 0 acts as 1
so that the ramp always ends. ``LOADLINE`` values above 256 are used as
written. ``WARN.TMR`` also records a mismatch in these registers.
The reference, the droop and the DAC code are held in triplicated registers,
because an upset in them would move the rail in a way that the error, the
shadow channels and the ADC cross-check would all follow. The distance from
the reference to the target, which the ramps compare with the slew, is
registered in every clock and triplicated as well, so ``WARN.TMR`` also
records a mismatch in it.

DVID transitions
----------------

A DVID ramp of 100 mV at 100 A ends within the bounds below at every instant
of its commit, on the plant of the requirements (12 V in, eight phases of
100 nH, 3 mF with 0.1 mOhm ESR) with matched phases of 0.3 mOhm each, eight
fixed phases, the reset bank, the load line at 0 and the transient engine
enabled at its reset levels. The requirements give no phase resistance, and
the counter-swing of the fast downward ramp depends on it, so the bounds are
stated for 0.3 mOhm. The upward ramp runs from 0.75 V to
0.85 V and the downward ramp from 0.75 V to 0.65 V. The overshoot is the
largest excursion of Vout past the new VID in the direction of the ramp, and
the counter-swing the largest excursion to the other side, both taken from the
first clock at which Vout reaches the new VID until 40 us after the reference
lands. The settling time is counted from the clock at which the reference
lands to the last clock at which Vout is more than 1% from the new VID.

.. list-table::
   :header-rows: 1

   * - Slew
     - Direction
     - Overshoot
     - Counter-swing
     - Settling
   * - 40 mV/us
     - up
     - 30 mV
     - 10 mV
     - 10 us
   * - 40 mV/us
     - down
     - 15 mV
     - 13 mV
     - 12 us
   * - 1 mV/us
     - up
     - 3 mV
     - 3 mV
     - 10 us
   * - 1 mV/us
     - down
     - 3 mV
     - 3 mV
     - 10 us

At 40 mV/us the output capacitance draws 120 A, which eight phases shed at
only about 68 A/us at 0.85 V, so an upward ramp at that slew always ends with
an overshoot. The bound of 30 mV leaves 20 mV to the reset ``OV.LIMIT`` of
900 mV at the end of the upward ramp.

Error correction
================

The error correction in this section is specified but not built. The RTL
has none of its registers, nets or fields, ``PHASE_CFG`` bits 12 and 13 are
reserved and read as 0, and the other sections of this specification
describe the design without it, which is the design with y = 0 on every
update. When it is built, ``PHASE_CFG`` bit 12 is DITHER and bit 13 is
CANCEL, both set at reset, and the changes that it makes to the compensator
and shadow equations, the rollback words, the state check, the register map
and the testbench nets are written into those sections with its RTL.

The phases start every P/N clocks and the error converter samples every 16
clocks. The reset period of 416 clocks is 26 frames, so every sample falls on
the same point of the period in every period, and from three phases up the
slots sit off the sample grid (0, 4, 8 and 12 clocks off at eight phases).
The output ripple is smaller than one error code. Without correction the code
of a sample therefore depends on the DC level and on a ripple position that
is fixed per slot, and P and D turn it into a difference of several hundred
duty LSB between the commands that end the pulses of different slots, more
than the balance trim can hold (see "Slot spread"). Two mechanisms take that
difference out of the error before the compensator:

* A subtractive dither. evr_ref adds an offset of -2 to +2 DAC steps to the
  DAC code, and every user of the error code takes the same offset out
  again (except for a code at a rail, see "Correction word"), so the mean of
  the corrected code follows the output linearly whatever the DC level.
* A ripple canceller. evr_adc_if learns the corrected code at each sample
  position of the period and takes out the part that differs from the mean
  of the positions, which is the sampled ripple.

Every conversion of the error converter carries a correction word y, fixed
at its start:

.. code-block:: text

   y = o(a) + c
   x = e - y / 256

a is the dither offset of the DAC code at the start, o(a) its offset word and
c the canceller correction of the start. The main compensator and both
shadow channels use the corrected error x in place of the error code e in P,
I and D (see "Main compensator" and "Channel arithmetic"). With
``PHASE_CFG.DITHER`` and ``PHASE_CFG.CANCEL`` clear, a, c and y are 0 and the
compensator acts on e.

The windup guard, the transient engine, the rail and range checks and the
error cross-check read the error code e itself. The dither moves the error
that the transient engine sees by at most 0.8 LSB and its two-sample slope by
at most 1.6 LSB, against the reset levels of 20 and 40 and slopes of 24.

Dither
------

evr_ref holds an 8-bit LFSR state s. At edge 2 of every update in which the
run state is SOFT_START, REGULATE or SOFT_STOP and ``PHASE_CFG.DITHER`` is
set, it forms

.. code-block:: text

   base = clamp(R[27:16] - droop, 0, 4095)
   r    = ((5 * s) >> 8) - 2
   DAC  = clamp(base + r, 0, 4095)
   a    = DAC - base

loads base, DAC and a, and steps s to {s[6:0], s[7] ^ s[5] ^ s[4] ^ s[3]}.
On any other update the DAC code loads base (0 in OFF, HICCUP and FAULT), a
loads 0 and s holds. s resets to 1 and a and base to 0. s never reaches 0
in a fault-free run, and a voted s of 0 loads 1 at the next edge 2.

The LFSR repeats after 255 steps, and (5 s) >> 8 takes each value from 0 to 4
exactly 51 times in that cycle, so the offsets -2 to +2 are equally likely.
255 and the 26 frames of the reset period are coprime, so in 255 periods
every sample position of the period meets every state once.

The DAC step is 2/5 of an error LSB, so the five offsets place the
thresholds of the error converter at five points spread evenly over one code.
The offset word is a in error LSB with 8 fraction bits:

.. list-table::
   :header-rows: 1

   * - a
     - -2
     - -1
     - 0
     - 1
     - 2
   * - o(a)
     - -205
     - -102
     - 0
     - 102
     - 205

Averaged over the five offsets, e - o(a) / 256 is within 0.1 LSB of the
error before the converter, plus the rounding of o. a is the offset that the
DAC code carries, so a clamp of the DAC code at 0 or 4095 shortens the offset
that is taken out as well.

Power good compares Vout with the base code (``ref_dac_base``), so the dither
does not move its window. ``dac_code_o`` and the live ``DAC`` register carry
the DAC code with its offset, and the Vout loop follows R, because the
compensator takes the offset out.

Ripple canceller
----------------

The canceller is the block ``u_adc_if.u_ripple`` of evr_adc_if, present in
both builds. The main compensator and both shadow channels read its result
alike, so every register of it is triplicated (``evr_tmr_reg``, each copy
rewritten with the voted value every clock), and a copy that differs sets
``WARN.TMR``.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Content
   * - ``u_table``
     - 26 x 16
     - entries T[0] to T[25], signed, 12 fraction bits of an error LSB
   * - ``u_position``
     - 5
     - q, the position of the next error start
   * - ``u_pending``
     - 22
     - pending write: [21] valid, [20:16] position p, [15:0] value d
   * - ``u_code``
     - 18
     - the canceller's own capture at edge 0: [17] learn, [16:12] position p
       and [11:9] offset a of the answered start, [8:0] error code e
   * - ``u_held``
     - 13
     - [12:9] active count and [8:0] applied period, as at the last start
   * - ``u_sum``, ``u_mean``, ``u_corr``
     - 21, 16, 10
     - S, M and C below

The canceller is active while ``PHASE_CFG.CANCEL`` is set and the applied
``PWM_PERIOD.PERIOD`` is a multiple of 16 from 32 to 416. It then uses
K = PERIOD / 16 positions. At a period that is not a multiple of 16 the
sample grid moves against the slots from period to period, so the position
of a slot on the ripple is not fixed. Periods of 432 to 496 that are
multiples of 16 are not covered, and at those the slot bias is not removed.

In every clock the three pipeline registers load from the voted registers as
they stood in the clock before:

.. code-block:: text

   S = T[0] + ... + T[K-1]
   M = (S * RECIP[K]) >>> 16          RECIP[K] = floor(65536 / K + 1/2)
   C = clamp((T[q] - M) >>> 4, -256, 256)

RECIP is a constant table for K from 2 to 26. C follows a change of the
table or of q within three clocks. Every register of the canceller and every
tracker copy of a, c and p resets to 0, so the first corrections after reset
are 0.

At every error start (frame count 0) the following take effect at the start
edge:

#. The tracker entry of the start in evr_adc_if loads a (``ref_dac_offset``),
   c = C and p = q, each in three copies, beside the DAC code that it already
   holds for the cross-check.
#. The canceller clears when it is not active, when the run state is not
   REGULATE, or when ``phmgr_count`` or the applied period differs from the
   value in ``u_held``. A clear loads 0 into every entry, the pending write
   and q.
#. Otherwise a valid pending write moves one entry,
   T[p] = T[p] + ((d - T[p]) >>> 5), the pending write loads 0, and q steps
   to (q + 1) mod K.
#. ``u_held`` loads the active count and the applied period.

The table changes only at starts, and C settles in three clocks, so the c of
a start holds every write made at earlier starts and not the write made at
its own start.

At edge 0 of every update ``u_code`` loads the error code from the pins, p
and a from the bitwise majority of the three copies of the answered entry,
and the learn flag, which is set when the run state is REGULATE and
``tre_active`` is low in the clock of ``adc_upd``. At edge 1 the pending write
loads from ``u_code``:

.. code-block:: text

   d     = (e << 12) - (o(a) << 4)
   valid = learn and active and abs(e) <= 2

A pending write that has not reached a start by the next edge 1 (an error
latency of 15 clocks or more) is replaced. An error code of more than 2 LSB
comes from a load event, a ramp or soft start and not from the ripple, so it
is not learnt. A conversion that times out has no update and no write, and
the positions still step with the starts.

Each entry learns with a time constant of 32 periods (40 us at the reset
period). After a clear the corrections are 0 until the entries have learnt
the ripple again, and for about that time after a phase is added or dropped
the slots carry the bias of the design without the canceller.

In the linear range the canceller is a comb with a notch at every harmonic
of the switching frequency except DC. On the loop model of the reset banks,
at a latency of 8 and of 9 clocks, it lowers the phase margin at every count
by at most 0.3 degrees (to 45.5 degrees from three phases up) and the gain
margin to no less than 18.6 dB, against the limits of 45 degrees and 6 dB
(``python dv/model/slot_spread.py --margins``).

Correction word
---------------

In the clock of an accepted error valid strobe, evr_adc_if presents the
correction word of the answered start on ``adc_err_corr``:

.. code-block:: text

   y = o(maj(a)) + maj(c)

where maj is the bitwise majority of the three copies in the tracker entry.
The main compensator loads y into ``u_pid.corr_s0`` at edge 0 together with
the code, and each shadow channel loads it into its own ``corr_s0``. Each of
the three loads 0 instead when the code at the pins in that clock is at a
rail (-256 or +255). The converter clips such a code, so it does not carry
the dither offset, and a correction would move x while the code stands still.
In a fault-free run the three captures hold the same y.

Because y is fixed at the start, before the code arrives, its products are
formed at edge 1 beside those of the code and join the sums of edges 2 and
4 as one more operand. The latency from the error valid strobe to the PWM
load stays at nine clocks in the default build and eight in the minimal
build.

.. list-table::
   :header-rows: 1

   * - When
     - Work
   * - start edge
     - the converter samples Vout against the DAC code with offset a; the
       tracker entry loads a, c and p; the pending write of an earlier update
       is applied or the table is cleared; q steps
   * - edge 0
     - code and y captured by the main and each channel; ``u_code`` loaded
   * - edge 1
     - Kp·y, Ki·y, Kd·y and Kd·y[n-1] in the main, the channel products of
       y; pending write loaded
   * - edge 2
     - base, DAC code and a of the next start loaded; s steps
   * - three clocks after a start
     - S, M and C follow the table

The nets between units:

.. list-table::
   :header-rows: 1

   * - Net
     - Width
     - From, to
     - Meaning
   * - ``ref_dac_offset``
     - 3
     - evr_ref, evr_adc_if
     - voted a of the DAC code on ``dac_code_o``
   * - ``ref_dac_base``
     - 12
     - evr_ref, evr_prot
     - voted base code, for power good
   * - ``adc_err_corr``
     - 10
     - evr_adc_if, evr_pid, evr_rpr
     - y of the answered start, valid in the clock of the accepted strobe
   * - ``pid_corr_s0``
     - 10
     - evr_pid, evr_rpr
     - the main's capture of y, read only in the majorities of the
       previous correction
   * - ``rpr_rollback_corr``
     - 10
     - evr_rpr, evr_pid
     - previous correction loaded with a rollback
   * - ``adc_tmr_err``
     - 1
     - evr_adc_if, evr_regs, evr_tlm
     - mismatch between the copies of a canceller register, or between the
       tracker copies of a, c and p of the answered entry

``phmgr_count`` and the applied ``PWM_PERIOD`` and ``PHASE_CFG`` words also
reach evr_adc_if.

Upsets
------

An upset of one copy of a triplicated register is outvoted in the clock it
occurs and repaired at the next edge. The three tracker copies of a, c and p
are not rewritten, but they are read only through their majority and the
entry reloads at a later start. Neither kind moves the DAC code, y or the
table. The single registers behave as follows.

.. list-table::
   :header-rows: 1

   * - Register and when the bit is inverted
     - Outcome
   * - ``u_pid.corr_s0``, between edge 0 and edge 1
     - The main's P, I and D move by the changed y, up to Kp + Kd times 2 LSB
       for the sign bit. A command that leaves the bounds is a violation
       with mid passed, and the parity group reports the upset at edge 6,
       so the state-error repair restores the main from the shadow. A small
       change stays inside the bounds and is repaired the same way
   * - ``u_pid.corr_s0``, from edge 1 to the next edge 0
     - Reported by the parity group and repaired, with no change of the
       command of the update, except on an update that announces a
       recompute, where R takes the changed y at edge 5 and the next update
       can be a violation
   * - ``u_pid.corr_prev``
     - As ``err_prev``: dy of the next update is wrong, the command can
       leave the bounds, and the parity group reports it for the repair
   * - ``u_pid.kp_y_s1``, ``ki_y_s1``, ``kd_y_s1``, ``kd_yprev_s1``
     - As the other edge-1 products: each is its own parity group
   * - ``u_pid.u_writer.rollback_corr``, ``u_pid.u_writer.kpy_s5``
     - As the other registers of their parity groups (rollback values,
       recompute)
   * - ``u_lower.corr_s0`` or ``u_upper.corr_s0``, between edge 0 and
       edge 1
     - The channel's P, I and D move, by about 1.5 (eight phases) to 4 (three
       phases) duty LSB per unit of y with the reset banks. A move away from
       the other channel makes the pair wide or still holds the main, and a
       move across the other channel's command inverts the pair, so the vote
       passes m, with ``WARN.REJECT`` and a re-anchor of both channels on a
       rejected pair. A move toward the main by more than GUARD that does
       not invert the pair (about 70 to 145 duty LSB on a steady pair, bit
       5 or 6 of y with the reset banks) puts m outside the bounds, and the
       vote is a violation that passes mid for that update. On the next
       update yp carries the wrong y, dy moves the channel back and the pair
       holds the main again, so one violation results and no rollback. A
       re-anchor loads the majority of the previous correction. P'_x takes
       yv, so the recompute is not moved
   * - ``u_lower.corr_s0`` or ``u_upper.corr_s0``, from edge 1 to the next
       edge 0
     - Masked. P'_x reads y only through yv
   * - ``u_lower.corr_prev`` or ``u_upper.corr_prev``
     - The channel's dy of the next update is wrong. As for ``corr_s0``,
       the vote is a rejection, inside the bounds, masked, or, for a move
       toward the main by more than GUARD, one violation
   * - a channel register that holds a product or sum with a term of y
     - As the channel's other registers of the same stage: the pair is
       rejected and re-anchored, still holds the main, or is masked

An upset of the LFSR state, of a, of the base code or of the DAC code lands in
one of three copies and is outvoted. An upset of ``u_pid.integ_carry`` moves
the integrator by less than 2^-16 duty LSB, and its parity group reports it
for the repair. None of the new registers adds a path by which a single
upset moves the main and both channels together, and every upset of one is
masked or detected (a rejection, a violation or a parity report) within the
update it hits or the next.

Slot spread
-----------

The slot spread at a phase count is the largest difference between two
slots of the on-time averaged over 255 periods, in duty LSB, for the command
of the loop without balance trim. It is found by the model
``dv/model/slot_spread.py`` in two ways, each at a latency from the error
valid strobe to the PWM load of 8 and of 9 clocks and with the reset bank of
the count:

* Sweep. The output is held at a DC level and the ripple of the plant at
  equal duties is added. The DC level takes 20 points across one error code
  and the sample grid each of its 16 clock positions against the period.
  P and D run without the loop, with the integrator held.
* Loop. The loop is closed on the plant at 10 A and 37.5 A per phase, and
  the sample grid takes 8 positions against the period. The loop sets the DC
  level.

The trim reaches 61/1024 of the command, about 198 duty LSB at 0.75 V. The
spread of the loop must stay at or below half of that (99 duty LSB) and that
of the sweep at or below two thirds (132 duty LSB), so that at least a third
of the reach is left for the mismatch of the board in every case. The sweep
forces DC levels that the loop does not hold, so its bound is the looser one.

The spread in duty LSB at each phase count, for the design without
correction, for the correction chosen, and for the mechanisms that were
studied and not chosen:

.. list-table::
   :header-rows: 1

   * - Correction, method
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - none, sweep
     - 0
     - 16
     - 1044
     - 792
     - 652
     - 528
     - 456
     - 408
   * - none, loop
     - 0
     - 58
     - 494
     - 419
     - 379
     - 288
     - 274
     - 187
   * - boxcar, sweep
     - 0
     - 16
     - 152
     - 196
     - 152
     - 144
     - 116
     - 104
   * - boxcar, loop
     - 0
     - 58
     - 7
     - 6
     - 8
     - 3
     - 1
     - 0
   * - dither, sweep
     - 0
     - 3
     - 380
     - 234
     - 204
     - 164
     - 135
     - 117
   * - dither, loop
     - 0
     - 49
     - 228
     - 188
     - 152
     - 121
     - 108
     - 87
   * - canceller, sweep
     - 0
     - 0
     - 26
     - 20
     - 18
     - 13
     - 12
     - 11
   * - canceller, loop
     - 0
     - 39
     - 165
     - 108
     - 108
     - 82
     - 83
     - 52
   * - dither and canceller, sweep
     - 0
     - 7
     - 122
     - 92
     - 69
     - 54
     - 46
     - 42
   * - dither and canceller, loop
     - 0
     - 32
     - 69
     - 65
     - 59
     - 44
     - 42
     - 34

The design without correction passes the trim reach from three phases up.
The dither alone leaves the part of the ripple that P and D pass linearly.
The canceller alone must learn the ripple again whenever the DC level moves
across a threshold of the converter, which the integrator does every few
periods without the dither, and it leaves up to 165 duty LSB in the loop.
A boxcar of up to eight samples in front of P and D (8 samples at three,
four and six to eight phases and 5 at five, the lengths with the least sweep
spread) holds the loop well inside the bound, but it lowers the phase margin
of the reset banks to 33 to 39 degrees against the limit of 45. Banks that met the
limit with it would have a lower crossover and a larger load-step
deviation. The dither and canceller together stay inside both bounds at
every count and keep the margins.

``make test BENCH=model`` checks the sweep of every count and the loop at
three and eight phases with the dither and canceller against these bounds
(``test_slot_spread.py``). The full table is printed by
``python dv/model/slot_spread.py --loop``.


ADC checks
==========

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
     - Result
   * - timeout
     - a start with no valid strobe within ``ADC_CFG.TIMEOUT`` clocks (values
       below 2 act as 2); every current start is tracked
     - ADC fault, cause bit of that ADC
   * - tag
     - a current sample is matched to the outstanding starts by its age and
       tag, as described under "Current-tag match"
     - ``WARN.TAG``; ``ADC_CFG.TAG_LIMIT`` consecutive mismatches, or as
       many mismatches of one phase with no accepted sample of that phase
       (0 acts as 1), raise the ADC fault, cause TAG
   * - cross-check
     - in REGULATE, per frame, with e the error code, v the Vout code of the
       same start and d the DAC code at that start: fail when
       abs(5e - 2(d - v)) > 5 x ``ADC_CFG.XCHK_TOL``. A frame with e at a
       rail is skipped and a pass clears the count
     - ``ADC_CFG.XCHK_COUNT`` consecutive fails (0 acts as 1) raise the ADC
       fault, cause XCHECK
   * - repetition
     - a code equal to the previous code of the same ADC (for current, of the
       same phase) for ``ADC_REPEAT`` consecutive samples
     - warning bit of that ADC, never a fault
   * - rail
     - error code at +255 or -256
     - ``WARN.ERR_RAIL``; this is saturation, never a fault
   * - range
     - Vout at 0 or 4095, Vin or temperature at 0 or 1023, current at +511 or
       -512
     - ``WARN.RANGE``

A check result (a cause or a warning) is raised in the clock after the
edge that completes it. The capture of a code is the edge that samples its
valid strobe. The repetition, range and rail checks of a code are complete
at the edge after its capture, as protection samples are judged, so their
``WARN`` bit sets two edges after the capture. A timeout is complete at the
edge that is ``ADC_CFG.TIMEOUT`` clocks after the start edge, and the expired
start is dropped, so a late code is ignored. A start whose age is already
above a lowered ``ADC_CFG.TIMEOUT`` expires at the next edge that samples no
valid strobe of its converter, so a strobe sampled at the first edge that
finds it expired still answers it. A valid strobe in the same clock as its
start does not answer it.

The cross-check of a frame is complete at the third edge after the later of
its error and Vout captures. The frame counts only if the run state is
REGULATE in the first and in the third clock after that capture. The check
uses ``XCHK_TOL`` as it stands in the second clock and ``XCHK_COUNT`` as it
stands in the third.

The first sample after reset never counts as a repetition, each run of
repeats gives one warning, and ``ADC_REPEAT`` = 0 turns the warning off. The
warning of a run that is in progress when a new ``ADC_REPEAT`` lands is free.
The cross-check count is cleared whenever the run state is not REGULATE, and
a frame whose error or Vout conversion timed out is not checked. The tag counts
(the consecutive count and every phase count) and the cross-check count
restart after their cause is raised.

A Vin code below the UVLO level is UVLO, never an ADC fault. The total
current Itot is the sum of the latest samples of the active phases. It loads
at edge 0 of every update, from the samples held before that edge, over the
phases active at that edge.

Current-tag match
-----------------

The current converter returns its codes in the order of the starts, but a
conversion can be lost, can come back with a wrong tag, and can change its
latency from one conversion to the next within 1 to ``ADC_CFG.TIMEOUT``
clocks. Every current sample is matched to an outstanding start by the age of
the start and by the tag. A sample here is a valid strobe of the current
converter that arrives while at least one current start is outstanding. A
valid strobe with no current start outstanding is ignored. The age of a start
is the number of clocks from its start edge. A start is outstanding from age
1, so a start of age 0 answers no sample, is not charged and does not make a
valid strobe a sample. Current starts are two clocks apart, so at most one outstanding start
has a given age. A tag of ``EVR_PHASES`` (the number of phases built) or
more, or of a phase with no outstanding start, matches no start. Below, n is
the number of active phases.

Every outstanding start holds its phase and a charged flag, which is clear
when the start is issued. A start is charged when a sample is discarded
against it. Its mismatch has then been counted, so a charged start later
leaves with no further count, and it raises no timeout.

The block keeps LAT, the learnt latency, and two candidate ages, the
candidate and the younger candidate. All three are unknown after reset. A
sample is matched by the first rule below that applies.

#. Timed: LAT is known and an outstanding start T has age LAT.

   a. If the phase of T equals the tag, the sample answers T. There are two
      exceptions, both where the uncharged starts older than T include one
      of the tag's phase, and in both the sample answers the oldest
      uncharged older start of the tag's phase. The first applies when
      those starts also include one of another phase, so a conversion late
      by whole rounds of the active phases is taken as late rather than as
      that many lost conversions. The second applies when they are all of
      the tag's phase and the previous sample did not hold its verdict. The
      sample then holds its verdict, as described under "Held verdict".
   b. Otherwise, if an outstanding start older than T has the phase of the
      tag, charged or not, the sample answers the oldest such start.
   c. Otherwise, if the repeat rule applies, the sample is a repeat.
   d. Otherwise the sample is a wrong conversion, and T is charged.

#. First sample after reset: the sample answers the oldest outstanding start
   if its phase equals the tag, and otherwise the second oldest if its phase
   equals the tag. If neither does, the sample is a miss.
#. Untimed: otherwise (LAT unknown, or no outstanding start of age LAT) the
   sample answers the oldest uncharged outstanding start whose phase equals
   the tag, or the oldest charged one if no uncharged start has that phase.
   If there is none, the sample is a repeat if the repeat rule applies, and a
   miss if not.

A miss charges the oldest uncharged outstanding start, if there is one.

The repeat rule covers a first sample whose tag names the phase of the second
start. Such a sample is either the second start's code after a lost first
conversion or the first start's code with a wrong tag, and only the next
sample tells which. When the first sample after reset answered the second
oldest start, the second sample is a repeat if it would otherwise be a wrong
conversion or a miss and its tag equals the phase of that start. The rule
applies to the second sample after reset only.

A sample that answers a start, and a repeat, are accepted, and the code is
stored as the latest sample of the phase named by the tag. A repeat thereby
replaces the code of the first sample, and no start leaves. When a sample
answers a start, that start and every older outstanding start leave. Each
uncharged start among the older ones is lost and counts one mismatch, and a
charged one leaves with no count. A wrong conversion and a miss discard the
code, count one mismatch and make no start leave.

A sample that counts one or more mismatches raises one ``WARN.TAG``, and the
consecutive-mismatch count steps by their number. The count raises cause TAG
when it reaches ``ADC_CFG.TAG_LIMIT``. An accepted sample clears the count
after its lost starts have been counted, so k consecutive lost starts raise
TAG exactly when k is at least the limit.

Every mismatch also belongs to a phase. A lost start belongs to its own
phase, a wrong conversion to the phase of T, and a miss to the phase of the
start that it charges (a miss that charges no start belongs to no phase).
The block keeps a mismatch count per phase, which steps by the mismatches of
that phase that a sample counts and raises cause TAG when it reaches
``ADC_CFG.TAG_LIMIT``. An accepted sample clears the count of the phase
named by its tag, after its own lost starts have been counted. A phase whose
codes all come back with the tag of another phase is thereby caught within
``ADC_CFG.TAG_LIMIT`` rounds, although the samples of the other phases keep
clearing the consecutive count. The starts that a sample answers or
passes over leave at the edge that samples its valid strobe, and a start is
charged at that edge too. ``WARN.TAG`` and the cause follow one clock after
the clock in which the sample is reported, or would be if it were accepted,
which is the clock after the edge that samples its valid strobe.
A lost start raises no timeout. An uncharged start that is still
outstanding when its timeout is complete times out as described above, and a
charged one leaves at that edge with no cause.

LAT, the candidate and the younger candidate change with every sample, as
follows.

.. list-table::
   :header-rows: 1

   * - Sample
     - LAT
     - Candidate
     - Younger candidate
   * - answers T (rule 1a without its exception)
     - kept
     - cleared
     - cleared
   * - answers an older start (the exception of rule 1a, or rule 1b) or is a
       repeat, at age A (for a repeat, the age of the start it repeats)
     - takes A if the candidate holds A, else kept
     - cleared if LAT took A or A equals LAT, else set to A
     - cleared
   * - answers a start under rule 2 or 3, at age A
     - takes A
     - cleared
     - cleared
   * - wrong conversion, with Y the age of the oldest outstanding start
       younger than T whose phase equals the tag (none if there is none)
     - takes Y if Y exists and the younger candidate holds Y, else kept
     - cleared
     - cleared if LAT took Y, else set to Y
   * - miss
     - kept
     - cleared
     - cleared

Because every other sample clears the candidate, a single sample matched by
tag to an older start never moves LAT. It moves only when two consecutive
samples agree on the new age, which is a confirmed change of latency. A fall
of the latency, or a change by an odd number of clocks, leaves no start at
age LAT and is followed at once by the untimed rule. The younger candidate
brings LAT down when two consecutive samples are wrong because LAT is longer
than the latency of the converter.

Held verdict
~~~~~~~~~~~~

When every uncharged start older than T has the tag's phase, which with
single events happens only with one active phase, the sample cannot tell
whether its conversion came back 2m clocks late or the m conversions before
it were lost. The block first takes it as late. The sample answers the oldest
uncharged older start of the tag's phase and holds its verdict, and the next
sample settles it.

* The conversions after a late one come back one clock apart until they
  have caught up, so the next sample finds no start at age LAT. It is matched
  by the untimed rule, which answers the following starts in order while LAT
  follows them back to the latency of the converter. Nothing is counted.
* After lost conversions the next sample arrives at age LAT again. Because
  the previous sample held its verdict, rule 1a answers T with neither
  exception, and the starts it passes over count as lost under the same
  rules as any other lost start. The ``WARN.TAG`` of the loss therefore
  comes with this second sample.

A sample holds its verdict only through the second exception of rule 1a, and
the next sample ends the hold, whatever rule matches it. The code of the
holding sample is stored as the latest sample of the phase named by its tag,
which is right in both readings. A start that reaches its timeout while a
verdict is held times out as described above.

Single events
~~~~~~~~~~~~~

The table below gives what single events do with a converter of latency L,
where LAT equals L before the event and n phases are active. After each of
them the match is back on the samples' own starts from the second sample
after the event, except after a rise of the latency with one active phase,
which is taken as lost conversions.

.. list-table::
   :header-rows: 1

   * - Event
     - Match
     - ``WARN.TAG``
   * - one lost conversion, n of 2 or more
     - the next sample answers its own start (1a), and the lost start counts
       one mismatch
     - one
   * - one lost conversion, or m in a row, one active phase
     - the next sample answers the first lost start and holds its verdict
       (second exception of 1a). The sample after it answers its own start
       (1a), and the m starts that it passes over count as lost
     - one, with m mismatches, from the second sample
   * - one wrong tag, whatever phase it names
     - a wrong conversion (1d) whose code is discarded. The next sample
       answers its own start, and the charged start leaves with no count
     - one
   * - the latency rises or falls by an odd number of clocks, or falls by 1
     - untimed (3), and LAT follows at once
     - none
   * - the latency rises by 2m clocks, n of 2 or more
     - the next two samples answer their own starts as older starts (1a
       exception or 1b), and the second confirms the new LAT
     - none
   * - the latency rises by 2m clocks, one active phase
     - taken as m lost conversions. The next sample answers its own start and
       holds its verdict, and the sample after it answers the start m places
       after its own (1a), which has the same phase, and the m starts
       between count as lost. Every later sample answers the start m places
       after its own
     - one, with m mismatches, from the second sample
   * - one conversion 2m clocks late, the following ones coming back by one
       clock each, n of 2 or more
     - the late sample answers its own start as an older start and the
       following ones follow their latency, so LAT is not moved
     - none
   * - one conversion 2m clocks late, the following ones coming back by one
       clock each, one active phase
     - the late sample answers its own start and holds its verdict (second
       exception of 1a). The following ones answer their own starts
       untimed (3), and LAT follows them back to L
     - none
   * - lost first conversion after reset, n of 2 or more
     - the first sample answers the second start (2), and the first counts
       as lost
     - one
   * - lost first conversion after reset, one active phase
     - taken as a latency 2 clocks longer (2). Every later sample answers the
       start before its own, which has the same phase
     - none
   * - wrong tag on the first sample after reset, naming the phase of the
       second start
     - the first sample answers the second start (2) and the first counts as
       lost. The second sample is a repeat, and with the third (1b) it
       confirms the latency of the converter
     - one
   * - any other wrong tag on the first sample after reset
     - a miss, which charges the first start. The second sample answers its
       own start (3)
     - one

``PHASE_CFG.INSTALLED`` resets to every phase, so after ``rst_n`` the first
current sample comes with all phases active unless every conversion before
it has been lost or timed out while the active phases fell to one. The rows
above and the case below for a first sample with one active phase apply
only then.

Some pairs of events cannot be told apart from another pair, and the block
takes the interpretation given here.

* A lost conversion of phase p followed by a sample whose wrong tag names p
  looks like the conversion of p arriving 2 clocks late followed by a lost
  conversion. The block takes the second reading. The sample answers the
  start of p (1b), so its code stands as the latest sample of p until the
  next one, and the candidate is not confirmed. The next sample answers its
  own start, and the start of the wrongly tagged sample counts one mismatch.
  This gives one ``WARN.TAG``.
* With one active phase, a rise of the latency by 2m clocks looks like m
  lost conversions, and the block counts them as lost, with one
  ``WARN.TAG``. The m mismatches raise cause TAG when m reaches
  ``ADC_CFG.TAG_LIMIT``. Every later sample answers the start m places after
  its own, which has the same phase. When the active phases later
  change, so that the start m places after a sample's own carries another
  phase, the next samples are wrong conversions until the start of a
  sample's own phase, charged by one of them, is the older start of rule 1b.
  Two such samples then confirm the latency of the converter. With m = 1
  this costs one further ``WARN.TAG``.
* With n of 2 or more, m lost conversions in a row, m a multiple of n, look
  like one conversion late by 2m clocks followed by a rise of 2m clocks, and
  the block takes them as late (the exception of rule 1a). It counts
  nothing, and every later sample answers the start m places before its
  own, which has the same phase, with LAT 2m clocks longer than the latency
  of the converter. When the active phases later change, the matches that
  follow can leave LAT still further from the converter's latency. If that
  takes LAT past ``ADC_CFG.TIMEOUT``, or if current starts stop (no phase
  active), the starts that no sample answers time out and raise the ADC
  fault.
* With one active phase, a lost first conversion looks like a latency 2
  clocks longer, and the block counts nothing. When the count later rises to
  three or more, the samples whose starts now carry another phase are wrong
  conversions, and the younger candidate of two consecutive ones brings LAT
  back to the latency of the converter, with three ``WARN.TAG`` in all. When
  it rises to two, one sample is a wrong conversion (one ``WARN.TAG``) and
  LAT moves a further 2 clocks away, so every later sample answers the start
  two places before its own, which has the same phase. If current starts
  stop while the block is behind in this way (no phase active), the starts
  that no sample answers time out.
* Two consecutive wrong tags that each name the phase of the start after the
  sample's own look like a LAT 2 clocks too long. Both count one mismatch,
  and the younger candidate moves LAT 2 clocks down. The two samples that
  follow answer their own starts as older starts (1b) and confirm L again.

Every other combination of events is matched by the same rules, and each
sample counts what the rules give.

PWM
===

One period counter runs from 0 to P - 1, with P from ``PWM_PERIOD`` taken
when the counter wraps (values below 32 act as 32). A counter cycle runs
from one count of 0 to the next. Channel k starts its period when the counter
equals its offset. At its period start a channel takes its offset, its place
in the active mask, and the run permission for the coming period. It steps a
2-bit sigma-delta accumulator by the dither bits of its duty word, and the
carry adds one fine step to that period's pulse. The next period starts when
the counter equals the new offset in the following counter cycle, so a period
at whose start the offset moves d steps later lasts P + d clocks, and one at
whose start it moves d steps earlier lasts P - d clocks.

A channel that is active for the period goes high at its period start for an
on-time of max(min(D, (L - MIN_OFF) x 128), MIN_ON x 128), where L is the
length of the period in clocks (P unless the offset moved) and D is its
duty word with the dither carry. In the raised period after a phase drop the
raised word W of Drop share takes the place of the duty word. A duty word
below MIN_ON x 128 gives no pulse in that period, and neither does a period
shorter than MIN_ON + MIN_OFF clocks. The PWM registers load the command at the edge after the
command strobe, and a duty update during a pulse moves its trailing edge. If
the new edge has already passed, the pulse ends at the next clock, but never
before MIN_ON clocks. Each channel gives at most one pulse per period. Every
high time is at least MIN_ON and every low time at least MIN_OFF. If a period
start comes less than MIN_OFF clocks after the last falling edge, the rising
edge waits until MIN_OFF has passed. A change of period, of offset, or of the
active mask takes effect at each channel's next period start and never makes
a runt pulse or a second pulse.

When the counter takes a smaller P at a wrap, a channel whose held offset is
at or above the new P starts its next period at count P - 1 of the new counter
cycle (see PWM timing). That period lasts at least the new P and less than
the old one, so its pulse follows the on-time rule like any other, and the
channel takes its new offset at that start.

The configuration check of evr_regs refuses a commit that would apply
MIN_ON + MIN_OFF above P. Should a channel see such values, every period is
shorter than MIN_ON + MIN_OFF and gives no pulse, so ``pwm_o`` stays low and an
active channel keeps its low side on. A transient all-on still fires the
channel with at least MIN_ON clocks high and MIN_OFF clocks low. The minimum
times therefore hold with any register values for every pulse that no kill,
phase fault or removal of a phase ends.

Overrides apply in this priority:

#. fault kill: ``pwm_o`` low at the next clock edge; from that edge
   ``pwm_en_o`` is high only on phases whose low side is held on for an OVP
   discharge, also where it was low before, and for one clock after a pulse
   that the kill ended, as after every falling edge
#. phase faulted or not installed: tri-state at the next clock edge
#. cycle-by-cycle current limits and diode emulation from the balance stage:
   the pulse ends, or the phase is tri-stated until its next period start
#. transient all-on or all-off from evr_tre: all-on fires every installed,
   healthy phase that may switch, shed phases included, and all-off
   tri-states every phase (see Transient overrides)
#. phase shed: tri-state from the next period start
#. the normal duty

Only a fault kill, the removal of a faulted phase and the clearing of its
``INSTALLED`` bit may end a pulse before MIN_ON. When the run state stops switching (soft-stop end, UVLO) a pulse in
progress runs to at least MIN_ON and the phase is then tri-stated.

PWM timing
----------

evr_dpwm registers ``phmgr_mask``, ``phmgr_offset``, ``PWM_PERIOD``,
MIN_ON, MIN_OFF, DMAX and IND once before its counter and its channels use
them. In this section the mask, the offset input and these fields of a clock
are therefore the values presented or applied one clock earlier, and a set
that the phase manager presents at edge 0 reaches the channels at edge 1.
The P of a clock is that registered ``PWM_PERIOD``, and at the edge that ends
count P - 1 of the counter cycle the counter loads 0 and takes the P of that
clock.

A channel's period starts in the clock in which the counter equals its held
offset, and ``pwm_o`` rises and ``pwm_en_o`` changes at the end of that clock.
A channel takes a new offset only at its period start while ``pwm_en_o`` is
high. While ``pwm_en_o`` is low it takes the offset input every clock, so its
first period after activation starts at its own offset. In such a clock the
period start compares the counter with the offset input of that clock, and
the held offset takes that input one clock later. An offset (held or
input) at or above the P that the counter holds acts as P - 1, and MIN_ON or
MIN_OFF of 0 acts as 1. After reset release the first clock loads P from the applied
``PWM_PERIOD`` of that clock, and the counter starts at 0 in the next one.

A period start at which ``pwm_en_o`` is high, or at which the channel becomes
active, is the only one of the channel in that counter cycle. Until the
counter is next 0, the counter equalling the channel's offset starts no
period, even if the channel has been tri-stated by a kill or a phase fault in
the meantime. A period start at which the channel is and stays inactive does
not count, unless a stop arrives at its edge (see below), so an idle channel
whose offset input moves ahead still starts at the new offset in the same
counter cycle.

A duty word loaded at edge L governs the channel from the following clock.
The dither accumulator steps at every period start, active or not, and its
carry holds for the whole period. The skip decision is made at the rising
edge on the 16-bit word without the dither carry. The last high clock of a
pulse is decided one clock ahead, so a duty change that arrives during the
last high clock no longer extends the pulse.

``fine_o`` changes only at the edge that starts a pulse's last high clock. It
carries the fine code with the dither carry when the pulse ends at its duty
count, and 0 when the pulse was shortened by the period end, held out to
MIN_ON, or ended by an override. A kill or a phase fault that latches,
or an ``INSTALLED`` bit that clears, at the edge that starts a pulse's last
high clock gives that clock fine code 0, also where the duty count would end the
pulse in that clock, so the delay cell never stretches a pulse past the stop. The last high clock is at least MIN_OFF
clocks before the next period start, so in a period of P clocks the longest
pulse is P - MIN_OFF clocks with fine code 0. A rise needs MIN_OFF low
clocks before it, and MIN_OFF + 1 after a pulse whose fine code was not 0,
because the delay cell stretches that pulse into its first low clock. A
waiting rise is kept only while at least MIN_ON clocks would remain before
the period end less MIN_OFF. Otherwise the period is skipped. MIN_OFF applies
to every low time of ``pwm_o``, across tri-state, kill and fault too.

The period end in these rules is the channel's next period start. While it
lies in the same counter cycle, the offset is taken against the P that the
counter holds. While it lies in the next counter cycle, it is taken against
the P of the clock, which is the one the counter takes at the wrap unless a
later commit changes it first, and an offset at or above that P acts as
P - 1. The keep decision at a period start, the keep decision of a waiting
rise and the last-high decision of every clock of a pulse each use the period
end of their own clock, and L of the on-time rule is the length of the period
to that end.

``pwm_en_o`` is high while the channel is active for its period, while
``pwm_o`` is high, and for one clock after ``pwm_o`` falls, so the delay-cell
extension is driven. When switching stops, or a balance-stage tri-state
arrives, the channel becomes inactive at once, a pulse in progress ends at
the later of the next clock and MIN_ON clocks high with fine code 0, and
``pwm_en_o`` falls one clock after ``pwm_o``. The channel stays inactive until
its next period start, even if the cause goes away sooner, and it is active
again there if switching is allowed and the tri-state flag is low in that
clock. A kill, a phase fault or a cleared ``INSTALLED`` bit leaves the
channel inactive for the rest of its period, even if the cause goes away
sooner. A pulse that a kill ends keeps ``pwm_en_o`` high for the clock
after ``pwm_o`` falls even if the phase is faulted or not installed in the
same clock, because the kill ranks first.

A stop of a channel is a kill, a fault of its phase or the clearing of its
``INSTALLED`` bit. A stop arrives at the edge at which it latches, or the bit
clears, while no stop of the channel was present in the clock before. A stop
that arrives at an edge at which the channel would rise keeps ``pwm_o`` low at
that edge. This holds for every rise: at a period start, of a waiting rise
and of a fired channel. ``fine_o`` does not change at that edge, because no
pulse starts. ``pwm_en_o`` does not rise at any edge at which a stop arrives.
This includes a period start at which the channel would become active without
a pulse, for example with a duty word below MIN_ON x 128. Otherwise
``pwm_en_o`` changes as it would without the stop, so an enable that was high
stays high for the clock after an edge at which the channel would rise. From
the next edge the stop acts as in the override list. A period start at that
edge at which the channel would become active without the stop counts as one
at which it becomes active, although the stop leaves the channel inactive, so
it is the channel's one period start in that counter cycle, and like every
period start it steps the dither accumulator. A
period start in a clock in which a stop of the channel is present does not
make the channel active.

The cycle-by-cycle end flag, seen high at the edge that ends high clock n of
a pulse, makes clock n + 1 the last high clock if that is at least the
MIN_ON-th, and the pulse ends with fine code 0. If the flag falls before
MIN_ON the pulse runs to its normal end. Outside all-on the flag does not
suppress a rise, so a pulse that starts while it is high lasts exactly
MIN_ON. A flag, or a switch-off that is not a kill, that arrives in a
pulse's last high clock, which is already decided, changes neither that
pulse nor its fine code. With
both balance flags high the tri-state flag rules. ``dpwm_load`` is the
command strobe delayed by one clock.

Drop share
----------

When the number of phases in the active mask falls from n to m, with m of 1
or more, the current of each kept phase must rise from I / n to I / m, where I
is the total current. Every channel that is in the mask both in the clock
before the drop and in the clock of the drop raises its next period, the
first period start in or after the clock of the drop. The raise R, in fine
steps, is the on-time that lifts the phase current by I (n - m) / (n m)
through the phase inductance at the present Vin, plus a stretch term for a
period that the offset change lengthens or shortens:

.. code-block:: text

   R  = A + S
   A  = (B x G[n][m]) >> 12
   B  = min((IND x V x Ip) >> 14, 65535)
   V  = floor(1092267 / max(v, 64))
   Ip = max(Itot, 0)
   G[n][m] = T[m] - T[n]      T[k] = floor(4096 / k + 1/2),  k = 1 .. 8
   S  = ((D2 >> 2) x Z) >>> 8
   Z  = ((o_new - o_old) x Q) >>> 8

B is the on-time in fine steps that raises a phase current by I, because
L I / Vin / 93.75 ps = IND x Itot x 200 / (3 v) with IND in nH, Itot in
0.125 A and the Vin code v in 20 mV, and 1092267 is 2^14 x 200 / 3 rounded.
B is formed every clock from IND, V and the total current code Itot of three
clocks earlier, and the B of the clock of the drop is used, so I is the Itot
loaded at the edge 0 before the one that presents the drop. V is divided out
one bit per clock. A division starts every 16 clocks, in the first clock
after reset release and every 16th clock after it, from the Vin code of that
clock, and V takes its result 16 clocks after the start. V is 0 until the
first division ends.

o_old is the channel's held offset and o_new its offset input in the clock of
the drop (each at or above P acting as P - 1), also for a kept channel whose
``pwm_en_o`` is low in that clock. Such a channel takes its offset input every
clock, so its period is not stretched, but the formula applies to it as
written. Q = floor(2^16 / P) for the P
that the counter holds in the clock of the drop, and D2 is the channel's duty
word in the second clock after the drop. For a channel whose ``pwm_en_o`` is high in the
clock of the drop, S scales the duty word of a stretched period of P + d
clocks so that it still carries the phase current, and shrinks it for a
shortened one. The share A does not depend on the
length of the period, so the stretch multiplies the duty word alone.

From the fourth clock after its period start, the raised period uses the
raised word

.. code-block:: text

   W = min(max(D + 4R, 0), max(D, DMAX))

in place of the duty word in the on-time rule, where D is the duty word of
that clock and DMAX the applied ``DUTY_LIMIT.DMAX``. A raise therefore never
takes a pulse past DMAX, past the period less MIN_OFF, or below MIN_ON. The
last-high decisions made in the period start clock and in the three clocks
after it use D alone. The skip decision and the dither accumulator use D
without the raise.

Q is 0 in the clock in which the counter takes a new P and in the 12 clocks
after it, because it is divided out one bit per clock, so a drop in one of
those clocks gets no stretch term. After reset release Q is 0 until such a
division has ended. A later drop replaces R from the fourth clock after it,
in a period that is already raised too. A clock in which the count of the
mask rises cancels every raise that is pending and ends every raised period's
raise at once, so an add or an all-in presented before a kept channel's
raised period leaves nothing behind. A swap that keeps the count and a drop
to no phase raise nothing. A kept phase that rotation would swap out before
its raised period is protected by the dwell condition of the rotate rule of
the phase manager. A kept phase that is replaced because of a fault before
its raised period loses its raise.

Transient overrides
-------------------

While ``tre_allon`` is high, a channel is fired by all-on unless it has been
stopped since its last period start. A channel is stopped in every clock in
which a kill, a phase fault, a phase that is not installed, a switch-off, its
balance off flag or ``tre_alloff`` is present, and it stays stopped until a
period start at which none of them is present. A pulse that a switch-off or a
balance tri-state is already ending is not fired either. The active mask does
not matter, so shed phases fire too. A fired channel that is low rises at the
end of the first clock in which it has been low for at least MIN_OFF clocks
(MIN_OFF + 1 after a stretched falling edge) and its cycle-by-cycle end flag
is low, without waiting for its period start, unless a kill, a fault of its
phase or the clearing of its ``INSTALLED`` bit arrives at that edge (a stop,
see PWM timing).
A pulse that is already high continues unless its last high clock has been
decided. While the channel is fired, neither its duty word nor the period end
ends the pulse. The end flag still does, as in normal operation, and the pulse
ends no earlier than MIN_ON. Unlike normal operation, a fired channel never
rises while its end flag is high. A limited phase therefore stays low, with
``pwm_en_o`` high, until a sample of its current is back at or below
``OCP_PHASE.CBC``, and only then rises again. A channel whose flag is high
when all-on begins rises only after the flag falls. A period start while the
channel is fired steps the dither accumulator and takes the offset, the mask
and the run permission as usual, but it requests no rise of its own. ``pwm_en_o`` is high in every clock that follows
a clock in which the channel was fired, except after an edge at which such a
stop arrives, where it does not
rise.

When a channel stops being fired (``tre_allon`` falls, or the channel is
stopped), a pulse that was high while it was fired ends at the
later of the next clock and MIN_ON clocks high, with fine code 0, unless a
kill, a phase fault or the removal of the phase stops it, which ends it at
the next edge. The channel
is then in the state it would have had without the override. A phase that is
active for its period keeps ``pwm_en_o`` high (low side on) until its next
period start, and an inactive one is tri-stated one clock after ``pwm_o``
falls. The channel switches normally from its next period start, where a rise
that comes less than MIN_OFF clocks after the last falling edge waits as
usual. No second pulse follows in the period in which the override ended.

While ``tre_alloff`` is high every channel behaves as when switching stops:
it becomes inactive at once, a pulse in progress ends at the later of the
next clock and MIN_ON clocks high with fine code 0, ``pwm_en_o`` falls one
clock after ``pwm_o``, and the channel stays inactive until its first period
start at which ``tre_alloff`` is low.

The override starts at edge 1 of update S, so a fired channel that has been
low long enough rises at edge 2, and an all-off takes effect from edge 2.

Phase manager
=============

The phase manager chooses the phases that switch, places them in the slots
of the interleave and selects the coefficient bank. A set is an active mask
together with a slot for each phase in it. The count is the number of active
phases, and bank b serves b + 1 phases. With no phase active the count is 0
and the applied registers take bank 0.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``phmgr_mask``
     - the active mask of the presented set
   * - ``phmgr_count``
     - the number of phases in ``phmgr_mask``, also ``STATUS.COUNT``
   * - ``phmgr_offset``
     - the offset of each phase in coarse steps, 0 outside the mask
   * - ``phmgr_bank``
     - the count of the set that the next edge 0 applies (bank select)
   * - ``phmgr_no_phase``
     - high while no phase is installed and healthy
   * - ``phmgr_tmr_err``
     - high in the clock after a copy of a triplicated register differed

The healthy mask H is ``PHASE_CFG.INSTALLED`` less the phases whose
``PHASE_FAULT`` bit is set, and the idle mask I is H less the active mask M.
``phmgr_no_phase`` is registered every clock from H = 0.

The manager also takes ``regs_bank_hold`` from evr_regs, which is high while
a bank switch is put off (see Applied registers). The testbench may read
``regs_bank_hold`` of ``evr_top`` by name.

Slots and offsets
-----------------

Slot s, from 0 to count - 1, has the offset (s x P x R[count]) >> 16 coarse
steps, with P the ``PWM_PERIOD`` field as applied and R[n] = ceil(65536 / n).
A set that the manager builds anew puts its phases in slots in index order,
so the k-th active phase counted from index 0 takes slot k. Two changes work
in place instead and keep the count: the replacement of a faulted phase and
rotation. In both, one phase leaves the mask, one idle phase enters it, and
the entering phase takes the slot and the offset of the leaving one. After
them the slots no longer follow index order.

The offsets are computed in the background from the staged set (or, with
none, from the presented set) and P. The result is ready at an edge 0 when
that input was the same at this edge and at each of the two edges before it,
which is always the case for updates 16 clocks apart. Before the first
edge after reset the input counts as all zero. At an edge 0 with no set staged, a ready result replaces the presented
offsets, so a change of P reaches them at the first edge 0 that comes three
or more clocks after it. An in-place change works on the offsets as replaced
at that edge.

Staging and presenting
----------------------

Every change of the outputs happens at edge 0. A change of the count always
goes through an announce. At the edge 0 of the announce the manager stages
the new set and sets ``phmgr_bank`` to its count. At the next edge 0 the
staged set is presented: mask, count and offsets change together, and evr_regs
loads the applied bank registers from the bank that ``phmgr_bank`` selected
before that edge. The new bank and the new count therefore reach the loop at
the same edge, and the frame in between is used to recompute the integrators.
A new set that keeps the count is staged and presented the same way, with
``phmgr_bank`` unchanged. ``phmgr_bank`` equals ``phmgr_count`` except from an
announce to its present.
If the offsets of a staged set are not ready at the next edge 0, the present
waits for the first edge 0 at which they are.

A staged set is not presented at an edge 0 that sees ``regs_bank_hold``
high. The set then waits together with its bank switch, and both land at the
edge 0 after the first edge 2 that finds the new bank set repaired, so an
add or a drop still lands on the same update as its bank switch. This holds
for every staged set, the removal of a faulted phase included. The faulted
phase is tri-stated from the protection unit at once, so only the mask, the
count and the bank wait for the repair.

A set that waits is withdrawn, and the rules decide at that edge as if no set
had been staged, in these cases:

* a phase of the staged set is not in H, so a phase that faults during the
  wait never joins the mask;
* the set was not staged for a fault and a phase of M is not in H, so the
  faulted phase is handled at that edge;
* the set was not staged for a fault, its mask differs from H, and
  ``tre_active`` is high or an all-in request is pending, so no move by
  current lands during a transient override and the all-in set is staged
  without waiting for it.

A set staged for a fault is a set staged by the fault drop rule, or by the
fixed rule while a phase of M is not in H.

A removal by shedding or rotation reaches each channel at its next period
start in evr_dpwm, so a pulse in progress ends normally. When the count
falls, the kept channels raise their next on-time as described in Drop
share. A faulted phase is tri-stated by evr_dpwm directly from the
protection unit, before the manager removes it.

Decision at edge 0
------------------

At each edge 0 the manager takes the first of the following rules that
applies. Inputs are taken as sampled at that edge. An add is wanted when the
add flag is set or the count is 0, and the count is below the number of
phases in H. A drop is wanted when the drop flag is set and the count is
above 1.

.. list-table::
   :header-rows: 1

   * - Rule
     - Condition
     - Action
   * - present
     - a set is staged, its offsets are ready, and ``regs_bank_hold`` is low
     - present it; nothing else happens at this edge
   * - withdraw
     - a set is staged, ``regs_bank_hold`` is high, and one of the cases of
       Staging and presenting holds
     - drop the staged set and return ``phmgr_bank`` to the count; the rules
       below decide at this edge as if no set had been staged
   * - wait
     - a set is staged
     - nothing happens at this edge
   * - fixed
     - ``PHASE_CFG.MANAGE`` clear, or the run state is not REGULATE
     - the target is H in index order; stage it if it differs from the
       presented set in mask or in a slot
   * - replace
     - a phase of M is not in H, and I is not empty
     - in place: the lowest-index such phase leaves and the lowest-index
       phase of I enters
   * - fault drop
     - a phase of M is not in H, and I is empty
     - stage the phases of M that are in H, in index order
   * - all-in
     - an all-in request is pending
     - stage H in index order if it differs from M; the request is cleared
   * - add
     - ``tre_active`` low, D >= ``PH_TIMING.DWELL`` and an add wanted
     - stage M plus the lowest-index phase of I, in index order
   * - drop
     - ``tre_active`` low, D >= ``PH_TIMING.DWELL`` and a drop wanted
     - stage M less the phase in the highest slot (count - 1), in index
       order
   * - rotate
     - ``PHASE_CFG.ROTATE`` set, ``tre_active`` low, a rotation due,
       D >= ((P + 15) >> 4) + 1 with P the applied ``PWM_PERIOD`` field, and
       neither an add nor a drop wanted
     - in place, if the count is 1 or more and I is not empty: the leaving
       phase is the first phase of M after the rotation pointer in cyclic
       index order, and the entering phase is the first phase of I after the
       leaving one; the pointer takes the index of the leaving phase. The
       rotation timer restarts whether or not a swap took place

Moves by current therefore stop at one phase and at the number of healthy
phases, move one phase per announce, and hold while a transient override is
active. An all-in request outranks a move by current. A rotation never
lands on an edge that presents or stages a set, and a rotation that is due
then is made at the next edge 0 where no higher rule applies. At an edge
that withdraws a staged set the presented offsets are not replaced, and a
replacement at that edge works on them as they stand.

A swap in place restarts the dwell as a present does. The leaving phase
leaves Itot at once while the entering one starts near 0 A, and the dwell
gives S time to recover from that dip before a move by current. A rotation
that is due waits while an add or a drop is wanted. Otherwise its swap would
restart the dwell, and with ``PH_TIMING.ROTATE`` at or below
``PH_TIMING.DWELL`` the move would never be made. A rotation also waits until
D has passed one counter cycle of the PWM (the D condition of the rotate
rule), so that every channel kept by a drop has started its raised period
(see Drop share) before it can be swapped out.

Timers and flags
----------------

All of these are triplicated and reset to 0, except the rotation pointer,
which resets to N - 1.

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Rule
   * - staged set
     - N + 1
     - the mask of the staged set and a bit that is set while a set is
       staged; its slots follow index order and its count is
       ``phmgr_bank``
   * - staged for a fault
     - 1
     - loaded with the staged set, set when the set is staged for a fault
       (see Staging and presenting)
   * - dwell count D
     - 16
     - at each edge 0: 0 if a set is presented at that edge, a replacement
       or rotation swaps a phase at it, or the run state is not REGULATE,
       else D + 1, saturating at 65535
   * - rotation timer T
     - 16
     - at each edge 0: 0 if ``MANAGE`` or ``ROTATE`` is clear or the run
       state is not REGULATE, 0 when the rotate rule applies, else T + 1,
       saturating. A rotation is due when T + 1 >= ``PH_TIMING.ROTATE``
   * - rotation pointer
     - log2 N
     - index of the phase that last left by rotation
   * - filter difference X
     - 29
     - at each edge that follows an edge 0: (Itot << 15) - S, with Itot as
       loaded at that edge 0
   * - filter state S
     - 28
     - at each edge that follows by two an edge 0: S + (X >>> ``PH_FILTER``)
   * - add and drop flags
     - 1, 1
     - every clock: Y > ADD[n] and Y < DROP[n] of ``PH_THRESH[n]``, with
       n the presented count and Y = S >>> 15; both 0 for n = 0
   * - all-in request
     - 1
     - set by a ``tre_apply`` pulse or a DVID start; cleared at an edge 0
       where the all-in rule applies, and at every edge 0 where ``MANAGE``
       is clear or the run state is not REGULATE
   * - DVID flag U
     - 1
     - at each edge 0: the up condition as sampled there

S holds the filtered total current in two's complement with 15 fraction
bits, and the shifts are arithmetic, rounding toward minus infinity. The add
and drop levels are 13-bit two's complement total current codes like Itot.
A shift of 0 follows Itot exactly.

The up condition is run state REGULATE, ``ref_value`` below ``VID`` << 16
and ``DVID_SLEW`` above ``DVID_FAST``, all as applied. A DVID start is an
edge 0 at which the up condition holds and U is 0, so an upward ramp that is
fast enough requests all phases once, at the edge 0 that follows the one
at which the new ``VID`` is applied. A ``tre_apply`` pulse sampled at an edge 0 and a DVID
start at an edge 0 are both served at that edge if the all-in rule applies
there.

Transient events and DVID
-------------------------

After an all-in request the full set is announced at the first edge 0 where
the all-in rule applies and is presented at the next edge 0, and the
full-count bank lands on that same update, for a DVID ramp and for a
transient event alike. A set that waits for its bank switch when the request
arrives is withdrawn at that edge, so the all-in rule is not held up by a
move by current. If the switch to the full-count bank is put off, the full
set waits with it and both land at most two updates later (see Applied
registers), still on one update. During a transient override the
compensators hold, so the one recompute of that bank switch replaces the
held integrator and the command stays continuous at the hand-back. The
all-on of the transient engine fires every healthy phase in the meantime.
Phases are shed again by current after the dwell.

Run state and MANAGE
--------------------

Outside REGULATE, and with ``MANAGE`` clear, every installed healthy phase
switches in index order, so soft start, soft stop and a restart after hiccup
run with the fixed set. A change of ``MANAGE`` takes effect at the next
edge 0. Clearing it stages the fixed set if it differs from the presented
one, and setting it starts from the presented set, with moves after the
dwell. With ``MANAGE`` clear a phase OCP also latches ``FAULT.PHASE_OCP``.
After reset the presented set is empty, the first edge 0 stages the fixed
set and the second one presents it.

Protection and sequencing
=========================

The run-state sequencer and every fault latch are held in triplicated
registers voted per bit. Enable is the synchronized ``en_pin_i`` ANDed with
``CTRL.EN``, and the sequencer and the fault clears use it in the clock in
which either input reaches it. ``STATUS.ENABLE`` is that enable registered
once, so it follows a write of ``CTRL.EN`` and a change of the synchronized
pin one clock after the sequencer does.

Every ``FAULT`` bit except ``RPR`` is a shutdown bit, and while any shutdown
bit is set the PWM is killed. OVP, UVP, OCP and OT are hiccup bits while their
``FAULT_MODE`` bit is set. Every other shutdown bit, and those four with their
mode bit clear, are latching bits. In every clock the run state is decided
first by the bits as they stand after that clock's events and clears: FAULT
while a latching bit is set, otherwise HICCUP while a hiccup bit is set,
otherwise the sequencing below. A commit that changes ``FAULT_MODE`` while a
bit is set therefore moves the rail between FAULT and HICCUP.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Condition
   * - OFF
     - SOFT_START
     - enable high, no UVLO
   * - SOFT_START
     - REGULATE
     - reference equal to the target
   * - SOFT_START, REGULATE
     - SOFT_STOP
     - enable low
   * - SOFT_STOP
     - OFF
     - reference at zero
   * - SOFT_START, REGULATE, SOFT_STOP
     - OFF
     - UVLO, at once
   * - any
     - FAULT
     - a latching bit is set
   * - any
     - HICCUP
     - a hiccup bit is set and no latching bit
   * - HICCUP
     - SOFT_START or OFF
     - end of the hiccup wait (see Hiccup)
   * - FAULT, HICCUP
     - OFF
     - no shutdown bit set any longer

The loop runs (the integrator accumulates) and the phases switch in
SOFT_START, REGULATE and SOFT_STOP. ``STATUS.RUN`` encodes the states as OFF
0, SOFT_START 1, REGULATE 2, SOFT_STOP 3, HICCUP 4 and FAULT 5. The
unused codes 6 and 7 leave to OFF on the next clock, unless a shutdown bit
sends the rail to FAULT or HICCUP.

Every count below is of consecutive samples of the ADC concerned. A count
field below its minimum acts as the minimum.

.. list-table::
   :header-rows: 1

   * - Fault
     - Detection
     - Armed in
     - Action
   * - OVP
     - Vout > ``OV.LIMIT`` for ``OV.COUNT`` samples (min 1)
     - SOFT_START, REGULATE, SOFT_STOP
     - PWM low with the low sides on until Vout < ``OV_END``, then
       tri-state; latch or hiccup
   * - UVP
     - Vout < ``UV.LIMIT`` for ``UV.COUNT`` samples (min 2)
     - REGULATE
     - tri-state; latch or hiccup
   * - total OCP
     - Itot > ``OCP.LIMIT`` for ``OCP.COUNT`` updates (min 1)
     - running states
     - tri-state; latch or hiccup
   * - phase OCP
     - a phase's sample > ``OCP_PHASE.LIMIT`` for ``OCP_PHASE.COUNT`` of its
       samples (min 1)
     - running states
     - the phase is removed and its ``PHASE_FAULT`` bit set. With
       ``PHASE_CFG.MANAGE`` clear this also latches ``FAULT.PHASE_OCP``.
       With it set there is no rail fault, and ``FAULT.NO_PHASE`` follows
       only when no healthy phase is left
   * - over-temperature
     - temperature > ``OT.LIMIT`` for ``OT.COUNT`` samples (min 2);
       ``WARN.OT`` when a sample is above ``OT.WARN`` and the previous one
       was not. Each sample is compared once, with ``OT.WARN`` as it stands
       in the clock after its capture, so lowering ``OT.WARN`` below a
       steady temperature raises ``WARN.OT`` at the next sample. The first
       sample after reset counts as following one that was not above
     - always
     - tri-state; latch or hiccup
   * - Vin UVLO
     - Vin < ``UVLO.OFF`` for ``UVLO.COUNT`` samples (min 2); cleared by Vin
       > ``UVLO.ON`` for the same count
     - always, set from reset
     - stop switching; soft start again when cleared; never latched
   * - ADC fault
     - timeout, tag limit or cross-check
     - always
     - tri-state; latch
   * - configuration
     - both active copies and the signature of a set disagree
       (``regs_cfg_fault``)
     - always
     - tri-state; latch
   * - RPR
     - lock entered by the shadow voter, or rejection that persists outside
       lock (``rpr_lock_evt``)
     - always
     - ``FAULT.RPR`` set, ``fault_n_o`` low, regulation continues on the
       shadow; not a shutdown bit
   * - RPR stop
     - persistent rejection while locked (``rpr_stop``)
     - always
     - tri-state; latch
   * - no phase
     - no healthy phase left (``phmgr_no_phase`` high)
     - running states
     - tri-state; latch

During an OVP discharge each phase whose latest current sample falls below
-``OCP_NEG`` is tri-stated, and it is enabled again when its sample rises
above -``OCP_NEG``/2. This negative-limit state follows the samples whether
or not a discharge runs, so a discharge starts with a phase tri-stated if its
last sample below -``OCP_NEG`` has not yet been followed by one above the
re-enable level. Once Vout falls below ``OV_END`` every phase is tri-stated
until the fault is cleared.

A latched shutdown fault holds ``pwm_o`` low: the latch is set at the edge
that sees the last qualifying sample, and ``pwm_o`` is low after the next
edge, within two clocks of the latch. Shutdown faults clear only by a
write of one to their ``FAULT`` bit while enable is low, or by reset. A clear
written while enable is high is ignored. ``FAULT.RPR`` clears by a write of
one whatever the enable.

Power good is asserted in REGULATE once abs(Vout - DAC code) <=
``PGOOD.WINDOW`` has held for ``PGOOD.DELAY`` consecutive Vout samples. It
drops in the clock after a Vout sample leaves the window, after REGULATE is
left, or after any shutdown fault.

Detection timing
----------------

A sample is registered at the edge that samples its valid strobe and is
judged at the next edge, where a fault that it completes latches. Counters
saturate at 15 and
are held at zero while their fault is not armed. A run of phase OCP samples is
kept per phase, so samples of other phases in between do not break it. Total
OCP is judged once per update, at edge 3. A fault latch, the change of run
state it causes and the kill of the PWM all happen at the same edge, and the
run-state outputs change together with ``STATUS.RUN``. A clear is judged
against the enable in the clock of the write. If enable returns during
SOFT_STOP the ramp still runs to zero, and the sequencer then passes through
OFF to SOFT_START.

Power good counts only Vout samples taken while the run state is REGULATE
before and after the sampling edge. A difference equal to the window is
inside it, a delay of 0 acts as 1, and the comparison uses the DAC code of
the clock after the edge that samples the Vout strobe.

The OVP discharge starts at the latch if Vout is at or above ``OV_END``. A
shutdown fault other than ``FAULT.RETRY`` that latches at the same edge keeps
it from starting, and every phase is then tri-stated. It
ends when a Vout sample is below ``OV_END``, when OVP is cleared (also at the
end of a hiccup wait), or when another shutdown fault other than
``FAULT.RETRY`` latches, and it does not restart before OVP is cleared and
trips again. Only phases in the active mask hold their low side on,
because only they get fresh current samples. The mask is ``phmgr_mask`` as
the phase manager presents it, not the copy that evr_dpwm registers, so
``pwm_en_o`` of a phase follows the mask of the clock before each edge. A
faulted or uninstalled phase holds its low side on as well while that mask
holds it, because the kill ranks first in the override list. A phase's low
side comes on from the edge after the latch, so a phase whose ``pwm_en_o``
falls at the latch edge is tri-stated for that one clock. The re-enable level of the
negative limit is floor(-``OCP_NEG``/2).

The negative-limit state of a phase is updated at the edge that judges each
accepted current sample of that phase (one that answers a start or is a
repeat). A repeat is judged against the state that the sample it replaces
left. The sample is compared with ``OCP_NEG`` as applied in the clock after
its capture, so a new ``OCP_NEG`` acts from the first sample of each phase
captured at or after the edge 0 that applies it, and until then the phase
keeps its state, unlike the off flag of the balance stage. Reset leaves no
phase tri-stated by the negative limit, and a phase keeps its state until
its next accepted sample, in the active mask or not. From the edge after
the latch, while the discharge runs, ``pwm_en_o`` of a phase in the mask
follows the negative-limit state of the clock before each edge, as it
follows the mask. A sample therefore acts on ``pwm_en_o`` at the second edge
after its capture, or at the edge after the latch if that is later. A phase
whose pulse the kill ended keeps ``pwm_en_o`` high for the clock after
``pwm_o`` falls, whatever its negative-limit state, and follows that state
from the next edge.

The voter checks every update whatever the run state, so a lock entered in
soft start raises ``rpr_lock_evt`` as well, and the protection unit sets the
``RPR`` and ``RPR_STOP`` bits in whatever state the pulse arrives.

Hiccup
------

A hiccup bit trips by the same detection as in latch mode. Its ``FAULT`` bit
sets, the PWM is killed and, for OVP, the low-side discharge starts unless
another shutdown fault other than ``FAULT.RETRY`` latches at the same edge
(see Detection timing). If
``HICCUP_COUNT`` is below ``HICCUP.RETRIES`` at the trip, the rail enters
HICCUP. Otherwise ``FAULT.RETRY``, a latching bit, sets at the same edge and
the rail latches in FAULT. A ``HICCUP.RETRIES`` of 0 therefore makes the
first trip latch, as in latch mode but with ``FAULT.RETRY`` set.

While the rail is in HICCUP the hiccup bits stay set, the PWM stays killed
and the reference is held at zero. The wait ends at the first clock in which
both of these hold:

* at least ``HICCUP.WAIT`` update strobes (``adc_upd``) have come in earlier
  clocks of this stay in HICCUP, so that with a wait of 0 the wait can end in
  the first clock in HICCUP
* the latest Vout sample is at or below ``OV.LIMIT`` and the latest
  temperature sample at or below ``OT.LIMIT``, where a sample counts from
  the clock after the edge that registers it, as in every other detection

UVP and total OCP cannot be judged with the rail off, so they add no
condition. Both samples count as below their limits from reset until the
first one arrives.

At the edge that ends the wait every hiccup bit clears. With enable high and
no UVLO the rail restarts: the run state becomes SOFT_START, ``HICCUP_COUNT``
increments (saturating at 15) and ``WARN.HICCUP`` is pulsed. Otherwise the
run state becomes OFF and the count is unchanged. A fault in the soft start
of a retry, or at any later time, trips again under the same rule, so the
rail makes ``HICCUP.RETRIES`` restarts before it latches. A hiccup bit that
trips while the rail is already in HICCUP (only OT is armed there) sets its
bit without restarting the wait, and with the count at the limit it latches.

``HICCUP_COUNT`` counts restarts since it was last cleared, and a successful
retry does not clear it. A write of one to ``FAULT.OVP``, ``UVP``, ``OCP``,
``OT`` or ``RETRY`` that is accepted (enable low) clears the count, as does
reset. Once every set hiccup bit has been cleared this way, HICCUP ends at
once and the rail goes to OFF.

Event outputs
-------------

These nets of ``evr_top`` feed the fault log and the status registers. The
three event nets are registered pulses.

.. list-table::
   :header-rows: 1

   * - Net
     - Width
     - Content
   * - ``prot_fault_evt``
     - 11
     - bit i high in the clock after the edge at which ``FAULT`` bit i went
       from 0 to 1
   * - ``prot_phase_fault_evt``
     - N
     - bit k high in the clock after the edge at which ``PHASE_FAULT`` bit k
       went from 0 to 1
   * - ``prot_warn``
     - 3
     - high in the clock after the edge at which the temperature crossed
       above ``OT.WARN`` [0], UVLO set [1], or the rail restarted from
       HICCUP [2]
   * - ``prot_hiccup_count``
     - 4
     - ``HICCUP_COUNT``

A bit that is set again in the clock of its own clear does not go through 0
and gives no event.

Configuration
=============

Software writes the shadow set and then ``COMMIT``. The configuration is one
global set and nine bank sets (banks 0 to 7 and the derated set 8). Every set
is held as copy A, copy B and a 32-bit parallel signature of its words. In the
default build each bank set also holds the shadow-channel coefficients derived
from its KP, KI, KD, ALPHA and KAW words, in both copies and under the same
signature. The commit lands at edge 0 of the next update, when copies A and B
and the signatures load in one clock, except that it waits while a transient
override is active. A write to the shadow set while a commit is pending is
refused with ``pslverr`` and has no effect. A second ``COMMIT`` while one is
pending is ignored.

Signature
---------

The signature of a set is a 32-bit multiple-input signature register (MISR)
run over the words of the set in order. It starts from the seed 0xFFFFFFFF,
and each word w steps it as

   s' = ((s << 1) mod 2^32) XOR (s[31] ? 0x04C11DB7 : 0) XOR w

which is the primitive polynomial x^32 + x^26 + x^23 + x^22 + x^16 + x^12 +
x^11 + x^10 + x^8 + x^7 + x^5 + x^4 + x^2 + x + 1. Each word enters as the 32
bits that a read of its address returns from that set, with every undefined
bit 0, so a register that a build leaves out enters as 0. The signature is
the register value after the last word.

.. list-table::
   :header-rows: 1

   * - Set
     - Words in order
     - Count
   * - 0 (global)
     - 0x100 to 0x1AC in address order (VID to PH_THRESH[8])
     - 44
   * - 1 + b (bank b, b = 0 to 8)
     - KP, KI, KD, ALPHA, KAW, IMAX, IMIN, UMAX, UMIN; then, in the default
       build, the derived pairs of KP, KI, KD, ALPHA and KAW as read at
       0x700 + 0x20 b
     - 14 (9 in the minimal build)

The block keeps a signature of every shadow set, so the signatures are ready
when the commit lands. While the shadow set is refreshed it takes the stored
signature, and each shadow write then changes it by exactly what the write
changes in the signature of its set (a write to KP, KI, KD, ALPHA or KAW also
changes the derived pair). After a landing the stored signature of each set
therefore equals the signature of the words committed to it. The exception
is a derived pair whose two copies held the same wrong value: the landing
derives the pair afresh, and the next pass rewrites the signature as one
repair.

While no shadow write is waiting for a commit and no commit is pending, every
shadow word is rewritten each clock from copy A where copy A equals copy B,
so an upset in the single-copy shadow set is not carried into a later commit.
A word whose copies differ keeps its shadow value. The flag that records a
waiting write is triplicated.

Each shadow word of the global and bank sets also holds an even parity bit
over its defined bits. The bit is written with the word by a shadow write and
by the refresh. The parity of every shadow word is checked at the landing
edge, and a single upset in a shadow word or its parity bit while a write
waits or a commit is pending refuses the commit (see Refused commits)
instead of being committed into both copies.

Refused commits
---------------

A pending commit is judged at the edge at which it would land (edge 0 with
``tre_active`` low in the clock before). It is refused when either of these
holds for the shadow set:

* the minimum times do not fit in the period, that is ON + OFF > P, with
  P = max(``PWM_PERIOD[8:0]``, 32), ON = max(``PWM_MIN.MIN_ON``, 1) and
  OFF = max(``PWM_MIN.MIN_OFF``, 1), the values that the PWM would act on;
* a shadow word of any set fails its parity check.

At that edge a refused commit clears ``COMMIT.PENDING`` and the flag of a
waiting shadow write. It changes no copy, signature or applied word, does
not pulse ``regs_commit`` or ``regs_recompute`` and does not restart the
scrub pass. ``WARN.CFG_ERR`` sets at the next edge. Because the flag of a
waiting write is clear, the shadow set is refreshed from copy A from the
next clock, so every shadow write made since the last landing is discarded
and the shadow set reads the active set again. Software then writes its
changes again and commits. A set with ON + OFF equal to P is accepted.

Applied registers
-----------------

The loop and the protection never read the copies directly. They read applied
registers. At every edge 0 each applied word of the global set loads copy A
where copy A equals copy B, and otherwise keeps its value. An upset in one
copy therefore never reaches the loop, and an upset in an applied register
lasts one update.

The applied words of ``OV``, ``OCP``, ``OCP_PHASE``, ``ADC_CFG``,
``OV_END``, ``PHASE_CFG``, ``FF``, ``DUTY_LIMIT`` and ``INTEG_START`` are
triplicated and voted per bit, and each copy is rewritten with the voted word
at every clock. A single upset in one
of them would otherwise act before the next edge 0 reloads the word and
leave an effect that outlasts the update. The checks of the first four can
complete within one update (a count of 1, several samples of one phase per
update, or a timeout) and latch a fault. ``OV_END`` ends an OVP discharge,
which does not restart before OVP is cleared. ``PHASE_CFG`` tri-states a
phase whose ``INSTALLED`` bit clears at the next clock, which can cut its
pulse below MIN_ON, and the phase manager stages the change at the next
edge 0 (a replacement, a drop, or with ``MANAGE`` clear the full fixed set).
A copy that differs from the other two sets ``WARN.TMR``. The other applied
words feed checks that need at least two samples, which span two updates,
or no check that latches, and their effects end with the update.

The main compensator and both shadow channels read the applied words listed
below. An upset in a single copy of one of them would move all three alike,
so the voter would raise no violation. Each is therefore triplicated and
voted per bit, in the applied and, for the bank words, also in the next-value
register, and an upset in one copy is masked. The coefficient words go to the
main compensator only and the derived pairs to the shadow channels only, so
an upset there parts the main result from the bounds and is judged by the
voter.

.. list-table::
   :header-rows: 1

   * - Word
     - Fields read by both
     - Register of one copy (under ``u_regs.u_cfg``), bit n = n-th defined bit
   * - ``DUTY_LIMIT``
     - DMIN, DMAX
     - ``g_global[7].g_voted.u_applied.u_copy0.q``, DMIN top bit 15, DMAX top
       bit 31
   * - ``FF``
     - VIN_NOM, EN
     - ``g_global[8].g_voted.u_applied.u_copy0.q``, VIN_NOM top bit 9, EN bit 10
   * - ``INTEG_START``
     - the start value
     - ``g_global[22].g_voted.u_applied.u_copy0.q``, sign bit 17
   * - IMAX of the bank
     - ``cfg_imax``, ``cfg_next_imax``
     - ``g_applied[5].g_voted.u_applied.u_copy0.q`` and
       ``g_applied[5].g_voted.u_next.u_copy0.q``, sign bit 17
   * - IMIN of the bank
     - ``cfg_imin``, ``cfg_next_imin``
     - ``g_applied[6].g_voted.u_applied.u_copy0.q`` and
       ``g_applied[6].g_voted.u_next.u_copy0.q``, sign bit 17
   * - UMAX of the bank
     - ``cfg_umax``
     - ``g_applied[7].g_voted.u_applied.u_copy0.q`` and
       ``g_applied[7].g_voted.u_next.u_copy0.q``, top bit 15
   * - UMIN of the bank
     - ``cfg_umin``
     - ``g_applied[8].g_voted.u_applied.u_copy0.q`` and
       ``g_applied[8].g_voted.u_next.u_copy0.q``, top bit 15

The other copies are ``u_copy1`` and ``u_copy2``. The registers that select
the bank (the selected set, the set of the next words, the set of the
applied words), the update strobes at edges 1 and 2, the landed flag,
``regs_recompute`` and ``regs_bank_hold`` are triplicated too, because the
main compensator, the shadow channels and the phase manager follow them.

A copy of an applied or next word in the table, or of one of these bank
registers, that differs from the other two sets ``WARN.TMR``, as for the
global words above. Every copy is rewritten with the voted value at each
clock, so a single upset is seen for one clock and sets the bit once, at
the edge after that clock.

The applied bank words (the nine bank words and, in the default build, the
derived pairs, which give ``cfg_skp_lo``, ``cfg_skp_up`` and the like) come
from one selected set and load through a next-value register.

#. At edge 1 the set for the next edge 0 is selected. It is set 8 while
   ``rpr_lock`` is high, and otherwise bank ``phmgr_bank`` - 1, where a
   count of 0 takes bank 0 and a count above 8 takes bank 7.
#. At edge 2, if copy A equals copy B in every word of the selected set
   (the derived pairs included), every next word loads copy A of the
   selected set. Otherwise every next word loads the applied word that it
   will replace, and the set that the next words come from stays the set of
   the applied words.
#. At the next edge 0 the applied bank words load the next words.

A bank switch to a set whose copies differ in any word is therefore put off
as a whole. The applied words stay those of the old set, and the switch is
made at the first edge 2 after the scrubber has repaired the set, with
``regs_recompute``. The main words and the derived pairs always come from
one set.

``regs_bank_hold`` loads at every edge 2. It is high when the selected set
differs from the set of the applied bank words and the copies of the
selected set differ in any word, that is, when the switch is put off, and
low otherwise. It keeps its value until the next edge 2 and resets to 0. It
is triplicated with the other bank registers, as is the set selected at the
last edge 2.

An edge 2 that puts a switch off restarts the scrub pass at the first word
of the selected set (see Scrub), unless the edge 2 before it put off a switch
to the same set. With one upset the selected set is then rewritten 17 clocks
after that edge 2 in the default build (14 words and 3 clocks) and 12 clocks
after it in the minimal build (9 words and 3 clocks). The switch is made at
the first edge 2 that comes 18 (minimal build 13) or more clocks after the
one that put it off, and it lands at the edge 0 after that.

The phase manager does not present a staged set at an edge 0 that sees
``regs_bank_hold`` high (see Staging and presenting), so an add or a drop
waits together with its bank switch, and the new count and the new bank
land on the same update once the set has been repaired. The wait is longest
when the spacing of the update that follows the put-off edge 2 is just too
short for the rewrite. The edge 2 that makes the switch is then the second
after the one that put it off, at most 40 clocks (17 + 23) after it in the
default build and 35 clocks (12 + 23) in the minimal build. The table gives
the wait with one upset over the spacing of 9 to 23 clocks (see Update
spacing).

.. list-table::
   :header-rows: 1

   * - Build
     - Edge 2 that makes the switch
     - Updates late
     - At updates 16 clocks apart
   * - default
     - 18 to 40 clocks after the put-off edge 2
     - 1 or 2
     - 32 clocks, 2 updates
   * - minimal
     - 13 to 35 clocks after the put-off edge 2
     - 1 or 2
     - 16 clocks, 1 update

The count and the bank therefore land together at most two updates later
than they would have without the upset. A commit that lands in the meantime
loads both copies and ends the wait at its next edge 2. A second upset in
the set after the restarted pass has read the word is found by a later
normal pass (see Scrub).

The removal of a faulted phase waits in the same way when it lowers the
count (the fault drop rule, or the fixed rule with a faulted phase). The
faulted phase is tri-stated from the protection unit at once, so during the
wait the remaining phases switch with the mask, the count and the bank of the
old count. A replacement of a faulted phase by an idle one keeps the count
and the bank.

A pending commit waits while ``tre_active`` is high in the clock before an
edge 0 and lands at the hand-back update, which is the first edge 0 with
``tre_active`` low. A bank change does not wait for the hand-back, so an add
or a drop lands on the same update as its bank switch also during an
override.

``regs_recompute`` rises at edge 2 of an update at which the next words load
from the selected set, when that set differs from the set that the applied
bank words came from or when a commit has landed since the next words last
loaded from the copies, and it falls at the next edge 0. While it is high,
``cfg_next_kp``, ``cfg_next_imax``, ``cfg_next_imin``, ``cfg_next_skp_lo``
and ``cfg_next_skp_up`` hold the fields of the next words, which are exactly
the values that the next edge 0 loads if it is not held. Because applied
words load from the copies as they stood before edge 0, a commit reaches the
compensator, the shadow channels and the protection one update after it
lands, and the compensators recompute their integrators in the update between.

Scrub
-----

The scrubber reads one word of copy A and one of copy B every clock, walking
set 0 to set 9 in the word order of the signature and starting again after
the last word. A pass takes 170 clocks in the default build and 125 in the
minimal build. Each copy of a set is compacted into its own MISR with the
seed and step above. When the last word of a set is compacted, the two
results are compared with the stored signature of the set.

.. list-table::
   :header-rows: 1

   * - Copy A
     - Copy B
     - Action
   * - agrees
     - agrees
     - none
   * - agrees
     - disagrees
     - copy B of the whole set is rewritten from copy A, one repair
   * - disagrees
     - agrees
     - copy A of the whole set is rewritten from copy B, one repair
   * - disagrees, equal to copy B
     - disagrees, equal to copy A
     - the stored signature is rewritten, one repair
   * - disagrees
     - disagrees, and the copies differ
     - ``regs_cfg_fault``; nothing is rewritten

A repair pulses ``regs_scrub_repair``, which sets ``WARN.SCRUB`` and counts in
``SCRUB_REPAIRS``. ``regs_cfg_fault`` latches ``FAULT.CFG`` in the protection
unit. Word k of the pass (counting from 0 over all sets) is read at the edge
k + 1 clocks after the pass starts, and the rewrite of a set whose last word is
read at edge t happens at edge t + 3. Each pulse is high in the clock that
ends with that edge. A commit landing restarts the pass: word 0 is read at the
first edge after the landing edge, and the results of words read before the
landing are dropped. After reset the pass starts as after a landing at the
edge that releases the core.

An edge 2 that puts a bank switch off restarts the pass in the same way at
the first word of the selected set (see Applied registers). Word j of that
set is read at the edge j + 1 clocks after that edge 2, and the pass then
goes on to the end and starts again at set 0. A rewrite or a fault that
words read up to that edge 2 would give after it is dropped, and a rewrite at
that edge 2 itself is kept.

An upset is found at the end of the first pass over its set that starts
after it, so a word whose copies differ keeps its applied value for at most
two passes and three clocks. Each restart at a put-off switch in that time
can skip the set once and add one pass to this bound.

Deposited upsets
----------------

The bound checker allows the deposits of the unit and top-level upset tests
when they are made after a falling edge of ``clk``, because it compares the
shadow, applied and next words at the falling edge after the edge that loads
them.

.. list-table::
   :header-rows: 1

   * - Deposit into
     - Allowed
   * - a shadow word of a clean set
     - differs from copy A until the next rising edge, which refreshes it
   * - a shadow word or its parity bit while a write waits or a commit is
       pending
     - the next landing edge refuses the commit
   * - an applied word
     - made in the clock after edge 0, it lasts until the next edge 0, which
       reloads it
   * - one copy of a triplicated applied or next word
     - never seen at the output, and rewritten at the next rising edge
   * - copy A, copy B or a stored signature
     - differs until the scrubber rewrites it; not in the clock of a landing
       or a rewrite of its set

Other rules
-----------

Reads of committed addresses return the shadow set, and reads of the derived
pairs at 0x700 return copy A. While a commit is pending every write in 0x100
to 0x7FC is refused, whether or not the address is mapped. A ``COMMIT``
written in the clock of an update boundary lands at the next boundary. The
commit-pending flag, ``CTRL.EN`` and the flag of a waiting shadow write are
triplicated, and a mismatch in any of them sets ``WARN.TMR``.

``pslverr`` and ``prdata`` are decoded in the access phase, and ``prdata`` is
0 outside the access phase of a read. A write to ``FAULT`` or
``PHASE_FAULT`` reaches the protection unit in the clock after the access
edge, where it is judged against the enable.

Telemetry and live status
-------------------------

``regs_tlm_rd`` is high in the access phase of a read of 0x084 to 0x0C8 or
0xC00 to 0xC7C that is not refused, and ``prdata`` then carries
``tlm_rdata``. A write with bit 8 set to ``TLM_CTRL`` pulses
``regs_tlm_clear`` in the clock after the access edge. The telemetry takes
the pulse as a clear at that access edge, so an update whose edge 0 is the
access edge still counts. ``cfg_tlm_window`` is
``TLM_CTRL.WINDOW``, which is live and not committed.

.. list-table::
   :header-rows: 1

   * - Register bit
     - Source
   * - ``HICCUP_COUNT``
     - ``prot_hiccup_count``, read live
   * - ``STATUS.LOCK``
     - ``rpr_lock``, read live
   * - ``STATUS.OVERRIDE``
     - ``tre_active``, read live
   * - ``WARN.VIOLATION``, ``WARN.REJECT``, ``WARN.ROLLBACK``
     - pulses ``rpr_violation``, ``rpr_reject``, ``rpr_rollback_evt``
   * - ``WARN.TRANSIENT``
     - pulse ``tre_warn``
   * - ``WARN.HICCUP``
     - pulse ``prot_warn[2]``
   * - ``WARN.SCRUB``
     - pulse ``regs_scrub_repair``
   * - ``WARN.TMR``
     - ``rpr_tmr_err``, besides the mismatches of the other triplicated
       registers
   * - ``WARN.STATE``
     - pulse ``pid_state_err``
   * - ``WARN.CFG_ERR``
     - a refused commit (see Refused commits)

A ``WARN`` bit sets at the edge after the clock of its pulse.

Register map
============

All registers are 32 bits wide. Undefined bits read 0 and ignore writes.
Access types: RW read-write, RO read-only (writes ignored), W1C write one to
clear, WO write-only (reads 0 except where stated). An address that is not
listed answers with ``pslverr``, and so does a misaligned address.
Registers of units that a build leaves out read 0 and ignore writes.

Live registers
--------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x45565201
     - identification
   * - 0x004
     - BUILD
     - RO
     - build
     - [3:0] PHASES, [4] HAS_RPR, [5] HAS_TRE
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] EN software enable
   * - 0x00C
     - COMMIT
     - WO, read [0]
     - 0
     - write [0] GO requests a commit; read [0] PENDING
   * - 0x010
     - STATUS
     - RO
     - 0x20
     - [2:0] RUN, [3] PGOOD, [4] ENABLE, [5] UVLO, [6] PENDING, [7] LOCK,
       [8] DISCHARGE, [9] OVERRIDE, [15:12] COUNT, [23:16] MASK
   * - 0x014
     - FAULT
     - W1C
     - 0
     - [0] OVP, [1] UVP, [2] OCP, [3] PHASE_OCP, [4] OT, [5] ADC, [6] CFG,
       [7] RPR, [8] RPR_STOP, [9] NO_PHASE, [10] RETRY
   * - 0x018
     - WARN
     - W1C
     - 0
     - [0] ERR_REPEAT, [1] VOUT_REPEAT, [2] VIN_REPEAT, [3] IPH_REPEAT,
       [4] TEMP_REPEAT, [5] ERR_RAIL, [6] RANGE, [7] TAG, [8] OT, [9] UVLO,
       [11] SCRUB, [12] VIOLATION, [13] REJECT, [14] ROLLBACK, [15] TMR,
       [16] TRANSIENT, [17] HICCUP, [18] STATE, [19] CFG_ERR. Bit 10 is
       reserved and reads 0
   * - 0x01C
     - IRQ_FAULT_EN
     - RW
     - 0
     - [10:0] interrupt enable per FAULT bit
   * - 0x020
     - IRQ_WARN_EN
     - RW
     - 0
     - [19:0] interrupt enable per WARN bit
   * - 0x024
     - PHASE_FAULT
     - W1C
     - 0
     - [N-1:0] phase removed by phase OCP; clears like a shutdown fault
   * - 0x028
     - ADC_CAUSE
     - RO
     - 0
     - [0] ERR_TMO, [1] VOUT_TMO, [2] VIN_TMO, [3] IPH_TMO, [4] TEMP_TMO,
       [5] TAG, [6] XCHECK. A cause enters at the edge after the clock in
       which it is raised, together with ``FAULT.ADC``. The register clears
       at the edge after the one at which ``FAULT.ADC`` clears, and a cause
       that enters at that edge is kept
   * - 0x030
     - ERR
     - RO
     - 0
     - latest error code, sign-extended
   * - 0x034
     - VOUT
     - RO
     - 0
     - [11:0] latest Vout code
   * - 0x038
     - VIN
     - RO
     - 0
     - [9:0] latest Vin code
   * - 0x03C
     - IOUT
     - RO
     - 0
     - total current, sign-extended
   * - 0x040
     - TEMP
     - RO
     - 0
     - [9:0] latest temperature code
   * - 0x044
     - DAC
     - RO
     - 0
     - [11:0] DAC code
   * - 0x048
     - DUTY
     - RO
     - 0
     - [15:0] latest main command, loaded at edge 7 (one clock after
       ``pid_duty_s6``)
   * - 0x04C
     - REF
     - RO
     - 0
     - [27:0] reference R
   * - 0x050 + 4k
     - IPHk
     - RO
     - 0
     - latest current sample of phase k, sign-extended, k < N
   * - 0x070
     - HICCUP_COUNT
     - RO
     - 0
     - [3:0] hiccup restarts since the last clear

``irq_o`` is high while any ``FAULT`` bit with its enable set or any ``WARN``
bit with its enable set is high, one clock after the bit changes.

Telemetry
---------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x080
     - TLM_CTRL
     - RW
     - 0x8
     - [3:0] WINDOW k, averages over 2^k updates; [8] CLEAR, write one to
       clear averages, peaks and energy (reads 0)
   * - 0x084
     - VOUT_AVG
     - RO
     - 0
     - [11:0] Vout average, Vout code units
   * - 0x088
     - IOUT_AVG
     - RO
     - 0
     - [12:0] total current average, sign-extended
   * - 0x08C
     - POUT_AVG
     - RO
     - 0
     - [23:0] output power average, Vout code x current code
   * - 0x090
     - VOUT_PEAK
     - RO
     - 0
     - [11:0] highest Vout since clear
   * - 0x094
     - IOUT_PEAK
     - RO
     - 0
     - [12:0] highest total current since clear, sign-extended
   * - 0x098
     - POUT_PEAK
     - RO
     - 0
     - [23:0] highest power product since clear
   * - 0x09C
     - ENERGY_LO
     - RO
     - 0
     - energy accumulator bits [31:0]
   * - 0x0A0
     - ENERGY_HI
     - RO
     - 0
     - [15:0] energy accumulator bits [47:32] as latched by the last read of
       ENERGY_LO
   * - 0x0A4
     - TIMESTAMP
     - RO
     - 0
     - update counter, wraps
   * - 0x0A8
     - LOG_STATUS
     - RO
     - 0
     - [3:0] next log slot, [8:4] entries written (saturates at 16)
   * - 0x0AC
     - UPSET_PROT
     - RO
     - 0
     - TMR mismatches seen in the protection unit
   * - 0x0B0
     - UPSET_PHMGR
     - RO
     - 0
     - TMR mismatches seen in the phase manager
   * - 0x0B4
     - UPSET_RPR
     - RO
     - 0
     - TMR mismatches seen in the shadow voter
   * - 0x0B8
     - SCRUB_REPAIRS
     - RO
     - 0
     - copies or signatures rewritten by the scrubber
   * - 0x0BC
     - VIOLATIONS
     - RO
     - 0
     - main commands outside valid bounds
   * - 0x0C0
     - REJECTIONS
     - RO
     - 0
     - bound pairs rejected
   * - 0x0C4
     - ROLLBACKS
     - RO
     - 0
     - rollbacks that raised ``WARN.ROLLBACK``
   * - 0x0C8
     - LOCKS
     - RO
     - 0
     - entries into lock
   * - 0xC00 + 8i
     - LOG_TIME[i]
     - RO
     - 0
     - timestamp of log entry i, i < 16
   * - 0xC04 + 8i
     - LOG_CAUSE[i]
     - RO
     - 0
     - [10:0] FAULT bits that latched, [23:16] PHASE_FAULT bits that latched

Samples and pipeline
~~~~~~~~~~~~~~~~~~~~

Every update feeds the telemetry, whatever the run state. At edge 1 the
telemetry takes V, the Vout code held in the clock after edge 0, and I, the
total current Itot loaded at edge 0. The power product is P = V x I, and a
negative I gives P = 0, so P is an unsigned 24-bit value. The registers move
at these edges of the update:

.. list-table::
   :header-rows: 1

   * - Edge
     - Registers
   * - 0
     - ``TIMESTAMP``
   * - 2
     - ``VOUT_PEAK``, ``IOUT_PEAK``
   * - 3
     - ``VOUT_AVG``, ``IOUT_AVG``, ``POUT_PEAK``, energy pre-accumulator
   * - 4
     - ``POUT_AVG``, energy register

Averages
~~~~~~~~

The averages are block averages. A window starts at the first update after
reset or clear, and each later window starts at the update after the last one
closed. The window length k is taken from ``TLM_CTRL.WINDOW`` at edge 2 of
the first update of the window, so a change of ``WINDOW`` applies from the
next window. Every value from 0 to 15 is valid. When the 2^k-th sample of a
window has been summed, each average loads the sum of the window shifted
right by k, which rounds toward minus infinity (an arithmetic shift for the
current). An average holds its value until the next window closes and reads
0 until the first window after reset or clear has closed.

Peaks
~~~~~

The first update after reset or clear loads each peak, and every later update
loads the sample where it is larger. Vout and power compare unsigned and the
current compares signed, so ``IOUT_PEAK`` can be negative. A peak reads 0
until its first update.

Energy
~~~~~~

At edge 3 of every update P is added into a 24-bit fractional
pre-accumulator. Its carry, at most one per update, increments the 48-bit
energy register at edge 4. One register LSB is therefore 2^24 x 62.5 uJ/s x
48 ns, about 50.3 uJ, and at 360 W the register wraps after more than a
year. Because P is never negative, reverse current adds nothing, and the
register only counts up until it wraps at 2^48.

A read of ``ENERGY_LO`` returns bits [31:0] and copies bits [47:32] into the
half that ``ENERGY_HI`` returns, in the same clock, so a read of ``ENERGY_LO``
followed by ``ENERGY_HI`` gives one consistent 48-bit value. ``ENERGY_HI``
reads 0 until the first read of ``ENERGY_LO``.

Clear
~~~~~

A write of one to ``TLM_CTRL.CLEAR`` takes effect at the edge that ends its
access phase. It sets the averages, the peaks, the window, the
pre-accumulator, the energy register and the latched ``ENERGY_HI`` half to 0.
An update contributes after the clear only if its edge 0 is at or after that
edge. Updates whose edge 0 came earlier are dropped from every register they
had not yet reached. ``TIMESTAMP``, the fault log and the counters are cleared
only by reset.

Fault log
~~~~~~~~~

``TIMESTAMP`` counts edge 0 of every update from reset and wraps at 2^32.
The log holds 16 entries. In every clock in which one or more ``FAULT`` or
``PHASE_FAULT`` bits latch, one entry is written at the next edge into the
slot that ``LOG_STATUS`` names. It holds the bits that latched in that clock
and the ``TIMESTAMP`` value that a read in that clock returns. Faults that
latch in one clock therefore share one entry, and faults in consecutive
clocks take one entry each. The slot then steps by one, from 15 back to 0,
and the entry count steps up to 16. Once 16 entries are written each new
entry overwrites the oldest. An entry that has not been written since reset
reads 0.

Upset and event counters
~~~~~~~~~~~~~~~~~~~~~~~~

Each counter is 32 bits wide, steps by one at every edge that samples its
source high, and stops at 0xFFFFFFFF. A mismatch that persists for several
clocks therefore counts once per clock.

.. list-table::
   :header-rows: 1

   * - Counter
     - Source
   * - ``UPSET_PROT``
     - a TMR register of evr_prot disagrees with its copies
   * - ``UPSET_PHMGR``
     - a TMR register of evr_phmgr disagrees with its copies
   * - ``UPSET_RPR``
     - a TMR register of the shadow voter disagrees with its copies
   * - ``SCRUB_REPAIRS``
     - the scrubber rewrote a copy or a signature
   * - ``VIOLATIONS``
     - a main command lay outside valid bounds
   * - ``REJECTIONS``
     - a bound pair was rejected
   * - ``ROLLBACKS``
     - ``rpr_rollback_evt``, a rollback that raised ``WARN.ROLLBACK``. The
       rollback of a lock exit raises none and is not counted, unless a
       state-error repair joins it
   * - ``LOCKS``
     - the loop entered lock (``rpr_lock_evt`` together with ``rpr_lock``,
       so a persistent rejection outside lock is not counted)

In the minimal build the shadow sources are absent, and ``UPSET_RPR``,
``VIOLATIONS``, ``REJECTIONS``, ``ROLLBACKS`` and ``LOCKS`` read 0.

Every telemetry register is read from its present value, so a read in the
clock in which a register changes returns the value before the change. This
holds for the averages, peaks, energy, ``TIMESTAMP``, ``LOG_STATUS``, the log
entries and the counters.

Committed global set
--------------------

These registers are written in the shadow set and take effect through a
commit. The reset value is that of the shadow set and of both active copies.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x100
     - VID
     - 1500
     - [11:0] target DAC code (0.75 V)
   * - 0x104
     - DVID_SLEW
     - 62915
     - [17:0] reference step per update in REGULATE (10 mV/us)
   * - 0x108
     - SS_SLEW
     - 31457
     - [17:0] soft-start step per update (5 mV/us)
   * - 0x10C
     - SD_SLEW
     - 31457
     - [17:0] soft-stop step per update (5 mV/us)
   * - 0x110
     - LOADLINE
     - 0
     - [8:0] droop resistance, 1/1024 mOhm per LSB
   * - 0x114
     - PWM_PERIOD
     - 0x006401A0
     - [8:0] switching period in coarse steps, [25:16] IND phase inductance,
       1 nH per LSB (100 nH)
   * - 0x118
     - PWM_MIN
     - 0x0A0A
     - [7:0] MIN_ON, [15:8] MIN_OFF, coarse steps
   * - 0x11C
     - DUTY_LIMIT
     - 0xCB000000
     - [15:0] DMIN, [31:16] DMAX duty words
   * - 0x120
     - FF
     - 0x10258
     - [9:0] VIN_NOM Vin code (12.0 V), [16] EN
   * - 0x124
     - OV
     - 0x20708
     - [11:0] LIMIT Vout code (0.9 V), [19:16] COUNT
   * - 0x128
     - OV_END
     - 200
     - [11:0] Vout code that ends the OVP discharge (0.1 V)
   * - 0x12C
     - UV
     - 0x204B0
     - [11:0] LIMIT Vout code (0.6 V), [19:16] COUNT
   * - 0x130
     - OCP
     - 0x20C80
     - [12:0] LIMIT total current code (400 A), [19:16] COUNT
   * - 0x134
     - OCP_PHASE
     - 0x168301B8
     - [9:0] LIMIT phase current code (55 A), [19:16] COUNT, [29:20] CBC
       cycle-by-cycle limit, phase current code (45 A)
   * - 0x138
     - OCP_NEG
     - 200
     - [9:0] negative phase current limit magnitude (25 A)
   * - 0x13C
     - OT
     - 0x226C0294
     - [9:0] LIMIT (125 degC), [25:16] WARN (115 degC), [31:28] COUNT
   * - 0x140
     - UVLO
     - 0x21C20190
     - [9:0] OFF (8.0 V), [25:16] ON (9.0 V), [31:28] COUNT. OFF above ON
       is not allowed, because both conditions would then hold on one
       sample. The commit is not refused, and with Vin between the two the
       UVLO state then changes after every ``UVLO.COUNT`` samples
   * - 0x144
     - PGOOD
     - 0x68003C
     - [11:0] WINDOW Vout codes (30 mV), [27:16] DELAY Vout samples
   * - 0x148
     - ADC_CFG
     - 0x0800840C
     - [4:0] TIMEOUT clocks, [11:8] TAG_LIMIT, [19:12] XCHK_TOL error
       LSBs, [27:24] XCHK_COUNT
   * - 0x14C
     - ADC_REPEAT
     - 1024
     - [15:0] repeated samples before a repetition warning
   * - 0x150
     - FAULT_MODE
     - 0
     - hiccup instead of latch, per FAULT bit: [0] OVP, [1] UVP, [2] OCP,
       [4] OT
   * - 0x154
     - HICCUP
     - 0x35161
     - [15:0] WAIT updates (1 ms), [19:16] RETRIES
   * - 0x158
     - INTEG_START
     - 0
     - [17:0] integrator start value, signed duty LSB
   * - 0x15C
     - PHASE_CFG
     - 0x4FF
     - [7:0] INSTALLED, [8] MANAGE, [9] ROTATE, [10] BALANCE, [11] DIODE
   * - 0x160
     - PH_TIMING
     - 0x51610823
     - [15:0] DWELL updates (100 us), [31:16] ROTATE updates (1 ms)
   * - 0x164
     - PH_FILTER
     - 4
     - [3:0] total-current filter shift
   * - 0x168
     - DVID_FAST
     - 125829
     - [17:0] upward slew above which all phases are brought in (20 mV/us)
   * - 0x16C
     - BAL
     - 0xA083D
     - [5:0] LIMIT trim in 1/1024 (6%, at most 61), [11:8] GAIN shift of
       the proportional trim, [19:16] IGAIN shift of the integral trim (0
       turns the integral off)
   * - 0x170
     - DE
     - 0
     - [9:0] diode-emulation current level, phase current code
   * - 0x174
     - TRE_APPLY
     - 0x182014
     - [8:0] LEVEL error code, [15:9] LAG error code added to LEVEL during a
       fast upward ramp, [24:16] SLOPE two-sample error change
   * - 0x178
     - TRE_RELEASE
     - 0x180028
     - [8:0] LEVEL, [24:16] SLOPE, as magnitudes of an overshoot
   * - 0x17C
     - TRE_EXIT
     - 0x80008
     - [8:0] APPLY exit level, [24:16] RELEASE exit level
   * - 0x180
     - TRE_TIME
     - 0x640050
     - [11:0] APPLY maximum clocks, [27:16] RELEASE maximum clocks
   * - 0x184
     - TRE_CFG
     - 0x5000040
     - [11:0] BLANK updates after hand-back, [16] EN, [31:24] GAIN preset
       gain, 1/256 duty LSB per total current code
   * - 0x188
     - RPR_GUARD
     - 0xC000040
     - [15:0] GUARD duty LSB, [31:16] WIDTH limit duty LSB
   * - 0x18C
     - RPR_CFG
     - 0x84000410
     - [7:0] FINE band duty LSB, [15:8] REJECT limit updates,
       [27:16] RELOCK window updates, [31] EN
   * - 0x190 + 4(n-1)
     - PH_THRESH[n]
     - ADD 240n, DROP max(0, 240(n-1) - 80)
     - [12:0] ADD level to go from n to n+1 phases, [28:16] DROP level to
       go from n to n-1, total current codes, n = 1 to 8

Coefficient banks
-----------------

Bank b (0 to 7) serves b + 1 active phases. Set 8 is the derated set used in
lock. Set s starts at 0x400 + 0x40 s and holds nine words. Offsets 0x24 to
0x3C of each set are not mapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Format
   * - 0x00
     - KP
     - by set
     - [17:0] Q12.6
   * - 0x04
     - KI
     - by set
     - [17:0] Q4.14
   * - 0x08
     - KD
     - by set
     - [17:0] Q12.6
   * - 0x0C
     - ALPHA
     - by set
     - [17:0] Q1.17
   * - 0x10
     - KAW
     - 1638 (0.10)
     - [17:0] Q4.14
   * - 0x14
     - IMAX
     - 16000
     - [17:0] signed duty LSB
   * - 0x18
     - IMIN
     - 0
     - [17:0] signed duty LSB
   * - 0x1C
     - UMAX
     - 26000
     - [15:0] duty LSB
   * - 0x20
     - UMIN
     - 0
     - [15:0] duty LSB

Reads of the signed fields return the 18 stored bits, not sign-extended.

Each set has its own KP, KI, KD and ALPHA reset values, listed below with
the crossover and phase margin of the linear loop of each bank at its own
phase count. The loop is taken on the averaged plant of N phases in parallel
(100 nH per phase, 3 mF with 0.1 mOhm ESR, 12 V in and 0.75 V out) with the
eight-clock pipeline. Every bank clears a phase margin of 46 degrees and a
gain margin of 7 dB, both with that pipeline and with a six-clock one.

The gain of the power stage from duty to output above the LC resonance rises
with the phase count. Banks 1 to 6 therefore scale KP, KI and KD of the
eight-phase bank by up to 8/N, lowered in steps of 1/32 until the margins are
met, and banks 2 to 6 hold a crossover of about 205 kHz. Bank 1 is scaled by
2 only, because the integrator recompute at the drop from two phases to one
keeps the derivative state of bank 1, and with a bank scaled by 4 that state
moved the output at the drop by more than the 8 mV of the phase-switch
target.

The KD of bank 0 is 1.2 times that of the eight-phase bank. The derivative
state that bank 0 builds in the samples before a load step from one phase
starts the all-on override is held through the override and reaches eight
phases at the hand-back, so a larger KD moves the output after the hand-back.
KP, KI and ALPHA of bank 0 are chosen on a grid, among the values that meet
the margins, for the lowest deviation 30 us after a 30 A step on one phase. The table is
generated, with the rest of the reset words of the sets, by the loop tuning
model of the testbench.

.. list-table::
   :header-rows: 1

   * - Set
     - Phases
     - KP
     - KI
     - KD
     - ALPHA
   * - 0
     - 1
     - 5452 (85.19)
     - 8192 (0.500)
     - 27545 (430.39)
     - 126484 (0.965)
   * - 1
     - 2
     - 4324 (67.56)
     - 13366 (0.816)
     - 45908 (717.31)
     - 125823 (0.960)
   * - 2
     - 3
     - 5563 (86.92)
     - 17195 (1.049)
     - 59059 (922.80)
     - 125823 (0.960)
   * - 3
     - 4
     - 4189 (65.45)
     - 12948 (0.790)
     - 44473 (694.89)
     - 125823 (0.960)
   * - 4
     - 5
     - 3392 (53.00)
     - 10484 (0.640)
     - 36009 (562.64)
     - 125823 (0.960)
   * - 5
     - 6
     - 2815 (43.98)
     - 8702 (0.531)
     - 29888 (467.00)
     - 125823 (0.960)
   * - 6
     - 7
     - 2403 (37.55)
     - 7429 (0.453)
     - 25516 (398.69)
     - 125823 (0.960)
   * - 7
     - 8
     - 2162 (33.78)
     - 6683 (0.408)
     - 22954 (358.66)
     - 125823 (0.960)
   * - 8
     - derated
     - 2162 (33.78)
     - 6683 (0.408)
     - 22954 (358.66)
     - 125823 (0.960)

.. list-table::
   :header-rows: 1

   * - Bank
     - Phases
     - Crossover
     - Phase margin
   * - 0
     - 1
     - 60.0 kHz
     - 46.1 deg
   * - 1
     - 2
     - 131.5 kHz
     - 50.5 deg
   * - 2
     - 3
     - 204.3 kHz
     - 46.0 deg
   * - 3
     - 4
     - 205.1 kHz
     - 46.0 deg
   * - 4
     - 5
     - 207.3 kHz
     - 46.0 deg
   * - 5
     - 6
     - 206.6 kHz
     - 46.1 deg
   * - 6
     - 7
     - 206.6 kHz
     - 46.1 deg
   * - 7
     - 8
     - 210.4 kHz
     - 46.0 deg

The shadow-channel coefficients derived at commit are read-only at
0x700 + 0x20 s + 4w for set s and word w (KP, KI, KD, ALPHA, KAW), lower
channel in [9:0] and upper channel in [25:16]. The lower word is the top 10
bits of the 18-bit coefficient (rounded down). The upper word is that value
plus one where any of the 8 dropped bits is set, held at 511. They read 0 in
the minimal build.

Concurrent requests
===================

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - a write of one to a ``WARN``, ``FAULT`` or ``PHASE_FAULT`` bit and a
       new event for that bit in the same clock
     - the bit stays set
   * - a shadow write while a commit is pending, including in the clock in
       which the commit lands
     - refused with ``pslverr``, no effect
   * - ``COMMIT`` while a commit is pending
     - ignored
   * - a commit during a transient override
     - lands at edge 0 of the hand-back update
   * - a commit and a bank change on one update
     - both reach the applied registers on the next update, from the new
       active set of the new bank
   * - a read of a counter or live sample in the clock it changes
     - returns the value before the change
   * - a read of ``ENERGY_LO`` in the clock in which the energy increments
     - returns the low half before the increment and latches the high half
       before it
   * - ``TLM_CTRL.CLEAR`` while an update is in the telemetry pipeline
     - the update is dropped, and one whose edge 0 is the clear edge counts
   * - a fault latching in the clock before edge 0
     - its log entry carries ``TIMESTAMP`` before the increment
   * - a read of a log slot in the clock in which it is written
     - returns the entry before the write
   * - a fault and a commit on one update
     - the fault acts at once, and the commit still lands
   * - a clear of a shutdown fault with enable high
     - ignored
   * - ``presetn`` asserted during an access phase
     - the transfer is dropped with no effect
   * - ``rst_n`` asserted during an access phase
     - the transfer completes with ``pslverr`` and no effect
   * - a scrub rewrite at an edge 0
     - the applied registers load from the copies as they stood before the
       edge, so a word whose copies differed keeps its applied value for
       that update
   * - a commit landing at the edge of a scrub rewrite or fault, in any set
     - the landing wins: the copies and signatures take the committed
       values, the rewrite is dropped, neither ``regs_scrub_repair`` nor
       ``regs_cfg_fault`` is pulsed, and the pass restarts
   * - a shadow write in a clock in which the clean shadow set is refreshed
     - the write wins, and the set stops being refreshed until a commit lands
   * - ``rpr_lock`` and a bank change at one edge 1
     - set 8 is selected
   * - a bank change to a set whose copies differ in any word
     - the scrub pass restarts at the new set, the applied bank words keep
       the old set until the scrubber has repaired the new one, and the
       switch then comes with ``regs_recompute`` and with the staged set of
       the phase manager
   * - an all-in request or a transient override while a staged set waits
       for its bank switch
     - the waiting set is withdrawn, unless it was staged for a fault or
       its mask is H, and the all-in rule decides at that edge
   * - a commit whose landing edge finds ON + OFF > P or a shadow parity
       error
     - refused: ``COMMIT.PENDING`` clears, ``WARN.CFG_ERR`` sets, the active
       set and the applied words stay, and the shadow writes are discarded
   * - a refused commit and a bank change on one update
     - the bank change goes ahead from the unchanged active set
   * - a read of 0x700 to 0x81C at the edge of a scrub rewrite or a landing
     - returns copy A as it stood before the edge

Reduced-precision shadow
========================

In the default build, evr_rpr checks every main command against two shadow
compensators, the lower and the upper channel. Each is a complete
compensator with 10-bit coefficients, a 20-bit integrator, its own derivative
filter, anti-windup, output clamp, feed-forward and duty clamp. The two
channels compute in interval arithmetic, so that in a fault-free run the
main command lies between the lower channel's command and the upper
channel's command. A guard widens that interval into the bounds, and the
voter passes the main command while it lies inside them. The method is
reduced-precision redundancy, with the main compensator as the exact module
and the two channels as the approximate modules.

Shadow formats
--------------

All shadow quantities are integers. The state and the command are in duty
LSB at the nominal Vin, like the main quantities without their 16 fraction
bits.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format
   * - SKP, SKD (``cfg_skp_lo``, ``cfg_skp_up``, ``cfg_skd_lo``,
       ``cfg_skd_up``)
     - 10
     - signed, 4 duty LSB per error LSB (Q12.6 without 8 low bits)
   * - SKI, SKAW
     - 10
     - signed Q4.6
   * - SALPHA
     - 10
     - signed Q1.9
   * - integrator I_x
     - 20
     - signed, held between IMIN and IMAX
   * - derivative state D_x
     - 19
     - signed, held between -2^17 and 2^17
   * - saturation error s_x
     - 18
     - signed
   * - sum u_x
     - 21
     - signed
   * - command duty_x
     - 16
     - duty word
   * - bounds L, U
     - 18
     - signed duty word

The shadow coefficients are derived at commit by evr_regs, as given under
"Coefficient banks", and reach evr_rpr as applied registers at the same edge
0 as the main coefficients of the same set. The lower word of a coefficient K
is floor(K / 256) and the upper word is ceil(K / 256), held at 511. The
limits IMIN, IMAX, UMIN, UMAX, DMIN and DMAX are integers in duty LSB or duty
words, which is the precision of the shadow, so both channels use the main
applied limits as they are.

Channel arithmetic
------------------

The subscript x names the channel (lo or up). Every shift is arithmetic.
Each product takes the coefficient word by the sign of its own operand, and
each rounding goes toward minus infinity in the lower channel and toward plus
infinity in the upper channel:

.. code-block:: text

   pick_lo(C, v) = C_lo if v >= 0, else C_up
   pick_up(C, v) = C_up if v >= 0, else C_lo
   rnd_lo(a, k)  = a >>> k
   rnd_up(a, k)  = -((-a) >>> k)

On update n, with e = e[n], ep the previous error of the channel, s_x the
saturation error held by the channel and B_x the integrator base (see
"Integrator writers"):

.. code-block:: text

   de      = e - ep
   P_x     = 4 * pick_x(SKP, e) * e
   D_x[n]  = clamp(rnd_x(pick_x(SALPHA, D_x[n-1]) * D_x[n-1], 9)
                   + 4 * pick_x(SKD, de) * de,  -2^17, 2^17)
   I_x[n]  = clamp(B_x + rnd_x(pick_x(SKI, e) * e, g)
                   + rnd_x(pick_x(SKAW, s_x) * s_x, 6),  IMIN, IMAX)
   u_x     = P_x + I_x[n] + D_x[n]
   uc_x    = clamp(u_x, UMIN, UMAX)
   duty_x  = clamp(rnd_x(uc_x * f, 14), DMIN, DMAX)

   m_lo    = P_up + I_lo[n]
   m_up    = P_lo + I_up[n]
   s_x     = sat18(clamp(m_x, UMIN, UMAX) - m_x)    held for update n+1

clamp(v, a, b) is min(max(v, a), b), so crossed limits give the upper limit
as in the main. Each product is formed exactly and rounded once. The shift g
of the integral step is 6, or 9 on an update that the channel's windup guard
marks. Each channel runs the windup guard of the main (see "Windup guard"
of the main compensator) with its own guard state word and mark, from its
own e and its own copies of the four flags, so in a fault-free run both
channels hold the main's word and mark exactly the updates that the main
marks. The channels keep no carry. The cut main step
((Ki * e) + c) >>> 1 then lies between the two channel steps whatever the
carry c, because the shift by 9 divides by the same 2^17 and rounds outward
to an integer in each channel, and an integer at or above a value is also at
or above that value rounded up to a multiple of 2^-16. The
saturation error of a channel comes from a mixed sum m_x of its own
integrator and the other channel's P, because the main's anti-windup takes the
clamp error of P + I and so subtracts P. f is the feed-forward factor, which
each channel forms again from its own capture of the Vin code and the ``FF``
settings by the rule under "Feed-forward", at the same edges as the main, so
an upset in the main's factor shows as a violation. e is the channel's own
capture of the error code (see "Shadow inputs").

ep is set to e at edge 1 of every update. While the run state is not
SOFT_START, REGULATE or SOFT_STOP at edge 0, the update sets
I_x[n] = clamp(INTEG_START, IMIN, IMAX) and D_x[n] = 0, and the saturation
errors it produces are 0. u_x, uc_x and duty_x are still formed from these
values, as in the main.

Shadow inputs
-------------

Each channel captures the error and Vin codes from the converter pins itself
and keeps its own copy of the run and hold flags. An upset in a code or flag
that the main reads then moves the main alone, and an upset in a channel's
copy moves that channel alone, so neither can move the main and both bounds
together. The captures follow the capture rule of evr_adc_if, so in a
fault-free run they hold exactly the values that the main reads.

.. list-table::
   :header-rows: 1

   * - Channel register
     - Loaded
     - Read
   * - ``err_s0`` (9 bits)
     - from ``adc_err_code_i`` at edge 0, so only for an error strobe that
       evr_adc_if accepts
     - edge 1 (SKP and SKI products, ep, the windup guard)
   * - ``err_kd_s0`` (9 bits)
     - as ``err_s0``, a second copy that halves the load of the code at
       edge 1 (its reset value is all ones)
     - edge 1 (SKD products)
   * - ``vin_s0`` (10 bits)
     - from ``adc_vin_code_i`` as registered in the clock of the Vin strobe,
       at the edge after each Vin strobe that evr_adc_if accepts
       (``adc_vin_vld`` high)
     - edge 1, for the reciprocal of the factor of the next update
   * - ``run_s0``, ``hold_s0``
     - from ``prot_loop_run`` and ``tre_active`` at edge 0
     - edges 1 to 6
   * - ``u_step.u_guard.regulate_s0``, ``u_step.u_guard.ramp_up_s0``,
       ``u_step.u_guard.ramp_down_s0``, ``u_step.u_guard.handback_s0``
     - the windup guard flags, from ``regulate_i``, ``cfg_dvid_slew_i``,
       ``ref_value_i`` against ``cfg_vid_i`` << 16 and ``tre_handback_i`` at
       edge 0
     - edge 1
   * - ``u_step.u_guard.ramp_active``, ``u_step.u_guard.ramp_neg``,
       ``u_step.u_guard.ramp_seen``, ``u_step.u_guard.ramp_wait``,
       ``u_step.u_guard.back_active``, ``u_step.u_guard.back_neg``
     - the channel's guard state word, at edge 1, at the edge 0 of a
       rollback, and at edge 8 (see Re-anchor)
     - edge 1, and from edge 2 to the next edge 1 for a rollback or an
       in-lock re-anchor
   * - ``u_step.u_guard.mark_s1``
     - the channel's mark, at edge 1
     - edge 2

The two channels' copies are compared where the channel arithmetic reads
them, because in a fault-free run they are equal and a difference means that
one of them was upset:

.. list-table::
   :header-rows: 1

   * - Copies compared
     - At
     - Pair rejected
   * - ``err_s0`` of both channels, and ``err_kd_s0`` of both channels
     - edge 1
     - of the same update
   * - ``run_s0`` of both channels, and ``hold_s0`` of both channels
     - every edge from 1 to 6
     - of the same update
   * - ``vin_s0`` of both channels
     - edge 1
     - of the next update, whose factor is formed from them
   * - ``u_step.u_guard.mark_s1`` of both channels, the mark of the windup guard
     - edge 2
     - of the same update

In a fault-free run both channels mark exactly the updates that the main
marks, so the marks stand for the guard flag copies and the guard state of
each channel, which are not compared one by one. A flag copy or a guard state
that an upset moved changes the mark of its channel on an update where it
matters, and that pair is rejected.

The compare does not say which channel was upset, and it needs none, because
the main did not read the channel copies. A pair found so is rejected at its
vote like an inverted or a wide pair (see "Bounds and vote"), whatever its
bounds. Its vote passes m and re-anchors both channels from the main, and
the re-anchor forms every value from the main state and the majority error
(see "Re-anchor"), so nothing of the upset copy reaches the next update. One
upset of a channel copy therefore gives at most one rejection, never a
violation, outside lock. In lock the rejected pair follows the rule of
"Lock".

A strobe that evr_adc_if ignores, because no conversion of that converter is
outstanding, loads neither capture, and a conversion that times out leaves the
previous code in both, as in evr_adc_if. A code at a range limit or at the
error rail is captured as it is. The Vin capture is one clock later than
``adc_vin``, and it is read at edge 1, so it holds the code that the main
samples from ``adc_vin`` at edge 0.

The main's captured error code ``adc_err_s0`` reaches evr_rpr only through
the bitwise majority of three of the two channels' ep and ``adc_err_s0``.
Each channel forms it for itself at edge 2, as ev_x, and takes from it the
proportional terms of its own recompute and re-anchor values (see
"Integrator writers" and "Re-anchor"). A majority is also formed at edge 6
for the ep that a re-anchor loads, and at the request for
``rpr_rollback_err``. No majority is one register that both channels read,
so an upset of one reaches one channel only.
All three are e[n] in a fault-free run, and a single upset in any one of them
is outvoted. The channels' error captures also leave evr_rpr
(``rpr_err_lo_o`` and ``rpr_err_up_o``) for the transient engine, which
detects on the bitwise majority of them and ``adc_err_s0`` (see
"Detection"), so no single error capture can start an override.

The table gives the outcome of an inverted sign bit (bit 8) or top magnitude
bit (bit 7) of a captured error code and of an inverted top bit (bit 9) of a
captured Vin code, while the loop regulates. Either error bit moves P by at
least 4 x 128 x SKP duty LSB, which is 4096 with the reset bank, against a
fault-free pair of a few hundred. Bit 9 of a Vin code moves the code by 512
(10.24 V), so at 12 V the code 600 becomes 88 and f saturates.

.. list-table::
   :header-rows: 1

   * - Register and when the bit is inverted
     - Outcome
   * - ``u_adc_if.err_s0_q``, between edge 0 and edge 1
     - The main forms P, I, D and its previous error from the wrong code and
       its command leaves the bounds, so the vote of the same update passes
       mid and raises ``WARN.VIOLATION``. The main's previous error and
       integrator carry the upset, so the following votes are violations
       too, and the third rolls the main back to the shadow. The transient
       engine reads the majority of the three captures, so the upset starts
       no override
   * - ``u_adc_if.err_s0_q``, from edge 1 to the next edge 0
     - Masked for the compensators. evr_pid reads the code at edge 1 only,
       and both majorities of evr_rpr outvote it
   * - ``u_lower.err_s0`` or ``u_upper.err_s0``, between edge 0 and edge 1
     - The channel's P and I move by thousands of duty LSB. The copy check
       at edge 1 rejects the pair, so the vote of the same update passes m,
       raises ``WARN.REJECT`` and re-anchors both channels from the main and
       the majority error. The next update is formed from correct values
       and agrees
   * - ``u_lower.err_s0`` or ``u_upper.err_s0``, from edge 1 to the next
       edge 0
     - Masked. Nothing reads it after edge 1 until edge 0 loads the next
       code
   * - ``u_adc_if.vin_q``, from a Vin capture to the next edge 0
     - The main's factor of the next update is wrong, and its command leaves
       the bounds, so that vote passes mid and raises ``WARN.VIOLATION``.
       The update after it uses a factor from the recaptured code. A
       command near zero, as in early soft start, can stay inside the bounds,
       which masks the upset. When the next Vin capture comes before edge
       0, the upset is overwritten and masked
   * - ``u_lower.vin_s0`` or ``u_upper.vin_s0``, when the next edge 1 comes
       before the next Vin capture
     - The channel's factor of the next update is wrong, and the copy check
       of that edge 1 rejects the pair of the next update. Its vote passes
       m, raises ``WARN.REJECT`` and re-anchors both channels, and the update
       after it uses the recaptured code. Otherwise the upset is overwritten
       and masked

An upset of ``run_s0`` or ``hold_s0`` of one channel changes only the writer
or the hold of that channel on one update. The copy check rejects the pair
of that update, and the next edge 0 reloads both copies. An upset of
``err_kd_s0`` of one channel moves only that channel's derivative products
and is rejected by the copy check in the same way.

Integrator writers
------------------

Each channel mirrors every integrator writer of the main in its own
arithmetic. The writer is chosen at edge 0 of update n+1 from the inputs
sampled there, and the first that applies wins:

.. list-table::
   :header-rows: 1

   * - Condition at edge 0
     - Update n+1 in both channels
   * - ``run_i`` low
     - start value as above, no accumulate
   * - ``rpr_rollback_o`` high
     - B_x = ``rpr_rollback_integ`` >>> 16 and D_x[n] replaced by
       (D_lo[n] + D_up[n]) >>> 1 in both channels, s_x taken as 0, and the
       guard state word of both channels loaded from
       ``rpr_rollback_guard``
   * - ``tre_handback_i`` high
     - B_lo = tre_preset >>> 16, B_up = -((-tre_preset) >>> 16), the
       upper one held at 2^19 - 1, s_x taken as 0
   * - ``regs_recompute_i`` was high at edge 3 of update n
     - B_x = R_x, s_x taken as 0
   * - none
     - B_x = I_x[n-1]

While ``tre_active_i`` is high at edge 0 (a transient override), the update
holds the channel state by the rule of the main. The writer is still chosen
by the table, so a rollback or a recompute that falls on a held update is
taken as on any other. Only the SKI and SKAW terms are left out, so
I_x[n] = clamp(B_x, IMIN, IMAX), and D_x[n] = D_x[n-1]. The start value
outranks this hold. The saturation errors are formed from the held state as
on any other update.

On a recompute the channels form, in the frame of update n, the integrator
that keeps the command continuous under the next applied registers. Like
the main's, it takes the clamp of P + I and leaves D out, and the subtracted
term is taken from the other channel:

.. code-block:: text

   R_lo = clamp(clamp(P_lo + I_lo[n], UMIN, UMAX)
                - 4 * pick_up(SKP', ev_lo) * ev_lo, IMIN', IMAX')
   R_up = clamp(clamp(P_up + I_up[n], UMIN, UMAX)
                - 4 * pick_lo(SKP', ev_up) * ev_up, IMIN', IMAX')

ev_x is the bitwise majority of the two channels' ep and ``adc_err_s0``,
formed by channel x at edge 2 of update n, which is e[n] in a fault-free run
(see "Shadow inputs"). Each channel forms the subtracted term of the other
channel's word itself, from its own ev_x, so the term is the P' of the other
channel in a fault-free run. SKP' is ``cfg_next_skp_lo`` and ``cfg_next_skp_up`` taken at edge 3, and
IMIN' and IMAX' are ``cfg_next_imin`` and ``cfg_next_imax`` taken at edge 5.
The main does the same with R = clamp(vc[n] - ((Kp' * e[n]) << 10),
IMIN' << 16, IMAX' << 16), where vc[n] is the clamp of P[n] + I[n]. Note that
the clamped sum is the channel's own P + I, not the mixed sum m_x of the
anti-windup, because R rises with P while the anti-windup falls with it.

Re-anchor
---------

The channel state rounds outward on every update, so a pair that is never
re-anchored widens without end. A re-anchor loads both channels from the
main state of the same update, each with its own rounding. I and D are
sampled at edge 4, the edge at which the main forms u from them, and the
channels load at edge 8:

.. code-block:: text

   I_lo = clamp(pid_integ >>> 16, IMIN, IMAX)
   I_up = clamp(-((-pid_integ) >>> 16), IMIN, IMAX)
   D_lo = pid_dstate >>> 16
   D_up = -((-pid_dstate) >>> 16)
   Q_lo = 4 * pick_lo(SKP, ev_lo) * ev_lo     Q'_lo = 4 * pick_up(SKP, ev_lo) * ev_lo
   Q_up = 4 * pick_up(SKP, ev_up) * ev_up     Q'_up = 4 * pick_lo(SKP, ev_up) * ev_up
   s_lo = sat18(clamp(Q'_lo + I_lo, UMIN, UMAX) - (Q'_lo + I_lo))
   s_up = sat18(clamp(Q'_up + I_up, UMIN, UMAX) - (Q'_up + I_up))
   ep   = maj(ep of lower, ep of upper, adc_err_s0)
   R_lo = clamp(clamp(Q_lo + I_lo, UMIN, UMAX)
                - 4 * pick_up(SKP', ev_lo) * ev_lo, IMIN', IMAX')
   R_up = clamp(clamp(Q_up + I_up, UMIN, UMAX)
                - 4 * pick_lo(SKP', ev_up) * ev_up, IMIN', IMAX')
   guard word = pid_guard

The anchored values take the loaded I_x, and s_x is 0 while the run state
does not run the loop. maj is the bitwise majority of three (see "Shadow
inputs"), and each channel forms its own. Q_x is the proportional term of
update n formed again by channel x from its ev_x at edge 3, and Q'_x is the
other channel's term formed by channel x, so that every term of a channel's
anchored values comes from its own majority. In a fault-free run ev_x is
e[n], so Q_lo = P_lo, Q'_lo = P_up and so on, and the anchored s_x are those
of the mixed sums of "Channel arithmetic". After an upset of one channel's
error capture, that channel's own P_x is wrong, and a re-anchor that used it
would carry it into the other channel's s_x and both R_x.
R_x replaces the recompute value of the channel (SKP', IMIN' and IMAX' as
under "Integrator writers"), so when the next update takes the recompute,
its base comes from the re-anchored state and not from the state before it.
The main's own saturation error is not copied, and neither is main state that
changes after edge 4, because an upset there has not reached the voted
command. It is caught on the next update instead of being carried into both
channels. ``pid_guard`` is sampled at edge 4 with I and D. Outside lock, the
guard state word of both channels loads it at edge 8 of every update, with a
re-anchor or without one (see Windup guard), so a channel whose word was
upset follows the main's marks again from the next update. Lock is taken as
it stands after the vote of the update.

In lock a re-anchor loads one channel from the other instead: I_x, D_x, s_x,
ep, R_x and the guard state word are copied as they stand at edge 8. In lock
no other update writes a channel's word at edge 8.

Bounds and vote
---------------

At edge 6 the bounds, the midpoint of the two channel commands, the command
band and the two rejection flags are registered:

.. code-block:: text

   L        = duty_lo - GUARD
   U        = duty_up + GUARD
   mid      = (duty_lo + duty_up) >> 1
   band     = duty_lo - FINE .. duty_up + FINE
   limit    = (WIDTH x max(f, 16384)) >> 14
   inverted = L > U
   wide     = U - L > limit

WIDTH is a width at the nominal Vin. Below the nominal Vin the channel
commands and their difference grow with the feed-forward factor f, so the
limit grows with it. Above the nominal Vin the limit stays at WIDTH, because
the guard and the rounding steps of the pair do not shrink with f. f is the
smaller of the two channel factors of the update, so that an upset in one
channel's Vin capture can only narrow the limit. The smaller factor is
registered at edge 3, two partial products of the limit at edge 4 and the
limit at edge 5.

A channel's command is held when its output clamp or its duty clamp sets
it, that is when u_x > UMAX, u_x < UMIN, UMIN > UMAX, rnd_x(uc_x f, 14) > DMAX,
rnd_x(uc_x f, 14) < DMIN or DMIN > DMAX. A held command does not follow the
state, so while either channel's command is held the voter also checks the
main integrator I and derivative state D (``pid_integ`` and ``pid_dstate`` as
sampled at edge 4) against the channel state of the same update. The same
state, widened by FINE instead of GUARD, decides on every update whether the
main agrees with the shadow:

.. code-block:: text

   held     = held_lo or held_up
   state_ok = not held or (I_lo - GUARD <= I / 2^16 <= I_up + GUARD
                           and D_lo - GUARD <= D / 2^16 <= D_up + GUARD)
   agree    = duty_lo - FINE <= m <= duty_up + FINE
              and I_lo - FINE <= I / 2^16 <= I_up + FINE
              and D_lo - FINE <= D / 2^16 <= D_up + FINE

The state terms of agree are compared at edge 4 beside those of state_ok,
the held flags are registered at edge 5, and held and state_ok at edge 6. I_x
and D_x are the channel state of the update, before any re-anchor.

At edge 7 the voter takes the main command m (``pid_duty_s6``) and loads the
voted command ``rpr_duty_s7``. A pair is rejected when it is inverted, wide,
found by the copy check of "Shadow inputs", or stale (below). m is inside
when L <= m <= U and state_ok holds, and close when in addition agree
holds. GUARD, WIDTH, FINE, REJECT, RELOCK and EN are the fields
of ``RPR_GUARD`` and ``RPR_CFG``. Outside lock, the first case that applies
decides:

.. list-table::
   :header-rows: 1

   * - Case
     - Command
     - Also
   * - rejected
     - m
     - ``WARN.REJECT``, re-anchor both channels
   * - inside
     - m
     - re-anchor both channels if close
   * - outside, with the rollback count at 2 and the relock window open
     - mid
     - ``WARN.VIOLATION``, enter lock
   * - outside
     - mid
     - ``WARN.VIOLATION``, the third consecutive one requests a rollback
       with ``WARN.ROLLBACK``

A vote that requests a rollback re-anchors no channel, whatever its case
(see "Lock" and "State-error repair"). Apart from the rejection, a re-anchor
from the main needs agreement within the fine band, as the requirement
states. A rejected pair has no agreement to judge, and without a re-anchor a
channel upset would leave it rejected until ``FAULT.RPR``.

Where the intervals hold the main (see "Why the bounds hold"), a fault-free
main is close on every vote, so a vote that is inside but not close follows
an upset, of the main by less than GUARD or of a channel that moved toward
the main. The stale flag keeps a channel upset of that kind from lasting:

.. list-table::
   :header-rows: 1

   * - Vote, outside lock with ``RPR_CFG.EN`` set
     - Stale flag after the vote
   * - inside and not close, not rejected otherwise, no repair pending or
       pulsed, no exit rollback owed, and the flag clear
     - set
   * - the same with the flag set
     - clear. The pair is stale, and the vote is a rejection
   * - any other vote
     - clear

The flag clears on every vote in lock and while ``RPR_CFG.EN`` is clear, and
at reset. A stale vote passes m, raises ``WARN.REJECT``, steps the rejection
run and re-anchors both channels from the main, like any rejection. A channel
moved toward the main by less than GUARD is therefore re-anchored by the
second vote after the upset, instead of staying apart from the main until
the outward rounding has widened the pair back over it (about 27 updates for
40 duty LSB at errors of a few codes). A main state upset of less than GUARD
is reported by the parity check of evr_pid, and its repair outranks the stale
rule, so the rule does not copy it into the channels. A main command upset
that leaves the state alone lasts one vote, which the flag lets pass. The
flag is a single register, because an upset of it can only bring the stale
rejection one vote earlier or later.

The intervals hold the main while KP, KI and KD are at most 130816 (511 x
256, so that no upper word is held at 511), ALPHA and KAW are 0 or more, and
KAW is at most 1.0. Outside that range the guard, not FINE, covers the gap
between the main and the pair, and a fault-free vote can be inside but not
close. Two such votes in a row then give a stale rejection. For example, at
KD = 131071 (both SKD words 511) and an error rising 5 codes per update with
no clamp, the main's D lies about 20 duty LSB above D_up, and every second
vote raises ``WARN.REJECT``. The rejection passes m, as the inside vote
would, and re-anchors the pair from the main inside GUARD. The next vote
clears the rejection run, so such rejections never reach ``FAULT.RPR``. They
are counted by ``REJECTIONS``, and a bank with words outside the range is
not refused at commit.

The fine band is the channel pair widened by FINE, not a fixed band around
the midpoint. The pair is the arithmetic uncertainty of the present update:
the interval of each coefficient word times its operand (abs(e) for SKP and
SKI, abs(de) for SKD, D for SALPHA and s for SKAW) and one rounding step per
term, added to a pair re-anchored on the update before. The main does not sit
at the midpoint of that pair, because K / 256 lies anywhere between its two
words. With the reset bank of eight phases and the error at its rail, P alone
puts the main about 60 duty LSB off the midpoint (about 210 with the reset
bank of one phase), and the anti-windup of a saturated update
parts the integrators by up to about 200 duty LSB after a rail-to-rail error
step, so a fixed band would stop the re-anchor exactly where the pair grows
fastest. A fault-free main lies inside both the command pair and the state
pair, so it agrees on every update and every pair is one update wide. The
state terms keep the rule working while a command is held, because a held
command carries no information about the state. Without them the channel
integrators part behind the clamp, and an upset of the main integrator inside
that spread would be taken into both channels when the clamp releases.

Because a held update compares the main state with a pair that is one update
wide, an upset of the main integrator is found on the first update that uses
it unless it leaves I inside the state pair widened by GUARD. With the reset
bank and the error held at -256 in the output clamp, the integrator pair is
at most 128 duty LSB wide and the derivative pair at most 10, so an upset of
more than 192 duty LSB in I, or more than 74 in D, is a violation at once
(``rpr::test_held_upset_bound``, ``make test BENCH=rpr``). While the error
walks into the rail at 6 codes per update, the pairs reach about 155 and 110.
A smaller upset passes, like a command upset inside the bounds, and the next
agreeing vote takes it into both channels. The state check passes on the
same sample that the re-anchor loads, so a re-anchor never loads a main state
outside the pairs widened by GUARD.

The voter keeps four counts, all in triplicated registers together with the
lock flag:

.. list-table::
   :header-rows: 1

   * - Count
     - Width
     - Rule at each vote
   * - violation run
     - 2
     - +1 on a violation, 0 on any other vote. It returns to 0 when it
       reaches 3, at the rollback
   * - rejection run
     - 9
     - +1 on a rejection, saturating at 511, 0 on any other vote
   * - rollback count
     - 2
     - +1 on the rollback of a third violation, saturating at 2. 0 on any
       other vote that leaves the relock window at 0
   * - relock window
     - 12
     - RELOCK on the rollback of a third violation, otherwise 1 less while
       above 0

The relock window is open while it is above 0 before the vote, so a
violation enters lock only in the RELOCK votes after the second rollback. A
RELOCK of 0 never lets the rollback count reach 2, so it turns lock off. When
the rejection run reaches REJECT + 1, ``FAULT.RPR`` is raised
(``rpr_lock_evt``), or ``FAULT.RPR_STOP`` (``rpr_stop``) in lock.

A rollback requested by a vote sets ``rpr_rollback`` at edge 7 and clears it
at the next edge 0, so it is high from the vote to the clock in which
``adc_upd`` starts the next update, and the main takes it at that edge 0. A
state-error repair can also set it after edge 7 (see "State-error repair").
The request is held in a
triplicated register of its own, because it writes the main and both
channels at once, and an upset of a single flop there would move all three
to stale values without a violation. The rollback values are loaded
with the request from the channel state as it stands at edge 6 of the same
update and hold until the next request:

.. code-block:: text

   rpr_rollback_integ  = ((I_lo + I_up) >>> 1) << 16    recompute low
                         ((R_lo + R_up) >>> 1) << 16    recompute high
   rpr_rollback_dstate = sat34(((D_lo + D_up) >>> 1) << 16)
   rpr_rollback_err    = maj(ep of lower, ep of upper, adc_err_s0)
   rpr_rollback_guard  = maj(guard word of lower, guard word of upper,
                             pid_guard)

The guard words are taken as they stand in the clock of the request. The
main uses the values as its integrator base, D[n-1], e[n-1] and guard state
word of the next update, and both channels take the same integrator and
derivative midpoints and the same guard state word,
so the main state of the next update is the shadow's midpoint state and the
main is again inside the bounds. The channels keep their own ep, which equals
``rpr_rollback_err`` in a fault-free run. In a fault-free run the saturation
of the derivative midpoint matters only at D_lo = D_up = 2^17, where the main holds one step of
2^-16 below the channels, and the guard covers it.

Recompute high means that ``regs_recompute_i`` was high at edge 3 of the
voting update, so that the next update would also take a recompute in the
main and in both channels. The rollback outranks that recompute, and the
midpoint of the channel recompute values (ready at edge 5) takes the place
of the integrator midpoint. The next command then starts from the shadow's
midpoint command under the new applied registers, instead of stepping by
the change of the proportional term.

Lock
----

The vote that enters lock passes mid, sets ``rpr_lock`` at edge 7 and raises
``FAULT.RPR``. It clears the violation run, the rollback count and the relock
window. evr_regs then applies the derated set 8 through the normal announce:
the recompute frame is the next update, and set 8 reaches the main and both
channels one update later.

In lock the main is not trusted, so it is not compared and no channel is
re-anchored from it. Each vote passes mid, except that a rejected pair holds
the previous ``rpr_duty_s7`` (the command C), raises ``WARN.REJECT`` and
re-anchors the channel farther from C from the other channel. The upper
channel is farther when abs(duty_up - C) > abs(duty_lo - C), and the lower
channel otherwise.

Lock ends when a commit lands. ``rpr_lock`` is low from the clock in which
``regs_commit`` is high, after the edge 0 at which the commit landed, so
evr_regs selects the count's bank at edge 1 for the next edge 0. The lock
state and all four counts clear at that edge 1. The vote of that update is
made as outside lock with one change. Unless the pair is rejected, it
requests a rollback without ``WARN.ROLLBACK`` and re-anchors no channel, so
the main integrator, derivative state and previous error restart from the
shadow, and the main and both channels take the same midpoints. A rejected
pair is re-anchored from the main as on any rejection, and the exit rollback
is then owed to the next vote, which applies the same rule. An exit rollback
therefore never falls on a vote that re-anchors. The rollback values follow
the recompute rule of "Bounds and vote". The exit update always announces a
bank change, so a rollback requested on it takes the recompute midpoint, and
an owed rollback takes the midpoint that the rule gives on its own vote.
A commit that lands on the update whose vote enters lock does not end that
lock, because the exit is decided at edge 1, before the vote.

With ``RPR_CFG.EN`` clear the voter passes m on every update, raises no
pulse, requests no rollback, drops an owed exit rollback and a pending
repair, holds the four counts at 0 and the lock flag clear, and re-anchors
both channels on every update.

State-error repair
------------------

evr_pid checks the parity or residue of its integrator, derivative state,
previous error and feed-forward path, and pulses ``pid_state_err`` for one
clock, at most once per update, when a check sees a single-bit change.
evr_rpr answers the pulse with the repair of a rollback: the main integrator,
derivative state and previous error are loaded from the shadow by the
rollback request, with the rollback values of "Bounds and vote", at the first
edge 0 that a request can reach. The repair raises ``WARN.ROLLBACK`` with
``rpr_rollback_evt`` and steps the ``ROLLBACKS`` counter, but it leaves the
four counts of the voter unchanged, so a repaired upset never leads to lock.

The pulse is sampled at every edge. Counted from the update n whose vote
comes next or has just been made, and with S the spacing to update n + 1:

.. list-table::
   :header-rows: 1

   * - Edge that samples the pulse
     - Answer
   * - 0 to 6 of update n
     - the repair is pending, and the vote of update n takes it at edge 7
   * - 7 of update n (the pulse in the clock of ``pid_vld_s6``)
     - the vote of update n takes it at edge 7
   * - 8 to S - 1 of update n, after a vote that left the request open
     - ``rpr_rollback`` and the rollback values load at that edge, and
       ``rpr_rollback_evt`` is high in the next clock
   * - 8 to S - 1, after any other vote, and S (the pulse in the clock of
       ``adc_upd``)
     - as for edges 0 to 6 of update n + 1

A vote leaves the request open when ``RPR_CFG.EN`` is set, the voter is
outside lock after the vote, the pair is not rejected and the vote requests
no rollback. The request then reaches edge 0 of update n + 1, and with S of 9
(see "Update spacing") edge 8 is the only edge of that window.

A vote that takes a repair decides it by its own case:

.. list-table::
   :header-rows: 1

   * - Vote
     - Repair
   * - inside or outside, no other rollback
     - rollback requested, ``WARN.ROLLBACK``, no re-anchor; the command and
       the four counts follow the case as usual
   * - third violation, or lock exit
     - joins that rollback, one ``WARN.ROLLBACK`` (also on a lock exit,
       which has none of its own)
   * - rejected pair
     - stays pending for the next vote; the pair is re-anchored from the
       main as on any rejection, so the repair then restores the main state
       that carries the reported error (this needs a second upset that
       rejects the pair)
   * - lock entry, or in lock
     - dropped, because the lock exit rolls the main back
   * - ``RPR_CFG.EN`` clear
     - dropped

A pulse is also dropped when it meets a request that is already set, because
that request replaces the same main state at the coming edge 0, and while
lock holds or ``RPR_CFG.EN`` is clear. A pending repair is held in a
triplicated register with the open flag of the request window.

The repair is a rollback for every other rule. It outranks a transient
hand-back preset and a bank-switch or commit recompute at the edge 0 that
takes it, in the main and in both channels, so the preset of that hand-back
is not used. On an update that announces a recompute, the integrator value is
the recompute midpoint, as for any rollback, so the command stays continuous
across the switch. A start value drops it as a whole.

Timing
------

.. list-table::
   :header-rows: 1

   * - Edge
     - Work in evr_rpr
   * - 0
     - error code captured and run and hold copied in each channel; writer
       decided; base B_x loaded; reciprocal for f
   * - 1
     - products of both channels; integrator room to its limits; ep; Vin
       capture into the reciprocal table of each channel; error and Vin
       copies compared
   * - 1 to 6
     - run and hold copies compared
   * - 2
     - I_x and D_x written, with the clamp compares beside the adds; room
       from P_x to the output limits; f of each channel; ev_x; marks
       compared
   * - 3
     - u_x, m_x, P_x + I_x and their room to the output limits; Q_x, Q'_x
       and the subtracted recompute term from ev_x; smaller of the two
       factors
   * - 4
     - uc_x, the clamp of P_x + I_x, and s_x written; duty product pieces;
       main I, D and guard state word sampled for a re-anchor; main I and D
       compared with the channel pairs widened by GUARD and by FINE; partial
       products of the width limit; room from Q_x and Q'_x to the output
       limits
   * - 5
     - duty_x with its clamp compares beside the sum; held_x; R_x; room of
       the anchored mixed sum; anchored sum Q_x + I_x and its room to the
       output limits; IMIN' and IMAX' kept; width limit
   * - 6
     - L, U, mid, band, inverted, wide, held, state_ok; midpoint of R_x;
       anchored s_x and ep; anchored sum clamped
   * - 7
     - vote: ``rpr_duty_s7``, pulses, rollback request, lock, stale flag;
       anchored R_x with its clamp compares beside the sum
   * - 8
     - re-anchor, with R_x; guard state words from the main outside lock
   * - 8 to S - 1
     - rollback request of a state-error repair after an open vote

``rpr_vld_s7`` is high in the clock after edge 7 of every update, and the
five event pulses are high in the same clock, except ``rpr_rollback_evt`` of
a repair requested after the vote, which is high in the clock after the edge
that sets the request. The two fault pulses
``rpr_lock_evt`` and ``rpr_stop`` come from a triplicated register, because
a single upset there would latch a fault, and ``FAULT.RPR_STOP`` stops the
rail. ``rpr_lock`` changes at edge 7 and also falls on lock exit as
described above. The three rollback values change with the request. ``rpr_duty_s7`` is 0 from reset until the first
update reaches edge 7, and every count, flag and channel register resets to
0.

Ports of evr_rpr
----------------

The unit is instantiated as ``g_rpr.u_rpr`` in ``evr_top`` and its nets follow
"Unit interfaces" in the architecture. Inputs marked with an edge are sampled
there.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``upd_i``
     - in
     - 1
     - ``adc_upd``, high in the clock before edge 0
   * - ``upd_s0_i``
     - in
     - 1
     - ``adc_upd_s0``, high in the clock after edge 0
   * - ``adc_err_code_i``
     - in
     - 9
     - error code at the converter pins, captured by each channel at edge 0
   * - ``err_s0_i``
     - in
     - 9
     - ``adc_err_s0``, the main's captured error code, read only in the
       majorities of ep
   * - ``adc_vin_code_i``
     - in
     - 10
     - Vin code at the converter pins, every clock
   * - ``vin_vld_i``
     - in
     - 1
     - ``adc_vin_vld``, high in the clock after evr_adc_if captures a Vin
       code
   * - ``run_i``
     - in
     - 1
     - ``prot_loop_run``, edge 0
   * - ``regulate_i``, ``ref_value_i``, ``cfg_vid_i``, ``cfg_dvid_slew_i``
     - in
     - 1, 28, 12, 18
     - run state REGULATE, ``ref_value`` and the applied ``VID`` and
       ``DVID_SLEW``, edge 0
   * - ``pid_duty_s6_i``, ``pid_vld_s6_i``
     - in
     - 16, 1
     - main command and its strobe, edge 7
   * - ``pid_integ_i``, ``pid_dstate_i``
     - in
     - 36, 34
     - main integrator and derivative state after the update, edge 4
   * - ``pid_guard_i``
     - in
     - 12
     - ``pid_guard``, the main's guard state word, edge 4 and the clock of a
       rollback request
   * - ``cfg_skp_lo_i``, ``cfg_skp_up_i``, and the same for SKI, SKD,
       SALPHA, SKAW
     - in
     - 10 each
     - applied shadow coefficients
   * - ``cfg_imax_i``, ``cfg_imin_i``, ``cfg_integ_start_i``
     - in
     - 18 each
     - applied integrator limits and start value
   * - ``cfg_umax_i``, ``cfg_umin_i``, ``cfg_dmax_i``, ``cfg_dmin_i``
     - in
     - 16 each
     - applied output and duty limits
   * - ``cfg_vin_nom_i``, ``cfg_ff_en_i``
     - in
     - 10, 1
     - applied ``FF`` fields
   * - ``cfg_rpr_guard_i``, ``cfg_rpr_width_i``
     - in
     - 16, 16
     - applied ``RPR_GUARD`` fields
   * - ``cfg_rpr_fine_i``, ``cfg_rpr_reject_i``, ``cfg_rpr_relock_i``,
       ``cfg_rpr_en_i``
     - in
     - 8, 8, 12, 1
     - applied ``RPR_CFG`` fields
   * - ``regs_recompute_i``
     - in
     - 1
     - recompute frame, edge 3
   * - ``cfg_next_skp_lo_i``, ``cfg_next_skp_up_i``
     - in
     - 10, 10
     - next SKP words, edge 3
   * - ``cfg_next_imax_i``, ``cfg_next_imin_i``
     - in
     - 18, 18
     - next integrator limits, edge 5
   * - ``regs_commit_i``
     - in
     - 1
     - high in the clock after the edge 0 at which a commit lands, edge 1
   * - ``tre_active_i``, ``tre_handback_i``, ``tre_preset_i``
     - in
     - 1, 1, 36
     - override in progress, hand-back and preset, edge 0
   * - ``pid_state_err_i``
     - in
     - 1
     - ``pid_state_err``, state-error pulse of evr_pid, every edge
   * - ``rpr_duty_s7_o``, ``rpr_vld_s7_o``
     - out
     - 16, 1
     - voted command and its strobe
   * - ``rpr_rollback_o``, ``rpr_rollback_integ_o``
     - out
     - 1, 36
     - rollback request and the integrator it loads
   * - ``rpr_rollback_dstate_o``, ``rpr_rollback_err_o``
     - out
     - 34, 9
     - derivative state and previous error that the rollback loads
   * - ``rpr_rollback_guard_o``
     - out
     - 12
     - guard state word that the rollback loads
   * - ``rpr_lock_o``
     - out
     - 1
     - lock, ``STATUS.LOCK``
   * - ``rpr_violation_o``, ``rpr_reject_o``, ``rpr_rollback_evt_o``
     - out
     - 1 each
     - pulses for ``WARN.VIOLATION``, ``WARN.REJECT``, ``WARN.ROLLBACK``
       and their counters
   * - ``rpr_lock_evt_o``
     - out
     - 1
     - pulse for ``FAULT.RPR``: entry into lock, or persistent rejection
       outside lock
   * - ``rpr_stop_o``
     - out
     - 1
     - pulse for ``FAULT.RPR_STOP``: persistent rejection in lock
   * - ``rpr_err_lo_o``, ``rpr_err_up_o``
     - out
     - 9, 9
     - ``err_s0`` of the lower and of the upper channel, the error code
       captured at edge 0, for the detection of the transient engine
   * - ``rpr_tmr_err_o``
     - out
     - 1
     - high in the clock after a clock in which the copies of the voter
       state, of the rollback request, of the repair state or of the fault
       pulses differ

Why the bounds hold
-------------------

In a fault-free run, after a re-anchor or from reset, the main's exact
state lies inside the channels' states: I_lo <= I / 2^16 <= I_up, likewise for
D, the previous error is the same, and each channel's anti-windup term bounds
the main's. One update keeps this, term by term:

* For an exact operand (e, de) the lower word minimizes C x v over C in
  [C_lo, C_up], and K / 256 lies in that range. For a channel's own operand
  (D_x, s_x) and a coefficient of 0 or more, the product grows with the
  operand, so the lower channel's operand gives the lower product.
* Rounding toward minus infinity only lowers the lower channel, toward plus
  infinity only raises the upper. An integer below a value is also below the
  main's rounding of that value to 2^-16, because that rounding is the
  largest multiple of 2^-16 below it.
* Clamps and saturation are monotone, with the same limits as the main, so
  they keep the order.
* The anti-windup makes the integrator update a function
  g = I + Kaw x s(P + I) of the previous update, where s(v) is
  clamp(v) - v. For Kaw of 1 or less, g rises with I and falls with P, so
  its lowest value takes the lowest I and the highest P, which is the mixed
  sum m_lo. With the lower channel's own u, s_lo would lie above
  the main's s in saturation and the pair would invert. With the upper
  channel's whole u, each integrator would be driven by the other one's and
  the pair would part by a factor of 1 + Kaw on every update in saturation.
  With m_x the width contracts by 1 - Kaw in saturation instead.
* The recompute rises with P and I and falls with P', so its lowest value
  takes the lower channel's P and I and the upper channel's P'.
* uc_x >= 0, f >= 0, and 4 uc_lo <= floor(4 uc), so
  floor(uc_lo f / 2^14) <= duty <= ceil(uc_up f / 2^14).

Every writer puts the same value into the main and the channels (start, and
rollback for the integrator and the derivative state) or a value that keeps
the order (recompute, and the main's value with each channel's rounding for
hand-back and re-anchor), and the written bases take the anti-windup input as
0. The order therefore holds across events,
and duty_lo <= m <= duty_up. The guard covers what the intervals do not: an
upper word held at 511 below K / 256, a negative SALPHA or SKAW (whose product
with an interval operand needs the other channel's operand), a KAW above 1.0,
and the main's rounding of s toward minus infinity, which can put the lower
integrator up to about one duty LSB above the main in saturation, which a
FINE of 1 or more also covers in the agreement.

The same order makes the main agree with the shadow on every fault-free
update, so every update starts from a pair re-anchored on the update before,
and the width never builds up over updates. That holds in saturation, where
the integrators would otherwise part behind the output clamp, and while a
large error is held without saturation, where the integrator pair would
otherwise grow by about abs(e) / 64 per update because the SKI words sit
unevenly around K. A pair is rejected only when one update's arithmetic is
wider than the limit, as after an upset in a channel.

Reset settings
--------------

A pair that was re-anchored on the update before is at most about this wide
at the nominal Vin, in duty words:

.. code-block:: text

   2 GUARD + 4 abs(e) + 4 abs(de) + abs(D) / 512 + abs(e) / 64 + 4

The reset P and D words differ by one (4 duty LSB per error LSB), and every
other term adds one rounding step. In saturation the anti-windup adds about
abs(s) / 64 for the interval of the SKAW words and KAW times the width of the
mixed sums. Because every fault-free update re-anchors, this is the width of
every fault-free pair. On the 0 to 150 A step at 1 A/ns the output
stays within the 45 mV target (36 error LSB), and the capacitor and ESR let
the error change by at most about 6 LSB per update, which gives about 350 duty
words. The update after a recompute counts P twice, once in the recomputed
base and once in its own sum, so its pair is wider by about 4 abs(e). The widest fault-free pair with the reset bank,
about 1300, comes on an error step from one ADC rail to the other, where the
P words differ by up to 1024 and the anti-windup of the saturated update parts
the integrators. The reset WIDTH of 3072 leaves room for it and for banks
with larger words. In a brown-out the Vin code falls toward 0 and f
saturates at 65535, so the P words alone part by 4080 duty words at the error
rail, against a limit of 12287. The reset GUARD of 64 is margin only, since
the intervals hold the main exactly, and it also covers the main's rounding of
s in the state check while a command is held. FINE widens the pairs of the
agreement by the same margin. The reset FINE of 16 covers the main's rounding
of s with room to spare.

Testbench nets
--------------

The testbench may read or deposit these nets of ``evr_top``. The unit sits in
the generate block ``g_rpr``, so its nets are under ``g_rpr.u_rpr``. The main
compensator's state registers are listed with them, and they are present in
both builds:

.. list-table::
   :header-rows: 1

   * - Net
     - Content
   * - ``rpr_duty_s7``, ``rpr_vld_s7``
     - voted command and its strobe
   * - ``g_rpr.u_rpr.u_lower.integ``, ``g_rpr.u_rpr.u_upper.integ``
     - channel integrators I_lo and I_up
   * - ``g_rpr.u_rpr.u_lower.dstate``, ``g_rpr.u_rpr.u_upper.dstate``
     - channel derivative states
   * - ``g_rpr.u_rpr.u_lower.saterr``, ``g_rpr.u_rpr.u_upper.saterr``
     - channel saturation errors
   * - ``g_rpr.u_rpr.u_lower.duty_o``, ``g_rpr.u_rpr.u_upper.duty_o``
     - channel commands, loaded at edge 5
   * - ``g_rpr.u_rpr.u_lower.err_s0``, ``g_rpr.u_rpr.u_upper.err_s0``
     - channel captures of the error code, 9 bits (see "Shadow inputs")
   * - ``g_rpr.u_rpr.u_lower.err_kd_s0``, ``g_rpr.u_rpr.u_upper.err_kd_s0``
     - second channel captures of the error code, for the SKD products
   * - ``g_rpr.u_rpr.u_lower.vin_s0``, ``g_rpr.u_rpr.u_upper.vin_s0``
     - channel captures of the Vin code, 10 bits
   * - ``g_rpr.u_rpr.u_lower.run_s0``, ``g_rpr.u_rpr.u_upper.run_s0``,
       ``g_rpr.u_rpr.u_lower.hold_s0``, ``g_rpr.u_rpr.u_upper.hold_s0``
     - channel copies of the run and hold flags
   * - ``u_adc_if.err_s0_q``, ``u_adc_if.vin_q``
     - the captured error and Vin codes that the main reads (``adc_err_s0``
       and ``adc_vin``), present in both builds
   * - ``g_rpr.u_rpr.u_vote.bound_lo``, ``g_rpr.u_rpr.u_vote.bound_up``
     - bounds L and U, loaded at edge 6
   * - ``g_rpr.u_rpr.u_vote.u_state``
     - the voter's triplicated state (``evr_tmr_reg``, 27 bits): [26] lock,
       [25:24] violation run, [23:15] rejection run, [14:13] rollback count,
       [12:1] relock window, [0] rollback owed on lock exit
   * - ``g_rpr.u_rpr.u_vote.u_request``
     - the triplicated rollback request (``evr_tmr_reg``, 1 bit), whose
       voted value is ``rpr_rollback``
   * - ``g_rpr.u_rpr.u_vote.u_fault``
     - the triplicated fault pulses (``evr_tmr_reg``, 2 bits): [1]
       ``rpr_lock_evt``, [0] ``rpr_stop``
   * - ``g_rpr.u_rpr.u_vote.u_repair``
     - the triplicated repair state (``evr_tmr_reg``, 2 bits): [1] request
       window open, [0] repair pending
   * - ``g_rpr.u_rpr.u_vote.stale``
     - the stale flag of "Bounds and vote"
   * - ``g_rpr.u_rpr.u_lower.err_vote_s2``,
       ``g_rpr.u_rpr.u_upper.err_vote_s2``
     - ev_lo and ev_up, loaded at edge 2 and read at edge 3
   * - ``u_pid.integ``
     - the main integrator register I, 36 bits, signed Q20.16
   * - ``u_pid.dstate``
     - the main derivative state register D, 34 bits, signed Q18.16
   * - ``u_pid.err_prev``
     - the main previous error e[n-1], 9 bits
   * - ``u_pid.u_writer.u_guard.ramp_active``, ``ramp_neg``, ``ramp_seen``,
       ``ramp_wait``, ``back_active``, ``back_neg`` (each under
       ``u_pid.u_writer.u_guard``)
     - the main's guard state word, field by field (see "Windup guard")
   * - ``u_pid.u_writer.u_guard.regulate_s0``, ``ramp_up_s0``,
       ``ramp_down_s0``, ``handback_s0``, ``mark_s1``
     - the main's guard flags and mark
   * - ``u_pid.u_writer.ki_carry``, ``u_pid.u_writer.ki_round_s1``
     - the main's carry h and the bit that edge 2 adds to a marked step
   * - ``g_rpr.u_rpr.u_lower.u_step.u_guard``,
       ``g_rpr.u_rpr.u_upper.u_step.u_guard``
     - the same guard registers of each channel, less the carry (see
       "Shadow inputs")

A deposit into a channel integrator after edge 2 is carried into the next
update. ``pid_integ`` and ``pid_dstate`` are nets driven from ``u_pid.integ``
and ``u_pid.dstate``, so a deposit into them does not reach the registers. A
deposit into ``u_pid.integ`` or ``u_pid.dstate`` between edge 4 and the next
edge 0 leaves the command and the re-anchor sample of that update unchanged
and is carried into the next update. ``u_pid.err_prev`` is loaded at edge 1, so a deposit there
after edge 1 reaches the next update.

The guard state words load at edge 1, and a deposit into one is read at the
next edge 1 unless a write comes first. The main's word is replaced at the
edge 0 of a rollback update, so a deposit made after the clock of the
rollback request and before that edge 0 is lost, and one made earlier is
read at edge 4 (the re-anchor sample) and in the clock of a rollback request
as well. Outside lock a channel's word is replaced at edge 8 of every update,
so a deposit into it from edge 1 to edge 8 is never read at an edge 1, and
one made after edge 8 is read at the next edge 1 unless a rollback loads the
word at the edge 0 before it. A deposit into a mark between edge 1 and edge 2
is read at edge 2.

Transient engine
================

In the default build, evr_tre watches every error sample for a load step and
overrides the PWM until the compensator can take over. A large undershoot
fires every phase (all-on) and a large overshoot tri-states every phase
(all-off). The override ends when the error comes back inside an exit level,
or after a set number of clocks, and on the next update the loop resumes with
its integrator preset from the charge that the phases delivered during the
event.

Detection
---------

The comparisons are registered at edge 1 of every update, with e[n] the error
code of the update and e[n-2] the code of two updates earlier. All
operands are taken as exact integers (the error codes signed, the fields
unsigned), so no comparison wraps.

e[n] is the bitwise majority of three captures of the same conversion, all
loaded at edge 0: the main's ``adc_err_s0`` and the two shadow channels' own
captures (``err_s0`` of each channel, see "Shadow inputs"). In a fault-free
run the three are equal, so e[n] is the code that the main reads, and a
single upset of any one capture between edge 0 and edge 1 is outvoted. Such
an upset therefore starts no override, ends none, and does not enter the
stored codes, the armed flags or the ramp flag. Every rule of the engine that
reads e[n] (the conditions below, the ramp flag, the re-arm and the exit
check) takes the same majority, and the stored codes e[n-1] and e[n-2] are
loaded from it. The minimal build has neither the shadow nor the engine. A
build with the engine and without the shadow, which is not shipped, has no
channel captures, and its engine takes ``adc_err_s0`` alone.

The engine's own state is held in two triplicated registers with per-bit
voting, so that a single upset of one copy neither starts, ends nor
lengthens an override:

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Fields
     - Loaded
   * - ``g_tre.u_tre.u_history``
     - 21
     - [20:12] e[n-1], [11:3] e[n-2], [2] apply armed, [1] release armed,
       [0] ramp flag
     - at edge 1 of every update
   * - ``g_tre.u_tre.u_override``
     - 27
     - [26:25] override state (0 idle, 1 all-on, 2 all-off, 3 waiting for
       the hand-back), [24:13] clocks left, [12:0] blanking count
     - every clock

The current samples, the charge sum and the preset pipeline are single
registers. An upset there moves the preset of one hand-back, which the main
and both channels take alike.

.. list-table::
   :header-rows: 1

   * - Condition
     - Event
   * - e[n] > ``TRE_APPLY.LEVEL`` + A[n]
     - apply by level (all-on)
   * - e[n] - e[n-2] > ``TRE_APPLY.SLOPE``
     - apply by slope (all-on)
   * - -e[n] > ``TRE_RELEASE.LEVEL``
     - release by level (all-off)
   * - e[n-2] - e[n] > ``TRE_RELEASE.SLOPE``
     - release by slope (all-off)

An event starts on update S when one of the conditions holds for its sample
and, in the clock before edge 1, the run state is REGULATE, ``TRE_CFG.EN`` is
set, no override is in progress or waiting for its hand-back, and blanking is
over. A level condition starts an event only while it is armed (see below).
The two level conditions exclude each other, and so do the two slope
conditions. When a level condition and the slope condition of the other
event hold together, the level condition decides, and it does so whether it
is armed or not. A level condition that is not armed therefore starts no
event and still keeps the slope condition of the other event from starting
one, so neither event starts. The previous codes e[n-1] and e[n-2] are kept
on every update, whatever the run state, and reset to 0.

Ramp allowance
--------------

A[n] is the lag allowance of update n. It is ``TRE_APPLY.LAG`` while the
reference ramps up fast, and 0 otherwise. An upward DVID ramp leaves the
error behind the reference by a lag that grows with the slew (about 0.52
codes per mV/us with the reset bank, so about 21 codes at 40 mV/us), and the
allowance keeps that lag from reaching the apply level on its own. A load step
on top of the lag still starts an all-on when the error passes the raised
level.

.. list-table::
   :header-rows: 1

   * - Term
     - Rule
   * - U[n]
     - the up flag of the phase manager as loaded at edge 0 of update n (run
       state REGULATE, ``ref_value`` below ``VID`` << 16 and ``DVID_SLEW``
       above ``DVID_FAST``, sampled in the ``adc_upd`` clock)
   * - W[n]
     - the ramp flag, loaded at edge 1 of every update whatever the run
       state: set when U[n] is set, cleared when U[n] is clear and e[n] <=
       ``TRE_EXIT.APPLY``, and otherwise held. Reset clears it.
   * - A[n]
     - ``TRE_APPLY.LAG`` when U[n] or W[n-1] is set, and 0 otherwise

The ramp flag holds the allowance after the reference has reached ``VID``,
because the error sample trails the reference by its conversion latency and
the loop takes several updates to work off the lag. The allowance ends on the
update after the error has come back inside the exit level. The slope and
release conditions, the exit levels and the re-arm do not use the allowance.
The reset value of 16 gives an apply level of 36 codes during a fast ramp.
Upward ramps at or below ``DVID_FAST`` get no allowance, so ``TRE_APPLY.LEVEL``
must lie above their lag.

Level re-arm
------------

Each level condition has an armed flag, which is updated at edge 1 of every
update, whatever the run state:

.. list-table::
   :header-rows: 1

   * - Flag
     - Cleared
     - Set
   * - apply armed
     - by an all-on start on the update, by level or by slope
     - otherwise, when e[n] <= ``TRE_EXIT.APPLY``
   * - release armed
     - by an all-off start on the update, by level or by slope
     - otherwise, when -e[n] <= ``TRE_EXIT.RELEASE``

A start is decided with the flags of the previous update, so a level that
starts an override cannot start another until the error has been back inside
its exit level on a later update. The slope conditions do not use the flags.

The re-arm keeps an error that stays outside a level from restarting the
override after every blanking. This covers the tail of a large event that
outlasts the override time and the lag of a DVID ramp after a load step. A
load step during a ramp is still caught by its slope condition, and by its
level condition unless the error of that direction has stayed outside the
exit level since the last override. Apart from the up flag, the engine does
not see the reference, so a ramp whose tracking lag alone exceeds a level
(plus the allowance, for a fast upward ramp) starts one override when it
crosses the level. The levels must therefore be set above the lag at the
fastest ramp in use.

Override
--------

The override starts at edge 1 of update S, so ``tre_allon`` or ``tre_alloff``
is high from the clock after it. With T equal to ``TRE_TIME.APPLY`` for
all-on and ``TRE_TIME.RELEASE`` for all-off (0 acts as 1), the override ends
at the first of these:

.. list-table::
   :header-rows: 1

   * - End
     - Rule
   * - timeout
     - the override has been high for T clocks
   * - exit
     - at edge 1 of a later update m, all-on ends when e[m] <=
       ``TRE_EXIT.APPLY`` and all-off ends when -e[m] <= ``TRE_EXIT.RELEASE``
   * - ceiling
     - at edge 1 of a later update m, all-on ends when Itot[m] > C, with
       C = ``OCP.LIMIT`` - (``OCP.LIMIT`` >>> 2), both taken as signed codes
       and Itot[m] the total current loaded at edge 0 of update m
   * - abort
     - in a clock of the override the run state is not REGULATE or
       ``TRE_CFG.EN`` is clear

The override output is low from the clock after the edge that ends it, so it
is high for at most T clocks. The exit check starts with the update after S,
so an override started by its slope condition lasts at least until edge 1 of
update S + 1 even when e[S] is already inside the exit level.

The all-on time resets to 80 clocks (240 ns), shorter than the all-off
time. In that time eight phases of 100 nH at 12 V in and 0.75 V out raise
their total current by about 215 A, which covers a 150 A step and the charge
lost before the event was seen. The phase currents keep rising for the
conversion latency after the exit sample, so a longer all-on lifts the output
well above the reference, and the loop then needs tens of microseconds to
bring it back.

The ceiling ends an all-on that starts from a high load before it can carry
the total current into total OCP. Itot trails the phase currents by the age
of their samples, and the total keeps rising after the ceiling is seen, so
it is placed a quarter of ``OCP.LIMIT`` below that level (300 A at the reset
level of 400 A). The loop then recovers the output, and its own overshoot of
the load current must also stay below ``OCP.LIMIT``. The reset levels keep
this order for a step to the rated 300 A: rated load <= C < ``OCP.LIMIT``,
and N x ``OCP_PHASE.CBC`` < ``OCP.LIMIT`` (see Cycle-by-cycle limits and
diode emulation).

.. list-table::
   :header-rows: 1

   * - Net
     - Behaviour
   * - ``tre_allon``, ``tre_alloff``
     - the override, to the PWM
   * - ``tre_active``
     - high exactly while ``tre_allon`` or ``tre_alloff`` is high, and read
       as ``STATUS.OVERRIDE``
   * - ``tre_apply``
     - high in the first clock of an all-on override, so that the phase
       manager brings in every healthy phase
   * - ``tre_warn``
     - high in the first clock of every override, which sets
       ``WARN.TRANSIENT``
   * - ``tre_handback``
     - high together with ``adc_upd`` in the clock before edge 0 of the
       hand-back update
   * - ``tre_preset``
     - the integrator preset, valid while ``tre_handback`` is high

The hand-back update H is the first update whose ``adc_upd`` clock comes
after the last clock of the override. Every update from S + 1 to H - 1 sees
``tre_active`` high in its ``adc_upd`` clock and H sees it low. The units that
sample ``tre_active`` with ``adc_upd`` therefore apply the override to exactly
the updates S + 1 to H - 1 (see Ordering on one update). Every override hands
back, whichever way it ended.

Hand-back preset
----------------

The preset is the integrator held through the override plus a term that
follows the change of the average total current over the event. With
itot[m] the total current loaded at edge 0 of update m, I the value of
``pid_integ`` after edge 3 of update H - 1 (the integrator held through the
override) and G the field ``TRE_CFG.GAIN`` as applied at edge 0 of update
H - 1:

.. code-block:: text

   d[m]   = itot[m] - itot[S]                 14-bit signed, m = S+1 .. H-1
   Q      = d[S+1] + ... + d[H-1]             22-bit signed
   k      = H - 1 - S                         number of samples, 0 to 256
   R[k]   = floor(65536 / k + 1/2), R[0] = 0  17-bit unsigned, constant table
   a      = (Q * R[k]) >>> 16                 15-bit signed
   preset = sat36(I + ((a * G) << 8))         Q20.16, duty LSB

The shift rounds toward minus infinity and ``sat36`` saturates to the 36-bit
signed range. The count k stops at 256 and later samples are not added, which
cannot happen while updates are 16 clocks apart, because T is at most 4095. A
sample is added at edge 1 of its update, and the preset is formed within five
clocks of the last one.

G / 256 is the change of the steady integrator in duty LSB per total current
code. A buck whose duty rises with load only through the resistance R of each
of N phases needs G = 256 x 0.125 A x R x t / (N x Vnom x 23.4375 ps), with t
the switching period and Vnom the nominal input voltage. The reset value of 5
fits 0.3 mOhm, eight phases, 12 V and 1248 ns.

evr_pid writes the preset into the integrator on update H, clamped to the
integrator limits like every integrator write, and each shadow channel takes
it in its own rounding. Update H also sets the hand-back guard of the main
and of both channels to the sign of e[H] (see "Windup guard"), so the
integrator does not follow the error that the event leaves until the error
has come back to the reference.

Blanking and special cases
--------------------------

No override starts on the hand-back update or on the ``TRE_CFG.BLANK``
updates after it.

A shutdown fault leaves REGULATE at the edge of its latch, so an override in
progress ends one clock later, while the fault kill has already stopped the
PWM. A change of run state out of REGULATE (soft stop, UVLO, hiccup) ends an
override the same way. The hand-back still follows, and where the run state
does not run the loop the start value outranks the preset. A phase fault,
a phase OCP or a phase removal does not end an override, and the PWM keeps the
removed phase off. ``TRE_CFG.EN`` can only change through a commit, which
waits for the hand-back, so a disable takes effect after the override in
normal operation. An applied ``EN`` that is seen clear during an override (for
example after an upset of the applied register) aborts it.

Reset clears the override, the hand-back request, the blanking count, the
stored samples, the preset and the ramp flag, and it arms both level
conditions.

Current balance
===============

The balance stage scales the main command by a trim per phase, so that the
active phases share the output current, and it flags phases whose current
has crossed a cycle-by-cycle limit.

Trim
----

Once per update the latest sample of every active phase passes through two
first-order sections, loaded at edges 1 and 2. With x the sample in current
code units (0 until the phase has been sampled since it became active) and
the states held with 8 fraction bits, all shifts arithmetic:

.. code-block:: text

   f1 = f1 + (x << 4) - (f1 >>> 4)              edge 1
   f2 = f2 + (f1 >>> 4) - (f2 >>> 4)            edge 2, f1 as loaded at edge 1
   a  = ((f2[0] + ... + f2[N-1]) * R[count]) >>> 16       edges 3 to 6
   e_k = a + h - f2[k]                          edge 7
   u_k = (e_k >>> GAIN) + (q_k >>> 8)           edge 8, q_k as held before it
   s_k = clamp(u_k, -L, L)                      edge 8
   q_k = clamp(q_k + (e_k >>> IGAIN), -256 L, 256 L)     edge 8, unless held

R[n] = ceil(65536 / n) for n from 1 to 8 and 0 otherwise, h is
2^(GAIN - 1) (0 for GAIN 0), and L = min(``BAL.LIMIT``, 61). GAIN and IGAIN
are the fields of ``BAL``. The stored trim s_k is 0 for an inactive phase or
with ``PHASE_CFG.BALANCE`` clear, and so is the trim in effect. Otherwise the
trim in effect is t_k = clamp(s_k, -L, L), registered every clock from the
stored trim and the present L, so a command uses the trim in effect of the
clock before it. Inactive phases hold both filter states at 0, so a phase
that is added starts at zero trim. The average uses the phase count, and a
count of 0 gives an average of 0. A tag of N or more is ignored.

q_k is the integral trim of phase k, a signed value with 8 fraction bits of
the trim step. It is held (not changed at edge 8) when u_k >= L and
e_k > 0, or when u_k <= -L and e_k < 0, so it does not wind up against
the limit. It is 0 while IGAIN is 0, while the phase is inactive and while
``PHASE_CFG.BALANCE`` is clear, so the integral state of a phase is cleared
when it is dropped and starts from 0 when it is added. Reset clears it.

Each section averages over about 16 updates, so the pair spans about one
switching period at the default period and passes about 7% of the 800 kHz
ripple.

The trimmed command of phase k is loaded at the edge after the command
strobe (edge 7) and is held until the next command:

.. code-block:: text

   duty_k = min(65535, (cmd * (1024 + t_k)) >> 10)

This equals clamp(cmd + ((cmd * t_k) >>> 10), 0, 65535). The trims used are
the ones stored at edge 8 of the previous update.

A phase that carries D current codes more than the average gets a
proportional trim of about -D x 2^(8 - GAIN) / 1024. With output voltage
Vout and phase inductance L, the difference current then closes a loop at
about Vout x 2^(11 - GAIN) / (1024 x L) rad/s. For the default GAIN of 8,
0.75 V and 100 nH this is about 9 kHz, and every step down in GAIN doubles
it. GAIN from 6 to 10 is the useful range, because at 1.2 V and GAIN 5 or
less the filter and the PWM delay leave too little phase margin.

The integral trim removes the difference that the proportional trim leaves.
Its zero lies at about 2^(GAIN - 8 - IGAIN) / 48 ns rad/s, so the reset
IGAIN of 10 puts it at about 3.2 kHz with GAIN 8, below the proportional loop,
and at 0.8 kHz with GAIN 6.

With the reset ``BAL`` word, on a board whose phases need trims inside the
limit, every active phase settles near the average after a load step, an add
or a drop. From 300 us after the event, the current of each phase averaged
over 15 us is within half a trim step plus 0.5 A of the mean of the active
phases, where a trim step moves a phase by about Vout / (1024 x R) for a
phase resistance R (1.2 A at 0.75 V and 0.3 mOhm for half a step).

Because the reset period is 26 frames, the error samples fall on the same
clocks of the period in every period, and each slot is governed by the
commands of the same frames. A sample taken within about four clocks of a
phase's rising edge sees the valley of the output ripple, where the error code
is often one code higher than between edges. The command formed from that
sample reaches the PWM registers at edge 9 of its update, during the pulse of
the phase that has just risen, and it sets the trailing edge of that pulse
unless a later load comes before the pulse ends. At eight phases this holds
for slots 0 and 4 (offset 0 modulo 16) and slots 3 and 7 (offset 12 modulo
16), so without trim these slots carry more current than slots 2, 5 and 6. The
trim has to hold this difference, which changes with the load and with the
error code on which the output settles.
After an add the added phase starts near 0 A and every trim runs to its limit
while it catches up, so the difference shows until the trims leave the limit,
and the integral trim then removes what the proportional trim leaves.

Cycle-by-cycle limits and diode emulation
-----------------------------------------

.. list-table::
   :header-rows: 1

   * - Flag
     - High in the clock after an edge at which the latest sample of phase k
   * - end (``bal_end``)
     - is above ``OCP_PHASE.CBC``, both taken as signed codes
   * - off (``bal_off``)
     - is below -``OCP_NEG``, or, with ``PHASE_CFG.DIODE`` set, below ``DE``
       taken as a signed code

Both flags are loaded at every clock from the latest samples and the present
limits, so they follow a new sample or a new limit one clock later. They are
low for an inactive phase and until its first sample after it became active.
They do not depend on ``PHASE_CFG.BALANCE``. The PWM ends the pulse of a phase
whose end flag is high, no earlier than MIN_ON, and tri-states a phase whose
off flag is high until its next period start.

A phase keeps its cycle-by-cycle limit and its minimum off-time during a
transient all-on, and a fired phase whose end flag is high is held low until
the flag falls (see Transient overrides). Its current can still pass the
cycle-by-cycle level by the rise between two of its samples and the
conversion latency and the end of the pulse, about 2N + 6 clocks, in which a
fired phase at 12 V in and 0.75 V out gains about 7.4 A with eight phases. A long all-on can also bring
every phase up to the cycle-by-cycle level. The levels must therefore keep
this order, which the reset values meet:

.. list-table::
   :header-rows: 1

   * - Relation
     - Reset values
   * - ``OCP_PHASE.CBC`` + (2N + 6) x (Vin - Vout) x 3 ns / L < ``OCP_PHASE.LIMIT``
     - 45 A + 7.4 A < 55 A
   * - N x ``OCP_PHASE.CBC`` < ``OCP.LIMIT``
     - 8 x 45 A = 360 A < 400 A
   * - rated load <= all-on ceiling < ``OCP.LIMIT``
     - 300 A <= 300 A < 400 A

On the matched plant with eight phases, settled at 300 A, the highest phase
current is 42.8 to 44.0 A, below ``OCP_PHASE.CBC``. On a rising or falling
ramp between 5 and 300 A with phase management on, one phase of the same
plant can pass ``OCP_PHASE.CBC``, so the cycle-by-cycle limit acts in normal
operation there.

Reset clears the trims, the filters, the flags and the trimmed commands.

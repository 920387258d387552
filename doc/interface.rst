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
too. Every output is driven from a flip-flop, except ``pready``, ``pslverr``
and ``prdata``, which are decoded in the access phase.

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
     - low while any bit of ``FAULT`` is set

ADC interfaces
--------------

All ADC interfaces are synchronous to ``clk``. A start is a one-clock pulse.
The converter samples its input at the rising edge at which its start is high
and returns the code with a one-clock valid strobe L clocks later, where
1 <= L <= ``ADC_CFG.TIMEOUT``. The block captures a code in the clock of its
valid strobe. A valid strobe with no conversion of that ADC outstanding is
ignored.

The frame is 16 clocks. The frame counter runs freely from reset release,
and the first frame begins at the first clock edge after release. At frame
count 0 the block pulses the starts of the error, Vout, Vin and temperature
ADCs. The current ADC is pipelined and gets a start at every even
frame count (eight per frame), round-robin over the active phases in index
order, with ``adc_iph_sel_o`` naming the phase. No current start is issued
while no phase is active. After reset the first phase served is the lowest
active one. Current codes return in the order of their starts,
each with the tag of its phase.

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

.. list-table::
   :header-rows: 1

   * - Edge
     - Work
   * - 0
     - error code captured; applied registers, reciprocal of Vin and a
       landing commit loaded; reference stepped
   * - 1
     - product pieces of Kp·e, Ki·e, Kd·e, Kd·e[n-1], Kaw·s[n-1] and
       alpha·D[n-1]; integrator room to its limits; rail and range flags
   * - 2
     - integrator increment, derivative partial sums, output-clamp room;
       feed-forward factor; DAC code loaded
   * - 3
     - integrator and derivative state written
   * - 4
     - u = P + I + D and its room to UMAX and UMIN
   * - 5
     - output clamp, feed-forward product pieces, saturation error kept
   * - 6
     - duty sum and duty clamp: main command loaded
   * - 7
     - per-phase balance trim
   * - 8
     - PWM registers loaded (edge 9 once the shadow vote is added)

The latency from the error valid strobe to the PWM register load is measured
at the top as the number of clock edges from the edge that samples
``adc_err_valid_i`` high to the edge that loads the PWM registers, which is
the edge before the internal strobe ``u_dpwm.dpwm_load_o`` is first seen high.
The limit is ten clocks.

The testbench may read these internal nets of ``evr_top`` by name:
``adc_upd`` (high in the clock before edge 0), ``adc_err_s0``,
``pid_duty_s6`` and ``pid_vld_s6`` (the main command and its one-clock strobe
after edge 6), ``cmd_duty`` and ``cmd_vld`` (the command into the PWM),
``dpwm_load``, ``prot_run``, ``pid_integ`` (the main integrator), and the
three copies ``u_copy0.q``, ``u_copy1.q``, ``u_copy2.q`` of every
``evr_tmr_reg`` instance.

Ordering on one update
----------------------

The integrator has several writers. On one update the first that applies
wins:

#. run state not SOFT_START, REGULATE or SOFT_STOP: the start value
#. shadow rollback (from the shadow midpoint)
#. transient hand-back preset
#. bank-switch or commit recompute for continuity
#. normal accumulate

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
signed range.

.. code-block:: text

   de[n] = e[n] - e[n-1]
   P[n]  = (Kp * e[n]) << 10
   D[n]  = sat34(((alpha * D[n-1]) >>> 17) + ((Kd * de[n]) << 10))
   I[n]  = clamp(I[n-1] + ((Ki * e[n]) << 2) + ((Kaw * s[n-1]) << 2),
                 IMIN << 16, IMAX << 16)
   u[n]  = P[n] + I[n] + D[n]
   uc[n] = min(max(u[n], UMIN << 16), UMAX << 16)
   s[n]  = sat18((uc[n] - u[n]) >>> 16)
   uf[n] = uc[n] >>> 14
   duty[n] = min(max((uf[n] * f) >> 16, DMIN), DMAX)

Two fraction bits of the clamped sum reach the feed-forward multiply, so the
rounding error of the duty stays below 2 LSB for every factor up to 4.0.
e[n-1] is updated on every update and resets to 0. If UMIN exceeds UMAX the
output clamp gives UMAX, and likewise for DMIN and DMAX and for the
integrator limits. While the run state is not SOFT_START, REGULATE or
SOFT_STOP, an update sets I[n] to ``INTEG_START`` << 16 clamped to the
integrator limits, and D[n] and s[n] to zero.

Out of saturation the path is linear, with the transfer function
Kp + Ki/(1 - z^-1) + Kd(1 - z^-1)/(1 - alpha z^-1) from e to u. The duty
stays within 2 LSB of a float64 evaluation of it, times f/16384.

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
then formed with the ``FF`` settings applied for the present update. f is
16384 for the first update after reset, when no Vin code has been taken yet.
Table indexes 60 to 63 are never addressed.

The integrator and the derivative state load at edge 3, the previous error
at edge 1 and the saturation error at edge 5, so ``pid_integ`` changes at
edge 3. The run state and the Vin code are sampled at edge 0. The command
``pid_duty_s6`` loads at edge 6 and ``pid_vld_s6`` is high in the clock after
it. The command is 0 from reset until the first update reaches edge 6.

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
shadow channels and the ADC cross-check would all follow.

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
     - a current sample is matched to the outstanding starts by its tag, as
       described below
     - ``WARN.TAG``; ``ADC_CFG.TAG_LIMIT`` consecutive mismatches (0 acts as
       1) raise the ADC fault, cause TAG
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
edge that completes it. A timeout is complete at the edge that is
``ADC_CFG.TIMEOUT`` clocks after the start edge, and the expired start is
dropped, so a late code is ignored. A valid strobe in the same clock as its
start does not answer it.

A current sample answers the oldest outstanding current start whose phase
equals its tag. Every outstanding start older than that one is dropped as
lost, and each lost start counts as one tag mismatch: the sample raises one
``WARN.TAG`` and the consecutive-mismatch count steps once per lost start.
The count raises cause TAG when it reaches ``ADC_CFG.TAG_LIMIT``. A sample
whose tag matches no outstanding start is discarded, consumes no start,
raises ``WARN.TAG`` and steps the count by one. A matching sample clears the
count after its lost starts have been counted, so k consecutive lost starts
raise TAG exactly when k is at least the limit. A lost start raises no
timeout, and a start that is neither answered nor passed over times out. A
valid strobe with no current start outstanding is ignored, and a tag of N or
more never matches. The starts that a sample answers or passes over leave at
the edge that samples its valid strobe, and ``WARN.TAG`` and the cause follow
one clock after the accepted sample is reported. The first sample after reset never counts as a
repetition, each run of repeats gives one warning, and ``ADC_REPEAT`` = 0
turns the warning off. The cross-check count is cleared whenever the run
state is not REGULATE, and a frame whose error or Vout conversion timed out
is not checked. The tag and cross-check counts restart after their cause is
raised.

A Vin code below the UVLO level is UVLO, never an ADC fault. The total
current Itot is the sum of the latest samples of the active phases. It loads
at edge 0 of every update, from the samples held before that edge, over the
phases active at that edge.

PWM
===

One period counter runs from 0 to P - 1, with P from ``PWM_PERIOD`` taken
when the counter wraps (values below 32 act as 32). Channel k starts its
period when the counter equals its offset. At its period start a channel
takes its offset, its place in the active mask, and the run permission for
the coming period. It steps a 2-bit sigma-delta accumulator by the dither
bits of its duty word, and the carry adds one fine step to that period's
pulse.

A channel that is active for the period goes high at its period start for an
on-time of max(min(D, (P - MIN_OFF) x 128), MIN_ON x 128), where D is its
duty word with the dither carry. A duty word below MIN_ON x 128 gives no pulse
in that period. The PWM registers load the command at the edge after the
command strobe, and a duty update during a pulse moves its trailing edge. If
the new edge has already passed, the pulse ends at the next clock, but never
before MIN_ON clocks. Each channel gives at most one pulse per period. Every
high time is at least MIN_ON and every low time at least MIN_OFF. If a period
start comes less than MIN_OFF clocks after the last falling edge, the rising
edge waits until MIN_OFF has passed. A change of period, of offset, or of the
active mask takes effect at each channel's next period start and never makes
a runt pulse or a second pulse.

Overrides apply in this priority:

#. fault kill: ``pwm_o`` low at the next clock edge; ``pwm_en_o`` stays high
   only on phases whose low side is held on for an OVP discharge, and for
   one clock after a pulse that the kill ended, to drive the delay-cell
   extension
#. phase faulted or not installed: tri-state at the next clock edge
#. cycle-by-cycle current limits and diode emulation from the balance stage:
   the pulse ends, or the phase is tri-stated until its next period start
#. transient all-on or all-off: all-on fires shed phases too
#. phase shed: tri-state from the next period start
#. the normal duty

Only a fault kill and the removal of a faulted phase may end a pulse before
MIN_ON. When the run state stops switching (soft-stop end, UVLO) a pulse in
progress runs to at least MIN_ON and the phase is then tri-stated.

PWM timing
----------

A channel's period starts in the clock in which the counter equals its held
offset, and ``pwm_o`` rises and ``pwm_en_o`` changes at the end of that clock.
A channel takes a new offset only at its period start while ``pwm_en_o`` is
high. While ``pwm_en_o`` is low it takes the offset input every clock, so its
first period after activation starts at its own offset. An offset at or
above P acts as 0, and MIN_ON or MIN_OFF of 0 acts as 1. After reset release
the first clock loads P and the counter starts at 0 in the next one.

A duty word loaded at edge L governs the channel from the following clock.
The dither accumulator steps at every period start, active or not, and its
carry holds for the whole period. The skip decision is made at the rising
edge on the 16-bit word without the dither carry. The last high clock of a
pulse is decided one clock ahead, so a duty change that arrives during the
last high clock no longer extends the pulse.

``fine_o`` changes only at the edge that starts a pulse's last high clock. It
carries the fine code with the dither carry when the pulse ends at its duty
count, and 0 when the pulse was shortened by the period end, held out to
MIN_ON, or ended by an override. The last high clock is at least MIN_OFF
clocks before the next period start, so the longest pulse is P - MIN_OFF
clocks with fine code 0. A rise needs MIN_OFF low clocks before it, and a
waiting rise is kept only while at least MIN_ON clocks would remain before
the period end less MIN_OFF. Otherwise the period is skipped. MIN_OFF applies
to every low time of ``pwm_o``, across tri-state, kill and fault too.

``pwm_en_o`` is high while the channel is active for its period, while
``pwm_o`` is high, and for one clock after ``pwm_o`` falls, so the delay-cell
extension is driven. When switching stops, or a balance-stage tri-state
arrives, the channel becomes inactive at once, a pulse in progress ends at
the later of the next clock and MIN_ON clocks high with fine code 0, and
``pwm_en_o`` falls one clock after ``pwm_o``. The channel stays inactive until
its next period start, even if the cause goes away sooner, and it is active
again there if switching is allowed and the tri-state flag is low in that
clock. A kill or a phase fault leaves the channel inactive for the rest of
its period.

The cycle-by-cycle end flag, seen high at the edge that ends high clock n of
a pulse, makes clock n + 1 the last high clock if that is at least the
MIN_ON-th, and the pulse ends with fine code 0. If the flag falls before
MIN_ON the pulse runs to its normal end. The flag does not suppress a rise,
so a pulse that starts while it is high lasts exactly MIN_ON. A flag or a
switch-off that arrives in a pulse's last high clock, which is already
decided, changes neither that pulse nor its fine code. With both balance
flags high the tri-state flag rules. ``dpwm_load`` is the command strobe delayed by
one clock.

Phase manager
=============

The active mask is the installed mask (``PHASE_CFG.INSTALLED``) less the
faulted phases, and the count is the number of active phases. The count is
also the bank select: bank b serves b + 1 phases. Slot s, from 0 to count - 1,
holds the s-th active phase in index order, and its offset is
(s x P x R[count]) >> 16 coarse steps, with R[n] = ceil(65536 / n). The count,
the mask and the offsets change together, at edge 0 of an update. A change
of the installed mask, of the faulted phases or of the period is presented at
the first edge 0 that comes at least N + 3 clocks after it, once the offsets
are computed. Phases outside the mask have offset 0. With no phase active the
count is 0 and the applied registers take bank 0.

With phase management enabled (``PHASE_CFG.MANAGE``), the manager filters the
total current with a first-order filter of shift ``PH_FILTER``, compares it
with the add level of the present count and the drop level, and moves one
phase at a time after ``PH_TIMING.DWELL`` updates at the present count. It
holds these moves while a transient override is active. It announces a change
one update ahead, and the new count, mask and offsets take effect together on
the update after the announce, which is also when the new bank is applied.
Rotation (``PHASE_CFG.ROTATE``) swaps one active phase for an idle one every
``PH_TIMING.ROTATE`` updates, with the count unchanged. A transient apply
event, or the start of an upward DVID ramp with a slew above ``DVID_FAST``,
brings in every healthy phase at once without dwell. A faulted phase is
removed at once and replaced in its slot by an idle healthy phase, so the
count and the bank stay the same. Only when no idle healthy phase is left
does the count drop, with the bank following through the normal announce, and
when no healthy phase is left the rail shuts down (``FAULT.NO_PHASE``).

Protection and sequencing
=========================

The run-state sequencer and every fault latch are held in triplicated
registers voted per bit. Enable is the synchronized ``en_pin_i`` ANDed with
``CTRL.EN``.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Condition
   * - OFF
     - SOFT_START
     - enable high, no UVLO, no shutdown fault latched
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
     - a shutdown fault latches (in latch mode)
   * - any
     - HICCUP
     - a shutdown fault latches in hiccup mode
   * - HICCUP
     - SOFT_START
     - ``HICCUP.WAIT`` updates have passed, the retry count is below
       ``HICCUP.RETRIES`` and the fault condition is gone
   * - FAULT
     - OFF
     - no shutdown fault latched any longer

The loop runs (the integrator accumulates) and the phases switch in
SOFT_START, REGULATE and SOFT_STOP. ``STATUS.RUN`` encodes the states as OFF
0, SOFT_START 1, REGULATE 2, SOFT_STOP 3, HICCUP 4 and FAULT 5. The
unused codes 6 and 7 leave to OFF on the next clock, or to FAULT if a
shutdown fault is latched.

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
     - the phase is removed and its ``PHASE_FAULT`` bit set; with phase
       management off (fixed phases) this also latches ``FAULT.PHASE_OCP``;
       with it on, a rail fault only if no healthy phase is left
   * - over-temperature
     - temperature > ``OT.LIMIT`` for ``OT.COUNT`` samples (min 2);
       ``WARN.OT`` above ``OT.WARN``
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
     - both active copies and the signature disagree
     - always
     - tri-state; latch
   * - RPR
     - lock raised by the shadow voter
     - REGULATE
     - fault raised, ``fault_n_o`` low, regulation continues on the shadow
   * - RPR stop
     - persistent rejection while locked
     - REGULATE
     - tri-state; latch
   * - no phase
     - no healthy phase left
     - running states
     - tri-state; latch

During an OVP discharge each phase whose latest current sample falls below
-``OCP_NEG`` is tri-stated, and it is enabled again when its sample rises
above -``OCP_NEG``/2. Once Vout falls below ``OV_END`` every phase is
tri-stated until the fault is cleared.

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
inside it, a delay of 0 acts as 1, and the comparison uses the DAC code in
the clock of the sample.

The OVP discharge starts at the latch if Vout is at or above ``OV_END``. It
ends when a Vout sample is below ``OV_END``, when OVP is cleared, or when
another shutdown fault latches, and it does not restart before OVP is cleared
and trips again. Only phases in the active mask hold their low side on,
because only they get fresh current samples. The re-enable level of the
negative limit is floor(-``OCP_NEG``/2).

Hiccup waits ``HICCUP.WAIT`` updates and restarts with soft start, up to
``HICCUP.RETRIES`` times, after which the fault latches and ``FAULT.RETRY``
is set.

Configuration
=============

Software writes the shadow set and then ``COMMIT``. The configuration is one
global set and nine bank sets (banks 0 to 7 and the derated set 8). Each set
is held as copy A, copy B and a 32-bit parallel signature of its words. The
commit computes the signatures in the background and lands at edge 0 of the
next update, when copies A and B and the signatures load in one clock, except
that during a transient override it lands at the hand-back update. A write to
the shadow set while a commit is pending is refused with ``pslverr`` and has
no effect. A second ``COMMIT`` while one is pending is ignored.

The loop and the protection never read the copies directly. They read applied
registers, and at every edge 0 each applied register loads its word from copy
A of the global set or of the selected bank where copy A equals copy B, and
otherwise keeps its value. An upset in one copy therefore never reaches the
loop, and an upset in an applied register lasts one update.

The scrubber walks the sets continuously, compacting each copy into a
signature one word per clock. Where one copy disagrees with the signature and
the other agrees, it rewrites the bad copy and counts a repair
(``WARN.SCRUB``). Where both copies agree and the signature does not, it
rewrites the signature. Where nothing agrees it raises ``FAULT.CFG``. A commit
restarts the scrub pass.

While no shadow write is waiting for a commit and no commit is pending, the
shadow set is rewritten every clock from copy A, so an upset in the
single-copy shadow set is not carried into a later commit. The flag that
records a waiting write is triplicated.

Reads of committed addresses return the shadow set. While a commit is
pending every write in 0x100 to 0x7FC is refused, whether or not the address
is mapped. A ``COMMIT`` written in the clock of an update boundary lands at
the next boundary. A count above 8 selects bank 7, and the derated set is
never selected by the count. The commit-pending flag, ``CTRL.EN`` and the
flag of a waiting shadow write are triplicated, and a mismatch in any of them
sets ``WARN.TMR``.

``pslverr`` and ``prdata`` are decoded in the access phase, and ``prdata`` is
0 outside the access phase of a read. A write to ``FAULT`` or
``PHASE_FAULT`` reaches the protection unit in the clock after the access
edge, where it is judged against the enable.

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
       [10] PHASE, [11] SCRUB, [12] VIOLATION, [13] REJECT, [14] ROLLBACK,
       [15] TMR, [16] TRANSIENT, [17] HICCUP
   * - 0x01C
     - IRQ_FAULT_EN
     - RW
     - 0
     - [10:0] interrupt enable per FAULT bit
   * - 0x020
     - IRQ_WARN_EN
     - RW
     - 0
     - [17:0] interrupt enable per WARN bit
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
       [5] TAG, [6] XCHECK; cleared when ``FAULT.ADC`` clears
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
     - [15:0] latest main command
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
     - integrator rollbacks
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
     - the main integrator was rolled back
   * - ``LOCKS``
     - the loop entered lock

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
     - 416
     - [8:0] switching period in coarse steps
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
     - 0x20AF0
     - [12:0] LIMIT total current code (350 A), [19:16] COUNT
   * - 0x134
     - OCP_PHASE
     - 0x30190
     - [9:0] LIMIT phase current code (50 A), [19:16] COUNT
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
     - [9:0] OFF (8.0 V), [25:16] ON (9.0 V), [31:28] COUNT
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
     - 0x829
     - [5:0] LIMIT trim in 1/1024 (4%, at most 61), [11:8] GAIN shift
   * - 0x170
     - DE
     - 0
     - [9:0] diode-emulation current level, phase current code
   * - 0x174
     - TRE_APPLY
     - 0x180028
     - [8:0] LEVEL error code, [24:16] SLOPE two-sample error change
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
     - 0x640064
     - [11:0] APPLY maximum clocks, [27:16] RELEASE maximum clocks
   * - 0x184
     - TRE_CFG
     - 64
     - [11:0] BLANK updates after hand-back, [16] EN
   * - 0x188
     - RPR_GUARD
     - 0x8000040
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
lock. Set s starts at 0x400 + 0x40 s and holds nine words. Each set resets to
the values below. Offsets 0x24 to 0x3C of each set are not mapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Format
   * - 0x00
     - KP
     - 2162 (33.78)
     - [17:0] Q12.6
   * - 0x04
     - KI
     - 6683 (0.408)
     - [17:0] Q4.14
   * - 0x08
     - KD
     - 22954 (358.66)
     - [17:0] Q12.6
   * - 0x0C
     - ALPHA
     - 125823 (0.960)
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

Reduced-precision shadow
========================

In the default build, evr_rpr runs two shadow compensators (lower and upper)
with 10-bit coefficients and 20-bit integrators in interval arithmetic. The
shadow coefficients are the main ones without their 8 lowest bits, rounded
down for the lower channel and up for the upper, and the shadow integrator is
the main integrator without its 16 lowest bits. The bounds are the lower
channel's command minus ``RPR_GUARD.GUARD`` and the upper channel's command
plus the guard. The voter acts at edge 6.

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - bounds inverted, or wider than ``RPR_GUARD.WIDTH``
     - reject the pair, pass the main command, re-anchor both channels from
       the main, ``WARN.REJECT``
   * - rejection on more than ``RPR_CFG.REJECT`` consecutive updates
     - ``FAULT.RPR``
   * - main inside the bounds
     - pass the main command
   * - main outside valid bounds
     - pass the midpoint, ``WARN.VIOLATION``
   * - three consecutive violations
     - main integrator loaded from the midpoint of the shadow integrators,
       ``WARN.ROLLBACK``
   * - violations again within ``RPR_CFG.RELOCK`` updates after two
       rollbacks
     - lock: command from the shadow midpoint with the derated set,
       ``FAULT.RPR``, ``STATUS.LOCK``, regulation continues
   * - main inside the bounds and within ``RPR_CFG.FINE`` of the midpoint
     - re-anchor both channels from the main

In lock a rejected pair holds the last command and re-anchors the channel
farther from it from the other channel, and rejection that persists in lock
latches ``FAULT.RPR_STOP``. Lock ends only with a commit, which loads the main
integrator from the shadow midpoint. The voter state is triplicated.

Transient engine
================

In the default build and in REGULATE only, evr_tre compares every error
sample with ``TRE_APPLY.LEVEL`` and the two-sample change e[n] - e[n-2] with
``TRE_APPLY.SLOPE``. A larger undershoot fires every enabled, healthy phase
for at most ``TRE_TIME.APPLY`` clocks. An overshoot past ``TRE_RELEASE``
tri-states them all for at most ``TRE_TIME.RELEASE`` clocks. Each override
ends early when the error comes back inside its exit level. A phase still
honours its current limit and minimum off-time. The integrators hold during
the override. At hand-back the main and shadow integrators are preset from the
charge delivered during the event, measured from the current samples, and
``TRE_CFG.BLANK`` updates of blanking follow.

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
   s_k = clamp(e_k >>> GAIN, -L, L)             edge 8

R[n] = ceil(65536 / n) for n from 1 to 8 and 0 otherwise, h is
2^(GAIN - 1) (0 for GAIN 0), and L = min(``BAL.LIMIT``, 61). The stored trim
s_k is 0 for an inactive phase or with ``PHASE_CFG.BALANCE`` clear, and so is
the trim in effect. Otherwise the trim in effect is t_k = clamp(s_k, -L, L),
registered every clock from the stored trim and the present L, so a command
uses the trim in effect of the clock before it. Inactive phases hold both filter states at
0, so a phase that is added starts at zero trim. The average uses the phase
count, and a count of 0 gives an average of 0. A tag of N or more is ignored.

Each section averages over about 16 updates, so the pair spans about one
switching period at the default period and passes about 7% of the 800 kHz
ripple.

The trimmed command of phase k is loaded at the edge after the command
strobe (edge 7) and is held until the next command:

.. code-block:: text

   duty_k = min(65535, (cmd * (1024 + t_k)) >> 10)

This equals clamp(cmd + ((cmd * t_k) >>> 10), 0, 65535). The trims used are
the ones stored at edge 8 of the previous update.

The trim is proportional. A phase that carries D current codes more than the
average gets a trim of about -D x 2^(8 - GAIN) / 1024. With output voltage
Vout and phase inductance L, the difference current then closes a loop at
about Vout x 2^(11 - GAIN) / (1024 x L) rad/s. For the default GAIN of 8,
0.75 V and 100 nH this is about 9 kHz, and every step down in GAIN doubles
it. GAIN from 6 to 10 is the useful range, because at 1.2 V and GAIN 5 or
less the filter and the PWM delay leave too little phase margin.

Cycle-by-cycle limits and diode emulation
-----------------------------------------

.. list-table::
   :header-rows: 1

   * - Flag
     - High in the clock after an edge at which the latest sample of phase k
   * - end (``bal_end``)
     - is above ``OCP_PHASE.LIMIT``, both taken as signed codes
   * - off (``bal_off``)
     - is below -``OCP_NEG``, or, with ``PHASE_CFG.DIODE`` set, below ``DE``
       taken as a signed code

Both flags are loaded at every clock from the latest samples and the present
limits, so they follow a new sample or a new limit one clock later. They are
low for an inactive phase and until its first sample after it became active.
They do not depend on ``PHASE_CFG.BALANCE``. The PWM ends the pulse of a phase
whose end flag is high, no earlier than MIN_ON, and tri-states a phase whose
off flag is high until its next period start.

Reset clears the trims, the filters, the flags and the trimmed commands.

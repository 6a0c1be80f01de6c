======================================
Villarrica-DPD interface specification
======================================

1. Design
=========

Villarrica-DPD linearizes the transmit path of an eight-carrier uplink. One
complex sample enters on AXI4-Stream in every clock cycle, passes two
crest-factor reduction (CFR) passes and the predistortion actuator, and
leaves on the DAC port a fixed number of cycles later. The adaptation loop
captures the actuator input and the observation ADC feedback and computes new
actuator coefficients. APB4 reaches every register, the coefficient banks and
the capture memories.

The block has one clock and one reset domain. Every pipeline stage holds at
most one 16x16 multiply or one 32-bit add, and wider accumulators carry
between two stages. The reset input is asserted
asynchronously and released through a synchronizer. Everything in this
document is stated at the ports, so that the reference model and the tests
can be written from it alone.

1.1 Build parameters
--------------------

The top level ``vl_top`` takes four parameters. The default build is the one
that is delivered. Other values are built by tests only.

=================  =========  =================  ==================================
Parameter          Default    Range              Meaning
=================  =========  =================  ==================================
``NUM_CARRIERS``   8          1 to 8             carriers with registers and NCOs
``DPD_ORDER``      7          3 to 9             nonlinear order ``K``
``DPD_MEMORY``     4          1 to 6             memory depth ``M``
``CAP_DEPTH``      4096       1024 to 8192       capture length, a power of two
=================  =========  =================  ==================================

2. Ports
========

The ports are listed below. All inputs are sampled and all outputs change on
the rising edge of ``clk``. Every output is driven from a flip-flop.

===================  ====  =====  =====================================================
Port                 Dir   Width  Description
===================  ====  =====  =====================================================
``clk``              in    1      clock, 480 MHz, one sample per cycle
``rst_n``            in    1      asynchronous reset, active low
``s_axis_tvalid``    in    1      input sample valid
``s_axis_tready``    out   1      input ready
``s_axis_tdata``     in    32     I in [15:0], Q in [31:16], two's complement Q1.15
``dac_valid``        out   1      DAC sample valid
``dac_i``            out   16     DAC I, two's complement Q1.15
``dac_q``            out   16     DAC Q, two's complement Q1.15
``adc_valid``        in    1      feedback sample valid
``adc_i``            in    14     feedback I, two's complement
``adc_q``            in    14     feedback Q, two's complement
``psel``             in    1      APB select
``penable``          in    1      APB enable
``pwrite``           in    1      APB write
``paddr``            in    12     APB byte address, bits [1:0] ignored
``pwdata``           in    32     APB write data
``pstrb``            in    4      APB byte strobes
``pprot``            in    3      APB protection, ignored
``pready``           out   1      APB ready
``prdata``           out   32     APB read data
``pslverr``          out   1      APB error response
``irq``              out   1      interrupt, level, active high
===================  ====  =====  =====================================================

2.1 Reset
---------

While ``rst_n`` is low, and for three cycles after it rises, the block is in
reset. Edge 0 (section 2.2) is the fourth rising edge after ``rst_n`` rises. ``s_axis_tready``, ``pready``, ``dac_valid``, ``dac_i``,
``dac_q`` and ``irq`` are low, ``prdata`` is zero and ``pslverr`` is low.
No transfer is accepted on either port and the feedback port is ignored.
Every register takes its reset value. The coefficient bank 0 holds the
identity set and is active and committed, bank 1 holds zeros, both pulse banks
are invalid and the frame counter is at zero.

A reset asserted in mid-traffic discards every sample in the pipeline. After
release the DAC port presents invalid, zero samples until the first accepted
sample has passed the pipeline. An APB transfer whose setup phase is in the
first cycle out of reset completes normally.

2.2 Input
---------

``s_axis_tready`` is high in every cycle out of reset in which ``CTRL.ENABLE``
is set. The block never applies back-pressure otherwise. A write of
``CTRL.ENABLE`` that completes at edge ``c`` applies from the slot sampled at
edge ``c + 2``. Each cycle with
``s_axis_tready`` high is one sample slot. A slot with ``s_axis_tvalid`` high
carries the sample. A slot with ``s_axis_tvalid`` low is an underflow. It
carries a zero sample marked invalid and increments the ``UNDERFLOW``
counter. A cycle with ``s_axis_tready`` low is also an invalid slot but is
not counted.

Slots and rising edges are numbered from the end of reset. Edge 0 ends the
first cycle in which the block is out of reset, which is the first cycle with
``s_axis_tready`` high when ``CTRL.ENABLE`` keeps its reset value. Slot ``s``
is the slot sampled at edge ``s``. The numbering runs on whether or not
``CTRL.ENABLE`` is set.

2.3 DAC port
------------

The DAC port presents one slot per cycle and cannot be stalled. Slot ``s`` is
presented in the cycle that starts at rising edge ``s + 481``
(``VL_TOP_LAT``). The latency is the same with and without DPD bypass and for
every register setting. An invalid slot leaves with ``dac_valid`` low and
``dac_i`` and ``dac_q`` zero.

2.4 Feedback port
-----------------

``adc_valid``, ``adc_i`` and ``adc_q`` carry the observation receiver
samples, one per cycle. The port has no ready signal. Samples are used only by
the capture unit. A cycle with ``adc_valid`` low inside a capture rejects that
capture. A sample whose I or Q equals the most positive or most negative
14-bit code is counted as clipped.

2.5 APB
-------

The slave follows APB4. Every transfer has exactly one wait state: ``pready``
is low in the first access cycle and high in the second, in which the transfer
completes. Transfers to ``CAP_DATA`` may have up to four wait states.
``pslverr`` is valid in the completing cycle. A transfer with ``pslverr`` high
changes no state. ``pprot`` is not used.

A write that can be refused for a reason other than its address (``CMD``,
the shadow carrier registers and the coefficient window) is judged in the
first access cycle against the state of that cycle, and acts at the edge that
ends it, one edge before the transfer completes. The decision and its effect
therefore see the same state, whatever the adaptation engine does in that
cycle. Every other write acts at the completing edge. A register read returns
the state of its first access cycle, and a read of the coefficient or step
window the state of its setup cycle.

A write updates only the bytes whose strobe is set. A field that spans
several bytes is taken as a whole word from the register's current value with
the strobed bytes replaced. A write command (``CMD``) acts only on the bits in
strobed bytes. A write to a read-only register returns ``pslverr``. Every
address not listed in section 8 returns ``pslverr`` on read and on write.

3. Frames and timing of changes
===============================

The frame counter advances once per slot and wraps every ``2^FRAME_LOG2``
slots. Slot ``s`` is a frame start when ``s mod 2^FRAME_LOG2 = 0``, so slot 0
is a frame start. A write to ``FRAME`` that completes at edge ``c`` decides
the frame starts from slot ``c + 2`` on, and slot ``c + 1`` still follows the
old length. The next frame start is then the next slot whose index is a
multiple of the new length.

Changes are applied at one of two kinds of point.

* At a frame start. The CFR threshold and window (``CFR_CFG``), ``CFR_EN``,
  the pulse bank swap of a carrier commit and the active carrier registers
  are sampled in the cycle of the frame-start slot ``F``. They apply to every
  peak whose sample is in slot ``F`` or later, in both passes, and to no peak
  of an earlier slot. The registers are sampled at edge ``F-1``, so a write
  that completes at edge ``F-1`` or ``F`` is first seen by the next frame
  start. While the adaptation loop holds the CFR state (section 7.5), frame
  starts keep the threshold, window, enable and pulse bank in force, and a
  change waits for the first frame start after the hold.
* At one sample boundary. ``DPD_BYPASS``, ``LIM_EN``, ``LIM_CFG`` and a
  coefficient bank swap apply from one slot ``S`` on. Every output slot before
  ``S`` uses the old setting and every slot from ``S`` on uses the new one.
  For a write or swap that completes at rising edge ``c``, ``S`` lies in the
  range ``c - 420`` to ``c + 20``. The position within that range is
  implementation-defined.

4. Crest-factor reduction
=========================

Two identical passes run in series. Each pass finds peaks in its own input
``x`` and subtracts scaled cancellation pulses from it. Pass 2 works on the
output of pass 1. Both passes use the threshold, window, pulse bank and
enable that were in force at the frame start of the peak's slot (section 3).

4.1 Magnitude and phase
-----------------------

Every slot's sample goes through a vectoring CORDIC. All CORDIC values are
20-bit two's complement and hold four times the sample value. For an input
``(I, Q)``:

#. ``x0 = 4*I``, ``y0 = 4*Q``, ``z0 = 0``. When ``x0 < 0``, ``x0 = -4*I``,
   ``y0 = -4*Q`` and ``z0 = 32768``.
#. For ``i = 0..15``: when ``y_i >= 0``, ``x = x + (y >>> i)``,
   ``y = y - (x >>> i)``, ``z = z + A[i]``. Otherwise ``x = x - (y >>> i)``,
   ``y = y + (x >>> i)``, ``z = z - A[i]``. Both updates use the values
   before the iteration. ``>>>`` is an arithmetic shift right.
#. The magnitude ``m`` is the final ``x`` and the phase ``phi`` is the final
   ``z`` modulo 2^16 (full circle = 65536).

The angle table ``A[i] = round(atan(2^-i) * 65536 / (2*pi))`` is
8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0.

The rotation CORDIC turns a vector ``(x0, 0)`` by an angle ``a``. When
``a[15] != a[14]``, ``x0`` is negated and ``a = a - 32768`` modulo 2^16. Then
for ``i = 0..15``, with ``z`` read as a signed 16-bit value: when ``z >= 0``,
``x = x - (y >>> i)``, ``y = y + (x >>> i)``, ``z = z - A[i]``. Otherwise
``x = x + (y >>> i)``, ``y = y - (x >>> i)``, ``z = z + A[i]``.

4.2 Peak search and qualification
---------------------------------

With ``T`` the threshold and ``W`` the window of the slot's context (``W``
from 1 to 8), slot ``n`` holds a qualified peak when all of these hold:

* the context is active (``CFR_EN`` set and its pulse bank valid),
* ``m[n] > m[n-k]`` for ``k = 1..W`` and ``m[n] >= m[n+k]`` for ``k = 1..W``,
* ``m[n] > Tc`` with ``Tc = (T * 26981) >> 12``.

An invalid slot has ``m = 0`` and is never a peak. Slots before slot 0 count
as ``m = 0``.

4.3 Excess
----------

The excess of a peak is ``e = x[n] - c`` with
``Tr = (T * 39797) >> 14``, ``(cx, cy)`` the rotation of ``(Tr, 0)`` by
``phi[n]``, and ``c = ((cx + 2) >>> 2, (cy + 2) >>> 2)``. Each component of
``e`` is saturated to 16 bits.

4.4 Allocation
--------------

Qualified peaks are handled in slot order. Each pass has six generators. A
generator that starts for the peak of slot ``n`` is busy for the peaks of
slots ``n+1`` to ``n+254`` and free again from slot ``n+255``. A peak goes to
the lowest-numbered free generator. When all six are busy the peak is
unserved: it is not cancelled and it increments the pass's ``UNSERVED``
counter. Every qualified peak is either served exactly once or counted exactly
once.

4.5 Cancellation
----------------

A served peak in slot ``n`` with excess ``e`` and pulse bank ``b`` adds the
term ``g[n+t]`` for ``t = -127..127``:

* ``P[t] = p_b[t]`` for ``t >= 0`` and ``P[t] = conj(p_b[-t])`` for ``t < 0``,
  where ``p_b[t]`` are the 128 stored taps of bank ``b`` (Q2.14).
* ``g_re = (e_re*P_re - e_im*P_im + 8192) >>> 14`` and
  ``g_im = (e_re*P_im + e_im*P_re + 8192) >>> 14``, computed exactly.

The pass output of slot ``n`` is ``y[n] = sat16(x[n] - sum(g))``, summed over
every served peak of that pass that covers slot ``n``, and computed per
component. An invalid slot has ``y = 0`` and stays invalid. The removed signal
of the pass is ``x[n] - y[n]``. Pass 2 adds the removed signal of pass 1 for
the same slot, so the exported ``r`` is the total removed by both passes
(18-bit two's complement).

Pass 1 takes slot ``s`` in the cycle after edge ``s`` and presents it to pass
2 ``VL_PASS_LAT`` (200) cycles later. Pass 2 presents it to the actuator 200
cycles after that.

5. Pulse synthesis and fair sharing
===================================

The composite pulse of a bank is a weighted sum of one prototype per enabled
carrier, shifted to the carrier frequency. The weight of a carrier sets how
much of the removed peak energy lands in its band. The fair-share controller
measures, frame by frame, the noise that CFR puts into each carrier and
steers the weights so that every carrier's estimated EVM is the same fraction
of its budget. The budget is a limit. The controller raises the threshold
once a carrier's estimate comes within a guard of its budget, and lowers it
again only when every carrier lies well below its budget.

5.1 Weights
-----------

Weights are Q2.14. A weight vector is normalized from nonnegative values
``v_c`` as ``w_c = floor(v_c * 16384 / V)`` with ``V`` the sum of all
``v_c``, and every weight is zero when ``V`` is zero.

At a carrier commit, with ``B_c`` the shadow EVM budget and ``SB`` the sum of
the shadow budgets of the carriers whose shadow ``ENABLE`` is set:

* a carrier with shadow ``ENABLE`` clear has ``v_c = 0``,
* a carrier enabled both in force and in its shadow keeps its weight,
  ``v_c = w_c``, also when its frequency, class or budget changes, unless
  the weights so kept sum to zero,
* a newly enabled carrier, and every kept carrier when the kept weights sum
  to zero, is seeded from its budget, ``v_c = floor(B_c * 16384 / SB)``, or
  zero when ``SB`` is zero.

A commit therefore leaves some weight nonzero whenever an enabled carrier
has a nonzero budget.

The new weights take effect, and read back in ``WEIGHT``, at the frame start
that applies the commit. A weight update of the controller (section 5.5) takes
its values from the weights in force.

5.2 Composite pulse
-------------------

The pulse for the new bank is built from the frequency word ``f_c``, pulse
class ``k_c`` and weight ``w_c`` of each enabled carrier. A commit takes the
frequency, class and enable from the shadow registers, and a weight update
takes them from the registers in force.

* ``p[0] = (16384, 0)``.
* For ``t = 1..127``, per enabled carrier:
  ``a = (w_c * h[k_c][t] + 8192) >>> 14``,
  ``theta = (t * f_c) mod 2^32``,
  ``j = ((theta + 2^21) >> 22) mod 1024``,
  ``p_re += (a * COS[j] + 8192) >>> 14`` and
  ``p_im += (a * SIN[j] + 8192) >>> 14``. Each sum starts at zero and is
  saturated to 16 bits at the end.

``COS[j] = round(16384*cos(2*pi*j/1024))`` and
``SIN[j] = round(16384*sin(2*pi*j/1024))``, with ``round`` to the nearest
integer and halves away from zero. The prototype of class ``k`` is
``h[k][t] = round(16384 * sinc(n_k*t/400) * kaiser(t))`` for ``t = 0..127``,
with ``sinc(x) = sin(pi*x)/(pi*x)``, ``sinc(0) = 1``, ``n_k`` = 0, 4, 12 and
28 for the symbol rates ``R_k`` = 4.8, 9.6, 19.2 and 38.4 Msym/s, and
``kaiser(t)`` the sample ``127 + t`` of a 255-point Kaiser window with
``beta_k`` = 3.5, 5, 5 and 5 (as NumPy's ``kaiser(255, beta_k)``). The cutoff
``n_k/800`` of the sample rate lies 2.4 MHz below half the symbol rate, so
the transition band of a 255-tap pulse ends inside the occupied band
(``R_k*(1+0.1)/2``) and the cancellation noise stays inside the carrier. The
class-0 prototype is the window alone. Computed from the spectra of
255-point Kaiser windows, ``beta_0`` = 3.5 keeps the highest response past
the 2.64 MHz band edge of a 4.8 Msym/s carrier lowest, about 23 dB below the
mean in the band, so some class-0 cancellation noise leaves the carrier. The
bank is valid when at least one carrier is enabled.

5.3 Commit
----------

A write of ``CMD.COMMIT`` starts a two-phase commit and sets
``STATE.COMMIT_PEND``. First the pulse and weights are computed from the
shadow registers and written into the idle pulse bank of both passes. The
idle bank is written only after it has drained, that is, after
``VL_DRAIN_CYC`` (512) slots have passed since the last swap and no generator
of either pass holds it. This phase ends within 3,072 slots of the command.
Then, at the first frame start ``F`` after the pulse is ready, at edge
``F-1``, every active carrier register takes its shadow value, the weights take
effect, the pulse bank swaps, ``COMMIT_PEND`` clears and ``COMMIT_DONE`` is
set in ``STATUS``. The swap happens even when no carrier is enabled. The new
bank is then invalid and CFR passes the signal through.

While ``COMMIT_PEND`` is set, a write to a shadow carrier register or to
``CMD.COMMIT`` returns ``pslverr`` and changes nothing.

A commit takes priority over a weight update. A commit requested while an
update is being synthesized waits for that synthesis to end and then
overwrites the idle bank. An update not yet applied when a commit is
requested is discarded, and so is one that would apply at the edge where the
``CMD.COMMIT`` write completes. A commit that acts at the edge where an
update applies, its write completing one edge later, lets the update apply
and then starts from the weights it applied.

5.4 Share measurement
---------------------

The controller measures each frame at the pass-2 output. For slot ``n`` it
takes the CFR input ``x[n] = u[n] + r[n]``, which equals the pass-1 input
sample, and the removed signal saturated to 16 bits, ``rs[n] = sat16(r[n])``.
Frame ``F`` covers the slots ``n = F .. F'-1`` up to the next frame start
``F'``, and ``j = n - F`` is the slot's index in the frame. The carriers,
frequencies and classes are those in force for the frame.

For each enabled carrier ``c`` and for each of the two signals ``s = x`` and
``s = rs``:

#. Downmix. With ``theta = (j * f_c) mod 2^32`` and
   ``i = ((theta + 2^21) >> 22) mod 1024``,
   ``a_re = (s_re*COS[i] + s_im*SIN[i]) >>> 14`` and
   ``a_im = (s_im*COS[i] - s_re*SIN[i]) >>> 14``, each 17 bits.
#. Integrators. Three cascaded integrators, modulo 2^38 and zero before
   ``j = 0``: ``I1[j] = I1[j-1] + a[j]``, ``I2[j] = I2[j-1] + I1[j]``,
   ``I3[j] = I3[j-1] + I2[j]``.
#. Decimation by ``D = 2^(7-k_c)`` (128, 64, 32 and 16 for classes 0 to 3).
   Output ``m`` is taken at ``j = (m+1)*D - 1`` for every such ``j`` in the
   frame: ``z[m] = I3[j]``.
#. Combs, modulo 2^38 and zero before ``m = 0``: ``C1[m] = z[m] - z[m-1]``,
   ``C2[m] = C1[m] - C1[m-1]``, ``C3[m] = C2[m] - C2[m-1]``, read as signed.
#. Scale and power. ``o = sat16(C3[m] >>> (3*(7-k_c)))`` per component and
   ``p[m] = o_re^2 + o_im^2``.
#. Sum. ``A`` is the sum of ``p[m]`` over the outputs whose ``j`` is at least
   ``VL_FSC_SETTLE`` (640), exact (48 bits).

The settle interval covers a pulse tail and three decimated outputs of the
slowest class, so ``A`` holds only slots whose cancellation and filter
history lie in the frame, and does not depend on the state the integrators
and combs start from. The results are ``A_x[c]`` and ``A_r[c]``.

The decimating filter weights the band centre more than a matched filter
does. The clipping noise sits nearer the centre of a carrier than its signal,
so the raw ratio reads high, by 0.7 dB (class 3) to 2.4 dB (class 1), the
inverse of the constants below. The noise is therefore scaled by a constant
``Kc[k]`` per class, computed by the table generator from the prototype
spectrum, the raised-cosine signal spectrum (roll-off 0.1) and the filter
response, so that the corrected ratio equals the matched-filter EVM for those
spectra. The constants are listed below.

=====  =============  ===========
Class  ``Kc[k]``      binary32
=====  =============  ===========
0      0.62036        0x3F1ECFC8
1      0.56914        0x3F11B2FD
2      0.71126        0x3F36154C
3      0.84491        0x3F584BDA
=====  =============  ===========

5.5 Weight and threshold control
--------------------------------

After a frame that is used (section 5.6) the controller evaluates, in
binary32 (section 7.4 rounding rules, products from left to right, sums in
carrier order), for each enabled carrier ``c`` of class ``k``:

* signal ``S_c = fl(A_x[c]) * 2^(7-k)``,
* noise ``N_c = fl(A_r[c]) * 2^(7-k) * Kc[k]``,
* allowance ``Q_c = S_c * b_c * b_c`` with ``b_c = fl(B_c) * 2^-16`` and
  ``B_c`` the budget in force,
* window signal ``Sw_c = fl(W_x[c]) * 2^(7-k)``, window noise
  ``Nw_c = fl(W_r[c]) * 2^(7-k) * Kc[k]`` and window allowance
  ``Qw_c = Sw_c * b_c * b_c``,
* raise levels ``R_c = Qw_c * r`` and ``Rf_c = Q_c * r``, lower levels
  ``L_c = Qw_c * l`` and ``Lf_c = Q_c * l``, with ``r = fl(RAISE) * 2^-16``
  and ``l = fl(LOWER) * 2^-16`` from ``FSC_GUARD``,

where ``fl`` converts an integer to binary32. The scale by ``2^(7-k)`` makes
the sums of every class count per slot.

The window sums are ``W_x[c] = floor((A_x[c] + H1_x[c] + H2_x[c] + H3_x[c]) / 4)``
and the same for ``W_r``, where ``H1`` to ``H3`` hold the sums of the frames
of the last three updates, ``H1`` the latest. Every update pushes the sums of
its own frame into ``H1`` and drops ``H3`` at its decision edge, with zero for
a carrier that was not live in that frame. An update that a ``CMD.COMMIT``
discards after its decision edge (section 5.3) still has its frame in ``H1`` to
``H3``, and a frame that a commit leaves unused (section 5.6) is not pushed.
Reset clears ``H1`` to ``H3``, and a commit keeps them.

The controller runs while ``FSC_CFG.FSC_EN`` is set. While it is clear no frame
is used, so the weights and ``O`` keep their values, and an update decided
before still applies. A carrier is silent when ``S_c < fl(SIGNAL_FLOOR) * 2^(FRAME_LOG2 + 8)``,
with ``FRAME_LOG2`` in force when the frame started. A silent carrier sets
``STATUS.SILENT`` and takes no part below. The other enabled carriers are
live. When no carrier is live, nothing else happens. Otherwise, with
``SQ = sum Q_c`` and ``SN = sum N_c`` over the live carriers:

* a live carrier is over its raise level when ``Nw_c > R_c`` and
  ``N_c > Rf_c``, and has margin when ``Nw_c <= L_c`` and ``N_c <= Lf_c``,
* a live carrier is over its share when ``N_c * SQ > SN * Q_c``.

``RAISE`` and ``LOWER`` are fractions of the allowance, that is of the
squared budget. The reset values 0xCB59 and 0x8FF6 put the raise level
1 dB and the lower level 2.5 dB below the budget, in EVM. The noise of one
frame scatters by several dB from frame to frame (design review, section 4,
R4-7), because the CFR removes few peaks in a frame and all carriers see the
same peaks, so a single frame is a poor estimate of the EVM that a matched
filter measures. The window
averages the powers of four frames, which brings the two levels close to
the budget. It lags the threshold by up to three updates, so the frame
itself must also be over the raise level (or at the lower level) to stop a
raise or a lowering running on after the noise has moved. ``LOWER`` must be
below ``RAISE``, because a raise takes precedence over a lowering.

The threshold in force is ``T = min(0xFFFF, THRESH + O)``, with ``O`` an
offset that reset clears and a commit keeps. The raise test uses the
``THRESH`` of the context in force from ``F'`` (the previous value when
``F'`` is held). ``FSC_CFG``, ``FSC_THR`` and ``FSC_GUARD`` are sampled
together at edge ``F'`` and serve the whole evaluation and decision of
frame ``F``. A write that completes at ``F'`` or later, including one inside
the evaluation, is first seen by the decision on the next frame. When a live
carrier is over its raise level and ``T + THR_STEP <= THR_MAX``, the
update raises the threshold,
``O = O + THR_STEP``, and sets ``STATUS.THR_RAISED``. Otherwise, when
``O > 0`` and every live carrier has margin, it lowers the threshold,
``O = max(0, O - THR_STEP)``. In every other case ``O`` is kept. Every
update also steps the weights, so a raise does not hold up the sharing. A
weight step forms ``v_c = w_c * (256 - WEIGHT_STEP)`` for a live carrier over its
share, ``v_c = w_c * (256 + WEIGHT_STEP)`` for another live carrier and
``v_c = 256 * w_c`` for a silent carrier, each raised to at least 512, and
``v_c = 0`` for a disabled carrier, and normalizes them (section 5.1). The
update ends in a synthesis with the registers in force (section 5.2). The floor of 512 keeps every enabled weight at 1 LSB or more after
normalization, because a weight at zero could no longer be moved by a
multiplicative step.

``SHARE`` and ``STATUS.SILENT`` change at the decision edge, and
``STATUS.THR_RAISED`` is set within four edges after it. A ``CMD.COMMIT``
write that completes two or three edges after the decision edge discards the
raise before it reaches ``THR_RAISED``, and one that completes one edge after
it leaves the frame unused (section 5.6). A later one discards the update but
leaves ``THR_RAISED`` set.

Each used frame updates ``SHARE`` of every carrier: the measured share
``N_c / SN`` and the estimated EVM ``sqrt(N_c / S_c)``, both Q0.16 truncated
and saturated at 0xFFFF, and both zero for a carrier that is not live. They
are computed with the reciprocal and reciprocal square root of section 7.4
and are within 2 LSB of the exact values of the binary32 operands. Both fields
are zero for a live carrier whose ``N_c`` is zero. When ``S_c`` is zero and
``N_c`` is not, which needs a ``SIGNAL_FLOOR`` of zero, the EVM field is
0xFFFF.

The CFR targets need a ``THR_STEP`` of 64 and frames of 4,096 slots
(``FRAME_LOG2`` 12), with ``THRESH`` about 6 dB above the input rms. So set,
an eight-carrier composite of classes 1 and 2 with budgets of 3 % to 8 %
reached 6.7 to 6.9 dB PAPR at 1e-4, with every carrier at 0.85 of its budget
or less and within 0.34 dB of its share. The reset step of 0x100 left the
PAPR between 6.8 and 7.3 dB at frames of 1,024 to 8,192 slots, and frames of
1,024 slots can leave a carrier more than 1 dB from its share.

5.6 Update timing
-----------------

The decision from frame ``F`` is taken at edge ``F' + VL_FSC_DECIDE``
(2,048), where ``F'`` is the next frame start. The frame is used only when
all of the following hold:

* its context was active (``CFR_EN`` set and its pulse bank valid),
* the context loaded at ``F'`` has the same threshold in force, window and
  enable,
* ``FSC_EN`` was set as sampled at ``F'``,
* in no cycle after edge ``F-1`` up to the decision edge was a commit
  requested or pending, or a weight update decided, being synthesized or
  waiting. A commit or update that applies at edge ``F-1`` therefore leaves
  frame ``F`` usable.

A used frame with at least one live carrier decides an update. Its pulse is
synthesized into the idle bank, and the new weights, pulse bank and offset
``O`` take effect together at the first frame start ``F''`` with
``F'' >= F' + 2*VL_FSC_DECIDE`` at which the CFR state is not held
(section 7.5). ``WEIGHT`` and ``CFR_EFF`` show them from that frame start.
Because the frames measured while an update waits are not used, every update
is judged by a frame that was measured entirely under the one before it.

6. Actuator
===========

6.1 Basis
---------

The actuator input ``u`` is the output of pass 2. For each slot the basis
terms ``b_1..b_K`` are formed (16-bit complex each):

* ``b_1 = u``.
* ``m = min(65535, (((mu >> 3) * 39797 + 16384) >> 15))``, where ``mu`` is
  the CORDIC magnitude of ``u`` (section 4.1). ``m`` is ``|u|`` in unsigned
  Q1.15.
* ``q_1 = m`` and ``q_j = min(65535, (q_(j-1) * m + 16384) >> 15)`` for
  ``j = 2..K-1``.
* ``b_k = sat16((q_(k-1) * u + 16384) >>> 15)`` per component for ``k >= 2``.

An invalid slot has ``u = 0``. Basis values of slots before slot 0, or before
a reset, are zero.

6.2 Products and sum
--------------------

Coefficient ``a[k][m]`` (``k = 1..K``, ``m = 0..M-1``) multiplies
``b_k`` of slot ``n - m``. ``a[1][m]`` is Q2.14 and ``a[k][m]`` for
``k >= 2`` is Q4.12. With ``s = 11`` for ``k = 1`` and ``s = 9`` otherwise,
each term is
``t_re = ((a_re*b_re) >>> s) - ((a_im*b_im) >>> s)`` and
``t_im = ((a_re*b_im) >>> s) + ((a_im*b_re) >>> s)``. All terms of the slot
are summed exactly, and ``v = sat16((sum + 4) >>> 3)`` per component. Every
term of one slot uses the coefficients of one bank. The identity set
(``a[1][0] = 16384``, all others zero) gives ``v = u`` exactly.

6.3 Limiter and bypass
----------------------

When ``LIM_EN`` is set and the CORDIC magnitude of ``v`` exceeds
``Lc = (L * 26981) >> 12``, with ``L`` the ``LIM_CFG.LIMIT`` field, the output
is the rotation of ``((L * 39797) >> 14, 0)`` by the phase of ``v``, rounded
as ``(x + 2) >>> 2`` and saturated per component, and ``LIM_CLIP`` counts the
slot. Otherwise the output is ``v``. With ``DPD_BYPASS`` set the output is
``u`` itself, and the limiter neither acts nor counts. An invalid slot leaves
as zero.

6.4 Coefficient banks
---------------------

There are two banks of ``K*M`` complex coefficients. One bank is active and
feeds the actuator. The sequencer alone chooses the active bank and tags which
bank holds the committed set and which a trial. After reset bank 0 holds the
identity set and is active and committed, and bank 1 holds zeros.

The host writes a coefficient over APB only while ``ADAPT_EN`` is clear, the
adaptation engine is idle and the addressed bank holds neither the committed
set nor a trial. Such a write sets the bank's host-loaded flag
(``STATE.HOST_LOADED``). Any other coefficient write returns ``pslverr``.
A write of ``CMD.SWAP`` makes the idle bank active and committed at one sample
boundary (section 3). It is accepted only while ``ADAPT_EN`` is clear, the
engine is idle and the idle bank's host-loaded flag is set. Otherwise it
returns ``pslverr`` and changes nothing. The flag of a bank is cleared by
reset and by every engine write to that bank, so that a swap never installs a
candidate the engine wrote or half wrote. An accepted swap changes
``STATE.COEF_ACTIVE`` and ``COEF_COMMIT`` and sets ``SWAP_DONE`` at the edge
where it acts. The bank it takes out of use can be written from then on, and
every slot before the swap's slot ``S`` (section 3) still uses the values
that bank held at the swap. Coefficients of either bank can be read at any
time.

7. Adaptation
=============

The adaptation loop adapts the actuator coefficients by direct learning. A
capture records the actuator input ``u`` and the observation feedback, aligns
the feedback to ``u`` and normalizes its gain. The Newton engine builds the
Gram matrix and gradient of the basis over the capture, solves a damped and
regularized Newton step in floating point and writes the candidate set into a
free coefficient bank. An evaluation pair then judges the candidate against
the committed set, and the sequencer accepts or rolls it back.

7.1 Capture
-----------

A capture starts at a frame start ``F`` chosen by the sequencer (section
7.5). It records ``CAP_DEPTH + 8`` actuator input slots, ``u[k]`` for
``k = 0 .. CAP_DEPTH+7``, the first being slot ``F`` as it enters the
actuator. The slot ``u[k]`` reaches the DAC port 81 cycles after it enters the
actuator. The raw feedback ``f[j]``, ``j = 0 .. CAP_DEPTH+87``, is recorded
from the ADC sample taken ``81 + PLANT_DELAY - 40`` cycles after ``u[0]``
entered the actuator, one sample per cycle. The nominal partner of ``u[n]`` is
therefore ``f[n+40]``, and every lag of the search below and both interpolation
margins find recorded samples.

The processing range is ``n = 8 .. CAP_DEPTH+7`` (``CAP_DEPTH`` samples). The
eight samples before it supply the memory taps of the basis.

A capture is rejected with the lowest reason code that applies. The codes are
listed below.

====  ==========  ===========================================================
Code  Name        Condition
====  ==========  ===========================================================
1     CLIP        more than ``CLIP_LIMIT`` raw samples with I or Q at the most
                  positive or most negative 14-bit code
2     GAP         ``adc_valid`` low for any recorded raw sample
3     UFLOW       any recorded ``u`` slot invalid (underflow or disabled input)
4     BYPASS      ``DPD_BYPASS`` set for any recorded ``u`` slot
5     CORR        correlation peak at the edge of the lag range or weaker than
                  ``CORR_MIN``
6     GAIN        ``|G|`` outside ``GAIN_MIN/64 .. GAIN_MAX/64``
====  ==========  ===========================================================

The fields of ``CAP_CFG`` and ``CAP_QUAL`` are sampled once for each capture,
at edge ``F + 401``, and are held until the capture is accepted or rejected. A
write that completes at edge ``F + 400`` or earlier applies to the capture of
frame start ``F``. A write that completes later applies first to the next
capture.

7.2 Alignment and gain
----------------------

Alignment runs in these steps. Steps 1 and 2 run once, and steps 3 and 4
repeat until the delay settles.

#. Coarse delay. For the 64 lags ``l = 0..63``,
   ``c(l) = sum over n = 8..1031 of conj(u[n]) * f[n+8+l]``. The peak ``l*``
   is the lag of largest ``|c(l)|`` (the lowest on a tie). The capture is
   rejected (CORR) when ``l*`` is 0 or 63 or when
   ``|c(l*)|^2 < (CORR_MIN/65536) * sum|u[n]|^2 * sum|f[n+8+l*]|^2`` over
   the same ``n``. The correlation may drop low-order bits, keeping at least
   24 significant bits of every sum.
#. Fractional delay. With ``A``, ``B`` and ``C`` the magnitudes at
   ``l*-1``, ``l*`` and ``l*+1``, ``delta = (A - C) / (2*(A - 2*B + C))``,
   clamped to -0.5 .. 0.5. The delay is ``d = l* - 32 + delta``, held in
   signed Q8.8.
#. Interpolation. With ``i0 = floor(d)`` and ``mu = d - i0``, a cubic
   Lagrange (Farrow) interpolator gives
   ``y[n] = sat16((sum over k = -1..2 of H_k * f[n+40+i0+k] + 2048) >>> 12)``
   for every ``n``, per component and computed exactly. The taps ``H_k``
   are the Lagrange weights in Q2.14, ``16384 * h_k(mu)`` rounded to the
   nearest integer (ties to even), with
   ``h_-1 = -mu(mu-1)(mu-2)/6``, ``h_0 = (mu+1)(mu-1)(mu-2)/2``,
   ``h_1 = -(mu+1)mu(mu-2)/2``, ``h_2 = (mu+1)mu(mu-1)/6``. The same pass
   forms the fit sums listed below over the processing range, as exact
   integers. They use two regressors, computed per component:
   ``du[n] = (u[n+1] - u[n-1]) >>> 1``, with ``du[CAP_DEPTH+7] = 0``, and
   ``g[n] = (p[n] * u[n]) >>> 15``, with
   ``p[n] = min(|u[n]|^2 >> 14, 32767)``.
#. Delay step. The sums fit ``y[n] = G*u[n] + H*du[n] + K*g[n]`` by least
   squares, and the step is ``-Re(H/G)`` samples. The regressor ``g`` takes
   up the third-order compression and AM/PM of the amplifier, which would
   otherwise pull the fitted delay of a narrow carrier. Because
   ``G`` is fitted jointly, it cannot absorb the carrier-phase part of the
   delay of an off-centre carrier. The step in units of 1/256 sample is
   ``t = -256 * Re(n * conj(m)) / |m|^2``, rounded to the nearest integer
   (ties to even) and saturated to 16 bits, with

   * ``q = 1/(Q + 1)`` and ``r = 1/(D - |c|^2*q + 1)``,
   * ``s = r * (a - q*b*conj(c))``,
   * ``w1 = Ag - q*b*v3`` and ``w2 = v2 - q*c*v3``,
   * ``m = w1 - s*w2`` and ``n = r*(P - |b|^2*q)*w2 - conj(s)*w1``.

   This is the fit with ``g`` eliminated first, ``n/m`` being ``H/G``. The
   added ones keep the reciprocals finite for a capture without third-order
   content. The terms are evaluated in binary32, with round to nearest even
   and subnormals flushed to zero, in an order that is not specified, so an
   exact evaluation can differ from ``t`` by one unit, or more when the fit
   is ill-conditioned. When ``|t| <= 4``, alignment ends, and the final
   delay is ``d_f = d + t/256``. Otherwise ``t`` is clamped to -4096 .. 4096,
   ``d`` becomes ``d + t/256``, and step 3 is repeated. The fourth
   interpolation pass ends alignment in either case, with ``d_f = d`` when
   its ``|t|`` is above 4. Every new ``d`` and ``d_f`` is saturated to
   -8192/256 .. 8191/256. The wide
   clamp is needed because the correlation peak of a narrow carrier is flat,
   so ``l*`` can lie several samples from the delay, while the fitted step
   stays accurate over that distance. The saturation keeps every
   interpolator tap inside the recorded samples.
#. Gain. With ``Ag`` and ``v2`` of the last pass and ``tau = d_f - d`` in
   samples, ``G = (Ag - tau*v2)/P``. The term ``tau*v2`` is the first-order
   change of ``Ag`` over the final step, so ``G`` is the gain at ``d_f``. It
   is evaluated in binary32 like the step and gives ``gi = 1/G``, stored in
   Q2.14 (rounded, saturated).
#. Final pass. One more interpolation pass, with the taps of step 3 at
   ``d_f``, writes the final ``y`` into the aligned memory, and the error and
   powers of section 7.3 are formed from that ``y`` in the same pass. The
   error power therefore measures the coefficient set at the fitted delay
   rather than the residual of the last step. The pass also forms ``Ag`` of
   the final ``y``, and ``gi_f``, the inverse of ``Ag/P`` evaluated and
   stored as ``gi``. The first-order ``G`` comes within a few LSB of that
   gain for a signal with little power near half the sample rate, and about
   1 % from it for a white one. When ``gi_f`` differs from ``gi`` by more
   than one LSB in either component, ``gi`` takes the value ``gi_f`` and one
   more pass over the final ``y`` forms the error and powers again. The
   ``gi`` reported is therefore within one LSB of ``gi_f``.

The fit sums are listed below, each over ``n = 8 .. CAP_DEPTH+7``.

======  ==========================
Sum     Definition
======  ==========================
``P``   ``sum |u[n]|^2``
``D``   ``sum |du[n]|^2``
``Q``   ``sum |g[n]|^2``
``a``   ``sum conj(u[n]) * du[n]``
``b``   ``sum conj(u[n]) * g[n]``
``c``   ``sum conj(du[n]) * g[n]``
``Ag``  ``sum conj(u[n]) * y[n]``
``v2``  ``sum conj(du[n]) * y[n]``
``v3``  ``sum conj(g[n]) * y[n]``
======  ==========================

The final ``y`` stays in the aligned memory. A capture is rejected (GAIN)
before the final pass when ``|G|`` is out of range. An accepted capture reports
``gi`` in ``ADP_GINV`` and ``d_f`` in ``ADP_DELAY``, and a rejected one leaves
both registers as they were.

7.3 Error and powers
--------------------

The normalized feedback and the error of sample ``n`` are, per component and
computed exactly,
``yg_re = (y_re*gi_re - y_im*gi_im + 8192) >>> 14``,
``yg_im = (y_re*gi_im + y_im*gi_re + 8192) >>> 14`` and
``e = sat16(u - yg)``. Over the processing range, the error power is
``E = sum |e[n]|^2`` and the input power ``P = sum |u[n]|^2``, both exact
integers, reported as binary32 rounded to nearest.

7.4 Newton step
---------------

The engine uses the basis of section 6.1 computed from the captured ``u``.
Column ``p = (k-1)*M + m`` holds ``phi_p(n) = b_k(n-m)``. Over the
processing range it forms the exact fixed-point Gram matrix
``R[p][q] = sum conj(phi_p(n)) * phi_q(n)`` for ``p <= q`` and the gradient
``g[p] = sum conj(phi_p(n)) * e[n]``.

The solve works in binary32 arithmetic (sign, 8-bit exponent, 24-bit
significand, round to nearest even, subnormal operands read as zero and
results flushed to zero when they are subnormal after rounding) on the
equilibrated and regularized system.

#. Equilibration. ``D[p] = 1/sqrt(R[p][p])``, except that ``D[p] = 0`` when
   ``R[p][p]`` is below ``2^-20`` of the largest diagonal entry. Then
   ``S = D*R*D + lambda*I`` and ``h = D*g``, with ``lambda`` the
   ``ADP_LAMBDA`` value (Q0.24), raised to ``2^-9`` when it is smaller.
#. Factorization ``S = L*Dg*L^H`` with ``L`` unit lower triangular and
   ``Dg`` real diagonal. The solve fails when a pivot falls below
   ``lambda/4`` or any result overflows.
#. Forward and back substitution give ``z``.
#. The step is ``delta[p] = D[p]*z[p]``, readable in the step window
   (section 8.6).

Reciprocals and reciprocal square roots are faithful (in error by less than
one unit in the last place). The candidate is computed in binary32 as
``a_new[p] = sat16(rne(a[p] + mu_eff * delta[p] * 2^F_k))``, where ``a`` is
the committed set, ``F_k`` the fraction bits of the coefficient's order
(section 6.2) and ``mu_eff = MU/32768 * 2^-h`` with ``h`` the number of
rollbacks since the last acceptance (at most 8). ``MU``, ``LAMBDA`` and ``h``
are sampled when the step starts, and again when a kept step is written anew
after a rollback (section 7.5). Such a write uses the step window as it
stands and the committed set. The reset ``MU`` of 1.0 takes the whole step,
because a half step leaves the weakly excited high-order directions short of
their solution after eight iterations, and those directions decide the error
once the amplifier is driven harder (design review, section 4, R4-10). The
candidate is written into a bank that holds neither the committed set nor a
trial, which clears that bank's host-loaded flag. A failed solve writes
nothing.

7.5 Iteration, evaluation and rollback
--------------------------------------

While ``ADAPT_EN`` is set and ``DPD_BYPASS`` clear, the sequencer runs
iterations. A capture starts at a frame start at least ``CAPTURE_INTERVAL``
frames after the previous capture start. One iteration runs as follows.

#. Gram capture with the committed set active, unless the evaluation capture
   of the previous, accepted iteration is still in the capture memories.
#. Newton step into the free bank (section 7.4).
#. Reference capture with the committed set active. The CFR threshold and
   pulse bank are held from the start of this capture to the end of the
   evaluation capture.
#. Trial swap at a sample boundary. The candidate bank becomes active and is
   tagged as the trial.
#. Evaluation capture at the next permitted frame start.
#. Judgement. The input powers are compared first. When
   ``|P_t - P_r| > P_r/8`` the drive changed too much between the two
   captures: the committed set is restored and the pair is repeated from step
   3, with no rollback counted. Otherwise the trial is rolled back when
   ``E_t * P_r * A > (1 + MARGIN/65536) * E_r * P_t * B`` and accepted
   otherwise. ``A = B = 1`` when ``P_t >= P_r``. When ``P_t < P_r``,
   ``A = p_r^(K-1)`` and ``B = p_t^(K-1)`` with ``K = DPD_ORDER``,
   ``p_r = P_r * 2^-e``, ``p_t = P_t * 2^-e`` and ``e`` the binary exponent of
   ``P_r`` (so ``1 <= p_r < 2``). Every step is binary32, the products are
   formed from left to right and each power by repeated multiplication
   (``p*p``, then ``(p*p)*p`` and so on).

The error power of a set grows with drive at least as ``P`` (linear error)
and at most as ``P^K`` (distortion of order ``K``). The rule takes the slowest
growth when the trial saw more drive than the reference and the steepest when
it saw less, so an accepted trial never has more than ``1 + MARGIN/65536``
times the reference error power at equal drive, while the few percent of
power that ordinary traffic varies between two captures (design review,
section 3, T3-1) is judged instead of repeated.

An accepted trial becomes the committed set, ``h`` returns to 0, and its
evaluation capture supplies the next Newton step. A rollback restores the
committed set at a sample boundary and increments ``h``. With ``ADAPT_CONT``
set, the iteration after a rollback keeps the step of the rolled back trial:
steps 1 and 2 are replaced by a new candidate written from the step window
with the new ``h`` (section 7.4), shown as state 6, and the iteration goes on
at step 3. This keeps a rollback from costing a capture and a Gram build.
``iter_cycles`` and ``iter_cycles_passes`` judge the interval between
successive ``ITER`` advances against 250,000 cycles at frames of 32,768
slots, the second with four interpolation passes on nearly every capture
(test plan, section 4.1). The first iteration after ``ADAPT_EN`` is set adds
a Gram capture, and a rejected capture or a repeated pair adds a capture, so
those iterations can take longer. Every other start of an iteration (after
an accepted trial, a failed solve, a ``STEP_ONLY`` step, or a stop) solves a
new step. With ``ADAPT_CONT`` clear, the engine stops after one iteration
and stays idle until ``ADAPT_EN`` is cleared and set again. With
``STEP_ONLY`` set, an iteration ends after step 2: the candidate stays in the
free bank, no evaluation pair is run, and the capture memories still hold the
capture the step was solved from, so the step can be checked against a
reference. ``STEP_ONLY`` is read at the edge that ends the Newton step and
``ADAPT_CONT`` at the edge that finishes the iteration, so a write during an
iteration decides how that iteration ends.

The engine state reads in ``STATE.ENGINE`` as 0 idle, 1 waiting for a
capture slot, 2 capturing, 3 aligning, 4 building the Gram matrix, 5 solving,
6 writing the candidate, 7 reference capture, 8 evaluation capture and 9
judging. A capture of frame start ``F`` moves the state from 1 to 2, 7 or 8
at edge ``F + 400``, as ``u[0]`` enters the actuator (section 7.1). A Gram
capture moves on to 3 at the edge that takes its last raw feedback sample
from the ADC port, and a reference or evaluation capture shows 7 or 8 until
it ends.

A rejected capture counts by reason and sets ``CAP_REJECT``. A rejected Gram
or reference capture is retried at the next permitted frame start, and a
rejected reference capture releases the CFR hold until that retry starts. A
rejected evaluation capture fails the evaluation: the trial is rolled back
and both reason codes are reported in ``ADP_STAT``. More than
``REJECT_LIMIT`` consecutive rejections set ``REJ_LIMIT``, and the retries go
on. The trial reason in ``ADP_STAT`` bits 7 to 4 holds the reason of the
last failed evaluation until reset, and an accepted trial does not clear it.

An accepted reference capture writes its ``E`` and ``P`` into ``ADP_EREF`` and
``ADP_PREF``, and an accepted evaluation capture writes them into
``ADP_ETRIAL`` and ``ADP_PTRIAL``. No other capture writes these registers. A
rejected capture, a Gram capture and a capture discarded after a mode change
leave all four as they were, so after a rejected evaluation capture
``ADP_ETRIAL`` and ``ADP_PTRIAL`` still hold the last accepted evaluation
capture.

Every restore of the committed set is counted once. A judged rollback and a
failed evaluation count in ``ROLLBACK``, set ``STATUS.ROLLBACK`` and
increment ``h``. A pair repeated for a drive change and a trial ended by a
mode change (section 7.6) count in ``RESTORE`` and leave ``h`` as it is.

An iteration finishes at exactly one of these events: an accepted trial, a
judged rollback, a failed evaluation, a failed solve, or the end of a
candidate write with ``STEP_ONLY`` set. ``ITER`` and ``STATUS.ITER_DONE``
advance once at that event, at the same edge as the ``ACCEPT``, ``ROLLBACK``
or ``SOLVE_FAIL`` count that it makes. A pair repeated for a drive change, a
rejected Gram or reference capture (also past ``REJECT_LIMIT``) and, with
``STEP_ONLY`` clear, a candidate written anew after a rollback finish no
iteration.

7.6 Mode changes
----------------

A carrier commit request, entering DPD bypass and clearing ``ADAPT_EN`` each
abandon the iteration in progress and roll back an active trial, which counts
in ``RESTORE``. The engine
reports idle only after that. A capture or Newton step already running is
completed first and its result discarded, so the engine can take up to the
length of a capture plus a Newton step to report idle. Meanwhile
``STATE.ENGINE`` shows the states of that work as in section 7.5 (2, then 3
for a Gram capture), and a discarded capture that passes its checks still
reports its gain and delay (section 7.2). A rejection or solve
failure of such discarded work is still counted, but the abandoned iteration
does not advance ``ITER``. After a carrier commit, adaptation resumes by
itself ``FREEZE_FRAMES`` frames after the pulse bank swap, with a fresh Gram
capture. Requests that meet in one cycle are ordered: freeze rollback, then
accept or rollback, then trial swap, then host swap.

8. Register map
===============

Registers are 32 bits wide. The tables give the byte address, the access
(RW read-write, RO read-only, WO write-only reading zero, W1C write one to
clear, WC cleared by any write) and the reset value. Unused bits read as zero
and ignore writes.

8.1 Global registers
--------------------

The global registers are listed below.

=======  ============  ======  ============  =========================================
Addr     Name          Access  Reset         Fields
=======  ============  ======  ============  =========================================
0x000    ID            RO      0x564C4450    block identifier
0x004    BUILD         RO      build         [3:0] NUM_CARRIERS, [7:4] DPD_ORDER,
                                             [11:8] DPD_MEMORY, [15:12] log2 CAP_DEPTH
0x008    CTRL          RW      0x00000001    [0] ENABLE, [1] CFR_EN, [2] DPD_BYPASS,
                                             [3] LIM_EN, [4] ADAPT_EN, [5] ADAPT_CONT,
                                             [6] STEP_ONLY
0x00C    CMD           WO      0             [0] COMMIT, [1] SWAP
0x010    FRAME         RW      0x0000000F    [4:0] FRAME_LOG2, 10 to 20
0x014    CFR_CFG       RW      0x00044000    [15:0] THRESH (Q1.15), [19:16] WINDOW, 1 to 8
0x018    CFR_EFF       RO      0x00044000    [15:0] threshold in force, [19:16] window in
                                             force, [20] CFR active, [21] pulse bank
                                             in force, [22] that bank valid
0x01C    LIM_CFG       RW      0x00007FFF    [15:0] LIMIT (Q1.15)
0x020    STATUS        W1C     0             sticky event bits, section 10
0x024    IRQ_EN        RW      0             one enable per STATUS bit
0x028    STATE         RO      0x00000000    [0] COMMIT_PEND, [1] SYNTH_BUSY,
                                             [2] PULSE_BANK, [3] PULSE_VALID,
                                             [4] COEF_ACTIVE bank, [5] COEF_COMMIT
                                             bank, [6] TRIAL, [9:8] HOST_LOADED,
                                             [10] UPDATE_PEND, [15:12] ENGINE
                                             state (0 idle)
0x02C    FSC_CFG       RW      0x01000108    [7:0] WEIGHT_STEP (Q0.8), [8] FSC_EN,
                                             [31:16] SIGNAL_FLOOR
0x030    FSC_THR       RW      0x7FFF0100    [15:0] THR_STEP, [31:16] THR_MAX
0x034    FSC_GUARD     RW      0x8FF6CB59    [15:0] RAISE (Q0.16), [31:16] LOWER
                                             (Q0.16), fractions of the allowance
0x040    ADP_CFG       RW      0x0CCD8000    [15:0] MU (Q1.15), [31:16] MARGIN (Q0.16)
0x044    ADP_LAMBDA    RW      0x00008000    [23:0] LAMBDA (Q0.24), floor 0x008000
0x048    ADP_SCHED     RW      0x00040201    [7:0] CAPTURE_INTERVAL (frames),
                                             [15:8] FREEZE_FRAMES, [23:16] REJECT_LIMIT
0x04C    CAP_CFG       RW      0x00000080    [9:0] PLANT_DELAY, [31:16] CLIP_LIMIT
0x050    CAP_QUAL      RW      0x80208000    [15:0] CORR_MIN (Q0.16), [23:16] GAIN_MIN
                                             (Q2.6), [31:24] GAIN_MAX (Q2.6)
0x054    ADP_STAT      RO      0             [3:0] last reject reason, [7:4] reason
                                             during a trial, [15:8] iterations since
                                             the last acceptance, [19:16] step
                                             halvings ``h``
0x058    ADP_EREF      RO      0             reference error power ``E_r``, binary32
0x05C    ADP_ETRIAL    RO      0             trial error power ``E_t``, binary32
0x060    ADP_GINV      RO      0             [15:0] ``gi`` real, [31:16] ``gi``
                                             imaginary, Q2.14, of the last accepted
                                             capture
0x064    ADP_PREF      RO      0             reference input power ``P_r``, binary32
0x068    ADP_PTRIAL    RO      0             trial input power ``P_t``, binary32
0x06C    ADP_DELAY     RO      0             [15:0] delay ``d_f`` of the last accepted
                                             capture, signed Q8.8
=======  ============  ======  ============  =========================================

``STATE.SYNTH_BUSY`` is set while the pulse synthesis of a commit or an
update runs (weights, drain of the idle bank and pulse write), and while a
commit waits for one to end. A commit sets it at the edge where its ``CMD``
write completes. ``STATE.UPDATE_PEND`` is set from the decision of a weight
update until the frame start that applies it, or until a commit discards it.
``FRAME_LOG2`` and ``WINDOW`` are stored clamped to their ranges, so a read
returns the value in use. Every other field reads back as written, and the
floor of ``LAMBDA`` is applied where the value is used. ``CFR_EFF`` bit 20
is set when the context of the current slot is active. The reset value of
``STATE`` shows bank 0 active and committed. ``BUILD`` reads 0x0000C478 in the
default build. The iteration count of ``ADP_STAT`` stops at 255.

8.2 Event counters
------------------

Each counter holds a count in [30:0] and a sticky overflow bit in [31]. A
counter that is at 0x7FFFFFFF stays there on an increment and sets its
overflow bit and ``STATUS.CNT_OVF``. Any write to a counter, whatever its
strobes, clears it and its overflow bit (WC). A write that completes in the
same cycle as an increment leaves the count at 1, so no event is lost. An
event reaches its counter and its STATUS bit within 300 cycles of the edge
that samples its slot at the end of the pipeline stage where it is found (the
input register for an underflow, the peak decision for an unserved peak, the
limiter for a clip). A read therefore gives an exact count once the counted
events have stopped for 800 cycles. The counters are listed below.

=======  =============  =================================================
Addr     Name           Counts
=======  =============  =================================================
0x080    UNDERFLOW      input slots with ``s_axis_tvalid`` low
0x084    UNSERVED1      unserved peaks of pass 1
0x088    UNSERVED2      unserved peaks of pass 2
0x08C    LIM_CLIP       slots clipped by the limiter
0x090    REJ_CLIP       captures rejected for ADC clipping
0x094    REJ_GAP        captures rejected for an ``adc_valid`` gap
0x098    REJ_UFLOW      captures rejected for an input underflow
0x09C    REJ_BYPASS     captures rejected for a bypassed sample
0x0A0    REJ_CORR       captures rejected for a weak or edge correlation
0x0A4    REJ_GAIN       captures rejected for a gain out of range
0x0A8    ROLLBACK       trials rolled back by judgement or failed evaluation
0x0AC    ACCEPT         trials accepted
0x0B0    ITER           Newton iterations finished
0x0B4    SOLVE_FAIL     solves that failed
0x0B8    RESTORE        pairs repeated for a drive change and trials ended
                        by a mode change
=======  =============  =================================================

8.3 Carrier registers
---------------------

Carrier ``c`` (0 to ``NUM_CARRIERS-1``) has eight registers at
``0x100 + 0x20*c``, listed below. Addresses of carriers at or above
``NUM_CARRIERS`` are unmapped.

=======  ============  ======  ======  ==========================================
Offset   Name          Access  Reset   Fields
=======  ============  ======  ======  ==========================================
0x00     SH_FREQ       RW      0       [31:0] NCO frequency word, signed
0x04     SH_CFG        RW      0       [0] ENABLE, [5:4] CLASS
0x08     SH_BUDGET     RW      0       [15:0] EVM budget (Q0.16)
0x0C     ACT_FREQ      RO      0       frequency word in force
0x10     ACT_CFG       RO      0       configuration in force
0x14     ACT_BUDGET    RO      0       EVM budget in force
0x18     WEIGHT        RO      0       [15:0] pulse weight in force (Q2.14)
0x1C     SHARE         RO      0       [15:0] measured noise share (Q0.16),
                                       [31:16] estimated EVM (Q0.16)
=======  ============  ======  ======  ==========================================

8.4 Coefficient window
----------------------

Coefficient ``a[k][m]`` of bank ``b`` is at ``0x400 + 0x200*b +
4*(8*(k-1) + m)``, with I in [15:0] and Q in [31:16]. Entries with
``k > DPD_ORDER`` or ``m >= DPD_MEMORY`` are unmapped. The window is
read-write (RW). Reads are always allowed, and writes follow section 6.4.

8.5 Capture window
------------------

``CAP_ADDR`` (0x800, RW, reset 0) holds the sample index in [15:0] and the
memory in [17:16] (0 actuator input ``u``, 1 raw feedback, 2 aligned
feedback). A read of ``CAP_DATA`` (0x804, RO) returns the selected sample, I
in [15:0] and Q in [31:16], and then increments the index. Raw feedback
samples are sign-extended from 14 bits. The memories hold ``CAP_DEPTH + 8``
(``u`` and aligned feedback) and ``CAP_DEPTH + 88`` (raw feedback) samples.
An index beyond them and memory select 3 read zero, and their contents are
not defined after reset. A ``CAP_DATA`` read returns ``pslverr`` when the
engine is not idle in its setup cycle. The read is issued to the capture unit
in that cycle, so it is judged one cycle earlier than the refusable writes of
section 2.5, and a refused read leaves the index unchanged.

8.6 Step window
---------------

The solved step ``delta[p]`` of the last Newton step is at
``0x900 + 8*p`` (real part) and ``0x904 + 8*p`` (imaginary part), binary32,
for ``p = 0 .. K*M-1``. The window is read-only (RO), so a write returns
``pslverr``. A read returns ``pslverr`` when the engine is not idle in its
first access cycle. Other addresses from 0x900 to 0xAFC are unmapped.

9. Requests that meet
=====================

The outcome of requests that meet in one cycle, or on one resource, is fixed
as follows.

=================================================  ================================================
Case                                               Outcome
=================================================  ================================================
STATUS write-one-to-clear and a hardware set       the bit stays set
Counter clear and an increment                     the count is 1, overflow clear
Counter increment at 0x7FFFFFFF                    count unchanged, overflow and CNT_OVF set
Shadow write while COMMIT_PEND                     ``pslverr``, no change
Shadow write judged in the cycle that ends at      ``pslverr``, no change (COMMIT_PEND is
edge ``F-1`` of the applying frame start ``F``     still set in that cycle)
CMD.COMMIT while COMMIT_PEND                       ``pslverr``, no change
CFR_CFG or CTRL.CFR_EN write completing at edge    applied at the following frame start
``F-1`` or ``F`` of a frame start ``F``
Coefficient write to the active or committed       ``pslverr``, no change
bank, or with ADAPT_EN set
CMD.SWAP with ADAPT_EN set, engine busy or idle    ``pslverr``, no change
bank not host-loaded
CMD with COMMIT and SWAP both set                  each is judged alone, ``pslverr`` if either is
                                                   refused, and then neither acts
Freeze rollback, accept or rollback, trial swap    applied in that order of priority
and host swap in one cycle
CMD.COMMIT judged in the cycle of an accept or a   the freeze rollback applies: the active trial
rollback                                           is restored and counted in ``RESTORE`` only,
                                                   and ``ACCEPT``, ``ROLLBACK``, ``ITER`` and ``h``
                                                   are unchanged
CMD.COMMIT judged in the cycle of a trial swap     the swap is not made, no trial becomes active
                                                   and nothing is counted
=================================================  ================================================

10. Status and interrupt
========================

``STATUS`` holds sticky bits set by hardware events and cleared by writing
one. ``irq`` is high while any bit of ``STATUS & IRQ_EN`` is set. It
follows ``STATUS`` at the same edge and ``IRQ_EN`` one edge later, so a
write of ``IRQ_EN`` acts on ``irq`` at the edge after the one that completes
it. The bits are listed below.

===  ============  ==============================================
Bit  Name          Set by
===  ============  ==============================================
0    UNDERFLOW     an input underflow slot
1    UNSERVED      an unserved peak in either pass
2    LIM_CLIP      a slot clipped by the limiter
3    COMMIT_DONE   a carrier commit applied
4    THR_RAISED    the fair-share controller raising the threshold
5    SILENT        an enabled carrier below the signal floor
6    CAP_REJECT    a rejected capture
7    REJ_LIMIT     consecutive rejections beyond REJECT_LIMIT
8    SOLVE_FAIL    a failed solve
9    ROLLBACK      a trial rolled back
10   ACCEPT        a trial accepted
11   ITER_DONE     a Newton iteration finished
12   CNT_OVF       a counter overflow
13   SWAP_DONE     a host coefficient swap applied
===  ============  ==============================================

11. Internal interfaces
=======================

The units meet only through the signals below. Signals are named after the
unit that drives them. A slot travels as ``valid``, ``tag``, ``i`` and ``q``.

11.1 Contexts
-------------

``vl_seq`` raises ``seq_frame_start`` in the cycle that ends with edge
``F-1`` of every frame start ``F`` after slot 0, together with
``seq_commit_apply`` when a commit is applied there. Reset leaves context 0
loaded with the reset register values and selected, which stands for the
frame start of slot 0.

``vl_fsc`` keeps two CFR contexts and a context tag. At every frame start it
loads the context not in use with the threshold in force (``THRESH + O``,
section 5.5), window and ``CFR_EN`` of the registers, the pulse bank to be used from that frame on and that bank's
validity, and flips the tag at edge ``F-1``. The top level's input register
takes the tag with slot ``F`` at edge ``F``. Each pass evaluates a slot with the context its tag selects.
Frames are at least 1,024 slots long, so a context is never reloaded while a
slot tagged with it is still in either pass.

11.2 Peak to generator
----------------------

``vl_pk`` issues ``pk_start`` with ``pk_gen`` (generator number),
``pk_bank`` and the excess ``pk_exc_i``, ``pk_exc_q`` for a served peak
exactly ``VL_PK_LAT`` (56) cycles after the peak's slot entered the pass.
``pk_qualified`` and ``pk_unserved`` pulse in the same cycle. The generator
emits tap ``t = -127`` in the slot 127 before the peak and latches the bank
for its whole pulse.

11.3 Pulse store
----------------

``vl_fsc`` writes one tap per cycle through ``fsc_pulse_wr_en``,
``fsc_pulse_wr_bank``, ``fsc_pulse_wr_addr`` (``t``, 0 to 127) and
``fsc_pulse_wr_data`` (Q in [31:16], I in [15:0]) into both passes.
``cpg_bank_busy[b]`` is high while any generator of the pass holds bank
``b``, from the cycle after its start through its last tap read.

11.4 Coefficients
-----------------

``vl_reg`` forwards an accepted host write as ``reg_coef_wr_*`` (bank, index
``8*(k-1)+m``, data). It drives ``reg_coef_wr_*``, ``reg_cmd_commit`` and
``reg_cmd_swap`` in the first access cycle of an accepted transfer, so that
they act at the edge that ends it. ``vl_act`` returns ``act_coef_rd_data`` one cycle after
``reg_coef_rd_*``. ``vl_seq`` drives the active bank ``seq_coef_bank``, which
``vl_act`` samples at one pipeline stage for all products of a slot.

11.5 Adaptation
---------------

``vl_seq`` raises ``seq_cap_start`` in the cycle in which ``u[0]`` of a
capture is at the actuator input, which is 400 cycles after the frame start
edge that sampled its slot. ``vl_cap`` records, aligns and measures the
capture and ends it with ``cap_done`` or ``cap_reject`` and
``cap_reason``, together with ``cap_ginv``, ``cap_energy``, ``cap_power``
and ``cap_delay``. It raises ``cap_rec_end`` for one cycle, in the cycle in
which the last raw feedback sample of the capture is at the ADC port, and
``vl_seq`` takes the end of recording from it alone, so that the engine state
follows the ``PLANT_DELAY`` that the capture uses. While ``vl_cap`` is idle,
``vl_nwt`` reads ``u`` and the aligned ``y`` of one index through
``nwt_cap_rd_*`` and gets both one cycle later on ``cap_u_rd_data`` and
``cap_y_rd_data``.

``seq_nwt_start`` starts a Newton step that reads the committed bank
``seq_coef_committed`` through the actuator's second read port
(``nwt_coef_rd_*``, data one cycle later on ``act_nwt_rd_data``) and writes
the candidate into ``seq_nwt_bank`` through ``nwt_coef_wr_*``. The top level
merges the host and engine write ports, which are never active together.
``nwt_done`` ends the step, with ``nwt_fail`` for a failed solve.

Inside ``vl_nwt`` the solver ``vl_nwt_solve`` reads the exact Gram matrix and
gradient from the accumulation memories through ``solve_r_rd_*`` and
``solve_g_rd_*``. It returns each ``delta[p]`` on ``solve_step_re`` and
``solve_step_im``, with ``solve_step_wr_en`` and ``solve_step_wr_index``.

11.6 Fair-share measurement and control
---------------------------------------

``vl_fsc`` takes the pass-2 output slot (``cpg2_y_*``) with its removed signal
``cpg2_r_*``. Inside it, ``vl_fsc_meas`` forms the sums of section 5.4 and
raises ``meas_done`` once the sums of a frame are final, no later than 256
cycles after the last slot of that frame has left pass 2. It then holds
``meas_acc_x`` and ``meas_acc_r`` (48 bits per carrier, carrier 0 in the
lowest bits), ``meas_enable`` and ``meas_class`` (the carriers in force for
the frame) and ``meas_log2`` until the next ``meas_done``. ``meas_log2`` is
``FRAME_LOG2`` in the cycle that ends with edge ``F-1``, or its reset value
for the frame of slot 0. ``vl_fsc_window`` holds ``H1`` to ``H3`` and gives
the window sums ``win_acc_x`` and ``win_acc_r`` two cycles after
``meas_done``. It takes the sums of a frame, zeroed for a carrier that is
not live, at ``ctl_done`` into a slot by frame parity, and pushes the slot
of the frame that an update is decided on. ``vl_fsc_ctl`` evaluates section 5.5 from them in
binary32 with one multiplier and one adder, and raises ``ctl_done`` within
1,024 cycles of ``meas_done`` (a ``meas_done`` that arrives first restarts
the evaluation from the new sums) with the per-carrier flags ``ctl_live``,
``ctl_silent``, ``ctl_over_share``, the summary flags ``ctl_over_budget``
(a live carrier over its raise level) and ``ctl_margin`` (every live carrier
at or below its lower level), and the ``SHARE`` values ``ctl_share``. It takes
``SIGNAL_FLOOR`` and ``FSC_GUARD`` as ``vl_fsc_frame`` sampled them at ``F'``
for that frame. Inside it, ``vl_fsc_ctl_issue`` selects
the operands of each phase and ``vl_fsc_ctl_fp`` holds the binary32
pipelines and the truncation of ``SHARE``. ``vl_fsc_frame`` keeps one record
per frame from its frame start to its decision edge, four in all. A record
holds the frame's context, whether the context loaded at ``F'`` is the same,
whether a commit or update spoiled the frame, and ``FSC_CFG``, ``FSC_THR``
and ``FSC_GUARD`` as held in the cycle that ends with edge ``F'``.
``vl_fsc_frame`` names the record of each ``meas_done`` and of each decision
edge. ``vl_fsc`` decides
whether the frame is used, steps and normalizes the weights, updates ``O``,
and starts the synthesis, with the settings of the decided record.

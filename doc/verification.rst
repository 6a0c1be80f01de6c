==================================
Villarrica-DPD top-level test plan
==================================

1. Testbench
============

The top-level testbench (module ``tb``) drives ``vl_top`` through its ports
alone. It is written in SystemVerilog with classes and virtual interfaces, and
the same sources run in the team's simulator and in Verilator 5.052 with
``--timing``. The clock runs at 480 MHz (2.083 ns). The feedback port is
driven by the plant models of section 1.1 in the adaptation tests, ``soak``
and ``fsc_retune``, and held with ``adc_valid`` low in every other test.

All stimulus comes from one SplitMix64 generator per component, seeded from the
test seed, so that both simulators see the same samples and transfers and
write the same trace. ``randomize()`` is not used.

The components are listed below.

=======================  ===============================================================
Component                Function
=======================  ===============================================================
``vl_modulator``         1 to 8 carriers, QPSK or 16-QAM, root-raised-cosine pulses
                         (roll-off 0.1, 8 symbols each side) at 4.8, 9.6, 19.2 or
                         38.4 Msym/s, one NCO per carrier, scaled to an rms level
                         and rounded to 16 bits with saturation
``vl_stream``            streaming modulator with the same carriers and pulses: fresh
                         symbols for every sample with no period, gains from the pulse
                         energy, scheduled retunes and level changes, made one block at a
                         time (``adapt_fresh``, ``adapt_narrow`` and the fair-share tests)
``vl_axis_source``       AXI4-Stream source with random gaps, a pause that holds
                         ``s_axis_tvalid`` low, and a peak-cluster mode
``vl_apb_master``        APB4 requester with 0 to 3 random idle cycles between
                         transfers, byte strobes, random ``pprot``, abort on reset
``vl_dac_monitor``       slot history and the DAC port self-checks of section 3
``vl_env``               recorder, trace writer, reset control, register access and
                         the testbench copy of the registers the tests drive
``vl_tests``             the tests of section 4
``vl_amplifier``         memory-polynomial power amplifier with thermal memory and a
                         gain drift (section 1.1)
``vl_receiver``          observation receiver with fractional delay, complex gain,
                         noise, 14-bit quantization, overdrive and ``adc_valid`` gaps
``vl_plant``             both models in series, the ADC history of the segment and
                         the amplifier output of the measurement windows
``vl_axis_chk``          bound checker for the stream input and the DAC port
``vl_apb_chk``           bound checker for the APB4 port
unit checkers            bound checkers of the units (section 3.1)
=======================  ===============================================================

The peak-cluster mode replaces stream samples with bursts of isolated peaks.
A burst has 9 peaks of magnitude 0.75 at random phases, 7 samples apart,
every 1,500 samples (``soak`` draws the magnitude from 0.5 to 0.79). The
spacing exceeds the default search window, so every peak qualifies, and a
burst is shorter than a pulse, so that 3 peaks of every burst find no free
generator in pass 1.

The recorder samples every port at every rising edge. Edge 0 of a reset
segment is the first edge after reset at which ``s_axis_tready`` is high. Each
of the following edges gives one ``I`` and one ``D`` record, and an APB
transfer that completes at the edge gives one ``A`` record.

1.1 Plant models
----------------

The amplifier and the observation receiver run in real arithmetic on every
rising edge. The amplifier takes the DAC sample recorded at the edge, and the
receiver drives the ADC port for the next edge. The models are written in
``vl_tb_plant.svh`` and are off in every test outside section 4.1 except
``soak`` and ``fsc_retune``.

The amplifier is a memory polynomial of odd orders 1, 3 and 5 with memory
depth 3. Its input is the DAC value (full scale 1.0) times a drive factor
that places the 1 dB compression point of the static AM/AM curve at the
stimulus peak, the amplitude exceeded by 1e-4 of the samples at the nominal
level of section 1.2. The output is divided by the same factor, so that the
small-signal gain is near one. A thermal term multiplies the output by
``1 - (0.10 + 0.05j) * Pavg``, where ``Pavg`` is a first-order average of the
output power with a time constant of 32,768 samples. A gain drift scales the
input, so that it also moves the amplifier further into compression. The
coefficients ``a[k][m]`` for order ``k`` and delay ``m`` are listed below.

=====  ===============  ===============  ===============
Order  m = 0            m = 1            m = 2
=====  ===============  ===============  ===============
1      1.0              0.04 - 0.03j     -0.01 + 0.005j
3      -0.15 - 0.12j    0.04 + 0.03j     -0.015j
5      0.02 + 0.012j    -0.006           0.002j
=====  ===============  ===============  ===============

The receiver delays the amplifier output with a 24-tap Kaiser-windowed sinc
interpolator (beta 8), applies its complex gain, adds Gaussian noise and
rounds to 14 bits, clipping at the most positive and most negative codes. Its
latency counts from the ``D`` record of a DAC sample to the edge at which the
block samples the matching ADC value. The settings are listed below.

===============  ==============  ==================================================
Setting          Default         Purpose
===============  ==============  ==================================================
latency          130.4 samples   delay ``d`` of 2.4 with the reset ``PLANT_DELAY``
gain, phase      0.71, 35°       ``|G|`` well inside ``GAIN_MIN`` to ``GAIN_MAX``
noise            1.5 LSB rms     per component, before rounding
overdrive        gain x6         clips the peaks of a capture
noise burst      300 LSB rms     raises ``E_t`` of an evaluation capture
gap              edge range      ``adc_valid`` low with zero data
===============  ==============  ==================================================

The testbench keeps every ADC value of the segment, so that a raw capture
read back through the capture window can be compared with what the port
carried.

1.2 Adaptation stimulus
-----------------------

The adaptation tests loop a periodic stimulus of 8,192 samples instead of the
modulator stream. Four carriers at -22.5, -7.5, 7.5 and 22.5 MHz with
9.6 Msym/s each are built bin by bin from their root-raised-cosine spectra
with random phases. A loop of the stream therefore adds no step that would
spread into the adjacent channels. The nominal rms level is 0.16 of full
scale, which puts the peak near 0.46. The source sends without gaps unless a
test pauses it.

The frame length is set to the stimulus period (``FRAME_LOG2`` 13), so that
every capture records the same input and ``P_t`` equals ``P_r``. Captures of
a signal with this spectrum that start at other offsets differ in input power
by about 4 % rms. The adaptation on fresh symbols (``adapt_fresh``) covers
that case, where the drive-bounded judgement of the interface specification,
section 7.5, decides the pairs.

The main channel runs from the lowest to the highest band edge of the block
(55.56 MHz centred on 0 MHz). Each adjacent channel has the same width and is
centred one block width away. ACPR is the worse adjacent channel against the
main channel, from a Welch estimate with 4,096-point periodic Hann segments
that overlap by half, as ``adjacent_channel_db`` of the model computes it. A
measurement window holds 16,384 amplifier output samples. With the identity
set the amplifier gives about -36 dBc in the adaptation tests of ``make
test``. On the fresh-symbol composite of ``adapt_fresh`` the undistorted
actuator input itself reads about -47 dBc, because the roll-off of the outer
carriers meets the adjacent channel at the block edge, and one coefficient
set reads over a range of about 1.4 dB from one window to the next
(``adapt_fresh_long`` of ``make targets``). This is the floor of every ACPR
figure on that stimulus.

2. Trace format
===============

Every test writes one text trace, named by ``+TRACE=path``, which the
reference model check ``dv/model/check_trace.py`` replays. There is one record
per line with fields separated by single spaces, and lines are in edge order.
Numbers are decimal unless marked hex. The records are listed below.

=======================================  ===================================================
Record                                   Meaning
=======================================  ===================================================
``P key value``                          test parameter: ``test``, ``seed``,
                                         ``NUM_CARRIERS``, ``DPD_ORDER``, ``DPD_MEMORY``,
                                         ``CAP_DEPTH`` and ``slots``
``R``                                    reset released, edges restart at 0 and every
                                         register holds its reset value
``X e``                                  reset asserted after edge ``e``, the segment ends
``I e r v i q``                          input port at edge ``e``: ``s_axis_tready``,
                                         ``s_axis_tvalid``, signed I and Q (0 unless both
                                         ready and valid)
``A e W addr data strb err``             write completed at edge ``e``, hex address (3
                                         digits), data (8 digits), strobes (1 digit),
                                         ``pslverr``
``A e R addr data - err``                read completed at edge ``e`` with ``prdata``
``D e v i q``                            DAC port at edge ``e``: ``dac_valid``, signed
                                         ``dac_i`` and ``dac_q``
``H e h``                                CFR hold of the sequencer sampled at edge ``e``,
                                         written at edge 0 and at every change
``C text``                               comment, check result or cover count, ignored by
                                         the model
=======================================  ===================================================

The ``H`` record is the only one not taken at a port. A bound probe copies
``seq_cfr_hold`` of the sequencer, because the CFR hold of an evaluation pair
(interface specification, section 7.5) decides at which frame start a weight
update, a commit or a CFR setting applies, and no register shows it. A frame
start ``F`` is held when the last ``H`` record at or before edge ``F - 1`` has
``h = 1``. Without ``H`` records the model check takes the CFR state as never
held, and reports a weight update or CFR setting change under adaptation as
not covered.

``P slots`` is the least number of ``D`` records the test writes, summed over
its segments. The model check refuses a trace with fewer. Slot ``s`` is
expected in the ``D`` record of edge ``s + 482``, because the port presents it
in the cycle that starts at edge ``s + 481``.

2.1 Adaptation and measurement records
--------------------------------------

Tests that run adaptation or measure targets add the records below. They are
additive, so a trace without them is read as before. Values read back through
APB (capture window, step window, coefficient window, ``ADP_*``) need no
record of their own, because their ``A`` records carry them.

==============================  ============================================================
Record                          Meaning
==============================  ============================================================
``N e kind``                    Newton check point at edge ``e``. The ``CAP_DATA`` reads of
                                memories 0 and 2 since the previous ``N`` record of the
                                segment, and the last ``ADP_GINV``, ``ADP_STAT`` and
                                ``STATE`` reads since then, describe one capture.
                                ``kind`` is ``step`` when the step window reads since the
                                previous ``N`` record hold the step solved from it
                                (``STEP_ONLY``), or ``eval`` when it is the evaluation
                                capture whose powers were read from ``ADP_ETRIAL`` and
                                ``ADP_PTRIAL``, or ``reject`` when every capture since the
                                previous ``N`` record was rejected, so that every
                                ``ADP_GINV`` and ``ADP_DELAY`` read since then must hold
                                the values of the last accepted check point, and every
                                read of the four powers the values kept
``N e held capture``            check point after an accepted capture that the engine goes
                                on from without becoming idle, ``capture`` being ``gram``
                                or ``reference``. Its last ``ADP_GINV`` and ``ADP_DELAY``
                                reads stand for that capture. Every read of the powers
                                since the previous ``N`` record must hold the values kept,
                                except that after a ``reference`` capture the last
                                ``ADP_EREF`` and ``ADP_PREF`` reads are kept instead
``P carrier_c f r``             carrier ``c`` of the stimulus, centre ``f`` in MHz and
                                symbol rate ``r`` in Msym/s
``Y e i q``                     amplifier output at edge ``e``, I and Q as decimal reals
                                with full scale 1.0, written at least for every edge of
                                every measurement window
``M name first last``           measurement window ``name`` over edges ``first`` to
                                ``last``
``T name metric op limit``      target on window ``name``: the metric compared by ``op``
                                (``<`` or ``<=``) with a number, or with the same metric of
                                the window named by ``limit``
``F e v i q``                   feedback port at edge ``e``: ``adc_valid``, signed 14-bit
                                ``adc_i`` and ``adc_q``, written at every edge of the
                                segment by a test that marks captures
``K e kind before seen``        a ``reference`` or ``evaluation`` capture (``kind``) whose
                                error power, input power and ``ADP_DELAY`` were read before
                                edge ``e``. ``STATE.ENGINE`` showed the capture first at a
                                poll completing at edge ``seen`` and not yet at the poll
                                completing at ``before``
==============================  ============================================================

A test that checks a step reads, while the engine is idle after the step, the
whole of memories 0 and 2 (``CAP_DEPTH + 8`` samples each), ``ADP_GINV``,
``ADP_STAT``, ``STATE``, the four powers, the step window and both coefficient
banks, and then writes ``N e step``.

The powers kept are zero from reset, and each ``step`` or ``eval`` check
point keeps the last reads of ``ADP_EREF``, ``ADP_ETRIAL``, ``ADP_PREF`` and
``ADP_PTRIAL`` before it, except that ``ADP_ETRIAL`` and ``ADP_PTRIAL`` of an
``eval`` check point are the model's own ``E`` and ``P``. A power that is not
read where it must be kept or compared leaves the check point not covered.

The adaptation tests also read memory 1 and ``ADP_DELAY`` at each check
point. They write an ``N e eval`` check point after a judged trial, once
``ADP_ETRIAL`` and ``ADP_PTRIAL`` have been read, because the memories then
hold the evaluation capture. The only metric of their ``T`` records is
``acpr`` in dBc, as section 1.2 defines it. Their own figures are written as
``C figure name value`` records, and every change of ``STATE.ENGINE`` they
see as ``C engine e state``. The model ignores both.

Under adaptation the model check compares every DAC sample with the actuator
output of one coefficient set known from the trace, as section 4 of
"Villarrica-DPD reference model" states. A set that drives the DAC must
therefore be read back in full through the coefficient window at some time
in the segment, or its samples count as mismatches. The adaptation tests
read the candidate bank after each Newton step and both banks at each check
point. The metrics that ``T`` records can name (``acpr``, ``acpr_alt``,
``acpr_carrier``, ``papr`` and ``evm``) are defined in its section 6, and
``acpr`` is the block measure of section 1.2.

3. Self-checks
==============

The testbench checks what it can without the model. The checks run in every
test and are listed below.

==============================  ===========================================================
Check                           Rule
==============================  ===========================================================
fixed latency                   ``dac_valid`` at edge ``e`` equals the validity of slot
                                ``e - 482``, and is low for ``e < 482``
invalid slots                   ``dac_i`` and ``dac_q`` are zero whenever ``dac_valid``
                                is low
pass-through                    output equals input bit-exactly in every slot known to
                                pass through unchanged (see below)
limiter bound                   output magnitude at most ``1.001 * LIMIT + 4`` in slots
                                known to be limited
reset outputs                   ``s_axis_tready``, ``pready``, ``pslverr``, ``prdata``,
                                the DAC port and ``irq`` are zero in reset, from the
                                second rising edge after ``rst_n`` falls until edge 0
reset release                   edge 0 comes no later than the fifth rising edge after
                                ``rst_n`` rises
first access                    a transfer whose setup phase is the first cycle out of
                                reset completes at edge 2 without ``pslverr``
wait states                     every transfer other than ``CAP_DATA`` has exactly one
                                wait state
register values                 reset values of section 8 of the interface specification,
                                read-back with masks, clamps and strobes, ``pslverr``
                                cases, counter clears and STATUS write-one-to-clear
commit timing                   the applying frame start ``F`` lies after the last refused
                                shadow write and no later than 3,072 slots plus one frame
                                after ``CMD.COMMIT``
==============================  ===========================================================

A slot passes through unchanged while CFR has no valid pulse bank, the active
coefficients are the identity set or ``DPD_BYPASS`` is set, and the limiter
is off or bypassed. A change at a sample boundary that completes at edge
``c`` switches at a slot from ``c - 420`` to ``c + 20``, so the checked range
ends at slot ``c - 420`` and starts again at slot ``c + 21``. A commit that
makes CFR active ends it at slot ``c - 128``, because a pulse reaches 127
slots ahead of its peak. After a commit with no carrier enabled it starts
again at slot ``F + 128``.

An event reaches its counter within 300 cycles, so the tests read a counter
for an exact value only after its events have stopped for 800 cycles. Input
events are stopped by pausing the source for a CFR counter and by sending
without gaps for ``UNDERFLOW``.

Every CFR test clears ``FSC_EN`` and leaves the other fair-share fields at
their reset values, so that the weights, the threshold and the pulse bank
change only at a commit. The weights read after a commit are predicted with
the rule of section 5.1 of the interface specification, from the weights in
force and the shadow budgets.

The tests ``recommit`` and ``thresh_edge`` also run a pass-1 peak search of
their own on the recorded input. It implements the vectoring CORDIC, the
window and threshold rules and the allocation to six generators of sections
4.1, 4.2 and 4.4 of the interface specification, with the threshold and
window in force in each frame. ``UNSERVED1`` must equal the number of
unserved peaks it predicts. Samples of a given CORDIC magnitude are found by
trying the integer points near a random phase at the expected radius.

Every test ends with one line ``TEST <name> PASS`` or
``TEST <name> FAIL <reason>``. A cycle watchdog (three cycles per planned slot
plus 40,000, or ``+MAX_CYCLES``) ends a hung test with a failure. A test also
fails when a bound checker assertion fires, when the simulator exits with an
error, or when the model check does not accept the trace.

3.1 Bound checkers
------------------

The bound checkers hold concurrent assertions on the ports and inside the
units. ``dv/checkers/vl_bind_ports.sv`` binds the two port checkers to
``vl_top``, and ``dv/checkers/vl_bind.sv`` binds each unit checker to every
instance of its unit. Both files are compiled into every top-level test, in
the simulator and in Verilator, and a failed assertion fails the test. The
unit testbenches and the register sweep of section 6 compile ``vl_bind.sv``
alone. The testbench of the interpolation pass compiles no checker, because
no checker is bound to ``vl_cap_farrow``. The gate-level runs keep the port
checkers only (section 6.1). The checkers are listed below.

====================  ================  ==============================================================
Checker               Bound to          Rules
====================  ================  ==============================================================
``vl_axis_chk``       ``vl_top``        stream transfer held until accepted, DAC port idle in reset,
                                        zero data in invalid slots, no unknown value on either port
``vl_apb_chk``        ``vl_top``        APB4 phase order, request held through a transfer, ``pready``
                                        in the second access cycle or, for ``CAP_DATA``, after one to
                                        four wait states, outputs zero in reset, no unknown value
``vl_pk_chk``         ``vl_pk``         every qualified peak started once or counted once, a start
                                        only to the lowest free generator, an unserved peak only
                                        while all six are busy
``vl_cpg_chk``        ``vl_cpg``        removed signal and valid latency of a pass, a generator's bank
                                        fixed through its pulse and shown busy, no pulse write to a
                                        bank shown busy
``vl_fsc_chk``        ``vl_fsc``        pulse store writes, synthesis handshake and carrier set,
                                        contexts and bank in force, settings sampled at ``F'``,
                                        weight update timing and bounds (listed below)
``vl_fsc_meas_chk``   ``vl_fsc_meas``   pass-2 output plus removed signal within 16 bits, frames and
                                        ``meas_done`` pulses at least 1,024 apart, results held
                                        between them, zero sums of a disabled carrier
``vl_fsc_ctl_chk``    ``vl_fsc_ctl``    one ``ctl_done`` within 1,024 cycles of ``meas_done``, outputs
                                        held between, live and silent carriers disjoint, zero
                                        ``SHARE`` for a carrier that is not live
``vl_act_chk``        ``vl_act``        one coefficient bank per slot, no write to the bank in use,
                                        valid latency, bypassed slots bit-exact and never clipped
``vl_reg_chk``        ``vl_reg``        APB timing of the register unit, refused transfers without
                                        effect, decisions on the first access cycle, shadow and
                                        active carrier registers, coefficient writes and swaps only
                                        where allowed, capture window reads, clamped fields
``vl_seq_chk``        ``vl_seq``        frame timing, commit apply and bound, bank ownership of host
                                        and engine, trial, accept, rollback and restore, CFR hold,
                                        capture and step scheduling, aligning from exactly one edge
                                        after the end of recording, drive-bounded judgement, status
                                        bits, ``irq`` and counters
``vl_cap_chk``        ``vl_cap``        one capture at a time with one end, cycle and pass bounds,
                                        one end of recording per capture, in the cycle of the last
                                        raw sample of the ``PLANT_DELAY`` sampled at its start,
                                        exactly one correlator start per capture, before the end
                                        of recording, and no run left at its end,
                                        each delay step and the final delay from the fitted step,
                                        the final pass last, a second final pass only after a gain
                                        miss and at the same delay, the reported gain that of the
                                        last final pass and within one LSB of ``gi_f``, delay
                                        range, reject reasons, results held, window answers
``vl_nwt_chk``        ``vl_nwt``        one step at a time, capture reads inside the Gram phase and
                                        the recorded range, phase bounds, one candidate write per
                                        coefficient, all into the bank the sequencer named
``vl_nwt_solve_chk``  ``vl_nwt_solve``  solve handshake and cycle bound, reads and writes in range,
                                        every step entry written once and none after a failed
                                        solve, accumulator and pass hazards
``vl_cap_corr_chk``   ``vl_cap_corr``   a start only while idle, idle with no done from the cycle
                                        after a stop
``vl_ram_rows_chk``   ``vl_ram_rows``   no write and read of one macro row in the same cycle
====================  ================  ==============================================================

The fair-share checker holds the timing rules of section 5 of the interface
specification that no port shows directly. Its assertions are listed below.

==========================  ==============================================================
Group                       Assertions
==========================  ==============================================================
pulse store writes          ``a_wr_idle_bank``, ``a_wr_drained``, ``a_wr_in_synth``,
                            ``a_wr_once``, ``a_wr_after_drain``
synthesis handshake         ``a_done_once``, ``a_done_pulse``, ``a_done_complete``,
                            ``a_synth_time``, ``a_req_idle``, ``a_syn_set_stable``,
                            ``a_busy_on_req``, ``a_apply_frame``, ``a_apply_ready``
contexts and bank in force  ``a_tag_on_frame``, ``a_tag_flips``, ``a_ctx_bank``,
                            ``a_ctx_valid``, ``a_bank_on_apply``, ``a_weight_on_apply``,
                            ``a_commit_swap``, ``a_offset_on_update``
settings sampled at F'      ``a_meas_after_start``, ``a_eval_settings``,
                            ``a_decision_settings``
update timing               ``a_update_swap_frame``, ``a_update_swap_late``, ``a_one_swap``,
                            ``a_pend_exclusive``, ``a_decision_edge``, ``a_decision_quiet``,
                            ``a_pend_rise``, ``a_pend_fall``, ``a_swap_pending``
weights and threshold       ``a_weight_sum``, ``a_weight_nonzero``, ``a_raise_limit``,
                            ``a_offset_bound``
==========================  ==============================================================

The pulse synthesis takes the frequency words and classes into flops in the
cycle that starts it, from the shadow registers for a commit and from the
registers in force for a weight update (interface specification, section
5.2). ``a_syn_set_stable`` asserts that the set it was given stays constant
from the next cycle until its last tap is written, so that the registered
copy and the set of the specification give the same taps. No test can drive
a change there, because a shadow write is refused while a commit is pending
and the registers in force change only at the frame start of a commit, which
waits for any synthesis to end. The assertion guards that rule and does not
replace a test.

4. Tests
========

Each test is a method of ``vl_tests`` chosen by ``+TEST=name`` and runs on a
fixed seed. The tests are listed below.

==================  =========================================================================
Test                Stimulus and checks
==================  =========================================================================
``passthrough``     Two carriers at rms 0.14 with full-scale corner samples and gaps. DPD
                    bypass on, then off with the identity set, then CFR enabled with no
                    valid pulse. Every output is checked bit-exactly.
``regs``            Reset values of every register, coefficient and counter. Byte offsets
                    in ``paddr[1:0]``, read-only writes, random RW values with strobes,
                    clamps of ``FRAME_LOG2`` and ``WINDOW``, ``CTRL`` fields, shadow
                    registers, ``CAP_ADDR``, ``pslverr`` on unmapped addresses, counter
                    clear, STATUS write-one-to-clear, ``irq``, a refused COMMIT and SWAP
                    pair, a COMMIT without its strobe, and a STATUS clear that meets an
                    underflow in the same cycle.
``underflow``       Random gaps with an exact ``UNDERFLOW`` count, a clear, ``CTRL.ENABLE``
                    low (invalid slots that are not counted), a 300-slot underflow run,
                    and STATUS and counter clears that meet an underflow in every cycle.
``commit``          Two carriers committed with ``COMMIT_PEND`` probed and shadow writes and
                    ``CMD.COMMIT`` refused while pending. Active registers, weights,
                    ``CFR_EFF`` and ``STATE`` after the frame start. One carrier retuned,
                    then every carrier disabled (pass-through checked from ``F + 128``).
``coef``            Coefficient writes refused to the active bank, with ``ADAPT_EN`` set and
                    to unmapped entries. ``CMD.SWAP`` refused while the idle bank is not
                    host-loaded or ``ADAPT_EN`` is set. Three random sets loaded with mixed
                    strobes, read back and swapped in, then a swap back to the older set.
``bypass``          A random coefficient set in traffic with gaps, ``DPD_BYPASS`` toggled six
                    times. Bypassed ranges are checked bit-exactly and latency everywhere.
``act_full_scale``  A constant input of (-32768, -32768), first through the identity set,
                    then through a host-loaded bank holding only ``a[2][0]`` =
                    (-32768, -32768), then through one holding only ``a[K][M-1]`` with the
                    same value. Every basis term from ``b_2`` on saturates to
                    (-32768, -32768), so both shifted products of the term are 2^21 and the
                    term is (0, 2^22). The testbench predicts (0, 32767) from sections 6.1
                    and 6.2 of the interface specification and checks every slot from
                    ``c + 21`` after each swap. ``act_full_scale_max`` runs it with
                    ``DPD_ORDER`` 9 and ``DPD_MEMORY`` 6.
``limiter``         Four carriers at rms 0.15 with ``LIMIT`` at 0.3. The magnitude bound is
                    checked, ``LIM_CLIP`` must stay constant in DPD bypass, and
                    ``STATUS.LIM_CLIP`` is set.
``bypass_lim``      Four carriers with gaps, a random set and ``LIMIT`` at 0.18, which ``u``
                    and ``v`` both exceed often. ``DPD_BYPASS`` is toggled eight times.
                    ``LIM_CLIP`` must hold in bypass and grow in every limited stretch.
``cfr1``            One QPSK carrier at 9.6 Msym/s and rms 0.2, threshold 0.26, frames of
                    1,024 slots. The output must have fewer samples above the threshold
                    than the input.
``cfr8``            Eight carriers, QPSK and 16-QAM at 4.8 and 9.6 Msym/s, rms 0.1,
                    threshold 0.224, budgets 3% to 8%. Shadow writes are refused while
                    pending. Fewer samples above the threshold at the output.
``cluster``         One carrier at rms 0.05 with peak clusters against a threshold of 0.3.
                    ``UNSERVED1`` must be 3 per burst after the commit (plus at most one
                    burst that straddles it), ``STATUS.UNSERVED`` set, counter clear.
``reset_mid``       Reset while a commit is pending, then a read of ``ID`` in the first
                    cycle after reset and all reset values. Reset with CFR active in the
                    middle of an APB transfer, then a ``CTRL`` write in the first cycle.
                    A one-cycle reset in traffic.
``random_init``     Every flip-flop of ``vl_top`` starts from a random value, then reset,
                    reset values, pass-through with gaps, a commit and a coefficient set.
``recommit``        Three carriers at rms 0.16, threshold 0.26, window 4, frames of 2,048
                    slots. The first commit fills pulse bank 1. The second retunes two
                    carriers with new classes and budgets and disables the third, so that
                    CFR runs on bank 0. The third re-enables that carrier and is issued
                    within 600 slots of the second frame start, while generators may still
                    hold bank 1. Each commit is checked for its bound, ``COMMIT_DONE``,
                    ``STATE`` and ``CFR_EFF``, and ``UNSERVED1`` against the peak search.
``thresh_edge``     Isolated peaks of CORDIC magnitude ``Tc-1``, ``Tc`` and ``Tc+1``, four
                    of each, then equal magnitudes at distances 1, ``W`` and ``W+1`` and
                    three at spacing ``W``, at 0.6 of full scale and at ``Tc+1``. Window 1
                    with a random threshold from 0.27 to 0.32, then window 8 with one from
                    0.33 to 0.38. Six large peaks follow each group, so that a qualified
                    head peak leaves one of them unserved. The isolated peaks found are
                    written as ``C`` records, and ``UNSERVED1`` is checked against the
                    peak search.
``cnt_collide``     A run of 1,400 underflow slots with ``UNDERFLOW`` cleared after 700 of
                    them, so that the clear meets an increment. After the counts settle
                    the count must be at least one more than the underflow slots after the
                    clear and at most those from 300 slots before it, with the overflow bit
                    clear. The model decides the exact count.
``reset_synth``     Two carriers, frames of 1,024 slots and the fair-share controller at its
                    reset settings. Reset while ``STATE`` shows the pulse synthesis of a
                    commit (``SYNTH_BUSY``), the synthesis of a weight update
                    (``UPDATE_PEND`` and ``SYNTH_BUSY``) and an update waiting for its frame
                    start (``UPDATE_PEND`` after the synthesis). After each reset, a transfer
                    in the first cycle, every reset value and ``RESTORE``, then four frames
                    with CFR enabled at a threshold of 0.09, which must pass through
                    bit-exactly with both pulse banks invalid. A last commit makes CFR
                    active again.
``params``          Run on five builds: ``NUM_CARRIERS`` 1, ``DPD_ORDER`` 3 and 9,
                    ``DPD_MEMORY`` 1 and 6 (``params_car1``, ``params_ord3``,
                    ``params_ord9``, ``params_mem1``, ``params_mem6``). ``BUILD``, both
                    coefficient banks, unmapped carrier and coefficient addresses, one CFR
                    commit and one random set.
``soak``            Over 2,000,000 samples of the adaptation stimulus with the plant on the
                    feedback port and two resets in traffic, each inside an APB transfer
                    at even odds and followed by a transfer in the first cycle and every
                    reset value. At the start and after each reset every event below
                    comes once in random order, then at random, 1,000 to 30,000 slots
                    apart: gap patterns, gap-free bursts, stalls, peak clusters,
                    ``CTRL.ENABLE`` low, a bounded DPD bypass, limiter, threshold and
                    ``CFR_EN`` changes, carrier commits, host coefficient sets (refused
                    while ``ADAPT_EN`` is set, then at even odds loaded once the engine is
                    stopped), adaptation started and stopped, a few
                    frames of the fair-share controller, register and counter reads,
                    ``UNDERFLOW`` checked and cleared, and ``IRQ_EN`` with the ``irq``
                    level. Each adaptation start runs gap-free, with only requests that
                    leave the iteration running, until a trial is judged. The test fails
                    when ``dac_valid`` stays low longer than the input slots it presents,
                    ``s_axis_tready`` stays low more than two edges with ``CTRL.ENABLE``
                    set, ``pready`` takes more than four wait states, a counter falls
                    without a clear, or the engine, a commit or an update does not finish.
==================  =========================================================================

The model check verifies every DAC sample, every read value and every
``pslverr`` of every test bit-exactly against the interface specification.

4.1 Adaptation tests
--------------------

The adaptation tests run the plant models of section 1.1 on the stimulus of
section 1.2 with frames of 8,192 slots and the reset values of the other
adaptation registers. While the engine runs they read ``STATE`` every 16
cycles or so. The bank that holds neither the committed set nor a trial is
read in one sweep as soon as the engine leaves the Gram build, solve or write
states, and also when it goes from judging or an evaluation capture straight to
waiting, because the write of a kept step after a rollback is short enough for
a poll to miss. The trace therefore holds every set the actuator can use. After every
judged trial the counters, ``ADP_STAT`` and the four powers are read.

The checks below run in every adaptation test.

==========================  ==================================================================
Check                       Rule
==========================  ==================================================================
engine and trial            ``ENGINE`` is 0 to 9, and never 0 while ``TRIAL`` is set
bank tags                   with ``TRIAL`` set the active bank is not the committed one, and
                            without it they are equal, except within 440 edges of a change
judgement                   a trial is rolled back exactly when the drive-bounded rule of
                            the interface specification, section 7.5, says so, and never
                            judged when the input powers differ by more than ``P_r/8``
iterations                  between two outcome reads ``ITER`` advances once for every
                            accept, rollback and failed solve counted and every
                            ``STEP_ONLY`` step seen ending in ``STATE``. A step that ends
                            near a mode change may advance it or not. The counters are
                            read until two passes agree.
captured u                  equals the input slots from one frame start, while CFR has no
                            valid pulse bank
raw feedback                equals the ADC values the plant drove from the cycle of section
                            7.1 of the specification, within three edges
delay and gain              ``ADP_DELAY`` within 0.15 sample of the plant latency less
                            ``PLANT_DELAY``, and ``1/ADP_GINV`` within 15 % and 10° of the
                            receiver gain
candidate                   every coefficient of the candidate bank equals
                            ``sat16(rne(a + mu_eff*delta*2^F))`` in binary32, from the
                            committed set it was built from, the step window and ``h``
==========================  ==================================================================

The tests are listed below. The step error against the double-precision
solution, ``ADP_GINV`` against ``P/Ag`` of the memories, the powers of an
evaluation capture and the results kept through rejected captures are checked
by the model from the ``N`` records, and the ACPR targets from the ``T``
records.

====================  ==============================================================================
Test                  Stimulus and checks
====================  ==============================================================================
``adapt_step``        ``STEP_ONLY`` with ``ADAPT_CONT`` clear. One capture, one step, then the
                      engine must stay idle for three frames. ``ITER`` 1, no accept, rollback
                      or failed solve, ``ITER_DONE`` set, bank 0 still committed and the
                      identity set. ``adapt_step_low`` runs it with ``+LOW_DRIVE``, a stimulus
                      peaking at 0.15 of full scale into the same amplifier drive, which
                      weakens the higher orders. ``adapt_step_sing`` (``+NARROW``) replaces
                      the four carriers with one 4.8 Msym/s carrier at 0 MHz, whose
                      neighbouring memory taps are nearly equal, so the Gram matrix is close
                      to singular. ``adapt_step_offc`` takes one 9.6 Msym/s carrier at
                      28.8 MHz instead.
``adapt_loop``        Two judged trials from the identity set. At least one accepted, ACPR
                      at least 2 dB better than with the identity set, and, when the first
                      trial was accepted, ``E_r/P_r`` of the last trial below that of the
                      first.
``adapt_clip``        Overdrive on the receiver from the start. ``REJ_CLIP`` counts every
                      capture with reason 1, ``REJ_LIMIT`` stays clear after ``REJECT_LIMIT``
                      rejections and is set after one more, with ``irq``, while ``ITER``
                      stays 0 and ``ITER_DONE`` clear. Then overdrive during a trial only:
                      rolled back with both reasons of ``ADP_STAT`` at 1 and ``h`` at 1,
                      and ``ITER`` one higher with ``ITER_DONE`` set.
``adapt_rollback``    Single iterations. A noise burst on the first three evaluation
                      captures forces three rollbacks, with ``ROLLBACK``, ``h`` and the
                      iteration count of ``ADP_STAT`` at 1, 2 and 3. The fourth is accepted
                      and clears both. Each candidate is checked with the ``h`` of its
                      solve, which shows the step halving, and each evaluation capture is
                      a check point.
``adapt_mode``        DPD bypass set with a trial active: the trial is rolled back before
                      the engine is idle, no capture starts and ``REJ_BYPASS`` stays for
                      four frames, and adaptation resumes when bypass is cleared.
                      ``ADAPT_EN`` cleared in the Gram build, and again with a trial active.
``adapt_host``        Coefficient writes and ``CMD.SWAP`` against every bank state: refused
                      while the engine runs, with ``ADAPT_EN`` set, on the committed and the
                      trial bank, and swaps of an engine-written bank. One host word makes
                      the engine's candidate swappable. An engine write clears a bank's
                      host-loaded flag. Writes tried right after ``ADAPT_EN`` is cleared are
                      accepted only once ``STATE`` shows the engine idle.
``adapt_uflow``       A pause of 8 slots, 1,024 slots after the frame start, in the evaluation
                      capture. ``REJ_UFLOW`` and ``ROLLBACK`` count one, and both reasons
                      of ``ADP_STAT`` are 3.
``adapt_freeze``      CFR enabled with the four carriers, and ``CMD.COMMIT`` while the Gram
                      capture runs. No capture until ``FREEZE_FRAMES`` frames after the
                      applying frame start, the abandoned iteration is not counted, and
                      an iteration completes after it.
``adapt_gap``         CFR on the four carriers at threshold 0.33 with ``FSC_CFG`` and
                      ``FSC_THR`` at their reset values (controller enabled), and
                      ``adc_valid`` low for 8 edges, 2,000 edges into the raw window of the
                      reference capture. ``REJ_GAP`` counts one with reason 2, no trial is
                      swapped in, and the retried pair is judged.
                      ``CFR_EFF``, read with every ``STATE`` poll, must not change from the
                      last read in state 7 to the end of state 8. Changes between the
                      rejection and the retry are counted, which shows the hold released.
``adapt_build``       ``DPD_ORDER`` 3 and 9, ``DPD_MEMORY`` 1 and 6, ``CAP_DEPTH`` 1,024 and
                      8,192, and ``DPD_ORDER`` 9 with ``DPD_MEMORY`` 6 (``adapt_ord3``,
                      ``adapt_ord9``, ``adapt_mem1``, ``adapt_mem6``, ``adapt_cap1k``,
                      ``adapt_cap8k``, ``adapt_max``), with ``PLANT_DELAY`` 100 and a latency
                      of 117.7. One checked step, then one judged iteration.
``adapt_reject``      One ``STEP_ONLY`` step at ``PLANT_DELAY`` 124 (delay 6.4), a check point.
                      Then the receiver phase turns by 40 degrees and ``PLANT_DELAY`` 98
                      against the plant latency of 130.4 puts the correlation peak at lag
                      65.4, beyond the lag range. Gram captures are rejected until
                      ``REJ_CORR`` moves, with reason 5 in ``ADP_STAT`` and ``CAP_REJECT``
                      set. Then ``PLANT_DELAY`` 128 and ``GAIN_MIN`` 1.0, above the receiver
                      gain of 0.71, until ``REJ_GAIN`` moves with reason 6. No other reject
                      counter moves in either phase, no Gram build starts, no trial is
                      swapped in and ``ITER`` stays 1. ``ADP_GINV`` and ``ADP_DELAY`` are
                      read at every poll of both phases and with the engine idle after each,
                      and must hold the values of the step's capture (a ``reject`` check
                      point after each phase). Then one iteration at ``CAPTURE_INTERVAL`` 4,
                      with the receiver gain halved, below the reset ``GAIN_MIN``, for its
                      reference and then its evaluation capture, and the phase and latency
                      moved by 40 degrees and 2 samples from the capture before. The rejected
                      reference capture must be retried as a reference capture with no trial,
                      and of the counts and ``ADP_STAT`` only ``REJ_GAIN`` and the reason (6)
                      may change. The evaluation capture must end in one rollback with both
                      reasons 6 and ``h`` 1. From each accepted capture to the end of the
                      rejection after it, ``ADP_GINV`` and ``ADP_DELAY`` must hold that
                      capture's values, which are checked against the plant (a ``held`` and
                      a ``reject`` check point). The four powers are read with them and must
                      hold their values from the step's check point, except that
                      ``ADP_EREF`` and ``ADP_PREF`` take those of the accepted reference
                      capture. ``ITER`` and ``ITER_DONE`` (cleared at the Gram build) stay
                      through the rejected reference capture and advance at the failed
                      evaluation. A further iteration is judged and ends with ``ITER`` two
                      higher and the trial reason still 6, and its evaluation capture is a
                      check point.
``adapt_power``       One iteration. The stimulus drops by 3 dB once the trial is swapped in,
                      between the reference and the evaluation capture. The pair must be
                      repeated from the reference capture with the trial ended, ``ROLLBACK``
                      and ``ACCEPT`` unchanged and ``h`` 0, and ``ADP_PTRIAL`` must show the
                      drop against ``ADP_PREF``. ``ITER`` must stay and ``ITER_DONE`` stay
                      clear. The repeated pair is then judged, and ``ITER`` advances by one
                      with ``ITER_DONE`` set.
``adapt_halve``       Single iterations with a noise burst on ten evaluation captures.
                      ``ROLLBACK`` and the iteration count of ``ADP_STAT`` follow each
                      round, and ``h`` rises to 8 and stays there. The last candidate is
                      checked with ``h`` 8, and the number of coefficients that ``h`` 9 would
                      change is written as a figure.
``reset_adapt``       Single iterations, with a reset as soon as ``STATE.ENGINE`` shows the Gram
                      capture, the alignment, the Gram build, the solve, the candidate write
                      (polled back to back from the solve) and the evaluation capture with a
                      trial active. After each reset, a transfer in the first cycle, every reset
                      value and ``RESTORE``, and an engine that stays idle for a frame. Every
                      restart must begin with a Gram capture. The last iteration is judged,
                      its evaluation capture is a check point, and its candidate is checked
                      against the identity set with ``h`` 0.
``adapt_release``     CFR on the four carriers, ``CAPTURE_INTERVAL`` 4 and an ``adc_valid``
                      gap in the reference capture, so that the hold is released for three
                      frame starts before the retry. Run three times: budgets of 1 % and
                      ``THR_STEP`` 32 (a threshold raise is waiting), budgets of 20 % (a
                      weight update is waiting), and the controller off with a commit that
                      moves carrier 0 by 1.5 MHz right after the rejection. The first change
                      of ``CFR_EFF`` after the rejection must fall at a frame start after it
                      and before the retry's frame start, which must be four frames after the
                      rejected one when no commit intervenes. A raise moves the threshold by
                      exactly ``THR_STEP`` and each weight by one step factor at most, an
                      update moves a weight and keeps the threshold, and a commit sets
                      ``COMMIT_DONE`` and ``ACT_FREQ``, leaves ``RESTORE`` and restarts with a
                      Gram capture no earlier than ``FREEZE_FRAMES`` after the swap. The pulse
                      bank in force flips, ``CFR_EFF`` stays constant through the next pair,
                      and that pair is judged on the rule (``adapt_release_raise``,
                      ``adapt_release_weight``, ``adapt_release_commit``).
``adapt_delay``       One 4.8 Msym/s carrier at 0 MHz, whose flat correlation peak can put
                      ``l*`` inside the lag range while the plant delays beyond it.
                      ``PLANT_DELAY`` 98 or 97 (delay 32.4 or 33.4) and then 163 or 164 (delay
                      -32.6 or -33.6), with a new stimulus for each try, up to 24 tries per
                      side, ``STEP_ONLY``. Every rejection must be CORR with reason 5. The
                      accepted capture at each side must read ``ADP_DELAY`` 0x1FFF or 0xE000
                      (8191/256 or -8192/256), and its aligned memory must equal
                      the cubic interpolation of the raw memory at that delay within 2 LSB, with
                      every tap inside the recorded samples. The step is a check point.
``adapt_solve``       A white real stream of two amplitudes (0.35 and 0.12 of full scale), so
                      that the seven orders of each tap span two columns, an integer plant
                      latency of 130.0, the amplifier's 1 dB compression at 0.7 and ``LAMBDA``
                      written as zero (floor 2^-9). One
                      ``STEP_ONLY`` step. ``SOLVE_FAIL`` must stay zero and clear, because
                      every pivot of the regularized system is at least ``lambda``, and the
                      step is a check point.
``adapt_bypass``      ``DPD_BYPASS`` set 2048 slots into a Gram capture and, later, into an
                      evaluation capture with a trial active. Each capture must be finished,
                      counted once in ``REJ_BYPASS`` with no other reject counter moving,
                      reported as reason 4 in ``ADP_STAT`` and set ``CAP_REJECT``, and the
                      engine must then stay idle. The Gram case leaves ``ITER`` unchanged. The
                      trial case must count one ``RESTORE`` and leave ``ROLLBACK``, ``ACCEPT``
                      and ``h`` unchanged, because a mode change ended the trial. In between,
                      bypass is cleared 15, 7, 3 and 1 edges before a frame start. A capture
                      that then holds a bypassed slot must be rejected for reason 4 and
                      retried one frame later without an ``ITER`` advance, and one that does
                      not must go on to the alignment.
``adapt_capread``     One ``STEP_ONLY`` step. From the solve on, ``CAP_DATA`` is read back to
                      back, each read starting in the cycle after the last one ends, until
                      one is accepted. Every refused read must leave the index at 0, and the
                      accepted ones must follow without a refusal and read the engine idle.
                      The ``u``, aligned and raw memories are then read back to back, two
                      reads past each end and two with memory select 3, which must read zero.
                      Every ``CAP_DATA`` transfer must have 1 to 4 wait states. The back-to-back
                      words must equal the memories read again with random idle cycles at the
                      step check point, which are checked against the stimulus and the plant.
``adapt_passes``      ``PLANT_DELAY`` 159 (delay -28.6) and a stimulus of one period per frame: a
                      flat prefix of 0.02 of full scale over the first 1400 slots, so that
                      the coarse correlation peak falls at any lag, then a 2 MHz real tone at
                      0.25 of full scale, which the fit follows far from the delay. One
                      ``STEP_ONLY`` step per try, with a new tone phase, up to 12 tries, until
                      a capture needs four passes and clamps a step at -4096. The testbench
                      works the alignment of section 7.2 of the specification from the ``u``
                      and raw memories in real arithmetic, which gives the passes and steps.
                      ``ADP_DELAY`` must lie within 132/256 of it, because the fractional
                      delay of a flat peak depends on the precision of the magnitudes. A
                      capture that settles in fewer passes must read the plant's delay
                      within 0.15 sample, and one that takes four must end nearer the plant's
                      delay than its first pass. The step is a check point.
``adapt_sample``      ``STEP_ONLY`` enabled half a frame before a frame start ``F``, and a
                      ``CAP_QUAL`` write placed to complete at an exact edge, timed by a read
                      with no idle cycle. ``GAIN_MIN`` raised to 1.0, above the receiver gain
                      of 0.71, at edge ``F+400`` must reject that capture for reason 6 with
                      no ``ITER`` advance. After a stop, ``GAIN_MIN`` restored to 0.5 at edge
                      ``F+401`` of the next such capture must still reject it, and a later
                      capture must be accepted and solved, one ``REJ_GAIN`` and one ``ITER``
                      later. The engine must show that capture in progress right after each
                      write, and the raw memory must place the solved capture after ``F``.
                      The step is a check point.
``adapt_cfg_edge``    Band-limited complex Gaussian noise (0.2 of the sample rate wide, 3,000
                      LSB rms), ``FRAME_LOG2`` 10, ``CAP_CFG`` 128 and ``CTRL`` 0x31 written
                      half a frame before a frame start ``F``. Four cases, each run twice from
                      reset: ``PLANT_DELAY`` 140 and 116 written to complete at edge ``F+400``,
                      140 written at ``F+401``, and no write. A ``STATE`` read just before the
                      write must show 1 and one just after it 2. ``STATE`` is then read back to
                      back around the edge at which the block takes the last raw sample
                      ``f[CAP_DEPTH+87]`` of the delay the capture must use, edge
                      ``F + 442 + PLANT_DELAY + CAP_DEPTH + 87``, and the first read that shows
                      3 must be the first one whose first access cycle starts at or after
                      that edge. The two runs of a case place a first access cycle on that
                      edge and on the one before it, so together they fix the change to one
                      edge. After the first run the engine is stopped, and the first and last
                      four raw samples must equal the ADC values taken at the edges of that
                      delay, and not all equal those of the delay the capture must not use
                      (128 in the first two cases, 140 in the others).
                      ``+DELAY_ENDS`` writes the ends of the field instead (0 and 1023 at
                      ``F+400``, then 1023 and 0 at ``F+401``), whose correlation peaks lie
                      outside the lag range (``adapt_cfg_edge_ends``). The delay the capture
                      must not use is then 128, or the value written late.
``adapt_drain_edge``  The stimulus, frame length and ``CAP_CFG`` of ``adapt_cfg_edge``, with
                      ``CTRL`` 0x51 (``STEP_ONLY``, ``ADAPT_CONT`` clear) written half a frame
                      before a frame start ``F``. The Gram capture takes its last raw sample at
                      edge ``E``, ``F + 4,753`` at ``PLANT_DELAY`` 128. A ``CTRL`` write that
                      clears ``ADAPT_EN``, and in a second set of cases one that sets
                      ``DPD_BYPASS``, completes at edge ``E-2``, ``E-1``, ``E`` or ``E+1``, so
                      that the sequencer first sees the change at ``E-1``, ``E``, ``E+1`` or
                      ``E+2``. Each case runs twice from reset, with eight back-to-back
                      ``STATE`` reads on each side of the write, and the second run moves the
                      reads after the write by one edge. A read whose first access cycle
                      starts before ``E`` must show 2, the first one from ``E`` on must show 3
                      and later ones 3 or idle, so the runs of the first two offsets fix the
                      change to edge ``E``. The engine must then report idle with no other
                      state between and stay idle for three frames. ``ITER``, ``ACCEPT``,
                      ``ROLLBACK``, ``RESTORE`` (no trial is active), ``SOLVE_FAIL`` and
                      ``REJ_BYPASS`` (bypass applies after the last recorded ``u`` slot) must
                      stay 0 with their ``STATUS`` bits clear, ``h`` 0, the four powers at
                      their reset values and bank 1 at zero. After the first run of a case the
                      first and last four raw samples must equal the ADC values of that delay,
                      as in ``adapt_cfg_edge``. ``ADP_GINV``, ``ADP_DELAY`` and the other reject
                      counters are only written as figures, because the interface
                      specification does not say whether a capture discarded after a mode
                      change reports its gain and delay.
``adapt_align``       Four 9.6 Msym/s carriers at -0.06, -0.02, +0.02 and +0.06 of the
                      sample rate, QPSK and 16-QAM in turn, fresh symbols, 5,000 LSB rms,
                      CFR off, ``FSC_CFG`` 0x01000008, ``FRAME_LOG2`` 10 and every adaptation
                      register at reset. A linear amplifier, and a receiver latency of 129
                      to 132 samples plus a random fraction, a random phase and 0.6 LSB rms
                      of noise. Continuous iterations until three trials are judged. Every
                      reference and evaluation capture is marked, with its error power,
                      input power and ``ADP_DELAY`` read once the engine leaves it, and the
                      feedback port is recorded. The model check rebuilds each capture and
                      requires its ``E`` within 1 % (a fifth of ``MARGIN``) of the error
                      power where the fit step of the delay is zero (section 5 of
                      "Villarrica-DPD reference model"). The last evaluation capture is a
                      check point when no capture started after its judgement, and its
                      memories read through ``CAP_DATA`` must equal the capture rebuilt.
                      ``+NARROW`` sends one 9.6 Msym/s carrier at 0.01 to 0.06 of the
                      sample rate either side of zero, 2,500 to 5,000 LSB rms
                      (``adapt_align_narrow``).
``adapt_gap_corr``    ``PLANT_DELAY`` 98, which puts the correlation peak beyond lag 63 as in
                      ``adapt_reject``, ``CLIP_LIMIT`` 1, ``FRAME_LOG2`` 10 and ``STEP_ONLY``.
                      Four Gram captures in turn: ``adc_valid`` low from raw index
                      ``CAP_DEPTH + 82`` to 8 edges past the window, none, receiver overdrive
                      (gain times 40) over the same edges, and none. Every disturbed sample lies
                      after ``f[1102]``, the last one the coarse correlation reads. Each capture
                      must add one count to exactly one reject counter, with that reason in
                      ``ADP_STAT``, ``CAP_REJECT`` set, no Gram build, ``ITER`` at 0, and
                      ``STATE.ENGINE`` at 2 in every poll until its last raw sample. The
                      testbench then places the raw windows by the raw memory of the last
                      capture and works out the reason of each capture from the ADC history and
                      the input slots, with the coarse correlation of section 7.2, step 1. It
                      must give GAP, CORR, CLIP and CORR, with the peak at lag 63 in all four,
                      and the reasons counted must match. The results registers are read after
                      every rejection and must keep their reset values (a ``reject`` check
                      point). The test runs at ``CAP_DEPTH`` 4,096, 1,024 and 8,192
                      (``adapt_gap_corr_1k``, ``adapt_gap_corr_8k``), so the end of the data
                      the correlation reads lies at three distances from the last raw sample.
``irq_sources``       Every ``STATUS`` bit that traffic can set, in turn: ``UNDERFLOW``,
                      ``LIM_CLIP``, ``COMMIT_DONE``, ``UNSERVED`` (peak clusters),
                      ``THR_RAISED`` (budgets of 1 %), ``SILENT`` (a carrier at 50 MHz),
                      ``CAP_REJECT`` and ``REJ_LIMIT`` (receiver overdrive, ``REJECT_LIMIT``
                      1), ``ROLLBACK`` and ``ITER_DONE`` (noise burst), ``ACCEPT`` and
                      ``SWAP_DONE``. For each, ``irq`` is low with ``IRQ_EN`` clear, high with
                      the bit enabled and low with only the clear bits enabled. Once the
                      source has stopped, a write-one-to-clear drops the bit and ``irq``. A
                      clear completing at edge ``F-1`` of the frame start that applies a
                      commit must leave ``COMMIT_DONE`` set, as must clears during an
                      underflow run and while the limiter clips every slot.
``adapt_fresh``       The eight-carrier composite of fresh symbols from ``vl_stream``: classes
                      2, 1, 0, 1, 1, 0, 1 and 2 at -40, -24, -15, -6, 5, 14, 23 and 39.5 MHz,
                      QPSK and 16-QAM, budgets 5 % to 8 %, both CFR passes at a threshold of
                      0.36, whose level sets the amplifier's 1 dB compression. Two judged
                      trials from the identity set, at least one accepted and at least one
                      pair judged on the rule, then a 0.5 dB gain drift and one more trial.
                      The best window and the window after adaptation is stopped must each be
                      at least 2 dB better than the identity set. ``+FULL`` gives the target
                      runs of ``dv/cases/targets.txt``.
``adapt_narrow``      One QPSK carrier of 9.6 Msym/s at 28.8 MHz on fresh symbols, with the
                      pulse shaped over 32 symbols each side and CFR off. Up to eight judged
                      trials, stopping at the first window at or below -45 dBc, which must be
                      reached.
``adapt_restore``     A noise burst first forces one judged rollback (``h`` 1, ``ROLLBACK`` 1,
                      ``RESTORE`` 0). Then, each time with a trial active: DPD bypass set,
                      ``ADAPT_EN`` cleared, a carrier commit, and a 3 dB drop of the stimulus
                      inside the pair. Each must count one ``RESTORE``, leave ``ROLLBACK`` and
                      ``h`` unchanged, end the trial and keep the committed bank and its
                      set. After the power drop the four powers read back must show a pair
                      repeated for a drive change.
``adapt_collide``     ``CAP_DEPTH`` 1,024. A probe iteration finds the edges of five engine
                      events (candidate write, trial swap, accept, rollback and the freeze
                      rollback after ``ADAPT_EN`` is cleared) from back-to-back ``STATE``
                      reads. Each case resets the block, replays the same iteration with the
                      source and plant restarted, and lands the first access cycle of
                      ``CMD.SWAP``, a coefficient write or ``CMD.COMMIT`` on each edge from 6
                      before the event to the event edge. The outcome (``pslverr``,
                      ``ACCEPT``, ``ROLLBACK``, ``RESTORE``, ``h`` and the committed set) must
                      be that of section 9 of the interface specification for a request
                      before the event, then switch once to that for the event, and never
                      switch back. ``adapt_collide_full`` of ``dv/cases/targets.txt``
                      (``+WIDE``) covers 7 edges before to 1 after.
====================  ==============================================================================

The target runs of ``dv/cases/targets.txt`` are listed below.

======================  ==========================================================================
Test                    Stimulus and checks
======================  ==========================================================================
``adapt_target``        Continuous adaptation from the identity set. ACPR is measured on the
                        committed set at the start of every Gram build and after every
                        rollback, whose kept step needs no Gram build. It must reach -45 dBc
                        within eight judged trials. Then the amplifier drifts by 0.5 dB, four
                        more trials run, and ACPR must again be at or below -45 dBc with
                        adaptation stopped.
``adapt_fresh_full``    The eight-carrier composite of ``adapt_fresh`` from the identity set,
                        measured in the same way. ACPR must reach -45 dBc within eight judged
                        trials. The amplifier then drifts by 0.5 dB, and the window measured at
                        once, every window measured while the loop runs four more trials, and
                        the window after adaptation is stopped must all be at or below
                        -45 dBc. ``adapt_fresh_full2`` repeats it on another seed, and
                        ``adapt_fresh_long`` runs 16 trials before the drift (``+TRIALS=16``).
``iter_cycles``         The same composite with both CFR passes and fresh symbols, at the reset
                        frame length of 32,768 slots, where a capture waits longest for its
                        frame start. ``ADAPT_EN`` is written to complete one edge after a frame
                        start, which makes the wait for the Gram capture a whole frame, and the
                        test fails if the capture takes that frame start. ``ITER`` is read after
                        every ``STATE`` poll. The first advance must come within 295,892 edges
                        of the ``ADAPT_EN`` write, and every later interval between two
                        successive advances, waits for a capture slot included, must not exceed
                        250,000 edges. A late first advance does not end the run, so the
                        intervals are still judged. The time in each ``ENGINE`` state and the
                        length of every alignment (state 3) and of every reference and
                        evaluation capture are written as figures. ``+INTERVALS`` sets the
                        number of intervals, 12 here and 2 in ``iter_cycles_short`` of
                        ``make test``. With ``+INTERVALS=0`` ``ADAPT_CONT`` is left clear and
                        the test ends at the first advance. ``+WHITE`` sends white Gaussian
                        input of 0.16 of full scale rms instead, looped every 8,192 slots so
                        that every capture records the same samples, with CFR off. The
                        first-order gain of a white input misses the gain of the final ``y`` by
                        about 1 % (interface specification, section 7.2), so its captures run
                        the second final pass. ``iter_first_white`` of ``make test`` runs it
                        with ``+INTERVALS=0`` at a receiver latency of 130.07 samples, where
                        every capture of its seed also runs all four passes. Near half a sample
                        of fractional delay the captures of a white input are rejected (CORR or
                        GAIN), so the latency is kept near a whole sample. ``+BAND`` keeps
                        the Gaussian input within that fraction of the sample rate (two-sided
                        width, so 0.2 is 96 MHz wide), and ``+RMS`` sets its level in LSB.
                        ``+CAP_PASSES`` makes the capture checker print the fit passes, final
                        passes, length and reason code of every capture as it ends.
``iter_cycles_passes``  As ``iter_cycles``, with one 4.8 Msym/s carrier at 130 MHz instead of the
                        composite (``+NARROW``). Beyond 120 MHz the central difference ``du``
                        carries the envelope slope of such a carrier with a negative weight, so
                        the fitted delay step points away from the delay and a capture runs all
                        four interpolation passes, unless its first fitted step is within 4/256
                        sample, which ends the alignment. With ``+FOUR_PASSES`` every alignment
                        and every reference and evaluation capture must last as long as the
                        others of its kind, within 64 edges. The run is a known failure on that
                        check (section 4.7). ``iter_first_passes`` of ``make test`` runs it on
                        another seed with ``+INTERVALS=0``.
======================  ==========================================================================

4.2 Fair-share tests
--------------------

The fair-share tests run the controller with nonzero steps on a stream of
fresh symbols (``vl_stream``), with no period tied to the frame. Carrier and
total gains come from the pulse energy, so a carrier can be retuned, silenced
or started at a chosen sample without moving the others. Commits are given
100 slots into a frame, where no update can apply before the next frame
start, and must apply at that frame start. The weights read after the command
are those in force, and the weights after the commit must follow the seed and
keep rules of the interface specification, section 5.1.

While a test runs, ``STATE``, ``CFR_EFF`` and every ``WEIGHT`` are polled
every 48 slots. A poll that straddles a frame start is dropped. The polls
check the update timing of section 5.6:

* ``UPDATE_PEND`` rises only at a decision edge, frame start plus 2,048,
* weights, the threshold in force and the pulse bank change together, only at
  a frame start, at least 2,048 edges after the decision,
* the frame that decided an update began no earlier than the frame start that
  applied the previous one, and with frames of 4,096 slots or more updates
  apply at least two frames apart,
* a raise moves the threshold by exactly ``THR_STEP``, every update moves
  each weight of 256 or more by at most one step factor of the
  ``WEIGHT_STEP`` that its decision took, an update whose step is wider than
  the configured one moves some weight by more than the configured factor,
  and the weights add up to between ``16384 - n + 1`` and 16384.

After each decision the test places an ``M`` record (``frameN``) on the
counted slots of the used frame and reads every ``SHARE``. The check compares
each estimated EVM with the matched-filter EVM of the DAC output against the
input on the same slots. A single frame of a few thousand slots scatters by
about 0.5 dB rms between the two, so the target (``share_track_c``, at most
0.5 dB) is held on the power means over the last twelve used frames, or all
of them in a shorter run, and the frames are reported one by one.

The check computes the figures below from ``M`` records. Windows are given in
DAC edges, and slot ``s`` is taken from edge ``s + 482``. ``P budget_c``
records name the carriers of the share figures, ``P layout_W`` gives a
window its own layout (``MHz:Msym`` per carrier) and ``P reference_W V``
names the reference window of ``cfr_evm_shift_c``.

=====================  ======  ==================================================================
Figure                 Unit    Definition
=====================  ======  ==================================================================
``cfr_evm_c``          %       root-raised-cosine matched-filter EVM of carrier ``c``, DAC output
                               against the input
``cfr_share_c``        dB      distance of that EVM from the EVM of the carrier's budget share,
                               ``B_c * sqrt(sum E_j / sum S_j*B_j^2)`` over the budgeted carriers,
                               with the filtered powers divided by the samples per symbol
``cfr_evm_shift_c``    dB      distance of that EVM from the same carrier's EVM in the reference
                               window
``share_track_c``      dB      distance of the first ``SHARE`` estimate read after a frame
                               window from the matched-filter EVM of the frame, or of the power
                               means over the frame windows inside a longer window
``cfr_oob``            dBc     ``out_of_band_dbc`` of the removed signal against the input
``ccdf7_z``            sigma   count of samples more than 7.0 dB above the mean power, less its
                               1e-4 expectation, over the binomial standard deviation
=====================  ======  ==================================================================

The tests are listed below.

====================  ============================================================================
Test                  Stimulus and checks
====================  ============================================================================
``fsc_share``         Four carriers of classes 1 and 2, QPSK and 16-QAM, budgets 3 % to 8 %,
                      frames of 4,096 slots. At least 18 updates. Over the last six used frames
                      every estimate is within its budget, each carrier's mean distance from its
                      share is within 1 dB and the measured shares add up to one. The check
                      holds ``cfr_evm_c`` to the budget and ``cfr_share_c`` to 1 dB over those
                      frames, and ``share_track_c`` to 0.5 dB over the last twelve.
``fsc_enable``        Carriers enabled one commit at a time from reset, then all disabled (pulse
                      bank invalid, CFR inactive, output checked bit-exactly from 128 slots after
                      the frame start), then two enabled again. Seeded and kept weights are
                      checked at every commit. ``fsc_enable_car1`` runs it with one carrier,
                      whose weight must stay 16384 through the updates.
``fsc_retune``        Four carriers, frames of 8,192. Adaptation is started so that a Gram
                      capture begins at the frame start of a decision. 2,200 slots in, with the
                      capture running and an update pending, carrier 1 moves from -12 to 33 MHz.
                      The commit must apply at the next frame start, where the stream moves the
                      carrier, and the pending update is discarded. The committed coefficients
                      and bank are unchanged. The check measures ``cfr_oob`` on 16,384 slots
                      each side, leaving out the 128 slots where old and new pulses overlap, and
                      holds ``cfr_evm_shift_c`` of the other carriers to 1 dB.
``fsc_silent``        Three carriers, one enabled with no signal. ``SILENT`` is set, its
                      ``SHARE`` reads zero, the threshold stays at ``THRESH``, CFR stays active
                      and the other two are steered. The signal then arrives at a frame start,
                      after which ``SILENT`` is no longer set and the carrier has an estimate.
``fsc_cluster``       Bursts of nine peaks against six generators on two weak carriers with small
                      budgets. ``UNSERVED1`` counts three per burst, ``THR_RAISED`` and
                      ``UNSERVED`` are set, and the threshold rises by ``THR_STEP`` until one more
                      step would pass ``THR_MAX``.
``fsc_update_once``   Four carriers, frames of 8,192 and ``WEIGHT_STEP`` 16. At least four
                      updates, each judged by a frame measured entirely under the one before.
                      The update period is not assumed, only its bounds.
``fsc_sample_edge``   Three carriers with budgets at full scale, frames of 2,048, 47 frames in
                      all. Each step writes a fair-share setting at a chosen edge around the
                      frame start ``F'`` that ends a used frame ``F``, with a value that
                      changes the decision on ``F`` if it is taken: a ``SIGNAL_FLOOR`` of
                      0xFFFF, which silences every carrier, a ``RAISE`` of zero, which raises
                      the threshold, ``FSC_EN`` clear, which leaves the frame unused,
                      ``WEIGHT_STEP`` 64 instead of 8, or, with a ``RAISE`` of zero written
                      eight edges before ``F'``, a ``THR_MAX`` equal to ``THRESH`` or a
                      ``THR_STEP`` of 0x2000, either of which stops the raise. Every setting
                      is written at ``F'-1`` and must change the decision, and at ``F'``,
                      where it must not. ``SIGNAL_FLOOR`` and ``FSC_GUARD`` are also
                      written at ``F'+1``, ``FSC_EN`` and ``WEIGHT_STEP`` at ``F'+1`` and
                      ``THR_STEP`` doubled at ``F'+2``, each of which must leave the
                      decision unchanged. A setting written at ``F'`` or later is kept until
                      after the decision. One written at ``F'-1`` is restored two or five
                      edges after ``F'``, except ``FSC_EN``, which stays clear past the
                      next frame start so that the next frame is unused too. Every write
                      must complete at its edge. Each step checks ``UPDATE_PEND``,
                      ``SILENT``, ``THR_RAISED`` and, for silent carriers, a zero
                      ``SHARE``, and the polls check the size of each raise and the
                      weight step of each update. Exactly two raises are expected. The
                      check judges every ``SHARE``, weight and threshold in force.
``fsc_commit_edge``   Three carriers with budgets at full scale and a ``RAISE`` of zero, so
                      every used frame raises, frames of 4,096. Carrier commits complete one
                      edge before and at the edge that would apply a raising update, and one
                      to four edges after its decision. Every update is discarded, one edge
                      after the decision the frame is unused, two and three edges after it
                      ``THR_RAISED`` stays clear and four edges after it ``THR_RAISED`` is
                      set. The testbench checks ``THR_RAISED``, ``UPDATE_PEND``, the bank and
                      the threshold in force after each command, and the check judges every
                      read against the model.
``fsc_discarded``     Three carriers at a budget of 5.25 %, frames of 4,096. Three quiet frames
                      at a threshold of 0xFFFF fill the window history with signal alone, then
                      a loud frame at 8,000 decides a raise that a commit discards 100 edges
                      after the decision. The first frame under the commit is about twice its
                      raise level, and its window is over the level only with the discarded
                      frame in the history, so ``THR_RAISED`` must be set and the threshold in
                      force must rise by one step, which the testbench and the check both judge.
``fsc_zero_weight``   White Gaussian input at 5,000 LSB rms, frames of 1,024, a threshold of
                      0x2800 and ``FSC_EN`` clear. Carrier 0 is committed enabled with a budget
                      of zero, so ``SB`` is zero and its weight reads 0. 2,000 cycles later it
                      is given a budget of 0x1000 and committed again while it stays enabled.
                      The kept weights then sum to zero, so the carrier is seeded from its
                      budget and ``WEIGHT`` must read 16384. The check judges every ``WEIGHT``
                      read and every output, including the cancellation by the bare impulse
                      of the first bank.
``fsc_offset_write``  Three carriers at rms 0.3 with budgets of 0x0040, so that every used
                      frame raises the threshold, frames of 1,024, ``THRESH`` 0x3000,
                      ``THR_STEP`` 0x1000 and ``THR_MAX`` 0x7FFF. Early in the frame where a
                      raise applies an offset ``O`` of 0x1000 or more, ``THRESH`` is written
                      as 0x8000 - O/2, so that ``THRESH + O`` lies between ``THR_MAX`` and
                      0xFFFF, and ``CFR_EFF`` must read ``THRESH + O`` from the next frame
                      start. ``THRESH`` is then restored, and after the next raise ``THR_MAX``
                      is written 0x800 below ``THRESH + O``, after which ``CFR_EFF`` must still
                      read ``THRESH + O``. The testbench takes ``O`` from ``CFR_EFF`` and the
                      rule ``T = min(0xFFFF, THRESH + O)`` from section 5.5 of the interface
                      specification, and the check judges every read and the decisions under
                      the lowered ``THR_MAX``.
``fsc_offset_hold``   The four carriers of the adaptation tests with budgets of 0x0040, frames
                      of 1,024, ``THRESH`` 0x1800, ``THR_STEP`` 0x1000 and ``THR_MAX`` 0x7FFF,
                      on a build with ``CAP_DEPTH`` 1024. ``FSC_EN`` is cleared once the first
                      raise has applied ``O`` = 0x1000, and one iteration runs with
                      ``CAPTURE_INTERVAL`` 16. ``THRESH`` is written to 0x7000 in the first
                      frame of the reference capture, and ``FSC_EN`` is set for one frame start
                      ``F'`` inside the evaluation capture, chosen from the length of the
                      reference capture so that the decision at ``F' + 2048`` comes after the
                      hold. The frame before ``F'`` must be used and raise the threshold on the
                      held ``THRESH`` of 0x1800, which puts ``THRESH + O`` above ``THR_MAX``.
                      ``CFR_EFF`` must keep 0x2800 through the hold, read ``THRESH + O`` from
                      the first frame start after it and ``THRESH + O + THR_STEP`` from
                      ``F' + 4096``, with ``THRESH`` as read back and the rule of section 5.5
                      of the interface specification. The test fails, naming what is missing,
                      when ``F'`` is not held, the hold has not ended by the decision edge or
                      no raise is decided.
``fsc_build``         Short run with as many carriers as the build has, on a build of every
                      count from 1 to 8 carriers (``fsc_car1`` to ``fsc_car8``).
``fsc_papr``          The CFR targets on the standard layout: eight carriers of classes 1 and 2,
                      QPSK and 16-QAM in turn, at rms 0.15, budgets 3 % to 8 %. The controller
                      runs for 200,000 slots, then 196,608 slots are measured: ``ccdf7_z`` at
                      most 2, ``cfr_oob`` at most -60 dBc, and for every carrier ``cfr_evm_c``
                      within the budget and ``cfr_share_c`` within 1 dB.
``fsc_papr_mix``      ``fsc_papr`` on the mixed layout (``+MIXED``): the same frequencies with
                      classes 0, 1 and 2, one carrier of class 0 on the 3 % budget, QPSK and
                      16-QAM, budgets 3 % to 8 %. Same checks, of which ``cfr_oob`` fails
                      (section 4.7).
====================  ============================================================================

The target runs ``fsc_papr_long`` to ``fsc_papr_long3`` of
``dv/cases/targets.txt`` take the mixed layout on three seeds, measure
1,048,576 slots and hold ``papr`` to 7.0 dB in place of ``ccdf7_z``. All
three miss ``papr`` and ``cfr_oob`` (section 4.7).

4.3 Unit testbench of the Newton engine
---------------------------------------

The Newton engine also has a testbench of its own (``dv/unit/vl_nwt_tb.sv``,
run by ``make test-unit``), because a failed solve cannot be reached from the
top. Every pivot of the regularized system is at least ``lambda`` in exact
arithmetic, far above the binary32 rounding error, and a Gram matrix whose
diagonal is all zero needs a zero input over the correlation range, which is
rejected for its correlation first. ``adapt_solve`` tries the most singular
Gram matrix an accepted capture gives.
The testbench drives the engine from a behavioral capture memory. Its cases
are listed below.

==================  ==============================================================================
Case                Stimulus and checks
==================  ==============================================================================
``zero_capture``    All-zero ``u`` and ``y``. Every diagonal entry is zero, so the solve must
                    fail: ``nwt_done`` and ``nwt_fail`` pulse together once within the cycle
                    bound, and no coefficient is written.
``random_capture``  Random ``u`` and ``y`` with ``gi`` of one. ``nwt_done`` without ``nwt_fail``,
                    exactly ``K*M`` writes, each once to an index ``8*(k-1)+m`` of the build,
                    none to the committed bank.
``kept_step``       Right after ``random_capture``, a start with ``seq_nwt_reuse`` and ``h`` of 1.
                    ``nwt_done`` within ``K*M + 32`` cycles, no capture read, ``K*M`` writes as
                    in ``random_capture``, and every coefficient less its committed value half
                    that of the first candidate, within 2 LSB.
==================  ==============================================================================

4.4 Unit testbench of the fair-share control unit
--------------------------------------------------

The binary32 evaluation of the interface specification, section 5.5, has a
testbench of its own (``dv/unit/vl_fsc_ctl_tb.sv``, run by ``make
test-unit``), because its flags and ``SHARE`` values depend on rounding at
edges that frame sums from the top level reach only by chance. A NumPy
script (``dv/unit/vl_fsc_ctl_vectors.py``) evaluates each case in binary32
from the specification and writes the sums, budgets, floor and expected
results into ``build/unit``. Half the random cases give the window sums of
``vl_fsc_window`` the frame's own sums and half unrelated ones, and the edge
cases give them the frame's own. Most cases take the reset value of
``FSC_GUARD``, the others random or extreme guard fields (zero, 0xFFFF, a
lower level above the raise level). The expected ``SHARE`` fields are the exact
truncated values of the binary32 operands.

Builds with 8, 3 and 1 carriers run side by side from the same inputs. Every
flag must match exactly, and each ``SHARE`` field must lie within 2 LSB of its
expected value and be zero for a carrier that is not live. ``ctl_done`` must
pulse once, at most 1,024 cycles after ``meas_done``. The vector groups are
listed below. Each group reports one test per build, named after the group
and the number of carriers (``random_n8``), except that ``one_carrier`` and
``ties`` run on the builds of 8 and 3 carriers and ``extremes`` on the build
of 8 only. ``vectors_read`` passes when more than 300 cases were read from
the vector file, and ``vectors_open`` fails when the file cannot be opened.

================  ===============================================================================
Group             Stimulus
================  ===============================================================================
``random``        Sums spread evenly over 14 decades, noise 10^-6 to 3 times the signal, random
                  enables, classes, budgets, floors and frame lengths.
``silent``        One carrier below the floor.
``floor_edges``   One carrier exactly at the floor, which is live, or at the nearest sum below.
``all_silent``    Every enabled carrier silent, so no carrier is live.
``zero_sums``     Zero noise, zero signal or both, with a zero floor.
``classes``       Every class on every carrier position.
``budget_edges``  ``N_c == Rf_c`` exactly, or the nearest noise sum above it, with the window
                  equal to the frame.
``margin_edges``  ``N_c == Lf_c`` exactly, or the nearest noise sum above it, with the window
                  equal to the frame.
``restart``       A second ``meas_done`` 2 to 201 cycles after one on random sums. An
                  evaluation that ends before the restart is not dropped, so another is
                  started with at most half the wait, up to eight times. The case fails
                  when none was dropped, when an output changes without ``ctl_done``, or
                  when the dropped evaluation ends in ``ctl_done``.
``one_carrier``   One enabled carrier among eight or three.
``ties``          Carriers with equal sums, class and budget, which give
                  ``N_c*SQ == SN*Q_c``.
``extremes``      Sums of 2^47 - 1, zero and one, budgets of zero, one and 0xFFFF.
================  ===============================================================================

Three directed cases follow the vectors: the reset values
(``reset_outputs``), a reset during an evaluation, with outputs cleared and no
``ctl_done`` (``reset_mid_evaluation``), and an evaluation started in the
first cycle after a reset (``first_cycle_after_reset``).

4.5 Unit testbench of the share measurement
-------------------------------------------

The share measurement ``vl_fsc_meas`` has a testbench of its own
(``dv/unit/vl_fsc_meas_tb.sv``, run by ``make test-unit``), because the
saturation of the removed signal and of the scaled filter outputs, and a
change of ``FRAME_LOG2`` inside a frame, are rare in top-level traffic. It
drives the pass-2 output and the removed signal directly, slot ``s`` in the
cycle that ends with edge ``s + 401``, and computes the sums of section 5.4 of
the interface specification with a reference of its own for every carrier
and both signals. The stimulus changes every 64 to 700 slots between wideband
samples with a small removal, a removal beyond 16 bits, invalid slots, a
carrier tone and a full-scale square tone that saturates the scaled outputs.

The first run uses a fixed carrier set (every class twice, negative
frequency words and one carrier disabled) with frames of 1,024, 4,096, 1,024
and 2,048 slots, where two of the changes of ``FRAME_LOG2`` fall inside a
frame, and is stopped by a reset inside a frame. The second starts from that
reset with random carriers. The results are listed below.

===========================  ====================================================================
Test                         Check
===========================  ====================================================================
``fsc_meas_before_reset``    at least 10 frames checked, and the frame cut by the reset never
                             reports
``fsc_meas_sums``            ``meas_acc_x`` and ``meas_acc_r`` of every carrier equal the
                             reference in at least 20 frames, with nonzero sums, saturated
                             removed samples and saturated filter outputs all reached
``fsc_meas_fields``          ``meas_enable``, ``meas_class`` and ``meas_log2`` are those in force
                             for the frame
``fsc_meas_timing``          ``meas_done`` once per frame and in order, after the last slot of
                             the frame has left pass 2 and no more than 256 cycles later, and
                             no frame left unreported
``fsc_meas_reset``           ``meas_done`` low and both sums zero in every cycle in reset
===========================  ====================================================================

4.6 Unit testbench of the interpolation pass
--------------------------------------------

The interpolation pass ``vl_cap_farrow`` has a testbench of its own
(``dv/unit/vl_cap_farrow_tb.sv``, run by ``make test-unit``), because a
small fault in its fit sums moves the delay step by less than the tolerance
of the specification and shows at no top-level port. It fills the capture
memories of ``u`` and ``f`` and the four taps, and computes every
interpolated sample ``y`` and the fifteen fit sums of section 7.2 of the
interface specification as exact integers with a reference of its own. It
runs five passes: full-range random samples, samples at the extremes of
their widths, a band-limited tone with Lagrange taps, the same pass started
again in the cycle of ``farrow_done``, and a pass after a reset in the
middle of another. The stimulus moves the few samples that would give an
exact half of ``y``, so the rounding of a half is not checked. The checks are
listed below.

===========================  ====================================================================
Check                        Passes when
===========================  ====================================================================
``cap_farrow_y``             every ``y`` write of all five passes is at its address, in order and
                             equal to the reference, with saturated samples reached
``cap_farrow_sums``          every fit sum equals the reference at ``farrow_done`` of all five
                             passes, every sum is nonzero and a clamped power is reached
===========================  ====================================================================

4.7 Known failures
------------------

The tests below failed in their last runs and stay in their lists. Each is
named in ``dv/cases/known_failures.txt`` with the measures of the targets it
misses and the reason. ``dv/run_tests.py`` reports a listed test as
``KNOWN-FAIL``, and does not count it as a failure, only when the measures of
its missed targets are exactly those of its line and nothing else failed. A
missed target is a ``TARGET`` line of the model check marked ``MISSED``, or a
testbench error that begins ``target NAME missed``. Any other failure of a
listed test fails the run as it would for any test. This includes a model
mismatch, an assertion, a watchdog or time-out, a nonzero exit of the
simulator, a missing trace or check log and a target that could not be
measured. A listed test that passes is reported as such. The figures are
those given in the list.

======================  ================  ==================================================
Test                    Make target       Result of the last run
======================  ================  ==================================================
``fsc_papr_mix``        ``make test``     ``cfr_oob`` -51.0 dBc against -60 dBc beside the
                                          class-0 carrier, no sample above 7.0 dB and every
                                          carrier within its budget
``fsc_papr_long``       ``make targets``  PAPR 7.02 dB against 7.0 dB, ``cfr_oob`` -52.9 dBc
``fsc_papr_long2``      ``make targets``  PAPR 7.01 dB, ``cfr_oob`` -53.1 dBc
``fsc_papr_long3``      ``make targets``  PAPR 7.01 dB, ``cfr_oob`` -53.0 dBc, and the
                                          ``SHARE`` of the class-0 carrier tracks the
                                          matched filter to 0.50 dB, at its limit
``iter_cycles_passes``  ``make targets``  ``capture_spans``: 4 of 26 captures took two
                                          passes, every interval within 250,000 (longest
                                          205,436), first advance 256,127
======================  ================  ==================================================

A 255-tap class-0 prototype falls only about 23 dB at the band edge of a
4.8 Msym/s carrier (interface specification, section 5.2), which sets the
noise floor of the four CFR runs.

5. Cover points
===============

The testbench counts the cover points below and writes each count that was
reached into the trace as ``C cover name count``. The bound checkers add
cover properties, which Verilator counts with ``--coverage-user``. The names
the testbench counts for each row, with every ``<reason>`` and ``<bit>``
spelled out, are listed in ``dv/cover_points.txt``, which ``make coverage``
reads (section 7).

==========================================  ===================================================
Cover point                                 Reached by
==========================================  ===================================================
access in the first cycle after reset       ``reset_mid``, ``reset_adapt``, ``reset_synth``,
                                            ``soak``
reset while a commit is pending             ``reset_mid``
reset inside an APB transfer                ``reset_mid``, ``soak``
one-cycle reset in traffic                  ``reset_mid``
reset values read                           ``regs``, ``reset_mid``, ``random_init``,
                                            ``reset_adapt``, ``reset_synth``, ``soak``
commit with carriers                        CFR tests, ``commit``, ``params``
commit with no carrier enabled              ``commit``, ``fsc_enable``
shadow write refused while COMMIT_PEND      every commit
write refused: <reason>                     ``regs``, ``commit``, ``coef``, ``adapt_host``
read refused: <reason>                      ``regs``, ``coef``, ``params``
coefficient bank loaded, host swap          ``coef``, ``bypass``, ``params``
bypass on and off in traffic                ``bypass``, ``limiter``, ``bypass_lim``, ``soak``
limiter clip                                ``limiter``
bypass toggled with the limiter clipping    ``bypass_lim``
unserved peak in pass 1 and in pass 2       ``cluster``, ``recommit``, ``thresh_edge``
generators exhausted                        ``cluster``
peaks served from pulse bank 0              ``recommit``
commit while the old pulse bank drains      ``recommit``
isolated peak at Tc-1, at Tc and at Tc+1    ``thresh_edge``
tie inside the window and one slot outside  ``thresh_edge``
input disabled in traffic                   ``underflow``, ``soak``
counter clear during increments             ``underflow``
counter clear meets an increment            ``cnt_collide``
byte strobes, counter cleared               ``regs``
irq raised and cleared                      ``regs``
irq raised: <bit>, irq cleared: <bit>       ``irq_sources``, every bit but ``SOLVE_FAIL`` and
                                            ``CNT_OVF``
clear meets a set: COMMIT_DONE at edge F-1  ``irq_sources``
clear meets a set: UNDERFLOW, LIM_CLIP      ``irq_sources``
SIGNAL_FLOOR and FSC_GUARD written at       ``fsc_sample_edge``
F'-1, at F' and at F'+1
FSC_THR and WEIGHT_STEP written and FSC_EN  ``fsc_sample_edge``
cleared at F'-1, at F' and inside the
evaluation
reset in a commit synthesis                 ``reset_synth``
reset in an update synthesis, an update     ``reset_synth``
wait
step at default drive, at low drive and     ``adapt_step``
on a near-singular Gram matrix
trial accepted                              ``adapt_loop``
consecutive rejections beyond REJECT_LIMIT  ``adapt_clip``
clipped evaluation capture                  ``adapt_clip``
repeated rollbacks                          ``adapt_rollback``
bypass with a trial active                  ``adapt_mode``
ADAPT_EN cleared in the Gram build          ``adapt_mode``
ADAPT_EN cleared with a trial active        ``adapt_mode``
host write and swap against bank states     ``adapt_host``
write accepted: <reason>                    ``adapt_host``
underflow in an evaluation capture          ``adapt_uflow``
carrier commit during a capture             ``adapt_freeze``
adc_valid gap in a reference capture        ``adapt_gap``
CFR changed while the hold was released     ``adapt_gap``, ``adapt_release``
adaptation on a non-default build           ``adapt_build``
capture rejected: CORR, GAIN                ``adapt_reject``
late gap and late clipping with the peak    ``adapt_gap_corr``
at the lag edge
results kept through a rejected reference   ``adapt_reject``
capture and a rejected evaluation capture
trial reason kept through an accepted       ``adapt_reject``
trial
capture setting written at F+400 and at     ``adapt_sample``
F+401
PLANT_DELAY written at F+400 and at F+401   ``adapt_cfg_edge``
PLANT_DELAY 0 and 1023 written at F+400     ``adapt_cfg_edge_ends``
and at F+401
ADAPT_EN cleared, first seen at <edge>,     ``adapt_drain_edge``, where ``<edge>`` is ``E-1``,
bypass entered, first seen at <edge>        ``E``, ``E+1`` or ``E+2`` and ``E`` takes the last
                                            raw sample of the capture
pair repeated after a power change          ``adapt_power``
step halvings at the cap                    ``adapt_halve``
reset in capture, alignment, Gram build,    ``reset_adapt``
solve, candidate write, evaluation pair
adaptation from scratch after a reset       ``reset_adapt``
bypass inside a Gram capture and inside     ``adapt_bypass``
an evaluation capture
CAP_DATA read back-to-back as the engine    ``adapt_capread``
turns idle, with memory wait states
capture with four interpolation passes,     ``adapt_passes``
delay step clamped downward
stream transfer, underflow, gap run         ``vl_axis_chk`` cover properties
APB read, write, errors, strobes, no idle   ``vl_apb_chk`` cover properties
unserved peak, start of the sixth           ``vl_pk_chk`` cover properties
generator, starts two cycles apart
start in the last tap of a pulse, all six   ``vl_cpg_chk`` cover properties
generators running
pair judged at low drive                    ``vl_seq_chk`` cover property
identity coefficients with no valid pulse,  ``passthrough``
bypass with all carriers disabled
weight seeded at a commit, weight kept at   CFR and fair-share tests
a commit
commit discards a pending update            ``fsc_retune``
CMD.COMMIT 1 to 4 edges after the decision  ``fsc_commit_edge``
and at and one edge before the apply edge
weight update decided, threshold raised,    fair-share tests
threshold lowered
silent carrier left out                     ``fsc_silent``
generators exhausted under threshold        ``fsc_cluster``
control
retune during a capture                     ``fsc_retune``
adaptation on fresh symbols                 ``adapt_fresh``
adaptation on a narrow off-centre carrier   ``adapt_narrow``
restore without a judgement: <case>         ``adapt_restore``
collision: <request> with <event>           ``adapt_collide``
reference capture rejected for a gap        ``adapt_release``
CFR change inside the released interval:    ``adapt_release``
raise, weight, commit
delay at its upper limit, delay at its      ``adapt_delay``
lower limit
step on a rank-deficient Gram matrix        ``adapt_solve``
reset in traffic, input burst without       ``soak``
gaps, commit while adapting, host set
after the engine stopped, adaptation
started, adaptation stopped, trial judged,
fair-share controller stopped
==========================================  ===================================================

The testbench also counts ``failed solve``, which only a failing top-level
run reaches, so ``dv/cover_points.txt`` does not list it.

The counter overflow at ``0x7FFFFFFF`` is not reached, and a shadow write
completes at exactly edge ``F-1`` only when a polled write lands there. The
adaptation tests do not reach a failed solve or requests of section 9 of the
specification that meet in one cycle. ``irq_sources`` therefore leaves
``SOLVE_FAIL`` and ``CNT_OVF`` out and checks that both stay clear. A counter
reaches its overflow only after 2^31 events, about 4.5 s of traffic, and a
solve of the equilibrated system fails only for pivots below ``lambda/4``,
which the floor of ``lambda`` prevents. Only ``COMMIT_DONE`` is set at a
specified edge, so the other collisions of a clear with a set are reached only
while their event repeats in every slot, where a later set would hide a lost
one. In ``adapt_gap`` a CFR change while the hold is released depends on the
controller's measurement and is only a cover point. ``adapt_release`` sets the
capture interval and budgets so that a change must fall in that interval, and
checks it.

6. Running
==========

``make test-sim`` runs the list ``dv/cases/tests.txt`` in the simulator and
``make test-verilator`` runs it in Verilator, with the coverage counting of
section 7. A test starts as soon as the Verilator build of its parameters is
done. Both call ``dv/run_tests.py``, which runs every test in its own folder,
checks its trace with the model, and ends with one line ``N passed, N
failed``. ``make test-top`` runs the list in both from one pool of ``JOBS``
jobs and ends with one such line for each, headed ``simulator:`` and
``verilator:``. Jobs start in falling order of the CPU seconds that
``dv/cases/costs.txt`` lists for each test and build, a build counting
together with its longest test, so that the longest chains start first. Every
run writes the CPU seconds it measured into ``costs.txt`` of its output
folder. The commands of the simulator come from ``tools/``.

``make test-unit`` runs each unit testbench twice, once with every flip-flop of
the unit under test starting from a random value and once in four states with
every flip-flop and variable starting at X, and its closing line counts the
tests of both runs. An unknown value on an output that a check reads fails
that check.

``make test`` first runs the self-tests of the reference model
(``make test-model``) and the register header check (``make test-header``),
then ``test-unit`` and ``test-top``. The header check
compares every address, field position, counter index, engine state, reason
code and reset field named in the Verilog register include with the macro of
the same name in ``sw/vl_regs.h``, and the reset word of each RW register
with a nonzero reset with the one the register unit loads. It also checks
that every C shift names the lowest bit of its mask, and it fails on a value
it cannot read.

The field masks and shifts of the header are compared with the register
unit itself. The sweep ``dv/unit/vl_reg_bits_tb.sv`` drives every input of
``vl_reg`` low and then high. In each phase it writes every word address with
all zeros, each single one, each single zero and all ones, and reads the word
after each write. A bit of a word counts when a read returns it or when its
write alone gives a command, status clear or counter clear pulse. A word is
mapped when one of its transfers completes without ``pslverr``. The sweep runs
in the default build and in a second build (7 carriers, order 9, memory depth
3, 2,048 samples), which sets the ``BUILD`` bits that the default leaves
clear.

The check names every mapped word from the addresses and windows of the
header and compares each header field with the RTL bits that lie between the
field and its neighbours in the header. It fails on a mask or shift that
differs, on overlapping fields, on a bit that no field names, on a mapped word
with no header register and on a header field macro that no register places.
Each failure is one line that names the register, the field and both values.
The exceptions are listed in the check with their reasons:

* ``ID``, the frequency words, the binary32 powers, ``CAP_DATA`` and the step
  window hold one value in the whole word and have no field macros.
* ``ADP_STAT`` bits 31:20 pass through from the sequencer, which drives them
  zero.
* ``BUILD`` is checked by decoding the read of each build with the header
  fields, so its bit 11, which no legal ``DPD_MEMORY`` sets, is not checked.

The check was run by hand on a scratch copy of the tree, with one header value
changed at a time. The results are listed below.

===============================  ==========================================================
Change                           Result
===============================  ==========================================================
``VL_WINDOW_MASK`` 0x001F0000    fails with 10 differences, among them ``CFR_CFG field
                                 VL_WINDOW_MASK: header mask 0x001f0000, RTL 0x000f0000``
                                 in both builds
``VL_CLIP_LIMIT_SHIFT`` 17       fails with 3 differences, among them ``CAP_CFG field
                                 VL_CLIP_LIMIT_MASK: header shift 17, RTL 16`` in both
                                 builds
``VL_BUILD_ORDER_MASK`` 0x70     fails in the second build, where the field reads 1 for
                                 ``DPD_ORDER`` 9
``VL_BUILD_MEMORY_MASK`` 0x700   passes (bit 11 is not checked)
===============================  ==========================================================

The access type of every register in the register map of the interface
specification (RW, RO, WO, W1C and WC) is compared with what the sweep shows
writes doing. For every word the sweep logs whether a write completed, which
read bits a write changed while the inputs were held, which status bits a
write cleared where it wrote a one and elsewhere, and which counters it
cleared. An RW field must change on every bit, an RO register must refuse
every write with ``pslverr`` and change no bit, a WO register must read zero,
a W1C bit must clear exactly where a one is written and a WC counter must
clear on every completed write. A status or counter clear from any other
register or an unmapped address fails. The access codes of the coefficient
and step windows are read from their sections of the register map. With one
access type changed at a time in a scratch copy of the specification
(``CTRL`` RW to RO, ``STATUS`` W1C to RW, ``CMD`` WO to RW, ``CFR_EFF`` RO
to WO, the counters WC to RW, the coefficient window RW to RO, the step
window RO to RW and five more), the check failed every time, and it reports
a window whose code is missing. A header field mask above bit 0 without its shift macro is
reported, not taken as a shift of 0.

The sweep drives the inputs of the register unit directly, so it shows what
the unit stores and returns, not what the other units drive into it, and
the reads of ``CAP_DATA`` and the step window return zero in it. No write
with partial strobes is tried, and writes refused by state (shadow registers
while a commit is pending, ``CMD``, coefficients) are seen but not judged.
The check does not compare the reset words given for ``CFR_EFF``,
``STATUS``, ``IRQ_EN`` and ``STATE``, and the register tables of the
specification are compared with the header only for their access types.
Macros that take arguments (``VL_ADDR_CNT``, ``VL_ADDR_CAR``,
``VL_ADDR_COEF``, ``VL_ADDR_STEP_RE`` and ``VL_ADDR_STEP_IM``), the range
macros ending in ``_MIN`` or ``_MAX`` and ``VL_LAMBDA_FLOOR`` are not
compared either.

CI runs ``make lint``, ``elab``, ``test``, ``coverage``, ``formal``,
``mutants`` and ``mutants-prove`` in that order, each to its end, and adds up
the summary lines of every step. A step that exits nonzero without a counted
failure counts as one failure, so a step that cannot run fails. ``make
targets``, ``synth``, ``gls``, ``xstart`` and ``pnr`` run outside CI.

``make lint`` runs Verilator ``-Wall`` and slang on every build that the
tests run, which are the distinct parameter sets of ``dv/cases/tests.txt``
with the default among them, and on both ends of each parameter range of the
interface specification, section 1.1. A warning from either tool fails its
build, and the step ends with one line ``lint: N passed, N failed`` that
counts builds.

The long target runs are listed in ``dv/cases/targets.txt`` in the same
format. They take millions of cycles each and are run by the same runner with
``--list dv/cases/targets.txt``.

A line of the test list holds a name, a seed and any of these options:
``+PLUSARG``, ``PARAMETER=value`` for a build parameter, and ``random_init``
for a random start state. The test method is the name unless ``+TEST=``
names another. Build parameters reach the testbench as ``TB_<PARAMETER>``
macros.

The bound checkers are connected by ``bind`` statements on ``vl_top``, which
match their ports by name:

.. code-block:: systemverilog

   bind vl_top vl_axis_chk u_axis_chk (.*);
   bind vl_top vl_apb_chk u_apb_chk (.*);

6.1 Gate-level runs
-------------------

``make gls`` and ``make xstart`` run the flat netlist that ``make synth``
writes, with the platform's RVT cell models and the behavioral RAM models of
``rtl/models``. Both fail when the netlist is missing. Cell delays, timing
checks and the layout are not simulated, so neither run says anything about
timing. Every flop starts unknown, with no random start state, and only the
default build is run, because the netlist has its parameters fixed.

``make gls`` runs ``cfr8``, ``regs`` and ``reset_mid`` of the test list with
the macro ``TB_GATE`` defined. ``cfr8`` is the shortest test that commits
carriers, runs both CFR passes on eight carriers and sends every sample
through the actuator. ``regs`` reads every reset value and register, and
``reset_mid`` resets the block in traffic and inside an APB transfer. Each
trace is checked by the model exactly as in an RTL run. The unit checkers of
``vl_bind.sv`` are left out, because their units and internal signals are
flattened away. ``vl_axis_chk`` and ``vl_apb_chk`` stay bound to the ports.
The CFR hold of the ``H`` records is read from ``top_cfr_hold``, a copy of
``seq_cfr_hold`` in ``vl_top`` that nothing in the design reads. Its ``keep``
attribute holds the net in the netlist under that name and in true polarity,
so the probe names no generated cell. The hold stays low throughout all
three tests. The run does not cover the adaptation loop, the fair-share
controller or the other tests of the list.

``make xstart`` runs the testbench ``dv/gate/vl_xstart_tb.sv``. Reset falls
before the first clock edge and is held for 16 cycles. After its release the
stream carries random samples from edge 8 to edge 1,500, and ``ID``,
``STATUS`` and an unmapped address are read four times, 300 cycles apart. The
checks are listed below.

==============================  ===========================================================
Check                           Rule
==============================  ===========================================================
known in reset                  ``s_axis_tready``, ``dac_valid``, ``pready``, ``pslverr``
                                and ``irq`` are 0 or 1 at every edge in reset
known after release             the same five outputs are 0 or 1 at each of the 2,048
                                edges after release
ready                           ``s_axis_tready`` is high from the fourth rising edge after
                                release, edge 0 of the interface specification, section 2.1
interrupt                       ``irq`` is low, because ``IRQ_EN`` keeps its reset value
reads                           ``ID`` reads 0x564C4450, ``STATUS`` reads a known value,
                                both without ``pslverr``, and the unmapped read returns
                                ``pslverr``
port checkers                   ``vl_axis_chk`` and ``vl_apb_chk``, bound to the ports
==============================  ===========================================================

The test passes only when the simulator exits without error and prints
``TEST xstart PASS``. It does not check ``prdata`` outside the reads, the DAC
samples or any internal state.

7. Coverage
===========

Verilator measures line and branch coverage of the RTL and counts the cover
properties of the bound checkers in the same run that tests the list, so
``make test-verilator`` and ``make test-top`` always build with
``--coverage-line`` and ``--coverage-user``. The configuration file
``dv/coverage.vlt`` turns line and branch counting off for every file under
``dv/``, so that only the RTL is instrumented. The cover properties of the
checkers are still counted. Every test writes ``coverage.dat`` into its own
folder beside its trace.

``make coverage`` runs ``dv/coverage_report.py`` on the folders of the last
Verilator run of ``make test-verilator`` or ``make test-top`` with the same
``BUILD``. It merges the coverage files with ``verilator_coverage`` into
``build/coverage/coverage.dat`` and
``build/coverage/coverage.info`` (lcov), prints the line and branch figures
of every RTL file and in total, lists the missed cover points and ends with
``N passed, N failed`` and ``coverage PASS`` or ``coverage FAIL``. CI runs it
after ``make test``. The option ``--uncovered`` lists every uncovered line
and branch. The figures of the last run are given with the measured results
("Villarrica-DPD", section 4), not in this plan.

7.1 Targets
-----------

The targets below are judged on the whole list. The figures of each RTL file
are printed but not held to the threshold on their own.

=============================  ==============================================
Figure                         Target
=============================  ==============================================
RTL lines                      90 % or more of the lines not excluded
RTL branches                   90 % or more of the branches not excluded
checker cover properties       every property hit
plan cover points              every name of ``dv/cover_points.txt`` counted
                               in at least one trace
=============================  ==============================================

A line is a source line of a statement block that Verilator counts, and it is
covered when any instance of its module in any build has run it. A branch is
one side of an ``if`` or of a conditional operator. The arms of a ``case``
count as lines. Continuous assignments carry no line point.

The report fails when a test of the list has left no ``coverage.dat`` or
trace, when a coverage file is older than the newest RTL file, when a line
of the merged file or a ``C cover`` record cannot be read, when
``verilator_coverage`` cannot run, and when an exclusion matches no point. A
test named in the known-failure list counts like any other, provided it has
left its coverage file.

7.2 Exclusions
--------------

Every point left out of the figures is named in
``dv/coverage_exclusions.txt``, by file, point kind and a pattern of its
source line, with the reason. Only the generated constant tables, the
constant functions evaluated at elaboration and the counter saturation behind
``STATUS.CNT_OVF`` (2^31 events) are excluded. A point that a test can reach
is never excluded, and it counts as uncovered until a test reaches it.

7.3 Not measured
----------------

Toggle, expression and state-machine coverage are not measured. The unit
testbenches of ``make test-unit``, the target runs of ``make targets`` and
the runs in the simulator count no coverage. A point reached only there, such
as the failed solve of the Newton engine, is not excluded and counts as
uncovered. The testbench and the checkers are not measured themselves.

8. Formal proofs
================

``make formal`` proves the ownership, allocation, commit, counter and progress
rules of the block with SymbiYosys. Each proof reads one or two units at small
sizes into a harness in ``dv/formal``, leaves every input of the harness free
except for the assumptions listed below, and states its property as immediate
assertions. The proofs are full proofs, by k-induction (``smtbmc`` with
yices) or by PDR (``abc pdr``). A proof that fails, ends undecided, reports an
error or runs past its wall-clock budget counts as a failure.

The list ``dv/formal/proofs.txt`` names each proof, its ``.sby`` file, its
task and its budget in seconds. ``scripts/formal.py`` runs the proofs in
parallel, ``JOBS`` at a time, prints one line per property with its result, proof kind
and run time, ends with ``N passed, N failed`` and exits nonzero on any
failure.

8.1 Harnesses
-------------

Every harness applies reset in its first cycle only. The harnesses are listed
below.

=======================  ===========================  ==================================  ====================================================
Harness                  Units                        Sizes                               Environment
=======================  ===========================  ==================================  ====================================================
``fv_act.sv``            ``vl_act``                   order 3, memory 1                   a coefficient write never names ``seq_coef_bank``
``fv_cfr.sv``            ``vl_pk``, ``vl_cpg``        one pass, six generators            qualification cut free, pulse writes only to a bank
                                                                                          not shown in ``cpg_bank_busy``
``fv_fsc.sv``            ``vl_fsc``                   two carriers                        measurement, evaluation and tap synthesis cut free,
                                                                                          ``seq_commit_apply`` only in a frame-start cycle
                                                                                          with ``seq_commit_pending``
``fv_reg_seq.sv``        ``vl_reg``, ``vl_seq``       two carriers, order 3, memory 1,    APB4 master, capture window answered 1 to 3 cycles
                                                      capture 1,024, ``FRAME_LOG2`` 10    after the request, commit synthesis done within
                                                                                          3,072 cycles of ``seq_synth_req``
``fv_seq_bank.sv``       ``vl_seq``                   order 3, capture 1,024,             one capture per ``seq_cap_start`` with ``cap_busy`` low
                                                      ``FRAME_LOG2`` 10                   in its end cycle, one Newton step per
                                                                                          ``seq_nwt_start``, candidate writes within the step
                                                                                          to ``seq_nwt_bank`` of the previous cycle, host
                                                                                          writes and swaps only where allowed
``fv_seq_cnt.sv``        ``vl_seq``                   counters of 4 bits (``COUNT_W``)    event inputs and clears free
=======================  ===========================  ==================================  ====================================================

An assumption on a neighbouring unit is that unit's own guarantee, and a bound
checker asserts it in every simulation (``vl_seq_chk``, ``vl_cpg_chk``,
``vl_fsc_chk``, ``vl_nwt_chk``, ``vl_cap_chk``, ``vl_reg_chk`` and
``vl_apb_chk``). ``fv_seq_cnt.sv`` checks the ten counters that its ports feed
directly (underflow, unserved peaks, limiter clips and capture rejects). The
other five share the same counter logic.

8.2 Properties
--------------

The proved properties are listed below. Each is also written as a concurrent
assertion in the bound checker named in the last column, so the simulator and
Verilator check it in every test.

=========================  ==========================================================  =============  ==================================
Property                   Statement                                                   Proof          Bound checker
=========================  ==========================================================  =============  ==================================
``act_one_bank``           the products of a slot take one whole bank, the one that    k-induction    ``vl_act_chk``, one bank per slot
                           ``seq_coef_bank`` named when the slot was at stage 18
``act_write_idle_bank``    no coefficient write lands in the bank in use               k-induction    ``vl_act_chk``
``cpg_pulse_one_bank``     a generator keeps its bank through a pulse, shows it busy,  k-induction    ``vl_cpg_chk`` ``a_bank_stable``,
                           and no pulse write reaches it                                              ``a_running_bank_busy``,
                                                                                                      ``a_write_read_bank``
``seq_engine_bank``        engine and host coefficient writes name neither the         k-induction    ``vl_seq_chk``
                           active nor the committed bank                                              ``a_no_write_to_live_banks``,
                                                                                                      ``a_no_host_write_to_live_banks``
``pk_served_once``         a qualified peak gives exactly one start or one unserved    k-induction    ``vl_pk_chk``
                           count, and neither comes without it
``pk_start_free``          a start reaches a generator that is idle or in the last     k-induction    ``vl_cpg_chk``
                           tap of its pulse                                                           ``a_start_while_running``
``seq_commit_apply``       a commit applies only in a frame-start cycle while          PDR            ``vl_seq_chk``
                           pending, the active registers take the shadow values                       ``a_apply_at_frame_start``,
                           at that edge only, and COMMIT_PEND clears with                             ``a_apply_ends_commit``,
                           COMMIT_DONE set                                                            ``vl_reg_chk`` ``a_active_on_apply``,
                                                                                                      ``a_active_held``
``fsc_commit_swap``        at the same edge the pulse bank swaps and the weights       k-induction    ``vl_fsc_chk`` ``a_commit_swap``,
                           and bank validity of the synthesis take effect. Bank                       ``a_bank_on_apply``,
                           and weights change at no other edge but an update swap                     ``a_weight_on_apply``
``reg_shadow_refused``     a shadow write whose first access cycle sees COMMIT_PEND    PDR            ``vl_reg_chk`` ``a_shadow_decision``,
                           ends with ``pslverr``, a shadow register changes only by                   ``a_shadow_frozen``,
                           a write accepted with COMMIT_PEND clear, and no commit                     ``a_commit_not_pending``
                           is issued while one is pending
``seq_cnt_clear``          a clear that meets an increment leaves the count at one     k-induction    ``vl_seq_chk``
                           and the overflow bit clear                                                 ``a_clear_keeps_increment``
``seq_cnt_increment``      an event adds exactly one below the maximum, and the        k-induction    ``vl_seq_chk`` ``a_increment``,
                           count and overflow bit hold without an event or a clear                    ``a_hold``
``seq_cnt_saturate``       an event at the maximum keeps the count, sets the sticky    k-induction    ``vl_seq_chk`` ``a_saturate``,
                           overflow bit and ``STATUS.CNT_OVF``, and only a clear                      ``a_overflow_sticky``,
                           drops the overflow bit                                                     ``a_overflow_status``
``reg_apb_complete``       every transfer completes after one wait state, a            PDR            ``vl_reg_chk``
                           ``CAP_DATA`` read after at most four                                       ``a_ready_in_second_cycle``,
                                                                                                      ``a_cap_read_completes``
``seq_commit_progress``    a frame start with the pulse ready applies the commit,      k-induction    ``vl_seq_chk``
                           and COMMIT_PEND is set for at most 3,072 + 2^FRAME_LOG2                    ``a_apply_when_ready``,
                           cycles, so the commit applies at the fifth frame start                     ``a_commit_bound``
                           after the command at the latest (the second at the
                           default ``FRAME_LOG2`` of 15)
=========================  ==========================================================  =============  ==================================

The proofs of ``pk_start_free``, ``seq_engine_bank`` and
``seq_commit_progress`` carry supporting invariants, proved with the property.
For ``pk_start_free`` they tie the allocation count of each generator in
``vl_pk`` to the start delay line and the tap position in ``vl_cpg``. For
``seq_engine_bank`` they tie the candidate bank to the engine state and the
trial. For ``seq_commit_progress`` they tie the age of the pending commit to the
synthesis age and to the frame counter.

Every proof was also run once on a copy of an earlier tree with a one-line
fault in the unit it covers (14 faults, one per proof). None passed: eight
ended with a counterexample and six undecided, which ``make formal`` counts as
failures. These fault runs were not repeated on the release RTL.

8.3 Results
-----------

The results of ``make formal JOBS=2`` on the release RTL, on a shared
eight-core machine, are listed below.

=======================  ======  ====================  ========
Property                 Result  Proof                 Time (s)
=======================  ======  ====================  ========
``act_one_bank``         PASS    k-induction depth 20       2.4
``act_write_idle_bank``  PASS    k-induction depth 20       1.8
``cpg_pulse_one_bank``   PASS    k-induction depth 4        2.2
``seq_engine_bank``      PASS    k-induction depth 4        2.1
``pk_served_once``       PASS    k-induction depth 4        2.1
``pk_start_free``        PASS    k-induction depth 4        2.6
``seq_commit_apply``     PASS    PDR                       17.5
``fsc_commit_swap``      PASS    k-induction depth 3        3.5
``reg_shadow_refused``   PASS    PDR                       25.7
``seq_cnt_clear``        PASS    k-induction depth 4        1.3
``seq_cnt_increment``    PASS    k-induction depth 4        1.3
``seq_cnt_saturate``     PASS    k-induction depth 4        2.2
``reg_apb_complete``     PASS    PDR                       12.4
``seq_commit_progress``  PASS    k-induction depth 3        3.3
=======================  ======  ====================  ========

All 14 proofs passed in 41 s of wall-clock time. A k-induction depth is the
induction length that sby reports. The budget of each proof in
``dv/formal/proofs.txt`` is 120 to 240 s. The harness of ``fsc_commit_swap``
reads the release ``vl_fsc_synth``, but its taps are cut free, so the proof
says nothing about the registered carrier set (section 3.1).

8.4 Limits
----------

The proofs leave out the following:

* Reset in mid-operation. Reset is asserted in the first cycle only, and the
  reset tests of section 4 cover the rest.
* The sample datapaths. The qualification of ``vl_pk`` (CORDIC magnitude,
  window and threshold) is a free input of ``fv_cfr.sv``, and the measurement,
  evaluation and tap synthesis of ``vl_fsc`` are free in ``fv_fsc.sv``. No
  proof checks an arithmetic result.
* ``vl_nwt``, ``vl_cap`` and the fair-share synthesis time appear only as
  assumptions, which their bound checkers assert in simulation.
* The default build. The proofs run at the sizes of section 8.1 only. The
  frame length is proved at 2^10 only, which gives the most frame starts
  inside the synthesis bound, and ``a_commit_bound`` checks the bound at every
  frame length in simulation.
* The 31-bit counters. The counter logic is proved at ``COUNT_W`` 4, and the
  overflow of the full width is not reached in simulation (section 5).

9. Layout and equivalence
=========================

The full-size design of the current RTL holds about 800,000 cells after
``make synth`` ("Villarrica-DPD", section 4). A design past 40,000 cells is
laid out unit by unit or at reduced sizes, so ``make pnr`` lays it out unit
by unit. Every unit is synthesized at the slow corner on its own, placed and
routed by the stock OpenROAD flow on ASAP7 with the macros of the platform,
and its routed netlist is proved equal to its RTL by the equivalence
checker. ``make pnr`` runs outside CI. The commands of the synthesis, layout
and equivalence tools come from ``tools/``.

9.1 Units and sizes
-------------------

Each unit is laid out once, at the parameters of the default build
(``NUM_CARRIERS`` 8, ``DPD_ORDER`` 7, ``DPD_MEMORY`` 4, ``CAP_DEPTH``
4,096). No unit needs a reduced size, because the largest one, ``vl_nwt``,
routes in one run on two cores. The two passes of the CFR use the same
``vl_pk`` and ``vl_cpg`` with the same parameters, so one layout of each
stands for both. The units are listed below with the widest datapath that
each layout holds.

==========  ==========  ================================================
Unit        Size        Widest datapath laid out
==========  ==========  ================================================
``vl_reg``  default     APB read multiplexer over every register and
                        window
``vl_seq``  default     binary32 multiply of the evaluation pair
``vl_pk``   default     magnitude and rotation CORDICs
``vl_cpg``  default     six 16x16 complex pulse products and the
                        subtraction sum
``vl_act``  default     28 complex MACs and the limiter
``vl_cap``  default     correlator of 32 lags per pass and the gain fit
                        products
``vl_fsc``  default     eight-carrier downmix and CIC, binary32
                        evaluation, weight divider and pulse synthesis
``vl_nwt``  default     16 complex Gram MACs and the binary32 solve
==========  ==========  ================================================

A reduced size is given in the Makefile as ``PNR_PARAMS_UNIT-SIZE`` with
``NAME=VALUE`` words, and ``make pnr PNR_RUNS=vl_reg-default`` runs a chosen
subset. The RAM wrappers map memories over 4,096 bits to ``fakeram7_256x32``
and ``fakeregfile_128x64``, which are placed as macros with a 2 um halo. The
platform gives them one typical-corner model, which stands in at both
corners.

9.2 Constraints and pass criteria
---------------------------------

The unit SDC (``syn/vl_unit.sdc``) keeps the clock and port budgets of the
chip SDC. Every port of a unit meets either a register or the logic of a
neighbour, so each takes the budget of a chip port. The constraints are
listed below.

==========================  ==============================================
Constraint                  Value
==========================  ==============================================
clock ``clk``               2,083 ps (480 MHz), 50 ps uncertainty
input delay                 600 ps maximum, 50 ps minimum, every input
                            including ``rst_n``
output delay                600 ps maximum, 50 ps minimum, every output
==========================  ==============================================

The ``rst_n`` of a unit is the output of the reset synchronizer of the top
level, which releases it on ``clk``, so the recovery and removal checks of
every reset flop are timed from its input delays. Only the chip pin
``rst_n`` is a false path, in the chip SDC.

Setup, hold, recovery and removal are timed at the WC corner (slow
libraries) and at the BC corner (fast libraries) with extracted wires. The
floorplan and global placement time data pins only, because the reset nets
leave synthesis unbuffered and get their buffer trees in global placement.
Recovery and removal are timed and repaired in every stage from the repair
after global placement to the final report. After the clock tree, hold is
repaired with a 15 ps margin and no cap on the number of buffers, since the
50 ps uncertainty makes nearly every short path miss hold at the fast
corner.

A unit passes when every item below holds. ``scripts/pnr_report.py`` reads
the layout reports and fails on a missing report or section, a line it does
not parse, or any item that does not hold.

==========================  ==============================================
Item                        Pass
==========================  ==============================================
routing                     every net with two or more pins has wires
router DRC                  no violation in the router's final report
setup slack, WC and BC      0 ps or more
hold slack, WC and BC       0 ps or more
recovery slack, WC and BC   0 ps or more, with a timed path
removal slack, WC and BC    0 ps or more, with a timed path
equivalence                 the checker exits 0 on the routed netlist
==========================  ==============================================

The report prints, for each unit, the cells (without fill and tap cells),
the area, the worst setup, hold, recovery and removal slack at each corner,
the unrouted nets, the DRC count, the equivalence result and the run time.

9.3 What is left out
--------------------

The top level itself (``vl_top``: the reset synchronizer, the glue between
units and the wires between them) is not laid out. Paths that cross units
are covered only as far as the port budgets of each side bound them. The
GDS is merged by the flow but not checked by a separate DRC or LVS deck,
since the platform has none beyond the router's rules. The gate-level test
of the synthesized netlist and the start-from-X check are separate targets
(``make gls`` and ``make xstart``), which a release runs after ``make pnr``.

9.4 Runs
--------

The cells, area, slacks and equivalence result of each unit are given with
the measured results ("Villarrica-DPD", section 4). One ``make pnr`` call on
a clean clone of the current RTL (``PNR_PARALLEL=4``, ``JOBS=2``) laid out
all eight units in 7 minutes, partly beside ``make gls``. Every unit met
setup, hold, recovery and removal at both corners, routed with no DRC
violation and was proved equal to its RTL. A layout of ``vl_fsc`` with the
reset timed had missed WC setup by 17.1 ps on the path from
``seq_commit_pending`` into the threshold of the loaded CFR context, which
the RTL now cuts by saturating both threshold sums before the update select
(design review, R6-8).

10. Mutants
===========

The mutants are deliberate test bugs. Each row of ``dv/mutants.tsv`` is a
one-line fault in the RTL, kept as the old and the new text of that line, with
the test that must catch it. ``make mutants`` applies each row to its own copy
of the tree under ``build/mutants`` and runs the row's test there, ``JOBS``
rows at a time. No mutant is ever applied to the product RTL, and no switch in
the design selects one. A row whose test is ``unit:TOP`` runs the unit
testbench ``TOP`` through ``make test-unit``.

The rows were drawn by ``scripts/mutants.py draw`` with ``shuf`` over the
lines of every unit, with one fault a line from a fixed list of operators.
Each draw takes half of a file's rows from lines that the script classes as
control logic and half from datapath lines, the odd row going to control,
which left 23 control and 14 datapath rows. A last draw with ``--kind data``
took nine datapath rows (M40 to M48) from the units short of them, so the
draws gave 23 rows of each kind. M49 comes from no draw. It lengthens the
limiter enable and level line of the actuator by 36 stages, so the limiter
switches 36 slots after the bypass of the same write. With it applied,
every other test of the list passed in the simulator and ``bypass_lim``
fails. Rows are only appended, and
a row leaves the table only when it does not build or its line is gone, which
is why M10 and M30 are missing. When edits above a line move it, the run
follows the old text as long as it is unique in the file. The rows are listed
below, and ``dv/mutants.tsv`` gives the line of each.

====  ======================  ========  ====================  =========================  ===========
Row   File                    Kind      Fault                 Test                       Run
====  ======================  ========  ====================  =========================  ===========
M01   ``vl_pk.v``             control   ``&`` to ``|``        ``recommit``               yes
M02   ``vl_pk.v``             control   ``-`` to ``+``        ``cluster``                yes
M03   ``vl_pk.v``             data      ``>`` to ``>=``       ``thresh_edge``            yes
M04   ``vl_pk.v``             data      ``&`` to ``|``        ``cluster``                yes
M05   ``vl_cpg.v``            control   ``1'b1`` to ``1'b0``  ``cfr8``                   yes
M06   ``vl_cpg.v``            control   ``&&`` to ``||``      ``recommit``               yes
M07   ``vl_cpg.v``            data      ``-`` to ``+``        ``cfr8``                   yes
M08   ``vl_cpg.v``            data      ``-`` to ``+``        ``cfr8``                   yes
M09   ``vl_fsc.v``            control   ``+`` to ``-``        ``commit``                 waived
M11   ``vl_fsc_synth.v``      control   ``==`` to ``!=``      ``cfr8``                   yes
M12   ``vl_fsc_synth.v``      data      ``&&`` to ``||``      ``cfr8``                   yes
M13   ``vl_act.v``            control   ``1'b0`` to ``1'b1``  ``coef``                   yes
M14   ``vl_act.v``            control   ``+`` to ``-``        ``coef``                   waived
M15   ``vl_act.v``            data      ``<`` to ``<=``       ``coef``                   yes
M16   ``vl_act_lim.v``        control   ``&&`` to ``||``      ``limiter``                yes
M17   ``vl_reg.v``            control   ``==`` to ``!=``      ``cfr8``                   yes
M18   ``vl_reg.v``            control   ``&`` to ``|``        ``regs``                   yes
M19   ``vl_reg.v``            data      ``<`` to ``<=``       ``regs``                   equivalent
M20   ``vl_seq.v``            control   ``&`` to ``|``        ``underflow``              yes
M21   ``vl_seq.v``            control   ``&`` to ``|``        ``coef``                   yes
M22   ``vl_seq.v``            data      ``|`` to ``&``        ``cluster``                yes
M23   ``vl_cap_rec.v``        control   ``+`` to ``-``        ``adapt_loop``             yes
M24   ``vl_cap.v``            data      ``1'b1`` to ``1'b0``  ``adapt_loop``             yes
M25   ``vl_cap_corr.v``       control   ``==`` to ``!=``      ``adapt_ord3``             yes
M26   ``vl_cap_farrow.v``     control   ``1'b0`` to ``1'b1``  ``adapt_loop``             yes
M27   ``vl_nwt_gram.v``       control   ``==`` to ``!=``      ``adapt_step``             yes
M28   ``vl_nwt_gram.v``       data      ``+`` to ``-``        ``adapt_step``             yes
M29   ``vl_nwt_solve_seq.v``  control   ``==`` to ``!=``      ``adapt_step``             yes
M31   ``vl_nwt.v``            control   ``1'b1`` to ``1'b0``  ``unit:vl_nwt_tb``         yes
M32   ``vl_fsc_meas.v``       control   ``==`` to ``!=``      ``unit:vl_fsc_meas_tb``    yes
M33   ``vl_fsc_meas.v``       data      ``==`` to ``!=``      ``unit:vl_fsc_meas_tb``    yes
M34   ``vl_fsc_ctl.v``        control   ``==`` to ``!=``      ``unit:vl_fsc_ctl_tb``     yes
M35   ``vl_fsc_ctl_issue.v``  data      ``1'b0`` to ``1'b1``  ``unit:vl_fsc_ctl_tb``     yes
M36   ``vl_fsc_weight.v``     control   ``!`` removed         ``fsc_car2``               yes
M37   ``vl_fsc_weight.v``     data      ``-`` to ``+``        ``fsc_enable``             yes
M38   ``vl_fsc.v``            control   ``==`` to ``!=``      ``fsc_update_once``        yes
M39   ``vl_fsc_frame.v``      data      ``1'b1`` to ``1'b0``  ``fsc_update_once``        yes
M40   ``vl_fsc.v``            data      ``1'b1`` to ``1'b0``  ``fsc_update_once``        yes
M41   ``vl_act.v``            data      ``<`` to ``<=``       ``adapt_step``             equivalent
M42   ``vl_act_lim.v``        data      ``+`` to ``-``        ``limiter``                yes
M43   ``vl_reg.v``            data      ``&`` to ``|``        ``regs``                   yes
M44   ``vl_seq.v``            data      ``+`` to ``-``        ``cnt_collide``            yes
M45   ``vl_cap_corr.v``       data      ``+`` to ``-``        ``adapt_step``             yes
M46   ``vl_cap_farrow.v``     data      ``1'b0`` to ``1'b1``  ``unit:vl_cap_farrow_tb``  yes
M47   ``vl_nwt_solve_seq.v``  data      ``+`` to ``-``        ``adapt_step``             yes
M48   ``vl_nwt.v``            data      ``-`` to ``+``        ``adapt_halve``            yes
M49   ``vl_act.v``            control   ``-`` to ``+``        ``bypass_lim``             yes
====  ======================  ========  ====================  =========================  ===========

A row is killed when its test fails, the cycle watchdog of the testbench
included. A build error, a wall-clock time-out, or an old text that is no
longer one line of the file is never a kill, and ``make mutants`` then fails.
Rows marked waived or equivalent in ``dv/mutants_disposition.tsv`` are not
run, and the file gives the reason for each. M09 and M14 are waived, because
no port can show the change (a drain delay of 511 instead of 512 cycles, and
a basis refill count after reset that invalid slots flush anyway). M19 only
adds a byte lane outside the 32-bit strobe mask, and M41 adds a pass of the
engine read loop that tests a hit bit one past the end of the vector, which
is never set. ``make mutants-prove`` proves both equivalent to their
original units with eqy, reading the other RTL files as black boxes.

M46 sets the real part of the derivative regressor of the last capture
sample to -1 instead of 0. It moves the fit sums of the interpolation pass by
one sample's worth, which changes the delay step by far less than the
tolerance the specification allows, so no top-level test shows it. The unit
testbench ``vl_cap_farrow_tb`` checks every aligned sample and every fit sum
of the pass exactly against a reference computed in the testbench from the
specification, and kills it.

Of the 47 rows, 43 are run and 4 are not. The count of killed rows from the
``make mutants`` run of CI on the release commit is given with the measured
results ("Villarrica-DPD", section 4).

==================================
Villarrica-DPD top-level test plan
==================================

1. Testbench
============

The top-level testbench (module ``tb``) drives ``vl_top`` through its ports
alone. It is written in SystemVerilog with classes and virtual interfaces, and
the same sources run in the team's simulator and in Verilator 5.052 with
``--timing``. The clock runs at 480 MHz (2.083 ns). The feedback port is tied
off with ``adc_valid`` low, because no test in this plan runs adaptation.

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
``vl_axis_source``       AXI4-Stream source with random gaps, a pause that holds
                         ``s_axis_tvalid`` low, and a peak-cluster mode
``vl_apb_master``        APB4 requester with 0 to 3 random idle cycles between
                         transfers, byte strobes, random ``pprot``, abort on reset
``vl_dac_monitor``       slot history and the DAC port self-checks of section 3
``vl_env``               recorder, trace writer, reset control, register access and
                         the testbench copy of the registers the tests drive
``vl_tests``             the tests of section 4
``vl_axis_chk``          bound checker for the stream input and the DAC port
``vl_apb_chk``           bound checker for the APB4 port
=======================  ===============================================================

The peak-cluster mode replaces stream samples with bursts of isolated peaks.
By default a burst has 9 peaks of magnitude 0.75 at random phases, 7 samples
apart, every 1,500 samples. The spacing exceeds the default search window, so
every peak qualifies, and a burst is shorter than a pulse, so that 3 peaks of
every burst find no free generator in pass 1.

The recorder samples every port at every rising edge. Edge 0 of a reset
segment is the first edge after reset at which ``s_axis_tready`` is high. Each
of the following edges gives one ``I`` and one ``D`` record, and an APB
transfer that completes at the edge gives one ``A`` record.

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
``C text``                               comment, check result or cover count, ignored by
                                         the model
=======================================  ===================================================

``P slots`` is the least number of ``D`` records the test writes, summed over
its segments. The model check refuses a trace with fewer. Slot ``s`` is
expected in the ``D`` record of edge ``s + 482``, because the port presents it
in the cycle that starts at edge ``s + 481``.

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

The fair-share controller is configured with ``WEIGHT_STEP`` and ``THR_STEP``
at zero in every CFR test, so that the weights and the threshold stay as
committed.

Every test ends with one line ``TEST <name> PASS`` or
``TEST <name> FAIL <reason>``. A cycle watchdog (three cycles per planned slot
plus 40,000, or ``+MAX_CYCLES``) ends a hung test with a failure. A test also
fails when a bound checker assertion fires, when the simulator exits with an
error, or when the model check does not accept the trace.

4. Tests
========

Each test is a method of ``vl_tests`` chosen by ``+TEST=name`` and runs on a
fixed seed. The tests are listed below.

===============  =========================================================================
Test             Stimulus and checks
===============  =========================================================================
``passthrough``  Two carriers at rms 0.14 with full-scale corner samples and gaps. DPD
                 bypass on, then off with the identity set, then CFR enabled with no
                 valid pulse. Every output is checked bit-exactly.
``regs``         Reset values of every register, coefficient and counter. Byte offsets
                 in ``paddr[1:0]``, read-only writes, random RW values with strobes,
                 clamps of ``FRAME_LOG2`` and ``WINDOW``, ``CTRL`` fields, shadow
                 registers, ``CAP_ADDR``, ``pslverr`` on unmapped addresses, counter
                 clear, STATUS write-one-to-clear, ``irq``, a refused COMMIT and SWAP
                 pair, a COMMIT without its strobe, and a STATUS clear that meets an
                 underflow in the same cycle.
``underflow``    Random gaps with an exact ``UNDERFLOW`` count, a clear, ``CTRL.ENABLE``
                 low (invalid slots that are not counted), a 300-slot underflow run,
                 and STATUS and counter clears that meet an underflow in every cycle.
``commit``       Two carriers committed with ``COMMIT_PEND`` probed and shadow writes and
                 ``CMD.COMMIT`` refused while pending. Active registers, weights,
                 ``CFR_EFF`` and ``STATE`` after the frame start. One carrier retuned,
                 then every carrier disabled (pass-through checked from ``F + 128``).
``coef``         Coefficient writes refused to the active bank, with ``ADAPT_EN`` set and
                 to unmapped entries. ``CMD.SWAP`` refused while the idle bank is not
                 host-loaded or ``ADAPT_EN`` is set. Three random sets loaded with mixed
                 strobes, read back and swapped in, then a swap back to the older set.
``bypass``       A random coefficient set in traffic with gaps, ``DPD_BYPASS`` toggled six
                 times. Bypassed ranges are checked bit-exactly and latency everywhere.
``limiter``      Four carriers at rms 0.15 with ``LIMIT`` at 0.3. The magnitude bound is
                 checked, ``LIM_CLIP`` must stay constant in DPD bypass, and
                 ``STATUS.LIM_CLIP`` is set.
``cfr1``         One QPSK carrier at 9.6 Msym/s and rms 0.2, threshold 0.26, frames of
                 1,024 slots. The output must have fewer samples above the threshold
                 than the input.
``cfr8``         Eight carriers, QPSK and 16-QAM at 4.8 and 9.6 Msym/s, rms 0.1,
                 threshold 0.224, budgets 3% to 8%. Shadow writes are refused while
                 pending. Fewer samples above the threshold at the output.
``cluster``      One carrier at rms 0.05 with peak clusters against a threshold of 0.3.
                 ``UNSERVED1`` must be 3 per burst after the commit (plus at most one
                 burst that straddles it), ``STATUS.UNSERVED`` set, counter clear.
``reset_mid``    Reset while a commit is pending, then a read of ``ID`` in the first
                 cycle after reset and all reset values. Reset with CFR active in the
                 middle of an APB transfer, then a ``CTRL`` write in the first cycle.
                 A one-cycle reset in traffic.
``random_init``  Every flip-flop of ``vl_top`` starts from a random value, then reset,
                 reset values, pass-through with gaps, a commit and a coefficient set.
``params``       Run on five builds: ``NUM_CARRIERS`` 1, ``DPD_ORDER`` 3 and 9,
                 ``DPD_MEMORY`` 1 and 6. ``BUILD``, both coefficient banks, unmapped
                 carrier and coefficient addresses, one CFR commit and one random set.
===============  =========================================================================

The model check verifies every DAC sample, every read value and every
``pslverr`` of every test bit-exactly against the interface specification.

5. Cover points
===============

The testbench counts the cover points below and writes each count that was
reached into the trace as ``C cover name count``. The bound checkers add
cover properties on the ports, which Verilator counts with
``--coverage-user``.

==========================================  ===================================================
Cover point                                 Reached by
==========================================  ===================================================
access in the first cycle after reset       ``reset_mid``
reset while a commit is pending             ``reset_mid``
reset inside an APB transfer                ``reset_mid``
one-cycle reset in traffic                  ``reset_mid``
reset values read                           ``regs``, ``reset_mid``, ``random_init``
commit with carriers                        CFR tests, ``commit``, ``params``
commit with no carrier enabled              ``commit``
shadow write refused while COMMIT_PEND      every commit
write refused: <reason>                     ``regs``, ``commit``, ``coef``
read refused: <reason>                      ``regs``, ``coef``, ``params``
coefficient bank loaded, host swap          ``coef``, ``bypass``, ``params``
bypass on and off in traffic                ``bypass``, ``limiter``
limiter clip                                ``limiter``
unserved peak in pass 1 and in pass 2       ``cluster``
generators exhausted                        ``cluster``
input disabled in traffic                   ``underflow``
counter clear during increments             ``underflow``
byte strobes, counter cleared               ``regs``
irq raised and cleared                      ``regs``
stream transfer, underflow, gap run          ``vl_axis_chk`` cover properties
APB read, write, errors, strobes, no idle    ``vl_apb_chk`` cover properties
==========================================  ===================================================

The counter overflow at ``0x7FFFFFFF`` is not reached, and a shadow write
completes at exactly edge ``F-1`` only when a polled write lands there.
Adaptation, the capture window and ``CAP_DATA`` reads are outside this plan.

6. Running
==========

``make test-sim`` runs the list ``dv/cases/tests.txt`` in the simulator and
``make test-verilator`` runs it in Verilator. Both call ``dv/run_tests.py``,
which runs every test in its own folder, checks its trace with the model, and
ends with one line ``N passed, N failed``. The commands of the simulator come
from ``tools/``.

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

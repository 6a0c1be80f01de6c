===============================
Villarrica-DPD design review
===============================

1. Findings
===========

The architecture was reviewed before design work by reading concrete cases
through it: operations that meet on the same state, full resources, errors
and resets in mid-operation, and recomputed budgets. Each finding below gives
the failing case, its severity, the fix or the reason for none, and the test
or run that covers it. A finding whose part of the block is not built yet, or
whose test is missing, also appears in the known-issues list of the README.

The findings of the first review are listed below.

======  ============================================  =========  ==============================================  ==========================================
ID      Failing case                                  Severity   Fix                                             Test or run
======  ============================================  =========  ==============================================  ==========================================
DR-01   A Gram matrix of order-7 terms over four      high       Equilibrate to a unit diagonal and floor        ``adapt_step`` at default drive,
        taps has a condition number near 1e6 to 1e8,             lambda at 2^-9 (interface specification,        ``adapt_step_low`` at low drive and
        so a 24-bit solve misses -50 dB                          section 7.4). The refinement step was removed   ``adapt_step_sing`` on a near-singular
                                                                 because it gained nothing (T3-3)                Gram matrix, figures in the README
DR-02   The coarse lag window starts at the ``u``     high       Start the feedback capture at the actuator      every ``adapt_`` test: raw feedback
        capture while the actuator alone takes over              latency plus a programmable plant delay and     compared with the ADC port, ``ADP_DELAY``
        45 cycles, so every capture is rejected                  search 64 lags around it (section 7.1)          within 0.15 sample of the plant latency
                                                                                                                 (130.4 samples by default)
DR-03   A trial that makes the ADC clip is never      high       A rejected capture during a trial is a failed   ``adapt_clip`` (clipped captures of the
        evaluated and stays in service                           evaluation, rolled back with both reasons.      committed set beyond the limit, then a
                                                                 Rejections beyond ``REJECT_LIMIT`` set          clipped evaluation capture)
                                                                 ``REJ_LIMIT`` and can raise the interrupt
                                                                 (sections 7.5 and 10)
DR-04   Adaptation in DPD bypass accepts every trial  high       Bypass is a mode change that abandons the       ``adapt_mode``, ``bypass``
        and grows the set without bound                          iteration, and a capture holding a bypassed
                                                                 sample is rejected (section 7.6)
DR-05   APB writes reach the committed bank while a   high       The sequencer alone owns the bank select and    ``coef``, ``adapt_host`` (every bank state
        trial is active, so a rollback restores a                tags. Host writes reach only a bank holding     while the engine runs), ``adapt_collide``
        mixed set                                                neither set, and a host set goes live by an     (requests landed on every engine event)
                                                                 explicit swap (sections 6.4 and 9)
DR-06   A newly enabled carrier has weight zero, and  high       Seed a newly enabled carrier from its budget,   ``fsc_enable``, ``fsc_enable_car1``
        with no carrier enabled the weights have no              keep the others, and floor every stepped        (carriers enabled one by one from reset),
        reciprocal                                               value at 512. With no carrier enabled mark      ``commit``, ``recommit``
                                                                 the bank invalid and still swap (sections
                                                                 5.1 and 5.5)
DR-07   Captures six frames apart straddle a          high       Judge each candidate by an evaluation pair      ``adapt_gap`` (the fair-share controller
        threshold step, so a worse trial is                      with the CFR state held, compared as            raises the threshold during adaptation and
        committed                                                normalized errors (section 7.5)                 the pair holds it)
DR-08   Registers and pulse apply one frame apart,    medium     Two-phase commit: synthesize from the shadow    ``fsc_retune`` (a retune mid-capture and
        so a retuned carrier's noise lands at its                values, then apply registers and swap in one    mid-frame, out-of-band noise before and
        old frequency for a frame                                frame-start cycle, and skip the straddling      after), ``commit`` (refused shadow
                                                                 frame. Shadow writes are refused while the      writes), ``recommit``, ``make formal``
                                                                 commit is pending (sections 5.3 and 5.6)        (``reg_shadow_refused``)
DR-09   Underflow inside a capture lowers the error   medium     Reject a capture that holds an underflow, and   ``adapt_uflow``, ``underflow``
        power, so a worse trial is accepted                      compare ``E*P`` products (sections 7.1 and
                                                                 7.5)
DR-10   CIC droop biases the share estimate by about  medium     Per-class correction constants from the table   ``fsc_share``, ``fsc_papr`` (SHARE against
        1.3 dB                                                   generator (section 5.4)                         a matched-filter EVM, two carrier widths)
DR-11   An enabled carrier with no signal drives the  medium     Leave carriers below a signal floor out of      ``fsc_silent``
        threshold up every frame                                 share control, with a status bit (section
                                                                 5.5)
DR-12   A frame measured under the old bank drives a  low        Update only from frames measured entirely       ``fsc_update_once``, ``fsc_share``
        second weight step                                       under the latest bank, after a settle
                                                                 (section 5.6)
DR-13   A counter clear in the same cycle as an       low        The increment survives the clear, and a sticky  ``cnt_collide`` (a clear inside a run of
        increment loses a count                                  overflow bit records saturation (section 8.2)   underflow increments), ``make formal``
                                                                                                                 (``seq_cnt_clear``, ``seq_cnt_saturate``
                                                                                                                 at a counter width of 4)
DR-14   Target measurements need millions of cycles,  low        ``make test`` runs shortened tests, and a       ``make targets`` (``adapt_target``,
        too long for CI                                          separate target runs the full measurements      ``iter_cycles``, ``adapt_fresh_full``,
                                                                                                                 ``fsc_papr_long`` and six more).
                                                                                                                 ``fsc_papr_long`` to ``fsc_papr_long3``
                                                                                                                 fail and are known failures (R4-9)
======  ============================================  =========  ==============================================  ==========================================

2. Second review
================

A second reading of the plan against the requirements found the cases below.
Each rule that settles a case is in the interface specification, section 6.4
or section 7.

======  ============================================  =========  ==============================================  ==========================================
ID      Failing case                                  Severity   Fix                                             Test or run
======  ============================================  =========  ==============================================  ==========================================
R2-1    A rejected reference capture holds the CFR    high       Release the hold on every rejected reference    ``adapt_gap`` (rejection, retry, hold
        state for good, so fair-share control stops              capture and take it again when the next one     through the pair), ``adapt_release_raise``,
        while the feedback is lost                               starts                                          ``adapt_release_weight`` and
                                                                                                                 ``adapt_release_commit`` (a threshold
                                                                                                                 raise, a weight update and a carrier
                                                                                                                 commit applied between the rejected
                                                                                                                 capture and its retry, and the next pair
                                                                                                                 judged by the rule)
R2-2    A host swap during the engine's candidate     high       A swap is accepted only with ADAPT_EN clear,    ``coef``, ``adapt_host``
        write installs a half-written bank, and a                the engine idle and the idle bank loaded by
        swap after a rollback installs the rejected              the host since the engine last wrote it
        candidate
R2-3    With one narrow carrier the correlation peak  medium     Fit the feedback to ``u``, its first            ``adapt_step_offc`` (off-centre carrier,
        is biased by half a sample, so the rollback              difference and ``|u|^2 u`` jointly by least     ``ADP_DELAY`` within 0.15 sample),
        decision is random                                       squares and repeat the interpolation with the   ``adapt_narrow``, ``adapt_delay`` (plant
                                                                 clamped step, up to four passes (section 7.2)   delay beyond either end of the lag range,
                                                                                                                 ``ADP_DELAY`` saturated at both limits)
R2-4    Input power falls between the two captures    high       Compare the input powers of the pair first and  ``adapt_power`` (a 3 dB step between the
        of a pair, so a worse set measures better                repeat the pair past a drive change of 1/8;     captures of a pair). The quarter-margin
                                                                 the rule inside that bound is T3-1              bound of the first fix is replaced by T3-1
R2-5    At low drive the high-order Gram diagonal     medium     A diagonal entry below 2^-20 of the largest     ``adapt_step`` at low drive (-84.8 dB)
        entries are zero, so equilibration divides               sets that entry of ``D`` to zero and keeps the
        by zero                                                  coefficient
R2-6    Feedback recording starts at the programmed   medium     Record from 40 samples before the offset for    every ``adapt_`` test (raw feedback
        offset, so a lag below it pairs ``u`` with               ``CAP_DEPTH + 88`` samples                      compared with the ADC port)
        unrecorded feedback
======  ============================================  =========  ==============================================  ==========================================

3. Third review
===============

A reading of the landed RTL and testbench against the requirements found the
cases below. Each needed a change to the design and a test or run that fails
on the old design.

======  ============================================  =========  ==============================================  ==========================================
ID      Failing case                                  Severity   Fix                                             Test or run
======  ============================================  =========  ==============================================  ==========================================
T3-1    Ordinary traffic varies its capture power by  high       Repeat a pair only past a drive change of 1/8,  ``adapt_fresh`` and ``adapt_fresh_full``
        a few percent, so the quarter-margin power               and otherwise judge with the error growth       (eight-carrier composite of fresh symbols,
        guard repeats most pairs and the loop cannot             bounded between P and P^K (section 7.5). The    both CFR passes, plant 1 dB compressed),
        converge on real traffic                                 rule never accepts a set whose error at equal   ``adapt_power``, and every judgement of
                                                                 drive exceeds the margin                        every test checked against the model
T3-2    Stages hold a 16x16 product with its          medium     Product, rounding and saturation in separate    every bit-exact test, ``make synth`` (slow
        rounding add and saturation (basis power                 stages, exponent increments prepared a stage    corner met after R5-1 and R5-10)
        chain), a significand product with                       early, three-operand sums split (section 1).
        normalization and rounding (floating-point               The actuator keeps its latency of 80
        multiply), and three-operand sums in the
        Newton engine
T3-3    The solve's refinement step formed its        low        Remove the step and its sequencing (section     ``adapt_step`` at default drive, at low
        residual from the same binary32 matrix, so               7.4)                                            drive and on a near-singular Gram matrix
        it cost cycles and logic for no accuracy
T3-4    The register unit decided CMD, shadow and     high       Judge these writes in the first access cycle    ``adapt_collide`` (a host swap, a
        coefficient writes from sequencer state                  against that cycle's state and act at the       coefficient write and a commit landed on a
        predicted for the completing cycle, which                edge that ends it (sections 2.5 and 9), with    trial swap, an accept, a rollback, a freeze
        the engine now changes by itself                         bound assertions that decision and effect see   rollback and a candidate write)
                                                                 the same state
T3-5    Restores of the committed set forced by a     low        Count them, and pairs repeated for a drive      ``adapt_restore``
        mode change were not counted                             change, in ``RESTORE`` (sections 7.5 and 8.2)
T3-6    One off-centre narrow carrier kept 0.21       medium     Joint least-squares fit of gain, delay and a    ``adapt_step_offc``, ``adapt_narrow``
        sample of delay error, because the gain                  third-order term (R2-3)
        normalization absorbed the carrier-phase
        part of the delay
======  ============================================  =========  ==============================================  ==========================================

4. Fourth review
================

A reading of the synthesis reports, the target runs and the line coverage of
the landed design found the cases below. Each fix that changes behaviour is
in the interface specification at the section named.

======  ============================================  =========  ==============================================  ==========================================
ID      Failing case                                  Severity   Fix                                             Test or run
======  ============================================  =========  ==============================================  ==========================================
R4-1    The capture unit's gain-fit products missed   high       Each fit product group reads its operands at a  ``make synth``, ``adapt_step``,
        the slow corner by 797 ps, because one                   stage of its own, so no register drives more    ``adapt_loop``, ``adapt_fresh``,
        interpolated-sample register drove six                   than two multipliers, and the y memory write    ``adapt_narrow``, ``adapt_clip``,
        multipliers and the write data of the y                  data has its own register                       ``adapt_cap1k``, ``adapt_cap8k``,
        memory over 17 macros through one inverter                                                               ``adapt_collide``
R4-2    The weight unit's divider selected a          medium     The next carrier's dividend is registered a     ``make synth``, ``commit``, ``recommit``,
        carrier, subtracted 28 bits and wrote the                cycle ahead, with the divider's cycle count     ``fsc_enable``, ``fsc_car2``,
        quotient in one stage, 46 ps late by the                 unchanged                                       ``fsc_silent``, ``fsc_cluster``
        synthesis estimate of the layout
R4-3    The Gram accumulators' load flag fanned out   medium     Terms outside the accumulated range are zeroed  ``make synth``, ``adapt_step``,
        to over 1,500 multiplexer bits ahead of the              a stage early, and the load flag selects after  ``adapt_step_low``, ``vl_nwt_tb``
        sum adders                                               the adders
R4-4    The APB address decode reached the            medium     Address, data and strobes are registered in     ``make synth``, ``regs``, ``coef``,
        sequencer's bank, tag and counter flops                  the setup cycle. No wait state is added, and    ``adapt_host``, ``adapt_collide``,
        through the write judgement in one cycle, 31             the decision stays in the first access cycle    ``cnt_collide``, ``make formal``
        ps late against the 600 ps input delay                   (section 2.5)                                   (``reg_apb_complete``)
R4-5    One basis sample register fed the products    medium     Every other order multiplies a stage early      ``make synth``, ``passthrough``,
        of every order in one stage                              from the power chain's step register, at        ``bypass``, ``params_ord3``,
                                                                 unchanged latency                               ``params_ord9``, ``adapt_ord3``,
                                                                                                                 ``adapt_ord9``
R4-6    The threshold rose only once an estimate      high       ``FSC_GUARD``: raise 1 dB and lower 2.5 dB      ``fsc_share`` (0.984 of budget),
        passed the budget, and the estimate reads up             below the budget at reset (section 5.5)         ``vl_fsc_ctl_tb``, model self-tests
        to 0.5 dB low, so ``fsc_share`` ended at
        3.06 % and 5.42 % EVM against budgets of 3 %
        and 5 %
R4-7    A single frame's noise estimate scatters by   medium     Raise and lower only when the frame and the     ``fsc_papr`` (6.97 dB), ``fsc_papr_mix``,
        several dB, so raises at a guard hold the                mean of the last four update frames agree       ``vl_fsc_ctl_tb``
        threshold high and ``fsc_papr`` missed its               (section 5.5)
        PAPR
R4-8    A raise held the weights, so half the         medium     The weights step at every update                ``fsc_retune`` (-61.4 and -62.3 dBc),
        updates did no sharing, and ``fsc_retune``                                                               ``fsc_share``
        read -59.8 dBc outside the carriers
R4-9    The class-0 prototype falls only 13 dB at     medium     Kaiser window of beta 3.5 for class 0 (about    ``fsc_papr_mix`` (-51.0 dBc) and
        its band edge, so a 4.8 Msym/s carrier puts              23 dB at the edge). No 255-tap prototype        ``fsc_papr_long`` to ``fsc_papr_long3``
        -44.7 dBc of CFR noise outside the carriers              reaches -60 dBc there, so the target stays      (-52.9 to -53.1 dBc, PAPR 7.01 to 7.02 dB)
                                                                 missed                                          miss the -60 dBc and 7.0 dB targets and
                                                                                                                 are known failures
R4-10   A step of 0.5 left the weakly excited         medium     ``MU`` resets to 1.0 (section 8.1). The         ``adapt_fresh_full``,
        high-order directions short, so the window               remaining scatter of about 1.4 dB between       ``adapt_fresh_full2``,
        right after a 0.5 dB drift read -44.7 dBc                windows belongs to the measurement              ``adapt_fresh_long`` (-45.32 dBc at the
                                                                                                                 drift)
R4-11   Four-pass captures and a rollback took        high       After a rollback the kept step is written       ``iter_cycles``, ``iter_cycles_short``,
        276,348 cycles between ``ITER`` advances                 again with the new ``h``, without a capture or  ``vl_nwt_tb`` (``kept_step``).
                                                                 solve (section 7.5)                             ``iter_cycles_passes`` (every interval
                                                                                                                 within 229,486 cycles with four-pass
                                                                                                                 captures). A rejected capture or a
                                                                                                                 repeated pair can still take an iteration
                                                                                                                 past 250,000 (262,165 seen)
R4-12   The iteration time left out the wait for a    low        Measured between successive ``ITER`` advances,  ``iter_cycles``, ``iter_cycles_short``.
        capture slot                                             waits included, and failed past 250,000         The first advance after ``ADAPT_EN`` is
                                                                                                                 recorded but not judged, and with
                                                                                                                 four-pass captures it misses the target
                                                                                                                 (295,892 cycles)
R4-13   No test reached a capture rejected for a      medium     Test added. Bypass set inside a capture         ``adapt_bypass``, ``make coverage``. No
        DPD-bypassed sample (DR-04)                              rejects it. Clearing bypass just before a       test reaches the retry after such a
                                                                 frame start never put a bypassed sample into a  rejection
                                                                 capture, because the sequencer takes a later
                                                                 frame start
R4-14   The precision of the coarse correlation       low        None. The joint fit removes the residual        ``adapt_passes`` (seed 188, near-tied lags
        magnitudes is not specified, so on a flat                delay, and a lag within one sample of the peak  2.1e-6 apart)
        peak the design may pick a lag next to the               leaves the fit in range
        exact maximum
R4-15   Each correlator lag register fed two lag      medium     A second lag line, shifted every cycle, feeds   ``make synth``, every ``adapt_`` test
        products, 226 ps short of the clock before               the cross products                              bit-exact against the model
        repair
R4-16   Fit-sum operands and the Farrow taps each     medium     Operand copies that load only for summed        ``make synth``, every ``adapt_`` test,
        fed two products, and the fair-share                     slots, imaginary-part taps from a copy one      ``fsc_update_once``, ``fsc_car2``,
        measurement's copy of the CFR output was                 cycle late, and the CFR input sum formed on     ``vl_fsc_meas_tb``
        merged with the capture unit's u register                the way into the measurement
        that drives the u memories
R4-17   Actuator coefficient and tap registers each   medium     The cross products read reset copies of the     ``make synth``, ``passthrough``, ``coef``,
        fed two term products, 137 ps short                      coefficient set and the older taps, and a       ``params_ord3``, ``params_ord9``,
                                                                 bound assertion checks the coefficient copy     ``params_mem1``, ``params_mem6``,
                                                                                                                 ``adapt_step``
R4-18   The reciprocal square root of the fair-share  medium     Met by the build period and fan-out limit of    ``make synth``
        control unit and single-stage 16x16 products             R5-1, with the two path fixes R5-2 and R5-3
        still miss the slow corner, by up to 284 ps
        before repair, on the multipliers' own
        select nets
======  ============================================  =========  ==============================================  ==========================================

5. Release review
=================

A reading of the synthesis, layout and equivalence reports, a trial of the
README on a clean clone, a long mixed run and a reading of the fair-share
timing found the cases below. Only R5-11 changes the behaviour at the ports,
by stating the edge at which the fair-share settings are taken.

======  ============================================  =========  ==============================================  ==========================================
ID      Failing case                                  Severity   Fix                                             Test or run
======  ============================================  =========  ==============================================  ==========================================
R5-1    Synthesis sized the single-stage 16x16        high       The top is built for 1,750 ps under a fan-out   ``make synth`` (+102.6 ps, +93.3 ps
        products to its own estimate of the layout,              limit of 16, while every report and the         after R5-10, +76.3 ps on the release
        which counts on repair buffers, so the slack             verdict stay timed at the 2,083 ps clock        RTL), ``make gls``, ``make xstart``
        before repair missed by up to 284 ps (R4-18)
R5-2    The fair-share measurement's step bit drove   medium     Each channel registers its own enables and      ``make synth``, ``vl_fsc_meas_tb``,
        the comb enables and history selects of all              one-hot selects, decoded a cycle early from     ``fsc_share``, ``fsc_enable``,
        four channels, 78 ps short at the 1,750 ps               the next step word, at unchanged latency        ``fsc_retune``, ``fsc_papr``,
        build                                                                                                    ``fsc_car3``, ``fsc_update_once``
R5-3    The pulse generators' conjugate flag drove    low        One copy of the flag for each sum               ``make synth``, ``cfr1``, ``cfr8``,
        both complex adders, 27 ps short at the                                                                  ``cluster``, ``recommit``, ``thresh_edge``
        1,750 ps build
R5-4    A read past row 27 of a 28-row flop RAM was   medium     The RAM wrappers read zero past the last row    ``make pnr`` (``vl_nwt`` proved),
        x in the reference (the step window at p =               of an array whose depth is not a power of two,  ``vl_nwt_tb``, ``regs``, ``adapt_step``,
        28 to 31 among them), so the proof of the                and a unit's layout run stops if synthesis      ``adapt_solve``
        routed ``vl_nwt`` could not pass and left                warns of such a read
        29,681 points undecided
R5-5    The fair-share control unit held 744 lines    low        Split into ``vl_fsc_ctl``,                      ``vl_fsc_ctl_tb`` (log unchanged), seven
        of logic, past the limit of about 600                    ``vl_fsc_ctl_issue`` (operand select) and       ``fsc_`` traces byte-identical, mutants
                                                                 ``vl_fsc_ctl_fp`` (binary32 pipelines), with    M34 and M35
                                                                 no register moved
R5-6    No test mixed traffic, host requests, resets  medium     Test added                                      ``soak`` (2,217,560 samples, 3 trials
        and adaptation over a long run, so a hang or                                                             judged, seeds 189 and 4242 and four more)
        a corruption between features could pass
R5-7    The formal run passed an empty proof list as  low        An empty list fails, and the proof creates the  ``make formal``, ``make mutants-prove``
        0 passed, 0 failed, and a mutant proof                   folder of any file under ``rtl``
        crashed on a file outside the unit folder
R5-8    The header check left out the reset words of  low        The 11 nonzero reset words are compared         ``make test-header`` (138 values)
        the read-write registers
R5-9    The README gave no prerequisites and no way   low        Both added (``make test-sim ONLY=...``)         a clean clone with an empty HOME: ``make
        to run one test                                                                                          lint``, ``make elab``, one test
R5-10   The feedback capture write enable drove the   medium     Both capture write enables are registered a     ``make synth`` (+93.3 ps), nine
        17 feedback macros and the clip, gap and                 cycle ahead and the counters read kept          ``adapt_`` traces byte-identical
        sample counters through one gate that                    copies. The ADC clip flag is registered from    (``adapt_clip``, ``adapt_gap``,
        synthesis left unbuffered, 112.3 ps short at             the port beside the sample                      ``adapt_uflow``, ``adapt_bypass`` and
        the 2,083 ps clock                                                                                       five more), mutant M23
R5-11   A host write of ``FSC_GUARD`` or              medium     ``FSC_CFG``, ``FSC_THR`` and ``FSC_GUARD`` are  ``fsc_sample_edge`` (writes at F'-1, F',
        ``SIGNAL_FLOOR`` between the frame start                 sampled at ``F'`` into each frame record, and   F'+1 and inside the evaluation), the
        ``F'`` and the decision edge could apply to              the evaluation and the decision read only the   model's self-tests, the assertions of
        part of one evaluation, and the model left               record                                          ``vl_fsc_chk``
        such a write unchecked
R5-12   The elaboration check warned that the 28-row  low        The range test stands inline in the read        ``make elab``, ``make
        flop RAMs could be read past their last row,                                                             pnr-vl_nwt-default`` (proved),
        because it did not follow the range guard                                                                ``vl_nwt_tb``, ``adapt_step``,
        held in a wire                                                                                           ``adapt_solve``
R5-13   The gate-level CFR hold probe named a flop    low        A kept copy of the hold at the top level        ``make gls`` (3 of 3, traces equal to
        instance of the netlist, so a resynthesis                (``top_cfr_hold``) gives a net of fixed name    the RTL traces), ``make xstart``
        that renamed it stopped ``make gls``
R5-14   The header check compared addresses and       low        A sweep of the register unit in two builds      ``make test-header`` (589 fields), a
        reset words only, so a wrong field mask or               gives the bits each word stores, returns or     header with one mask or one shift
        shift in the C header passed                             acts on, and every field is compared            changed, run by hand
R5-15   CI took 2,255 s on eight cores and would      medium     Verilator functions split at 1,000              ``.ci/run`` on two cores (5,159 s) and
        pass two hours on two: each Verilator build              statements and compiled at -O1, no zero-delay   on six (2,206 s), 942 passed, 0 failed,
        spent about 1,100 CPU seconds compiling, the             scheduling, both simulators in one job pool     known failures counted apart
        checker delay lines cost Verilator a copy of             ordered by recorded CPU seconds, mutants run
        every stage per edge, and mutants ran one at             side by side, checker delay lines kept in
        a time                                                   rings, traces unchanged
R5-16   The layout of ``vl_fsc`` missed WC setup by   medium     The frequencies and classes are taken into      ``make pnr`` (WC setup +28.0 ps),
        17.0 ps from the ``reg_act_freq`` input                  flops (``fsc_freq_q``, ``fsc_class_q``) at the  ``commit``, ``recommit``, ``cfr8``,
        through the commit or update select and the              start of each synthesis job, so the NCO adds    ``fsc_retune``, ``fsc_update_once``,
        carrier select of the synthesis NCO to its               and the prototype select start from flops. The  ``fsc_car2``, ``reset_synth``,
        phase register                                           rules of section 5.3 keep the set given         ``make formal`` (``fsc_commit_swap``)
        (``make pnr PNR_RUNS=vl_fsc-default``)                   constant through a job, so no tap changes, and
                                                                 the assertion ``a_syn_set_stable`` of
                                                                 ``vl_fsc_chk`` checks that
======  ============================================  =========  ==============================================  ==========================================

6. Review of release 1.0
========================

Directed cases at full scale and at the edges of the fair-share rules, a
double-precision check of the reported error powers, a reading of the unit
constraints and a reading of the test runner found the cases below. R6-2,
R6-3 and R6-4 change the behaviour at the ports, as sections 5.1 and 7.2 of
the interface specification now state.

======  ============================================  =========  ==============================================  ==========================================
ID      Failing case                                  Severity   Fix                                             Test or run
======  ============================================  =========  ==============================================  ==========================================
R6-1    An actuator term of two full-scale products,  high       Each term is held in 24 bits and the adder      ``act_full_scale``, ``act_full_scale_max``
        ``(-32768)^2`` each, wrapped in its 23-bit               tree widened by one bit. Every other sum of
        register, so ``t_im`` of ``2^22`` left the               two 16x16 products was read for the same bound
        DAC at -32768 instead of 32767                           and holds its full width
R6-2    Alignment ended with the ``y`` of a pass      high       The last step gives the final delay, the gain   ``adapt_align``, ``adapt_align_narrow``
        whose step was up to 4/256 sample, so ``E``              is moved there to first order and checked       (every ``E`` within 1 % of a
        measured the residual delay (up to 20 times              against the final ``y``, and ``E`` is formed    double-precision fit), ``iter_cycles``,
        the error of the set on four carriers) and a             in a final interpolation pass at that delay     ``adapt_solve``
        trial with 12 times the reference error was              (section 7.2)
        accepted
R6-3    The first-order gain at the final delay of a  medium     The final pass forms ``gi_f`` from the final    ``adapt_solve``, the bound checker of the
        white input was about 1 % off the gain of                ``y``, and a miss of more than one LSB takes    capture unit
        the final ``y`` (``ADP_GINV`` 183 LSB from               ``gi_f`` and forms the error again in one more
        ``P/Ag``)                                                pass
R6-4    A carrier kept with a weight of zero by a     high       Kept carriers whose weights sum to zero are     ``fsc_zero_weight``
        commit left every weight zero, so the pulse              seeded from their budgets like new ones
        was a bare impulse that spread cancellation              (section 5.1)
        noise over the whole band
R6-5    The offset bound checker held a new           low        The bound is dropped in the cycle of the        ``fsc_offset_write``
        ``THRESH`` or a lowered ``THR_MAX`` to the               change
        bound of the last raise in the cycle of the
        write, and stopped legal runs
R6-6    The same checker took up its bound again      low        The bound is taken up only from a raise judged  ``fsc_offset_hold``
        after a raise judged on the held threshold               on the ``THRESH`` and ``THR_MAX`` in force
        of an evaluation pair, older than ``THRESH``
R6-7    The unit ``rst_n`` was a false path, so       medium     The unit ``rst_n`` takes the input delays of    ``make pnr`` (recovery and removal at WC
        recovery and removal of the reset flops were             every other input, recovery and removal are     and BC)
        timed nowhere                                            timed from the repair after global placement
                                                                 on, and the layout report gives their slacks.
                                                                 Only the chip pin stays a false path
R6-8    The layout of ``vl_fsc`` with the reset       medium     Both sums are saturated before the select       ``make pnr``, the fair-share tests
        timed missed WC setup by 17.1 ps, because
        synthesis shared one adder of ``THRESH + O``
        behind the late update select
R6-9    A test listed as a known failure passed CI    high       A listed test counts as known only when the     ``make test``, ``make targets``, a listed
        whatever made it fail, a model mismatch, an              targets it misses are exactly those its line    test failed by hand for three other causes
        assertion or a time-out included                         names (test plan, section 4.7)
======  ============================================  =========  ==============================================  ==========================================

7. Review of the capture timing
===============================

The final interpolation pass of section 7.2 made every capture longer than a
frame of 32,768 slots with four passes, so the evaluation capture waited two
frame starts and the first ``ITER`` advance came later than the 295,892
cycles of R4-12. The capture was shortened by overlapping the binary32
programs, by running the coarse correlation during recording over macro
rows that take a write and a read in one cycle, and by 32 correlator lags
per pass. That plan was reviewed before the RTL changed, by working its
cycle budgets and the rejection order through concrete cases, and the
findings below include that review. The results of sections 7.2 and 7.3
are unchanged.

======  ============================================  =========  ==============================================  ==========================================
ID      Failing case                                  Severity   Fix                                             Test or run
======  ============================================  =========  ==============================================  ==========================================
R7-1    A four-pass capture took 34,361 cycles from   high       Capture shortened to 26,123 cycles with four    ``iter_first_passes``, ``iter_first_white``
        ``F + 400``, more than a frame, so the                   passes and 30,311 with a second final           and every ``iter_cycles`` run judge the
        first ``ITER`` advance came 297,035 cycles               pass, so every capture ends before the next     first advance against 295,892 cycles,
        after ``ADAPT_EN`` (334,048 on a white                   frame start and a missed gain check of the      ``make targets``
        input, whose Gram capture missed its gain                Gram capture no longer moves the reference
        check and pushed the reference capture a                 capture
        frame later)
R7-2    ``STATE.ENGINE`` moved from 2 to 3 at the     medium     The capture unit flags the end of recording     ``adapt_cfg_edge`` (``PLANT_DELAY`` 140 and
        ``PLANT_DELAY`` in force at ``F + 400``,                 and the sequencer aligns on that flag alone     116 written at ``F + 400``, 140 at
        one edge before the capture unit samples                 (section 11.5)                                  ``F + 401``, no write)
        ``CAP_CFG``, so a write completing at
        ``F + 400`` moved the change 12 cycles off
        the last raw sample
R7-3    An in-order sequencer that issues its END     high       A program ends only when no result is in        every ``adapt_`` test, bit-exact against
        at once reports done before its last                     flight, one edge after the last write, so       the model
        results are written, so taps, the delay                  ``calc_gi_miss`` is valid when ``calc_done``
        step and the gain-miss flag would be stale               rises as before
R7-4    A one-cycle end-of-recording flag is lost     medium     The sequencer also aligns on the flag in the    ``adapt_drain_edge`` (``ADAPT_EN``
        when a mode change is first seen in the                  cycle that starts a drain                       cleared and bypass entered, first seen
        same cycle, so the state would stay 2                                                                    from one edge before to two edges after
        through the alignment                                                                                    the last raw sample), the bound checker
                                                                                                                 of the sequencer
R7-5    A correlation verdict taken before            medium     Recording runs to its end by itself. CLIP,      ``adapt_gap_corr``, ``adapt_gap_corr_1k``,
        recording ends could report CORR for a                   GAP, UFLOW and BYPASS are judged there first,   ``adapt_gap_corr_8k`` (late gap and late
        capture that must be GAP or CLIP, or stop                and a capture rejected there stops the          clipping with the peak at lag 63)
        recording early. At 1,024 samples the                    correlator and never uses its result. A
        correlation still runs when recording ends               correlation that ends first is kept until then
R7-6    The first advance after ``ADAPT_EN`` still    low        None. The Gram path needs five frames, so from  known issue in the README
        needs five frames for the Gram path and one              a late ``ADAPT_EN`` the 250,000 target is met
        wait of up to a frame, so with four-pass                 only with captures as short as those of the
        captures it stays above 250,000 cycles                   composite (``iter_cycles``). The later
                                                                 intervals meet it
R7-7    No test compares the binary32 results bit     low        None in the test list. The old and new          ``adapt_align``, ``adapt_align_narrow``.
        for bit with the old sequencer, and the                  sequencers were compared side by side on        The side-by-side run was a scratch run,
        model allows a different evaluation order                30,000 random operand sets with no              not part of the suite
                                                                 difference
R7-8    With the shorter captures, 4 of the 26        low        None in the design. The run is listed as a      ``iter_cycles_passes`` (known failure,
        captures of ``iter_cycles_passes`` record                known failure on that check, and its            ``make targets``), ``iter_first_passes``
        symbols of its 130 MHz carrier that align in             intervals and first advance are still judged
        two passes, so it no longer shows four
        passes on every capture
R7-9    A second correlator start after the first     medium     The capture checker counts starts per capture   planted bugs in copies of the tree,
        run ended, or a correlator that ignores its              and requires one before the end of recording,   outside the suite: a second start at the
        stop, fired no checker rule, because the run             and a correlator checker holds a start to idle  default depth and a correlator that
        was tracked from the capture unit's commands             and a stop to its next cycle                    ignores its stop, each caught by the new
                                                                                                                 rules
R7-10   The row RAM repeats the padding, row decode,  low        None. Rows built from the single-port wrapper   known issue in the README
        read-row register and read mux of the                    add a select flop and a gate per row to the
        single-port and 1R1W wrappers                            read path, and a shared module changes the
                                                                 netlist of every unit
======  ============================================  =========  ==============================================  ==========================================

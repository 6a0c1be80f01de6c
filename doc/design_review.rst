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
DR-01   A Gram matrix of order-7 terms over four      high       Equilibrate to a unit diagonal, floor lambda    ``adapt_step``: -74.5 dB at default drive,
        taps has a condition number near 1e6 to 1e8,             at 2^-9, one refinement step (interface         -84.8 dB at low drive. The refinement
        so a 24-bit solve misses -50 dB                          specification, section 7.4)                     residual is formed in binary32, a known
                                                                                                                 issue
DR-02   The coarse lag window starts at the ``u``     high       Start the feedback capture at the actuator      every ``adapt_`` test: plant latency 117.7
        capture while the actuator alone takes over              latency plus a programmable plant delay and     samples, raw feedback compared with the
        45 cycles, so every capture is rejected                  search 64 lags around it (section 7.1)          ADC port, ``ADP_DELAY`` within 0.04 sample
DR-03   A trial that makes the ADC clip is never      high       A rejected capture during a trial is a failed   ``adapt_clip``
        evaluated and stays in service                           evaluation, rolled back with both reasons
                                                                 (section 7.5)
DR-04   Adaptation in DPD bypass accepts every trial  high       Bypass is a mode change that abandons the       ``adapt_mode``, ``bypass``
        and grows the set without bound                          iteration, and a capture holding a bypassed
                                                                 sample is rejected (section 7.6)
DR-05   APB writes reach the committed bank while a   high       The sequencer alone owns the bank select and    ``coef`` and ``adapt_host`` (every bank
        trial is active, so a rollback restores a                tags. Host writes reach only a bank holding     state while the engine runs). Requests
        mixed set                                                neither set, and a host set goes live by an     meeting in one cycle are not driven by a
                                                                 explicit swap (sections 6.4 and 9)              test
DR-06   A newly enabled carrier has weight zero, and  high       Seed weights from the budgets, and with no      ``commit``, ``recommit``, ``params_car1``,
        with no carrier enabled the weights have no              carrier enabled mark the bank invalid and       ``cfr1``, ``cfr8``. Weight steering is not
        reciprocal                                               still swap (section 5)                          built
DR-07   Captures six frames apart straddle a          high       Judge each candidate by an evaluation pair      ``adapt_gap`` (CFR state unchanged through
        threshold step, so a worse trial is                      with the CFR state held, compared as            the pair). A threshold moved by the fair-
        committed                                                normalized errors (section 7.5)                 share control is not built
DR-08   Registers and pulse apply one frame apart,    medium     Two-phase commit: synthesize from the shadow    ``commit``, ``recommit`` (bit-exact across
        so a retuned carrier's noise lands at its                values, then apply registers and swap in one    three commits). The out-of-band
        old frequency for a frame                                frame-start cycle (section 5.3)                 measurement across a retune is not built
DR-09   Underflow inside a capture lowers the error   medium     Reject a capture that holds an underflow, and   ``adapt_uflow``, ``underflow``
        power, so a worse trial is accepted                      compare ``E*P`` products (sections 7.1 and
                                                                 7.5)
DR-10   CIC droop biases the share estimate by about  medium     Compensate the CIC so the estimate tracks a     not built, with the fair-share measurement
        1.3 dB                                                   matched-filter EVM within 0.5 dB
DR-11   An enabled carrier with no signal drives the  medium     Leave carriers below a signal floor out of      not built, with the fair-share measurement
        threshold up every frame                                 share control, with a status bit
DR-12   A frame measured under the old bank drives a  low        Update only from frames measured entirely       not built, with the fair-share measurement
        second weight step                                       under the latest bank, after a settle
DR-13   A counter clear in the same cycle as an       low        The increment survives the clear, and a sticky  ``cnt_collide`` (a clear inside a run of
        increment loses a count                                  overflow bit records saturation (section 8.2)   underflow increments)
DR-14   Target measurements need millions of cycles,  low        ``make test`` runs shortened tests, and a       ``make targets`` (``adapt_target``,
        too long for CI                                          separate target runs the full measurements      ``iter_cycles``)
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
        state for good, so fair-share control stops              capture and take it again when the next one     through the pair). No CFR change fell in
        while the feedback is lost                               starts                                          the released interval, so the release
                                                                                                                 itself is not yet observed
R2-2    A host swap during the engine's candidate     high       A swap is accepted only with ADAPT_EN clear,    ``coef``, ``adapt_host``
        write installs a half-written bank, and a                the engine idle and the idle bank loaded by
        swap after a rollback installs the rejected              the host since the engine last wrote it
        candidate
R2-3    With one narrow carrier the correlation peak  medium     Fit the aligned feedback to ``u`` and its       built, but an off-centre narrow carrier
        is biased by half a sample, so the rollback              first difference by least squares and remove    keeps up to 0.21 sample (known issue). No
        decision is random                                       the residual delay                              top-level test
R2-4    Input power falls between the two captures    high       Compare the input powers of the pair first and  ``adapt_power`` (a 3 dB step between the
        of a pair, so a worse set measures better                repeat the pair when they differ by more than   captures of a pair)
                                                                 a quarter of the margin
R2-5    At low drive the high-order Gram diagonal     medium     A diagonal entry below 2^-20 of the largest     ``adapt_step`` at low drive (-84.8 dB)
        entries are zero, so equilibration divides               sets that entry of ``D`` to zero and keeps the
        by zero                                                  coefficient
R2-6    Feedback recording starts at the programmed   medium     Record from 40 samples before the offset for    every ``adapt_`` test (raw feedback
        offset, so a lag below it pairs ``u`` with               ``CAP_DEPTH + 88`` samples                      compared with the ADC port)
        unrecorded feedback
======  ============================================  =========  ==============================================  ==========================================

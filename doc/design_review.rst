===============================
Villarrica-DPD design review
===============================

1. Findings
===========

The architecture was reviewed before design work by reading concrete cases
through it: operations that meet on the same state, full resources, errors
and resets in mid-operation, and recomputed budgets. Each finding below gives
the failing case, its severity, the fix or the reason for none, and the test
or run that covers it. A finding whose part of the block is not built yet
names the planned test from the test plan (section 5 of the test plan) and
appears in the known-issues list of the README.

The findings of the first review are listed below.

=====  ============================================  ========  ===============================================  ==========================================
ID     Failing case                                  Severity  Fix                                              Test or run
=====  ============================================  ========  ===============================================  ==========================================
DR-01  A Gram matrix of order-7 terms over four      high      Equilibrate to a unit diagonal, floor lambda     not built: planned ``newton_step`` and
       taps has a condition number near 1e6 to                 at 2^-9, one refinement step against the         ``newton_low_drive``
       1e8, so a 24-bit solve misses -50 dB                    exact fixed-point Gram (interface
                                                               specification, section 7)
DR-02  The coarse lag window starts at the ``u``     high      Start the feedback capture at the actuator       not built: planned ``capture_delay``
       capture while the actuator alone takes                  latency plus a programmable plant delay and
       over 45 cycles, so every capture is                     search 64 lags around it (``CAP_CFG``)
       rejected
DR-03  A trial that makes the ADC clip is never      high      A rejected capture during a trial is a failed    not built: planned ``clip_trial``
       evaluated and stays in service                          evaluation, rolled back with both reasons
DR-04  Adaptation in DPD bypass accepts every        high      Bypass is a mode change that abandons the        bypass path built and tested (``bypass``);
       trial and grows the set without bound                   iteration, and a capture holding a bypassed      mode change not built: planned
                                                               sample is rejected                               ``bypass_adapt``
DR-05  APB writes reach the committed bank while a   high      The sequencer alone owns the bank select and     ``coef`` (refused writes to the active
       trial is active, so a rollback restores a               tags. Host writes reach only a bank holding      bank and with ADAPT_EN set, refused swaps,
       mixed set                                               neither set, a host set goes live by an          accepted swap at one sample boundary);
                                                               explicit swap, same-cycle requests have a        trial collisions not built: planned
                                                               fixed order (interface specification,            ``coef_trial``
                                                               sections 6.4 and 9)
DR-06  A newly enabled carrier has weight zero,      high      Seed weights from the budgets, and with no       ``commit`` (no carrier enabled gives an
       and with no carrier enabled the weights                 carrier enabled mark the bank invalid and        invalid bank and pass-through),
       have no reciprocal                                      still swap (section 5)                           ``params_car1``, ``cfr1``, ``cfr8``;
                                                                                                                weight steering not built: planned
                                                                                                                ``enable_one_by_one``
DR-07  Captures six frames apart straddle a          high      Judge each candidate by an evaluation pair       not built: planned ``eval_pair_threshold``
       threshold step, so a worse trial is                     with the CFR state held, compared as
       committed                                               normalized errors
DR-08  Registers and pulse apply one frame apart,    medium    Two-phase commit: synthesize from the shadow     ``commit`` (shadow writes and COMMIT
       so a retuned carrier's noise lands at its               values, then apply registers and swap in one     refused while pending), ``cfr1``,
       old frequency for a frame                               frame-start cycle (section 5.3)                  ``cfr8`` (bit-exact across the commit);
                                                                                                                out-of-band measurement across a retune
                                                                                                                not built: planned ``retune``
DR-09  Underflow inside a capture lowers the error   medium    Reject a capture that holds an underflow,        underflow counting built (``underflow``);
       power, so a worse trial is accepted                     compare ``E*P`` products                         rejection not built: planned
                                                                                                                ``eval_underflow``
DR-10  CIC droop biases the share estimate by        medium    Compensate the CIC so the estimate tracks a      not built: planned ``share_two_widths``
       about 1.3 dB                                            matched-filter EVM within 0.5 dB
DR-11  An enabled carrier with no signal drives      medium    Leave carriers below a signal floor out of       not built: planned ``silent_carrier``
       the threshold up every frame                            share control, with a status bit
DR-12  A frame measured under the old bank drives    low       Update only from frames measured entirely        not built: planned ``share_converge``
       a second weight step                                    under the latest bank, after a settle
DR-13  A counter clear in the same cycle as an       low       The increment survives the clear, and a          scratch testbench of the sequencer and
       increment loses a count                                 sticky overflow bit records saturation           the bound checker ``vl_seq_chk``; at the
                                                               (section 8.2)                                    top level ``regs`` and ``cluster`` clear
                                                                                                                counters in traffic
DR-14  Target measurements need millions of          low       ``make test`` runs shortened tests, a separate   not built: the long measurements arrive
       cycles, too long for CI                                 target runs the full measurements                with the targets
=====  ============================================  ========  ===============================================  ==========================================

2. Second review
================

A second reading of the plan against the requirements found the cases below.
Each rule that settles a case is in the interface specification, section 6.4
or section 7.

=====  ============================================  ========  ===============================================  ==========================================
ID     Failing case                                  Severity  Fix                                              Test or run
=====  ============================================  ========  ===============================================  ==========================================
R2-1   A rejected reference capture holds the CFR    high      Release the hold on every rejected reference     not built: planned ``feedback_lost``
       state for good, so fair-share control stops             capture and take it again when the next one
       while the feedback is lost                              starts
R2-2   A host swap during the engine's candidate     high      A swap is accepted only with ADAPT_EN clear,     ``coef`` (swap refused with ADAPT_EN set
       write installs a half-written bank, and a               the engine idle and the idle bank loaded by      and without a host load, accepted after a
       swap after a rollback installs the                      the host since the engine last wrote it          load); engine writes not built: planned
       rejected candidate                                                                                       ``swap_after_rollback``
R2-3   With one narrow carrier the correlation       medium    Fit the aligned feedback to ``u`` and its        not built: planned ``delay_one_carrier``
       peak is biased by half a sample, so the                 first difference by least squares and remove
       rollback decision is random                             the residual delay
R2-4   Input power falls between the two captures    high      Compare the input powers of the pair first and   not built: planned ``eval_power_step``
       of a pair, so a worse set measures better               repeat the pair when they differ by more than
                                                               a quarter of the margin
R2-5   At low drive the high-order Gram diagonal     medium    A diagonal entry below 2^-20 of the largest      not built: planned ``newton_low_drive``
       entries are zero, so equilibration divides              sets that entry of ``D`` to zero and keeps the
       by zero                                                 coefficient
R2-6   Feedback recording starts at the programmed   medium    Record from 40 samples before the offset for     not built: planned ``capture_delay``
       offset, so a lag below it pairs ``u`` with              ``CAP_DEPTH + 80`` samples
       unrecorded feedback
=====  ============================================  ========  ===============================================  ==========================================

====================
pkd_rx Design Review
====================

.. sectnum::

Findings
========

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case and
led to the fix given. A second set of cases, found by reading the plan, follows
in section 2. The last column names the test or run that covers the finding and
says whether it exists and passes in this release. Test names are the benches
of make test.

======  ===============================================  ========  ==================================================  =====================================
No.     Failing case                                     Severity  Fix                                                 Covering test or run
======  ===============================================  ========  ==================================================  =====================================
R1      P = 256, 64-QAM at 10 dB, 1e-4. The lag-1        High      Training phase-slope refinement after the coarse    Not built. Acquisition at P = 256 and
        training estimate has about 8.5 MHz rms error                step, and an alias check in FINE and LOCKED that    128 over ±500 MHz, and a forced alias
        against a pilot loop range of ±9.8 MHz, so                   steps the NCO by ±1/(P·Ts).                         start, are in the test plan.
        about a quarter of acquisitions lock to an
        alias that pilots cannot see.
R2      L = 65,536 was legal and its acquisition         High      L limited to 32,768, frame hunt from CMA on,        Commit check: L > 32,768 refused
        schedule took 246,608 symbols.                               confirmation on pilots of the same superframe.      (STATUS_R2). Acquisition time test is
                                                                                                                       in the test plan, not built.
R3      Loss of frame at P = 16, K = 4 left windows and  High      Lock generation on every beat, pilot, window and    STATUS_R3
        pilots of the old lock in flight, which paired               record; full flush between frame sync and output;
        with new beats after relock.                                 pairing by block number and generation.
R4      A commit of K flipped the epoch 68 cycles later, High      The epoch flips at the first superframe start       STATUS_R4
        before the gain engine had finished.                         8,192 symbols or more after the commit.
R5      Nine one-cycle drops of tready filled the output High      Rows of 16 symbols leave one idle cycle in 16, a    STATUS_R5
        FIFO, and a cut superframe had no tlast or flag.             16-beat FIFO keeps one entry for the discard beat.
R6      A singularity restart mirrored about the array   High      Restart mirrors about the first row's tap           STATUS_R6
        centre put Y one symbol ahead of X.                          centroid. Frame sync reports the X to Y offset
                                                                     and adaptation shifts the second row.
R7      Spectral inversion with +300 MHz offset gave a   High      The coarse estimate is taken after the              Not built. Spectral inversion at
        coarse estimate of the wrong sign.                           conjugation fix and negated for conjugated          ±500 MHz is in the test plan.
                                                                     hypotheses.
R8      Moving average of 31 after a 14-symbol beat      Medium    Rows of 16 symbols from the store give one full     STATUS_R8
        lacked its 15th look-ahead symbol.                           row of look-ahead.
R9      An N0 update paired waiting records with new     Medium    Records carry their own coefficients. A new N0      STATUS_R9
        coefficients.                                                applies at a superframe start 8,192 symbols or
                                                                     more after it is complete.
R10     LANES = 4, K = 4, P = 62 to K = 1, P = 249       Medium    The commit check bounds the transition              STATUS_R10
        overran the 128-beat store.                                  P_old + (K_old − 1)·P_new.
======  ===============================================  ========  ==================================================  =====================================

Second review cases
===================

The cases below were found by reading the plan. The table gives the outcome for
this design.

======  ===============================================  ========  ==================================================  =====================================
No.     Failing case                                     Severity  Fix                                                 Covering test or run
======  ===============================================  ========  ==================================================  =====================================
S1      After K·P falls from 1,024 to 16 a backlog of    High      Beats are packed into full rows at the store        STATUS_S1
        67 beats never drains, the record FIFO                       input, so rows leave faster than they arrive and
        overflows and latency stays over target.                     the backlog drains. The record FIFO holds every
                                                                     block the store can hold.
S2      X and Y training peaks one symbol apart never    High      Peaks within ±3 symbols are reported as an X to Y   STATUS_S2
        start confirmation, so the X/Y correction                    offset and hunting goes on, so the second row can
        never runs.                                                  be shifted and the peaks then meet.
S3      The EVM alias check cannot tell a false lock at  High      The alias check uses the mean fourth power of       Not built. The rule is in the
        64-QAM and 10 dB.                                            data symbols derotated by the pilot phase, which    specification's frequency recovery
                                                                     cancels at an alias.                                chapter and the case in the test plan.
S4      aresetn loaded a refused or half-written set     High      The last accepted set is kept apart, reset only by  STATUS_S4
        from the programmed registers.                               presetn, and loads the banks after aresetn.
S5      Two outputs carrying one polarization at         Medium    The singularity detector also reloads the second    Not built. The rule is in the
        different delays escape the zero-lag                         row when both outputs match the same training       specification's adaptation chapter and
        correlation test.                                            sequence.                                           the case in the test plan.
======  ===============================================  ========  ==================================================  =====================================

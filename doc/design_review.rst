====================
pkd_rx Design Review
====================

.. sectnum::

Findings
========

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case and
led to the fix given. The last column names the test or run that covers the
finding and says whether it exists and passes in this release. Test names are
those of make test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - P = 256, 64-QAM at 10 dB and 1e-4. The lag-1 training estimate has about 8.5 MHz rms error against a pilot loop range of ±9.8 MHz, so about a quarter of acquisitions lock to an alias that pilots cannot see.
     - High
     - A phase-slope refinement over the training after the coarse step, and an alias check in FINE that steps the NCO by ±1/(P·Ts).
     - test_frequency AcquireMinus500 to AcquirePlus500 pass at LANES = 4 and P = 64 with the estimate within ±1/(4·256·Ts) of the offset. AliasStartHigh and AliasStartLow start one alias off, are flagged with the right direction, and lock after one alias step, which the sequencer takes in the direction that the check reports. The residual at 10 dB is the specification's double-precision figure, which meets ±1/(4·P·Ts) at P = 256 without phase noise and misses it in 9.3 % of cases at Δν·Ts = 1e-4. Acquisition at P = 256 and 128 has not been run at the top level.
   * - R2
     - L = 65,536 was legal and its acquisition schedule took 246,608 symbols.
     - High
     - L is limited to 32,768, and confirmation uses the pilots of the same superframe. The correlator runs from CMA on, but frame sync takes its first event in RDE, because a training can pass the threshold on outputs that CMA has not yet separated. The budget already counts up to one superframe from RDE to the first training, so it is unchanged.
     - test_regs CommitCheckRandom compares every commit error bit and passes. The sequencer follows SETTLE, CMA, RDE, FRAME, FINE and LOCKED, and test_sequencer checks every transition with the unit inputs forced. Runs from reset with the sequencer and every acquisition register at reset reached LOCKED at 64-QAM, 14 dB and 1e-4 in about 16,600 symbols at LANES = 4 (0 MHz and 0 ppm, +250 MHz and −100 ppm) and in about 35,700 symbols at LANES = 16 (+250 MHz and +100 ppm). test_lock runs acquisition from reset at three offset corners in make test and over the whole offset grid in make test-lock, where 30 of 30 points reached LOCKED at LANES = 4 within 100,000 symbols and 4 of 4 at LANES = 16, and one further point at LANES = 16 (+500 MHz, +100 ppm) did not lock. test_seq_chain compares acquisition from reset with the sequenced chain model. test_restart and test_restart_causes restart acquisition from LOCKED, FINE, FRAME, RDE, the alias limit and MANUAL at LANES = 4 and 16, and check that frame sync takes no event in SETTLE and CMA and that only the convergence measure ends CMA. test_low_snr_lock acquires 64-QAM from reset near 10 dB, the low end of its SNR window, at LANES = 4 and 16, where the settled rule of the convergence measure ends CMA.
   * - R3
     - Loss of frame at P = 16 and K = 4 left windows and pilots of the old lock in flight, which paired with new beats after relock.
     - High
     - A lock generation on every beat, pilot, window and record, a flush between frame sync and the output, and pairing by block number and generation.
     - test_front and test_carrier LossOfFrameRelock pass with the store's pairing assertions bound.
   * - R4
     - A commit of K flipped the epoch 68 cycles later, before the gain engine had finished.
     - High
     - The epoch flips at the first superframe start at least 8,192 symbols after the commit.
     - test_carrier KFallAndRiseNearSuperframe and test_settings CommitNearSuperframe (K, P and format committed one to two cycles after a superframe start at L = 1,024) pass with LLRs equal to the model on both sides. test_settings PilotSpacingFall, FormatFall and FormatRise change P and format with old-setting rows in the store and pass at LANES = 4 and 16.
   * - R5
     - Nine one-cycle drops of tready filled the output FIFO, and a cut superframe had no tlast or flag.
     - High
     - Rows of 16 symbols leave one idle cycle in 16, and a 16-beat FIFO keeps one entry for the discard beat.
     - test_carrier ReadyOneCycle, ReadyFifteenCycles, ReadySeveralSuperframes and ReadyMidSuperframe pass, with the discard counter and interrupt checked.
   * - R6
     - A singularity restart mirrored about the array centre put Y one symbol ahead of X.
     - High
     - The restart mirrors about the first row's tap centroid. Frame sync reports the X to Y offset, and the second row can be shifted.
     - test_eq SecondRowShift and SecondRowReload pass. test_eq_adapt OnePolarizationSameDelay and OnePolarizationOneSymbol pass in the equalizer bench: the detector restarts the second row at lag 0 and lag 1 and both outputs then carry their own polarization at the same delay. Lock with correct LLRs after such a restart has not been run at the top level.
   * - R7
     - Spectral inversion with +300 MHz offset gave a coarse estimate of the wrong sign.
     - High
     - The coarse estimate is taken on the output of frame sync, after the conjugation fix, so its sign holds for conjugated hypotheses.
     - test_frequency InvertedPlus500 and InvertedMinus500 pass at LANES = 4, with the conjugated hypothesis locked and the step within ±1/(4·256·Ts) of the offset.
   * - R8
     - A moving average of 31 after a 14-symbol beat lacked its 15th look-ahead symbol.
     - Medium
     - Rows of 16 symbols from the store give a full row of look-ahead.
     - test_carrier MovingAverage31 passes at LANES = 4.
   * - R9
     - An N0 update paired waiting records with new coefficients.
     - Medium
     - Records carry their own coefficients, and a new N0 applies at a superframe start a stated number of symbols after its job starts.
     - test_carrier NoiseChanges and test_kalman NoiseChange pass, and test_monitors N0FeedbackSnrStep compares every LLR with the model across the switches of the N0 estimate after an SNR step.
   * - R10
     - LANES = 4, K = 4 and P = 62 to K = 1 and P = 249 overran the 128-beat store.
     - Medium
     - The commit check bounds the transition P_old + (K_old − 1)·P_new.
     - test_carrier ReducedBuildTransitions passes.

Second review cases
===================

A second set of cases was found by reading the plan. Each held for the plan,
and the table below gives the outcome for this design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - S1
     - After K·P falls from 1,024 to 16, a backlog of 67 beats never drains, the record FIFO overflows and latency stays over its limit.
     - High
     - Beats are packed into full rows at the store input, so rows can leave faster than they arrive and the backlog drains. The record FIFO holds every block the store can hold.
     - test_settings StoreDrain (K·P from 1,024 to 16 at LANES = 16) passes with LLRs equal to the model and no record lost, and the latency falls back within the new limit from the fifth superframe after the change. StoreDrainReduced runs the largest fall the reduced build holds, 192 to 16.
   * - S2
     - X and Y training peaks one symbol apart never start confirmation, so the X/Y correction never runs.
     - High
     - Peaks within ±3 symbols are reported as an X to Y offset while the hunt goes on, so the second row can be shifted and the peaks then meet.
     - test_front XyOffsetThenShift passes: with Y one symbol behind X the offset is reported without lock, and a second-row shift by it brings lock.
   * - S3
     - The EVM alias check cannot tell a false lock at 64-QAM and 10 dB.
     - High
     - The alias check uses the mean fourth power of data symbols derotated by the pilot phase, which cancels at an alias.
     - test_frequency AliasStartHigh and AliasStartLow pass at 16-QAM and 24 dB, and AliasStart64Qam10dB at 64-QAM and 10 dB, all at P = 64. The check flags no true lock in the other test_frequency tests.
   * - S4
     - aresetn loaded a refused or half-written set from the programmed registers.
     - High
     - The last accepted set is kept apart, reset only by presetn, and loads the banks after aresetn.
     - test_regs AcceptedSetAfterDatapathReset passes: a refused set and an uncommitted one are both left out of the banks after aresetn.
   * - S5
     - Two outputs carrying one polarization at different delays escape the zero-lag correlation test.
     - Medium
     - The singularity detector also tests other lags and reloads the second row when both outputs match one training sequence. The X and Y trainings keep every response other than the peak at or below half of it, so frame sync does not match two outputs that carry one polarization.
     - test_eq_adapt OnePolarizationOneSymbol passes: outputs one symbol apart are detected at lag 1 and restarted. The model test test_one_polarization_never_matches passes: with both outputs carrying X, or both Y, at delays of −16 to +16 symbols, the frame sync model reports neither a match nor an offset. test_eq_adapt OnePolarizationTrainingRule passes with the rule's pulse driven in the equalizer bench. Frame sync's own pulse has not been exercised at the top level.

Faults found in later work
==========================

The faults below were found by tests, proofs and the twin after the design
was built. Each changed the architecture or a unit's rule, and the table
gives the fix and the run that covers it in the same form as above.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - L1
     - 64-QAM at 14 dB, +500 MHz and +100 ppm at LANES = 16. The taps that RDE leaves in FINE give about 4 dB pilot SNR, so the fourth-power average at the true alias falls below the threshold, the check reports a false lock at the true frequency and FINE steps away from it.
     - High
     - The verdict compares the average at the NCO's alias with the larger of its two neighbours, and gives no verdict when the margin is small, so FINE keeps counting and its timeout restarts acquisition.
     - test_acquisition AliasMixedTrueStep passes at both builds. The lock grid at LANES = 16 has not run in full with the rule (Known issues).
   * - L2
     - 1,500 symbols of zero input, then signal. SETTLE ended on the timing lock while the AGC still overdrove the input about tenfold, and CMA never converged.
     - Medium
     - SETTLE ends on the timing lock and AGC_SETTLED, which input conditioning sets after 128 updates in a row within a quarter of the target power.
     - test_sequencer SequencerSettleWaitsForAgc passes. test_seq_chain SeqSettleTimeout reaches LOCKED with every state, register and LLR equal to the sequenced chain model, and passes at both builds.
   * - L3
     - A noiseless channel at LANES = 4. The DC and AGC loops, stepping once a beat at their reset gains, put the receiver's noise at −27 dB, above the interpolator's −33 dB, and the SNR monitor read 20 dB low by up to 0.94 dB.
     - Medium
     - After the AGC settles, the DC, I/Q and AGC loops step down through five gears, each twice as fine.
     - make noise-floor gives −31.5 dB at the monitor. test_monitors MonitorSnr20Db still misses by 0.06 dB in its first window (Known issues).
   * - L4
     - presetn in the last cycle of a commit check with aresetn high still wrote the free bank and pulsed commit_start.
     - High
     - presetn cancels a commit being checked in every cycle of the check.
     - make formal proves the commit rule (the active bank changes only at a superframe start and only after a checked commit) by induction.
   * - L5
     - The LANES = 4 netlist from unknown values showed m_axis_tuser unknown after reset while tvalid was low, because it came from an output FIFO entry that is not reset.
     - Low
     - tuser is held at zero between beats, as tlast already was.
     - make gls-reset passes on the whole-instance LANES = 4 netlist of the release, and fails with 268 unknown outputs when the reset is left out.
   * - L6
     - LANES = 16 from reset. With the reset EQ_DD the DD loop gives a BER after lock up to 2.06 times that of a perfect equalizer in the double-precision twin, because half the DD terms are pilot terms and the store and EM delay spans several blocks.
     - Medium
     - The product configuration writes EQ_DD with TRACK_SHIFT 8 and SETTLE 0.
     - make accuracy runs in the product configuration (Known issues).

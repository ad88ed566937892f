# =============================================================================
# test_list.py : benches that make test runs
# =============================================================================
TOP_MODULES = "test_regs,test_resets,test_front,test_carrier"
LATENCY_CASES = [f"LatencyP{p}K{k}" for p in (16, 64, 256) for k in (1, 2, 4)]
SETTINGS_CASES = [
    "PilotSpacingFall", "FormatFall", "FormatRise", "StoreDrainReduced", "CommitNearSuperframe", "CommitWithoutHold",
    "CommitHeldAfterFlip",
] + LATENCY_CASES

REGISTER_CASES = [
    "RegisterResetValues", "RegisterReadWrite", "RegisterErrors", "RegisterApbTiming", "CommitRefusedAndW1C",
    "CounterClearBits", "CommitCheckRandom", "CommitCapacityEdges", "CommitFlipBeforeLock", "TapWindowAccess",
    "AcceptedSetAfterDatapathReset", "CommitAcceptedIrq", "SequencerRegisters", "CounterSnapshotRegisters",
    "RegisterMapAgainstDatasheet", "FreqAliasStepByRegister", "CommitDatapathResetInCheck",
    "ConvergenceFieldsAtReset",
]
RESET_CASES = ["DatapathResetMidTraffic", "RegisterResetMidTraffic", "MonitorsAfterDatapathReset"]
RESET_TRAFFIC_CASES = ["OutputMarkersInDatapathReset", "OneCycleDatapathResetAtLock"]

SYNC_CASES = [
    "ConfirmFailsOnYPilots", "LockMissOnYTraining", "StaleExpectationAfterOutage", "LockAfterOutageWithoutEarlierLock",
]
STORE_RATE_CASES = ["StoreRateP19M93K4", "StoreRateP20M84K3", "StoreRateP18M119K1"]
OUTPUT_FLOW_CASES = [
    "StallOnePointSixSuperframes", "StallTwoPointSixSuperframes", "ReadyRandomDuty85To100", "ReadyDropOneIn200",
    "ReadyDropOneIn32", "ReadyDropOneIn24",
]
RESTART_CASES = [
    "FineTimeoutLocked", "FrameTimeoutOffsetHeld", "AliasLimitFalseLock", "RestartInFrameOffsetHeld",
    "RestartInRdeOffsetEvent", "EnableFromManualLocked", "RdeTimeoutCmaRestart",
]

BENCHES = [
    {
        "name": "eq_lanes16",
        "top": "pkd_eq_bench",
        "filelists": ["dv/bench/eq/eq.f"],
        "module": "test_eq,test_eq_adapt,test_eq_model",
        "params": {"LANES": 16},
    },
    {
        "name": "eq_lanes4",
        "top": "pkd_eq_bench",
        "filelists": ["dv/bench/eq/eq.f"],
        "module": "test_eq,test_eq_adapt,test_eq_model",
        "params": {"LANES": 4},
    },
    # The convergence measure alone, with block means set term by term
    {
        "name": "eq_conv",
        "top": "pkd_eq_conv",
        "filelists": ["dv/bench/eq/conv.f"],
        "module": "test_eq_conv",
    },
    {
        "name": "timing_lanes4",
        "top": "pkd_timing_rec",
        "filelists": ["dv/bench/timing/timing.f"],
        "module": "test_timing_loop",
        "params": {"LANES": 4},
    },
    {
        "name": "timing_lanes16",
        "top": "pkd_timing_rec",
        "filelists": ["dv/bench/timing/timing.f"],
        "module": "test_timing_loop",
        "params": {"LANES": 16},
    },
    {
        "name": "kalman",
        "top": "pkd_kalman",
        "filelists": ["dv/bench/kalman/kalman.f"],
        "module": "test_kalman,test_kalman_runs",
    },
    {
        "name": "em",
        "top": "pkd_em",
        "filelists": ["dv/bench/em/em.f"],
        "module": "test_em",
        "opt": "-O1",
    },
    # The macro tiling of the RAM wrapper, which the other benches do not build
    {
        "name": "ram_macros",
        "top": "pkd_ram_bench",
        "filelists": ["dv/bench/ram/ram.f"],
        "module": "test_ram",
        "defines": ["PKD_RAM_MACROS"],
    },
    # Hard decisions and DD error of the phase output, which the top level
    # does not compare bit for bit
    {
        "name": "phase_dd_lanes4",
        "top": "pkd_phase_dd_bench",
        "filelists": ["dv/bench/phase_dd/phase_dd.f"],
        "module": "test_phase_dd",
        "params": {"LANES": 4},
    },
    {
        "name": "phase_dd_lanes16",
        "top": "pkd_phase_dd_bench",
        "filelists": ["dv/bench/phase_dd/phase_dd.f"],
        "module": "test_phase_dd",
        "params": {"LANES": 16},
    },
    # The whole phase output, for the DD terms of its own rows and the
    # REF_SCALE of their m_valid cycle
    {
        "name": "phase_out_lanes4",
        "top": "pkd_phase_out",
        "filelists": ["dv/bench/phase_out/phase_out.f"],
        "module": "test_phase_out",
        "params": {"LANES": 4},
    },
    {
        "name": "phase_out_lanes16",
        "top": "pkd_phase_out",
        "filelists": ["dv/bench/phase_out/phase_out.f"],
        "module": "test_phase_out",
        "params": {"LANES": 16},
    },
    # Window gating of the signal monitors by out_enable and lock_gen
    {
        "name": "demap_mon_lanes4",
        "top": "pkd_demap_mon",
        "filelists": ["dv/bench/demap_mon/demap_mon.f"],
        "module": "test_demap_mon",
        "params": {"LANES": 4},
    },
    {
        "name": "demap_mon_lanes16",
        "top": "pkd_demap_mon",
        "filelists": ["dv/bench/demap_mon/demap_mon.f"],
        "module": "test_demap_mon",
        "params": {"LANES": 16},
    },
    # The reduced build, whose model the next three benches share
    {
        "name": "top_lanes4",
        "top": "pkd_rx",
        "filelists": ["dv/sim_rx.f"],
        "module": "test_regs,test_resets",
        "params": {"LANES": 4},
        # the reset cases first, so that a mutant run reaches them early
        "testcases": RESET_CASES + REGISTER_CASES,
    },
    {
        "name": "top_lanes4_regs_id",
        "model": "top_lanes4",
        "module": "test_regs",
        "testcases": ["RegisterIdentity"],
    },
    {
        "name": "top_lanes4_front",
        "model": "top_lanes4",
        "module": "test_front",
    },
    {
        "name": "top_lanes4_carrier",
        "model": "top_lanes4",
        "module": "test_carrier",
    },
    {
        "name": "top_lanes4_sync",
        "model": "top_lanes4",
        "module": "test_sync",
        "testcases": SYNC_CASES,
    },
    {
        "name": "top_lanes4_accuracy",
        "model": "top_lanes4",
        "module": "test_accuracy",
        "testcases": ["Qam64Snr14Linewidth1e4Short", "ResetQam64Snr14Linewidth1e4Short"],
    },
    {
        "name": "top_lanes4_frequency",
        "model": "top_lanes4",
        "module": "test_frequency",
    },
    {
        "name": "top_lanes4_timing",
        "model": "top_lanes4",
        "module": "test_timing",
    },
    # Register accesses in and right after each reset, and resets in traffic
    {
        "name": "top_lanes4_reset_access",
        "model": "top_lanes4",
        "module": "test_reset_access",
    },
    {
        "name": "top_lanes4_reset_traffic",
        "model": "top_lanes4",
        "module": "test_resets",
        "testcases": RESET_TRAFFIC_CASES,
    },
    {
        "name": "top_lanes4_small_n0",
        "model": "top_lanes4",
        "module": "test_small_n0",
    },
    # Monitors, N0 feedback and the soft-output range. The cases that miss a
    # target run as a bench of their own (README, Known issues).
    {
        "name": "top_lanes4_monitors",
        "model": "top_lanes4",
        "module": "test_monitors",
        "testcases": [
            "MonitorSnr10Db",
            "MonitorSnr15Db",
            "N0FeedbackSnrStep",
            "MonitorsAcrossLossOfFrame",
        ],
    },
    {
        "name": "top_lanes4_ranges_5db",
        "model": "top_lanes4",
        "module": "test_monitors",
        "testcases": ["RangeQpsk5Db", "Range16Qam5Db", "Range64Qam5Db", "Range256Qam5Db"],
    },
    {
        "name": "top_lanes4_ranges_30db",
        "model": "top_lanes4",
        "module": "test_monitors",
        "testcases": ["RangeQpsk30Db", "Range16Qam30Db", "Range64Qam30Db", "Range256Qam30Db"],
    },
    {
        "name": "top_lanes4_monitor_limits",
        "model": "top_lanes4",
        "module": "test_monitors",
        "testcases": ["MonitorSnr20Db"],
    },
    {
        # PILOT_SLIP_COUNT and SF_SENT_COUNT belong to the control unit's counters
        "name": "top_lanes4_monitor_counters",
        "model": "top_lanes4",
        "module": "test_monitors",
        "testcases": ["CounterSlipsAndSent"],
    },
    {
        "name": "top_lanes4_adapt",
        "model": "top_lanes4",
        "module": "test_adaptation",
        "testcases": ["DecisionDirectedRowTerms", "AdaptationLock64Qam"],
    },
    {
        "name": "top_lanes4_adapt_dd",
        "model": "top_lanes4",
        "module": "test_adaptation",
        "testcases": ["DecisionDirectedTracking"],
    },
    {
        "name": "top_lanes4_acquisition",
        "model": "top_lanes4",
        "module": "test_acquisition",
    },
    {
        "name": "top_lanes4_seq_chain",
        "model": "top_lanes4",
        "module": "test_seq_chain",
        "testcases": ["SeqLock64Qam", "SeqLockQpsk", "SeqRestartInLocked"],
    },
    {
        "name": "top_lanes4_seq_xy",
        "model": "top_lanes4",
        "module": "test_seq_chain",
        "testcases": ["SeqXyShift"],
    },
    {
        "name": "top_lanes4_seq_timeout",
        "model": "top_lanes4",
        "module": "test_seq_chain",
        "testcases": ["SeqSettleTimeout"],
    },
    # A restart of each cause, and acquisition again to LOCKED
    {
        "name": "top_lanes4_restart_causes",
        "model": "top_lanes4",
        "module": "test_restart_causes",
        "testcases": RESTART_CASES,
    },
    # Acquisition again from LOCKED, by ENABLE and by RESTART
    {
        "name": "top_lanes4_restart",
        "model": "top_lanes4",
        "module": "test_restart",
        "testcases": ["RestartReported64Qam", "RestartAgainstModel"],
    },
    # Acquisition from reset with the sequencer, at the corners of the offset grid
    {
        "name": "top_lanes4_lock_qam64",
        "model": "top_lanes4",
        "module": "test_lock",
        "testcases": ["LockQam64Plus500MHzPlus100ppm"],
    },
    # 64-QAM from reset near 10 dB, the low end of its SNR window
    {
        "name": "top_lanes4_lock_low_snr",
        "model": "top_lanes4",
        "module": "test_low_snr_lock",
        "testcases": ["LockQam64Snr10ReportedSeed1401", "LockQam64Snr10ReportedSeed1412"],
    },
    {
        "name": "top_lanes4_lock_qpsk",
        "model": "top_lanes4",
        "module": "test_lock",
        "testcases": ["LockQpskMinus500MHzMinus100ppm"],
    },
    # LLR scale of every superframe sent in LOCKED and the monitor windows after
    # acquisition from reset in the product configuration
    {
        "name": "top_lanes4_llr_scale",
        "model": "top_lanes4",
        "module": "test_llr_scale",
        "testcases": ["LlrScaleQam64Snr15p8Plus88MHz"],
    },
    # Settings changes in traffic and latency over P and K. The changes that
    # the reduced build's store cannot hold run only at LANES = 16.
    {
        "name": "settings_lanes4",
        "model": "top_lanes4",
        "module": "test_settings",
        "testcases": SETTINGS_CASES,
    },
    # Every format and EM iteration count of one candidate set each, committed in traffic
    {
        "name": "em_modes_lanes4_cand1",
        "model": "top_lanes4",
        "module": "test_settings",
        "testcases": ["EmModesOnePoint"],
    },
    {
        "name": "em_modes_lanes4_cand4",
        "model": "top_lanes4",
        "module": "test_settings",
        "testcases": ["EmModesFourPoints"],
    },
    {
        "name": "em_modes_lanes4_cand9",
        "model": "top_lanes4",
        "module": "test_settings",
        "testcases": ["EmModesNinePoints"],
    },
    {
        # store signals forced into the fault paths, with the no-loss
        # assertions of the store checker left out
        "name": "store_loss_lanes4",
        "top": "pkd_rx",
        "filelists": ["dv/top/store_loss.f"],
        "module": "test_store_loss",
        "params": {"LANES": 4},
        "defines": ["PKD_STORE_LOSS_INJECT"],
    },
    {
        # inputs of pkd_ctrl from units not built yet forced from the bench,
        # with the counter check left out for the counters it loads
        "name": "ctl_lanes4",
        "top": "pkd_rx",
        "filelists": ["dv/top/ctl_force.f"],
        "module": "test_irq,test_sequencer",
        "params": {"LANES": 4},
        "defines": ["PKD_COUNTER_LOAD"],
    },
    # The product build, without coverage counters to keep the longest build
    # of the list short
    {
        "name": "top_lanes16",
        "top": "pkd_rx",
        "filelists": ["dv/sim_rx.f"],
        "module": "test_regs,test_resets,test_carrier,test_product,test_monitors",
        "params": {"LANES": 16},
        "testcases": [
            "RegisterResetValues",
            "RegisterMapAgainstDatasheet",
            "FourteenSymbolBeatsMinus100ppm",
            "SixteenSymbolBeatsPlus100ppm",
            "PilotEdgesLaneZero",
            "PilotEdgesLaneFifteen",
            "EndToEnd64Qam",
            "FecReadyDropMidSuperframe",
            "DatapathResetMidTraffic",
            "MonitorsAfterDatapathReset",
            "MonitorSnr10Db",
            "MonitorSnr15Db",
            "N0FeedbackSnrStep",
            "Range64Qam5Db",
            "RangeQpsk30Db",
        ],
        "opt": "-O1",
        "coverage": False,
    },
    {
        "name": "top_lanes16_regs_id",
        "model": "top_lanes16",
        "module": "test_regs",
        "testcases": ["RegisterIdentity"],
    },
    {
        "name": "top_lanes16_sync",
        "model": "top_lanes16",
        "module": "test_sync",
        "testcases": SYNC_CASES,
    },
    {
        "name": "top_lanes16_timing",
        "model": "top_lanes16",
        "module": "test_timing",
        "testcases": ["LoopMinus100ppm", "LoopPlus100ppm"],
    },
    {
        "name": "top_lanes16_frequency",
        "model": "top_lanes16",
        "module": "test_frequency",
        "testcases": ["AcquirePlus500", "InvertedMinus500", "AliasStartHigh"],
    },
    {
        "name": "top_lanes16_adapt",
        "model": "top_lanes16",
        "module": "test_adaptation",
        "testcases": ["DecisionDirectedRowTerms", "AdaptationLock64Qam"],
    },
    {
        "name": "top_lanes16_adapt_dd",
        "model": "top_lanes16",
        "module": "test_adaptation",
        "testcases": ["DecisionDirectedTracking"],
    },
    {
        "name": "top_lanes16_acquisition",
        "model": "top_lanes16",
        "module": "test_acquisition",
        "testcases": ["TimingPlus100ppm", "TimingSweep", "FrequencyMinus500MHz", "AliasStartHigh", "AliasMixedTrueStep"],
    },
    {
        "name": "top_lanes16_seq_chain",
        "model": "top_lanes16",
        "module": "test_seq_chain",
        "testcases": ["SeqLock64Qam"],
    },
    {
        "name": "top_lanes16_seq_xy",
        "model": "top_lanes16",
        "module": "test_seq_chain",
        "testcases": ["SeqXyShift"],
    },
    {
        "name": "top_lanes16_seq_timeout",
        "model": "top_lanes16",
        "module": "test_seq_chain",
        "testcases": ["SeqSettleTimeout"],
    },
    {
        "name": "top_lanes16_restart_causes",
        "model": "top_lanes16",
        "module": "test_restart_causes",
        "testcases": RESTART_CASES,
    },
    {
        "name": "top_lanes16_restart",
        "model": "top_lanes16",
        "module": "test_restart",
        "testcases": ["RestartRotation062", "RestartRotationSweep"],
    },
    {
        "name": "top_lanes16_accuracy",
        "model": "top_lanes16",
        "module": "test_accuracy",
        "testcases": ["ResetQam64Snr14Linewidth1e4Short"],
    },
    {
        "name": "top_lanes16_lock",
        "model": "top_lanes16",
        "module": "test_lock",
        "testcases": ["LockQam64Plus250MHzMinus100ppm"],
    },
    # LLR scale of every superframe sent in LOCKED and the monitor windows after
    # acquisition from reset in the product configuration
    {
        "name": "top_lanes16_llr_scale",
        "model": "top_lanes16",
        "module": "test_llr_scale",
        "testcases": ["LlrScaleQam64Snr15p7Plus64MHz"],
    },
    {
        "name": "top_lanes16_lock_low_snr",
        "model": "top_lanes16",
        "module": "test_low_snr_lock",
        "testcases": ["LockQam64Drawn1508", "LockQam64Drawn1509", "LockQam64Drawn1510", "LockQam64Drawn1504"],
    },
    {
        "name": "top_lanes16_reset_access",
        "model": "top_lanes16",
        "module": "test_reset_access",
    },
    {
        "name": "top_lanes16_reset_traffic",
        "model": "top_lanes16",
        "module": "test_resets",
        "testcases": RESET_TRAFFIC_CASES,
    },
    {
        "name": "top_lanes16_small_n0",
        "model": "top_lanes16",
        "module": "test_small_n0",
    },
    {
        "name": "settings_lanes16",
        "model": "top_lanes16",
        "module": "test_settings",
        "testcases": SETTINGS_CASES + ["PilotSpacingRise", "StoreDrain"],
    },
    # Store row rate at P = 18 to 20, where nearly every row touches two blocks
    {
        "name": "store_rate_lanes16",
        "model": "top_lanes16",
        "module": "test_store_rate",
        "testcases": STORE_RATE_CASES,
    },
    {
        "name": "store_rate_lanes4",
        "model": "top_lanes4",
        "module": "test_store_rate",
        "testcases": STORE_RATE_CASES,
    },
    # Discarded superframes and ready drops at the output stage
    {
        "name": "output_flow_lanes16",
        "model": "top_lanes16",
        "module": "test_output_flow",
        "testcases": OUTPUT_FLOW_CASES,
    },
    {
        "name": "output_flow_lanes4",
        "model": "top_lanes4",
        "module": "test_output_flow",
        "testcases": OUTPUT_FLOW_CASES,
    },
]

# The other top-level tests at LANES = 16, run by make test-full outside CI
# because of their run time. ReducedBuildTransitions needs LANES = 4.
FULL_BENCHES = [
    {
        "name": "top_lanes16_full",
        "model": "top_lanes16",
        "module": TOP_MODULES,
        "testcases": [
            "RegisterReadWrite",
            "RegisterErrors",
            "RegisterApbTiming",
            "CommitRefusedAndW1C",
            "CommitCheckRandom",
            "CommitCapacityEdges",
            "CommitFlipBeforeLock",
            "TapWindowAccess",
            "AcceptedSetAfterDatapathReset",
            "CommitAcceptedIrq",
            "SequencerRegisters",
            "CounterSnapshotRegisters",
            "FreqAliasStepByRegister",
            "CommitDatapathResetInCheck",
            "RegisterResetMidTraffic",
            "LaneRuleMinus100ppm",
            "LaneRuleNominal",
            "LaneRulePlus100ppm",
            "OddBeatsFourteen",
            "OddBeatsSixteen",
            "PilotInLaneZero",
            "PilotInLaneFifteen",
            "LockPlain",
            "LockSwapped",
            "LockConjugated",
            "LockSwappedConjugated",
            "LossOfFrameRelock",
            "ConditioningImpairments",
            "ConditioningLoopsOff",
            "XyOffsetThenShift",
            "EndToEndQpsk",
            "EndToEnd16Qam",
            "EndToEnd256Qam",
            "MovingAverage31",
            "ReadyOneCycle",
            "ReadyFifteenCycles",
            "ReadySeveralSuperframes",
            "ReadyMidSuperframe",
            "KFallAndRiseNearSuperframe",
            "NoiseChanges",
        ],
    },
    {
        "name": "top_lanes16_acquisition_full",
        "model": "top_lanes16",
        "module": "test_acquisition",
        "testcases": [
            "TimingMinus100ppm",
            "TimingNominal",
            "FrequencyMinus250MHz",
            "FrequencyZero",
            "FrequencyPlus250MHz",
            "FrequencyPlus500MHz",
            "AliasStartLow",
            "AliasTrueLock",
            "TimingPlus100ppmInputGaps",
            "FrequencyPlus250MHzInputGaps",
        ],
    },
    {
        "name": "em_modes_lanes16_cand1",
        "model": "top_lanes16",
        "module": "test_settings",
        "testcases": ["EmModesOnePoint"],
    },
    {
        "name": "em_modes_lanes16_cand4",
        "model": "top_lanes16",
        "module": "test_settings",
        "testcases": ["EmModesFourPoints"],
    },
    {
        "name": "em_modes_lanes16_cand9",
        "model": "top_lanes16",
        "module": "test_settings",
        "testcases": ["EmModesNinePoints"],
    },
    # DD accuracy with the polarization held still, a measurement beside the tracking case
    {
        "name": "top_lanes4_adapt_still",
        "model": "top_lanes4",
        "module": "test_adaptation",
        "testcases": ["DecisionDirectedStill"],
    },
    {
        "name": "top_lanes16_adapt_still",
        "model": "top_lanes16",
        "module": "test_adaptation",
        "testcases": ["DecisionDirectedStill"],
    },
]


# A shorter selection of the top-level tests, which the mutants of units that
# are tested at the top level run against, one test case at a time in this
# order until one fails.
MUTANT_BENCHES = [
    {
        "name": "top_lanes4_quick",
        "top": "pkd_rx",
        "filelists": ["dv/sim_rx.f"],
        "module": TOP_MODULES + ",test_sync,test_adaptation",
        "params": {"LANES": 4},
        "testcases": [
            "RegisterResetValues",
            "FreqAliasStepByRegister",
            "RegisterErrors",
            "CommitCheckRandom",
            "TapWindowAccess",
            "DatapathResetMidTraffic",
            "DecisionDirectedRowTerms",
            "LockSwappedConjugated",
            "ConfirmFailsOnYPilots",
            "LockMissOnYTraining",
            "EndToEnd64Qam",
            "ReadyFifteenCycles",
            "LossOfFrameRelock",
            "StaleExpectationAfterOutage",
        ],
        "opt": "-O1",
    },
    {
        # The register cases on the reduced build, with the datasheet map
        # first, for the mutants of the register blocks
        "name": "top_lanes4_regs",
        "model": "top_lanes4",
        "module": "test_regs",
        "testcases": ["RegisterMapAgainstDatasheet"]
        + [case for case in REGISTER_CASES if case != "RegisterMapAgainstDatasheet"],
    },
]


# BER and GMI against the double-precision twin over the accuracy grid, run by
# make accuracy outside CI because of their run time. The LANES = 16 grid runs
# from reset in the product configuration on the model of the product build
# above, and the LANES = 4 grid on loaded taps.
ACCURACY_CASES = [
    f"Qam64Snr{snr}Linewidth{linewidth}" for linewidth in ("1e5", "5e5", "1e4") for snr in (12, 14, 16)
] + ["QpskSnr8Linewidth1e4", "Qam16Snr14Linewidth1e4", "Qam256Snr24Linewidth1e5"]

ACCURACY_BENCHES = [
    {
        "name": "accuracy_lanes4",
        "top": "pkd_rx",
        "filelists": ["dv/sim_rx.f"],
        "module": "test_accuracy",
        "params": {"LANES": 4},
        "testcases": ACCURACY_CASES,
        "opt": "-O1",
        "coverage": False,
    },
    {
        "name": "accuracy_lanes16",
        "model": "top_lanes16",
        "module": "test_accuracy",
        "testcases": ["Reset" + name for name in ACCURACY_CASES],
    },
]


# Acquisition from reset over the whole offset grid and the slip run, by make
# test-lock and make test-slips outside CI because of their run time. The
# names follow the classes that test_lock builds.
def signed_name(value, unit):
    if value == 0:
        return f"Zero{unit}"
    return f"{'Plus' if value > 0 else 'Minus'}{abs(value)}{unit}"


def lock_cases(format_name):
    return [f"Lock{format_name}{signed_name(freq, 'MHz')}{signed_name(ppm, 'ppm')}"
            for freq in (-500, -250, 0, 250, 500) for ppm in (-100, 0, 100)]


def corner_cases(format_name):
    return [f"Lock{format_name}{signed_name(freq, 'MHz')}{signed_name(ppm, 'ppm')}Seed{draw}"
            for freq in (-500, 500) for ppm in (-100, 100) for draw in (1, 2, 3)]


LOCK_BENCHES = [
    {
        "name": "lock_lanes4_qam64",
        "model": "top_lanes4",
        "module": "test_lock",
        "testcases": lock_cases("Qam64"),
    },
    {
        "name": "lock_lanes4_qpsk",
        "model": "top_lanes4",
        "module": "test_lock",
        "testcases": lock_cases("Qpsk"),
    },
    {
        "name": "lock_lanes16_qam64",
        "model": "top_lanes16",
        "module": "test_lock",
        "testcases": lock_cases("Qam64"),
    },
    {
        "name": "lock_lanes16_qpsk",
        "model": "top_lanes16",
        "module": "test_lock",
        "testcases": lock_cases("Qpsk"),
    },
    {
        "name": "lock_lanes16_qam64_corners",
        "model": "top_lanes16",
        "module": "test_lock",
        "testcases": corner_cases("Qam64"),
    },
    {
        "name": "lock_lanes16_qpsk_corners",
        "model": "top_lanes16",
        "module": "test_lock",
        "testcases": corner_cases("Qpsk"),
    },
    # 64-QAM near 10 dB: every seed of the reported input and every drawn point
    {
        "name": "lock_lanes4_low_snr",
        "model": "top_lanes4",
        "module": "test_low_snr_lock",
        "testcases": [f"LockQam64Snr10ReportedSeed{seed}" for seed in range(1401, 1417)],
    },
    {
        "name": "lock_lanes16_low_snr",
        "model": "top_lanes16",
        "module": "test_low_snr_lock",
        "testcases": [f"LockQam64Drawn{seed}" for seed in range(1502, 1511)],
    },
]


SLIP_BENCHES = [
    {
        "name": "slips_lanes4",
        "model": "top_lanes4",
        "module": "test_lock",
        "testcases": ["SlipsQam64Snr10"],
    },
    {
        "name": "slips_lanes16",
        "model": "top_lanes16",
        "module": "test_lock",
        "testcases": ["SlipsQam64Snr10"],
    },
]

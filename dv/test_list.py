# =============================================================================
# test_list.py : benches that make test runs
# =============================================================================
TOP_MODULES = "test_regs,test_resets,test_front,test_carrier"

BENCHES = [
    {
        "name": "eq_lanes16",
        "top": "pkd_eq_bench",
        "filelists": ["dv/bench/eq/eq.f"],
        "module": "test_eq",
        "params": {"LANES": 16},
    },
    {
        "name": "eq_lanes4",
        "top": "pkd_eq_bench",
        "filelists": ["dv/bench/eq/eq.f"],
        "module": "test_eq",
        "params": {"LANES": 4},
    },
    {
        "name": "kalman",
        "top": "pkd_kalman",
        "filelists": ["dv/bench/kalman/kalman.f"],
        "module": "test_kalman",
    },
    {
        "name": "em",
        "top": "pkd_em",
        "filelists": ["dv/bench/em/em.f"],
        "module": "test_em",
        "opt": "-O1",
    },
    {
        "name": "top_lanes4",
        "top": "pkd_rx",
        "filelists": ["dv/sim_rx.f"],
        "module": TOP_MODULES,
        "params": {"LANES": 4},
    },
]

# The whole instance at LANES = 16, run by make test-full outside CI because
# its model build alone takes about half an hour.
FULL_BENCHES = [
    {
        "name": "top_lanes16",
        "top": "pkd_rx",
        "filelists": ["dv/sim_rx.f"],
        "module": "test_regs,test_carrier",
        "params": {"LANES": 16},
        "testcases": ["RegisterResetValues", "EndToEnd64Qam"],
        "opt": "-O1",
        "coverage": False,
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
        "module": TOP_MODULES + ",test_sync",
        "params": {"LANES": 4},
        "testcases": [
            "RegisterResetValues",
            "RegisterErrors",
            "CommitCheckRandom",
            "TapWindowAccess",
            "DatapathResetMidTraffic",
            "LockSwappedConjugated",
            "ConfirmFailsOnYPilots",
            "LockMissOnYTraining",
            "EndToEnd64Qam",
            "ReadyFifteenCycles",
            "LossOfFrameRelock",
        ],
        "opt": "-O1",
    },
]

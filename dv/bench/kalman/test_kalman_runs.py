# =============================================================================
# test_kalman_runs.py : pilot register runs and traffic from reset
# =============================================================================
import pyuvm

from test_kalman import (DRAIN_CYCLES, SETTLE_CYCLES, KalmanTest, PilotPlan, commit, idle, n0_at, pn_var_at,
                         reset_pulse, set_lock_gen, set_n0)
from pkdmodel.beat import Settings
from pkdmodel.kalman import job_cycles

# The bank 0 set that the release of aresetn starts is written at the end of
# cycle 80 + 27·K after the release, and a pilot one cycle later can use it.
BANK_ZERO_MARGIN = 2
# Longest job of the gain engine from its start, in cycles
JOB_LIMIT = 188


def bank_zero_cycles(settings):
    return job_cycles(settings.k) + BANK_ZERO_MARGIN


# =============================================================================
# Runs of the pilot register within one generation
# =============================================================================
def restart_runs(settings, n0, gen, runs, rng):
    """Pilots of epoch 1 for each (first block, count, largest gap) of runs, one seed drawn per run."""
    items = []
    for first_block, count, gap in runs:
        pilots = PilotPlan(settings, n0, 1e-4, count=count, first_block=first_block, epoch=1, gen=gen,
                           max_gap=gap, seed=int(rng.integers(1 << 30)))
        run_items, _ = pilots.build()
        items += run_items
    return items


@pyuvm.test()
class RestartWithinGeneration(KalmanTest):
    """Pilots that jump ahead, step back and repeat a block restart the register without a change of lock_gen.

    Each restart pilot begins a new run, whose first record is that of a block
    among its first K pilots, and every record of the old run leaves first.
    """

    minimum_records = 60

    def make_plan(self, rng):
        settings = Settings(p=32, m=64, k=2, pn_var=pn_var_at(1e-4)).with_recip()
        n0 = n0_at(14.0)
        plan = [set_n0(n0), commit(1, settings), set_lock_gen(3), idle(SETTLE_CYCLES)]
        runs = (
            (100, 20, 1),
            (140, 20, 1),  # jump ahead
            (150, 16, 0),  # step back into the run before
            (165, 12, 0),  # repeats the last block of the run before
            (1020, 12, 1),  # across the wrap of the block numbers, then ahead again
        )
        return plan + restart_runs(settings, n0, 3, runs, rng)


@pyuvm.test()
class RestartWithinGenerationK4(KalmanTest):
    """Restarts at K = 4 with the restart pilot in the cycle after the last pilot of the old run."""

    minimum_records = 24

    def make_plan(self, rng):
        settings = Settings(p=16, m=64, k=4, pn_var=pn_var_at(1e-4)).with_recip()
        n0 = n0_at(17.0)
        plan = [set_n0(n0), commit(1, settings), set_lock_gen(5), idle(SETTLE_CYCLES)]
        runs = tuple((first_block, 16, 0) for first_block in (10, 31, 60))
        return plan + restart_runs(settings, n0, 5, runs, rng)


# =============================================================================
# Traffic from reset
# =============================================================================
class FromReset(KalmanTest):
    """Plays the plan from the first cycle after the release of aresetn, without the settling idle."""

    def full_plan(self, rng):
        return self.make_plan(rng) + [idle(DRAIN_CYCLES)]


@pyuvm.test()
class BankZeroFromReset(FromReset):
    """Pilots of epoch 0 with no commit, on the set that the engine computes for bank 0 after aresetn.

    The first pilots arrive as soon as that set is written. A second aresetn,
    with the pilot register full, follows a new n0_default, so the bank 0 set
    after it carries the new N0, and pilots resume as soon as that set is
    written.
    """

    minimum_records = 40

    def make_plan(self, rng):
        settings = Settings().with_recip()
        n0 = n0_at(14.0)
        plan = [idle(bank_zero_cycles(settings))]
        first = PilotPlan(settings, n0, 1e-4, count=30, epoch=0, gen=0, max_gap=1,
                          seed=int(rng.integers(1 << 30)))
        items, _ = first.build()
        plan += items[:2 * 20]

        # The scoreboard has no record timing, so the records of the run leave
        # before aresetn, which then finds the register full of pilots.
        plan += [idle(DRAIN_CYCLES), set_n0(n0_at(11.0)), reset_pulse(), idle(bank_zero_cycles(settings))]
        second = PilotPlan(settings, n0_at(11.0), 1e-4, count=30, first_block=0, epoch=0, gen=0, max_gap=1,
                           seed=int(rng.integers(1 << 30)))
        items, _ = second.build()
        plan += items
        return plan


@pyuvm.test()
class CommitFromReset(FromReset):
    """A commit_start in the second cycle after the release of aresetn, then pilots of its epoch.

    The commit waits for the bank 0 job that the release starts, so bank 1
    follows it, and a second aresetn with a commit right after it repeats
    the sequence with other settings.
    """

    minimum_records = 30

    def make_plan(self, rng):
        n0 = n0_at(15.0)
        high = Settings(p=48, m=32, k=3, pn_var=pn_var_at(5e-5)).with_recip()
        low = Settings(p=24, m=64, k=1, pn_var=pn_var_at(2e-4)).with_recip()
        plan = [commit(1, high), idle(2 * bank_zero_cycles(high) + SETTLE_CYCLES)]
        pilots = PilotPlan(high, n0_at(14.0), 1e-4, count=20, first_block=7, epoch=1, gen=0, max_gap=1,
                           seed=int(rng.integers(1 << 30)))
        items, _ = pilots.build()
        plan += items
        plan += [idle(DRAIN_CYCLES), set_n0(n0), reset_pulse(), commit(1, low),
                 idle(2 * bank_zero_cycles(low) + SETTLE_CYCLES)]
        pilots = PilotPlan(low, n0, 1e-4, count=20, first_block=300, epoch=1, gen=0, max_gap=1,
                           seed=int(rng.integers(1 << 30)))
        items, _ = pilots.build()
        plan += items
        return plan

    def check_phase(self):
        # gains_busy stays high from the release through the bank 0 job and
        # the commit's job that waits for it, so two jobs are allowed
        self.check_records()
        busy = self.env.monitor.longest_busy
        self.logger.info(f"gains_busy high for at most {busy} cycles in a row")
        if busy > 2 * JOB_LIMIT:
            raise AssertionError(f"gains_busy high for {busy} cycles, two jobs take at most {2 * JOB_LIMIT}")

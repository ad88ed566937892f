# =============================================================================
# Makefile : lint, test, elaboration, coverage, formal, mutants, layout
# =============================================================================
PYTHON   ?= python3
JOBS     ?= 4
BUILD    := build
BUILDS   := 16 4
RTL_LIST := rtl/pkd_rx.f

.PHONY: all lint lint-verilator lint-slang test test-model test-benches test-full test-lock test-slips \
        noise-floor elab coverage formal mutants synth pnr clean

all: lint test elab

# =============================================================================
# Lint
# =============================================================================
# One target per build and tool, so that make -j runs them side by side
lint: lint-verilator lint-slang
lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@echo "verilator lint, LANES=$*"
	@verilator --lint-only -Wall -Irtl rtl/lint_waivers.vlt \
	  --top-module pkd_rx -GLANES=$* -F $(RTL_LIST)

lint-slang-%:
	@echo "slang, LANES=$*"
	@slang --quiet --top pkd_rx -Irtl -G LANES=$* -F $(RTL_LIST)

# =============================================================================
# Tests
# =============================================================================
test: test-model test-benches

test-model:
	$(PYTHON) -m pytest -q dv/model/tests

# Every bench but the LANES = 16 top level is built with coverage counters,
# so that make coverage reports on the same runs.
test-benches:
	cd dv && $(PYTHON) run_tests.py --jobs $(JOBS) --coverage

# The other top-level tests at LANES = 16, outside CI because of their run time
test-full:
	cd dv && $(PYTHON) run_tests.py --jobs $(JOBS) --full

# Acquisition from reset over the offset grid, and cycle slips over 300,000
# symbols, outside CI because of their run time. Each run adds a line with its
# lock time to lock_results.jsonl in its test folder, so old lines go first.
LOCK_RESULTS = $(BUILD)/test/*/lock_results.jsonl

test-lock:
	rm -f $(LOCK_RESULTS)
	cd dv && $(PYTHON) run_tests.py --jobs 2 --lock; status=$$?; cat ../$(LOCK_RESULTS); exit $$status

test-slips:
	rm -f $(LOCK_RESULTS)
	cd dv && $(PYTHON) run_tests.py --jobs 2 --slips

# The receiver's own noise on a noiseless channel, by source, at both builds
noise-floor:
	$(PYTHON) dv/tools/noise_floor.py --lanes 4 --lanes 16

# =============================================================================
# Accuracy
# =============================================================================
# BER and GMI against the double-precision twin over the whole grid, in the
# model and at the top level, outside CI because of their run time
.PHONY: accuracy
accuracy:
	PKD_ACCURACY_GRID=full $(PYTHON) -m pytest -q dv/model/tests/test_accuracy.py
	cd dv && $(PYTHON) run_tests.py --jobs 1 --accuracy

# =============================================================================
# Coverage
# =============================================================================
coverage:
	@ls $(BUILD)/test/*/coverage.dat >/dev/null 2>&1 || $(MAKE) test-benches
	$(PYTHON) dv/coverage_report.py --files

# =============================================================================
# Release steps
# =============================================================================
clean:
	rm -rf $(BUILD)


# =============================================================================
# Mutants
# =============================================================================
# make mutants runs every row of the table, the longest first, each row's
# last killing case ahead of its bench's other cases, and the proofs of the
# rows listed as equivalent. make mutants-hints writes those cases and times
# from the results of the last run.
mutants mutants-all:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

mutants-hints:
	$(PYTHON) dv/mutants/run.py --write-hints

# =============================================================================
# Synthesis blocks
# =============================================================================
# Modules at the top level of pkd_rx, outside the twelve units, that make
# synth builds and times alone at full size as it does the units
TOP_LEVEL_BLOCKS := pkd_alias_check pkd_eq_reg_delay

include dv/formal/formal.mk
include tools/tools.mk

# =============================================================================
# Makefile : lint, test, elaboration, coverage, formal, mutants, layout
# =============================================================================
PYTHON   ?= python3
JOBS     ?= 4
BUILD    := build
BUILDS   := 16 4
RTL_LIST := rtl/pkd_rx.f

.PHONY: all lint lint-verilator lint-slang test test-model test-benches test-full \
        elab coverage formal mutants formal-open synth pnr clean

all: lint test elab

# =============================================================================
# Lint
# =============================================================================
lint: lint-verilator lint-slang

lint-verilator:
	@for lanes in $(BUILDS); do \
	  echo "verilator lint, LANES=$$lanes"; \
	  verilator --lint-only -Wall -Irtl rtl/lint_waivers.vlt \
	    --top-module pkd_rx -GLANES=$$lanes -F $(RTL_LIST) || exit 1; \
	done

lint-slang:
	@for lanes in $(BUILDS); do \
	  echo "slang, LANES=$$lanes"; \
	  slang --quiet --top pkd_rx -Irtl -G LANES=$$lanes -F $(RTL_LIST) || exit 1; \
	done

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
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

mutants-all:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --all

include dv/formal/formal.mk
include tools/tools.mk

# =============================================================================
# formal.mk : formal proofs of the FIFOs, the gearbox and the commit
# =============================================================================
FORMAL_DIR    := dv/formal
FORMAL_PROOFS := pkd_pair_fifo pkd_pair_fifo_rec pkd_out_fifo pkd_gearbox pkd_ctrl_commit
SBY           ?= sby

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# One target per proof, so that make -j runs them side by side. A proof that
# fails, times out or cannot start stops the target.
formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(BUILD)/formal
	@echo "formal: $*"
	@( cd $(FORMAL_DIR) && $(SBY) -f -d $(abspath $(BUILD))/formal/$* $*.sby ) \
	  > $(BUILD)/formal/$*.log 2>&1 || { tail -n 20 $(BUILD)/formal/$*.log; exit 1; }
	@grep -q "DONE (PASS" $(BUILD)/formal/$*.log || { tail -n 20 $(BUILD)/formal/$*.log; exit 1; }
	@grep "summary: Elapsed clock" $(BUILD)/formal/$*.log

# =============================================================================
# Register blocks against the register file before the shared block module
# =============================================================================
# The reference sources are read from git at EQUIV_REF, so the target needs
# the repository history. The register changes that were made to the earlier
# form on other branches, and merged after the block module, are merged into
# the reference from EQUIV_CHANGES: the DD steps and the alias average at
# reset, AGC_SETTLED and COND_GEAR in SEQ_STATUS, the transfers refused
# while aresetn is low, and SETTLE and CEILING in EQ_CONV.
EQUIV_REF     := 34af742b20ba0843b89948dbf551e12d1f44e884
EQUIV_CHANGES := 0d7e9feef304eac22a2bcf2200639e73f0d070af \
                 d1b428b6b9d1b6e934525af3f3d97672a7b89c69 \
                 7af3a3bd3a54f057a828b961f532747248dc0c02 \
                 4c4013d8d3aa2acccf18d7306437e3e34353522e \
                 d03e207e0d4a8389578c1de642d3ed1a8d6998d6
EQUIV_BLOCKS  := adapt freq monitor seq_fields timing
EQUIV_TASKS   := $(EQUIV_BLOCKS) regs_lanes16 regs_lanes4
EQUIV_FILES   := $(addprefix rtl/pkd_ctrl_,$(addsuffix .v,regs $(EQUIV_BLOCKS) counters irq))

.PHONY: formal-equiv formal-equiv-sources $(addprefix formal-equiv-,$(EQUIV_TASKS))

formal-equiv: $(addprefix formal-equiv-,$(EQUIV_TASKS))

formal-equiv-sources:
	@mkdir -p $(BUILD)/equiv
	@for top in regs $(EQUIV_BLOCKS); do \
	  $(PYTHON) $(FORMAL_DIR)/equiv_harness.py --top pkd_ctrl_$$top --commit $(EQUIV_REF) \
	    $(addprefix --change ,$(EQUIV_CHANGES)) --out $(BUILD)/equiv $(EQUIV_FILES) || exit 1; \
	done

$(addprefix formal-equiv-,$(EQUIV_TASKS)): formal-equiv-%: formal-equiv-sources
	@echo "equivalence: $*"
	@( cd $(FORMAL_DIR) && $(SBY) -f -d $(abspath $(BUILD))/equiv/$* pkd_ctrl_regs_equiv.sby $* ) \
	  > $(BUILD)/equiv/$*.log 2>&1 || { tail -n 20 $(BUILD)/equiv/$*.log; exit 1; }
	@grep -q "DONE (PASS" $(BUILD)/equiv/$*.log || { tail -n 20 $(BUILD)/equiv/$*.log; exit 1; }
	@grep "summary: Elapsed clock" $(BUILD)/equiv/$*.log

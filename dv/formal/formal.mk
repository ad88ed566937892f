# =============================================================================
# formal.mk : formal proofs of the FIFOs and the gearbox
# =============================================================================
FORMAL_DIR    := dv/formal
FORMAL_PROOFS := pkd_pair_fifo pkd_out_fifo pkd_gearbox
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

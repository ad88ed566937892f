# =============================================================================
# formal.mk : formal proofs of the FIFOs
# =============================================================================
FORMAL_DIR    := dv/formal
# The output FIFO proof has not reached a verdict within its time-out, so it is
# kept apart and run by formal-open.
FORMAL_PROOFS := pkd_pair_fifo
FORMAL_OPEN   := pkd_out_fifo
SBY           ?= sby

# A proof that fails, times out or cannot start stops the target.
formal formal-open:
	@mkdir -p $(BUILD)/formal
	@for proof in $(if $(filter formal-open,$@),$(FORMAL_OPEN),$(FORMAL_PROOFS)); do \
	  echo "formal: $$proof"; \
	  ( cd $(FORMAL_DIR) && $(SBY) -f -d $(abspath $(BUILD))/formal/$$proof $$proof.sby ) \
	    > $(BUILD)/formal/$$proof.log 2>&1 || { tail -n 20 $(BUILD)/formal/$$proof.log; exit 1; }; \
	  grep -q "DONE (PASS" $(BUILD)/formal/$$proof.log || { tail -n 20 $(BUILD)/formal/$$proof.log; exit 1; }; \
	  grep "summary: Elapsed clock" $(BUILD)/formal/$$proof.log; \
	done

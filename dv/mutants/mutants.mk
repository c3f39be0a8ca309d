# =============================================================================
# mutants.mk : one-line RTL faults run against their catching tests
# =============================================================================
# MUTANTS names rows to run (m01 m02 ...). All rows run when it is empty.
MUTANTS ?=

.PHONY: mutants

mutants:
	@dv/mutants/run.sh $(BUILD)/mutants $(MUTANTS)

# =============================================================================
# coverage.mk : line and branch coverage of the RTL in Verilator
# =============================================================================
.PHONY: coverage

coverage:
	@python3 dv/coverage/coverage.py --build $(BUILD)/coverage --jobs $(NPROC)

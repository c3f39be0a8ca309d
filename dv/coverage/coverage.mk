# =============================================================================
# coverage.mk : line, branch and cover point figures of the test runs
# =============================================================================
.PHONY: coverage

coverage:
	@python3 dv/coverage/coverage.py $(BUILD)/test

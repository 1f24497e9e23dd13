# Line and branch coverage of rtl/ from Verilator runs of every test

COVERAGE_BUILD ?= $(BUILD)/coverage
COVERAGE_FLAGS ?= --coverage-line --coverage-user

.PHONY: coverage

# The report is written even when a test fails, and the target then fails
coverage:
	@status=0; \
	$(PYTHON) dv/coverage/collect.py --build $(COVERAGE_BUILD) --flags "$(COVERAGE_FLAGS)" || status=1; \
	$(PYTHON) dv/coverage/report.py --build $(COVERAGE_BUILD) || status=1; \
	exit $$status

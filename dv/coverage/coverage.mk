# Line and branch coverage of rtl/ from Verilator runs of every test

COVERAGE_BUILD ?= $(BUILD)/coverage
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_TESTS ?=
COVERAGE_OBJ = $(abspath $(COVERAGE_BUILD))/obj
COVERAGE_SELECT = $(if $(COVERAGE_TESTS),--only '$(COVERAGE_TESTS)')

.PHONY: coverage

# Tests of one testbench setup share one build folder. The lock keeps two runs
# from building it at once, and Verilator skips a build whose inputs are unchanged.
coverage: export SIM_RUN_VERILATOR := obj=$(COVERAGE_OBJ)/$$(echo {top} {filelist} {defines} | tr -c 'A-Za-z0-9=\n' _) && mkdir -p $$obj && flock $$obj.lock $(VERILATOR_BINARY) --coverage-line --coverage-user -Mdir $$obj -f {filelist} {defines} --top-module {top} -o sim > {out}/build.log 2>&1 && $$obj/sim +verilator+seed+{seed} +verilator+coverage+file+{out}/coverage.dat {plusargs}

# The report is written even when a test fails, and the target then fails. A
# file of rtl/ touched during the runs fails it too, even if put back, because
# a build may have taken the changed text.
coverage:
	@rm -rf $(COVERAGE_BUILD)/tests $(COVERAGE_BUILD)/annotated
	@mkdir -p $(COVERAGE_BUILD)
	@touch $(COVERAGE_BUILD)/started
	@status=0; \
	$(PYTHON) dv/run.py --sim verilator --jobs $(COVERAGE_JOBS) --build $(COVERAGE_BUILD)/tests $(COVERAGE_SELECT) || status=1; \
	$(PYTHON) dv/coverage/report.py --build $(COVERAGE_BUILD) $(COVERAGE_SELECT) || status=1; \
	changed=$$(find rtl -type f -newer $(COVERAGE_BUILD)/started); \
	if [ -n "$$changed" ]; then echo "coverage: rtl/ changed while the tests ran:" $$changed; status=1; fi; \
	exit $$status

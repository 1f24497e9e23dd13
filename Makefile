# Marjoram-ACQ build, lint and test targets

PYTHON ?= python3
BUILD ?= build
BUILDS := product pnr formal
TRK_BUILDS := trk_product trk_pnr trk_formal
# Top of the tracking builds. While it is empty, every unit is linted as a top of its own
TRK_TOP :=
# Tracking units checked one by one in elab until the tracking top exists
TRK_UNITS := mrj_trk_corr_lanes mrj_trk_loops_core mrj_trk_input mrj_trk_seq mrj_trk_codegen_advance mrj_trk_codegen_seek
.DEFAULT_GOAL := all

include tools/tools.mk
include tools/pnr.mk
include tools/gates.mk
include formal/formal.mk

# Verilator runs of the same testbenches, for coverage and the long GPS case
VERILATOR_BINARY := verilator --binary --assert --timing -Wno-fatal -O3 --build-jobs 4
SIM_RUN_VERILATOR := $(VERILATOR_BINARY) -Mdir {out}/obj -f {filelist} {defines} --top-module {top} -o sim > {out}/build.log 2>&1 && {out}/obj/sim +verilator+seed+{seed} {plusargs}
export SIM_RUN_VERILATOR

include dv/coverage/coverage.mk

.PHONY: all lint test test-unit test-model elab synth coverage mutants trials gps-cycles gates clean

all: lint test elab

lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b: verilator -Wall"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f rtl/$$b.f --top-module mrj_top; \
	  echo "lint $$b: slang"; \
	  slang -q -f rtl/$$b.f --top mrj_top; \
	done
	@set -e; for b in $(TRK_BUILDS); do \
	  echo "lint $$b: verilator -Wall"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f rtl/$$b.f $(if $(TRK_TOP),--top-module $(TRK_TOP),-Wno-MULTITOP); \
	  echo "lint $$b: slang"; \
	  slang -q -f rtl/$$b.f $(if $(TRK_TOP),--top $(TRK_TOP),-Wno-missing-top); \
	done
	@echo "lint: all builds clean"

test: test-model test-unit

test-model:
	$(PYTHON) -m pytest -q dv/model dv/trk_model

test-unit:
	$(PYTHON) dv/run.py --build $(BUILD)/tests

elab:
	@set -e; for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(call ELAB_RUN,rtl/$$b.f); \
	done
	@set -e; for b in $(TRK_BUILDS); do \
	  for top in $(if $(TRK_TOP),$(TRK_TOP),$(TRK_UNITS)); do \
	    echo "elab $$b $$top"; \
	    $(call ELAB_RUN,rtl/$$b.f,$$top); \
	  done; \
	done
	@echo "elab: all builds clean"

synth:
	$(SYNTH_RUN)

gps-cycles:
	$(PYTHON) dv/run.py --sim verilator --build $(BUILD)/long --manifest dv/tb/tests_long.yaml

trials:
	$(PYTHON) dv/model/trials.py

clean:
	rm -rf $(BUILD) obj_dir

mutants:
	$(PYTHON) dv/mutants/run.py --python $(PYTHON)

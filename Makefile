# Marjoram-ACQ build, lint and test targets

PYTHON ?= python3
BUILD ?= build
BUILDS := product pnr formal
TRK_BUILDS := trk_product trk_pnr trk_formal
TRK_TOP := mrj_trk_top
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

.PHONY: all lint test test-unit test-model elab synth coverage mutants trials trk-trials gps-cycles gates clean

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
	  verilator --lint-only -Wall lint/verilator.vlt -f rtl/$$b.f --top-module $(TRK_TOP); \
	  echo "lint $$b: slang"; \
	  slang -q -f rtl/$$b.f --top $(TRK_TOP); \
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
	  echo "elab $$b"; \
	  $(call ELAB_RUN,rtl/$$b.f,$(TRK_TOP)); \
	done
	@echo "elab: all builds clean"

synth:
	$(SYNTH_RUN)
	SYNTH_BUILD=trk_product $(SYNTH_RUN) $(TRK_TOP)

gps-cycles:
	$(PYTHON) dv/run.py --sim verilator --build $(BUILD)/long --manifest dv/tb/tests_long.yaml

trials:
	$(PYTHON) dv/model/trials.py

trk-trials:
	mkdir -p $(BUILD)
	$(PYTHON) dv/trk_model/trials.py --record $(BUILD)/trk_trials.jsonl

clean:
	rm -rf $(BUILD) obj_dir

mutants:
	$(PYTHON) dv/mutants/run.py --python $(PYTHON)

# Layout of the 32-branch build with gatesyn, laypnr under OpenROAD-flow-scripts, and eqcheck

PNR_OUT ?= $(BUILD)/pnr
PNR_THREADS = $(or $(NUM_CORES),$(shell nproc))
PNR_LIST := rtl/pnr.f
PNR_CONFIG := syn/pnr/config.mk
PNR_SYNTH = $(PNR_OUT)/synth
PNR_FLOW = $(PNR_OUT)/flow
PNR_EQUIV = $(PNR_OUT)/equiv
PNR_RESULTS = $(PNR_FLOW)/results/ihp-sg13g2/mrj_pnr/base

# Slow-corner libraries and LEFs of the cells and of every macro the RAM wrappers name
PNR_KIT = $(PDK_ROOT)/ihp-sg13g2/libs.ref
PNR_MACROS := $(sort $(shell grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' rtl/common/mrj_ram_sp*.sv))
PNR_LIBS = $(PNR_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(foreach macro,$(PNR_MACROS),$(PNR_KIT)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)
PNR_LEFS = $(PNR_KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef $(PNR_KIT)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
  $(foreach macro,$(PNR_MACROS),$(PNR_KIT)/sg13g2_sram/lef/$(macro).lef)

PNR_GATESYN = gatesyn --top mrj_top $(addprefix --lib ,$(PNR_LIBS)) $(addprefix --lef ,$(PNR_LEFS)) \
  --sdc syn/mrj.sdc --same-polarity --threads $(PNR_THREADS) -D MRJ_IHP_MACROS -f $(PNR_LIST)

PNR_FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_FLOW)) \
  OPENROAD_EXE=$(shell command -v laypnr) SYNTH_NETLIST_FILES=$(abspath $(PNR_SYNTH)/netlist.v)

.PHONY: pnr pnr-report

pnr:
	@test -n "$(PDK_ROOT)" -a -d "$(FLOW_HOME)" || { echo "pnr: PDK_ROOT and FLOW_HOME must be set" >&2; exit 1; }
	@for tool in gatesyn laypnr eqcheck; do \
	  command -v $$tool > /dev/null || { echo "pnr: $$tool is not on the PATH" >&2; exit 1; }; \
	done
	@for file in $(PNR_LIBS) $(PNR_LEFS); do \
	  test -f $$file || { echo "pnr: missing $$file" >&2; exit 1; }; \
	done
	rm -rf $(PNR_OUT)
	mkdir -p $(PNR_SYNTH) $(PNR_FLOW) $(PNR_EQUIV)/in
	@echo "pnr: synthesis of $(PNR_LIST)"
	@$(PNR_GATESYN) --stages $(abspath $(PNR_SYNTH))/stages -o $(PNR_SYNTH)/netlist.v > $(PNR_SYNTH)/synth.log 2>&1 \
	  || { tail -n 30 $(PNR_SYNTH)/synth.log >&2; exit 1; }
	@gatesyn ref --top mrj_top $(addprefix --lib ,$(PNR_LIBS)) -D MRJ_IHP_MACROS -f $(PNR_LIST) \
	  -o $(PNR_EQUIV)/in/ref.v --findings $(PNR_EQUIV)/in/ref_findings.txt > $(PNR_SYNTH)/ref.log 2>&1 \
	  || { tail -n 30 $(PNR_SYNTH)/ref.log >&2; exit 1; }
	@echo "pnr: place and route, log in $(PNR_FLOW)/flow.log"
	@start=$$(date +%s); $(PNR_FLOW_MAKE) finish > $(PNR_FLOW)/flow.log 2>&1 \
	  || { tail -n 40 $(PNR_FLOW)/flow.log >&2; echo "pnr: the flow failed" >&2; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) > $(PNR_FLOW)/seconds
	@printf 'read_db %s\nputs "wiring_faults [check_wiring]"\n' $(abspath $(PNR_RESULTS))/6_final.odb > $(PNR_FLOW)/wiring.tcl
	laypnr -exit $(PNR_FLOW)/wiring.tcl > $(PNR_FLOW)/wiring.log 2>&1 || { tail -n 20 $(PNR_FLOW)/wiring.log >&2; exit 1; }
	@echo "pnr: equivalence of the routed netlist with the RTL"
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQUIV)/in/routed.v
	python3 tools/pnr_report.py --write-job $(PNR_EQUIV)/job.yaml --stages $(abspath $(PNR_SYNTH))/stages $(PNR_LIBS)
	cd $(PNR_EQUIV) && { eqcheck --config job.yaml > eqcheck.txt 2>&1; echo $$? > eqcheck.rc; }
	python3 tools/pnr_report.py --flow $(PNR_FLOW) --equiv $(PNR_EQUIV)

# Figures of the last run, again
pnr-report:
	python3 tools/pnr_report.py --flow $(PNR_FLOW) --equiv $(PNR_EQUIV)

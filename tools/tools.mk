# Tool commands of the flow, included by the top Makefile

# Simulation: {filelist} {defines} {top} {seed} {plusargs} are filled in by dv/run.py
SIM_RUN := poppy sim -f {filelist} {defines} --top {top} --seed {seed} {plusargs}
SIM_RUN_RANDOM := poppy sim -f {filelist} {defines} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {plusargs}
export SIM_RUN SIM_RUN_RANDOM

SIM_VERSION = poppy --version
SYNTH_VERSION = gatesyn --version
PNR_VERSION = laypnr -version
EQUIV_VERSION = eqcheck --version

# Elaboration check: no latch, loop, undriven or multiply driven net
# $(1) build file list, $(2) top (mrj_top when empty)
ELAB_RUN = gatesyn lint --top $(if $(2),$(2),mrj_top) --rules chip --no-latches -f $(1)

# Synthesis of the product build with the slow-corner libraries and the SRAM macros
SYNTH_RUN = bash tools/synth.sh

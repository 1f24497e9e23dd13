`verilator_config

// The package carries every width of every build; a given build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/rtl/common/mrj_pkg.sv"

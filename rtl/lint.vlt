`verilator_config
// Package constants serve every build, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*/pkg/pv_pkg.sv"

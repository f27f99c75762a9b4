`verilator_config
// Package constants serve every build, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*/pkg/pv_pkg.sv"
// CSR write data carries reserved fields that each responder ignores.
lint_off -rule UNUSEDSIGNAL -file "*/if/pv_csr_if.sv" -match "*'wdata'*"
// The fence needs only the owed writes; the idle flags serve checkers and testbenches of the memory path.
lint_off -rule UNUSEDSIGNAL -file "*/if/pv_memctl_if.sv" -match "*'rd_idle'*"
lint_off -rule UNUSEDSIGNAL -file "*/if/pv_memctl_if.sv" -match "*'wr_idle'*"
// The FPU package serves the unit, its lanes and the permute unit's adders.
lint_off -rule UNUSEDPARAM -file "*/fpu/pv_fpu_pkg.sv"
// PV-E reductions are 32 bits wide, so the upper half of an element word goes unused there.
lint_off -rule UNUSEDSIGNAL -file "*/perm/pv_perm_red.sv" -match "*'raw'*"
// Window entry and the load-store handoff carry the whole instruction, and each receiver takes its own fields.
lint_off -rule UNUSEDSIGNAL -file "*/if/pv_enter_if.sv" -match "*'uop'*"
lint_off -rule UNUSEDSIGNAL -file "*/if/pv_mdisp_if.sv" -match "*'uop'*"
// The end event of a trapped or interrupted access is read by the testbench only.
lint_off -rule UNUSEDSIGNAL -file "*/top/pv_vpu_*.sv" -match "*'trim_end_*'*"

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -D PV_BUILD_F pv_pkg.sv pv_dispatch_if.sv pv_enter_if.sv pv_ctl_if.sv \
  pv_issue_ctl_if.sv pv_cpl_if.sv pv_undo_if.sv pv_memctl_if.sv pv_csr_if.sv \
  pv_common_fifo.sv pv_commit_undo.sv pv_commit_fence.sv pv_commit_scan.sv \
  pv_commit_rsp.sv pv_commit_arch.sv pv_commit_end.sv pv_commit_slot.sv pv_commit_rq.sv \
  pv_commit.sv pv_commit_fv.sv --top pv_commit_fv
prep -top pv_commit_fv

[files]
../../rtl/pkg/pv_pkg.sv
../../rtl/if/pv_dispatch_if.sv
../../rtl/if/pv_enter_if.sv
../../rtl/if/pv_ctl_if.sv
../../rtl/if/pv_issue_ctl_if.sv
../../rtl/if/pv_cpl_if.sv
../../rtl/if/pv_undo_if.sv
../../rtl/if/pv_memctl_if.sv
../../rtl/if/pv_csr_if.sv
../../rtl/common/pv_common_fifo.sv
../../rtl/commit/pv_commit_undo.sv
../../rtl/commit/pv_commit_fence.sv
../../rtl/commit/pv_commit_scan.sv
../../rtl/commit/pv_commit_rsp.sv
../../rtl/commit/pv_commit_arch.sv
../../rtl/commit/pv_commit_end.sv
../../rtl/commit/pv_commit_slot.sv
../../rtl/commit/pv_commit_rq.sv
../../rtl/commit/pv_commit.sv
pv_commit_fv.sv

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D PV_BUILD_F -D PV_FV_CHAIN_GRANT pv_pkg.sv pv_dispatch_if.sv pv_enter_if.sv pv_mdisp_if.sv \
  pv_fu_if.sv pv_opreq_if.sv pv_wb_if.sv pv_cpl_if.sv pv_ctl_if.sv pv_vrf_rd_if.sv \
  pv_vrf_wr_if.sv pv_mask_if.sv pv_undo_if.sv pv_seq_rd.sv pv_seq_wr.sv pv_seq.sv \
  pv_seq_fv.sv --top pv_seq_fv
prep -top pv_seq_fv

[files]
../../rtl/pkg/pv_pkg.sv
../../rtl/if/pv_dispatch_if.sv
../../rtl/if/pv_enter_if.sv
../../rtl/if/pv_mdisp_if.sv
../../rtl/if/pv_fu_if.sv
../../rtl/if/pv_opreq_if.sv
../../rtl/if/pv_wb_if.sv
../../rtl/if/pv_cpl_if.sv
../../rtl/if/pv_ctl_if.sv
../../rtl/if/pv_vrf_rd_if.sv
../../rtl/if/pv_vrf_wr_if.sv
../../rtl/if/pv_mask_if.sv
../../rtl/if/pv_undo_if.sv
../../rtl/seq/pv_seq_rd.sv
../../rtl/seq/pv_seq_wr.sv
../../rtl/seq/pv_seq.sv
pv_seq_fv.sv

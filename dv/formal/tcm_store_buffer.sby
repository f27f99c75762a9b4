[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -D PV_BUILD_F -D SYNTHESIS -D PV_FV_STORE_BUFFER pv_pkg.sv pv_mem_if.sv pv_memctl_if.sv \
  pv_ctl_if.sv pv_sdrain_if.sv pv_err_if.sv pv_common_fifo.sv pv_common_ram_1r1w.sv \
  pv_tcm_st.sv pv_tcm.sv pv_mem_fv_ctl.sv pv_store_fv.sv \
  pv_tcm_st_fv.sv --top pv_tcm_st_fv
prep -top pv_tcm_st_fv

[files]
../../rtl/pkg/pv_pkg.sv
../../rtl/if/pv_mem_if.sv
../../rtl/if/pv_memctl_if.sv
../../rtl/if/pv_ctl_if.sv
../../rtl/if/pv_sdrain_if.sv
../../rtl/if/pv_err_if.sv
../../rtl/common/pv_common_fifo.sv
../../rtl/common/pv_common_ram_1r1w.sv
../../rtl/tcm/pv_tcm_st.sv
../../rtl/tcm/pv_tcm.sv
pv_mem_fv_ctl.sv
pv_store_fv.sv
pv_tcm_st_fv.sv

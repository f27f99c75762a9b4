[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -D PV_BUILD_F -D SYNTHESIS -D PV_FV_LDBUF_TAG pv_pkg.sv pv_mem_if.sv pv_memctl_if.sv \
  pv_ctl_if.sv pv_sdrain_if.sv pv_err_if.sv pv_common_fifo.sv pv_common_ram_1r1w.sv \
  pv_axi_ldbuf.sv pv_axi.sv pv_mem_fv_ctl.sv \
  pv_axi_ld_fv.sv --top pv_axi_ld_fv
prep -top pv_axi_ld_fv

[files]
../../rtl/pkg/pv_pkg.sv
../../rtl/if/pv_mem_if.sv
../../rtl/if/pv_memctl_if.sv
../../rtl/if/pv_ctl_if.sv
../../rtl/if/pv_sdrain_if.sv
../../rtl/if/pv_err_if.sv
../../rtl/common/pv_common_fifo.sv
../../rtl/common/pv_common_ram_1r1w.sv
../../rtl/axi/pv_axi_ldbuf.sv
../../rtl/axi/pv_axi.sv
pv_mem_fv_ctl.sv
pv_axi_ld_fv.sv
